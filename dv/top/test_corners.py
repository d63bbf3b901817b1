import cocotb
import pytest
from cocotb.triggers import ClockCycles, RisingEdge

from regs import (DROP_NAMES, DROP_REASONS, NUM_DROP_REASONS, WD_CTRL_DROP,
                  WD_CTRL_ENABLE, default_shared_size)
from model.tn_model import FREE_MARGIN, alpha, min_burst, rate_code, shaped_bytes_bound
from tn_env import Env, run_top_module
from traffic import BUS_BYTES, LINE_BYTES_PER_CYCLE, WIRE_OVERHEAD, wire_cycles

LAST_CELL_CLASS = 2
QUEUE_LIMIT = 8
SHARED_PACKETS = 3

SHAPED_SIZE = 1518

# latest decision after a packet's last beat: its last cell granted within 17 cycles and
# charged within 5 more
DECISION_LAG = 17 + 5


async def wait_for(env, condition, budget, what):
    for _ in range(budget):
        if condition():
            return True
        await RisingEdge(env.dut.clk)
    env.scoreboard.error(f"{what} not seen in {budget} cycles")
    return False


def accepted(packets):
    return lambda: all(pkt.accept_cycle is not None for pkt in packets)


async def two_admissions_last_cell(env):
    """Two packets from two ports reach a queue one cell below its threshold in one cycle;
    exactly one is admitted."""
    regs = env.regs
    await regs.write("Q_MIN", QUEUE_LIMIT, LAST_CELL_CLASS)
    for name in ("Q_ALPHA_GREEN", "Q_ALPHA_YELLOW", "Q_ALPHA_RED"):
        await regs.write(name, 0, LAST_CELL_CLASS)
    # with no shared pool every alpha term is zero, so the threshold is the queue minimum
    await regs.write("SHARED_SIZE", 0)
    await regs.commit()
    egress = 3
    env.set_pause(egress, LAST_CELL_CLASS, 1)

    fill = [env.make_packet(0, egress, 64, tc=LAST_CELL_CLASS, start=env.cycle + 5)
            for _ in range(QUEUE_LIMIT - 1)]
    for pkt in fill:
        env.send(pkt)
    await wait_for(env, accepted(fill), 2000, "the filling packets")
    await ClockCycles(env.dut.clk, 100)
    start = env.cycle + 10
    pair = [env.make_packet(port, egress, 64, tc=LAST_CELL_CLASS, start=start)
            for port in (1, 2)]
    for pkt in pair:
        env.send(pkt)
    await wait_for(env, accepted(pair), 2000, "the pair")
    await ClockCycles(env.dut.clk, 100)
    if pair[0].accept_cycle != pair[1].accept_cycle:
        env.scoreboard.error(f"the pair ended in cycles {pair[0].accept_cycle} and "
                             f"{pair[1].accept_cycle}, not in one cycle")
    cells = await regs.read("Q_CELLS", port=egress, entry=LAST_CELL_CLASS)
    if cells != QUEUE_LIMIT:
        env.scoreboard.error(f"Q_CELLS of the queue is {cells}, expected {QUEUE_LIMIT}")
    drops = await regs.read("DROP_COUNT", DROP_REASONS["DROP_QUEUE_CELLS"])
    if drops != 1:
        env.scoreboard.error(f"DROP_QUEUE_CELLS is {drops} after the pair, expected 1")

    env.set_pause(egress, LAST_CELL_CLASS, 0)
    await wait_for(env, lambda: sum(len(pkt.delivered) for pkt in fill) == len(fill), 4000,
                   "the filling packets at egress")
    await ClockCycles(env.dut.clk, 200)
    lost = [pkt for pkt in pair if not pkt.delivered]
    if len(lost) != 1:
        env.scoreboard.error(f"{2 - len(lost)} of the pair delivered, expected exactly one")
    for pkt in lost:
        pkt.expect_drop = DROP_REASONS["DROP_QUEUE_CELLS"]

    await regs.write("Q_MIN", 16, LAST_CELL_CLASS)
    for name, code in (("Q_ALPHA_GREEN", 7), ("Q_ALPHA_YELLOW", 6), ("Q_ALPHA_RED", 5)):
        await regs.write(name, code, LAST_CELL_CLASS)
    await regs.write("SHARED_SIZE", default_shared_size(env.num_ports, env.num_cells,
                                                        env.num_classes))
    await regs.commit()
    await env.drain()
    return {"DROP_QUEUE_CELLS": 1}


async def multicast_paused_and_unpaused(env):
    """One copy leaves while the other waits behind a paused class."""
    await env.write_group(1, 0b0110)
    env.set_pause(1, 0, 1)
    pkt = env.make_multicast(0, 1, size=300, start=env.cycle + 5)
    env.send(pkt)
    await wait_for(env, lambda: any(port == 2 for port, _, _ in pkt.delivered), 3000,
                   "the copy on the unpaused port")
    if any(port == 1 for port, _, _ in pkt.delivered):
        env.scoreboard.error("the copy for the paused port left while its class was paused")
    env.set_pause(1, 0, 0)
    await env.drain()
    return {}


async def group_rewrite_pending(env):
    """A group is rewritten while its admitted copies wait in paused queues; they keep the
    old mask and later packets take the new one."""
    await env.write_group(1, 0b0110)
    env.set_pause(1, 0, 1)
    env.set_pause(2, 0, 1)
    old = [env.make_multicast(0, 1, size=200, start=env.cycle + 5) for _ in range(4)]
    for pkt in old:
        env.send(pkt)
    await wait_for(env, accepted(old), 2000, "the packets to the old mask")
    await ClockCycles(env.dut.clk, 100)
    await env.write_group(1, 0b1000)
    # a decision more than 16 cycles after the command sees the new mask
    await ClockCycles(env.dut.clk, 40)
    new = [env.make_multicast(0, 1, size=200, start=env.cycle + 5) for _ in range(2)]
    for pkt in new:
        env.send(pkt)
    await wait_for(env, accepted(new), 2000, "the packets to the new mask")
    await ClockCycles(env.dut.clk, 100)
    env.set_pause(1, 0, 0)
    env.set_pause(2, 0, 0)
    await env.drain()
    return {}


async def error_after_cells(env):
    """An error flag on the last beat of a packet whose first cells are written."""
    bad = env.make_packet(2, 0, 1000, error=True, start=env.cycle + 5)
    good = env.make_packet(2, 0, 1000, start=env.cycle + 5)
    env.send(bad)
    env.send(good)
    await env.drain()
    return {"DROP_ERROR": 1}


async def flush_shared_copies(env):
    """One port is flushed while another port holds copies of the same packets."""
    await env.write_group(2, 0b0110)
    env.set_pause(1, 0, 1)
    env.set_pause(2, 0, 1)
    packets = [env.make_multicast(3, 2, size=500, start=env.cycle + 5)
               for _ in range(SHARED_PACKETS)]
    for pkt in packets:
        env.send(pkt)
    await wait_for(env, accepted(packets), 2000, "the shared packets")
    await ClockCycles(env.dut.clk, 100)

    regs = env.regs
    await regs.write("FLUSH", 1 << 1)
    done = 0
    for _ in range(2000):
        done = await regs.read("FLUSH_DONE")
        if done >> 1 & 1:
            break
    if not done >> 1 & 1:
        env.scoreboard.error("FLUSH_DONE never set for port 1")
    await regs.write("FLUSH", 0)
    await regs.write("IRQ_STATUS", 1 << 1)
    if any(port == 2 for pkt in packets for port, _, _ in pkt.delivered):
        env.scoreboard.error("a copy left the paused port 2 during the flush of port 1")
    env.set_pause(1, 0, 0)
    env.set_pause(2, 0, 0)
    await env.drain()
    stray = [pkt.key for pkt in packets if any(port == 1 for port, _, _ in pkt.delivered)]
    if stray:
        env.scoreboard.error(f"flushed copies left port 1: {stray}")
    return {"DROP_FLUSH": len(packets)}


async def known_drops(env):
    """Error, oversize and bad destination drops in a lossy and a lossless group, unicast
    and multicast."""
    regs = env.regs
    lossless = 1
    await regs.write("PG_LOSSLESS", 1, lossless)
    await regs.write("PG_HEADROOM", 100, lossless)
    await regs.write("PG_XOFF", 64, lossless)
    await regs.write("PG_XON", 16, lossless)
    await regs.commit()
    await env.write_group(3, 0b0011)
    empty_group = 5
    start = env.cycle + 5
    expected = {"DROP_ERROR": 0, "DROP_OVERSIZE": 0, "DROP_BAD_DEST": 0}
    for group in (0, lossless):
        for mcast in (False, True):
            def make(size, error=False, bad=False):
                if mcast:
                    return env.make_multicast(2, empty_group if bad else 3, size=size, tc=group,
                                              error=error, start=start)
                return env.make_packet(2, env.num_ports + 1 if bad else 0, size, tc=group,
                                       error=error, start=start)
            for pkt in (make(300, error=True), make(9300), make(300, bad=True)):
                env.send(pkt)
                expected[DROP_NAMES[pkt.expect_drop]] += 1
    await env.drain()
    await regs.write("PG_LOSSLESS", 0, lossless)
    await regs.commit()
    return expected


def desc_admitted(env, desc_min, desc_alpha):
    """Packets one empty queue admits before its descriptor threshold, with the pool
    otherwise idle."""
    cap = env.num_cells - env.num_ports * env.num_classes
    count = 0
    while count < desc_min + alpha(desc_alpha, max(0, cap - count - FREE_MARGIN)):
        count += 1
    return count


async def queue_drops(env):
    """Queue cell and descriptor drops of unicast and multicast packets from a lossy and a
    lossless group, into a lossy queue held by pause."""
    regs = env.regs
    egress = 3
    lossless = 1
    await env.write_group(4, 1 << egress)
    await regs.write("PG_LOSSLESS", 1, lossless)
    await regs.write("PG_HEADROOM", 100, lossless)
    for group in (0, lossless):
        await regs.write("PG_MIN", 1000, group)
    # no shared pool, so the cell threshold is exactly Q_MIN
    await regs.write("SHARED_SIZE", 0)
    expected = {"DROP_QUEUE_CELLS": 0, "DROP_QUEUE_DESC": 0}
    for reason in expected:
        if reason == "DROP_QUEUE_CELLS":
            settings = {"Q_MIN": 4, "Q_ALPHA_GREEN": 0, "Q_DESC_MIN": 1000, "Q_DESC_ALPHA": 7}
            count = 8
        else:
            # the descriptor term keeps 1/128 of the free descriptors
            settings = {"Q_MIN": 1000, "Q_ALPHA_GREEN": 0, "Q_DESC_MIN": 4, "Q_DESC_ALPHA": 0}
            count = 4 + env.num_cells // 128 + 8
        for name, value in settings.items():
            await regs.write(name, value, 0)
        await regs.commit()
        for group in (0, lossless):
            for mcast in (False, True):
                env.set_pause(egress, 0, 1)
                start = env.cycle + 5
                if mcast:
                    packets = [env.make_multicast(0, 4, size=64, tc=0, pg=group, start=start)
                               for _ in range(count)]
                else:
                    packets = [env.make_packet(0, egress, 64, tc=0, pg=group, start=start)
                               for _ in range(count)]
                for pkt in packets:
                    env.send(pkt)
                # the descriptor count grows with NUM_CELLS, so the waits grow with the
                # line-rate time of the packets
                send_time = int(count * wire_cycles(64))
                await wait_for(env, accepted(packets), 4000 + send_time, f"{reason} packets")
                await ClockCycles(env.dut.clk, 100)
                env.set_pause(egress, 0, 0)
                await ClockCycles(env.dut.clk, 1000 + send_time)
                lost = [pkt for pkt in packets if not pkt.delivered]
                for pkt in lost:
                    pkt.expect_drop = DROP_REASONS[reason]
                if reason == "DROP_QUEUE_CELLS":
                    want = count - settings["Q_MIN"]
                else:
                    want = count - desc_admitted(env, settings["Q_DESC_MIN"],
                                                 settings["Q_DESC_ALPHA"])
                if len(lost) != want:
                    env.scoreboard.error(f"{len(lost)} of {count} packets lost as {reason}, "
                                         f"group {group}, multicast {mcast}, expected {want}")
                expected[reason] += len(lost)
                await env.drain()

    for name, value in (("Q_MIN", 16), ("Q_ALPHA_GREEN", 7), ("Q_DESC_MIN", 16),
                        ("Q_DESC_ALPHA", 7)):
        await regs.write(name, value, 0)
    for group in (0, lossless):
        await regs.write("PG_MIN", 16, group)
    await regs.write("PG_LOSSLESS", 0, lossless)
    await regs.write("SHARED_SIZE", default_shared_size(env.num_ports, env.num_cells,
                                                        env.num_classes))
    await regs.commit()
    return expected


async def settings_drops(env):
    """Drops that a setting forces on every packet it applies to: pool and pending
    reserves above their sizes, a headroom of two cells, a flush and a watchdog storm."""
    regs = env.regs
    egress = 3
    lossless = 1
    await env.write_group(4, 1 << egress)
    await regs.write("PG_LOSSLESS", 1, lossless)
    await regs.write("PG_HEADROOM", 100, lossless)
    await regs.commit()
    expected = {}

    async def run(reason, kinds, size=300):
        start = env.cycle + 5
        packets = []
        for group, mcast in kinds:
            if mcast:
                pkt = env.make_multicast(0, 4, size=size, tc=0, pg=group, start=start)
            else:
                pkt = env.make_packet(0, egress, size, tc=0, pg=group, start=start)
            pkt.expect_drop = DROP_REASONS[reason]
            packets.append(pkt)
            env.send(pkt)
        await wait_for(env, accepted(packets), 4000, f"{reason} packets")
        await ClockCycles(env.dut.clk, 200)
        expected[reason] = expected.get(reason, 0) + len(packets)

    # a reserve above the pool leaves no descriptor or pending entry to a lossy copy
    await regs.write("DESC_RESERVE", env.num_cells)
    await regs.commit()
    await run("DROP_DESC_POOL", ((0, True), (lossless, True)))
    await regs.write("DESC_RESERVE", 0)
    await regs.write("PEND_RESERVE", 2047)
    await regs.commit()
    await run("DROP_PENDING_FULL", ((0, True),))
    await regs.write("PEND_RESERVE", 0)
    await regs.commit()
    await env.drain()

    # with no minimum and no XOFF threshold the group is always in XOFF, so every cell goes
    # to a two-cell headroom and a jumbo packet is doomed
    for name, value in (("PG_MIN", 0), ("PG_XOFF", 0), ("PG_HEADROOM", 2)):
        await regs.write(name, value, lossless)
    await regs.commit()
    await ClockCycles(env.dut.clk, 50)
    await run("DROP_HEADROOM", ((lossless, False), (lossless, True)), size=9216)
    for name, value in (("PG_MIN", 16), ("PG_XOFF", 0xFFFF), ("PG_HEADROOM", 100)):
        await regs.write(name, value, lossless)
    await regs.commit()
    await env.drain()
    await regs.write("IRQ_STATUS", 1 << 2)

    await regs.write("FLUSH", 1 << egress)
    await run("DROP_FLUSH", ((lossless, False), (lossless, True)))
    await regs.write("FLUSH", 0)
    await regs.write("IRQ_STATUS", 1 << 1)
    await env.drain()

    # a storm after four ticks of one cycle drains the paused queue
    await regs.write("WD_PRESCALE", 0)
    await regs.write("WD_TIME", 4, 0)
    await regs.write("WD_RECOVERY", 0, 0)
    await regs.write("WD_CTRL", WD_CTRL_ENABLE | WD_CTRL_DROP, 0)
    await regs.commit()
    env.set_pause(egress, 0, 1)
    await run("DROP_WATCHDOG", ((lossless, False), (lossless, True), (0, True)))
    await regs.write("WD_CTRL", 0, 0)
    await regs.commit()
    env.set_pause(egress, 0, 0)
    await regs.write("IRQ_STATUS", (1 << 4) | (1 << 5))
    await env.drain()

    await regs.write("PG_LOSSLESS", 0, lossless)
    await regs.commit()
    return expected


def lower_busy(packets, last_beat, stop):
    """First cycle of the lower group's backlog, or None when it ends before stop."""
    # tready stays high and a packet has no gap, so its first beat is its length in beats
    # before its last
    beats = -(-SHAPED_SIZE // BUS_BYTES)
    ends = [last_beat(pkt) for cls in packets for pkt in packets[cls]]
    ends = [cycle for cycle in ends if cycle is not None]
    lower = packets[1]
    if not ends or lower[0].accept_cycle is None:
        return None
    busy = max(min(ends) - beats + 1, lower[0].accept_cycle + DECISION_LAG)
    reach = busy
    for pkt in lower:
        if pkt.accept_cycle is None or pkt.accept_cycle + DECISION_LAG > reach:
            break
        reach = stop if last_beat(pkt) is None else last_beat(pkt)
    return busy if reach >= stop else None


async def shaped_out(env):
    """A higher scheduling group held by its maximum shaper lets a lower group through; the
    shaped queue stays within its rate plus the burst and one packet, and the lower group
    takes the rest of the line time."""
    regs = env.regs
    egress = 0
    code = rate_code(2.5e9)
    await regs.write("GROUP", 1, port=egress, entry=2)
    await regs.write("MAX_RATE", code, port=egress, entry=2)
    await regs.write("MAX_BURST", min_burst(code), port=egress, entry=2)
    await regs.commit()
    start = env.cycle + 10
    length = 8000
    stop = start + length
    packets = {}
    for port, cls in ((1, 2), (2, 1)):
        packets[cls] = [env.make_packet(port, egress, SHAPED_SIZE, tc=cls, start=start + offset)
                        for offset in range(0, length, 200)]
        for pkt in packets[cls]:
            env.send(pkt)
    await ClockCycles(env.dut.clk, stop - env.cycle + 1)

    def last_beat(pkt):
        return next((cycle for port, cycle, _ in pkt.delivered if port == egress), None)

    def wire_bytes(cls):
        return sum(pkt.size + WIRE_OVERHEAD for pkt in packets[cls]
                   if last_beat(pkt) is not None and start <= last_beat(pkt) < stop)

    wire = wire_bytes(2)
    _, highest = shaped_bytes_bound(code, length, min_burst(code))
    if wire > highest:
        env.scoreboard.error(f"the shaped queue sent {wire} wire bytes in {length} cycles, "
                             f"at most {highest:.0f} allowed")

    # the lower queue holds a packet, or the port sends one, from the later of the port's
    # first beat and the lower group's first decision to the end of the window
    lower = wire_bytes(1)
    busy = lower_busy(packets, last_beat, stop)
    if busy is None:
        env.scoreboard.error(f"the lower group was not backlogged to the end of the "
                             f"{length}-cycle window, so its bound does not apply")
    else:
        least = LINE_BYTES_PER_CYCLE * (stop - busy) - wire - (SHAPED_SIZE + WIRE_OVERHEAD)
        if lower < least:
            env.scoreboard.error(f"the lower group sent {lower} wire bytes in {length} "
                                 f"cycles beside the shaped queue, at least {least:.0f} "
                                 f"expected")
        env.log.info(f"shaped queue {wire} wire bytes (at most {highest:.0f}), lower group "
                     f"{lower} (at least {least:.0f}, backlogged from cycle {busy - start})")
    await regs.write("MAX_RATE", 0, port=egress, entry=2)
    await regs.write("GROUP", 0, port=egress, entry=2)
    await regs.commit()
    await env.drain()
    return {}


@cocotb.test()
async def corner_cases(dut):
    """The corner cases of the requirements, one after another on one block."""
    env = Env(dut, seed=43, line_rate=False)
    env.watchdog(200000)
    await env.start()

    expected = [0] * NUM_DROP_REASONS
    for step in (two_admissions_last_cell, multicast_paused_and_unpaused,
                 group_rewrite_pending, error_after_cells, flush_shared_copies, known_drops,
                 queue_drops, settings_drops, shaped_out):
        env.log.info(f"step {step.__name__}")
        for reason, count in (await step(env)).items():
            expected[DROP_REASONS[reason]] += count

    for pkt in env.scoreboard.sent.values():
        if pkt.expect_drop and pkt.delivered:
            env.scoreboard.error(f"packet {pkt.key}, expected to be dropped as "
                                 f"{DROP_NAMES[pkt.expect_drop]}, left on "
                                 f"{[port for port, _, _ in pkt.delivered]}")
    counts = await env.regs.drop_counts()
    for code in range(NUM_DROP_REASONS):
        if counts[code] != expected[code]:
            env.scoreboard.error(f"DROP_COUNT[{DROP_NAMES.get(code, code)}] is {counts[code]}, "
                                 f"expected {expected[code]}")
    flushed = await env.regs.read("Q_DROP_COUNT", port=1, entry=0)
    if flushed != SHARED_PACKETS:
        env.scoreboard.error(f"Q_DROP_COUNT[1][0] is {flushed}, expected {SHARED_PACKETS}")
    missing = {(pkt.key, port) for pkt, port in env.scoreboard.missing()}
    explained = {(pkt.key, port) for pkt, port in env.scoreboard.missing()
                 if pkt.expect_drop or (pkt.mcast and port == 1 and pkt.group == 2)}
    if missing != explained:
        env.scoreboard.error(f"copies lost without a reason: {sorted(missing - explained)[:5]}")
    await env.check_idle_counters()
    await env.check_pending_idle()
    env.assert_clean()


@pytest.mark.parametrize("build", ("small", "full"))
def test_corner_cases(monkeypatch, build):
    run_top_module(monkeypatch, "test_corners", build, "corner_cases")
