import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

import traffic
from regs import (CONFIG_ARRAYS, DROP_REASONS, ENTRIES_PER_PORT, GLOBAL, NUM_DROP_REASONS,
                  NUM_PROFILES, PORT_ARRAYS, PORT_SHP_FIELDS, SHP_FIELDS, WD_CTRL_DROP,
                  WD_CTRL_ENABLE, WD_FIELDS, address, default_shared_size)
from test_admission import make_env, program
from test_corners import wait_for
from tn_env import CLOCK_PS, read, record_result, run_top_module
from model.tn_model import (LINE_RATE_BPS, GlbCfg, PgCfg, QCfg, SchCfg, cells_of,
                            min_burst, rate_code)

ID_VALUE = 0x544E0100
WRITE_WAIT_STATES = 1
READ_WAIT_STATES = 2

PG_RESET = {"PG_LOSSLESS": 0, "PG_MIN": 16, "PG_HEADROOM": 0, "PG_XOFF": 0xFFFF,
            "PG_XON": 0xFFFF, "PG_ALPHA": 7, "PG_DESC_XOFF": 0xFFFF, "PG_DESC_XON": 0xFFFF}
Q_RESET = {"Q_LOSSLESS": 0, "Q_MIN": 16, "Q_ALPHA_GREEN": 7, "Q_ALPHA_YELLOW": 6,
           "Q_ALPHA_RED": 5, "Q_DESC_MIN": 16, "Q_DESC_ALPHA": 7, "Q_MARK": 0xFFFF}
SCH_RESET = {"QUANTUM": 1536, "GROUP": 0}
PEND_RESET = {"PEND_XOFF": 0x7FF, "PEND_XON": 0x7FF}
NEW_GLOBAL = ("PEND_RESERVE", "PEND_USED", "PEND_WATERMARK", "GRP_INDEX", "GRP_PORTS",
              "GRP_CMD", "GRP_RD_DATA", "WD_PRESCALE", "WD_STORM_COUNT", "ERROR_STATUS")
MAX_PORTS = 16


def global_reset_values(env):
    """Reset values of the global block once the sweep has ended and the block is idle."""
    params = env.params
    return {
        "ID": ID_VALUE,
        "PARAMS": (params["NUM_PORTS"] | (params["NUM_CLASSES"] << 8)
                   | ((params["NUM_CELLS"].bit_length() - 1) << 16)
                   | ((params["NUM_GROUPS"].bit_length() - 1) << 24)),
        "STATUS": 1,
        "CTRL": 0,
        "IRQ_STATUS": 1,
        "IRQ_MASK": 0,
        "FLUSH": 0,
        "FLUSH_DONE": 0,
        "SHARED_SIZE": default_shared_size(env.num_ports, env.num_cells, env.num_classes),
        "DESC_RESERVE": 0,
        "FREE_COUNT": env.num_cells,
        "SHARED_USED": 0,
        "HEADROOM_USED": 0,
        "DESC_USED": 0,
    }


def present_access(dut, addr, write=False, value=0):
    """Drive the setup phase of an APB access."""
    dut.apb_paddr.value = addr
    dut.apb_pwrite.value = int(write)
    dut.apb_pwdata.value = value
    dut.apb_pstrb.value = 0xF if write else 0
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0


async def apb_timed(env, addr, write=False, value=0, presented=False):
    """One APB access driven by hand from the current cycle; returns (data, error, waits).
    With presented, the setup phase was driven in the cycle before."""
    dut = env.dut
    if not presented:
        present_access(dut, addr, write, value)
        await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    waits = 0
    while True:
        await RisingEdge(dut.clk)
        if int(dut.apb_pready.value):
            break
        waits += 1
        if waits > 64:
            raise AssertionError(f"APB access to {addr:#06x} not answered in 64 cycles")
    data = int(dut.apb_prdata.value)
    error = int(dut.apb_pslverr.value)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_pstrb.value = 0
    await ClockCycles(dut.clk, 2)
    return data, error, waits


async def check_reset_values(env, skip=(), overrides=None):
    """Every mapped register against its reset value, or against overrides keyed by name,
    port and entry; returns the number read."""
    overrides = overrides or {}
    regs = env.regs
    num_ports = env.num_ports
    num_classes = env.num_classes
    count = 0

    async def expect(name, value, **where):
        nonlocal count
        got = await regs.read(name, **where)
        count += 1
        if got != value:
            env.scoreboard.error(f"{name} {list(where.values())} reads {got:#x} after reset, "
                                 f"expected {value:#x}")

    for name, value in global_reset_values(env).items():
        if name not in skip:
            await expect(name, value)
    for code in range(NUM_DROP_REASONS):
        await expect("DROP_COUNT", 0, index=code)
    for group in range(num_classes):
        for name, value in PG_RESET.items():
            await expect(name, value, index=group)
        for name, value in Q_RESET.items():
            await expect(name, value, index=group)
    for port in range(MAX_PORTS):
        for entry in range(ENTRIES_PER_PORT):
            present = port < num_ports and entry < num_classes
            for name, value in SCH_RESET.items():
                await expect(name, value if present else 0, port=port, entry=entry)
            for name in PORT_ARRAYS:
                await expect(name, overrides.get((name, port, entry), 0), port=port,
                             entry=entry)
    return count


def busy_profile(env):
    """Settings away from reset in every block, with a lossless class that reaches XOFF."""
    lossless = 1
    pg = [PgCfg(min=24, headroom=5, xoff=300, xon=200, alpha=9, desc_xoff=900,
                desc_xon=800)] * env.num_classes
    pg[lossless] = PgCfg(lossless=True, min=8, headroom=400, xoff=16, xon=8, alpha=6)
    q = [QCfg(min=48, alpha=(9, 8, 4), desc_min=20, desc_alpha=8, mark=20)] * env.num_classes
    q[lossless] = QCfg(lossless=True, mark=30)
    sch = [[SchCfg(quantum=700 + 100 * c, group=c % 3) for c in range(env.num_classes)]
           for _ in range(env.num_ports)]
    glb = GlbCfg(shared_size=default_shared_size(env.num_ports, env.num_cells,
                                                 env.num_classes) - 100, desc_reserve=50)
    return pg, q, sch, glb


@cocotb.test()
async def reset_restores_everything(dut):
    """A reset in mid-traffic with every block away from reset: accesses in the first
    cycle after it, every register back at its reset value, and clean traffic after."""
    env, model, _ = make_env(dut, seed=53)
    env.watchdog(150000)
    await env.start()
    pg, q, sch, glb = busy_profile(env)
    await program(env, model, pg_cfg=pg, q_cfg=q, glb=glb, sch_cfg=sch)
    await env.regs.write("IRQ_MASK", 0x7)
    await env.regs.write("FLUSH", 1 << (env.num_ports - 1))

    # traffic into a paused port, so that queues, counters, XOFF and watermarks move
    paused = 0
    for cls in range(env.num_classes):
        env.set_pause(paused, cls, 1)
    start = env.cycle + 10
    env.send_uniform(start, start + 8000, 0.9, traffic.SizeDist(mix=traffic.IMIX),
                     classes=tuple(range(env.num_classes)), error_rate=0.02)
    for begin, size in traffic.bernoulli_schedule(env.rng, start, start + 3000, 0.5,
                                                  traffic.SizeDist(fixed=512)):
        env.send(env.make_packet(1, paused, size, tc=1, pg=1, start=begin))
    env.schedule[1] = type(env.schedule[1])(sorted(env.schedule[1],
                                                   key=lambda pkt: pkt.start_cycle))
    await ClockCycles(dut.clk, 5000 + env.rng.randrange(1000))
    cells = await env.regs.read("Q_CELLS", port=paused, entry=1)
    xoff_seen = bool(env.xoff_history())
    irq_seen = int(dut.irq.value)
    if not cells or not xoff_seen or not irq_seen:
        env.scoreboard.error(f"before the reset: {cells} cells on the paused port, o_xoff "
                             f"raised {xoff_seen}, o_irq {irq_seen}")

    # a write in the first cycle after reset and a read behind it, during the sweep
    for cls in range(env.num_classes):
        env.set_pause(paused, cls, 0)
    probe = 0x155
    await env.reset(cycles=5, wait_init=False,
                    on_release=lambda: present_access(dut, GLOBAL["SHARED_SIZE"], True, probe))
    _, error, waits = await apb_timed(env, GLOBAL["SHARED_SIZE"], write=True, value=probe,
                                      presented=True)
    if error or waits != WRITE_WAIT_STATES:
        env.scoreboard.error(f"write in the first cycle after reset: pslverr {error}, "
                             f"{waits} wait states")
    data, error, _ = await apb_timed(env, GLOBAL["SHARED_SIZE"])
    if error or data != probe:
        env.scoreboard.error(f"SHARED_SIZE reads {data:#x} right after writing {probe:#x}")
    data, error, _ = await apb_timed(env, address("Q_MIN", 1))
    if error or data != Q_RESET["Q_MIN"]:
        env.scoreboard.error(f"Q_MIN[1] reads {data} during the sweep")
    await env.regs.wait_init()
    if int(dut.xoff_all.value) or int(dut.irq.value):
        env.scoreboard.error("o_xoff or o_irq high after reset")
    await env.regs.write("SHARED_SIZE", global_reset_values(env)["SHARED_SIZE"])
    count = await check_reset_values(env)

    start = env.cycle + 10
    env.send_uniform(start, start + 4000, 0.8, traffic.SizeDist(mix=traffic.RANDOM_MIX),
                     classes=tuple(range(env.num_classes)))
    await env.finish()
    record_result(f"reset_restores_everything_{env.num_ports}ports", {
        "registers_checked": count, "paused_cells_before_reset": cells,
        "xoff_before_reset": xoff_seen, "irq_before_reset": irq_seen})


async def timed_sweep(env, bound, what):
    """Cycles from the release of reset to INIT_DONE, polled in STATUS (a read takes four
    cycles), checked against the bound of the sweep."""
    released = env.release_cycle
    for _ in range(bound):
        if await env.regs.read("STATUS") & 1:
            break
    sweep = env.cycle - released
    if sweep > bound + 8:
        env.scoreboard.error(f"{what}: INIT_DONE seen {sweep} cycles after reset, "
                             f"bound {bound}")
    return sweep


@cocotb.test()
async def reset_pulses(dut):
    """A one-cycle reset in mid-traffic, and a second reset inside the sweep that follows."""
    env, model, _ = make_env(dut, seed=59)
    env.watchdog(150000)
    await env.start()
    classes = tuple(range(env.num_classes))
    sizes = traffic.SizeDist(mix=traffic.RANDOM_MIX)
    bound = env.num_cells // 8 + 64
    sweeps = []

    for round_index, (cycles, again) in enumerate(((1, False), (2, True))):
        start = env.cycle + 10
        env.send_uniform(start, start + 3000, 0.9, sizes, classes=classes)
        await ClockCycles(dut.clk, 1500 + env.rng.randrange(500))
        if not env.last_rx_cycle:
            env.scoreboard.error(f"round {round_index}: no traffic before the reset")
        await env.reset(cycles=cycles, wait_init=False)
        if again:
            await ClockCycles(dut.clk, env.num_cells // 64)
            await env.reset(cycles=cycles, wait_init=False)

        sweeps.append(await timed_sweep(env, bound, f"round {round_index}"))
        free = await env.regs.read("FREE_COUNT")
        if free != env.num_cells:
            env.scoreboard.error(f"round {round_index}: FREE_COUNT {free} after the sweep")

    start = env.cycle + 10
    env.send_uniform(start, start + 4000, 0.8, sizes, classes=classes)
    await env.finish()
    record_result(f"reset_pulses_{env.num_ports}ports", {"sweep_cycles": sweeps,
                                                         "bound": bound})


ALONE_GROUP = 3
ALONE_ERRORS = 6
ALONE_PACKETS = 40


@cocotb.test()
async def reset_alone(dut):
    """A reset of an idle block whose settings, counters and group table are away from
    reset: a read in the first cycle after it, no beat or word taken during the sweep, every
    register back at its reset value, and clean traffic after."""
    env, model, _ = make_env(dut, seed=71)
    env.watchdog(150000)
    await env.start()
    regs = env.regs
    pg, q, sch, glb = busy_profile(env)
    await program(env, model, pg_cfg=pg, q_cfg=q, glb=glb, sch_cfg=sch)
    await env.write_group(ALONE_GROUP, 0b0110)
    await regs.write("IRQ_MASK", 0x7)
    await regs.write("PEND_RESERVE", 12)
    await regs.write("WD_PRESCALE", 9)
    await regs.write("MAX_RATE", rate_code(0.5 * LINE_RATE_BPS), port=1, entry=0)
    await regs.commit()

    # drops, watermarks and a multicast copy, then a quiet block
    start = env.cycle + 10
    for index in range(ALONE_PACKETS):
        port = index % env.num_ports
        env.send(env.make_packet(port, (port + 1) % env.num_ports, 300,
                                 error=index < ALONE_ERRORS, start=start))
    env.send(env.make_multicast(0, ALONE_GROUP, size=200, start=start))
    await env.finish()
    errors = await regs.read("DROP_COUNT", DROP_REASONS["DROP_ERROR"])
    if errors != ALONE_ERRORS:
        env.scoreboard.error(f"DROP_ERROR is {errors} before the reset, {ALONE_ERRORS} "
                             f"errored packets were sent")
    await ClockCycles(dut.clk, 200)

    # the reset alone, with an ID read and a packet presented in the first cycle after it
    early = env.make_packet(0, 1, 64, start=0)

    def release():
        present_access(dut, GLOBAL["ID"])
        env.launch(early)

    await env.reset(cycles=3, wait_init=False, on_release=release)
    data, error, waits = await apb_timed(env, GLOBAL["ID"], presented=True)
    if error or data != ID_VALUE or waits != READ_WAIT_STATES:
        env.scoreboard.error(f"ID read in the first cycle after reset gave {data:#010x}, "
                             f"pslverr {error}, {waits} wait states")

    # a STATUS read issued in cycle c that reads the sweep as running shows that it had not
    # ended by c + 1; INIT_DONE may lag the ports by two cycles
    bound = env.num_cells // 8 + 64
    busy = None
    for _ in range(bound):
        issued = env.cycle
        if await regs.read("STATUS") & 1:
            break
        busy = issued
    else:
        env.scoreboard.error(f"INIT_DONE not set {env.cycle - env.release_cycle} cycles "
                             f"after reset")
    if busy is None:
        env.scoreboard.error("STATUS showed no sweep after reset")
    for what, first in (("beat", env.first_rx_accept), ("metadata word", env.first_meta_accept)):
        if first is not None and busy is not None and first < busy - 2:
            env.scoreboard.error(f"ingress took a {what} in cycle {first}, while STATUS read "
                                 f"the sweep as running in cycle {busy}")

    # the early packet has left by now, and its queue's watermark holds its cells
    await wait_for(env, lambda: early.delivered, 2000, "the packet presented after reset")
    watermark = {("Q_WATERMARK", early.dest, early.tc): cells_of(early.size)}
    count = await check_reset_values(env, overrides=watermark)
    count += await check_new_reset_values(env)
    ports = await regs.read_group(ALONE_GROUP)
    if ports:
        env.scoreboard.error(f"group {ALONE_GROUP} holds ports {ports:#x} after reset")
    env.group_masks.clear()

    start = env.cycle + 10
    env.send_uniform(start, start + 3000, 0.8, traffic.SizeDist(mix=traffic.RANDOM_MIX),
                     classes=tuple(range(env.num_classes)))
    # the packet presented in the first cycle after reset is on the scoreboard with the rest
    await env.finish()
    record_result(f"reset_alone_{env.num_ports}ports", {
        "registers_checked": count,
        "sweep_busy_until": None if busy is None else busy - env.release_cycle})


async def check_new_reset_values(env):
    """Profiles, profile selects, shapers, watchdog and pending registers at reset."""
    regs = env.regs
    num_ports = env.num_ports
    num_classes = env.num_classes
    count = 0

    async def expect(name, value, **where):
        nonlocal count
        got = await regs.read(name, **where)
        count += 1
        if got != value:
            env.scoreboard.error(f"{name} {list(where.values())} reads {got:#x} after reset, "
                                 f"expected {value:#x}")

    for name in NEW_GLOBAL:
        await expect(name, 0)
    for profile in range(NUM_PROFILES):
        for name, value in {**PG_RESET, **PEND_RESET}.items():
            await expect(name, value, index=profile)
        for name, value in Q_RESET.items():
            await expect(name, value, index=profile)
    for cls in range(8):
        for name in WD_FIELDS:
            await expect(name, 0, index=cls)
    for port in range(MAX_PORTS):
        await expect("WD_STATE", 0, index=port)
        for name in PORT_SHP_FIELDS:
            await expect(name, 0, index=port)
        for entry in range(ENTRIES_PER_PORT):
            present = port < num_ports and entry < num_classes
            for name in CONFIG_ARRAYS:
                await expect(name, entry if present else 0, port=port, entry=entry)
            for name in SHP_FIELDS:
                await expect(name, 0, port=port, entry=entry)
    return count


@cocotb.test()
async def reset_clears_new_state(dut):
    """Shapers, profile selects and a watchdog storm set up in mid-traffic are all gone
    after a reset, and a formerly shaped queue runs at line rate."""
    env, model, _ = make_env(dut, seed=61)
    env.watchdog(200000)
    await env.start()
    regs = env.regs
    shaped = 0
    stormed = 1
    slow = rate_code(0.1 * LINE_RATE_BPS)
    await regs.write("MAX_RATE", slow, port=0, entry=shaped)
    await regs.write("MAX_BURST", min_burst(slow), port=0, entry=shaped)
    await regs.write("PORT_RATE", slow, 1)
    await regs.write("PORT_BURST", min_burst(slow), 1)
    await regs.write("MIN_RATE", slow, port=2, entry=1)
    await regs.write("MIN_BURST", min_burst(slow), port=2, entry=1)
    for port in range(env.num_ports):
        await regs.write("PG_PROFILE", 7, port=port, entry=0)
        await regs.write("Q_PROFILE", 6, port=port, entry=0)
    await regs.write("PEND_XOFF", 100, 7)
    await regs.write("PEND_RESERVE", 12)
    await regs.write("WD_PRESCALE", 9)
    await regs.write("WD_TIME", 4, stormed)
    await regs.write("WD_RECOVERY", 4, stormed)
    await regs.write("WD_CTRL", WD_CTRL_ENABLE | WD_CTRL_DROP, stormed)
    await regs.write("GRP_INDEX", 3)
    await regs.write("GRP_PORTS", 0x5)
    await regs.commit()

    env.set_pause(0, stormed, 1)
    start = env.cycle + 10
    env.send_uniform(start, start + 6000, 0.8, traffic.SizeDist(mix=traffic.IMIX),
                     classes=tuple(range(env.num_classes)))
    await ClockCycles(dut.clk, 3000)
    storm = await regs.read("WD_STATE", 0) >> stormed & 1
    if not storm:
        env.scoreboard.error("no storm on the paused class before the reset")
    env.set_pause(0, stormed, 0)
    await env.reset(cycles=4)
    count = await check_new_reset_values(env)

    # the formerly shaped queue is unlimited again
    begin = env.cycle + 10
    length = 8000
    for start_cycle, size in traffic.bernoulli_schedule(env.rng, begin, begin + length, 1.0,
                                                        traffic.SizeDist(fixed=512)):
        env.send(env.make_packet(1, 0, size, tc=shaped, pg=shaped, start=start_cycle))
    env.open_window(begin + 1000, length - 1000)
    await ClockCycles(dut.clk, length + 10)
    await env.finish()
    line = (length - 1000) * traffic.LINE_BYTES_PER_CYCLE * 512 / (512 + traffic.WIRE_OVERHEAD)
    ratio = env.tx_window_bytes[0] / line
    if ratio < 0.99:
        env.scoreboard.error(f"the formerly shaped queue sent {ratio:.4f} of line rate")
    record_result(f"reset_clears_new_state_{env.num_ports}ports",
                  {"registers_checked": count, "storm_before_reset": storm,
                   "line_ratio_after": ratio})
    env.assert_clean()


CHARGE_SIZES = traffic.SizeDist(low=64, high=128)
CHARGE_BURST = 11284
# valid bits of lanes 0 and 1 of the descriptors that the queue manager returns in the
# cycle with reset low. Lane 1 is never seen to carry a descriptor without lane 0, so no
# instant has lane 1 alone.
CHARGE_INSTANTS = ((1, 0), (1, 1), (0, 0), (1, 0))
CHARGE_WARMUP = 1500
CHARGE_SEARCH = 6000
CHARGE_CYCLES = 2500
CHARGE_LOAD = 0.6
CHARGE_SLACK = 2000


def returned_lanes(handle):
    """Valid bits of the two lanes of the dequeued-descriptor bus, lane 0 first; valid is
    the top bit of each lane."""
    word = read(handle)
    width = len(handle) // 2
    return tuple((word >> (width * lane + width - 1)) & 1 for lane in range(2))


@cocotb.test()
async def reset_one_cycle_charge(dut):
    """One-cycle resets while egress sends, in cycles in which the queue manager returns a
    descriptor on lane 0 alone, on both lanes or on neither. After each, every port shaper
    and the maximum shapers of one port run at line rate, every new packet leaves and the
    counters read as after power-up."""
    env, _, _ = make_env(dut, seed=67, line_rate=False)
    env.watchdog(200000)
    await env.start()
    regs = env.regs
    deq_desc = dut.u_top.deq_desc
    classes = tuple(range(env.num_classes))
    line = rate_code(LINE_RATE_BPS)
    bound = env.num_cells // 8 + 64
    budget = CHARGE_CYCLES + CHARGE_SLACK
    rounds = []

    # the shapers of one round stay on through the traffic of the next, up to its reset
    for index, wanted in enumerate(CHARGE_INSTANTS):
        # bus-rate traffic up to a cycle with the wanted lanes and an egress beat
        start = env.cycle + 10
        env.send_uniform(start, start + CHARGE_WARMUP + 500 + CHARGE_SEARCH, 1.0,
                         CHARGE_SIZES, classes=classes)
        await ClockCycles(dut.clk, 10 + CHARGE_WARMUP + env.rng.randrange(500))
        searched = 0
        while searched < CHARGE_SEARCH:
            await FallingEdge(dut.clk)
            searched += 1
            if read(dut.tx_tvalid_all) and returned_lanes(deq_desc) == wanted:
                break
        else:
            env.scoreboard.error(f"round {index}: lanes {wanted} with an egress beat not seen "
                                 f"in {CHARGE_SEARCH} cycles")
            env.assert_clean()

        # reset goes low at this falling edge and is sampled at the next rising one
        reset_cycle = env.cycle
        env.log.info(f"round {index}: one-cycle reset after cycle {reset_cycle}, lanes {wanted}")
        release = cocotb.start_soon(env.reset(cycles=1, wait_init=False))
        await Timer(CLOCK_PS // 4, unit="ps")
        held = returned_lanes(deq_desc)
        if read(dut.rst_n) or held != wanted:
            env.scoreboard.error(f"round {index}: rst_n {read(dut.rst_n)} and lanes {held} "
                                 f"in the reset cycle, wanted {wanted}")
        await release

        sweep = await timed_sweep(env, bound, f"round {index}")
        checked = await check_reset_values(env)
        checked += await check_new_reset_values(env)

        # line-rate port shapers everywhere and maximum shapers on one port
        shaped = index % env.num_ports
        for port in range(env.num_ports):
            await regs.write("PORT_RATE", line, port)
            await regs.write("PORT_BURST", CHARGE_BURST, port)
        for cls in classes:
            await regs.write("MAX_RATE", line, port=shaped, entry=cls)
            await regs.write("MAX_BURST", CHARGE_BURST, port=shaped, entry=cls)
        await regs.commit()

        start = env.cycle + 10
        packets = env.send_uniform(start, start + CHARGE_CYCLES, CHARGE_LOAD, CHARGE_SIZES,
                                   classes=classes)
        await wait_for(env, lambda: not env.feeding() and not env.scoreboard.outstanding(),
                       budget, f"round {index}: every new packet out")
        drained = env.cycle - start
        await env.finish()
        rounds.append({"lanes": list(wanted), "reset_cycle": reset_cycle,
                       "search_cycles": searched, "sweep_cycles": sweep,
                       "registers_checked": checked, "shaped_port": shaped,
                       "packets_after": packets, "drain_cycles": drained})
        env.log.info(f"round {index}: {rounds[-1]}")

    record_result(f"reset_one_cycle_charge_{env.num_ports}ports", {"rounds": rounds,
                                                                  "drain_budget": budget})


@pytest.mark.parametrize("build", ("small", "full"))
def test_reset_new_state(monkeypatch, build):
    run_top_module(monkeypatch, "test_reset", build, "reset_clears_new_state")


# make test runs the reset pulses at 16 ports, which time the sweep of the full cell count,
# and make measure the register checks
@pytest.mark.parametrize("testcase,build", [
    ("reset_restores_everything", "small"),
    pytest.param("reset_restores_everything", "full", marks=pytest.mark.measure),
    ("reset_alone", "small"),
    pytest.param("reset_alone", "full", marks=pytest.mark.measure),
    ("reset_pulses", "small"),
    ("reset_pulses", "full"),
    ("reset_one_cycle_charge", "small"),
    ("reset_one_cycle_charge", "full"),
], ids=lambda value: value)
def test_reset(monkeypatch, build, testcase):
    run_top_module(monkeypatch, "test_reset", build, testcase)
