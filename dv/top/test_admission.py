import os

import cocotb
import pytest
from cocotb.triggers import ClockCycles, RisingEdge

import traffic
from regs import DROP_REASONS
from tn_env import Env, Observer, record_result, run_top_module
from model.tn_model import (
    Drop,
    GlbCfg,
    Meta,
    ModelError,
    PauseChecker,
    PgCfg,
    QCfg,
    SchCfg,
    TnModel,
    headroom_cells,
)

LOSSLESS_CLASS = 1
CABLE_M = 100
RESPONSE_BYTES = 3840
WIRE_AFTER_XOFF = 2 * 1563 + RESPONSE_BYTES + 2 * 9236 + 84
HEADROOM = headroom_cells(CABLE_M, RESPONSE_BYTES)
BEATS_PER_CELL = 16

# o_xoff rises at most 8 cycles after the charge, and the charge comes at most 4 cycles
# after the cell's last beat. One cycle is added because o_xoff is seen a cycle after it changes.
XOFF_BOUND = 8 + 4 + 1

# sizes whose last cell takes more beats than the doom lag, so one-at-a-time runs are exact,
# and long enough to carry a whole tag so that the scoreboard tells equal frames apart
EXACT_SIZES = (51, 60, 64, 100, 128, 225, 256, 1000, 1530, 4090, 9216, 9300)


# configuration

async def program(env, model, pg_cfg=None, q_cfg=None, glb=None, sch_cfg=None):
    """Write the shadow registers, commit, and give the model the same set."""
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
    if sch_cfg is not None:
        for port, row in enumerate(sch_cfg):
            for cls, cfg in enumerate(row):
                await regs.write("QUANTUM", cfg.quantum, port=port, entry=cls)
                await regs.write("GROUP", cfg.group, port=port, entry=cls)
    await regs.commit()
    model.commit(pg_cfg=pg_cfg, q_cfg=q_cfg, glb=glb, sch_cfg=sch_cfg)


def lossless_profile(num_classes, greedy=False):
    """Class and group 1 lossless with formula headroom, the rest lossy.

    A greedy profile lets lossy groups take eight times the free pool and
    gives lossy queues a large minimum, so that lossy traffic stops only when
    the shared pool is nearly used up.
    """
    if greedy:
        lossy_pg = PgCfg(min=16, alpha=10)
        lossy_q = QCfg(min=1000, alpha=(10, 10, 10))
    else:
        lossy_pg = PgCfg(min=16, alpha=7)
        lossy_q = QCfg(min=16, alpha=(7, 6, 5))
    lossless_pg = PgCfg(lossless=True, min=16, headroom=HEADROOM, xoff=64, xon=16, alpha=6)
    pg = [lossless_pg if g == LOSSLESS_CLASS else lossy_pg for g in range(num_classes)]
    q = [QCfg(lossless=True) if c == LOSSLESS_CLASS else lossy_q for c in range(num_classes)]
    return pg, q


def meta_of(pkt):
    return Meta(dest=pkt.group if pkt.mcast else pkt.dest, tc=pkt.tc, color=pkt.color,
                ecn=pkt.ecn, pg=pkt.pg, mcast=pkt.mcast)


class ModelHook(Observer):
    """Sends every delivered packet through the model, checking order and mark."""

    def __init__(self, env_ref, model):
        self.env_ref = env_ref
        self.model = model
        self.marks_checked = 0

    def on_egress(self, port, packet, mark, cycle):
        env = self.env_ref()
        queue = port * self.model.num_classes + (packet.tc & (self.model.num_classes - 1))
        try:
            desc = self.model.send(queue, tag=packet.key)
        except ModelError as err:
            env.scoreboard.error(f"cycle {cycle}: {err}")
            return
        if bool(mark) != desc.mark:
            env.scoreboard.error(f"packet {packet.key}: ECN mark {mark}, model {int(desc.mark)}")
        self.marks_checked += 1


def make_env(dut, seed, line_rate=True, hook=False):
    """The environment and a model of the same build; with hook, egress feeds the model."""
    env = Env(dut, seed=seed, line_rate=line_rate)
    params = env.params
    model = TnModel(num_ports=params["NUM_PORTS"], num_cells=params["NUM_CELLS"],
                    num_classes=params["NUM_CLASSES"])
    observer = None
    if hook:
        observer = ModelHook(lambda: env, model)
        env.observer = observer
    return env, model, observer


def pause_all(env, value):
    for port in range(env.num_ports):
        for cls in range(env.num_classes):
            env.set_pause(port, cls, value)


async def await_egress(env, budget=2000):
    """After a pause is released, wait for egress to start, so that drain does not
    take the paused interval for the end of traffic."""
    resumed = env.cycle
    for _ in range(budget):
        if env.last_tx_cycle > resumed:
            return
        await RisingEdge(env.dut.clk)
    env.scoreboard.error(f"no egress beat within {budget} cycles of releasing pause")


def xoff_bit(env, port, group):
    return (int(env.dut.xoff_all.value) >> (port * env.num_classes + group)) & 1


async def wait_accepted(env, pkt, budget=40000):
    for _ in range(budget):
        if pkt.accept_cycle is not None:
            return
        await RisingEdge(env.dut.clk)
    raise AssertionError(f"packet {pkt.key} ({pkt.size} bytes) not accepted in {budget} cycles")


async def snapshot(env, where):
    """Log the drop counters and pool counts, to explain a failure."""
    counts = await env.regs.drop_counts()
    pools = {name: await env.regs.read(name)
             for name in ("FREE_COUNT", "SHARED_USED", "HEADROOM_USED", "DESC_USED")}
    env.log.warning(f"{where}: drops {[(Drop(c).name, n) for c, n in enumerate(counts) if n and c < 12]}"
                    f", {pools}, sent {len(env.scoreboard.sent)}")


async def settle(env, model, budget=4000):
    """Wait for released cells to come back; the specification gives no latency for it."""
    await ClockCycles(env.dut.clk, 40)
    for _ in range(budget // 20):
        if await env.regs.read("FREE_COUNT") == model.free_count():
            break
        await ClockCycles(env.dut.clk, 20)
    await ClockCycles(env.dut.clk, 20)


async def compare(env, model, port, pg, queue, reason, where):
    """Registers against the model for what one packet touched."""
    regs = env.regs
    checks = [
        ("ING_CELLS", dict(port=port, entry=pg), model.ing_cells(port, pg)),
        ("ING_DESC", dict(port=port, entry=pg), model.ing_desc(port, pg)),
        ("SHARED_USED", {}, model.shared_used()),
        ("HEADROOM_USED", {}, model.headroom_used()),
        ("DESC_USED", {}, model.desc_used()),
        ("FREE_COUNT", {}, model.free_count()),
    ]
    if reason != Drop.NONE:
        checks.append(("DROP_COUNT", dict(index=int(reason)), model.drop_count(reason)))
    if queue is not None:
        qp, qc = divmod(queue, model.num_classes)
        checks += [
            ("Q_CELLS", dict(port=qp, entry=qc), model.q_cells(queue)),
            ("Q_DESC", dict(port=qp, entry=qc), model.q_desc(queue)),
            ("Q_DROP_COUNT", dict(port=qp, entry=qc), model.q_drop_count(queue)),
            ("Q_MARK_COUNT", dict(port=qp, entry=qc), model.q_mark_count(queue)),
        ]
    failed = False
    for name, index, expect in checks:
        value = await regs.read(name, **index)
        if value != expect:
            failed = True
            env.scoreboard.error(f"{where}: {name}{list(index.values())} is {value}, "
                                 f"model {expect}")
    if failed:
        await snapshot(env, where)
        env.log.warning(f"model drops {[(r.name, model.drop_count(r)) for r in Drop if model.drop_count(r)]}")
    for group in range(model.num_classes):
        if xoff_bit(env, port, group) != int(model.xoff(port, group)):
            env.scoreboard.error(f"{where}: o_xoff[{port}][{group}] is "
                                 f"{xoff_bit(env, port, group)}, model {int(model.xoff(port, group))}")


async def compare_all(env, model, where):
    for reason in Drop:
        value = await env.regs.read("DROP_COUNT", int(reason))
        if value != model.drop_count(reason):
            env.scoreboard.error(f"{where}: DROP_COUNT[{reason.name}] is {value}, "
                                 f"model {model.drop_count(reason)}")
    for port in range(model.num_ports):
        for entry in range(model.num_classes):
            queue = port * model.num_classes + entry
            pairs = (("ING_CELLS", model.ing_cells(port, entry)),
                     ("ING_DESC", model.ing_desc(port, entry)),
                     ("Q_CELLS", model.q_cells(queue)),
                     ("Q_DESC", model.q_desc(queue)),
                     ("Q_DROP_COUNT", model.q_drop_count(queue)),
                     ("Q_MARK_COUNT", model.q_mark_count(queue)))
            for name, expect in pairs:
                value = await env.regs.read(name, port=port, entry=entry)
                if value != expect:
                    env.scoreboard.error(f"{where}: {name}[{port}][{entry}] is {value}, "
                                         f"model {expect}")


def exact_profile(num_classes):
    """Thresholds low enough that every drop reason is reached in a few hundred packets."""
    pg = [PgCfg(min=8, alpha=5),
          PgCfg(min=4, alpha=7),
          PgCfg(lossless=True, min=8, headroom=40, xoff=24, xon=4, alpha=6,
                desc_xoff=30, desc_xon=10),
          PgCfg(min=0, alpha=3)]
    q = [QCfg(min=16, alpha=(7, 6, 5), desc_min=8, desc_alpha=2, mark=20),
         QCfg(min=4, alpha=(5, 4, 3), desc_min=4, desc_alpha=7),
         QCfg(lossless=True, mark=10),
         QCfg(min=40, alpha=(9, 8, 7), desc_min=16, desc_alpha=0, mark=30)]
    pg = (pg * 2)[:num_classes]
    q = (q * 2)[:num_classes]
    return pg, q


class IngressClock:
    """Accepted beats per ingress port and o_xoff rises, on one edge count."""

    def __init__(self, env):
        self.env = env
        self.edge = 0
        self.beats = [[] for _ in range(env.num_ports)]
        self.rises = []
        self.checked = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        width = self.env.num_ports * self.env.num_classes
        previous = 0
        while True:
            await RisingEdge(dut.clk)
            self.edge += 1
            fire = int(dut.rx_tvalid_all.value) & int(dut.rx_tready_all.value)
            for port in range(self.env.num_ports):
                if fire >> port & 1:
                    self.beats[port].append(self.edge)
            xoff = int(dut.xoff_all.value)
            for bit in range(width):
                if (xoff & ~previous) >> bit & 1:
                    self.rises.append((self.edge, *divmod(bit, self.env.num_classes)))
            previous = xoff

    def check_rises(self, port, verdict, where):
        """Each XOFF rise the model saw must follow its cell within the stated bound."""
        beats = self.beats[port]
        for cell, rise_port, rise_group in verdict.xoff_rises:
            last_beat = min(BEATS_PER_CELL * (cell + 1), len(beats)) - 1
            accepted = beats[last_beat]
            self.checked += 1
            seen = [edge for edge, p, g in self.rises
                    if p == rise_port and g == rise_group and edge > accepted]
            if not seen or seen[0] - accepted > XOFF_BOUND:
                late = seen[0] - accepted if seen else None
                self.env.scoreboard.error(
                    f"{where}: o_xoff[{rise_port}][{rise_group}] rose {late} cycles after "
                    f"the beat that completed cell {cell}, bound {XOFF_BOUND}")


async def run_exact(dut, count, seed):
    env, model, hook = make_env(dut, seed, line_rate=False, hook=True)
    rng = env.rng
    await env.start()
    pg, q = exact_profile(env.num_classes)
    glb = GlbCfg(shared_size=600, desc_reserve=model.desc_cap - 60)
    await program(env, model, pg_cfg=pg, q_cfg=q, glb=glb)
    pause_all(env, 1)
    await ClockCycles(dut.clk, 4)
    clock = IngressClock(env)

    for index in range(count):
        port = rng.randrange(env.num_ports)
        tc = rng.randrange(env.num_classes)
        pg_index = tc if rng.random() < 0.8 else rng.randrange(env.num_classes)
        dest = rng.randrange(env.num_ports)
        kind = rng.random()
        if kind < 0.03:
            dest = rng.randrange(env.num_ports, 200)
        pkt = env.make_packet(port, dest, rng.choice(EXACT_SIZES), tc=tc, pg=pg_index,
                              color=rng.randrange(4), ecn=rng.random() < 0.5,
                              error=rng.random() < 0.04)
        if 0.03 <= kind < 0.06:
            pkt.mcast = True
            pkt.group = rng.randrange(env.params["NUM_GROUPS"])
            pkt.copies = (dest,)

        clock.beats[port] = []
        env.send(pkt)
        await wait_accepted(env, pkt)
        verdict = model.admit(port, meta_of(pkt), pkt.size,
                              Drop.ERROR if pkt.error else Drop.NONE, tag=pkt.key)
        assert not verdict.ambiguous, f"packet {index} falls in the doom lag window"
        if not verdict.admit:
            pkt.expect_drop = int(verdict.reason)
        await ClockCycles(dut.clk, XOFF_BOUND + 2)
        clock.check_rises(port, verdict, f"packet {index} {pkt.key}")

        await settle(env, model)
        await compare(env, model, port, model.normalize(meta_of(pkt)).pg, verdict.queue,
                      verdict.reason, f"packet {index} {pkt.key} {pkt.size}B -> {verdict.reason.name}")
        if index % 50 == 49:
            await compare_all(env, model, f"after packet {index}")
        env.assert_clean()

    env.log.info(f"{clock.checked} XOFF rises timed against their cells")
    if not clock.checked:
        env.scoreboard.error("no XOFF rise was timed, the run does not reach an XOFF threshold")
    pause_all(env, 0)
    await await_egress(env)
    await env.finish()
    assert model.idle(), "model not idle after drain"
    assert hook.marks_checked == sum(1 for p in env.scoreboard.sent.values() if p.delivered)


@cocotb.test()
async def test_exact_admission(dut):
    """Every admit, drop, mark and count predicted with egress held still."""
    await run_exact(dut, count=int(os.environ.get("TN_EXACT_COUNT", "240")), seed=5)


# lossless traffic with a PFC-reacting link partner

class PfcSender:
    """A link partner that keeps sending lossless frames for the wire bytes of the
    headroom formula after o_xoff rises, then holds them until o_xoff falls.

    With a lossy share it mixes in lossy frames, which PFC never stops.
    """

    def __init__(self, env, port, dest, size=129, tc=LOSSLESS_CLASS, pg=LOSSLESS_CLASS,
                 wire_after_xoff=WIRE_AFTER_XOFF, lossy_share=0.0, lossy_dest=None,
                 lossy_sizes=None):
        self.env = env
        self.port = port
        self.dest = dest
        self.size = size
        self.tc = tc
        self.pg = pg
        self.grace = wire_after_xoff / traffic.LINE_BYTES_PER_CYCLE
        self.lossy_share = lossy_share
        self.lossy_dest = lossy_dest
        self.lossy_sizes = lossy_sizes or traffic.SizeDist(mix=traffic.IMIX)
        self.sent = []
        self.running = True
        self.stops = 0

    def _deadline(self):
        edges = self.env.xoff_history(self.port, self.pg)
        if not edges or not edges[-1][3]:
            return None
        return edges[-1][0] + self.grace

    async def run(self, stop_cycle):
        env = self.env
        rng = env.rng
        wire = (self.size + traffic.WIRE_OVERHEAD) / traffic.LINE_BYTES_PER_CYCLE
        stopped = False
        while self.running and env.cycle < stop_cycle:
            await RisingEdge(env.dut.clk)
            if env.schedule[self.port] or not env.sources[self.port].idle():
                continue
            if self.lossy_share and rng.random() < self.lossy_share:
                dest = self.lossy_dest(rng) if callable(self.lossy_dest) else self.lossy_dest
                env.send(env.make_packet(self.port, dest, self.lossy_sizes.draw(rng), tc=0,
                                         pg=0, start=env.cycle))
                continue

            # a lossless frame goes out only when it ends on the wire before the partner reacts
            deadline = self._deadline()
            if deadline is not None and env.cycle + wire > deadline:
                if not stopped:
                    self.stops += 1
                stopped = True
                continue
            stopped = False
            dest = self.dest(rng) if callable(self.dest) else self.dest
            pkt = env.make_packet(self.port, dest, self.size, tc=self.tc, pg=self.pg,
                                  start=env.cycle)
            env.send(pkt)
            self.sent.append(pkt)


class LineRatePfcSender:
    """A link partner that sends lossless frames back to back at line rate.

    Once o_xoff rises it still starts every frame that ends on the wire within
    the formula's bytes, withdraws the frames that would not, and resumes at
    line rate when o_xoff falls.
    """

    def __init__(self, env, port, dest, size=129, tc=LOSSLESS_CLASS, pg=LOSSLESS_CLASS,
                 wire_after_xoff=WIRE_AFTER_XOFF):
        self.env = env
        self.port = port
        self.dest = dest
        self.size = size
        self.tc = tc
        self.pg = pg
        self.wire = traffic.wire_cycles(size)
        self.grace = wire_after_xoff / traffic.LINE_BYTES_PER_CYCLE
        self.sent = []
        self.stops = 0
        self.withdrawn = 0

    def _deadline(self):
        edges = self.env.xoff_history(self.port, self.pg)
        if not edges or not edges[-1][3]:
            return None
        return edges[-1][0] + self.grace

    def _withdraw(self, deadline):
        queue = self.env.schedule[self.port]
        late = [pkt for pkt in queue if pkt.start_cycle + self.wire > deadline]
        for pkt in late:
            queue.remove(pkt)
            self.sent.remove(pkt)
        self.withdrawn += len(late)
        return late

    async def run(self, stop_cycle):
        env = self.env
        planned = float(env.cycle + 1)
        stopped = False
        while env.cycle < stop_cycle:
            await RisingEdge(env.dut.clk)
            deadline = self._deadline()
            if deadline is not None:
                late = self._withdraw(deadline)
                if late:
                    planned = min(planned, float(late[0].start_cycle))
            if env.cycle < int(planned):
                continue

            if deadline is not None and env.cycle + self.wire > deadline:
                if not stopped:
                    self.stops += 1
                stopped = True
                planned = float(env.cycle + 1)
                continue
            stopped = False

            # the start cycle follows the line-rate plan, and the port's wire credit paces the beats
            pkt = env.make_packet(self.port, self.dest, self.size, tc=self.tc, pg=self.pg,
                                  start=int(planned))
            env.send(pkt)
            self.sent.append(pkt)
            planned += self.wire


def lossless_losses(env, cls=LOSSLESS_CLASS):
    return [(pkt.key, port) for pkt, port in env.scoreboard.missing() if pkt.tc == cls]


async def expect_no_lossless_drop(env, where, drained=True):
    """No headroom drop so far, and after drain no lossless packet missing."""
    headroom_drops = await env.regs.read("DROP_COUNT", int(Drop.HEADROOM))
    if headroom_drops:
        env.scoreboard.error(f"{where}: {headroom_drops} DROP_HEADROOM drops")
    lost = lossless_losses(env) if drained else []
    if lost:
        env.scoreboard.error(f"{where}: {len(lost)} lossless packets lost, first {lost[0]}")


async def fill_shared_pool(env, ports, dest, cls, budget=20000):
    """Lossy line-rate traffic into a paused class until its ingress limit drops a
    packet; the packets not yet started are then withdrawn."""
    begin = env.cycle
    before = await env.regs.read("DROP_COUNT", int(Drop.INGRESS))
    for port in ports:
        for start, size in traffic.bernoulli_schedule(env.rng, begin, begin + budget, 1.0,
                                                      traffic.SizeDist(fixed=1024)):
            env.send(env.make_packet(port, dest, size, tc=cls, pg=cls, start=start))
    reached = False
    while env.cycle < begin + budget:
        await ClockCycles(env.dut.clk, 256)
        if await env.regs.read("DROP_COUNT", int(Drop.INGRESS)) > before:
            reached = True
            break
    for port in ports:
        env.schedule[port] = type(env.schedule[port])(
            pkt for pkt in env.schedule[port] if pkt.tc != cls)
    while any(not env.sources[port].idle() for port in ports):
        await ClockCycles(env.dut.clk, 16)
    await ClockCycles(env.dut.clk, 200)
    if not reached:
        await snapshot(env, "after the lossy fill")
        env.scoreboard.error(f"lossy traffic on {ports} never reached its ingress limit")
    return reached


@cocotb.test()
async def test_lossy_pool_then_lossless(dut):
    """Lossy traffic uses up the shared pool, then lossless traffic from another
    port into a paused class loses nothing."""
    env, model, _ = make_env(dut, seed=7)
    await env.start()
    pg, q = lossless_profile(env.num_classes, greedy=True)
    await program(env, model, pg_cfg=pg, q_cfg=q, glb=GlbCfg(shared_size=400))
    hot = env.num_ports - 1
    env.set_pause(hot, 0, 1)
    env.set_pause(hot, LOSSLESS_CLASS, 1)

    assert await fill_shared_pool(env, (1, 2), hot, 0), "no lossy drop, the pool is not full"

    sender = PfcSender(env, 0, hot)
    await sender.run(env.cycle + 6000)
    if not env.xoff_history(0, LOSSLESS_CLASS):
        env.scoreboard.error("o_xoff never rose for the lossless group")
    await expect_no_lossless_drop(env, "while paused", drained=False)

    env.set_pause(hot, LOSSLESS_CLASS, 0)
    env.set_pause(hot, 0, 0)
    await await_egress(env)
    await env.drain()
    await expect_no_lossless_drop(env, "after drain")
    await env.check_drops(allow_congestion=True)
    await env.check_idle_counters()
    env.assert_clean()


@cocotb.test()
async def test_lossless_incast_129(dut):
    """Incast of 129-byte lossless frames sent back to back at line rate, with headroom
    set exactly to the formula."""
    env, model, _ = make_env(dut, seed=11)
    await env.start()
    pg, q = lossless_profile(env.num_classes)
    await program(env, model, pg_cfg=pg, q_cfg=q, glb=GlbCfg(shared_size=1024))
    senders = [LineRatePfcSender(env, port, 0) for port in range(1, 4)]
    begin = env.cycle
    stop = begin + 12000
    tasks = [cocotb.start_soon(s.run(stop)) for s in senders]

    # the egress class pauses for a while in the middle, the worst case for headroom
    await ClockCycles(dut.clk, 3000)
    env.set_pause(0, LOSSLESS_CLASS, 1)
    peak = 0
    for _ in range(8):
        await ClockCycles(dut.clk, 500)
        peak = max(peak, await env.regs.read("HEADROOM_USED"))
    env.log.info(f"headroom {HEADROOM} cells per group, at most {peak} used by three groups")
    env.set_pause(0, LOSSLESS_CLASS, 0)
    for task in tasks:
        await task
    if not all(s.stops for s in senders):
        env.scoreboard.error(f"a sender never saw o_xoff, stops {[s.stops for s in senders]}")

    await env.drain()

    # the senders must have kept line rate whenever o_xoff let them
    figures = {"headroom": HEADROOM, "headroom_peak": peak, "senders": []}
    for sender in senders:
        accepted = [pkt.accept_cycle for pkt in sender.sent if pkt.accept_cycle]
        gaps = [b - a for a, b in zip(accepted, accepted[1:])]
        late = [gap for gap in gaps if gap > sender.wire + 2]
        if len(late) > 2 * sender.stops + 4:
            env.scoreboard.error(f"port {sender.port}: {len(late)} of {len(gaps)} frames "
                                 f"ended later than line rate allows, {sender.stops} stops")
        env.log.info(f"port {sender.port}: {len(sender.sent)} frames, {sender.stops} stops, "
                     f"{sender.withdrawn} withdrawn, {len(late)} gaps above the wire time")
        figures["senders"].append({"port": sender.port, "frames": len(sender.sent),
                                   "stops": sender.stops, "late_gaps": len(late),
                                   "gaps": len(gaps)})
    record_result(f"lossless_incast_129_{env.num_ports}ports", figures)

    await expect_no_lossless_drop(env, "incast")
    await env.check_drops()
    await env.check_idle_counters()
    env.assert_clean()


@cocotb.test()
async def test_repeated_xoff_paused(dut):
    """XOFF raised by a used-up pool stays asserted while headroom is charged, and a
    later episode finds the whole headroom again."""
    env, model, _ = make_env(dut, seed=13)
    await env.start()
    pg, q = lossless_profile(env.num_classes, greedy=True)
    await program(env, model, pg_cfg=pg, q_cfg=q, glb=GlbCfg(shared_size=400))
    lossy_dest = 2
    lossless_dest = 3
    env.set_pause(lossy_dest, 0, 1)
    env.set_pause(lossless_dest, LOSSLESS_CLASS, 1)
    sender = PfcSender(env, 0, lossless_dest)
    task = None
    settle_cycles = int(WIRE_AFTER_XOFF / traffic.LINE_BYTES_PER_CYCLE) + 1500

    for round_index in range(2):
        for episode in range(3):
            where = f"round {round_index} episode {episode}"
            await fill_shared_pool(env, (1,), lossy_dest, 0)
            if task is None:
                # started late, so XOFF comes from the used-up pool while the shared part is small
                task = cocotb.start_soon(sender.run(10 ** 9))
            await ClockCycles(dut.clk, settle_cycles)
            if not xoff_bit(env, 0, LOSSLESS_CLASS):
                env.scoreboard.error(f"{where}: o_xoff low with the pool used up")

            # the lossy class drains and frees the pool while the lossless class stays paused
            env.set_pause(lossy_dest, 0, 0)
            released = False
            for _ in range(2000):
                await RisingEdge(dut.clk)
                released |= not xoff_bit(env, 0, LOSSLESS_CLASS)
            held = await env.regs.read("HEADROOM_USED")
            if released and held:
                env.scoreboard.error(f"{where}: o_xoff fell with {held} headroom cells charged")
            env.set_pause(lossy_dest, 0, 1)
            await expect_no_lossless_drop(env, where, drained=False)

        # the lossless class drains its headroom, which ends the episode
        env.set_pause(lossless_dest, LOSSLESS_CLASS, 0)
        for _ in range(20000):
            await RisingEdge(dut.clk)
            if not xoff_bit(env, 0, LOSSLESS_CLASS):
                break
        else:
            env.scoreboard.error(f"round {round_index}: o_xoff still high after the class drained")
        env.set_pause(lossless_dest, LOSSLESS_CLASS, 1)

    if sender.stops < 2:
        env.scoreboard.error(f"the lossless sender stopped {sender.stops} times, expected two rounds")
    sender.running = False
    await task
    pause_all(env, 0)
    await await_egress(env)
    await env.drain()
    await expect_no_lossless_drop(env, "after drain")
    await env.check_drops(allow_congestion=True)
    await env.check_idle_counters()
    env.assert_clean()


@cocotb.test()
async def test_hot_spot_incast(dut):
    """Four ports onto one with lossy and lossless classes; the other ports keep
    99% of their offered load and the lossless class loses nothing."""
    env, model, _ = make_env(dut, seed=17)
    await env.start()
    if env.num_ports < 8:
        raise AssertionError("the hot-spot test needs a build with at least 8 ports")
    pg, q = lossless_profile(env.num_classes)
    # a pool small enough that the incast reaches its limits inside the run
    await program(env, model, pg_cfg=pg, q_cfg=q, glb=GlbCfg(shared_size=3000))
    hot = 4
    incast = (0, 1, 2, 3)
    others = [p for p in range(env.num_ports) if p != hot and p not in incast]
    rng = env.rng
    length = int(os.environ.get("TN_HOT_CYCLES", "22000"))
    begin = env.cycle + 10

    def spread(rng):
        return hot if rng.random() < 0.7 else rng.choice(others)

    warmup = 2000
    env.open_window(begin + warmup, length - warmup)
    senders = [PfcSender(env, port, spread, lossy_share=0.5, lossy_dest=spread)
               for port in incast]
    for port in others:
        for start, size in traffic.bernoulli_schedule(rng, begin, begin + length, 0.8,
                                                      traffic.SizeDist(mix=traffic.IMIX)):
            dest = rng.choice([p for p in others if p != port])
            env.send(env.make_packet(port, dest, size, tc=0, pg=0, start=start))
    tasks = [cocotb.start_soon(s.run(begin + length)) for s in senders]
    for task in tasks:
        await task
    await env.drain()

    # inside the window, against an ideal output-queued switch fed the same arrivals
    start, stop = env.window
    for port in others:
        carried = [pkt for pkt in env.scoreboard.sent.values()
                   if pkt.dest == port and pkt.accept_cycle is not None]
        ideal = traffic.ideal_output_queued(carried, start, stop)
        got = env.tx_window_bytes[port]
        env.log.info(f"egress {port}: {got} of {ideal:.0f} bytes in the window")
        if got < 0.99 * ideal:
            env.scoreboard.error(f"egress {port} delivered {got} bytes in the window, "
                                 f"{got / ideal:.3f} of the {ideal:.0f} offered")

    await snapshot(env, "hot spot")
    env.log.info(f"XOFF edges {len(env.xoff_edges)}, lossless stops "
                 f"{[s.stops for s in senders]}")
    await expect_no_lossless_drop(env, "hot spot")
    await env.check_drops(allow_congestion=True)
    await env.check_idle_counters()
    env.assert_clean()


# pause

class StartMonitor:
    """First beats and pause levels on one egress port, by the edge that saw them.

    Values are read at the rising edge as they were before it, so a first beat
    seen at edge e was presented at edge e - 1, and a pause level seen at e is
    the one sampled at e.
    """

    def __init__(self, env, port):
        self.env = env
        self.port = port
        self.edge = 0
        self.starts = []
        self.pause_edges = []
        self.in_packet = False
        self.level = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        handle = self.env.ports[self.port]
        while True:
            await RisingEdge(dut.clk)
            self.edge += 1
            level = int(handle.pause.value)
            for cls in range(self.env.num_classes):
                if (level ^ self.level) >> cls & 1:
                    # shifted by one so that a beat presented at the sampling edge is not counted
                    self.pause_edges.append((self.edge + 1, cls, level >> cls & 1))
            self.level = level
            valid = (int(dut.tx_tvalid_all.value) >> self.port) & 1
            ready = (int(dut.tx_tready_all.value) >> self.port) & 1
            last = (int(dut.tx_tlast_all.value) >> self.port) & 1
            if valid and not self.in_packet:
                self.starts.append(self.edge)
                self.in_packet = True
            if valid and ready and last:
                self.in_packet = False

    def set_pause(self, cls, value):
        self.env.set_pause(self.port, cls, value)


@cocotb.test()
async def test_pause_offsets(dut):
    """Pause at every offset of a 64-byte stream: at most two packets of the class
    begin after it, and an unpaused class keeps its rate."""
    env, model, _ = make_env(dut, seed=19)
    await env.start()
    await program(env, model, q_cfg=[QCfg(min=2000, alpha=(7, 7, 7))] * env.num_classes,
                  pg_cfg=[PgCfg(min=1000)] * env.num_classes)
    egress = 0
    paused_cls = 0
    other_cls = 2
    monitor = StartMonitor(env, egress)
    rng = env.rng
    offsets = 16
    period = 400
    length = 600 + offsets * period
    begin = env.cycle + 10
    for port in (1, 2):
        for start, size in traffic.bernoulli_schedule(rng, begin, begin + length, 1.0,
                                                      traffic.SizeDist(fixed=64)):
            env.send(env.make_packet(port, egress, size, tc=paused_cls, start=start))
    other_load = 0.3
    for start, size in traffic.bernoulli_schedule(rng, begin, begin + length, other_load,
                                                  traffic.SizeDist(fixed=64)):
        env.send(env.make_packet(3, egress, size, tc=other_cls, start=start))

    await ClockCycles(dut.clk, 600)
    windows = []
    for offset in range(offsets):
        # align to a packet start, then step the offset forward one cycle at a time
        seen = len(monitor.starts)
        while len(monitor.starts) == seen:
            await RisingEdge(dut.clk)
        await ClockCycles(dut.clk, offset)
        monitor.set_pause(paused_cls, 1)
        start_edge = monitor.edge + 1
        await ClockCycles(dut.clk, period - 100)
        monitor.set_pause(paused_cls, 0)
        windows.append((start_edge, monitor.edge + 1))
        await ClockCycles(dut.clk, 100)

    await env.drain()
    order = [pkt for pkt in sorted((p for p in env.scoreboard.sent.values() if p.delivered),
                                   key=lambda p: p.delivered[0][1])]
    delivered_classes = [pkt.tc for pkt in order]
    if len(delivered_classes) != len(monitor.starts):
        env.scoreboard.error(f"{len(monitor.starts)} starts seen, "
                             f"{len(delivered_classes)} packets delivered")
    checker = PauseChecker()
    events = [(edge, 0, cls, value) for edge, cls, value in monitor.pause_edges]
    events += [(edge, 1, cls, None) for edge, cls in zip(monitor.starts, delivered_classes)]
    for edge, kind, cls, value in sorted(events):
        if kind == 0:
            checker.sample(edge, egress, cls, value)
        else:
            checker.start(edge, egress, cls)
    for violation in checker.violations:
        env.scoreboard.error(f"pause bound: {violation}")
    env.log.info(f"most packets begun after a pause edge: {checker.worst}")
    if not any(cls == paused_cls for cls in delivered_classes):
        env.scoreboard.error(f"no packet of class {paused_cls} was sent")

    # the unpaused class keeps its offered rate inside the pause windows
    other_starts = [edge for edge, cls in zip(monitor.starts, delivered_classes)
                    if cls == other_cls]
    inside = sum(1 for edge in other_starts for a, b in windows if a < edge <= b)
    span = sum(b - a for a, b in windows)
    expected = span * other_load * traffic.LINE_BYTES_PER_CYCLE / (64 + traffic.WIRE_OVERHEAD)
    if inside < 0.8 * expected:
        env.scoreboard.error(f"class {other_cls} started {inside} packets in the pause "
                             f"windows, about {expected:.0f} offered")
    await env.check_drops()
    await env.check_idle_counters()
    env.assert_clean()


# registers and flush under traffic

@cocotb.test()
async def test_register_access_during_traffic(dut):
    """Counter reads, shadow writes and commits while uniform traffic runs."""
    env, model, _ = make_env(dut, seed=23)
    await env.start()
    pg = [PgCfg(min=32, alpha=8)] * env.num_classes
    q = [QCfg(min=32, alpha=(8, 7, 6), desc_min=32, desc_alpha=8, mark=100)] * env.num_classes
    sch = [[SchCfg(quantum=1536 * (c + 1), group=0) for c in range(env.num_classes)]
           for _ in range(env.num_ports)]
    await program(env, model, pg_cfg=pg, q_cfg=q, sch_cfg=sch)
    classes = tuple(range(env.num_classes))
    length = 6000
    begin = env.cycle + 10
    env.send_uniform(begin, begin + length, 0.6, traffic.SizeDist(mix=traffic.RANDOM_MIX),
                     classes=classes)

    rng = env.rng
    regs = env.regs
    counters = ("ING_CELLS", "ING_DESC", "Q_CELLS", "Q_DESC", "Q_DROP_COUNT",
                "Q_MARK_COUNT", "Q_WATERMARK")
    gauges = ("ING_CELLS", "ING_DESC", "Q_CELLS", "Q_DESC", "Q_WATERMARK")
    # no queue can pass its threshold over the whole shared pool by more than one packet
    free_bound = max(0, model.glb.shared_size - 16)
    while env.cycle < begin + length:
        action = rng.random()
        port = rng.randrange(env.num_ports)
        entry = rng.randrange(env.num_classes)
        if action < 0.5:
            name = rng.choice(counters)
            value = await regs.read(name, port=port, entry=entry)
            if name in gauges and value > model.num_cells:
                env.scoreboard.error(f"{name}[{port}][{entry}] reads {value}")
        elif action < 0.7:
            name = rng.choice(("FREE_COUNT", "SHARED_USED", "HEADROOM_USED", "DESC_USED"))
            value = await regs.read(name)
            if value > model.num_cells:
                env.scoreboard.error(f"{name} reads {value}")
        elif action < 0.85:
            # rewrite a shadow with its own value and read it back
            await regs.write("Q_MIN", q[entry].min, entry)
            back = await regs.read("Q_MIN", entry)
            if back != q[entry].min:
                env.scoreboard.error(f"Q_MIN[{entry}] reads {back} after writing {q[entry].min}")
        elif action < 0.95:
            await regs.commit()
        else:
            await regs.write("Q_WATERMARK", 0, port=port, entry=entry)
        watermark = await regs.read("Q_WATERMARK", port=port, entry=entry)
        limit = model.queue_limit(port * model.num_classes + entry, 0, free_bound)
        if watermark > limit:
            env.scoreboard.error(f"Q_WATERMARK[{port}][{entry}] is {watermark}")
    await env.finish(allow_congestion=True)


@cocotb.test()
async def test_flush_during_traffic(dut):
    """Flush a backlogged, paused port under traffic, then return it to service."""
    env, model, _ = make_env(dut, seed=29)
    await env.start()
    await program(env, model, q_cfg=[QCfg(min=400, alpha=(7, 7, 7))] * env.num_classes)
    victim = 2
    for cls in range(env.num_classes):
        env.set_pause(victim, cls, 1)
    length = 5000
    begin = env.cycle + 10
    env.send_uniform(begin, begin + length, 0.5, traffic.SizeDist(mix=traffic.IMIX),
                     classes=tuple(range(env.num_classes)))
    await ClockCycles(dut.clk, 2000)

    await env.regs.write("IRQ_MASK", 1 << 1)
    await env.regs.write("FLUSH", 1 << victim)
    while env.feeding():
        await ClockCycles(dut.clk, 16)
    await ClockCycles(dut.clk, 500)
    done = 0
    for _ in range(2000):
        done = await env.regs.read("FLUSH_DONE")
        if done >> victim & 1:
            break
    if not done >> victim & 1:
        env.scoreboard.error("FLUSH_DONE never set for the flushed port")
    if not (await env.regs.read("IRQ_STATUS")) & (1 << 1):
        env.scoreboard.error("IRQ_STATUS.FLUSH_DONE not set")
    if not int(dut.irq.value):
        env.scoreboard.error("o_irq low with FLUSH_DONE pending and enabled")
    for cls in range(env.num_classes):
        cells = await env.regs.read("Q_CELLS", port=victim, entry=cls)
        if cells:
            env.scoreboard.error(f"queue ({victim}, {cls}) holds {cells} cells after flush")

    # every packet for the flushed port left whole or was counted as a flush drop
    flushed = [pkt for pkt, port in env.scoreboard.missing() if port == victim]
    if not flushed:
        env.scoreboard.error(f"nothing was queued for port {victim} when the flush began")
    for pkt in flushed:
        pkt.expect_drop = DROP_REASONS["DROP_FLUSH"]
    count = await env.regs.read("DROP_COUNT", int(Drop.FLUSH))
    if count != len(flushed):
        env.scoreboard.error(f"DROP_FLUSH is {count}, {len(flushed)} packets not delivered")
    per_queue = 0
    for cls in range(env.num_classes):
        per_queue += await env.regs.read("Q_DROP_COUNT", port=victim, entry=cls)
    if per_queue != len(flushed):
        env.scoreboard.error(f"per-queue drops of port {victim} total {per_queue}, "
                             f"expected {len(flushed)}")

    await env.regs.write("FLUSH", 0)
    await env.regs.write("IRQ_STATUS", 1 << 1)
    for cls in range(env.num_classes):
        env.set_pause(victim, cls, 0)
    restart = env.cycle + 10
    for port in range(env.num_ports):
        if port != victim:
            env.send(env.make_packet(port, victim, 256, tc=port % env.num_classes,
                                     start=restart))
    await env.drain()
    late = [pkt for pkt in env.scoreboard.sent.values()
            if pkt.start_cycle >= restart and not pkt.delivered]
    if late:
        env.scoreboard.error(f"{len(late)} packets to port {victim} lost after the flush ended")
    await env.check_drops()
    await env.check_idle_counters()
    env.assert_clean()


# pytest entry points

SMALL_TESTS = ["test_exact_admission",
               "test_lossy_pool_then_lossless", "test_lossless_incast_129",
               "test_repeated_xoff_paused", "test_pause_offsets",
               "test_register_access_during_traffic",
               "test_flush_during_traffic"]


@pytest.mark.parametrize("testcase", SMALL_TESTS)
def test_admission_small(monkeypatch, testcase):
    run_top_module(monkeypatch, "test_admission", "small", testcase)


# make test runs the hot-spot incast at 16 ports and make measure the exact admission
@pytest.mark.slow
@pytest.mark.parametrize("testcase", [
    pytest.param("test_exact_admission", marks=pytest.mark.measure), "test_hot_spot_incast"])
def test_admission_full(monkeypatch, testcase):
    monkeypatch.setenv("TN_EXACT_COUNT", "120")
    run_top_module(monkeypatch, "test_admission", "full", testcase)
