"""Top-level unicast tests of tn_top through the tn_tb wrapper."""

import fcntl
import json
import os
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ClockCycles, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import traffic  # noqa: E402
from regs import DROP_REASONS, default_shared_size  # noqa: E402
from tn_env import FULL, SMALL, Env, ExpectedShortfall  # noqa: E402
from traffic import SizeDist  # noqa: E402

SMOKE_SIZES = (1, 2, 3, 4, 5, 6, 7, 8, 64, 65, 127, 128, 129, 1518, 9216)
UNIFORM_SIZES = (64, 65, 128, 129, 256, 1518, 9216, "mix")
WARMUP = 2000
WINDOW = 20000
# make test runs the random mix over a shorter window, make measure over the full one
TEST_WINDOW = 8000
TARGET = 0.995
ID_VALUE = 0x544E0100
READ_WAIT_STATES = 2


async def apb_first_cycle_read(env, address):
    """Drive an APB read by hand from the current cycle; return (data, error, wait states)."""
    dut = env.dut
    dut.apb_paddr.value = address
    dut.apb_pwrite.value = 0
    dut.apb_pstrb.value = 0
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    waits = 0
    while True:
        await RisingEdge(dut.clk)
        if int(dut.apb_pready.value):
            break
        waits += 1
        if waits > 64:
            raise AssertionError(f"APB read of {address:#06x} not answered in 64 cycles")
    data = int(dut.apb_prdata.value)
    error = int(dut.apb_pslverr.value)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    return data, error, waits


def record_result(name, figures):
    """Merge figures into results.json beside the build folders of these tests."""
    # the runner starts the simulator in this test's own build folder, and
    # several simulators may write at once, so hold a lock
    path = Path.cwd().parent / "results.json"
    with open(path.with_suffix(".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        results = json.loads(path.read_text()) if path.exists() else {}
        results[name] = figures
        path.write_text(json.dumps(results, indent=2, sort_keys=True) + "\n")


@cocotb.test()
async def smoke(dut):
    """Every size and last-beat tkeep pattern, bad packets in traffic, a bus-rate burst."""
    env = Env(dut, seed=11)
    env.watchdog(60000)
    await env.start()
    last = env.num_ports - 1

    # one packet of each size, one port to another
    start = env.cycle + 10
    for size in SMOKE_SIZES:
        pkt = env.make_packet(0, 1, size, start=start)
        env.send(pkt)
        start += int(traffic.wire_cycles(size)) + 4
    await env.drain()

    # oversize and errored packets among good ones on other ports
    start = env.cycle + 10
    pattern = [(64, False, False), (9217, False, False), (129, False, False),
               (300, True, False), (1518, False, False), (9300, False, False),
               (65, True, False), (64, False, True), (64, False, False), (9216, True, False),
               (128, False, False), (9217, True, False), (256, False, False)]
    for port in range(1, env.num_ports):
        begin = start
        for size, error, bad_dest in pattern:
            dest = last if port != last else 0
            if bad_dest:
                dest = env.num_ports
            env.send(env.make_packet(port, dest, size, tc=port % env.num_classes,
                                     error=error, start=begin))
            begin += int(traffic.wire_cycles(size)) + 2

        # multicast to a group never written is dropped whole
        group = env.rng.randrange(env.params["NUM_GROUPS"])
        copies = traffic.bernoulli_copy_set(env.rng, env.num_ports, 0.5)
        env.send(env.make_multicast(port, group, copies, 200, start=begin))
        begin += int(traffic.wire_cycles(200)) + 2
        copies = traffic.constant_fanout_copy_set(env.rng, env.num_ports, 2)
        env.send(env.make_multicast(port, group, copies, 64, start=begin))
    await env.drain()

    # a burst at the full bus rate on every port is absorbed through tready
    env.line_rate = False
    start = env.cycle + 10
    env.send_uniform(start, start + 1500, 1.0, SizeDist(mix=((64, 1), (129, 1))),
                     classes=tuple(range(env.num_classes)))
    await env.finish(allow_congestion=True)


async def run_uniform(dut, size, mesh=False):
    """Arrivals at load 1 on every port, one size or a mix; return the figures.

    Destinations are drawn uniformly and independently, or with mesh set follow the fully
    meshed rotation of Env.send_mesh.
    """
    name = "uniform_mesh" if mesh else "uniform"
    env = Env(dut, seed=(200 if mesh else 100) + (size if isinstance(size, int) else 0))
    env.watchdog(WARMUP + WINDOW + 60000)
    await env.start()
    window = WINDOW if os.environ.get("TN_MEASURE") == "1" else TEST_WINDOW
    sizes = SizeDist(mix=traffic.RANDOM_MIX) if size == "mix" else SizeDist(fixed=size)
    start = env.cycle + 10
    stop = start + WARMUP + window
    classes = tuple(range(env.num_classes))
    if mesh:
        count = env.send_mesh(start, stop, sizes, classes=classes)
    else:
        count = env.send_uniform(start, stop, 1.0, sizes, classes=classes)
    env.open_window(start + WARMUP, window)
    env.log.info("%s %s: %d packets over %d ports", name, size, count, env.num_ports)
    await ClockCycles(dut.clk, stop - env.cycle + 1)
    await env.drain()
    await env.check_drops()
    await env.check_idle_counters()

    # every byte taken at ingress has left
    if mesh:
        sent = env.scoreboard.sent.values()
        taken = sum(pkt.size for pkt in sent if pkt.accept_cycle is not None)
        left = sum(pkt.size * len(pkt.delivered) for pkt in sent)
        if left != taken:
            env.scoreboard.error(f"{taken} bytes taken at ingress, {left} left egress after "
                                 f"drain")

    figures = env.throughput()
    figures["ports"] = env.num_ports
    figures["packets"] = count
    dut._log.info(f"throughput {name} size={size} ports={env.num_ports}: delivered/ideal "
                  f"{figures['ratio']:.4f} (delivered {figures['delivered_bytes']} B, ideal "
                  f"{figures['ideal_bytes']} B, offered {figures['offered_bytes']} B, "
                  f"{figures['offered_gbps_per_port']:.2f} Gb/s per port, "
                  f"window {window} cycles)")
    dut._log.info(f"throughput {name} size={size} ports={env.num_ports}: delivered/offered "
                  f"{figures['delivered_over_offered']:.4f}, ideal/offered "
                  f"{figures['ideal_over_offered']:.4f}, offered {figures['offered_bytes']} B "
                  f"by the sources' schedules, taken {figures['taken_bytes']} B at ingress "
                  f"(taken/offered {figures['taken_over_offered']:.4f}), "
                  f"{figures['ingress_stalls']} port-cycles with a beat presented and not taken")
    return env, figures


def assert_offered(figures):
    """Fail on the requirement's quotient, with ExpectedShortfall where the design still
    delivers TARGET of the ideal switch fed the same arrivals, the shortfall of the traffic
    that the expected-failure marks document. Called after every other check."""
    offered = figures["delivered_over_offered"]
    if offered >= TARGET:
        return
    message = (f"delivered/offered {offered:.4f} is below {TARGET} (ideal/offered "
               f"{figures['ideal_over_offered']:.4f}, delivered/ideal {figures['ratio']:.4f})")
    assert figures["ratio"] >= TARGET, message
    raise ExpectedShortfall(message)


@cocotb.test()
@cocotb.parametrize(size=UNIFORM_SIZES)
async def uniform(dut, size):
    """Delivered bytes against an ideal output-queued switch fed the same arrivals."""
    env, figures = await run_uniform(dut, size)
    record_result(f"uniform_{size}_{env.num_ports}ports", figures)
    env.assert_clean()
    assert figures["ratio"] >= TARGET, (
        f"delivered/ideal {figures['ratio']:.4f} is below {TARGET}")


@cocotb.test()
@cocotb.parametrize(size=UNIFORM_SIZES)
async def uniform_offered(dut, size):
    """Delivered bytes against the bytes the sources offer, the quotient of the requirement."""
    env, figures = await run_uniform(dut, size)
    record_result(f"uniform_offered_{size}_{env.num_ports}ports", figures)
    env.assert_clean()
    assert_offered(figures)


@cocotb.test()
@cocotb.parametrize(size=UNIFORM_SIZES)
async def uniform_mesh(dut, size):
    """Fully meshed unicast at line rate, delivered bytes against the bytes offered.

    Every port sends back to back at 25GbE line rate. Port p sends its packet number k
    (from 0) to port (p + 1 + k mod (P - 1)) mod P, with P ports, so in each turn the
    ports send to distinct outputs and over a turn every port sends once to every other.
    """
    env, figures = await run_uniform(dut, size, mesh=True)
    record_result(f"uniform_mesh_{size}_{env.num_ports}ports", figures)
    env.assert_clean()
    assert_offered(figures)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset under traffic, accesses right after reset and after initialization, then traffic."""
    env = Env(dut, seed=23)
    env.watchdog(80000)
    await env.start()
    classes = tuple(range(env.num_classes))
    sizes = SizeDist(mix=traffic.RANDOM_MIX)

    # a register that must return to its reset value
    default_shared = default_shared_size(env.num_ports, env.num_cells, env.num_classes)
    await env.regs.write("SHARED_SIZE", default_shared - 8)

    start = env.cycle + 10
    env.send_uniform(start, start + 6000, 0.8, sizes, classes=classes)
    await ClockCycles(dut.clk, 3000 + env.rng.randrange(500))
    assert env.scoreboard.delivered or env.last_rx_cycle, "no traffic moved before the reset"

    # reset, then an ID read and an ingress packet presented in the first cycle after it
    from test_reset import apb_timed, present_access

    early = env.make_packet(0, 1, 64, start=0)

    def release():
        present_access(dut, 0x0000)
        env.launch(early)

    await env.reset(cycles=6, wait_init=False, on_release=release)
    data, error, waits = await apb_timed(env, 0x0000, presented=True)
    if error or data != ID_VALUE or waits != READ_WAIT_STATES:
        env.scoreboard.error(f"ID read in the first cycle after reset gave {data:#010x}, "
                             f"pslverr {error}, {waits} wait states")

    env.log.info(f"reset released in cycle {env.release_cycle}")

    # o_irq marks the end of initialization once INIT_DONE is unmasked
    await env.regs.write("IRQ_MASK", 1)
    init_cycle = None
    for _ in range(40000):
        await RisingEdge(dut.clk)
        if int(dut.irq.value):
            init_cycle = env.cycle
            break
    assert init_cycle is not None, "o_irq never rose for INIT_DONE after reset"
    sweep = init_cycle - 1 - env.release_cycle
    if sweep > env.num_cells // 8 + 64:
        env.scoreboard.error(f"initialization took {sweep} cycles, more than "
                             f"NUM_CELLS / 8 + 64 = {env.num_cells // 8 + 64}")
    # IRQ_STATUS follows STATUS.INIT_DONE, so allow two cycles between them and o_irq
    for what, first in (("beat", env.first_rx_accept), ("metadata word", env.first_meta_accept)):
        if first is not None and first < init_cycle - 2:
            env.scoreboard.error(f"ingress took a {what} in cycle {first}, before "
                                 f"initialization ended (o_irq in cycle {init_cycle})")

    env.log.info(f"o_irq rose in cycle {init_cycle}")

    # and again in the first cycle after initialization ends
    late = env.make_packet(1, 0, 128, start=0)
    env.launch(late)
    data, error, _ = await apb_first_cycle_read(env, 0x0000)
    if error or data != ID_VALUE:
        env.scoreboard.error(f"ID read right after initialization gave {data:#010x}, "
                             f"pslverr {error}")
    if not await env.regs.read("STATUS") & 1:
        env.scoreboard.error("STATUS.INIT_DONE is clear although INIT_DONE raised o_irq")
    await env.regs.write("IRQ_STATUS", 1)
    await env.regs.write("IRQ_MASK", 0)
    shared = await env.regs.read("SHARED_SIZE")
    if shared != default_shared:
        env.scoreboard.error(f"SHARED_SIZE reads {shared} after reset, expected {default_shared}")

    # traffic again, with every check
    start = env.cycle + 10
    env.send_uniform(start, start + 5000, 0.8, sizes, classes=classes)
    await env.finish()
    for pkt in (early, late):
        if not pkt.delivered:
            env.scoreboard.error(f"packet {pkt.key} sent at reset release never left")
    env.assert_clean()


@cocotb.test()
async def random_backpressure(dut):
    """Random sizes, classes and destinations, errored and oversize packets, egress backpressure."""
    env = Env(dut, seed=37)
    env.watchdog(120000)
    await env.start()
    env.backpressure = 0.3
    mix = SizeDist(mix=((1, 1), (7, 1), (64, 10), (65, 4), (129, 6), (200, 4), (576, 4),
                        (1518, 4), (9216, 1), (9217, 1), (9300, 1)))
    start = env.cycle + 10
    env.send_uniform(start, start + 20000, 0.7, mix, classes=tuple(range(env.num_classes)),
                     error_rate=0.05)
    await env.finish(allow_congestion=True)
    dropped = sum(1 for pkt in env.scoreboard.sent.values()
                  if pkt.expect_drop == DROP_REASONS["DROP_OVERSIZE"])
    assert dropped, "the mix sent no oversize packet"


# pytest entry points; every top-level test of one parameter set shares one build

BUILDS = {"small": SMALL, "full": FULL}


def run_top(testcase, build, label=None):
    sys.path.insert(0, str(HERE.parent))
    from tn_env import run_top_test

    run_top_test(os.environ.__setitem__, "test_top", build, testcase, f"top_{label or testcase}")


@pytest.mark.parametrize("build", BUILDS)
def test_smoke(build):
    run_top("smoke", build)


# one simulator per size, so that xdist runs them side by side; make test keeps the random
# mix over the short window at both sizes, make measure runs every size over the full window
UNIFORM_PARAMS = ([pytest.param("mix", id="mix-short")]
                  + [pytest.param(size, marks=pytest.mark.measure) for size in UNIFORM_SIZES])


@pytest.mark.parametrize("size", UNIFORM_PARAMS)
def test_uniform_small(size):
    run_top(f"uniform/size={size}", "small", label=f"uniform_{size}_small")


@pytest.mark.parametrize("size", UNIFORM_PARAMS)
def test_uniform_full(size):
    run_top(f"uniform/size={size}", "full", label=f"uniform_{size}")


# delivered over offered bytes is below the target at every size, and an ideal output-queued
# switch fed the same arrivals falls short by as much, because at load 1 with uniform
# destinations the output backlogs grow through the window
OFFERED_SHORTFALL = {
    (16, "mix-short"): (0.8061, 0.8073),
    (16, 64): (0.9878, 0.9878),
    (16, 65): (0.9874, 0.9874),
    (16, 128): (0.9847, 0.9847),
    (16, 129): (0.9786, 0.9786),
    (16, 256): (0.9772, 0.9771),
    (16, 1518): (0.9258, 0.9259),
    (16, 9216): (0.8459, 0.8464),
    (16, "mix"): (0.8895, 0.8903),
}

# with the random mix each port draws its own sizes, so the ports drift apart in their
# rotation and an output is oversubscribed at times, and the ideal switch falls short as well
MESH_SHORTFALL = {
    (4, "mix-short"): (0.9054, 0.9055),
    (16, "mix-short"): (0.8964, 0.8966),
    (16, "mix"): (0.9036, 0.9037),
}


def shortfall_param(param, ports, shortfall):
    """Mark a case as an expected failure where its figures fell short.

    The mark accepts ExpectedShortfall alone, which the test raises only after every other
    check of the run passed, so a crash, a time-out, a scoreboard error or a pass fails.
    """
    size = param.values[0]
    key = param.id or size
    if (ports, key) not in shortfall:
        return param
    window = TEST_WINDOW if key == "mix-short" else WINDOW
    delivered, ideal = shortfall[ports, key]
    reason = (f"delivered/offered {delivered:.4f} at {ports} ports, size {key}, {window}-cycle "
              f"window, where the ideal switch on the same arrivals reaches {ideal:.4f}")
    mark = pytest.mark.xfail(reason=reason, raises=ExpectedShortfall, strict=True)
    return pytest.param(size, id=param.id, marks=[*param.marks, mark])


# the requirement's quotient, delivered over offered bytes, at its 16 ports
OFFERED_PARAMS = [shortfall_param(param, 16, OFFERED_SHORTFALL) for param in UNIFORM_PARAMS]


@pytest.mark.parametrize("size", OFFERED_PARAMS)
def test_uniform_offered_full(size):
    run_top(f"uniform_offered/size={size}", "full", label=f"uniform_offered_{size}")


# the fully meshed pattern over the short window at both ends in make test, and every size
# at 16 ports in make measure
@pytest.mark.parametrize("size",
                         [shortfall_param(pytest.param("mix", id="mix-short"), 4, MESH_SHORTFALL)])
def test_uniform_mesh_small(size):
    run_top(f"uniform_mesh/size={size}", "small", label=f"uniform_mesh_{size}_small")


@pytest.mark.parametrize("size",
                         [shortfall_param(param, 16, MESH_SHORTFALL) for param in UNIFORM_PARAMS])
def test_uniform_mesh_full(size):
    run_top(f"uniform_mesh/size={size}", "full", label=f"uniform_mesh_{size}")


@pytest.mark.parametrize("build", BUILDS)
def test_reset_in_traffic(build):
    run_top("reset_in_traffic", build)


@pytest.mark.parametrize("build", BUILDS)
def test_random_backpressure(build):
    run_top("random_backpressure", build)
