"""Unit testbench of tn_qm against a per-queue FIFO model."""

import os
import random
from collections import deque

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

import tn_runner
import watchdog

DESC_W = 64
QUEUE_W = 7
ENQ_W = 1 + QUEUE_W + DESC_W
PKT_SKID = 16
ENQ_TO_READY = 3
DEQ_PERIOD = 8


def value(handle):
    raw = handle.value
    if hasattr(raw, "to_unsigned"):
        return raw.to_unsigned()
    return int(raw)


class Bench:
    """Drives the enqueue lanes and the dequeue port, and checks every returned descriptor."""

    def __init__(self, dut):
        self.dut = dut
        self.num_queues = len(dut.o_q_ready)
        self.num_ports = len(dut.o_port_empty)
        self.num_classes = self.num_queues // self.num_ports
        self.num_cells = int(os.environ["TN_QM_CELLS"])
        self.desc_cap = self.num_cells - self.num_queues
        self.model = [deque() for _ in range(self.num_queues)]
        self.outstanding = [0] * self.num_ports
        self.expect = []
        self.last_deq = set()
        self.skid = PKT_SKID
        self.sent = 0
        self.returned = 0
        self.stalls = 0
        self.full_skids = 0
        self.cycle = 0

    async def reset(self, budget):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        watchdog.start(dut.i_clk, budget)
        dut.i_rst_n.value = 0
        dut.i_enq.value = 0
        dut.i_deq.value = 0
        await ClockCycles(dut.i_clk, 4)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        for _ in range(self.num_cells):
            await FallingEdge(dut.i_clk)
            if value(dut.o_init_done):
                break
        assert value(dut.o_init_done), "initialization sweep never finished"

    def may_send(self, ready):
        """Lane entries allowed this cycle under the skid rule."""
        if ready:
            self.skid = PKT_SKID
            return 4
        return min(4, self.skid)

    async def step(self, enq, deq_pick, lanes=(0, 1, 2, 3)):
        """One cycle: check outputs, then drive enq (list of (qid, desc)) on lanes and dequeues."""
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        self.check_outputs()
        ready = value(dut.o_enq_ready)
        q_ready = value(dut.o_q_ready)
        self.stalls += not ready

        allowed = min(self.may_send(ready), len(lanes))
        enq = enq[:allowed]
        if not ready:
            self.skid -= len(enq)
            self.full_skids += bool(enq) and self.skid == 0
        word = 0
        for lane, (qid, desc) in zip(lanes, enq):
            self.model[qid].append(desc)
            self.outstanding[qid // self.num_classes] += 1
            word |= ((1 << (ENQ_W - 1)) | (qid << DESC_W) | desc) << (lane * ENQ_W)
        dut.i_enq.value = word
        self.sent += len(enq)

        ready_queues = [q for q in range(self.num_queues)
                        if (q_ready >> q) & 1 and q not in self.last_deq]
        picks = deq_pick(ready_queues)[:2]
        assert len(set(picks)) == len(picks)
        word = 0
        self.expect = []
        for lane, qid in enumerate(picks):
            assert self.model[qid], f"queue {qid} shows ready while the model holds nothing"
            self.expect.append((qid, self.model[qid].popleft()))
            self.outstanding[qid // self.num_classes] -= 1
            word |= ((1 << QUEUE_W) | qid) << (lane * (QUEUE_W + 1))
        dut.i_deq.value = word
        self.last_deq = set(picks)
        return len(enq)

    def check_outputs(self):
        dut = self.dut
        out = value(dut.o_deq_desc)
        got = []
        for lane in range(2):
            entry = (out >> (lane * ENQ_W)) & ((1 << ENQ_W) - 1)
            if entry >> (ENQ_W - 1):
                got.append(((entry >> DESC_W) & ((1 << QUEUE_W) - 1), entry & ((1 << DESC_W) - 1)))
        assert got == self.expect, f"cycle {self.cycle}: dequeued {got}, expected {self.expect}"
        self.returned += len(got)
        backlog = value(dut.o_q_backlog)
        for qid in range(self.num_queues):
            assert ((backlog >> qid) & 1) == bool(self.model[qid]), (
                f"cycle {self.cycle}: queue {qid} backlog flag {(backlog >> qid) & 1}, "
                f"{len(self.model[qid])} descriptors in the model")
        empty = value(dut.o_port_empty)
        for port in range(self.num_ports):
            want = self.outstanding[port] == 0
            assert ((empty >> port) & 1) == want, (
                f"cycle {self.cycle}: port {port} empty flag {(empty >> port) & 1}, "
                f"{self.outstanding[port]} descriptors outstanding")

    async def drain(self, limit=None):
        self.dut._log.info("o_enq_ready was low in %d cycles, the whole skid was used %d times",
                           self.stalls, self.full_skids)
        limit = limit or 8 * self.num_cells
        for _ in range(limit):
            if not any(self.model) and not self.expect:
                break
            await self.step([], lambda ready: ready[:2])
        await self.step([], lambda ready: [])
        await self.step([], lambda ready: [])
        assert not any(self.model), "descriptors left in the model after the drain"
        assert value(self.dut.o_q_ready) == 0, "a queue shows ready after the drain"

    def desc(self):
        return random.getrandbits(DESC_W)


async def start(dut, seed, fixed, per_cell=0):
    """Reset with a cycle budget of fixed plus per_cell cycles for every pool cell."""
    random.seed(seed)
    bench = Bench(dut)
    await bench.reset(fixed + per_cell * bench.num_cells)
    return bench


@cocotb.test()
async def all_lanes_one_queue(dut):
    bench = await start(dut, 11, 20000)
    qid = bench.num_queues - 1
    for _ in range(400):
        await bench.step([(qid, bench.desc()) for _ in range(4)], lambda ready: ready[:2])
    await bench.drain()
    for cycle in range(400):
        qid = (cycle // 7) % bench.num_queues
        await bench.step([(qid, bench.desc()) for _ in range(4)], lambda ready: ready[:2])
    await bench.drain()


@cocotb.test()
async def enqueue_and_dequeue_together(dut):
    bench = await start(dut, 12, 6000)
    qid = 3
    await bench.step([(qid, bench.desc())], lambda ready: [])
    for _ in range(600):
        await bench.step([(qid, bench.desc())],
                         lambda ready: [q for q in ready if q == qid])
    await bench.drain()


@cocotb.test()
async def empty_queue_then_dequeue(dut):
    bench = await start(dut, 13, 2500)
    for _ in range(200):
        qid = random.randrange(bench.num_queues)
        await bench.step([(qid, bench.desc())], lambda ready: [])
        for wait in range(1, ENQ_TO_READY + 1):
            seen = []
            await bench.step([], lambda ready: seen.extend(ready) or ready[:1])
            assert (qid in seen) == (wait == ENQ_TO_READY), (
                f"queue {qid} ready state {qid in seen} {wait} cycles after its enqueue")
        await bench.step([], lambda ready: [])


@cocotb.test()
async def pool_full(dut):
    bench = await start(dut, 14, 6000, 5)
    for round_ in range(2):
        while bench.sent < (round_ + 1) * bench.desc_cap:
            want = min(4, (round_ + 1) * bench.desc_cap - bench.sent)
            enq = [(random.randrange(bench.num_queues), bench.desc()) for _ in range(want)]
            await bench.step(enq, lambda ready: [])
        total = sum(len(q) for q in bench.model)
        assert total == bench.desc_cap
        for _ in range(50):
            await bench.step([], lambda ready: [])

        # keep the pool full while it turns over, so that slots run short and the skid is used
        for _ in range(3000):
            room = bench.desc_cap - sum(len(q) for q in bench.model)
            enq = [(random.randrange(bench.num_queues), bench.desc()) for _ in range(min(4, room))]
            await bench.step(enq, lambda ready: ready[:2])
        await bench.drain()
        bench.sent = (round_ + 1) * bench.desc_cap


@cocotb.test()
async def random_traffic(dut):
    bench = await start(dut, 15, 25000)
    hot = random.sample(range(bench.num_queues), 3)
    for cycle in range(6000):
        room = bench.desc_cap - sum(len(q) for q in bench.model)
        lanes = min(room, random.choice([0, 1, 2, 4, 4]))
        enq = []
        for _ in range(lanes):
            qid = random.choice(hot) if random.random() < 0.4 else random.randrange(bench.num_queues)
            enq.append((qid, bench.desc()))
        rate = 0.3 if (cycle // 500) % 2 else 1.0

        def pick(ready):
            random.shuffle(ready)
            return [q for q in ready if random.random() < rate][:2]
        await bench.step(enq, pick)
    await bench.drain()


@cocotb.test()
async def bank_conflicts(dut):
    """Crowd the free list with slots of one pool bank, then write only into that bank.

    Four enqueues per cycle go to one queue and one bank, so the bank write queue fills and
    every stall is followed by the whole skid.
    """
    bench = await start(dut, 16, 4000, 3)
    # with no dequeue since reset, slots are handed out in order above the queues' own tail
    # slots, so queue 0 is given every enqueue whose new slot falls in bank 0
    others = list(range(1, bench.num_queues))
    order = [0 if (bench.num_queues + k) % 8 == 0 else random.choice(others)
             for k in range(bench.desc_cap)]
    first = 0
    while first < len(order):
        enq = [(qid, bench.desc()) for qid in order[first:first + 4]]
        first += await bench.step(enq, lambda ready: [])
    bench.stalls = 0

    # dequeue queue 0 alone, which puts only bank 0 slots on the free list
    freed = len(bench.model[0])
    while bench.model[0]:
        await bench.step([], lambda ready: [q for q in ready if q == 0])
    for _ in range(8):
        await bench.step([], lambda ready: [])

    sent = 0
    while sent < freed:
        enq = [(0, bench.desc()) for _ in range(min(4, freed - sent))]
        sent += await bench.step(enq, lambda ready: [])
    assert bench.stalls > 0, "o_enq_ready never dropped, so the skid path was not exercised"
    assert bench.full_skids > 0, "no stall was followed by the whole skid on four lanes"
    await bench.drain()


@cocotb.test()
async def sparse_lanes(dut):
    """Enqueue on every lane subset, copy lanes 2 and 3 alone included, into a few queues."""
    bench = await start(dut, 17, 12000)
    hot = random.sample(range(bench.num_queues), 4)
    for cycle in range(3000):
        lanes = sorted(random.sample(range(4), random.randint(0, 4)))
        if (cycle // 200) % 2:
            lanes = [2, 3]
        enq = [(random.choice(hot), bench.desc()) for _ in lanes]

        def pick(ready):
            random.shuffle(ready)
            return ready[:2]
        await bench.step(enq, pick, lanes)
    await bench.drain()


QM_TESTS = ["all_lanes_one_queue", "enqueue_and_dequeue_together", "empty_queue_then_dequeue",
            "pool_full", "random_traffic", "bank_conflicts", "sparse_lanes", "refetch_rotation",
            "one_queue_rate"]
SMALL = {"NUM_PORTS": 4, "NUM_CELLS": 4096, "NUM_CLASSES": 4}
LARGE = {"NUM_PORTS": 16, "NUM_CELLS": 32768, "NUM_CLASSES": 8}


@cocotb.test()
async def fifo_random(dut):
    """tn_qm_fifo alone against a deque: random push masks and pop counts, full and empty."""
    random.seed(19)
    width = len(dut.i_push_data) // len(dut.i_push)
    push_n = len(dut.i_push)
    pop_n = len(dut.o_head) // width
    depth = int(os.environ["TN_FIFO_DEPTH"])
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    dut.i_rst_n.value = 0
    dut.i_push.value = 0
    dut.i_pop_cnt.value = 0
    await ClockCycles(dut.i_clk, 3)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    model = deque()
    full_seen = 0
    for cycle in range(20000):
        await FallingEdge(dut.i_clk)
        assert value(dut.o_count) == len(model), f"cycle {cycle}: count"
        heads = value(dut.o_head)
        for k in range(min(pop_n, len(model))):
            got = (heads >> (k * width)) & ((1 << width) - 1)
            assert got == model[k], f"cycle {cycle}: head {k} is {got:#x}, expected {model[k]:#x}"
        full_seen += len(model) == depth

        # fill and drain in turns so that both ends are reached
        fill = (cycle // 300) % 2 == 0
        pops = random.randint(0, min(pop_n, len(model)))
        if fill:
            pops = min(pops, random.randint(0, 1))
        mask = random.getrandbits(push_n) if fill or random.random() < 0.3 else 0
        while bin(mask).count("1") > depth - len(model) + pops:
            mask &= mask - 1
        data = 0
        for lane in range(push_n):
            item = random.getrandbits(width)
            data |= item << (lane * width)
        dut.i_push.value = mask
        dut.i_push_data.value = data
        dut.i_pop_cnt.value = pops
        for _ in range(pops):
            model.popleft()
        for lane in range(push_n):
            if (mask >> lane) & 1:
                model.append((data >> (lane * width)) & ((1 << width) - 1))
    assert full_seen > 10, "the FIFO was never full"


@pytest.mark.parametrize("depth,pop_n", [(16, 1), (32, 4), (8, 2)])
def test_qm_fifo(depth, pop_n, monkeypatch):
    monkeypatch.setenv("TN_FIFO_DEPTH", str(depth))
    tn_runner.run("tn_qm_fifo", [tn_runner.RTL / "tn_qm_fifo.sv"], "test_qm",
                  f"qmsch/qm_fifo_{depth}_{pop_n}",
                  parameters={"WIDTH": 13, "DEPTH": depth, "PUSH_N": 4, "POP_N": pop_n},
                  testcase="fifo_random", test_dirs=[tn_runner.ROOT / "dv" / "unit"])


@pytest.mark.parametrize("name,params", [("small", SMALL), ("large", LARGE)])
def test_qm(name, params, monkeypatch):
    monkeypatch.setenv("TN_QM_CELLS", str(params["NUM_CELLS"]))
    sources = [tn_runner.RTL / f for f in (
        "tn_pkg.sv", "tn_ram_1r1w.sv", "tn_qm_fifo.sv", "tn_qm_bank.sv",
        "tn_qm_free.sv", "tn_qm.sv")]
    sources.append(tn_runner.ROOT / "dv" / "formal" / "tn_qm_formal.sv")
    tn_runner.run("tn_qm_formal", sources, "test_qm", f"qmsch/qm_{name}",
                  parameters=params, testcase=QM_TESTS,
                  test_dirs=[tn_runner.ROOT / "dv" / "unit"])


def rotating_order(arrivals, first):
    """Refetch order of one bank under rotating priority: after a read for queue q the
    lowest waiting queue from q + 1 upwards goes next, wrapping to the lowest waiting one."""
    waiting = set(arrivals[0])
    waiting.remove(first)
    order = [first]
    pointer = first + 1
    cycle = 1
    while waiting or cycle < len(arrivals):
        if cycle < len(arrivals):
            waiting.update(arrivals[cycle])
        if waiting:
            ahead = [q for q in waiting if q >= pointer]
            pick = min(ahead) if ahead else min(waiting)
            order.append(pick)
            waiting.remove(pick)
            pointer = pick + 1
        cycle += 1
    return order


@cocotb.test()
async def refetch_rotation(dut):
    """Queues 0 to 7 each wait for a head read from pool bank 0, joining two per cycle from
    the highest queue down, and the bank serves them in rotating priority."""
    bench = await start(dut, 18, 3000)
    queues = list(range(8))
    filler = bench.num_queues - 1

    # with no dequeue since reset, slots are handed out in order above the queues' own tail
    # slots, so each queue's first enqueue is given a bank 0 slot, which its second fills
    order = []
    for qid in queues:
        while (bench.num_queues + len(order)) % 8:
            order.append(filler)
        order.append(qid)
    order += queues
    first = 0
    while first < len(order):
        enq = [(qid, bench.desc()) for qid in order[first:first + 4]]
        first += await bench.step(enq, lambda ready: [])
    for _ in range(40):
        await bench.step([], lambda ready: [])
    ready = value(dut.o_q_ready)
    assert all(ready >> qid & 1 for qid in queues), f"queues not ready: {ready:#x}"

    pairs = [queues[k:k + 2][::-1] for k in range(len(queues) - 2, -1, -2)]
    fell = set()
    rose = {}
    for step in range(60):
        picks = pairs[step] if step < len(pairs) else []
        await bench.step([], lambda ready, picks=picks: picks)
        ready = value(dut.o_q_ready)
        for qid in queues:
            if not ready >> qid & 1:
                fell.add(qid)
            elif qid in fell and qid not in rose:
                rose[qid] = step
    assert sorted(rose) == queues, f"head reads done for queues {sorted(rose)} only"
    times = sorted(rose.values())
    assert len(set(times)) == len(times), f"bank 0 served two queues in one cycle: {rose}"

    seen = sorted(queues, key=lambda qid: rose[qid])
    expected = rotating_order(pairs, seen[0])
    dut._log.info("head reads of bank 0 in the order %s", seen)
    assert seen == expected, f"head reads in the order {seen}, expected {expected}"
    await bench.drain()


@cocotb.test()
async def one_queue_rate(dut):
    """One backlogged queue, dequeued whenever it shows ready, is dequeued at least once in
    every DEQ_PERIOD cycles, first from a full backlog and then while enqueues keep arriving."""
    bench = await start(dut, 20, 12000)
    qid = random.randrange(bench.num_queues)
    for _ in range(100):
        await bench.step([(qid, bench.desc()) for _ in range(4)], lambda ready: [])
    for _ in range(20):
        await bench.step([], lambda ready: [])

    times = []
    for cycle in range(1600):
        enq = [(qid, bench.desc())] if cycle % 6 == 0 else []

        def pick(ready, cycle=cycle):
            if qid in ready:
                times.append(cycle)
                return [qid]
            return []
        await bench.step(enq, pick)
        assert bench.model[qid], "the queue ran empty, so the rate was not measured"
    gaps = [later - earlier for earlier, later in zip(times, times[1:])]
    dut._log.info("%d dequeues of queue %d in 1600 cycles, longest gap %d cycles",
                  len(times), qid, max(gaps))
    assert times[0] < DEQ_PERIOD, f"first dequeue in cycle {times[0]}"
    assert max(gaps) <= DEQ_PERIOD, f"a gap of {max(gaps)} cycles between dequeues"
    assert len(times) >= 1600 // DEQ_PERIOD
    await bench.drain()
