from types import SimpleNamespace

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge

import traffic
from flush_backlog import check_port_ratios, ideal_bytes
from model.tn_model import cells_of, watchdog_window
from regs import DROP_REASONS, IRQ_BITS, WD_CTRL_DROP, WD_CTRL_ENABLE
from test_admission import make_env
from test_watchdog import configure_watchdog, edges_until_irq, sweep_cycles
from tn_env import Observer, record_result, run_top_module
from traffic import BUS_BYTES

TARGET = 0.99
WATCHED_PORT = 0
WATCHED_CLASS = 2
WATCHDOG = DROP_REASONS["DROP_WATCHDOG"]

# backlog of the watched queue, in 9,216-byte packets from every ingress port
BACKLOG_SIZE = 9216
BACKLOG_PER_PORT = {4: 12, 16: 4}

# every ingress port sends 129-byte packets back to back to the next port, the largest read
# load of the specification (Release), and the classes of the watched port take turns
SIZE = 129

# The window is a whole number of class turns on the watched port. Each class then arrives
# as a strictly periodic stream, and a constant latency through the block moves as many of
# its bytes out of the window at the start as into it at the end. The classes are measured
# over PHASES windows per packet slot, their ends spread over one turn, so that line time the
# port loses is shared by the classes as it is over a long run, not charged to the packet
# that happens to end the window. At 4 ports the windows have to end before the 3,456
# backlog cells could all be freed at two frees per cycle less the reads (2,160 cycles).
TURNS = {4: 32, 16: 49}
PHASES = 4

WARMUP = 1000
TAIL = 300
PRESCALE = 9
TIME_LIMIT = 4
RECOVERY = 2
POLL_CYCLES = 200
DRAIN_BUDGET = 60000


class ClassBeats(Observer):
    """Cycle and bytes of every beat of one egress port, with the class of its packet.

    Beats are sampled at the falling edge, in the cycle before the edge that takes them, so
    the frame is complete when the environment reports it at that edge.
    """

    def __init__(self, env, port):
        self.env = env
        self.bit = 1 << port
        self.port = port
        self.frame = []
        self.beats = {}
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        keep_mask = (1 << BUS_BYTES) - 1
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.tx_tvalid_all.value) & int(dut.tx_tready_all.value) & self.bit:
                continue
            size = BUS_BYTES
            if int(dut.tx_tlast_all.value) & self.bit:
                keep = int(dut.tx_tkeep_all.value) >> (BUS_BYTES * self.port) & keep_mask
                size = bin(keep).count("1")
            self.frame.append((self.env.cycle + 1, size))

    def on_egress(self, port, packet, mark, cycle):
        if port == self.port:
            self.beats.setdefault(packet.tc, []).extend(self.frame)
            self.frame = []

    def sent(self, cls, start, stop):
        return sum(size for cycle, size in self.beats.get(cls, ()) if start <= cycle < stop)


def measured_classes(env):
    return [cls for cls in range(env.num_classes) if cls != WATCHED_CLASS]


async def configure(env, per_port):
    """The backlog sits in the minimum of each sender's group, so that the steady traffic
    keeps the shared pool, and the buffer is not oversubscribed."""
    regs = env.regs
    backlog_cells = per_port * cells_of(BACKLOG_SIZE)
    packets = per_port * env.num_ports
    await regs.write("PG_MIN", backlog_cells, WATCHED_CLASS)
    await regs.write("Q_MIN", packets * cells_of(BACKLOG_SIZE), WATCHED_CLASS)
    await regs.write("Q_DESC_MIN", packets, WATCHED_CLASS)
    reserved = env.num_ports * ((env.num_classes - 1) * 16 + backlog_cells + 72)
    await regs.write("SHARED_SIZE", env.num_cells - reserved)
    await configure_watchdog(env, WATCHED_CLASS, PRESCALE, TIME_LIMIT, RECOVERY, drop=True,
                             enable=False)
    await regs.commit()


async def build_backlog(env, per_port):
    env.set_pause(WATCHED_PORT, WATCHED_CLASS, 1)
    packets = []
    begin = env.cycle + 10
    for port in range(env.num_ports):
        now = float(begin)
        for _ in range(per_port):
            pkt = env.make_packet(port, WATCHED_PORT, BACKLOG_SIZE, tc=WATCHED_CLASS,
                                  start=int(now))
            pkt.expect_drop = WATCHDOG
            env.send(pkt)
            packets.append(pkt)
            now += traffic.wire_cycles(BACKLOG_SIZE)
    while env.feeding():
        await ClockCycles(env.dut.clk, POLL_CYCLES)
    # let the last decisions reach the queue counts
    await ClockCycles(env.dut.clk, 100)
    return packets


def line_rate_traffic(env, begin, stop):
    packets = []
    for port in range(env.num_ports):
        dest = (port + 1) % env.num_ports
        classes = measured_classes(env) if dest == WATCHED_PORT else range(env.num_classes)
        now = float(begin)
        turn = 0
        while now < stop:
            pkt = env.make_packet(port, dest, SIZE, tc=classes[turn % len(classes)],
                                  start=int(now))
            env.send(pkt)
            packets.append(pkt)
            turn += 1
            now += traffic.wire_cycles(SIZE)
    return packets


def spread_shifts(env):
    classes = measured_classes(env)
    turn = len(classes) * traffic.wire_cycles(SIZE)
    return [turn * step / (PHASES * len(classes)) for step in range(PHASES * len(classes))]


def port_arrivals(env, ports, packets, start, stop, what):
    """Every measured port must receive packets in the window, or its ratio measures
    nothing."""
    for port in ports:
        if not any(port in pkt.destinations
                   and start <= pkt.start_cycle + traffic.wire_cycles(pkt.size) < stop
                   for pkt in packets):
            env.scoreboard.error(f"egress {port} received no packet in the window {what}")


def class_ratios(env, packets, beats, start, window, what, shifts):
    """Bytes of each measured class of the watched port against its first-come share of an
    ideal switch fed the same arrivals, both averaged over the windows that begin at start
    plus each of shifts. The backlog is left out of packets, because an ideal switch drops
    the stormed queue without spending line time on it."""
    arrivals = [SimpleNamespace(destinations=(WATCHED_PORT,), size=pkt.size, tc=pkt.tc,
                                accept_cycle=pkt.start_cycle + traffic.wire_cycles(pkt.size))
                for pkt in packets if pkt.dest == WATCHED_PORT]
    classes = measured_classes(env)
    ratios = {}
    for cls in classes:
        ideal = sent = 0.0
        empty = 0
        for shift in shifts:
            begin, end = start + shift, start + window + shift
            if not any(pkt.tc == cls and begin <= pkt.accept_cycle < end for pkt in arrivals):
                empty += 1
            ideal += traffic.ideal_output_queued(arrivals, begin, end,
                                                 counted=lambda pkt, cls=cls: pkt.tc == cls)
            sent += beats.sent(cls, begin, end)
        ideal /= len(shifts)
        sent /= len(shifts)
        ratios[cls] = sent / ideal if ideal else 0.0
        if empty:
            env.scoreboard.error(f"class {cls} of port {WATCHED_PORT} received no packet in "
                                 f"{empty} of the {len(shifts)} windows {what}")
        elif not ideal or sent < TARGET * ideal:
            env.scoreboard.error(f"class {cls} of port {WATCHED_PORT} sent {sent:.0f} bytes "
                                 f"{what}, {ratios[cls]:.4f} of the ideal {ideal:.0f}")
    return ratios


async def wait_empty(env, budget):
    stop = env.cycle + budget
    while env.cycle < stop:
        if not await env.regs.read("Q_DESC", port=WATCHED_PORT, entry=WATCHED_CLASS):
            return env.cycle
        await ClockCycles(env.dut.clk, POLL_CYCLES)
    return None


async def run_isolation(dut, shifts_of, name):
    env, _, _ = make_env(dut, seed=151)
    env.watchdog(200000)
    await env.start()
    regs = env.regs
    num_ports = env.num_ports
    per_port = BACKLOG_PER_PORT[num_ports]
    beats = ClassBeats(env, WATCHED_PORT)
    env.observer = beats
    await configure(env, per_port)

    # backlog in the paused queue
    backlog = await build_backlog(env, per_port)
    queued = await regs.read("Q_DESC", port=WATCHED_PORT, entry=WATCHED_CLASS)
    backlog_cells = await regs.read("Q_CELLS", port=WATCHED_PORT, entry=WATCHED_CLASS)
    if queued != len(backlog) or backlog_cells != len(backlog) * cells_of(BACKLOG_SIZE):
        env.scoreboard.error(f"the paused queue holds {queued} packets in {backlog_cells} "
                             f"cells, {len(backlog)} were offered")
    if await regs.read("DROP_COUNT", WATCHDOG):
        env.scoreboard.error("DROP_WATCHDOG counted before the storm")

    # line rate everywhere, a reference window of the same length without a storm, then the
    # storm
    classes = measured_classes(env)
    turn = len(classes) * traffic.wire_cycles(SIZE)
    window = round(TURNS[num_ports] * turn)
    span = window + round(turn) + 1
    entry_budget = watchdog_window(0, TIME_LIMIT, PRESCALE, num_ports * env.num_classes)[1] + 16
    begin = env.cycle + 10
    steady = line_rate_traffic(env, begin, begin + WARMUP + 2 * span + entry_budget + 100 + TAIL)
    reference = (begin + WARMUP, begin + WARMUP + window)
    env.open_window(reference[0], window)
    await ClockCycles(dut.clk, reference[1] + 1 - env.cycle)
    reference_delivered = list(env.tx_window_bytes)
    await ClockCycles(dut.clk, reference[0] + span - env.cycle)
    free = await regs.read("FREE_COUNT")
    steady_cells = env.num_cells - free - await regs.read("Q_CELLS", port=WATCHED_PORT,
                                                          entry=WATCHED_CLASS)
    await regs.write("IRQ_MASK", IRQ_BITS["WD_STORM"])
    await regs.write("WD_CTRL", WD_CTRL_ENABLE | WD_CTRL_DROP, WATCHED_CLASS)
    await regs.commit()
    edges = await edges_until_irq(env, entry_budget + sweep_cycles(env))
    if edges is None:
        env.scoreboard.error(f"no storm within {entry_budget + sweep_cycles(env)} cycles")

    # the window opens with the storm
    start = env.cycle + 1
    stop = start + window
    env.open_window(start, window)
    watched_steady = [pkt for pkt in steady if pkt.dest == WATCHED_PORT]
    progress = []
    while env.cycle < start + span:
        arrived = env.cycle - traffic.wire_cycles(SIZE)
        waiting = sum(1 for pkt in watched_steady
                      if pkt.start_cycle <= arrived and not pkt.delivered)
        progress.append((env.cycle - start, waiting,
                         await regs.read("Q_CELLS", port=WATCHED_PORT, entry=WATCHED_CLASS)))
        await ClockCycles(dut.clk, max(1, min(POLL_CYCLES, start + span - env.cycle)))
    delivered = [after - earlier
                 for after, earlier in zip(env.tx_window_bytes, reference_delivered)]
    left = await regs.read("Q_CELLS", port=WATCHED_PORT, entry=WATCHED_CLASS)
    unfreed = env.num_cells - await regs.read("FREE_COUNT") - steady_cells
    env.log.info(f"drain progress (cycles into the window, packets of the other classes "
                 f"waiting, cells of the stormed queue): {progress}")
    drained = (progress[0][2] - left) // cells_of(BACKLOG_SIZE) if progress else 0
    if not drained:
        env.scoreboard.error(f"no packet of the stormed queue was discarded in the {window}-cycle "
                             f"window, so it measures no drain")
    if not left and unfreed < cells_of(BACKLOG_SIZE):
        env.scoreboard.error(f"the drain was over before the end of the {window}-cycle window "
                             f"({unfreed} backlog cells not yet free)")

    # the rest of the backlog goes once the traffic has stopped
    while env.feeding():
        await ClockCycles(dut.clk, 16)
    emptied = await wait_empty(env, DRAIN_BUDGET)
    if emptied is None:
        env.scoreboard.error(f"the stormed queue still holds packets {DRAIN_BUDGET} cycles "
                             f"after the traffic ended")
    await ClockCycles(dut.clk, 100)
    counted = await regs.read("DROP_COUNT", WATCHDOG)
    queue_drops = await regs.read("Q_DROP_COUNT", port=WATCHED_PORT, entry=WATCHED_CLASS)

    # every copy the test sent into the stormed queue is discarded and counted once
    expected = sum(1 for pkt in [*backlog, *steady] for dest in pkt.destinations
                   if dest == WATCHED_PORT and pkt.tc == WATCHED_CLASS)
    sent_backlog = sum(1 for pkt in backlog if pkt.delivered)
    if sent_backlog:
        env.scoreboard.error(f"{sent_backlog} packets of the stormed queue were sent")
    if counted != expected or queue_drops != expected:
        env.scoreboard.error(f"DROP_WATCHDOG is {counted} and Q_DROP_COUNT of the stormed "
                             f"queue {queue_drops}, {expected} copies were sent into it")
    storms = await regs.read("WD_STORM_COUNT")
    if storms != 1:
        env.scoreboard.error(f"WD_STORM_COUNT is {storms}, expected 1")

    # restore and drain
    await regs.write("IRQ_MASK", 0)
    env.set_pause(WATCHED_PORT, WATCHED_CLASS, 0)
    await ClockCycles(dut.clk, watchdog_window(0, RECOVERY, PRESCALE,
                                               num_ports * env.num_classes)[1] + 16)
    if await regs.read("WD_STATE", WATCHED_PORT) >> WATCHED_CLASS & 1:
        env.scoreboard.error("the storm did not end after the recovery time with pause low")
    await env.drain()
    await env.check_drops()
    await env.check_idle_counters()

    # every measured class and port against the ideal switch, before and during the drain
    others = [port for port in range(num_ports) if port != WATCHED_PORT]
    shifts = shifts_of(env)
    port_arrivals(env, others, steady, *reference, "before the storm")
    port_arrivals(env, [*others, WATCHED_PORT], steady, start, stop, "during the drain")
    before = class_ratios(env, steady, beats, reference[0], window, "before the storm", shifts)
    before_ports = check_port_ratios(env, others, steady, reference_delivered, *reference,
                                     TARGET, "before the storm")
    ratios = class_ratios(env, steady, beats, start, window, "during the drain", shifts)
    port_ratios = check_port_ratios(env, others, steady, delivered, start, stop, TARGET,
                                    "during the watchdog drain")
    watched_ideal = ideal_bytes(steady, WATCHED_PORT, start, stop)
    watched = delivered[WATCHED_PORT] / watched_ideal if watched_ideal else 0.0
    env.log.info(
        f"watchdog drain of {len(backlog)} packets in {backlog_cells} cells, storm o_irq after "
        f"{edges} edges, {window}-cycle window with {drained} packets discarded, {left} cells "
        f"left at its end and {unfreed} "
        f"backlog cells not free, queue empty {emptied - start if emptied else None} cycles "
        f"after the storm; class ratios {({c: round(r, 4) for c, r in ratios.items()})}, "
        f"port {WATCHED_PORT} {watched:.4f}, other ports "
        f"{({p: round(r, 4) for p, r in port_ratios.items()})}; DROP_WATCHDOG {counted}, "
        f"Q_DROP_COUNT {queue_drops}; before the storm class ratios "
        f"{({c: round(r, 4) for c, r in before.items()})}, other ports "
        f"{({p: round(r, 4) for p, r in before_ports.items()})}")
    record_result(f"{name}_{num_ports}ports", {
        "backlog_packets": len(backlog), "backlog_cells": backlog_cells,
        "window_cycles": window, "storm_edges": edges, "cells_left_at_window_end": left,
        "unfreed_at_window_end": unfreed, "packets_drained_in_window": drained,
        "queue_empty_cycles": emptied - start if emptied else None,
        "class_ratios": ratios, "watched_port_ratio": watched, "port_ratios": port_ratios,
        "drop_watchdog": counted, "queue_drop_count": queue_drops, "progress": progress,
        "class_ratios_before": before, "port_ratios_before": before_ports})
    env.assert_clean()


@cocotb.test()
async def watchdog_isolation(dut):
    """A queue holding a backlog of 9,216-byte packets is drained by the watchdog while the
    other classes of its port and every other port run at line rate; each of them keeps 99%
    of the ideal switch, and every drained packet is counted once."""
    await run_isolation(dut, spread_shifts, "watchdog_isolation")


@cocotb.test()
async def watchdog_isolation_single_window(dut):
    """The same drain, with every other class of the port measured over the one window that
    opens with the storm, and over the reference window before it."""
    await run_isolation(dut, lambda env: [0.0], "watchdog_isolation_single_window")


@pytest.mark.parametrize("build", ("small", "full"))
def test_watchdog_isolation(monkeypatch, build):
    run_top_module(monkeypatch, "test_watchdog_isolation", build, "watchdog_isolation")


@pytest.mark.parametrize("build", ("small", "full"))
def test_watchdog_isolation_single_window(monkeypatch, build):
    run_top_module(monkeypatch, "test_watchdog_isolation", build,
                   "watchdog_isolation_single_window")
