"""cocotb environment around tn_tb: MAC and forwarding-pipeline models,
monitors, scoreboard and register helper."""

import logging
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

import traffic
from cover import Cover, current_test_name
from regs import DROP_NAMES, DROP_REASONS, ERROR_BITS, NUM_DROP_REASONS, Registers
from traffic import BUS_BYTES, LINE_BYTES_PER_CYCLE, WIRE_OVERHEAD, Packet

CLOCK_PS = 2352

# A source applies a new pause value at the same edge or the next one, and a
# sink drives tready from the value of the edge before. Credit is kept up to
# four beats, because a cap of one beat would lose credit in those cycles and
# run the port below line rate. Every beat taken is charged, so a late pause
# lets a beat through early but never raises the rate.
CREDIT_CAP = 4.0 * BUS_BYTES

SMALL = {"NUM_PORTS": 4, "NUM_CELLS": 4096, "NUM_CLASSES": 4, "NUM_GROUPS": 256}
FULL = {"NUM_PORTS": 16, "NUM_CELLS": 32768, "NUM_CLASSES": 8, "NUM_GROUPS": 4096}

# drops that a test knows from the packet alone
KNOWN_REASONS = (DROP_REASONS["DROP_ERROR"], DROP_REASONS["DROP_OVERSIZE"],
                 DROP_REASONS["DROP_BAD_DEST"])

# lossy drops at admission that a random test may see under congestion
CONGESTION_REASONS = (DROP_REASONS["DROP_INGRESS"], DROP_REASONS["DROP_QUEUE_CELLS"],
                      DROP_REASONS["DROP_QUEUE_DESC"], DROP_REASONS["DROP_DESC_POOL"],
                      DROP_REASONS["DROP_PENDING_FULL"])


def build_parameters():
    """Parameters of the build under test, as set by the pytest function."""
    params = {}
    for name, default in FULL.items():
        params[name] = int(os.environ.get(f"TN_{name}", default))
    return params


def popcount(value):
    return bin(value).count("1")


def read(handle):
    """int(handle.value), without the cocotb value object when every bit is 0 or 1."""
    try:
        return int(handle._handle.get_signal_val_binstr(), 2)
    except ValueError:
        return int(handle.value)


def lanes(handle, width, ports):
    """The field of each of the given ports on a bus of equal lanes, port 0 in the low bits.

    Only those lanes are converted, so an unknown field of another port is never read.
    """
    mask = (1 << width) - 1
    # is_resolvable builds one object per bit, which costs more than a failed conversion
    try:
        whole = read(handle)
    except ValueError:
        pass
    else:
        return {port: (whole >> (width * port)) & mask for port in ports}
    bits = str(handle.value)
    fields = {}
    for port in ports:
        end = len(bits) - width * port
        text = bits[end - width:end]
        if text.strip("01"):
            raise AssertionError(f"{handle._name} of port {port} is {text} while it is read")
        fields[port] = int(text, 2)
    return fields


def stream_frame(data, error):
    """One packet for an AxiStreamSource, with tuser set on its last beat for an errored
    packet."""
    if not error:
        return AxiStreamFrame(data)
    last = (len(data) - 1) // BUS_BYTES * BUS_BYTES
    return AxiStreamFrame(data, tuser=[0] * last + [1] * (len(data) - last))


class ReadyBus(AxiStreamBus):
    """The egress signals that an AxiStreamSink needs to drive tready."""

    _optional_signals = ["tvalid", "tready", "tlast"]


class DrivenSignal:
    """A stream model's handle on a signal that only this model drives.

    A write of the value already driven is left out and a read returns the value driven,
    which saves most of the models' VPI calls. This holds only while nothing else writes
    the signal. After setimmediatevalue the value is read from the simulator again.
    """

    def __init__(self, handle):
        self.handle = handle
        self.driven = None

    def __len__(self):
        return len(self.handle)

    @property
    def value(self):
        if self.driven is None:
            return self.handle.value
        return self.driven

    @value.setter
    def value(self, value):
        if self.driven is None or value != self.driven:
            self.handle.value = value
            self.driven = value

    def setimmediatevalue(self, value):
        self.handle.setimmediatevalue(value)
        self.driven = None


class SampledSignal:
    """A stream model's handle on a design output, read as an int when every bit is 0 or 1
    and as the cocotb value otherwise."""

    def __init__(self, handle):
        self.handle = handle

    def __len__(self):
        return len(self.handle)

    @property
    def value(self):
        try:
            return int(self.handle._handle.get_signal_val_binstr(), 2)
        except ValueError:
            return self.handle.value


def model_bus(bus, driven=(), sampled=()):
    """Hand a stream model its bus with the signals in driven as DrivenSignal and those in
    sampled as SampledSignal."""
    for name in driven:
        setattr(bus, name, DrivenSignal(bus._signals[name]))
    for name in sampled:
        setattr(bus, name, SampledSignal(bus._signals[name]))
    return bus


def quiet_logger(bus):
    # cocotbext-axi logs every frame at INFO level
    logging.getLogger(f"cocotb.{bus._entity._name}.{bus._name}").setLevel(logging.WARNING)
    return bus


class Observer:
    """Hooks for a reference model; the environment calls them in order."""

    def on_ingress(self, packet, cycle):
        """A packet's last beat was accepted at its ingress port."""

    def on_egress(self, port, packet, mark, cycle):
        """A copy of packet left egress port with its ECN mark bit."""

    def on_reset(self):
        """Reset was asserted; every packet in flight is forgotten."""


class Scoreboard:
    """Matches every egress packet to exactly one sent packet, in flow order."""

    def __init__(self, log):
        self.log = log
        self.errors = []
        self.clear()

    def clear(self):
        self.sent = {}
        self.order = 0
        self.pending = {}
        self.delivered = 0
        self.skipped = []

    def error(self, text):
        if len(self.errors) < 50:
            self.log.error(text)
        self.errors.append(text)

    def add(self, pkt):
        pkt.order = self.order
        self.order += 1
        self.sent[pkt.key] = pkt
        for dest in pkt.destinations:
            self.pending.setdefault((pkt.port, pkt.tc, dest), deque()).append(pkt)

    def _find(self, port, data):
        ident = traffic.parse_tag(data)
        if ident is not None:
            pkt = self.sent.get(tuple(ident))
            if pkt is None:
                self.error(f"egress {port}: packet {ident} was never sent")
            return pkt
        # frames under 7 bytes carry only part of the tag, so take the oldest
        # equal one, preferring a packet that is not expected to be dropped
        best = None
        for (_, _, dest), queue in self.pending.items():
            if dest != port:
                continue
            for pkt in queue:
                if pkt.data != data:
                    continue
                rank = (bool(pkt.expect_drop), pkt.order)
                if best is None or rank < (bool(best.expect_drop), best.order):
                    best = pkt
        if best is None:
            self.error(f"egress {port}: unknown {len(data)}-byte frame {data[:16].hex()}")
        return best

    def deliver(self, port, data, mark, cycle):
        pkt = self._find(port, data)
        if pkt is None:
            return None
        if port not in pkt.destinations:
            self.error(f"egress {port}: packet {pkt.key} was sent to {pkt.destinations}")
            return None
        queue = self.pending.get((pkt.port, pkt.tc, port), deque())
        if pkt not in queue:
            self.error(f"egress {port}: packet {pkt.key} delivered twice or after a later "
                       f"packet of its flow")
            return None
        while queue[0] is not pkt:
            self.skipped.append((queue.popleft(), port))
        queue.popleft()
        if data != pkt.data:
            first = next(i for i in range(min(len(data), pkt.size) + 1)
                         if i >= len(data) or i >= pkt.size or data[i] != pkt.data[i])
            self.error(f"egress {port}: packet {pkt.key} has {len(data)} bytes, sent "
                       f"{pkt.size}, first difference at byte {first}")
        pkt.delivered.append((port, cycle, mark))
        self.delivered += 1
        return pkt

    def missing(self):
        """Copies not delivered, as (packet, egress port)."""
        lost = list(self.skipped)
        for (_, _, dest), queue in self.pending.items():
            lost.extend((pkt, dest) for pkt in queue)
        return lost

    def outstanding(self):
        """Copies still expected at an egress port."""
        return sum(1 for queue in self.pending.values() for pkt in queue
                   if not pkt.expect_drop)


class Env:
    """The MACs, the forwarding pipeline, pause, APB and the checks."""

    def __init__(self, dut, seed=1, line_rate=True, observer=None):
        self.dut = dut
        self.log = dut._log
        self.params = build_parameters()
        self.num_ports = len(dut.rx_tvalid_all)
        self.num_classes = len(dut.xoff_all) // self.num_ports
        assert self.num_ports == self.params["NUM_PORTS"], "build and test disagree on NUM_PORTS"
        assert self.num_classes == self.params["NUM_CLASSES"]
        self.num_cells = self.params["NUM_CELLS"]
        self.rng = random.Random(seed)
        self.line_rate = line_rate
        self.observer = observer or Observer()
        self.scoreboard = Scoreboard(self.log)
        self.cycle = 0
        self.in_reset = True
        self.reset_cycles = 0
        self.backpressure = 0.0
        self.flows = {}
        self.seq = {}
        self.group_masks = {}
        self.bus_rate_ports = set()
        # egress credit cap of the line-rate MACs, which a test may lower to narrow their bursts
        self.tx_credit_cap = CREDIT_CAP
        # ERROR_STATUS bits that a test sets on purpose
        self.allowed_errors = 0

        self.ports = [dut.g_port[p] for p in range(self.num_ports)]
        self._idle_inputs()
        # The clock starts low, so that reset is written before its first rising edge. The
        # flops of a netlist would otherwise miss an edge in the time step that writes reset.
        self.clock = Clock(dut.clk, CLOCK_PS, unit="ps")
        self.clock.start(start_high=False)

        # The sinks see a single 64-bit lane and no tkeep or tuser, because the egress
        # beats are read and checked in _cycle_loop. A sink reading every byte lane of
        # every port would cost more time than the rest of the environment.
        self.sources = []
        self.sinks = []
        for handle in self.ports:
            rx_bus = model_bus(AxiStreamBus.from_prefix(handle, "rx"),
                               driven=("tdata", "tvalid", "tlast", "tkeep", "tuser"),
                               sampled=("tready",))
            tx_bus = model_bus(ReadyBus.from_prefix(handle, "tx"), sampled=("tdata", "tlast"))
            source = AxiStreamSource(quiet_logger(rx_bus), dut.clk)
            sink = AxiStreamSink(quiet_logger(tx_bus), dut.clk, byte_lanes=1)
            # held in reset until Env.reset releases them, so nothing is driven before
            source.assert_reset(True)
            sink.assert_reset(True)
            self.sources.append(source)
            self.sinks.append(sink)
        self.regs = Registers(dut, dut.clk, seed=seed)
        self.regs.apb.log.setLevel("WARNING")
        self.cover = Cover(self, current_test_name())
        self.regs.observers.append(self.cover.on_register)

        self.pause_state = [0] * self.num_ports
        self.meta_wake = Event()
        self.xoff_edges = []
        self._reset_state()

        cocotb.start_soon(self._meta_driver())
        cocotb.start_soon(self._cycle_loop())
        cocotb.start_soon(self._wrap_sink_handshakes())

    async def _wrap_sink_handshakes(self):
        # The edge monitors of a sink take the handles of tvalid and tready when they start,
        # so those two are wrapped only at the first clock edge, when every monitor has started.
        await RisingEdge(self.dut.clk)
        for sink in self.sinks:
            model_bus(sink.bus, driven=("tready",), sampled=("tvalid",))

    # inputs and state

    def _idle_inputs(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_paddr.value = 0
        dut.apb_pwdata.value = 0
        dut.apb_pstrb.value = 0
        dut.apb_pprot.value = 0
        for handle in self.ports:
            handle.rx_tvalid.value = 0
            handle.rx_tdata.value = 0
            handle.rx_tkeep.value = 0
            handle.rx_tlast.value = 0
            handle.rx_tuser.value = 0
            handle.meta_valid.value = 0
            handle.meta_mcast.value = 0
            handle.meta_dest.value = 0
            handle.meta_tc.value = 0
            handle.meta_color.value = 0
            handle.meta_ecn.value = 0
            handle.meta_pg.value = 0
            handle.pause.value = 0
            handle.tx_tready.value = 0

    def _reset_state(self):
        self.schedule = [deque() for _ in range(self.num_ports)]
        self.meta_queue = [deque() for _ in range(self.num_ports)]
        self.meta_valid = [0] * self.num_ports
        self.inflight = [deque() for _ in range(self.num_ports)]
        self.rx_credit = [float(BUS_BYTES)] * self.num_ports
        self.tx_credit = [float(BUS_BYTES)] * self.num_ports
        self.tx_in_packet = [False] * self.num_ports
        self.tx_frames = [None] * self.num_ports
        self.rx_window_bytes = [0] * self.num_ports
        self.tx_window_bytes = [0] * self.num_ports
        self.rx_window_stalls = 0
        self.window = None
        self.last_tx_cycle = 0
        self.last_rx_cycle = 0
        self.prev_xoff = 0
        self.tx_held = {}
        self.first_rx_accept = None
        self.first_meta_accept = None
        self.release_cycle = None

    # reset and start

    async def reset(self, cycles=8, wait_init=True, on_release=None):
        """Assert reset for some cycles; every packet in flight is forgotten.

        on_release runs as reset is released, so that what it starts is
        presented in the first cycle after reset.
        """
        self.dut.rst_n.value = 0
        self.in_reset = True
        for model in self.sources + self.sinks:
            model.assert_reset(True)
            model.clear()
            model.pause = False
        self._reset_state()
        self.scoreboard.clear()
        self.observer.on_reset()
        self.cover.on_reset()
        for handle in self.ports:
            handle.meta_valid.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.release_cycle = self.cycle
        for model in self.sources + self.sinks:
            model.assert_reset(False)
        if on_release is not None:
            on_release()
        await RisingEdge(self.dut.clk)
        if wait_init:
            await self.regs.wait_init()
            self.log.info(f"STATUS.INIT_DONE read as set {self.cycle - self.release_cycle} "
                          f"cycles after reset")

    async def start(self):
        await self.reset(cycles=10)
        await self.check_params()

    async def check_params(self):
        p = self.params
        expected = (p["NUM_PORTS"] | (p["NUM_CLASSES"] << 8)
                    | ((p["NUM_CELLS"].bit_length() - 1) << 16)
                    | ((p["NUM_GROUPS"].bit_length() - 1) << 24))
        value = await self.regs.read("PARAMS")
        if value != expected:
            self.scoreboard.error(f"PARAMS reads {value:#010x}, expected {expected:#010x}")

    def watchdog(self, cycles):
        """Fail the test if it is still running after the given cycles."""
        async def expire():
            await ClockCycles(self.dut.clk, cycles)
            self.log.error(self.status())
            raise AssertionError(f"watchdog: test ran past its budget of {cycles} cycles")
        return cocotb.start_soon(expire())

    def status(self):
        return (f"cycle {self.cycle}: {sum(len(q) for q in self.schedule)} packets not started, "
                f"{sum(len(q) for q in self.inflight)} not accepted at ingress "
                f"(per port {[len(q) for q in self.inflight]}), "
                f"{self.scoreboard.outstanding()} copies outstanding, "
                f"last ingress beat in cycle {self.last_rx_cycle}, "
                f"last egress beat in cycle {self.last_tx_cycle}, "
                f"metadata words waiting {[len(q) for q in self.meta_queue]}, "
                f"rx valid/ready {self.dut.rx_tvalid_all.value}/{self.dut.rx_tready_all.value}, "
                f"meta valid/ready {self.dut.meta_valid_all.value}/"
                f"{self.dut.meta_ready_all.value}")

    # pause and xoff

    def set_pause(self, port, cls, value):
        mask = 1 << cls
        self.pause_state[port] = (self.pause_state[port] | mask) if value else (
            self.pause_state[port] & ~mask)
        self.ports[port].pause.value = self.pause_state[port]
        self.cover.on_pause(self.cycle, port, cls, int(bool(value)))

    def xoff_history(self, port=None, cls=None):
        return [edge for edge in self.xoff_edges
                if (port is None or edge[1] == port) and (cls is None or edge[2] == cls)]

    # traffic

    def flow_id(self, port, tc, dest):
        key = (port, tc, dest)
        if key not in self.flows:
            self.flows[key] = len(self.flows)
        return self.flows[key]

    def make_packet(self, port, dest, size, tc=0, pg=None, color=traffic.COLOR_GREEN,
                    ecn=False, error=False, start=0):
        flow = self.flow_id(port, tc, dest)
        seq = self.seq.get(flow, 0)
        self.seq[flow] = seq + 1
        data = traffic.frame_bytes(size, port, flow, seq, dest)
        pkt = Packet(port=port, flow=flow, seq=seq, dest=dest, tc=tc, data=data,
                     pg=tc if pg is None else pg, color=color, ecn=ecn, error=error,
                     start_cycle=start)
        # an oversized packet is known to be bad before its error flag arrives
        if size > traffic.MAX_PKT_BYTES:
            pkt.expect_drop = DROP_REASONS["DROP_OVERSIZE"]
        elif error:
            pkt.expect_drop = DROP_REASONS["DROP_ERROR"]
        elif dest >= self.num_ports:
            pkt.expect_drop = DROP_REASONS["DROP_BAD_DEST"]
        return pkt

    def make_multicast(self, port, group, copies=None, size=64, tc=0, pg=None, start=0,
                       **kwargs):
        """A multicast packet to group, expected at the ports in copies.

        Without copies, the ports are those last written to the group. A group
        out of range or never written with a port of this build is dropped as
        DROP_BAD_DEST.
        """
        pkt = self.make_packet(port, 0, size, tc=tc, pg=pg, start=start, **kwargs)
        pkt.mcast = True
        pkt.group = group
        mask = self.group_masks.get(group, 0) & ((1 << self.num_ports) - 1)
        if copies is None:
            copies = [e for e in range(self.num_ports) if mask >> e & 1]
        pkt.copies = tuple(copies)
        if not pkt.expect_drop and (group >= self.params["NUM_GROUPS"] or not mask):
            pkt.expect_drop = DROP_REASONS["DROP_BAD_DEST"]
        return pkt

    async def write_group(self, group, mask):
        """Write a group's port mask and remember it for make_multicast."""
        await self.regs.write_group(group, mask)
        self.group_masks[group] = mask

    def send(self, pkt):
        """Queue a packet on its ingress port; it starts no earlier than its start cycle."""
        self.schedule[pkt.port].append(pkt)

    def send_uniform(self, start, stop, load, sizes, classes=(0,), exclude_self=False,
                     hot=None, hot_fraction=0.0, error_rate=0.0):
        """Bernoulli arrivals on every port with uniform or hot-spot destinations."""
        count = 0
        for port in range(self.num_ports):
            for begin, size in traffic.bernoulli_schedule(self.rng, start, stop, load, sizes,
                                                          self.line_rate):
                if hot is not None:
                    dest = traffic.hot_spot_dest(self.rng, self.num_ports, hot, hot_fraction)
                else:
                    dest = traffic.uniform_dest(self.rng, self.num_ports, port, exclude_self)
                tc = self.rng.choice(classes)
                error = self.rng.random() < error_rate
                self.send(self.make_packet(port, dest, size, tc=tc, error=error, start=begin))
                count += 1
        return count

    def send_mesh(self, start, stop, sizes, classes=(0,)):
        """Back-to-back arrivals on every port, destinations in the fully meshed rotation."""
        count = 0
        for port in range(self.num_ports):
            arrivals = traffic.bernoulli_schedule(self.rng, start, stop, 1.0, sizes,
                                                  self.line_rate)
            for index, (begin, size) in enumerate(arrivals):
                dest = traffic.mesh_dest(self.num_ports, port, index)
                tc = self.rng.choice(classes)
                self.send(self.make_packet(port, dest, size, tc=tc, start=begin))
                count += 1
        return count

    def send_multicast_mix(self, start, stop, load, sizes, groups, fraction, classes=(0,),
                           ecn=0.0, error_rate=0.0):
        """Bernoulli arrivals on every port; a fraction of them goes to a random group
        of those given, the rest to a uniform unicast port."""
        count = 0
        for port in range(self.num_ports):
            for begin, size in traffic.bernoulli_schedule(self.rng, start, stop, load, sizes,
                                                          self.line_rate):
                tc = self.rng.choice(classes)
                extra = dict(ecn=self.rng.random() < ecn,
                             error=self.rng.random() < error_rate)
                if self.rng.random() < fraction:
                    pkt = self.make_multicast(port, self.rng.choice(groups), size=size, tc=tc,
                                              start=begin, **extra)
                else:
                    dest = traffic.uniform_dest(self.rng, self.num_ports, port)
                    pkt = self.make_packet(port, dest, size, tc=tc, start=begin, **extra)
                self.send(pkt)
                count += 1
        return count

    def _feed(self, cycle):
        """Start the next packet of every port whose source has nothing waiting; a packet
        becomes due in the cycle after its start cycle."""
        for port, queue in enumerate(self.schedule):
            if queue and queue[0].start_cycle < cycle and not self.sources[port].count():
                self.launch(queue.popleft())

    def launch(self, pkt):
        """Hand a packet and its metadata word to the port models at once."""
        self.scoreboard.add(pkt)
        self.inflight[pkt.port].append(pkt)
        self.meta_queue[pkt.port].append(pkt)
        self.meta_wake.set()
        self.sources[pkt.port].send_nowait(stream_frame(pkt.data, pkt.error))

    def feeding(self):
        return any(self.schedule) or any(not s.idle() for s in self.sources) or any(
            self.inflight)

    async def _meta_driver(self):
        """Forwarding-pipeline model: one metadata word per packet, in packet order."""
        dut = self.dut
        while True:
            if not any(self.meta_valid) and not any(self.meta_queue):
                self.meta_wake.clear()
                await self.meta_wake.wait()
            await RisingEdge(dut.clk)
            if self.in_reset:
                continue
            ready = read(dut.meta_ready_all)
            for port in range(self.num_ports):
                handle = self.ports[port]
                if self.meta_valid[port] and (ready >> port) & 1:
                    self.meta_queue[port].popleft()
                    self.meta_valid[port] = 0
                if not self.meta_valid[port]:
                    if self.meta_queue[port]:
                        pkt = self.meta_queue[port][0]
                        handle.meta_mcast.value = int(pkt.mcast)
                        handle.meta_dest.value = pkt.group if pkt.mcast else pkt.dest
                        handle.meta_tc.value = pkt.tc
                        handle.meta_color.value = pkt.color
                        handle.meta_ecn.value = int(pkt.ecn)
                        handle.meta_pg.value = pkt.pg
                        handle.meta_valid.value = 1
                        self.meta_valid[port] = 1
                    else:
                        handle.meta_valid.value = 0

    def _collect(self, port, data, keep, last, user, cycle):
        """Add one egress beat to the frame of its port and hand a whole frame to the
        scoreboard."""
        frame = self.tx_frames[port]
        if frame is None:
            # bytes, tuser of the first beat, tuser changed, tkeep already reported
            frame = self.tx_frames[port] = [bytearray(), user, False, False]
        if user != frame[1]:
            frame[2] = True
        full = (1 << BUS_BYTES) - 1
        if keep == full:
            frame[0] += data.to_bytes(BUS_BYTES, "little")
        else:
            lanes = [(keep >> lane) & 1 for lane in range(BUS_BYTES)]
            beat = data.to_bytes(BUS_BYTES, "little")
            frame[0] += bytes(beat[lane] for lane in range(BUS_BYTES) if lanes[lane])
            if not last and not frame[3]:
                self.scoreboard.error(f"egress {port}: tkeep {lanes} before the last beat")
                frame[3] = True
        if not last:
            return
        self.tx_frames[port] = None
        count = popcount(keep)
        if not frame[3] and (count == 0 or keep != (1 << count) - 1):
            lanes = [(keep >> lane) & 1 for lane in range(BUS_BYTES)]
            self.scoreboard.error(f"egress {port}: last-beat tkeep {lanes} is not "
                                  f"contiguous from byte 0")
        if frame[2]:
            self.scoreboard.error(f"egress {port}: tuser changes inside a packet")
        pkt = self.scoreboard.deliver(port, bytes(frame[0]), frame[1], cycle)
        if pkt is not None:
            self.observer.on_egress(port, pkt, frame[1], cycle)

    async def _cycle_loop(self):
        """Once per clock: line-rate pacing, beat checks, byte counts and XOFF edges.

        A port may take a beat while its wire credit is not negative. The
        credit grows by the line rate every cycle, up to CREDIT_CAP, and each
        beat costs its bytes, plus 20 on the last beat.
        """
        dut = self.dut
        ports = range(self.num_ports)
        keep_mask = (1 << BUS_BYTES) - 1
        edge = RisingEdge(dut.clk)
        rst_n = dut.rst_n._handle.get_signal_val_binstr
        rx_tvalid, rx_tready = dut.rx_tvalid_all, dut.rx_tready_all
        rx_tlast, rx_tkeep = dut.rx_tlast_all, dut.rx_tkeep_all
        meta_valid, meta_ready_all = dut.meta_valid_all, dut.meta_ready_all
        tx_tvalid, tx_tready = dut.tx_tvalid_all, dut.tx_tready_all
        xoff_all = dut.xoff_all
        psel, penable, pready = dut.apb_psel, dut.apb_penable, dut.apb_pready
        while True:
            await edge
            self.cycle += 1
            cycle = self.cycle
            in_window = self.window is not None and self.window[0] <= cycle < self.window[1]

            if self.in_reset or rst_n() == "0":
                # outputs take their reset values at the first edge with reset low, and a
                # netlist started from X has unknown outputs before it, so they are read after
                self.reset_cycles += 1
                if self.reset_cycles > 1:
                    self._check_reset_outputs(cycle, read(rx_tready), read(meta_ready_all))
                if not self.in_reset:
                    self._feed(cycle)
                continue

            rx_valid = read(rx_tvalid)
            rx_ready = read(rx_tready)
            meta_ready = read(meta_ready_all)
            self.reset_cycles = 0

            # a packet started now is presented from the next edge on
            self._feed(cycle)

            # cocotbext-apb reads unknown bits of o_prdata as zero, so a completed read is
            # checked here
            if read(psel) and read(penable) and read(pready):
                if int(dut.apb_pwrite.value):
                    self.cover.on_apb_write(int(dut.apb_paddr.value),
                                            int(dut.apb_pwdata.value))
                elif not dut.apb_prdata.value.is_resolvable:
                    raise AssertionError(f"cycle {cycle}: o_prdata is {dut.apb_prdata.value} "
                                         f"in a completed read")

            meta_fire = read(meta_valid) & meta_ready
            if meta_fire and self.first_meta_accept is None:
                self.first_meta_accept = cycle

            # ingress
            rx_fire = rx_valid & rx_ready
            if rx_fire:
                self.last_rx_cycle = cycle
                if self.first_rx_accept is None:
                    self.first_rx_accept = cycle
                rx_last = read(rx_tlast) & rx_fire
                rx_keep = read(rx_tkeep) if rx_last else 0
                for port in ports:
                    if not (rx_fire >> port) & 1:
                        continue
                    if (rx_last >> port) & 1:
                        size = popcount((rx_keep >> (BUS_BYTES * port)) & keep_mask)
                        self.rx_credit[port] -= size + WIRE_OVERHEAD
                        if self.inflight[port]:
                            pkt = self.inflight[port].popleft()
                            pkt.accept_cycle = cycle
                            self.observer.on_ingress(pkt, cycle)
                            self.cover.on_ingress(pkt, cycle)
                    else:
                        size = BUS_BYTES
                        self.rx_credit[port] -= size
                    if in_window:
                        self.rx_window_bytes[port] += size
            if in_window:
                self.rx_window_stalls += popcount(rx_valid & ~rx_ready)
            for port in ports:
                if self.line_rate and port not in self.bus_rate_ports:
                    credit = min(self.rx_credit[port] + LINE_BYTES_PER_CYCLE, CREDIT_CAP)
                    self.rx_credit[port] = credit
                    self.sources[port].pause = credit < 0
                else:
                    self.sources[port].pause = False

            # egress
            tx_valid = read(tx_tvalid)
            tx_ready = read(tx_tready)
            tx_fire = tx_valid & tx_ready
            beats = {}
            if tx_valid:
                self.last_tx_cycle = cycle
                beats = self._tx_beats(tx_valid)
            stalled = tx_valid & ~tx_ready
            if stalled or self.tx_held:
                self._check_held_beats(cycle, tx_valid, stalled, beats)
            for port in ports:
                valid = (tx_valid >> port) & 1
                if self.tx_in_packet[port] and not valid:
                    self.scoreboard.error(f"cycle {cycle}: egress {port} dropped tvalid "
                                          f"inside a packet")
                    self.tx_in_packet[port] = False
                if valid:
                    self.tx_in_packet[port] = True
                if (tx_fire >> port) & 1:
                    data, keep, last, user = beats[port]
                    self._collect(port, data, keep, last, user, cycle)
                    if last:
                        size = popcount(keep)
                        self.tx_credit[port] -= size + WIRE_OVERHEAD
                        self.tx_in_packet[port] = False
                        # the frames that the sink collects are not used
                        self.sinks[port].clear()
                    else:
                        size = BUS_BYTES
                        self.tx_credit[port] -= size
                    if in_window:
                        self.tx_window_bytes[port] += size
                if self.line_rate:
                    credit = min(self.tx_credit[port] + LINE_BYTES_PER_CYCLE,
                                 self.tx_credit_cap)
                    self.tx_credit[port] = credit
                    hold = credit < 0
                else:
                    hold = False
                if self.backpressure and self.rng.random() < self.backpressure:
                    hold = True
                self.sinks[port].pause = hold

            # xoff edges
            xoff = read(xoff_all)
            changed = xoff ^ self.prev_xoff
            if changed:
                for bit in range(self.num_ports * self.num_classes):
                    if (changed >> bit) & 1:
                        port, group = divmod(bit, self.num_classes)
                        self.xoff_edges.append((cycle, port, group, (xoff >> bit) & 1))
                        self.cover.on_xoff(port, group, (xoff >> bit) & 1)
                self.prev_xoff = xoff

    def _check_reset_outputs(self, cycle, rx_ready, meta_ready):
        dut = self.dut
        levels = {
            "o_rx_tready": rx_ready,
            "o_meta_ready": meta_ready,
            "o_tx_tvalid": int(dut.tx_tvalid_all.value),
            "o_xoff": int(dut.xoff_all.value),
            "o_irq": int(dut.irq.value),
            "o_pready": int(dut.apb_pready.value),
            "o_pslverr": int(dut.apb_pslverr.value),
        }
        for name, value in levels.items():
            if value:
                self.scoreboard.error(f"cycle {cycle}: {name} is {value:#x} during reset")

    def _tx_beats(self, tx_valid):
        """The beat of every port with o_tx_tvalid high, as (data, keep, last, user)."""
        dut = self.dut
        ports = [port for port in range(self.num_ports) if (tx_valid >> port) & 1]
        data = lanes(dut.tx_tdata_all, 8 * BUS_BYTES, ports)
        keep = lanes(dut.tx_tkeep_all, BUS_BYTES, ports)
        last = lanes(dut.tx_tlast_all, 1, ports)
        user = lanes(dut.tx_tuser_all, 1, ports)
        return {port: (data[port], keep[port], last[port], user[port]) for port in ports}

    def _check_held_beats(self, cycle, tx_valid, stalled, beats):
        """A beat offered and not taken must be offered again unchanged."""
        for port, held in list(self.tx_held.items()):
            if not (tx_valid >> port) & 1 or beats[port] != held:
                self.scoreboard.error(f"cycle {cycle}: egress {port} changed a beat that was "
                                      f"not yet taken")
        self.tx_held = {port: beats[port] for port in range(self.num_ports)
                        if (stalled >> port) & 1}

    # end of test

    async def drain(self, quiet=1000, budget=200000):
        """Wait until every packet has entered and every egress has gone quiet, then
        check ERROR_STATUS and take the cover points."""
        clk = self.dut.clk
        waited = 0
        while self.feeding():
            await ClockCycles(clk, 16)
            waited += 16
            if waited > budget:
                raise AssertionError(f"ingress still busy after {budget} cycles: "
                                     f"{sum(len(q) for q in self.schedule)} packets not started, "
                                     f"{sum(len(q) for q in self.inflight)} not accepted")
        # quiet is measured from this call on too, so a block that was idle
        # before it (a paused port, say) gets the full time to restart
        called = self.cycle
        while True:
            await ClockCycles(clk, 16)
            waited += 16
            if self.scoreboard.outstanding() == 0 and self.cycle - self.last_tx_cycle > 64:
                break
            if self.cycle - max(self.last_tx_cycle, self.last_rx_cycle, called) > quiet:
                break
            if waited > budget:
                raise AssertionError(f"egress still busy after {budget} cycles")
        # let the counters see the last frees
        await ClockCycles(clk, 64)
        await self.check_error_status()
        await self.cover.collect()

    async def check_error_status(self):
        """ERROR_STATUS reads zero, or only the bits a test provoked on purpose."""
        value = await self.regs.read("ERROR_STATUS")
        unexpected = value & ~self.allowed_errors
        if unexpected:
            names = [name for name, bit in ERROR_BITS.items() if unexpected & bit]
            self.scoreboard.error(f"ERROR_STATUS is {value:#x} after drain ({', '.join(names)})")
        return value

    async def free_count_after(self, expected, cycles):
        """FREE_COUNT once it reads expected or the cycles have passed."""
        settle = self.cycle + cycles
        free = await self.regs.read("FREE_COUNT")
        while free != expected and self.cycle < settle:
            await ClockCycles(self.dut.clk, 32)
            free = await self.regs.read("FREE_COUNT")
        return free

    async def check_idle_counters(self):
        """After drain every cell is free and every accounting counter is zero."""
        regs = self.regs
        # the release engine may still be walking dropped chains
        free = await self.free_count_after(self.num_cells, 4000)
        if free != self.num_cells:
            self.scoreboard.error(f"FREE_COUNT is {free} after drain, expected {self.num_cells}")
        for name in ("SHARED_USED", "HEADROOM_USED", "DESC_USED"):
            value = await regs.read(name)
            if value:
                self.scoreboard.error(f"{name} is {value} after drain")
        for port in range(self.num_ports):
            for entry in range(self.num_classes):
                for name in ("ING_CELLS", "ING_DESC", "Q_CELLS", "Q_DESC"):
                    value = await regs.read(name, port=port, entry=entry)
                    if value:
                        self.scoreboard.error(f"{name}[{port}][{entry}] is {value} after drain")

    async def check_pending_idle(self):
        """After drain the pending queue holds no entry."""
        value = await self.regs.read("PEND_USED")
        if value:
            self.scoreboard.error(f"PEND_USED is {value} after drain")

    async def check_drops(self, allow_congestion=False):
        """Every copy not delivered is counted in exactly one drop counter.

        A packet dropped whole before queueing counts once, whatever its copy
        count. A copy lost without a known reason counts once per copy.
        """
        counts = await self.regs.drop_counts()
        expected = [0] * NUM_DROP_REASONS
        unexplained = []
        dropped = set()
        for pkt, port in self.scoreboard.missing():
            if pkt.expect_drop:
                if pkt.key not in dropped:
                    dropped.add(pkt.key)
                    expected[pkt.expect_drop] += 1
            else:
                unexplained.append((pkt, port))
        for pkt in self.scoreboard.sent.values():
            # a multicast packet to an empty group has no copy to miss
            if pkt.expect_drop and not pkt.destinations and pkt.key not in dropped:
                dropped.add(pkt.key)
                expected[pkt.expect_drop] += 1
            if pkt.expect_drop and pkt.delivered:
                self.scoreboard.error(f"packet {pkt.key} should have been dropped as "
                                      f"{DROP_NAMES[pkt.expect_drop]} but left on "
                                      f"{[d[0] for d in pkt.delivered]}")
        for code in KNOWN_REASONS:
            if counts[code] != expected[code]:
                self.scoreboard.error(f"DROP_COUNT[{DROP_NAMES[code]}] is {counts[code]}, "
                                      f"expected {expected[code]}")
        if unexplained and not allow_congestion:
            for pkt, port in unexplained[:10]:
                self.scoreboard.error(f"packet {pkt.key} ({pkt.size} bytes, class {pkt.tc}, "
                                      f"taken at ingress in cycle {pkt.accept_cycle}) "
                                      f"never left egress {port}")
        if allow_congestion:
            congestion = sum(counts[code] for code in CONGESTION_REASONS)
            if congestion != len(unexplained):
                self.scoreboard.error(f"{len(unexplained)} copies lost in congestion, "
                                      f"drop counters show {congestion}")
        lost = sum(expected) + len(unexplained)
        if sum(counts) != lost:
            self.scoreboard.error(f"drop counters total {sum(counts)} "
                                  f"({self._show(counts)}), expected {lost}")
        return counts

    @staticmethod
    def _show(counts):
        return ", ".join(f"{DROP_NAMES.get(c, c)}={n}" for c, n in enumerate(counts) if n)

    async def finish(self, allow_congestion=False):
        """Drain, then the drop and counter checks, then fail on any error."""
        await self.drain()
        counts = await self.check_drops(allow_congestion)
        await self.check_idle_counters()
        self.log.info(f"sent {len(self.scoreboard.sent)} packets, delivered "
                      f"{self.scoreboard.delivered} copies, drops {self._show(counts) or 'none'}")
        self.assert_clean()

    def assert_clean(self):
        errors = self.scoreboard.errors
        assert not errors, f"{len(errors)} errors, first: {errors[0]}"

    # throughput

    def open_window(self, start, length):
        self.window = (start, start + length)

    def throughput(self):
        """Offered, taken, delivered and ideal output-queued bytes in the window.

        Offered bytes are the data bytes that the sources present in the window by
        their schedules, and taken bytes those of the ingress beats taken (tvalid and
        tready high), both without the wire overhead.
        """
        start, stop = self.window
        sent = list(self.scoreboard.sent.values())
        carried = [pkt for pkt in sent if pkt.accept_cycle is not None and not pkt.expect_drop]
        ideal = traffic.ideal_output_queued(carried, start, stop)
        rates = [LINE_BYTES_PER_CYCLE if self.line_rate and port not in self.bus_rate_ports
                 else BUS_BYTES for port in range(self.num_ports)]
        offered = traffic.presented_bytes(sent, start, stop, rates)
        taken = sum(self.rx_window_bytes)
        delivered = sum(self.tx_window_bytes)
        return {
            "window_cycles": stop - start,
            "offered_bytes": round(offered),
            "taken_bytes": taken,
            "taken_over_offered": taken / offered if offered else 0.0,
            "delivered_bytes": delivered,
            "ideal_bytes": round(ideal),
            "ratio": delivered / ideal if ideal else 0.0,
            "delivered_over_offered": delivered / offered if offered else 0.0,
            "ideal_over_offered": ideal / offered if offered else 0.0,
            "ingress_stalls": self.rx_window_stalls,
            "offered_gbps_per_port": offered * 8 / ((stop - start) * CLOCK_PS * 1e-3)
            / self.num_ports,
        }


# prefixes of the whole-vector buses of tn_tb
BUSES = {"rx": "rx_t", "tx": "tx_t", "meta": "meta_"}


class HandshakeProbe:
    """Cycles of the handshakes of one port on one bus, sampled at the falling edge.

    A packet begins when its first beat is presented and ends when its last beat is taken.
    The metadata bus has no last bit, so each of its words is a packet of one beat.
    """

    def __init__(self, env, port, bus):
        dut = env.dut
        prefix = BUSES[bus]
        self.env = env
        self.port = port
        self.bit = 1 << port
        self.valid = getattr(dut, f"{prefix}valid_all")
        self.ready = getattr(dut, f"{prefix}ready_all")
        self.last = getattr(dut, f"{prefix}last_all") if bus != "meta" else None
        self.running = True
        self.restart()
        cocotb.start_soon(self._run())

    def restart(self):
        self.transfers = []
        self.first_beats = []
        self.gaps = []
        self.end = None

    async def _run(self):
        clk = self.env.dut.clk
        presented = False
        taken = False
        while self.running:
            await FallingEdge(clk)
            valid = read(self.valid) & self.bit
            if valid and not presented:
                presented = True
                if self.end is not None:
                    self.gaps.append(self.env.cycle - self.end)
            if not valid & read(self.ready):
                continue
            self.transfers.append(self.env.cycle)
            if not taken:
                self.first_beats.append(self.env.cycle)
            taken = True
            if self.last is None or lanes(self.last, 1, [self.port])[self.port]:
                presented = False
                taken = False
                self.end = self.env.cycle


# shared by the test modules below dv/top

def record_result(name, figures):
    """Merge figures into results.json beside the build folders of the tests."""
    import fcntl
    import json
    from pathlib import Path

    # the runner starts each simulator in its own folder, and several may write at once
    path = Path.cwd().parent / "results.json"
    with open(path.with_suffix(".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        results = json.loads(path.read_text()) if path.exists() else {}
        results[name] = figures
        path.write_text(json.dumps(results, indent=2, sort_keys=True) + "\n")


def top_sources():
    """Sources of the one model per parameter set that every top-level test shares.

    The assertion switch and the forceable registers of test_errors.py are in every build,
    because a build of their own would cost a second compile at each size.
    """
    from pathlib import Path

    import tn_runner

    here = Path(__file__).resolve().parent
    return tn_runner.file_list() + [here / "tn_tb.sv", here / "tn_assert_quiet.sv",
                                    here / "tn_errors.vlt", here / tn_runner.PUBLIC_CONTROL]


class ExpectedShortfall(Exception):
    """Raised by a test on the shortfall that its expected-failure mark documents, once every
    other check has passed, and again in pytest when that was the run's only failure."""


def documented_shortfall(error, build_name, test_name):
    """The message of a failed run whose every failed testcase raised ExpectedShortfall."""
    from pathlib import Path
    from xml.etree import ElementTree

    import tn_runner

    # the cocotb runner leaves pytest by sys.exit(1) when a testcase failed, and with the
    # simulator's own code when that was not zero
    if error.code != 1:
        return None
    # the folder of tn_runner.run and the file name that the cocotb runner gives a pytest run
    root = Path(os.environ.get("TN_BUILD_DIR", tn_runner.COVERAGE_DIR / "models"
                               if tn_runner.COVERAGE else tn_runner.ROOT / "build"))
    runs = "measure" if os.environ.get("TN_MEASURE") == "1" else "runs"
    node = os.environ.get("PYTEST_CURRENT_TEST", "").rsplit(":", 1)[-1].split(" ", 1)[0]
    results = root / build_name / runs / test_name / f"{node}.result.xml"
    if not results.is_file():
        return None
    failures = [item for case in ElementTree.parse(results).getroot().iter("testcase")
                for item in case if item.tag in ("failure", "error")]
    if not failures or any(item.get("type") != ExpectedShortfall.__name__ for item in failures):
        return None
    return "; ".join(item.get("message", "") for item in failures)


def run_top_test(setenv, module, build, testcase, test_name):
    """Run cocotb tests of a dv/top module on the shared build of its parameter set, and give
    a run whose every failure raised ExpectedShortfall back to pytest as that exception."""
    from pathlib import Path

    import tn_runner

    params = {"small": SMALL, "full": FULL}[build]
    for name, value in params.items():
        setenv(f"TN_{name}", str(value))
    try:
        tn_runner.run(
            toplevel="tn_tb",
            sources=top_sources(),
            test_module=module,
            build_name=f"top_{build}",
            parameters=params,
            testcase=testcase,
            test_dirs=[Path(__file__).resolve().parent],
            test_name=test_name,
        )
    except SystemExit as error:
        shortfall = documented_shortfall(error, f"top_{build}", test_name)
        if shortfall is None:
            raise
        raise ExpectedShortfall(shortfall) from None


def run_top_module(monkeypatch, module, build, testcase):
    """Run one cocotb test of a dv/top module on the shared build of its parameter set."""
    run_top_test(monkeypatch.setenv, module, build, testcase, f"{module}_{testcase}")
