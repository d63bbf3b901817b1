"""Cycle model of the admission rules, stepped once per clock."""

from dataclasses import dataclass, field

FREE_MARGIN = 16
ALPHA_ONE = 7
ALPHA_MAX = 10
PEND_DEPTH = 1024
NUM_PROFILES = 8

DROP_NONE = 0
DROP_ERROR = 1
DROP_OVERSIZE = 2
DROP_INGRESS = 3
DROP_HEADROOM = 4
DROP_QUEUE_CELLS = 5
DROP_QUEUE_DESC = 6
DROP_DESC_POOL = 7
DROP_FLUSH = 8
DROP_PENDING_FULL = 10
DROP_BAD_DEST = 11
DROP_WATCHDOG = 12

# cycles from a packet on i_pkt to its decision on the outputs
DECISION_LATENCY = 5
# cycles from a packet on i_pkt to its group mask on i_grp_ports
GROUP_LATENCY = 2


def alpha(code, free):
    code = min(code, ALPHA_MAX)
    if code >= ALPHA_ONE:
        return free << (code - ALPHA_ONE)
    return free >> (ALPHA_ONE - code)


def bits(mask):
    return [e for e in range(mask.bit_length()) if (mask >> e) & 1]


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
    pend_xoff: int = 0x7FF
    pend_xon: int = 0x7FF


@dataclass
class HeldPg:
    """Profile fields that a (port, group) holds between two visits of the profile sweep."""
    profile: int = None
    lossless: int = 0
    min: int = 0xFFFF
    headroom: int = 0
    xon: int = 0
    desc_xoff: int = 0
    desc_xon: int = 0
    pend_xoff: int = 0
    pend_xon: int = 0


def held_of(cfg, port, group):
    profile = cfg.pg_profile[port][group]
    pg = cfg.pg[profile]
    return HeldPg(profile=profile, lossless=pg.lossless, min=pg.min, headroom=pg.headroom,
                  xon=pg.xon, desc_xoff=pg.desc_xoff, desc_xon=pg.desc_xon,
                  pend_xoff=pg.pend_xoff, pend_xon=pg.pend_xon)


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
    pend_reserve: int = 0


@dataclass
class Cfg:
    """Profiles and their selection; pg_profile[p][g] and q_profile[q] default to g and c."""
    pg: list
    q: list
    glb: GlbCfg
    pg_profile: list = None
    q_profile: list = None

    def pg_of(self, port, group):
        return self.pg[self.pg_profile[port][group]]

    def q_of(self, qid):
        return self.q[self.q_profile[qid]]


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
    # port mask of group dest, as the group table answers it
    ports: int = 0


@dataclass
class Decision:
    pkt: Pkt
    reason: int
    copies: int = 0
    flush: int = 0
    watchdog: int = 0
    over_cells: int = 0
    over_desc: int = 0
    mark: int = 0
    entry: bool = False
    lossless: bool = False
    queue_valid: bool = False
    qid: int = 0

    @property
    def admit(self):
        return self.reason == DROP_NONE and self.copies != 0


class AdmModel:
    def __init__(self, ports, cells, classes, groups):
        self.ports = ports
        self.classes = classes
        self.groups = groups
        self.queues = ports * classes
        self.desc_cap = cells - self.queues
        pgs = [(p, g) for p in range(ports) for g in range(classes)]
        self.imin = {k: 0 for k in pgs}
        self.ishr = {k: 0 for k in pgs}
        self.ihdr = {k: 0 for k in pgs}
        self.dpg = {k: 0 for k in pgs}
        self.ppg = {k: 0 for k in pgs}
        self.pcnt = {k: 0 for k in pgs}
        self.xoff = {k: 0 for k in pgs}
        self.doom = {k: 0 for k in pgs}
        self.qc = [0] * self.queues
        self.qd = [0] * self.queues
        self.dused = 0
        self.pused = 0
        self.shared = 0
        self.headroom = 0
        self.part_moves = (0, 0)
        self.fsc = 0
        self.fdc = 0
        self.pg_alpha = [0] * NUM_PROFILES
        self.pg_xthr = [0] * NUM_PROFILES
        self.pkt_ready = 0
        self.port_busy = 0
        # The ingress accounting holds a profile per (port, group), written by a sweep that
        # visits one (port, group) per cycle in the order of the o_xoff bits, from (0, 0) in the
        # first cycle after reset. The record read in cycle n is used from cycle n + 2.
        self.held = {k: HeldPg() for k in pgs}
        self.sweep = 0
        self.load = None
        self.cycle = 0
        # decision-time views of the counters
        self.view_qc = [0] * self.queues
        self.view_qd = [0] * self.queues
        self.view_dused = 0
        self.view_pused = 0
        self.view_pcnt = {k: 0 for k in pgs}
        self.history = {}
        self.decisions = []
        self.last_decisions = []

    def icells(self, p, g):
        return self.imin[(p, g)] + self.ishr[(p, g)] + self.ihdr[(p, g)]

    def qid(self, port, tc):
        return port * self.classes + tc

    def _ingress(self, charges, frees):
        imin, ishr, ihdr = dict(self.imin), dict(self.ishr), dict(self.ihdr)
        shared = headroom = 0
        for port, group in charges:
            k = (port, group)
            pg = self.held[k]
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

    def _stage(self, pkt, cfg):
        """Packet checks 1 and 2 with the configuration of the packet's first stage."""
        lossless = bool(cfg.pg_of(pkt.port, pkt.pg).lossless)
        if pkt.reason == DROP_INGRESS and lossless:
            reason = DROP_HEADROOM
        elif pkt.reason != DROP_NONE:
            reason = pkt.reason
        elif (pkt.mcast and pkt.dest >= self.groups) or (not pkt.mcast
                                                          and pkt.dest >= self.ports):
            reason = DROP_BAD_DEST
        else:
            reason = DROP_NONE
        return dict(pkt=pkt, cfg=cfg, reason=reason, lossless=lossless)

    def _look(self, staged, flush, wd_drop):
        """Destination set and copy checks 3 and 4, one cycle after the first stage."""
        pkt = staged["pkt"]
        look = dict(staged, fsc=self.fsc, fdc=self.fdc, dests=0, flush=0, watchdog=0)
        if look["reason"] != DROP_NONE:
            return look
        all_ports = (1 << self.ports) - 1
        dests = (pkt.ports & all_ports) if pkt.mcast else 1 << pkt.dest
        if not dests:
            look["reason"] = DROP_BAD_DEST
            return look
        wd = sum(((wd_drop >> self.qid(e, pkt.tc)) & 1) << e for e in range(self.ports))
        look["flush"] = dests & flush
        look["watchdog"] = dests & ~flush & wd
        look["dests"] = dests & ~flush & ~wd
        return look

    def _decide(self, look):
        pkt, cfg = look["pkt"], look["cfg"]
        queue_valid = not pkt.mcast and pkt.dest < self.ports
        d = Decision(pkt, look["reason"], flush=look["flush"], watchdog=look["watchdog"],
                     lossless=look["lossless"], queue_valid=queue_valid,
                     qid=self.qid(pkt.dest, pkt.tc) if queue_valid else 0)
        dests = look["dests"]
        if d.reason != DROP_NONE or not dests:
            return d
        d.entry = bool(pkt.mcast) or self.view_pcnt[(pkt.port, pkt.tc)] != 0
        pend_limit = PEND_DEPTH if d.lossless else PEND_DEPTH - cfg.glb.pend_reserve
        lossless_all = all(cfg.q_of(self.qid(e, pkt.tc)).lossless for e in bits(dests))
        pool_limit = self.desc_cap - (0 if lossless_all else cfg.glb.desc_reserve)
        if d.entry and self.view_pused >= pend_limit:
            d.reason = DROP_PENDING_FULL
            return d
        if self.view_dused + len(bits(dests)) > pool_limit:
            d.reason = DROP_DESC_POOL
            return d
        for e in bits(dests):
            q = self.qid(e, pkt.tc)
            qcfg = cfg.q_of(q)
            if not qcfg.lossless:
                if self.view_qc[q] >= qcfg.min + alpha(qcfg.alpha[min(pkt.color, 2)],
                                                        look["fsc"]):
                    d.over_cells |= 1 << e
                    continue
                if self.view_qd[q] >= qcfg.desc_min + alpha(qcfg.desc_alpha, look["fdc"]):
                    d.over_desc |= 1 << e
                    continue
            d.copies |= 1 << e
            if pkt.ecn and self.view_qc[q] >= qcfg.mark:
                d.mark |= 1 << e
        if d.copies:
            for e in bits(d.copies):
                q = self.qid(e, pkt.tc)
                self.view_qc[q] += pkt.cells
                self.view_qd[q] += 1
            self.view_dused += len(bits(d.copies))
            if d.entry:
                self.view_pused += 1
                self.view_pcnt[(pkt.port, pkt.tc)] += 1
        return d

    def step(self, charges, frees, pkts, deqs, flush, cfg, enq_ready=1, rel_ready=1, hold=0,
             wd_drop=0, pend_done=()):
        """Inputs driven in this cycle; afterwards the state is what the outputs show next cycle.

        charges, frees: lists of (port, group); pkts: lane list of Pkt or None;
        deqs: list of (qid, cells, port, group); pend_done: list of (port, tc, group)."""
        n = self.cycle
        self.history[n] = dict(charges=charges, frees=frees, pkts=pkts, deqs=deqs,
                               pend_done=list(pend_done))
        empty = dict(charges=[], frees=[], pkts=[None, None], deqs=[], pend_done=[],
                     staged=[None, None], looked=[None, None])
        prev = self.history.get(n - 1, empty)
        older = self.history.get(n - 2, empty)

        # first stage, then the lookup of the packets staged last cycle
        self.history[n]["staged"] = [None if p is None else self._stage(p, cfg)
                                     for p in prev["pkts"]]
        self.history[n]["looked"] = [None if s is None else self._look(s, flush, wd_drop)
                                     for s in prev.get("staged", [None, None])]

        # decision of the packets looked up two cycles ago
        for qid, cells, _, _ in older["deqs"]:
            self.view_qc[qid] -= cells
            self.view_qd[qid] -= 1
            self.view_dused -= 1
        for port, tc, _ in older["pend_done"]:
            self.view_pused -= 1
            self.view_pcnt[(port, tc)] -= 1
        due = self.history.get(n - 2, {}).get("looked", [None, None])
        decisions = [None if e is None else self._decide(e) for e in due]

        # counters
        dpg, ppg, pcnt = dict(self.dpg), dict(self.ppg), dict(self.pcnt)
        qc, qd, dused, pused = list(self.qc), list(self.qd), self.dused, self.pused
        for d in self.last_decisions:
            if d is not None and d.admit:
                key = (d.pkt.port, d.pkt.pg)
                for e in bits(d.copies):
                    q = self.qid(e, d.pkt.tc)
                    qc[q] += d.pkt.cells
                    qd[q] += 1
                dused += len(bits(d.copies))
                dpg[key] += len(bits(d.copies))
                if d.entry:
                    pused += 1
                    ppg[key] += 1
                    pcnt[(d.pkt.port, d.pkt.tc)] += 1
        for qid, cells, port, group in prev["deqs"]:
            qc[qid] -= cells
            qd[qid] -= 1
            dused -= 1
            dpg[(port, group)] -= 1
        for port, tc, group in prev["pend_done"]:
            pused -= 1
            ppg[(port, group)] -= 1
            pcnt[(port, tc)] -= 1
        assert pused <= PEND_DEPTH and min(ppg.values()) >= 0 and min(pcnt.values()) >= 0

        imin, ishr, ihdr, moves = self._ingress(prev["charges"], prev["frees"])

        # free counts, thresholds, xoff and doom from this cycle's registers
        fsc = max(0, cfg.glb.shared_size - self.shared - FREE_MARGIN)
        fdc = max(0, self.desc_cap - self.dused - FREE_MARGIN)
        pg_alpha = [alpha(cfg.pg[i].alpha, self.fsc) for i in range(NUM_PROFILES)]
        pg_xthr = [min(cfg.pg[i].xoff, pg_alpha[i]) for i in range(NUM_PROFILES)]
        xoff, doom = {}, {}
        for k in self.imin:
            pg = self.held[k]
            # the idle record before the first visit selects no profile
            xthr = 0 if pg.profile is None else self.pg_xthr[pg.profile]
            doom_thr = 0 if pg.profile is None else self.pg_alpha[pg.profile]
            above_min = self.imin[k] >= pg.min
            set_xoff = ((above_min and self.ishr[k] >= xthr)
                        or self.dpg[k] >= pg.desc_xoff or self.ppg[k] >= pg.pend_xoff)
            clear = (self.ishr[k] < pg.xon and self.ihdr[k] == 0 and self.dpg[k] < pg.desc_xon
                     and self.ppg[k] < pg.pend_xon)
            xoff[k] = int(bool(pg.lossless) and (set_xoff or (self.xoff[k] and not clear)))
            if pg.lossless:
                doom[k] = int(bool(self.xoff[k]) and self.ihdr[k] >= pg.headroom)
            else:
                doom[k] = int(above_min and self.ishr[k] >= doom_thr)

        # ports with a copy between the flush check and the output
        busy = 0
        for age in (0, 1, 2):
            for e in self.history.get(n - age, {}).get("looked", []):
                if e is not None and e["reason"] == DROP_NONE:
                    busy |= e["dests"]

        self.shared += self.part_moves[0]
        self.headroom += self.part_moves[1]
        self.part_moves = moves
        self.imin, self.ishr, self.ihdr = imin, ishr, ihdr
        self.dpg, self.qc, self.qd, self.dused = dpg, qc, qd, dused
        self.ppg, self.pcnt, self.pused = ppg, pcnt, pused
        self.fsc, self.fdc = fsc, fdc
        self.pg_alpha, self.pg_xthr = pg_alpha, pg_xthr
        self.xoff, self.doom = xoff, doom
        self.pkt_ready = int(bool(enq_ready and rel_ready and not hold))
        self.port_busy = busy
        if self.load is not None:
            key, held = self.load
            self.held[key] = held
        port, group = divmod(self.sweep, self.classes)
        self.load = ((port, group), held_of(cfg, port, group))
        self.sweep = (self.sweep + 1) % (self.ports * self.classes)
        self.last_decisions = decisions
        self.decisions = decisions
        self.history.pop(n - 4, None)
        self.cycle += 1
        return decisions
