"""Unit testbench of tn_adm against the cycle model of the admission rules."""

import copy
import os
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

import tn_runner
import watchdog
from structs import pack, pack_lanes, unpack_lanes, width
from adm_model import (
    DECISION_LATENCY, DROP_BAD_DEST, DROP_DESC_POOL, DROP_ERROR, DROP_FLUSH, DROP_HEADROOM,
    DROP_INGRESS, DROP_WATCHDOG,
    DROP_NONE, DROP_OVERSIZE, DROP_PENDING_FULL, DROP_QUEUE_CELLS, DROP_QUEUE_DESC, FREE_MARGIN,
    GROUP_LATENCY, NUM_PROFILES, PEND_DEPTH, AdmModel, Cfg, GlbCfg, PgCfg, Pkt, QCfg, alpha, bits)

PKT_FIELDS = [("valid", 1), ("port", 4), ("mcast", 1), ("dest", 12), ("tc", 3), ("color", 2),
              ("ecn", 1), ("pg", 3), ("head", 15), ("tail", 15), ("bytes", 14), ("cells", 7),
              ("reason", 4)]
CHARGE_FIELDS = [("valid", 1), ("port", 4), ("pg", 3)]
FREE_FIELDS = [("valid", 1), ("addr", 15), ("port", 4), ("pg", 3)]
DESC_FIELDS = [("head", 15), ("tail", 15), ("bytes", 14), ("cells", 7), ("mark", 1),
               ("copies", 5), ("port", 4), ("pg", 3)]
ENQ_FIELDS = [("valid", 1), ("qid", 7)] + DESC_FIELDS
PEND_FIELDS = [("valid", 1), ("pcopies", 16), ("pmark", 16), ("tc", 3),
               ("lossless", 1)] + DESC_FIELDS
PEND_DONE_FIELDS = [("valid", 1), ("port", 4), ("tc", 3), ("pg", 3), ("lossless", 1)]
GRP_RD_FIELDS = [("valid", 1), ("group", 12)]
REL_FIELDS = [("valid", 1), ("head", 15), ("cells", 7), ("port", 4), ("pg", 3)]
DROP_FIELDS = [("valid", 1), ("reason", 4), ("queue_valid", 1), ("qid", 7), ("port", 4),
               ("pg", 3)]
COPY_DROP_FIELDS = [("tc", 3), ("cells", 16), ("desc", 16), ("flush", 16), ("watchdog", 16)]
MARK_FIELDS = [("tc", 3), ("ports", 16)]
PG_FIELDS = [("lossless", 1), ("min", 16), ("headroom", 16), ("xoff", 16), ("xon", 16),
             ("alpha", 4), ("desc_xoff", 16), ("desc_xon", 16), ("pend_xoff", 11),
             ("pend_xon", 11)]
Q_FIELDS = [("lossless", 1), ("min", 16), ("alpha2", 4), ("alpha1", 4), ("alpha0", 4),
            ("desc_min", 16), ("desc_alpha", 4), ("mark", 16)]
GLB_FIELDS = [("shared_size", 16), ("desc_reserve", 16), ("pend_reserve", 11)]
COUNT_W = 16
PROFILE_W = 3
XOFF_LIMIT = 8


def value(handle):
    raw = handle.value
    if hasattr(raw, "to_unsigned"):
        return raw.to_unsigned()
    return int(raw)


def default_cfg(ports, classes):
    return Cfg(pg=[PgCfg() for _ in range(NUM_PROFILES)],
               q=[QCfg() for _ in range(NUM_PROFILES)],
               glb=GlbCfg(),
               pg_profile=[list(range(classes)) for _ in range(ports)],
               q_profile=[q % classes for q in range(ports * classes)])


class Bench:
    """Drives every input each cycle, plays the group table and the replicator, and compares
    every output with the model."""

    def __init__(self, dut):
        self.dut = dut
        self.classes = len(dut.o_xoff) // len(dut.i_flush)
        self.ports = len(dut.i_flush)
        self.cells = int(os.environ["TN_ADM_CELLS"])
        self.groups = int(os.environ["TN_ADM_GROUPS"])
        self.queues = self.ports * self.classes
        self.desc_cap = self.cells - self.queues
        # the specification's bound, in cycles after the decisions, on a commit reaching the
        # ingress accounting, XOFF and doom of every (port, group)
        self.commit_bound = self.ports * self.classes + 1
        self.model = AdmModel(self.ports, self.cells, self.classes, self.groups)
        self.cfg = default_cfg(self.ports, self.classes)
        self.flush = 0
        self.wd_drop = 0
        self.hold = 0
        self.enq_ready = 1
        self.rel_ready = 1
        self.live = {}
        self.queued = [[] for _ in range(self.queues)]
        self.pending = []
        self.decided = []
        self.ready_before = 0
        self.sent = [[None, None] for _ in range(GROUP_LATENCY + 1)]
        self.idle_fields = {}
        self.error = 0
        self.rng = random.Random(11)

    async def reset(self, budget):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        watchdog.start(dut.i_clk, budget)
        dut.i_rst_n.value = 0
        for sig in (dut.i_charge, dut.i_free, dut.i_pkt, dut.i_deq, dut.i_flush, dut.i_wd_drop,
                    dut.i_hold, dut.i_grp_ports, dut.i_pend_done):
            sig.value = 0
        dut.i_enq_ready.value = 1
        dut.i_rel_ready.value = 1
        self.drive_cfg()
        await ClockCycles(dut.i_clk, 3)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def drive_cfg(self):
        pg = [dict(vars(c)) for c in self.cfg.pg]
        qs = []
        for c in self.cfg.q:
            v = dict(vars(c))
            v["alpha0"], v["alpha1"], v["alpha2"] = c.alpha
            qs.append(v)
        self.dut.i_pg_cfg.value = pack_lanes(PG_FIELDS, pg)
        self.dut.i_q_cfg.value = pack_lanes(Q_FIELDS, qs)
        self.dut.i_glb_cfg.value = pack(GLB_FIELDS, vars(self.cfg.glb))
        word = 0
        for p in range(self.ports):
            for g in range(self.classes):
                word |= self.cfg.pg_profile[p][g] << ((p * self.classes + g) * PROFILE_W)
        self.dut.i_pg_profile.value = word
        self.dut.i_q_profile.value = sum(v << (q * PROFILE_W)
                                         for q, v in enumerate(self.cfg.q_profile))

    def commit(self, cfg):
        # a copy, so that a test may edit its own cfg and commit it again
        self.cfg = copy.deepcopy(cfg)
        self.drive_cfg()

    def check_lane(self, lane, d, out):
        where = f"cycle {self.model.cycle} lane {lane}"
        enq, pend, rel, drop, copy, mark = (out[k][lane] for k in
                                            ("enq", "pend", "rel", "drop", "copy", "mark"))
        if d is None:
            assert not (enq["valid"] or pend["valid"] or drop["valid"] or rel["valid"]
                        or mark["ports"] or copy["cells"] or copy["desc"] or copy["flush"]
                        or copy["watchdog"]), f"{where}: output without a packet"
            return
        pkt = d.pkt
        desc = dict(head=pkt.head, tail=pkt.tail, bytes=pkt.bytes, cells=pkt.cells, port=pkt.port,
                    pg=pkt.pg)
        want = dict(valid=0)
        if d.admit and not d.entry:
            want = dict(valid=1, qid=pkt.dest * self.classes + pkt.tc, mark=d.mark >> pkt.dest & 1,
                        copies=1, **desc)
        got = enq if enq["valid"] else dict(valid=0)
        assert got == want, f"{where}: enq {got} expected {want} for {d}, outputs {out}"
        want = dict(valid=0)
        if d.admit and d.entry:
            want = dict(valid=1, pcopies=d.copies, pmark=d.mark, tc=pkt.tc,
                        lossless=int(d.lossless), mark=0, copies=0, **desc)
        got = pend if pend["valid"] else dict(valid=0)
        assert got == want, f"{where}: pend {got} expected {want} for {d}"
        want = dict(valid=0)
        if not d.admit and pkt.cells:
            want = dict(valid=1, head=pkt.head, cells=pkt.cells, port=pkt.port, pg=pkt.pg)
        got = rel if rel["valid"] else dict(valid=0)
        assert got == want, f"{where}: rel {got} expected {want}"
        want = dict(valid=0)
        if d.reason != DROP_NONE:
            want = dict(valid=1, reason=d.reason, queue_valid=int(d.queue_valid), qid=d.qid,
                        port=pkt.port, pg=pkt.pg)
        got = drop if drop["valid"] else dict(valid=0)
        assert got == want, f"{where}: drop {got} expected {want}"
        want = dict(tc=pkt.tc, cells=d.over_cells, desc=d.over_desc, flush=d.flush,
                    watchdog=d.watchdog)
        assert copy == want, f"{where}: copy drops {copy} expected {want}"
        want = d.mark if d.admit else 0
        assert mark["ports"] == want and (not want or mark["tc"] == pkt.tc), \
            f"{where}: marks {mark} expected {want:#x}"

    def check(self):
        dut, m = self.dut, self.model
        out = dict(enq=unpack_lanes(ENQ_FIELDS, value(dut.o_enq), 2),
                   pend=unpack_lanes(PEND_FIELDS, value(dut.o_pend), 2),
                   rel=unpack_lanes(REL_FIELDS, value(dut.o_rel), 2),
                   drop=unpack_lanes(DROP_FIELDS, value(dut.o_drop_evt), 2),
                   copy=unpack_lanes(COPY_DROP_FIELDS, value(dut.o_copy_drop), 2),
                   mark=unpack_lanes(MARK_FIELDS, value(dut.o_mark_evt), 2))
        for lane in range(2):
            self.check_lane(lane, m.decisions[lane] if m.decisions else None, out)

        # group lookups of the packets still on i_pkt
        grp = unpack_lanes(GRP_RD_FIELDS, value(dut.o_grp_rd), 2)
        for lane, pkt in enumerate(self.sent[0]):
            if pkt is not None and pkt.mcast:
                assert grp[lane] == dict(valid=1, group=pkt.dest), f"group lookup {grp[lane]}"
            else:
                assert not grp[lane]["valid"], "group lookup without a multicast packet"

        xoff, doom = value(dut.o_xoff), value(dut.o_doom)
        ing = value(dut.o_ing_cells)
        ing_desc = value(dut.o_ing_desc)
        for p in range(self.ports):
            for g in range(self.classes):
                i = p * self.classes + g
                k = (p, g)
                assert (xoff >> i) & 1 == m.xoff[k], f"cycle {m.cycle}: xoff {k}"
                assert (doom >> i) & 1 == m.doom[k], f"cycle {m.cycle}: doom {k}"
                got = (ing >> (i * COUNT_W)) & 0xFFFF
                assert got == m.icells(p, g), f"cycle {m.cycle}: ingress cells {k} {got}"
                got = (ing_desc >> (i * COUNT_W)) & 0xFFFF
                assert got == m.dpg[k], f"cycle {m.cycle}: ingress descriptors {k} {got}"
        qc, qd = value(dut.o_q_cells), value(dut.o_q_desc)
        for q in range(self.queues):
            assert (qc >> (q * COUNT_W)) & 0xFFFF == m.qc[q], f"cycle {m.cycle}: Qc[{q}]"
            assert (qd >> (q * COUNT_W)) & 0xFFFF == m.qd[q], f"cycle {m.cycle}: Qd[{q}]"
        assert value(dut.o_shared_used) == m.shared, f"cycle {m.cycle}: S"
        assert value(dut.o_headroom_used) == m.headroom, f"cycle {m.cycle}: H"
        assert value(dut.o_desc_used) == m.dused, f"cycle {m.cycle}: Dused"
        assert value(dut.o_pend_used) == m.pused, f"cycle {m.cycle}: Pused"
        assert value(dut.o_pkt_ready) == m.pkt_ready, f"cycle {m.cycle}: pkt_ready"
        assert value(dut.o_port_busy) == m.port_busy, f"cycle {m.cycle}: port_busy"
        assert value(dut.o_error) == self.error, f"cycle {m.cycle}: error"

    def noise(self):
        """Fields of an idle lane, which must be ignored."""
        fields = {name: self.rng.getrandbits(w) for name, w in PKT_FIELDS if name != "valid"}
        fields.update(self.idle_fields)
        return fields

    def group_answer(self, pkt):
        """The mask tn_mcr returns; lanes without a multicast packet carry noise."""
        if pkt is not None and pkt.mcast:
            return pkt.ports
        return self.rng.getrandbits(16)

    async def cycle(self, charges=(), frees=(), pkts=(None, None), deqs=(), done=()):
        """One clock: check what the outputs show, then drive this cycle's inputs.

        done lists pending entries, as (port, tc, group), whose last copy has left."""
        self.check()
        ready_now = self.model.pkt_ready
        pkts = list(pkts) + [None] * (2 - len(pkts))
        if any(pkts):
            assert self.ready_before, "packet driven after o_pkt_ready was low"
        for k in charges:
            self.live[k] = self.live.get(k, 0) + 1
        for k in frees:
            assert self.live.get(k, 0) > 0, f"stimulus frees an empty counter {k}"
            self.live[k] -= 1
        dut = self.dut
        dut.i_charge.value = pack_lanes(CHARGE_FIELDS, [dict(valid=1, port=p, pg=g)
                                                        for p, g in charges])
        dut.i_free.value = pack_lanes(FREE_FIELDS, [dict(valid=1, addr=random.getrandbits(12),
                                                         port=p, pg=g) for p, g in frees])
        dut.i_pkt.value = pack_lanes(PKT_FIELDS, [dict(vars(p), valid=1) if p else self.noise()
                                                  for p in pkts])
        dut.i_deq.value = pack_lanes(ENQ_FIELDS, [dict(valid=1, qid=q, cells=c, port=p, pg=g)
                                                  for q, c, p, g in deqs])
        dut.i_pend_done.value = pack_lanes(PEND_DONE_FIELDS, [
            dict(valid=1, port=p, tc=c, pg=g, lossless=self.rng.getrandbits(1))
            for p, c, g in done])
        self.sent = [pkts] + self.sent[:-1]
        dut.i_grp_ports.value = sum(self.group_answer(p) << (16 * lane)
                                    for lane, p in enumerate(self.sent[GROUP_LATENCY]))
        dut.i_flush.value = self.flush
        dut.i_wd_drop.value = self.wd_drop
        dut.i_hold.value = self.hold
        dut.i_enq_ready.value = self.enq_ready
        dut.i_rel_ready.value = self.rel_ready
        decisions = self.model.step(list(charges), list(frees), pkts, list(deqs), self.flush,
                                    self.cfg, self.enq_ready, self.rel_ready, self.hold,
                                    self.wd_drop, list(done))
        for d in decisions:
            if d is not None:
                self.decided.append(d)
                if d.admit:
                    for e in bits(d.copies):
                        q = e * self.classes + d.pkt.tc
                        self.queued[q].append((q, d.pkt.cells, d.pkt.port, d.pkt.pg))
                    if d.entry:
                        self.pending.append((d.pkt.port, d.pkt.tc, d.pkt.pg))
        self.ready_before = ready_now
        await FallingEdge(dut.i_clk)
        return decisions

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def settle(self):
        """Idle until the last commit has reached the ingress accounting of every group."""
        await self.idle(self.commit_bound)

    async def drain(self):
        """Finish every pending entry, dequeue every admitted copy and free every charged cell."""
        await self.idle(DECISION_LATENCY + 2)
        while any(self.queued) or any(self.live.values()) or self.pending:
            deqs = [q.pop(0) for q in [q for q in self.queued if q][:2]]
            frees = [k for k, v in self.live.items() if v > 0][:2]
            done, self.pending = self.pending[:2], self.pending[2:]
            await self.cycle(frees=frees, deqs=deqs, done=done)
        await self.idle(DECISION_LATENCY + 4)
        m = self.model
        assert all(v == 0 for v in m.qc) and m.dused == 0 and m.shared == 0, "counts left"
        assert m.pused == 0 and not any(m.pcnt.values()), "pending entries left"

    def outcomes(self, start):
        return [(d.admit, d.reason) for d in self.decided[start:]]


def why(d):
    """Packet reason, or for a packet dropped by its copy checks the reason of its first copy."""
    if d.reason != DROP_NONE:
        return d.reason
    for mask, reason in ((d.flush, DROP_FLUSH), (d.watchdog, DROP_WATCHDOG),
                         (d.over_cells, DROP_QUEUE_CELLS), (d.over_desc, DROP_QUEUE_DESC)):
        if mask:
            return reason
    return DROP_NONE


def lossy_cfg(bench, shared_size=16, q_min=0, codes=(0, 0, 0)):
    cfg = default_cfg(bench.ports, bench.classes)
    cfg.glb = GlbCfg(shared_size=shared_size, desc_reserve=0)
    for c in range(NUM_PROFILES):
        cfg.q[c] = QCfg(min=q_min, alpha=list(codes), desc_min=0xFFFF, desc_alpha=0)
        cfg.pg[c] = PgCfg(min=0xFFFF)
    return cfg


async def start(dut, budget=8000, per_desc=0):
    """Reset with a cycle budget of budget plus per_desc cycles for every descriptor.

    Nothing is charged or freed until every group holds its profile, as the initialization
    sweep of the free lists guarantees at the top level."""
    bench = Bench(dut)
    await bench.reset(budget + per_desc * bench.desc_cap)
    await bench.settle()
    return bench


@cocotb.test()
async def test_last_cell_pair(dut):
    """Two packets to one queue in one cycle with room for one: only lane 0 goes in."""
    bench = await start(dut)
    bench.commit(lossy_cfg(bench, q_min=6))
    await bench.idle(3)
    dest, tc = bench.ports - 1, 1
    qid = dest * bench.classes + tc
    for cells in (1, 2, 5):
        while bench.model.qc[qid] + cells < 6:
            await bench.cycle(pkts=[Pkt(dest=dest, tc=tc, cells=cells)])
            await bench.idle(DECISION_LATENCY + 1)
        pair = [Pkt(dest=dest, tc=tc, cells=cells, head=7), Pkt(dest=dest, tc=tc, cells=cells,
                                                                 head=8)]
        await bench.cycle(pkts=pair)
        await bench.idle(DECISION_LATENCY + 1)
        first, second = bench.decided[-2:]
        assert first.admit and first.pkt.head == 7, "lane 0 takes the last room"
        assert not second.admit and why(second) == DROP_QUEUE_CELLS, "lane 1 sees lane 0"
        await bench.drain()


@cocotb.test()
async def test_back_to_back(dut):
    """One queue fed every cycle on alternating lanes admits exactly up to its limit."""
    bench = await start(dut)
    bench.commit(lossy_cfg(bench, q_min=10))
    await bench.idle(3)
    for lanes in ([0], [1], [0, 1]):
        before = len(bench.decided)
        for i in range(12):
            pkts = [None, None]
            for lane in lanes:
                pkts[lane] = Pkt(port=1, dest=0, tc=0, cells=1, head=i)
            await bench.cycle(pkts=pkts)
        await bench.idle(DECISION_LATENCY + 1)
        admitted = sum(d.admit for d in bench.decided[before:])
        assert admitted == 10, f"lanes {lanes}: {admitted} admitted"
        await bench.drain()


@cocotb.test()
async def test_alpha_codes(dut):
    """Every alpha code of every color sets the queue limit to min plus alpha times FSc."""
    bench = await start(dut, 22000)
    free = 64
    for code in range(16):
        for color in range(4):
            codes = [7, 7, 7]
            codes[min(color, 2)] = code
            bench.commit(lossy_cfg(bench, shared_size=FREE_MARGIN + free, q_min=3,
                                   codes=codes))
            await bench.idle(4)
            limit = 3 + (free << (min(code, 10) - 7) if code >= 7 else free >> (7 - code))
            before = len(bench.decided)
            while True:
                await bench.cycle(pkts=[Pkt(port=2, dest=1, tc=2, color=color, cells=8)])
                await bench.idle(DECISION_LATENCY)
                if not bench.decided[-1].admit:
                    break
            admitted = sum(d.admit for d in bench.decided[before:]) * 8
            assert admitted == -(-limit // 8) * 8, f"code {code} color {color}: {admitted}"
            assert why(bench.decided[-1]) == DROP_QUEUE_CELLS
            await bench.drain()


@cocotb.test()
async def test_mark(dut):
    """ECN packets are marked once the queue reaches its mark level."""
    bench = await start(dut)
    cfg = lossy_cfg(bench, q_min=40)
    for q in cfg.q:
        q.mark = 5
    bench.commit(cfg)
    await bench.idle(3)
    for i in range(8):
        await bench.cycle(pkts=[Pkt(dest=2, tc=1, ecn=1, cells=2), Pkt(dest=2, tc=1, ecn=i & 1,
                                                                      cells=2)])
    await bench.idle(DECISION_LATENCY + 1)
    marks = [bool(d.mark) for d in bench.decided]
    assert marks[:3] == [False, False, False] and marks[4] and not marks[5] and marks[6]
    await bench.drain()


async def charge_until(bench, key, predicate, limit=400):
    for _ in range(limit):
        if predicate():
            return
        await bench.cycle(charges=[key])
    raise AssertionError("condition never reached")


@cocotb.test()
async def test_xoff_hysteresis(dut):
    """XOFF rises within the limit, holds until the headroom is empty, and repeats."""
    bench = await start(dut)
    cfg = lossy_cfg(bench, shared_size=4000)
    group = bench.classes - 1
    cfg.pg[group] = PgCfg(lossless=1, min=4, headroom=6, xoff=20, xon=10, alpha=10,
                          desc_xoff=0xFFFF, desc_xon=0xFFFF)
    bench.commit(cfg)
    await bench.settle()
    key = (1, group)
    m = bench.model
    latencies = []
    for _ in range(3):
        # fill to the threshold one cell per cycle and time the rise from the counter
        while not (m.imin[key] >= 4 and m.ishr[key] >= 20):
            await bench.cycle(charges=[key])
        crossing = m.cycle
        while not m.xoff[key]:
            await bench.cycle()
        latencies.append(m.cycle - crossing)
        assert m.cycle - crossing <= XOFF_LIMIT, "xoff too late"
        # past the headroom: doomed, charges keep counting
        for _ in range(8):
            await bench.cycle(charges=[key])
        await bench.idle(3)
        assert m.ihdr[key] == 8 and m.doom[key]
        # ingress drop of a lossless group is a headroom drop
        await bench.cycle(pkts=[Pkt(port=1, pg=group, dest=0, cells=2, reason=DROP_INGRESS)])
        await bench.idle(DECISION_LATENCY + 1)
        assert bench.decided[-1].reason == DROP_HEADROOM
        # below xon with headroom still in use: held
        while m.ishr[key] + m.ihdr[key] > 3:
            await bench.cycle(frees=[key])
        await bench.idle(3)
        assert m.xoff[key] == 0 and m.ihdr[key] == 0
        for _ in range(2):
            await bench.cycle(charges=[key, key])
        await bench.idle(4)
    dut._log.info("xoff latency after the counter update: %s cycles", latencies)
    await bench.drain()


@cocotb.test()
async def test_xoff_held_by_headroom(dut):
    """XOFF raised by descriptors stays set while headroom is in use, over two episodes."""
    bench = await start(dut)
    cfg = lossy_cfg(bench, shared_size=4000, q_min=1000, codes=(10, 10, 10))
    group = 1
    cfg.pg[group] = PgCfg(lossless=1, min=0, headroom=50, xoff=1000, xon=10, alpha=10,
                          desc_xoff=4, desc_xon=2)
    bench.commit(cfg)
    await bench.settle()
    key = (2, group)
    m = bench.model
    for _ in range(2):
        for _ in range(2):
            pkt = Pkt(port=2, pg=group, dest=0, tc=0, cells=0)
            await bench.cycle(pkts=[pkt, pkt])
        await bench.idle(DECISION_LATENCY + 4)
        assert m.xoff[key], "descriptor xoff"
        for _ in range(6):
            await bench.cycle(charges=[key])
        await bench.idle(3)
        assert m.ihdr[key] == 6 and m.ishr[key] == 0
        while any(bench.queued):
            await bench.cycle(deqs=[next(q for q in bench.queued if q).pop(0)])
        for _ in range(10):
            await bench.cycle()
            assert m.xoff[key], "released with headroom in use"
        for _ in range(6):
            await bench.cycle(frees=[key])
        await bench.idle(4)
        assert not m.xoff[key], "held after the headroom emptied"
    await bench.drain()


@cocotb.test()
async def test_xoff_latency_alpha(dut):
    """XOFF set by the alpha term of a falling free pool comes within the limit."""
    bench = await start(dut)
    cfg = lossy_cfg(bench, shared_size=FREE_MARGIN + 64)
    group = 0
    cfg.pg[group] = PgCfg(lossless=1, min=0, headroom=100, xoff=0xFFFF, xon=1, alpha=7,
                          desc_xoff=0xFFFF, desc_xon=0xFFFF)
    bench.commit(cfg)
    await bench.settle()
    key = (0, group)
    m = bench.model
    while m.ishr[key] < 64 - m.ishr[key]:
        await bench.cycle(charges=[key])
    crossing = m.cycle
    while not m.xoff[key]:
        await bench.cycle()
    latency = m.cycle - crossing
    dut._log.info("xoff latency through the free count: %d cycles", latency)
    assert latency <= XOFF_LIMIT, "xoff rose too late"
    await bench.drain()


@cocotb.test()
async def test_lossy_doom(dut):
    """A lossy group is doomed once its shared part reaches alpha times FSc, and recovers."""
    bench = await start(dut)
    cfg = lossy_cfg(bench, shared_size=FREE_MARGIN + 200)
    cfg.pg[1] = PgCfg(min=5, alpha=5)
    bench.commit(cfg)
    await bench.settle()
    key = (bench.ports - 1, 1)
    m = bench.model
    for _ in range(60):
        await bench.cycle(charges=[key, key])
        if m.doom[key]:
            break
    assert m.doom[key] and m.imin[key] == 5
    assert m.ishr[key] >= alpha(5, max(0, 200 - m.ishr[key]))
    for _ in range(20):
        await bench.cycle(frees=[key, key])
    await bench.idle(4)
    assert not m.doom[key]
    await bench.drain()


@cocotb.test()
async def test_descriptors(dut):
    """Queue descriptor limit, per-group descriptor XOFF and the lossless reserve."""
    bench = await start(dut)
    cfg = lossy_cfg(bench, q_min=0xFFFF, codes=(10, 10, 10))
    cfg.glb = GlbCfg(shared_size=1000, desc_reserve=0)
    cfg.q[0] = QCfg(min=0xFFFF, alpha=[10, 10, 10], desc_min=4, desc_alpha=0)
    cfg.q[1] = QCfg(lossless=1, min=0, desc_min=0, desc_alpha=0)
    cfg.pg[2] = PgCfg(lossless=1, min=0xFFFF, xoff=0xFFFF, xon=1, desc_xoff=12, desc_xon=6)
    bench.commit(cfg)
    await bench.settle()
    limit = 4 + alpha(0, bench.desc_cap - FREE_MARGIN)
    before = len(bench.decided)
    for _ in range(limit // 2 + 4):
        await bench.cycle(pkts=[Pkt(dest=0, tc=0, cells=1), Pkt(dest=0, tc=0, cells=0)])
    await bench.idle(DECISION_LATENCY + 1)
    assert why(bench.decided[-1]) == DROP_QUEUE_DESC
    admitted = sum(d.admit for d in bench.decided[before:])
    assert limit - 2 <= admitted <= limit, f"{admitted} descriptors admitted, limit {limit}"
    await bench.drain()
    cfg.glb = GlbCfg(shared_size=1000, desc_reserve=bench.desc_cap - 30)
    bench.commit(cfg)
    await bench.idle(4)
    # lossy copies stop at the reserve, lossless ones go on
    before = len(bench.decided)
    for i in range(40):
        await bench.cycle(pkts=[Pkt(dest=2 + (i & 1), tc=2, cells=1),
                                Pkt(port=3, pg=2, dest=2, tc=1, cells=1)])
    await bench.idle(DECISION_LATENCY + 1)
    lossy = [d for d in bench.decided[before:] if d.pkt.tc == 2]
    lossless = [d for d in bench.decided[before:] if d.pkt.tc == 1]
    assert any(d.reason == DROP_DESC_POOL for d in lossy)
    assert all(d.admit for d in lossless)
    assert bench.model.dused > 30
    assert bench.model.xoff[(3, 2)], "descriptor xoff"
    await bench.drain()
    assert not bench.model.xoff[(3, 2)]


@cocotb.test()
async def test_desc_pool_lossless(dut):
    """Lossless packets are dropped only when every descriptor is in use."""
    bench = await start(dut, 4000, 2)
    cfg = lossy_cfg(bench)
    cfg.q[0] = QCfg(lossless=1)
    bench.commit(cfg)
    await bench.idle(4)
    sent = 0
    while sent < bench.desc_cap + 6:
        await bench.cycle(pkts=[Pkt(dest=sent % bench.ports, tc=0, cells=0),
                                Pkt(dest=(sent + 1) % bench.ports, tc=0, cells=0)])
        sent += 2
    await bench.idle(DECISION_LATENCY + 1)
    admitted = sum(d.admit for d in bench.decided)
    assert admitted == bench.desc_cap
    assert all(d.reason == DROP_DESC_POOL for d in bench.decided if not d.admit)
    await bench.drain()


@cocotb.test()
async def test_flush(dut):
    """Copies for a port under flush are dropped and counted with their queue."""
    bench = await start(dut)
    bench.commit(lossy_cfg(bench, q_min=1000))
    await bench.idle(3)
    bench.flush = 1 << 2
    for i in range(10):
        await bench.cycle(pkts=[Pkt(dest=2, tc=1, cells=i % 3, head=i), Pkt(dest=3, tc=1)])
    await bench.idle(2)
    bench.flush = 0
    await bench.idle(DECISION_LATENCY + 1)
    flushed = [d for d in bench.decided if d.pkt.dest == 2]
    assert all(d.flush == 1 << 2 and not d.admit and d.reason == DROP_NONE for d in flushed)
    assert all(d.admit for d in bench.decided if d.pkt.dest == 3)
    await bench.drain()


def random_cfg(bench, rng):
    cfg = default_cfg(bench.ports, bench.classes)
    cfg.glb = GlbCfg(shared_size=rng.choice([16, 100, 400, 2000]),
                     desc_reserve=rng.choice([0, bench.desc_cap - 60, bench.desc_cap + 5]),
                     pend_reserve=rng.choice([0, PEND_DEPTH - 6, PEND_DEPTH + 3]))
    cfg.pg_profile = [[rng.randrange(NUM_PROFILES) for _ in range(bench.classes)]
                      for _ in range(bench.ports)]
    cfg.q_profile = [rng.randrange(NUM_PROFILES) for _ in range(bench.queues)]
    for c in range(NUM_PROFILES):
        cfg.pg[c] = PgCfg(lossless=rng.random() < 0.4, min=rng.randrange(0, 12),
                          headroom=rng.randrange(0, 20), xoff=rng.randrange(0, 40),
                          xon=rng.randrange(0, 20), alpha=rng.randrange(16),
                          desc_xoff=rng.randrange(1, 30), desc_xon=rng.randrange(0, 15),
                          pend_xoff=rng.randrange(1, 8), pend_xon=rng.randrange(0, 5))
        cfg.q[c] = QCfg(lossless=rng.random() < 0.25, min=rng.randrange(0, 30),
                        alpha=[rng.randrange(16) for _ in range(3)],
                        desc_min=rng.randrange(0, 10), desc_alpha=rng.randrange(16),
                        mark=rng.randrange(0, 40))
    return cfg


@cocotb.test()
async def test_random(dut):
    """Random traffic, frees, dequeues, flushes, backpressure and commits."""
    bench = await start(dut, 15000)
    rng = random.Random(int(os.environ.get("TN_ADM_SEED", "7")))
    keys = [(p, g) for p in range(bench.ports) for g in range(bench.classes)]
    hot = rng.sample(keys, 3)
    cycles = int(os.environ.get("TN_ADM_CYCLES", "6000"))
    for n in range(cycles):
        if n % 700 == 0:
            bench.commit(random_cfg(bench, rng))
        if rng.random() < 0.05:
            bench.flush = rng.getrandbits(bench.ports) & rng.getrandbits(bench.ports)
        if rng.random() < 0.05:
            bench.wd_drop = rng.getrandbits(bench.queues) & rng.getrandbits(bench.queues)
        bench.enq_ready = int(rng.random() > 0.1)
        bench.rel_ready = int(rng.random() > 0.1)
        bench.hold = int(rng.random() < 0.05)
        charges = [rng.choice(hot if rng.random() < 0.7 else keys)
                   for _ in range(rng.choice([0, 1, 2, 2]))]
        live = [k for k, v in bench.live.items() if v > 0]
        frees = []
        for _ in range(rng.choice([0, 1, 2])):
            if live:
                k = rng.choice(live)
                if bench.live[k] - frees.count(k) > 0:
                    frees.append(k)
        pkts = [None, None]
        if bench.ready_before:
            for lane in range(2):
                if rng.random() < 0.6:
                    port, group = rng.choice(hot if rng.random() < 0.5 else keys)
                    reason = rng.choices([DROP_NONE, DROP_ERROR, DROP_OVERSIZE, DROP_INGRESS],
                                         [20, 1, 1, 2])[0]
                    mcast = int(rng.random() < 0.3)
                    if mcast:
                        dest = rng.randrange(min(bench.groups + (4 if rng.random() < 0.03 else 0),
                                                1 << 12))
                    else:
                        dest = rng.randrange(bench.ports + (1 if rng.random() < 0.03 else 0))
                    if lane == 1 and pkts[0] is not None and rng.random() < 0.2:
                        port = pkts[0].port
                    pkts[lane] = Pkt(port=port, pg=group, mcast=mcast, dest=dest,
                                     ports=rng.getrandbits(16) & rng.choice(
                                         [0xFFFF, rng.getrandbits(16), 0]),
                                     tc=rng.randrange(bench.classes) if rng.random() < 0.5
                                     else 0, color=rng.randrange(4), ecn=rng.randrange(2),
                                     head=rng.getrandbits(15), tail=rng.getrandbits(15),
                                     bytes=rng.getrandbits(14), cells=rng.choice(
                                         [0, 1, 1, 2, 3, 5, 20, 127]), reason=reason)
        deqs = []
        if rng.random() < 0.5:
            ready = [q for q in bench.queued if q]
            for q in rng.sample(ready, min(len(ready), rng.choice([1, 2]))):
                deqs.append(q.pop(0))
        done = []
        for _ in range(rng.choice([0, 1, 1, 2])):
            if bench.pending and rng.random() < 0.7:
                done.append(bench.pending.pop(0))
        await bench.cycle(charges=charges, frees=frees, pkts=pkts, deqs=deqs, done=done)
    bench.flush = bench.wd_drop = bench.hold = 0
    bench.enq_ready = bench.rel_ready = 1
    await bench.drain()
    reasons = {why(d) for d in bench.decided}
    entries = sum(d.admit and d.entry for d in bench.decided)
    diverted = sum(d.admit and d.entry and not d.pkt.mcast for d in bench.decided)
    dut._log.info("decisions %d, reasons seen %s, marked copies %d, entries %d, diverted %d",
                  len(bench.decided), sorted(reasons),
                  sum(len(bits(d.mark)) for d in bench.decided), entries, diverted)
    assert {DROP_NONE, DROP_QUEUE_CELLS, DROP_FLUSH, DROP_WATCHDOG, DROP_PENDING_FULL,
            DROP_BAD_DEST} <= reasons
    assert diverted, "no unicast packet was diverted"


async def fill(bench, dest, tc, cells, port=0):
    """Unicast one-cell packets into queue (dest, tc) until it holds cells."""
    qid = dest * bench.classes + tc
    while bench.model.qc[qid] < cells:
        await bench.cycle(pkts=[Pkt(port=port, dest=dest, tc=tc, cells=1)])
        await bench.idle(DECISION_LATENCY + 1)
    assert bench.model.qc[qid] == cells


def mask(bench, *ports):
    return sum(1 << (e % bench.ports) for e in ports)


@cocotb.test()
async def test_mcast_overlap(dut):
    """Two multicast packets meet on one queue in one cycle with room for one copy there."""
    bench = await start(dut)
    bench.commit(lossy_cfg(bench, q_min=6))
    await bench.idle(3)
    tc = 1
    await fill(bench, 0, tc, 5)
    first = Pkt(port=1, mcast=1, dest=7, tc=tc, cells=1, head=1, ports=mask(bench, 0, 1))
    second = Pkt(port=2, mcast=1, dest=9, tc=tc, cells=1, head=2, ports=mask(bench, 0, 2))
    await bench.cycle(pkts=[first, second])
    await bench.idle(DECISION_LATENCY + 1)
    a, b = bench.decided[-2:]
    assert a.copies == mask(bench, 0, 1) and a.entry, "lane 0 takes the last room"
    assert b.copies == mask(bench, 2) and b.over_cells == mask(bench, 0), "lane 1 sees lane 0"

    # the same meeting through a unicast packet in lane 0
    await fill(bench, 3, tc, 5)
    uni = Pkt(port=3, dest=3, tc=tc, cells=1, head=3)
    third = Pkt(port=1, mcast=1, dest=7, tc=tc, cells=1, head=4, ports=mask(bench, 3, 1))
    await bench.cycle(pkts=[uni, third])
    await bench.idle(DECISION_LATENCY + 1)
    a, b = bench.decided[-2:]
    assert a.admit and not a.entry
    assert b.over_cells == mask(bench, 3) and b.copies == mask(bench, 1)
    await bench.drain()


@cocotb.test()
async def test_mcast_marks(dut):
    """Each copy is marked against its own queue, and lane 1 sees lane 0's cells."""
    bench = await start(dut)
    cfg = lossy_cfg(bench, q_min=1000)
    for q in cfg.q:
        q.mark = 3
    bench.commit(cfg)
    await bench.idle(3)
    tc = 2 % bench.classes
    await fill(bench, 1, tc, 4)
    lane0 = Pkt(port=0, mcast=1, dest=1, tc=tc, ecn=1, cells=4, ports=mask(bench, 1, 2))
    lane1 = Pkt(port=1, mcast=1, dest=2, tc=tc, ecn=1, cells=1, ports=mask(bench, 2, 3))
    await bench.cycle(pkts=[lane0, lane1])
    await bench.idle(DECISION_LATENCY + 1)
    a, b = bench.decided[-2:]
    assert a.mark == mask(bench, 1) and b.mark == mask(bench, 2)
    lane0 = Pkt(port=0, mcast=1, dest=1, tc=tc, ecn=0, cells=1, ports=mask(bench, 1, 2))
    await bench.cycle(pkts=[lane0])
    await bench.idle(DECISION_LATENCY + 1)
    assert bench.decided[-1].mark == 0, "no mark without ecn"
    await bench.drain()


@cocotb.test()
async def test_pending_full(dut):
    """Lossy packets stop at the pending reserve, lossless ones at the full depth."""
    bench = await start(dut, 6000)
    cfg = lossy_cfg(bench, q_min=1000)
    cfg.glb.pend_reserve = PEND_DEPTH - 10
    cfg.pg[1] = PgCfg(lossless=1, min=0xFFFF)
    bench.commit(cfg)
    await bench.idle(3)
    before = len(bench.decided)
    for i in range(6):
        pkts = [Pkt(port=p, pg=0, mcast=1, dest=i, tc=0, cells=0, ports=mask(bench, 0, 1))
                for p in (0, 1)]
        await bench.cycle(pkts=pkts)
    await bench.idle(DECISION_LATENCY + 1)
    lossy = bench.outcomes(before)
    assert lossy == [(True, DROP_NONE)] * 10 + [(False, DROP_PENDING_FULL)] * 2

    # a diverted unicast packet needs an entry as well
    await bench.cycle(pkts=[Pkt(port=0, pg=0, dest=2, tc=0, cells=0)])
    await bench.cycle(pkts=[Pkt(port=2, pg=0, dest=2, tc=0, cells=0)])
    await bench.idle(DECISION_LATENCY + 1)
    assert bench.outcomes(len(bench.decided) - 2) == [(False, DROP_PENDING_FULL),
                                                      (True, DROP_NONE)]

    before = len(bench.decided)
    for i in range((PEND_DEPTH - 10) // 2 + 2):
        pkts = [Pkt(port=p, pg=1, mcast=1, dest=i % 200, tc=1, cells=0, ports=mask(bench, 2))
                for p in (2, 3)]
        await bench.cycle(pkts=pkts)
    await bench.idle(DECISION_LATENCY + 1)
    lossless = bench.outcomes(before)
    assert lossless == [(True, DROP_NONE)] * (PEND_DEPTH - 10) + [(False, DROP_PENDING_FULL)] * 4
    assert bench.model.pused == PEND_DEPTH
    await bench.drain()


@cocotb.test()
async def test_pend_xoff(dut):
    """Pending entries of a lossless group raise XOFF and release it below pend_xon."""
    bench = await start(dut)
    cfg = lossy_cfg(bench, q_min=1000)
    group = 2 % bench.classes
    cfg.pg[group] = PgCfg(lossless=1, min=0xFFFF, xoff=0xFFFF, xon=0xFFFF, pend_xoff=4,
                          pend_xon=2)
    bench.commit(cfg)
    await bench.settle()
    key = (1, group)
    m = bench.model
    for i in range(4):
        await bench.cycle(pkts=[Pkt(port=1, pg=group, mcast=1, dest=i, cells=0,
                                    ports=mask(bench, 0, 3))])
        await bench.idle(2)
        assert not m.xoff[key], "xoff before pend_xoff"
    await bench.idle(DECISION_LATENCY + 3)
    assert m.ppg[key] == 4 and m.xoff[key]
    for left in (3, 2, 1):
        await bench.cycle(done=[bench.pending.pop(0)])
        await bench.idle(4)
        assert m.ppg[key] == left
        assert m.xoff[key] == int(left >= 2), f"xoff with {left} entries"
    await bench.drain()


@cocotb.test()
async def test_diversion(dut):
    """Unicast packets follow pending entries of their port and class through the pending
    queue until the entries are done."""
    bench = await start(dut)
    bench.commit(lossy_cfg(bench, q_min=1000))
    await bench.idle(3)
    tc = 1
    mc = Pkt(port=1, mcast=1, dest=5, tc=tc, cells=2, ports=mask(bench, 0, 1))
    # back to back, then a later packet, another class and another port
    await bench.cycle(pkts=[mc])
    await bench.cycle(pkts=[Pkt(port=1, dest=3 % bench.ports, tc=tc)])
    await bench.idle(3)
    await bench.cycle(pkts=[Pkt(port=1, dest=2, tc=tc), Pkt(port=2, dest=2, tc=tc)])
    await bench.cycle(pkts=[Pkt(port=1, dest=2, tc=0)])
    await bench.idle(DECISION_LATENCY + 1)
    got = [(d.pkt.mcast, d.pkt.port, d.pkt.tc, d.entry) for d in bench.decided[-5:]]
    assert got == [(1, 1, tc, True), (0, 1, tc, True), (0, 1, tc, True), (0, 2, tc, False),
                   (0, 1, 0, False)], got

    # entries done one by one; the port goes straight again after the last
    while bench.pending:
        await bench.cycle(done=[bench.pending.pop(0)])
        await bench.idle(2)
        await bench.cycle(pkts=[Pkt(port=1, dest=2, tc=tc)])
        await bench.idle(DECISION_LATENCY + 1)
        assert bench.decided[-1].entry == bool(bench.pending) or bench.decided[-1].entry
        if bench.decided[-1].entry:
            bench.pending.pop()
            await bench.cycle(done=[(1, tc, 0)])
            await bench.idle(3)
    await bench.cycle(pkts=[Pkt(port=1, dest=2, tc=tc)])
    await bench.idle(DECISION_LATENCY + 1)
    assert not bench.decided[-1].entry

    # lane 1 follows lane 0 of the same cycle
    await bench.cycle(pkts=[Pkt(port=3 % bench.ports, mcast=1, dest=1, tc=0,
                                ports=mask(bench, 2)),
                            Pkt(port=3 % bench.ports, dest=0, tc=0)])
    await bench.idle(DECISION_LATENCY + 1)
    assert bench.decided[-1].entry and bench.decided[-1].copies == 1
    await bench.drain()


@cocotb.test()
async def test_profiles(dut):
    """Two ports with different ingress profiles and two queues with different egress
    profiles."""
    bench = await start(dut)
    cfg = lossy_cfg(bench, q_min=0)
    tc, group = 1, 1
    cfg.q[5] = QCfg(min=3, alpha=[0, 0, 0], desc_min=0xFFFF, desc_alpha=0)
    cfg.q[6] = QCfg(min=8, alpha=[0, 0, 0], desc_min=0xFFFF, desc_alpha=0)
    cfg.q_profile[0 * bench.classes + tc] = 5
    cfg.q_profile[1 * bench.classes + tc] = 6
    cfg.pg[3] = PgCfg(lossless=1, min=0xFFFF, xoff=0xFFFF, xon=0xFFFF)
    cfg.pg[4] = PgCfg(min=2, alpha=0)
    cfg.pg[7] = PgCfg(min=6, alpha=0)
    cfg.pg_profile[0][group] = 3
    cfg.pg_profile[1][group] = 4
    cfg.pg_profile[2][group] = 4
    cfg.pg_profile[3][group] = 7
    bench.commit(cfg)
    await bench.settle()

    # egress: each queue stops at its own minimum
    for dest, limit in ((0, 3), (1, 8)):
        before = len(bench.decided)
        for _ in range(limit + 2):
            await bench.cycle(pkts=[Pkt(port=2, dest=dest, tc=tc, cells=1)])
        await bench.idle(DECISION_LATENCY + 1)
        admitted = sum(d.admit for d in bench.decided[before:])
        assert admitted == limit, f"queue of port {dest}: {admitted} admitted"

    # ingress: the lossless profile turns a doomed packet into a headroom drop
    await bench.cycle(pkts=[Pkt(port=0, pg=group, dest=1, tc=tc, reason=DROP_INGRESS),
                            Pkt(port=1, pg=group, dest=1, tc=tc, reason=DROP_INGRESS)])
    await bench.idle(DECISION_LATENCY + 1)
    assert [d.reason for d in bench.decided[-2:]] == [DROP_HEADROOM, DROP_INGRESS]

    # ingress: doom at each profile's minimum with the shared pool used up
    m = bench.model
    for _ in range(8):
        await bench.cycle(charges=[(2, group), (3, group)])
        await bench.idle(2)
        assert m.doom[(2, group)] == int(m.imin[(2, group)] >= 2)
        assert m.doom[(3, group)] == int(m.imin[(3, group)] >= 6)
    assert m.doom[(2, group)] and m.doom[(3, group)]
    await bench.drain()


@cocotb.test()
async def test_watchdog(dut):
    """Copies for a queue under watchdog drop are dropped, beside flushed ones."""
    bench = await start(dut)
    bench.commit(lossy_cfg(bench, q_min=1000))
    await bench.idle(3)
    tc = 2 % bench.classes
    bench.wd_drop = 1 << (1 * bench.classes + tc)
    bench.flush = 1 << 0
    await bench.cycle(pkts=[Pkt(port=2, dest=1, tc=tc, cells=3),
                            Pkt(port=3, dest=1, tc=0, cells=3)])
    await bench.cycle(pkts=[Pkt(port=2, mcast=1, dest=4, tc=tc, cells=2,
                                ports=mask(bench, 0, 1, 2))])
    await bench.cycle(pkts=[Pkt(port=2, mcast=1, dest=4, tc=tc, cells=2,
                                ports=mask(bench, 0, 1))])
    await bench.idle(DECISION_LATENCY + 1)
    bench.wd_drop = bench.flush = 0
    uni, other, mc, gone = bench.decided[-4:]
    assert uni.watchdog == mask(bench, 1) and not uni.admit and uni.reason == DROP_NONE
    assert other.admit
    assert mc.copies == mask(bench, 2) and mc.watchdog == mask(bench, 1)
    assert mc.flush == mask(bench, 0)
    assert not gone.admit and gone.reason == DROP_NONE and gone.flush and gone.watchdog
    await bench.drain()


@cocotb.test()
async def test_idle_lane(dut):
    """An idle lane 0 that looks like an admissible packet takes nothing from lane 1."""
    bench = await start(dut)
    cfg = lossy_cfg(bench, q_min=1000)
    cfg.glb.desc_reserve = bench.desc_cap - 4
    bench.commit(cfg)
    bench.idle_fields = dict(reason=DROP_NONE, mcast=0, dest=0, cells=1)
    await bench.idle(3)
    before = len(bench.decided)
    for _ in range(6):
        await bench.cycle(pkts=[None, Pkt(port=1, dest=1, tc=0, cells=0)])
    await bench.idle(DECISION_LATENCY + 1)
    assert bench.outcomes(before) == [(True, DROP_NONE)] * 4 + [(False, DROP_DESC_POOL)] * 2
    bench.idle_fields = {}
    await bench.drain()


@cocotb.test()
async def test_commit_collision(dut):
    """Commits that switch the ingress profile of a busy (port, group) land on every offset of
    its charges, frees and packets. The ingress counters, XOFF and doom take the new profile
    when the profile sweep reaches the group, up to the bound after the decisions do."""
    bench = await start(dut)
    group = 1 % bench.classes
    key = (1, group)
    other = default_cfg(bench.ports, bench.classes)
    configs = []
    for profile, pg in ((2, PgCfg(lossless=1, min=3, headroom=40, xoff=6, xon=2, alpha=10)),
                        (5, PgCfg(min=8, alpha=0)),
                        (6, PgCfg(lossless=1, min=0, headroom=4, xoff=1, xon=1, alpha=0))):
        cfg = lossy_cfg(bench, shared_size=FREE_MARGIN + 60, q_min=1000)
        cfg.pg[profile] = pg
        cfg.pg_profile[1][group] = profile
        configs.append(cfg)
    bench.commit(configs[0])
    await bench.idle(3)
    m = bench.model
    turn = 0
    for n in range(600):
        if n % 7 == n // 60 % 7:
            turn += 1
            bench.commit(configs[turn % len(configs)] if turn % 5 else other)
        charges = [key] * (n % 3) if m.icells(*key) < 30 else []
        frees = [key] * ((n >> 1) % 3) if bench.live.get(key, 0) >= 2 else []
        pkts = [None, None]
        if n % 4 == 0:
            pkts[n // 4 % 2] = Pkt(port=1, pg=group, dest=2, tc=0, cells=1,
                                   reason=DROP_INGRESS if n % 8 == 0 else DROP_NONE)
        await bench.cycle(charges=charges, frees=frees, pkts=pkts)
    reasons = {d.reason for d in bench.decided}
    assert {DROP_INGRESS, DROP_HEADROOM} <= reasons, f"reasons {reasons}"
    await bench.drain()


@cocotb.test()
async def test_commit_bound(dut):
    """A commit reaches every (port, group) within the specification's bound. Switching every
    group to a profile with a lower XOFF threshold raises each o_xoff bit after the commit and
    within the bound plus the XOFF limit. For the group that rises last, a commit that clears
    lossless leaves a charge split before the commit in the headroom part and moves a charge
    split at the bound into the shared part."""
    bench = await start(dut)
    m = bench.model
    groups = [(p, g) for p in range(bench.ports) for g in range(bench.classes)]
    bound = bench.commit_bound
    cfg = lossy_cfg(bench, shared_size=4000)
    cfg.pg[1] = PgCfg(lossless=1, min=0, xoff=0xFFFF, xon=0xFFFF, alpha=10)
    cfg.pg[2] = PgCfg(lossless=1, min=0, xoff=1, xon=0xFFFF, alpha=10)
    cfg.pg[3] = PgCfg(lossless=1, min=0, xoff=0, xon=0, alpha=10)
    cfg.pg_profile = [[1] * bench.classes for _ in range(bench.ports)]
    bench.commit(cfg)
    await bench.settle()

    # one shared cell per group, below the threshold of profile 1 and at that of profile 2
    for k in range(0, len(groups), 2):
        await bench.cycle(charges=groups[k:k + 2])
    await bench.idle(4)
    assert value(dut.o_xoff) == 0, "xoff before the switch"
    cfg.pg_profile = [[2] * bench.classes for _ in range(bench.ports)]
    bench.commit(cfg)
    # outputs are read before the inputs of their cycle are driven
    commit = m.cycle
    rise = {}
    while m.cycle <= commit + bound + XOFF_LIMIT:
        xoff = value(dut.o_xoff)
        for i, key in enumerate(groups):
            if (xoff >> i) & 1:
                rise.setdefault(key, m.cycle)
        await bench.cycle()
    late = [key for key in groups if key not in rise]
    assert not late, f"xoff not raised within {bound} + {XOFF_LIMIT} cycles of the commit: {late}"
    assert min(rise.values()) > commit, "xoff raised before the commit"
    last = max(groups, key=lambda key: rise[key])
    dut._log.info("xoff after the profile switch: %d to %d cycles, last %s",
                  min(rise.values()) - commit, rise[last] - commit, last)

    # The groups are visited in turn, one per cycle, so a commit a whole number of passes later
    # reaches the same group last again.
    cfg.pg_profile[last[0]][last[1]] = 3
    bench.commit(cfg)
    await bench.settle()
    assert (value(dut.o_xoff) >> groups.index(last)) & 1, "profile 3 without xoff"
    passes = -(-(m.cycle + 2 - commit) // len(groups))
    again = commit + passes * len(groups)
    await bench.idle(again - 2 - m.cycle)
    # split in the cycle before the commit
    await bench.cycle(charges=[last])
    await bench.cycle()
    cfg.pg[3].lossless = 0
    bench.commit(cfg)
    assert m.cycle == again
    await bench.idle(bound - 1)
    headroom, shared = value(dut.o_headroom_used), value(dut.o_shared_used)
    assert (headroom, shared) == (1, len(groups)), f"before the commit: H {headroom} S {shared}"
    # split at the bound after the commit
    await bench.cycle(charges=[last])
    await bench.idle(6)
    headroom, shared = value(dut.o_headroom_used), value(dut.o_shared_used)
    assert (headroom, shared) == (1, len(groups) + 1), f"at the bound: H {headroom} S {shared}"
    await bench.drain()


@cocotb.test()
async def test_count_error(dut):
    """A dequeue from an empty queue raises o_error for one cycle, the counts it would take
    below zero stay at zero, and admission goes on."""
    bench = await start(dut)
    bench.commit(lossy_cfg(bench, q_min=1000))
    await bench.idle(3)

    # lane 0 of the registered dequeue: valid, queue 0, no cells, port 0, group 0
    dut.deq_r.value = 1 << (width(ENQ_FIELDS) - 1)
    await bench.cycle()
    # the block registers its wrap, and o_error follows one cycle later
    await bench.cycle()
    bench.error = 1
    await bench.cycle()
    bench.error = 0
    m = bench.model
    assert m.qd[0] == 0 and m.dused == 0 and m.dpg[(0, 0)] == 0

    for i in range(6):
        await bench.cycle(pkts=[Pkt(dest=0, tc=0, cells=2, head=i), Pkt(port=1, dest=1, tc=0)])
    await bench.idle(DECISION_LATENCY + 1)
    assert all(d.admit for d in bench.decided)
    await bench.drain()


SIZES = {
    "small": {"NUM_PORTS": 4, "NUM_CELLS": 4096, "NUM_CLASSES": 4, "NUM_GROUPS": 256},
    "full": {"NUM_PORTS": 16, "NUM_CELLS": 32768, "NUM_CLASSES": 8, "NUM_GROUPS": 4096},
}


@pytest.mark.parametrize("name", sorted(SIZES))
def test_adm(name, monkeypatch):
    params = SIZES[name]
    monkeypatch.setenv("TN_ADM_CELLS", str(params["NUM_CELLS"]))
    monkeypatch.setenv("TN_ADM_GROUPS", str(params["NUM_GROUPS"]))
    sources = [tn_runner.RTL / f for f in ("tn_pkg.sv", "tn_adm_alpha.sv", "tn_adm_ing_port.sv",
                                           "tn_adm_ing.sv", "tn_adm_pend.sv", "tn_adm_queue.sv",
                                           "tn_adm_queue_port.sv", "tn_adm_dec.sv", "tn_adm_pool.sv",
                                           "tn_adm.sv")]
    tn_runner.run("tn_adm", sources, "test_adm", f"adm/{name}", parameters=params,
                  testcase=os.environ.get("TN_ADM_TESTCASE"),
                  test_dirs=[tn_runner.ROOT / "dv" / "unit"])
