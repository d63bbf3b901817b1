"""Detected errors at the top level, each raised by holding one register of its unit
at a value that no correct run reaches, for one cycle, while traffic runs."""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.handle import Force, Release
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from regs import ERROR_BITS, IRQ_BITS  # noqa: E402
from test_irq import IRQ_EDGES, expect_irq_after, timed_write  # noqa: E402
from tn_env import FULL, SMALL, Env, popcount, record_result  # noqa: E402
from traffic import SizeDist  # noqa: E402

IRQ_ERROR = IRQ_BITS["ERROR"]
IRQ_INIT_DONE = IRQ_BITS["INIT_DONE"]
STRIPES = 4
LOAD = 0.9
HOT_PORT = 0
HOT_FRACTION = 0.4
SIZES = SizeDist(mix=((64, 2), (300, 1), (1518, 1)))
TRAFFIC_CYCLES = 4000
WARMUP = 600

# The unit registers the fault, tn_csr sets ERROR_STATUS and IRQ_STATUS at the next
# edge, and o_irq follows one cycle later, so o_irq reads high at the third edge after
# the held cycle. Another unit may register its fault in more than one stage.
OWN_IRQ_EDGES = 3
IRQ_EDGE_BOUND = 8


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class Fault:
    """A register of one unit, the value it is held at, and the value it is given back.

    held() is called in the settled cycle before the hold, restored() in the settled
    cycle after it. Both read the design, and neither may depend on the held register.
    """

    def __init__(self, name, handle, held, restored):
        self.name = name
        self.handle = handle
        self.held = held
        self.restored = restored


def link_queue(env, queue, bank):
    """A link or skip write queue of one bank counts two more entries than its depth."""
    unit = getattr(env.dut.u_top.u_buf.g_bank[bank], queue)
    depth = len(unit.valid_r)
    return Fault(f"{queue} queue count of bank {bank}", unit.count_r, lambda: depth + 2,
                 lambda: popcount(int(unit.valid_r.value)))


def descriptor_count(env):
    """The descriptor count of tn_qm stands above the pool, however many leave in the cycle."""
    qm = env.dut.u_top.u_qm
    queues = env.num_ports * env.num_classes
    width = env.num_cells.bit_length() - 1
    capacity = env.num_cells - queues

    def restored():
        lengths = int(qm.len_r.value)
        return sum(field(lengths, q, width) for q in range(queues))

    return Fault("descriptor count", qm.desc_count_r, lambda: capacity + 3, restored)


def free_stripe(env, stripe):
    """One stripe of the descriptor free list holds two slots more than its share."""
    free = env.dut.u_top.u_qm.u_free
    lines = env.num_cells // STRIPES
    width = lines.bit_length()
    sample = {}

    def held():
        stored = int(free.stored_r.value)
        sample["stored"] = stored
        sample["write"] = int(free.ram_we.value)
        sample["read"] = int(free.ram_re.value)
        # a stripe with nothing stored would start a read while it is held
        assert field(stored, stripe, width), f"stripe {stripe} of the free list is empty"
        return stored & ~((2 ** width - 1) << (stripe * width)) | (lines + 2) << (stripe * width)

    def restored():
        value = 0
        for index in range(STRIPES):
            count = (field(sample["stored"], index, width) + (sample["write"] >> index & 1)
                     - (sample["read"] >> index & 1))
            value |= count << (index * width)
        return value

    return Fault(f"stored count of free list stripe {stripe}", free.stored_r, held, restored)


async def edges_to_irq(dut, budget):
    for edge in range(1, budget + 1):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.irq.value):
            return edge
    return None


async def hold(env, fault, watch_irq=False):
    """Hold the register for one cycle with the assertions off, then give it back its
    value. Return the edges from the held cycle to o_irq when asked."""
    dut = env.dut
    await RisingEdge(dut.clk)
    await ReadOnly()
    held = fault.held()
    await Timer(1, "ps")
    dut.u_assert_quiet.quiet.value = 1
    fault.handle.value = Force(held)
    irq = cocotb.start_soon(edges_to_irq(dut, IRQ_EDGE_BOUND)) if watch_irq else None
    await RisingEdge(dut.clk)
    await ReadOnly()
    restored = fault.restored()
    await Timer(1, "ps")
    fault.handle.value = Release()
    fault.handle.value = restored
    # checks that look back one cycle still see the held value at the next edge
    await RisingEdge(dut.clk)
    await Timer(1, "ps")
    dut.u_assert_quiet.quiet.value = 0
    env.log.info(f"held the {fault.name} at {held} for one cycle, gave back {restored}")
    return await irq if irq else None


async def expect_register(env, name, value, what):
    got = await env.regs.read(name)
    if got != value:
        env.scoreboard.error(f"{what}: {name} is {got:#x}, expected {value:#x}")


async def error_case(dut, bit_name, make_fault, seed, own_unit=True):
    """One error bit from its unit: sticky status, interrupt, mask, W1C and o_irq."""
    env = Env(dut, seed=seed)
    env.watchdog(120000)
    await env.start()
    regs = env.regs
    bit = ERROR_BITS[bit_name]
    figures = {}

    await expect_register(env, "ERROR_STATUS", 0, "after initialization")
    await regs.write("IRQ_STATUS", IRQ_INIT_DONE)
    start = env.cycle + 10
    # a hot port keeps its queues backlogged, so the held counts are not all zero
    env.send_uniform(start, start + TRAFFIC_CYCLES, LOAD, SIZES,
                     classes=tuple(range(env.num_classes)), hot=HOT_PORT,
                     hot_fraction=HOT_FRACTION)
    await ClockCycles(dut.clk, WARMUP)

    # masked
    await hold(env, make_fault(env))
    await ClockCycles(dut.clk, 4)
    await expect_register(env, "ERROR_STATUS", bit, "after the hold")
    await expect_register(env, "IRQ_STATUS", IRQ_ERROR, "after the hold")
    if int(dut.irq.value):
        env.scoreboard.error("o_irq high with IRQ_MASK clear")

    # sticky against zero and against the other bits
    await regs.write("ERROR_STATUS", 0)
    await regs.write("ERROR_STATUS", 0xFFFFFFFF & ~bit)
    await ClockCycles(dut.clk, 100)
    await expect_register(env, "ERROR_STATUS", bit, "after writes of the other bits")

    # unmask, then clear the two status registers one at a time
    await timed_write(env, "IRQ_MASK", IRQ_ERROR)
    await expect_irq_after(env, 1, IRQ_EDGES, "unmask ERROR", figures)
    await regs.write("ERROR_STATUS", bit)
    await expect_register(env, "ERROR_STATUS", 0, "after its W1C")
    await expect_register(env, "IRQ_STATUS", IRQ_ERROR, "after the W1C of ERROR_STATUS")
    if not int(dut.irq.value):
        env.scoreboard.error("o_irq fell when ERROR_STATUS was cleared")
    await timed_write(env, "IRQ_STATUS", IRQ_ERROR)
    await expect_irq_after(env, 0, IRQ_EDGES, "clear ERROR", figures)

    # unmasked, o_irq follows the held cycle
    edges = await hold(env, make_fault(env), watch_irq=True)
    figures["held cycle to o_irq"] = edges
    if edges is None or (own_unit and edges != OWN_IRQ_EDGES):
        expected = OWN_IRQ_EDGES if own_unit else f"at most {IRQ_EDGE_BOUND}"
        env.scoreboard.error(f"o_irq rose {edges} edges after the held cycle, "
                             f"expected {expected}")
    await expect_register(env, "ERROR_STATUS", bit, "after the second hold")
    await timed_write(env, "IRQ_MASK", 0)
    await expect_irq_after(env, 0, IRQ_EDGES, "mask ERROR", figures)
    await expect_register(env, "IRQ_STATUS", IRQ_ERROR, "after masking")
    await regs.write("ERROR_STATUS", bit)
    await regs.write("IRQ_STATUS", IRQ_ERROR)

    # the traffic around the holds is delivered whole and no unit finds anything else
    await env.finish(allow_congestion=True)
    await expect_register(env, "ERROR_STATUS", 0, "at the end")
    await expect_register(env, "IRQ_STATUS", 0, "at the end")
    env.log.info(f"{bit_name} latencies in edges: {figures}")
    record_result(f"{bit_name.lower()}_{env.num_ports}ports", figures)
    env.assert_clean()


@cocotb.test()
async def err_buf_link(dut):
    """A link queue of tn_buf at the small size, a skip queue at the full size."""
    def fault(env):
        if env.num_ports == FULL["NUM_PORTS"]:
            return link_queue(env, "u_skip", 5)
        return link_queue(env, "u_link", 3)
    await error_case(dut, "ERR_BUF_LINK", fault, seed=71)


@cocotb.test()
async def err_qm(dut):
    """The descriptor count of tn_qm at the small size, a free list stripe at the full size."""
    def fault(env):
        if env.num_ports == FULL["NUM_PORTS"]:
            return free_stripe(env, 2)
        return descriptor_count(env)
    await error_case(dut, "ERR_QM", fault, seed=72)


def run_errors(monkeypatch, build, testcases, name):
    import tn_runner

    params = {"small": SMALL, "full": FULL}[build]
    for param, value in params.items():
        monkeypatch.setenv(f"TN_{param}", str(value))
    # a build of its own, because the held registers must be forceable
    tn_runner.run(
        toplevel="tn_tb",
        sources=tn_runner.file_list() + [HERE / "tn_tb.sv", HERE / "tn_assert_quiet.sv",
                                         HERE / "tn_errors.vlt"],
        test_module="test_errors",
        build_name=f"top_errors_{build}",
        parameters=params,
        testcase=list(testcases),
        test_dirs=[HERE],
        test_name=f"test_errors_{build}_{name}",
    )


@pytest.mark.parametrize("testcase", ("err_buf_link", "err_qm"))
def test_errors(monkeypatch, testcase):
    run_errors(monkeypatch, "small", [testcase], testcase)


def test_errors_full(monkeypatch):
    run_errors(monkeypatch, "full", ["err_buf_link", "err_qm"], "merged")
