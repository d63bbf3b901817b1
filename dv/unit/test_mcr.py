"""Unit testbench of tn_mcr against models of the group table, the pending queue and the counts."""

import os
import random
from collections import deque

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

import structs
import tn_runner
import watchdog

MAX_PORTS = 16
NUM_BANKS = 8
PEND_DEPTH = 1024
PKT_SKID = 16
REF_W = 5

DESC = [("head", 15), ("tail", 15), ("bytes", 14), ("cells", 7), ("mark", 1),
        ("copies", REF_W), ("port", 4), ("pg", 3)]
ENQ = [("valid", 1), ("qid", 7), ("desc", structs.width(DESC))]
PEND = [("valid", 1), ("copies", MAX_PORTS), ("mark", MAX_PORTS), ("tc", 3), ("lossless", 1),
        ("desc", structs.width(DESC))]
PEND_DONE = [("valid", 1), ("port", 4), ("tc", 3), ("pg", 3), ("lossless", 1)]
REF_UPD = [("valid", 1), ("tail", 15), ("copies", REF_W), ("head", 15), ("cells", 7),
           ("port", 4), ("pg", 3)]
REL = [("valid", 1), ("head", 15), ("cells", 7), ("port", 4), ("pg", 3)]
REF_RET = [("valid", 1), ("last", 1), ("rel", structs.width(REL))]
GRP_RD = [("valid", 1), ("group", 12)]
GRP_WR = [("valid", 1), ("group", 12), ("ports", MAX_PORTS)]

# cycles from a lookup to its port mask, and from an update to its answer
LOOKUP_LATENCY = 2
REF_LATENCY = 3
# request to acknowledge when tn_adm answers o_hold as its registered ready does
READBACK_BOUND = 6


def value(handle):
    raw = handle.value
    if hasattr(raw, "to_unsigned"):
        return raw.to_unsigned()
    return int(raw)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.num_ports = int(os.environ["TN_MCR_PORTS"])
        self.num_cells = int(os.environ["TN_MCR_CELLS"])
        self.num_classes = int(os.environ["TN_MCR_CLASSES"])
        self.num_groups = int(os.environ["TN_MCR_GROUPS"])
        self.cycle = 0

        # group table
        self.table = [0] * self.num_groups
        self.lookups = deque()
        self.readback = None
        self.hold_seen = deque()
        self.readbacks_done = 0
        self.hold_cycles = 0

        # pending queue
        self.copies = deque()
        self.held = deque()
        self.done = deque()
        self.owed = [0] * self.num_ports
        self.ready = 1
        self.low_since = None
        self.after_low = 0
        self.emitted = 0
        self.pend_count = 0
        self.done_count = 0

        # reference counts
        self.finished = {}
        self.answers = deque()
        self.lasts = 0

        # cycles in which o_error is expected
        self.errors_due = set()

    async def reset(self, budget):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        watchdog.start(dut.i_clk, budget)
        dut.i_rst_n.value = 0
        dut.i_grp_rd.value = 0
        dut.i_grp_wr.value = 0
        dut.i_grp_rd_req.value = 0
        dut.i_pend.value = 0
        dut.i_enq_ready.value = 1
        dut.i_ref_upd.value = 0
        await ClockCycles(dut.i_clk, 3)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

        init_cycles = max(self.num_groups // 2, self.num_cells // 16)
        assert init_cycles <= self.num_cells // 8 + 64
        for cycle in range(init_cycles + 4):
            await Timer(1, unit="ns")
            done = value(dut.o_init_done)
            assert done == (cycle >= init_cycles), f"init_done {done} in cycle {cycle}"
            await FallingEdge(dut.i_clk)
        dut._log.info("init took %d cycles", init_cycles)

    # stimulus helpers
    def group_mask(self):
        return random.randrange(1 << self.num_ports)

    def make_entry(self, copies=None, lossless=None):
        if copies is None:
            copies = random.randrange(1, 1 << self.num_ports)
        desc = {
            "head": random.randrange(self.num_cells),
            "tail": random.randrange(self.num_cells),
            "bytes": random.randrange(64, 9217),
            "cells": random.randrange(1, 73),
            "port": random.randrange(self.num_ports),
            "pg": random.randrange(8),
        }
        return {
            "valid": 1,
            "copies": copies,
            "mark": random.randrange(1 << self.num_ports),
            "tc": random.randrange(self.num_classes),
            "lossless": random.randrange(2) if lossless is None else lossless,
            "desc": desc,
        }

    def expect_entry(self, entry):
        count = bin(entry["copies"]).count("1")
        ports = [p for p in range(self.num_ports) if (entry["copies"] >> p) & 1]
        for i, port in enumerate(ports):
            desc = dict(entry["desc"])
            desc["mark"] = (entry["mark"] >> port) & 1
            desc["copies"] = count
            self.copies.append({
                "qid": port * self.num_classes + entry["tc"],
                "desc": desc,
                "last": i == len(ports) - 1,
                "done": {"port": entry["desc"]["port"], "tc": entry["tc"],
                         "pg": entry["desc"]["pg"], "lossless": entry["lossless"]},
            })
            self.owed[port] += 1

    async def step(self, lookups=(None, None), write=None, rb_group=None, pends=(),
                   ready=1, updates=(), dropped=0):
        """One cycle of stimulus; outputs of this cycle are checked against the models.

        The last `dropped` entries of `pends` are expected to find the pending queue full.
        """
        dut = self.dut
        c = self.cycle

        # a lookup slot is free two cycles after o_hold, as tn_adm makes it
        if self.hold_seen and self.hold_seen[0] <= c - 2:
            while self.hold_seen and self.hold_seen[0] <= c - 2:
                self.hold_seen.popleft()
            lookups = (None, None)
        rd = [{"valid": 1, "group": g} if g is not None else {} for g in lookups]
        dut.i_grp_rd.value = structs.pack_lanes(GRP_RD, rd)
        dut.i_grp_wr.value = structs.pack(GRP_WR, {"valid": 1, "group": write[0],
                                                   "ports": write[1]}) if write else 0
        if rb_group is not None:
            assert self.readback is None
            self.readback = (rb_group, c)
        dut.i_grp_rd_req.value = structs.pack(GRP_RD, {"valid": 1, "group": rb_group}) \
            if rb_group is not None else 0
        assert len(pends) <= 2
        dut.i_pend.value = structs.pack_lanes(
            PEND, [{**e, "desc": structs.pack(DESC, e["desc"])} for e in pends])
        dut.i_enq_ready.value = ready
        dut.i_ref_upd.value = structs.pack_lanes(REF_UPD, [u if u else {} for u in updates])
        await Timer(1, unit="ns")

        self.check_table(c)
        self.check_copies(c)
        self.check_counts(c)
        error = value(dut.o_error)
        assert error == (c in self.errors_due), f"cycle {c}: o_error {error}"
        self.errors_due.discard(c)

        # model state after this cycle
        for lane, g in enumerate(lookups):
            if g is not None:
                old = self.table[g]
                new = write[1] if write and write[0] == g else old
                self.lookups.append((c + LOOKUP_LATENCY, lane, {old, new}))
        if write:
            self.table[write[0]] = write[1]
        for entry in pends[:len(pends) - dropped]:
            if entry.get("valid"):
                self.expect_entry(entry)
                self.pend_count += 1
        if dropped:
            self.errors_due.add(c + 1)
        if ready and not self.ready:
            self.low_since = None
        if not ready and self.ready:
            self.low_since = c
            self.after_low = 0
        self.ready = ready
        for lane, upd in enumerate(updates):
            if upd:
                tail = upd["tail"]
                count = self.finished.get(tail, 0)
                assert count < upd["copies"], f"testbench sends too many updates to {tail}"
                count += 1
                last = count == upd["copies"]
                self.finished[tail] = 0 if last else count
                rel = {"valid": int(last), "head": upd["head"], "cells": upd["cells"],
                       "port": upd["port"], "pg": upd["pg"]}
                self.answers.append((c + REF_LATENCY, lane, int(last), rel))

        await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        self.cycle += 1

    def check_table(self, c):
        dut = self.dut
        ports = [value(dut.o_grp_ports) >> (MAX_PORTS * lane) & ((1 << MAX_PORTS) - 1)
                 for lane in range(2)]
        while self.lookups and self.lookups[0][0] == c:
            _, lane, allowed = self.lookups.popleft()
            assert ports[lane] in allowed, \
                f"cycle {c}: lookup lane {lane} gave {ports[lane]:#x}, expected one of {allowed}"
        if value(dut.o_hold):
            self.hold_seen.append(c)
            self.hold_cycles += 1
        ack = value(dut.o_grp_rd_ack)
        if self.readback is not None:
            group, start = self.readback
            if ack:
                data = value(dut.o_grp_rd_data)
                assert data == self.table[group], \
                    f"readback of group {group} gave {data:#x}, table holds {self.table[group]:#x}"
                assert c - start <= READBACK_BOUND, f"readback took {c - start} cycles"
                self.readback = None
                self.readbacks_done += 1
            else:
                assert c - start < READBACK_BOUND, f"no readback after {c - start} cycles"
        else:
            assert not ack, f"cycle {c}: acknowledge without a request"

    def check_copies(self, c):
        dut = self.dut
        lanes = structs.unpack_lanes(ENQ, value(dut.o_enq), 2)
        assert lanes[0]["valid"] or not lanes[1]["valid"], f"cycle {c}: lane 3 without lane 2"
        late = [cyc for cyc, _ in self.held if cyc < c]
        assert not late, f"cycle {c}: no done pulse due in cycle {late[0]}"
        dones = [d for d in structs.unpack_lanes(PEND_DONE, value(dut.o_pend_done), 2) if d["valid"]]
        expected_done = [d for cyc, d in self.held if cyc == c]
        self.held = deque(h for h in self.held if h[0] != c)
        got_done = [{k: d[k] for k in ("port", "tc", "pg", "lossless")} for d in dones]
        assert got_done == expected_done, f"cycle {c}: done {got_done}, expected {expected_done}"
        self.done_count += len(got_done)
        busy = value(dut.o_port_busy)
        for p in range(self.num_ports):
            assert (busy >> p) & 1 == (self.owed[p] != 0), \
                f"cycle {c}: port {p} busy {(busy >> p) & 1} with {self.owed[p]} copies owed"
        for lane in lanes:
            if not lane["valid"]:
                continue
            if self.low_since is not None:
                self.after_low += 1
                assert self.after_low <= PKT_SKID, "copies past the skid of i_enq_ready"
            assert self.copies, f"cycle {c}: copy {lane} without a pending entry"
            want = self.copies.popleft()
            desc = structs.unpack(DESC, lane["desc"])
            assert lane["qid"] == want["qid"] and desc == want["desc"], \
                f"cycle {c}: copy qid {lane['qid']} {desc}, expected {want['qid']} {want['desc']}"
            self.owed[want["qid"] // self.num_classes] -= 1
            self.emitted += 1
            if want["last"]:
                self.held.append((c + 1, want["done"]))

    def check_counts(self, c):
        dut = self.dut
        rets = structs.unpack_lanes(REF_RET, value(dut.o_ref_ret), 2)
        expected = {}
        while self.answers and self.answers[0][0] == c:
            _, lane, last, rel = self.answers.popleft()
            expected[lane] = (last, rel)
        for lane in range(2):
            ret = rets[lane]
            if lane not in expected:
                assert not ret["valid"], f"cycle {c}: answer on lane {lane} without an update"
                continue
            last, rel = expected[lane]
            assert ret["valid"], f"cycle {c}: no answer on lane {lane}"
            got_rel = structs.unpack(REL, ret["rel"])
            assert ret["last"] == last, f"cycle {c}: lane {lane} last {ret['last']}, expected {last}"
            if last:
                assert got_rel == rel, f"cycle {c}: lane {lane} release {got_rel}, expected {rel}"
                self.lasts += 1
            else:
                assert not got_rel["valid"]

    async def drain(self, limit=6000):
        for _ in range(limit):
            if not (self.copies or self.held or self.answers or self.lookups or self.readback):
                break
            await self.step()
        for _ in range(4):
            await self.step()
        assert not self.copies and not self.held and not self.answers
        assert all(o == 0 for o in self.owed)
        assert all(v == 0 for v in self.finished.values()), "a count was left over"


def budget(bench, cycles):
    return max(bench.num_groups // 2, bench.num_cells // 16) + cycles + 100


@cocotb.test()
async def init_and_lookups(dut):
    """Init time, an empty table, then random writes and lookups on both lanes."""
    bench = Bench(dut)
    await bench.reset(budget(bench, 8000))
    for g in range(0, bench.num_groups, 2):
        await bench.step(lookups=(g, g + 1))
    hot = random.sample(range(bench.num_groups), 4)
    for _ in range(3000):
        groups = [random.choice(hot) if random.random() < 0.5 else random.randrange(bench.num_groups)
                  for _ in range(2)]
        lookups = [g if random.random() < 0.8 else None for g in groups]
        write = None
        if random.random() < 0.3:
            write = (random.choice(hot + groups[:1]), bench.group_mask())
        await bench.step(lookups=lookups, write=write)
    await bench.drain()


@cocotb.test()
async def readback_with_hold(dut):
    """Readbacks under full lookup load on lane 1 wait for the slot that o_hold frees."""
    bench = Bench(dut)
    await bench.reset(budget(bench, 8000))
    for g in range(min(bench.num_groups, 64)):
        await bench.step(write=(g, bench.group_mask()))
    for trial in range(300):
        busy = trial % 3 != 0
        groups = range(min(bench.num_groups, 64))
        rb = random.choice(groups)
        await bench.step(lookups=(random.choice(groups), random.choice(groups)), rb_group=rb)
        while bench.readback is not None:
            lane1 = random.choice(groups) if busy else None
            write = None
            if random.random() < 0.2:
                write = (random.choice([g for g in groups if g != rb]), bench.group_mask())
            await bench.step(lookups=(random.choice(groups), lane1), write=write)
    assert bench.readbacks_done == 300
    dut._log.info("o_hold high in %d cycles over 300 readbacks", bench.hold_cycles)
    assert bench.hold_cycles > 0
    await bench.drain()


@cocotb.test()
async def pending_full(dut):
    """1,024 entries of both classes held while tn_qm stalls, then every copy in order."""
    bench = Bench(dut)
    await bench.reset(budget(bench, 12000))
    pushed = 0
    while pushed < PEND_DEPTH:
        count = min(2, PEND_DEPTH - pushed)
        pends = [bench.make_entry(lossless=(pushed + k) % 2) for k in range(count)]
        await bench.step(pends=pends, ready=0)
        pushed += count
    for _ in range(20):
        await bench.step(ready=0)
    assert bench.emitted == 0
    total = len(bench.copies)
    await bench.drain()
    assert bench.emitted == total
    assert bench.pend_count == PEND_DEPTH == bench.done_count


@cocotb.test()
async def pending_overflow(dut):
    """Pushes past 1,024 held entries raise the error for one cycle and are dropped."""
    bench = Bench(dut)
    await bench.reset(budget(bench, 12000))
    pushed = 0
    while pushed < PEND_DEPTH - 1:
        count = min(2, PEND_DEPTH - 1 - pushed)
        await bench.step(pends=[bench.make_entry() for _ in range(count)], ready=0)
        pushed += count
    await bench.step(pends=[bench.make_entry(), bench.make_entry()], ready=0, dropped=1)
    await bench.step(ready=0)
    await bench.step(pends=[bench.make_entry(), bench.make_entry()], ready=0, dropped=2)
    for _ in range(20):
        await bench.step(ready=0)
    assert bench.emitted == 0 and not bench.errors_due
    total = len(bench.copies)
    await bench.drain()
    assert bench.emitted == total
    assert bench.pend_count == PEND_DEPTH == bench.done_count


@cocotb.test()
async def overflow_by_force(dut):
    """The held count written to PEND_DEPTH for one cycle drops that cycle's push."""
    bench = Bench(dut)
    await bench.reset(budget(bench, 2000))
    for _ in range(4):
        await bench.step(pends=[bench.make_entry()])
    dut.u_pend.held_r.value = PEND_DEPTH
    await bench.step(pends=[bench.make_entry()], dropped=1)
    await bench.step(pends=[bench.make_entry()])
    await bench.drain()
    assert bench.pend_count == 5 == bench.done_count


@cocotb.test()
async def two_copies_per_cycle(dut):
    """Two pushes per cycle of many-copy entries, and two copies in every ready cycle."""
    bench = Bench(dut)
    await bench.reset(budget(bench, 12000))
    full = (1 << bench.num_ports) - 1
    entries = 400
    for i in range(0, entries, 2):
        await bench.step(pends=[bench.make_entry(copies=full), bench.make_entry(copies=full)])
    want = entries * bench.num_ports
    cycles = 0
    while bench.copies:
        await bench.step()
        cycles += 1
    dut._log.info("%d copies in %d cycles", want, cycles + entries // 2)
    assert cycles + entries // 2 <= want // 2 + 8, f"{want} copies took {cycles + entries // 2} cycles"
    await bench.drain()


@cocotb.test()
async def one_copy_entries(dut):
    """Entries of one copy go out two per cycle, the next entry beside the head's last copy."""
    bench = Bench(dut)
    await bench.reset(budget(bench, 12000))
    for _ in range(200):
        await bench.step(pends=[bench.make_entry(copies=1 << random.randrange(bench.num_ports))
                                for _ in range(2)])
    odd = [bench.make_entry(copies=random.choice([1, 7, 0b10101]) & ((1 << bench.num_ports) - 1))
           for _ in range(300)]
    for i in range(0, len(odd), 2):
        await bench.step(pends=odd[i:i + 2])
    total = 400 + sum(bin(e["copies"]).count("1") for e in odd)
    cycles = 0
    while bench.copies:
        await bench.step()
        cycles += 1
    used = cycles + 350
    dut._log.info("%d copies in %d cycles", total, used)
    assert used <= (total + 1) // 2 + 8, f"{total} copies took {used} cycles"
    await bench.drain()


@cocotb.test()
async def random_traffic(dut):
    """Random pushes, back-pressure, group rewrites and count updates together."""
    bench = Bench(dut)
    await bench.reset(budget(bench, 20000))
    groups = min(bench.num_groups, 32)
    for g in range(groups):
        await bench.step(write=(g, bench.group_mask()))
    ready = 1
    live = []
    for cycle in range(6000):
        if random.random() < 0.05:
            ready ^= 1
        pends = []
        if bench.pend_count - bench.done_count < PEND_DEPTH - 2 and random.random() < 0.6:
            for _ in range(random.choice([1, 2, 2])):
                # the entry keeps the mask its group held at the lookup
                g = random.randrange(groups)
                mask = bench.table[g] or 1
                pends.append(bench.make_entry(copies=mask))
        write = (random.randrange(groups), bench.group_mask()) if random.random() < 0.1 else None
        lookups = tuple(random.randrange(groups) if random.random() < 0.5 else None
                        for _ in range(2))
        updates = random_updates(bench, live)
        await bench.step(lookups=lookups, write=write, pends=pends, ready=ready,
                         updates=updates)
    while live:
        await bench.step(ready=1, updates=random_updates(bench, live, fresh=False))
    await bench.drain()


def random_updates(bench, live, fresh=True):
    """Up to two updates in distinct banks from packets with copies left."""
    while fresh and len(live) < 6:
        tail = random.randrange(bench.num_cells)
        if tail in [p["tail"] for p in live] or bench.finished.get(tail, 0):
            continue
        live.append({"tail": tail, "copies": random.randint(2, bench.num_ports),
                     "left": None, "head": random.randrange(bench.num_cells),
                     "cells": random.randrange(1, 73), "port": random.randrange(bench.num_ports),
                     "pg": random.randrange(8)})
    updates = [None, None]
    banks = set()
    for lane in random.sample([0, 1], 2):
        if random.random() < 0.3:
            continue
        choice = [p for p in live if p["tail"] % NUM_BANKS not in banks]
        if not choice:
            continue
        pkt = random.choice(choice)
        if pkt["left"] is None:
            pkt["left"] = pkt["copies"]
        pkt["left"] -= 1
        banks.add(pkt["tail"] % NUM_BANKS)
        updates[lane] = {"valid": 1, **{k: pkt[k] for k in
                                        ("tail", "copies", "head", "cells", "port", "pg")}}
        if pkt["left"] == 0:
            live.remove(pkt)
    return updates


@cocotb.test()
async def count_forwarding(dut):
    """Back-to-back updates to one count from every port, and two counts per cycle in two banks."""
    bench = Bench(dut)
    await bench.reset(budget(bench, 12000))
    ports = bench.num_ports

    def update(tail, copies, port=0):
        return {"valid": 1, "tail": tail, "copies": copies, "head": tail ^ 1, "cells": 3,
                "port": port, "pg": 1}

    # one packet finished by every port in consecutive cycles, lanes alternating
    for trial in range(50):
        tail = random.randrange(bench.num_cells)
        for k in range(ports):
            lanes = [None, None]
            lanes[random.randrange(2)] = update(tail, ports, k)
            await bench.step(updates=lanes)
    # two counts of one word take turns in one bank while a third bank updates every cycle
    for trial in range(50):
        a = random.randrange(bench.num_cells // 16) * 16 + random.randrange(8)
        b = (a & ~(NUM_BANKS - 1)) ^ 0x50 | ((a + random.randrange(1, NUM_BANKS)) % NUM_BANKS)
        b %= bench.num_cells
        for k in range(2 * ports):
            lanes = [update(a + 8 * (k % 2), ports, k // 2), update(b, ports, k % ports)]
            if random.random() < 0.5:
                lanes.reverse()
            await bench.step(updates=lanes)
        for _ in range(random.randrange(3)):
            await bench.step()
    # two counts of one word in turns of two cycles, so that a read meets the
    # write-back of the other count
    for trial in range(50):
        a = random.randrange(bench.num_cells // 16) * 16 + random.randrange(8)
        for k in range(2 * ports):
            lanes = [update(a + 8 * ((k // 2) % 2), ports, k // 2), None]
            if random.random() < 0.5:
                lanes.reverse()
            await bench.step(updates=lanes)
        for _ in range(random.randrange(3)):
            await bench.step()
    # the same count reused at once after its last copy
    tail = random.randrange(bench.num_cells)
    for trial in range(20):
        copies = random.randint(2, ports)
        for k in range(copies):
            await bench.step(updates=[update(tail, copies, k), None])
    await bench.drain()
    assert bench.lasts == 50 + 4 * 50 + 2 * 50 + 20


SMALL = {"NUM_PORTS": 4, "NUM_CELLS": 4096, "NUM_CLASSES": 4, "NUM_GROUPS": 256}
LARGE = {"NUM_PORTS": 16, "NUM_CELLS": 32768, "NUM_CLASSES": 8, "NUM_GROUPS": 4096}


@pytest.mark.parametrize("name,params", [("small", SMALL), ("large", LARGE)])
def test_mcr(name, params, monkeypatch):
    monkeypatch.setenv("TN_MCR_PORTS", str(params["NUM_PORTS"]))
    monkeypatch.setenv("TN_MCR_CELLS", str(params["NUM_CELLS"]))
    monkeypatch.setenv("TN_MCR_CLASSES", str(params["NUM_CLASSES"]))
    monkeypatch.setenv("TN_MCR_GROUPS", str(params["NUM_GROUPS"]))
    sources = [tn_runner.RTL / f for f in (
        "tn_pkg.sv", "tn_ram_1r1w.sv", "tn_init_sweep.sv", "tn_mcr_grp.sv", "tn_mcr_pend.sv",
        "tn_mcr_ref.sv", "tn_mcr.sv")]
    tn_runner.run("tn_mcr", sources, "test_mcr", f"mcr/mcr_{name}",
                  parameters=params, test_dirs=[tn_runner.ROOT / "dv" / "unit"])
