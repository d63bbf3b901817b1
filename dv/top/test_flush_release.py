import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge

import traffic
from flush_backlog import (build_backlog, check_backlog, check_port_ratios, end_flush,
                           queued_cells, taken_for, wait_flush_done)
from model.tn_model import cells_of
from test_admission import make_env
from test_overload import check_queue_drops
from tn_env import CONGESTION_REASONS, record_result, run_top_module
from traffic import LINE_BYTES_PER_CYCLE, WIRE_OVERHEAD

TARGET = 0.99
VICTIM = 0
OVERLOADED = {4: (1, 2), 16: (5, 10)}
WARMUP = 2000
WINDOW = 8000
TAIL = 500
FLUSH_BUDGET = 40000

# backlog of 9,216-byte packets on the victim before the flush, in cells
BACKLOG_SIZE = 9216
BACKLOG = {4: 2400, 16: 8000}

# every ingress port at line rate, as shares of its wire time
MEASURED_LOAD = 0.65
VICTIM_SHARE = 0.05
MEASURED_SIZES = traffic.SizeDist(mix=traffic.IMIX)
OVERLOAD_SIZES = traffic.SizeDist(mix=((64, 1), (129, 1)))
OVERLOAD_CLASS = 0

# egress profiles: the measured queues keep the reset values of profile 0
MEASURED_PROFILE = 0
VICTIM_PROFILE = 1
OVERLOAD_PROFILE = 2

# a low alpha keeps the overloaded queues short, so that they drop from early in the warm-up
OVERLOAD_ALPHA = 0

# o_rx_tready may be low for the write grant latency (interface, Flow control), and the
# write arbiter grants the head cell of a port within 8 cycles (interface, Doom)
GRANT_CYCLES = 8

POLL_CYCLES = 200

# a packet taken this long before the flush has been decided before it
DECISION_MARGIN = 100


class ReadyProbe:
    """Samples o_pkt_ready of tn_adm and every ingress handshake in the middle of each cycle.

    A port stalls in a cycle in which it presents a beat that is not taken. A stall of the
    first beat of a packet whose metadata word is not yet held is left out (interface,
    Metadata channel). The other stall cycles are counted in runs, and a run longer than
    GRANT_CYCLES breaks the rule.
    """

    def __init__(self, env, checked):
        dut = env.dut
        self.env = env
        self.adm = dut.u_top.u_adm
        self.num_ports = env.num_ports
        self.checked = checked
        self.window = None
        self.cycles = 0
        self.pkt_low = 0
        self.first_pkt_low = None
        self.low_inputs = {}
        self.stalls = [0] * self.num_ports
        self.meta_waits = [0] * self.num_ports
        self.longest = [0] * self.num_ports
        self.long_runs = []
        self.runs = [0] * self.num_ports
        self.open = 0
        self.running = True
        cocotb.start_soon(self._run())

    @staticmethod
    def _level(handle):
        return int(handle.value), (1 << len(handle)) - 1

    def _count(self, cycle, waiting, counted):
        for port in range(self.num_ports):
            if waiting >> port & 1:
                self.meta_waits[port] += 1
            if counted >> port & 1:
                self.stalls[port] += 1
                self.runs[port] += 1
                self.longest[port] = max(self.longest[port], self.runs[port])
            elif self.runs[port]:
                length = self.runs[port]
                if length > GRANT_CYCLES and port in self.checked:
                    self.long_runs.append((port, cycle - length, length))
                self.runs[port] = 0
        self.open = counted

    async def _run(self):
        dut = self.env.dut
        held = 0
        inside = 0
        while self.running:
            await FallingEdge(dut.clk)
            cycle = self.env.cycle
            valid = int(dut.rx_tvalid_all.value)
            ready = int(dut.rx_tready_all.value)
            last = int(dut.rx_tlast_all.value)
            meta = int(dut.meta_valid_all.value) & int(dut.meta_ready_all.value)
            fire = valid & ready
            first = ~inside

            if self.window and self.window[0] <= cycle < self.window[1]:
                self.cycles += 1
                pkt_ready, full = self._level(self.adm.o_pkt_ready)
                if pkt_ready != full:
                    self.pkt_low += 1
                    if self.first_pkt_low is None:
                        self.first_pkt_low = cycle
                    cause = tuple(self._level(getattr(self.adm, name))[0]
                                  for name in ("i_enq_ready", "i_rel_ready", "i_hold"))
                    self.low_inputs[cause] = self.low_inputs.get(cause, 0) + 1
                stall = valid & ~ready
                waiting = stall & first & ~held
                counted = stall & ~waiting
                if stall or self.open:
                    self._count(cycle, waiting, counted)
            elif self.open:
                self._count(cycle, 0, 0)

            # the word of a packet leaves its holding place with the first beat
            held = (held & ~(fire & first)) | meta
            inside = (inside | fire) & ~(fire & last)


def steady_traffic(env, begin, stop, measured, overloaded):
    """Back-to-back packets on every ingress port at line rate; each port gives
    MEASURED_LOAD of line rate to every measured port in total, VICTIM_SHARE of its time to
    the victim and the rest to the overloaded ports."""
    senders = env.num_ports
    measured_share = MEASURED_LOAD * len(measured) / senders
    shares = {"measured": measured_share, "victim": VICTIM_SHARE,
              "overload": 1.0 - measured_share - VICTIM_SHARE}
    sizes = {"measured": MEASURED_SIZES, "victim": MEASURED_SIZES, "overload": OVERLOAD_SIZES}
    # packet odds from the time shares and the mean wire time of each kind
    kinds = list(shares)
    weights = [shares[kind] / (sizes[kind].mean() + WIRE_OVERHEAD) for kind in kinds]
    classes = tuple(range(env.num_classes))
    packets = []
    for port in range(senders):
        now = float(begin)
        while now < stop:
            kind = env.rng.choices(kinds, weights)[0]
            size = sizes[kind].draw(env.rng)
            if kind == "overload":
                pkt = env.make_packet(port, env.rng.choice(overloaded), size,
                                      tc=OVERLOAD_CLASS, start=int(now))
            else:
                dest = VICTIM if kind == "victim" else env.rng.choice(measured)
                pkt = env.make_packet(port, dest, size, tc=env.rng.choice(classes),
                                      start=int(now))
            env.send(pkt)
            packets.append(pkt)
            now += (size + WIRE_OVERHEAD) / LINE_BYTES_PER_CYCLE
    return packets, shares


async def set_profiles(env, overloaded, backlog):
    regs = env.regs
    await regs.write("Q_MIN", backlog, VICTIM_PROFILE)
    await regs.write("Q_DESC_MIN", backlog, VICTIM_PROFILE)
    for name in ("Q_ALPHA_GREEN", "Q_ALPHA_YELLOW", "Q_ALPHA_RED"):
        await regs.write(name, 7, VICTIM_PROFILE)
        await regs.write(name, OVERLOAD_ALPHA, OVERLOAD_PROFILE)
    for port in range(env.num_ports):
        if port == VICTIM:
            profile = VICTIM_PROFILE
        elif port in overloaded:
            profile = OVERLOAD_PROFILE
        else:
            profile = MEASURED_PROFILE
        for cls in range(env.num_classes):
            await regs.write("Q_PROFILE", profile, port=port, entry=cls)
    await regs.commit()


async def congestion_drops(env):
    return sum([await env.regs.read("DROP_COUNT", code) for code in CONGESTION_REASONS])


@cocotb.test()
async def flush_release(dut):
    """A backlog of 9,216-byte packets is flushed while every port runs at line rate and two
    overloaded ports drop at admission; the other ports keep 99% of the ideal switch, and
    o_pkt_ready and o_rx_tready stay high."""
    env, _, _ = make_env(dut, seed=101)
    env.watchdog(250000)
    await env.start()
    num_ports = env.num_ports
    overloaded = OVERLOADED[num_ports]
    measured = [port for port in range(num_ports) if port != VICTIM and port not in overloaded]
    checked = [port for port in range(num_ports) if port != VICTIM]
    await set_profiles(env, overloaded, BACKLOG[num_ports])

    held = await build_backlog(env, VICTIM, BACKLOG[num_ports],
                               traffic.SizeDist(fixed=BACKLOG_SIZE))
    probe = ReadyProbe(env, checked)

    length = WARMUP + WINDOW + TAIL
    begin = env.cycle + 10
    steady, shares = steady_traffic(env, begin, begin + length, measured, overloaded)
    await ClockCycles(dut.clk, begin + WARMUP - env.cycle)

    # the flush and the window start together
    queued = await queued_cells(env, VICTIM)
    check_backlog(env, VICTIM, queued, env.cycle, DECISION_MARGIN)
    drops_before = await congestion_drops(env)
    flush_start = env.cycle
    window_end = flush_start + WINDOW
    env.open_window(flush_start, WINDOW)
    probe.window = (flush_start, window_end)
    await env.regs.write("FLUSH", 1 << VICTIM)
    done_cycle = None
    progress = []
    while env.cycle < window_end:
        if done_cycle is None and await env.regs.read("FLUSH_DONE") >> VICTIM & 1:
            done_cycle = env.cycle
        if len(progress) <= (env.cycle - flush_start) // 1000:
            progress.append((env.cycle - flush_start, await queued_cells(env, VICTIM)))
        await ClockCycles(dut.clk, min(POLL_CYCLES, max(1, window_end - env.cycle)))
    delivered = list(env.tx_window_bytes)
    left = await queued_cells(env, VICTIM)
    drops_window = await congestion_drops(env) - drops_before
    env.log.info(f"flush progress (cycles, victim cells): {progress}")

    # the rest of the backlog goes once the traffic has stopped
    done_cycle = await wait_flush_done(env, VICTIM, flush_start, FLUSH_BUDGET, POLL_CYCLES,
                                       done_cycle)
    probe.running = False

    # the victim is paused or flushed throughout, so none of its packets leaves
    victim_packets = taken_for(env, VICTIM, env.cycle)
    count = await end_flush(env, VICTIM, victim_packets)
    if count != len(victim_packets):
        env.scoreboard.error(f"DROP_FLUSH is {count}, {len(victim_packets)} packets were sent "
                             f"to the victim")
    await env.check_drops(allow_congestion=True)
    lost = [(pkt, port) for pkt, port in env.scoreboard.missing()
            if not pkt.expect_drop and port not in overloaded]
    for pkt, port in lost[:10]:
        env.scoreboard.error(f"packet {pkt.key} ({pkt.size} bytes) for port {port}, which is "
                             f"not overloaded, was dropped")
    await check_queue_drops(env)
    await env.check_idle_counters()

    # the measured ports against the ideal switch, and the ready levels in the window
    ratios = check_port_ratios(env, measured, steady, delivered, flush_start, window_end,
                               TARGET, "during the flush")
    # the window opens once the drop counts are read, which may be after the first
    # cycle's falling edge
    if probe.cycles < WINDOW - 1:
        env.scoreboard.error(f"the ready probe sampled {probe.cycles} of {WINDOW} cycles")
    if probe.pkt_low:
        causes = {f"enq_ready={enq:#x} rel_ready={rel:#x} hold={hold:#x}": cycles
                  for (enq, rel, hold), cycles in probe.low_inputs.items()}
        env.scoreboard.error(f"o_pkt_ready of tn_adm was low in {probe.pkt_low} of "
                             f"{probe.cycles} cycles of the window, first in cycle "
                             f"{probe.first_pkt_low} ({probe.first_pkt_low - flush_start} into "
                             f"the flush), with {causes}")
    for port, start, run in probe.long_runs[:10]:
        env.scoreboard.error(f"o_rx_tready of port {port} was low for {run} cycles with a beat "
                             f"waiting from cycle {start}, above the {GRANT_CYCLES}-cycle "
                             f"write grant latency")
    if drops_window == 0:
        env.scoreboard.error("the overloaded ports dropped nothing in the window")
    if left >= queued and (done_cycle is None or done_cycle > window_end):
        env.scoreboard.error(f"the victim discarded nothing in {WINDOW} cycles of flush")

    # rates of the window, from the packets the test sent
    dropped = [pkt for pkt, port in env.scoreboard.missing()
               if port in overloaded and pkt.accept_cycle is not None
               and flush_start <= pkt.accept_cycle < window_end]
    drop_cells = sum(cells_of(pkt.size) for pkt in dropped) / WINDOW
    sent_cells = sum(cells_of(pkt.size) for pkt in steady for port, cycle, _ in pkt.delivered
                     if flush_start <= cycle < window_end) / WINDOW
    active = min(done_cycle or window_end, window_end) - flush_start
    worst = min(ratios.values())
    env.log.info(
        f"backlog {held} cells, {queued - left} discarded in the window, flush done "
        f"{(done_cycle - flush_start) if done_cycle else None} cycles after it began; "
        f"overload {drops_window} packets dropped in the window ({drop_cells:.3f} cells per "
        f"cycle), cells sent {sent_cells:.3f} per cycle; slowest measured port {worst:.4f} "
        f"of the ideal; o_pkt_ready low {probe.pkt_low} cycles; ingress stall cycles "
        f"{probe.stalls}, longest runs {probe.longest}, metadata waits {probe.meta_waits}")
    record_result(f"flush_release_{num_ports}ports", {
        "backlog_cells": held, "window_cycles": WINDOW, "flush_active_cycles": active,
        "flush_cycles": (done_cycle - flush_start) if done_cycle else None,
        "discarded_in_window": queued - left, "flushed_packets": count,
        "shares": shares, "overload_drops_in_window": drops_window,
        "drop_cells_per_cycle": drop_cells, "sent_cells_per_cycle": sent_cells,
        "per_port": ratios, "worst_egress_ratio": worst, "pkt_ready_low_cycles": probe.pkt_low,
        "pkt_ready_low_inputs": {str(key): value for key, value in probe.low_inputs.items()},
        "rx_stall_cycles": probe.stalls, "rx_longest_stall": probe.longest,
        "rx_long_runs": len(probe.long_runs), "metadata_waits": probe.meta_waits,
        "progress": progress})
    env.assert_clean()


@pytest.mark.parametrize("build", ("small", "full"))
def test_flush_release(monkeypatch, build):
    run_top_module(monkeypatch, "test_flush_release", build, "flush_release")
