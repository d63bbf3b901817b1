"""Transaction-level reference model of Tenino-TM admission, replication, queues and
scheduling."""

from collections import deque
from dataclasses import dataclass, field, replace
from enum import IntEnum

CELL_BYTES = 128
MAX_PKT_BYTES = 9216
MAX_PKT_CELLS = MAX_PKT_BYTES // CELL_BYTES
FREE_MARGIN = 16
ALPHA_ONE = 7
ALPHA_MAX = 10
PAUSE_BOUND = 2
XOFF_LATENCY = 8
CHARGE_LATENCY = 4
BEAT_BYTES = 8
WIRE_OVERHEAD = 20
PFC_FRAME_BYTES = 84
PEND_DEPTH = 1024
NUM_PROFILES = 8
PEND_COUNT_MAX = (1 << PEND_DEPTH.bit_length()) - 1


class Drop(IntEnum):
    NONE = 0
    ERROR = 1
    OVERSIZE = 2
    INGRESS = 3
    HEADROOM = 4
    QUEUE_CELLS = 5
    QUEUE_DESC = 6
    DESC_POOL = 7
    FLUSH = 8
    PENDING_FULL = 10
    BAD_DEST = 11
    WATCHDOG = 12


class Color(IntEnum):
    GREEN = 0
    YELLOW = 1
    RED = 2


class ModelError(AssertionError):
    """The design broke a rule that the model checks."""


def alpha(code, free):
    """Scale a free count by 2^(code - 7), rounding down."""
    code = min(code, ALPHA_MAX)
    if code >= ALPHA_ONE:
        return free << (code - ALPHA_ONE)
    return free >> (ALPHA_ONE - code)


def cells_of(nbytes):
    """Cells written for a packet; an oversize packet stops at the maximum."""
    stored = min(nbytes, MAX_PKT_BYTES)
    return -(-stored // CELL_BYTES)


def headroom_cells(cable_m, response_bytes, ns_per_m=5.0, rate_gbps=25.0):
    """Headroom a lossless group needs so that it never drops."""
    cable_bytes = -(-int(round(cable_m * ns_per_m * rate_gbps * 1000)) // 8000)
    wire = (2 * cable_bytes + response_bytes
            + 2 * (MAX_PKT_BYTES + WIRE_OVERHEAD) + PFC_FRAME_BYTES)
    return -(-2 * wire // 149) + 8


@dataclass
class Meta:
    dest: int = 0
    tc: int = 0
    color: int = Color.GREEN
    ecn: bool = False
    pg: int = 0
    mcast: bool = False

    def pack(self):
        return ((int(self.mcast) << 21) | ((self.dest & 0xFFF) << 9)
                | ((self.tc & 7) << 6) | ((self.color & 3) << 4)
                | (int(self.ecn) << 3) | (self.pg & 7))

    @classmethod
    def unpack(cls, word):
        return cls(mcast=bool(word >> 21 & 1), dest=word >> 9 & 0xFFF,
                   tc=word >> 6 & 7, color=word >> 4 & 3,
                   ecn=bool(word >> 3 & 1), pg=word & 7)


@dataclass
class PgCfg:
    lossless: bool = False
    min: int = 16
    headroom: int = 0
    xoff: int = 0xFFFF
    xon: int = 0xFFFF
    alpha: int = 7
    desc_xoff: int = 0xFFFF
    desc_xon: int = 0xFFFF
    pend_xoff: int = PEND_COUNT_MAX
    pend_xon: int = PEND_COUNT_MAX


@dataclass
class QCfg:
    lossless: bool = False
    min: int = 16
    alpha: tuple = (7, 6, 5)
    desc_min: int = 16
    desc_alpha: int = 7
    mark: int = 0xFFFF


@dataclass
class GlbCfg:
    shared_size: int = 0
    desc_reserve: int = 0
    pend_reserve: int = 0


@dataclass
class SchCfg:
    quantum: int = 1536
    group: int = 0


@dataclass
class Stored:
    """Cells of one packet, shared by its copies until the last one is gone."""
    port: int
    pg: int
    cells: int
    copies: int


@dataclass
class Desc:
    port: int
    pg: int
    queue: int
    nbytes: int
    cells: int
    mark: bool
    tag: object = None
    stored: Stored = None
    pending: bool = False


@dataclass
class PendEntry:
    port: int
    pg: int
    cls: int
    copies: deque


@dataclass
class Copy:
    """Outcome for one egress port of a packet's destination set."""
    admit: bool
    reason: Drop
    mark: bool = False


@dataclass
class Verdict:
    admit: bool
    reason: Drop
    mark: bool
    queue: int = None
    cells: int = 0
    ambiguous: bool = False
    xoff_rises: list = field(default_factory=list)
    copies: dict = field(default_factory=dict)
    pending: bool = False

    @property
    def admitted(self):
        return sorted(e for e, c in self.copies.items() if c.admit)

    def __iter__(self):
        return iter((self.admit, self.reason, self.mark))


@dataclass
class Group:
    imin: int = 0
    ishr: int = 0
    ihdr: int = 0
    desc: int = 0
    xoff: bool = False

    @property
    def cells(self):
        return self.imin + self.ishr + self.ihdr


@dataclass
class Scheduler:
    """Strict priority between groups, DWRR by largest deficit within one.

    eligible lists the classes that may be served, and below_min those of them
    below their minimum rate. Credit is handed out after every charge and again
    at every selection, whenever the deficits of a group's servable queues add
    up to less than zero.
    """
    num_classes: int
    deficit: list = field(default_factory=list)
    turn: dict = field(default_factory=dict)
    min_turn: dict = field(default_factory=dict)
    servable: set = field(default_factory=set)
    minimum: dict = field(default_factory=dict)
    cfg: list = None

    def __post_init__(self):
        self.deficit = [0] * self.num_classes

    def _rotate(self, members, turn, group):
        last = turn.get(group, -1)
        cls = min(members, key=lambda c: (c - last - 1) % self.num_classes)
        turn[group] = cls
        return cls

    def _credit(self, group):
        members = [c for c in self.servable if self.cfg[c].group == group]
        total = sum(self.deficit[c] for c in members)
        quanta = sum(self.cfg[c].quantum for c in members)
        if total >= 0 or quanta <= 0:
            return
        rounds = (quanta - 1 - total) // quanta
        for cls in members:
            self.deficit[cls] += rounds * self.cfg[cls].quantum

    def select(self, cfg, eligible, below_min=()):
        self.cfg = cfg
        self.servable = set(eligible)
        if not eligible:
            return None

        # minimum rate tier
        low = [c for c in eligible if c in below_min]
        if low:
            top = max(cfg[c].group for c in low)
            cls = self._rotate([c for c in low if cfg[c].group == top], self.min_turn, top)
            self.minimum[cls] = True
            return cls

        # largest deficit of the top group
        top = max(cfg[c].group for c in eligible)
        self._credit(top)
        members = [c for c in eligible if cfg[c].group == top]
        best = max(self.deficit[c] for c in members)
        cls = self._rotate([c for c in members if self.deficit[c] == best], self.turn, top)
        self.minimum[cls] = False
        return cls

    def charge(self, cls, nbytes, now_empty):
        if not self.minimum.pop(cls, False):
            self.deficit[cls] -= nbytes

        if now_empty:
            self.deficit[cls] = min(self.deficit[cls], 0)
            self.servable.discard(cls)

        if self.cfg is not None:
            self._credit(self.cfg[cls].group)


class TnModel:
    """Admission, replication, queues and scheduling of tn_top, fed one event at a time.

    Packets are decided in call order, which stands for lane order. Released
    cells return at once unless release is deferred. Copies that wait in the
    pending queue sit in their queues already, flagged as pending, and taking
    one off its queue first replicates every copy ahead of it.
    """

    def __init__(self, num_ports=16, num_cells=32768, num_classes=8, num_groups=4096,
                 defer_release=False):
        assert 4 <= num_ports <= 16
        assert num_classes in (4, 8)
        self.num_ports = num_ports
        self.num_cells = num_cells
        self.num_classes = num_classes
        self.num_groups = num_groups
        self.num_queues = num_ports * num_classes
        self.desc_cap = num_cells - self.num_queues
        self.defer_release = defer_release

        self.pg_cfg = [PgCfg() for _ in range(NUM_PROFILES)]
        self.q_cfg = [QCfg() for _ in range(NUM_PROFILES)]
        self.pg_profile = [list(range(num_classes)) for _ in range(num_ports)]
        self.q_profile = [q % num_classes for q in range(self.num_queues)]
        self.glb = GlbCfg(shared_size=num_cells - 16 * self.num_queues - MAX_PKT_CELLS * num_ports)
        self.sch_cfg = [[SchCfg() for _ in range(num_classes)] for _ in range(num_ports)]

        self.groups = [[Group() for _ in range(num_classes)] for _ in range(num_ports)]
        self.shared_used_count = 0
        self.headroom_used_count = 0
        self.desc_used_count = 0
        self.queues = [deque() for _ in range(self.num_queues)]
        self.queue_cells = [0] * self.num_queues
        self.flushing = [False] * num_ports
        self.schedulers = [Scheduler(num_classes) for _ in range(num_ports)]
        self.pending_release = deque()
        self.group_table = [0] * num_groups
        self.pend = deque()
        self.pend_pg = [[0] * num_classes for _ in range(num_ports)]
        self.pend_class = [[0] * num_classes for _ in range(num_ports)]
        self.watchdog_drop = set()
        self.pending_full_irq = False

        self.drops = [0] * 16
        self.queue_drops = [0] * self.num_queues
        self.queue_marks = [0] * self.num_queues
        self.watermark = [0] * self.num_queues
        self.xoff_rises = [[0] * num_classes for _ in range(num_ports)]
        self.xoff_trace = []

    # configuration

    def commit(self, pg_cfg=None, q_cfg=None, glb=None, sch_cfg=None, pg_profile=None,
               q_profile=None):
        """Apply a new active configuration, as a register commit does.

        pg_cfg and q_cfg list profiles from 0 up, and profiles not listed keep
        their settings. pg_profile is indexed [port][group] and q_profile by queue.
        """
        if pg_cfg is not None:
            for index, cfg in enumerate(pg_cfg[:NUM_PROFILES]):
                self.pg_cfg[index] = replace(cfg)
        if q_cfg is not None:
            for index, cfg in enumerate(q_cfg[:NUM_PROFILES]):
                self.q_cfg[index] = replace(cfg)
        if pg_profile is not None:
            self.pg_profile = [list(row[:self.num_classes])
                               for row in pg_profile[:self.num_ports]]
        if q_profile is not None:
            self.q_profile = list(q_profile[:self.num_queues])
        if glb is not None:
            self.glb = replace(glb)
        if sch_cfg is not None:
            self.sch_cfg = [[replace(c) for c in row[:self.num_classes]]
                            for row in sch_cfg[:self.num_ports]]
        self._update_xoff()

    def pg_of(self, port, pg):
        return self.pg_cfg[self.pg_profile[port][pg]]

    def q_of(self, queue):
        return self.q_cfg[self.q_profile[queue]]

    def normalize(self, meta):
        mask = self.num_classes - 1
        return replace(meta, tc=meta.tc & mask, pg=meta.pg & mask)

    def queue_of(self, meta):
        meta = self.normalize(meta)
        if meta.mcast or meta.dest >= self.num_ports:
            return None
        return meta.dest * self.num_classes + meta.tc

    # free counts

    def free_shared(self):
        free = max(0, self.glb.shared_size - self.shared_used_count)
        return max(0, free - FREE_MARGIN)

    def free_desc(self):
        free = max(0, self.desc_cap - self.desc_used_count)
        return max(0, free - FREE_MARGIN)

    # ingress accounting

    def _xoff_set(self, port, pg):
        cfg = self.pg_of(port, pg)
        grp = self.groups[port][pg]
        limit = min(cfg.xoff, alpha(cfg.alpha, self.free_shared()))
        return ((grp.imin >= cfg.min and grp.ishr >= limit)
                or grp.desc >= cfg.desc_xoff
                or self.pend_pg[port][pg] >= cfg.pend_xoff)

    def _update_xoff(self):
        for port in range(self.num_ports):
            for pg in range(self.num_classes):
                cfg = self.pg_of(port, pg)
                grp = self.groups[port][pg]
                if not cfg.lossless:
                    grp.xoff = False
                    continue
                active = self._xoff_set(port, pg)
                if not grp.xoff and active:
                    grp.xoff = True
                    self.xoff_rises[port][pg] += 1
                    self.xoff_trace.append((port, pg, True))
                elif (grp.xoff and not active and grp.ishr < cfg.xon
                      and grp.ihdr == 0 and grp.desc < cfg.desc_xon
                      and self.pend_pg[port][pg] < cfg.pend_xon):
                    grp.xoff = False
                    self.xoff_trace.append((port, pg, False))

    def charge(self, port, pg):
        """One cell written for (port, group)."""
        cfg = self.pg_of(port, pg)
        grp = self.groups[port][pg]
        if grp.imin < cfg.min:
            grp.imin += 1
        elif cfg.lossless and grp.xoff:
            grp.ihdr += 1
            self.headroom_used_count += 1
        else:
            grp.ishr += 1
            self.shared_used_count += 1
        self._update_xoff()

    def free(self, port, pg, cells=1):
        """Cells freed and returned to (port, group)."""
        grp = self.groups[port][pg]
        for _ in range(cells):
            if grp.ihdr > 0:
                grp.ihdr -= 1
                self.headroom_used_count -= 1
            elif grp.ishr > 0:
                grp.ishr -= 1
                self.shared_used_count -= 1
            elif grp.imin > 0:
                grp.imin -= 1
            else:
                raise ModelError(f"free to empty group ({port}, {pg})")
        self._update_xoff()

    def doomed(self, port, pg):
        cfg = self.pg_of(port, pg)
        grp = self.groups[port][pg]
        if cfg.lossless:
            return grp.xoff and grp.ihdr >= cfg.headroom
        return grp.imin >= cfg.min and grp.ishr >= alpha(cfg.alpha, self.free_shared())

    def release(self, count=None):
        """Free deferred releases, oldest first; all of them by default."""
        done = 0
        while self.pending_release and (count is None or done < count):
            port, pg, cells = self.pending_release.popleft()
            self.free(port, pg, cells)
            done += 1
        return done

    # admission

    def admit(self, port, meta, nbytes, reason=Drop.NONE, tag=None):
        """Receive a whole packet, cell by cell with doom, then decide it.

        `reason` is what the packet carries from the link: Drop.ERROR for a
        tuser error, Drop.NONE otherwise. The verdict unpacks as
        (admit, reason, mark); `ambiguous` is set where the hardware's
        lag of up to 12 cycles on its own cells can change the outcome.
        """
        meta = self.normalize(meta)
        pg = meta.pg
        total = cells_of(nbytes)
        last_bytes = min(nbytes, MAX_PKT_BYTES) - (total - 1) * CELL_BYTES
        written = 0
        doom = False
        ambiguous = False
        rises = []
        for index in range(total):
            before = self.groups[port][pg].xoff
            if self.doomed(port, pg):
                doom = True
                break
            mark = len(self.xoff_trace)
            self.charge(port, pg)
            written += 1
            rises += [(index, p, g) for p, g, up in self.xoff_trace[mark:] if up]
            # a state change on the next-to-last cell can reach a short last cell late
            changed = self.groups[port][pg].xoff != before or self.doomed(port, pg)
            short_last = -(-last_bytes // BEAT_BYTES) <= XOFF_LATENCY + CHARGE_LATENCY
            if changed and index == total - 2 and short_last:
                ambiguous = True

        # the reason that became known first wins
        known = Drop(reason)
        if doom:
            known = Drop.INGRESS
        elif nbytes > MAX_PKT_BYTES:
            known = Drop.OVERSIZE
        verdict = self.decide(port, meta, nbytes, written, known, tag)
        verdict.ambiguous = ambiguous
        verdict.xoff_rises = rises
        return verdict

    def decide(self, port, meta, nbytes, cells, reason=Drop.NONE, tag=None):
        """Decision rules on a packet whose cells are already charged."""
        meta = self.normalize(meta)
        pg = meta.pg
        cls = meta.tc
        pcfg = self.pg_of(port, pg)
        unicast_queue = self.queue_of(meta)

        # packet checks
        drop = Drop.NONE
        ports = []
        if reason != Drop.NONE:
            drop = Drop(reason)
            if drop == Drop.INGRESS and pcfg.lossless:
                drop = Drop.HEADROOM
        elif meta.mcast:
            if meta.dest >= self.num_groups:
                drop = Drop.BAD_DEST
            else:
                ports = self.ports_of(self.group_table[meta.dest])
                if not ports:
                    drop = Drop.BAD_DEST
        elif meta.dest >= self.num_ports:
            drop = Drop.BAD_DEST
        else:
            ports = [meta.dest]
        if drop != Drop.NONE:
            return self._drop_packet(port, pg, cells, drop, unicast_queue)

        # copy checks
        copies = {}
        remaining = []
        for egress in ports:
            queue = egress * self.num_classes + cls
            if self.flushing[egress]:
                copies[egress] = self._drop_copy(queue, Drop.FLUSH)
            elif queue in self.watchdog_drop:
                copies[egress] = self._drop_copy(queue, Drop.WATCHDOG)
            else:
                remaining.append(egress)
        if not remaining:
            return self._drop_copies(port, pg, cells, copies, unicast_queue)

        needs_entry = meta.mcast or self.pend_class[port][cls] > 0
        entry_limit = PEND_DEPTH if pcfg.lossless else PEND_DEPTH - self.glb.pend_reserve
        lossless = all(self.q_of(e * self.num_classes + cls).lossless for e in remaining)
        desc_limit = self.desc_cap if lossless else self.desc_cap - self.glb.desc_reserve
        if needs_entry and len(self.pend) >= entry_limit:
            if pcfg.lossless:
                self.pending_full_irq = True
            verdict = self._drop_packet(port, pg, cells, Drop.PENDING_FULL, unicast_queue)
        elif self.desc_used_count + len(remaining) > desc_limit:
            verdict = self._drop_packet(port, pg, cells, Drop.DESC_POOL, unicast_queue)
        else:
            verdict = None
        if verdict is not None:
            verdict.copies = copies
            return verdict

        # queue checks, all against the counts before the packet
        free_shared = self.free_shared()
        free_desc = self.free_desc()
        admitted = []
        for egress in remaining:
            queue = egress * self.num_classes + cls
            qcfg = self.q_of(queue)
            cell_limit = qcfg.min + alpha(qcfg.alpha[min(meta.color, Color.RED)], free_shared)
            desc_count_limit = qcfg.desc_min + alpha(qcfg.desc_alpha, free_desc)
            if qcfg.lossless:
                admitted.append(egress)
            elif self.queue_cells[queue] >= cell_limit:
                copies[egress] = self._drop_copy(queue, Drop.QUEUE_CELLS)
            elif len(self.queues[queue]) >= desc_count_limit:
                copies[egress] = self._drop_copy(queue, Drop.QUEUE_DESC)
            else:
                admitted.append(egress)
        if not admitted:
            return self._drop_copies(port, pg, cells, copies, unicast_queue)

        # admission
        stored = Stored(port, pg, cells, len(admitted))
        descs = []
        for egress in admitted:
            queue = egress * self.num_classes + cls
            mark = bool(meta.ecn) and self.queue_cells[queue] >= self.q_of(queue).mark
            copies[egress] = Copy(True, Drop.NONE, mark)
            desc = Desc(port, pg, queue, nbytes, cells, mark, tag, stored, needs_entry)
            descs.append(desc)
            self.queue_cells[queue] += cells
            self.queues[queue].append(desc)
            self.queue_marks[queue] += int(mark)
            self.watermark[queue] = max(self.watermark[queue], self.queue_cells[queue])
        self.groups[port][pg].desc += len(admitted)
        self.desc_used_count += len(admitted)
        if needs_entry:
            self.pend.append(PendEntry(port, pg, cls, deque(descs)))
            self.pend_pg[port][pg] += 1
            self.pend_class[port][cls] += 1
        self._update_xoff()
        marks = [copies[e].mark for e in admitted]
        queue = unicast_queue if not meta.mcast else None
        return Verdict(True, Drop.NONE, any(marks), queue, cells, copies=copies,
                       pending=needs_entry)

    def ports_of(self, mask):
        return [e for e in range(self.num_ports) if mask >> e & 1]

    def _release(self, port, pg, cells):
        if not cells:
            return
        if self.defer_release:
            self.pending_release.append((port, pg, cells))
        else:
            self.free(port, pg, cells)

    def _drop_copy(self, queue, reason):
        self.drops[reason] += 1
        self.queue_drops[queue] += 1
        return Copy(False, reason)

    def _drop_packet(self, port, pg, cells, reason, unicast_queue):
        self.drops[reason] += 1
        if unicast_queue is not None:
            self.queue_drops[unicast_queue] += 1
        self._release(port, pg, cells)
        return Verdict(False, reason, False, unicast_queue, cells)

    def _drop_copies(self, port, pg, cells, copies, unicast_queue):
        """No copy admitted: the packet is counted by its copies only."""
        self._release(port, pg, cells)
        first = copies[min(copies)].reason
        return Verdict(False, first, False, unicast_queue, cells, copies=copies)

    def queue_limit(self, queue, color, free_shared=None):
        """Largest cell count the queue may reach: its threshold plus one packet."""
        qcfg = self.q_of(queue)
        free = self.free_shared() if free_shared is None else free_shared
        return qcfg.min + alpha(qcfg.alpha[min(color, Color.RED)], free) - 1 + MAX_PKT_CELLS

    # group table and pending queue

    def write_group(self, group, mask):
        """Replace a group's port mask, as the group write command does."""
        if 0 <= group < self.num_groups:
            self.group_table[group] = mask & ((1 << self.num_ports) - 1)

    def read_group(self, group):
        return self.group_table[group] if 0 <= group < self.num_groups else 0

    def set_watchdog_drop(self, queue, active):
        if active:
            self.watchdog_drop.add(queue)
        else:
            self.watchdog_drop.discard(queue)

    def replicate(self, count=None):
        """Append up to count copies from the head of the pending queue to their queues."""
        moved = []
        while self.pend and (count is None or len(moved) < count):
            entry = self.pend[0]
            desc = entry.copies.popleft()
            desc.pending = False
            moved.append(desc)
            if not entry.copies:
                self.pend.popleft()
                self.pend_pg[entry.port][entry.pg] -= 1
                self.pend_class[entry.port][entry.cls] -= 1
                self._update_xoff()
        return moved

    def pending_copies(self, port=None):
        """Copies still in the pending queue, for one egress port or all."""
        return [d for entry in self.pend for d in entry.copies
                if port is None or d.queue // self.num_classes == port]

    # queues and egress

    def set_flush(self, port, active):
        self.flushing[port] = active

    def dequeue(self, queue, tag=None):
        """Take a copy off a queue; with a tag, check per-flow order too."""
        entries = self.queues[queue]
        if not entries:
            raise ModelError(f"dequeue from empty queue {queue}")
        index = 0
        if tag is not None:
            index = next((i for i, d in enumerate(entries) if d.tag == tag), None)
            if index is None:
                raise ModelError(f"packet {tag!r} is not in queue {queue}")
            for earlier in list(entries)[:index]:
                if earlier.port == entries[index].port:
                    raise ModelError(f"packet {tag!r} overtook {earlier.tag!r} "
                                     f"from port {earlier.port} in queue {queue}")
        desc = entries[index]

        # the copy reached its queue, so every copy ahead of it in the pending queue did too
        while desc.pending:
            self.replicate(1)

        del entries[index]
        self.queue_cells[queue] -= desc.cells
        self.groups[desc.port][desc.pg].desc -= 1
        self.desc_used_count -= 1
        port = queue // self.num_classes
        self.schedulers[port].charge(queue % self.num_classes, desc.nbytes, not entries)
        self._update_xoff()
        return desc

    def _finish_copy(self, desc):
        stored = desc.stored
        if stored is None:
            if desc.cells:
                self.free(desc.port, desc.pg, desc.cells)
            return
        if stored.copies <= 0:
            raise ModelError(f"cells of packet {desc.tag!r} freed twice")
        stored.copies -= 1
        if stored.copies == 0 and stored.cells:
            self.free(stored.port, stored.pg, stored.cells)

    def send(self, queue, tag=None):
        """Dequeue a copy; the packet's cells are freed once its last copy has left."""
        desc = self.dequeue(queue, tag)
        self._finish_copy(desc)
        return desc

    def select(self, port, paused=(), below_min=()):
        """Queue that the port's scheduler serves next, or None. below_min lists the
        classes whose minimum shaper asks for service."""
        eligible = [c for c in range(self.num_classes)
                    if self.queues[port * self.num_classes + c]
                    and (self.flushing[port] or c not in paused)]
        cls = self.schedulers[port].select(self.sch_cfg[port], eligible, below_min)
        return None if cls is None else port * self.num_classes + cls

    def discard_queue(self, queue, reason=Drop.FLUSH):
        """Empty one queue, counting each copy under reason."""
        gone = []
        while self.queues[queue]:
            desc = self.send(queue)
            self.drops[reason] += 1
            self.queue_drops[queue] += 1
            gone.append(desc)
        return gone

    def discard(self, port):
        """Flush every queue of a port, counting each copy as DROP_FLUSH."""
        gone = []
        for cls in range(self.num_classes):
            gone += self.discard_queue(port * self.num_classes + cls, Drop.FLUSH)
        return gone

    # counter getters, indexed as the registers are

    def ing_cells(self, port, pg):
        return self.groups[port][pg].cells

    def ing_parts(self, port, pg):
        grp = self.groups[port][pg]
        return grp.imin, grp.ishr, grp.ihdr

    def ing_desc(self, port, pg):
        return self.groups[port][pg].desc

    def xoff(self, port, pg):
        return self.groups[port][pg].xoff

    def q_cells(self, queue):
        return self.queue_cells[queue]

    def q_desc(self, queue):
        return len(self.queues[queue])

    def shared_used(self):
        return self.shared_used_count

    def headroom_used(self):
        return self.headroom_used_count

    def desc_used(self):
        return self.desc_used_count

    def free_count(self):
        used = sum(g.cells for row in self.groups for g in row)
        return self.num_cells - used

    def drop_count(self, reason):
        return self.drops[reason]

    def q_drop_count(self, queue):
        return self.queue_drops[queue]

    def q_mark_count(self, queue):
        return self.queue_marks[queue]

    def pend_used(self):
        return len(self.pend)

    def pend_count(self, port, pg):
        return self.pend_pg[port][pg]

    def pend_class_count(self, port, cls):
        return self.pend_class[port][cls]

    def idle(self):
        """True when every accounting count is back at its idle value."""
        return (self.free_count() == self.num_cells
                and self.shared_used_count == 0
                and self.headroom_used_count == 0
                and self.desc_used_count == 0
                and not any(self.queue_cells)
                and not any(self.queues)
                and not self.pend
                and not any(any(row) for row in self.pend_pg)
                and not any(any(row) for row in self.pend_class)
                and all(g.desc == 0 for row in self.groups for g in row))


class PauseChecker:
    """Counts packets of a class that begin after its pause was sampled high."""

    def __init__(self, bound=PAUSE_BOUND):
        self.bound = bound
        self.level = {}
        self.since = {}
        self.started = {}
        self.worst = 0
        self.violations = []

    def sample(self, edge, port, cls, level):
        key = (port, cls)
        if level and not self.level.get(key):
            self.since[key] = edge
            self.started[key] = 0
        self.level[key] = bool(level)

    def start(self, edge, port, cls):
        """A packet's first beat was seen at this edge."""
        key = (port, cls)
        if not self.level.get(key) or edge <= self.since[key]:
            return
        self.started[key] += 1
        self.worst = max(self.worst, self.started[key])
        if self.started[key] > self.bound:
            self.violations.append((edge, port, cls, self.started[key]))


# shapers and the PFC watchdog

CLOCK_HZ = 425e6
RATE_FRAC_W = 16
RATE_ONE = 1 << RATE_FRAC_W
RATE_MAX = (1 << 20) - 1
LINE_RATE_BPS = 25e9
MAX_WIRE_BYTES = MAX_PKT_BYTES + WIRE_OVERHEAD


def rate_code(bits_per_second):
    """Shaper rate setting for a rate in bits per second."""
    return min(RATE_MAX, round(bits_per_second / 8 / CLOCK_HZ * RATE_ONE))


def rate_bytes_per_cycle(code):
    return code / RATE_ONE


def rate_bps(code):
    return code / RATE_ONE * 8 * CLOCK_HZ


def min_burst(code, num_ports=16):
    """Smallest burst that keeps the long-run rate within 1%: one maximum packet plus
    the tokens of 8 + NUM_PORTS cycles. The default of 16 ports serves every build."""
    return MAX_WIRE_BYTES + -(-(8 + num_ports) * code // RATE_ONE)


@dataclass
class ShaperCfg:
    rate: int = 0
    burst: int = 0


class TokenBucket:
    """One shaper in units of 1/65,536 byte. A bucket whose rate is zero is held full."""

    def __init__(self, cfg=None):
        self.cfg = cfg or ShaperCfg()
        self.tokens = self.cfg.burst * RATE_ONE

    def configure(self, cfg):
        self.cfg = cfg
        self.tokens = min(self.tokens, cfg.burst * RATE_ONE)

    def tick(self, cycles=1):
        full = self.cfg.burst * RATE_ONE
        if self.cfg.rate == 0:
            self.tokens = full
        else:
            self.tokens = min(full, self.tokens + self.cfg.rate * cycles)

    def take(self, nbytes):
        self.tokens -= (nbytes + WIRE_OVERHEAD) * RATE_ONE

    def allows(self):
        """A maximum or port shaper lets the queue be selected."""
        return self.cfg.rate == 0 or self.tokens >= 0

    def below_min(self):
        """A minimum shaper asks for service."""
        return self.cfg.rate != 0 and self.tokens > 0


def shaped_bytes_bound(code, cycles, burst, packet_wire=MAX_WIRE_BYTES, num_ports=16):
    """Wire bytes a backlogged queue may send in an interval under a maximum shaper,
    as (lowest, highest): the burst, one packet, the tokens of NUM_PORTS cycles and
    8 bytes either side of the rate."""
    expected = code * cycles / RATE_ONE
    slack = burst + packet_wire + num_ports * code / RATE_ONE + 8
    return max(0.0, expected - slack), expected + slack


@dataclass
class WatchdogCfg:
    enable: bool = False
    drop: bool = False
    time_limit: int = 0
    recovery: int = 0


def watchdog_window(start, ticks, prescale, num_queues):
    """First and last cycle in which a storm entered (or left) after a condition that holds
    from cycle start can first be visible, for a time limit (or recovery) of ticks, with
    every queue examined once per num_queues cycles."""
    if ticks == 0:
        return start + 1, start + num_queues
    period = prescale + 1
    return start + (ticks - 1) * period + 2, start + ticks * period + 2 * num_queues - 1


def watchdog_safe_length(ticks, prescale):
    """Longest condition, in cycles from its first cycle, that can never enter a storm."""
    if ticks == 0:
        return 0
    return (ticks - 1) * (prescale + 1)
