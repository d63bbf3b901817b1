"""Admission queue of tn_egr's release engine under a flood of answers with last set."""

import cocotb
import pytest
from cocotb.triggers import FallingEdge

import tn_runner
from test_egr import (PARAMS, READY_LIMIT, AdmissionOrder, RecordWaits, record_bound, start,
                      withheld_bound)


@cocotb.test()
async def answer_flood(dut):
    """Every port flushes two-copy shared packets while long dropped chains hold the walkers
    and link reads are granted half the time. o_rel_ready holds i_rel back, and the room for
    updates holds back the answers with last set, so the admission queue holds every chain.
    The queue count, the answers owed and o_rel_ready follow the testbench's own counts in
    every cycle, room is withheld only behind more than READY_LIMIT queued chains, and no
    record waits more than NUM_PORTS - 1 cycles with room. Neither the runs of cycles without
    room nor the wait of any record counted in every cycle exceeds the specification's bound."""
    env = await start(dut, 29, 31000)
    env.lnk_grant_prob = 0.5
    n = env.num_ports
    for _ in range(400):
        env.add_chain(env.rng.choice([1, 2, 4, 8, 12]))
    for _ in range(60 * n):
        env.add_shared(env.rng.sample(range(n), 2), 64)
    env.flush = (1 << n) - 1
    order = AdmissionOrder(dut)
    records = RecordWaits(dut, n)
    mismatches = []
    compared = 0
    for _ in range(30000):
        await FallingEdge(dut.i_clk)
        order.sample(env.cycle)
        owed = env.owed()

        # registers against the testbench's counts, from the first edge out of reset, before
        # which o_rel_ready still shows its reset value
        if env.cycle:
            seen = (int(dut.u_rel.queue_count_r.value), int(dut.u_rel.owed_r.value),
                    int(dut.o_rel_ready.value))
            expected = (order.queued, owed, int(order.queued + owed <= READY_LIMIT))
            if seen != expected and len(mismatches) < 20:
                mismatches.append(f"cycle {env.cycle}: queue_count_r, owed_r and o_rel_ready "
                                  f"are {seen}, the testbench counts give {expected}")
            compared += 1

        env.step()
        records.sample(env.cycle, order.queued, owed)
        if not env.outstanding_work():
            break
    await env.run(100)
    env.check()
    env.check_updates()
    dut._log.info("%d cycles compared, %d chains in the admission queue at most", compared,
                  order.fill_peak)
    dut._log.info("%d chains loaded in order, room withheld in %d cycles (%d in a row, bound "
                  "%d), longest record wait %d cycles with room and %d in all (bound %d)",
                  order.loaded, records.withheld, records.withheld_longest, withheld_bound(n),
                  records.longest, records.longest_all, record_bound(n))
    assert not mismatches, "\n".join(mismatches)
    assert not order.expected, f"{len(order.expected)} chains never loaded"
    assert not records.errors, "\n".join(records.errors)
    assert records.longest <= n - 1, f"a record waited {records.longest} cycles with room"
    assert records.withheld_longest <= withheld_bound(n), (
        f"room withheld for {records.withheld_longest} cycles in a row")
    assert records.longest_all <= record_bound(n), (
        f"a record waited {records.longest_all} cycles in all")
    assert records.withheld > 0, "room was never withheld, so the flood did not reach the limit"
    assert records.held_withheld > 0, "no record was held while room was withheld"


@pytest.mark.parametrize("size", sorted(PARAMS))
def test_egr_answer_flood(size):
    sources = [tn_runner.RTL / name for name in (
        "tn_pkg.sv", "tn_egr_port.sv", "tn_egr_rel_lane.sv", "tn_egr_rel.sv", "tn_egr.sv")]
    tn_runner.run("tn_egr", sources, "test_egr_flood", f"egr/{size}", parameters=PARAMS[size],
                  extra_args=["--public-params"], test_dirs=[tn_runner.ROOT / "dv" / "unit"],
                  test_name="answer_flood")
