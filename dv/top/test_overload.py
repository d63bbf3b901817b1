import json
import sys
from dataclasses import replace
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ClockCycles

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent))

import traffic  # noqa: E402
from model.tn_model import FREE_MARGIN, TnModel, alpha, cells_of  # noqa: E402
from regs import DROP_NAMES, DROP_REASONS, NUM_DROP_REASONS  # noqa: E402
from tn_env import Env, run_top_module  # noqa: E402
from traffic import LINE_BYTES_PER_CYCLE, WIRE_OVERHEAD  # noqa: E402

HOT = 0
HOT_FRACTION = 0.8
FRAME = 1518
JUMBO = 9216
WARMUP = 2000
WINDOW = 20000
BURST = 10000
NEIGHBOR_TARGET = 0.99
LINE_TARGET = 0.99

# class 0 takes a green alpha of 1/16, so that the hot queue reaches its
# threshold early and its backlog drains in tens of thousands of cycles
HOT_ALPHA = 3

# the alpha terms may use counts up to 8 cycles old, at two charges or frees a cycle
STALE_CELLS = 16

# cells in use can rise between two samples of FREE_COUNT
SAMPLE_MARGIN = 128
SAMPLE_CYCLES = 500


def result_file():
    # the runner starts the simulator in this test's own build folder
    return Path.cwd() / "results.json"


def record_result(name, figures):
    path = result_file()
    results = json.loads(path.read_text()) if path.exists() else {}
    results[name] = figures
    path.write_text(json.dumps(results, indent=2, sort_keys=True) + "\n")


def make_model(env):
    params = env.params
    return TnModel(num_ports=params["NUM_PORTS"], num_cells=params["NUM_CELLS"],
                   num_classes=params["NUM_CLASSES"])


def line_data_bytes(cycles, size):
    """Data bytes of back-to-back frames of one size at 25GbE line rate."""
    return cycles * LINE_BYTES_PER_CYCLE * size / (size + WIRE_OVERHEAD)


def hot_queue_bound(model, pg_min, size):
    """Largest Q_CELLS the hot queue may reach under the incast.

    Every cell of the queue is charged to an ingress group, and only the
    minimum parts (at most PG_MIN per port) are outside the shared pool, so
    S is at least Qc minus those. A packet is admitted only while Qc is below
    the queue minimum plus alpha of the free shared pool, and then adds its
    own cells.
    """
    qcfg = model.q_cfg[0]
    code = qcfg.alpha[0]
    minimum_parts = model.num_ports * pg_min
    shared = model.glb.shared_size
    highest = 0
    for before in range(shared + minimum_parts + 1):
        charged = max(0, before - minimum_parts)
        free = max(0, max(0, shared - charged) - FREE_MARGIN) + STALE_CELLS
        if before < qcfg.min + alpha(code, free):
            highest = before
    return highest + cells_of(size)


def hot_queue_floor(model, used):
    """Smallest Q_CELLS at which the hot queue may drop a packet.

    S is never above the cells in use, so a drop needs Qc at least the queue
    minimum plus alpha of the free shared pool left by that many cells.
    """
    qcfg = model.q_cfg[0]
    free = max(0, model.glb.shared_size - used - FREE_MARGIN - STALE_CELLS)
    return qcfg.min + alpha(qcfg.alpha[0], free)


def check_lossy_outputs(env):
    """Lossy traffic raises no XOFF, and packets that are not ECN-capable are never marked."""
    if env.xoff_history():
        cycle, port, group, level = env.xoff_history()[0]
        env.scoreboard.error(f"cycle {cycle}: o_xoff[{port}][{group}] went to {level} for a "
                             f"lossy group")
    marked = [pkt.key for pkt in env.scoreboard.sent.values()
              if any(mark for _, _, mark in pkt.delivered)]
    if marked:
        env.scoreboard.error(f"{len(marked)} packets left marked, first {marked[0]}")


async def check_queue_drops(env):
    """Q_DROP_COUNT of every queue against the copies missing for it."""
    expected = {}
    for pkt, port in env.scoreboard.missing():
        queue = (port, pkt.tc & (env.num_classes - 1))
        expected[queue] = expected.get(queue, 0) + 1
    for port in range(env.num_ports):
        for cls in range(env.num_classes):
            value = await env.regs.read("Q_DROP_COUNT", port=port, entry=cls)
            want = expected.get((port, cls), 0)
            if value != want:
                env.scoreboard.error(f"Q_DROP_COUNT[{port}][{cls}] is {value}, "
                                     f"{want} packets for the queue were not delivered")
    return expected


def port_figures(env, start, stop):
    """Per egress port: bytes offered and delivered over the run and in the window."""
    rows = []
    for port in range(env.num_ports):
        packets = [pkt for pkt in env.scoreboard.sent.values()
                   if pkt.dest == port and pkt.accept_cycle is not None]
        offered = sum(pkt.size for pkt in packets)
        delivered = sum(pkt.size for pkt in packets if pkt.delivered)
        ideal = traffic.ideal_output_queued(packets, start, stop)
        window = env.tx_window_bytes[port]
        rows.append({
            "port": port,
            "offered_packets": len(packets),
            "dropped_packets": sum(1 for pkt in packets if not pkt.delivered),
            "offered_bytes": offered,
            "delivered_bytes": delivered,
            "ratio": delivered / offered if offered else 1.0,
            "window_ideal_bytes": round(ideal),
            "window_delivered_bytes": window,
            "window_ratio": window / ideal if ideal else 1.0,
        })
    return rows


async def sample_hot_queue(env, samples, bound, stop):
    """Hot queue and pool counts while traffic runs."""
    while env.cycle < stop:
        cells = await env.regs.read("Q_CELLS", port=HOT, entry=0)
        shared = await env.regs.read("SHARED_USED")
        free = await env.regs.read("FREE_COUNT")
        samples.append({"cycle": env.cycle, "hot_cells": cells, "shared_used": shared,
                        "free": free})
        if cells > bound:
            env.scoreboard.error(f"cycle {env.cycle}: hot queue holds {cells} cells, "
                                 f"above its bound of {bound}")
        await ClockCycles(env.dut.clk, SAMPLE_CYCLES)


@cocotb.test()
async def lossy_overload(dut):
    """Every port at line rate, 80% of it onto one port, 1,518-byte lossy frames in group 0."""
    env = Env(dut, seed=71)
    env.watchdog(150000)
    await env.start()
    model = make_model(env)
    num_ports = env.num_ports

    await env.regs.write("Q_ALPHA_GREEN", HOT_ALPHA, 0)
    await env.regs.commit()
    qcfg = model.q_cfg[0]
    model.commit(q_cfg=[replace(qcfg, alpha=(HOT_ALPHA,) + qcfg.alpha[1:])] + model.q_cfg[1:])
    bound = hot_queue_bound(model, model.pg_cfg[0].min, FRAME)

    # 80% to the hot port, the rest spread over the others
    start = env.cycle + 10
    stop = start + WARMUP + WINDOW
    sizes = traffic.SizeDist(fixed=FRAME)
    for port in range(num_ports):
        for begin, size in traffic.bernoulli_schedule(env.rng, start, stop, 1.0, sizes):
            if env.rng.random() < HOT_FRACTION:
                dest = HOT
            else:
                dest = traffic.uniform_dest(env.rng, num_ports, HOT, exclude_self=True)
            env.send(env.make_packet(port, dest, size, tc=0, pg=0, start=begin))
    env.open_window(start + WARMUP, WINDOW)
    window_start, window_stop = env.window

    samples = []
    sampler = cocotb.start_soon(sample_hot_queue(env, samples, bound, stop))
    await ClockCycles(dut.clk, stop - env.cycle + 1)
    await sampler
    await env.drain()

    # accounting after the drain
    counts = await env.check_drops(allow_congestion=True)
    for code, count in enumerate(counts):
        if count and code != DROP_REASONS["DROP_QUEUE_CELLS"]:
            env.scoreboard.error(f"DROP_COUNT[{DROP_NAMES.get(code, code)}] is {count}, "
                                 f"the incast should drop only as DROP_QUEUE_CELLS")
    await check_queue_drops(env)
    await env.check_idle_counters()
    check_lossy_outputs(env)
    watermark = await env.regs.read("Q_WATERMARK", port=HOT, entry=0)
    if watermark > bound:
        env.scoreboard.error(f"Q_WATERMARK of the hot queue is {watermark}, above the bound "
                             f"of {bound} cells (minimum plus alpha of the free pool, plus "
                             f"one packet)")
    used = max(env.num_cells - sample["free"] for sample in samples) + SAMPLE_MARGIN
    floor = hot_queue_floor(model, used)
    if watermark < floor:
        env.scoreboard.error(f"Q_WATERMARK of the hot queue is {watermark}, so it dropped "
                             f"below its threshold of at least {floor} cells")

    rows = port_figures(env, window_start, window_stop)
    for row in rows:
        dut._log.info(
            f"egress {row['port']:2d}: delivered/offered {row['ratio']:.4f} "
            f"({row['delivered_bytes']} of {row['offered_bytes']} B, "
            f"{row['dropped_packets']} of {row['offered_packets']} packets lost), "
            f"window delivered/ideal {row['window_ratio']:.4f} "
            f"({row['window_delivered_bytes']} of {row['window_ideal_bytes']} B)")
    neighbors = [row for row in rows if row["port"] != HOT]
    neighbor_window = (sum(row["window_delivered_bytes"] for row in neighbors)
                       / max(1, sum(row["window_ideal_bytes"] for row in neighbors)))
    line = line_data_bytes(WINDOW, FRAME)
    ingress = [env.rx_window_bytes[port] / line for port in range(num_ports)]
    hot_line = env.tx_window_bytes[HOT] / line
    dut._log.info(f"neighbors window delivered/ideal {neighbor_window:.4f}, ingress taken/line "
                  f"rate min {min(ingress):.4f}, hot port sent/line rate {hot_line:.4f}, "
                  f"hot queue watermark {watermark} (floor {floor}, bound {bound}), drops "
                  f"{sum(counts)}")

    record_result("lossy_overload", {
        "ports": num_ports,
        "cells": env.num_cells,
        "window_cycles": WINDOW,
        "frame_bytes": FRAME,
        "hot_port": HOT,
        "hot_fraction": HOT_FRACTION,
        "per_port": rows,
        "neighbor_window_ratio": neighbor_window,
        "ingress_line_ratio": ingress,
        "hot_line_ratio": hot_line,
        "hot_watermark": watermark,
        "hot_bound": bound,
        "hot_floor": floor,
        "drops": {DROP_NAMES.get(code, str(code)): count
                  for code, count in enumerate(counts) if count},
        "samples": samples,
    })

    env.assert_clean()
    assert sum(counts), "the incast dropped nothing, so the hot queue never reached its limit"
    short = [f"{row['port']}: {row['ratio']:.4f}" for row in neighbors
             if row["ratio"] < NEIGHBOR_TARGET]
    assert not short, f"ports below {NEIGHBOR_TARGET} of their offered bytes: {short}"
    assert neighbor_window >= NEIGHBOR_TARGET, (
        f"neighbor ports delivered {neighbor_window:.4f} of the ideal in the window")
    slow = [f"{port}: {ratio:.4f}" for port, ratio in enumerate(ingress) if ratio < LINE_TARGET]
    assert not slow, f"ingress ports took less than line rate: {slow}"
    assert hot_line >= LINE_TARGET, f"the backlogged hot port sent {hot_line:.4f} of line rate"


@cocotb.test()
async def errored_burst(dut):
    """Back-to-back jumbo frames from every port to random ports, every second one errored."""
    env = Env(dut, seed=83)
    env.watchdog(80000)
    await env.start()
    num_ports = env.num_ports

    start = env.cycle + 10
    gap = traffic.wire_cycles(JUMBO)
    for port in range(num_ports):
        begin = float(start)
        index = port
        while begin < start + BURST:
            dest = env.rng.randrange(num_ports)
            env.send(env.make_packet(port, dest, JUMBO, tc=0, pg=0, error=bool(index & 1),
                                     start=int(begin)))
            begin += gap
            index += 1
    env.open_window(start, BURST)
    await env.drain()

    counts = await env.check_drops()
    await check_queue_drops(env)
    await env.check_idle_counters()
    check_lossy_outputs(env)
    line = line_data_bytes(BURST, JUMBO)
    ingress = [env.rx_window_bytes[port] / line for port in range(num_ports)]

    sent = list(env.scoreboard.sent.values())
    errored = [pkt for pkt in sent if pkt.error]
    good = [pkt for pkt in sent if not pkt.error]
    delivered = sum(1 for pkt in good if len(pkt.delivered) == 1)
    cells = sum(cells_of(pkt.size) for pkt in errored)
    dut._log.info(f"{len(sent)} jumbo packets, {len(good)} good and {delivered} of them "
                  f"delivered, {len(errored)} errored holding {cells} cells, DROP_ERROR "
                  f"{counts[DROP_REASONS['DROP_ERROR']]}, ingress taken/line rate min "
                  f"{min(ingress):.4f}")
    record_result("errored_burst", {
        "ports": num_ports,
        "cells": env.num_cells,
        "packets": len(sent),
        "good": len(good),
        "delivered": delivered,
        "errored": len(errored),
        "errored_cells": cells,
        "ingress_line_ratio": ingress,
        "drops": {DROP_NAMES.get(code, str(code)): count
                  for code, count in enumerate(counts[:NUM_DROP_REASONS]) if count},
    })
    env.assert_clean()
    assert errored and delivered == len(good), (
        f"{delivered} of {len(good)} good packets delivered, {len(errored)} errored")
    slow = [f"{port}: {ratio:.4f}" for port, ratio in enumerate(ingress) if ratio < LINE_TARGET]
    assert not slow, f"ingress ports took less than line rate: {slow}"


# pytest entry points

@pytest.mark.parametrize("build", ("small", "full"))
def test_lossy_overload(monkeypatch, build):
    run_top_module(monkeypatch, "test_overload", build, "lossy_overload")


def test_errored_burst(monkeypatch):
    run_top_module(monkeypatch, "test_overload", "small", "errored_burst")
