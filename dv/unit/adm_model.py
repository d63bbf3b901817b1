"""Cycle model of the admission rules, stepped once per clock."""

from dataclasses import dataclass, field

FREE_MARGIN = 16
ALPHA_ONE = 7
ALPHA_MAX = 10
COUNT_MASK = 0xFFFF

DROP_NONE = 0
DROP_ERROR = 1
DROP_OVERSIZE = 2
DROP_INGRESS = 3
DROP_HEADROOM = 4
DROP_QUEUE_CELLS = 5
DROP_QUEUE_DESC = 6
DROP_DESC_POOL = 7
DROP_FLUSH = 8
DROP_MCAST = 9
DROP_BAD_DEST = 11

# cycles from a packet on i_pkt to its decision on the outputs
DECISION_LATENCY = 5


def alpha(code, free):
    code = min(code, ALPHA_MAX)
    if code >= ALPHA_ONE:
        return free << (code - ALPHA_ONE)
    return free >> (ALPHA_ONE - code)


@dataclass
class PgCfg:
    lossless: int = 0
    min: int = 0
    headroom: int = 0
    xoff: int = 0
    xon: int = 0
    alpha: int = 7
    desc_xoff: int = 0xFFFF
    desc_xon: int = 0xFFFF


@dataclass
class QCfg:
    lossless: int = 0
    min: int = 0
    alpha: list = field(default_factory=lambda: [7, 7, 7])
    desc_min: int = 0
    desc_alpha: int = 7
    mark: int = 0xFFFF


@dataclass
class GlbCfg:
    shared_size: int = 0
    desc_reserve: int = 0


@dataclass
class Cfg:
    pg: list
    q: list
    glb: GlbCfg


@dataclass
class Pkt:
    port: int = 0
    mcast: int = 0
    dest: int = 0
    tc: int = 0
    color: int = 0
    ecn: int = 0
    pg: int = 0
    head: int = 0
    tail: int = 0
    bytes: int = 64
    cells: int = 1
    reason: int = DROP_NONE


@dataclass
class Decision:
    pkt: Pkt
    admit: bool
    reason: int
    mark: bool
    qid: int
    queue_valid: bool


class AdmModel:
    def __init__(self, ports, cells, classes):
        self.ports = ports
        self.classes = classes
        self.queues = ports * classes
        self.desc_cap = cells - self.queues
        pgs = [(p, g) for p in range(ports) for g in range(classes)]
        self.imin = {k: 0 for k in pgs}
        self.ishr = {k: 0 for k in pgs}
        self.ihdr = {k: 0 for k in pgs}
        self.dpg = {k: 0 for k in pgs}
        self.xoff = {k: 0 for k in pgs}
        self.doom = {k: 0 for k in pgs}
        self.qc = [0] * self.queues
        self.qd = [0] * self.queues
        self.dused = 0
        self.shared = 0
        self.headroom = 0
        self.part_moves = (0, 0)
        self.fsc = 0
        self.fdc = 0
        self.pg_alpha = [0] * classes
        self.pg_xthr = [0] * classes
        self.pkt_ready = 0
        self.port_busy = 0
        self.cycle = 0
        # decision-time views of the egress counters
        self.view_qc = [0] * self.queues
        self.view_qd = [0] * self.queues
        self.view_dused = 0
        self.history = {}
        self.decisions = []
        self.last_decisions = []

    def icells(self, p, g):
        return self.imin[(p, g)] + self.ishr[(p, g)] + self.ihdr[(p, g)]

    def _ingress(self, charges, frees, cfg):
        imin, ishr, ihdr = dict(self.imin), dict(self.ishr), dict(self.ihdr)
        shared = headroom = 0
        for port, group in charges:
            k = (port, group)
            pg = cfg.pg[group]
            if imin[k] < pg.min:
                imin[k] += 1
            elif pg.lossless and self.xoff[k]:
                ihdr[k] += 1
                headroom += 1
            else:
                ishr[k] += 1
                shared += 1
        for port, group in frees:
            k = (port, group)
            if ihdr[k] > 0:
                ihdr[k] -= 1
                headroom -= 1
            elif ishr[k] > 0:
                ishr[k] -= 1
                shared -= 1
            else:
                assert imin[k] > 0, f"free to empty counter {k}"
                imin[k] -= 1
        return imin, ishr, ihdr, (shared, headroom)

    def _fixed_reason(self, pkt, cfg, flush):
        if pkt.reason != DROP_NONE:
            if pkt.reason == DROP_INGRESS and cfg.pg[pkt.pg].lossless:
                return DROP_HEADROOM
            return pkt.reason
        if pkt.mcast:
            return DROP_MCAST
        if pkt.dest >= self.ports:
            return DROP_BAD_DEST
        if (flush >> pkt.dest) & 1:
            return DROP_FLUSH
        return DROP_NONE

    def _decide(self, entry):
        pkt, cfg, reason, fsc, fdc = entry
        queue_valid = not pkt.mcast and pkt.dest < self.ports
        qid = pkt.dest * self.classes + pkt.tc if queue_valid else 0
        mark = False
        if reason == DROP_NONE:
            qcfg = cfg.q[pkt.tc]
            if qcfg.lossless:
                if self.view_dused >= self.desc_cap:
                    reason = DROP_DESC_POOL
            else:
                color = min(pkt.color, 2)
                if self.view_qc[qid] >= qcfg.min + alpha(qcfg.alpha[color], fsc):
                    reason = DROP_QUEUE_CELLS
                elif self.view_qd[qid] >= qcfg.desc_min + alpha(qcfg.desc_alpha, fdc):
                    reason = DROP_QUEUE_DESC
                elif self.view_dused >= self.desc_cap - cfg.glb.desc_reserve:
                    reason = DROP_DESC_POOL
        admit = reason == DROP_NONE
        if admit:
            mark = bool(pkt.ecn) and self.view_qc[qid] >= cfg.q[pkt.tc].mark
            self.view_qc[qid] += pkt.cells
            self.view_qd[qid] += 1
            self.view_dused += 1
        return Decision(pkt, admit, reason, mark, qid, queue_valid)

    def step(self, charges, frees, pkts, deqs, flush, cfg, enq_ready=1, rel_ready=1):
        """Inputs driven in this cycle; afterwards the state is what the outputs show next cycle.

        charges, frees: lists of (port, group); pkts: lane list of Pkt or None;
        deqs: list of (qid, cells, port, group)."""
        n = self.cycle
        self.history[n] = dict(charges=charges, frees=frees, pkts=pkts, deqs=deqs)
        prev = self.history.get(n - 1, dict(charges=[], frees=[], pkts=[None, None], deqs=[]))
        older = self.history.get(n - 2, dict(deqs=[]))

        # packets of the previous cycle take their configuration now
        staged = []
        for pkt in prev["pkts"]:
            if pkt is None:
                staged.append(None)
            else:
                staged.append((pkt, cfg, self._fixed_reason(pkt, cfg, flush), self.fsc, self.fdc))
        self.history[n]["staged"] = staged

        # decision of the packets staged three cycles ago
        for qid, cells, _, _ in older["deqs"]:
            self.view_qc[qid] -= cells
            self.view_qd[qid] -= 1
            self.view_dused -= 1
        due = self.history.get(n - 3, {}).get("staged", [None, None])
        decisions = [None if e is None else self._decide(e) for e in due]

        # egress and descriptor counters
        dpg = dict(self.dpg)
        qc, qd, dused = list(self.qc), list(self.qd), self.dused
        for d in self.last_decisions:
            if d is not None and d.admit:
                qc[d.qid] += d.pkt.cells
                qd[d.qid] += 1
                dused += 1
                dpg[(d.pkt.port, d.pkt.pg)] += 1
        for qid, cells, port, group in prev["deqs"]:
            qc[qid] -= cells
            qd[qid] -= 1
            dused -= 1
            dpg[(port, group)] -= 1

        imin, ishr, ihdr, moves = self._ingress(prev["charges"], prev["frees"], cfg)

        # free counts, thresholds, xoff and doom from this cycle's registers
        fsc = max(0, cfg.glb.shared_size - self.shared - FREE_MARGIN)
        fdc = max(0, self.desc_cap - self.dused - FREE_MARGIN)
        pg_alpha = [alpha(cfg.pg[g].alpha, self.fsc) for g in range(self.classes)]
        pg_xthr = [min(cfg.pg[g].xoff, pg_alpha[g]) for g in range(self.classes)]
        xoff, doom = {}, {}
        for k in self.imin:
            pg = cfg.pg[k[1]]
            above_min = self.imin[k] >= pg.min
            set_xoff = ((above_min and self.ishr[k] >= self.pg_xthr[k[1]])
                        or self.dpg[k] >= pg.desc_xoff)
            clear = self.ishr[k] < pg.xon and self.ihdr[k] == 0 and self.dpg[k] < pg.desc_xon
            xoff[k] = int(bool(pg.lossless) and (set_xoff or (self.xoff[k] and not clear)))
            if pg.lossless:
                doom[k] = int(bool(self.xoff[k]) and self.ihdr[k] >= pg.headroom)
            else:
                doom[k] = int(above_min and self.ishr[k] >= self.pg_alpha[k[1]])

        # ports with a packet between the flush check and the enqueue
        busy = 0
        for age in (0, 1, 2):
            for e in self.history.get(n - age, {}).get("staged", []):
                if e is not None and e[2] == DROP_NONE:
                    busy |= 1 << e[0].dest
        for d in decisions:
            if d is not None and d.admit:
                busy |= 1 << d.pkt.dest

        self.shared += self.part_moves[0]
        self.headroom += self.part_moves[1]
        self.part_moves = moves
        self.imin, self.ishr, self.ihdr = imin, ishr, ihdr
        self.dpg, self.qc, self.qd, self.dused = dpg, qc, qd, dused
        self.fsc, self.fdc = fsc, fdc
        self.pg_alpha, self.pg_xthr = pg_alpha, pg_xthr
        self.xoff, self.doom = xoff, doom
        self.pkt_ready = int(bool(enq_ready and rel_ready))
        self.port_busy = busy
        self.last_decisions = decisions
        self.decisions = decisions
        self.history.pop(n - 4, None)
        self.cycle += 1
        return decisions
