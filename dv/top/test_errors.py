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

from model.tn_model import cells_of  # noqa: E402
from regs import ERROR_BITS, IRQ_BITS  # noqa: E402
from test_irq import IRQ_EDGES, expect_irq_after, timed_write  # noqa: E402
from tn_env import FULL, Env, popcount, record_result, run_top_test  # noqa: E402
from traffic import SizeDist  # noqa: E402

IRQ_ERROR = IRQ_BITS["ERROR"]
IRQ_INIT_DONE = IRQ_BITS["INIT_DONE"]
STRIPES = 4
NUM_BANKS = 8
CELL_W = 15
PORT_W = 4
MAX_PORTS = 16
REF_W = 5
PEND_DEPTH = 1024
READY_CYCLES = 2000
LOAD = 0.9
HOT_PORT = 0
# The hot port is offered about twice its line rate at both sizes. With the 4-port share at
# 16 ports it took six times its rate, and its drain was four fifths of the run.
HOT_FRACTION = {4: 0.4, 16: 0.08}
SIZES = SizeDist(mix=((64, 2), (300, 1), (1518, 1)))
# both holds fall within the first 800 cycles of traffic
TRAFFIC_CYCLES = 2500
WARMUP = 600

# The unit registers the fault, tn_csr sets ERROR_STATUS and IRQ_STATUS at the next
# edge, and o_irq follows one cycle later, so o_irq reads high at the third edge after
# the held cycle. Another unit may register its fault in more than one stage.
OWN_IRQ_EDGES = 3
IRQ_EDGE_BOUND = 8


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class Hold:
    """One signal and the value it is held at.

    held() is called in the settled cycle before the hold and restored() in the
    settled cycle after it, and neither may depend on the held signal. A register
    is given back the value that restored() returns. A net has no restored() and
    takes its driver's value again when released.
    """

    def __init__(self, handle, held, restored=None):
        self.handle = handle
        self.held = held
        self.restored = restored


class Fault:
    """The signals held together, and the cycles in which the hold harms no traffic.

    A unit that finds the fault some cycles after the hold gives raised(), and the
    assertions stay off until it is true.
    """

    def __init__(self, name, holds, ready=None, raised=None):
        self.name = name
        self.holds = holds
        self.ready = ready or (lambda: True)
        self.raised = raised


def lane_valid(value, lane, lane_width):
    return value >> ((lane + 1) * lane_width - 1) & 1


def replace_lane(value, lane, lane_width, word):
    mask = (1 << lane_width) - 1
    return value & ~(mask << (lane * lane_width)) | word << (lane * lane_width)


def link_queue(env, queue, bank):
    """A link or skip write queue of one bank counts two more entries than its depth."""
    unit = getattr(env.dut.u_top.u_buf.g_bank[bank].u_bank, queue)
    depth = len(unit.valid_r)
    return Fault(f"{queue} queue count of bank {bank}",
                 [Hold(unit.count_r, lambda: depth + 2,
                       lambda: popcount(int(unit.valid_r.value)))])


def descriptor_count(env):
    """The descriptor count of tn_qm stands above the pool, however many leave in the cycle."""
    qm = env.dut.u_top.u_qm
    queues = env.num_ports * env.num_classes
    width = env.num_cells.bit_length() - 1
    capacity = env.num_cells - queues

    def restored():
        lengths = int(qm.len_r.value)
        return sum(field(lengths, q, width) for q in range(queues))

    return Fault("descriptor count", [Hold(qm.desc_count_r, lambda: capacity + 3, restored)])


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
        return replace_lane(stored, stripe, width, lines + 2)

    def restored():
        value = 0
        for index in range(STRIPES):
            count = (field(sample["stored"], index, width) + (sample["write"] >> index & 1)
                     - (sample["read"] >> index & 1))
            value |= count << (index * width)
        return value

    # a stripe with nothing stored would start a read while it is held
    return Fault(f"stored count of free list stripe {stripe}",
                 [Hold(free.stored_r, held, restored)],
                 ready=lambda: field(int(free.stored_r.value), stripe, width) != 0)


def accounting_count(env):
    """The committed descriptor count of tn_adm stands at its largest value as it rises."""
    queue = env.dut.u_top.u_adm.u_queue
    top = (1 << len(queue.dused_r)) - 1
    sample = {}

    def held():
        sample["next"] = int(queue.dused_nxt.value)
        return top

    return Fault("committed descriptor count",
                 [Hold(queue.dused_r, held, lambda: sample["next"])],
                 ready=lambda: int(queue.dused_nxt.value) > int(queue.dused_r.value))


def free_list_bank(env, bank):
    """A bank of tn_fl reads as full while a free of one of its free cells reaches tn_fl,
    in a cycle without a real free. The free is held on the port of tn_fl, so that the
    accounting of tn_adm never sees it."""
    fl = env.dut.u_top.u_fl
    unit = fl.gen_bank[bank].u_bank
    rows = env.num_cells // NUM_BANKS
    lane_width = len(fl.i_free) // 2

    def idle():
        frees = int(fl.i_free.value)
        return not lane_valid(frees, 0, lane_width) and not lane_valid(frees, 1, lane_width)

    def held_free():
        allocated = int(fl.u_cell_owner.allocated_r.value)
        cell = next(c for c in range(bank, env.num_cells, NUM_BANKS) if not allocated >> c & 1)
        word = 1 << (lane_width - 1) | cell << (lane_width - 1 - CELL_W)
        return replace_lane(int(fl.i_free.value), 0, lane_width, word)

    return Fault(f"full flag of bank {bank} with a free into it",
                 [Hold(unit.full_r, lambda: 1, lambda: int(int(unit.count_r.value) == rows)),
                  Hold(fl.i_free, held_free)], ready=idle)


def pending_queue(env):
    """The pending queue of tn_mcr reads as full while an entry is pushed, in a cycle
    without a real push."""
    mcr = env.dut.u_top.u_mcr
    pend = mcr.u_pend
    lane_width = len(mcr.i_pend) // 2
    sample = {}

    def idle():
        pushes = int(mcr.i_pend.value)
        return not lane_valid(pushes, 0, lane_width) and not lane_valid(pushes, 1, lane_width)

    def held_count():
        sample["next"] = int(pend.held.value) - int(pend.pops.value)
        return PEND_DEPTH

    def held_push():
        word = 1 << (lane_width - 1) | 1 << (lane_width - 1 - MAX_PORTS)
        return replace_lane(int(mcr.i_pend.value), 0, lane_width, word)

    return Fault("pending entry count with a push",
                 [Hold(pend.held_r, held_count, lambda: sample["next"]),
                  Hold(mcr.i_pend, held_push)], ready=idle)


def reference_update(env):
    """The first update of a shared copy names no copies, so the count of its tail is
    already at or above them."""
    mcr = env.dut.u_top.u_mcr
    lane_width = len(mcr.i_ref_upd) // 2
    copies_at = lane_width - 1 - CELL_W - REF_W
    sample = {}

    def ready():
        updates = int(mcr.i_ref_upd.value)
        lanes = [lane for lane in range(2) if lane_valid(updates, lane, lane_width)]
        sample["lane"] = lanes[0] if lanes else None
        return bool(lanes)

    def held():
        updates = int(mcr.i_ref_upd.value)
        word = field(updates, sample["lane"], lane_width) & ~(((1 << REF_W) - 1) << copies_at)
        return replace_lane(updates, sample["lane"], lane_width, word)

    return Fault("copies of a reference update", [Hold(mcr.i_ref_upd, held)], ready=ready,
                 raised=lambda: int(mcr.o_error.value))


def orphan_return(env):
    """A read return for a port that has no read in flight, on an idle return lane."""
    egr = env.dut.u_top.u_egr
    lane_width = len(egr.i_rd_ret) // 2
    sample = {}

    def ready():
        owned = int(egr.ret_owned.value)
        idle = [p for p in range(env.num_ports) if not owned >> p & 1]
        sample["port"] = idle[0] if idle else None
        return not lane_valid(int(egr.i_rd_ret.value), 1, lane_width) and idle

    def held():
        word = 1 << (lane_width - 1) | sample["port"] << (lane_width - 1 - PORT_W)
        return replace_lane(int(egr.i_rd_ret.value), 1, lane_width, word)

    return Fault("read return with no owner", [Hold(egr.i_rd_ret, held)], ready=ready)


async def edges_to_irq(dut, budget):
    for edge in range(1, budget + 1):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.irq.value):
            return edge
    return None


async def hold(env, fault, watch_irq=False):
    """Hold the signals for one cycle with the assertions off, then give the registers
    back their values. Return the edges from the held cycle to o_irq when asked."""
    dut = env.dut
    for _ in range(READY_CYCLES):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if fault.ready():
            break
    else:
        raise AssertionError(f"no cycle in {READY_CYCLES} suits a hold of the {fault.name}")
    held = [item.held() for item in fault.holds]
    await Timer(1, "ps")
    dut.u_assert_quiet.quiet.value = 1
    for item, value in zip(fault.holds, held):
        item.handle.value = Force(value)
    irq = cocotb.start_soon(edges_to_irq(dut, IRQ_EDGE_BOUND)) if watch_irq else None
    await RisingEdge(dut.clk)
    await ReadOnly()
    restored = [item.restored() if item.restored else None for item in fault.holds]
    await Timer(1, "ps")
    for item, value in zip(fault.holds, restored):
        item.handle.value = Release()
        if value is not None:
            item.handle.value = value
    # checks that look back one cycle still see the held value at the next edge
    await RisingEdge(dut.clk)
    if fault.raised is not None:
        for _ in range(IRQ_EDGE_BOUND):
            await ReadOnly()
            if fault.raised():
                break
            await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
    await Timer(1, "ps")
    dut.u_assert_quiet.quiet.value = 0
    env.log.info(f"held the {fault.name} for one cycle at {held}, gave back {restored}")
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
                     hot_fraction=HOT_FRACTION[env.num_ports])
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


@cocotb.test()
async def err_adm_count(dut):
    await error_case(dut, "ERR_ADM_COUNT", accounting_count, seed=70, own_unit=False)


@cocotb.test()
async def err_fl(dut):
    await error_case(dut, "ERR_FL", lambda env: free_list_bank(env, 1), seed=73,
                     own_unit=False)


@cocotb.test()
async def err_mcr(dut):
    await error_case(dut, "ERR_MCR", pending_queue, seed=74, own_unit=False)


# a multicast packet whose first finished copy finds its count at or above its copies

REF_GROUP = 12
REF_MASK = 0b110
REF_SIZE = 1000
REF_SENDER = 0
RELEASE_CYCLES = 4000


@cocotb.test()
async def err_mcr_ref(dut):
    """The reference-count half of ERR_MCR: the bit and the interrupt are set, the packet's
    cells are never released, a later packet of the group is replicated and freed without
    an error, and a reset of the block frees every cell."""
    env = Env(dut, seed=76)
    env.watchdog(120000)
    await env.start()
    regs = env.regs
    bit = ERROR_BITS["ERR_MCR"]
    cells = cells_of(REF_SIZE)

    await expect_register(env, "ERROR_STATUS", 0, "after initialization")
    await regs.write("IRQ_STATUS", IRQ_INIT_DONE)
    await regs.write("IRQ_MASK", IRQ_ERROR)
    await env.write_group(REF_GROUP, REF_MASK)

    # the count is found wrong, and the second copy finishes nothing either
    first = env.make_multicast(REF_SENDER, REF_GROUP, size=REF_SIZE, start=env.cycle + 5)
    env.send(first)
    edges = await hold(env, reference_update(env), watch_irq=True)
    if edges is None:
        env.scoreboard.error(f"o_irq did not rise within {IRQ_EDGE_BOUND} edges of the hold")
    await ClockCycles(dut.clk, 4)
    await expect_register(env, "ERROR_STATUS", bit, "after the hold")
    await expect_register(env, "IRQ_STATUS", IRQ_ERROR, "after the hold")
    await regs.write("ERROR_STATUS", bit)
    await timed_write(env, "IRQ_STATUS", IRQ_ERROR)
    await expect_irq_after(env, 0, IRQ_EDGES, "clear ERROR", {})
    await env.drain()
    copies = sorted(port for port, _, _ in first.delivered)
    if copies != [port for port in range(env.num_ports) if REF_MASK >> port & 1]:
        env.scoreboard.error(f"the packet of the held update left on {copies}")
    await ClockCycles(dut.clk, RELEASE_CYCLES)
    free = await regs.read("FREE_COUNT")
    if free != env.num_cells - cells:
        env.scoreboard.error(f"FREE_COUNT is {free} after the held update, its packet holds "
                             f"{cells} cells")

    # replication goes on
    second = env.make_multicast(REF_SENDER, REF_GROUP, size=REF_SIZE, start=env.cycle + 5)
    env.send(second)
    await env.drain()
    free = await env.free_count_after(env.num_cells - cells, RELEASE_CYCLES)
    if free != env.num_cells - cells:
        env.scoreboard.error(f"FREE_COUNT is {free} after a second packet of the group, "
                             f"expected {env.num_cells - cells}")
    await expect_register(env, "ERROR_STATUS", 0, "after the second packet")

    # software resets the block after an error
    await env.reset()
    await expect_register(env, "ERROR_STATUS", 0, "after reset")
    free = await env.free_count_after(env.num_cells, RELEASE_CYCLES)
    if free != env.num_cells:
        env.scoreboard.error(f"FREE_COUNT is {free} after reset, expected {env.num_cells}")
    await env.write_group(REF_GROUP, REF_MASK)
    env.send(env.make_multicast(REF_SENDER, REF_GROUP, size=REF_SIZE, start=env.cycle + 5))
    await env.finish()


@cocotb.test()
async def err_egr(dut):
    await error_case(dut, "ERR_EGR", orphan_return, seed=75, own_unit=False)


CASES = ("err_adm_count", "err_fl", "err_buf_link", "err_qm", "err_mcr", "err_mcr_ref",
         "err_egr")


def run_errors(monkeypatch, build, testcases, name):
    run_top_test(monkeypatch.setenv, "test_errors", build, list(testcases),
                 f"test_errors_{build}_{name}")


@pytest.mark.parametrize("testcase", CASES)
def test_errors(monkeypatch, testcase):
    run_errors(monkeypatch, "small", [testcase], testcase)


# one simulator per case, so that the cases run side by side; make test runs the free-list
# bit at 16 ports, whose cell index is widest there, and make measure the others
@pytest.mark.parametrize("testcase", [name if name == "err_fl"
                                      else pytest.param(name, marks=pytest.mark.measure)
                                      for name in CASES])
def test_errors_full(monkeypatch, testcase):
    run_errors(monkeypatch, "full", [testcase], testcase)
