"""Backlog, per-port ratio and discard accounting shared by the flush tests."""

from types import SimpleNamespace

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

import traffic
from model.tn_model import cells_of
from regs import DROP_NAMES, DROP_REASONS
from tn_env import CONGESTION_REASONS


def ideal_bytes(packets, port, start, stop):
    """Bytes an ideal output-queued switch sends on port in the window, every packet arriving
    when its last byte would have crossed a line-rate ingress port."""
    arrivals = [SimpleNamespace(destinations=(port,), size=pkt.size,
                                accept_cycle=pkt.start_cycle + traffic.wire_cycles(pkt.size))
                for pkt in packets if port in pkt.destinations]
    return traffic.ideal_output_queued(arrivals, start, stop)


async def queued_cells(env, port):
    total = 0
    for cls in range(env.num_classes):
        total += await env.regs.read("Q_CELLS", port=port, entry=cls)
    return total


def taken_for(env, port, until):
    """Unicast packets for port taken at ingress by cycle until."""
    return [pkt for pkt in env.scoreboard.sent.values()
            if not pkt.mcast and pkt.dest == port and pkt.accept_cycle is not None
            and pkt.accept_cycle <= until]


def check_backlog(env, port, cells, start, margin):
    """The cells queued for port at start lie between those of the packets for it taken a
    margin before start and those taken by start, as the last few may still be undecided."""
    low = sum(cells_of(pkt.size) for pkt in taken_for(env, port, start - margin))
    high = sum(cells_of(pkt.size) for pkt in taken_for(env, port, start))
    if not low <= cells <= high:
        env.scoreboard.error(f"{cells} cells queued for port {port} as the flush began, the "
                             f"packets taken for it give {low} to {high}")


async def build_backlog(env, victim, backlog, sizes):
    """Pause every class of the victim and send it line-rate traffic from every other port
    until its queues hold backlog cells; return the cells held once the senders stop."""
    classes = tuple(range(env.num_classes))
    for cls in classes:
        env.set_pause(victim, cls, 1)
    begin = env.cycle + 10
    others = [port for port in range(env.num_ports) if port != victim]
    for port in others:
        for start, size in traffic.bernoulli_schedule(env.rng, begin, begin + 40000, 1.0, sizes):
            env.send(env.make_packet(port, victim, size, tc=env.rng.choice(classes),
                                     start=start))
    while await queued_cells(env, victim) < backlog:
        await ClockCycles(env.dut.clk, 200)
    for port in others:
        env.schedule[port].clear()
    while env.feeding():
        await ClockCycles(env.dut.clk, 16)
    return await queued_cells(env, victim)


def arrivals(packets, port, start, stop):
    """Packets for port whose last byte would cross a line-rate ingress port in the window."""
    return sum(1 for pkt in packets if port in pkt.destinations
               and start <= pkt.start_cycle + traffic.wire_cycles(pkt.size) < stop)


def check_port_ratios(env, ports, packets, delivered, start, stop, target, what):
    """Bytes each port sent in the window against the ideal switch fed with packets; return
    the ratio of each port. A port with no arrivals in the window fails, as the ratio
    would then measure nothing."""
    ratios = {}
    for port in ports:
        if not arrivals(packets, port, start, stop):
            env.scoreboard.error(f"egress {port} received no packet {what}")
            ratios[port] = 0.0
            continue
        ideal = ideal_bytes(packets, port, start, stop)
        ratios[port] = delivered[port] / ideal
        if delivered[port] < target * ideal:
            env.scoreboard.error(f"egress {port} sent {delivered[port]} bytes {what}, "
                                 f"{ratios[port]:.4f} of the ideal {ideal:.0f}")
    return ratios


async def end_flush(env, victim, discarded=()):
    """Stop the flush, release the victim and drain; every packet for the victim that did not
    leave must be counted in DROP_FLUSH and in the drop counter of its queue, and none of
    the packets in discarded may leave. Return the DROP_FLUSH count."""
    await env.regs.write("FLUSH", 0)
    for cls in range(env.num_classes):
        env.set_pause(victim, cls, 0)
    await env.drain()
    for pkt in discarded:
        ports = [port for port, _, _ in pkt.delivered if port == victim]
        if ports:
            env.scoreboard.error(f"packet {pkt.key}, queued before the flush, left the "
                                 f"flushed port {victim}")
    flushed = [pkt for pkt, port in env.scoreboard.missing() if port == victim]
    for pkt in flushed:
        pkt.expect_drop = DROP_REASONS["DROP_FLUSH"]
    count = await env.regs.read("DROP_COUNT", DROP_REASONS["DROP_FLUSH"])
    if count != len(flushed):
        env.scoreboard.error(f"DROP_FLUSH is {count}, {len(flushed)} packets for the flushed "
                             f"port were not delivered")
    for cls in range(env.num_classes):
        want = sum(1 for pkt in flushed if pkt.tc & (env.num_classes - 1) == cls)
        value = await env.regs.read("Q_DROP_COUNT", port=victim, entry=cls)
        if value != want:
            env.scoreboard.error(f"Q_DROP_COUNT[{victim}][{cls}] is {value}, {want} packets "
                                 f"for the queue were not delivered")
    return count


def waiting_copies(env, cycle):
    """Copies taken at ingress whose last beat had not left their port by cycle."""
    return [(pkt, port) for pkt in env.scoreboard.sent.values() if pkt.accept_cycle is not None
            for port in pkt.destinations
            if not any(where == port and end <= cycle for where, end, _ in pkt.delivered)]


def left_port(pkt, port):
    return any(where == port for where, _, _ in pkt.delivered)


async def flush_ports(env, mask):
    """Flush the ports in mask once every packet has entered, and clear the flush. Return
    the drop counts taken before it, the cycle in which the write ended and the copies for
    the flushed ports that were then still waiting."""
    while env.feeding():
        await ClockCycles(env.dut.clk, 16)
    # let the last admission decisions reach the counters
    await ClockCycles(env.dut.clk, 200)
    before = await env.regs.drop_counts()
    await env.regs.write("FLUSH", mask)
    written = env.cycle
    queued = [(pkt, port) for pkt, port in waiting_copies(env, written) if mask >> port & 1]
    while await env.regs.read("FLUSH_DONE") & mask != mask:
        await ClockCycles(env.dut.clk, 64)
    await env.regs.write("FLUSH", 0)
    return SimpleNamespace(before=before, cycle=written, queued=queued)


def check_late_copies(env, start):
    """Copies waiting at the flush write that left after it. Each port may finish the packet
    it had begun, and the pause rule allows at most two selected packets of a class that
    have not begun, which may be sent or discarded."""
    late = {}
    for pkt, port in start.queued:
        if left_port(pkt, port):
            queue = (port, pkt.tc & (env.num_classes - 1))
            late[queue] = late.get(queue, 0) + 1
    for port in sorted({port for port, _ in late}):
        counts = {cls: count for (where, cls), count in late.items() if where == port}
        if sum(max(0, count - 2) for count in counts.values()) > 1:
            env.scoreboard.error(f"egress {port} sent {sum(counts.values())} packets queued "
                                 f"when its flush began (per class {counts})")
    return sum(late.values())


async def check_flushed_drops(env, start, mask, allowed=CONGESTION_REASONS, most=None):
    """Every copy offered is delivered, dropped in congestion before the flush or discarded
    by the flush of a port in mask, each drop is counted once, and DROP_FLUSH counts the
    copies waiting for the flushed ports at the write that did not leave, never more than
    most where the test knows what the flushed queues can hold. Return the congestion drop
    counts and the number of packets flushed."""
    counts = await env.regs.drop_counts()
    before = start.before
    flush = DROP_REASONS["DROP_FLUSH"]
    for code, count in enumerate(counts):
        if count and code not in (*allowed, flush):
            env.scoreboard.error(f"DROP_COUNT[{DROP_NAMES.get(code, code)}] is {count}")
        if code != flush and count != before[code]:
            env.scoreboard.error(f"DROP_COUNT[{DROP_NAMES.get(code, code)}] rose from "
                                 f"{before[code]} to {count} after the last packet arrived")
    if before[flush]:
        env.scoreboard.error(f"DROP_FLUSH was {before[flush]} before the flush began")
    missing = env.scoreboard.missing()
    congestion = sum(counts[code] for code in CONGESTION_REASONS)
    if congestion + counts[flush] != len(missing):
        env.scoreboard.error(f"{len(missing)} copies not delivered, drop counters show "
                             f"{congestion} in congestion and {counts[flush]} flushed")

    late = check_late_copies(env, start)
    held = [(pkt, port) for pkt, port in start.queued if not left_port(pkt, port)]
    waiting = {(pkt.key, port) for pkt, port in held}
    stray = [(pkt, port) for pkt, port in missing
             if mask >> port & 1 and (pkt.key, port) not in waiting]
    if stray:
        pkt, port = stray[0]
        env.scoreboard.error(f"{len(stray)} copies for the flushed ports missing but not "
                             f"waiting at the write, first {pkt.key} for port {port}")

    # The ledger cannot tell a copy dropped in congestion from one that waited for the
    # flush, unless a later copy of its flow left before the write, as a queue keeps flow
    # order. DROP_FLUSH is therefore exact only when no congestion drop was counted, and is
    # otherwise held between the waiting copies less every congestion drop and the waiting
    # copies less those known to be dropped, or what the flushed queues can hold. With every
    # port flushed, the sum above makes the lower end exact.
    last = {}
    for pkt in env.scoreboard.sent.values():
        for where, end, _ in pkt.delivered:
            if mask >> where & 1 and end <= start.cycle:
                flow = (pkt.port, pkt.tc, where)
                last[flow] = max(last.get(flow, -1), pkt.order)
    dropped = sum(1 for pkt, port in held if pkt.order < last.get((pkt.port, pkt.tc, port), -1))
    earlier = sum(before[code] for code in CONGESTION_REASONS)
    low = len(held) - earlier
    high = len(held) - dropped if most is None else min(len(held) - dropped, most)
    if not low <= counts[flush] <= high:
        room = "" if most is None else f", and the flushed queues hold at most {most}"
        env.scoreboard.error(f"DROP_FLUSH is {counts[flush]}, {len(held)} copies were waiting "
                             f"for the flushed ports and did not leave, {dropped} of them "
                             f"passed over by a later copy of their flow, {earlier} "
                             f"congestion drops were counted before the flush{room}")
    env.log.info(f"flush: {len(start.queued)} copies waiting at the write, {late} left after "
                 f"it, {dropped} known to be dropped, DROP_FLUSH {counts[flush]} against "
                 f"{low} to {high}")
    for pkt in env.scoreboard.sent.values():
        if pkt.expect_drop:
            env.scoreboard.error(f"packet {pkt.key} was sent expecting a drop")
    discarded = counts[flush]
    counts[flush] = 0
    return counts, discarded


async def wait_flush_done(env, port, start, budget, poll, done_cycle=None):
    """The cycle at which FLUSH_DONE of the port was read, polled once the traffic has ended
    and for at most budget cycles after it, with an error when it never was."""
    while env.feeding():
        await ClockCycles(env.dut.clk, 16)
    end = env.cycle + budget
    while done_cycle is None and env.cycle < end:
        if await env.regs.read("FLUSH_DONE") >> port & 1:
            done_cycle = env.cycle
        else:
            await ClockCycles(env.dut.clk, poll)
    if done_cycle is None:
        env.scoreboard.error(f"FLUSH_DONE not set {env.cycle - start} cycles into the flush, "
                             f"{budget} after the traffic ended")
    return done_cycle


def withheld_bound(num_ports):
    """The specification's longest run of cycles in which room for records is withheld."""
    return 7867 + 576 * num_ports


def record_wait_bound(num_ports):
    """The specification's longest wait of a record counting every cycle, a withheld run
    before each of its cycles with room."""
    return num_ports * (withheld_bound(num_ports) + 1) - 1


class RecordProbe:
    """Waits of the finished-copy records of tn_egr, from their requests and grants, and the
    runs of consecutive cycles in which the release engine withholds room from them.

    fin_ready shows no record while room is withheld. No record is taken then either, so a
    record that was waiting when room fell is counted on through the run. One that reached
    its port during the run is counted from the first cycle with room after it.
    """

    def __init__(self, env):
        self.env = env
        self.egr = env.dut.u_top.u_egr
        self.records = 0
        self.longest = 0
        self.longest_at = None
        self.longest_with_room = 0
        self.record_cycles = 0
        self.withheld_runs = 0
        self.longest_withheld = 0
        self.longest_withheld_at = None
        self.run_length = 0
        self.running = True
        self.task = cocotb.start_soon(self._run())

    def _close_run(self, cycle):
        if self.run_length:
            self.withheld_runs += 1
            if self.run_length > self.longest_withheld:
                self.longest_withheld = self.run_length
                self.longest_withheld_at = cycle - self.run_length
        self.run_length = 0

    async def _run(self):
        num_ports = self.env.num_ports
        waits = [0] * num_ports
        room_waits = [0] * num_ports
        cycle = 0
        while self.running:
            await FallingEdge(self.env.dut.clk)
            cycle = self.env.cycle
            if not int(self.egr.egr_room.value):
                self.run_length += 1
                for port in range(num_ports):
                    if waits[port]:
                        self._count(waits, port, cycle)
                continue

            self._close_run(cycle)
            ready = int(self.egr.fin_ready.value)
            ack = int(self.egr.fin_ack.value)
            self.record_cycles += bin(ready).count("1")
            self.records += bin(ready & ack).count("1")
            for port in range(num_ports):
                if ready >> port & 1 and not ack >> port & 1:
                    self._count(waits, port, cycle)
                    room_waits[port] += 1
                    self.longest_with_room = max(self.longest_with_room, room_waits[port])
                else:
                    waits[port] = 0
                    room_waits[port] = 0
        self._close_run(cycle + 1)

    def _count(self, waits, port, cycle):
        waits[port] += 1
        if waits[port] > self.longest:
            self.longest = waits[port]
            self.longest_at = (port, cycle - waits[port] + 1)

    async def stop(self):
        self.running = False
        await self.task

    def check(self, need_withheld):
        """Every wait and withheld run against the specification's bounds. A run that saw no
        record fails, and so does one with no withheld run where the stimulus must cause it."""
        error = self.env.scoreboard.error
        num_ports = self.env.num_ports
        if not self.records:
            error("no finished-copy record was taken while the probe ran")
        if need_withheld and not self.withheld_runs:
            error("room for finished-copy records was never withheld")
        if self.longest > record_wait_bound(num_ports):
            port, cycle = self.longest_at
            error(f"a finished-copy record of port {port} waited {self.longest} cycles from "
                  f"cycle {cycle}, bound {record_wait_bound(num_ports)}")
        if self.longest_withheld > withheld_bound(num_ports):
            error(f"room was withheld for {self.longest_withheld} cycles in a row from cycle "
                  f"{self.longest_withheld_at}, bound {withheld_bound(num_ports)}")

    def summary(self):
        num_ports = self.env.num_ports
        return {"records": self.records, "longest_record_wait": self.longest,
                "record_wait_bound": record_wait_bound(num_ports),
                "longest_record_wait_with_room": self.longest_with_room,
                "record_cycles": self.record_cycles, "withheld_runs": self.withheld_runs,
                "longest_withheld": self.longest_withheld,
                "withheld_bound": withheld_bound(num_ports)}
