import cocotb
import pytest
from cocotb.triggers import ClockCycles, RisingEdge

from regs import DROP_REASONS, address
from test_admission import make_env, program
from tn_env import record_result, run_top_module
from model.tn_model import Drop, Meta, PgCfg, QCfg

IRQ_INIT_DONE = 1 << 0
IRQ_FLUSH_DONE = 1 << 1
IRQ_HEADROOM_DROP = 1 << 2
IRQ_BITS = IRQ_INIT_DONE | IRQ_FLUSH_DONE | IRQ_HEADROOM_DROP

# values are read at a rising edge as they were before it. A write that completes at
# edge E changes the mask after E, o_irq follows one cycle later, and the first edge
# that reads the new level is E + 2.
IRQ_EDGES = 2

# flush of an idle port: four quiet cycles, FLUSH_DONE the cycle after, IRQ_STATUS at
# the end of that cycle and o_irq one cycle later, with one cycle of doubt on each of
# the last two steps
FLUSH_IRQ_EDGES = (2, 8)


async def timed_write(env, name, value, index=None, port=None, entry=None):
    """Drive an APB write by hand; return the edge count at which it completed."""
    dut = env.dut

    # the APB master ends its own transfer one edge after it returns
    await ClockCycles(dut.clk, 2)
    dut.apb_paddr.value = address(name, index, port, entry)
    dut.apb_pwrite.value = 1
    dut.apb_pwdata.value = value
    dut.apb_pstrb.value = 0xF
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    for _ in range(64):
        await RisingEdge(dut.clk)
        if int(dut.apb_pready.value):
            break
    else:
        raise AssertionError(f"APB write of {name} not answered in 64 cycles")
    error = int(dut.apb_pslverr.value)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_pstrb.value = 0
    if error:
        env.scoreboard.error(f"write of {name} answered with pslverr")


async def irq_edges(env, level, budget=64):
    """Edges until o_irq reads as level, counted from the edge that completed the last access."""
    for edge in range(1, budget + 1):
        await RisingEdge(env.dut.clk)
        if int(env.dut.irq.value) == level:
            return edge
    return None


async def expect_irq_after(env, level, expect, what, figures):
    edges = await irq_edges(env, level)
    figures[what] = edges
    if edges != expect:
        env.scoreboard.error(f"{what}: o_irq reached {level} after {edges} edges, "
                             f"expected {expect}")


async def expect_status(env, value, what):
    status = await env.regs.read("IRQ_STATUS")
    if status != value:
        env.scoreboard.error(f"{what}: IRQ_STATUS is {status:#x}, expected {value:#x}")


def irq_level(env):
    return int(env.dut.irq.value)


@cocotb.test()
async def irq_status_mask_clear(dut):
    """Each status bit from its own event, masking, write-one-to-clear and the o_irq level."""
    env, model, _ = make_env(dut, seed=41)
    env.watchdog(60000)
    await env.start()
    figures = {}
    regs = env.regs

    # INIT_DONE is pending after the sweep and stays silent while masked
    await expect_status(env, IRQ_INIT_DONE, "after initialization")
    if irq_level(env):
        env.scoreboard.error("o_irq high with IRQ_MASK clear")
    await regs.write("IRQ_MASK", 0xFFFFFFFF)
    mask = await regs.read("IRQ_MASK")
    if mask & IRQ_BITS != IRQ_BITS or mask >> 8:
        env.scoreboard.error(f"IRQ_MASK reads {mask:#x} after writing all ones")
    await regs.write("IRQ_MASK", 0)
    await ClockCycles(dut.clk, 4)

    await timed_write(env, "IRQ_MASK", IRQ_INIT_DONE)
    await expect_irq_after(env, 1, IRQ_EDGES, "unmask INIT_DONE", figures)
    await timed_write(env, "IRQ_STATUS", 0)
    await ClockCycles(dut.clk, 4)
    if not irq_level(env):
        env.scoreboard.error("a write of zero to IRQ_STATUS cleared INIT_DONE")
    await timed_write(env, "IRQ_MASK", 0)
    await expect_irq_after(env, 0, IRQ_EDGES, "mask INIT_DONE", figures)
    await timed_write(env, "IRQ_MASK", IRQ_INIT_DONE)
    await expect_irq_after(env, 1, IRQ_EDGES, "unmask INIT_DONE again", figures)
    await timed_write(env, "IRQ_STATUS", IRQ_INIT_DONE | 0xFFFFFFF8)
    await expect_irq_after(env, 0, IRQ_EDGES, "clear INIT_DONE", figures)
    await expect_status(env, 0, "after clearing INIT_DONE")

    # FLUSH_DONE of an idle port, first masked, then unmasked
    await timed_write(env, "FLUSH", 1 << 1)
    await ClockCycles(dut.clk, 40)
    await expect_status(env, IRQ_FLUSH_DONE, "flush of idle port 1 with the bit masked")
    done = await regs.read("FLUSH_DONE")
    if done != 1 << 1:
        env.scoreboard.error(f"FLUSH_DONE is {done:#x} for a flush of idle port 1")
    if irq_level(env):
        env.scoreboard.error("o_irq high for a masked FLUSH_DONE")
    await timed_write(env, "IRQ_MASK", IRQ_FLUSH_DONE)
    await expect_irq_after(env, 1, IRQ_EDGES, "unmask FLUSH_DONE", figures)

    # the status bit follows the rise of FLUSH_DONE, not its level
    await timed_write(env, "IRQ_STATUS", IRQ_FLUSH_DONE)
    await expect_irq_after(env, 0, IRQ_EDGES, "clear FLUSH_DONE", figures)
    await ClockCycles(dut.clk, 40)
    await expect_status(env, 0, "FLUSH_DONE still set after its status bit was cleared")
    await regs.write("FLUSH", 0)
    await ClockCycles(dut.clk, 4)
    done = await regs.read("FLUSH_DONE")
    if done:
        env.scoreboard.error(f"FLUSH_DONE is {done:#x} after FLUSH was cleared")

    # with the bit unmasked, the flush of another idle port raises o_irq
    await timed_write(env, "FLUSH", 1 << 2)
    edges = await irq_edges(env, 1)
    figures["flush write to o_irq"] = edges
    if edges is None or not FLUSH_IRQ_EDGES[0] <= edges <= FLUSH_IRQ_EDGES[1]:
        env.scoreboard.error(f"o_irq rose {edges} edges after the FLUSH write, expected "
                             f"{FLUSH_IRQ_EDGES[0]} to {FLUSH_IRQ_EDGES[1]}")
    await regs.write("FLUSH", 0)
    await regs.write("IRQ_STATUS", IRQ_FLUSH_DONE)
    await regs.write("IRQ_MASK", 0)

    # HEADROOM_DROP from a lossless group with no headroom behind a paused class
    lossless = 1
    pg = [PgCfg(min=4, alpha=7)] * env.num_classes
    pg[lossless] = PgCfg(lossless=True, min=4, headroom=0, xoff=4, xon=1, alpha=7)
    q = [QCfg()] * env.num_classes
    q[lossless] = QCfg(lossless=True)
    await program(env, model, pg_cfg=pg, q_cfg=q)
    await regs.write("IRQ_MASK", IRQ_HEADROOM_DROP)
    egress = 0
    env.set_pause(egress, lossless, 1)
    packets = []
    start = env.cycle + 10
    for index in range(10):
        pkt = env.make_packet(1, egress, 256, tc=lossless, pg=lossless, start=start)
        verdict = model.admit(1, Meta(dest=egress, tc=lossless, pg=lossless), 256, tag=pkt.key)
        if not verdict.admit:
            pkt.expect_drop = int(verdict.reason)
        packets.append(pkt)
        env.send(pkt)
        start += 300
    await ClockCycles(dut.clk, start - env.cycle + 300)
    expected = model.drop_count(Drop.HEADROOM)
    got = await regs.read("DROP_COUNT", DROP_REASONS["DROP_HEADROOM"])
    figures["headroom drops"] = got
    if not expected:
        env.scoreboard.error("the model predicts no headroom drop, so the case is void")
    if got != expected:
        env.scoreboard.error(f"DROP_COUNT[DROP_HEADROOM] is {got}, model {expected}")
    await expect_status(env, IRQ_HEADROOM_DROP, "after headroom drops")
    if not irq_level(env):
        env.scoreboard.error("o_irq low with HEADROOM_DROP pending and unmasked")
    await timed_write(env, "IRQ_STATUS", IRQ_HEADROOM_DROP)
    await expect_irq_after(env, 0, IRQ_EDGES, "clear HEADROOM_DROP", figures)

    env.set_pause(egress, lossless, 0)
    await env.drain()
    await env.check_drops()
    await env.check_idle_counters()
    await expect_status(env, 0, "at the end")
    if irq_level(env):
        env.scoreboard.error("o_irq high at the end")
    env.log.info(f"interrupt latencies in edges: {figures}")
    record_result(f"irq_{env.num_ports}ports", figures)
    env.assert_clean()


@pytest.mark.parametrize("build", ("small", "full"))
def test_irq(monkeypatch, build):
    run_top_module(monkeypatch, "test_irq", build, "irq_status_mask_clear")
