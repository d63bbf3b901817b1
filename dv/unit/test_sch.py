"""Unit testbench of tn_sch with simple models of tn_qm and of the egress credit returns."""

import math
import random
from collections import deque

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

import tn_runner
import watchdog

SEL_DEPTH = 2
EGR_CREDITS = 2
DRAIN_PACE = 4096
QUEUE_W = 7
DESC_W = 64
ENQ_W = 1 + QUEUE_W + DESC_W
BYTES_LSB = 20
BYTES_W = 14
BURST_W = 20
SHAPER_W = 40
SHAPERS_W = 2 * SHAPER_W
CFG_W = 19 + SHAPERS_W
LINE_BYTES_PER_CYCLE = 25e9 / 8 / 425e6
BUS_SPEED = 8 / LINE_BYTES_PER_CYCLE
GAP_BYTES = 20
WINDOW = 256 * 1024
SHARE_LIMIT = 0.02
RATE_ONE = 1 << 16
RATE_LIMIT = 0.01
BIG_BURST = 9216 + 65536


def rate_code(fraction):
    """Shaper rate field for a fraction of 25GbE line rate."""
    return round(fraction * LINE_BYTES_PER_CYCLE * RATE_ONE)


def shaper_word(rate, burst):
    return (rate << BURST_W) | burst


def value(handle):
    raw = handle.value
    if hasattr(raw, "to_unsigned"):
        return raw.to_unsigned()
    return int(raw)


class Bench:
    """Backlogged queues behind a tn_qm model and per-port egress streams that return credits."""

    def __init__(self, dut, sizes, speed=1.0, refetch=(0, 4)):
        self.dut = dut
        self.num_queues = len(dut.i_q_ready)
        self.num_ports = len(dut.i_flush)
        self.num_classes = self.num_queues // self.num_ports
        self.sizes = sizes
        self.rate = LINE_BYTES_PER_CYCLE * speed
        self.refetch = refetch
        self.group = [0] * self.num_queues
        self.quantum = [2048] * self.num_queues
        self.backlog = [0] * self.num_queues
        self.down = [(0, 0)] * self.num_queues
        self.returning = []
        self.fifo = [deque() for _ in range(self.num_ports)]
        self.busy_until = [0] * self.num_ports
        self.outstanding = [0] * self.num_ports
        self.starts = [[] for _ in range(self.num_ports)]
        self.pause = [[0] * self.num_classes for _ in range(self.num_ports)]
        self.flush = [0] * self.num_ports
        self.min_shaper = [(0, 0)] * self.num_queues
        self.max_shaper = [(0, 0)] * self.num_queues
        self.port_shaper = [(0, 0)] * self.num_ports
        self.wd_fwd = [0] * self.num_queues
        self.wd_drop = [0] * self.num_queues
        self.driven_wd = ([0] * self.num_queues, [0] * self.num_queues)
        self.pause_seen = [[0] * self.num_classes for _ in range(self.num_ports)]
        self.flush_seen = [0] * self.num_ports
        self.driven_pause = [[0] * self.num_classes for _ in range(self.num_ports)]
        self.driven_flush = [0] * self.num_ports
        # egress release credits; with release set, a drained packet at the head of its port
        # is discarded in one cycle and holds a credit for that many cycles
        self.release = None
        self.rel_credit = [EGR_CREDITS] * self.num_ports
        self.rel_returns = []
        self.credit_stalls = [0] * self.num_ports
        self.discards = [[] for _ in range(self.num_ports)]
        self.idle = [1] * self.num_ports
        self.last_drained = [-DRAIN_PACE] * self.num_ports
        self.taken_drained = [0] * self.num_ports
        self.only_drained = [0] * self.num_ports
        self.history = []
        self.prev_sel = set()
        self.selections = 0
        self.cycle = 0

    async def reset(self, budget, clock=True):
        dut = self.dut
        if clock:
            cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
            watchdog.start(dut.i_clk, budget)
        dut.i_rst_n.value = 0
        for name in ("i_pause", "i_flush", "i_q_ready", "i_q_backlog", "i_deq_desc",
                     "i_desc_taken", "i_wd_fwd", "i_wd_drop"):
            getattr(dut, name).value = 0
        dut.i_rel_credit.value = self.credit_word()
        dut.i_port_idle.value = (1 << self.num_ports) - 1
        self.write_cfg()
        await ClockCycles(dut.i_clk, 4)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def credit_word(self):
        width = (EGR_CREDITS).bit_length()
        return sum(c << (p * width) for p, c in enumerate(self.rel_credit))

    def shaped(self):
        return any(r for r, _ in self.min_shaper + self.max_shaper + self.port_shaper)

    def write_cfg(self):
        word = 0
        for q in range(self.num_queues):
            entry = (self.quantum[q] << 3) | self.group[q]
            entry = (entry << SHAPER_W) | shaper_word(*self.min_shaper[q])
            entry = (entry << SHAPER_W) | shaper_word(*self.max_shaper[q])
            word |= entry << (q * CFG_W)
        self.dut.i_sch_cfg.value = word
        self.dut.i_port_shaper.value = sum(shaper_word(*self.port_shaper[p]) << (p * SHAPER_W)
                                           for p in range(self.num_ports))

    def ready(self, q):
        start, end = self.down[q]
        return self.backlog[q] > 0 and not (start <= self.cycle < end)

    def check_selection(self, picks):
        """Check the selections shown now: the port choice against the inputs of two cycles
        ago, and the credit, pause and previous-cycle rules against those of the last cycle."""
        if len(self.history) < 2:
            assert not picks
            return
        ports = set()
        for qid in picks:
            port, cls = divmod(qid, self.num_classes)
            assert port not in ports, f"cycle {self.cycle}: two selections for port {port}"
            ports.add(port)
            for age, (ready, pause, flush, prev, credit, wd, _) in zip((2, 1), self.history):
                assert ready[qid], f"cycle {self.cycle}: queue {qid} not ready {age} cycles ago"
                assert qid not in prev, f"cycle {self.cycle}: queue {qid} selected twice in a row"
                assert flush[port] or wd[0][qid] or wd[1][qid] or not pause[port][cls], (
                    f"cycle {self.cycle}: queue {qid} paused {age} cycles ago")
            assert self.history[1][4][port] > 0, (
                f"cycle {self.cycle}: port {port} selected without a credit")
            if self.shaped():
                continue
            ready, pause, flush, prev, _, wd, room = self.history[0]
            # a drained queue needs a release credit free, and it may wait for a second one
            # while another drained selection of its port can still be granted
            tops = []
            for bound in (0, 1):
                eligible = [port * self.num_classes + c for c in range(self.num_classes)
                            if ready[port * self.num_classes + c]
                            and port * self.num_classes + c not in prev
                            and (flush[port] or wd[0][port * self.num_classes + c]
                                 or wd[1][port * self.num_classes + c] or not pause[port][c])
                            and (flush[port] or not wd[1][port * self.num_classes + c]
                                 or room[bound][port])]
                tops.append(max((self.group[q] for q in eligible), default=-1))
            assert tops[0] <= self.group[qid] <= tops[1], (
                f"cycle {self.cycle}: queue {qid} of group {self.group[qid]} "
                f"selected while groups {tops[0]} to {tops[1]} were the top eligible")

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        deq = value(dut.o_deq)
        picks = []
        for lane in range(2):
            entry = (deq >> (lane * (QUEUE_W + 1))) & ((1 << (QUEUE_W + 1)) - 1)
            if entry >> QUEUE_W:
                picks.append(entry & ((1 << QUEUE_W) - 1))
        self.check_selection(picks)

        # tn_qm model: the descriptor follows one cycle later, the head refetch takes a while
        returning = self.returning
        self.returning = []
        for qid in picks:
            assert self.backlog[qid] > 0
            self.backlog[qid] -= 1
            size = random.choice(self.sizes) if isinstance(self.sizes, list) else self.sizes(qid)
            gap = random.randint(*self.refetch)
            self.down[qid] = (self.cycle + 1, self.cycle + 1 + gap)
            self.returning.append((qid, size))
            port = qid // self.num_classes
            self.outstanding[port] += 1
            assert self.outstanding[port] <= SEL_DEPTH, f"port {port} holds too many selections"
            self.selections += 1
        word = 0
        for lane, (qid, size) in enumerate(returning):
            word |= ((1 << (ENQ_W - 1)) | (qid << DESC_W) | (size << BYTES_LSB)) << (lane * ENQ_W)
            self.fifo[qid // self.num_classes].append((qid, size))
        dut.i_deq_desc.value = word

        # egress model: take the next descriptor once the current packet is out
        for cycle, port in [r for r in self.rel_returns if r[0] <= self.cycle]:
            self.rel_credit[port] += 1
        self.rel_returns = [r for r in self.rel_returns if r[0] > self.cycle]
        taken = 0
        for port in range(self.num_ports):
            if self.fifo[port] and self.busy_until[port] <= self.cycle:
                qid, size = self.fifo[port][0]
                if self.release is not None and (self.flush[port] or self.wd_drop[qid]):
                    if not self.rel_credit[port]:
                        self.credit_stalls[port] += 1
                        continue
                    self.rel_credit[port] -= 1
                    self.rel_returns.append((self.cycle + self.release, port))
                    self.busy_until[port] = self.cycle + 1
                    self.discards[port].append((self.cycle, qid, size))
                else:
                    self.busy_until[port] = self.cycle + math.ceil((size + GAP_BYTES) / self.rate)
                    self.starts[port].append((self.cycle, qid, size))
                self.fifo[port].popleft()
                self.taken_drained[port] = self.wd_drop[qid] or self.flush[port]
                self.outstanding[port] -= 1
                taken |= 1 << port
        dut.i_desc_taken.value = taken
        dut.i_rel_credit.value = self.credit_word()

        ready_word = 0
        backlog_word = 0
        ready = [False] * self.num_queues
        for q in range(self.num_queues):
            if self.ready(q):
                ready[q] = True
                ready_word |= 1 << q
            if self.backlog[q] > 0:
                backlog_word |= 1 << q
        dut.i_q_ready.value = ready_word
        dut.i_q_backlog.value = backlog_word
        dut.i_wd_fwd.value = sum(f << q for q, f in enumerate(self.wd_fwd))
        dut.i_wd_drop.value = sum(d << q for q, d in enumerate(self.wd_drop))

        pause_word = 0
        for port in range(self.num_ports):
            for cls in range(self.num_classes):
                pause_word |= self.pause[port][cls] << (port * self.num_classes + cls)
        dut.i_pause.value = pause_word
        dut.i_flush.value = sum(f << p for p, f in enumerate(self.flush))

        # what tn_sch sees in this cycle: pause and flush registered from the last cycle
        credit = [SEL_DEPTH - self.outstanding[p] for p in range(self.num_ports)]
        for qid in picks:
            if self.wd_drop[qid] or self.flush[qid // self.num_classes]:
                self.last_drained[qid // self.num_classes] = self.cycle
        free = list(self.rel_credit)
        for qid, _ in self.returning + [entry for fifo in self.fifo for entry in fifo]:
            free[qid // self.num_classes] -= self.wd_drop[qid]
        # whether a drained queue must be and may be eligible, a few cycles of slack either way
        # for the registers on the way
        since = [self.cycle - self.last_drained[p] for p in range(self.num_ports)]
        idle = [1 if not self.fifo[p] and not self.outstanding[p]
                and self.busy_until[p] <= self.cycle else 0 for p in range(self.num_ports)]
        only = [self.taken_drained[p] for p in range(self.num_ports)]
        for qid, _ in self.returning + [entry for fifo in self.fifo for entry in fifo]:
            if not self.wd_drop[qid]:
                only[qid // self.num_classes] = 0
        room = ([free[p] >= 2 and ((idle[p] and self.idle[p]) or since[p] >= DRAIN_PACE + 3)
                 for p in range(self.num_ports)],
                [free[p] >= 1 and (idle[p] or self.idle[p] or since[p] >= DRAIN_PACE - 3
                                   or only[p] or self.only_drained[p])
                 for p in range(self.num_ports)])
        dut.i_port_idle.value = sum(b << p for p, b in enumerate(idle))
        self.idle = idle
        self.only_drained = only
        self.history = (self.history + [(ready, self.driven_pause, list(self.driven_flush),
                                         set(picks), credit, self.driven_wd, room)])[-2:]
        self.driven_pause = [list(row) for row in self.pause]
        self.driven_flush = list(self.flush)
        self.driven_wd = (list(self.wd_fwd), list(self.wd_drop))

    def wire_rate(self, port, since, queues=None, until=None):
        """Wire bytes per cycle of the packets begun on a port in a span of cycles, measured from
        the first start to the last so that the partial packets at both ends do not count."""
        until = self.cycle if until is None else until
        starts = [(c, q, size) for c, q, size in self.starts[port]
                  if since < c <= until and (queues is None or q in queues)]
        assert len(starts) >= 3, f"port {port}: only {len(starts)} packets to measure"
        wire = sum(size + GAP_BYTES for _, _, size in starts[:-1])
        return wire / (starts[-1][0] - starts[0][0])

    def queue_rate(self, qid, since, until=None):
        return self.wire_rate(qid // self.num_classes, since, [qid], until)

    def share_errors(self, port, queues):
        """Largest absolute share error of the given backlogged queues over every window."""
        starts = self.starts[port]
        weights = {q: self.quantum[q] for q in queues}
        total_weight = sum(weights.values())
        worst = 0.0
        windows = 0
        got = {q: 0 for q in queues}
        total = 0
        end = 0

        # each window is the shortest run of packets from its first one that reaches WINDOW
        for first in range(len(starts)):
            while total < WINDOW and end < len(starts):
                _, qid, size = starts[end]
                got[qid] += size
                total += size
                end += 1
            if total < WINDOW:
                break
            windows += 1
            for q in queues:
                worst = max(worst, abs(got[q] / total - weights[q] / total_weight))
            _, qid, size = starts[first]
            got[qid] -= size
            total -= size
        return worst, windows


def spread_quanta(bench):
    """Quanta of 256 to 4,096 bytes, so that every port has the ratio 1:16."""
    for port in range(bench.num_ports):
        queues = list(range(port * bench.num_classes, (port + 1) * bench.num_classes))
        random.shuffle(queues)
        for rank, qid in enumerate(queues):
            bench.quantum[qid] = [256, 4096][rank] if rank < 2 else random.randrange(256, 4097)


def backlog_all(bench):
    for q in range(bench.num_queues):
        bench.backlog[q] = 10 ** 9


SHARE_WINDOWS = 9
SHARE_PHASE_CYCLES = 600000
RANDOM_SIZES = list(range(64, 1519))


def random_quanta(count, rng):
    """Quanta of 64 to 4,096 bytes whose ratio is at most 1:16, exactly 1:16 half the time."""
    ratio = rng.choice([16, rng.uniform(1, 16)])
    low = rng.randint(64, int(4096 // ratio))
    high = int(low * ratio)
    quanta = [low, high] + [rng.randint(low, high) for _ in range(count - 2)]
    rng.shuffle(quanta)
    return quanta


def share_sets(classes, rng):
    """Weight sets of four and eight queues at both ends of the quantum range, each with the
    ratio 1:16, and a random set of each size."""
    sets = []
    for count in (8, 4):
        if count > classes:
            continue
        half = count // 2
        for top, bottom in ((4096, 256), (1024, 64)):
            sets += [(f"{top}x1+{bottom}x{count - 1}", [top] + [bottom] * (count - 1)),
                     (f"{top}x{count - 1}+{bottom}x1", [top] * (count - 1) + [bottom]),
                     (f"{top}x{half}+{bottom}x{half}", [top] * half + [bottom] * half)]
        mixed = [256, 4096, 2560, 1280, 256, 1024, 1024, 4096][:count]
        sets.append(("+".join(str(q) for q in mixed), mixed))
        sets.append((f"random{count}", random_quanta(count, rng)))
    return sets


async def share_phase(dut, configs, clock, budget, check):
    """Backlogged queues with their own weights and packet size on every port, run until
    each port has sent SHARE_WINDOWS windows. Returns the ports above the limit."""
    rng = random.Random(random.getrandbits(32))
    num_classes = len(dut.i_q_ready) // len(dut.i_flush)
    sizes = [size for _, _, size in configs]
    # A port sends at most 8 bytes per cycle, and at four times line rate a queue of short
    # packets would be asked for a packet more often than the queue manager can give one.
    speed = BUS_SPEED if any(size and size < 256 for size in sizes) else 4.0
    bench = Bench(dut, lambda qid: sizes[qid // num_classes] or random.choice(RANDOM_SIZES),
                  speed=speed)
    groups = {}
    for port, (name, quanta, _) in enumerate(configs):
        classes = rng.sample(range(num_classes), len(quanta))
        groups[port] = [port * num_classes + c for c in classes]
        for qid, quantum in zip(groups[port], quanta):
            bench.quantum[qid] = quantum
    await bench.reset(budget, clock)
    for queues in groups.values():
        for qid in queues:
            bench.backlog[qid] = 10 ** 9

    sent = [0] * len(configs)
    counted = [0] * len(configs)
    while min(sent) < SHARE_WINDOWS * WINDOW:
        assert bench.cycle < SHARE_PHASE_CYCLES, (
            f"ports sent only {[round(b / WINDOW, 1) for b in sent]} windows in {bench.cycle} "
            "cycles")
        for _ in range(1000):
            await bench.step()
        for port in groups:
            sent[port] += sum(size for _, _, size in bench.starts[port][counted[port]:])
            counted[port] = len(bench.starts[port])

    misses = []
    for port, (name, quanta, size) in enumerate(configs):
        worst, windows = bench.share_errors(port, groups[port])
        dut._log.info("%s, %s bytes: worst share error %.4f over %d windows, %.1f windows "
                      "sent in %d cycles", name, size or "64 to 1518", worst, windows,
                      sent[port] / WINDOW, bench.cycle)
        if check and worst > SHARE_LIMIT:
            misses.append(f"{name} with {size or 'random'}-byte packets: {worst:.4f}")
    return misses


async def share_family(dut, seed, sizes, sets=None, check=True):
    """Every weight set with every packet size (None for 64 to 1,518 at random), as many ports
    at a time as the bench has, a reset between the groups."""
    random.seed(seed)
    rng = random.Random(seed)
    num_ports = len(dut.i_flush)
    num_classes = len(dut.i_q_ready) // num_ports
    configs = [(name, quanta, size) for size in sizes
               for name, quanta in (sets or share_sets)(num_classes, rng)]
    phases = [configs[i:i + num_ports] for i in range(0, len(configs), num_ports)]
    budget = len(phases) * (SHARE_PHASE_CYCLES + 2000)
    misses = []
    for index, phase in enumerate(phases):
        misses += await share_phase(dut, phase, index == 0, budget, check)
    assert not misses, f"share error above {SHARE_LIMIT}: " + ", ".join(misses)


def random_sets(classes, rng):
    """Random weights for every port, half of the ports with four queues at the large end."""
    counts = [classes] * 4 if classes == 4 else [8] * 8 + [4] * 8
    return [(f"random{count}", random_quanta(count, rng)) for count in counts]


def outside_sets(classes, rng):
    sets = [("64000x1+4000x3", [64000] + [4000] * 3), ("4000x1+64000x3", [4000] + [64000] * 3),
            ("6256x1+391x3", [6256] + [391] * 3), ("6256x3+391x1", [6256] * 3 + [391])]
    if classes == 8:
        sets += [("64000x1+4000x7", [64000] + [4000] * 7),
                 ("4000x1+64000x7", [4000] + [64000] * 7), ("6256x1+391x7", [6256] + [391] * 7)]
    return sets


@cocotb.test()
async def dwrr_shares(dut):
    await share_family(dut, 21, [None], random_sets)


@cocotb.test()
async def dwrr_shares_long(dut):
    await share_family(dut, 41, [1518, 1500])


@cocotb.test()
async def dwrr_shares_mixed_sizes(dut):
    await share_family(dut, 42, [None])


@cocotb.test()
async def dwrr_shares_mid(dut):
    await share_family(dut, 43, [1024, 512, 256])


@cocotb.test()
async def dwrr_shares_128(dut):
    await share_family(dut, 44, [128, 129])


@cocotb.test()
async def dwrr_shares_64(dut):
    await share_family(dut, 45, [64])


@cocotb.test()
async def dwrr_shares_65(dut):
    await share_family(dut, 46, [65])


@cocotb.test()
async def dwrr_shares_outside(dut):
    """Quanta outside the specified range, whose shares are logged and not checked."""
    await share_family(dut, 47, [1518], outside_sets, check=False)


@cocotb.test()
async def strict_priority(dut):
    random.seed(22)
    bench = Bench(dut, list(range(64, 1519)), speed=2.0, refetch=(0, 12))
    for q in range(bench.num_queues):
        bench.group[q] = random.randrange(4)
        bench.quantum[q] = random.choice([1600, 3200, 9000])
    await bench.reset(7000)

    # queues refill seldom enough that every group is at times the top group holding a
    # packet on some port, because a lower group is served only then
    for _ in range(6000):
        for q in range(bench.num_queues):
            if bench.backlog[q] == 0 and random.random() < 0.005:
                bench.backlog[q] = random.randint(1, 20)
        await bench.step()
    served = {bench.group[qid] for port in bench.starts for _, qid, _ in port}
    assert len(served) == 4, "not every group was served"
    assert bench.selections > 300, f"only {bench.selections} selections"


@cocotb.test()
async def pause_bound(dut):
    random.seed(23)
    bench = Bench(dut, [64], speed=1.0)
    period = math.ceil((64 + GAP_BYTES) / bench.rate)
    await bench.reset(3 * period * (100 + 7 * period))
    backlog_all(bench)
    paused_cls = 1
    worst = 0
    offsets = set()
    for trial in range(3 * period):
        # raise pause a given number of cycles after a packet of port 0 began
        for _ in range(40):
            await bench.step()
        seen = len(bench.starts[0])
        while len(bench.starts[0]) == seen:
            await bench.step()
        for _ in range(trial % period):
            await bench.step()
        for port in range(bench.num_ports):
            bench.pause[port][paused_cls] = 1
        await bench.step()
        sampled = bench.cycle
        offsets.add((sampled - bench.starts[0][-1][0]) % period)
        for _ in range(6 * period):
            await bench.step()
        for port in range(bench.num_ports):
            late = [c for c, qid, _ in bench.starts[port]
                    if c > sampled and qid % bench.num_classes == paused_cls]
            others = [c for c, qid, _ in bench.starts[port]
                      if c > sampled and qid % bench.num_classes != paused_cls]
            assert len(late) <= SEL_DEPTH, (
                f"port {port}: {len(late)} packets of a paused class began after the pause was sampled")
            assert len(others) >= 4, f"port {port}: unpaused classes stalled during pause"
            worst = max(worst, len(late))
        for port in range(bench.num_ports):
            bench.pause[port][paused_cls] = 0
    assert len(offsets) == period, f"pause offsets covered {sorted(offsets)} of {period}"
    dut._log.info("at most %d packets began after pause over %d offsets", worst, len(offsets))


@cocotb.test()
async def flush_ignores_pause(dut):
    random.seed(24)
    bench = Bench(dut, list(range(64, 1519)), speed=2.0)
    await bench.reset(2200)
    backlog_all(bench)
    for port in range(bench.num_ports):
        for cls in range(bench.num_classes):
            bench.pause[port][cls] = 1
    for _ in range(20):
        await bench.step()
    mark = bench.cycle
    for _ in range(500):
        await bench.step()
    for port in range(bench.num_ports):
        assert not [c for c, _, _ in bench.starts[port] if c > mark], f"port {port} sent while paused"
    flushed = list(range(0, bench.num_ports, 2))
    for port in flushed:
        bench.flush[port] = 1
    mark = bench.cycle + 2
    for _ in range(1500):
        await bench.step()
    for port in range(bench.num_ports):
        served = {qid % bench.num_classes for c, qid, _ in bench.starts[port] if c > mark}
        if port in flushed:
            assert served == set(range(bench.num_classes)), (
                f"flushed port {port} served only classes {sorted(served)}")
        else:
            assert not served, f"paused port {port} was served without flush"


@cocotb.test()
async def lone_queue(dut):
    random.seed(25)
    bench = Bench(dut, [64], speed=50.0, refetch=(0, 0))
    await bench.reset(800)
    lone = [0, 2 * bench.num_classes - 1]
    for qid in lone:
        bench.backlog[qid] = 10 ** 9
    for _ in range(600):
        await bench.step()

    # with credits and deficit to spare, only the rule against reusing a stale ready bit
    # spaces the selections, so the queue must still be picked at least every fourth cycle
    for qid in lone:
        served = [c for port in bench.starts for c, q, _ in port if q == qid]
        assert len(served) >= 600 // 4, f"queue {qid} selected only {len(served)} times"


def rate_error(measured, fraction):
    configured = rate_code(fraction) / RATE_ONE
    return abs(measured - configured) / configured


@cocotb.test()
async def max_shaper_rates(dut):
    random.seed(26)
    bench = Bench(dut, [64, 256, 1518], speed=1.2, refetch=(0, 4))
    fractions = [0.01, 0.1, 0.37, 1.0, 0.05, 0.6, 0.25, 0.8]
    shaped = {}
    for port in range(bench.num_ports):
        qid = port * bench.num_classes + port % bench.num_classes
        shaped[qid] = fractions[port % len(fractions)]
        bench.max_shaper[qid] = (rate_code(shaped[qid]), BIG_BURST)
        bench.backlog[qid] = 10 ** 9
    await bench.reset(82000)
    for _ in range(80000):
        await bench.step()
    for qid, fraction in shaped.items():
        measured = bench.wire_rate(qid // bench.num_classes, 5000)
        error = rate_error(measured, fraction)
        dut._log.info("max shaper at %.2f of line rate: error %.4f", fraction, error)
        assert error <= RATE_LIMIT, f"queue {qid} at {fraction}: rate error {error:.4f}"


@cocotb.test()
async def port_shaper_shares(dut):
    random.seed(27)
    bench = Bench(dut, list(range(64, 1519)), speed=4.0)
    fraction = 0.5
    spread_quanta(bench)
    for port in range(bench.num_ports):
        bench.port_shaper[port] = (rate_code(fraction), BIG_BURST)
    await bench.reset(142000)
    backlog_all(bench)
    for _ in range(140000):
        await bench.step()
    for port in range(bench.num_ports):
        error = rate_error(bench.wire_rate(port, 5000), fraction)
        assert error <= RATE_LIMIT, f"port {port}: port shaper rate error {error:.4f}"
        queues = list(range(port * bench.num_classes, (port + 1) * bench.num_classes))
        worst, windows = bench.share_errors(port, queues)
        assert windows >= 100, f"port {port}: only {windows} complete windows"
        assert worst <= SHARE_LIMIT, f"port {port}: share error {worst:.4f} over {windows} windows"
        dut._log.info("port %d: rate error %.4f, worst share error %.4f over %d windows",
                      port, error, worst, windows)


@cocotb.test()
async def minimum_guarantee(dut):
    random.seed(28)
    bench = Bench(dut, list(range(64, 1519)), speed=1.0)
    fraction = 0.15
    low = {}
    for port in range(bench.num_ports):
        high = port * bench.num_classes + bench.num_classes - 1
        low[port] = port * bench.num_classes
        bench.group[high] = 3
        bench.group[low[port]] = 0
        bench.min_shaper[low[port]] = (rate_code(fraction), BIG_BURST)
        bench.backlog[high] = 10 ** 9
        bench.backlog[low[port]] = 10 ** 9
    await bench.reset(162000)
    for _ in range(160000):
        await bench.step()
    for port, qid in low.items():
        error = rate_error(bench.queue_rate(qid, 5000), fraction)
        dut._log.info("port %d: minimum rate error %.4f", port, error)
        assert error <= RATE_LIMIT, f"queue {qid}: minimum rate error {error:.4f}"


@cocotb.test()
async def shapers_together(dut):
    random.seed(29)
    bench = Bench(dut, list(range(64, 1519)), speed=1.2)
    port_fraction, max_fraction, min_fraction = 0.6, 0.2, 0.15
    roles = {}
    for port in range(bench.num_ports):
        capped, guaranteed, bulk = (port * bench.num_classes + c for c in (3, 0, 1))
        roles[port] = (capped, guaranteed, bulk)
        bench.port_shaper[port] = (rate_code(port_fraction), BIG_BURST)
        bench.group[capped], bench.group[bulk], bench.group[guaranteed] = 3, 2, 0
        bench.max_shaper[capped] = (rate_code(max_fraction), BIG_BURST)
        bench.min_shaper[guaranteed] = (rate_code(min_fraction), BIG_BURST)
        for qid in roles[port]:
            bench.backlog[qid] = 10 ** 9
    await bench.reset(102000)
    for _ in range(100000):
        await bench.step()
    line = LINE_BYTES_PER_CYCLE
    for port, (capped, guaranteed, bulk) in roles.items():
        total = bench.wire_rate(port, 5000)
        got = [bench.queue_rate(q, 5000) / line for q in (capped, guaranteed, bulk)]
        dut._log.info("port %d: total %.4f, capped %.4f, guaranteed %.4f, bulk %.4f of line",
                      port, total / line, *got)
        assert rate_error(total, port_fraction) <= RATE_LIMIT, f"port {port}: total {total / line}"
        assert rate_error(got[0] * line, max_fraction) <= RATE_LIMIT, f"port {port}: {got}"
        assert rate_error(got[1] * line, min_fraction) <= RATE_LIMIT, f"port {port}: {got}"
        rest = port_fraction - max_fraction - min_fraction
        assert abs(got[2] - rest) <= RATE_LIMIT * port_fraction, f"port {port}: {got}"


@cocotb.test()
async def shaper_reconfigured(dut):
    random.seed(30)
    bench = Bench(dut, list(range(64, 1519)), speed=1.2)
    phases = [0.3, 0.05, 0.7]
    shaped = [port * bench.num_classes + 1 for port in range(bench.num_ports)]
    for qid in shaped:
        bench.backlog[qid] = 10 ** 9
    await bench.reset(3 * 42000)
    for fraction in phases:
        for qid in shaped:
            bench.max_shaper[qid] = (rate_code(fraction), 4 * 9216)
        bench.write_cfg()
        for _ in range(10000):
            await bench.step()
        since = bench.cycle
        for _ in range(30000):
            await bench.step()
        for qid in shaped:
            error = rate_error(bench.queue_rate(qid, since, bench.cycle), fraction)
            assert error <= RATE_LIMIT, f"queue {qid} at {fraction}: rate error {error:.4f}"


@cocotb.test()
async def max_shaper_burst(dut):
    """A full bucket of one maximum packet plus 64 KB leaves at once, then the rate holds."""
    random.seed(32)
    bench = Bench(dut, [1518], speed=20.0, refetch=(0, 4))
    fraction = 0.5
    burst = BIG_BURST
    shaped = [port * bench.num_classes for port in range(bench.num_ports)]
    for qid in shaped:
        bench.max_shaper[qid] = (rate_code(fraction), burst)
    fill = math.ceil(burst * RATE_ONE / rate_code(fraction)) + 100
    await bench.reset(fill + 12000)
    for _ in range(fill):
        await bench.step()
    for qid in shaped:
        bench.backlog[qid] = 10 ** 9
    begin = bench.cycle
    for _ in range(10000):
        await bench.step()
    for span in (1000, 3000, 10000):
        allowed = burst + rate_code(fraction) * span / RATE_ONE
        for qid in shaped:
            port = qid // bench.num_classes
            sent = sum(size + GAP_BYTES for c, q, size in bench.starts[port]
                       if q == qid and begin < c <= begin + span)
            assert abs(sent - allowed) <= 2 * (1518 + GAP_BYTES), (
                f"queue {qid}: {sent} wire bytes in {span} cycles, bucket allows {allowed:.0f}")


@cocotb.test()
async def watchdog_actions(dut):
    random.seed(31)
    bench = Bench(dut, list(range(64, 1519)), speed=20.0)
    forwarded = [port * bench.num_classes + 1 for port in range(bench.num_ports)]
    drained = [port * bench.num_classes + 2 for port in range(bench.num_ports)]
    held = [port * bench.num_classes + 3 for port in range(bench.num_ports)]
    for qid in forwarded + drained + held:
        bench.max_shaper[qid] = (rate_code(0.01), 9216)
        bench.backlog[qid] = 10 ** 9
    for port in range(bench.num_ports):
        bench.port_shaper[port] = (rate_code(0.02), 9216)
        for cls in range(bench.num_classes):
            bench.pause[port][cls] = 1
    await bench.reset(8000)
    for _ in range(500):
        await bench.step()
    mark = bench.cycle
    for _ in range(1000):
        await bench.step()
    assert not [c for port in bench.starts for c, _, _ in port if c > mark], "sent while paused"

    # forward lifts pause only, while drop also lifts every shaper
    for qid in forwarded:
        bench.wd_fwd[qid] = 1
    for qid in drained:
        bench.wd_drop[qid] = 1
    mark = bench.cycle + 2
    for _ in range(6000):
        await bench.step()
    for port in range(bench.num_ports):
        counts = {q: len([c for c, qid, _ in bench.starts[port] if c > mark and qid == q])
                  for q in (forwarded[port], drained[port], held[port])}
        assert counts[held[port]] == 0, f"port {port}: paused queue served {counts}"
        assert counts[forwarded[port]] >= 1, f"port {port}: forwarded queue not served {counts}"
        # shaped at 1 to 2 % of line rate, 6,000 cycles allow a few packets only
        assert counts[forwarded[port]] <= 6, f"port {port}: forwarded queue unshaped {counts}"
        assert counts[drained[port]] >= 500, f"port {port}: drained queue held back {counts}"


@cocotb.test()
async def drain_isolation(dut):
    """A drained queue of 9,216-byte packets in the top group, whose discards hold a release
    credit for 300 cycles, never makes its port wait for a credit at its head and is paced to
    one packet per DRAIN_PACE cycles, so the other classes keep line rate. With the other
    classes idle, the drained queue is discarded two packets per credit round trip."""
    random.seed(37)
    sizes = list(range(64, 1519))
    bench = Bench(dut, lambda qid: 9216 if qid % bench.num_classes == 0 else random.choice(sizes))
    bench.release = 300
    drained = [port * bench.num_classes for port in range(bench.num_ports)]
    for qid in range(bench.num_queues):
        bench.group[qid] = 7 if qid in drained else 0
        bench.backlog[qid] = 10 ** 9
    for port in range(bench.num_ports):
        bench.pause[port][0] = 1
    await bench.reset(22000)
    for _ in range(500):
        await bench.step()

    # drained at the top priority while every other class is backlogged
    for qid in drained:
        bench.wd_drop[qid] = 1
    mark = bench.cycle + 2
    for _ in range(8000):
        await bench.step()
    others = {port: [q for q in range(port * bench.num_classes, (port + 1) * bench.num_classes)
                     if q not in drained] for port in range(bench.num_ports)}
    for port in range(bench.num_ports):
        # cycles of the egress model spent on the other classes, whole cycles per packet
        starts = [(c, size) for c, q, size in bench.starts[port] if c > mark and q in others[port]]
        busy = sum(math.ceil((size + GAP_BYTES) / bench.rate) for _, size in starts[:-1])
        share = busy / (starts[-1][0] - starts[0][0])
        count = len([c for c, _, _ in bench.discards[port] if c > mark])
        dut._log.info("port %d: other classes busy %.4f of the cycles, %d discards", port, share,
                      count)
        assert bench.credit_stalls[port] == 0, (
            f"port {port}: a drained packet waited {bench.credit_stalls[port]} cycles for a credit")
        assert share >= 0.99, f"port {port}: other classes busy {share:.4f} of the cycles"
        # one drained selection per DRAIN_PACE cycles while the port is busy
        assert 1 <= count <= 8000 // DRAIN_PACE + 1, f"port {port}: {count} discards"

    # the other classes empty: credits used as soon as they come back
    # A queue is left one packet rather than none, because a selection made on its ready
    # bit of the last two cycles may still be shown and must find a packet.
    for port in range(bench.num_ports):
        for qid in others[port]:
            bench.backlog[qid] = min(bench.backlog[qid], 1)
    for _ in range(1000):
        await bench.step()
    mark = bench.cycle
    for _ in range(6000):
        await bench.step()
    for port in range(bench.num_ports):
        times = [c for c, _, _ in bench.discards[port] if c > mark]
        assert bench.credit_stalls[port] == 0, f"port {port}: a drained packet waited for a credit"
        assert len(times) >= 2 * 6000 // 310, f"port {port}: only {len(times)} discards"
        dut._log.info("port %d: %d discards in 6,000 cycles with the other classes idle", port,
                      len(times))


@cocotb.test()
async def bucket_exact(dut):
    """Token counts of the bucket array against the sweep rule, cycle by cycle, with charges
    on the swept port and outside it, rate and burst changes in the cycle of a charge, bursts
    cut below the tokens, and shapers turned on and off. The byte carried from the fraction
    is the rate's fraction compared with the bit-reversed count of passes."""
    rng = random.Random(33)
    ports = len(dut.i_charge)
    queues = len(dut.o_min_credit)
    classes = queues // ports
    slots = 2 * classes + 1
    sweep_sh = (ports - 1).bit_length()
    frac_w = 16 - sweep_sh
    token_w = BURST_W + 2
    class_w = (classes - 1).bit_length()
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    watchdog.start(dut.i_clk, 25000)
    dut.i_rst_n.value = 0
    for name in ("i_min_cfg", "i_max_cfg", "i_port_cfg", "i_charge", "i_charge_class",
                 "i_charge_min", "i_charge_bytes"):
        getattr(dut, name).value = 0
    await ClockCycles(dut.i_clk, 3)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    tokens = [[0] * slots for _ in range(ports)]
    on = [[False] * slots for _ in range(ports)]
    cfg = [[(0, 0)] * slots for _ in range(ports)]
    sweep = 0
    passes = 0
    changes = 0
    swept_charges = 0
    for n in range(20000):
        word = value(dut.tokens_r)
        credit, max_debt, port_debt = (value(dut.o_min_credit), value(dut.o_max_debt),
                                       value(dut.o_port_debt))
        for p in range(ports):
            for s in range(slots):
                got = (word >> ((p * slots + s) * token_w)) & ((1 << token_w) - 1)
                got -= (got >> (token_w - 1)) << token_w
                assert got == tokens[p][s], (
                    f"cycle {n}: port {p} slot {s} tokens {got}, expected {tokens[p][s]}")
            for c in range(classes):
                q = p * classes + c
                assert (credit >> q) & 1 == int(on[p][c] and tokens[p][c] > 0), (
                    f"cycle {n}: minimum credit of queue {q}")
                assert (max_debt >> q) & 1 == int(on[p][classes + c]
                                                   and tokens[p][classes + c] < 0), (
                    f"cycle {n}: maximum debt of queue {q}")
            assert (port_debt >> p) & 1 == int(on[p][-1] and tokens[p][-1] < 0), (
                f"cycle {n}: port debt of port {p}")

        if rng.random() < 0.1:
            p, s = rng.randrange(ports), rng.randrange(slots)
            rate = rng.choice([0, rng.randrange(1, 1 << 20), rate_code(rng.random())])
            burst = rng.choice([9216 + 200, rng.randrange(0, 1 << 20),
                                max(tokens[p][s] - 100, 0)])
            cfg[p][s] = (rate, burst)
            changes += 1

        # a charge only where no bucket it applies to is in debt, as the scheduler does
        charges = []
        for p in range(ports):
            cls, minimum = rng.randrange(classes), rng.random() < 0.5
            hit = [s for s in (cls if minimum else None, classes + cls, slots - 1)
                   if s is not None and on[p][s]]
            if rng.random() < 0.3 and all(tokens[p][s] >= 0 for s in hit):
                charges.append((p, cls, minimum, rng.randrange(64, 9217) + GAP_BYTES, hit))
        dut.i_min_cfg.value = sum(shaper_word(*cfg[q // classes][q % classes]) << (q * SHAPER_W)
                                  for q in range(queues))
        dut.i_max_cfg.value = sum(
            shaper_word(*cfg[q // classes][classes + q % classes]) << (q * SHAPER_W)
            for q in range(queues))
        dut.i_port_cfg.value = sum(shaper_word(*cfg[p][-1]) << (p * SHAPER_W)
                                   for p in range(ports))
        dut.i_charge.value = sum(1 << p for p, *_ in charges)
        dut.i_charge_class.value = sum(cls << (p * class_w) for p, cls, *_ in charges)
        dut.i_charge_min.value = sum(int(minimum) << p for p, _, minimum, *_ in charges)
        dut.i_charge_bytes.value = sum(size << (p * (BYTES_W + 1)) for p, _, _, size, _ in charges)

        charged = {(p, s): size for p, _, _, size, hit in charges for s in hit}
        threshold = int(f"{passes % (1 << frac_w):0{frac_w}b}"[::-1], 2)
        for p in range(ports):
            for s in range(slots):
                charge = charged.get((p, s), 0)
                rate, burst = cfg[p][s]
                if p == sweep:
                    swept_charges += charge > 0
                    if rate:
                        carry = (rate & ((1 << frac_w) - 1)) > threshold
                        total = tokens[p][s] + (rate >> frac_w) + carry - charge
                        tokens[p][s] = min(total, burst)
                    else:
                        tokens[p][s] = burst
                    on[p][s] = rate != 0
                else:
                    tokens[p][s] -= charge
        sweep = (sweep + 1) % ports
        passes += sweep == 0
        await FallingEdge(dut.i_clk)
    assert swept_charges > 100, f"only {swept_charges} charges on the swept port"
    dut._log.info("%d configuration changes and %d charges on the swept port checked", changes,
                  swept_charges)


@cocotb.test()
async def lone_queue_refetch(dut):
    """One backlogged queue per port, whose ready bit stays low for the seven-cycle head read
    after every dequeue, is never selected on the ready bit of the cycle that dequeued it, also
    when a credit comes back in the cycle of its grant."""
    random.seed(29)
    bench = Bench(dut, list(range(64, 129)), speed=1.0, refetch=(7, 7))
    await bench.reset(4500)
    for port in range(bench.num_ports):
        bench.backlog[port * bench.num_classes + port % bench.num_classes] = 10 ** 9
    for _ in range(4000):
        await bench.step()

    # check_selection holds every selection against the ready bits of the two cycles before
    dut._log.info("%d selections", bench.selections)
    assert bench.selections > 100 * bench.num_ports, f"only {bench.selections} selections"


async def priority_after_pause(dut, seed, sizes, speed, high_groups, high_count, low_count,
                               hold):
    """Every class of every port paused while a queue of a higher group and a group-0 queue
    fill, then released in one cycle for good. Returns the bench and the two queues of each
    port, once every high queue has been served."""
    random.seed(seed)
    bench = Bench(dut, sizes, speed=speed, refetch=(0, 7))
    queues = {}
    for port in range(bench.num_ports):
        high = port * bench.num_classes + port % bench.num_classes
        low = port * bench.num_classes + (port + 1) % bench.num_classes
        bench.group[high] = high_groups[port % len(high_groups)]
        bench.group[low] = 0
        queues[port] = (high, low)
        bench.pause[port] = [1] * bench.num_classes
    await bench.reset(hold + 20000)
    for high, low in queues.values():
        bench.backlog[high] = high_count
        bench.backlog[low] = low_count
    for _ in range(hold):
        await bench.step()
    assert not any(bench.starts), "sent while paused"

    for port in range(bench.num_ports):
        bench.pause[port] = [0] * bench.num_classes
    while any(bench.backlog[high] for high, _ in queues.values()):
        assert bench.cycle < hold + 15000, "high queues not emptied"
        await bench.step()
    for _ in range(400):
        await bench.step()
    return bench, queues


def check_high_first(bench, queues, high_count):
    for port, (high, low) in queues.items():
        order = "".join("H" if q == high else "L" for _, q, _ in bench.starts[port])
        assert order.count("H") == high_count, f"port {port}: sent {order}"
        assert order.startswith("H" * high_count), (
            f"port {port}: group {bench.group[high]} over group 0 sent {order[:24]}")
    return order


@cocotb.test()
async def pause_release_priority(dut):
    """With both queues backlogged after the pause, no group-0 selection is made while the
    higher queue holds a packet, also in the cycles in which its head is being read again."""
    bench, queues = await priority_after_pause(dut, 38, RANDOM_SIZES, 20.0, range(1, 8), 40,
                                           10 ** 9, 400)
    check_high_first(bench, queues, 40)
    dut._log.info("%d selections, every high queue served first", bench.selections)


@cocotb.test()
async def pause_release_order(dut):
    """Four 1,000-byte packets in a group-7 queue and four in a group-0 queue, released from
    pause together, leave as H H H H L L L L on every port."""
    bench, queues = await priority_after_pause(dut, 39, [1000], 1.0, [7], 4, 4, 100)
    for _ in range(1000):
        await bench.step()
    order = check_high_first(bench, queues, 4)
    assert all(len(bench.starts[port]) == 8 for port in queues), "not every packet sent"
    dut._log.info("every port sent %s", order)


SMALL = {"NUM_PORTS": 4, "NUM_CLASSES": 4}
LARGE = {"NUM_PORTS": 16, "NUM_CLASSES": 8}


TESTS = ["dwrr_shares", "dwrr_shares_long", "dwrr_shares_mixed_sizes", "dwrr_shares_mid",
         "dwrr_shares_128", "dwrr_shares_64", "dwrr_shares_65", "dwrr_shares_outside",
         "pause_release_priority", "pause_release_order", "strict_priority", "pause_bound",
         "flush_ignores_pause", "lone_queue",
         "max_shaper_rates", "port_shaper_shares", "minimum_guarantee", "shapers_together",
         "shaper_reconfigured", "max_shaper_burst", "watchdog_actions", "lone_queue_refetch",
         "drain_isolation"]


# the long shaper measurements and the short-packet shares run at 4 ports in make test and
# at 16 ports in make measure
LARGE_IN_MEASURE = ("max_shaper_rates", "port_shaper_shares", "minimum_guarantee",
                    "shapers_together", "shaper_reconfigured", "dwrr_shares_128",
                    "dwrr_shares_64", "dwrr_shares_65")
SCH_RUNS = [pytest.param(name, params, testcase, id=f"{name}-params{index}-{testcase}",
                         marks=[pytest.mark.measure] if name == "large"
                         and testcase in LARGE_IN_MEASURE else [])
            for index, (name, params) in enumerate((("small", SMALL), ("large", LARGE)))
            for testcase in TESTS]


@pytest.mark.parametrize("name,params,testcase", SCH_RUNS)
def test_sch(name, params, testcase):
    sources = [tn_runner.RTL / f for f in ("tn_pkg.sv", "tn_arb.sv", "tn_sch_bucket.sv",
                                           "tn_sch.sv")]
    tn_runner.run("tn_sch", sources, "test_sch", f"qmsch/sch_{name}", parameters=params,
                  testcase=testcase, test_name=testcase,
                  test_dirs=[tn_runner.ROOT / "dv" / "unit"])


def test_sch_bucket():
    sources = [tn_runner.RTL / f for f in ("tn_pkg.sv", "tn_sch_bucket.sv")]
    tn_runner.run("tn_sch_bucket", sources, "test_sch", "qmsch/sch_bucket", parameters=SMALL,
                  testcase="bucket_exact", test_dirs=[tn_runner.ROOT / "dv" / "unit"])
