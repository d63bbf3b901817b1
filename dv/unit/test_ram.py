"""Unit testbench of tn_ram_1r1w, behavioral and macro builds, against a model of the entries."""

import os
import random
from collections import deque

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import tn_runner

MACRO_MODEL = tn_runner.ROOT / "syn" / "macros" / "fakeregfile_128x64.v"


def poison(width):
    word = 0
    for k in range((width + 15) // 16):
        word |= 0xDEAD << (16 * k)
    return word & ((1 << width) - 1)


@cocotb.test()
async def random_access(dut):
    width = int(os.environ["TN_RAM_WIDTH"])
    depth = int(os.environ["TN_RAM_DEPTH"])
    mask_w = int(os.environ["TN_RAM_MASK_W"])
    latency = int(os.environ["TN_RAM_LATENCY"])
    slice_w = width // mask_w
    rng = random.Random(int(os.environ.get("TN_RAM_SEED", "7")))

    # every slice known or None, so unwritten bits are never compared
    model = {}
    recent = deque(maxlen=8)
    pending = deque()
    checked = 0
    forwarded = 0

    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    for name in ("i_re", "i_we", "i_raddr", "i_waddr", "i_wmask", "i_wdata"):
        getattr(dut, name).value = 0
    dut.i_rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    def pick_addr():
        # neighbours share a macro word when entries are packed
        if recent and rng.random() < 0.6:
            return (rng.choice(recent) ^ rng.choice((0, 0, 1, 2))) % depth
        return rng.randrange(depth)

    last_write = None
    for cycle in range(6000):
        await FallingEdge(dut.i_clk)

        while pending and pending[0][0] == cycle:
            _, addr, expect = pending.popleft()
            seen = int(dut.o_rdata.value)
            if expect == "poison":
                assert seen == poison(width), f"cycle {cycle}: entry {addr} read {seen:#x}, poison expected"
            else:
                for s, value in enumerate(expect):
                    if value is None:
                        continue
                    got = (seen >> (s * slice_w)) & ((1 << slice_w) - 1)
                    assert got == value, \
                        f"cycle {cycle}: entry {addr} slice {s} read {got:#x}, expected {value:#x}"
            checked += 1

        re = rng.random() < 0.7
        we = rng.random() < 0.7
        raddr = pick_addr()
        waddr = pick_addr()
        # a read of the entry written in the cycle before
        if last_write is not None and rng.random() < 0.3:
            raddr = last_write
        # a read and write of one entry in a cycle, now and then
        if rng.random() < 0.03:
            waddr = raddr
        wmask = rng.randrange(1, 1 << mask_w) if rng.random() < 0.9 else 0
        wdata = rng.getrandbits(width)

        dut.i_re.value = int(re)
        dut.i_raddr.value = raddr
        dut.i_we.value = int(we)
        dut.i_waddr.value = waddr
        dut.i_wmask.value = wmask
        dut.i_wdata.value = wdata

        if re:
            if we and wmask and raddr == waddr:
                expect = "poison"
            else:
                expect = list(model.get(raddr, [None] * mask_w))
                if last_write == raddr:
                    forwarded += 1
            pending.append((cycle + latency, raddr, expect))
        last_write = None
        if we:
            entry = model.setdefault(waddr, [None] * mask_w)
            for s in range(mask_w):
                if (wmask >> s) & 1:
                    entry[s] = (wdata >> (s * slice_w)) & ((1 << slice_w) - 1)
            if wmask:
                last_write = waddr
            recent.append(waddr)

    assert checked > 3000, f"only {checked} reads checked"
    assert forwarded > 500, f"only {forwarded} reads of the entry written the cycle before"
    dut._log.info(f"{checked} reads checked, {forwarded} right after a write of their entry")


# (width, depth, mask bits): packed entries in two row groups, two macro
# columns in eight row groups, two mask slices packed two to a word, flops
SHAPES = [(15, 8192, 1), (75, 4096, 1), (24, 2048, 2), (16, 128, 1)]


@pytest.mark.parametrize("build", ["behavioral", "macro"])
@pytest.mark.parametrize("latency", [1, 2])
@pytest.mark.parametrize("width,depth,mask_w", SHAPES)
def test_ram(width, depth, mask_w, latency, build, monkeypatch):
    monkeypatch.setenv("TN_RAM_WIDTH", str(width))
    monkeypatch.setenv("TN_RAM_DEPTH", str(depth))
    monkeypatch.setenv("TN_RAM_MASK_W", str(mask_w))
    monkeypatch.setenv("TN_RAM_LATENCY", str(latency))
    sources = [tn_runner.RTL / "tn_ram_1r1w.sv"]
    extra_args = ()
    if build == "macro":
        sources.append(MACRO_MODEL)
        extra_args = ("+define+TN_ASAP7",)
    tn_runner.run("tn_ram_1r1w", sources, "test_ram",
                  f"ram/ram_{build}_{width}x{depth}_{mask_w}_{latency}",
                  parameters={"WIDTH": width, "DEPTH": depth, "MASK_W": mask_w,
                              "LATENCY": latency},
                  extra_args=extra_args, test_dirs=[tn_runner.ROOT / "dv" / "unit"])
