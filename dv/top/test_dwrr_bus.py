from bisect import bisect_left, bisect_right

import cocotb
import pytest
from cocotb.triggers import ClockCycles

from test_admission import make_env, program
from test_priority_rate import ADMIT_LAG, OUTSTANDING
from test_shaping import SHARE_TOLERANCE, finish_shaped, roomy_profile
from tn_env import Observer, record_result, run_top_module
from traffic import BUS_BYTES

EGRESS = 1
WINDOW_BYTES = 256 * 1024
# the windows start at every packet of the first three of these
MEASURED_WINDOWS = 4
WARMUP = 2000
# packets of each class issued and not yet sent
LEVEL = 64
FEED_STEP = 8
SIZES_64 = (64, 64)
SIZES_64_128 = (64, 128)


def paused_cycles(num_ports):
    return 4000 if num_ports == 16 else 6000


def bus_64_quanta(num_classes):
    return [4096 if cls == 1 else 256 for cls in range(num_classes)]


def mixed_quanta(num_classes):
    return [(104, 1664, 624, 104)[cls] if cls < 4 else 104 for cls in range(num_classes)]


# No quantum is below 203, so that the set keeps the ratio of 1:16 for which Scheduling
# states the share bound.
def pair_quanta(num_classes):
    return [203, 3248] + [(624, 203)[index % 2] for index in range(num_classes - 2)]


class PortRecord(Observer):
    """Packets sent on the egress port in order, each with the cycle of its first beat.

    i_tx_tready is high in every cycle and a packet has no gap, so its first beat is taken
    one cycle per beat before its last.
    """

    def __init__(self, port, num_classes):
        self.port = port
        self.sent = []
        self.delivered = [0] * num_classes

    def on_egress(self, port, packet, mark, cycle):
        if port != self.port:
            return
        beats = -(-packet.size // BUS_BYTES)
        self.sent.append((cycle - beats + 1, packet))
        self.delivered[packet.tc] += 1

    def bytes_from(self, cycle):
        return sum(pkt.size for begin, pkt in self.sent if begin >= cycle)


class LevelFeed:
    """Keeps LEVEL packets of each class issued and not yet sent on the egress port, each
    class from its own ingress port.

    A source with room in its level sends back to back at the bus rate. Four or eight ports
    at the bus rate into one port would fill the buffer in about 11,000 cycles, so the
    level is held instead.
    """

    def __init__(self, env, record, sizes):
        self.env = env
        self.record = record
        self.sizes = sizes
        self.issued = [0] * env.num_classes
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        env = self.env
        while self.running:
            for cls in range(env.num_classes):
                queue = env.schedule[cls]
                while (len(queue) < 2
                       and self.issued[cls] - self.record.delivered[cls] < LEVEL):
                    size = env.rng.randint(*self.sizes)
                    env.send(env.make_packet(cls, EGRESS, size, tc=cls, start=env.cycle))
                    self.issued[cls] += 1
            await ClockCycles(env.dut.clk, FEED_STEP)

    async def stop(self):
        self.running = False
        await self.task


def window_errors(sequence, expected):
    """Worst share error of every class over the windows of WINDOW_BYTES that start at each
    packet, as (error, begin cycle of the window), and the number of windows."""
    classes = range(len(expected))
    total = [0]
    by_class = [[0] for _ in classes]
    for _, pkt in sequence:
        total.append(total[-1] + pkt.size)
        for cls in classes:
            by_class[cls].append(by_class[cls][-1] + (pkt.size if pkt.tc == cls else 0))
    worst = [(0.0, None)] * len(expected)
    windows = 0
    for first in range(len(sequence)):
        end = bisect_left(total, total[first] + WINDOW_BYTES)
        if end >= len(total):
            break
        windows += 1
        sent = total[end] - total[first]
        for cls in classes:
            error = (by_class[cls][end] - by_class[cls][first]) / sent - expected[cls]
            if abs(error) > abs(worst[cls][0]):
                worst[cls] = (error, sequence[first][0])
    return worst, windows


def least_backlog(env, record, start, stop):
    """Fewest packets of each class surely queued and not begun at any cycle of
    [start, stop).

    A packet counts as queued from ADMIT_LAG cycles after its last ingress beat until its
    first egress beat. OUTSTANDING more of a class may be selected and not yet begun, so a
    queue read empty only where this count is OUTSTANDING or fewer.
    """
    least = []
    for cls in range(env.num_classes):
        accepts = sorted(pkt.accept_cycle + ADMIT_LAG for pkt in env.scoreboard.sent.values()
                         if pkt.tc == cls and pkt.accept_cycle is not None)
        begins = [begin for begin, pkt in record.sent if pkt.tc == cls]
        checks = [start] + [begin for begin in begins if start <= begin < stop]
        least.append(min(bisect_right(accepts, cycle) - bisect_right(begins, cycle)
                         for cycle in checks))
    return least


async def dwrr_bus(dut, name, quanta_of, sizes, seed):
    """Every class of one egress port in one DWRR group, each fed by its own ingress port at
    the bus rate, with i_tx_tready high in every cycle. The classes are held by pause until
    their queues fill, and once it is released every window of 256 KB must give each class
    its quantum's part of the bytes within SHARE_TOLERANCE."""
    env, model, _ = make_env(dut, seed=seed, line_rate=False)
    num_classes = env.num_classes
    paused = paused_cycles(env.num_ports)
    target = MEASURED_WINDOWS * WINDOW_BYTES
    # twice the cycles that the bus rate needs
    limit = WARMUP + 2 * target // BUS_BYTES
    env.watchdog(paused + limit + 100000)
    await env.start()

    # scheduler of the egress port
    quanta = quanta_of(num_classes)
    weight = sum(quanta)
    expected = [quantum / weight for quantum in quanta]
    pg, q = roomy_profile(num_classes)
    await program(env, model, pg_cfg=pg, q_cfg=q)
    regs = env.regs
    for cls, quantum in enumerate(quanta):
        await regs.write("QUANTUM", quantum, port=EGRESS, entry=cls)
        await regs.write("GROUP", 0, port=EGRESS, entry=cls)
    await regs.commit()
    for cls, quantum in enumerate(quanta):
        read_back = await regs.read("QUANTUM", port=EGRESS, entry=cls)
        if read_back != quantum:
            env.scoreboard.error(f"QUANTUM of queue ({EGRESS}, {cls}) reads {read_back}, "
                                 f"written {quantum}")

    # fill behind a pause
    record = PortRecord(EGRESS, num_classes)
    env.observer = record
    for cls in range(num_classes):
        env.set_pause(EGRESS, cls, 1)
    feed = LevelFeed(env, record, sizes)
    await ClockCycles(dut.clk, paused)
    held = [await regs.read("Q_DESC", port=EGRESS, entry=cls) for cls in range(num_classes)]
    if min(held) < LEVEL // 2:
        env.scoreboard.error(f"Q_DESC of port {EGRESS} is {held} at the release, expected "
                             f"at least {LEVEL // 2} in every queue")

    # release and measure
    release = env.cycle
    for cls in range(num_classes):
        env.set_pause(EGRESS, cls, 0)
    start = release + WARMUP
    while record.bytes_from(start) < target and env.cycle < release + limit:
        await ClockCycles(dut.clk, 2000)
    stop = env.cycle
    await feed.stop()
    await ClockCycles(dut.clk, 200)
    drops = await regs.drop_counts()
    if sum(drops):
        env.scoreboard.error(f"drop counters show {env._show(drops)} after the "
                             f"measurement, expected none")

    # shares
    sequence = [(begin, pkt) for begin, pkt in record.sent if start <= begin < stop]
    measured = sum(pkt.size for _, pkt in sequence)
    worst, windows = window_errors(sequence, expected)
    least = least_backlog(env, record, start, stop)
    overall = [sum(pkt.size for _, pkt in sequence if pkt.tc == cls) / measured
               if measured else 0.0 for cls in range(num_classes)]
    rate = measured / (stop - start)
    env.log.info(f"{name}: {windows} windows, {measured} bytes in {stop - start} cycles "
                 f"({rate:.3f} per cycle); per class expected, whole run, worst window error: "
                 + ", ".join(f"{cls}: {expected[cls]:.4f} {overall[cls]:.4f} "
                             f"{worst[cls][0]:+.4f}" for cls in range(num_classes))
                 + f"; fewest queued {least}")
    if measured < target:
        env.scoreboard.error(f"port {EGRESS} sent {measured} bytes in {stop - start} cycles "
                             f"after the warm-up, {target} needed for the windows")
    empty = [cls for cls in range(num_classes) if least[cls] <= OUTSTANDING]
    if empty:
        env.scoreboard.error(f"classes {empty} of port {EGRESS} may have read empty during "
                             f"the measurement (fewest queued {least})")
    wrong = [cls for cls in range(num_classes) if abs(worst[cls][0]) > SHARE_TOLERANCE]
    if wrong:
        env.scoreboard.error(
            f"port {EGRESS} with quanta {quanta}: " + ", ".join(
                f"class {cls} took {expected[cls] + worst[cls][0]:.4f} of the window from "
                f"cycle {worst[cls][1]}, weight {expected[cls]:.4f}" for cls in wrong)
            + f", over {windows} windows of {WINDOW_BYTES} bytes, tolerance {SHARE_TOLERANCE}")

    await finish_shaped(env)
    record_result(f"{name}_{env.num_ports}ports", {
        "quanta": quanta, "windows": windows, "measured_bytes": measured,
        "bytes_per_cycle": rate, "fewest_queued": least,
        "classes": {str(cls): {"expected": expected[cls], "whole_run": overall[cls],
                               "worst_window_error": worst[cls][0]}
                    for cls in range(num_classes)},
        "worst_error": max(abs(error) for error, _ in worst)})
    env.assert_clean()


@cocotb.test()
async def dwrr_bus_64(dut):
    await dwrr_bus(dut, "dwrr_bus_64", bus_64_quanta, SIZES_64, seed=251)


@cocotb.test()
async def dwrr_bus_mixed(dut):
    await dwrr_bus(dut, "dwrr_bus_mixed", mixed_quanta, SIZES_64_128, seed=257)


@cocotb.test()
async def dwrr_bus_pair(dut):
    await dwrr_bus(dut, "dwrr_bus_pair", pair_quanta, SIZES_64_128, seed=263)


TESTS = ["dwrr_bus_64", "dwrr_bus_mixed", "dwrr_bus_pair"]


@pytest.mark.parametrize("testcase", TESTS)
def test_dwrr_bus_small(monkeypatch, testcase):
    run_top_module(monkeypatch, "test_dwrr_bus", "small", testcase)


@pytest.mark.slow
@pytest.mark.parametrize("testcase", TESTS)
def test_dwrr_bus_full(monkeypatch, testcase):
    run_top_module(monkeypatch, "test_dwrr_bus", "full", testcase)
