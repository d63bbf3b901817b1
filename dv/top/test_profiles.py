import cocotb
import pytest
from cocotb.triggers import ClockCycles

import traffic
from regs import DROP_NAMES, DROP_REASONS
from test_admission import make_env, program, snapshot
from test_overload import (check_lossy_outputs, check_queue_drops, hot_queue_bound,
                           hot_queue_floor, line_data_bytes, port_figures, sample_hot_queue)
from test_headroom import LineRateSender
from flush_backlog import check_flushed_drops, flush_ports
from tn_env import record_result, run_top_module
from model.tn_model import GlbCfg, PgCfg, QCfg, cells_of, headroom_cells

HOT = 0
HOT_FRACTION = 0.8
FRAME = 1518
WARMUP = 2000
WINDOW = {4: 20000, 16: 26000}
BUDGET = 200000
TARGET = 0.99

INCAST_CLASS = 0
TENANTS = {1: 100, 2: 200}
TENANT_FRAME = 1024

LOSSLESS_GROUP = 3
RESPONSE_BYTES = 3840
# (ingress port, cable in metres, ingress profile)
CABLES = ((1, 10, 3), (2, 100, 5))


@cocotb.test()
async def default_alpha_incast(dut):
    """Every port at line rate, 80% onto one port, every setting at its reset value."""
    env, model, _ = make_env(dut, seed=79)
    env.watchdog(BUDGET)
    await env.start()
    bound = hot_queue_bound(model, model.pg_cfg[0].min, FRAME)
    window = WINDOW[env.num_ports]

    start = env.cycle + 10
    stop = start + WARMUP + window
    for port in range(env.num_ports):
        for begin, size in traffic.bernoulli_schedule(env.rng, start, stop, 1.0,
                                                      traffic.SizeDist(fixed=FRAME)):
            if env.rng.random() < HOT_FRACTION:
                dest = HOT
            else:
                dest = traffic.uniform_dest(env.rng, env.num_ports, HOT, exclude_self=True)
            env.send(env.make_packet(port, dest, size, tc=0, pg=0, start=begin))
    env.open_window(start + WARMUP, window)
    samples = []
    sampler = cocotb.start_soon(sample_hot_queue(env, samples, bound, stop))
    await ClockCycles(dut.clk, stop - env.cycle + 1)
    await sampler
    # the hot queue's backlog is flushed, because draining it at line rate takes about
    # 260,000 cycles at 16 ports and is not what the test measures
    flush_start = await flush_ports(env, 1 << HOT)
    await env.drain(budget=BUDGET)

    # the hot queue holds at most its bound, and two selected packets may have left its count
    congestion = (DROP_REASONS["DROP_QUEUE_CELLS"], DROP_REASONS["DROP_INGRESS"])
    counts, discarded = await check_flushed_drops(env, flush_start, 1 << HOT, congestion,
                                                  most=bound // cells_of(FRAME) + 2)
    await check_queue_drops(env)
    await env.check_idle_counters()
    check_lossy_outputs(env)
    watermark = await env.regs.read("Q_WATERMARK", port=HOT, entry=0)
    if watermark > bound:
        env.scoreboard.error(f"hot queue watermark {watermark} above its bound of {bound}")
    used = max(env.num_cells - sample["free"] for sample in samples) + 128
    floor = hot_queue_floor(model, used)
    if sum(counts) and watermark < floor:
        env.scoreboard.error(f"hot queue dropped at {watermark} cells, below its threshold of "
                             f"at least {floor}")

    rows = port_figures(env, *env.window)
    neighbors = [row for row in rows if row["port"] != HOT]
    for row in neighbors:
        if row["ratio"] < TARGET:
            env.scoreboard.error(f"egress {row['port']} delivered {row['ratio']:.4f} of offered")
    hot_line = env.tx_window_bytes[HOT] / line_data_bytes(window, FRAME)
    if hot_line < TARGET:
        env.scoreboard.error(f"the backlogged hot port sent {hot_line:.4f} of line rate")
    worst = min(row["ratio"] for row in neighbors)
    env.log.info(f"default alpha incast: drops {sum(counts)}, watermark {watermark} (floor "
                 f"{floor}, bound {bound}), worst neighbour {worst:.4f}, hot port {hot_line:.4f}, "
                 f"flushed {discarded}")
    record_result(f"default_alpha_incast_{env.num_ports}ports", {
        "drops": {DROP_NAMES.get(c, str(c)): n for c, n in enumerate(counts) if n},
        "hot_watermark": watermark, "hot_bound": bound, "hot_floor": floor,
        "worst_neighbor_ratio": worst, "hot_line_ratio": hot_line, "flushed": discarded})
    env.assert_clean()
    assert sum(counts), "the incast never reached the hot queue's threshold"


@cocotb.test()
async def tenant_minimums(dut):
    """A third tenant's incast uses up the shared pool; two tenants with different queue
    minimums still fill their queues to at least their minimum."""
    env, model, _ = make_env(dut, seed=83)
    env.watchdog(200000)
    await env.start()
    egress = HOT
    pg = [PgCfg(min=16, alpha=10)] * env.num_classes
    q = [QCfg(min=16, alpha=(10, 10, 10), desc_min=64)] * env.num_classes
    for cls, minimum in TENANTS.items():
        pg[cls] = PgCfg(min=minimum + cells_of(TENANT_FRAME) + 8, alpha=7)
        q[cls] = QCfg(min=minimum, alpha=(7, 7, 7), desc_min=64)
    await program(env, model, pg_cfg=pg, q_cfg=q, glb=GlbCfg(shared_size=1500))
    for cls in range(env.num_classes):
        env.set_pause(egress, cls, 1)

    # the incast from every other port until the pool is used up, and on through the test
    incast_ports = [port for port in range(env.num_ports) if port not in (egress, 1)]
    begin = env.cycle + 10
    for port in incast_ports:
        for start, size in traffic.bernoulli_schedule(env.rng, begin, begin + 60000, 1.0,
                                                      traffic.SizeDist(fixed=TENANT_FRAME)):
            env.send(env.make_packet(port, egress, size, tc=INCAST_CLASS, pg=INCAST_CLASS,
                                     start=start))
    congestion = (DROP_REASONS["DROP_INGRESS"], DROP_REASONS["DROP_QUEUE_CELLS"])
    while True:
        await ClockCycles(dut.clk, 256)
        if any([await env.regs.read("DROP_COUNT", code) for code in congestion]):
            break
    shared_full = await env.regs.read("SHARED_USED")

    # both tenants send twice their minimum from port 1 into their paused queues
    begin = env.cycle + 10
    for cls, minimum in TENANTS.items():
        count = 2 * minimum // cells_of(TENANT_FRAME)
        for index in range(count):
            env.send(env.make_packet(1, egress, TENANT_FRAME, tc=cls, pg=cls,
                                     start=begin + index * 300))
    await ClockCycles(dut.clk, 300 * 2 * max(TENANTS.values()) // cells_of(TENANT_FRAME) + 500)
    free_shared = max(0, 1500 - await env.regs.read("SHARED_USED") - 16)
    figures = {"shared_used_when_full": shared_full, "free_shared_after": free_shared}
    for cls, minimum in TENANTS.items():
        cells = await env.regs.read("Q_CELLS", port=egress, entry=cls)
        drops = await env.regs.read("Q_DROP_COUNT", port=egress, entry=cls)
        figures[f"class_{cls}"] = {"minimum": minimum, "cells": cells, "drops": drops}
        if cells < minimum:
            env.scoreboard.error(f"tenant class {cls} holds {cells} cells, below its minimum "
                                 f"of {minimum}")
        if not drops:
            env.log.warning(f"tenant class {cls} dropped nothing, so the pool was not used up")
    await snapshot(env, "tenants")

    for port in incast_ports:
        env.schedule[port].clear()
    for cls in range(env.num_classes):
        env.set_pause(egress, cls, 0)
    await env.drain()
    await env.check_drops(allow_congestion=True)
    await env.check_idle_counters()
    env.log.info(f"tenant minimums: {figures}")
    record_result(f"tenant_minimums_{env.num_ports}ports", figures)
    env.assert_clean()


async def cable_episode(env, swap):
    """Two lossless partners with their own cable lengths into one paused class, each port on
    an ingress profile whose headroom is the formula's for its cable, or with the two
    profiles swapped."""
    regs = env.regs
    pg, q = roomy_lossless(env.num_classes)
    await program(env, env.model, pg_cfg=pg, q_cfg=q, glb=GlbCfg(shared_size=1024))
    headrooms = {}
    for port, cable, profile in CABLES:
        headroom = headroom_cells(cable, RESPONSE_BYTES)
        headrooms[port] = headroom
        for name, value in (("PG_LOSSLESS", 1), ("PG_MIN", 16), ("PG_HEADROOM", headroom),
                            ("PG_XOFF", 64), ("PG_XON", 16), ("PG_ALPHA", 6)):
            await regs.write(name, value, profile)
    profiles = [profile for _, _, profile in CABLES]
    if swap:
        profiles.reverse()
    for (port, _, _), profile in zip(CABLES, profiles):
        await regs.write("PG_PROFILE", profile, port=port, entry=LOSSLESS_GROUP)
    await regs.commit()
    for (port, _, profile), selected in zip(CABLES, profiles):
        back = await regs.read("PG_PROFILE", port=port, entry=LOSSLESS_GROUP)
        headroom = await regs.read("PG_HEADROOM", profile)
        if back != selected or headroom != headrooms[port]:
            env.scoreboard.error(f"PG_PROFILE[{port}][{LOSSLESS_GROUP}] reads {back}, "
                                 f"PG_HEADROOM[{profile}] reads {headroom}")

    env.set_pause(HOT, LOSSLESS_GROUP, 1)
    senders = []
    for port, cable, _ in CABLES:
        sender = LineRateSender(env, port, HOT, env.cycle + 8000, tc=LOSSLESS_GROUP,
                                wire_after_xoff=wire_bytes(cable))
        senders.append(sender)
    tasks = [cocotb.start_soon(sender.run()) for sender in senders]
    for task in tasks:
        await task
    while env.feeding():
        await ClockCycles(env.dut.clk, 16)
    await ClockCycles(env.dut.clk, 100)
    used = {port: await regs.read("ING_CELLS", port=port, entry=LOSSLESS_GROUP)
            for port, _, _ in CABLES}
    drops = await regs.read("DROP_COUNT", DROP_REASONS["DROP_HEADROOM"])
    env.set_pause(HOT, LOSSLESS_GROUP, 0)
    await env.drain()
    lost = [pkt for pkt, _ in env.scoreboard.missing() if pkt.tc == LOSSLESS_GROUP]
    for pkt in lost:
        pkt.expect_drop = DROP_REASONS["DROP_HEADROOM"]
    if len(lost) != drops:
        env.scoreboard.error(f"{len(lost)} lossless packets lost, DROP_HEADROOM is {drops}")
    await env.check_drops()
    await env.check_idle_counters()
    return {"headroom": headrooms, "cells_used": used, "drops": drops}


def wire_bytes(cable_m):
    cable = -(-int(round(cable_m * 5.0 * 25.0 * 1000)) // 8000)
    return 2 * cable + RESPONSE_BYTES + 2 * 9236 + 84


def roomy_lossless(num_classes):
    pg = [PgCfg(min=16, alpha=7)] * num_classes
    q = [QCfg(min=16, alpha=(7, 6, 5))] * num_classes
    q[LOSSLESS_GROUP] = QCfg(lossless=True)
    return pg, q


@cocotb.test()
async def per_port_headroom(dut):
    """Ports with 10 m and 100 m of cable on their own ingress profiles lose nothing under a
    lossless incast, and with the profiles swapped the long cable's port drops."""
    env, model, _ = make_env(dut, seed=89)
    env.model = model
    env.watchdog(200000)
    await env.start()
    matched = await cable_episode(env, swap=False)
    if matched["drops"]:
        env.scoreboard.error(f"{matched['drops']} drops with each port on its own headroom")
    await env.reset()
    swapped = await cable_episode(env, swap=True)
    if not swapped["drops"]:
        env.scoreboard.error("no drop with the 100 m port on the 10 m headroom, so the "
                             "profile select had no effect")
    record_result(f"per_port_headroom_{env.num_ports}ports",
                  {"matched": matched, "swapped": swapped})
    env.assert_clean()


def test_per_port_headroom(monkeypatch):
    run_top_module(monkeypatch, "test_profiles", "small", "per_port_headroom")


@pytest.mark.parametrize("build", ("small", pytest.param("full", marks=pytest.mark.slow)))
def test_default_alpha_incast(monkeypatch, build):
    run_top_module(monkeypatch, "test_profiles", build, "default_alpha_incast")


@pytest.mark.parametrize("build", ("small",))
def test_tenant_minimums(monkeypatch, build):
    run_top_module(monkeypatch, "test_profiles", build, "tenant_minimums")
