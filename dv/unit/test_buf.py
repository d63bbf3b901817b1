"""Smoke test of tn_buf: data, link and skip round trips, link write pairs, bank scheduling."""

import os
import random
from collections import deque

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import tn_runner
import watchdog

NUM_BANKS = 8
CELL_W = 15
PORT_W = 4
CELL_BITS = 1024
WR_W = 1 + PORT_W + CELL_W + 1 + CELL_W
RET_W = 1 + PORT_W + CELL_W + CELL_W
LNK_REQ_W = 1 + CELL_W
LNK_RET_W = 1 + CELL_W + CELL_W

# fixed latencies stated in the unit notes
READ_LATENCY = 5
LINK_LATENCY = 5
CYCLE_BUDGET = 4000


def value(handle):
    raw = handle.value
    if hasattr(raw, "to_unsigned"):
        return raw.to_unsigned()
    return int(raw)


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def pack_wr(valid, port, addr, link_valid, link_prev):
    word = valid
    word = (word << PORT_W) | port
    word = (word << CELL_W) | addr
    word = (word << 1) | link_valid
    return (word << CELL_W) | link_prev


class Bench:
    """Reference memory of cells and links, and the expected returns in flight."""

    def __init__(self, dut):
        self.dut = dut
        self.num_ports = len(dut.i_rd_req)
        self.data = {}
        self.link = {}
        self.skip_checked = False
        self.lnk_wait = [0, 0]
        self.lnk_max_wait = 0
        self.cycle = 0
        self.rd_expect = []
        self.lnk_expect = deque()
        self.returns = 0
        self.lnk_returns = 0
        self.rd_req = [None] * self.num_ports
        self.wait = [0] * self.num_ports
        self.max_wait = 0
        self.wr_lanes = [None, None]
        self.lnk_lanes = [None, None]
        self.bank_free = (1 << NUM_BANKS) - 1

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        watchdog.start(dut.i_clk, CYCLE_BUDGET)
        dut.i_rst_n.value = 0
        dut.i_wr.value = 0
        dut.i_wr_data.value = 0
        dut.i_rd_req.value = 0
        dut.i_rd_cell.value = 0
        dut.i_lnk_req.value = 0
        await ClockCycles(dut.i_clk, 4)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def drive(self):
        dut = self.dut
        wr = 0
        wr_data = 0
        for lane in (1, 0):
            entry = self.wr_lanes[lane]
            wr <<= WR_W
            wr_data <<= CELL_BITS
            if entry is not None:
                addr, prev, payload = entry
                wr |= pack_wr(1, lane, addr, prev is not None, prev or 0)
                wr_data |= payload
        dut.i_wr.value = wr
        dut.i_wr_data.value = wr_data
        req = 0
        cells = 0
        for port in reversed(range(self.num_ports)):
            cells <<= CELL_W
            if self.rd_req[port] is not None:
                req |= 1 << port
                cells |= self.rd_req[port]
        dut.i_rd_req.value = req
        dut.i_rd_cell.value = cells
        lnk = 0
        for lane in (1, 0):
            lnk <<= LNK_REQ_W
            if self.lnk_lanes[lane] is not None:
                lnk |= (1 << CELL_W) | self.lnk_lanes[lane]
        dut.i_lnk_req.value = lnk

    def commit_writes(self):
        """The model takes a write lane in the cycle it is presented."""
        for entry in self.wr_lanes:
            if entry is not None:
                addr, prev, payload = entry
                self.data[addr] = payload
                if prev is not None:
                    self.link[prev] = addr

    def check_returns(self):
        dut = self.dut
        ret = value(dut.o_rd_ret)
        rd_data = value(dut.o_rd_data)
        for lane in range(2):
            word = field(ret, lane * RET_W, RET_W)
            if not field(word, RET_W - 1, 1):
                continue
            port = field(word, 2 * CELL_W, PORT_W)
            addr = field(word, CELL_W, CELL_W)
            nxt = field(word, 0, CELL_W)
            match = [e for e in self.rd_expect if e[:3] == (self.cycle, port, addr)]
            assert match, f"unexpected read return of cell {addr:#x} to port {port}"
            self.rd_expect.remove(match[0])
            _, _, _, exp_data, exp_next = match[0]
            skip = field(value(dut.o_rd_skip), lane * CELL_W, CELL_W)
            exp_skip = self.link.get(exp_next) if exp_next is not None else None
            if self.skip_checked and exp_skip is not None:
                assert skip == exp_skip, f"skip of {addr:#x}: {skip:#x}, expected {exp_skip:#x}"
            assert field(rd_data, lane * CELL_BITS, CELL_BITS) == exp_data, f"data of {addr:#x}"
            if exp_next is not None:
                assert nxt == exp_next, f"link of {addr:#x}: {nxt:#x}, expected {exp_next:#x}"
            self.returns += 1
        assert all(e[0] > self.cycle for e in self.rd_expect), "read return missing"
        lret = value(dut.o_lnk_ret)
        for lane in range(2):
            word = field(lret, lane * LNK_RET_W, LNK_RET_W)
            if not field(word, LNK_RET_W - 1, 1):
                continue
            addr = field(word, CELL_W, CELL_W)
            nxt = field(word, 0, CELL_W)
            assert self.lnk_expect, f"unexpected link return of cell {addr:#x}"
            due, exp_addr, exp_next = self.lnk_expect.popleft()
            assert self.cycle == due, f"link read of {addr:#x} returned at {self.cycle}, due {due}"
            assert addr == exp_addr, "link return out of order"
            assert exp_next is None or nxt == exp_next, f"link of {addr:#x}: {nxt:#x}, expected {exp_next:#x}"
            self.lnk_returns += 1

    async def step(self):
        """One cycle: drive at the falling edge, settle, then sample grants and returns."""
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        self.drive()
        self.commit_writes()
        await ReadOnly()
        self.check_returns()
        gnt = value(dut.o_rd_gnt)
        granted_banks = []
        for port in range(self.num_ports):
            cell = self.rd_req[port]
            if cell is None:
                continue
            if gnt >> port & 1:
                granted_banks.append(cell % NUM_BANKS)
                self.rd_expect.append((self.cycle + READ_LATENCY, port, cell,
                                       self.data.get(cell), self.link.get(cell)))
                self.max_wait = max(self.max_wait, self.wait[port] + 1)
                self.wait[port] = 0
                self.rd_req[port] = None
            else:
                self.wait[port] += 1
        assert len(granted_banks) <= 2 and len(set(granted_banks)) == len(granted_banks)
        lgnt = value(dut.o_lnk_gnt)
        lnk_banks = []
        for lane in range(2):
            cell = self.lnk_lanes[lane]
            if cell is not None and lgnt >> lane & 1:
                lnk_banks.append(cell % NUM_BANKS)
                self.lnk_expect.append((self.cycle + LINK_LATENCY, cell, self.link.get(cell)))
                self.lnk_lanes[lane] = None
                self.lnk_max_wait = max(self.lnk_max_wait, self.lnk_wait[lane] + 1)
                self.lnk_wait[lane] = 0
            elif cell is not None:
                self.lnk_wait[lane] += 1
        assert len(set(lnk_banks)) == len(lnk_banks), "two link reads in one bank"
        self.wr_lanes = [None, None]
        self.bank_free = value(dut.o_wr_bank_free)

    async def drain(self):
        for _ in range(READ_LATENCY + 24):
            await self.step()
        assert not self.rd_expect and not self.lnk_expect, "returns missing"


def cell_of(bank, row):
    return (row << 3) | bank


async def start(dut):
    bench = Bench(dut)
    await bench.reset()
    return bench


@cocotb.test()
async def every_bank_round_trip(dut):
    """Chains written through every bank read back with their data, links and skips."""
    bench = await start(dut)
    bench.skip_checked = True
    rng = random.Random(11)
    rows = rng.sample(range(int(os.environ["TN_BUF_CELLS"]) // NUM_BANKS), 64)
    prev = [None, None]
    for index, row in enumerate(rows):
        for lane in range(2):
            addr = cell_of((index + 4 * lane) % NUM_BANKS, row)
            bench.wr_lanes[lane] = (addr, prev[lane], rng.getrandbits(CELL_BITS))
            prev[lane] = addr
        await bench.step()
    for _ in range(4):
        await bench.step()
    pending = sorted(bench.data)
    rng.shuffle(pending)
    while pending or any(r is not None for r in bench.rd_req):
        for p in range(bench.num_ports):
            if bench.rd_req[p] is None and pending:
                bench.rd_req[p] = pending.pop()
        await bench.step()
    await bench.drain()
    assert bench.returns == len(bench.data)


@cocotb.test()
async def link_pairs_one_bank(dut):
    """Both link writes of a cycle land in one bank for many cycles; reads see them all."""
    bench = await start(dut)
    rng = random.Random(5)
    prev_bank = 3
    prevs = [cell_of(prev_bank, r) for r in range(24)]
    for index in range(12):
        for lane in range(2):
            addr = cell_of(lane, 100 + index)
            bench.wr_lanes[lane] = (addr, prevs[2 * index + lane], rng.getrandbits(CELL_BITS))
        await bench.step()
        # read one link back right behind its write
        bench.lnk_lanes[0] = prevs[2 * index]
    for prev in prevs:
        while bench.lnk_lanes[1] is not None:
            await bench.step()
        bench.lnk_lanes[1] = prev
        await bench.step()
    await bench.drain()
    assert bench.lnk_returns >= len(prevs)


@cocotb.test()
async def link_read_after_write(dut):
    """A data read and a link read issued in the cycle after a link write see the new link."""
    bench = await start(dut)
    rng = random.Random(9)
    for index in range(16):
        prev = cell_of(index % NUM_BANKS, 40 + index)
        addr = cell_of((index + 1) % NUM_BANKS, 40 + index)
        bench.wr_lanes[0] = (prev, None, rng.getrandbits(CELL_BITS))
        await bench.step()
        bench.wr_lanes[0] = (addr, prev, rng.getrandbits(CELL_BITS))
        await bench.step()
        bench.rd_req[index % bench.num_ports] = prev
        bench.lnk_lanes[1] = prev
        await bench.step()
        while bench.rd_req[index % bench.num_ports] is not None or bench.lnk_lanes[1] is not None:
            await bench.step()
    await bench.drain()
    assert bench.returns == 16 and bench.lnk_returns == 16


@cocotb.test()
async def one_bank_grant_bound(dut):
    """Ports read bank 0 back to back, a few bank 1, while writes fill the free banks."""
    bench = await start(dut)
    rng = random.Random(3)
    for row in range(64):
        bench.wr_lanes[0] = (cell_of(0, row), None, rng.getrandbits(CELL_BITS))
        bench.wr_lanes[1] = (cell_of(1, row), cell_of(0, row), rng.getrandbits(CELL_BITS))
        await bench.step()
    for _ in range(4):
        await bench.step()
    next_row = 0
    free_seen = [bench.bank_free]
    for cycle in range(600):
        # every fourth port reads bank 1, so second grants skip over bank 0 requests
        for p in range(bench.num_ports):
            if bench.rd_req[p] is None:
                bench.rd_req[p] = cell_of(1 if p % 4 == 3 else 0, rng.randrange(64))
        # a write lane uses a bank shown free in the cycle before it
        free = free_seen[-1]
        banks = [b for b in range(2, NUM_BANKS) if free >> b & 1]
        for lane, bank in enumerate(banks[:2]):
            bench.wr_lanes[lane] = (cell_of(bank, next_row % 64), None, rng.getrandbits(CELL_BITS))
            next_row += 1
        if bench.lnk_lanes[0] is None:
            bench.lnk_lanes[0] = cell_of(1, rng.randrange(64))
        await bench.step()
        free_seen.append(bench.bank_free)
    for p in range(bench.num_ports):
        while bench.rd_req[p] is not None:
            await bench.step()
    await bench.drain()
    dut._log.info("longest read wait %d cycles with %d ports on one bank",
                  bench.max_wait, bench.num_ports)
    assert bench.max_wait <= bench.num_ports


@cocotb.test()
async def link_reads_beside_data(dut):
    """Both link lanes read the bank that data reads use in every cycle, and wait one cycle at most."""
    bench = await start(dut)
    rng = random.Random(7)
    for row in range(64):
        bench.wr_lanes[0] = (cell_of(2, row), None, rng.getrandbits(CELL_BITS))
        bench.wr_lanes[1] = (cell_of(3, row), cell_of(2, row), rng.getrandbits(CELL_BITS))
        await bench.step()
    for _ in range(4):
        await bench.step()
    for _ in range(400):
        for p in range(bench.num_ports):
            if bench.rd_req[p] is None:
                bench.rd_req[p] = cell_of(2, rng.randrange(64))
        for lane in range(2):
            if bench.lnk_lanes[lane] is None:
                bench.lnk_lanes[lane] = cell_of(2, rng.randrange(64))
        await bench.step()
    for p in range(bench.num_ports):
        while bench.rd_req[p] is not None:
            await bench.step()
    while any(c is not None for c in bench.lnk_lanes):
        await bench.step()
    await bench.drain()
    dut._log.info("longest link read wait %d cycles", bench.lnk_max_wait)
    assert bench.lnk_returns > 300
    assert bench.lnk_max_wait <= 2, f"link read waited {bench.lnk_max_wait} cycles"


@cocotb.test()
async def lone_request_any_pointer(dut):
    """A lone read request is granted in its first cycle, whichever port the pointer follows."""
    bench = await start(dut)
    rng = random.Random(13)
    for port in range(bench.num_ports):
        bench.wr_lanes[0] = (cell_of(port % NUM_BANKS, port), None, rng.getrandbits(CELL_BITS))
        await bench.step()
    for _ in range(4):
        await bench.step()

    # the grant to the first port leaves the pointer just past it
    for first in range(bench.num_ports):
        for port in range(bench.num_ports):
            for requester in (first, port):
                bench.rd_req[requester] = cell_of(requester % NUM_BANKS, requester)
                await bench.step()
                assert bench.rd_req[requester] is None, \
                    f"lone request of port {requester} waited after a grant to port {first}"
    await bench.drain()
    assert bench.returns == 2 * bench.num_ports ** 2


PARAMS = {
    "full": {"NUM_PORTS": 16, "NUM_CELLS": 32768},
    "small": {"NUM_PORTS": 4, "NUM_CELLS": 4096},
}


@pytest.mark.parametrize("macros", [False, True], ids=["behavioral", "macros"])
@pytest.mark.parametrize("name", sorted(PARAMS))
def test_buf(name, macros, monkeypatch):
    monkeypatch.setenv("TN_BUF_CELLS", str(PARAMS[name]["NUM_CELLS"]))
    sources = [tn_runner.RTL / f for f in (
        "tn_pkg.sv", "tn_ram_sp.sv", "tn_ram_1r1w.sv", "tn_buf_link.sv", "tn_buf_bank.sv",
        "tn_buf.sv")]
    extra_args = []
    if macros:
        macro_dir = tn_runner.ROOT / "syn" / "macros"
        sources += [macro_dir / "fakeram7_256x256.v", macro_dir / "fakeregfile_128x64.v"]
        extra_args = ["-DTN_ASAP7"]
    suffix = "_macros" if macros else ""
    tn_runner.run("tn_buf", sources, "test_buf", f"ingbuf/buf_{name}{suffix}",
                  parameters=PARAMS[name], extra_args=extra_args,
                  test_dirs=[tn_runner.ROOT / "dv" / "unit"])
