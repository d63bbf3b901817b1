tn_egr
======

tn_egr turns selected descriptors into egress streams, frees the cells it has
read and walks the chains of dropped packets for tn_adm. It is built from four
modules. ``tn_egr_port`` is the engine of one egress port and is instantiated
``NUM_PORTS`` times. ``tn_egr_rel`` is the release engine with its input
queue, and ``tn_egr_rel_lane`` is one of its two walker lanes. ``tn_egr``
steers descriptors and read returns to the ports and arbitrates the two free
lanes and the two discard event lanes.

Port engine
-----------

A descriptor on ``i_deq_desc`` goes to port ``qid >> log2(NUM_CLASSES)``. Both
lanes may carry descriptors for one port in the same cycle, and they are taken
in lane order. Each port has three packet contexts, used in selection order.
The scheduler's credits allow ``SEL_DEPTH`` packets that have not started, and
the third context holds the packet being sent or discarded.

Cells are read in chain order. The first read of a packet uses ``desc.head``,
and every later read uses the ``next`` field of the previous return, so a
context has at most one read in flight. A read request is registered on
``o_rd_req`` and ``o_rd_cell`` and held until ``i_rd_gnt``. The contexts
share one request register, with the oldest context served first, and the
port never has more than two reads between request and return. Returns are
matched to their context and slot through a two-entry tag FIFO, because
tn_buf returns a port's reads in grant order.

A context walking a chain issues one read every *L* + 2 cycles, where *L* is
tn_buf's return latency counted from the grant. With the five-cycle latency
of tn_buf a cell read takes seven cycles, against sixteen cycles to send a
full cell.

Cell storage
------------

Each port holds five 1,024-bit cell slots in flops. A slot is taken when a
read is issued and given back when the last beat of its cell has been loaded
into the output register. A context may hold at most three cells, counting
the one in flight, which is enough for the packet being sent and the first
two cells of the next one. A younger context takes a slot only if the slots
left over still cover what the older contexts need to reach three cells (or
the rest of their packet), so the packet being sent never waits for a slot
taken by a later one.

With three cells, the next read of a long packet is issued as soon as the
previous one returns and a slot is free, and it then has two cell times (32
cycles) to come back. At tn_buf's latency this covers a grant wait of up to
25 cycles for a single read, and two consecutive reads that each wait the
16-cycle grant bound.

With two short packets buffered behind the one being sent, the next packet's
cells are normally read before the current packet ends. The unit testbench
measured no idle cycle between packets at line rate once each port has sent
its first three packets.

Transmit
--------

The context at the send pointer starts when it holds its first two cells, or
its only cell. The first beat is loaded into the output register in the same
cycle, and ``o_desc_taken`` pulses in the next. Beat *k* of a cell is bits
``[64*k +: 64]``. The output register is loaded whenever it is empty or its
beat is taken, so a beat stays stable while ``i_tx_tready`` is low.

=================== ===========================================================
output              value
=================== ===========================================================
``o_tx_tdata``      beat of the cell in the first slot of the sending context
``o_tx_tkeep``      all ones, except ``(bytes - 1) mod 8 + 1`` low bytes on the
                    last beat
``o_tx_tlast``      set on beat ``(bytes - 1) / 8`` of the packet
``o_tx_tuser``      ``desc.mark`` on every beat
=================== ===========================================================

Frees
-----

Every cell of a packet is freed when its read returns, since its data is then
held in a slot. The free carries the return's address and the ingress port
and group of the descriptor that owns the read. The two return lanes map onto
the two free lanes, so inline frees never exceed the free slots and need no
FIFO. Copies with ``desc.shared`` set are treated as single copies in this
build, which is correct only while multicast is not built.

``o_free`` is registered. Inline frees are placed first, in return lane
order, and the release engine fills the lanes left over, alternating which of
its lanes goes first.

Flush
-----

While ``i_flush[p]`` is set, a context that reaches the send pointer before
it has started is discarded instead of sent. ``o_desc_taken`` pulses as for a
start, the chain is read with ordinary data reads, and each cell is dropped
from its slot, at most one per cycle, after it has been freed at its return.
When the last cell has been dropped the port raises one ``DROP_FLUSH`` event
with ``queue_valid``, the queue, and the ingress port and group of the
descriptor. A packet whose first beat has been presented is completed
normally.

Each port holds one pending event. ``tn_egr`` forwards up to two per cycle on
``o_disc_evt``, the lowest and the highest waiting port, and a port whose
event is still pending holds back the end of its next discard.

``o_port_idle[p]`` is registered and set when port *p* has no context in use,
no beat in its output register and no pending discard event.

Release engine
--------------

Chains from ``i_rel`` enter a 64-entry queue in flops, two per cycle in lane
order. ``o_rel_ready`` is registered and falls once the queue holds more than
44 entries, which leaves room for the two entries of the cycle it falls and
``PKT_SKID`` entries after, with two to spare.

Up to two chains per cycle leave the queue for the two lanes, each lane with
eight walkers. A walker holds the current cell of its chain, the cells left,
and the ingress port and group. A walker whose current cell is not the last
one requests a link read on its lane's ``o_lnk_req``, which is registered and
held until ``i_lnk_gnt``. When the link returns, the walker is found by
address, the cell is pushed into the lane's free FIFO, and the walker moves to
the next cell. The last cell of a chain needs no link read and is pushed
directly when no link return uses the FIFO in that cycle. No cell is freed
before its link has been read, so a freed cell can be reallocated and its link
rewritten without harm.

=========================== ============================================
sizing                      value
=========================== ============================================
queue                       64 chains
walkers                     8 per lane
free FIFO                   16 cells per lane
link reads per walker       one per *L* + 2 cycles
=========================== ============================================

A link read is issued only while the lane's free FIFO has room for every link
read in flight and one last cell, so a return always finds room. With *L* = 5
the eight walkers of a lane issue up to 8/7 link reads per cycle, which
exceeds the lane's share of the free slots. The unit testbench measured 1.88
frees per cycle for chains of one to 20 cells with every free slot available.

Assertions
----------

* A port has at most two reads between request and return, and a return
  arrives only with a read outstanding.
* Read and link requests are held until granted.
* Every descriptor finds a free context.
* The slots in use equal the cells held plus the reads in flight.
* ``o_tx_tvalid`` never drops inside a packet, and a beat is held while
  ``i_tx_tready`` is low.
* ``o_tx_tkeep`` is all ones before the last beat and a contiguous run from
  byte 0 on it.
* The release queue and the free FIFOs never overflow, and every link return
  matches exactly one walker.
* The two free lanes never carry the same cell, every freed cell is within
  ``NUM_CELLS``, and lane 1 is used only with lane 0.

Verification
------------

``dv/unit/test_egr.py`` drives tn_egr with a model of tn_buf (fixed-latency
data and link reads of a filled memory, two grants per cycle in distinct
banks, and in one test a 16-cycle wait on at most one read in three), a
scheduler model that keeps ``SEL_DEPTH`` credits per port, and a
release sender that uses the full ``PKT_SKID`` allowance. It checks every
packet's bytes, ``tkeep`` and ``tuser``, the discard events, and that every
cell is freed exactly once to its ingress port and group and never before its
data or link was read. It runs with ``pytest dv/unit/test_egr.py`` at 4 ports,
4,096 cells and 4 classes and at 16 ports, 32,768 cells and 8 classes.

Known limitations
-----------------

* The chain allows one read in flight per packet, so a long packet stays
  gapless only while its reads are granted within about nine cycles on
  average. A run of three or more reads that each wait the full grant bound
  underruns the packet.
* The first packets after a port has been idle wait for their reads together,
  so a two-cell packet right behind a short first packet can start a few
  cycles late.
* Discarded packets are read with data reads, which takes read bandwidth from
  other ports during a flush.
* Discard events are forwarded lowest and highest port first. A port in the
  middle waits while both ends keep raising events, though each of them needs
  several cycles per packet.
