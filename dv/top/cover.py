import bisect
import json
from collections import Counter
from pathlib import Path

from regs import (DROP_NAMES, DROP_REASONS, ENTRIES_PER_PORT, IRQ_BITS, NUM_PROFILES,
                  WD_CTRL_DROP, WD_CTRL_ENABLE, address)

# one per simulator run, in its run folder, rewritten after every drain
HIT_FILE = "cover_points.json"
CELL_BYTES = 128
BUS_BYTES = 8
MAX_GROUPS = 8
MAX_PORTS = 16

COVERED_DROPS = ("DROP_ERROR", "DROP_OVERSIZE", "DROP_INGRESS", "DROP_HEADROOM",
                 "DROP_QUEUE_CELLS", "DROP_QUEUE_DESC", "DROP_DESC_POOL", "DROP_FLUSH",
                 "DROP_PENDING_FULL", "DROP_BAD_DEST", "DROP_WATCHDOG")
CONGESTION_DROPS = ("DROP_INGRESS", "DROP_HEADROOM", "DROP_QUEUE_CELLS", "DROP_QUEUE_DESC",
                    "DROP_DESC_POOL", "DROP_PENDING_FULL", "DROP_FLUSH", "DROP_WATCHDOG")
# reasons of the packet checks, which count a packet once; the others count each copy
PACKET_DROPS = ("DROP_INGRESS", "DROP_HEADROOM", "DROP_DESC_POOL", "DROP_PENDING_FULL")
COLORS = ("green", "yellow", "red", "color3")
SCHED_OUTCOMES = ("min_rate", "strict_priority", "dwrr", "shaped_out", "paused")

EXCLUDED = {
    "drop.ingress.lossless.unicast": "DROP_INGRESS becomes DROP_HEADROOM in a lossless group",
    "drop.ingress.lossless.multicast": "DROP_INGRESS becomes DROP_HEADROOM in a lossless group",
    "drop.headroom.lossy.unicast": "DROP_HEADROOM is raised only in a lossless group",
    "drop.headroom.lossy.multicast": "DROP_HEADROOM is raised only in a lossless group",
}

# a copy counts as waiting this long after its last ingress beat, to leave the decision
# and the queue append out of the scheduler's view
QUEUE_LAG = 64


def current_test_name():
    """Full name of the running cocotb test, from the regression manager."""
    from cocotb import regression

    try:
        return regression._manager_inst._test.fullname
    except AttributeError:
        return "unnamed"


def drop_point(reason, lossless, mcast):
    return (f"drop.{reason[5:].lower()}.{'lossless' if lossless else 'lossy'}."
            f"{'multicast' if mcast else 'unicast'}")


def all_points():
    points = []
    for reason in COVERED_DROPS:
        for lossless in (False, True):
            for mcast in (False, True):
                points.append(drop_point(reason, lossless, mcast))
    points += [f"mark.{color}" for color in COLORS]
    for group in range(MAX_GROUPS):
        points += [f"xoff.pg{group}", f"xon.pg{group}"]
    points += ["fanout.1", "fanout.2_15", "fanout.16"]
    points += [f"sched.{outcome}" for outcome in SCHED_OUTCOMES]
    points += ["watchdog.drop", "watchdog.forward", "watchdog.restore"]
    points += ["corner.mcast_paused_and_unpaused", "corner.group_rewrite_pending",
               "corner.error_after_cells", "corner.two_admissions_last_cell",
               "corner.flush_shared_copies"]
    return points


POINTS = all_points()


def watched_registers():
    """Byte address to (name, index, port, entry) of every register the points look at."""
    names = {}
    for name in ("CTRL", "GRP_INDEX", "GRP_CMD", "FLUSH"):
        names[address(name)] = (name, None, None, None)
    for index in range(NUM_PROFILES):
        names[address("PG_LOSSLESS", index)] = ("PG_LOSSLESS", index, None, None)
        names[address("WD_CTRL", index)] = ("WD_CTRL", index, None, None)
    for port in range(MAX_PORTS):
        for entry in range(ENTRIES_PER_PORT):
            for name in ("PG_PROFILE", "GROUP", "MIN_RATE", "MAX_RATE"):
                names[address(name, port=port, entry=entry)] = (name, None, port, entry)
    return names


WATCHED = watched_registers()


class ConfigShadow:
    """Shadow and active copies of the settings the cover points classify by, with the
    active set kept at every commit so that an event is classified by its own cycle."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.shadow = {}
        self.active = {}
        self.commits = [0]
        self.history = [{}]

    def write(self, name, index, port, entry, value):
        self.shadow[(name, index, port, entry)] = value

    def commit(self, cycle):
        self.active = {**self.active, **self.shadow}
        self.commits.append(cycle)
        self.history.append(self.active)

    def get(self, name, index=None, port=None, entry=None, default=0, cycle=None):
        active = self.active
        if cycle is not None:
            active = self.history[bisect.bisect_right(self.commits, cycle) - 1]
        return active.get((name, index, port, entry), default)

    def lossless_group(self, port, group, cycle=None):
        profile = self.get("PG_PROFILE", port=port, entry=group, default=group, cycle=cycle) & 7
        return bool(self.get("PG_LOSSLESS", index=profile, cycle=cycle) & 1)


class Cover:
    """Hits of one cocotb test, taken from the ports, the counters and the registers."""

    runs = []

    def __init__(self, env, name):
        self.env = env
        self.name = name
        self.hits = Counter()
        self.config = ConfigShadow()
        self.pauses = {}
        self.group_index = 0
        self.flush_mask = 0
        self.flagged_mixed = set()
        self.by_group = {}
        self.attributed = set()
        self.drop_base = [0] * 16
        self.storm_base = 0
        Cover.runs.append(self)

    def hit(self, point, count=1):
        assert point in POINTS, point
        self.hits[point] += count

    # events from the environment

    def on_reset(self):
        self.config.reset()
        self.pauses = {}
        self.flush_mask = 0
        self.flagged_mixed = set()
        self.by_group = {}
        self.attributed = set()
        self.drop_base = [0] * 16
        self.storm_base = 0

    def on_pause(self, cycle, port, cls, value):
        self.pauses.setdefault((port, cls), ([], []))
        cycles, levels = self.pauses[(port, cls)]
        cycles.append(cycle)
        levels.append(value)

    def paused(self, port, cls, cycle):
        record = self.pauses.get((port, cls))
        if not record:
            return False
        cycles, levels = record
        at = bisect.bisect_right(cycles, cycle) - 1
        return at >= 0 and bool(levels[at])

    def on_ingress(self, pkt, cycle):
        if pkt.mcast:
            self.by_group.setdefault(pkt.group, []).append(pkt)
        if pkt.mcast and len(pkt.copies) > 1:
            states = {self.paused(port, pkt.tc, cycle) for port in pkt.copies}
            if len(states) == 2:
                self.flagged_mixed.add(pkt.key)

    def on_xoff(self, port, group, level):
        self.hit(f"{'xoff' if level else 'xon'}.pg{group}")

    def on_register(self, kind, name, index, port, entry, value):
        if kind == "read" and name == "IRQ_STATUS" and value & IRQ_BITS["WD_RESTORE"]:
            self.hit("watchdog.restore")

    def on_apb_write(self, byte_address, value):
        """Every completed APB write, also those that tests drive by hand."""
        if byte_address not in WATCHED:
            return
        name, index, port, entry = WATCHED[byte_address]
        if name == "CTRL" and value & 1:
            self.config.commit(self.env.cycle)
        elif name == "GRP_INDEX":
            self.group_index = value
        elif name == "GRP_CMD" and value == 1:
            waiting = [pkt for pkt in self.by_group.get(self.group_index, ())
                       if len(pkt.delivered) < len(pkt.copies)]
            self.by_group[self.group_index] = waiting
            if any(not pkt.expect_drop for pkt in waiting):
                self.hit("corner.group_rewrite_pending")
        elif name == "FLUSH":
            started = value & ~self.flush_mask
            self.flush_mask = value
            if started and self._shared_with(started):
                self.hit("corner.flush_shared_copies")
        else:
            self.config.write(name, index, port, entry, value)

    def _shared_with(self, mask):
        for pkt in self.env.scoreboard.sent.values():
            if not pkt.mcast or pkt.accept_cycle is None or pkt.expect_drop:
                continue
            waiting = set(pkt.copies) - {port for port, _, _ in pkt.delivered}
            inside = {port for port in waiting if mask >> port & 1}
            if inside and waiting - inside:
                return True
        return False

    # taken after every drain

    async def collect(self):
        regs = self.env.regs
        counts = [await regs.read("DROP_COUNT", code) for code in range(16)]
        delta = [now - before for now, before in zip(counts, self.drop_base)]
        self.drop_base = counts
        storms = await regs.read("WD_STORM_COUNT")
        storm_delta = storms - self.storm_base
        self.storm_base = storms
        await regs.read("IRQ_STATUS")

        self._drops(delta)
        self._marks_and_fanout()
        self._schedule()
        if delta[DROP_REASONS["DROP_WATCHDOG"]]:
            self.hit("watchdog.drop")
        if storm_delta and self._forward_enabled():
            self.hit("watchdog.forward")
        self.save()

    def _forward_enabled(self):
        """Some class ran the watchdog with the forward action at some time."""
        for active in self.config.history:
            for cls in range(MAX_GROUPS):
                ctrl = active.get(("WD_CTRL", cls, None, None), 0)
                if ctrl & WD_CTRL_ENABLE and not ctrl & WD_CTRL_DROP:
                    return True
        return False

    def _drops(self, delta):
        scoreboard = self.env.scoreboard
        unexplained = {}
        lost_unicast = []
        expected = Counter()
        for pkt, port in scoreboard.missing():
            if (pkt.key, port) in self.attributed:
                continue
            self.attributed.add((pkt.key, port))
            if not pkt.mcast:
                lost_unicast.append(pkt)
            lossless = self.config.lossless_group(pkt.port, pkt.pg, pkt.accept_cycle)
            if pkt.expect_drop:
                reason = DROP_NAMES.get(pkt.expect_drop)
                if reason in COVERED_DROPS and (pkt.key, None) not in self.attributed:
                    self.attributed.add((pkt.key, None))
                    self.hit(drop_point(reason, lossless, pkt.mcast))
                    expected[reason] += 1
                if reason == "DROP_ERROR" and pkt.size > CELL_BYTES:
                    self.hit("corner.error_after_cells")
            else:
                unexplained.setdefault((lossless, pkt.mcast), []).append((pkt, port))

        # a multicast packet to an empty group has no copy to miss
        for pkt in scoreboard.sent.values():
            if pkt.expect_drop and not pkt.destinations and (pkt.key, None) not in self.attributed:
                self.attributed.add((pkt.key, None))
                reason = DROP_NAMES.get(pkt.expect_drop)
                if reason in COVERED_DROPS:
                    lossless = self.config.lossless_group(pkt.port, pkt.pg, pkt.accept_cycle)
                    self.hit(drop_point(reason, lossless, pkt.mcast))
                    expected[reason] += 1

        # a congestion count is given to a class of packet when the lost packets of the
        # other classes are too few to make up the count
        for reason in CONGESTION_DROPS:
            count = delta[DROP_REASONS[reason]] - expected[reason]
            if count <= 0:
                continue
            room = {kind: self._room(reason, copies) for kind, copies in unexplained.items()
                    if drop_point(reason, *kind) not in EXCLUDED}
            for kind in room:
                if count > sum(room.values()) - room[kind]:
                    self.hit(drop_point(reason, *kind))

        queue_drops = delta[DROP_REASONS["DROP_QUEUE_CELLS"]] + delta[DROP_REASONS["DROP_QUEUE_DESC"]]
        if queue_drops and self._pair_in_one_cycle(lost_unicast):
            self.hit("corner.two_admissions_last_cell")

    @staticmethod
    def _room(reason, copies):
        """Largest count of reason that the lost copies of one class can explain: one per
        copy, or for a packet check one per packet that lost every copy."""
        if reason not in PACKET_DROPS:
            return len(copies)
        lost = Counter(pkt.key for pkt, _ in copies)
        whole = {pkt.key for pkt, _ in copies if lost[pkt.key] == len(pkt.destinations)
                 and not pkt.delivered}
        return len(whole)

    def _pair_in_one_cycle(self, lost):
        """A lost unicast packet ended in the same cycle as a delivered one to its queue."""
        taken = {}
        for pkt in self.env.scoreboard.sent.values():
            if not pkt.mcast and pkt.delivered and pkt.accept_cycle is not None:
                taken.setdefault((pkt.dest, pkt.tc, pkt.accept_cycle), []).append(pkt)
        for pkt in lost:
            if pkt.accept_cycle is None:
                continue
            for other in taken.get((pkt.dest, pkt.tc, pkt.accept_cycle), ()):
                if other.port != pkt.port:
                    return True
        return False

    def _marks_and_fanout(self):
        for pkt in self.env.scoreboard.sent.values():
            for _, _, mark in pkt.delivered:
                if mark:
                    self.hit(f"mark.{COLORS[pkt.color & 3]}")
            if pkt.mcast and pkt.delivered and (pkt.key, "fanout") not in self.attributed:
                self.attributed.add((pkt.key, "fanout"))
                fanout = len(pkt.delivered)
                self.hit("fanout.1" if fanout == 1 else
                         "fanout.16" if fanout == MAX_PORTS else "fanout.2_15")
                if pkt.key in self.flagged_mixed:
                    self.hit("corner.mcast_paused_and_unpaused")

    def _schedule(self):
        """Classify every egress start by the copies that were waiting on its port."""
        per_port = {}
        for pkt in self.env.scoreboard.sent.values():
            if pkt.accept_cycle is None:
                continue
            for port, cycle, _ in pkt.delivered:
                if (pkt.key, port, "sched") in self.attributed:
                    continue
                self.attributed.add((pkt.key, port, "sched"))
                start = cycle - -(-pkt.size // BUS_BYTES)
                per_port.setdefault(port, []).append((pkt.accept_cycle + QUEUE_LAG, start,
                                                      pkt.tc))
        for port, copies in per_port.items():
            events = []
            for ready, start, cls in copies:
                if ready < start:
                    events.append((ready, 0, cls))
                    events.append((start, 2, cls))
                events.append((start, 1, cls))
            events.sort()
            waiting = Counter()
            for cycle, kind, cls in events:
                if kind == 0:
                    waiting[cls] += 1
                elif kind == 2:
                    waiting[cls] -= 1
                else:
                    others = [c for c, n in waiting.items() if n > 0 and c != cls]
                    if others:
                        self._classify(port, cls, others, cycle)

    def _classify(self, port, cls, others, cycle):
        config = self.config
        group = config.get("GROUP", port=port, entry=cls, cycle=cycle)
        for other in others:
            if self.paused(port, other, cycle):
                self.hit("sched.paused")
                continue
            other_group = config.get("GROUP", port=port, entry=other, cycle=cycle)
            if other_group > group:
                if config.get("MIN_RATE", port=port, entry=cls, cycle=cycle):
                    self.hit("sched.min_rate")
                elif config.get("MAX_RATE", port=port, entry=other, cycle=cycle):
                    self.hit("sched.shaped_out")
            elif other_group < group:
                self.hit("sched.strict_priority")
            else:
                self.hit("sched.dwrr")

    def save(self):
        """Rewrite the hit file of this simulator run with every test it has finished."""
        tests = {}
        for run in Cover.runs:
            merged = tests.setdefault(run.name, Counter())
            merged.update(run.hits)
        body = {"points": POINTS, "tests": {name: dict(hits) for name, hits in tests.items()}}
        Path(HIT_FILE).write_text(json.dumps(body, indent=1, sort_keys=True) + "\n")
