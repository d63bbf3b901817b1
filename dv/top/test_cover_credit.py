"""Congestion drops credited to a class of packet by the top-level cover points, run on
hand-made scoreboards without a simulator."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from cover import Cover  # noqa: E402
from regs import DROP_REASONS, address  # noqa: E402
from traffic import Packet  # noqa: E402

LOSSLESS_PG = 1


class Board:
    def __init__(self, packets):
        self.sent = {pkt.key: pkt for pkt in packets}

    def missing(self):
        return [(pkt, port) for pkt in self.sent.values() for port in pkt.destinations
                if port not in [d[0] for d in pkt.delivered]]


class FakeEnv:
    def __init__(self, packets):
        self.scoreboard = Board(packets)
        self.cycle = 10


def packet(seq, pg, copies=None, delivered=(), expect_drop=0):
    pkt = Packet(port=0, flow=0, seq=seq, dest=1, tc=0, data=b"", pg=pg, accept_cycle=100,
                 expect_drop=expect_drop)
    if copies is not None:
        pkt.mcast = True
        pkt.copies = tuple(copies)
    pkt.delivered = [(port, 200, 0) for port in delivered]
    return pkt


def credited(packets, counts):
    env = FakeEnv(packets)
    cover = Cover(env, "credit")
    cover.on_apb_write(address("PG_LOSSLESS", LOSSLESS_PG), 1)
    cover.on_apb_write(address("CTRL"), 1)
    delta = [0] * 16
    for reason, count in counts.items():
        delta[DROP_REASONS[reason]] = count
    cover._drops(delta)
    Cover.runs.remove(cover)
    return {point for point, hits in cover.hits.items() if hits}


def test_mixed_classes_forced_by_count():
    """Three pending-full drops against two lost multicast packets and one lost unicast
    packet can only be all three, so both classes are credited."""
    packets = [packet(0, LOSSLESS_PG, copies=(1, 2)), packet(1, LOSSLESS_PG, copies=(2, 3)),
               packet(2, LOSSLESS_PG), packet(3, LOSSLESS_PG, copies=(1, 2), delivered=(1, 2))]
    hits = credited(packets, {"DROP_PENDING_FULL": 3})
    assert hits == {"drop.pending_full.lossless.multicast", "drop.pending_full.lossless.unicast"}


def test_mixed_classes_not_forced():
    """One drop that either lost packet can explain is credited to neither."""
    packets = [packet(0, LOSSLESS_PG, copies=(1, 2)), packet(1, LOSSLESS_PG)]
    assert credited(packets, {"DROP_PENDING_FULL": 1}) == set()


def test_partial_multicast_is_no_packet_drop():
    """A multicast packet that left on one port lost a copy, not the packet, so a packet
    check count falls on the unicast packet alone."""
    packets = [packet(0, 0, copies=(1, 2), delivered=(1,)), packet(1, 0)]
    assert credited(packets, {"DROP_DESC_POOL": 1}) == {"drop.desc_pool.lossy.unicast"}


def test_copy_drops_count_copies():
    """Two queue drops against a lost two-copy multicast packet and a lost unicast packet
    need a multicast copy but not the unicast packet."""
    packets = [packet(0, 0, copies=(1, 2)), packet(1, 0)]
    assert credited(packets, {"DROP_QUEUE_CELLS": 2}) == {"drop.queue_cells.lossy.multicast"}
    assert credited(packets, {"DROP_QUEUE_CELLS": 3}) == {"drop.queue_cells.lossy.multicast",
                                                          "drop.queue_cells.lossy.unicast"}


def test_expected_drops_are_taken_out():
    """A drop the test expected is credited by itself and leaves nothing to the others."""
    packets = [packet(0, 0, expect_drop=DROP_REASONS["DROP_PENDING_FULL"]),
               packet(1, LOSSLESS_PG, copies=(1, 2))]
    assert credited(packets, {"DROP_PENDING_FULL": 1}) == {"drop.pending_full.lossy.unicast"}
    assert credited(packets, {"DROP_PENDING_FULL": 2}) == {
        "drop.pending_full.lossy.unicast", "drop.pending_full.lossless.multicast"}
