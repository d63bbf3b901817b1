import cocotb
import pytest
from cocotb.triggers import ClockCycles

from model.tn_model import cells_of
from regs import DROP_REASONS, IRQ_BITS
from test_admission import make_env
from test_corners import accepted, wait_for
from tn_env import ExpectedShortfall, HandshakeProbe, run_top_module
from traffic import wire_cycles

SETTLE = 200
REGISTER_READ = 8


# release with other chains ahead

RELEASE_SIZE = 9216
RELEASE_GROUP_BASE = 20


@cocotb.test()
async def release_chains_ahead(dut):
    """Multicast packets of 72 cells, each to its own pair of ports, send their last copies
    at about the same time and their chains meet in the release path; the last cell is
    freed within the bound for one chain plus 7 cycles for each cell of the others."""
    env, _, _ = make_env(dut, seed=71, line_rate=False)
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
    await env.finish()


# hold-back of a port by the records of the others

HOLD_VICTIM = 0
HOLD_SIZE = 8
HOLD_PACKETS = 60
HOLD_BACKLOG = 120
HOLD_GROUP_BASE = 40


@cocotb.test()
async def record_holdback(dut):
    """A port sends a backlog of one-beat multicast copies of every class, once alone and
    once while every other port but one discards copies under flush, each discard ending
    in a record; the longest gap between the port's packets grows by at most
    3 x NUM_PORTS cycles."""
    env, _, _ = make_env(dut, seed=97, line_rate=False)
    env.watchdog(120000)
    await env.start()
    regs = env.regs
    num_ports = env.num_ports
    classes = range(env.num_classes)
    # the copies for the last port wait behind pause, so no copy that is sent or discarded
    # is the last of its packet and no chain is released during the runs
    spare = num_ports - 1
    others = [port for port in range(num_ports - 1) if port != HOLD_VICTIM]
    flush_mask = sum(1 << port for port in others)
    for port in range(num_ports - 1):
        await env.write_group(HOLD_GROUP_BASE + port, (1 << port) | (1 << spare))
    # spaced so that replication keeps the pending queue short
    spacing = num_ports + 4

    def pause(ports, value):
        for port in ports:
            for cls in classes:
                env.set_pause(port, cls, value)

    pause([spare, HOLD_VICTIM] + others, 1)
    probe = HandshakeProbe(env, HOLD_VICTIM, "tx")
    longest = {}
    for loaded in (False, True):
        start = env.cycle + 5
        packets = [env.make_multicast(HOLD_VICTIM, HOLD_GROUP_BASE + HOLD_VICTIM,
                                      size=HOLD_SIZE, tc=index % env.num_classes, start=start)
                   for index in range(HOLD_PACKETS)]
        discarded = [env.make_multicast(port, HOLD_GROUP_BASE + port, size=HOLD_SIZE,
                                        tc=index % env.num_classes,
                                        start=start + index * spacing)
                     for port in others if loaded for index in range(HOLD_BACKLOG)]
        for pkt in packets + discarded:
            env.send(pkt)
        await wait_for(env, accepted(packets + discarded), HOLD_BACKLOG * spacing + 4000,
                       "the backlog")
        await ClockCycles(dut.clk, SETTLE)

        probe.restart()
        began = env.cycle
        if loaded:
            await regs.write("FLUSH", flush_mask)
        pause([HOLD_VICTIM], 0)
        done_at = None
        while not all(pkt.delivered for pkt in packets) and env.cycle - began < 8000:
            if loaded and done_at is None and await regs.read("FLUSH_DONE") == flush_mask:
                done_at = env.cycle - began
            await ClockCycles(dut.clk, 4)
        sent_in = env.cycle - began
        gaps = probe.gaps
        longest[loaded] = max(gaps, default=0)
        env.log.info(f"{'beside discards' if loaded else 'alone'}: {len(gaps)} gaps, longest "
                     f"{longest[loaded]}, mean {sum(gaps) / max(1, len(gaps)):.1f}, backlog "
                     f"sent in {sent_in} cycles")

        if loaded:
            while done_at is None and env.cycle - began < 20000:
                if await regs.read("FLUSH_DONE") == flush_mask:
                    done_at = env.cycle - began
            env.log.info(f"the other ports' flush done {done_at} cycles after it began")
            if done_at is None:
                env.scoreboard.error("FLUSH_DONE never set for the discarding ports")
            count = await regs.read("DROP_COUNT", DROP_REASONS["DROP_FLUSH"])
            if count != len(discarded):
                env.scoreboard.error(f"DROP_FLUSH is {count}, {len(discarded)} copies "
                                     f"discarded")
            await regs.write("FLUSH", 0)
            await regs.write("IRQ_STATUS", IRQ_BITS["FLUSH_DONE"])
            for pkt in discarded:
                stray = [port for port, _, _ in pkt.delivered if port != spare]
                if stray:
                    env.scoreboard.error(f"a flushed copy of {pkt.key} left port {stray}")
        pause([spare], 0)
        await env.drain()
        pause([spare, HOLD_VICTIM], 1)
    probe.running = False
    pause([spare, HOLD_VICTIM] + others, 0)
    if longest[True] - longest[False] > 3 * num_ports:
        env.scoreboard.error(f"the longest gap grew from {longest[False]} to {longest[True]} "
                             f"cycles beside the other ports' records, above 3 x NUM_PORTS")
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


# short packets at line rate

SHORT_PORT = 1
SHORT_SIZE = 8
SHORT_PACKETS = 40
# the span of the backlog in the known shortfall, one packet in 6.4 cycles
SHORT_SPAN_SEEN = 250


@cocotb.test()
async def egress_short_packets(dut):
    """A port with a backlog of 8-byte packets in every class and i_tx_tready high sends
    them at no less than line rate, 20 bytes of preamble and gap included."""
    env, _, _ = make_env(dut, seed=101, line_rate=False)
    env.watchdog(40000)
    await env.start()
    classes = range(env.num_classes)
    for cls in classes:
        env.set_pause(SHORT_PORT, cls, 1)
    start = env.cycle + 5
    packets = [env.make_packet(0, SHORT_PORT, SHORT_SIZE, tc=index % env.num_classes,
                               start=start) for index in range(SHORT_PACKETS)]
    for pkt in packets:
        env.send(pkt)
    await wait_for(env, accepted(packets), 4000, "the backlog")
    await ClockCycles(dut.clk, SETTLE)
    for cls in classes:
        env.set_pause(SHORT_PORT, cls, 0)
    await wait_for(env, lambda: all(pkt.delivered for pkt in packets), 4000, "the backlog")
    ends = sorted(cycle for pkt in packets for _, cycle, _ in pkt.delivered)
    span = ends[-1] - ends[0]
    allowed = (len(ends) - 1) * wire_cycles(SHORT_SIZE)
    env.log.info(f"{len(ends)} packets of {SHORT_SIZE} bytes ended over {span} cycles, line "
                 f"rate allows {allowed:.0f}")
    slow = (f"{len(ends)} backlogged {SHORT_SIZE}-byte packets took {span} cycles, line rate "
            f"needs at most {allowed:.0f}")
    if span > SHORT_SPAN_SEEN:
        env.scoreboard.error(f"{slow}, and the known shortfall took {SHORT_SPAN_SEEN}")
    await env.drain()
    await env.check_drops()
    env.assert_clean()
    if span > allowed + 1:
        raise ExpectedShortfall(slow)


TESTS = ["release_chains_ahead", "record_holdback", "flush_held_by_tready",
         "egress_short_packets"]
SHORT_FAILURE = ("one-beat packets leave a backlogged port once in 6.4 cycles, below the "
                 "line rate of one in 3.8")
CASES = [pytest.param(name, marks=pytest.mark.xfail(reason=SHORT_FAILURE,
                                                    raises=ExpectedShortfall, strict=True))
         if name == "egress_short_packets" else name for name in TESTS]


@pytest.mark.parametrize("testcase", CASES)
def test_spec_egress_small(monkeypatch, testcase):
    run_top_module(monkeypatch, "test_spec_egress", "small", testcase)


@pytest.mark.slow
@pytest.mark.parametrize("testcase", CASES)
def test_spec_egress_full(monkeypatch, testcase):
    run_top_module(monkeypatch, "test_spec_egress", "full", testcase)
