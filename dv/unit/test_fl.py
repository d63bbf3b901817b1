"""Unit testbench of tn_fl at full rate against a model of the free cells."""

import os
import random
from collections import deque

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

import tn_runner
import watchdog

NUM_BANKS = 8
BANK_W = 3
CELL_W = 15
PORT_W = 4
CLASS_W = 3
FREE_W = 1 + CELL_W + PORT_W + CLASS_W
ALL_BANKS = (1 << NUM_BANKS) - 1

# cycles from a free of the only free cell of a bank until it is offered
REUSE_LATENCY = 8

# drift check only: the bank order lags the counts and frees are random
BALANCE_SPREAD = 16


def bank_of(cell):
    return cell & (NUM_BANKS - 1)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.num_cells = int(os.environ["TN_FL_CELLS"])
        self.rows = self.num_cells // NUM_BANKS
        self.out = set()
        self.out_order = deque()
        self.bank_out = [0] * NUM_BANKS
        self.count = self.num_cells
        self.free_now = ALL_BANKS
        self.cycle = 0
        self.promise = 0

    async def reset(self, budget, watch=None):
        cocotb.start_soon(Clock(self.dut.i_clk, 10, unit="ns").start())
        watchdog.start(self.dut.i_clk, budget)
        if watch is None:
            watch = random.randrange(self.num_cells)
        self.dut.i_watch.value = watch
        self.dut.i_rst_n.value = 0
        self.dut.i_bank_free.value = ALL_BANKS
        self.dut.i_bank_free_next.value = ALL_BANKS
        self.dut.i_alloc_take.value = 0
        self.dut.i_free.value = 0
        await ClockCycles(self.dut.i_clk, 3)
        await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1

        # init sweep of two entries per word and cycle in every bank
        init_cycles = self.num_cells // 16
        for cycle in range(init_cycles + 4):
            await Timer(1, unit="ns")
            done = int(self.dut.o_init_done.value)
            assert done == (cycle >= init_cycles), f"init_done {done} in cycle {cycle}"
            assert int(self.dut.o_alloc_ok.value) == 0 or done
            assert int(self.dut.o_free_count.value) == self.num_cells
            await FallingEdge(self.dut.i_clk)

    def free_word(self, cells):
        word = 0
        for lane, cell in enumerate(cells):
            port = random.randrange(1 << PORT_W)
            pg = random.randrange(1 << CLASS_W)
            lane_word = (1 << (FREE_W - 1)) | (cell << (PORT_W + CLASS_W)) | (port << CLASS_W) | pg
            word |= lane_word << (lane * FREE_W)
        return word

    async def step(self, bank_free=ALL_BANKS, frees=(), want=2, promised=False):
        """One cycle: present frees, announce the next cycle's free banks, take up to `want` cells.

        The free banks of this cycle are the ones announced in the step before. With `promised`
        a lane is taken only when it was promised in the cycle before, as tn_arb grants.
        """
        dut = self.dut
        for cell in frees:
            assert cell in self.out, f"testbench frees cell {cell} that is not allocated"
        dut.i_bank_free_next.value = bank_free
        bank_free, self.free_now = self.free_now, bank_free
        dut.i_bank_free.value = bank_free
        dut.i_free.value = self.free_word(frees)
        await Timer(1, unit="ns")

        assert int(dut.u_fl.o_error.value) == 0, f"cycle {self.cycle}: error raised"
        assert int(dut.o_free_count.value) == self.count, \
            f"cycle {self.cycle}: free count {int(dut.o_free_count.value)}, model {self.count}"
        ok = int(dut.o_alloc_ok.value)
        cell_word = int(dut.o_alloc_cell.value)
        cells = [(cell_word >> (lane * CELL_W)) & ((1 << CELL_W) - 1) for lane in range(2)]
        oks = [(ok >> lane) & 1 for lane in range(2)]
        assert oks[0] or not oks[1], "lane 1 offered without lane 0"
        eligible_banks = bin(bank_free).count("1")
        for lane in range(2):
            if oks[lane]:
                cell = cells[lane]
                assert cell < self.num_cells, f"cell {cell} out of range"
                assert (bank_free >> bank_of(cell)) & 1, f"cell {cell} from a busy bank"
                assert cell not in self.out, f"cycle {self.cycle}: cell {cell} allocated twice"
        if oks[1]:
            assert bank_of(cells[0]) != bank_of(cells[1]), "two cells from one bank"
        if eligible_banks == 1:
            assert not oks[1]
        for lane in range(2):
            if self.promise >> lane & 1:
                assert oks[lane], f"cycle {self.cycle}: lane {lane} promised but not offered"
        sure = int(dut.o_alloc_sure.value)
        assert sure in (0, 1, 3), f"promise {sure:#b}"
        legal = bin(ALL_BANKS & ~self.free_now).count("1") <= 2
        lanes = self.promise if promised else 3
        self.promise = sure if legal else 0

        take = 0
        taken = []
        for lane in range(2):
            if oks[lane] and lane < want and lanes >> lane & 1:
                take |= 1 << lane
                taken.append(cells[lane])
        dut.i_alloc_take.value = take

        await RisingEdge(dut.i_clk)
        for cell in frees:
            self.out.discard(cell)
            self.bank_out[bank_of(cell)] -= 1
        for cell in taken:
            self.out.add(cell)
            self.out_order.append(cell)
            self.bank_out[bank_of(cell)] += 1
        self.count += len(frees) - len(taken)
        await FallingEdge(dut.i_clk)
        dut.i_alloc_take.value = 0
        dut.i_free.value = 0
        self.cycle += 1
        return taken

    def oldest(self, count, bank=None):
        """Oldest outstanding cells, optionally of one bank, for the next frees."""
        picked = []
        for cell in self.out_order:
            if cell in self.out and cell not in picked and (bank is None or bank_of(cell) == bank):
                picked.append(cell)
                if len(picked) == count:
                    break
        return picked

    def compact(self):
        self.out_order = deque(c for c in self.out_order if c in self.out)

    async def allocate_all(self):
        """Take every free cell with every bank free; each must appear once."""
        seen = set()
        idle = 0
        while self.count > 0:
            taken = await self.step()
            seen.update(taken)
            idle = 0 if taken else idle + 1
            assert idle < 16, f"no allocation for {idle} cycles with {self.count} cells free"
        for _ in range(REUSE_LATENCY):
            assert await self.step() == []
        return seen

    async def free_all(self, bank_free=ALL_BANKS):
        self.compact()
        while self.out:
            await self.step(bank_free=bank_free, frees=self.oldest(2), want=0)
            if self.cycle % 256 == 0:
                self.compact()
        self.compact()


@cocotb.test()
async def init_and_full_cycle(dut):
    """Init time, then every cell allocated once at two per cycle, freed, and allocated again."""
    bench = Bench(dut)
    await bench.reset(3 * bench.num_cells + 2000)
    start = bench.cycle
    seen = await bench.allocate_all()
    assert seen == set(range(bench.num_cells))
    cycles = bench.cycle - start - REUSE_LATENCY
    assert cycles <= bench.num_cells // 2 + 8, f"{cycles} cycles to allocate every cell"
    await bench.free_all()
    assert bench.count == bench.num_cells
    for _ in range(8):
        await bench.step(want=0)
    seen = await bench.allocate_all()
    assert seen == set(range(bench.num_cells))
    await bench.free_all()


@cocotb.test()
async def random_traffic(dut):
    """Random busy banks, takes and frees, holding the buffer near half full."""
    bench = Bench(dut)
    await bench.reset(2 * bench.num_cells + 8000)
    target = bench.num_cells // 2
    worst = 0
    for cycle in range(4000):
        busy = random.sample(range(NUM_BANKS), random.choice([0, 1, 2, 2, 2, 3]))
        bank_free = ALL_BANKS & ~sum(1 << b for b in busy)
        frees = []
        if bench.out and random.random() < (0.9 if len(bench.out) > target else 0.5):
            frees = random.sample(sorted(bench.out), min(len(bench.out), random.choice([1, 2])))
        await bench.step(bank_free=bank_free, frees=frees, want=random.choice([0, 1, 2, 2]))
        if cycle % 512 == 0:
            bench.compact()
        spread = max(bench.bank_out) - min(bench.bank_out)
        worst = max(worst, spread)
    dut._log.info("largest spread of allocated cells between banks: %d", worst)
    assert worst <= BALANCE_SPREAD, f"banks drifted apart by {worst} cells"
    await bench.free_all()
    seen = await bench.allocate_all()
    assert seen == set(range(bench.num_cells))
    await bench.free_all()



@cocotb.test()
async def promised_takes(dut):
    """Takes only on promised lanes with up to two busy banks, down to an empty pool and back."""
    bench = Bench(dut)
    await bench.reset(4 * bench.num_cells + 8000)
    both = above = 0
    for phase in ("drain", "refill"):
        for _ in range(bench.num_cells + 2000):
            busy = random.sample(range(NUM_BANKS), random.choice([0, 1, 2, 2]))
            bank_free = ALL_BANKS & ~sum(1 << b for b in busy)
            frees = []
            if bench.out and random.random() < (0.3 if phase == "drain" else 0.95):
                frees = random.sample(sorted(bench.out), min(len(bench.out), random.choice([1, 2])))
            if bench.count > max(bench.num_cells // 4, 8 * NUM_BANKS) and phase == "drain":
                above += 1
                both += bench.promise == 3
            await bench.step(bank_free=bank_free, frees=frees,
                             want=2 if phase == "drain" else 0, promised=True)
            if phase == "refill" and not bench.out:
                break
        if phase == "drain":
            dut._log.info("drain: both lanes promised in %d of %d cycles with plenty free, "
                          "%d cells never promised at the end", both, above, bench.count)
            assert both >= 0.95 * above, "two cells per cycle not promised with a full pool"
            assert bench.count <= NUM_BANKS + 16, f"{bench.count} free cells left unpromised"
    left = bench.count
    await bench.free_all()
    seen = await bench.allocate_all()
    assert seen == set(range(bench.num_cells))
    await bench.free_all()
    assert left == bench.num_cells


@cocotb.test()
async def one_bank_free(dut):
    """Only one bank free at a time: one cell per cycle from it, never a second lane."""
    bench = Bench(dut)
    await bench.reset(bench.num_cells // 2 + 3000)
    per_bank = min(bench.rows, 200)
    for bank in range(NUM_BANKS):
        for cycle in range(per_bank):
            taken = await bench.step(bank_free=1 << bank)
            if cycle >= 4:
                assert len(taken) == 1, f"bank {bank} stalled in cycle {cycle} of its turn"
            if cycle >= 1:
                assert all(bank_of(c) == bank for c in taken)
    await bench.free_all()
    assert bench.count == bench.num_cells


@cocotb.test()
async def frees_to_one_bank(dut):
    """Two frees per cycle into one bank while the other banks keep allocating."""
    bench = Bench(dut)
    await bench.reset(2 * bench.num_cells + 3000)
    hot = random.randrange(NUM_BANKS)
    depth = min(bench.rows, 600)
    for _ in range(depth):
        await bench.step(bank_free=1 << hot)
    others = ALL_BANKS & ~(1 << hot)
    while bench.bank_out[hot] >= 2:
        await bench.step(bank_free=others, frees=bench.oldest(2, bank=hot))
    await bench.free_all()
    seen = await bench.allocate_all()
    assert seen == set(range(bench.num_cells))
    await bench.free_all()


@cocotb.test()
async def nearly_empty(dut):
    """With a handful of cells left, a freed cell is offered again within a few cycles."""
    bench = Bench(dut)
    await bench.reset(2 * bench.num_cells + 5000)
    await bench.allocate_all()
    bench.compact()
    for trial in range(300):
        count = random.choice([1, 1, 2, 3])
        frees = bench.oldest(count)
        for i in range(0, len(frees), 2):
            await bench.step(frees=frees[i:i + 2], want=0)
        wanted = set(frees)
        for _ in range(REUSE_LATENCY + len(frees)):
            if not wanted:
                break
            wanted -= set(await bench.step(want=random.choice([1, 2])))
        assert not wanted, f"trial {trial}: cells {sorted(wanted)} not offered again"
        if trial % 64 == 0:
            bench.compact()
    await bench.free_all()
    assert bench.count == bench.num_cells


@cocotb.test()
async def owner_check_catches_double_free(dut):
    """A double free, and the double allocation that follows from it, are counted by the checker."""
    bench = Bench(dut)
    await bench.reset(2 * bench.num_cells + 3000, watch=0)
    for _ in range(8):
        await bench.step()
    checker = dut.u_fl.u_cell_owner
    checker.stop_on_error.value = 0
    cell = next(c for c in bench.out_order if c != 0)
    await bench.step(frees=[cell], want=0)
    assert int(checker.double_frees.value) == 0

    # second free of the same cell, past the testbench model
    dut.i_free.value = bench.free_word([cell])
    await FallingEdge(dut.i_clk)
    dut.i_free.value = 0
    await ClockCycles(dut.i_clk, REUSE_LATENCY)
    assert int(checker.double_frees.value) == 1, "double free not counted"
    assert int(checker.double_allocs.value) == 0

    # the list now holds the cell twice, so taking every offer allocates it twice
    offered = []
    idle = 0
    while idle < 16:
        await FallingEdge(dut.i_clk)
        await Timer(1, unit="ns")
        ok = int(dut.o_alloc_ok.value)
        word = int(dut.o_alloc_cell.value)
        offered += [(word >> (lane * CELL_W)) & ((1 << CELL_W) - 1)
                    for lane in range(2) if (ok >> lane) & 1]
        dut.i_alloc_take.value = ok
        idle = 0 if ok else idle + 1
    dut.i_alloc_take.value = 0
    await ClockCycles(dut.i_clk, 2)
    assert offered.count(cell) == 2, f"cell {cell} offered {offered.count(cell)} times"
    assert int(checker.double_allocs.value) == 1, "double allocation not counted"
    checker.stop_on_error.value = 1


@cocotb.test()
async def free_into_full_bank(dut):
    """A free into a bank with every cell free raises the error for one cycle and is dropped."""
    bench = Bench(dut)
    await bench.reset(3 * bench.num_cells + 3000, watch=0)
    checker = dut.u_fl.u_cell_owner
    checker.stop_on_error.value = 0

    async def bad_free(cells, kept=0):
        dut.i_free.value = bench.free_word(cells)
        bench.count += kept
        await Timer(1, unit="ns")
        assert int(dut.u_fl.o_error.value) == 0
        await FallingEdge(dut.i_clk)
        dut.i_free.value = 0
        await Timer(1, unit="ns")
        assert int(dut.u_fl.o_error.value) == 1, "error not raised the cycle after the free"
        assert int(dut.o_free_count.value) == bench.count, "dropped free counted"
        await FallingEdge(dut.i_clk)
        await Timer(1, unit="ns")
        assert int(dut.u_fl.o_error.value) == 0, "error held past one cycle"
        await FallingEdge(dut.i_clk)

    # every bank full after init
    cell = random.randrange(bench.num_cells)
    await bad_free([cell])

    # one cell out of its bank, freed on both lanes: the second free overflows
    taken = []
    while not taken:
        taken = await bench.step(want=1)
    await bad_free([taken[0], taken[0]], kept=1)
    bench.out.discard(taken[0])
    bench.bank_out[bank_of(taken[0])] -= 1
    assert int(checker.double_frees.value) == 2

    # every cell comes out exactly once afterwards
    for _ in range(REUSE_LATENCY):
        await bench.step(want=0)
    seen = await bench.allocate_all()
    assert seen == set(range(bench.num_cells))
    assert int(checker.double_allocs.value) == 0
    await bench.free_all()
    checker.stop_on_error.value = 1


SIZES = [32, 64, 4096, 32768]


@pytest.mark.parametrize("num_cells", SIZES)
def test_fl(num_cells, monkeypatch):
    monkeypatch.setenv("TN_FL_CELLS", str(num_cells))
    sources = [tn_runner.RTL / f for f in (
        "tn_pkg.sv", "tn_ram_1r1w.sv", "tn_init_sweep.sv", "tn_fl_bank.sv", "tn_fl.sv")]
    sources.append(tn_runner.ROOT / "dv" / "formal" / "tn_fl_formal.sv")
    tn_runner.run("tn_fl_formal", sources, "test_fl", f"arbfl/fl_{num_cells}",
                  parameters={"NUM_CELLS": num_cells},
                  test_dirs=[tn_runner.ROOT / "dv" / "unit"])
