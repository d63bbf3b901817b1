"""Unit testbench of tn_arb against a model of the cyclic-priority board."""

import os
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import tn_runner
import watchdog

CYCLE_BUDGET = 16000


class ArrayModel:
    """Cyclic-priority decision board with one request vector per column."""

    def __init__(self, num_req, num_gnt):
        self.num_req = num_req
        self.num_gnt = num_gnt
        self.first = 0

    def decide(self, req):
        """Grant columns in order; a row leaves the board once it wins a column."""
        grants = [None] * self.num_gnt
        taken = set()
        for col in range(self.num_gnt):
            for step in range(self.num_req):
                row = (self.first + step) % self.num_req
                if req[col][row] and row not in taken:
                    grants[col] = row
                    taken.add(row)
                    break
        return grants

    def advance(self, grants):
        rows = [g for g in grants if g is not None]
        if rows:
            last = max(rows, key=lambda r: (r - self.first) % self.num_req)
            self.first = (last + 1) % self.num_req


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.num_req = int(os.environ["TN_ARB_REQ"])
        self.num_gnt = int(os.environ["TN_ARB_GNT"])
        self.bound = -(-self.num_req // self.num_gnt)
        self.model = ArrayModel(self.num_req, self.num_gnt)
        self.waits = [0] * self.num_req
        self.worst_wait = 0
        self.cycles = 0

    async def reset(self):
        cocotb.start_soon(Clock(self.dut.i_clk, 10, unit="ns").start())
        watchdog.start(self.dut.i_clk, CYCLE_BUDGET)
        self.dut.i_rst_n.value = 0
        self.dut.i_req.value = 0
        await ClockCycles(self.dut.i_clk, 3)
        await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1

    def pack(self, req):
        word = 0
        for col in range(self.num_gnt):
            for row in range(self.num_req):
                if req[col][row]:
                    word |= 1 << (col * self.num_req + row)
        return word

    async def step(self, req):
        """Drive one cycle of requests and check the combinational grants."""
        n, cols = self.num_req, self.num_gnt
        self.dut.i_req.value = self.pack(req)
        await ReadOnly()
        gnt_word = int(self.dut.o_gnt.value)
        gnt_valid = int(self.dut.o_gnt_valid.value)
        idx_word = int(self.dut.o_gnt_idx.value)
        idx_w = max(1, (n - 1).bit_length())
        gnt = [[(gnt_word >> (c * n + r)) & 1 for r in range(n)] for c in range(cols)]

        # structure of the decision
        won = [0] * n
        for c in range(cols):
            rows = [r for r in range(n) if gnt[c][r]]
            assert len(rows) <= 1, f"column {c} granted rows {rows}"
            assert ((gnt_valid >> c) & 1) == len(rows)
            if rows:
                assert (idx_word >> (c * idx_w)) & ((1 << idx_w) - 1) == rows[0]
            for r in range(n):
                assert not gnt[c][r] or req[c][r], f"grant without request at {c},{r}"
                won[r] += gnt[c][r]
        assert max(won) <= 1, "a row won two columns"

        # work conservation: an idle column leaves no requester that is still free
        for c in range(cols):
            if not (gnt_valid >> c) & 1:
                for r in range(n):
                    earlier = any(gnt[e][r] for e in range(c))
                    assert not req[c][r] or earlier, f"column {c} idle while row {r} waits"

        # model, which also covers the pointer rule
        expected = self.model.decide(req)
        got = [next((r for r in range(n) if gnt[c][r]), None) for c in range(cols)]
        assert got == expected, f"cycle {self.cycles}: grants {got}, model {expected}"
        self.model.advance(expected)

        # grant bound for requesters that ask for every column
        for r in range(n):
            if all(req[c][r] for c in range(cols)) and not won[r]:
                self.waits[r] += 1
            else:
                self.waits[r] = 0
            self.worst_wait = max(self.worst_wait, self.waits[r])
            assert self.waits[r] < self.bound, f"row {r} waited {self.waits[r]} cycles"

        await FallingEdge(self.dut.i_clk)
        self.cycles += 1
        return got

    def random_req(self, density):
        return [[int(random.random() < density) for _ in range(self.num_req)]
                for _ in range(self.num_gnt)]


@cocotb.test()
async def random_requests(dut):
    bench = Bench(dut)
    await bench.reset()
    for density in (0.05, 0.2, 0.5, 0.8, 1.0):
        for _ in range(1500):
            await bench.step(bench.random_req(density))


@cocotb.test()
async def full_load_fairness(dut):
    """Every row asks for every column, so grants rotate through all rows."""
    bench = Bench(dut)
    await bench.reset()
    full = [[1] * bench.num_req for _ in range(bench.num_gnt)]
    counts = [0] * bench.num_req
    cycles = 40 * bench.bound
    for _ in range(cycles):
        for row in await bench.step(full):
            counts[row] += 1
    assert sum(counts) == cycles * min(bench.num_gnt, bench.num_req)
    assert max(counts) - min(counts) <= bench.num_gnt
    assert bench.worst_wait == bench.bound - 1


@cocotb.test()
async def worst_case_wait(dut):
    """One row asks for every column while the rows just ahead of it each ask for one."""
    bench = Bench(dut)
    await bench.reset()
    n, cols = bench.num_req, bench.num_gnt
    target = n - 1
    for _ in range(20):
        req = [[0] * n for _ in range(cols)]
        for c in range(cols):
            req[c][target] = 1
        for r in range(n - 1):
            req[r % cols][r] = 1
        for _ in range(3 * bench.bound):
            await bench.step(req)
        target = random.randrange(n)
    assert bench.worst_wait == bench.bound - 1


@cocotb.test()
async def adversarial_requests(dut):
    """Rows that win drop out and rejoin, rows hug single columns, and one row asks for all."""
    bench = Bench(dut)
    await bench.reset()
    n, cols = bench.num_req, bench.num_gnt
    for phase in range(6):
        victim = random.randrange(n)
        last = [None] * cols
        for _ in range(800):
            req = [[0] * n for _ in range(cols)]
            for r in range(n):
                if phase % 3 == 0:
                    # winners step back for one cycle
                    if r not in last:
                        for c in range(cols):
                            req[c][r] = 1
                elif phase % 3 == 1:
                    # each row sticks to one column, the high column first
                    req[(r + phase) % cols][r] = int(random.random() < 0.9)
                else:
                    # requests only in the last column
                    req[cols - 1][r] = int(random.random() < 0.7)
            for c in range(cols):
                req[c][victim] = 1
            last = await bench.step(req)
    assert bench.worst_wait < bench.bound


CONFIGS = [(16, 2), (4, 2), (7, 3)]


@pytest.mark.parametrize("num_req,num_gnt", CONFIGS)
def test_arb(num_req, num_gnt, monkeypatch):
    monkeypatch.setenv("TN_ARB_REQ", str(num_req))
    monkeypatch.setenv("TN_ARB_GNT", str(num_gnt))
    tn_runner.run("tn_arb", [tn_runner.RTL / "tn_arb.sv"], "test_arb",
                  f"arbfl/arb_{num_req}x{num_gnt}",
                  parameters={"NUM_REQ": num_req, "NUM_GNT": num_gnt},
                  test_dirs=[tn_runner.ROOT / "dv" / "unit"])
