"""Admission queue of tn_egr's release engine under a flood of answers with last set."""

import cocotb
import pytest

import tn_runner
from test_egr import PARAMS, start


@cocotb.test()
async def answer_flood(dut):
    """Every port flushes two-copy shared packets while long dropped chains hold the walkers
    and link reads are granted half the time. o_rel_ready holds i_rel back, but the answers
    with last set still come, and the admission queue must hold every chain they bring."""
    env = await start(dut, 29, 31000)
    env.lnk_grant_prob = 0.5
    n = env.num_ports
    for _ in range(400):
        env.add_chain(env.rng.choice([1, 2, 4, 8, 12]))
    for _ in range(60 * n):
        env.add_shared(env.rng.sample(range(n), 2), 64)
    env.flush = (1 << n) - 1
    fill_peak = 0
    for _ in range(30000):
        await cocotb.triggers.FallingEdge(dut.i_clk)
        env.step()
        fill_peak = max(fill_peak, int(dut.u_rel.queue_count_r.value))
        if not env.outstanding_work():
            break
    await env.run(100)
    env.check()
    env.check_updates()
    dut._log.info("%d chains in the admission queue at most", fill_peak)


QUEUE_OVERFLOW = ("the admission queue of tn_egr_rel overflows when answers with last set "
                  "arrive faster than the walkers load chains, because updates are gated only "
                  "by the answers owed")


@pytest.mark.xfail(reason=QUEUE_OVERFLOW, strict=False)
@pytest.mark.parametrize("size", sorted(PARAMS))
def test_egr_answer_flood(size):
    sources = [tn_runner.RTL / name for name in (
        "tn_pkg.sv", "tn_egr_port.sv", "tn_egr_rel_lane.sv", "tn_egr_rel.sv", "tn_egr.sv")]
    tn_runner.run("tn_egr", sources, "test_egr_flood", f"egr/{size}", parameters=PARAMS[size],
                  extra_args=["--public-params"], test_dirs=[tn_runner.ROOT / "dv" / "unit"],
                  test_name="answer_flood")
