"""Long random run over every feature at once, checked for conservation after a drain."""

import bisect
import os
from collections import Counter, defaultdict, namedtuple

import cocotb
import pytest
from cocotb.triggers import ClockCycles, RisingEdge

import traffic
from flush_backlog import RecordProbe
from model.tn_model import (
    PAUSE_BOUND,
    PEND_DEPTH,
    cells_of,
    headroom_cells,
    min_burst,
    rate_code,
    watchdog_safe_length,
    watchdog_window,
)
from regs import (DROP_NAMES, DROP_REASONS, IRQ_BITS, NUM_DROP_REASONS, WD_CTRL_DROP,
                  WD_CTRL_ENABLE)
from tn_env import Env, record_result

DROP = DROP_REASONS
COPY_REASONS = (DROP["DROP_QUEUE_CELLS"], DROP["DROP_QUEUE_DESC"], DROP["DROP_FLUSH"],
                DROP["DROP_WATCHDOG"])

# every class and priority group takes the kind of its index modulo four
CONGESTED, LOSSLESS, SHAPED, PRIORITY = range(4)
STORM_CLASS = LOSSLESS
# ECN mark thresholds in cells, the strict-priority class at the reset value
MARK_CELLS = {CONGESTED: 24, LOSSLESS: 64, SHAPED: 48, PRIORITY: 0xFFFF}

HOT_PORT = 0
FLUSH_PORT = 1
STORM_PORT = 2

# The partner stops a lossless packet as soon as it sees o_xoff and lets at most the packet on
# the wire finish, so the headroom formula applies with no cable and no response time.
HEADROOM = headroom_cells(0, 0)
# one maximum packet fits in the minimum of a lossless group
LOSSLESS_MIN = 80

# each round has a storm, a flush and a burst of short packets
ROUNDS = 3
ROUND_LENGTH = {4: 30000, 16: 20000}
LOAD = {4: 0.75, 16: 0.5}
# a shared pool well below the buffer, so that the lossy limits are reached
SHARED_SIZE = {4: 1536, 16: 4096}
# descriptors left to lossy packets, so that the bursts reach the pool limit
LOSSY_DESC = {4: 400, 16: 7000}
MULTICAST_SHARE = {4: 0.3, 16: 0.2}
HOT_SHARE = 0.2
BAD_SHARE = 0.03
SIZES = traffic.SizeDist(mix=((51, 1), (60, 2), (64, 8), (65, 2), (128, 2), (129, 4),
                              (256, 2), (576, 3), (1024, 1), (1518, 3), (4096, 1),
                              (9216, 1)))

# random pause episodes stay below the watchdog's safe length
WD_PRESCALE = 99
WD_TIME = 30
WD_RECOVERY = 5
PAUSE_LONGEST = 1500
PAUSE_EVERY = 150
PAUSE_REST = 300

STORM_AT = 2000
STORM_HOLD = 3000
FLUSH_AT = 0.45
BURST_AT = 0.75
BURST_LENGTH = 1500
BURST_SIZES = traffic.SizeDist(mix=((60, 1), (64, 4), (65, 1)))
FLUSH_PAUSE = 1200
FLUSH_ALL_PAUSE = 4000
FLUSH_HOLD = 600
FLUSH_BUDGET = 30000
BACKLOG_FILL = 700
BACKLOG_SIZE = 128
CHAIN_LEAD = 300
FLUSH_HOLD_ALL = 3000
DRAIN_BUDGET = 200000
POLL = 100

# dense WD_STATE reads start this long before a window opens
STATE_LEAD = 64
# WD_STATE may show a change up to two edges late, as the counters do
STATE_LAG = 2
# the last cell is granted within 17 cycles of the last beat and charged within 5 of its
# grant, and the packet is decided once it is written
DECISION_BOUND = 17 + 5
# a dequeue reaches the counts of a decision up to two cycles late
DEQUEUE_LAG = 2

PEND_RESERVE = 768
PEND_XOFF = 8
PEND_XON = 4
DESC_XOFF = 128
DESC_XON = 64


FlushWindow = namedtuple("FlushWindow", "paused began done ending ended")


def kind(index):
    return index % 4


class Plan:
    """The soak's configuration, derived from the build."""

    def __init__(self, env, flush_all=False):
        self.num_ports = env.num_ports
        self.num_classes = env.num_classes
        self.num_cells = env.num_cells
        self.num_groups = env.params["NUM_GROUPS"]
        self.lossless_classes = [c for c in range(self.num_classes) if kind(c) == LOSSLESS]
        self.multicast_classes = [c for c in range(self.num_classes)
                                  if kind(c) in (LOSSLESS, PRIORITY)]
        pg_min = {CONGESTED: 8, LOSSLESS: LOSSLESS_MIN, SHAPED: 16, PRIORITY: 16}
        reserved = self.num_ports * sum(pg_min[kind(g)] + (HEADROOM if kind(g) == LOSSLESS else 0)
                                        for g in range(self.num_classes))
        self.shared_size = min(SHARED_SIZE[self.num_ports],
                               self.num_cells - reserved - 72 * self.num_ports)
        # descriptors that each lossless group can hold before XOFF, with one broadcast
        # packet in flight on each side of it
        lossless_need = (self.num_ports * len(self.lossless_classes)
                         * (DESC_XOFF + 2 * self.num_ports) + 256)
        self.desc_reserve = max(lossless_need, self.num_cells - self.num_ports * self.num_classes
                                - LOSSY_DESC[self.num_ports])
        self.storm_queue = STORM_PORT * self.num_classes + STORM_CLASS
        self.flush_all = flush_all
        self.flush_ports = set(range(self.num_ports)) if flush_all else {FLUSH_PORT}
        self.flush_windows = []
        # from the pause of the stormed queue to the end of its storm
        self.storm_windows = []
        self.pend_used_max = 0
        safe = watchdog_safe_length(WD_TIME, WD_PRESCALE)
        assert PAUSE_LONGEST + PAUSE_EVERY < safe and FLUSH_PAUSE + 4 * POLL < safe


async def configure(env, plan):
    regs = env.regs
    num_ports, num_classes = plan.num_ports, plan.num_classes
    for profile in range(8):
        sort = kind(profile)
        pg = {
            CONGESTED: dict(PG_LOSSLESS=0, PG_MIN=8, PG_ALPHA=0),
            LOSSLESS: dict(PG_LOSSLESS=1, PG_MIN=LOSSLESS_MIN, PG_HEADROOM=HEADROOM, PG_XOFF=32,
                           PG_XON=8, PG_ALPHA=6, PG_DESC_XOFF=DESC_XOFF, PG_DESC_XON=DESC_XON,
                           PEND_XOFF=PEND_XOFF, PEND_XON=PEND_XON),
            SHAPED: dict(PG_LOSSLESS=0, PG_MIN=16, PG_ALPHA=7),
            PRIORITY: dict(PG_LOSSLESS=0, PG_MIN=16, PG_ALPHA=8),
        }[sort]
        q = {
            CONGESTED: dict(Q_LOSSLESS=0, Q_MIN=16, Q_ALPHA_GREEN=2, Q_ALPHA_YELLOW=1,
                            Q_ALPHA_RED=0, Q_DESC_MIN=8, Q_DESC_ALPHA=3),
            LOSSLESS: dict(Q_LOSSLESS=1),
            SHAPED: dict(Q_LOSSLESS=0, Q_MIN=32, Q_ALPHA_GREEN=6, Q_ALPHA_YELLOW=5,
                         Q_ALPHA_RED=4, Q_DESC_MIN=4, Q_DESC_ALPHA=0),
            PRIORITY: dict(Q_LOSSLESS=0, Q_MIN=0xFFFF, Q_DESC_MIN=0xFFFF),
        }[sort]
        q["Q_MARK"] = MARK_CELLS[sort]
        for name, value in {**pg, **q}.items():
            await regs.write(name, value, profile)
    await regs.write("SHARED_SIZE", plan.shared_size)
    await regs.write("DESC_RESERVE", plan.desc_reserve)
    await regs.write("PEND_RESERVE", PEND_RESERVE)

    # strict priority for the minimum-rate class, DWRR with unequal quanta below it
    max_rate = rate_code(5e9)
    min_rate = rate_code(2e9)
    cap_rate = rate_code(10e9)
    for port in range(num_ports):
        for cls in range(num_classes):
            sort = kind(cls)
            group = {PRIORITY: 2, LOSSLESS: 1}.get(sort, 0)
            await regs.write("GROUP", group, port=port, entry=cls)
            await regs.write("QUANTUM", 1536 * (1 + cls % 3), port=port, entry=cls)
            if sort == SHAPED and port % 2 == 0:
                await regs.write("MAX_RATE", max_rate, port=port, entry=cls)
                await regs.write("MAX_BURST", min_burst(max_rate, num_ports), port=port,
                                 entry=cls)
            # the strict-priority class is capped, so that it cannot starve the lossless one
            if sort == PRIORITY:
                await regs.write("MIN_RATE", min_rate, port=port, entry=cls)
                await regs.write("MIN_BURST", min_burst(min_rate, num_ports), port=port,
                                 entry=cls)
                await regs.write("MAX_RATE", cap_rate, port=port, entry=cls)
                await regs.write("MAX_BURST", min_burst(cap_rate, num_ports), port=port,
                                 entry=cls)
    port_rate = rate_code(20e9)
    await regs.write("PORT_RATE", port_rate, num_ports - 1)
    await regs.write("PORT_BURST", min_burst(port_rate, num_ports), num_ports - 1)

    await regs.write("WD_PRESCALE", WD_PRESCALE)
    await regs.write("WD_TIME", WD_TIME, STORM_CLASS)
    await regs.write("WD_RECOVERY", WD_RECOVERY, STORM_CLASS)
    await regs.write("WD_CTRL", WD_CTRL_ENABLE | WD_CTRL_DROP, STORM_CLASS)
    await regs.commit()


async def write_groups(env, plan):
    """One group of every size from one port to broadcast, chosen in inverse proportion to
    its size, and a few groups that hold the flushed port."""
    rng = env.rng
    num_ports = plan.num_ports
    groups = []
    for size in range(1, num_ports + 1):
        ports = sorted(rng.sample(range(num_ports), size))
        groups.append((size, ports))
    flushed = []
    for size in (2, 3, num_ports):
        others = [port for port in range(num_ports) if port != FLUSH_PORT]
        ports = sorted([FLUSH_PORT] + rng.sample(others, size - 1))
        flushed.append((len(groups) + len(flushed) + 1, ports))
    table = {}
    for index, (_, ports) in enumerate(groups, start=1):
        table[index] = ports
    for index, ports in flushed:
        table[index] = ports
    plan.pair_groups = []
    for port in range(num_ports):
        index = len(table) + 1
        table[index] = sorted((port, (port + 1) % num_ports))
        plan.pair_groups.append(index)
    for index, ports in table.items():
        await env.write_group(index, sum(1 << port for port in ports))
    plan.groups = [index for index in range(1, num_ports + 1)]
    plan.group_weights = [1.0 / len(table[index]) for index in plan.groups]
    plan.flush_groups = [index for index, _ in flushed]
    # never written, and out of range where the build has fewer than 4,096 groups
    plan.bad_groups = [len(table) + 7]
    if plan.num_groups < 4096:
        plan.bad_groups.append(plan.num_groups + 44)


class Traffic:
    """Per-port senders. A lossless packet is only started while o_xoff of its group is low,
    so that at most the packet being sent follows an XOFF."""

    def __init__(self, env, plan, stop):
        self.env = env
        self.plan = plan
        self.stop = stop
        self.rng = env.rng
        self.next_start = [0.0] * plan.num_ports
        self.packets = []
        self.held_back = 0
        self.storm_feed = False
        self.flush_feed = False
        self.burst = False
        self.chain_feed = False

    def draw(self, port):
        rng = self.rng
        plan = self.plan
        num_ports, num_classes = plan.num_ports, plan.num_classes
        spec = dict(size=SIZES.draw(rng), tc=rng.randrange(num_classes),
                    color=rng.randrange(4), ecn=rng.random() < 0.5, error=False,
                    mcast=False, dest=0, group=0)
        # Lossy and lossless groups stay apart. A lossy group sending to a lossless class
        # could take the descriptor reserve, and lossy packets of a lossless group would hold
        # its XOFF while they wait in lossy queues.
        same = [group for group in range(num_classes)
                if (kind(group) == LOSSLESS) == (kind(spec["tc"]) == LOSSLESS)]
        spec["pg"] = spec["tc"] if rng.random() < 0.8 else rng.choice(same)
        roll = rng.random()
        if self.burst and roll < 0.75:
            spec.update(mcast=True, group=num_ports, size=BURST_SIZES.draw(rng))
        elif self.burst:
            # short packets into a shaped queue reach its descriptor limit before its cells
            spec.update(dest=HOT_PORT, tc=SHAPED, pg=SHAPED, size=BURST_SIZES.draw(rng))
        elif self.flush_feed and plan.flush_all and roll < 0.5:
            group = num_ports if roll < 0.1 else rng.choice(plan.pair_groups)
            spec.update(mcast=True, group=group, size=BURST_SIZES.draw(rng))
        elif self.chain_feed:
            spec.update(size=traffic.MAX_PKT_BYTES, error=True, pg=PRIORITY,
                        dest=rng.randrange(num_ports))
            return spec
        elif self.storm_feed and roll < 0.1:
            spec.update(dest=STORM_PORT, tc=STORM_CLASS, pg=STORM_CLASS)
        elif self.flush_feed and roll < 0.2:
            spec.update(mcast=True, group=rng.choice(plan.flush_groups))
        elif roll < 0.2 + MULTICAST_SHARE[num_ports]:
            spec.update(mcast=True,
                        group=rng.choices(plan.groups, plan.group_weights)[0])
        elif roll < 0.2 + MULTICAST_SHARE[num_ports] + HOT_SHARE:
            # the hot spot is lossy, so that PFC does not spread it to every lossless group
            spec.update(dest=HOT_PORT, tc=CONGESTED, pg=CONGESTED)
        else:
            spec["dest"] = rng.randrange(num_ports)

        # errored, oversized and misdirected packets go through a lossless group, which is
        # never doomed, so that their drop reason is known
        if rng.random() < BAD_SHARE:
            spec["pg"] = LOSSLESS
            bad = rng.randrange(4)
            if bad == 0:
                spec["error"] = True
            elif bad == 1:
                spec["size"] = rng.choice((9217, 9300, 10000))
            elif bad == 2:
                spec.update(mcast=False, dest=rng.randrange(num_ports, 256))
            else:
                spec.update(mcast=True, group=rng.choice(plan.bad_groups))
        if spec["mcast"] and spec["tc"] not in plan.multicast_classes:
            spec["tc"] = rng.choice(plan.multicast_classes)
            if kind(spec["tc"]) == LOSSLESS:
                spec["pg"] = spec["tc"]
        return spec

    def make(self, port, spec, now):
        env = self.env
        if spec["mcast"]:
            pkt = env.make_multicast(port, spec["group"], size=spec["size"], tc=spec["tc"],
                                     pg=spec["pg"], color=spec["color"], ecn=spec["ecn"],
                                     error=spec["error"], start=now)
        else:
            pkt = env.make_packet(port, spec["dest"], spec["size"], tc=spec["tc"],
                                  pg=spec["pg"], color=spec["color"], ecn=spec["ecn"],
                                  error=spec["error"], start=now)
        return pkt

    def blocked(self, port, spec, xoff):
        pg = spec["pg"]
        return kind(pg) == LOSSLESS and xoff >> (port * self.plan.num_classes + pg) & 1

    async def run(self):
        env = self.env
        plan = self.plan
        dut = env.dut
        self.next_start = [float(env.cycle)] * plan.num_ports
        # a lossless packet held back by o_xoff waits while lossy packets pass it
        waiting = [None] * plan.num_ports
        while env.cycle < self.stop:
            await RisingEdge(dut.clk)
            now = env.cycle
            xoff = int(dut.xoff_all.value)
            for port in range(plan.num_ports):
                if now < self.next_start[port] or not env.sources[port].idle():
                    continue
                if waiting[port] is not None and not self.blocked(port, waiting[port], xoff):
                    spec, waiting[port] = waiting[port], None
                else:
                    spec = self.draw(port)
                    if self.blocked(port, spec, xoff):
                        if waiting[port] is None:
                            waiting[port] = spec
                            self.held_back += 1
                        continue
                pkt = self.make(port, spec, now)
                env.launch(pkt)
                self.packets.append(pkt)
                full_rate = self.burst or (self.flush_feed and plan.flush_all)
                load = 1.0 if full_rate else LOAD[plan.num_ports]
                gap = traffic.wire_cycles(min(pkt.size, 10000))
                self.next_start[port] = now + gap * self.rng.uniform(1.0, 2.0 / load - 1.0)


class Pauses:
    """Random pause episodes on every egress port and class, shorter than the watchdog's
    safe length; ports and queues that a phase holds are left alone."""

    def __init__(self, env, plan):
        self.env = env
        self.plan = plan
        self.ends = {}
        self.reserved_ports = set()
        self.reserved_queues = {(STORM_PORT, STORM_CLASS)}
        self.running = True
        self.episodes = 0

    async def run(self):
        env = self.env
        rng = env.rng
        plan = self.plan
        while True:
            await ClockCycles(env.dut.clk, PAUSE_EVERY)
            if not self.running:
                break
            now = env.cycle
            # a queue rests for a while after its episode, so that two episodes never join
            for key, end in list(self.ends.items()):
                if now >= end + PAUSE_REST:
                    del self.ends[key]
                elif now >= end and key[0] not in self.reserved_ports:
                    env.set_pause(*key, 0)
            key = (rng.randrange(plan.num_ports), rng.randrange(plan.num_classes))
            if key in self.ends or key[0] in self.reserved_ports or key in self.reserved_queues:
                continue
            length = rng.randrange(100, PAUSE_LONGEST)
            self.ends[key] = now + length
            self.episodes += 1
            env.set_pause(*key, 1)

    def release_port(self, port):
        """Hand a port over to a phase with every class low."""
        self.reserved_ports.add(port)
        for cls in range(self.plan.num_classes):
            self.ends.pop((port, cls), None)
            if (port, cls) not in self.reserved_queues:
                self.env.set_pause(port, cls, 0)

    def stop(self):
        self.running = False
        for key in list(self.ends):
            if key[0] not in self.reserved_ports:
                self.env.set_pause(*key, 0)
        self.ends.clear()


async def poll_state(env, level, until):
    """Read WD_STATE of the stormed queue back to back until it shows level. Returns the start
    of the last read before that and the end of the read that showed it."""
    before = None
    while env.cycle < until:
        begun = env.cycle
        if (await env.regs.read("WD_STATE", STORM_PORT) >> STORM_CLASS & 1) == level:
            return before, env.cycle
        before = begun
    return before, None


async def storm_phase(env, plan, traffic_gen, facts, start):
    """Pause the storm queue until the watchdog drains it, keep it paused a while, then
    let it recover."""
    regs = env.regs
    num_queues = plan.num_ports * plan.num_classes
    await ClockCycles(env.dut.clk, max(1, start - env.cycle))
    traffic_gen.storm_feed = True
    env.set_pause(STORM_PORT, STORM_CLASS, 1)
    paused = env.cycle
    earliest = watchdog_window(paused, WD_TIME, WD_PRESCALE, num_queues)[0]
    budget = watchdog_window(0, WD_TIME, WD_PRESCALE, num_queues)[1] + 4000

    # More copies than pause lets begin keep the queue backlogged from the time they reach
    # it, and an empty pending queue shows that they have, which bounds the start of the
    # condition from above.
    backlogged = appended = None
    queued = 0
    while env.cycle < earliest - STATE_LEAD:
        await ClockCycles(env.dut.clk, min(POLL, max(1, earliest - STATE_LEAD - env.cycle)))
        value = await regs.read("Q_DESC", port=STORM_PORT, entry=STORM_CLASS)
        queued = max(queued, value)
        if backlogged is None and value > PAUSE_BOUND:
            backlogged = env.cycle
        elif backlogged is not None and appended is None and not await read_pend_used(env, plan):
            appended = env.cycle
    before, entered = await poll_state(env, 1, paused + budget)
    facts["storm_queued"] = queued
    if entered is None:
        env.scoreboard.error(f"queue ({STORM_PORT}, {STORM_CLASS}) paused for {budget} cycles "
                             f"never entered the storm state, holding at most {queued} packets")
    await ClockCycles(env.dut.clk, STORM_HOLD)
    traffic_gen.storm_feed = False
    env.set_pause(STORM_PORT, STORM_CLASS, 0)
    released = env.cycle
    first = watchdog_window(released, WD_RECOVERY, WD_PRESCALE, num_queues)[0]
    budget = watchdog_window(0, WD_RECOVERY, WD_PRESCALE, num_queues)[1] + 2000
    await ClockCycles(env.dut.clk, max(1, first - STATE_LEAD - env.cycle))
    still, left = await poll_state(env, 0, released + budget)
    if left is None:
        env.scoreboard.error(f"the storm on ({STORM_PORT}, {STORM_CLASS}) did not end "
                             f"{budget} cycles after pause fell")
    plan.storm_windows.append((paused, left if left is not None else env.cycle))
    facts.update(storm_paused=paused, storm_backlogged=backlogged, storm_appended=appended,
                 storm_entry_before=before,
                 storm_entered=entered, storm_released=released, storm_restore_before=still,
                 storm_left=left)


async def flush_phase(env, plan, traffic_gen, pauses, facts, start):
    """Pause every class of the flushed ports so that multicast copies queue behind them,
    flush them under traffic, and end the flush while traffic still runs."""
    regs = env.regs
    ports = sorted(plan.flush_ports)
    mask = sum(1 << port for port in ports)
    await ClockCycles(env.dut.clk, max(1, start - env.cycle))
    for port in ports:
        pauses.release_port(port)
    traffic_gen.flush_feed = True
    traffic_gen.chain_feed = plan.flush_all
    # with every port flushed the storm class is left running, so that the backlog can
    # build for longer than the watchdog's safe length
    held = [cls for cls in range(plan.num_classes)
            if not plan.flush_all or cls != STORM_CLASS]
    for port in ports:
        for cls in held:
            env.set_pause(port, cls, 1)
    paused = env.cycle
    await ClockCycles(env.dut.clk, FLUSH_ALL_PAUSE if plan.flush_all else FLUSH_PAUSE)
    queued = 0
    for port in ports:
        for cls in range(plan.num_classes):
            queued += await regs.read("Q_DESC", port=port, entry=cls)
    shared = sum(shared_copies(env, port, paused) for port in ports)
    await regs.write("FLUSH", mask)
    began = env.cycle
    done = None
    while env.cycle < began + FLUSH_BUDGET:
        if await regs.read("FLUSH_DONE") & mask == mask:
            done = env.cycle
            break
        await ClockCycles(env.dut.clk, POLL)
    if done is None:
        env.scoreboard.error(f"FLUSH_DONE of ports {ports} not set {FLUSH_BUDGET} cycles "
                             f"into the flush")
    await ClockCycles(env.dut.clk, FLUSH_HOLD)
    traffic_gen.flush_feed = False
    traffic_gen.chain_feed = False
    ending = env.cycle
    await regs.write("FLUSH", 0)
    ended = env.cycle
    plan.flush_windows.append(FlushWindow(paused, began, done, ending, ended))
    for port in ports:
        for cls in held:
            env.set_pause(port, cls, 0)
        pauses.reserved_ports.discard(port)
    if not queued:
        env.scoreboard.error(f"ports {ports} held no packet when their flush began")
    if not shared:
        env.scoreboard.error(f"no multicast copy for ports {ports} shared its cells with "
                             f"a copy of another port when the flush began")
    facts.update(flush_queued=queued, flush_shared=shared, flush_began=began,
                 flush_done=(done - began) if done else None, flush_ended=ended)


async def read_pend_used(env, plan):
    value = await env.regs.read("PEND_USED")
    plan.pend_used_max = max(plan.pend_used_max, value)
    return value


async def check_pend_watermark(env, plan):
    watermark = await env.regs.read("PEND_WATERMARK")
    if not plan.pend_used_max <= watermark <= PEND_DEPTH:
        env.scoreboard.error(f"PEND_WATERMARK is {watermark}, PEND_USED was read as "
                             f"{plan.pend_used_max} and the pending queue has {PEND_DEPTH} "
                             f"entries")
    return watermark


async def burst_phase(env, plan, traffic_gen, facts, start):
    """Short broadcast packets back to back on every port, which fill the pending queue
    and the descriptor limits."""
    await ClockCycles(env.dut.clk, max(1, start - env.cycle))
    traffic_gen.burst = True
    began = env.cycle
    highest = 0
    while env.cycle < began + BURST_LENGTH:
        highest = max(highest, await read_pend_used(env, plan))
        await check_pend_watermark(env, plan)
        await ClockCycles(env.dut.clk, POLL)
    traffic_gen.burst = False
    facts.update(burst_began=began, burst_pend_used=highest)


async def run_round(env, plan, traffic_gen, pauses, begin):
    length = ROUND_LENGTH[plan.num_ports]
    facts = {}
    tasks = [cocotb.start_soon(storm_phase(env, plan, traffic_gen, facts, begin + STORM_AT)),
             cocotb.start_soon(flush_phase(env, plan, traffic_gen, pauses, facts,
                                           begin + int(FLUSH_AT * length))),
             cocotb.start_soon(burst_phase(env, plan, traffic_gen, facts,
                                           begin + int(BURST_AT * length)))]
    for task in tasks:
        await task
    return facts


def check_storms(env, plan, packets, rounds):
    """Storm entry and end of every round against the windows of the watchdog settings."""
    error = env.scoreboard.error
    num_queues = plan.num_ports * plan.num_classes
    queue = (STORM_PORT, STORM_CLASS)
    arrivals = sorted((pkt.accept_cycle, min(cycle for _, cycle, _ in pkt.delivered))
                      for pkt in packets
                      if pkt.mcast and pkt.delivered and pkt.accept_cycle is not None)
    accepted = [accept for accept, _ in arrivals]
    for index, facts in enumerate(rounds, start=1):
        paused, backlogged = facts["storm_paused"], facts["storm_backlogged"]
        before, entered = facts["storm_entry_before"], facts["storm_entered"]

        # Pending entries are appended in admission order, so every copy decided before the
        # backlog was read had also reached its queue when a later multicast packet first left.
        later = arrivals[bisect.bisect_right(accepted, backlogged or 0):]
        appended = [facts["storm_appended"]] if facts["storm_appended"] else []
        appended += [min(sent for _, sent in later)] if later else []
        if backlogged is None or not appended:
            error(f"round {index}: queue {queue} held no more than {PAUSE_BOUND} copies before "
                  f"its window opened, so the latest storm entry is not known")
        else:
            start = max(paused + 1, min(appended))
            low = watchdog_window(paused, WD_TIME, WD_PRESCALE, num_queues)[0]
            high = watchdog_window(start, WD_TIME, WD_PRESCALE, num_queues)[1]
            facts.update(storm_condition_by=start, storm_entry_window=(low, high))
            if entered is not None and entered < low:
                error(f"round {index}: queue {queue} paused at cycle {paused} showed the storm "
                      f"by cycle {entered}, before its window opens at {low}")
            if before is not None and before - STATE_LAG >= high:
                error(f"round {index}: queue {queue} backlogged and paused from cycle {start} "
                      f"had no storm at cycle {before - STATE_LAG}, after its window closed at "
                      f"{high}")

        released, still, left = (facts["storm_released"], facts["storm_restore_before"],
                                 facts["storm_left"])
        low = watchdog_window(released, WD_RECOVERY, WD_PRESCALE, num_queues)[0]
        high = watchdog_window(released + 1, WD_RECOVERY, WD_PRESCALE, num_queues)[1]
        facts["storm_restore_window"] = (low, high)
        if left is not None and left < low:
            error(f"round {index}: the storm of queue {queue} was gone by cycle {left}, before "
                  f"its recovery window opens at {low}")
        if still is not None and still - STATE_LAG >= high:
            error(f"round {index}: the storm of queue {queue} still showed at cycle "
                  f"{still - STATE_LAG}, after its recovery window closed at {high}")

        # copies decided while the storm showed are dropped at admission
        if entered is None or still is None:
            continue
        for pkt in packets:
            if (pkt.tc != STORM_CLASS or pkt.accept_cycle is None
                    or not entered <= pkt.accept_cycle
                    or pkt.accept_cycle + DECISION_BOUND > still - STATE_LAG):
                continue
            for port, cycle, _ in pkt.delivered:
                if port == STORM_PORT:
                    error(f"round {index}: packet {pkt.key} taken at cycle {pkt.accept_cycle} "
                          f"during the storm of queue {queue} left at cycle {cycle}")


def check_flush_leaks(env, plan, packets):
    """Nothing leaves a flushed port once its flush is done, and nothing decided during the
    flush leaves it at all."""
    for index, window in enumerate(plan.flush_windows, start=1):
        done = window.done if window.done is not None else window.ending
        for pkt in packets:
            if pkt.accept_cycle is None:
                continue
            for port, cycle, _ in pkt.delivered:
                if port not in plan.flush_ports or not window.began < cycle < window.ending:
                    continue
                if cycle > done or pkt.accept_cycle >= window.began:
                    error = env.scoreboard.error
                    error(f"flush {index}: packet {pkt.key} taken at cycle {pkt.accept_cycle} "
                          f"left flushed port {port} at cycle {cycle}, the flush began at "
                          f"{window.began} and was done by {window.done}")


def suffix_sums(values, weights, queries):
    """For each query (first, limit), the weight of the items from index first on whose value
    is at most limit."""
    ranks = sorted(set(values))
    tree = [0] * (len(ranks) + 1)
    answers = [0] * len(queries)
    order = sorted(range(len(queries)), key=lambda index: -queries[index][0])
    item = len(values)
    for index in order:
        first, limit = queries[index]
        while item > first:
            item -= 1
            position = bisect.bisect_left(ranks, values[item]) + 1
            while position <= len(ranks):
                tree[position] += weights[item]
                position += position & -position
        position = bisect.bisect_right(ranks, limit)
        total = 0
        while position > 0:
            total += tree[position]
            position -= position & -position
        answers[index] = total
    return answers


def check_marks(env, plan, ledger, packets):
    """ECN marks of the copies that left against bounds on their queue's cells at the decision.

    The mark depends on the queue's cell count at the decision, which the egress monitor
    cannot see, so the rule of the specification is checked through two bounds on that count.
    A copy that may have been decided first and may not yet have been dequeued can count
    (upper bound). A copy that was surely decided first and surely not yet dequeued must count
    (lower bound): it was taken at ingress more than DECISION_BOUND cycles earlier, and it
    began after the decision, behind a packet of its port that ended after DECISION_BOUND,
    but is not one of the PAUSE_BOUND packets of its class that can be selected before they
    begin. The lower bound is left out where a flush or the storm may change the selection.
    """
    error = env.scoreboard.error
    num_classes = plan.num_classes
    left = defaultdict(list)
    lost = defaultdict(list)
    for pkt in packets:
        if pkt.accept_cycle is None or pkt.expect_drop:
            continue
        cells = cells_of(pkt.size)
        delivered = set()
        for port, cycle, mark in pkt.delivered:
            delivered.add(port)
            left[port].append((cycle, pkt, cells, mark))
        for port in set(pkt.destinations) - delivered:
            queue = port * num_classes + pkt.tc
            until = ledger.discarded_by(queue, pkt.accept_cycle)
            if until is not None:
                lost[queue].append((pkt.accept_cycle, until, cells))

    queues = defaultdict(list)
    for port, copies in left.items():
        copies.sort(key=lambda copy: copy[0])
        previous = -1
        for cycle, pkt, cells, mark in copies:
            queues[port * num_classes + pkt.tc].append((cycle, previous, pkt, cells, mark))
            previous = cycle

    checked = bounded = 0
    # how close the bounds came to the threshold, over marked and unmarked copies
    closest = {True: None, False: None}
    for queue, copies in sorted(queues.items()):
        port, cls = divmod(queue, num_classes)
        threshold = MARK_CELLS[kind(cls)]
        ends = [copy[0] for copy in copies]
        previous = [copy[1] for copy in copies]
        accepts = [copy[2].accept_cycle for copy in copies]
        weights = [copy[3] for copy in copies]
        upper_queries = []
        lower_queries = []
        for cycle, _, pkt, cells, _ in copies:
            accept = pkt.accept_cycle
            upper_queries.append((bisect.bisect_left(ends, accept - DEQUEUE_LAG),
                                  accept + DECISION_BOUND))
            first = bisect.bisect_left(previous, accept + DECISION_BOUND) + PAUSE_BOUND
            lower_queries.append((min(first, len(copies)), accept - DECISION_BOUND - 1))
        uppers = suffix_sums(accepts, weights, upper_queries)
        lowers = suffix_sums(accepts, weights, lower_queries)
        windows = [(window.began, window.ended) for window in plan.flush_windows
                   if port in plan.flush_ports]
        if queue == plan.storm_queue:
            windows += plan.storm_windows
        for (cycle, _, pkt, cells, mark), upper, lower in zip(copies, uppers, lowers):
            if not pkt.ecn:
                continue
            accept = pkt.accept_cycle
            upper += sum(weight for taken, until, weight in lost[queue]
                         if taken <= accept + DECISION_BOUND and until >= accept - DEQUEUE_LAG)
            upper -= cells
            if any(begin <= accept + DECISION_BOUND and accept <= end for begin, end in windows):
                lower = 0
            else:
                bounded += 1
            checked += 1
            margin = upper - threshold if mark else threshold - 1 - lower
            if closest[mark] is None or margin < closest[mark]:
                closest[mark] = margin
            if mark and upper < threshold:
                error(f"packet {pkt.key} left port {port} marked, but queue ({port}, {cls}) "
                      f"held at most {upper} cells at its decision, below its mark threshold "
                      f"of {threshold}")
            elif not mark and lower >= threshold:
                error(f"packet {pkt.key} left port {port} unmarked, but queue ({port}, {cls}) "
                      f"held at least {lower} cells at its decision, at or above its mark "
                      f"threshold of {threshold}")
    return dict(marks_checked=checked, marks_lower_bounded=bounded,
                mark_upper_margin=closest[True], unmarked_lower_margin=closest[False])


def shared_copies(env, port, since):
    """Multicast packets taken at ingress since a cycle, with a copy for port not yet
    delivered and a copy for another port."""
    count = 0
    for pkt in env.scoreboard.sent.values():
        if (not pkt.mcast or pkt.expect_drop or pkt.accept_cycle is None
                or pkt.accept_cycle < since or len(pkt.copies) < 2):
            continue
        delivered = {egress for egress, _, _ in pkt.delivered}
        if port in pkt.copies and port not in delivered:
            count += 1
    return count


class Ledger:
    """What the test saw of every packet, sorted the way the counters count it.

    Multicast packets use only classes whose queues never drop, so a copy of one can only be
    discarded at a flushed port or a stormed queue, and a multicast packet lost at any other
    port was dropped whole.
    """

    def __init__(self, plan):
        self.plan = plan
        self.num_queues = plan.num_ports * plan.num_classes
        self.unicast = Counter()
        self.partial = Counter()
        self.copy_level = Counter()
        self.maybe = Counter()
        self.whole = 0
        self.either = []
        self.known = Counter()
        self.doomable = Counter()
        self.known_unicast = 0
        self.bad_unicast = 0
        self.known_multicast = 0
        self.flush_missing = 0
        self.flush_protected = 0
        self.storm_missing = 0
        self.storm_protected = 0
        # copies for the stormed queue while its port was flushed can go either way
        self.either_missing = 0
        self.either_protected = 0
        self.marks = Counter()
        # ECN-capable copies lost where a flush or the storm may have discarded them marked
        self.lost_ecn = Counter()
        self.copies = 0
        self.delivered = 0
        self.shared_flushed = 0

    def queue(self, port, tc):
        return port * self.plan.num_classes + tc

    def exposed(self, queue):
        return queue // self.plan.num_classes in self.plan.flush_ports \
            or queue == self.plan.storm_queue

    def discarded_by(self, queue, accept):
        """The cycle by which a flush or the storm has discarded a copy for queue taken at
        ingress at cycle accept, or None where neither can. A copy that was still queued when
        a flush or storm began is gone when it ends."""
        plan = self.plan
        ends = []
        if queue // plan.num_classes in plan.flush_ports:
            ends += [window.ended for window in plan.flush_windows if accept <= window.ended][:1]
        if queue == plan.storm_queue:
            ends += [left for _, left in plan.storm_windows if accept <= left][:1]
        return max(ends) if ends else None

    def add(self, env, pkt):
        plan = self.plan
        delivered = {port for port, _, _ in pkt.delivered}
        wanted = set(pkt.destinations) if pkt.mcast or pkt.dest < plan.num_ports else set()
        for port, _, mark in pkt.delivered:
            self.delivered += 1
            if mark:
                if not pkt.ecn:
                    env.scoreboard.error(f"packet {pkt.key} left port {port} marked, but it "
                                         f"is not ECN-capable")
                self.marks[self.queue(port, pkt.tc)] += 1
        if pkt.accept_cycle is None:
            env.scoreboard.error(f"packet {pkt.key} was never taken at ingress")
            return
        if pkt.expect_drop:
            # a lossy group can doom an errored or oversized packet first
            if kind(pkt.pg) == LOSSLESS:
                self.known[pkt.expect_drop] += 1
            else:
                self.doomable[pkt.expect_drop] += 1
            if delivered:
                env.scoreboard.error(f"packet {pkt.key} should have been dropped as "
                                     f"{DROP_NAMES[pkt.expect_drop]} but left on "
                                     f"{sorted(delivered)}")
            if pkt.mcast:
                self.known_multicast += 1
            elif pkt.dest < plan.num_ports:
                self.known_unicast += 1
                self.unicast[self.queue(pkt.dest, pkt.tc)] += 1
            else:
                self.bad_unicast += 1
            return
        self.copies += len(wanted)
        missing = wanted - delivered
        protected = kind(pkt.pg) == LOSSLESS and kind(pkt.tc) == LOSSLESS
        for port in missing:
            queue = self.queue(port, pkt.tc)
            flushed = port in plan.flush_ports
            if flushed and queue == plan.storm_queue:
                self.either_missing += 1
                self.either_protected += protected
            elif flushed:
                self.flush_missing += 1
                self.flush_protected += protected
            elif queue == plan.storm_queue:
                self.storm_missing += 1
                self.storm_protected += protected
            if pkt.ecn and self.discarded_by(queue, pkt.accept_cycle) is not None:
                self.lost_ecn[queue] += 1
            if protected and self.discarded_by(queue, pkt.accept_cycle) is None:
                env.scoreboard.error(f"lossless packet {pkt.key} ({pkt.size} bytes, class "
                                     f"{pkt.tc}, group {pkt.pg}) taken at cycle "
                                     f"{pkt.accept_cycle} never left port {port}, and no "
                                     f"flush or storm after it could discard it")
        if not missing:
            return
        if (pkt.mcast and len(wanted) > 1 and missing & plan.flush_ports
                and any(window.paused <= pkt.accept_cycle < window.began
                        for window in plan.flush_windows)):
            self.shared_flushed += 1
        if not pkt.mcast:
            self.unicast[self.queue(pkt.dest, pkt.tc)] += 1
            return
        queues = [self.queue(port, pkt.tc) for port in missing]
        if delivered or kind(pkt.tc) == LOSSLESS:
            # dropped copy by copy, which only a flush or a storm can do
            counter = self.partial if delivered else self.copy_level
            for queue in queues:
                counter[queue] += 1
                if self.discarded_by(queue, pkt.accept_cycle) is None:
                    env.scoreboard.error(f"multicast packet {pkt.key} taken at cycle "
                                         f"{pkt.accept_cycle} lost its copy for queue "
                                         f"{divmod(queue, plan.num_classes)}, which neither "
                                         f"drops nor is discarded after that cycle")
        elif all(self.exposed(queue) for queue in queues):
            self.either.append(len(queues))
            for queue in queues:
                self.maybe[queue] += 1
        else:
            # dropped whole, after its copies for a flushed port or a stormed queue perhaps
            self.whole += 1
            for queue in queues:
                if self.exposed(queue):
                    self.maybe[queue] += 1


async def read_counters(env, plan):
    regs = env.regs
    counts = await regs.drop_counts()
    queue_drops = {}
    queue_marks = {}
    for port in range(plan.num_ports):
        for cls in range(plan.num_classes):
            queue = port * plan.num_classes + cls
            queue_drops[queue] = await regs.read("Q_DROP_COUNT", port=port, entry=cls)
            queue_marks[queue] = await regs.read("Q_MARK_COUNT", port=port, entry=cls)
    return counts, queue_drops, queue_marks


def check_ledger(env, plan, ledger, counts, queue_drops, queue_marks):
    """Every loss against the drop counters.

    A unicast packet that is lost counts once in DROP_COUNT and once in Q_DROP_COUNT of its
    queue, whatever the reason. A lost copy of a multicast packet of which another copy left
    was dropped at its queue and counts once in both. A multicast packet of which no copy
    left was either dropped whole, once in DROP_COUNT and in no queue, or dropped copy by
    copy, or both when copies for a flushed port or a stormed queue were dropped before a
    packet check dropped the rest.
    """
    error = env.scoreboard.error
    for name in ("DROP_ERROR", "DROP_OVERSIZE", "DROP_BAD_DEST"):
        low = ledger.known[DROP[name]]
        high = low + ledger.doomable[DROP[name]]
        if not low <= counts[DROP[name]] <= high:
            error(f"DROP_COUNT[{name}] is {counts[DROP[name]]}, expected {low} to {high}")
    if counts[DROP["DROP_HEADROOM"]]:
        error(f"DROP_COUNT[DROP_HEADROOM] is {counts[DROP['DROP_HEADROOM']]}, the lossless "
              f"partner never passed the headroom formula")
    unused = [code for code in range(NUM_DROP_REASONS) if code not in DROP_NAMES or code == 0]
    for code in unused:
        if counts[code]:
            error(f"DROP_COUNT[{code}] is {counts[code]}, a code that is not used")

    # per queue: what the queue must have counted, and what it may have counted
    for queue in range(ledger.num_queues):
        port, cls = divmod(queue, plan.num_classes)
        low = ledger.unicast[queue] + ledger.partial[queue] + ledger.copy_level[queue]
        high = low + ledger.maybe[queue]
        value = queue_drops[queue]
        if not low <= value <= high:
            error(f"Q_DROP_COUNT[{port}][{cls}] is {value}, the copies lost there allow "
                  f"{low} to {high}")

    # multicast packets dropped whole, and copies of lost packets counted at flushed ports
    # or the stormed queue
    unicast = sum(ledger.unicast.values())
    counted = (sum(queue_drops.values()) - unicast - sum(ledger.partial.values())
               - sum(ledger.copy_level.values()))
    packet_drops = (sum(counts) - sum(queue_drops.values()) - ledger.bad_unicast
                    - ledger.known_multicast)
    either = len(ledger.either)
    if not ledger.whole <= packet_drops <= ledger.whole + either:
        error(f"the drop counters leave {packet_drops} multicast packets dropped whole, "
              f"{ledger.whole} lost copies at ports that never drop and {either} more lost "
              f"every copy at a flushed port or the stormed queue")
    else:
        one_by_one = sorted(ledger.either)[:ledger.whole + either - packet_drops]
        if not sum(one_by_one) <= counted <= sum(ledger.maybe.values()):
            error(f"{counted} copies of multicast packets that lost every copy were counted "
                  f"at flushed ports or the stormed queue, {sum(ledger.maybe.values())} were "
                  f"lost there and at least {sum(one_by_one)} must have been counted")

    # reasons against the packets that can carry them
    unicast_packet = sum(queue_drops.values()) - sum(counts[code] for code in COPY_REASONS)
    if not ledger.known_unicast <= unicast_packet <= unicast:
        error(f"the counters leave {unicast_packet} unicast packets dropped by a packet check, "
              f"{ledger.known_unicast} to {unicast} are possible")
    flush = counts[DROP["DROP_FLUSH"]]
    if not ledger.flush_protected <= flush <= ledger.flush_missing + ledger.either_missing:
        error(f"DROP_FLUSH is {flush}, {ledger.flush_missing} copies for the flushed ports "
              f"were lost, {ledger.flush_protected} of them lossless")
    watchdog = counts[DROP["DROP_WATCHDOG"]]
    if not ledger.storm_protected <= watchdog <= ledger.storm_missing + ledger.either_missing:
        error(f"DROP_WATCHDOG is {watchdog}, {ledger.storm_missing} copies for the stormed "
              f"queue were lost, {ledger.storm_protected} of them lossless")
    protected = ledger.flush_protected + ledger.storm_protected + ledger.either_protected
    if flush + watchdog < protected:
        error(f"DROP_FLUSH and DROP_WATCHDOG total {flush + watchdog}, {protected} lossless "
              f"copies were discarded")

    # marks: every marked copy that left, and perhaps those discarded after their mark
    for queue in range(ledger.num_queues):
        port, cls = divmod(queue, plan.num_classes)
        seen = ledger.marks[queue]
        value = queue_marks[queue]
        if not seen <= value <= seen + ledger.lost_ecn[queue]:
            error(f"Q_MARK_COUNT[{port}][{cls}] is {value}, {seen} marked copies left and "
                  f"{ledger.lost_ecn[queue]} ECN-capable copies were discarded or dropped")
    return dict(counted_copies=counted, packet_drops=packet_drops, whole=ledger.whole,
                either=either, unicast_packet=unicast_packet)


def require(env, plan, facts, counts, ledger):
    """The run reached every feature it is meant to mix."""
    wanted = {
        "DROP_INGRESS drops": counts[DROP["DROP_INGRESS"]],
        "DROP_QUEUE_CELLS drops": counts[DROP["DROP_QUEUE_CELLS"]],
        "DROP_QUEUE_DESC drops": counts[DROP["DROP_QUEUE_DESC"]],
        "descriptor pool or pending-queue drops": sum(
            counts[DROP[name]] for name in ("DROP_DESC_POOL", "DROP_PENDING_FULL")),
        "DROP_FLUSH drops": counts[DROP["DROP_FLUSH"]],
        "DROP_WATCHDOG drops": counts[DROP["DROP_WATCHDOG"]],
        "ECN marks": sum(ledger.marks.values()),
        "multicast packets of two or more copies queued before a flush and discarded at a "
        "flushed port": ledger.shared_flushed,
        "lossless packets held back by o_xoff": facts["held_back"],
        "broadcast packets delivered": facts["broadcast_delivered"],
    }
    for what, value in wanted.items():
        if not value:
            env.scoreboard.error(f"the run saw no {what}")


async def wait_queues_empty(env, plan, budget):
    end = env.cycle + budget
    while env.cycle < end:
        if not await env.regs.read("DESC_USED") and not await read_pend_used(env, plan):
            return True
        await ClockCycles(env.dut.clk, 5 * POLL)
    return False


@cocotb.test()
async def soak(dut):
    """Unicast and multicast of every group size over every class and group, lossy and
    lossless, with congestion, pause, shapers, a flush and a watchdog storm, then a drain;
    every packet is accounted for."""
    await run_soak(dut, flush_all=False)


@cocotb.test()
async def soak_flush_all(dut):
    """The soak with every port flushed at once while broadcast copies are queued and
    errored 9,216-byte packets keep the release path busy."""
    await run_soak(dut, flush_all=True)


async def run_soak(dut, flush_all):
    seed = int(os.environ.get("TN_SOAK_SEED", "1"))
    env = Env(dut, seed=seed)
    env.watchdog(int(os.environ.get("TN_SOAK_BUDGET", "400000")))
    await env.start()
    plan = Plan(env, flush_all)
    await configure(env, plan)
    await write_groups(env, plan)
    await env.regs.write("IRQ_STATUS", 0xFF)
    probe = RecordProbe(env) if flush_all else None

    num_ports = plan.num_ports
    length = ROUNDS * ROUND_LENGTH[num_ports]
    begin = env.cycle + 10
    traffic_gen = Traffic(env, plan, begin + length)
    pauses = Pauses(env, plan)
    feeder = cocotb.start_soon(traffic_gen.run())
    pause_task = cocotb.start_soon(pauses.run())
    rounds = []
    for index in range(ROUNDS):
        rounds.append(await run_round(env, plan, traffic_gen, pauses,
                                      begin + index * ROUND_LENGTH[num_ports]))
    await feeder
    pauses.stop()
    await pause_task
    await ClockCycles(dut.clk, 1)

    # a queue behind a 5 Gb/s shaper takes about 6,300 cycles for a 9,216-byte packet
    if not await wait_queues_empty(env, plan, DRAIN_BUDGET):
        env.scoreboard.error(f"descriptors or pending entries still in use {DRAIN_BUDGET} "
                             f"cycles after the traffic ended")
    await env.drain(quiet=2000, budget=DRAIN_BUDGET)
    if probe:
        await probe.stop()
    counts, queue_drops, queue_marks = await read_counters(env, plan)
    ledger = Ledger(plan)
    for pkt in traffic_gen.packets:
        ledger.add(env, pkt)
    facts = {"held_back": traffic_gen.held_back, "rounds": rounds}
    facts["broadcast_delivered"] = sum(
        1 for pkt in traffic_gen.packets
        if pkt.mcast and len(pkt.copies) == num_ports and len(pkt.delivered) == num_ports)
    derived = check_ledger(env, plan, ledger, counts, queue_drops, queue_marks)
    check_storms(env, plan, traffic_gen.packets, rounds)
    check_flush_leaks(env, plan, traffic_gen.packets)
    derived.update(check_marks(env, plan, ledger, traffic_gen.packets))
    require(env, plan, facts, counts, ledger)
    if probe:
        probe.check(need_withheld=False)
        derived.update(probe.summary())

    # idle after the drain
    await env.check_idle_counters()
    await env.check_pending_idle()
    for port in range(num_ports):
        state = await env.regs.read("WD_STATE", port)
        if state:
            env.scoreboard.error(f"WD_STATE[{port}] is {state:#x} after drain")
    storms = await env.regs.read("WD_STORM_COUNT")
    if storms != ROUNDS:
        env.scoreboard.error(f"WD_STORM_COUNT is {storms}, queue ({STORM_PORT}, "
                             f"{STORM_CLASS}) alone was held paused, {ROUNDS} times")
    irq = await env.regs.read("IRQ_STATUS")
    for name in ("FLUSH_DONE", "WD_STORM", "WD_RESTORE"):
        if not irq & IRQ_BITS[name]:
            env.scoreboard.error(f"IRQ_STATUS.{name} is not set")
    for name in ("HEADROOM_DROP", "PENDING_FULL", "COUNTER_SAT", "ERROR"):
        if irq & IRQ_BITS[name]:
            env.scoreboard.error(f"IRQ_STATUS.{name} is set")
    watermark = await check_pend_watermark(env, plan)

    shown = {DROP_NAMES[code]: count for code, count in enumerate(counts) if count}
    name = "soak_flush_all" if flush_all else "soak"
    env.log.info(
        f"{name} seed {seed}: {len(traffic_gen.packets)} packets in {length} cycles, "
        f"{ledger.copies} copies wanted and {ledger.delivered} delivered, drops {shown}, "
        f"marks {sum(ledger.marks.values())}, pause episodes {pauses.episodes}, lossless "
        f"packets held back {traffic_gen.held_back}, PEND_WATERMARK {watermark}, {facts}, "
        f"{derived}")
    record_result(f"{name}_{num_ports}ports_seed{seed}", {
        "packets": len(traffic_gen.packets), "cycles": length, "copies": ledger.copies,
        "delivered": ledger.delivered, "drops": shown, "marks": sum(ledger.marks.values()),
        "pause_episodes": pauses.episodes, "held_back": traffic_gen.held_back,
        "pend_watermark": watermark, "end_cycle": env.cycle,
        **facts,
        **derived})
    env.assert_clean()


@cocotb.test()
async def flush_all_backlog(dut):
    """Every port flushed at once with a backlog of two-copy packets while errored 9,216-byte
    packets arrive at the bus rate on every port; every copy leaves or counts as flushed."""
    env = Env(dut, seed=int(os.environ.get("TN_SOAK_SEED", "1")))
    env.watchdog(300000)
    env.bus_rate_ports = set(range(env.num_ports))
    await env.start()
    probe = RecordProbe(env)
    regs = env.regs
    num_ports, num_classes = env.num_ports, env.num_classes
    for port in range(num_ports):
        await env.write_group(port + 1, 1 << port | 1 << (port + 1) % num_ports)
    for port in range(num_ports):
        for cls in range(num_classes):
            env.set_pause(port, cls, 1)

    # two-copy packets on every port, then errored chains from just before the flush
    begin = env.cycle + 10
    flush_at = begin + BACKLOG_FILL
    end = flush_at + FLUSH_HOLD_ALL
    pairs = []
    chains = []
    for port in range(num_ports):
        stop = flush_at - CHAIN_LEAD
        for start, size in traffic.bernoulli_schedule(env.rng, begin, stop, 1.0,
                                                      traffic.SizeDist(fixed=BACKLOG_SIZE)):
            tc = env.rng.randrange(num_classes)
            pkt = env.make_multicast(port, env.rng.randrange(1, num_ports + 1), size=size,
                                     tc=tc, pg=tc, start=start)
            env.send(pkt)
            pairs.append(pkt)
        for start, size in traffic.bernoulli_schedule(
                env.rng, flush_at - CHAIN_LEAD, end, 1.0,
                traffic.SizeDist(fixed=traffic.MAX_PKT_BYTES), line_rate=False):
            pkt = env.make_packet(port, (port + 1) % num_ports, size, tc=0, error=True,
                                  start=start)
            env.send(pkt)
            chains.append(pkt)

    await ClockCycles(dut.clk, flush_at - env.cycle)
    queued = 0
    for port in range(num_ports):
        for cls in range(num_classes):
            queued += await regs.read("Q_DESC", port=port, entry=cls)
    mask = (1 << num_ports) - 1
    await regs.write("FLUSH", mask)
    began = env.cycle
    done = None
    while env.cycle < began + FLUSH_BUDGET:
        if await regs.read("FLUSH_DONE") & mask == mask:
            done = env.cycle
            break
        await ClockCycles(dut.clk, POLL)
    if done is None:
        env.scoreboard.error(f"FLUSH_DONE not set for every port {FLUSH_BUDGET} cycles into "
                             f"the flush")
    await ClockCycles(dut.clk, max(1, end - env.cycle))
    await regs.write("FLUSH", 0)
    for port in range(num_ports):
        for cls in range(num_classes):
            env.set_pause(port, cls, 0)
    await env.drain(quiet=2000, budget=DRAIN_BUDGET)
    await probe.stop()

    # at 16 ports the flushed and errored chains outrun the walkers, so room is withheld
    probe.check(need_withheld=num_ports >= 16)

    # Every class of every port was paused before the first packet arrived, so no copy could
    # be selected before the flush, and every copy queued is flushed at admission or from its
    # queue.
    counts, queue_drops, _ = await read_counters(env, Plan(env))
    queued_copies = Counter()
    for pkt in pairs:
        for port in pkt.copies:
            queued_copies[port * num_classes + pkt.tc] += 1
    for pkt in pairs + chains:
        for port, cycle, _ in pkt.delivered:
            env.scoreboard.error(f"packet {pkt.key} taken at cycle {pkt.accept_cycle} left "
                                 f"port {port} at cycle {cycle}, with every port paused and "
                                 f"flushed from cycle {began}")
    expected = [0] * NUM_DROP_REASONS
    expected[DROP["DROP_FLUSH"]] = sum(queued_copies.values())
    expected[DROP["DROP_ERROR"]] = len(chains)
    for code in range(NUM_DROP_REASONS):
        if counts[code] != expected[code]:
            env.scoreboard.error(f"DROP_COUNT[{DROP_NAMES.get(code, code)}] is {counts[code]}, "
                                 f"expected {expected[code]}")
    for queue, value in queue_drops.items():
        port, cls = divmod(queue, num_classes)
        expect = queued_copies[queue] + sum(1 for pkt in chains
                                            if pkt.dest == port and pkt.tc == cls)
        if value != expect:
            env.scoreboard.error(f"Q_DROP_COUNT[{port}][{cls}] is {value}, expected {expect}")
    await env.check_idle_counters()
    await env.check_pending_idle()
    env.log.info(f"flush of every port with {queued} copies queued, done "
                 f"{(done - began) if done else None} cycles after the write; {len(pairs)} "
                 f"two-copy packets and {len(chains)} errored chains, "
                 f"{sum(queued_copies.values())} copies flushed, {probe.summary()}")
    record_result(f"flush_all_backlog_{num_ports}ports", {
        "queued": queued, "flush_cycles": (done - began) if done else None,
        "pairs": len(pairs), "chains": len(chains), "flushed": sum(queued_copies.values()),
        **probe.summary()})
    env.assert_clean()


# pytest entry points; every seed runs in its own folder on the shared build of its size

SEEDS = (1, 2, 3, 4)
# make test runs the flush of every port with the first seed and make measure with the second
FLUSH_ALL_SEEDS = (1, pytest.param(2, marks=pytest.mark.measure))


def run_case(monkeypatch, build, testcase, seed):
    from tn_env import run_top_test

    monkeypatch.setenv("TN_SOAK_SEED", str(seed))
    run_top_test(monkeypatch.setenv, "test_soak", build, testcase, f"test_{testcase}_seed{seed}")


@pytest.mark.parametrize("seed", SEEDS)
def test_soak_small(monkeypatch, seed):
    run_case(monkeypatch, "small", "soak", seed)


@pytest.mark.slow
@pytest.mark.parametrize("seed", SEEDS)
def test_soak_full(monkeypatch, seed):
    run_case(monkeypatch, "full", "soak", seed)


@pytest.mark.parametrize("seed", FLUSH_ALL_SEEDS)
def test_soak_flush_all_small(monkeypatch, seed):
    run_case(monkeypatch, "small", "soak_flush_all", seed)


@pytest.mark.slow
@pytest.mark.parametrize("seed", FLUSH_ALL_SEEDS)
def test_soak_flush_all_full(monkeypatch, seed):
    run_case(monkeypatch, "full", "soak_flush_all", seed)


@pytest.mark.parametrize("build", ("small", "full"))
def test_flush_all_backlog(monkeypatch, build):
    run_case(monkeypatch, build, "flush_all_backlog", 1)
