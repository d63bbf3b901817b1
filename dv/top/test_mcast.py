"""Top-level multicast tests of tn_top through the tn_tb wrapper."""

import os
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ClockCycles, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent))

import traffic  # noqa: E402
from regs import DROP_NAMES, IRQ_BITS, NUM_DROP_REASONS  # noqa: E402
from tn_env import Env, Observer, run_top_module  # noqa: E402
from traffic import SizeDist  # noqa: E402
from model.tn_model import (  # noqa: E402
    PEND_DEPTH,
    Drop,
    GlbCfg,
    Meta,
    ModelError,
    PgCfg,
    QCfg,
    TnModel,
)

STORM_SIZE = 8
LOSSY_CLASS = 0
LOSSLESS_CLASS = 1

# the decision follows the last beat by the write grant and admission pipelines;
# this margin is far above both, so a packet taken earlier was surely decided earlier
DECISION_MARGIN = 200
GROUP_WRITE_DELAY = 16
# the specification's release bound at 16 ports for a 72-cell packet, and one register read
RELEASE_BUDGET = 3 * 16 + 7 * 72 + 16 + 32


def meta_of(pkt):
    return Meta(dest=pkt.group if pkt.mcast else pkt.dest, tc=pkt.tc, color=pkt.color,
                ecn=pkt.ecn, pg=pkt.pg, mcast=pkt.mcast)


def mask_of(ports):
    return sum(1 << e for e in ports)


class ModelHook(Observer):
    """Decides each packet in the model as it is taken and checks every copy that leaves."""

    def __init__(self, env, model):
        self.env = env
        self.model = model

    def on_ingress(self, packet, cycle):
        reason = Drop.ERROR if packet.error else Drop.NONE
        verdict = self.model.admit(packet.port, meta_of(packet), packet.size, reason,
                                   tag=packet.key)
        expected = [] if packet.expect_drop else sorted(packet.destinations)
        if verdict.admitted != expected:
            self.env.scoreboard.error(f"packet {packet.key}: model admits copies for "
                                      f"{verdict.admitted}, test expects {expected}")

    def on_egress(self, port, packet, mark, cycle):
        model = self.model
        queue = port * model.num_classes + (packet.tc & (model.num_classes - 1))
        try:
            desc = model.send(queue, tag=packet.key)
        except ModelError as err:
            self.env.scoreboard.error(f"cycle {cycle}: {err}")
            return
        if bool(mark) != desc.mark:
            self.env.scoreboard.error(f"packet {packet.key} on port {port}: ECN mark {mark}, "
                                      f"model {int(desc.mark)}")


def make_env(dut, seed, line_rate=True, hook=True):
    env = Env(dut, seed=seed, line_rate=line_rate)
    params = env.params
    model = TnModel(num_ports=params["NUM_PORTS"], num_cells=params["NUM_CELLS"],
                    num_classes=params["NUM_CLASSES"], num_groups=params["NUM_GROUPS"])
    if hook:
        env.observer = ModelHook(env, model)
    return env, model


async def program(env, model, pg_cfg=None, q_cfg=None, glb=None, groups=None):
    """Write the shadow registers, commit, and give the model the same set.

    The multicast fields are written only when they differ from their reset
    values, so that a test without them does not depend on their addresses.
    """
    regs = env.regs
    if pg_cfg is not None:
        for group, cfg in enumerate(pg_cfg):
            await regs.write("PG_LOSSLESS", int(cfg.lossless), group)
            await regs.write("PG_MIN", cfg.min, group)
            await regs.write("PG_HEADROOM", cfg.headroom, group)
            await regs.write("PG_XOFF", cfg.xoff, group)
            await regs.write("PG_XON", cfg.xon, group)
            await regs.write("PG_ALPHA", cfg.alpha, group)
            await regs.write("PG_DESC_XOFF", cfg.desc_xoff, group)
            await regs.write("PG_DESC_XON", cfg.desc_xon, group)
            if (cfg.pend_xoff, cfg.pend_xon) != (PgCfg.pend_xoff, PgCfg.pend_xon):
                await regs.write("PEND_XOFF", cfg.pend_xoff, group)
                await regs.write("PEND_XON", cfg.pend_xon, group)
    if q_cfg is not None:
        for cls, cfg in enumerate(q_cfg):
            await regs.write("Q_LOSSLESS", int(cfg.lossless), cls)
            await regs.write("Q_MIN", cfg.min, cls)
            await regs.write("Q_ALPHA_GREEN", cfg.alpha[0], cls)
            await regs.write("Q_ALPHA_YELLOW", cfg.alpha[1], cls)
            await regs.write("Q_ALPHA_RED", cfg.alpha[2], cls)
            await regs.write("Q_DESC_MIN", cfg.desc_min, cls)
            await regs.write("Q_DESC_ALPHA", cfg.desc_alpha, cls)
            await regs.write("Q_MARK", cfg.mark, cls)
    if glb is not None:
        await regs.write("SHARED_SIZE", glb.shared_size)
        await regs.write("DESC_RESERVE", glb.desc_reserve)
        if glb.pend_reserve:
            await regs.write("PEND_RESERVE", glb.pend_reserve)
    if groups is not None:
        for port, row in enumerate(groups):
            for cls, group in enumerate(row):
                await regs.write("GROUP", group, port=port, entry=cls)
    await regs.commit()
    model.commit(pg_cfg=pg_cfg, q_cfg=q_cfg, glb=glb)


async def write_group(env, model, group, mask):
    await env.write_group(group, mask)
    model.write_group(group, mask)


def lossless_split(env, reserve_min=256):
    """Class and group 1 lossless with a large minimum per port, the rest lossy.

    The shared pool is shrunk so that every minimum and one maximum packet per
    port stay outside it, so lossless traffic below its minimum never waits.
    """
    classes = env.num_classes
    pg = [PgCfg(lossless=True, min=reserve_min) if g == LOSSLESS_CLASS else PgCfg()
          for g in range(classes)]
    q = [QCfg(lossless=True) if c == LOSSLESS_CLASS else QCfg() for c in range(classes)]
    minimums = env.num_ports * (reserve_min + 16 * (classes - 1))
    shared = env.num_cells - minimums - 72 * env.num_ports
    return pg, q, shared


def strict_lossless_groups(env):
    return [[1 if c == LOSSLESS_CLASS else 0 for c in range(env.num_classes)]
            for _ in range(env.num_ports)]


async def compare_counters(env, model, where):
    """Drop counters by reason and per-queue drop and mark counters against the model."""
    for code in range(NUM_DROP_REASONS):
        value = await env.regs.read("DROP_COUNT", code)
        if value != model.drop_count(code):
            env.scoreboard.error(f"{where}: DROP_COUNT[{DROP_NAMES.get(code, code)}] is "
                                 f"{value}, model {model.drop_count(code)}")
    for port in range(env.num_ports):
        for cls in range(env.num_classes):
            queue = port * env.num_classes + cls
            pairs = (("Q_DROP_COUNT", model.q_drop_count(queue)),
                     ("Q_MARK_COUNT", model.q_mark_count(queue)))
            for name, expect in pairs:
                value = await env.regs.read(name, port=port, entry=cls)
                if value != expect:
                    env.scoreboard.error(f"{where}: {name}[{port}][{cls}] is {value}, "
                                         f"model {expect}")


async def finish_exact(env, model, where):
    """Drain, then every counter against the model and every count back at idle."""
    await env.drain()
    await env.check_drops()
    await compare_counters(env, model, where)
    await env.check_idle_counters()
    await env.check_pending_idle()
    if not model.idle():
        env.scoreboard.error(f"{where}: the model is not idle after drain, "
                             f"{len(model.pending_copies())} copies pending, "
                             f"{model.desc_used()} descriptors in use")
    env.assert_clean()


async def finish_counted(env, where):
    """Drain, then the idle checks, for tests whose drops are checked by the test."""
    await env.drain()
    await env.check_idle_counters()
    await env.check_pending_idle()
    env.log.info(f"{where}: sent {len(env.scoreboard.sent)} packets, delivered "
                 f"{env.scoreboard.delivered} copies")
    env.assert_clean()


class PendingProbe:
    """Reads PEND_USED while traffic runs and keeps the largest value."""

    def __init__(self, env):
        self.env = env
        self.largest = 0
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        while self.running:
            value = await self.env.regs.read("PEND_USED")
            self.largest = max(self.largest, value)
            await ClockCycles(self.env.dut.clk, 8)

    def stop(self):
        self.running = False


def broadcast_burst(env, ports, group, count, start, tc=LOSSY_CLASS, size=STORM_SIZE):
    """Back-to-back broadcast packets of one beat on each given port."""
    packets = []
    for port in ports:
        for _ in range(count):
            pkt = env.make_multicast(port, group, size=size, tc=tc, start=start)
            env.send(pkt)
            packets.append(pkt)
    return packets


async def wait_fed(env, budget=100000):
    waited = 0
    while env.feeding():
        await ClockCycles(env.dut.clk, 16)
        waited += 16
        if waited > budget:
            raise AssertionError(f"ingress still busy after {budget} cycles")


def check_broadcast_losses(env, storm, counts, queue_drops, where):
    """Losses of lossy broadcast packets against the drop counters.

    A packet check drops every copy and counts once, without a queue. A copy
    check counts once per copy in the drop counter of its queue. So the copies
    missing on each egress port are that port's queue drops plus the packet
    drops.
    """
    packet_drops = sum(counts[code] for code in (Drop.INGRESS, Drop.PENDING_FULL,
                                                 Drop.DESC_POOL))
    copy_drops = counts[Drop.QUEUE_CELLS] + counts[Drop.QUEUE_DESC]
    if sum(queue_drops.values()) != copy_drops:
        env.scoreboard.error(f"{where}: queue drop counters total {sum(queue_drops.values())}, "
                             f"copy drops by reason {copy_drops}")
    for egress in range(env.num_ports):
        missing = sum(1 for pkt in storm if egress not in [d[0] for d in pkt.delivered])
        expect = queue_drops.get(egress, 0) + packet_drops
        if missing != expect:
            env.scoreboard.error(f"{where}: {missing} broadcast copies missing on port "
                                 f"{egress}, counters explain {expect}")
    unexpected = [code for code in range(NUM_DROP_REASONS) if counts[code] and code not in
                  (Drop.INGRESS, Drop.PENDING_FULL, Drop.DESC_POOL, Drop.QUEUE_CELLS,
                   Drop.QUEUE_DESC)]
    for code in unexpected:
        env.scoreboard.error(f"{where}: DROP_COUNT[{DROP_NAMES.get(code, code)}] is "
                             f"{counts[code]}")


@cocotb.test()
async def mcast_random(dut):
    """Bernoulli arrivals, multicast with per-output copy sets, constant fanout and
    broadcast, mixed with unicast over every class, ECN and errored packets."""
    env, model = make_env(dut, seed=41)
    env.watchdog(120000)
    await env.start()
    num_ports = env.num_ports
    classes = env.num_classes
    q_cfg = [QCfg(mark=0 if c % 2 else 0xFFFF) for c in range(classes)]
    await program(env, model, q_cfg=q_cfg)

    rng = env.rng
    groups = [0]
    await write_group(env, model, 0, mask_of(range(num_ports)))
    probability = 2.0 / num_ports if num_ports > 4 else 0.5
    for group in range(1, 17):
        await write_group(env, model, group,
                          mask_of(traffic.bernoulli_copy_set(rng, num_ports, probability)))
        groups.append(group)
    for group in range(17, 25):
        await write_group(env, model, group,
                          mask_of(traffic.constant_fanout_copy_set(rng, num_ports, 3)))
        groups.append(group)

    # a group never written and the last group of the build drop as DROP_BAD_DEST
    groups += [25, env.params["NUM_GROUPS"] - 1]
    if env.params["NUM_GROUPS"] < 4096:
        groups.append(env.params["NUM_GROUPS"] + 44)

    length = 12000 if num_ports == 4 else 6000
    start = env.cycle + 10
    count = env.send_multicast_mix(start, start + length, 0.4, SizeDist(mix=traffic.IMIX),
                                   groups, 0.5, classes=tuple(range(classes)), ecn=0.5,
                                   error_rate=0.02)
    env.log.info(f"mcast_random: {count} packets over {num_ports} ports")
    await ClockCycles(dut.clk, start + length - env.cycle + 1)
    await finish_exact(env, model, "mcast_random")


@cocotb.test()
async def mcast_hot_spot(dut):
    """Multicast copy sets that favour one hot port, beside hot-spot unicast; only the
    hot port's queues drop, and each of its lost copies is in its queue's counter."""
    env, model = make_env(dut, seed=89, hook=False)
    env.watchdog(120000)
    await env.start()
    num_ports = env.num_ports
    classes = env.num_classes
    hot = 1
    q_cfg = [QCfg(min=16, alpha=(0, 0, 0)) for _ in range(classes)]
    await program(env, model, q_cfg=q_cfg, glb=GlbCfg(shared_size=2048))
    probability = 1.0 / num_ports
    groups = list(range(1, 33))
    for group in groups:
        copies = traffic.hot_spot_copy_set(env.rng, num_ports, hot, 0.9, probability)
        await write_group(env, model, group, mask_of(copies))

    start = env.cycle + 10
    length = 10000 if num_ports == 4 else 5000
    sizes = SizeDist(mix=traffic.IMIX)
    for port in range(num_ports):
        for begin, size in traffic.bernoulli_schedule(env.rng, start, start + length, 0.5,
                                                      sizes):
            tc = env.rng.randrange(classes)
            if env.rng.random() < 0.5:
                pkt = env.make_multicast(port, env.rng.choice(groups), size=size, tc=tc,
                                         start=begin)
            else:
                dest = traffic.hot_spot_dest(env.rng, num_ports, hot, 0.5)
                pkt = env.make_packet(port, dest, size, tc=tc, start=begin)
            env.send(pkt)
    await ClockCycles(dut.clk, start + length - env.cycle + 1)
    await env.drain()

    missing = [0] * classes
    for pkt, port in env.scoreboard.missing():
        if port != hot:
            env.scoreboard.error(f"packet {pkt.key} never left port {port}, which is not hot")
        else:
            missing[pkt.tc] += 1
    counts = await env.regs.drop_counts()
    for cls in range(classes):
        value = await env.regs.read("Q_DROP_COUNT", port=hot, entry=cls)
        if value != missing[cls]:
            env.scoreboard.error(f"Q_DROP_COUNT[{hot}][{cls}] is {value}, {missing[cls]} "
                                 f"copies missing")
    queue_drops = counts[Drop.QUEUE_CELLS] + counts[Drop.QUEUE_DESC]
    if sum(counts) != sum(missing) or queue_drops != sum(missing):
        shown = [(DROP_NAMES.get(c, c), n) for c, n in enumerate(counts) if n]
        env.scoreboard.error(f"drop counters {shown}, {sum(missing)} copies missing on the "
                             f"hot port")
    if not sum(missing):
        env.scoreboard.error("the hot port dropped nothing, so its queues never filled")
    env.log.info(f"hot spot: {len(env.scoreboard.sent)} packets, {sum(missing)} hot copies "
                 f"dropped")
    await finish_counted(env, "hot_spot")


@cocotb.test()
async def mcast_order_behind_pending(dut):
    """Multicast then unicast from one port and class to one egress port while the
    pending queue is backlogged by a broadcast burst from every other port."""
    env, model = make_env(dut, seed=43, line_rate=False)
    env.watchdog(60000)
    await env.start()
    num_ports = env.num_ports
    target = num_ports - 1
    cls = LOSSLESS_CLASS
    await write_group(env, model, 1, mask_of(range(num_ports)))
    await write_group(env, model, 2, mask_of((1, target)))
    probe = PendingProbe(env)

    start = env.cycle + 10
    count = 40 if num_ports > 4 else 100
    broadcast_burst(env, range(1, num_ports), 1, count, start)
    for _ in range(2):
        env.send(env.make_multicast(0, 1, size=STORM_SIZE, start=start))
    for _ in range(6):
        env.send(env.make_multicast(0, 2, size=64, tc=cls, start=start))
        for size in (64, 300, 64):
            env.send(env.make_packet(0, target, size, tc=cls, start=start))
        env.send(env.make_packet(0, target, 64, tc=cls + 1, start=start))
    await wait_fed(env)
    probe.stop()
    if probe.largest < 8:
        env.scoreboard.error(f"PEND_USED reached only {probe.largest}, so the pending queue "
                             f"was never backlogged")
    watermark = await env.regs.read("PEND_WATERMARK")
    if not probe.largest <= watermark <= PEND_DEPTH:
        env.scoreboard.error(f"PEND_WATERMARK is {watermark}, PEND_USED was read as high as "
                             f"{probe.largest}")
    await finish_exact(env, model, "mcast_order_behind_pending")


@cocotb.test()
async def mcast_storm_beside_lossless(dut):
    """A storm of one-cell lossy broadcast packets from half the ports beside lossless
    unicast between the other ports; no lossless packet is lost."""
    env, model = make_env(dut, seed=47, hook=False)
    env.watchdog(100000)
    await env.start()
    num_ports = env.num_ports
    half = num_ports // 2
    env.bus_rate_ports = set(range(half))
    pg, q, shared = lossless_split(env)
    await program(env, model, pg_cfg=pg, q_cfg=q,
                  glb=GlbCfg(shared_size=shared, desc_reserve=1024),
                  groups=strict_lossless_groups(env))
    await write_group(env, model, 1, mask_of(range(num_ports)))

    start = env.cycle + 10
    length = 6000 if num_ports == 4 else 3000
    storm = []
    for port in range(half):
        for begin, size in traffic.bernoulli_schedule(env.rng, start, start + length, 1.0,
                                                      SizeDist(fixed=64), line_rate=False):
            pkt = env.make_multicast(port, 1, size=size, tc=LOSSY_CLASS, start=begin)
            env.send(pkt)
            storm.append(pkt)
    lossless = []
    for port in range(half, num_ports):
        dest = half + (port - half + 1) % (num_ports - half)
        for begin, size in traffic.bernoulli_schedule(env.rng, start, start + length, 0.5,
                                                      SizeDist(mix=traffic.IMIX)):
            pkt = env.make_packet(port, dest, size, tc=LOSSLESS_CLASS, start=begin)
            env.send(pkt)
            lossless.append(pkt)

    await wait_fed(env)
    await env.drain()

    counts = await env.regs.drop_counts()
    lost = [pkt for pkt in lossless if not pkt.delivered]
    if lost or counts[Drop.HEADROOM]:
        env.scoreboard.error(f"{len(lost)} of {len(lossless)} lossless packets lost, "
                             f"DROP_HEADROOM {counts[Drop.HEADROOM]}")
    queue_drops = {}
    for egress in range(num_ports):
        queue_drops[egress] = await env.regs.read("Q_DROP_COUNT", port=egress,
                                                  entry=LOSSY_CLASS)
        other = await env.regs.read("Q_DROP_COUNT", port=egress, entry=LOSSLESS_CLASS)
        if other:
            env.scoreboard.error(f"Q_DROP_COUNT[{egress}][{LOSSLESS_CLASS}] is {other}")
    check_broadcast_losses(env, storm, counts, queue_drops, "storm")
    delivered = sum(len(pkt.delivered) for pkt in storm)
    env.log.info(f"storm: {len(storm)} broadcast packets, {delivered} copies delivered, "
                 f"drops {[(DROP_NAMES.get(c, c), n) for c, n in enumerate(counts) if n]}")
    await finish_counted(env, "storm")


@cocotb.test()
async def mcast_sixteen_copies(dut):
    """Broadcast packets whose copies are read on consecutive cycles by every port;
    each cell is freed once, after its last copy."""
    env, model = make_env(dut, seed=53, line_rate=False)
    env.watchdog(60000)
    await env.start()
    num_ports = env.num_ports
    await write_group(env, model, 7, mask_of(range(num_ports)))
    highest = 0
    lags = []

    for sizes in ((64,), (9216,), (128, 129, 1518, 7, 256, 9216, 8, 4000)):
        start = env.cycle + 10
        for size in sizes:
            env.send(env.make_multicast(0, 7, size=size, start=start))
        while env.feeding() or env.scoreboard.outstanding():
            free = await env.regs.read("FREE_COUNT")
            highest = max(highest, free)
            if free > env.num_cells:
                env.scoreboard.error(f"FREE_COUNT is {free}, above NUM_CELLS")
                break
        await env.drain()

        # the last copy hands its cells to the release path within the specification's bound
        quiet = env.last_tx_cycle
        free = await env.regs.read("FREE_COUNT")
        while free != env.num_cells and env.cycle - quiet < RELEASE_BUDGET:
            if free > env.num_cells:
                env.scoreboard.error(f"FREE_COUNT is {free}, above NUM_CELLS")
                break
            free = await env.regs.read("FREE_COUNT")
        lag = env.cycle - quiet
        lags.append(lag)
        if free != env.num_cells:
            env.scoreboard.error(f"FREE_COUNT is {free} {lag} cycles after the last copy of "
                                 f"{sizes} left")
    env.log.info(f"FREE_COUNT back at NUM_CELLS {lags} cycles after the last copy left")
    await finish_exact(env, model, "sixteen_copies")


@cocotb.test()
async def mcast_flush_pending_copy(dut):
    """Flush of a port while copies for it wait in the pending queue."""
    env, model = make_env(dut, seed=59, line_rate=False, hook=False)
    env.watchdog(80000)
    await env.start()
    num_ports = env.num_ports
    victim = 2
    await write_group(env, model, 1, mask_of(range(num_ports)))
    count = 40 if num_ports > 4 else 100
    storm = broadcast_burst(env, range(num_ports), 1, count, env.cycle + 10)
    await wait_fed(env)

    pending = await env.regs.read("PEND_USED")
    await env.regs.write("IRQ_MASK", IRQ_BITS["FLUSH_DONE"])
    await env.regs.write("FLUSH", 1 << victim)
    flush_cycle = env.cycle
    if not pending:
        env.scoreboard.error("no pending entry when the flush began")

    done = 0
    for _ in range(5000):
        done = await env.regs.read("FLUSH_DONE")
        if done >> victim & 1:
            break
    done_cycle = env.cycle
    if not done >> victim & 1:
        env.scoreboard.error("FLUSH_DONE never set for the flushed port")
    at_done = await env.regs.read("DROP_COUNT", int(Drop.FLUSH))
    await env.drain()
    final = await env.regs.read("DROP_COUNT", int(Drop.FLUSH))
    if final != at_done:
        env.scoreboard.error(f"DROP_FLUSH was {at_done} when FLUSH_DONE was read and {final} "
                             f"after drain, so a copy was discarded after the flush was done")
    late = [pkt for pkt in storm for port, cycle, _ in pkt.delivered
            if port == victim and cycle > done_cycle]
    if late:
        env.scoreboard.error(f"{len(late)} copies left port {victim} after FLUSH_DONE")

    sent = sum(1 for pkt in storm for port, _, _ in pkt.delivered if port == victim)
    if sent + final != len(storm):
        env.scoreboard.error(f"port {victim}: {sent} copies sent and {final} discarded, "
                             f"{len(storm)} admitted")
    per_queue = 0
    for cls in range(env.num_classes):
        per_queue += await env.regs.read("Q_DROP_COUNT", port=victim, entry=cls)
    if per_queue != final:
        env.scoreboard.error(f"Q_DROP_COUNT of port {victim} totals {per_queue}, "
                             f"DROP_FLUSH {final}")
    counts = await env.regs.drop_counts()
    if sum(counts) != final:
        env.scoreboard.error(f"drop counters total {sum(counts)}, DROP_FLUSH {final}")
    for pkt in storm:
        others = sorted(port for port, _, _ in pkt.delivered if port != victim)
        if others != [p for p in range(num_ports) if p != victim]:
            env.scoreboard.error(f"packet {pkt.key} left on {others} besides port {victim}")
            break
    env.log.info(f"flush at cycle {flush_cycle} with {pending} entries pending, done by "
                 f"cycle {done_cycle}, {final} copies discarded, {sent} sent")

    await env.regs.write("FLUSH", 0)
    await env.regs.write("IRQ_STATUS", IRQ_BITS["FLUSH_DONE"])
    after = env.cycle + 10
    for port in range(num_ports):
        env.send(env.make_multicast(port, 1, size=200, start=after))
    await env.drain()
    for pkt in env.scoreboard.sent.values():
        if pkt.start_cycle >= after and sorted(d[0] for d in pkt.delivered) != list(
                range(num_ports)):
            env.scoreboard.error(f"packet {pkt.key} after the flush left on "
                                 f"{[d[0] for d in pkt.delivered]}")
    await finish_counted(env, "flush_pending_copy")


@cocotb.test()
async def mcast_group_rewrite(dut):
    """A group rewritten while its copies are pending: each packet goes to exactly
    the old or exactly the new set."""
    env, model = make_env(dut, seed=61, line_rate=False, hook=False)
    env.watchdog(60000)
    await env.start()
    num_ports = env.num_ports
    source = num_ports - 1
    old, new = (0, 1), (1, 2)
    await write_group(env, model, 1, mask_of(range(num_ports)))
    await write_group(env, model, 5, mask_of(old))

    start = env.cycle + 10
    count = 40 if num_ports > 4 else 100
    broadcast_burst(env, range(num_ports - 1), 1, count, start)
    watched = []
    for _ in range(count):
        pkt = env.make_multicast(source, 5, copies=sorted(set(old) | set(new)),
                                 size=STORM_SIZE, start=start)
        env.send(pkt)
        watched.append(pkt)

    await ClockCycles(dut.clk, 60)
    begin = env.cycle
    await env.regs.write_group(5, mask_of(new))
    written = env.cycle
    await wait_fed(env)
    await env.drain()

    seen = {"old": 0, "new": 0}
    for pkt in watched:
        ports = tuple(sorted(d[0] for d in pkt.delivered))
        if ports == old:
            seen["old"] += 1
            if pkt.accept_cycle > written + GROUP_WRITE_DELAY:
                env.scoreboard.error(f"packet {pkt.key} taken in cycle {pkt.accept_cycle} "
                                     f"went to the old set; the write completed in cycle "
                                     f"{written}")
        elif ports == new:
            seen["new"] += 1
            if pkt.accept_cycle + DECISION_MARGIN < begin:
                env.scoreboard.error(f"packet {pkt.key} taken in cycle {pkt.accept_cycle} "
                                     f"went to the new set written in cycle {begin}")
        else:
            env.scoreboard.error(f"packet {pkt.key} left on {ports}, neither {old} nor {new}")
    if not seen["old"] or not seen["new"]:
        env.scoreboard.error(f"the rewrite did not fall inside the stream: {seen}")
    env.log.info(f"group rewrite: {seen}")
    counts = await env.regs.drop_counts()
    if sum(counts):
        shown = [(DROP_NAMES.get(c, c), n) for c, n in enumerate(counts) if n]
        env.scoreboard.error(f"drops {shown} where none were expected")
    await finish_counted(env, "group_rewrite")


@cocotb.test()
async def mcast_paused_and_unpaused(dut):
    """One multicast stream to paused and unpaused ports: the unpaused ports get their
    copies at once, the paused ports after XON."""
    env, model = make_env(dut, seed=67)
    env.watchdog(60000)
    await env.start()
    num_ports = env.num_ports
    cls = 2
    paused = (0, 1)
    await write_group(env, model, 3, mask_of(range(num_ports)))
    for port in paused:
        env.set_pause(port, cls, 1)

    start = env.cycle + 10
    packets = []
    for index, size in enumerate((64, 1518, 129, 9216, 300)):
        pkt = env.make_multicast(num_ports - 1, 3, size=size, tc=cls,
                                 start=start + 1500 * index)
        env.send(pkt)
        packets.append(pkt)
    await wait_fed(env)
    await ClockCycles(dut.clk, 2000)

    held_cells = sum(traffic_cells(pkt.size) for pkt in packets)
    for pkt in packets:
        ports = sorted(d[0] for d in pkt.delivered)
        if ports != [p for p in range(num_ports) if p not in paused]:
            env.scoreboard.error(f"packet {pkt.key} left on {ports} while {paused} paused")

    # a copy may wait for the one ahead of it on its port, never for a paused port
    for port in range(num_ports):
        if port in paused:
            continue
        ready = 0
        for pkt in packets:
            cycle = next((c for e, c, _ in pkt.delivered if e == port), None)
            if cycle is None:
                continue
            waited = cycle - max(pkt.accept_cycle, ready)
            if waited > traffic.wire_cycles(pkt.size) + 500:
                env.scoreboard.error(f"packet {pkt.key} took {waited} cycles to leave "
                                     f"unpaused port {port}")
            ready = cycle
    free = await env.regs.read("FREE_COUNT")
    if free != env.num_cells - held_cells:
        env.scoreboard.error(f"FREE_COUNT is {free} with the paused copies queued, "
                             f"expected {env.num_cells - held_cells}")
    for port in paused:
        cells = await env.regs.read("Q_CELLS", port=port, entry=cls)
        if cells != held_cells:
            env.scoreboard.error(f"Q_CELLS[{port}][{cls}] is {cells}, expected {held_cells}")

    release = env.cycle
    for port in paused:
        env.set_pause(port, cls, 0)
    await env.drain()
    for pkt in packets:
        for port, cycle, _ in pkt.delivered:
            if port in paused and cycle < release:
                env.scoreboard.error(f"packet {pkt.key} left paused port {port}")
    await finish_exact(env, model, "paused_and_unpaused")


def traffic_cells(size):
    return -(-min(size, traffic.MAX_PKT_BYTES) // 128)


@cocotb.test()
async def mcast_pending_full(dut):
    """Lossy broadcast fills its share of the pending queue and is dropped as
    DROP_PENDING_FULL, while lossless multicast from another port takes the reserve
    and is never stalled or dropped."""
    env, model = make_env(dut, seed=71, hook=False)
    env.watchdog(100000)
    await env.start()
    num_ports = env.num_ports
    source = num_ports - 1
    lossy_entries = 8
    env.bus_rate_ports = set(range(num_ports - 1))
    length = 6000 if num_ports == 4 else 1500
    pg, q, shared = lossless_split(env)
    await program(env, model, pg_cfg=pg, q_cfg=q,
                  glb=GlbCfg(shared_size=shared, desc_reserve=1024,
                             pend_reserve=PEND_DEPTH - lossy_entries),
                  groups=strict_lossless_groups(env))
    await write_group(env, model, 1, mask_of(range(num_ports)))
    await write_group(env, model, 2, mask_of(range(0, num_ports, 2)))

    start = env.cycle + 10
    storm = []
    for port in range(num_ports - 1):
        for begin, size in traffic.bernoulli_schedule(env.rng, start, start + length, 1.0,
                                                      SizeDist(fixed=STORM_SIZE),
                                                      line_rate=False):
            pkt = env.make_multicast(port, 1, size=size, tc=LOSSY_CLASS, start=begin)
            env.send(pkt)
            storm.append(pkt)
    lossless = []
    for begin, size in traffic.bernoulli_schedule(env.rng, start, start + length, 0.5,
                                                  SizeDist(mix=traffic.IMIX)):
        pkt = env.make_multicast(source, 2, size=size, tc=LOSSLESS_CLASS, start=begin)
        env.send(pkt)
        lossless.append(pkt)

    await wait_fed(env)
    await env.drain()

    worst = max(pkt.accept_cycle - pkt.start_cycle - traffic.wire_cycles(pkt.size)
                for pkt in lossless)
    if worst > 200:
        env.scoreboard.error(f"a lossless packet was taken {worst:.0f} cycles after its "
                             f"line-rate end")
    if env.xoff_history(port=source):
        env.scoreboard.error(f"o_xoff of the lossless port changed: "
                             f"{env.xoff_history(port=source)[:4]}")
    lost = [pkt for pkt in lossless if len(pkt.delivered) != len(pkt.copies)]
    if lost:
        env.scoreboard.error(f"{len(lost)} of {len(lossless)} lossless packets lost copies")
    if await env.regs.read("IRQ_STATUS") & IRQ_BITS["PENDING_FULL"]:
        env.scoreboard.error("IRQ_STATUS.PENDING_FULL set, but no lossless packet lacked an "
                             "entry")
    counts = await env.regs.drop_counts()
    if not counts[Drop.PENDING_FULL]:
        env.scoreboard.error("no lossy packet was dropped as DROP_PENDING_FULL")
    queue_drops = {}
    for egress in range(num_ports):
        queue_drops[egress] = await env.regs.read("Q_DROP_COUNT", port=egress,
                                                  entry=LOSSY_CLASS)
    check_broadcast_losses(env, storm, counts, queue_drops, "pending_full")
    env.log.info(f"pending full: worst lossless lag {worst:.0f} cycles, drops "
                 f"{[(DROP_NAMES.get(c, c), n) for c, n in enumerate(counts) if n]}")
    await finish_counted(env, "pending_full")


@cocotb.test()
async def mcast_flush_shared_copies(dut):
    """Flush of one port while the other ports hold copies of the same packets; the
    cells stay until the last copy has left."""
    env, model = make_env(dut, seed=73, hook=False)
    env.watchdog(60000)
    await env.start()
    num_ports = env.num_ports
    cls = 3
    victim = 1
    await write_group(env, model, 9, mask_of(range(num_ports)))
    for port in range(num_ports):
        env.set_pause(port, cls, 1)
    start = env.cycle + 10
    packets = []
    for index, size in enumerate((64, 129, 1518, 9216, 700, 128)):
        pkt = env.make_multicast(0, 9, size=size, tc=cls, start=start + 1500 * index)
        env.send(pkt)
        packets.append(pkt)
    await wait_fed(env)
    await ClockCycles(dut.clk, 200)
    held = sum(traffic_cells(pkt.size) for pkt in packets)

    await env.regs.write("FLUSH", 1 << victim)
    done = 0
    for _ in range(2000):
        done = await env.regs.read("FLUSH_DONE")
        if done >> victim & 1:
            break
    if not done >> victim & 1:
        env.scoreboard.error("FLUSH_DONE never set for the flushed port")
    flushed = await env.regs.read("DROP_COUNT", int(Drop.FLUSH))
    if flushed != len(packets):
        env.scoreboard.error(f"DROP_FLUSH is {flushed}, {len(packets)} copies were queued")
    free = await env.regs.read("FREE_COUNT")
    if free != env.num_cells - held:
        env.scoreboard.error(f"FREE_COUNT is {free} after the flush, expected "
                             f"{env.num_cells - held} while other ports hold the copies")
    if any(d[0] == victim for pkt in packets for d in pkt.delivered):
        env.scoreboard.error(f"a copy left the flushed port {victim}")

    await env.regs.write("FLUSH", 0)
    for port in range(num_ports):
        env.set_pause(port, cls, 0)
    await env.drain()
    for pkt in packets:
        ports = sorted(d[0] for d in pkt.delivered)
        if ports != [p for p in range(num_ports) if p != victim]:
            env.scoreboard.error(f"packet {pkt.key} left on {ports}")
        pkt.copies = tuple(p for p in range(num_ports) if p != victim)
    counts = await env.regs.drop_counts()
    if sum(counts) != len(packets):
        env.scoreboard.error(f"drop counters total {sum(counts)}, expected {len(packets)}")
    await finish_counted(env, "flush_shared_copies")


@cocotb.test()
async def mcast_error_after_cells(dut):
    """Multicast packets whose error flag arrives after their cells were written, and
    oversized ones, among good multicast and unicast packets."""
    env, model = make_env(dut, seed=79)
    env.watchdog(60000)
    await env.start()
    num_ports = env.num_ports
    await write_group(env, model, 4, mask_of(range(1, num_ports)))
    await write_group(env, model, 6, mask_of((0, num_ports - 1)))
    start = env.cycle + 10
    for port in range(num_ports):
        begin = start
        for size, error in ((1000, True), (64, False), (9216, True), (9300, False),
                            (129, False), (300, True), (9400, True), (1518, False)):
            group = 4 if port % 2 else 6
            env.send(env.make_multicast(port, group, size=size, error=error, start=begin))
            env.send(env.make_packet(port, (port + 1) % num_ports, 64, start=begin))
            begin += int(traffic.wire_cycles(size) + traffic.wire_cycles(64)) + 4
    await finish_exact(env, model, "error_after_cells")


@cocotb.test()
async def mcast_group_readback(dut):
    """Group table entries read back as written, within the build's ports."""
    env, model = make_env(dut, seed=83, hook=False)
    env.watchdog(40000)
    await env.start()
    last = env.params["NUM_GROUPS"] - 1
    if await env.regs.read_group(last):
        env.scoreboard.error(f"group {last} is not empty after reset")
    entries = {0: 0xFFFF, last: 0x5A5A, 1: 0x0001}
    for _ in range(8):
        entries[env.rng.randrange(last + 1)] = env.rng.randrange(1 << 16)
    for group, mask in entries.items():
        await write_group(env, model, group, mask)
    for group, mask in entries.items():
        value = await env.regs.read_group(group)
        if value != model.read_group(group):
            env.scoreboard.error(f"group {group} reads {value:#06x}, wrote {mask:#06x}, "
                                 f"expected {model.read_group(group):#06x}")
    env.assert_clean()


# pytest entry points; the builds are shared with the other top-level tests

SMALL_TESTS = ["mcast_random", "mcast_hot_spot", "mcast_order_behind_pending",
               "mcast_storm_beside_lossless", "mcast_sixteen_copies", "mcast_flush_pending_copy",
               "mcast_group_rewrite", "mcast_paused_and_unpaused", "mcast_pending_full",
               "mcast_flush_shared_copies", "mcast_error_after_cells", "mcast_group_readback"]
FULL_TESTS = ["mcast_random", "mcast_hot_spot", "mcast_order_behind_pending",
              "mcast_storm_beside_lossless", "mcast_sixteen_copies", "mcast_flush_pending_copy",
              "mcast_pending_full"]


@pytest.mark.parametrize("testcase", SMALL_TESTS)
def test_mcast_small(monkeypatch, testcase):
    run_top_module(monkeypatch, "test_mcast", "small", testcase)


# make test runs these two at 16 ports and make measure the rest
FULL_IN_TEST = ("mcast_random", "mcast_sixteen_copies")


@pytest.mark.slow
@pytest.mark.parametrize("testcase", [name if name in FULL_IN_TEST
                                      else pytest.param(name, marks=pytest.mark.measure)
                                      for name in FULL_TESTS])
def test_mcast_full(monkeypatch, testcase):
    run_top_module(monkeypatch, "test_mcast", "full", testcase)
