import copy

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge

import traffic
from model.tn_model import FREE_MARGIN, Drop, GlbCfg, PgCfg, QCfg, cells_of
from regs import DROP_REASONS, IRQ_BITS, default_shared_size
from test_admission import make_env, meta_of, program
from test_corners import accepted, wait_for
from tn_env import run_top_module

SETTLE = 200
REGISTER_READ = 8


def queue_index(env, port, cls):
    return port * env.num_classes + cls


def split_queue(env, queue):
    port, cls = divmod(queue, env.num_classes)
    return {"port": port, "entry": cls}


async def admitted_in_model(env, model, packets):
    """Decide packets in the model in the order given and mark the drops it expects."""
    verdicts = []
    for pkt in packets:
        verdict = model.admit(pkt.port, meta_of(pkt), pkt.size, tag=pkt.key)
        if not verdict.admit:
            pkt.expect_drop = int(verdict.reason)
        verdicts.append(verdict)
    return verdicts


async def check_counts(env, model, reasons, queues, where):
    for reason in reasons:
        value = await env.regs.read("DROP_COUNT", int(reason))
        if value != model.drop_count(reason):
            env.scoreboard.error(f"{where}: DROP_COUNT[{reason.name}] is {value}, "
                                 f"model {model.drop_count(reason)}")
    for queue in queues:
        value = await env.regs.read("Q_DROP_COUNT", **split_queue(env, queue))
        if value != model.q_drop_count(queue):
            env.scoreboard.error(f"{where}: Q_DROP_COUNT of queue {queue} is {value}, "
                                 f"model {model.q_drop_count(queue)}")


# multicast dropped by the ingress limit

LIMIT_GROUP = 2
LIMIT_MIN = 8
# the shared pool is sized so that alpha code 0 gives the group 8 shared cells
LIMIT_FREE = 1024
LIMIT_TABLE_GROUP = 9


@cocotb.test()
async def mcast_ingress_limit(dut):
    """Multicast packets doomed by the ingress limit of a lossy group are dropped once as
    DROP_INGRESS, take no pending entry and return their cells; a packet within the limit
    reaches every port of the group."""
    env, model, _ = make_env(dut, seed=61, line_rate=False, hook=True)
    env.watchdog(60000)
    await env.start()
    regs = env.regs
    pg_cfg = [PgCfg() for _ in range(env.num_classes)]
    pg_cfg[LIMIT_GROUP] = PgCfg(min=LIMIT_MIN, alpha=0)
    await program(env, model, pg_cfg=pg_cfg,
                  glb=GlbCfg(shared_size=LIMIT_FREE + FREE_MARGIN))
    mask = 0b1101
    await env.write_group(LIMIT_TABLE_GROUP, mask)
    model.write_group(LIMIT_TABLE_GROUP, mask)
    sender = 1
    steps = [("multicast", 9216), ("multicast", 1000), ("unicast", 9216), ("multicast", 5000)]
    for kind, size in steps:
        if kind == "multicast":
            pkt = env.make_multicast(sender, LIMIT_TABLE_GROUP, size=size, tc=LIMIT_GROUP,
                                     start=env.cycle + 5)
        else:
            pkt = env.make_packet(sender, 3, size, tc=LIMIT_GROUP, start=env.cycle + 5)
        verdict, = await admitted_in_model(env, model, [pkt])
        await regs.write("PEND_WATERMARK", 0)
        env.send(pkt)
        await env.drain()
        if pkt.mcast and not verdict.admit:
            watermark = await regs.read("PEND_WATERMARK")
            if watermark:
                env.scoreboard.error(f"PEND_WATERMARK is {watermark} after a doomed "
                                     f"{size}-byte multicast packet")
        cells = await regs.read("ING_CELLS", port=sender, entry=LIMIT_GROUP)
        if cells:
            env.scoreboard.error(f"ING_CELLS[{sender}][{LIMIT_GROUP}] is {cells} after the "
                                 f"{size}-byte {kind} packet drained")
        env.log.info(f"{size}-byte {kind}: model {verdict.reason.name}, delivered to "
                     f"{sorted(port for port, _, _ in pkt.delivered)}")

    if model.drop_count(Drop.INGRESS) != 3:
        env.scoreboard.error(f"the model dooms {model.drop_count(Drop.INGRESS)} packets, "
                             f"the stimulus needs 3")
    queues = [queue_index(env, port, LIMIT_GROUP) for port in range(env.num_ports)]
    await check_counts(env, model, (Drop.INGRESS, Drop.HEADROOM, Drop.PENDING_FULL), queues,
                       "ingress limit")
    await env.check_drops()
    await env.check_idle_counters()
    await env.check_pending_idle()
    env.assert_clean()


# two admissions into the last free cell or descriptor

LANE_CLASS = 2
LANE_LIMIT = 8
LANE_SIZES = (64, 200)


async def decide_pair(env, model, pair, queues, reason, where):
    """Send two packets that end in one cycle and find the lane order whose model outcome
    the registers show; which port takes lane 0 is left open."""
    for pkt in pair:
        env.send(pkt)
    await wait_for(env, accepted(pair), 4000, f"{where}: the pair")
    await ClockCycles(env.dut.clk, SETTLE)
    if pair[0].accept_cycle != pair[1].accept_cycle:
        env.scoreboard.error(f"{where}: the pair ended in cycles {pair[0].accept_cycle} and "
                             f"{pair[1].accept_cycle}, not in one cycle")

    async def observe():
        seen = []
        for queue in queues:
            where_q = split_queue(env, queue)
            seen += [await env.regs.read("Q_CELLS", **where_q),
                     await env.regs.read("Q_DESC", **where_q),
                     await env.regs.read("Q_DROP_COUNT", **where_q)]
        seen += [await env.regs.read("DROP_COUNT", int(reason)),
                 await env.regs.read("DESC_USED")]
        return seen

    def predict(trial):
        expected = []
        for queue in queues:
            expected += [trial.q_cells(queue), trial.q_desc(queue), trial.q_drop_count(queue)]
        return expected + [trial.drop_count(reason), trial.desc_used()]

    seen = await observe()
    outcomes = []
    for order in (pair, pair[::-1]):
        trial = copy.deepcopy(model)
        verdicts = [trial.admit(pkt.port, meta_of(pkt), pkt.size, tag=pkt.key)
                    for pkt in order]
        outcomes.append((order, predict(trial), verdicts))
    for order, expected, verdicts in outcomes:
        if expected == seen:
            if [v.admit for v in verdicts] != [True, False] or verdicts[1].reason != reason:
                env.scoreboard.error(f"{where}: the model does not admit exactly the lane 0 "
                                     f"packet, stimulus broken")
            await admitted_in_model(env, model, order)
            return order[0]
    env.scoreboard.error(f"{where}: registers {seen} match neither lane order "
                         f"{[expected for _, expected, _ in outcomes]}")
    return None


@cocotb.test()
async def last_cell_lanes(dut):
    """Two packets decided in one cycle find room for one: in a queue one cell below its
    threshold, with packets of one and two cells, and at the last descriptor of the pool,
    to two queues. Exactly one is admitted, and counts and egress agree on which."""
    env, model, _ = make_env(dut, seed=67, line_rate=False, hook=True)
    env.watchdog(60000)
    await env.start()
    regs = env.regs
    egress = 3

    # queue cells, no shared pool so the threshold is the queue minimum
    q_cfg = [QCfg() for _ in range(env.num_classes)]
    q_cfg[LANE_CLASS] = QCfg(min=LANE_LIMIT, alpha=(0, 0, 0))
    await program(env, model, q_cfg=q_cfg, glb=GlbCfg(shared_size=0))
    env.set_pause(egress, LANE_CLASS, 1)
    fill = [env.make_packet(0, egress, 64, tc=LANE_CLASS, start=env.cycle + 5)
            for _ in range(LANE_LIMIT - 1)]
    await admitted_in_model(env, model, fill)
    for pkt in fill:
        env.send(pkt)
    await wait_for(env, accepted(fill), 4000, "the filling packets")
    await ClockCycles(dut.clk, SETTLE)

    # the longer packet starts earlier by its extra beats, so both end together
    start = env.cycle + 10
    extra = (LANE_SIZES[1] - LANE_SIZES[0]) // traffic.BUS_BYTES
    pair = [env.make_packet(1, egress, LANE_SIZES[0], tc=LANE_CLASS, start=start + extra),
            env.make_packet(2, egress, LANE_SIZES[1], tc=LANE_CLASS, start=start)]
    queue = queue_index(env, egress, LANE_CLASS)
    winner = await decide_pair(env, model, pair, [queue], Drop.QUEUE_CELLS, "last cell")
    env.set_pause(egress, LANE_CLASS, 0)
    await env.drain()
    if winner is not None:
        delivered = [pkt.key for pkt in pair if pkt.delivered]
        if delivered != [winner.key]:
            env.scoreboard.error(f"last cell: {delivered} delivered, counts admit {winner.key}")

    # last descriptor of the pool, two packets to two queues
    await program(env, model, q_cfg=[QCfg() for _ in range(env.num_classes)],
                  glb=GlbCfg(shared_size=default_shared_size(env.num_ports, env.num_cells,
                                                             env.num_classes),
                             desc_reserve=model.desc_cap - 1))
    targets = (2, 0)
    for port in targets:
        env.set_pause(port, 0, 1)
    start = env.cycle + 10
    pair = [env.make_packet(1, targets[0], 64, start=start),
            env.make_packet(3, targets[1], 64, start=start)]
    queues = [queue_index(env, port, 0) for port in targets]
    winner = await decide_pair(env, model, pair, queues, Drop.DESC_POOL, "last descriptor")
    for port in targets:
        env.set_pause(port, 0, 0)
    await env.drain()
    if winner is not None:
        delivered = [pkt.key for pkt in pair if pkt.delivered]
        if delivered != [winner.key]:
            env.scoreboard.error(f"last descriptor: {delivered} delivered, counts admit "
                                 f"{winner.key}")

    await regs.write("DESC_RESERVE", 0)
    await regs.commit()
    await check_counts(env, model, (Drop.QUEUE_CELLS, Drop.DESC_POOL), [], "end")
    await env.check_drops()
    await env.check_idle_counters()
    env.assert_clean()


# release with other chains ahead

RELEASE_SIZE = 9216
RELEASE_GROUP_BASE = 20


@cocotb.test()
async def release_chains_ahead(dut):
    """Broadcast pairs of 72-cell packets finish on every port at about the same time, so
    their chains queue in the release path; the last cell is freed within the bound for
    one chain plus 7 cycles for each cell of the others."""
    env, model, _ = make_env(dut, seed=71, line_rate=False)
    env.watchdog(60000)
    await env.start()
    num_ports = env.num_ports
    chains = num_ports // 2
    for index in range(chains):
        await env.write_group(RELEASE_GROUP_BASE + index, 0b11 << (2 * index))
    for port in range(num_ports):
        env.set_pause(port, 0, 1)
    start = env.cycle + 10
    packets = [env.make_multicast(index, RELEASE_GROUP_BASE + index, size=RELEASE_SIZE,
                                  start=start) for index in range(chains)]
    for pkt in packets:
        env.send(pkt)
    await wait_for(env, accepted(packets), 6000, "the multicast packets")
    await ClockCycles(dut.clk, SETTLE)

    cells = cells_of(RELEASE_SIZE)
    held = await env.regs.read("FREE_COUNT")
    if held != env.num_cells - chains * cells:
        env.scoreboard.error(f"FREE_COUNT is {held} with every copy queued, expected "
                             f"{env.num_cells - chains * cells}")
    for port in range(num_ports):
        env.set_pause(port, 0, 0)
    await wait_for(env, lambda: env.scoreboard.outstanding() == 0, 6000, "every copy")
    ends = [cycle for pkt in packets for _, cycle, _ in pkt.delivered]
    last = max(ends)
    bound = 3 * num_ports + 7 * cells + 16 + 7 * cells * (chains - 1)
    free = await env.regs.read("FREE_COUNT")
    while free != env.num_cells and env.cycle - last <= bound + REGISTER_READ:
        free = await env.regs.read("FREE_COUNT")
    lag = env.cycle - last
    if free != env.num_cells:
        env.scoreboard.error(f"FREE_COUNT is {free} {lag} cycles after the last copy, bound "
                             f"{bound} and one register read")
    env.log.info(f"last copies ended within {last - min(ends)} cycles of each other, every "
                 f"cell free {lag} cycles after the last (bound {bound})")
    await env.drain()
    await env.check_drops()
    await env.check_idle_counters()
    env.assert_clean()


# o_rx_tready under uniform line-rate traffic

# the write arbiter grants the head cell of a port within 8 cycles
GRANT_CYCLES = 8
UNIFORM_PHASES = ((traffic.SizeDist(mix=traffic.RANDOM_MIX), 4000),
                  (traffic.SizeDist(fixed=129), 3000))


class StallProbe:
    """Runs of cycles in which an ingress port holds a beat that is not taken. A first beat
    whose metadata word is not yet held is left out."""

    def __init__(self, env):
        self.env = env
        self.longest = [0] * env.num_ports
        self.long_runs = []
        self.stall_cycles = 0
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        runs = [0] * self.env.num_ports
        held = 0
        inside = 0
        while self.running:
            await FallingEdge(dut.clk)
            valid = int(dut.rx_tvalid_all.value)
            ready = int(dut.rx_tready_all.value)
            last = int(dut.rx_tlast_all.value)
            meta = int(dut.meta_valid_all.value) & int(dut.meta_ready_all.value)
            fire = valid & ready
            counted = valid & ~ready & ~(~inside & ~held)
            for port in range(self.env.num_ports):
                if counted >> port & 1:
                    runs[port] += 1
                    self.stall_cycles += 1
                    self.longest[port] = max(self.longest[port], runs[port])
                    if runs[port] == GRANT_CYCLES + 1:
                        self.long_runs.append((port, self.env.cycle - GRANT_CYCLES))
                else:
                    runs[port] = 0
            held = (held & ~(fire & ~inside)) | meta
            inside = (inside | fire) & ~(fire & last)


@cocotb.test()
async def rx_ready_uniform(dut):
    """Uniform unicast at line rate on every port, a size mix and then 129-byte frames;
    o_rx_tready is never low for longer than the write grant latency."""
    env, _, _ = make_env(dut, seed=73, line_rate=True)
    env.watchdog(200000)
    await env.start()
    probe = StallProbe(env)
    start = env.cycle + 10
    for sizes, length in UNIFORM_PHASES:
        env.send_uniform(start, start + length, 1.0, sizes)
        start += length
    await env.drain()
    probe.running = False
    for port, cycle in probe.long_runs[:10]:
        env.scoreboard.error(f"o_rx_tready of port {port} low with a beat waiting for more "
                             f"than {GRANT_CYCLES} cycles from cycle {cycle}")
    env.log.info(f"{len(env.scoreboard.sent)} packets, {probe.stall_cycles} stall cycles, "
                 f"longest run per port {probe.longest}")
    await env.check_drops(allow_congestion=True)
    await env.check_idle_counters()
    env.assert_clean()


# flush held by i_tx_tready

FLUSH_PORT = 1
FLUSH_QUEUED = 6
FLUSH_HOLD = 3000
FLUSH_POLL = 200


def hold_egress(env, port, held):
    # the environment paces egress by a wire credit, and a credit far below zero keeps
    # i_tx_tready low until it is given back
    env.tx_credit[port] = -1e12 if held else 0.0


@cocotb.test()
async def flush_held_by_tready(dut):
    """A flush of a port whose first beat is presented and never taken does not finish;
    once i_tx_tready rises the started packet leaves whole, the rest are discarded or
    sent whole, new packets are dropped at admission, and FLUSH_DONE is set."""
    env, _, _ = make_env(dut, seed=79, line_rate=True)
    env.watchdog(80000)
    await env.start()
    regs = env.regs
    tx_bit = 1 << FLUSH_PORT

    env.set_pause(FLUSH_PORT, 0, 1)
    queued = [env.make_packet(0, FLUSH_PORT, 1518, start=env.cycle + 5)
              for _ in range(FLUSH_QUEUED)]
    for pkt in queued:
        env.send(pkt)
    await wait_for(env, accepted(queued), 8000, "the queued packets")
    await ClockCycles(dut.clk, SETTLE)
    hold_egress(env, FLUSH_PORT, True)
    env.set_pause(FLUSH_PORT, 0, 0)
    await wait_for(env, lambda: int(dut.tx_tvalid_all.value) & tx_bit, 2000,
                   "the first beat on the held port")
    await ClockCycles(dut.clk, 10)

    await regs.write("FLUSH", tx_bit)
    late = [env.make_packet(2, FLUSH_PORT, 300, start=env.cycle + 20) for _ in range(2)]
    for pkt in late:
        pkt.expect_drop = DROP_REASONS["DROP_FLUSH"]
        env.send(pkt)
    held_until = env.cycle + FLUSH_HOLD
    while env.cycle < held_until:
        if await regs.read("FLUSH_DONE") & tx_bit:
            env.scoreboard.error(f"FLUSH_DONE set in cycle {env.cycle} while i_tx_tready is "
                                 f"low inside a packet")
            break
        if not int(dut.tx_tvalid_all.value) & tx_bit:
            env.scoreboard.error(f"o_tx_tvalid fell in cycle {env.cycle} before its beat "
                                 f"was taken")
            break
        await ClockCycles(dut.clk, FLUSH_POLL)
    if any(pkt.delivered for pkt in queued):
        env.scoreboard.error("a packet left while i_tx_tready was low")

    hold_egress(env, FLUSH_PORT, False)
    released = env.cycle
    done_at = None
    for _ in range(200):
        if await regs.read("FLUSH_DONE") & tx_bit:
            done_at = env.cycle
            break
        await ClockCycles(dut.clk, 20)
    if done_at is None:
        env.scoreboard.error("FLUSH_DONE not set after i_tx_tready rose")
    status = await regs.read("IRQ_STATUS")
    if not status & IRQ_BITS["FLUSH_DONE"]:
        env.scoreboard.error("IRQ_STATUS.FLUSH_DONE not set with FLUSH_DONE")

    sent = [pkt for pkt in queued if pkt.delivered]
    if not queued[0].delivered:
        env.scoreboard.error("the started packet was not completed")
    if sent != queued[:len(sent)]:
        env.scoreboard.error(f"packets sent out of order around the flush: "
                             f"{[pkt.seq for pkt in sent]}")
    if len(sent) == FLUSH_QUEUED:
        env.scoreboard.error("the flush discarded none of the queued packets")
    for pkt in queued[len(sent):]:
        pkt.expect_drop = DROP_REASONS["DROP_FLUSH"]
    discarded = FLUSH_QUEUED - len(sent) + len(late)
    flushed = await regs.read("DROP_COUNT", DROP_REASONS["DROP_FLUSH"])
    queue_drops = await regs.read("Q_DROP_COUNT", port=FLUSH_PORT, entry=0)
    if (flushed, queue_drops) != (discarded, discarded):
        env.scoreboard.error(f"DROP_FLUSH {flushed} and Q_DROP_COUNT {queue_drops}, "
                             f"expected {discarded} ({len(sent)} of {FLUSH_QUEUED} sent)")
    env.log.info(f"{len(sent)} of {FLUSH_QUEUED} queued packets sent, FLUSH_DONE "
                 f"{done_at - released if done_at else None} cycles after i_tx_tready rose")

    await regs.write("FLUSH", 0)
    await regs.write("IRQ_STATUS", IRQ_BITS["FLUSH_DONE"])
    after = env.make_packet(3, FLUSH_PORT, 500, start=env.cycle + 5)
    env.send(after)
    await env.drain()
    if not after.delivered:
        env.scoreboard.error("a packet sent after the flush was cleared did not leave")
    await env.check_drops()
    await env.check_idle_counters()
    env.assert_clean()


# metadata word long before its packet

META_PORT = 2
META_HOLD = 3000
META_LATE = 400
META_READY_CYCLES = 2


class MetaProbe:
    """Cycles of the metadata and first-beat handshakes of one port."""

    def __init__(self, env, port):
        self.env = env
        self.bit = 1 << port
        self.words = []
        self.first_beats = []
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        inside = False
        while self.running:
            await FallingEdge(dut.clk)
            if int(dut.meta_valid_all.value) & int(dut.meta_ready_all.value) & self.bit:
                self.words.append(self.env.cycle)
            if int(dut.rx_tvalid_all.value) & int(dut.rx_tready_all.value) & self.bit:
                if not inside:
                    self.first_beats.append(self.env.cycle)
                inside = not int(dut.rx_tlast_all.value) & self.bit


def offer_word(env, pkt):
    env.scoreboard.add(pkt)
    env.meta_queue[pkt.port].append(pkt)
    env.meta_wake.set()


def offer_data(env, pkt):
    env.inflight[pkt.port].append(pkt)
    env.sources[pkt.port].send(pkt.data, pkt.error)


@cocotb.test()
async def meta_held_early(dut):
    """A metadata word taken thousands of cycles before its packet is held, the next word
    waits until the packet's first beat is taken, and a packet without its word is not
    taken; other ports run meanwhile and every packet follows its own word."""
    env, _, _ = make_env(dut, seed=83, line_rate=False)
    env.watchdog(60000)
    await env.start()
    probe = MetaProbe(env, META_PORT)
    packets = [env.make_packet(META_PORT, 3, 300, tc=1),
               env.make_packet(META_PORT, 0, 1000, tc=0),
               env.make_packet(META_PORT, 1, 64, tc=1)]

    offer_word(env, packets[0])
    offer_word(env, packets[1])
    others = [env.make_packet(port, (port + 1) % env.num_ports, 500, start=env.cycle + 50 * n)
              for n in range(8) for port in (0, 1, 3)]
    for pkt in others:
        env.send(pkt)
    await ClockCycles(dut.clk, META_HOLD)
    if len(probe.words) != 1:
        env.scoreboard.error(f"{len(probe.words)} words taken on port {META_PORT} before its "
                             f"packet, expected 1")
    if not all(pkt.delivered for pkt in others):
        env.scoreboard.error("the other ports' packets did not leave while a word was held")

    offer_data(env, packets[0])
    await wait_for(env, lambda: len(probe.words) == 2, 200, "the second word")
    if probe.first_beats and len(probe.words) == 2:
        lag = probe.words[1] - probe.first_beats[0]
        if not 0 < lag <= META_READY_CYCLES:
            env.scoreboard.error(f"the second word was taken {lag} cycles after the first beat "
                                 f"of its predecessor")

    # a packet without its word waits
    offer_data(env, packets[1])
    await wait_for(env, accepted(packets[1:2]), 2000, "the second packet")
    offer_data(env, packets[2])
    await ClockCycles(dut.clk, META_LATE)
    if len(probe.first_beats) != 2:
        env.scoreboard.error(f"{len(probe.first_beats)} first beats taken with 2 words held")
    offer_word(env, packets[2])
    await env.drain()
    probe.running = False
    for pkt in packets:
        ports = [port for port, _, _ in pkt.delivered]
        if ports != [pkt.dest]:
            env.scoreboard.error(f"packet {pkt.seq} of port {META_PORT} left on {ports}, "
                                 f"its word named {pkt.dest}")
    await env.check_drops()
    await env.check_idle_counters()
    env.assert_clean()


# free and charge to one ingress group

CHARGE_SIZES = traffic.SizeDist(low=8, high=140)
CHARGE_ROUNDS = 3
CHARGE_LENGTH = 1500


async def quiet_counts(env, mins, where):
    """With egress paused and ingress idle, each group's cells sit in the one queue it
    feeds, and the shared part is what lies above the group minimum."""
    regs = env.regs
    shared = 0
    for port in range(env.num_ports):
        egress = (port + 1) % env.num_ports
        for group in range(env.num_classes):
            ing = await regs.read("ING_CELLS", port=port, entry=group)
            queued = await regs.read("Q_CELLS", port=egress, entry=group)
            if ing != queued:
                env.scoreboard.error(f"{where}: ING_CELLS[{port}][{group}] is {ing}, "
                                     f"Q_CELLS[{egress}][{group}] is {queued}")
            shared += max(0, ing - mins[group])
    value = await regs.read("SHARED_USED")
    if value != shared:
        env.scoreboard.error(f"{where}: SHARED_USED is {value}, the group minimums leave "
                             f"{shared}")
    return shared


@cocotb.test()
async def free_and_charge(dut):
    """Every port streams short packets of every group to the next port at the bus rate,
    so the group's cells are charged and freed in the same cycles over and over; at each
    pause the counts agree with the queued cells exactly."""
    env, model, _ = make_env(dut, seed=89, line_rate=False)
    env.watchdog(120000)
    await env.start()
    mins = [1 + group for group in range(env.num_classes)]
    await program(env, model, pg_cfg=[PgCfg(min=value) for value in mins])
    classes = range(env.num_classes)
    for round_index in range(CHARGE_ROUNDS):
        start = env.cycle + 10
        batch = []
        for port in range(env.num_ports):
            for begin, size in traffic.bernoulli_schedule(env.rng, start, start + CHARGE_LENGTH,
                                                          1.0, CHARGE_SIZES, line_rate=False):
                group = env.rng.choice(classes)
                pkt = env.make_packet(port, (port + 1) % env.num_ports, size, tc=group,
                                      start=begin)
                env.send(pkt)
                batch.append(pkt)
        await ClockCycles(dut.clk, CHARGE_LENGTH // 2)
        for port in range(env.num_ports):
            for group in classes:
                env.set_pause(port, group, 1)
        await wait_for(env, accepted(batch), 4 * CHARGE_LENGTH, "the batch")
        await ClockCycles(dut.clk, SETTLE)
        shared = await quiet_counts(env, mins, f"round {round_index}")
        env.log.info(f"round {round_index}: {len(batch)} packets, {shared} shared cells at "
                     f"the pause")
        for port in range(env.num_ports):
            for group in classes:
                env.set_pause(port, group, 0)
        await env.drain()
    await env.check_drops(allow_congestion=True)
    await env.check_idle_counters()
    env.assert_clean()


TESTS = ["mcast_ingress_limit", "last_cell_lanes", "release_chains_ahead", "rx_ready_uniform",
         "flush_held_by_tready", "meta_held_early", "free_and_charge"]
FULL_TESTS = ["release_chains_ahead", "rx_ready_uniform"]


@pytest.mark.parametrize("testcase", TESTS)
def test_spec_cases_small(monkeypatch, testcase):
    run_top_module(monkeypatch, "test_spec_cases", "small", testcase)


@pytest.mark.slow
@pytest.mark.parametrize("testcase", FULL_TESTS)
def test_spec_cases_full(monkeypatch, testcase):
    run_top_module(monkeypatch, "test_spec_cases", "full", testcase)
