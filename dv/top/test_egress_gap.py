import cocotb
import pytest
from cocotb.triggers import ClockCycles, RisingEdge

import traffic
from traffic import BUS_BYTES
from tn_env import Env, record_result, run_top_module

# sizes whose last cell holds one byte, so that every packet past two cells needs reads
# while it is being sent, and one size that fills its cells
GAP_SIZES = (257, 385, 1025, 9216)
PACKETS_PER_PORT = 24
JUMBO_PACKETS_PER_PORT = 4
ROUNDS = 3


def pause_all(env, value):
    for port in range(env.num_ports):
        for cls in range(env.num_classes):
            env.set_pause(port, cls, value)


class EgressRate:
    """Beats sent per egress port while every port has packets, from one release."""

    def __init__(self, env):
        self.env = env
        self.beats = [0] * env.num_ports
        self.cycles = 0
        self.running = False
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            if not self.running:
                continue
            self.cycles += 1
            fire = int(dut.tx_tvalid_all.value) & int(dut.tx_tready_all.value)
            for port in range(self.env.num_ports):
                self.beats[port] += fire >> port & 1


async def release_round(env, rate, shift, size, count):
    """Fill every port's queue with one size behind a pause, then release all ports at once."""
    pause_all(env, 1)
    begin = env.cycle + 10
    for port in range(env.num_ports):
        dest = (port + shift) % env.num_ports
        for index in range(count):
            env.send(env.make_packet(port, dest, size, tc=0, pg=0, start=begin))
    while env.feeding():
        await ClockCycles(env.dut.clk, 16)
    await ClockCycles(env.dut.clk, 100)

    # measure while every port still has a packet queued
    rate.beats = [0] * env.num_ports
    rate.cycles = 0
    rate.running = True
    pause_all(env, 0)
    beats_per_packet = -(-size // BUS_BYTES)
    await ClockCycles(env.dut.clk, beats_per_packet * (count - 1))
    rate.running = False
    await env.drain()
    return min(rate.beats) / rate.cycles


@cocotb.test()
async def synchronized_release(dut):
    """Every egress port reads at the full bus rate from the same cycle, with one packet size
    on every port, so that the ports contend for the same banks together."""
    env = Env(dut, seed=61, line_rate=False)
    env.watchdog(400000)
    await env.start()
    rate = EgressRate(env)
    figures = {}
    for size in GAP_SIZES:
        count = JUMBO_PACKETS_PER_PORT if size > 2048 else PACKETS_PER_PORT
        worst = 1.0
        for shift in range(ROUNDS):
            worst = min(worst, await release_round(env, rate, shift + 1, size, count))
        figures[str(size)] = worst
        env.log.info(f"{size}-byte packets: slowest port sent {worst:.4f} beats per cycle")
    await env.check_drops()
    await env.check_idle_counters()
    record_result(f"egress_gap_release_{env.num_ports}ports", figures)
    env.assert_clean()


@cocotb.test()
async def bus_rate_permutation(dut):
    """Every port sends to another at the full bus rate with the egress never stalled, with
    sizes that end one byte into a cell and jumbo frames mixed in."""
    env = Env(dut, seed=67, line_rate=False)
    env.watchdog(200000)
    await env.start()
    sizes = traffic.SizeDist(mix=((257, 4), (385, 4), (1025, 2), (9216, 1)))
    begin = env.cycle + 10
    length = 12000
    count = 0
    for port in range(env.num_ports):
        dest = (port + 1) % env.num_ports
        for start, size in traffic.bernoulli_schedule(env.rng, begin, begin + length, 1.0,
                                                      sizes, line_rate=False):
            env.send(env.make_packet(port, dest, size, tc=0, pg=0, start=start))
            count += 1
    env.open_window(begin + 2000, length - 2000)
    await ClockCycles(dut.clk, length + 10)
    await env.drain()
    await env.check_drops()
    await env.check_idle_counters()
    window = length - 2000
    per_port = [env.tx_window_bytes[port] / (window * BUS_BYTES) for port in range(env.num_ports)]
    env.log.info(f"{count} packets, egress bytes per bus cycle in the window: "
                 f"min {min(per_port):.4f}")
    record_result(f"egress_gap_permutation_{env.num_ports}ports",
                  {"packets": count, "egress_bus_utilization": per_port})
    env.assert_clean()


# make test runs the synchronized release at 16 ports, where the most ports meet on one
# bank, and make measure the permutation
@pytest.mark.parametrize("testcase,build", [
    ("synchronized_release", "small"),
    ("synchronized_release", "full"),
    ("bus_rate_permutation", "small"),
    pytest.param("bus_rate_permutation", "full", marks=pytest.mark.measure),
], ids=lambda value: value)
def test_egress_gap(monkeypatch, build, testcase):
    run_top_module(monkeypatch, "test_egress_gap", build, testcase)
