import cocotb
import pytest
from cocotb.triggers import ClockCycles, RisingEdge

import traffic
from regs import DROP_REASONS
from test_admission import (HEADROOM, LOSSLESS_CLASS, WIRE_AFTER_XOFF, await_egress,
                            lossless_profile, make_env, program)
from tn_env import record_result, run_top_module
from model.tn_model import GlbCfg, PgCfg, TnModel

# cells that a drop test can write past a full headroom before doom is seen: the doom
# check lags the charges by up to 12 cycles, under one 129-byte frame on the wire
DOOM_LAG_CELLS = 2


class LineRateSender:
    """A link partner that sends 129-byte lossless frames back to back at line rate and,
    once o_xoff rises, still sends every frame that ends within the formula's wire bytes."""

    def __init__(self, env, port, dest, stop_cycle, size=129, tc=LOSSLESS_CLASS,
                 wire_after_xoff=WIRE_AFTER_XOFF):
        self.env = env
        self.port = port
        self.tc = tc
        self.stops = 0
        self.wire = traffic.wire_cycles(size)
        self.grace = wire_after_xoff / traffic.LINE_BYTES_PER_CYCLE
        begin = env.cycle + 10
        start = float(begin)
        while start < stop_cycle:
            env.send(env.make_packet(port, dest, size, tc=tc, pg=tc, start=int(start)))
            start += self.wire

    async def run(self):
        env = self.env
        queue = env.schedule[self.port]
        while queue:
            await RisingEdge(env.dut.clk)
            edges = env.xoff_history(self.port, self.tc)
            if not edges or not edges[-1][3]:
                continue
            if env.cycle + self.wire > edges[-1][0] + self.grace:
                self.stops += 1
                queue.clear()


async def episode(env, headroom, senders=1):
    """One XOFF episode into a class paused for the whole run; returns the headroom cells
    used when the senders have stopped and the lossless packets dropped."""
    params = env.params
    model = TnModel(num_ports=params["NUM_PORTS"], num_cells=params["NUM_CELLS"],
                    num_classes=params["NUM_CLASSES"])
    pg, q = lossless_profile(env.num_classes)
    pg[LOSSLESS_CLASS] = PgCfg(lossless=True, min=16, headroom=headroom, xoff=64, xon=16,
                               alpha=6)
    await program(env, model, pg_cfg=pg, q_cfg=q, glb=GlbCfg(shared_size=1024))
    egress = 0
    env.set_pause(egress, LOSSLESS_CLASS, 1)
    grace = int(WIRE_AFTER_XOFF / traffic.LINE_BYTES_PER_CYCLE)
    workers = [LineRateSender(env, port, egress, env.cycle + 3000 + grace)
               for port in range(1, 1 + senders)]
    tasks = [cocotb.start_soon(worker.run()) for worker in workers]
    for task in tasks:
        await task
    while env.feeding():
        await ClockCycles(env.dut.clk, 16)
    await ClockCycles(env.dut.clk, 100)
    used = await env.regs.read("HEADROOM_USED")
    if not all(worker.stops for worker in workers):
        env.scoreboard.error(f"headroom {headroom}: a sender never saw o_xoff")

    env.set_pause(egress, LOSSLESS_CLASS, 0)
    await await_egress(env)
    await env.drain()
    drops = await env.regs.read("DROP_COUNT", DROP_REASONS["DROP_HEADROOM"])
    lost = [pkt for pkt, _ in env.scoreboard.missing() if pkt.tc == LOSSLESS_CLASS]
    if len(lost) != drops:
        env.scoreboard.error(f"headroom {headroom}: {len(lost)} lossless packets lost, "
                             f"DROP_HEADROOM is {drops}")
    for pkt in lost:
        pkt.expect_drop = DROP_REASONS["DROP_HEADROOM"]
    await env.check_drops()
    await env.check_idle_counters()
    status = await env.regs.read("IRQ_STATUS")
    if bool(drops) != bool(status & 4):
        env.scoreboard.error(f"headroom {headroom}: IRQ_STATUS {status:#x} with {drops} "
                             f"headroom drops")
    env.log.info(f"headroom {headroom}: {used} cells used at the end of the episode, "
                 f"{drops} headroom drops")
    return used, drops


@cocotb.test()
async def headroom_tightness(dut):
    """One lossless sender of 129-byte frames into a class paused throughout: the cells that
    reach headroom, no drop at the formula, and drops once headroom is below the use."""
    env, _, _ = make_env(dut, seed=31)
    env.watchdog(200000)
    await env.start()

    # a headroom too large to run out shows the worst use of this sender
    used, drops = await episode(env, 2 * HEADROOM)
    if drops:
        env.scoreboard.error(f"{drops} drops with twice the formula's headroom")
    results = {"formula": HEADROOM, "used": used}

    for label, headroom in (("at_formula", HEADROOM), ("formula_minus_1", HEADROOM - 1),
                            ("below_use", used - DOOM_LAG_CELLS - 1)):
        await env.reset()
        env.scoreboard.clear()
        _, drops = await episode(env, headroom)
        results[label] = {"headroom": headroom, "drops": drops}
    if results["at_formula"]["drops"]:
        env.scoreboard.error(f"{results['at_formula']['drops']} drops at the formula's headroom")
    if not results["below_use"]["drops"]:
        env.scoreboard.error(f"no drop with headroom {results['below_use']['headroom']}, below "
                             f"the {used} cells used with a large headroom")
    results["slack_cells"] = HEADROOM - used
    env.log.info(f"headroom formula {HEADROOM} cells, worst use {used}, at formula - 1: "
                 f"{results['formula_minus_1']['drops']} drops")
    record_result(f"headroom_tightness_{env.num_ports}ports", results)
    env.assert_clean()


@pytest.mark.parametrize("build", ("small", "full"))
def test_headroom_tightness(monkeypatch, build):
    run_top_module(monkeypatch, "test_headroom", build, "headroom_tightness")
