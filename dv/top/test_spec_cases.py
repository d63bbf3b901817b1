import copy

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge

import traffic
from model.tn_model import FREE_MARGIN, Drop, GlbCfg, PgCfg, QCfg, cells_of
from regs import default_shared_size
from test_admission import make_env, meta_of, program
from test_corners import accepted, wait_for
from tn_env import HandshakeProbe, run_top_module, stream_frame

SETTLE = 200


def queue_index(env, port, cls):
    return port * env.num_classes + cls


def split_queue(env, queue):
    port, cls = divmod(queue, env.num_classes)
    return {"port": port, "entry": cls}


def decide_in_model(model, packets):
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
        verdict, = decide_in_model(model, [pkt])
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
            env.log.info(f"{where}: port {order[0].port} took lane 0 and port {order[1].port} "
                         f"was dropped as {verdicts[1].reason.name}")
            if [v.admit for v in verdicts] != [True, False] or verdicts[1].reason != reason:
                env.scoreboard.error(f"{where}: the model does not admit exactly the lane 0 "
                                     f"packet, stimulus broken")
            decide_in_model(model, order)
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

    # last cell of a queue, whose threshold is its minimum while the shared pool is empty
    q_cfg = [QCfg() for _ in range(env.num_classes)]
    q_cfg[LANE_CLASS] = QCfg(min=LANE_LIMIT, alpha=(0, 0, 0))
    await program(env, model, q_cfg=q_cfg, glb=GlbCfg(shared_size=0))
    env.set_pause(egress, LANE_CLASS, 1)
    fill = [env.make_packet(0, egress, 64, tc=LANE_CLASS, start=env.cycle + 5)
            for _ in range(LANE_LIMIT - 1)]
    decide_in_model(model, fill)
    for pkt in fill:
        env.send(pkt)
    await wait_for(env, accepted(fill), 4000, "the filling packets")
    await ClockCycles(dut.clk, SETTLE)

    # the longer packet starts earlier by its extra beats to end in the same cycle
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
        self.meta_waits = 0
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
            stalled = valid & ~ready
            counted = stalled & (inside | held)
            self.meta_waits += bin(stalled & ~counted).count("1")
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
    env.log.info(f"{len(env.scoreboard.sent)} packets, {probe.stall_cycles} stall cycles and "
                 f"{probe.meta_waits} first-beat waits for a word, longest run per port "
                 f"{probe.longest}")
    await env.check_drops(allow_congestion=True)
    await env.check_idle_counters()
    env.assert_clean()


# metadata word long before its packet

META_PORT = 2
META_HOLD = 3000
META_LATE = 400
META_READY_CYCLES = 2


def offer_word(env, pkt):
    env.scoreboard.add(pkt)
    env.meta_queue[pkt.port].append(pkt)
    env.meta_wake.set()


def offer_data(env, pkt):
    env.inflight[pkt.port].append(pkt)
    env.sources[pkt.port].send_nowait(stream_frame(pkt.data, pkt.error))


@cocotb.test()
async def meta_held_early(dut):
    """A metadata word taken thousands of cycles before its packet is held, the next word
    waits until the packet's first beat is taken, and a packet without its word is not
    taken; other ports run meanwhile and every packet follows its own word."""
    env, _, _ = make_env(dut, seed=83, line_rate=False)
    env.watchdog(60000)
    await env.start()
    words = HandshakeProbe(env, META_PORT, "meta")
    beats = HandshakeProbe(env, META_PORT, "rx")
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
    if len(words.transfers) != 1:
        env.scoreboard.error(f"{len(words.transfers)} words taken on port {META_PORT} before its "
                             f"packet, expected 1")
    if not all(pkt.delivered for pkt in others):
        env.scoreboard.error("the other ports' packets did not leave while a word was held")

    offer_data(env, packets[0])
    await wait_for(env, lambda: len(words.transfers) == 2, 200, "the second word")
    if beats.first_beats and len(words.transfers) == 2:
        lag = words.transfers[1] - beats.first_beats[0]
        env.log.info(f"first word held {beats.first_beats[0] - words.transfers[0]} cycles, the "
                     f"second taken {lag} cycles after the first beat")
        if not 0 < lag <= META_READY_CYCLES:
            env.scoreboard.error(f"the second word was taken {lag} cycles after the first beat "
                                 f"of its predecessor")

    # a packet without its word waits
    offer_data(env, packets[1])
    await wait_for(env, accepted(packets[1:2]), 2000, "the second packet")
    offer_data(env, packets[2])
    await ClockCycles(dut.clk, META_LATE)
    if len(beats.first_beats) != 2:
        env.scoreboard.error(f"{len(beats.first_beats)} first beats taken with 2 words held")
    offer_word(env, packets[2])
    await env.drain()
    words.running = False
    beats.running = False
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


async def quiet_counts(env):
    """ING_CELLS of every group, Q_CELLS of the one queue each group feeds and SHARED_USED,
    read with egress paused and ingress idle."""
    regs = env.regs
    ing = {}
    queued = {}
    for port in range(env.num_ports):
        egress = (port + 1) % env.num_ports
        for group in range(env.num_classes):
            ing[port, group] = await regs.read("ING_CELLS", port=port, entry=group)
            queued[port, group] = await regs.read("Q_CELLS", port=egress, entry=group)
    return ing, queued, await regs.read("SHARED_USED")


def check_quiet_counts(env, mins, counts, waiting, where):
    """Counts read at a pause against the packets then waiting. A waiting packet that left
    after the pause held its cells, and one that never left was dropped and held none."""
    ing, queued, shared_used = counts
    held = {}
    for pkt in waiting:
        if pkt.delivered:
            key = (pkt.port, pkt.pg & (env.num_classes - 1))
            held[key] = held.get(key, 0) + cells_of(pkt.size)
    for (port, group), value in ing.items():
        want = held.get((port, group), 0)
        if value != want or queued[port, group] != want:
            env.scoreboard.error(f"{where}: ING_CELLS[{port}][{group}] is {value} and the "
                                 f"queue it feeds holds {queued[port, group]}, the waiting "
                                 f"packets hold {want}")
    shared = sum(max(0, cells - mins[group]) for (_, group), cells in held.items())
    if shared_used != shared:
        env.scoreboard.error(f"{where}: SHARED_USED is {shared_used}, the waiting packets "
                             f"leave {shared} above the group minimums")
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
        waiting = [pkt for pkt in batch if not pkt.delivered]
        counts = await quiet_counts(env)
        for port in range(env.num_ports):
            for group in classes:
                env.set_pause(port, group, 0)
        await env.drain()
        shared = check_quiet_counts(env, mins, counts, waiting, f"round {round_index}")
        env.log.info(f"round {round_index}: {len(batch)} packets, {len(waiting)} waiting and "
                     f"{shared} shared cells at the pause")
    await env.check_drops(allow_congestion=True)
    await env.check_idle_counters()
    env.assert_clean()


TESTS = ["mcast_ingress_limit", "last_cell_lanes", "rx_ready_uniform", "meta_held_early",
         "free_and_charge"]
# free_and_charge runs for over a minute at 16 ports, so make measure repeats it there
FULL_CASES = [pytest.param(name, marks=pytest.mark.measure) if name == "free_and_charge"
              else name for name in TESTS]


@pytest.mark.parametrize("testcase", TESTS)
def test_spec_cases_small(monkeypatch, testcase):
    run_top_module(monkeypatch, "test_spec_cases", "small", testcase)


@pytest.mark.slow
@pytest.mark.parametrize("testcase", FULL_CASES)
def test_spec_cases_full(monkeypatch, testcase):
    run_top_module(monkeypatch, "test_spec_cases", "full", testcase)
