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
        self.registered = os.environ["TN_ARB_REG"] == "1"
        self.bound = -(-self.num_req // self.num_gnt)
        self.model = ArrayModel(self.num_req, self.num_gnt)
        self.waits = [0] * self.num_req
        self.worst_wait = 0
        self.cycles = 0
        self.held = set()
        self.held_before = set()
        self.pending = None
        self.expected = None

    async def reset(self):
        cocotb.start_soon(Clock(self.dut.i_clk, 10, unit="ns").start())
        watchdog.start(self.dut.i_clk, CYCLE_BUDGET)
        self.dut.i_rst_n.value = 0
        self.drive([[0] * self.num_req for _ in range(self.num_gnt)])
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

    def drive(self, req, cell=None, last=None, cell_ok=None, last_ok=1):
        n, cols = self.num_req, self.num_gnt
        cell = cell or [0] * n
        last = last or [0] * n
        cell_ok = cell_ok or [1] * cols
        dut = self.dut
        dut.i_req.value = self.pack(req)
        dut.i_req_cell.value = sum(bit << r for r, bit in enumerate(cell))
        dut.i_req_last.value = sum(bit << r for r, bit in enumerate(last))
        dut.i_cell_ok.value = sum(bit << c for c, bit in enumerate(cell_ok))
        dut.i_last_ok.value = last_ok
        return [[int(req[c][r] and r not in self.held and (not cell[r] or cell_ok[c])
                     and (not last[r] or last_ok)) for r in range(n)] for c in range(cols)]

    def check(self, req, gnt_word, gnt_valid, idx_word):
        """Structure of one decision against the qualified requests it was made from."""
        n, cols = self.num_req, self.num_gnt
        idx_w = max(1, (n - 1).bit_length())
        gnt = [[(gnt_word >> (c * n + r)) & 1 for r in range(n)] for c in range(cols)]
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
        return [next((r for r in range(n) if gnt[c][r]), None) for c in range(cols)], won

    async def step(self, req, **qualifiers):
        """Drive one cycle of requests; registered grants are checked a cycle later."""
        n, cols = self.num_req, self.num_gnt
        qualified = self.drive(req, **qualifiers)
        await ReadOnly()
        outputs = (int(self.dut.o_gnt.value), int(self.dut.o_gnt_valid.value),
                   int(self.dut.o_gnt_idx.value))
        decision = self.model.decide(qualified)
        if not self.registered:
            self.pending, self.expected = qualified, decision
        if self.pending is not None:
            got, won = self.check(self.pending, *outputs)
            assert got == self.expected, \
                f"cycle {self.cycles}: grants {got}, model {self.expected}"
            if self.registered:
                assert not any(won[r] for r in self.held_before), "a row granted twice in a row"
        self.pending, self.expected = qualified, decision

        # model, which also covers the pointer rule
        self.model.advance(decision)
        self.held_before = self.held
        self.held = {r for r in self.expected if r is not None} if self.registered else set()

        # grant bound for requesters that ask for every column
        for r in range(n):
            if all(qualified[c][r] for c in range(cols)) and r not in decision:
                self.waits[r] += 1
            else:
                self.waits[r] = 0
            self.worst_wait = max(self.worst_wait, self.waits[r])
            assert self.waits[r] < self.bound, f"row {r} waited {self.waits[r]} cycles"

        await FallingEdge(self.dut.i_clk)
        self.cycles += 1
        return self.expected

    def random_req(self, density):
        return [[int(random.random() < density) for _ in range(self.num_req)]
                for _ in range(self.num_gnt)]


@cocotb.test()
async def random_requests(dut):
    bench = Bench(dut)
    await bench.reset()
    n, cols = bench.num_req, bench.num_gnt
    for density in (0.05, 0.2, 0.5, 0.8, 1.0):
        for _ in range(1500):
            await bench.step(bench.random_req(density))
    # requests that write a cell or end a packet, with the column and end qualifiers
    for density in (0.2, 0.6, 1.0):
        for _ in range(1500):
            req = bench.random_req(density)
            for r in range(n):
                for c in range(1, cols):
                    req[c][r] = req[0][r]
            await bench.step(req, cell=[random.getrandbits(1) for _ in range(n)],
                             last=[int(random.random() < 0.3) for _ in range(n)],
                             cell_ok=[int(random.random() < 0.8) for _ in range(cols)],
                             last_ok=int(random.random() < 0.7))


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


def run_arb(monkeypatch, num_req, num_gnt, registered):
    monkeypatch.setenv("TN_ARB_REQ", str(num_req))
    monkeypatch.setenv("TN_ARB_GNT", str(num_gnt))
    monkeypatch.setenv("TN_ARB_REG", str(int(registered)))
    suffix = "" if registered else "_comb"
    tn_runner.run("tn_arb", [tn_runner.RTL / "tn_arb.sv"], "test_arb",
                  f"arbfl/arb_{num_req}x{num_gnt}{suffix}",
                  parameters={"NUM_REQ": num_req, "NUM_GNT": num_gnt, "GNT_REG": int(registered)},
                  test_dirs=[tn_runner.ROOT / "dv" / "unit"])


@pytest.mark.parametrize("num_req,num_gnt", CONFIGS)
def test_arb(num_req, num_gnt, monkeypatch):
    """Registered grants, as tn_top uses the arbiter for cell writes."""
    run_arb(monkeypatch, num_req, num_gnt, True)


def test_arb_comb(monkeypatch):
    """Combinational grants, as tn_sch uses the arbiter."""
    run_arb(monkeypatch, 16, 2, False)
