import cocotb
import pytest
from cocotb.triggers import ClockCycles

import traffic
from flush_backlog import (RecordProbe, build_backlog, check_backlog, check_port_ratios,
                           end_flush, queued_cells, taken_for, wait_flush_done)
from test_admission import make_env, program
from tn_env import record_result, run_top_module
from model.tn_model import QCfg

TARGET = 0.99
SIZE = 64
VICTIM = 7
BROADCAST_PORTS = (0, 15)
GROUP = 3
WARMUP = 2000
WINDOW = 8000
BACKLOG = 2500

# shares of each ingress port's packets, the rest unicast to the other ports
GROUP_SHARE = 0.056
VICTIM_SHARE = 0.16

# a packet taken this long before the flush has been decided before it
DECISION_MARGIN = 100

# the rest of the backlog goes after the traffic, within this many cycles
FLUSH_BUDGET = 60000
POLL_CYCLES = 200


@cocotb.test()
async def finish_fair(dut):
    """Every port sends 64-byte packets at line rate while a middle port is flushed and the
    two outer ports receive broadcast copies; the others keep 99% of the ideal switch."""
    env, model, _ = make_env(dut, seed=97)
    env.watchdog(300000)
    await env.start()
    num_ports = env.num_ports
    others = [port for port in range(num_ports) if port != VICTIM]
    unicast = [port for port in others if port not in BROADCAST_PORTS]
    classes = tuple(range(env.num_classes))
    await program(env, model, q_cfg=[QCfg(min=BACKLOG, alpha=(7, 7, 7), desc_min=BACKLOG)]
                  * env.num_classes)
    await env.write_group(GROUP, sum(1 << port for port in BROADCAST_PORTS))
    probe = RecordProbe(env)

    # backlog of single-cell packets on the paused victim
    held = await build_backlog(env, VICTIM, BACKLOG, traffic.SizeDist(fixed=SIZE))

    # line rate on every ingress port, part of it broadcast to the outer ports
    length = WARMUP + WINDOW + 2000
    begin = env.cycle + 10
    steady = []
    for port in range(num_ports):
        for start, size in traffic.bernoulli_schedule(env.rng, begin, begin + length, 1.0,
                                                      traffic.SizeDist(fixed=SIZE)):
            tc = env.rng.choice(classes)
            pick = env.rng.random()
            if pick < GROUP_SHARE:
                pkt = env.make_multicast(port, GROUP, size=size, tc=tc, start=start)
            elif pick < GROUP_SHARE + VICTIM_SHARE and port != VICTIM:
                pkt = env.make_packet(port, VICTIM, size, tc=tc, start=start)
            else:
                dest = env.rng.choice([other for other in unicast if other != port])
                pkt = env.make_packet(port, dest, size, tc=tc, start=start)
            env.send(pkt)
            steady.append(pkt)
    await ClockCycles(dut.clk, begin + WARMUP - env.cycle)

    queued = await queued_cells(env, VICTIM)
    check_backlog(env, VICTIM, queued, env.cycle, DECISION_MARGIN)
    flush_start = env.cycle
    env.open_window(flush_start, WINDOW)
    await env.regs.write("FLUSH", 1 << VICTIM)
    await ClockCycles(dut.clk, flush_start + WINDOW - env.cycle)
    delivered = list(env.tx_window_bytes)
    left = await queued_cells(env, VICTIM)
    await ClockCycles(dut.clk, max(0, begin + length - env.cycle + 10))

    # the flush stays on until the backlog is gone, so every packet for the victim is
    # discarded or dropped at admission
    done_cycle = await wait_flush_done(env, VICTIM, flush_start, FLUSH_BUDGET, POLL_CYCLES)
    await env.drain()

    rows = check_port_ratios(env, others, steady, delivered, flush_start, flush_start + WINDOW,
                             TARGET, "in the window")
    # the backlog outlasts the window, so the victim discards throughout it
    if left >= queued:
        env.scoreboard.error(f"the victim discarded nothing in {WINDOW} cycles of flush")

    # the flushed port's packets were discarded or dropped at admission, and counted
    victim_packets = taken_for(env, VICTIM, env.cycle)
    count = await end_flush(env, VICTIM, victim_packets)
    if count != len(victim_packets):
        env.scoreboard.error(f"DROP_FLUSH is {count}, {len(victim_packets)} packets were sent "
                             f"to the victim")
    await probe.stop()
    await env.check_drops()
    await env.check_idle_counters()

    # record waits in cycles with room, then in all cycles
    bound = num_ports - 1
    if not probe.record_cycles:
        env.scoreboard.error("no finished-copy record was seen in a cycle with room")
    if probe.longest_with_room > bound:
        env.scoreboard.error(f"a finished-copy record waited {probe.longest_with_room} cycles "
                             f"with room, bound {bound}")
    probe.check(need_withheld=False)
    worst = min(rows.values())
    flush_cycles = None if done_cycle is None else done_cycle - flush_start
    env.log.info(f"backlog {held} cells, {queued - left} discarded in the window, slowest other "
                 f"port {worst:.4f} of the ideal, longest record wait "
                 f"{probe.longest_with_room} cycles with room (bound {bound}), "
                 f"DROP_FLUSH {count}, flush done {flush_cycles} cycles after it began, "
                 f"{probe.summary()}")
    record_result(f"finish_fair_{num_ports}ports", {
        "backlog_cells": held, "window_cycles": WINDOW, "flushed_packets": count,
        "discarded_in_window": queued - left,
        "per_port": rows, "worst_egress_ratio": worst, **probe.summary(),
        "flush_cycles": flush_cycles})
    env.assert_clean()


@pytest.mark.slow
def test_finish_fair(monkeypatch):
    run_top_module(monkeypatch, "test_finish_fair", "full", "finish_fair")
