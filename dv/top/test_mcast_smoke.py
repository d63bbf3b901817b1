"""Multicast packets through tn_top: a broadcast group, one copy per port."""

import sys
from pathlib import Path

import cocotb
import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import traffic  # noqa: E402
from tn_env import Env, run_top_module  # noqa: E402

GROUP = 5
SIZES = (100, 300)


@cocotb.test()
async def broadcast(dut):
    """A 1-cell and a 3-cell packet to a group of every port arrive once at each port."""
    env = Env(dut, seed=21)
    env.watchdog(40000)
    await env.start()
    every_port = (1 << env.num_ports) - 1
    await env.regs.write_group(GROUP, every_port)
    ports = await env.regs.read_group(GROUP)
    assert ports == every_port, f"group {GROUP} reads back {ports:#x}, written {every_port:#x}"

    start = env.cycle + 10
    sent = []
    for size in SIZES:
        pkt = env.make_multicast(1, GROUP, range(env.num_ports), size, start=start)
        pkt.expect_drop = 0
        env.send(pkt)
        sent.append(pkt)
        start += int(traffic.wire_cycles(size)) + 4
    await env.finish()

    for pkt in sent:
        ports = sorted(port for port, _, _ in pkt.delivered)
        assert ports == list(range(env.num_ports)), \
            f"{pkt.size}-byte packet left on ports {ports}"
    free = await env.regs.read("FREE_COUNT")
    assert free == env.num_cells, f"FREE_COUNT is {free}, expected {env.num_cells}"


@pytest.mark.parametrize("build", ("small", "full"))
def test_mcast_smoke(monkeypatch, build):
    run_top_module(monkeypatch, "test_mcast_smoke", build, "broadcast")
