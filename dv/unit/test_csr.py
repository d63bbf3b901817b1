"""Unit testbench of tn_csr through cocotbext-apb, checked against a register model."""

import os
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotbext.apb import ApbBus, ApbHost

import tn_runner
import watchdog

CYCLE_BUDGET = 10000

# register map
ID_VALUE = 0x544E0100
REG_ID = 0x0000
REG_PARAMS = 0x0004
REG_STATUS = 0x0008
REG_CTRL = 0x000C
REG_IRQ_STATUS = 0x0010
REG_IRQ_MASK = 0x0014
REG_FLUSH = 0x0018
REG_FLUSH_DONE = 0x001C
REG_SHARED_SIZE = 0x0020
REG_DESC_RESERVE = 0x0024
REG_FREE_COUNT = 0x0030
REG_SHARED_USED = 0x0034
REG_HEADROOM_USED = 0x0038
REG_DESC_USED = 0x003C
DROP_COUNT_BASE = 0x0040
PG_BASE = 0x0100
QC_BASE = 0x0200
SCH_BASE = 0x0400
ING_CELLS_BASE = 0x1000
ING_DESC_BASE = 0x1200
Q_CELLS_BASE = 0x2000
Q_DESC_BASE = 0x2200
Q_DROP_BASE = 0x2400
Q_MARK_BASE = 0x2600
Q_WATERMARK_BASE = 0x2800

IRQ_INIT_DONE = 1
IRQ_FLUSH_DONE = 2
IRQ_HEADROOM_DROP = 4

DROP_HEADROOM = 4
DROP_QUEUE_CELLS = 5
NUM_REASONS_USED = 12

# (name, width, reset) per register of a group or class entry, in address order
PG_REGS = [("lossless", 1, 0), ("min", 16, 16), ("headroom", 16, 0), ("xoff", 16, 0xFFFF),
           ("xon", 16, 0xFFFF), ("alpha", 4, 7), ("desc_xoff", 16, 0xFFFF),
           ("desc_xon", 16, 0xFFFF)]
QC_REGS = [("lossless", 1, 0), ("min", 16, 16), ("alpha_green", 4, 7), ("alpha_yellow", 4, 6),
           ("alpha_red", 4, 5), ("desc_min", 16, 16), ("desc_alpha", 4, 7), ("mark", 16, 0xFFFF)]
SCH_REGS = [("quantum", 16, 1536), ("group", 3, 0)]

# packed struct layouts of tn_pkg, most significant field first
PG_STRUCT = [("lossless", 1), ("min", 16), ("headroom", 16), ("xoff", 16), ("xon", 16),
             ("alpha", 4), ("desc_xoff", 16), ("desc_xon", 16), ("pend_xoff", 11),
             ("pend_xon", 11)]
QC_STRUCT = [("lossless", 1), ("min", 16), ("alpha_red", 4), ("alpha_yellow", 4),
             ("alpha_green", 4), ("desc_min", 16), ("desc_alpha", 4), ("mark", 16)]
GLB_STRUCT = [("shared_size", 16), ("desc_reserve", 16), ("pend_reserve", 11)]
SCH_STRUCT = [("quantum", 16), ("group", 3), ("min_rate", 20), ("min_burst", 20),
              ("max_rate", 20), ("max_burst", 20)]
DROP_EVT_STRUCT = [("valid", 1), ("reason", 4), ("queue_valid", 1), ("qid", 7), ("port", 4),
                   ("pg", 3)]
MARK_EVT_STRUCT = [("tc", 3), ("ports", 16)]

COUNT_MASK = 0xFFFF
WORD_MASK = 0xFFFFFFFF


def struct_width(layout):
    return sum(width for _, width in layout)


def pack_struct(layout, values):
    word = 0
    for name, width in layout:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack_struct(layout, word):
    values = {}
    for name, width in reversed(layout):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def pack_array(layout, elements):
    width = struct_width(layout)
    word = 0
    for index, element in enumerate(elements):
        word |= pack_struct(layout, element) << (index * width)
    return word


def unpack_array(layout, word, count):
    width = struct_width(layout)
    return [unpack_struct(layout, (word >> (i * width)) & ((1 << width) - 1))
            for i in range(count)]


def strobe_mask(strb):
    return sum(0xFF << (8 * b) for b in range(4) if (strb >> b) & 1)


class RegModel:
    """Shadow and active configuration as the register map defines them."""

    def __init__(self, ports, cells, classes, groups):
        self.ports = ports
        self.cells = cells
        self.classes = classes
        self.groups = groups
        self.shared_reset = cells - 16 * ports * classes - 72 * ports
        self.fields = {}
        for g in range(8):
            exists = g < classes
            for k, (name, width, reset) in enumerate(PG_REGS):
                self.fields[PG_BASE + 0x20 * g + 4 * k] = (("pg", g, name), width, reset, exists)
            for k, (name, width, reset) in enumerate(QC_REGS):
                self.fields[QC_BASE + 0x20 * g + 4 * k] = (("qc", g, name), width, reset, exists)
        for p in range(16):
            for c in range(8):
                for k, (name, width, reset) in enumerate(SCH_REGS):
                    exists = p < ports and c < classes
                    self.fields[SCH_BASE + 8 * (8 * p + c) + 4 * k] = (("sch", (p, c), name), width,
                                                                       reset, exists)
        self.fields[REG_SHARED_SIZE] = (("glb", 0, "shared_size"), 16, self.shared_reset, True)
        self.fields[REG_DESC_RESERVE] = (("glb", 0, "desc_reserve"), 16, 0, True)
        self.shadow = {addr: (reset if exists else 0)
                       for addr, (_, _, reset, exists) in self.fields.items()}
        self.active = dict(self.shadow)

    def write(self, addr, data, strb=0xF):
        key, width, _, exists = self.fields[addr]
        if not exists:
            return
        mask = strobe_mask(strb)
        merged = (self.shadow[addr] & ~mask) | (data & mask)
        self.shadow[addr] = merged & ((1 << width) - 1)

    def commit(self):
        self.active = dict(self.shadow)

    def expected_outputs(self):
        """Active copy in the shape of o_pg_cfg, o_q_cfg, o_glb_cfg and o_sch_cfg."""
        pg = [dict() for _ in range(self.classes)]
        qc = [dict() for _ in range(self.classes)]
        sch = [dict() for _ in range(self.ports * self.classes)]
        glb = {}
        for addr, (key, _, _, exists) in self.fields.items():
            if not exists:
                continue
            kind, index, name = key
            if kind == "pg":
                pg[index][name] = self.active[addr]
            elif kind == "qc":
                qc[index][name] = self.active[addr]
            elif kind == "sch":
                p, c = index
                sch[p * self.classes + c][name] = self.active[addr]
            else:
                glb[name] = self.active[addr]
        # fields without registers yet hold their reset values
        for entry in pg:
            entry.update(pend_xoff=0x7FF, pend_xon=0x7FF)
        glb["pend_reserve"] = 0
        for entry in sch:
            entry.update(min_rate=0, min_burst=0, max_rate=0, max_burst=0)
        return pg, qc, glb, sch


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.ports = int(os.environ["TN_CSR_PORTS"])
        self.cells = int(os.environ["TN_CSR_CELLS"])
        self.classes = int(os.environ["TN_CSR_CLASSES"])
        self.groups = int(os.environ["TN_CSR_GROUPS"])
        self.queues = self.ports * self.classes
        self.model = RegModel(self.ports, self.cells, self.classes, self.groups)
        self.cycle = 0
        self.samples = {}
        self.rng = random.Random(int(os.environ.get("TN_CSR_SEED", "1")))
        self.q_cells = [0] * self.queues

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        watchdog.start(dut.i_clk, CYCLE_BUDGET)
        self.clear_inputs()
        bus = ApbBus(dut, None,
                     signals={"psel": "i_psel", "pwrite": "i_pwrite", "paddr": "i_paddr",
                              "pwdata": "i_pwdata", "pready": "o_pready", "prdata": "o_prdata"},
                     optional_signals={"penable": "i_penable", "pstrb": "i_pstrb",
                                       "pprot": "i_pprot", "pslverr": "o_pslverr"})
        self.host = ApbHost(bus, dut.i_clk)
        self.host.return_int = True
        self.host.log.setLevel("WARNING")
        await self.reset()
        cocotb.start_soon(self.monitor())

    def clear_inputs(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_init_done.value = 0
        dut.i_port_empty.value = 0
        dut.i_port_idle.value = 0
        dut.i_port_busy.value = 0
        dut.i_drop_evt.value = 0
        dut.i_disc_evt.value = 0
        dut.i_mark_evt.value = 0
        dut.i_ing_cells.value = 0
        dut.i_ing_desc.value = 0
        dut.i_q_cells.value = 0
        dut.i_q_desc.value = 0
        dut.i_shared_used.value = 0
        dut.i_headroom_used.value = 0
        dut.i_desc_used.value = 0
        dut.i_free_count.value = 0

    async def reset(self, cycles=4):
        self.dut.i_rst_n.value = 0
        await ClockCycles(self.dut.i_clk, cycles)
        self.dut.i_rst_n.value = 1
        self.model = RegModel(self.ports, self.cells, self.classes, self.groups)

    async def monitor(self):
        """Record every cycle at the falling edge, when inputs and flops are settled."""
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            self.cycle += 1
            self.samples[self.cycle] = {
                "done": int(dut.i_psel.value) and int(dut.i_penable.value)
                and int(dut.o_pready.value),
                "write": int(dut.i_pwrite.value),
                "addr": int(dut.i_paddr.value),
                "drop_evt": int(dut.i_drop_evt.value),
                "disc_evt": int(dut.i_disc_evt.value),
                "flush": int(dut.o_flush.value),
                "empty": int(dut.i_port_empty.value),
                "idle": int(dut.i_port_idle.value),
                "busy": int(dut.i_port_busy.value),
                "irq": int(dut.o_irq.value),
                "pg": int(dut.o_pg_cfg.value),
                "qc": int(dut.o_q_cfg.value),
                "glb": int(dut.o_glb_cfg.value),
                "sch": int(dut.o_sch_cfg.value),
            }

    def completion(self, addr, write, after):
        """Cycle in which the first matching transfer after a given cycle completed."""
        for cycle in sorted(c for c in self.samples if c > after):
            s = self.samples[cycle]
            if s["done"] and s["addr"] == addr and s["write"] == write:
                return cycle
        raise AssertionError(f"no transfer to 0x{addr:04x} was seen")

    async def read(self, addr, error=False):
        return await self.host.read(addr, error_expected=error)

    async def write(self, addr, data, strb=0xF, error=False):
        # the host returns in the last access cycle, before the edge that completes the write
        await self.host.write(addr, data, strb=strb, error_expected=error)
        await RisingEdge(self.dut.i_clk)

    async def edge(self, count=1):
        for _ in range(count):
            await RisingEdge(self.dut.i_clk)

    def check_outputs(self, word=None):
        pg, qc, glb, sch = self.model.expected_outputs()
        dut = self.dut
        if word is None:
            word = {"pg": int(dut.o_pg_cfg.value), "qc": int(dut.o_q_cfg.value),
                    "glb": int(dut.o_glb_cfg.value), "sch": int(dut.o_sch_cfg.value)}
        assert unpack_array(PG_STRUCT, word["pg"], self.classes) == pg, "o_pg_cfg"
        assert unpack_array(QC_STRUCT, word["qc"], self.classes) == qc, "o_q_cfg"
        assert unpack_struct(GLB_STRUCT, word["glb"]) == glb, "o_glb_cfg"
        assert unpack_array(SCH_STRUCT, word["sch"], self.queues) == sch, "o_sch_cfg"

    def index_exists(self, port, entry):
        return port < self.ports and entry < self.classes

    def qid(self, port, cls):
        return port * self.classes + cls


async def started(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


@cocotb.test()
async def reset_values(dut):
    """Identification, reset values of both copies, and the live status words."""
    bench = await started(dut)
    params = bench.ports | (bench.classes << 8) | ((bench.cells.bit_length() - 1) << 16) \
        | ((bench.groups.bit_length() - 1) << 24)
    assert await bench.read(REG_ID) == ID_VALUE
    assert await bench.read(REG_PARAMS) == params
    assert await bench.read(REG_STATUS) == 0
    for addr in (REG_CTRL, REG_IRQ_STATUS, REG_IRQ_MASK, REG_FLUSH, REG_FLUSH_DONE):
        assert await bench.read(addr) == 0, f"0x{addr:04x}"
    bench.check_outputs()
    for addr in sorted(bench.model.fields):
        assert await bench.read(addr) == bench.model.shadow[addr], f"0x{addr:04x}"
    assert bench.model.shared_reset == {(32768, 16, 8): 29568, (4096, 4, 4): 3552}[
        (bench.cells, bench.ports, bench.classes)]

    # status words follow their inputs
    values = [bench.rng.randrange(1 << 16) for _ in range(4)]
    dut.i_free_count.value = values[0]
    dut.i_shared_used.value = values[1]
    dut.i_headroom_used.value = values[2]
    dut.i_desc_used.value = values[3]
    dut.i_init_done.value = 1
    await bench.edge(2)
    for addr, value in zip((REG_FREE_COUNT, REG_SHARED_USED, REG_HEADROOM_USED, REG_DESC_USED),
                           values):
        assert await bench.read(addr) == value
    assert await bench.read(REG_STATUS) == 1


@cocotb.test()
async def config_shadow_and_commit(dut):
    """Every field is written into the shadow and reaches the units only at commit."""
    bench = await started(dut)
    addrs = sorted(bench.model.fields)
    for addr in addrs:
        data = bench.rng.randrange(1 << 32)
        await bench.write(addr, data)
        bench.model.write(addr, data)
    for addr in addrs:
        assert await bench.read(addr) == bench.model.shadow[addr], f"0x{addr:04x}"

    # nothing is active before the commit
    bench.check_outputs()

    start = bench.cycle
    await bench.write(REG_CTRL, 1)
    await bench.edge(3)
    done = bench.completion(REG_CTRL, 1, start)
    before = bench.samples[done]
    after = bench.samples[done + 1]
    bench.check_outputs(before)
    bench.model.commit()
    bench.check_outputs(after)
    bench.check_outputs()
    assert await bench.read(REG_CTRL) == 0

    # a later shadow write leaves the active copy alone, a write of 0 commits nothing
    await bench.write(PG_BASE + 4, 1234)
    bench.model.write(PG_BASE + 4, 1234)
    await bench.write(REG_CTRL, 0)
    await bench.edge(2)
    bench.check_outputs()
    await bench.write(REG_CTRL, 1, strb=0xE)
    await bench.edge(2)
    bench.check_outputs()
    await bench.write(REG_CTRL, 1)
    bench.model.commit()
    await bench.edge(2)
    bench.check_outputs()


@cocotb.test()
async def slave_errors(dut):
    """Unmapped addresses and writes to read-only registers answer with pslverr."""
    bench = await started(dut)
    unmapped = [0x0028, 0x002C, 0x0080, 0x00FC, 0x0300, 0x03FC, 0x0800, 0x0FFC, 0x1400,
                0x1FFC, 0x2A00, 0x3000, 0x8000, 0xFFFC]
    for addr in unmapped:
        assert await bench.read(addr, error=True) == 0, f"0x{addr:04x}"
        await bench.write(addr, 0xFFFFFFFF, error=True)
    read_only = [REG_ID, REG_PARAMS, REG_STATUS, REG_FLUSH_DONE, REG_FREE_COUNT,
                 REG_SHARED_USED, REG_HEADROOM_USED, REG_DESC_USED]
    for base in (ING_CELLS_BASE, ING_DESC_BASE, Q_CELLS_BASE, Q_DESC_BASE):
        read_only += [base, base + 0x1FC, base + 4 * bench.rng.randrange(128)]
    for addr in read_only:
        await bench.write(addr, 0xFFFFFFFF, error=True)
    assert await bench.read(REG_ID) == ID_VALUE

    # errored writes change nothing
    for addr in sorted(bench.model.fields):
        assert await bench.read(addr) == bench.model.shadow[addr]
    assert await bench.read(REG_FLUSH) == 0

    # entries beyond the build and the low address bits raise no error
    await bench.write(SCH_BASE + 8 * (8 * 15 + 7), 0xFFFF)
    bench.model.write(SCH_BASE + 8 * (8 * 15 + 7), 0xFFFF)
    assert await bench.read(SCH_BASE + 8 * (8 * 15 + 7)) == bench.model.shadow[
        SCH_BASE + 8 * (8 * 15 + 7)]
    assert await bench.read(Q_CELLS_BASE + 0x1FC) == 0
    assert await bench.read(REG_ID + 3) == ID_VALUE


@cocotb.test()
async def byte_strobes(dut):
    """Only the strobed bytes of a write change."""
    bench = await started(dut)
    targets = [REG_SHARED_SIZE, REG_DESC_RESERVE, PG_BASE + 0x04, PG_BASE + 0x14,
               QC_BASE + 0x20 + 0x1C, SCH_BASE + 8, SCH_BASE + 12]
    for addr in targets:
        for strb in range(16):
            data = bench.rng.randrange(1 << 32)
            await bench.write(addr, data, strb=strb)
            bench.model.write(addr, data, strb)
            assert await bench.read(addr) == bench.model.shadow[addr], f"0x{addr:04x} {strb}"

    flush = 0
    port_mask = (1 << bench.ports) - 1
    for strb in (0x1, 0x2, 0x3, 0x0, 0xF):
        data = bench.rng.randrange(1 << 32)
        await bench.write(REG_FLUSH, data, strb=strb)
        mask = strobe_mask(strb)
        flush = ((flush & ~mask) | (data & mask)) & port_mask
        assert await bench.read(REG_FLUSH) == flush
        assert int(dut.o_flush.value) == flush
    await bench.write(REG_IRQ_MASK, 0x7, strb=0x2)
    assert await bench.read(REG_IRQ_MASK) == 0
    await bench.write(REG_IRQ_MASK, 0xFF, strb=0x1)
    assert await bench.read(REG_IRQ_MASK) == 0x7


class CountModel:
    def __init__(self, queues):
        self.reason = [0] * 16
        self.drop = [0] * queues
        self.mark = [0] * queues

    def add(self, drops, marks):
        for event in drops:
            if event["valid"]:
                self.reason[event["reason"]] += 1
                if event["queue_valid"]:
                    self.drop[event["qid"]] += 1
        for event in marks:
            if event["valid"]:
                self.mark[event["qid"]] += 1


async def drive_events(bench, drops, marks):
    """Present four drop lanes (two drops, two discards) and two mark lanes for one cycle."""
    dut = bench.dut
    await RisingEdge(dut.i_clk)
    dut.i_drop_evt.value = pack_array(DROP_EVT_STRUCT, drops[0:2])
    dut.i_disc_evt.value = pack_array(DROP_EVT_STRUCT, drops[2:4])
    dut.i_mark_evt.value = pack_array(MARK_EVT_STRUCT, [
        {"tc": m.get("qid", 0) % bench.classes,
         "ports": (1 << (m.get("qid", 0) // bench.classes)) if m.get("valid") else 0}
        for m in marks])


async def idle_events(bench):
    dut = bench.dut
    await RisingEdge(dut.i_clk)
    dut.i_drop_evt.value = 0
    dut.i_disc_evt.value = 0
    dut.i_mark_evt.value = 0


async def check_counters(bench, model):
    for r in range(16):
        assert await bench.read(DROP_COUNT_BASE + 4 * r) == model.reason[r] & WORD_MASK, r
    for p in range(16):
        for c in range(8):
            index = 8 * p + c
            drop = mark = 0
            if bench.index_exists(p, c):
                drop = model.drop[bench.qid(p, c)]
                mark = model.mark[bench.qid(p, c)]
            assert await bench.read(Q_DROP_BASE + 4 * index) == drop, (p, c)
            assert await bench.read(Q_MARK_BASE + 4 * index) == mark, (p, c)


@cocotb.test()
async def event_counters(dut):
    """Four events to one counter in one cycle, random traffic, and clears."""
    bench = await started(dut)
    model = CountModel(bench.queues)
    port, cls = bench.ports - 1, bench.classes - 1
    qid = bench.qid(port, cls)

    # four events to one counter in one cycle
    same = {"valid": 1, "reason": DROP_QUEUE_CELLS, "queue_valid": 1, "qid": qid}
    marks = [{"valid": 1, "qid": qid}, {"valid": 1, "qid": qid}]
    await drive_events(bench, [same] * 4, marks)
    model.add([same] * 4, marks)
    await idle_events(bench)
    await bench.edge(2)
    assert await bench.read(DROP_COUNT_BASE + 4 * DROP_QUEUE_CELLS) == 4
    assert await bench.read(Q_DROP_BASE + 4 * (8 * port + cls)) == 4
    assert await bench.read(Q_MARK_BASE + 4 * (8 * port + cls)) == 2

    # random traffic
    for _ in range(400):
        drops = []
        for _ in range(4):
            drops.append({"valid": bench.rng.random() < 0.6,
                          "reason": bench.rng.randrange(NUM_REASONS_USED),
                          "queue_valid": bench.rng.random() < 0.7,
                          "qid": bench.rng.randrange(bench.queues),
                          "port": bench.rng.randrange(bench.ports),
                          "pg": bench.rng.randrange(bench.classes)})
        if bench.rng.random() < 0.1:
            for event in drops:
                event.update(valid=1, queue_valid=1, qid=qid)
        marks = [{"valid": bench.rng.random() < 0.5, "qid": bench.rng.randrange(bench.queues)}
                 for _ in range(2)]
        await drive_events(bench, drops, marks)
        model.add(drops, marks)
    await idle_events(bench)
    await bench.edge(2)
    await check_counters(bench, model)

    # a write clears, a write with no strobe does not
    await bench.write(DROP_COUNT_BASE + 4 * DROP_QUEUE_CELLS, 0x1234, strb=0)
    await bench.write(Q_DROP_BASE + 4 * (8 * port + cls), 0, strb=0)
    await check_counters(bench, model)
    await bench.write(DROP_COUNT_BASE + 4 * DROP_QUEUE_CELLS, 0x1234, strb=0x8)
    model.reason[DROP_QUEUE_CELLS] = 0
    for p in range(bench.ports):
        for c in range(bench.classes):
            if bench.rng.random() < 0.5:
                await bench.write(Q_DROP_BASE + 4 * (8 * p + c), 0xFFFFFFFF)
                model.drop[bench.qid(p, c)] = 0
            if bench.rng.random() < 0.5:
                await bench.write(Q_MARK_BASE + 4 * (8 * p + c), 0)
                model.mark[bench.qid(p, c)] = 0
    await check_counters(bench, model)


@cocotb.test()
async def clear_meets_events(dut):
    """A clear that meets a stream of events loses none of the events after it."""
    bench = await started(dut)
    port, cls = 0, bench.classes - 1
    qid = bench.qid(port, cls)
    addr = Q_DROP_BASE + 4 * (8 * port + cls)
    event = {"valid": 1, "reason": DROP_QUEUE_CELLS, "queue_valid": 1, "qid": qid}
    for offset in range(6):
        start = bench.cycle
        stop = False

        async def stream():
            while not stop:
                lanes = [event if bench.rng.random() < 0.5 else {} for _ in range(4)]
                await drive_events(bench, lanes, [{}, {}])

        task = cocotb.start_soon(stream())
        await bench.edge(offset + 3)
        await bench.write(addr, 0)
        await bench.edge(offset)
        stop = True
        await task
        await idle_events(bench)
        await bench.edge(3)
        done = bench.completion(addr, 1, start)
        count = 0
        for cycle in range(done - 1, bench.cycle + 1):
            lanes = unpack_array(DROP_EVT_STRUCT, bench.samples[cycle]["drop_evt"], 2) \
                + unpack_array(DROP_EVT_STRUCT, bench.samples[cycle]["disc_evt"], 2)
            count += sum(1 for e in lanes if e["valid"] and e["queue_valid"] and e["qid"] == qid)
        assert await bench.read(addr) == count, offset


@cocotb.test()
async def watermark(dut):
    """The watermark holds the highest cell count, and a write loads the current count."""
    bench = await started(dut)
    width = 16
    levels = [[0] * bench.queues]
    marks = [0] * bench.queues
    for _ in range(60):
        cells = [bench.rng.randrange(1 << width) if bench.rng.random() < 0.3 else
                 bench.rng.randrange(64) for _ in range(bench.queues)]
        await RisingEdge(dut.i_clk)
        dut.i_q_cells.value = sum(v << (width * q) for q, v in enumerate(cells))
        levels.append(cells)
        marks = [max(m, v) for m, v in zip(marks, cells)]
    await bench.edge(2)
    for p in range(16):
        for c in range(8):
            want = marks[bench.qid(p, c)] if bench.index_exists(p, c) else 0
            assert await bench.read(Q_WATERMARK_BASE + 4 * (8 * p + c)) == want, (p, c)

    # clear loads the current count, then the maximum resumes
    q = bench.qid(bench.ports - 1, 0)
    addr = Q_WATERMARK_BASE + 4 * (8 * (bench.ports - 1))
    current = levels[-1][q]
    await bench.write(addr, 0)
    assert await bench.read(addr) == current
    cells = list(levels[-1])
    cells[q] = current + 1 if current < COUNT_MASK else current
    await RisingEdge(dut.i_clk)
    dut.i_q_cells.value = sum(v << (width * i) for i, v in enumerate(cells))
    cells[q] = 0
    await RisingEdge(dut.i_clk)
    dut.i_q_cells.value = sum(v << (width * i) for i, v in enumerate(cells))
    await bench.edge(2)
    assert await bench.read(addr) == min(current + 1, COUNT_MASK)


@cocotb.test()
async def level_arrays(dut):
    """Ingress and queue levels read from their inputs, entries beyond the build read zero."""
    bench = await started(dut)
    ing_cells = [[bench.rng.randrange(1 << 16) for _ in range(bench.classes)]
                 for _ in range(bench.ports)]
    ing_desc = [[bench.rng.randrange(1 << 16) for _ in range(bench.classes)]
                for _ in range(bench.ports)]
    q_cells = [bench.rng.randrange(1 << 16) for _ in range(bench.queues)]
    q_desc = [bench.rng.randrange(1 << 16) for _ in range(bench.queues)]

    def flat2(values):
        return sum(v << (16 * (p * bench.classes + c))
                   for p, row in enumerate(values) for c, v in enumerate(row))

    dut.i_ing_cells.value = flat2(ing_cells)
    dut.i_ing_desc.value = flat2(ing_desc)
    dut.i_q_cells.value = sum(v << (16 * q) for q, v in enumerate(q_cells))
    dut.i_q_desc.value = sum(v << (16 * q) for q, v in enumerate(q_desc))
    await bench.edge(2)
    for p in range(16):
        for c in range(8):
            index = 8 * p + c
            exists = bench.index_exists(p, c)
            expect = {
                ING_CELLS_BASE: ing_cells[p][c] if exists else 0,
                ING_DESC_BASE: ing_desc[p][c] if exists else 0,
                Q_CELLS_BASE: q_cells[bench.qid(p, c)] if exists else 0,
                Q_DESC_BASE: q_desc[bench.qid(p, c)] if exists else 0,
            }
            for base, value in expect.items():
                assert await bench.read(base + 4 * index) == value, (hex(base), p, c)


def flush_model(samples, first, last, port):
    """Expected o_irq per cycle with only the flush-done interrupt unmasked."""
    quiet = 0
    done_prev = 0
    status = 0
    irq = 0
    expected = {}
    for cycle in range(first, last + 1):
        s = samples[cycle]
        expected[cycle] = irq
        flush = (s["flush"] >> port) & 1
        done = flush and quiet >= 4
        cond = flush and (s["empty"] >> port) & 1 and (s["idle"] >> port) & 1 \
            and not (s["busy"] >> port) & 1
        quiet = quiet + 1 if cond else 0
        irq = status
        if done and not done_prev:
            status = 1
        done_prev = done
    return expected


@cocotb.test()
async def flush_done_timing(dut):
    """Flush done needs four quiet cycles of all three inputs and raises its interrupt."""
    bench = await started(dut)
    port = bench.ports - 1
    others = ((1 << bench.ports) - 1) & ~(1 << port)
    dut.i_port_busy.value = others
    await bench.write(REG_IRQ_MASK, IRQ_FLUSH_DONE)
    await bench.write(REG_FLUSH, 1 << port)
    first = bench.cycle + 1

    # (empty, idle, busy) for the port, one cycle each
    pattern = [(1, 1, 0)] * 3 + [(1, 1, 1)] + [(1, 1, 0)] * 2 + [(1, 0, 0)] \
        + [(0, 1, 0)] + [(1, 1, 0)] * 3 + [(0, 0, 1)] + [(1, 1, 0)] * 10
    for empty, idle, busy in pattern:
        await RisingEdge(dut.i_clk)
        dut.i_port_empty.value = empty << port
        dut.i_port_idle.value = idle << port
        dut.i_port_busy.value = others | (busy << port)
    await bench.edge(4)
    last = bench.cycle
    assert bench.samples[first]["flush"] == 1 << port
    expected = flush_model(bench.samples, first, last, port)
    seen = {c: bench.samples[c]["irq"] for c in range(first, last + 1)}
    assert seen == expected
    assert any(expected.values())

    assert await bench.read(REG_FLUSH_DONE) == 1 << port
    assert await bench.read(REG_IRQ_STATUS) == IRQ_FLUSH_DONE
    await bench.write(REG_FLUSH, 0)
    assert await bench.read(REG_FLUSH_DONE) == 0
    await bench.write(REG_IRQ_STATUS, IRQ_FLUSH_DONE)
    await bench.edge(2)
    assert int(dut.o_irq.value) == 0


@cocotb.test()
async def interrupts(dut):
    """Interrupt status is set by its events, masked into o_irq and cleared by W1C."""
    bench = await started(dut)
    dut.i_init_done.value = 1
    await bench.edge(3)
    assert await bench.read(REG_IRQ_STATUS) == IRQ_INIT_DONE
    assert int(dut.o_irq.value) == 0
    await bench.write(REG_IRQ_MASK, IRQ_INIT_DONE | IRQ_HEADROOM_DROP)
    await bench.edge(2)
    assert int(dut.o_irq.value) == 1

    # writes of zero, or without strobes, clear nothing
    await bench.write(REG_IRQ_STATUS, 0)
    await bench.write(REG_IRQ_STATUS, IRQ_INIT_DONE, strb=0)
    assert await bench.read(REG_IRQ_STATUS) == IRQ_INIT_DONE
    await bench.write(REG_IRQ_STATUS, IRQ_INIT_DONE)
    assert await bench.read(REG_IRQ_STATUS) == 0
    await bench.edge(2)
    assert int(dut.o_irq.value) == 0

    # headroom drop on either lane
    for lane in range(2):
        drops = [{}, {}, {}, {}]
        drops[lane] = {"valid": 1, "reason": DROP_HEADROOM, "queue_valid": 0}
        await drive_events(bench, drops, [{}, {}])
        await idle_events(bench)
        await bench.edge(2)
        assert await bench.read(REG_IRQ_STATUS) == IRQ_HEADROOM_DROP
        assert int(dut.o_irq.value) == 1
        await bench.write(REG_IRQ_MASK, IRQ_INIT_DONE)
        await bench.edge(2)
        assert int(dut.o_irq.value) == 0
        await bench.write(REG_IRQ_STATUS, 0xFFFFFFFF)
        await bench.write(REG_IRQ_MASK, IRQ_INIT_DONE | IRQ_HEADROOM_DROP)
        assert await bench.read(REG_IRQ_STATUS) == 0

    # a discard with the headroom code is not a headroom drop
    drops = [{}, {}, {"valid": 1, "reason": DROP_HEADROOM}, {}]
    await drive_events(bench, drops, [{}, {}])
    await idle_events(bench)
    assert await bench.read(REG_IRQ_STATUS) == 0


@cocotb.test()
async def clear_meets_event(dut):
    """An interrupt event in the cycle of its W1C clear survives, one a cycle earlier does not."""
    bench = await started(dut)
    await bench.write(REG_IRQ_MASK, IRQ_HEADROOM_DROP)
    event = {"valid": 1, "reason": DROP_HEADROOM}
    for lead, expect in ((0, IRQ_HEADROOM_DROP), (1, 0)):
        await drive_events(bench, [event, {}, {}, {}], [{}, {}])
        await idle_events(bench)
        assert await bench.read(REG_IRQ_STATUS) == IRQ_HEADROOM_DROP

        async def strike():
            # a write completes in the second cycle of its access phase
            while True:
                await FallingEdge(dut.i_clk)
                if int(dut.i_psel.value) and not int(dut.i_penable.value):
                    break
            await RisingEdge(dut.i_clk)
            if lead == 0:
                await RisingEdge(dut.i_clk)
            dut.i_drop_evt.value = pack_array(DROP_EVT_STRUCT, [event, {}])
            await RisingEdge(dut.i_clk)
            dut.i_drop_evt.value = 0

        task = cocotb.start_soon(strike())
        await bench.write(REG_IRQ_STATUS, IRQ_HEADROOM_DROP)
        await task
        assert await bench.read(REG_IRQ_STATUS) == expect, lead
        await bench.write(REG_IRQ_STATUS, 0xFFFFFFFF)


@cocotb.test()
async def counter_wrap(dut):
    """32-bit counters wrap to zero, loaded near the top through the simulator."""
    bench = await started(dut)
    qid = bench.qid(1, 1)
    top = 0xFFFFFFFE
    await RisingEdge(dut.i_clk)
    dut.u_cnt.reason_count_r.value = top << (32 * DROP_QUEUE_CELLS)
    dut.u_cnt.drop_count_r.value = top << (32 * qid)
    dut.u_cnt.mark_count_r.value = top << (32 * qid)
    same = {"valid": 1, "reason": DROP_QUEUE_CELLS, "queue_valid": 1, "qid": qid}
    await drive_events(bench, [same] * 4, [{"valid": 1, "qid": qid}] * 2)
    await drive_events(bench, [{}] * 4, [{"valid": 1, "qid": qid}, {}])
    await idle_events(bench)
    await bench.edge(2)
    assert await bench.read(DROP_COUNT_BASE + 4 * DROP_QUEUE_CELLS) == 2
    assert await bench.read(Q_DROP_BASE + 4 * (8 + 1)) == 2
    assert await bench.read(Q_MARK_BASE + 4 * (8 + 1)) == 1


@cocotb.test()
async def back_to_back(dut):
    """Random reads and writes issued back to back, with random protection attributes."""
    bench = await started(dut)
    config = sorted(bench.model.fields)
    unmapped = [0x0028, 0x002C, 0x0084, 0x0300, 0x0A00, 0x1404, 0x2A04, 0x7FFC]
    for _ in range(400):
        prot = bench.rng.randrange(8)
        pick = bench.rng.random()
        if pick < 0.7:
            addr = bench.rng.choice(config)
            if bench.rng.random() < 0.5:
                data = bench.rng.randrange(1 << 32)
                strb = bench.rng.randrange(16)
                bench.host.write_nowait(addr, data, strb=strb, prot=prot)
                bench.model.write(addr, data, strb)
            else:
                bench.host.read_nowait(addr, bench.model.shadow[addr], prot=prot)
        elif pick < 0.85:
            addr = bench.rng.choice(unmapped)
            if bench.rng.random() < 0.5:
                bench.host.write_nowait(addr, 0xFFFFFFFF, prot=prot, error_expected=True)
            else:
                bench.host.read_nowait(addr, 0, prot=prot, error_expected=True)
        else:
            if bench.rng.random() < 0.5:
                bench.host.write_nowait(REG_ID, 0, prot=prot, error_expected=True)
            else:
                bench.host.read_nowait(REG_ID, ID_VALUE, prot=prot)
    await bench.host.wait()
    bench.host.queue_rx.clear()
    for addr in config:
        assert await bench.read(addr) == bench.model.shadow[addr], f"0x{addr:04x}"


@cocotb.test()
async def access_after_reset(dut):
    """A transfer whose setup or access phase is the first cycle after reset."""
    bench = await started(dut)
    for lead in (1, 2):
        await bench.write(PG_BASE + 4, 99)
        await bench.write(REG_CTRL, 1)
        await drive_events(bench, [{"valid": 1, "reason": 1}] * 4, [{}, {}])
        await idle_events(bench)
        dut.i_rst_n.value = 0
        await bench.edge(3)
        # the host starts the setup phase at the first edge after it is queued
        bench.host.read_nowait(PG_BASE + 4)
        await bench.edge(lead - 1)
        await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        await bench.host.wait()
        assert bench.host.queue_rx.popleft()[0] == (16).to_bytes(4, "little"), lead
        bench.model = RegModel(bench.ports, bench.cells, bench.classes, bench.groups)
        bench.check_outputs()
        assert await bench.read(DROP_COUNT_BASE + 4) == 0


CONFIGS = [(16, 32768, 8, 4096), (4, 4096, 4, 256)]


@pytest.mark.parametrize("ports,cells,classes,groups", CONFIGS)
def test_csr(ports, cells, classes, groups, monkeypatch):
    monkeypatch.setenv("TN_CSR_PORTS", str(ports))
    monkeypatch.setenv("TN_CSR_CELLS", str(cells))
    monkeypatch.setenv("TN_CSR_CLASSES", str(classes))
    monkeypatch.setenv("TN_CSR_GROUPS", str(groups))
    sources = [tn_runner.RTL / name for name in
               ("tn_pkg.sv", "tn_csr_cfg.sv", "tn_csr_cnt.sv", "tn_csr.sv")]
    tn_runner.run("tn_csr", sources, "test_csr", f"csr/csr_{ports}x{cells}",
                  parameters={"NUM_PORTS": ports, "NUM_CELLS": cells, "NUM_CLASSES": classes,
                              "NUM_GROUPS": groups},
                  test_dirs=[tn_runner.ROOT / "dv" / "unit"])
