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
from structs import pack, pack_lanes, unpack, unpack_lanes

CYCLE_BUDGET = 60000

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
REG_PEND_RESERVE = 0x0028
REG_PEND_USED = 0x002C
REG_FREE_COUNT = 0x0030
REG_SHARED_USED = 0x0034
REG_HEADROOM_USED = 0x0038
REG_DESC_USED = 0x003C
DROP_COUNT_BASE = 0x0040
REG_PEND_WATERMARK = 0x0080
REG_GRP_INDEX = 0x0084
REG_GRP_PORTS = 0x0088
REG_GRP_CMD = 0x008C
REG_GRP_RD_DATA = 0x0090
REG_WD_PRESCALE = 0x0094
REG_WD_STORM_COUNT = 0x0098
REG_ERROR_STATUS = 0x009C
WD_STATE_BASE = 0x00C0
PG_BASE = 0x0100
QC_BASE = 0x0200
PEND_BASE = 0x0300
SCH_BASE = 0x0400
PG_PROFILE_BASE = 0x0800
Q_PROFILE_BASE = 0x0A00
WD_BASE = 0x0C00
PORT_SHP_BASE = 0x0C80
ING_CELLS_BASE = 0x1000
ING_DESC_BASE = 0x1200
Q_CELLS_BASE = 0x2000
Q_DESC_BASE = 0x2200
Q_DROP_BASE = 0x2400
Q_MARK_BASE = 0x2600
Q_WATERMARK_BASE = 0x2800
SHP_BASE = 0x3000

IRQ_INIT_DONE = 1 << 0
IRQ_FLUSH_DONE = 1 << 1
IRQ_HEADROOM_DROP = 1 << 2
IRQ_PENDING_FULL = 1 << 3
IRQ_WD_STORM = 1 << 4
IRQ_WD_RESTORE = 1 << 5
IRQ_COUNTER_SAT = 1 << 6
IRQ_ERROR = 1 << 7
IRQ_ALL = 0xFF

GRP_CMD_WRITE = 1
GRP_CMD_READ = 2
GRP_VALID = 1 << 31

DROP_HEADROOM = 4
DROP_QUEUE_CELLS = 5
DROP_QUEUE_DESC = 6
DROP_FLUSH = 8
DROP_PENDING_FULL = 10
DROP_WATCHDOG = 12
NUM_REASONS_USED = 13
COPY_REASONS = [("cells", DROP_QUEUE_CELLS), ("desc", DROP_QUEUE_DESC), ("flush", DROP_FLUSH),
                ("watchdog", DROP_WATCHDOG)]

NUM_PROFILES = 8

# (name, width, reset) per register of a profile or class entry, in address order
PG_REGS = [("lossless", 1, 0), ("min", 16, 16), ("headroom", 16, 0), ("xoff", 16, 0xFFFF),
           ("xon", 16, 0xFFFF), ("alpha", 4, 7), ("desc_xoff", 16, 0xFFFF),
           ("desc_xon", 16, 0xFFFF)]
PEND_REGS = [("pend_xoff", 11, 0x7FF), ("pend_xon", 11, 0x7FF)]
QC_REGS = [("lossless", 1, 0), ("min", 16, 16), ("alpha_green", 4, 7), ("alpha_yellow", 4, 6),
           ("alpha_red", 4, 5), ("desc_min", 16, 16), ("desc_alpha", 4, 7), ("mark", 16, 0xFFFF)]
SCH_REGS = [("quantum", 16, 1536), ("group", 3, 0)]
SHP_REGS = [("min_rate", 20, 0), ("min_burst", 20, 0), ("max_rate", 20, 0), ("max_burst", 20, 0)]
WD_REGS = [("ctrl", 2, 0), ("time_limit", 16, 0), ("recovery", 16, 0)]
PORT_SHP_REGS = [("rate", 20, 0), ("burst", 20, 0)]

# packed struct layouts of tn_pkg, most significant field first
PG_STRUCT = [("lossless", 1), ("min", 16), ("headroom", 16), ("xoff", 16), ("xon", 16),
             ("alpha", 4), ("desc_xoff", 16), ("desc_xon", 16), ("pend_xoff", 11),
             ("pend_xon", 11)]
QC_STRUCT = [("lossless", 1), ("min", 16), ("alpha_red", 4), ("alpha_yellow", 4),
             ("alpha_green", 4), ("desc_min", 16), ("desc_alpha", 4), ("mark", 16)]
GLB_STRUCT = [("shared_size", 16), ("desc_reserve", 16), ("pend_reserve", 11)]
SCH_STRUCT = [("quantum", 16), ("group", 3), ("min_rate", 20), ("min_burst", 20),
              ("max_rate", 20), ("max_burst", 20)]
SHAPER_STRUCT = [("rate", 20), ("burst", 20)]
WD_STRUCT = [("enable", 1), ("drop", 1), ("time_limit", 16), ("recovery", 16)]
PROFILE_STRUCT = [("profile", 3)]
DROP_EVT_STRUCT = [("valid", 1), ("reason", 4), ("queue_valid", 1), ("qid", 7), ("port", 4),
                   ("pg", 3)]
MARK_EVT_STRUCT = [("tc", 3), ("ports", 16)]
COPY_DROP_STRUCT = [("tc", 3), ("cells", 16), ("desc", 16), ("flush", 16), ("watchdog", 16)]
GRP_WR_STRUCT = [("valid", 1), ("group", 12), ("ports", 16)]
GRP_RD_STRUCT = [("valid", 1), ("group", 12)]

COUNT_MASK = 0xFFFF
WORD_MASK = 0xFFFFFFFF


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
        for k in range(NUM_PROFILES):
            for i, (name, width, reset) in enumerate(PG_REGS):
                self.fields[PG_BASE + 0x20 * k + 4 * i] = (("pg", k, name), width, reset, True)
            for i, (name, width, reset) in enumerate(PEND_REGS):
                self.fields[PEND_BASE + 0x20 * k + 4 * i] = (("pg", k, name), width, reset, True)
            for i, (name, width, reset) in enumerate(QC_REGS):
                self.fields[QC_BASE + 0x20 * k + 4 * i] = (("qc", k, name), width, reset, True)
        for p in range(16):
            for c in range(8):
                exists = p < ports and c < classes
                index = 8 * p + c
                for i, (name, width, reset) in enumerate(SCH_REGS):
                    self.fields[SCH_BASE + 8 * index + 4 * i] = (("sch", (p, c), name), width,
                                                                 reset, exists)
                for i, (name, width, reset) in enumerate(SHP_REGS):
                    self.fields[SHP_BASE + 16 * index + 4 * i] = (("sch", (p, c), name), width,
                                                                  reset, exists)
                self.fields[PG_PROFILE_BASE + 4 * index] = (("pgsel", (p, c), "profile"), 3, c,
                                                            exists)
                self.fields[Q_PROFILE_BASE + 4 * index] = (("qsel", (p, c), "profile"), 3, c,
                                                           exists)
            for i, (name, width, reset) in enumerate(PORT_SHP_REGS):
                self.fields[PORT_SHP_BASE + 8 * p + 4 * i] = (("pshp", p, name), width, reset,
                                                              p < ports)
        for c in range(8):
            for i, (name, width, reset) in enumerate(WD_REGS):
                self.fields[WD_BASE + 16 * c + 4 * i] = (("wd", c, name), width, reset,
                                                         c < classes)
        self.fields[REG_SHARED_SIZE] = (("glb", 0, "shared_size"), 16, self.shared_reset, True)
        self.fields[REG_DESC_RESERVE] = (("glb", 0, "desc_reserve"), 16, 0, True)
        self.fields[REG_PEND_RESERVE] = (("glb", 0, "pend_reserve"), 11, 0, True)
        self.fields[REG_WD_PRESCALE] = (("prescale", 0, "prescale"), 16, 0, True)
        self.shadow = {addr: (reset if exists else 0)
                       for addr, (_, _, reset, exists) in self.fields.items()}
        self.active = dict(self.shadow)

    def write(self, addr, data, strb=0xF):
        _, width, _, exists = self.fields[addr]
        if not exists:
            return
        mask = strobe_mask(strb)
        merged = (self.shadow[addr] & ~mask) | (data & mask)
        self.shadow[addr] = merged & ((1 << width) - 1)

    def commit(self):
        self.active = dict(self.shadow)

    def expected_outputs(self):
        """Active copy in the shape of every configuration output."""
        queues = self.ports * self.classes
        out = {
            "pg": [dict() for _ in range(NUM_PROFILES)],
            "qc": [dict() for _ in range(NUM_PROFILES)],
            "sch": [dict() for _ in range(queues)],
            "pgsel": [dict() for _ in range(queues)],
            "qsel": [dict() for _ in range(queues)],
            "pshp": [dict() for _ in range(self.ports)],
            "wd": [dict() for _ in range(self.classes)],
            "glb": {},
            "prescale": 0,
        }
        for addr, (key, _, _, exists) in self.fields.items():
            if not exists:
                continue
            kind, index, name = key
            value = self.active[addr]
            if kind in ("pg", "qc"):
                out[kind][index][name] = value
            elif kind in ("sch", "pgsel", "qsel"):
                p, c = index
                out[kind][p * self.classes + c][name] = value
            elif kind == "pshp":
                out[kind][index][name] = value
            elif kind == "wd":
                if name == "ctrl":
                    out["wd"][index].update(enable=value & 1, drop=value >> 1)
                else:
                    out["wd"][index][name] = value
            elif kind == "glb":
                out["glb"][name] = value
            else:
                out["prescale"] = value
        return out

    def lossless_of(self, port, group):
        """Active lossless bit of the ingress profile selected for (port, group)."""
        profile = self.active[PG_PROFILE_BASE + 4 * (8 * port + group)]
        return self.active[PG_BASE + 0x20 * profile]


OUTPUTS = ("o_pg_cfg", "o_q_cfg", "o_glb_cfg", "o_sch_cfg", "o_pg_profile", "o_q_profile",
           "o_port_shaper", "o_wd_prescale", "o_wd_cfg")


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
        for name in ("i_init_done", "i_port_empty", "i_port_idle", "i_port_busy", "i_drop_evt",
                     "i_disc_evt", "i_copy_drop", "i_mark_evt", "i_ing_cells", "i_ing_desc",
                     "i_q_cells", "i_q_desc", "i_shared_used", "i_headroom_used", "i_desc_used",
                     "i_free_count", "i_grp_rd_ack", "i_grp_rd_data", "i_pend_used",
                     "i_wd_storm_evt", "i_wd_restore_evt", "i_wd_state", "i_error"):
            getattr(dut, name).value = 0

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
            sample = {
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
                "grp_wr": int(dut.o_grp_wr.value),
                "grp_rd": int(dut.o_grp_rd_req.value),
            }
            for name in OUTPUTS:
                sample[name] = int(getattr(dut, name).value)
            self.samples[self.cycle] = sample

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

    async def config(self, addr, data, strb=0xF):
        await self.write(addr, data, strb)
        self.model.write(addr, data, strb)

    async def commit(self):
        await self.write(REG_CTRL, 1)
        self.model.commit()

    def current_outputs(self):
        return {name: int(getattr(self.dut, name).value) for name in OUTPUTS}

    def check_outputs(self, word=None):
        want = self.model.expected_outputs()
        word = word or self.current_outputs()
        queues = self.queues
        assert unpack_lanes(PG_STRUCT, word["o_pg_cfg"], NUM_PROFILES) == want["pg"], "o_pg_cfg"
        assert unpack_lanes(QC_STRUCT, word["o_q_cfg"], NUM_PROFILES) == want["qc"], "o_q_cfg"
        assert unpack(GLB_STRUCT, word["o_glb_cfg"]) == want["glb"], "o_glb_cfg"
        assert unpack_lanes(SCH_STRUCT, word["o_sch_cfg"], queues) == want["sch"], "o_sch_cfg"
        assert unpack_lanes(PROFILE_STRUCT, word["o_pg_profile"], queues) == want["pgsel"], \
            "o_pg_profile"
        assert unpack_lanes(PROFILE_STRUCT, word["o_q_profile"], queues) == want["qsel"], \
            "o_q_profile"
        assert unpack_lanes(SHAPER_STRUCT, word["o_port_shaper"], self.ports) == want["pshp"], \
            "o_port_shaper"
        assert word["o_wd_prescale"] == want["prescale"], "o_wd_prescale"
        assert unpack_lanes(WD_STRUCT, word["o_wd_cfg"], self.classes) == want["wd"], "o_wd_cfg"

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
    for addr in (REG_CTRL, REG_IRQ_STATUS, REG_IRQ_MASK, REG_FLUSH, REG_FLUSH_DONE,
                 REG_PEND_USED, REG_PEND_WATERMARK, REG_GRP_INDEX, REG_GRP_PORTS, REG_GRP_CMD,
                 REG_GRP_RD_DATA, REG_WD_STORM_COUNT, REG_ERROR_STATUS):
        assert await bench.read(addr) == 0, f"0x{addr:04x}"
    bench.check_outputs()
    for addr in sorted(bench.model.fields):
        assert await bench.read(addr) == bench.model.shadow[addr], f"0x{addr:04x}"
    assert bench.model.shared_reset == {(32768, 16, 8): 29568, (4096, 4, 4): 3552}[
        (bench.cells, bench.ports, bench.classes)]
    assert int(dut.o_grp_wr.value) == 0 and int(dut.o_grp_rd_req.value) == 0

    # status words follow their inputs
    values = [bench.rng.randrange(1 << 16) for _ in range(4)] + [bench.rng.randrange(1025)]
    dut.i_free_count.value = values[0]
    dut.i_shared_used.value = values[1]
    dut.i_headroom_used.value = values[2]
    dut.i_desc_used.value = values[3]
    dut.i_pend_used.value = values[4]
    dut.i_init_done.value = 1
    await bench.edge(2)
    for addr, value in zip((REG_FREE_COUNT, REG_SHARED_USED, REG_HEADROOM_USED, REG_DESC_USED,
                            REG_PEND_USED), values):
        assert await bench.read(addr) == value
    assert await bench.read(REG_STATUS) == 1


@cocotb.test()
async def config_shadow_and_commit(dut):
    """Every field is written into the shadow and reaches the units only at commit."""
    bench = await started(dut)
    addrs = sorted(bench.model.fields)
    for addr in addrs:
        await bench.config(addr, bench.rng.randrange(1 << 32))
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
    for addr in (PG_BASE + 4, SHP_BASE + 8, PG_PROFILE_BASE, WD_BASE + 4, PORT_SHP_BASE,
                 REG_WD_PRESCALE, REG_PEND_RESERVE, PEND_BASE + 0x24):
        await bench.config(addr, bench.rng.randrange(1 << 32))
    await bench.write(REG_CTRL, 0)
    await bench.edge(2)
    bench.check_outputs()
    await bench.write(REG_CTRL, 1, strb=0xE)
    await bench.edge(2)
    bench.check_outputs()
    await bench.commit()
    await bench.edge(2)
    bench.check_outputs()


@cocotb.test()
async def profile_selects(dut):
    """Each select reaches its own output entry, and the profiles stay eight in every build."""
    bench = await started(dut)
    for p in range(bench.ports):
        for c in range(bench.classes):
            await bench.config(PG_PROFILE_BASE + 4 * (8 * p + c), bench.rng.randrange(8))
            await bench.config(Q_PROFILE_BASE + 4 * (8 * p + c), bench.rng.randrange(8))
    for k in range(NUM_PROFILES):
        await bench.config(PG_BASE + 0x20 * k + 0x04, 100 + k)
        await bench.config(QC_BASE + 0x20 * k + 0x1C, 200 + k)
        await bench.config(PEND_BASE + 0x20 * k, 300 + k)
        await bench.config(PEND_BASE + 0x20 * k + 4, 400 + k)
    bench.check_outputs()
    await bench.commit()
    await bench.edge(2)
    bench.check_outputs()

    # entries beyond the build read zero and ignore writes
    if bench.ports < 16:
        await bench.write(PG_PROFILE_BASE + 4 * 8 * 15, 5)
        assert await bench.read(PG_PROFILE_BASE + 4 * 8 * 15) == 0
    if bench.classes < 8:
        await bench.write(Q_PROFILE_BASE + 4 * 7, 5)
        assert await bench.read(Q_PROFILE_BASE + 4 * 7) == 0


@cocotb.test()
async def slave_errors(dut):
    """Unmapped addresses and writes to read-only registers answer with pslverr."""
    bench = await started(dut)
    unmapped = [0x00A0, 0x00BC, 0x00FC - 0x40, 0x0308, 0x031C, 0x03E8, 0x0C0C, 0x0C7C, 0x0D00,
                0x0FFC, 0x1400, 0x1FFC, 0x2A00, 0x2FFC, 0x3800, 0x8000, 0xFFFC]
    for addr in unmapped:
        assert await bench.read(addr, error=True) == 0, f"0x{addr:04x}"
        await bench.write(addr, 0xFFFFFFFF, error=True)
    read_only = [REG_ID, REG_PARAMS, REG_STATUS, REG_FLUSH_DONE, REG_PEND_USED, REG_FREE_COUNT,
                 REG_SHARED_USED, REG_HEADROOM_USED, REG_DESC_USED, REG_GRP_RD_DATA,
                 WD_STATE_BASE, WD_STATE_BASE + 0x3C]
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
    await bench.config(SCH_BASE + 8 * (8 * 15 + 7), 0xFFFF)
    assert await bench.read(SCH_BASE + 8 * (8 * 15 + 7)) == bench.model.shadow[
        SCH_BASE + 8 * (8 * 15 + 7)]
    assert await bench.read(Q_CELLS_BASE + 0x1FC) == 0
    assert await bench.read(REG_ID + 3) == ID_VALUE


@cocotb.test()
async def byte_strobes(dut):
    """Only the strobed bytes of a write change."""
    bench = await started(dut)
    targets = [REG_SHARED_SIZE, REG_DESC_RESERVE, REG_PEND_RESERVE, REG_WD_PRESCALE,
               PG_BASE + 0x04, PG_BASE + 0x14, PEND_BASE + 0x20, QC_BASE + 0x20 + 0x1C,
               SCH_BASE + 8, SCH_BASE + 12, SHP_BASE + 0x10, SHP_BASE + 0x1C,
               PORT_SHP_BASE + 8, WD_BASE, WD_BASE + 0x18, PG_PROFILE_BASE + 4]
    for addr in targets:
        for strb in range(16):
            await bench.config(addr, bench.rng.randrange(1 << 32), strb)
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
    await bench.write(REG_IRQ_MASK, 0xFF, strb=0x2)
    assert await bench.read(REG_IRQ_MASK) == 0
    await bench.write(REG_IRQ_MASK, 0xFFFF, strb=0x1)
    assert await bench.read(REG_IRQ_MASK) == IRQ_ALL

    group_mask = bench.groups - 1
    index = 0
    for strb in (0x1, 0x2, 0x3, 0xF):
        data = bench.rng.randrange(1 << 32)
        await bench.write(REG_GRP_INDEX, data, strb=strb)
        mask = strobe_mask(strb)
        index = ((index & ~mask) | (data & mask)) & group_mask
        assert await bench.read(REG_GRP_INDEX) == index


class CountModel:
    def __init__(self, bench):
        self.bench = bench
        self.reason = [0] * 16
        self.drop = [0] * bench.queues
        self.mark = [0] * bench.queues

    def add(self, drops, marks, copies=()):
        bench = self.bench
        for event in drops:
            if event.get("valid"):
                self.reason[event["reason"]] += 1
                if event.get("queue_valid"):
                    self.drop[event["qid"]] += 1
        for event in marks:
            for port in range(bench.ports):
                if (event.get("ports", 0) >> port) & 1:
                    self.mark[bench.qid(port, event["tc"])] += 1
        for event in copies:
            for field, code in COPY_REASONS:
                for port in range(bench.ports):
                    if (event.get(field, 0) >> port) & 1:
                        self.reason[code] += 1
                        self.drop[bench.qid(port, event["tc"])] += 1

    def saturate(self):
        self.reason = [min(v, WORD_MASK) for v in self.reason]
        self.drop = [min(v, WORD_MASK) for v in self.drop]
        self.mark = [min(v, WORD_MASK) for v in self.mark]


async def drive_events(bench, drops, marks, copies=({}, {})):
    """Present four drop lanes (two drops, two discards), two mark and two copy lanes."""
    dut = bench.dut
    await RisingEdge(dut.i_clk)
    dut.i_drop_evt.value = pack_lanes(DROP_EVT_STRUCT, drops[0:2])
    dut.i_disc_evt.value = pack_lanes(DROP_EVT_STRUCT, drops[2:4])
    dut.i_mark_evt.value = pack_lanes(MARK_EVT_STRUCT, marks)
    dut.i_copy_drop.value = pack_lanes(COPY_DROP_STRUCT, copies)


async def idle_events(bench):
    dut = bench.dut
    await RisingEdge(dut.i_clk)
    dut.i_drop_evt.value = 0
    dut.i_disc_evt.value = 0
    dut.i_mark_evt.value = 0
    dut.i_copy_drop.value = 0


async def check_counters(bench, model):
    for r in range(16):
        assert await bench.read(DROP_COUNT_BASE + 4 * r) == model.reason[r], r
    for p in range(16):
        for c in range(8):
            index = 8 * p + c
            drop = mark = 0
            if bench.index_exists(p, c):
                drop = model.drop[bench.qid(p, c)]
                mark = model.mark[bench.qid(p, c)]
            assert await bench.read(Q_DROP_BASE + 4 * index) == drop, (p, c)
            assert await bench.read(Q_MARK_BASE + 4 * index) == mark, (p, c)


def random_mask(bench, density):
    return sum(1 << p for p in range(bench.ports) if bench.rng.random() < density)


@cocotb.test()
async def event_counters(dut):
    """Every event of a crowded cycle counts, random traffic, and clears."""
    bench = await started(dut)
    model = CountModel(bench)
    port, cls = bench.ports - 1, bench.classes - 1
    qid = bench.qid(port, cls)
    all_ports = (1 << bench.ports) - 1

    # four packet events and every port of both copy lanes to one reason in one cycle
    same = {"valid": 1, "reason": DROP_QUEUE_CELLS, "queue_valid": 1, "qid": qid}
    marks = [{"tc": cls, "ports": 1 << port}, {"tc": cls, "ports": all_ports}]
    copies = [{"tc": cls, "cells": all_ports}, {"tc": cls, "cells": all_ports}]
    await drive_events(bench, [same] * 4, marks, copies)
    model.add([same] * 4, marks, copies)
    await idle_events(bench)
    await bench.edge(2)
    assert await bench.read(DROP_COUNT_BASE + 4 * DROP_QUEUE_CELLS) == 4 + 2 * bench.ports
    assert await bench.read(Q_DROP_BASE + 4 * (8 * port + cls)) == 6
    assert await bench.read(Q_MARK_BASE + 4 * (8 * port + cls)) == 2

    # one queue hit by every copy reason on both lanes and four packet events
    copies = [{"tc": cls, "cells": 1 << port, "desc": 1 << port, "flush": 1 << port,
               "watchdog": 1 << port}] * 2
    await drive_events(bench, [same] * 4, [{}, {}], copies)
    model.add([same] * 4, [], copies)
    await idle_events(bench)
    await bench.edge(2)
    assert await bench.read(Q_DROP_BASE + 4 * (8 * port + cls)) == model.drop[qid]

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
        marks = [{"tc": bench.rng.randrange(bench.classes), "ports": random_mask(bench, 0.3)}
                 for _ in range(2)]
        copies = []
        for _ in range(2):
            copy = {"tc": bench.rng.randrange(bench.classes)}
            if bench.rng.random() < 0.5:
                for field, _ in COPY_REASONS:
                    copy[field] = random_mask(bench, 0.2)
            copies.append(copy)
        await drive_events(bench, drops, marks, copies)
        model.add(drops, marks, copies)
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
            lanes = unpack_lanes(DROP_EVT_STRUCT, bench.samples[cycle]["drop_evt"], 2) \
                + unpack_lanes(DROP_EVT_STRUCT, bench.samples[cycle]["disc_evt"], 2)
            count += sum(1 for e in lanes if e["valid"] and e["queue_valid"] and e["qid"] == qid)
        assert await bench.read(addr) == count, offset


@cocotb.test()
async def watermark(dut):
    """The watermarks hold the highest count, and a write loads the current count."""
    bench = await started(dut)
    width = 16
    levels = [[0] * bench.queues]
    marks = [0] * bench.queues
    pend_mark = 0
    pend = 0
    for _ in range(60):
        cells = [bench.rng.randrange(1 << width) if bench.rng.random() < 0.3 else
                 bench.rng.randrange(64) for _ in range(bench.queues)]
        pend = bench.rng.randrange(1025)
        await RisingEdge(dut.i_clk)
        dut.i_q_cells.value = sum(v << (width * q) for q, v in enumerate(cells))
        dut.i_pend_used.value = pend
        levels.append(cells)
        marks = [max(m, v) for m, v in zip(marks, cells)]
        pend_mark = max(pend_mark, pend)
    await bench.edge(2)
    for p in range(16):
        for c in range(8):
            want = marks[bench.qid(p, c)] if bench.index_exists(p, c) else 0
            assert await bench.read(Q_WATERMARK_BASE + 4 * (8 * p + c)) == want, (p, c)
    assert await bench.read(REG_PEND_WATERMARK) == pend_mark

    # clear loads the current count, then the maximum resumes
    q = bench.qid(bench.ports - 1, 0)
    addr = Q_WATERMARK_BASE + 4 * (8 * (bench.ports - 1))
    current = levels[-1][q]
    await bench.write(addr, 0)
    assert await bench.read(addr) == current
    await bench.write(REG_PEND_WATERMARK, 0)
    assert await bench.read(REG_PEND_WATERMARK) == pend
    cells = list(levels[-1])
    cells[q] = current + 1 if current < COUNT_MASK else current
    await RisingEdge(dut.i_clk)
    dut.i_q_cells.value = sum(v << (width * i) for i, v in enumerate(cells))
    dut.i_pend_used.value = pend + 1 if pend < 1024 else pend
    cells[q] = 0
    await RisingEdge(dut.i_clk)
    dut.i_q_cells.value = sum(v << (width * i) for i, v in enumerate(cells))
    dut.i_pend_used.value = 0
    await bench.edge(2)
    assert await bench.read(addr) == min(current + 1, COUNT_MASK)
    assert await bench.read(REG_PEND_WATERMARK) == min(pend + 1, 1024)


@cocotb.test()
async def level_arrays(dut):
    """Ingress, queue and storm state levels read from their inputs, absent entries read zero."""
    bench = await started(dut)
    ing_cells = [[bench.rng.randrange(1 << 16) for _ in range(bench.classes)]
                 for _ in range(bench.ports)]
    ing_desc = [[bench.rng.randrange(1 << 16) for _ in range(bench.classes)]
                for _ in range(bench.ports)]
    q_cells = [bench.rng.randrange(1 << 16) for _ in range(bench.queues)]
    q_desc = [bench.rng.randrange(1 << 16) for _ in range(bench.queues)]
    wd_state = [bench.rng.randrange(2) for _ in range(bench.queues)]

    def flat2(values):
        return sum(v << (16 * (p * bench.classes + c))
                   for p, row in enumerate(values) for c, v in enumerate(row))

    dut.i_ing_cells.value = flat2(ing_cells)
    dut.i_ing_desc.value = flat2(ing_desc)
    dut.i_q_cells.value = sum(v << (16 * q) for q, v in enumerate(q_cells))
    dut.i_q_desc.value = sum(v << (16 * q) for q, v in enumerate(q_desc))
    dut.i_wd_state.value = sum(v << q for q, v in enumerate(wd_state))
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
        state = 0
        if p < bench.ports:
            state = sum(wd_state[bench.qid(p, c)] << c for c in range(bench.classes))
        assert await bench.read(WD_STATE_BASE + 4 * p) == state, p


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


async def pulse(bench, name, value):
    """Drive one input for exactly one cycle."""
    await RisingEdge(bench.dut.i_clk)
    getattr(bench.dut, name).value = value
    await RisingEdge(bench.dut.i_clk)
    getattr(bench.dut, name).value = 0


async def expect_irq(bench, bit, status=None):
    """The status bit is set, drives o_irq only while unmasked, and W1C clears it."""
    dut = bench.dut
    await bench.edge(1)
    assert await bench.read(REG_IRQ_STATUS) == (bit if status is None else status)
    assert int(dut.o_irq.value) == 0
    await bench.write(REG_IRQ_MASK, bit)
    await bench.edge(2)
    assert int(dut.o_irq.value) == 1
    await bench.write(REG_IRQ_MASK, IRQ_ALL & ~bit)
    await bench.edge(2)
    assert int(dut.o_irq.value) == 0
    await bench.write(REG_IRQ_STATUS, bit)
    await bench.write(REG_IRQ_MASK, 0)
    assert await bench.read(REG_IRQ_STATUS) == 0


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
    await bench.write(REG_IRQ_MASK, 0)

    # watchdog storm and restore from any queue
    for name, bit in (("i_wd_storm_evt", IRQ_WD_STORM), ("i_wd_restore_evt", IRQ_WD_RESTORE)):
        for queue in (0, bench.queues - 1):
            await pulse(bench, name, 1 << queue)
            await expect_irq(bench, bit)

    # every error bit sets its sticky bit and the error interrupt
    errors = 0
    for bit in (0, 5, 15):
        await pulse(bench, "i_error", 1 << bit)
        errors |= 1 << bit
        assert await bench.read(REG_ERROR_STATUS) == errors
        await expect_irq(bench, IRQ_ERROR)
    await bench.write(REG_ERROR_STATUS, 1 << 5)
    assert await bench.read(REG_ERROR_STATUS) == errors & ~(1 << 5)
    await bench.write(REG_ERROR_STATUS, 0xFFFF, strb=0x2)
    assert await bench.read(REG_ERROR_STATUS) == 1
    await bench.write(REG_ERROR_STATUS, 0xFFFFFFFF)
    assert await bench.read(REG_ERROR_STATUS) == 0
    assert await bench.read(REG_IRQ_STATUS) == 0


@cocotb.test()
async def pending_full_interrupt(dut):
    """Only a pending-full drop of a lossless ingress profile interrupts, found through the selects."""
    bench = await started(dut)
    port, group = bench.ports - 1, bench.classes - 1

    async def strike(lane, reason=DROP_PENDING_FULL, where=(port, group)):
        drops = [{}, {}, {}, {}]
        drops[lane] = {"valid": 1, "reason": reason, "port": where[0], "pg": where[1]}
        await drive_events(bench, drops, [{}, {}])
        await idle_events(bench)
        await bench.edge(1)
        return await bench.read(REG_IRQ_STATUS)

    # lossy at reset
    assert await strike(0) == 0
    assert await strike(1) == 0

    # profile 5 made lossless and selected for (port, group) only
    await bench.config(PG_BASE + 0x20 * 5, 1)
    await bench.config(PG_PROFILE_BASE + 4 * (8 * port + group), 5)
    assert await strike(0) == 0, "the shadow alone must not count"
    await bench.commit()
    assert bench.model.lossless_of(port, group) == 1
    for lane in range(2):
        assert await strike(lane) == IRQ_PENDING_FULL, lane
        await bench.write(REG_IRQ_STATUS, IRQ_PENDING_FULL)
    assert await strike(0, where=(0, 0)) == 0
    assert await strike(0, reason=DROP_HEADROOM) == IRQ_HEADROOM_DROP
    await bench.write(REG_IRQ_STATUS, IRQ_ALL)

    # a discard lane never interrupts
    drops = [{}, {}, {"valid": 1, "reason": DROP_PENDING_FULL, "port": port, "pg": group}, {}]
    await drive_events(bench, drops, [{}, {}])
    await idle_events(bench)
    assert await bench.read(REG_IRQ_STATUS) == 0

    await pulse(bench, "i_drop_evt", pack_lanes(DROP_EVT_STRUCT, [
        {"valid": 1, "reason": DROP_PENDING_FULL, "port": port, "pg": group}, {}]))
    await expect_irq(bench, IRQ_PENDING_FULL)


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
            dut.i_drop_evt.value = pack_lanes(DROP_EVT_STRUCT, [event, {}])
            await RisingEdge(dut.i_clk)
            dut.i_drop_evt.value = 0

        task = cocotb.start_soon(strike())
        await bench.write(REG_IRQ_STATUS, IRQ_HEADROOM_DROP)
        await task
        assert await bench.read(REG_IRQ_STATUS) == expect, lead
        await bench.write(REG_IRQ_STATUS, 0xFFFFFFFF)


@cocotb.test()
async def error_meets_clear(dut):
    """An error pulse in the cycle of its W1C clear survives, one a cycle earlier does not."""
    bench = await started(dut)
    bit = 1 << 3
    for lead, expect in ((0, bit), (1, 0)):
        await pulse(bench, "i_error", bit)
        assert await bench.read(REG_ERROR_STATUS) == bit

        async def strike():
            while True:
                await FallingEdge(dut.i_clk)
                if int(dut.i_psel.value) and not int(dut.i_penable.value):
                    break
            await RisingEdge(dut.i_clk)
            if lead == 0:
                await RisingEdge(dut.i_clk)
            dut.i_error.value = bit
            await RisingEdge(dut.i_clk)
            dut.i_error.value = 0

        task = cocotb.start_soon(strike())
        await bench.write(REG_ERROR_STATUS, bit)
        await task
        assert await bench.read(REG_ERROR_STATUS) == expect, lead
        assert await bench.read(REG_IRQ_STATUS) == IRQ_ERROR, lead
        await bench.write(REG_ERROR_STATUS, 0xFFFFFFFF)
        await bench.write(REG_IRQ_STATUS, 0xFFFFFFFF)


@cocotb.test()
async def queue_counter_phases(dut):
    """Queue counters read at every phase of the counter sweep, including the cycle in
    which the sweep writes back the entry being read."""
    bench = await started(dut)
    model = CountModel(bench)
    port, cls = bench.ports - 1, 0
    qid = bench.qid(port, cls)
    forwarded = 0

    async def watch():
        nonlocal forwarded
        while True:
            await RisingEdge(dut.i_clk)
            forwarded += int(dut.u_cnt.bus_forward.value)

    watcher = cocotb.start_soon(watch())
    drop = {"valid": 1, "reason": DROP_QUEUE_CELLS, "queue_valid": 1, "qid": qid}
    mark = {"tc": cls, "ports": 1 << port}
    for delay in range(bench.queues + 1):
        await drive_events(bench, [drop, {}, {}, {}], [mark, {}])
        model.add([drop], [mark])
        await idle_events(bench)
        await bench.edge(2 + delay)
        assert await bench.read(Q_DROP_BASE + 4 * (8 * port + cls)) == model.drop[qid], delay
        assert await bench.read(Q_MARK_BASE + 4 * (8 * port + cls)) == model.mark[qid], delay
    watcher.cancel()
    assert forwarded, "no read met the sweep writing its entry"


@cocotb.test()
async def counter_saturation(dut):
    """32-bit counters stop at 0xFFFFFFFF, raise the saturation interrupt, and count after a clear."""
    bench = await started(dut)
    model = CountModel(bench)
    port, cls = 1, 1
    qid = bench.qid(port, cls)
    top = 0xFFFFFFFE
    cycles = {}

    async def preload():
        # the queue counters are one RAM entry, loaded in the cycle after the sweep
        # has written it back, with nothing waiting to be added
        while True:
            await RisingEdge(dut.i_clk)
            if int(dut.u_cnt.visit_valid_r.value) and int(dut.u_cnt.visit_r.value) == qid:
                break
        await RisingEdge(dut.i_clk)
        dut.u_cnt.reason_count_r.value = top << (32 * DROP_QUEUE_CELLS)
        dut.u_cnt.u_count.mem[qid].value = top << 32 | top
        dut.u_cnt.storm_count_r.value = top
        model.reason[DROP_QUEUE_CELLS] = top
        model.drop[qid] = top
        model.mark[qid] = top

    await preload()
    assert await bench.read(REG_IRQ_STATUS) == 0

    # four events on 0xFFFFFFFE stop at the top, so do 36 at once on DROP_COUNT
    same = {"valid": 1, "reason": DROP_QUEUE_CELLS, "queue_valid": 1, "qid": qid}
    all_ports = (1 << bench.ports) - 1
    copies = [{"tc": cls, "cells": all_ports}] * 2
    marks = [{"tc": cls, "ports": 1 << port}] * 2
    await drive_events(bench, [same] * 4, marks, copies)
    model.add([same] * 4, marks, copies)
    cycles["event"] = bench.cycle + 1
    await drive_events(bench, [same] * 4, marks[:1] + [{}], copies)
    model.add([same] * 4, marks[:1], copies)
    await idle_events(bench)
    await pulse(bench, "i_wd_storm_evt", (1 << bench.queues) - 1)
    await bench.edge(2)
    model.saturate()
    await check_counters(bench, model)
    assert await bench.read(REG_WD_STORM_COUNT) == WORD_MASK
    assert await bench.read(REG_IRQ_STATUS) == IRQ_COUNTER_SAT | IRQ_WD_STORM

    # the status bit comes back while any counter holds the top
    await bench.write(REG_IRQ_STATUS, IRQ_ALL)
    assert await bench.read(REG_IRQ_STATUS) == IRQ_COUNTER_SAT
    for addr in (DROP_COUNT_BASE + 4 * DROP_QUEUE_CELLS, Q_DROP_BASE + 4 * (8 * port + cls),
                 Q_MARK_BASE + 4 * (8 * port + cls), REG_WD_STORM_COUNT):
        await bench.write(addr, 0)
    model.reason[DROP_QUEUE_CELLS] = 0
    model.drop[qid] = 0
    model.mark[qid] = 0
    await bench.write(REG_IRQ_STATUS, IRQ_COUNTER_SAT)
    assert await bench.read(REG_IRQ_STATUS) == 0

    # counting resumes from zero
    await drive_events(bench, [same] * 4, marks, copies)
    model.add([same] * 4, marks, copies)
    await idle_events(bench)
    await bench.edge(2)
    await check_counters(bench, model)

    # the interrupt follows two edges after the top is reached
    await bench.write(REG_IRQ_MASK, IRQ_COUNTER_SAT)
    await RisingEdge(dut.i_clk)
    dut.u_cnt.storm_count_r.value = top
    first = bench.cycle + 1
    await pulse(bench, "i_wd_storm_evt", 1)
    await bench.edge(6)
    irq = [bench.samples[c]["irq"] for c in range(first, first + 7)]
    # storm pulse in cycle first+1, counted at the second edge, flag, status, then o_irq
    assert irq == [0, 0, 0, 0, 0, 0, 1], irq


@cocotb.test()
async def storm_counter(dut):
    """Every storm event counts, however many queues enter the storm in one cycle."""
    bench = await started(dut)
    total = 0
    for _ in range(200):
        events = sum(1 << q for q in range(bench.queues) if bench.rng.random() < 0.2)
        if bench.rng.random() < 0.05:
            events = (1 << bench.queues) - 1
        await RisingEdge(dut.i_clk)
        dut.i_wd_storm_evt.value = events
        total += bin(events).count("1")
    await RisingEdge(dut.i_clk)
    dut.i_wd_storm_evt.value = 0
    await bench.edge(2)
    assert await bench.read(REG_WD_STORM_COUNT) == total
    await bench.write(REG_WD_STORM_COUNT, 0x1234, strb=0x4)
    assert await bench.read(REG_WD_STORM_COUNT) == 0


class GroupTable:
    """Stand-in for tn_mcr: takes table writes and answers readback after a delay."""

    def __init__(self, bench, delays):
        self.bench = bench
        self.entries = {}
        self.delays = delays
        self.requests = 0

    async def run(self):
        dut = self.bench.dut
        extra = 0xFFFF & ~((1 << self.bench.ports) - 1)
        pending = []
        while True:
            await FallingEdge(dut.i_clk)
            wr = unpack(GRP_WR_STRUCT, int(dut.o_grp_wr.value))
            rd = unpack(GRP_RD_STRUCT, int(dut.o_grp_rd_req.value))
            if wr["valid"]:
                self.entries[wr["group"]] = wr["ports"]
            if rd["valid"]:
                self.requests += 1
                pending.append([self.delays.pop(0) if self.delays else 2,
                                self.entries.get(rd["group"], 0)])
            ack = bool(pending) and pending[0][0] == 0
            dut.i_grp_rd_ack.value = int(ack)
            # bits at and above NUM_PORTS are set to show that tn_csr drops them
            dut.i_grp_rd_data.value = pending[0][1] | extra if ack else 0xFFFF
            if ack:
                pending.pop(0)
            for entry in pending:
                entry[0] -= 1


def pulses(bench, key, layout, first):
    """Cycles and contents of the valid pulses on a group table output since a cycle."""
    found = []
    for cycle in range(max(first, 1), bench.cycle + 1):
        value = unpack(layout, bench.samples[cycle][key])
        if value["valid"]:
            found.append((cycle, value))
    return found


async def poll_group(bench, reads=40):
    for _ in range(reads):
        value = await bench.read(REG_GRP_RD_DATA)
        if value & GRP_VALID:
            return value
    return value


@cocotb.test()
async def group_table(dut):
    """Write and read commands, index and mask widths, a read while waiting, and the valid bit."""
    bench = await started(dut)
    table = GroupTable(bench, delays=[0, 5, 30, 1])
    cocotb.start_soon(table.run())
    port_mask = (1 << bench.ports) - 1
    model = {}
    begin = bench.cycle

    # no command reaches the table before the initialization sweep ends
    await bench.write(REG_GRP_INDEX, 1)
    await bench.write(REG_GRP_PORTS, 1)
    await bench.write(REG_GRP_CMD, GRP_CMD_WRITE)
    await bench.write(REG_GRP_CMD, GRP_CMD_READ)
    await bench.edge(4)
    assert pulses(bench, "grp_wr", GRP_WR_STRUCT, begin) == []
    assert pulses(bench, "grp_rd", GRP_RD_STRUCT, begin) == []
    assert await bench.read(REG_GRP_RD_DATA) == 0
    dut.i_init_done.value = 1

    # writes: one pulse per command with the staged index and mask
    for _ in range(12):
        group = bench.rng.randrange(bench.groups)
        ports = bench.rng.randrange(1 << 16)
        await bench.write(REG_GRP_INDEX, group | (bench.rng.randrange(16) << 12))
        await bench.write(REG_GRP_PORTS, ports)
        assert await bench.read(REG_GRP_INDEX) == group
        assert await bench.read(REG_GRP_PORTS) == ports & port_mask
        start = bench.cycle
        await bench.write(REG_GRP_CMD, GRP_CMD_WRITE)
        await bench.edge(2)
        done = bench.completion(REG_GRP_CMD, 1, start)
        assert pulses(bench, "grp_wr", GRP_WR_STRUCT, start) == [
            (done + 1, {"valid": 1, "group": group, "ports": ports & port_mask})]
        model[group] = ports & port_mask
        assert await bench.read(REG_GRP_CMD) == 0

    # commands 0 and 3 and a command without byte 0 do nothing
    start = bench.cycle
    for value, strb in ((0, 0xF), (3, 0xF), (GRP_CMD_WRITE, 0xE), (GRP_CMD_READ, 0x2)):
        await bench.write(REG_GRP_CMD, value, strb=strb)
    await bench.edge(4)
    assert pulses(bench, "grp_wr", GRP_WR_STRUCT, start) == []
    assert pulses(bench, "grp_rd", GRP_RD_STRUCT, begin) == []

    # reads, the first answered in the cycle of its request
    for group in list(model)[:4]:
        await bench.write(REG_GRP_INDEX, group)
        start = bench.cycle
        await bench.write(REG_GRP_CMD, GRP_CMD_READ)
        await bench.edge(1)
        done = bench.completion(REG_GRP_CMD, 1, start)
        assert pulses(bench, "grp_rd", GRP_RD_STRUCT, start) == [
            (done + 1, {"valid": 1, "group": group})]
        assert await poll_group(bench) == GRP_VALID | model[group]

    # a read given while one waits is ignored, and valid stays low until the answer
    table.delays = [60]
    groups = list(model)
    await bench.write(REG_GRP_INDEX, groups[0])
    await bench.write(REG_GRP_CMD, GRP_CMD_READ)
    assert await bench.read(REG_GRP_RD_DATA) & GRP_VALID == 0
    requests = table.requests
    await bench.write(REG_GRP_INDEX, groups[1])
    await bench.write(REG_GRP_CMD, GRP_CMD_READ)
    await bench.edge(2)
    assert table.requests == requests
    assert await poll_group(bench) == GRP_VALID | model[groups[0]]

    # a write then a read of one group returns the new mask
    await bench.write(REG_GRP_PORTS, 0x5A5A)
    await bench.write(REG_GRP_CMD, GRP_CMD_WRITE)
    await bench.write(REG_GRP_CMD, GRP_CMD_READ)
    assert await poll_group(bench) == GRP_VALID | (0x5A5A & port_mask)

    # the group registers are not shadowed and a commit sends nothing
    start = bench.cycle
    await bench.write(REG_CTRL, 1)
    await bench.edge(3)
    assert pulses(bench, "grp_wr", GRP_WR_STRUCT, start) == []


@cocotb.test()
async def back_to_back(dut):
    """Random reads and writes issued back to back, with random protection attributes."""
    bench = await started(dut)
    config = sorted(bench.model.fields)
    unmapped = [0x00A0, 0x0084 + 0x20, 0x0300 + 0x0C, 0x0C0C, 0x0A00 + 0x400, 0x1404, 0x2A04,
                0x3800, 0x7FFC]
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
    targets = [(PG_BASE + 4, 16), (PG_PROFILE_BASE + 4 * 2, 2), (SHP_BASE + 4, 0),
               (REG_GRP_INDEX, 0), (REG_WD_STORM_COUNT, 0)]
    for lead in (1, 2):
        for addr, reset in targets:
            await bench.write(PG_BASE + 4, 99)
            await bench.write(PG_PROFILE_BASE + 4 * 2, 7)
            await bench.write(SHP_BASE + 4, 1234)
            await bench.write(REG_GRP_INDEX, 1)
            await bench.write(REG_CTRL, 1)
            await drive_events(bench, [{"valid": 1, "reason": 1}] * 4, [{}, {}])
            await idle_events(bench)
            await pulse(bench, "i_wd_storm_evt", 1)
            await pulse(bench, "i_error", 1)
            dut.i_rst_n.value = 0
            await bench.edge(3)
            # the host starts the setup phase at the first edge after it is queued
            bench.host.read_nowait(addr)
            await bench.edge(lead - 1)
            await RisingEdge(dut.i_clk)
            dut.i_rst_n.value = 1
            await bench.host.wait()
            assert bench.host.queue_rx.popleft()[0] == reset.to_bytes(4, "little"), (lead, addr)
            bench.model = RegModel(bench.ports, bench.cells, bench.classes, bench.groups)
            bench.check_outputs()
            assert await bench.read(DROP_COUNT_BASE + 4) == 0
            assert await bench.read(REG_IRQ_STATUS) == 0
            assert await bench.read(REG_ERROR_STATUS) == 0

    # a write in the first cycle after reset lands too
    dut.i_rst_n.value = 0
    await bench.edge(3)
    bench.host.write_nowait(Q_PROFILE_BASE + 4, 6)
    await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    await bench.host.wait()
    bench.host.queue_rx.clear()
    bench.model = RegModel(bench.ports, bench.cells, bench.classes, bench.groups)
    bench.model.write(Q_PROFILE_BASE + 4, 6)
    assert await bench.read(Q_PROFILE_BASE + 4) == bench.model.shadow[Q_PROFILE_BASE + 4]


CONFIGS = [(16, 32768, 8, 4096), (4, 4096, 4, 256)]


@pytest.mark.parametrize("ports,cells,classes,groups", CONFIGS)
def test_csr(ports, cells, classes, groups, monkeypatch):
    monkeypatch.setenv("TN_CSR_PORTS", str(ports))
    monkeypatch.setenv("TN_CSR_CELLS", str(cells))
    monkeypatch.setenv("TN_CSR_CLASSES", str(classes))
    monkeypatch.setenv("TN_CSR_GROUPS", str(groups))
    sources = [tn_runner.RTL / name for name in
               ("tn_pkg.sv", "tn_ram_1r1w.sv", "tn_csr_cfg.sv", "tn_csr_sch.sv", "tn_csr_cnt.sv",
                "tn_csr.sv")]
    tn_runner.run("tn_csr", sources, "test_csr", f"csr/csr_{ports}x{cells}",
                  parameters={"NUM_PORTS": ports, "NUM_CELLS": cells, "NUM_CLASSES": classes,
                              "NUM_GROUPS": groups},
                  test_dirs=[tn_runner.ROOT / "dv" / "unit"])
