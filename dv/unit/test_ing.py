"""Unit test of tn_ing with models of the arbiter, the free lists and admission."""

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

import tn_runner
import watchdog

NUM_BANKS = 8
CELL_W = 15
PORT_W = 4
CLASS_W = 3
GROUP_W = 12
CELL_BYTES = 128
CELL_BITS = 1024
MAX_PKT_BYTES = 9216
CYCLE_BUDGET = 10000
META_W = 1 + GROUP_W + CLASS_W + 2 + 1 + CLASS_W
WR_W = 1 + PORT_W + CELL_W + 1 + CELL_W
CHARGE_W = 1 + PORT_W + CLASS_W
PKT_W = 1 + PORT_W + META_W + CELL_W + CELL_W + 14 + 7 + 4
DROP_NONE, DROP_ERROR, DROP_OVERSIZE, DROP_INGRESS = 0, 1, 2, 3


def value(handle):
    raw = handle.value
    if hasattr(raw, "to_unsigned"):
        return raw.to_unsigned()
    return int(raw)


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def unpack(word, widths):
    """Split a packed struct, first field in the most significant bits."""
    out = []
    lsb = sum(widths)
    for width in widths:
        lsb -= width
        out.append(field(word, lsb, width))
    return out


def meta_pg(meta):
    return meta & ((1 << CLASS_W) - 1)


def expected_bytes(length):
    """Bytes counted until the limit is passed, beats being eight bytes before the last."""
    return length if length <= MAX_PKT_BYTES else min(length, MAX_PKT_BYTES + 8)


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.num_ports = len(dut.o_rx_tready)
        self.num_classes = len(dut.i_doom) // self.num_ports
        self.doomed_pg = self.num_classes - 1
        self.flaky_pg = self.num_classes - 2
        self.flaky_doom = [False] * self.num_ports
        self.sent = [[] for _ in range(self.num_ports)]
        self.queue = [[] for _ in range(self.num_ports)]
        self.beats = [[] for _ in range(self.num_ports)]
        self.metas = [[] for _ in range(self.num_ports)]
        self.descs = [[] for _ in range(self.num_ports)]
        self.cells = {}
        self.link = {}
        self.charges = {}
        self.free = [list(range(b, 1 << CELL_W, NUM_BANKS)) for b in range(NUM_BANKS)]
        for bank in self.free:
            rng.shuffle(bank)
        self.used = set()
        self.arb_ptr = [0, 0]
        self.gnt = [0, 0]
        self.gnt_cells = [0, 0]
        self.gnt_take = [False, False]
        self.ready_last = 0
        self.reasons = {}
        self.cycle = 0
        self.pkt_ready = None
        self.extra_doom = 0
        self.override = {}

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        watchdog.start(dut.i_clk, CYCLE_BUDGET)
        dut.i_rst_n.value = 0
        dut.i_init_done.value = 0
        for name in ("i_rx_tvalid", "i_rx_tdata", "i_rx_tkeep", "i_rx_tlast", "i_rx_tuser",
                     "i_meta_valid", "i_meta", "i_gnt", "i_alloc_cell",
                     "i_pkt_ready", "i_doom"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.i_clk, 4)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        for _ in range(3):
            await FallingEdge(dut.i_clk)
            assert value(dut.o_rx_tready) == 0 and value(dut.o_meta_ready) == 0
        dut.i_init_done.value = 1

    def add_packet(self, port, length, error=False, pg=None, empty_tail=False):
        rng = self.rng
        payload = bytes(rng.getrandbits(8) for _ in range(length))
        if pg is None:
            pg = rng.randrange(self.num_classes)
        meta = (rng.getrandbits(META_W - CLASS_W) << CLASS_W) | pg
        self.queue[port].append((payload, error, meta))
        self.metas[port].append(meta)
        beats = []
        for offset in range(0, length, 8):
            chunk = payload[offset:offset + 8]
            last = offset + 8 >= length and not empty_tail
            keep = (1 << len(chunk)) - 1
            beats.append((int.from_bytes(chunk, "little"), keep, last, error and last))
        if empty_tail:
            beats.append((rng.getrandbits(64), 0, True, error))
        self.beats[port].extend(beats)

    def expected(self, port, payload, error, meta):
        length = len(payload)
        if meta in self.override:
            return self.override[meta]
        if meta_pg(meta) == self.doomed_pg:
            return (DROP_INGRESS, 0)
        if length > MAX_PKT_BYTES:
            return (DROP_OVERSIZE, MAX_PKT_BYTES // CELL_BYTES)
        cells = (length + CELL_BYTES - 1) // CELL_BYTES
        return (DROP_ERROR if error or length == 0 else DROP_NONE, cells)

    def drive_streams(self):
        dut = self.dut
        ready = value(dut.o_rx_tready)
        meta_ready = value(dut.o_meta_ready)
        tvalid = tdata = tkeep = tlast = tuser = mvalid = meta = 0
        for port in reversed(range(self.num_ports)):
            tdata <<= 64
            tkeep <<= 8
            meta <<= META_W
            present = bool(self.beats[port]) and self.rng.random() < 0.9
            if present:
                data, keep, last, error = self.beats[port][0]
                tvalid |= 1 << port
                tdata |= data
                tkeep |= keep
                tlast |= int(last) << port
                tuser |= int(error) << port
                if ready >> port & 1:
                    self.beats[port].pop(0)
            if self.metas[port]:
                mvalid |= 1 << port
                meta |= self.metas[port][0]
                if meta_ready >> port & 1:
                    self.metas[port].pop(0)
        dut.i_rx_tvalid.value = tvalid
        dut.i_rx_tdata.value = tdata
        dut.i_rx_tkeep.value = tkeep
        dut.i_rx_tlast.value = tlast
        dut.i_rx_tuser.value = tuser
        dut.i_meta_valid.value = mvalid
        dut.i_meta.value = meta

    def promise(self):
        """Lanes the free lists promise, the second only with the first, each from its own bank."""
        banks = sum(1 for b in range(NUM_BANKS) if self.free[b])
        sure = [banks >= 1 and self.rng.random() < 0.9, banks >= 2 and self.rng.random() < 0.85]
        sure[1] = sure[1] and sure[0]
        return sure

    def arbitrate(self, req, cell, last, sure, ready):
        """Registered arbiter: qualified requests, the ports granted last cycle sit out."""
        held = self.gnt[0] | self.gnt[1]
        gnt = [0, 0]
        taken = 0
        for col in range(2):
            for step in range(self.num_ports):
                port = (self.arb_ptr[col] + step) % self.num_ports
                bit = 1 << port
                if not req & bit or held & bit or taken & bit:
                    continue
                if (cell & bit and not sure[col]) or (last & bit and not ready):
                    continue
                gnt[col] = bit
                taken |= bit
                self.arb_ptr[col] = (port + 1) % self.num_ports
                break
        return gnt

    def collect(self):
        """Lanes registered in the previous cycle."""
        dut = self.dut
        wr = value(dut.o_wr)
        wr_data = value(dut.o_wr_data)
        charge = value(dut.o_charge)
        pkt = value(dut.o_pkt)
        for lane in range(2):
            valid, port, addr, link_valid, link_prev = unpack(
                field(wr, lane * WR_W, WR_W), [1, PORT_W, CELL_W, 1, CELL_W])
            if valid:
                assert addr not in self.cells, f"cell {addr:#x} written twice"
                self.cells[addr] = field(wr_data, lane * CELL_BITS, CELL_BITS).to_bytes(
                    CELL_BYTES, "little")
                if link_valid:
                    assert link_prev not in self.link, f"cell {link_prev:#x} linked twice"
                    self.link[link_prev] = addr
            cvalid, cport, cpg = unpack(field(charge, lane * CHARGE_W, CHARGE_W),
                                        [1, PORT_W, CLASS_W])
            assert cvalid == valid
            if cvalid:
                assert cport == port
                self.charges[(cport, cpg)] = self.charges.get((cport, cpg), 0) + 1
            fields = unpack(field(pkt, lane * PKT_W, PKT_W),
                            [1, PORT_W, META_W, CELL_W, CELL_W, 14, 7, 4])
            if fields[0]:
                assert self.ready_last, "descriptor after a cycle with the handshake low"
                self.check_packet(*fields[1:])

    def check_packet(self, port, meta, head, tail, length, cells, reason):
        assert self.queue[port], f"descriptor from port {port} without a packet"
        payload, error, exp_meta = self.queue[port].pop(0)
        assert meta == exp_meta, f"port {port}: metadata out of order"
        exp_reason, exp_cells = self.expected(port, payload, error, meta)
        if meta_pg(meta) == self.flaky_pg and reason == DROP_INGRESS:
            exp_reason, exp_cells = DROP_INGRESS, min(cells, exp_cells)
        assert (reason, cells) == (exp_reason, exp_cells), \
            f"port {port} length {len(payload)}: reason {reason} cells {cells}"
        assert length == expected_bytes(len(payload)), f"port {port}: bytes {length}"
        key = (reason, cells > 0)
        self.reasons[key] = self.reasons.get(key, 0) + 1
        if cells == 0:
            assert head == 0 and tail == 0
            return
        chain = [head]
        for _ in range(cells - 1):
            chain.append(self.link[chain[-1]])
        assert chain[-1] == tail, f"port {port}: tail {tail:#x} is not the end of the chain"
        stored = b"".join(self.cells[c] for c in chain)
        check = min(len(payload), cells * CELL_BYTES)
        assert stored[:check] == payload[:check], f"port {port}: payload differs"
        self.sent[port].append(len(payload))

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        self.collect()
        self.drive_streams()
        ready = self.rng.random() < 0.8 if self.pkt_ready is None else self.pkt_ready
        if self.rng.random() < 0.05:
            port = self.rng.randrange(self.num_ports)
            self.flaky_doom[port] = not self.flaky_doom[port]
        doom = 0
        for port in range(self.num_ports):
            bits = (1 << self.doomed_pg) | (int(self.flaky_doom[port]) << self.flaky_pg)
            doom |= bits << (port * self.num_classes)
        dut.i_doom.value = doom | self.extra_doom

        # grants and cells of the decision made in the cycle before
        dut.i_gnt.value = self.gnt[0] | (self.gnt[1] << self.num_ports)
        dut.i_alloc_cell.value = self.gnt_cells[0] | (self.gnt_cells[1] << CELL_W)
        await Timer(1, unit="ps")
        gnt_cell = value(dut.o_gnt_cell)
        for col in range(2):
            if self.gnt[col]:
                assert bool(self.gnt[col] & gnt_cell) == self.gnt_take[col], \
                    f"column {col}: write flag differs from the granted request"

        # this cycle's decision from the registered requests
        req_word = value(dut.o_arb_req)
        req = field(req_word, 0, self.num_ports)
        assert field(req_word, self.num_ports, self.num_ports) == req
        cell = value(dut.o_arb_cell)
        last = value(dut.o_arb_last)
        sure = self.promise()
        gnt = self.arbitrate(req, cell, last, sure, ready)
        used_banks = set()
        cells = [0, 0]
        for col in range(2):
            if gnt[col] & cell:
                bank = next(b for b in sorted(range(NUM_BANKS), key=lambda b: self.rng.random())
                            if self.free[b] and b not in used_banks)
                used_banks.add(bank)
                cells[col] = self.free[bank].pop()
        self.gnt, self.gnt_cells = gnt, cells
        self.gnt_take = [bool(gnt[col] & cell) for col in range(2)]
        self.ready_last = int(ready)
        dut.i_pkt_ready.value = int(ready)

    def busy(self):
        return any(self.beats) or any(self.queue)


async def run_traffic(dut, sizes, seed):
    rng = random.Random(seed)
    bench = Bench(dut, rng)
    await bench.reset()
    for port in range(bench.num_ports):
        for _ in range(sizes):
            length = rng.choice([64, 65, 127, 128, 129, 1500, 3000, rng.randrange(1, 400)])
            bench.add_packet(port, length, error=rng.random() < 0.05)
    for limit in range(200000):
        if not bench.busy():
            break
        await bench.step()
    for _ in range(4):
        await bench.step()
    assert not bench.busy(), "packets left in the cellizers"
    return bench


@cocotb.test()
async def mixed_sizes(dut):
    """Every port sends mixed sizes with errors, doomed groups and gated grants."""
    bench = await run_traffic(dut, 24, 1)
    dut._log.info("descriptors by (reason, cells written): %s", sorted(bench.reasons.items()))
    for port in range(bench.num_ports):
        assert bench.sent[port], f"port {port} sent nothing"
    assert sum(bench.charges.values()) == len(bench.cells)
    assert bench.reasons.get((DROP_INGRESS, True)), "no packet was doomed in mid-arrival"
    assert bench.reasons.get((DROP_ERROR, True)), "no errored packet"


@cocotb.test()
async def limits(dut):
    """Packets at and past 9,216 bytes, with an error on the legal one."""
    rng = random.Random(2)
    bench = Bench(dut, rng)
    await bench.reset()
    pg = 0
    bench.add_packet(0, MAX_PKT_BYTES, pg=pg)
    bench.add_packet(0, MAX_PKT_BYTES + 1, pg=pg)
    bench.add_packet(0, 9300, pg=pg)
    bench.add_packet(0, 64, pg=pg)
    bench.add_packet(1, MAX_PKT_BYTES, error=True, pg=pg)
    bench.add_packet(1, 129, pg=bench.doomed_pg)
    bench.add_packet(1, 9400, pg=bench.doomed_pg)
    bench.add_packet(1, 1, pg=pg)
    for _ in range(20000):
        if not bench.busy():
            break
        await bench.step()
    assert not bench.busy(), "packets left in the cellizers"
    assert bench.sent[0] == [MAX_PKT_BYTES, MAX_PKT_BYTES + 1, 9300, 64]


@cocotb.test()
async def empty_last_beat(dut):
    """A last beat with no byte kept adds no byte and opens no cell."""
    rng = random.Random(3)
    bench = Bench(dut, rng)
    await bench.reset()
    pg = 0
    cases = [
        (0, 1, False),
        (0, 15, False),
        (1, 16, False),
        (1, 17, False),
        (2, 0, False),
        (2, 0, True),
        (3 % bench.num_ports, 16, True),
        (3 % bench.num_ports, 5, True),
    ]
    for port, full_beats, error in cases:
        bench.add_packet(port, 8 * full_beats, error=error, pg=pg, empty_tail=True)
        bench.add_packet(port, 64, pg=pg)
    for _ in range(5000):
        if not bench.busy():
            break
        await bench.step()
    for _ in range(4):
        await bench.step()
    assert not bench.busy(), "packets left in the cellizers"
    assert bench.reasons.get((DROP_ERROR, False)) == 2, "zero-byte packets not dropped as errors"
    assert bench.reasons.get((DROP_ERROR, True)) == 2
    assert sum(bench.charges.values()) == len(bench.cells)
    cells = sum((8 * full_beats + CELL_BYTES - 1) // CELL_BYTES for _, full_beats, _ in cases)
    assert len(bench.cells) == cells + len(cases)


@cocotb.test()
async def marker_doom(dut):
    """A group doomed after the last data cell and before the end marker drops the packet."""
    rng = random.Random(4)
    bench = Bench(dut, rng)
    await bench.reset()
    port, pg = 1, 0
    bench.add_packet(port, 2 * CELL_BYTES, pg=pg, empty_tail=True)
    bench.add_packet(port, 64, pg=pg + 1)
    meta = bench.metas[port][0]
    bench.override[meta] = (DROP_INGRESS, 2)

    # data cells go in, the marker waits for the packet handshake
    bench.pkt_ready = 0
    for _ in range(500):
        if bench.charges.get((port, pg), 0) == 2:
            break
        await bench.step()
    assert bench.charges.get((port, pg), 0) == 2, "data cells not written"
    for _ in range(4):
        await bench.step()
    assert len(bench.queue[port]) == 2, "marker sent before the handshake"

    bench.extra_doom = 1 << (port * bench.num_classes + pg)
    await bench.step()
    bench.pkt_ready = 1
    for _ in range(50):
        if len(bench.queue[port]) < 2:
            break
        await bench.step()
    bench.extra_doom = 0
    bench.pkt_ready = None
    for _ in range(500):
        if not bench.busy():
            break
        await bench.step()
    assert not bench.busy(), "packets left in the cellizers"
    assert bench.reasons.get((DROP_INGRESS, True)) == 1
    assert bench.reasons.get((DROP_NONE, True)) == 1

    # an oversize packet doomed after its last cell stays oversize
    bench.add_packet(port, 9300, pg=pg)
    bench.pkt_ready = 0
    for _ in range(2000):
        if bench.charges.get((port, pg), 0) == 2 + 72:
            break
        await bench.step()
    bench.extra_doom = 1 << (port * bench.num_classes + pg)
    await bench.step()
    bench.pkt_ready = 1
    for _ in range(500):
        if not bench.busy():
            break
        await bench.step()
    bench.extra_doom = 0
    assert not bench.busy(), "packets left in the cellizers"
    assert bench.reasons.get((DROP_OVERSIZE, True)) == 1


PARAMS = {
    "full": {"NUM_PORTS": 16, "NUM_CLASSES": 8},
    "small": {"NUM_PORTS": 4, "NUM_CLASSES": 4},
}


@pytest.mark.parametrize("name", sorted(PARAMS))
def test_ing(name):
    sources = [tn_runner.RTL / f for f in ("tn_pkg.sv", "tn_ing_port.sv", "tn_ing.sv")]
    tn_runner.run("tn_ing", sources, "test_ing", f"ingbuf/ing_{name}",
                  parameters=PARAMS[name], test_dirs=[tn_runner.ROOT / "dv" / "unit"])
