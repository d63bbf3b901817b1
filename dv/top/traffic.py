"""Frames and arrival processes for the top-level tests.

The arrival and destination models follow "Multicast Packet Switching:
Scheduling, Contention Resolution, Modeling, and Architecture" (1992):
Bernoulli arrivals with uniform destinations (Chapter 2, Appendix 2, and
Chapter 4), the hot-spot pattern (Section 5.3.3.2) and copy sets drawn per
output with at least one copy (Section 4.2.3). The fully meshed pattern is
that of RFC 2889, "Benchmarking Methodology for LAN Switching Devices",
Section 5.1.
"""

import struct
from dataclasses import dataclass, field

from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Ether

# 25GbE wire bytes per 2.353 ns cycle, and preamble plus gap per frame
LINE_BYTES_PER_CYCLE = 25e9 / 8 * 2.353e-9
WIRE_OVERHEAD = 20
BUS_BYTES = 8

TAG_MAGIC = b"TN"
TAG_LEN = 9
HEADER_LEN = 42
MAX_PKT_BYTES = 9216

COLOR_GREEN = 0
COLOR_YELLOW = 1
COLOR_RED = 2


@dataclass
class Packet:
    """One packet handed to an ingress port, with what the test expects of it."""

    port: int
    flow: int
    seq: int
    dest: int
    tc: int
    data: bytes
    pg: int = 0
    color: int = COLOR_GREEN
    ecn: bool = False
    mcast: bool = False
    group: int = 0
    copies: tuple = ()
    error: bool = False
    start_cycle: int = 0
    order: int = 0
    expect_drop: int = 0
    accept_cycle: int = None
    delivered: list = field(default_factory=list)

    @property
    def key(self):
        return (self.port, self.flow, self.seq)

    @property
    def size(self):
        return len(self.data)

    @property
    def destinations(self):
        return self.copies if self.mcast else (self.dest,)


def tag(port, flow, seq):
    return TAG_MAGIC + struct.pack(">BHI", port, flow, seq)


def parse_tag(data):
    """Return (port, flow, seq) when a whole tag is found, else None."""
    if len(data) >= HEADER_LEN + TAG_LEN:
        chunk = data[HEADER_LEN:HEADER_LEN + TAG_LEN]
        if chunk[:2] == TAG_MAGIC:
            return struct.unpack(">BHI", chunk[2:])
        return None
    if len(data) >= TAG_LEN - 2:
        return struct.unpack(">BHI", data[:TAG_LEN - 2])
    return None


def frame_bytes(size, port, flow, seq, dest):
    """An Ether/IP/UDP frame of exactly size bytes carrying the tag.

    Frames too short for the headers and the tag carry the tag fields alone,
    cut or padded to size. Below 7 bytes they cannot be told apart by their
    bytes, and the scoreboard matches them by order.
    """
    if size < HEADER_LEN + TAG_LEN:
        fields = tag(port, flow, seq)[2:]
        filler = bytes((seq + i) & 0xFF for i in range(max(0, size - len(fields))))
        return (fields + filler)[:size]
    payload = tag(port, flow, seq) + bytes(
        (seq + i) & 0xFF for i in range(size - HEADER_LEN - TAG_LEN))
    pkt = (Ether(src=f"02:00:00:00:00:{port:02x}", dst=f"02:00:00:00:01:{dest:02x}")
           / IP(src=f"10.0.{port}.1", dst=f"10.1.{dest}.1", id=seq & 0xFFFF)
           / UDP(sport=1024 + flow, dport=4791)
           / payload)
    raw = bytes(pkt)
    assert len(raw) == size, (len(raw), size)
    return raw


def wire_cycles(size):
    return (size + WIRE_OVERHEAD) / LINE_BYTES_PER_CYCLE


# size mixes, as (size, weight)
IMIX = ((64, 7), (576, 4), (1518, 1))
RANDOM_MIX = ((64, 8), (65, 2), (128, 2), (129, 4), (256, 2), (576, 3),
              (1024, 1), (1518, 3), (4096, 1), (9216, 1))


class SizeDist:
    """A fixed size, a weighted mix, or a uniform range."""

    def __init__(self, fixed=None, mix=None, low=None, high=None):
        self.fixed = fixed
        self.mix = mix
        self.low = low
        self.high = high

    def draw(self, rng):
        if self.fixed is not None:
            return self.fixed
        if self.mix is not None:
            sizes = [s for s, _ in self.mix]
            weights = [w for _, w in self.mix]
            return rng.choices(sizes, weights)[0]
        return rng.randint(self.low, self.high)

    def mean(self):
        if self.fixed is not None:
            return self.fixed
        if self.mix is not None:
            total = sum(w for _, w in self.mix)
            return sum(s * w for s, w in self.mix) / total
        return (self.low + self.high) / 2


def uniform_dest(rng, num_ports, port, exclude_self=False):
    if exclude_self and num_ports > 1:
        dest = rng.randrange(num_ports - 1)
        return dest + (dest >= port)
    return rng.randrange(num_ports)


def mesh_dest(num_ports, port, index):
    """Destination of a port's packet number index in the fully meshed pattern.

    Every port turns round the other ports, starting from the next port up, so in
    each turn the ports send to distinct outputs.
    """
    return (port + 1 + index % (num_ports - 1)) % num_ports


def hot_spot_dest(rng, num_ports, hot, fraction):
    """Fraction h of packets to the hot port, the rest uniform over all ports."""
    if rng.random() < fraction:
        return hot
    return rng.randrange(num_ports)


def bernoulli_copy_set(rng, num_ports, p):
    """Each output joins with probability p, redrawn until at least one joins."""
    while True:
        members = tuple(q for q in range(num_ports) if rng.random() < p)
        if members:
            return members


def hot_spot_copy_set(rng, num_ports, hot, fraction, p):
    """The hot port joins with probability fraction, every other port with p, redrawn
    until at least one joins."""
    while True:
        members = tuple(q for q in range(num_ports)
                        if rng.random() < (fraction if q == hot else p))
        if members:
            return members


def constant_fanout_copy_set(rng, num_ports, fanout):
    return tuple(sorted(rng.sample(range(num_ports), fanout)))


def bernoulli_schedule(rng, start, stop, load, sizes, line_rate=True):
    """Start cycles and sizes of one port's arrivals in [start, stop).

    Time is cut into slots of one packet's wire time. A packet starts in a
    slot with probability load, and an empty slot lasts one mean packet.
    """
    rate = LINE_BYTES_PER_CYCLE if line_rate else BUS_BYTES
    idle = (sizes.mean() + WIRE_OVERHEAD) / rate
    now = float(start)
    arrivals = []
    while now < stop:
        if rng.random() < load:
            size = sizes.draw(rng)
            arrivals.append((int(now), size))
            now += (size + WIRE_OVERHEAD) / rate
        else:
            now += idle
    return arrivals


def ideal_output_queued(packets, window_start, window_stop, counted=None):
    """Data bytes an ideal output-queued switch sends in the window.

    Every egress serializes its arrivals (ingress end-of-packet cycles) at
    line rate with 20 bytes of gap per packet, and data bytes are spread
    evenly over each packet's data time. With counted, every packet is
    serialized but only the bytes of those for which counted is true are
    added, which gives the share of one class in first-come order.
    """
    by_dest = {}
    for order, pkt in enumerate(packets):
        weight = 1 if counted is None or counted(pkt) else 0
        for dest in pkt.destinations:
            by_dest.setdefault(dest, []).append((pkt.accept_cycle, pkt.size, order, weight))
    total = 0.0
    for arrivals in by_dest.values():
        arrivals.sort()
        free = 0.0
        for arrival, size, _, weight in arrivals:
            begin = max(float(arrival), free)
            data_end = begin + size / LINE_BYTES_PER_CYCLE
            free = begin + (size + WIRE_OVERHEAD) / LINE_BYTES_PER_CYCLE
            overlap = min(data_end, window_stop) - max(begin, window_start)
            if overlap > 0:
                total += overlap * LINE_BYTES_PER_CYCLE * weight
    return total


def presented_bytes(packets, window_start, window_stop, rates):
    """Data bytes that the sources present in the window by their schedules.

    Each packet's bytes are spread evenly over its data time from its start
    cycle, at the rate of its port in rates (bytes per cycle).
    """
    total = 0.0
    for pkt in packets:
        rate = rates[pkt.port]
        begin = float(pkt.start_cycle)
        overlap = min(begin + pkt.size / rate, window_stop) - max(begin, window_start)
        if overlap > 0:
            total += overlap * rate
    return total
