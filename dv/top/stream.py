"""AXI-Stream source of one ingress port, stepped once per clock by the environment."""

from collections import deque

from traffic import BUS_BYTES

FULL_KEEP = (1 << BUS_BYTES) - 1


class StreamSource:
    """Presents queued frames beat by beat. A beat is held until it is taken, and no new beat
    is presented while pause is set."""

    def __init__(self, handle):
        self.signals = (handle.rx_tvalid, handle.rx_tdata, handle.rx_tkeep, handle.rx_tlast,
                        handle.rx_tuser)
        self.queue = deque()
        self.pause = False
        # last values written to the bus, so that a beat writes only what changed
        self.driven = [0, 0, 0, 0, 0]
        self.reset()

    def reset(self):
        """Drop every frame and drive the idle bus."""
        self.queue.clear()
        self.beats = None
        self.index = 0
        self.active = False
        for position, signal in enumerate(self.signals):
            signal.value = 0
            self.driven[position] = 0

    def send(self, data, error):
        """Queue one frame; tuser is set on its last beat for an errored packet."""
        beats = []
        size = len(data)
        for offset in range(0, size, BUS_BYTES):
            chunk = data[offset:offset + BUS_BYTES]
            last = offset + BUS_BYTES >= size
            beats.append((int.from_bytes(chunk, "little"), (1 << len(chunk)) - 1, int(last),
                          int(error and last)))
        self.queue.append(beats)

    def count(self):
        return len(self.queue)

    def idle(self):
        return not self.queue and not self.active

    def step(self, ready):
        """One clock edge: ready is tready as sampled at the edge."""
        valid = self.driven[0]
        if valid and not ready:
            return
        if self.beats is None and self.queue:
            self.beats = self.queue.popleft()
            self.index = 0
            self.active = True
        if self.beats is not None and not self.pause:
            beat = self.beats[self.index]
            self.index += 1
            if self.index == len(self.beats):
                self.beats = None
            self._drive(1, *beat)
        elif valid:
            self._drive(0, self.driven[1], self.driven[2], 0, self.driven[4])
            self.active = self.beats is not None
        else:
            self.active = self.beats is not None

    def _drive(self, *values):
        driven = self.driven
        for position, value in enumerate(values):
            if value != driven[position]:
                self.signals[position].value = value
                driven[position] = value
