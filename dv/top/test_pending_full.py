"""Top-level tests of a pending queue with no entry left for a packet."""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ClockCycles, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent))

import traffic  # noqa: E402
from regs import DROP_NAMES, IRQ_BITS  # noqa: E402
from tn_env import ExpectedShortfall, record_result, run_top_module  # noqa: E402
from test_mcast import (STORM_SIZE, PendingProbe, finish_counted,  # noqa: E402
                        finish_exact, make_env, mask_of, meta_of, program, wait_fed,
                        write_group)
from model.tn_model import PEND_DEPTH, Drop, GlbCfg, PgCfg, QCfg, TnModel  # noqa: E402

LOSSY_GROUP = 0
LOSSLESS_GROUP = 1
BROADCAST = 1
PAIR = 2
FLOOD = 3

# the decision of a packet comes at most this long after its last beat: 16 cycles to the
# write grant, 4 to the charge, and the admission pipeline, with room to spare
DECISION_LAG = 64
# lane order and the two-cycle lag of a pending release can swap this many decisions
# around the moment the queue fills
LANE_SLACK = 16
# a decision may see a released entry up to two cycles late, and two entries of one copy
# each can leave in a cycle, so a queue that rejects lossless packets can read this full
FULL_SEEN = PEND_DEPTH - 4


def priority_groups(env, lossless=(LOSSLESS_GROUP,), **lossless_fields):
    return [PgCfg(lossless=True, **lossless_fields) if group in lossless else PgCfg()
            for group in range(env.num_classes)]


async def wait_pend_used(env, at_least, budget):
    """Poll PEND_USED until it reaches at_least; the last value read is returned."""
    deadline = env.cycle + budget
    value = await env.regs.read("PEND_USED")
    while value < at_least and env.cycle < deadline:
        value = await env.regs.read("PEND_USED")
    return value


async def wait_pend_empty(env, budget):
    deadline = env.cycle + budget
    while await env.regs.read("PEND_USED") and env.cycle < deadline:
        await ClockCycles(env.dut.clk, 16)
    return await env.regs.read("PEND_USED")


@cocotb.test()
async def pending_full_lossy_unicast(dut):
    """A lossy unicast packet diverted behind a lossless multicast packet of its port and
    class, while lossless broadcast holds the pending queue above the lossy share."""
    env, model = make_env(dut, seed=101, line_rate=False)
    env.watchdog(150000)
    await env.start()
    num_ports = env.num_ports
    lossy_entries = 8
    target = num_ports - 1
    await program(env, model, pg_cfg=priority_groups(env),
                  glb=GlbCfg(shared_size=model.glb.shared_size,
                             pend_reserve=PEND_DEPTH - lossy_entries))
    await write_group(env, model, BROADCAST, mask_of(range(num_ports)))
    await write_group(env, model, PAIR, mask_of((1, target)))
    probe = PendingProbe(env)

    # lossless broadcast from every other port keeps the queue backlogged, over every
    # class so that no queue limits the egress rate
    start = env.cycle + 10
    backlog = 150 if num_ports == 4 else 30
    for port in range(1, num_ports):
        for index in range(backlog):
            env.send(env.make_multicast(port, BROADCAST, size=STORM_SIZE,
                                        tc=index % env.num_classes, pg=LOSSLESS_GROUP,
                                        start=start))

    # port 0 takes an entry for class 0 as lossless once a few hundred cycles of
    # replication are ahead of it, and its diverted packets are decided before that ends
    depth = 192
    if await wait_pend_used(env, depth, 4000) < depth:
        env.scoreboard.error(f"the lossless backlog never reached {depth} entries")
    begin = env.cycle
    held = env.make_multicast(0, PAIR, size=64, tc=0, pg=LOSSLESS_GROUP, start=begin)
    env.send(held)
    diverted = []
    for size in (64, 200, 9, 600):
        pkt = env.make_packet(0, target, size, tc=0, pg=LOSSY_GROUP, start=begin)
        pkt.expect_drop = int(Drop.PENDING_FULL)
        diverted.append(pkt)
        env.send(pkt)
    lossy_multicast = env.make_multicast(0, PAIR, size=64, tc=1, pg=LOSSY_GROUP, start=begin)
    lossy_multicast.expect_drop = int(Drop.PENDING_FULL)
    env.send(lossy_multicast)
    # another class of the port goes straight to its queue, and a lossless packet of the
    # held class is diverted and finds an entry above the lossy share
    env.send(env.make_packet(0, target, 64, tc=2, pg=LOSSY_GROUP, start=begin))
    env.send(env.make_packet(0, target, 300, tc=0, pg=LOSSLESS_GROUP, start=begin))
    await wait_fed(env)

    # once the queue is empty the same lossy flow goes straight to its queue again; every
    # copy has left the pending queue by then, so the model replicates them all
    if await wait_pend_empty(env, 20000):
        env.scoreboard.error("the pending queue did not empty")
    probe.stop()
    model.replicate()
    after = env.make_packet(0, target, 64, tc=0, pg=LOSSY_GROUP, start=env.cycle)
    env.send(after)
    await wait_fed(env)

    check_port_order(env, list(env.scoreboard.sent.values()), 0, 0, target)
    leaked = [pkt.key for pkt in diverted if pkt.delivered]
    if leaked:
        env.scoreboard.error(f"diverted lossy packets left egress: {leaked}")
    if probe.largest < lossy_entries:
        env.scoreboard.error(f"PEND_USED reached only {probe.largest}")
    dropped = await env.regs.read("DROP_COUNT", int(Drop.PENDING_FULL))
    if dropped != len(diverted) + 1:
        env.scoreboard.error(f"DROP_COUNT[DROP_PENDING_FULL] is {dropped}, expected "
                             f"{len(diverted) + 1}")
    queue_drops = await env.regs.read("Q_DROP_COUNT", port=target, entry=0)
    if queue_drops != len(diverted):
        env.scoreboard.error(f"Q_DROP_COUNT[{target}][0] is {queue_drops}, expected "
                             f"{len(diverted)}")
    if await env.regs.read("IRQ_STATUS") & IRQ_BITS["PENDING_FULL"]:
        env.scoreboard.error("IRQ_STATUS.PENDING_FULL set by lossy drops")
    env.log.info(f"lossy unicast: PEND_USED up to {probe.largest}, {dropped} packets dropped")
    record_result(f"pending_full_lossy_unicast_{num_ports}ports",
                  {"pend_used_read": probe.largest, "pending_full_drops": dropped,
                   "queue_drops": queue_drops})
    await finish_exact(env, model, "pending_full_lossy_unicast")


def check_port_order(env, packets, port, cls, egress):
    """Unicast packets and multicast copies of one ingress port and class leave one egress
    port in the order they were taken, which the scoreboard checks only per flow."""
    seen = sorted((cycle, pkt.accept_cycle, pkt.key) for pkt in packets
                  if pkt.port == port and pkt.tc == cls
                  for out, cycle, _ in pkt.delivered if out == egress)
    taken = [accept for _, accept, _ in seen]
    if taken != sorted(taken):
        late = next(index for index in range(1, len(seen)) if taken[index] < taken[index - 1])
        env.scoreboard.error(f"egress {egress}: packet {seen[late][2]} of port {port} class "
                             f"{cls} left after {seen[late - 1][2]}, which was taken later")


def fluid_model(env, packets, pg_cfg, fanout_groups):
    """The reference model fed the packets in the order they were taken, with the pending
    queue emptied at two copies per cycle and every copy sent as soon as it is queued."""
    model = TnModel(num_ports=env.num_ports, num_cells=env.num_cells,
                    num_classes=env.num_classes, num_groups=env.params["NUM_GROUPS"])
    model.commit(pg_cfg=pg_cfg, q_cfg=[QCfg(lossless=True)] * env.num_classes)
    for group, mask in fanout_groups.items():
        model.write_group(group, mask)
    last = None
    for pkt in sorted(packets, key=lambda p: (p.accept_cycle, p.port)):
        if last is not None:
            for desc in model.replicate(2 * (pkt.accept_cycle - last)):
                model.send(desc.queue, tag=desc.tag)
        last = pkt.accept_cycle
        verdict = model.admit(pkt.port, meta_of(pkt), pkt.size, tag=pkt.key)
        if verdict.admitted and not verdict.pending:
            model.send(verdict.queue, tag=pkt.key)
    for desc in model.replicate():
        model.send(desc.queue, tag=desc.tag)
    return model


@cocotb.test()
async def pending_full_lossless(dut):
    """Lossless multicast with no pending XOFF and no reserve fills every entry; lossless
    multicast and diverted lossless unicast packets are dropped whole."""
    env, model = make_env(dut, seed=103, line_rate=False, hook=False)
    env.watchdog(200000)
    await env.start()
    num_ports = env.num_ports
    target = num_ports - 1
    # the more copies an entry has, the fewer entries are freed while the queue is full,
    # but at 4 ports two copies keep the pending copies inside the descriptor pool; an
    # alpha of 8 keeps the cells held from raising XOFF
    fanout = 2 if num_ports == 4 else 8
    pg_cfg = priority_groups(env, alpha=10)
    q_cfg = [QCfg(lossless=True)] * env.num_classes
    await program(env, model, pg_cfg=pg_cfg, q_cfg=q_cfg)
    flood_groups = list(range(FLOOD, FLOOD + num_ports // fanout))
    groups = {group: mask_of(range(fanout * index, fanout * (index + 1)))
              for index, group in enumerate(flood_groups)}
    groups[PAIR] = mask_of((1, target))
    for group, mask in groups.items():
        await write_group(env, model, group, mask)

    # every port floods one-beat multicast, which arrives twice as fast as it leaves; the
    # copies are spread over every queue because one queue is dequeued at most once in
    # five cycles, and the flood is kept short because queued copies hold descriptors
    start = env.cycle + 10
    flood = []
    per_port = 600 if num_ports == 4 else 120
    for port in range(num_ports):
        classes = range(1 if port == 0 else 0, env.num_classes)
        for index in range(per_port):
            group = flood_groups[(index + port) % len(flood_groups)]
            pkt = env.make_multicast(port, group, size=STORM_SIZE,
                                     tc=classes[index % len(classes)], pg=LOSSLESS_GROUP,
                                     start=start)
            flood.append(pkt)
            env.send(pkt)

    # port 0 puts a class 0 packet ahead of its flood at half fill, and probes once full
    if await wait_pend_used(env, PEND_DEPTH // 2, 4000) < PEND_DEPTH // 2:
        env.scoreboard.error("the flood never filled half the pending queue")
    held = env.make_multicast(0, PAIR, size=64, tc=0, pg=LOSSLESS_GROUP, start=env.cycle)
    env.schedule[0].appendleft(held)
    full = await wait_pend_used(env, FULL_SEEN, 4000)
    if full < FULL_SEEN:
        env.scoreboard.error(f"PEND_USED read {full} last, never {FULL_SEEN}")
    # the round-robin grants and the entry releases repeat every few cycles, and frames
    # that fit in the grant rotation lock onto the cycles in which an entry is free, so at
    # 16 ports the sizes run past one rotation; at 4 ports the queue stays full only
    # briefly and the frames are kept short
    longest = 72 if num_ports == 4 else 256
    probes = []
    for index in range(24):
        size = env.rng.randrange(9, longest + 1)
        if index % 3:
            pkt = env.make_packet(0, target, size, tc=0, pg=LOSSLESS_GROUP, start=env.cycle)
        else:
            pkt = env.make_multicast(0, PAIR, size=size, tc=0, pg=LOSSLESS_GROUP,
                                     start=env.cycle)
        probes.append(pkt)
    env.schedule[0].extendleft(reversed(probes))
    await wait_fed(env)
    await env.drain()

    packets = flood + [held] + probes
    lost = [pkt for pkt in packets if not pkt.delivered]
    lost_keys = {pkt.key for pkt in lost}
    partial = [pkt.key for pkt in packets if pkt.delivered and
               len(pkt.delivered) != len(pkt.destinations)]
    if partial:
        env.scoreboard.error(f"packets lost part of their copies: {partial[:4]}")
    lost_unicast = [pkt for pkt in lost if not pkt.mcast]
    lost_probes = [pkt for pkt in probes if pkt.key in lost_keys and pkt.mcast]
    # no probe lost at all is the known shortfall at 4 ports, raised after every other check
    probes_kept = not lost_unicast and not lost_probes
    if not probes_kept and (not lost_unicast or not lost_probes):
        env.scoreboard.error(f"probes lost in the full queue: {len(lost_unicast)} unicast, "
                             f"{len(lost_probes)} multicast, expected some of each")
    if held.key in lost_keys:
        env.scoreboard.error("the multicast packet sent at half fill was dropped")

    check_port_order(env, packets, 0, 0, target)

    # nothing is dropped before the queue can have filled
    taken = sorted(packets, key=lambda p: (p.accept_cycle, p.port))
    early = [pkt.key for pkt in taken[:PEND_DEPTH - LANE_SLACK] if pkt.key in lost_keys]
    if early:
        env.scoreboard.error(f"{len(early)} of the first {PEND_DEPTH - LANE_SLACK} packets "
                             f"dropped, first {early[0]}")

    # entries leave in order at two copies a cycle at most, so no more multicast packets
    # are admitted than the depth and those whose copies fit in that rate; unicast entries
    # are left out, which only loosens the bound
    first = taken[0].accept_cycle
    last = taken[-1].accept_cycle + DECISION_LAG
    admitted = sum(1 for pkt in taken if pkt.mcast and pkt.key not in lost_keys)
    copies = 2 * (last - first)
    left = 0
    for pkt in taken:
        if pkt.mcast and pkt.key not in lost_keys:
            copies -= len(pkt.destinations)
            if copies < 0:
                break
            left += 1
    bound = PEND_DEPTH + left + LANE_SLACK
    if admitted > bound:
        env.scoreboard.error(f"{admitted} multicast packets admitted in {last - first} "
                             f"cycles, more than the {bound} the depth and rate allow")

    counts = await env.regs.drop_counts()
    others = [(DROP_NAMES.get(code, code), n) for code, n in enumerate(counts)
              if n and code != Drop.PENDING_FULL]
    if others:
        env.scoreboard.error(f"drops other than DROP_PENDING_FULL: {others}")
    if counts[Drop.PENDING_FULL] != len(lost):
        env.scoreboard.error(f"DROP_COUNT[DROP_PENDING_FULL] is {counts[Drop.PENDING_FULL]}, "
                             f"{len(lost)} packets lost")
    for port in range(num_ports):
        for cls in range(env.num_classes):
            value = await env.regs.read("Q_DROP_COUNT", port=port, entry=cls)
            expect = len(lost_unicast) if (port, cls) == (target, 0) else 0
            if value != expect:
                env.scoreboard.error(f"Q_DROP_COUNT[{port}][{cls}] is {value}, expected {expect}")
    if not await env.regs.read("IRQ_STATUS") & IRQ_BITS["PENDING_FULL"]:
        env.scoreboard.error("IRQ_STATUS.PENDING_FULL clear after lossless drops")
    watermark = await env.regs.read("PEND_WATERMARK")
    if not FULL_SEEN <= watermark <= PEND_DEPTH:
        env.scoreboard.error(f"PEND_WATERMARK is {watermark}, expected {FULL_SEEN} to "
                             f"{PEND_DEPTH}")
    if env.xoff_edges:
        env.scoreboard.error(f"o_xoff changed with the pending XOFF off: {env.xoff_edges[:4]}")

    # the model with the replication rate of the specification gives the drop count
    reference = fluid_model(env, packets, pg_cfg, groups)
    expected = reference.drop_count(Drop.PENDING_FULL)
    tolerance = -(-2 * DECISION_LAG // fanout) + LANE_SLACK
    if abs(expected - counts[Drop.PENDING_FULL]) > tolerance:
        env.scoreboard.error(f"DROP_COUNT[DROP_PENDING_FULL] is {counts[Drop.PENDING_FULL]}, "
                             f"model {expected} at two copies a cycle (tolerance {tolerance})")
    if not reference.pending_full_irq:
        env.scoreboard.error("the model raised no PENDING_FULL")
    span = max(pkt.accept_cycle for pkt in flood) - min(pkt.accept_cycle for pkt in flood)
    dropped_at = [pkt.accept_cycle - first for pkt in lost]
    probes_at = [pkt.accept_cycle - first for pkt in probes]
    env.log.info(f"lossless fill: drops taken from cycle {min(dropped_at, default=None)} to "
                 f"{max(dropped_at, default=None)}, probes from {min(probes_at)} to "
                 f"{max(probes_at)}")
    sent = [cycle for pkt in packets for _, cycle, _ in pkt.delivered]
    # which ports found an entry while the queue was full, for the record
    window = (min(pkt.accept_cycle for pkt in lost), max(pkt.accept_cycle for pkt in lost))
    while_full = [0] * num_ports
    for pkt in flood:
        if window[0] <= pkt.accept_cycle <= window[1] and pkt.key not in lost_keys:
            while_full[pkt.port] += 1
    env.log.info(f"lossless fill: flood packets admitted per port while full {while_full}")
    env.log.info(f"lossless fill: {len(flood)} flood packets taken in {span} cycles, "
                 f"{len(sent)} copies sent in {max(sent) - min(sent)} cycles")
    record_result(f"pending_full_lossless_{num_ports}ports",
                  {"packets": len(packets), "dropped": len(lost),
                   "unicast_probes_dropped": len(lost_unicast),
                   "multicast_probes_dropped": len(lost_probes), "model_drops": expected,
                   "tolerance": tolerance, "multicast_admitted": admitted,
                   "admission_bound": bound, "watermark": watermark,
                   "flood_cycles": span, "admitted_while_full": while_full})
    env.log.info(f"lossless fill: {len(packets)} packets, {len(lost)} dropped "
                 f"({len(lost_unicast)} unicast, {len(lost_probes)} multicast probes), model "
                 f"{expected}, {admitted} multicast admitted against a bound of {bound}")
    await finish_counted(env, "pending_full_lossless")
    if probes_kept:
        raise ExpectedShortfall(f"no probe of port 0 was dropped while the pending queue was "
                                f"full ({len(lost)} flood packets dropped against {expected} "
                                f"from the model, PEND_WATERMARK {watermark})")


class PendingPartner:
    """A link partner sending lossless multicast and unicast at line rate that stops
    starting frames a fixed time after o_xoff rises and resumes when it falls."""

    def __init__(self, env, port, group, dest, cls, grace):
        self.env = env
        self.port = port
        self.group = group
        self.dest = dest
        self.cls = cls
        self.grace = grace
        self.sent = []
        self.stops = 0

    def held(self):
        edges = self.env.xoff_history(self.port, LOSSLESS_GROUP)
        return bool(edges) and edges[-1][3] and self.env.cycle >= edges[-1][0] + self.grace

    async def run(self, stop_cycle):
        env = self.env
        stopped = False
        while env.cycle < stop_cycle:
            await RisingEdge(env.dut.clk)
            if env.schedule[self.port] or not env.sources[self.port].idle():
                continue
            if self.held():
                self.stops += not stopped
                stopped = True
                continue
            stopped = False
            if len(self.sent) % 2:
                pkt = env.make_packet(self.port, self.dest, 64, tc=self.cls,
                                      pg=LOSSLESS_GROUP, start=env.cycle)
            else:
                pkt = env.make_multicast(self.port, self.group, size=64, tc=self.cls,
                                         pg=LOSSLESS_GROUP, start=env.cycle)
            env.send(pkt)
            self.sent.append(pkt)


@cocotb.test()
async def pending_xoff_guard(dut):
    """Lossy multicast fills its share of the pending queue while lossless multicast and
    diverted unicast wait behind it; the pending XOFF threshold pauses the lossless ports
    and the reserve covers what they send after it, so no lossless packet is dropped."""
    env, model = make_env(dut, seed=107, hook=False)
    env.watchdog(150000)
    await env.start()
    num_ports = env.num_ports
    lossy_ports = range(num_ports // 2)
    lossless_ports = range(num_ports // 2, num_ports)
    env.bus_rate_ports = set(lossy_ports)
    lossless_class = 1
    pend_xoff = 24
    grace = 200
    # per port the threshold, the frames started within the grace, and those still
    # between the port and the decision
    per_port = pend_xoff + -(-grace // int(traffic.wire_cycles(64))) + 4
    needed = per_port * len(lossless_ports)
    # a lossy share of 256 entries keeps the lossy copies inside the descriptor pool
    reserve = PEND_DEPTH - 256
    assert reserve >= needed
    # the one-cell frames sent after o_xoff go to headroom, which leaves the shared pool
    headroom = 2 * per_port
    pg_cfg = priority_groups(env, headroom=headroom, pend_xoff=pend_xoff,
                             pend_xon=pend_xoff // 3)
    q_cfg = [QCfg(lossless=cls == lossless_class) for cls in range(env.num_classes)]
    # lossy copies may not take the descriptors of the lossless ones either
    shared = model.glb.shared_size - headroom * num_ports
    await program(env, model, pg_cfg=pg_cfg, q_cfg=q_cfg,
                  glb=GlbCfg(shared_size=shared, desc_reserve=512, pend_reserve=reserve))
    quads = list(range(FLOOD, FLOOD + num_ports // 4))
    for index, group in enumerate(quads):
        await write_group(env, model, group, mask_of(range(4 * index, 4 * index + 4)))
    await write_group(env, model, PAIR, mask_of((0, 1)))

    # back-to-back lossy multicast over the lossy classes fills the lossy share and stays
    # above it while the partners run
    start = env.cycle + 10
    length = 2000 if num_ports == 4 else 1200
    lossy_classes = [cls for cls in range(env.num_classes) if cls != lossless_class]
    per_port = 1000 if num_ports == 4 else 300
    storm = []
    for port in lossy_ports:
        for index in range(per_port):
            pkt = env.make_multicast(port, quads[index % len(quads)], size=STORM_SIZE,
                                     tc=lossy_classes[index % len(lossy_classes)],
                                     pg=LOSSY_GROUP, start=start)
            env.send(pkt)
            storm.append(pkt)
    partners = [PendingPartner(env, port, PAIR, (port + 1) % num_ports, lossless_class, grace)
                for port in lossless_ports]
    probe = PendingProbe(env)
    for partner in partners:
        cocotb.start_soon(partner.run(start + length))
    await ClockCycles(dut.clk, start + length - env.cycle + 1)
    await wait_fed(env)
    probe.stop()
    await env.drain()

    lossless = [pkt for partner in partners for pkt in partner.sent]
    lost = [pkt.key for pkt in lossless if len(pkt.delivered) != len(pkt.destinations)]
    if lost:
        env.scoreboard.error(f"{len(lost)} of {len(lossless)} lossless packets lost copies")
    paused = [port for port in lossless_ports
              if any(level for _, _, _, level in env.xoff_history(port, LOSSLESS_GROUP))]
    if paused != list(lossless_ports):
        env.scoreboard.error(f"o_xoff rose on ports {paused} only")
    if await env.regs.read("IRQ_STATUS") & IRQ_BITS["PENDING_FULL"]:
        env.scoreboard.error("IRQ_STATUS.PENDING_FULL set")
    watermark = await env.regs.read("PEND_WATERMARK")
    if not PEND_DEPTH - reserve <= watermark < PEND_DEPTH:
        env.scoreboard.error(f"PEND_WATERMARK is {watermark}, expected at least the lossy "
                             f"share {PEND_DEPTH - reserve} and below {PEND_DEPTH}")

    # a packet check drops both copies and counts once, a queue check one copy in its queue
    counts = await env.regs.drop_counts()
    if not counts[Drop.PENDING_FULL]:
        env.scoreboard.error("no lossy packet was dropped as DROP_PENDING_FULL, so the lossy "
                             "share never filled")
    packet_drops = counts[Drop.PENDING_FULL] + counts[Drop.INGRESS] + counts[Drop.DESC_POOL]
    queue_drops = 0
    for egress in range(num_ports):
        for cls in lossy_classes:
            queue_drops += await env.regs.read("Q_DROP_COUNT", port=egress, entry=cls)
    lost_copies = sum(len(pkt.destinations) - len(pkt.delivered) for pkt in storm)
    lost_packets = sum(1 for pkt in storm if not pkt.delivered)
    if lost_copies != queue_drops + 4 * packet_drops or lost_packets < packet_drops:
        env.scoreboard.error(f"{lost_copies} storm copies and {lost_packets} whole packets "
                             f"lost, counters give {queue_drops} queue drops and "
                             f"{packet_drops} packet drops")
    others = [(DROP_NAMES.get(code, code), n) for code, n in enumerate(counts) if n and code
              not in (Drop.PENDING_FULL, Drop.INGRESS, Drop.DESC_POOL, Drop.QUEUE_CELLS,
                      Drop.QUEUE_DESC)]
    if others:
        env.scoreboard.error(f"unexpected drops {others}")
    record_result(f"pending_xoff_guard_{num_ports}ports",
                  {"reserve": reserve, "needed": needed, "watermark": watermark,
                   "pend_used_read": probe.largest, "lossless_packets": len(lossless),
                   "partner_stops": [p.stops for p in partners],
                   "drops": {DROP_NAMES.get(c, c): n for c, n in enumerate(counts) if n}})
    env.log.info(f"guard: reserve {reserve} for {needed}, PEND_WATERMARK {watermark}, PEND_USED read up to "
                 f"{probe.largest}, partner stops {[p.stops for p in partners]}, "
                 f"{len(lossless)} lossless packets, drops "
                 f"{[(DROP_NAMES.get(c, c), n) for c, n in enumerate(counts) if n]}")
    await finish_counted(env, "pending_xoff_guard")


# pytest entry points; the builds are shared with the other top-level tests

TESTS = ["pending_full_lossy_unicast", "pending_full_lossless", "pending_xoff_guard"]


# at 4 ports the probes of port 0 always find a free entry
@pytest.mark.parametrize("testcase", [
    pytest.param(name, marks=pytest.mark.xfail(
        reason="no probe of port 0 is dropped while the pending queue is full at 4 ports",
        raises=ExpectedShortfall, strict=True)) if name == "pending_full_lossless" else name
    for name in TESTS])
def test_pending_full_small(monkeypatch, testcase):
    run_top_module(monkeypatch, "test_pending_full", "small", testcase)


# make test runs the lossless case at 16 ports and make measure the other two
@pytest.mark.slow
@pytest.mark.parametrize("testcase", [name if name == "pending_full_lossless"
                                      else pytest.param(name, marks=pytest.mark.measure)
                                      for name in TESTS])
def test_pending_full_full(monkeypatch, testcase):
    run_top_module(monkeypatch, "test_pending_full", "full", testcase)
