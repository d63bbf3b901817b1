import cocotb
import pytest
from cocotb.triggers import ClockCycles

import traffic
from flush_backlog import (build_backlog, check_port_ratios, end_flush, queued_cells,
                           taken_for)
from test_admission import make_env, program
from tn_env import record_result, run_top_module
from model.tn_model import QCfg, cells_of

VICTIM = 0
TARGET = 0.99
WARMUP = 2000

# single-cell and 12-cell packets at four cells a packet on average, so that both terms of
# the specification's discard rate count alike
FILL_SIZES = traffic.SizeDist(mix=((64, 8), (1518, 3)))
MIN_WINDOW = 10000

# backlog of the flushed port before the flush, in cells, by build
BACKLOG = {4: 2000, 16: 4000}

# the share sent to the victim stops this many cycles before the flush, so that admission
# drops nothing while the specification's discard rate is measured
VICTIM_STOP = 500

# discard rate of the specification (Egress port flush): a packet in every 16 cycles and a
# cell in every 4, whichever is slower, plus 2,000 cycles
PACKET_CYCLES = 16
CELL_CYCLES = 4
FLUSH_SLACK = 2000

# a packet taken this long before the flush has been decided before it
DECISION_MARGIN = 100


async def queued_packets(env, port):
    total = 0
    for cls in range(env.num_classes):
        total += await env.regs.read("Q_DESC", port=port, entry=cls)
    return total


@cocotb.test()
async def flush_isolation(dut):
    """A flush discards a large backlog as fast as the block allows while every other port runs
    at line rate; each of them delivers at least 99% of its offered load meanwhile, and the
    flush ends within the time of the specification's discard rate."""
    env, model, _ = make_env(dut, seed=73)
    env.watchdog(400000)
    await env.start()
    backlog = BACKLOG[env.num_ports]
    others = [port for port in range(env.num_ports) if port != VICTIM]
    classes = tuple(range(env.num_classes))
    await program(env, model, q_cfg=[QCfg(min=backlog, alpha=(7, 7, 7), desc_min=backlog)]
                  * env.num_classes)

    # backlog on the paused port
    held = await build_backlog(env, VICTIM, backlog, FILL_SIZES)

    # line-rate traffic between the other ports, with a share sent to the victim until
    # shortly before the flush
    length = 8 * backlog + WARMUP
    begin = env.cycle + 10
    steady = []
    for port in others:
        for start, size in traffic.bernoulli_schedule(env.rng, begin, begin + length, 1.0,
                                                      traffic.SizeDist(mix=traffic.IMIX)):
            if env.rng.random() < 0.05 and start < begin + WARMUP - VICTIM_STOP:
                dest = VICTIM
            else:
                dest = env.rng.choice([other for other in others if other != port])
            pkt = env.make_packet(port, dest, size, tc=env.rng.choice(classes), start=start)
            env.send(pkt)
            steady.append(pkt)
    await ClockCycles(dut.clk, begin + WARMUP - env.cycle)

    # the paused victim begins no packet, and nothing more arrives for it, so its backlog is
    # every packet for it taken at ingress
    backlog_packets = taken_for(env, VICTIM, env.cycle)
    packets = len(backlog_packets)
    cells = sum(cells_of(pkt.size) for pkt in backlog_packets)
    bound = max(PACKET_CYCLES * packets, CELL_CYCLES * cells) + FLUSH_SLACK
    queued = (await queued_packets(env, VICTIM), await queued_cells(env, VICTIM))
    if queued != (packets, cells):
        env.scoreboard.error(f"the victim's queues hold {queued[0]} packets in {queued[1]} "
                             f"cells, {packets} packets in {cells} cells were sent to it")
    flush_start = env.cycle
    env.open_window(flush_start, length)
    await env.regs.write("FLUSH", 1 << VICTIM)
    done_cycle = None
    progress = []
    while env.cycle < begin + length:
        if await env.regs.read("FLUSH_DONE") >> VICTIM & 1:
            done_cycle = env.cycle
            left = (await queued_packets(env, VICTIM), await queued_cells(env, VICTIM))
            if left != (0, 0):
                env.scoreboard.error(f"FLUSH_DONE set with {left[0]} packets in {left[1]} "
                                     f"cells still queued for the victim")
            break
        if len(progress) <= (env.cycle - flush_start) // 500:
            progress.append((env.cycle - flush_start, await queued_cells(env, VICTIM),
                             await env.regs.read("FREE_COUNT")))
        await ClockCycles(dut.clk, 20)
    env.log.info(f"flush progress (cycles, victim cells, free cells): {progress}")
    stop = done_cycle if done_cycle is not None else env.cycle
    rate = held / (stop - flush_start)

    # a short flush is measured over a longer window, so that the latency through the
    # block does not count against the other ports
    window_end = max(stop, flush_start + MIN_WINDOW)
    if window_end > env.cycle:
        await ClockCycles(dut.clk, window_end - env.cycle)
    delivered = list(env.tx_window_bytes)
    received = list(env.rx_window_bytes)
    if done_cycle is None:
        env.scoreboard.error(f"FLUSH_DONE not set {stop - flush_start} cycles into the flush")
    await ClockCycles(dut.clk, begin + length - env.cycle + 10)
    await env.drain()

    # the others against an ideal switch fed at the offered times
    ratios = check_port_ratios(env, others, steady, delivered, flush_start, window_end, TARGET,
                               "during the flush")
    rows = {}
    for port in others:
        offered_in = sum(pkt.size for pkt in steady
                         if pkt.port == port and flush_start <= pkt.start_cycle
                         and pkt.start_cycle + traffic.wire_cycles(pkt.size) <= window_end)
        rows[port] = {"egress_ratio": ratios[port],
                      "ingress_ratio": received[port] / offered_in if offered_in else 1.0}

    # a flush still running after the traffic has stopped is stuck, not slow
    late = None
    if done_cycle is None:
        for _ in range(1000):
            if await env.regs.read("FLUSH_DONE") >> VICTIM & 1:
                late = env.cycle
                break
            await ClockCycles(dut.clk, 20)
        left = [await env.regs.read("Q_CELLS", port=VICTIM, entry=cls) for cls in classes]
        env.log.warning(f"FLUSH_DONE in cycle {late}, victim queues hold {left} cells")

    # the specification's rate holds only while admission drops no packet
    after = [pkt for pkt in steady if pkt.dest == VICTIM
             and (pkt.accept_cycle is None or pkt.accept_cycle >= flush_start - DECISION_MARGIN)]
    if after:
        env.scoreboard.error(f"{len(after)} packets for the victim arrived as the flush "
                             f"began, first {after[0].key}")
    if done_cycle is not None and done_cycle - flush_start > bound:
        env.scoreboard.error(f"FLUSH_DONE set {done_cycle - flush_start} cycles after the "
                             f"write, the specification allows {bound} for {packets} packets "
                             f"in {cells} cells")

    # the flushed port's packets left whole or were counted as flushed
    count = await end_flush(env, VICTIM, backlog_packets)
    if count != packets:
        env.scoreboard.error(f"DROP_FLUSH is {count}, {packets} packets were queued for the "
                             f"victim")
    await env.check_drops()
    await env.check_idle_counters()

    worst = min(row["egress_ratio"] for row in rows.values())
    env.log.info(f"flush of {packets} packets in {cells} cells took {stop - flush_start} "
                 f"cycles, bound {bound}; {held} cells before the warm-up "
                 f"({rate:.3f} cells per cycle), slowest other "
                 f"port {worst:.4f} of the ideal, ingress ratios "
                 f"{[round(row['ingress_ratio'], 4) for row in rows.values()]}")
    record_result(f"flush_isolation_{env.num_ports}ports", {
        "backlog_cells": held, "flush_cycles": stop - flush_start, "flushed_packets": count,
        "flush_packets": packets, "flush_cells": cells, "flush_bound_cycles": bound,
        "window_cycles": window_end - flush_start,
        "discard_cells_per_cycle": rate, "progress": progress,
        "per_port": rows, "worst_egress_ratio": worst})
    env.assert_clean()


@pytest.mark.parametrize("build", ("small", "full"))
def test_flush_isolation(monkeypatch, build):
    run_top_module(monkeypatch, "test_flush", build, "flush_isolation")
