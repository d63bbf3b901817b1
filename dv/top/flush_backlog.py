"""Backlog, per-port ratio and discard accounting shared by the flush tests."""

from types import SimpleNamespace

from cocotb.triggers import ClockCycles

import traffic
from regs import DROP_REASONS


def ideal_bytes(packets, port, start, stop):
    """Bytes an ideal output-queued switch sends on port in the window, every packet arriving
    when its last byte would have crossed a line-rate ingress port."""
    arrivals = [SimpleNamespace(destinations=(port,), size=pkt.size,
                                accept_cycle=pkt.start_cycle + traffic.wire_cycles(pkt.size))
                for pkt in packets if port in pkt.destinations]
    return traffic.ideal_output_queued(arrivals, start, stop)


async def queued_cells(env, port):
    total = 0
    for cls in range(env.num_classes):
        total += await env.regs.read("Q_CELLS", port=port, entry=cls)
    return total


async def build_backlog(env, victim, backlog, sizes):
    """Pause every class of the victim and send it line-rate traffic from every other port
    until its queues hold backlog cells; return the cells held once the senders stop."""
    classes = tuple(range(env.num_classes))
    for cls in classes:
        env.set_pause(victim, cls, 1)
    begin = env.cycle + 10
    others = [port for port in range(env.num_ports) if port != victim]
    for port in others:
        for start, size in traffic.bernoulli_schedule(env.rng, begin, begin + 40000, 1.0, sizes):
            env.send(env.make_packet(port, victim, size, tc=env.rng.choice(classes),
                                     start=start))
    while await queued_cells(env, victim) < backlog:
        await ClockCycles(env.dut.clk, 200)
    for port in others:
        env.schedule[port].clear()
    while env.feeding():
        await ClockCycles(env.dut.clk, 16)
    return await queued_cells(env, victim)


def check_port_ratios(env, ports, packets, delivered, start, stop, target, what):
    """Bytes each port sent in the window against the ideal switch fed with packets; return
    the ratio of each port."""
    ratios = {}
    for port in ports:
        ideal = ideal_bytes(packets, port, start, stop)
        ratios[port] = delivered[port] / ideal if ideal else 1.0
        if delivered[port] < target * ideal:
            env.scoreboard.error(f"egress {port} sent {delivered[port]} bytes {what}, "
                                 f"{ratios[port]:.4f} of the ideal {ideal:.0f}")
    return ratios


async def end_flush(env, victim):
    """Stop the flush, release the victim and drain; every packet for the victim that did not
    leave must be counted in DROP_FLUSH. Return that count."""
    await env.regs.write("FLUSH", 0)
    for cls in range(env.num_classes):
        env.set_pause(victim, cls, 0)
    await env.drain()
    flushed = [pkt for pkt, port in env.scoreboard.missing() if port == victim]
    for pkt in flushed:
        pkt.expect_drop = DROP_REASONS["DROP_FLUSH"]
    count = await env.regs.read("DROP_COUNT", DROP_REASONS["DROP_FLUSH"])
    if count != len(flushed):
        env.scoreboard.error(f"DROP_FLUSH is {count}, {len(flushed)} packets for the flushed "
                             f"port were not delivered")
    return count
