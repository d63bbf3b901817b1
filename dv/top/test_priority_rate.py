from bisect import bisect_left

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge

from model.tn_model import cells_of
from test_corners import accepted, wait_for
from tn_env import Env, lanes, read, run_top_module
from traffic import BUS_BYTES, WIRE_OVERHEAD

LINE_RATE = 25e9 / 8 / 425e6
SETTLE = 200

# packets of one class selected and not yet begun (interface specification, Pause)
OUTSTANDING = 2

# The delay from a packet's last beat to its queue has no stated bound. This margin is far
# above the write grant, charge and decision pipeline, so a packet is surely queued after it.
ADMIT_LAG = 100

# Q_CELLS may still count a packet dequeued two cycles before the read, and the log counts
# cycles one edge behind the environment
READ_SLACK = 4

# Q_CELLS reads that end before the release bound the queue at the first selection
POLL_AHEAD = 16


def pause_port(env, port, value):
    for cls in range(env.num_classes):
        env.set_pause(port, cls, value)


class EgressLog:
    """Begin cycle of every egress packet and the first and last beat of every port.

    A packet begins when its first beat is presented. Beats are sampled at the falling edge,
    so the cycles here are one less than the environment's for the same beat.
    """

    def __init__(self, env):
        self.env = env
        ports = env.num_ports
        self.begins = [[] for _ in range(ports)]
        self.first_beat = [None] * ports
        self.last_beat = [None] * ports
        self.packets = [0] * ports
        self.presented = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        ports = range(self.env.num_ports)
        edge = FallingEdge(dut.clk)
        while True:
            await edge
            valid = read(dut.tx_tvalid_all)
            if not valid:
                continue
            cycle = self.env.cycle
            fresh = valid & ~self.presented
            if fresh:
                for port in ports:
                    if fresh >> port & 1:
                        self.begins[port].append(cycle)
                self.presented |= fresh
            fire = valid & read(dut.tx_tready_all)
            if not fire:
                continue
            fired = [port for port in ports if fire >> port & 1]
            last = lanes(dut.tx_tlast_all, 1, fired)
            for port in fired:
                if self.first_beat[port] is None:
                    self.first_beat[port] = cycle
                self.last_beat[port] = cycle
                if last[port]:
                    self.presented &= ~(1 << port)
                    self.packets[port] += 1


class CellsPoll:
    """Q_CELLS of one queue read back to back, as (start, end, value) of each read."""

    def __init__(self, env, port, cls):
        self.env = env
        self.port = port
        self.cls = cls
        self.reads = []
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while self.running:
            start = self.env.cycle
            value = await self.env.regs.read("Q_CELLS", port=self.port, entry=self.cls)
            self.reads.append((start, self.env.cycle, value))

    async def stop(self):
        self.running = False
        await self.task


# strict priority between groups

EGRESS = 1
HIGH_SOURCES = (2, 3)
LOW_SOURCE = 0
HIGH_CLASS = 2
LOW_CLASS = 1
BACKLOG_SIZE = 64
PAUSED = 400
READY_WINDOW = 1000
RANDOM_WINDOW = 3000
# about 25GbE for 64-byte packets, whose 8 beats take 11.4 cycles of line time
RANDOM_READY = 0.68
RELEASE_SIZE = 1000
RELEASE_PACKETS = 4


def port_sequence(env, log, port):
    """Packets sent on a port in order, each with its begin cycle."""
    sent = sorted((cycle, pkt) for pkt in env.scoreboard.sent.values()
                  for dest, cycle, _ in pkt.delivered if dest == port)
    begins = log.begins[port]
    if len(begins) != len(sent):
        env.scoreboard.error(f"egress {port}: {len(begins)} packets began and {len(sent)} "
                             f"were delivered")
    return [(begin, pkt) for begin, (_, pkt) in zip(begins, sent)]


def low_over_high(sequence, release, stop, reads, high_cells):
    """Low packets begun in [release, stop) that were selected while the high queue held a
    packet, by the own count and by Q_CELLS.

    Packets begin in selection order, so every high packet that begins after a low one was
    still queued when the low one was selected. That selection came after the release,
    because every class was paused from before the first packet, and after the begin of the
    low packet OUTSTANDING places earlier, because no more low packets can be selected and not
    begun. A high packet taken at ingress ADMIT_LAG cycles before that bound was queued then.
    A Q_CELLS read that ended before the bound shows the high packets queued at the read,
    less those that began between the read and the low packet.
    """
    later_accept = [None] * (len(sequence) + 1)
    for index in range(len(sequence) - 1, -1, -1):
        _, pkt = sequence[index]
        accept = later_accept[index + 1]
        if pkt.tc == HIGH_CLASS:
            accept = pkt.accept_cycle if accept is None else min(accept, pkt.accept_cycle)
        later_accept[index] = accept
    high_begins = [begin for begin, pkt in sequence if pkt.tc == HIGH_CLASS]
    low_begins = []
    by_count = []
    by_cells = []
    for index, (begin, pkt) in enumerate(sequence):
        if pkt.tc != LOW_CLASS:
            continue
        low_begins.append(begin)
        if not release <= begin < stop:
            continue
        bound = release
        if len(low_begins) > OUTSTANDING:
            bound = max(bound, low_begins[-1 - OUTSTANDING])
        accept = later_accept[index + 1]
        if accept is not None and accept + ADMIT_LAG <= bound:
            by_count.append(begin)
        for start, end, value in reads:
            if end > bound:
                break
            gone = (bisect_left(high_begins, begin)
                    - bisect_left(high_begins, start - READ_SLACK))
            if value // high_cells - gone >= 1:
                by_cells.append(begin)
                break
    return by_count, by_cells


def class_letters(sequence, count=24):
    text = " ".join("H" if pkt.tc == HIGH_CLASS else "L" for _, pkt in sequence[:count])
    return text + (" ..." if len(sequence) > count else "")


async def priority_backlog(dut, ready, window, group, seed):
    """Two ports send class H to one egress port and a third sends class L, each back to back
    at the bus rate, behind a pause of every class of the port. Once the pause is released,
    no L packet is selected while the H queue, in a higher scheduling group, holds one."""
    env = Env(dut, seed=seed, line_rate=False)
    env.watchdog(PAUSED + window + 30000)
    await env.start()
    regs = env.regs
    await regs.write("GROUP", group, port=EGRESS, entry=HIGH_CLASS)
    await regs.commit()
    read_back = await regs.read("GROUP", port=EGRESS, entry=HIGH_CLASS)
    if read_back != group:
        env.scoreboard.error(f"GROUP of queue ({EGRESS}, {HIGH_CLASS}) reads {read_back}, "
                             f"written {group}")
    pause_port(env, EGRESS, 1)
    log = EgressLog(env)

    # sources
    start = env.cycle + 5
    beats = -(-BACKLOG_SIZE // BUS_BYTES)
    count = (PAUSED + window) // beats + 1
    for port, cls in [(port, HIGH_CLASS) for port in HIGH_SOURCES] + [(LOW_SOURCE, LOW_CLASS)]:
        for _ in range(count):
            env.send(env.make_packet(port, EGRESS, BACKLOG_SIZE, tc=cls, start=start))
    await ClockCycles(dut.clk, start + PAUSED - POLL_AHEAD - env.cycle)

    # release and watch
    poll = CellsPoll(env, EGRESS, HIGH_CLASS)
    await ClockCycles(dut.clk, POLL_AHEAD)
    release = env.cycle
    env.backpressure = 1.0 - ready
    pause_port(env, EGRESS, 0)
    await ClockCycles(dut.clk, window)
    stop = env.cycle
    await poll.stop()
    env.backpressure = 0.0
    await env.drain(budget=400000)
    await env.check_drops()
    await env.check_idle_counters()

    sequence = port_sequence(env, log, EGRESS)
    window_part = [(begin, pkt) for begin, pkt in sequence if release <= begin < stop]
    highs = sum(pkt.tc == HIGH_CLASS for _, pkt in window_part)
    lows = len(window_part) - highs
    by_count, by_cells = low_over_high(sequence, release, stop, poll.reads,
                                       cells_of(BACKLOG_SIZE))
    least = min((value for _, _, value in poll.reads), default=None)
    env.log.info(f"{window} cycles after the release with i_tx_tready high in {ready:.0%} of "
                 f"cycles: {highs} H and {lows} L packets began, Q_CELLS of H at least {least} "
                 f"over {len(poll.reads)} reads, order {class_letters(window_part)}")
    wrong = sorted(set(by_count) | set(by_cells))
    if wrong:
        env.scoreboard.error(
            f"port {EGRESS}: {len(wrong)} class {LOW_CLASS} (group 0) packets were selected in "
            f"{window} cycles while the class {HIGH_CLASS} queue (group {group}) held packets "
            f"({len(by_count)} by own count, {len(by_cells)} by Q_CELLS), required 0; "
            f"{highs} H and {lows} L began with i_tx_tready high in {ready:.0%} of cycles, "
            f"Q_CELLS of H at least {least}, order {class_letters(window_part)}")
    env.assert_clean()


@cocotb.test()
async def priority_backlog_ready(dut):
    await priority_backlog(dut, 1.0, READY_WINDOW, 1, seed=211)


@cocotb.test()
async def priority_backlog_random(dut):
    await priority_backlog(dut, RANDOM_READY, RANDOM_WINDOW, 1, seed=223)


@cocotb.test()
async def priority_release(dut):
    """Four packets wait in a group 7 queue and four in a group 0 queue behind a pause of
    every class; released in one cycle, the port sends the four group 7 packets first."""
    env = Env(dut, seed=227, line_rate=False)
    env.watchdog(40000)
    await env.start()
    regs = env.regs
    group = 7
    await regs.write("GROUP", group, port=EGRESS, entry=HIGH_CLASS)
    await regs.commit()
    read_back = await regs.read("GROUP", port=EGRESS, entry=HIGH_CLASS)
    if read_back != group:
        env.scoreboard.error(f"GROUP of queue ({EGRESS}, {HIGH_CLASS}) reads {read_back}, "
                             f"written {group}")
    pause_port(env, EGRESS, 1)
    log = EgressLog(env)
    start = env.cycle + 5
    packets = []
    for index in range(RELEASE_PACKETS):
        packets.append(env.make_packet(LOW_SOURCE, EGRESS, RELEASE_SIZE, tc=LOW_CLASS,
                                       start=start))
        packets.append(env.make_packet(HIGH_SOURCES[0], EGRESS, RELEASE_SIZE, tc=HIGH_CLASS,
                                       start=start))
    for pkt in packets:
        env.send(pkt)
    await wait_for(env, accepted(packets), 8000, "the queued packets")
    await ClockCycles(dut.clk, SETTLE)
    cells = cells_of(RELEASE_SIZE)
    for cls in (HIGH_CLASS, LOW_CLASS):
        queued = await regs.read("Q_CELLS", port=EGRESS, entry=cls)
        if queued != RELEASE_PACKETS * cells:
            env.scoreboard.error(f"Q_CELLS of class {cls} is {queued} before the release, "
                                 f"expected {RELEASE_PACKETS * cells}")

    poll = CellsPoll(env, EGRESS, HIGH_CLASS)
    await ClockCycles(dut.clk, POLL_AHEAD)
    release = env.cycle
    pause_port(env, EGRESS, 0)
    await wait_for(env, lambda: all(pkt.delivered for pkt in packets), 8000, "every packet")
    stop = env.cycle
    await poll.stop()
    await env.drain()
    await env.check_drops()
    await env.check_idle_counters()

    sequence = port_sequence(env, log, EGRESS)
    by_count, by_cells = low_over_high(sequence, release, stop, poll.reads, cells)
    order = class_letters(sequence)
    expected = " ".join(["H"] * RELEASE_PACKETS + ["L"] * RELEASE_PACKETS)
    env.log.info(f"order after the release {order}")
    wrong = sorted(set(by_count) | set(by_cells))
    if wrong or order != expected:
        env.scoreboard.error(
            f"port {EGRESS} sent {order} after the release, expected {expected}: {len(wrong)} "
            f"class {LOW_CLASS} (group 0) packets selected while the class {HIGH_CLASS} queue "
            f"(group {group}) held packets ({len(by_count)} by own count, {len(by_cells)} by "
            f"Q_CELLS), required 0")
    env.assert_clean()


# line rate beside release

RATE_SIZE = 129
RATE_BACKLOG = 100
ERRORED_SIZE = 9216
ERRORED_PACKETS = 3
ERRORED_CLASS = 1
MAC_SENDERS = 4
# The sink drives i_tx_tready from the credit of the edge before, so a cap of two beats is
# the smallest that lets a MAC model run at line rate. A cap of one beat loses credit in
# the cycle of delay.
MAC_CREDIT_CAP = 2 * BUS_BYTES


def port_rates(env, log):
    """Wire bytes per cycle of every port from its first beat to its last, both counted.

    The 20 bytes of the last packet are counted although its gap falls after the last beat.
    They cover the part of a cycle by which counting both end beats can lengthen the span,
    so the line rate is required as it is.
    """
    rates = []
    for port in range(env.num_ports):
        if log.first_beat[port] is None:
            rates.append(0.0)
            continue
        span = log.last_beat[port] - log.first_beat[port] + 1
        rates.append(log.packets[port] * (RATE_SIZE + WIRE_OVERHEAD) / span)
    return rates


async def rate_beside_release(dut, mac, errored_ports, seed):
    """Every port has a backlog of 129-byte packets behind a pause of every class, and the
    given ingress ports send 9,216-byte packets with the error flag back to back, whose
    cells release frees beside the reads. Once the first of them has ended the pause is
    released, and every port sends its backlog at no less than line rate."""
    env = Env(dut, seed=seed, line_rate=mac)
    num_ports = env.num_ports
    if mac:
        env.bus_rate_ports = set(range(num_ports))
        env.tx_credit_cap = MAC_CREDIT_CAP
    env.watchdog(80000)
    await env.start()
    regs = env.regs
    for port in range(num_ports):
        pause_port(env, port, 1)
    log = EgressLog(env)

    # backlog
    start = env.cycle + 5
    backlog = [env.make_packet(port, (port + index) % num_ports, RATE_SIZE, tc=0, start=start)
               for port in range(num_ports) for index in range(RATE_BACKLOG)]
    for pkt in backlog:
        env.send(pkt)
    await wait_for(env, accepted(backlog), 20000, "the backlog")
    await ClockCycles(dut.clk, SETTLE)
    for port in range(num_ports):
        queued = await regs.read("Q_DESC", port=port, entry=0)
        if queued != RATE_BACKLOG:
            env.scoreboard.error(f"Q_DESC of port {port} is {queued} before the release, "
                                 f"expected {RATE_BACKLOG}")

    # errored packets, then the release
    start = env.cycle + 5
    errored = {port: [env.make_packet(port, port, ERRORED_SIZE, tc=ERRORED_CLASS, error=True,
                                      start=start) for _ in range(ERRORED_PACKETS)]
               for port in errored_ports}
    for packets in errored.values():
        for pkt in packets:
            env.send(pkt)
    firsts = [packets[0] for packets in errored.values()]
    await wait_for(env, accepted(firsts), 4000, "the first errored packets")
    for port in range(num_ports):
        pause_port(env, port, 0)
    await wait_for(env, lambda: all(pkt.delivered for pkt in backlog), 20000, "the backlog")
    await env.drain()
    await env.check_drops()
    await env.check_idle_counters()

    rates = port_rates(env, log)
    egress = "line-rate MACs" if mac else "i_tx_tready high"
    env.log.info(f"{egress}, {len(errored_ports)} ports sending errored packets, wire bytes "
                 f"per cycle: " + ", ".join(f"{port}: {rate:.3f}"
                                            for port, rate in enumerate(rates)))
    slow = [port for port, rate in enumerate(rates) if rate < LINE_RATE]
    if slow:
        env.scoreboard.error(
            f"with {egress} and {len(errored_ports)} ingress ports sending errored packets, "
            f"ports {slow} sent {min(rates):.3f} to "
            f"{max(rates[port] for port in slow):.3f} wire bytes per cycle from first beat to "
            f"last, line rate {LINE_RATE:.3f}")
    env.assert_clean()


@cocotb.test()
async def rate_release_ready(dut):
    ports = len(dut.rx_tvalid_all)
    await rate_beside_release(dut, False, range(ports), seed=229)


@cocotb.test()
async def rate_release_mac(dut):
    ports = len(dut.rx_tvalid_all)
    await rate_beside_release(dut, True, range(min(MAC_SENDERS, ports)), seed=233)


@cocotb.test()
async def rate_reads_ready(dut):
    await rate_beside_release(dut, False, (), seed=239)


@cocotb.test()
async def rate_reads_mac(dut):
    await rate_beside_release(dut, True, (), seed=241)


TESTS = ["priority_backlog_ready", "priority_backlog_random", "priority_release",
         "rate_release_ready", "rate_release_mac", "rate_reads_ready", "rate_reads_mac"]


@pytest.mark.parametrize("testcase", TESTS)
def test_priority_rate_small(monkeypatch, testcase):
    run_top_module(monkeypatch, "test_priority_rate", "small", testcase)


@pytest.mark.slow
@pytest.mark.parametrize("testcase", TESTS)
def test_priority_rate_full(monkeypatch, testcase):
    run_top_module(monkeypatch, "test_priority_rate", "full", testcase)
