"""Unit testbench of tn_wd against a cycle model written from the PFC watchdog rules."""

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

import structs
import tn_runner
import watchdog

TIME_MAX = (1 << 16) - 1
CLASS_CFG = [("enable", 1), ("drop", 1), ("time_limit", 16), ("recovery", 16)]


def value(handle):
    raw = handle.value
    if hasattr(raw, "to_unsigned"):
        return raw.to_unsigned()
    return int(raw)


class Model:
    """Storm state of every queue, with the timer and recovery count kept per queue and
    brought up to date once per sweep, advanced once per clock edge from that cycle's inputs."""

    def __init__(self, num_ports, num_classes):
        self.num_ports = num_ports
        self.num_classes = num_classes
        num_queues = num_ports * num_classes
        self.num_queues = num_queues
        self.stamp_mod = 1 << num_queues.bit_length()
        self.count = 0
        self.ticks = 0
        self.sweep = 0
        self.visit = None
        self.timer = [0] * num_queues
        self.calm = [0] * num_queues
        self.stamp = [0] * num_queues
        self.broken = [True] * num_queues
        self.action = [None] * num_queues
        self.storm_evt = [0] * num_queues
        self.restore_evt = [0] * num_queues

    def step(self, prescale, cfg, pause, backlog, flush):
        tick = self.count >= prescale
        counting = []
        stuck = []
        for q in range(self.num_queues):
            port, cls = divmod(q, self.num_classes)
            paused = pause[port][cls]
            stuck.append(bool(cfg[cls]["enable"] and paused and backlog[q] and not flush[port]))
            counting.append(not paused if self.action[q] is not None else stuck[q])
        self.storm_evt = [0] * self.num_queues
        self.restore_evt = [0] * self.num_queues
        enter = leave = None
        q = self.visit
        if q is not None:
            # the visited queue's count is extended only over an unbroken condition
            conf = cfg[q % self.num_classes]
            storm = self.action[q] is not None
            held = not self.broken[q] and counting[q]
            elapsed = (self.ticks - self.stamp[q]) % self.stamp_mod
            base = self.calm[q] if storm else self.timer[q]
            count = min(base + elapsed, TIME_MAX) if held else 0
            if not storm and stuck[q] and count >= conf["time_limit"]:
                enter = q
            if storm and counting[q] and count >= conf["recovery"]:
                leave = q
            self.timer[q] = 0 if storm else count
            self.calm[q] = count if storm else 0
            self.stamp[q] = self.ticks
        for r in range(self.num_queues):
            conf = cfg[r % self.num_classes]
            left = self.action[r] is not None and (not conf["enable"] or leave == r)
            if enter == r:
                self.action[r] = "drop" if conf["drop"] else "fwd"
                self.storm_evt[r] = 1
            elif left:
                self.action[r] = None
                self.restore_evt[r] = 1
            self.broken[r] = ((self.broken[r] and r != q) or not counting[r] or enter == r
                              or left)
        self.count = 0 if tick else self.count + 1
        self.ticks = (self.ticks + tick) % self.stamp_mod
        self.visit = self.sweep
        self.sweep = (self.sweep + 1) % self.num_queues

    def outputs(self):
        drop = sum(1 << q for q, a in enumerate(self.action) if a == "drop")
        fwd = sum(1 << q for q, a in enumerate(self.action) if a == "fwd")
        storm = sum(e << q for q, e in enumerate(self.storm_evt))
        restore = sum(e << q for q, e in enumerate(self.restore_evt))
        return drop, fwd, storm, restore


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.num_queues = len(dut.i_q_backlog)
        self.num_ports = len(dut.i_flush)
        self.num_classes = self.num_queues // self.num_ports
        self.model = Model(self.num_ports, self.num_classes)
        self.prescale = 0
        self.cfg = [dict(enable=0, drop=0, time_limit=0, recovery=0)
                    for _ in range(self.num_classes)]
        self.pause = [[0] * self.num_classes for _ in range(self.num_ports)]
        self.backlog = [0] * self.num_queues
        self.flush = [0] * self.num_ports
        self.cycle = 0
        self.rises = []
        self.falls = []
        self.last = (0, 0)

    async def reset(self, budget):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        watchdog.start(dut.i_clk, budget)
        dut.i_rst_n.value = 0
        self.drive()
        await ClockCycles(dut.i_clk, 4)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.drive()
        self.model.step(self.prescale, self.cfg, self.pause, self.backlog, self.flush)

    def drive(self):
        dut = self.dut
        dut.i_wd_prescale.value = self.prescale
        dut.i_wd_cfg.value = structs.pack_lanes(CLASS_CFG, self.cfg)
        dut.i_pause.value = sum(self.pause[p][c] << (p * self.num_classes + c)
                                for p in range(self.num_ports) for c in range(self.num_classes))
        dut.i_q_backlog.value = sum(b << q for q, b in enumerate(self.backlog))
        dut.i_flush.value = sum(f << p for p, f in enumerate(self.flush))

    async def step(self):
        """Check the outputs after one more edge, then present the next cycle's inputs."""
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        seen = (value(dut.o_wd_drop), value(dut.o_wd_fwd), value(dut.o_wd_storm_evt),
                value(dut.o_wd_restore_evt))
        expected = self.model.outputs()
        names = ("o_wd_drop", "o_wd_fwd", "o_wd_storm_evt", "o_wd_restore_evt")
        for name, got, want in zip(names, seen, expected):
            assert got == want, f"cycle {self.cycle}: {name} {got:#x}, model {want:#x}"
        storm = seen[0] | seen[1]
        before = self.last[0] | self.last[1]
        for q in range(self.num_queues):
            if storm >> q & 1 and not before >> q & 1:
                self.rises.append((self.cycle, q, "drop" if seen[0] >> q & 1 else "fwd"))
            if before >> q & 1 and not storm >> q & 1:
                self.falls.append((self.cycle, q))
        self.last = seen
        self.drive()
        self.model.step(self.prescale, self.cfg, self.pause, self.backlog, self.flush)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def storm(self, q):
        return self.model.action[q]


def window(start, limit, prescale, num_queues):
    """Cycles in which a storm may first be seen when the condition holds from start on,
    as the specification gives them."""
    if limit == 0:
        return start + 1, start + num_queues
    return (start + (limit - 1) * (prescale + 1) + 2,
            start + limit * (prescale + 1) + 2 * num_queues - 1)


@cocotb.test()
async def storm_window(dut):
    """A class paused forever with traffic trips inside the window, with either action."""
    random.seed(41)
    bench = Bench(dut)
    await bench.reset(40000)
    for trial in range(24):
        prescale = random.choice([0, 1, 3, 7, 12])
        limit = random.choice([0, 1, 2, 5, 9])
        port = random.randrange(bench.num_ports)
        cls = random.randrange(bench.num_classes)
        q = port * bench.num_classes + cls
        bench.prescale = prescale
        bench.cfg[cls] = dict(enable=1, drop=trial % 2, time_limit=limit, recovery=0)
        bench.backlog[q] = 1
        await bench.run(random.randrange(1, 2 * bench.num_queues))
        bench.rises.clear()
        bench.pause[port][cls] = 1
        start = bench.cycle + 1
        first, last = window(start, limit, prescale, bench.num_queues)
        await bench.run(last - start + 4)
        assert len(bench.rises) == 1, f"trial {trial}: storms {bench.rises}"
        cycle, qid, action = bench.rises[0]
        assert qid == q and first <= cycle <= last, (
            f"trial {trial}: storm of queue {qid} in cycle {cycle}, window {first}..{last}")
        assert action == ("drop" if trial % 2 else "fwd")
        bench.pause[port][cls] = 0
        bench.backlog[q] = 0
        await bench.run(bench.num_queues + 2)
        assert bench.storm(q) is None, f"trial {trial}: no restore after pause cleared"
        bench.cfg[cls] = dict(enable=0, drop=0, time_limit=0, recovery=0)


@cocotb.test()
async def restore_on_xon(dut):
    """The storm ends after the recovery time without pause, and a new pause restarts it."""
    random.seed(42)
    bench = Bench(dut)
    await bench.reset(20000)
    bench.prescale = 4
    port, cls = bench.num_ports - 1, 1
    q = port * bench.num_classes + cls
    bench.cfg[cls] = dict(enable=1, drop=1, time_limit=3, recovery=6)
    bench.backlog[q] = 1
    bench.pause[port][cls] = 1
    await bench.run(40 + 2 * bench.num_queues)
    assert bench.storm(q) == "drop"

    # a short gap in pause is not enough
    bench.pause[port][cls] = 0
    await bench.run(12)
    bench.pause[port][cls] = 1
    await bench.run(40)
    assert bench.storm(q) == "drop" and not bench.falls

    bench.pause[port][cls] = 0
    xon = bench.cycle + 1
    first, last = window(xon, 6, bench.prescale, bench.num_queues)
    await bench.run(last - xon + 4)
    assert len(bench.falls) == 1, f"restores {bench.falls}"
    cycle, qid = bench.falls[0]
    assert qid == q and first <= cycle <= last, f"restore in cycle {cycle}, window {first}..{last}"


@cocotb.test()
async def pause_clears_in_time(dut):
    """A pause held for the time limit never trips, one held to the window's end always
    does, at every phase of the sweep; the cycle model decides the lengths between."""
    bench = Bench(dut)
    await bench.reset(60000)
    bench.prescale = 0
    port, cls = 0, 0
    q = 0
    limit = 20
    longest = limit + 2 * bench.num_queues - 1
    bench.cfg[cls] = dict(enable=1, drop=1, time_limit=limit, recovery=0)
    bench.backlog[q] = 1
    for offset in range(0, bench.num_queues, max(1, bench.num_queues // 16)):
        for hold, trips in ((limit, False), (limit + 1 + offset, None), (longest, True)):
            bench.rises.clear()
            await bench.run(offset % 7)
            bench.pause[port][cls] = 1
            start = bench.cycle + 1
            await bench.run(hold)
            bench.pause[port][cls] = 0
            await bench.run(bench.num_queues + 2)
            assert trips is None or bool(bench.rises) == trips, (
                f"pause held {hold} cycles: storms {bench.rises}")
            if bench.rises:
                first, last = window(start, limit, 0, bench.num_queues)
                assert first <= bench.rises[0][0] <= min(last, start + hold), (
                    f"storm in cycle {bench.rises[0][0]}, window {first}..{last}")
            assert bench.storm(q) is None
    bench.cfg[cls]["enable"] = 0
    await bench.run(3)


@cocotb.test()
async def neighbours_and_flush(dut):
    """Only the stuck queue trips, a flushed port does not time, and an empty queue does not."""
    bench = Bench(dut)
    await bench.reset(20000)
    bench.prescale = 2
    for cls in range(bench.num_classes):
        bench.cfg[cls] = dict(enable=1, drop=cls % 2, time_limit=4, recovery=2)
    stuck = 1 * bench.num_classes + 2
    empty = 1 * bench.num_classes + 3
    bench.backlog[stuck] = 1
    bench.backlog[2 * bench.num_classes + 2] = 1
    bench.pause[1][2] = 1
    bench.pause[1][3] = 1
    bench.pause[2][2] = 1
    bench.flush[2] = 1
    await bench.run(200 + 2 * bench.num_queues)
    assert [q for _, q, _ in bench.rises] == [stuck], f"storms {bench.rises}"
    assert bench.storm(empty) is None

    # a flush stops the timer but not a storm
    bench.flush[1] = 1
    await bench.run(50)
    assert bench.storm(stuck) is not None
    bench.flush[2] = 0
    await bench.run(50 + 2 * bench.num_queues)
    assert bench.storm(2 * bench.num_classes + 2) is not None


@cocotb.test()
async def prescaler_range(dut):
    """Microsecond ticks and a prescaler changed while timers run."""
    bench = Bench(dut)
    await bench.reset(30000)
    port, cls = 1, bench.num_classes - 1
    q = port * bench.num_classes + cls
    bench.cfg[cls] = dict(enable=1, drop=0, time_limit=3, recovery=1)
    bench.backlog[q] = 1
    bench.prescale = 424
    bench.pause[port][cls] = 1
    start = bench.cycle + 1
    first, last = window(start, 3, 424, bench.num_queues)
    await bench.run(last - start + 4)
    assert len(bench.rises) == 1 and first <= bench.rises[0][0] <= last, (
        f"storms {bench.rises}, window {first}..{last}")
    bench.pause[port][cls] = 0
    await bench.run(2 * 425 + 2 * bench.num_queues + 4)
    assert bench.falls, "no restore"
    bench.pause[port][cls] = 1
    await bench.run(300)
    bench.prescale = 5
    await bench.run(200)


@cocotb.test()
async def random_inputs(dut):
    """Random pause, backlog, flush and settings, checked against the model in every cycle."""
    random.seed(43)
    bench = Bench(dut)
    await bench.reset(40000)
    for _ in range(300):
        if random.random() < 0.3:
            bench.prescale = random.choice([0, 1, 2, 5])
        for cls in range(bench.num_classes):
            if random.random() < 0.2:
                bench.cfg[cls] = dict(enable=int(random.random() < 0.8),
                                      drop=random.randrange(2),
                                      time_limit=random.choice([0, 1, 3, 8]),
                                      recovery=random.choice([0, 1, 4]))
        for _ in range(random.randrange(20, 150)):
            for port in range(bench.num_ports):
                if random.random() < 0.01:
                    bench.flush[port] ^= 1
                for cls in range(bench.num_classes):
                    if random.random() < 0.05:
                        bench.pause[port][cls] ^= 1
            for q in range(bench.num_queues):
                if random.random() < 0.03:
                    bench.backlog[q] ^= 1
            await bench.step()
    assert len(bench.rises) > 50 and len(bench.falls) > 50, (
        f"{len(bench.rises)} storms and {len(bench.falls)} restores")


SMALL = {"NUM_PORTS": 4, "NUM_CLASSES": 4}
LARGE = {"NUM_PORTS": 16, "NUM_CLASSES": 8}


@pytest.mark.parametrize("name,params", [("small", SMALL), ("large", LARGE)])
def test_wd(name, params):
    sources = [tn_runner.RTL / f for f in ("tn_pkg.sv", "tn_ram_1r1w.sv", "tn_wd.sv")]
    tn_runner.run("tn_wd", sources, "test_wd", f"wd/wd_{name}", parameters=params,
                  test_dirs=[tn_runner.ROOT / "dv" / "unit"])


async def first_change(bench, q, want, cycles):
    """Clock without the cycle model and give the first cycle in which the storm state of q
    reads want, or None."""
    dut = bench.dut
    seen = None
    for _ in range(cycles):
        await FallingEdge(dut.i_clk)
        bench.cycle += 1
        storm = (value(dut.o_wd_drop) | value(dut.o_wd_fwd)) >> q & 1
        if seen is None and storm == want:
            seen = bench.cycle
    return seen


@cocotb.test()
async def timer_saturates(dut):
    """A time limit and a recovery at the top of the range are reached only through the
    saturating add, at prescale 0."""
    bench = Bench(dut)
    await bench.reset(2 * TIME_MAX + 8 * bench.num_queues + 200)
    port, cls = bench.num_ports - 1, bench.num_classes - 1
    q = port * bench.num_classes + cls
    bench.cfg[cls] = dict(enable=1, drop=1, time_limit=TIME_MAX, recovery=TIME_MAX)
    bench.backlog[q] = 1
    await bench.run(2 * bench.num_queues)

    # the model steps once per cycle in Python, too slow for 2 x 65,536 cycles
    async def hold_pause(level, what):
        bench.pause[port][cls] = level
        start = bench.cycle + 1
        bench.drive()
        first, last = window(start, TIME_MAX, 0, bench.num_queues)
        seen = await first_change(bench, q, level, last - bench.cycle + 4)
        assert seen is not None and first <= seen <= last, (
            f"{what} in cycle {seen}, window {first}..{last}")

    await hold_pause(1, "storm")
    assert value(dut.o_wd_drop) == 1 << q and value(dut.o_wd_fwd) == 0
    await hold_pause(0, "restore")
