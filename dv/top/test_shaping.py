import os

import cocotb
import pytest
from cocotb.triggers import ClockCycles

import traffic
from flush_backlog import check_flushed_drops, flush_ports
from test_admission import make_env, program
from tn_env import record_result, run_top_module
from model.tn_model import (CLOCK_HZ, LINE_RATE_BPS, PgCfg, QCfg, SchCfg, min_burst, rate_bps,
                            rate_code)

RATE_TOLERANCE = 0.01
SHARE_TOLERANCE = 0.02
WARMUP = 4000
# make test runs each case at this fraction of the length that make measure runs
LENGTH = 1.0 if os.environ.get("TN_MEASURE") == "1" else 0.4


def roomy_profile(num_classes):
    """Thresholds high enough that backlogged queues seldom drop."""
    pg = [PgCfg(min=200, alpha=9)] * num_classes
    q = [QCfg(min=400, alpha=(9, 9, 9), desc_min=200, desc_alpha=9)] * num_classes
    return pg, q


async def set_queue_shaper(env, port, cls, min_rate=0, max_rate=0, commit=True):
    regs = env.regs
    await regs.write("MIN_RATE", min_rate, port=port, entry=cls)
    await regs.write("MIN_BURST", min_burst(min_rate) if min_rate else 0, port=port, entry=cls)
    await regs.write("MAX_RATE", max_rate, port=port, entry=cls)
    await regs.write("MAX_BURST", min_burst(max_rate) if max_rate else 0, port=port, entry=cls)
    if commit:
        await regs.commit()


async def set_port_shaper(env, port, rate):
    await env.regs.write("PORT_RATE", rate, port)
    await env.regs.write("PORT_BURST", min_burst(rate) if rate else 0, port)
    await env.regs.commit()


def feed(env, source, dest, cls, begin, stop, load=1.0, sizes=None):
    """Line-rate Bernoulli arrivals from one ingress port into one queue."""
    sizes = sizes or traffic.SizeDist(fixed=512)
    for start, size in traffic.bernoulli_schedule(env.rng, begin, stop, load, sizes):
        env.send(env.make_packet(source, dest, size, tc=cls, pg=cls, start=start))

    # a port that feeds two queues takes their packets in time order
    queue = env.schedule[source]
    env.schedule[source] = type(queue)(sorted(queue, key=lambda pkt: pkt.start_cycle))


def wire_rate(env, port, cls, start, stop):
    """Wire bits per second of one queue between two cycles, from the first to the last
    packet that left inside the interval, so that partial packets do not count."""
    ends = sorted((cycle, pkt.size) for pkt in env.scoreboard.sent.values()
                  if pkt.tc == cls for where, cycle, _ in pkt.delivered
                  if where == port and start <= cycle < stop)
    if len(ends) < 2:
        return 0.0, len(ends)
    wire = sum(size + traffic.WIRE_OVERHEAD for _, size in ends[1:])
    cycles = ends[-1][0] - ends[0][0]
    return wire / cycles * 8 * CLOCK_HZ, len(ends)


def check_rate(env, what, measured, expected, figures):
    error = measured / expected - 1 if expected else 0.0
    figures[what] = {"expected_gbps": expected / 1e9, "measured_gbps": measured / 1e9,
                     "error": error}
    env.log.info(f"{what}: {measured / 1e9:.4f} Gb/s against {expected / 1e9:.4f} "
                 f"({error:+.4f})")
    if abs(error) > RATE_TOLERANCE:
        env.scoreboard.error(f"{what}: {measured / 1e9:.4f} Gb/s, programmed "
                             f"{expected / 1e9:.4f} Gb/s, error {error:+.4f}")


async def finish_shaped(env):
    """Stop the traffic, lift every shaper, flush the backlogs and run the end-of-test
    checks."""
    for port in range(env.num_ports):
        env.schedule[port].clear()
    regs = env.regs
    for port in range(env.num_ports):
        await regs.write("PORT_RATE", 0, port)
        for cls in range(env.num_classes):
            await regs.write("MIN_RATE", 0, port=port, entry=cls)
            await regs.write("MAX_RATE", 0, port=port, entry=cls)
    await regs.commit()

    # The backlogs are flushed rather than sent, because sending them at line rate took
    # 16% to 51% of each test's cycles. The flush counts every packet it discards.
    every_port = (1 << env.num_ports) - 1
    flush_start = await flush_ports(env, every_port)
    await env.drain(budget=600000)
    await check_flushed_drops(env, flush_start, every_port)
    await env.check_idle_counters()


@cocotb.test()
async def max_shaper_rates(dut):
    """One backlogged queue per port, each under its own maximum shaper at 1%, 10%, 50% and
    100% of line rate."""
    env, model, _ = make_env(dut, seed=101)
    env.watchdog(400000)
    await env.start()
    pg, q = roomy_profile(env.num_classes)
    await program(env, model, pg_cfg=pg, q_cfg=q)
    fractions = (0.01, 0.1, 0.5, 1.0)
    length = int(110000 * LENGTH)
    begin = env.cycle + 10
    codes = {}
    for port, fraction in zip(range(env.num_ports), fractions):
        codes[port] = rate_code(fraction * LINE_RATE_BPS)
        await set_queue_shaper(env, port, 0, max_rate=codes[port], commit=False)
        # offered above the shaped rate, but not so far above that the backlogs fill the
        # buffer and doom the packets of the slow queues
        sizes = traffic.SizeDist(fixed=64 if fraction < 0.05 else 512)
        sources = (1, 2) if fraction >= 1.0 else ((port + 1) % env.num_ports,)
        load = 2 * fraction if fraction < 0.2 else 0.6
        for source in sources:
            feed(env, source, port, 0, begin, begin + length, load=load, sizes=sizes)
    await env.regs.commit()
    await ClockCycles(dut.clk, length)

    figures = {}
    for port, fraction in zip(range(env.num_ports), fractions):
        measured, count = wire_rate(env, port, 0, begin + WARMUP, begin + length)
        expected = min(rate_bps(codes[port]), LINE_RATE_BPS)
        check_rate(env, f"max shaper {fraction:.0%} on port {port} ({count} packets)",
                   measured, expected, figures)
    await finish_shaped(env)
    record_result(f"max_shaper_rates_{env.num_ports}ports", figures)
    env.assert_clean()


@cocotb.test()
async def min_guarantee(dut):
    """A low-priority queue with a 20% minimum rate beside a saturating high-priority queue."""
    env, model, _ = make_env(dut, seed=103)
    env.watchdog(300000)
    await env.start()
    pg, q = roomy_profile(env.num_classes)
    sch = [[SchCfg(group=1 if c == 2 else 0) for c in range(env.num_classes)]
           for _ in range(env.num_ports)]
    await program(env, model, pg_cfg=pg, q_cfg=q, sch_cfg=sch)
    code = rate_code(0.2 * LINE_RATE_BPS)
    await set_queue_shaper(env, 0, 1, min_rate=code)
    length = int(60000 * LENGTH)
    begin = env.cycle + 10
    feed(env, 1, 0, 1, begin, begin + length)
    feed(env, 2, 0, 2, begin, begin + length)
    await ClockCycles(dut.clk, length)
    figures = {}
    low, _ = wire_rate(env, 0, 1, begin + WARMUP, begin + length)
    high, _ = wire_rate(env, 0, 2, begin + WARMUP, begin + length)
    check_rate(env, "minimum rate of the low queue", low, rate_bps(code), figures)
    check_rate(env, "high queue gets the rest", high, LINE_RATE_BPS - rate_bps(code), figures)
    await finish_shaped(env)
    record_result(f"min_guarantee_{env.num_ports}ports", figures)
    env.assert_clean()


async def dwrr_shares(dut, fraction):
    """Three backlogged DWRR queues with quanta 1:2:4 on one port, under a port shaper at
    the given fraction of line rate (none at 1)."""
    env, model, _ = make_env(dut, seed=107)
    env.watchdog(400000)
    await env.start()
    pg, q = roomy_profile(env.num_classes)
    quanta = {0: 1000, 1: 2000, 2: 4000}
    sch = [[SchCfg(quantum=quanta.get(c, 1536)) for c in range(env.num_classes)]
           for _ in range(env.num_ports)]
    await program(env, model, pg_cfg=pg, q_cfg=q, sch_cfg=sch)
    code = rate_code(fraction * LINE_RATE_BPS)
    if fraction < 1:
        await set_port_shaper(env, 0, code)
    length = int(75000 / fraction)
    begin = env.cycle + 10
    mix = traffic.SizeDist(mix=((64, 2), (512, 2), (1518, 3)))
    for cls in quanta:
        feed(env, 1 + cls, 0, cls, begin, begin + length, sizes=mix)
    await ClockCycles(dut.clk, length)

    figures = {}
    start, stop = begin + WARMUP, begin + length
    sent = {cls: sum(pkt.size for pkt in env.scoreboard.sent.values() if pkt.tc == cls
                     for where, cycle, _ in pkt.delivered if where == 0 and start <= cycle < stop)
            for cls in quanta}
    total_rate = sum(wire_rate(env, 0, cls, start, stop)[0] for cls in quanta)
    check_rate(env, f"port at {fraction:.0%}", total_rate, min(rate_bps(code), LINE_RATE_BPS),
               figures)
    total = sum(sent.values())
    weights = sum(quanta.values())
    for cls, quantum in quanta.items():
        share = sent[cls] / total if total else 0.0
        figures[f"share_{cls}"] = {"measured": share, "expected": quantum / weights}
        if abs(share - quantum / weights) > SHARE_TOLERANCE:
            env.scoreboard.error(f"class {cls} took {share:.4f} of the shaped port, weight "
                                 f"{quantum / weights:.4f}")
    await finish_shaped(env)
    record_result(f"dwrr_shares_{fraction:.2f}_{env.num_ports}ports", figures)
    env.assert_clean()


@cocotb.test()
async def port_shaper_dwrr(dut):
    """A port shaper at half line rate over three DWRR queues with quanta 1:2:4."""
    await dwrr_shares(dut, 0.5)


@cocotb.test()
async def dwrr_line_rate(dut):
    """Three DWRR queues with quanta 1:2:4 on an unshaped port."""
    await dwrr_shares(dut, 1.0)


@cocotb.test()
async def shaper_commit(dut):
    """A maximum rate rewritten in mid-traffic changes nothing until the commit."""
    env, model, _ = make_env(dut, seed=109)
    env.watchdog(400000)
    await env.start()
    pg, q = roomy_profile(env.num_classes)
    await program(env, model, pg_cfg=pg, q_cfg=q)
    first = rate_code(0.2 * LINE_RATE_BPS)
    second = rate_code(0.4 * LINE_RATE_BPS)
    await set_queue_shaper(env, 0, 0, max_rate=first)
    phase = int(40000 * LENGTH)
    begin = env.cycle + 10
    feed(env, 1, 0, 0, begin, begin + 3 * phase)

    # the new rate waits in the shadow registers for a whole phase
    await ClockCycles(dut.clk, phase)
    await set_queue_shaper(env, 0, 0, max_rate=second, commit=False)
    written = env.cycle
    await ClockCycles(dut.clk, phase)
    await env.regs.commit()
    committed = env.cycle
    await ClockCycles(dut.clk, phase)

    figures = {}
    before, _ = wire_rate(env, 0, 0, begin + WARMUP, written)
    shadow, _ = wire_rate(env, 0, 0, written, committed)
    after, _ = wire_rate(env, 0, 0, committed + WARMUP, env.cycle)
    check_rate(env, "before the write", before, rate_bps(first), figures)
    check_rate(env, "written, not committed", shadow, rate_bps(first), figures)
    check_rate(env, "after the commit", after, rate_bps(second), figures)
    await finish_shaped(env)
    record_result(f"shaper_commit_{env.num_ports}ports", figures)
    env.assert_clean()


@cocotb.test()
async def shapers_together(dut):
    """A port shaper at 60% over a queue capped at 10%, a queue with a 10% minimum and an
    unshaped queue, all backlogged in one DWRR group."""
    env, model, _ = make_env(dut, seed=113)
    env.watchdog(400000)
    await env.start()
    pg, q = roomy_profile(env.num_classes)
    await program(env, model, pg_cfg=pg, q_cfg=q)
    port_code = rate_code(0.6 * LINE_RATE_BPS)
    cap = rate_code(0.1 * LINE_RATE_BPS)
    floor = rate_code(0.1 * LINE_RATE_BPS)
    await set_queue_shaper(env, 0, 0, max_rate=cap, commit=False)
    await set_queue_shaper(env, 0, 1, min_rate=floor, commit=False)
    await set_port_shaper(env, 0, port_code)
    length = 100000
    begin = env.cycle + 10
    for cls in (0, 1, 2):
        feed(env, 1 + cls, 0, cls, begin, begin + length)
    await ClockCycles(dut.clk, length)

    figures = {}
    start, stop = begin + WARMUP, begin + length
    rates = {cls: wire_rate(env, 0, cls, start, stop)[0] for cls in (0, 1, 2)}
    check_rate(env, "port total", sum(rates.values()), rate_bps(port_code), figures)

    # Packets sent under the minimum rate are not charged to the deficit, so the queue
    # with a minimum gets its floor on top of an even DWRR share of the rest, and the
    # cap binds because it is below that share.
    rest = rate_bps(port_code) - rate_bps(floor)
    assert rate_bps(cap) < rest / 3
    even = (rest - rate_bps(cap)) / 2
    check_rate(env, "capped queue", rates[0], rate_bps(cap), figures)
    check_rate(env, "queue with a minimum", rates[1], rate_bps(floor) + even, figures)
    check_rate(env, "unshaped queue", rates[2], even, figures)
    await finish_shaped(env)
    record_result(f"shapers_together_{env.num_ports}ports", figures)
    env.assert_clean()


SHAPING_TESTS = ("max_shaper_rates", "min_guarantee", "port_shaper_dwrr", "shaper_commit",
                 "shapers_together")


@pytest.mark.parametrize("testcase", SHAPING_TESTS)
def test_shaping(monkeypatch, testcase):
    run_top_module(monkeypatch, "test_shaping", "small", testcase)


# the sweep refills every bucket once every NUM_PORTS cycles, so the rates are checked at
# 16 ports as well
def test_shaping_full(monkeypatch):
    run_top_module(monkeypatch, "test_shaping", "full", "max_shaper_rates")


def test_dwrr_line_rate(monkeypatch):
    run_top_module(monkeypatch, "test_shaping", "small", "dwrr_line_rate")


# the DWRR cases run at full length in make test too, because a share or rate over a
# shorter window can be off by a whole packet at each end
@pytest.mark.measure
@pytest.mark.parametrize("testcase", ("max_shaper_rates", "min_guarantee", "shaper_commit"))
def test_shaping_full_length(monkeypatch, testcase):
    run_top_module(monkeypatch, "test_shaping", "small", testcase)
