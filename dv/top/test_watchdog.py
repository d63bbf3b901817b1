import cocotb
import pytest
from cocotb.triggers import ClockCycles, RisingEdge

import traffic
from regs import DROP_REASONS, IRQ_BITS, WD_CTRL_DROP, WD_CTRL_ENABLE
from test_admission import make_env, program
from test_irq import timed_write
from tn_env import record_result, run_top_module
from model.tn_model import PgCfg, QCfg, watchdog_safe_length, watchdog_window

WATCHED = 3
NEIGHBOR_CLASS = 1
EGRESS = 0
NEIGHBOR_PORT = 1
SOURCE = 2
SIZE = 256

# the storm state is read through o_irq: IRQ_STATUS is set at the end of the cycle in
# which the state changes and o_irq follows one cycle later. The edge that reads a cycle
# comes one cycle after it. Counting from the edge that made the condition true, o_irq is
# read high between two and three edges after the state, and one more edge is allowed at
# the low end for the doubt on which cycle the condition starts in.
IRQ_AFTER_STATE = (1, 3)

WATCHDOG = DROP_REASONS["DROP_WATCHDOG"]
FLUSH = DROP_REASONS["DROP_FLUSH"]


def roomy_profile(num_classes):
    pg = [PgCfg(min=200, alpha=9)] * num_classes
    q = [QCfg(min=400, alpha=(9, 9, 9), desc_min=200, desc_alpha=9)] * num_classes
    return pg, q


async def configure_watchdog(env, cls, prescale, time_limit, recovery, drop, enable):
    regs = env.regs
    await regs.write("WD_PRESCALE", prescale)
    await regs.write("WD_TIME", time_limit, cls)
    await regs.write("WD_RECOVERY", recovery, cls)
    ctrl = (WD_CTRL_ENABLE if enable else 0) | (WD_CTRL_DROP if drop else 0)
    await regs.write("WD_CTRL", ctrl, cls)


def sweep_cycles(env):
    """Cycles that the watchdog's examination of one queue per cycle can add to a window."""
    return 2 * env.num_ports * env.num_classes


async def edges_until_irq(env, budget):
    for edge in range(1, budget + 1):
        await RisingEdge(env.dut.clk)
        if int(env.dut.irq.value):
            return edge
    return None


def check_window(env, what, edges, ticks, prescale, figures):
    first, last = watchdog_window(0, ticks, prescale, env.num_ports * env.num_classes)
    low, high = first + IRQ_AFTER_STATE[0], last + IRQ_AFTER_STATE[1]
    figures[what] = {"edges": edges, "low": low, "high": high}
    env.log.info(f"{what}: o_irq after {edges} edges, window {low} to {high}")
    if edges is None or not low <= edges <= high:
        env.scoreboard.error(f"{what}: o_irq rose after {edges} edges, outside {low} to {high}")


async def queue_packets(env, dest, cls, count, expect=0):
    """Packets from SOURCE into one queue; waits until they are all past ingress."""
    packets = []
    start = env.cycle + 5
    for index in range(count):
        pkt = env.make_packet(SOURCE, dest, SIZE, tc=cls, pg=cls,
                              start=start + index * 60)
        pkt.expect_drop = expect
        packets.append(pkt)
        env.send(pkt)
    while any(pkt.accept_cycle is None for pkt in packets):
        await ClockCycles(env.dut.clk, 16)
    await ClockCycles(env.dut.clk, 100)
    return packets


def neighbor_traffic(env, begin, length):
    """Traffic of another class on the watched port and of the watched class on another port."""
    for source, dest, cls in ((3, EGRESS, NEIGHBOR_CLASS), (1, NEIGHBOR_PORT, WATCHED)):
        for start, size in traffic.bernoulli_schedule(env.rng, begin, begin + length, 0.4,
                                                      traffic.SizeDist(mix=traffic.IMIX)):
            env.send(env.make_packet(source, dest, size, tc=cls, pg=cls, start=start))


async def wd_state(env, port, cls):
    return await env.regs.read("WD_STATE", port) >> cls & 1


async def expect_count(env, reason, value, what):
    got = await env.regs.read("DROP_COUNT", reason)
    if got != value:
        env.scoreboard.error(f"{what}: DROP_COUNT[{reason}] is {got}, expected {value}")


@cocotb.test()
async def watchdog_drop(dut):
    """A paused queue with packets trips the watchdog within the programmed time, is drained
    and counted, drops new packets, and is restored once pause has been low long enough."""
    env, model, _ = make_env(dut, seed=131)
    env.watchdog(200000)
    await env.start()
    pg, q = roomy_profile(env.num_classes)
    await program(env, model, pg_cfg=pg, q_cfg=q)
    prescale, time_limit, recovery = 99, 20, 5
    await configure_watchdog(env, WATCHED, prescale, time_limit, recovery, drop=True,
                             enable=False)
    await env.regs.commit()
    await env.regs.write("IRQ_MASK", IRQ_BITS["WD_STORM"])
    figures = {}

    neighbor_traffic(env, env.cycle + 10, 12000)
    env.set_pause(EGRESS, WATCHED, 1)
    queued = await queue_packets(env, EGRESS, WATCHED, 10, expect=WATCHDOG)
    if await env.regs.read("Q_DESC", port=EGRESS, entry=WATCHED) != len(queued):
        env.scoreboard.error("the paused queue does not hold its packets")

    # the commit that enables the class starts the condition
    await env.regs.write("WD_CTRL", WD_CTRL_ENABLE | WD_CTRL_DROP, WATCHED)
    await timed_write(env, "CTRL", 1)
    edges = await edges_until_irq(env, (time_limit + 2) * (prescale + 1) + sweep_cycles(env))
    check_window(env, "storm entry", edges, time_limit, prescale, figures)
    if not await wd_state(env, EGRESS, WATCHED):
        env.scoreboard.error("WD_STATE does not show the storm")
    if await env.regs.read("WD_STORM_COUNT") != 1:
        env.scoreboard.error("WD_STORM_COUNT is not 1 after one storm")

    # drained and counted, and new packets are dropped at admission
    await ClockCycles(dut.clk, 500)
    if await env.regs.read("Q_CELLS", port=EGRESS, entry=WATCHED):
        env.scoreboard.error("the stormed queue still holds cells")
    await expect_count(env, WATCHDOG, len(queued), "after the drain")
    late = await queue_packets(env, EGRESS, WATCHED, 5, expect=WATCHDOG)
    await expect_count(env, WATCHDOG, len(queued) + len(late), "after admission drops")
    drops = await env.regs.read("Q_DROP_COUNT", port=EGRESS, entry=WATCHED)
    if drops != len(queued) + len(late):
        env.scoreboard.error(f"Q_DROP_COUNT of the stormed queue is {drops}")

    # restore after the recovery time with pause low
    await env.regs.write("IRQ_STATUS", IRQ_BITS["WD_STORM"])
    await env.regs.write("IRQ_MASK", IRQ_BITS["WD_RESTORE"])
    await ClockCycles(dut.clk, 4)
    env.set_pause(EGRESS, WATCHED, 0)
    edges = await edges_until_irq(env, (recovery + 2) * (prescale + 1) + sweep_cycles(env))
    check_window(env, "restore", edges, recovery, prescale, figures)
    if await wd_state(env, EGRESS, WATCHED):
        env.scoreboard.error("WD_STATE still shows the storm after the restore")
    after = await queue_packets(env, EGRESS, WATCHED, 5)
    await env.regs.write("IRQ_STATUS", IRQ_BITS["WD_RESTORE"])

    await env.drain()
    for pkt in after:
        if not pkt.delivered:
            env.scoreboard.error(f"packet {pkt.key} sent after the restore never left")
    await env.check_drops()
    await env.check_idle_counters()
    record_result(f"watchdog_drop_{env.num_ports}ports", figures)
    env.assert_clean()


@cocotb.test()
async def watchdog_forward(dut):
    """In the forward action a stormed queue is sent although its class stays paused."""
    env, model, _ = make_env(dut, seed=137)
    env.watchdog(200000)
    await env.start()
    pg, q = roomy_profile(env.num_classes)
    await program(env, model, pg_cfg=pg, q_cfg=q)
    prescale, time_limit = 49, 10
    await configure_watchdog(env, WATCHED, prescale, time_limit, 0, drop=False, enable=False)
    await env.regs.commit()
    await env.regs.write("IRQ_MASK", IRQ_BITS["WD_STORM"])
    figures = {}

    neighbor_traffic(env, env.cycle + 10, 6000)
    env.set_pause(EGRESS, WATCHED, 1)
    queued = await queue_packets(env, EGRESS, WATCHED, 10)
    if any(pkt.delivered for pkt in queued):
        env.scoreboard.error("a packet of the paused class left before the storm")
    await env.regs.write("WD_CTRL", WD_CTRL_ENABLE, WATCHED)
    await timed_write(env, "CTRL", 1)
    edges = await edges_until_irq(env, (time_limit + 2) * (prescale + 1) + sweep_cycles(env))
    check_window(env, "storm entry", edges, time_limit, prescale, figures)
    await ClockCycles(dut.clk, 2000)
    sent = sum(1 for pkt in queued if pkt.delivered)
    figures["sent_while_paused"] = sent
    if sent != len(queued):
        env.scoreboard.error(f"{sent} of {len(queued)} packets left while forwarded")

    # recovery zero: the state ends at the queue's first examination with pause low
    await env.regs.write("IRQ_STATUS", IRQ_BITS["WD_STORM"])
    env.set_pause(EGRESS, WATCHED, 0)
    await ClockCycles(dut.clk, 8 + env.num_ports * env.num_classes)
    if await wd_state(env, EGRESS, WATCHED):
        env.scoreboard.error("the storm did not end with pause low and no recovery time")
    await env.drain()
    await env.check_drops()
    await env.check_idle_counters()
    record_result(f"watchdog_forward_{env.num_ports}ports", figures)
    env.assert_clean()


@cocotb.test()
async def watchdog_short_pause(dut):
    """Pauses that end before the time limit never enter a storm; a long one does."""
    env, model, _ = make_env(dut, seed=139)
    env.watchdog(200000)
    await env.start()
    pg, q = roomy_profile(env.num_classes)
    await program(env, model, pg_cfg=pg, q_cfg=q)
    prescale, time_limit = 49, 10
    await configure_watchdog(env, WATCHED, prescale, time_limit, 0, drop=True, enable=True)
    await env.regs.commit()
    safe = watchdog_safe_length(time_limit, prescale)

    # the condition starts when the first packet is queued, after pause rises
    for _ in range(5):
        env.set_pause(EGRESS, WATCHED, 1)
        paused = env.cycle
        await queue_packets(env, EGRESS, WATCHED, 3)
        await ClockCycles(dut.clk, max(0, paused + safe - 10 - env.cycle))
        env.set_pause(EGRESS, WATCHED, 0)
        await ClockCycles(dut.clk, 400)
    storms = await env.regs.read("WD_STORM_COUNT")
    if storms:
        env.scoreboard.error(f"{storms} storms from pauses shorter than the time limit")
    await expect_count(env, WATCHDOG, 0, "after short pauses")

    # a pause of three time limits enters the storm
    env.set_pause(EGRESS, WATCHED, 1)
    await queue_packets(env, EGRESS, WATCHED, 3, expect=WATCHDOG)
    await ClockCycles(dut.clk, 3 * time_limit * (prescale + 1))
    storms = await env.regs.read("WD_STORM_COUNT")
    if storms != 1:
        env.scoreboard.error(f"WD_STORM_COUNT is {storms} after a long pause")
    env.set_pause(EGRESS, WATCHED, 0)
    await env.drain()
    await env.check_drops()
    await env.check_idle_counters()
    record_result(f"watchdog_short_pause_{env.num_ports}ports",
                  {"safe_cycles": safe, "long_pause_storms": storms})
    env.assert_clean()


@cocotb.test()
async def watchdog_flush(dut):
    """A flush does not end a storm, a flushed port drops as DROP_FLUSH first, and the storm
    still drops after the flush until pause has cleared."""
    env, model, _ = make_env(dut, seed=149)
    env.watchdog(200000)
    await env.start()
    pg, q = roomy_profile(env.num_classes)
    await program(env, model, pg_cfg=pg, q_cfg=q)
    prescale, time_limit = 49, 10
    await configure_watchdog(env, WATCHED, prescale, time_limit, 0, drop=True, enable=True)
    await env.regs.commit()

    env.set_pause(EGRESS, WATCHED, 1)
    await queue_packets(env, EGRESS, WATCHED, 3, expect=WATCHDOG)
    await ClockCycles(dut.clk, 2 * time_limit * (prescale + 1))
    if not await wd_state(env, EGRESS, WATCHED):
        env.scoreboard.error("no storm after twice the time limit")

    await env.regs.write("FLUSH", 1 << EGRESS)
    for _ in range(200):
        if await env.regs.read("FLUSH_DONE") >> EGRESS & 1:
            break
    else:
        env.scoreboard.error("FLUSH_DONE not set")
    if not await wd_state(env, EGRESS, WATCHED):
        env.scoreboard.error("the flush ended the storm")
    await queue_packets(env, EGRESS, WATCHED, 2, expect=FLUSH)
    await queue_packets(env, EGRESS, NEIGHBOR_CLASS, 2, expect=FLUSH)
    await env.regs.write("FLUSH", 0)
    await ClockCycles(dut.clk, 20)
    if not await wd_state(env, EGRESS, WATCHED):
        env.scoreboard.error("the storm ended with the flush")
    await queue_packets(env, EGRESS, WATCHED, 2, expect=WATCHDOG)
    await expect_count(env, WATCHDOG, 5, "after the flush")
    await expect_count(env, FLUSH, 4, "after the flush")

    env.set_pause(EGRESS, WATCHED, 0)
    await ClockCycles(dut.clk, 20 + env.num_ports * env.num_classes)
    after = await queue_packets(env, EGRESS, WATCHED, 2)
    await env.drain()
    for pkt in after:
        if not pkt.delivered:
            env.scoreboard.error(f"packet {pkt.key} sent after the storm never left")
    await env.check_drops()
    await env.check_idle_counters()
    env.assert_clean()


WATCHDOG_TESTS = ("watchdog_drop", "watchdog_forward", "watchdog_short_pause",
                  "watchdog_flush")


@pytest.mark.parametrize("testcase", WATCHDOG_TESTS)
def test_watchdog(monkeypatch, testcase):
    run_top_module(monkeypatch, "test_watchdog", "small", testcase)


@pytest.mark.parametrize("testcase", WATCHDOG_TESTS)
def test_watchdog_full(monkeypatch, testcase):
    run_top_module(monkeypatch, "test_watchdog", "full", testcase)
