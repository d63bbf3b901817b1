import cocotb
import pytest
from cocotb.triggers import ClockCycles, RisingEdge

from test_admission import make_env, pause_all, program
from tn_env import record_result, run_top_module
from model.tn_model import CELL_BYTES, PgCfg, QCfg

BEAT_BYTES = 8
BEATS_PER_CELL = CELL_BYTES // BEAT_BYTES
PG_MIN = 16
PG_XOFF = 40
PG_HEADROOM = 400

# XOFF latency, the charge up to 22 cycles after the cell's last beat when every port
# waits for a write grant, and one cycle of sampling in the monitor
XOFF_BOUND = 8 + 22 + 1

# (frame size, start offset of port p in cycles); offset 0 completes a cell on every port
# in the same cycle, 16 requests for 2 write grants
ROUNDS = (
    (64, lambda port: 0),
    (129, lambda port: 0),
    (128, lambda port: 0),
    (1518, lambda port: 0),
    (64, lambda port: port % 8),
    (256, lambda port: (port * 3) % 16),
    (65, lambda port: port // 2),
)


class BeatMonitor:
    """Accepted ingress beats with their tlast, and o_xoff rises, by edge count."""

    def __init__(self, env):
        self.env = env
        self.edge = 0
        self.beats = [[] for _ in range(env.num_ports)]
        self.rises = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        classes = self.env.num_classes
        previous = int(dut.xoff_all.value)
        while True:
            await RisingEdge(dut.clk)
            self.edge += 1
            fire = int(dut.rx_tvalid_all.value) & int(dut.rx_tready_all.value)
            if fire:
                last = int(dut.rx_tlast_all.value)
                for port in range(self.env.num_ports):
                    if fire >> port & 1:
                        self.beats[port].append((self.edge, last >> port & 1))
            xoff = int(dut.xoff_all.value)
            rising = xoff & ~previous
            for bit in range(self.env.num_ports * classes):
                if rising >> bit & 1:
                    self.rises.append((self.edge, *divmod(bit, classes)))
            previous = xoff

    def cell_ends(self, port):
        """Edge of the beat that completes each cell of the port, in order."""
        ends = []
        in_packet = 0
        for edge, last in self.beats[port]:
            in_packet += 1
            if last or in_packet % BEATS_PER_CELL == 0:
                ends.append(edge)
            if last:
                in_packet = 0
        return ends


@cocotb.test()
async def xoff_contention(dut):
    """Every port sends lossless frames at bus rate into paused queues; each o_xoff rise
    follows the beat that completes its port's crossing cell within the bound."""
    env, model, _ = make_env(dut, seed=41, line_rate=False)
    env.watchdog(400000)
    await env.start()
    # every group lossless, and port p sends in group p mod NUM_CLASSES
    pg = [PgCfg(lossless=True, min=PG_MIN, headroom=PG_HEADROOM, xoff=PG_XOFF, xon=8, alpha=10)
          for _ in range(env.num_classes)]
    q = [QCfg(lossless=True) for _ in range(env.num_classes)]
    await program(env, model, pg_cfg=pg, q_cfg=q)
    group_of = [port % env.num_classes for port in range(env.num_ports)]

    # the crossing cell takes Ishr to the static threshold, which the alpha term never undercuts here
    crossing = PG_MIN + PG_XOFF
    worst = 0
    checked = 0
    results = []
    for size, offset in ROUNDS:
        where = f"{size}-byte round"
        pause_all(env, 1)
        if int(dut.xoff_all.value):
            env.scoreboard.error(f"{where}: o_xoff is {int(dut.xoff_all.value):#x} before it starts")
        cells = -(-size // CELL_BYTES)
        count = -(-(crossing + 16) // cells)
        monitor = BeatMonitor(env)
        begin = env.cycle + 20
        for port in range(env.num_ports):
            dest = (port + 1) % env.num_ports
            for _ in range(count):
                env.send(env.make_packet(port, dest, size, tc=group_of[port],
                                         start=begin + offset(port)))
        while env.feeding():
            await ClockCycles(dut.clk, 16)
        await ClockCycles(dut.clk, XOFF_BOUND + 4)

        latencies = []
        for port in range(env.num_ports):
            ends = monitor.cell_ends(port)
            if len(ends) < crossing:
                env.scoreboard.error(f"{where}: port {port} completed {len(ends)} cells")
                continue
            accepted = ends[crossing - 1]
            group = group_of[port]
            seen = [edge for edge, p, g in monitor.rises if p == port and g == group]
            if not seen:
                env.scoreboard.error(f"{where}: o_xoff[{port}][{group}] never rose")
                continue
            latency = seen[0] - accepted
            latencies.append(latency)
            if not 0 < latency <= XOFF_BOUND:
                env.scoreboard.error(f"{where}: o_xoff[{port}][{group}] rose {latency} cycles "
                                     f"after the beat that completed cell {crossing - 1}, "
                                     f"bound {XOFF_BOUND}")
            others = [(edge, g) for edge, p, g in monitor.rises if p == port and g != group]
            if others:
                env.scoreboard.error(f"{where}: o_xoff rose for idle groups {others} of port {port}")
        monitor.task.cancel()
        checked += len(latencies)
        if latencies:
            worst = max(worst, max(latencies))
            results.append({"size": size, "worst": max(latencies), "best": min(latencies)})
            env.log.info(f"{where}: o_xoff rose {min(latencies)} to {max(latencies)} cycles after "
                         f"the crossing cell on {len(latencies)} ports")

        pause_all(env, 0)
        await env.drain()
        await env.check_drops()
        await env.check_idle_counters()
        for _ in range(200):
            if not int(dut.xoff_all.value):
                break
            await RisingEdge(dut.clk)
        else:
            env.scoreboard.error(f"{where}: o_xoff still {int(dut.xoff_all.value):#x} after drain")

    record_result(f"xoff_contention_{env.num_ports}ports",
                  {"bound": XOFF_BOUND, "worst": worst, "rises": checked, "rounds": results})
    env.log.info(f"{checked} XOFF rises timed, worst {worst} cycles against a bound of "
                 f"{XOFF_BOUND}")
    env.assert_clean()


@pytest.mark.parametrize("build", ("small", "full"))
def test_xoff_contention(monkeypatch, build):
    run_top_module(monkeypatch, "test_contention", build, "xoff_contention")
