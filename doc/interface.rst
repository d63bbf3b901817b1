Tenino-TM interface specification
=================================

Tenino-TM (``tn_top``) is a store-and-forward, shared-buffer traffic manager
for a switch with up to 16 ports of 25GbE. Packets arrive on the ingress
AXI4-Stream ports together with one metadata word each, are stored in
128-byte cells of a shared buffer, and are admitted or dropped as a whole
once their last cell is stored. Admitted packets wait in a queue per egress
port and traffic class and leave on the egress AXI4-Stream ports. The buffer
is organized as eight banks and accepts two cell writes and two cell reads
per cycle.

The block has one clock, ``i_clk``, at 425 MHz, and one synchronous
active-low reset, ``i_rst_n``. Every port, the APB4 register interface
included, is synchronous to ``i_clk``. A port is sampled at the rising edge
of ``i_clk``.

Parameters
----------

================ ========= ====================================== =====================
parameter        default   legal values                           meaning
================ ========= ====================================== =====================
``NUM_PORTS``    16        4 to 16                                ingress and egress
                                                                  ports
``NUM_CELLS``    32,768    4,096 to 32,768, power of two          buffer cells of 128
                                                                  bytes
``NUM_CLASSES``  8         4 or 8                                 traffic classes and
                                                                  priority groups
``NUM_GROUPS``   4,096     256 to 4,096, power of two             multicast groups
================ ========= ====================================== =====================

Two values are derived from them and used throughout this manual:

::

   NUM_QUEUES = NUM_PORTS * NUM_CLASSES
   DESC_CAP   = NUM_CELLS - NUM_QUEUES

``DESC_CAP`` is the number of descriptors that admission can commit. Each
queue keeps one descriptor slot allocated in advance, which is why it is
below ``NUM_CELLS``.

The following constants are fixed in every build:

================== ======= ================================================
constant           value   meaning
================== ======= ================================================
cell size          128     bytes per cell
data width         64      bits per beat, 8 bytes of ``tkeep``
maximum packet     9,216   bytes, so at most 72 cells
``FREE_MARGIN``    16      cells or descriptors held back from the alpha
                           terms
alpha code range   0..15   see `Alpha`_
================== ======= ================================================

Ports
-----

Per-port signals are packed arrays indexed by port, for example
``o_rx_tready[NUM_PORTS-1:0]`` or ``i_rx_tdata[NUM_PORTS-1:0][63:0]``. Per-port,
per-class signals are indexed ``[NUM_PORTS-1:0][NUM_CLASSES-1:0]``.

.. list-table::
   :header-rows: 1
   :widths: 18 6 22 54

   * - port
     - dir
     - width
     - meaning
   * - ``i_clk``
     - in
     - 1
     - clock, 425 MHz
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_rx_tvalid``
     - in
     - ``[NUM_PORTS-1:0]``
     - ingress beat valid
   * - ``o_rx_tready``
     - out
     - ``[NUM_PORTS-1:0]``
     - ingress beat accepted
   * - ``i_rx_tdata``
     - in
     - ``[NUM_PORTS-1:0][63:0]``
     - ingress data, byte 0 in bits 7:0
   * - ``i_rx_tkeep``
     - in
     - ``[NUM_PORTS-1:0][7:0]``
     - ingress byte enables
   * - ``i_rx_tlast``
     - in
     - ``[NUM_PORTS-1:0]``
     - last beat of the packet
   * - ``i_rx_tuser``
     - in
     - ``[NUM_PORTS-1:0]``
     - packet error, sampled only with ``i_rx_tlast``
   * - ``i_meta_valid``
     - in
     - ``[NUM_PORTS-1:0]``
     - metadata word valid
   * - ``o_meta_ready``
     - out
     - ``[NUM_PORTS-1:0]``
     - metadata word accepted
   * - ``i_meta``
     - in
     - ``tn_meta_t [NUM_PORTS-1:0]``
     - metadata word, 22 bits per port (see `Metadata word`_)
   * - ``i_pause``
     - in
     - ``[NUM_PORTS-1:0][NUM_CLASSES-1:0]``
     - received pause, a level per egress port and class
   * - ``o_xoff``
     - out
     - ``[NUM_PORTS-1:0][NUM_CLASSES-1:0]``
     - XOFF request, a level per ingress port and priority group
   * - ``o_tx_tvalid``
     - out
     - ``[NUM_PORTS-1:0]``
     - egress beat valid
   * - ``i_tx_tready``
     - in
     - ``[NUM_PORTS-1:0]``
     - egress beat accepted
   * - ``o_tx_tdata``
     - out
     - ``[NUM_PORTS-1:0][63:0]``
     - egress data, byte 0 in bits 7:0
   * - ``o_tx_tkeep``
     - out
     - ``[NUM_PORTS-1:0][7:0]``
     - egress byte enables
   * - ``o_tx_tlast``
     - out
     - ``[NUM_PORTS-1:0]``
     - last beat of the packet
   * - ``o_tx_tuser``
     - out
     - ``[NUM_PORTS-1:0]``
     - ECN mark, constant over the packet
   * - ``i_psel``
     - in
     - 1
     - APB4 select
   * - ``i_penable``
     - in
     - 1
     - APB4 enable
   * - ``i_pwrite``
     - in
     - 1
     - APB4 write
   * - ``i_paddr``
     - in
     - 16
     - APB4 byte address
   * - ``i_pwdata``
     - in
     - 32
     - APB4 write data
   * - ``i_pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``i_pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``o_prdata``
     - out
     - 32
     - APB4 read data
   * - ``o_pready``
     - out
     - 1
     - APB4 ready
   * - ``o_pslverr``
     - out
     - 1
     - APB4 error
   * - ``o_irq``
     - out
     - 1
     - interrupt, a level

Metadata word
-------------

``tn_meta_t`` is a packed word of 22 bits. The fields are listed from the
most significant bit down.

========== ======= ====== ==================================================
field      bits    width  meaning
========== ======= ====== ==================================================
``mcast``  21      1      multicast packet
``dest``   20:9    12     egress port for unicast, group for multicast
``tc``     8:6     3      traffic class, which selects the egress queue
``color``  5:4     2      drop precedence: 0 green, 1 yellow, 2 red, 3 is
                          treated as red
``ecn``    3       1      the packet is ECN-capable
``pg``     2:0     3      ingress priority group
========== ======= ====== ==================================================

With ``NUM_CLASSES = 4`` the upper bit of ``tc`` and of ``pg`` is ignored, so
``tc = 5`` acts as class 1. The forwarding pipeline must keep both fields
below 4 in such a build. The field ``dest`` is never truncated. A unicast
``dest`` of ``NUM_PORTS`` or more is dropped (``DROP_BAD_DEST``).

The queue of a unicast packet is

::

   q = dest * NUM_CLASSES + tc

which is also the index used by the per-queue registers.

Ingress
-------

Each ingress port is an AXI4-Stream receiver with a 64-bit data bus. The
block only takes data with ``i_rx_tvalid`` and ``o_rx_tready`` both high at
a clock edge. A packet is the sequence of beats up to and including the beat
with ``i_rx_tlast``.

Beat format
~~~~~~~~~~~

Every beat except the last carries 8 bytes and has ``tkeep`` all ones. The
last beat carries 0 to 8 bytes, and its ``tkeep`` is zero or a contiguous run
of ones from byte 0 (``0x01``, ``0x03``, up to ``0xFF``). The packet length is

::

   bytes = 8 * (beats - 1) + popcount(tkeep of the last beat)

Legal packets are 1 to 9,216 bytes long. Any other ``tkeep`` pattern is a
protocol violation. The bytes delivered for such a packet are undefined, but
the buffer state stays consistent and every counter still returns to zero
after drain. A packet that ends with no byte at all is dropped as
``DROP_ERROR``.

``i_rx_tuser`` is the error flag and is sampled only on the beat with
``i_rx_tlast``. Its value on other beats is ignored.

Metadata channel
~~~~~~~~~~~~~~~~

The metadata channel of a port carries exactly one word per packet, in packet
order, taken when ``i_meta_valid`` and ``o_meta_ready`` are both high. Each
port holds one word ahead. ``o_meta_ready`` is high while that holding place
is empty, and the word leaves it when the first beat of its packet is
accepted. A word can therefore arrive before its packet, any number of cycles
ahead, and the first beat of a packet is not accepted (``o_rx_tready`` is
low) until its word is held. The words of one port are never reordered, and
the words of different ports are independent.

Flow control
~~~~~~~~~~~~

``o_rx_tready`` may drop at any time, inside a packet included. At 25GbE line
rate (20 bytes of preamble and inter-packet gap per packet on the wire) with
uniform traffic on every port, it is low for no longer than the write grant
latency of 8 cycles (see `Doom`_), so a MAC with a small receive FIFO never
overflows. Bursts at the
full bus rate are absorbed by holding ``o_rx_tready`` low for longer.

Before the initialization sweep after reset has ended, every
``o_rx_tready`` and ``o_meta_ready`` is low.

Errored and oversized packets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A packet with ``i_rx_tuser`` high on its last beat is dropped at admission as
``DROP_ERROR``. Its cells are written first and are released after the
decision.

A packet longer than 9,216 bytes has its first 72 cells written. Its
remaining beats are accepted up to ``i_rx_tlast`` and discarded, and it is
dropped at admission as ``DROP_OVERSIZE``.

When more than one reason applies, the packet is counted once, under the
reason that became known first. A packet that was doomed (see `Doom`_) is
counted as ``DROP_INGRESS`` or ``DROP_HEADROOM`` even when it is also
oversized or errored, because doom can only happen before the 9,217th byte.
An oversized packet with ``i_rx_tuser`` set is counted as ``DROP_OVERSIZE``.

Egress
------

Each egress port is an AXI4-Stream transmitter with a 64-bit data bus. A beat
is transferred when ``o_tx_tvalid`` and ``i_tx_tready`` are both high at a
clock edge.

Every beat except the last has ``o_tx_tkeep`` all ones. The last beat has
``o_tx_tlast`` high and a contiguous run of ones from byte 0 in
``o_tx_tkeep``. The bytes and the ``tkeep`` of every packet sent equal those
that were received, beat for beat, except that a last beat that carried no
byte is not sent, and the beat before it carries ``o_tx_tlast``.
``o_tx_tuser`` is the ECN mark of the
packet and is constant from its first beat to its last.

A packet starts only when its first two cells, or its only cell, are held in
the egress port. From the first beat to the beat with ``o_tx_tlast``,
``o_tx_tvalid`` stays high and the beat is held stable until it is taken.
``i_tx_tready`` may be low at any time and for any number of cycles. Between
packets ``o_tx_tvalid`` may be low.

The egress stream can run at the bus rate, one 8-byte beat per cycle while
``i_tx_tready`` is high, so a full cell lasts 16 cycles. No gap inside a
packet is possible because every cell read of the buffer is granted within
16 cycles of its request (``NUM_PORTS`` cycles, proven for up to 16 ports),
which is no longer than one cell lasts. A port keeps two reads of its
current packet in flight, holds up to three of its cells, and issues the
read of a cell while the cell three places earlier is sent. Each read then
has 32 cycles from issue to use, and it needs at most 22 (the grant bound,
the buffer's return latency of 5 cycles and one cycle on each side).

While packets are queued for a port that is not paused and ``i_tx_tready``
is high, the port sends at no less than 25GbE line rate, counting 20 bytes of
preamble and gap per packet. The rate holds for packets of at least 64 bytes,
the smallest Ethernet frame. Shorter packets are forwarded but can leave
below line rate. A port whose next packet waits behind its own records
can also leave below line rate while release room is withheld, as given
below.

A copy that is discarded, and every copy of a multicast packet, ends with a
record (a discard event, the rest of its chain or a reference update) that
egress ports hand over to one service shared by all of them. The service
takes two records per cycle in rotating priority over the ports, in every
cycle in which the release path has room for them. A record waits at most
``NUM_PORTS`` - 1 cycles with room (15 at 16 ports), and a port can hold at
most three records ahead of its next packet. One port's discards or
multicast copies therefore never hold back another port's next packet by
more than 3 x ``NUM_PORTS`` cycles with room.

Room is withheld from every port at once, and only while more than 28
chains of dropped packets and finished multicast packets wait for a release
walker. While room is withheld, no chain joins them except drops already in
flight from admission and multicast packets whose last record was already
taken, so room comes back as the walkers take the waiting chains. Room is
withheld for at most 7,867 + 576 x ``NUM_PORTS`` cycles in a row (17,083 at
16 ports). This allows for every walker holding a chain of a 9,216-byte
packet, the two discarded packets that every port may have waiting for the
release path, and release freeing one cell in every 4 cycles (see
`Release`_). One such run can fall before each cycle with room in which a
record waits and before the cycle in which it is taken, so a record waits at
most ``NUM_PORTS`` x (7,868 + 576 x ``NUM_PORTS``) - 1 cycles counting every
cycle (273,343 at 16 ports).

A port that holds no record never waits for room. While room is withheld,
a port whose next packet waits behind its records sends nothing. Under the
conditions of the flush rate (see `Egress port flush`_) the other ports send
unicast packets, which end with no record, so withheld room holds back only
the flushed port, and only while release is busy with its chains.

Cells and buffer
----------------

A packet of ``B`` bytes is stored in ``ceil(B / 128)`` cells, which are
written in order as they fill. The buffer holds ``NUM_CELLS`` cells. A cell
is freed after it has been read for the last time. For a packet that is sent
this happens while the packet leaves, cell by cell, and for a dropped or
discarded packet when its cells are released. A freed cell is returned to the
ingress (port, priority group) that was charged for it in the same cycle.

Admission
---------

Every packet is decided once, at one point, called the decision below. The
decision is made when the packet's last cell has been written, or, for a
packet that ends without writing a cell, at its end. A packet is either
admitted to its queue or dropped and counted once under its reason. Lossy
traffic is never dropped after the decision and never truncated.

Admission keeps its counts in cells and descriptors. One descriptor is used
by every admitted packet from its decision until it is dequeued.

Configuration
~~~~~~~~~~~~~

Admission thresholds are grouped in eight ingress profiles and eight egress
profiles. Each (ingress port ``p``, priority group ``g``) uses the ingress
profile ``pg_cfg[pg_profile[p][g]]``, and each queue ``q`` uses the egress
profile ``q_cfg[q_profile[q]]``. After reset ``pg_profile[p][g] = g`` and
``q_profile[q]`` is the class of ``q``, so every port starts with the same
setting per group and per class. In the rules below ``pg_cfg`` stands for the
ingress profile of the (port, group) in question and ``q_cfg`` for the egress
profile of the queue in question. A few settings are global. The register map
is in `Registers`_.

.. list-table:: Ingress profile ``pg_cfg[i]``
   :header-rows: 1
   :widths: 16 10 74

   * - field
     - width
     - meaning
   * - ``lossless``
     - 1
     - the group is lossless and uses XOFF and headroom
   * - ``min``
     - 16
     - cells in the group's own minimum
   * - ``headroom``
     - 16
     - headroom cells, lossless only
   * - ``xoff``
     - 16
     - static XOFF threshold on the shared part, in cells
   * - ``xon``
     - 16
     - XON threshold on the shared part, in cells
   * - ``alpha``
     - 4
     - alpha code of the group's share of the free shared pool
   * - ``desc_xoff``
     - 16
     - XOFF threshold on the group's descriptors
   * - ``desc_xon``
     - 16
     - XON threshold on the group's descriptors
   * - ``pend_xoff``
     - 11
     - XOFF threshold on the group's pending entries
   * - ``pend_xon``
     - 11
     - XON threshold on the group's pending entries

.. list-table:: Egress profile ``q_cfg[i]``
   :header-rows: 1
   :widths: 16 10 74

   * - field
     - width
     - meaning
   * - ``lossless``
     - 1
     - the queue is lossless and skips the queue checks
   * - ``min``
     - 16
     - queue minimum, in cells
   * - ``alpha[color]``
     - 3 x 4
     - alpha code per color (green, yellow, red)
   * - ``desc_min``
     - 16
     - queue minimum, in descriptors
   * - ``desc_alpha``
     - 4
     - alpha code of the queue's share of the free descriptors
   * - ``mark``
     - 16
     - ECN mark threshold, in cells

.. list-table:: Global settings ``glb``
   :header-rows: 1
   :widths: 16 10 74

   * - field
     - width
     - meaning
   * - ``shared_size``
     - 16
     - size of the shared pool, in cells
   * - ``desc_reserve``
     - 16
     - descriptors that lossy packets can never take
   * - ``pend_reserve``
     - 11
     - pending entries that lossy groups can never take

Software keeps the sum of the minimum and the headroom of every (ingress
port, priority group), taken from its profile, the shared pool and one
maximum packet (72 cells) per port within ``NUM_CELLS``. The headroom
cells are then reserved, because lossy traffic can never take them. If
software oversubscribes the buffer, ingress waits for free cells and holds
``o_rx_tready`` low, and nothing is corrupted.

Accounting counts
~~~~~~~~~~~~~~~~~

Every count below is zero after reset and returns to zero after drain. The
three parts of an ingress group are read as their sum, so a sum of zero shows
that every part is zero.

.. list-table::
   :header-rows: 1
   :widths: 16 18 40 26

   * - count
     - index
     - meaning
     - register
   * - ``Imin[p][g]``
     - ingress port, group
     - cells in the group's minimum part
     - ``ING_CELLS[8 * p + g]``
   * - ``Ishr[p][g]``
     - ingress port, group
     - cells in the group's shared part
     - ``ING_CELLS[8 * p + g]``
   * - ``Ihdr[p][g]``
     - ingress port, group
     - cells in the group's headroom part
     - ``ING_CELLS[8 * p + g]``
   * - ``S``
     - global
     - sum of every ``Ishr``, the shared pool in use
     - ``SHARED_USED``
   * - ``H``
     - global
     - sum of every ``Ihdr``, the headroom in use
     - ``HEADROOM_USED``
   * - ``Dpg[p][g]``
     - ingress port, group
     - descriptors committed for packets of the group
     - ``ING_DESC[8 * p + g]``
   * - ``Dused``
     - global
     - descriptors committed in total
     - ``DESC_USED``
   * - ``Qc[q]``
     - egress port, class
     - cells of the queued packets
     - ``Q_CELLS[8 * p + c]``
   * - ``Qd[q]``
     - egress port, class
     - descriptors of the queued packets
     - ``Q_DESC[8 * p + c]``
   * - ``Pused``
     - global
     - pending-queue entries in use
     - ``PEND_USED``
   * - ``Ppg[p][g]``
     - ingress port, group
     - pending entries of the group's packets
     - not readable
   * - ``Pcnt[p][c]``
     - ingress port, class
     - pending entries of the port's packets of class ``c``
     - not readable
   * - free cells
     - global
     - cells not in use
     - ``FREE_COUNT``

Alpha
~~~~~

An alpha code scales a free count ``F`` by a power of two, rounding down:

::

   alpha(code, F) = F << (code - 7)     for code >= 7
   alpha(code, F) = F >> (7 - code)     for code <  7

Code 0 is 1/128, code 7 is 1 and code 10 is 8. Codes 11 to 15 act as 10.

The alpha terms use conservatively reduced free counts:

::

   FS  = max(0, shared_size - S)
   FSc = max(0, FS - FREE_MARGIN)
   FD  = max(0, DESC_CAP - Dused)
   FDc = max(0, FD - FREE_MARGIN)

Every alpha term (doom, XOFF and the queue checks) uses ``FSc`` or ``FDc``.
The hardware may compute them from registered counts that are at most 8
cycles old. With steady counters the result is exactly the formula.

Charging and returning cells
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each cell is charged to the (ingress port ``p``, priority group ``g``) of its
packet as it is written. The first case that applies is taken:

1. ``Imin < pg_cfg.min``: ``Imin += 1``.
2. Otherwise, if the group is lossless and ``XOFF[p][g]`` (the state that
   drives ``o_xoff``) is set:
   ``Ihdr += 1`` and ``H += 1``.
3. Otherwise ``Ishr += 1`` and ``S += 1``.

No part is capped, so a count can pass its size by the cells in flight.

Each freed cell is returned to the (port, group) it was charged to, again by
the first case that applies:

1. ``Ihdr > 0``: ``Ihdr -= 1`` and ``H -= 1``.
2. Otherwise, if ``Ishr > 0``: ``Ishr -= 1`` and ``S -= 1``.
3. Otherwise ``Imin -= 1``.

Doom
~~~~

A packet is doomed while it is still arriving when its (port, group) meets
the doom condition:

::

   lossy group:     Imin >= pg_cfg.min  and  Ishr >= alpha(pg_cfg.alpha, FSc)
   lossless group:  XOFF[p][g]  and  Ihdr >= pg_cfg.headroom

The condition is checked for each cell of the packet before the cell is
written, at or after the acceptance of the cell's last beat. The check sees
every charge and free made at least 8 cycles before it. A cell is charged no
later than 5 cycles after its write is granted, because the grant is
registered before the cell is taken. The write arbiter grants two cells per
cycle in rotating priority over the ports, so the cell at the head of a
port's slots is granted within 8 cycles of its first request. A port holds
at most two complete cells, and the cell behind a granted one requests two
cycles after that grant, so a cell is granted at most 17 cycles after its
last beat is accepted. The check therefore always sees the cells completed
at least 30 cycles earlier, and a change inside that window may or may not be
seen.
Once a packet is doomed, it writes no further cell, and its remaining beats
are accepted and discarded at the port's rate up to ``i_rx_tlast``. A doomed packet is dropped at its decision as
``DROP_INGRESS`` in a lossy group or ``DROP_HEADROOM`` in a lossless group,
and the cells it wrote before it was doomed are released.

Note that a lossy group with ``FSc = 0`` is doomed as soon as its minimum is
full, so a used-up shared pool stops lossy traffic at its minimum.

XOFF
~~~~

``o_xoff[p][g]`` is kept per ingress port and priority group, for lossless
groups only. For a lossy group it is always low. The set condition is

::

   set = (Imin >= pg_cfg.min  and  Ishr >= min(pg_cfg.xoff, alpha(pg_cfg.alpha, FSc)))
         or  Dpg >= pg_cfg.desc_xoff
         or  Ppg >= pg_cfg.pend_xoff

``XOFF[p][g]`` rises when ``set`` is true. Once set, it is held until all of
the following are true at once:

::

   Ishr < pg_cfg.xon
   Ihdr == 0
   Dpg  < pg_cfg.desc_xon
   Ppg  < pg_cfg.pend_xon
   set is false

XOFF is held until the headroom is empty so that a second XOFF episode never
finds the headroom already full. With ``FSc = 0`` the alpha term is zero, so
a lossless group whose minimum is full enters XOFF when the shared pool is
used up.

``o_xoff`` changes at most 8 cycles after the counter update that crosses the
threshold. The counter update happens no later than 22 cycles after the last
beat of the cell is accepted (see `Doom`_), so seen from the ports ``o_xoff``
rises at most 30 cycles after the beat that completes the crossing cell is
accepted. The grant wait is only that long when every port completes cells
at once. With the write arbiter idle, ``o_xoff`` rises within 13 cycles.
Each bound is two cycles longer than a combinational write grant would give,
one cycle for the registered grant and one for the cycle in which a port sits
out after a grant.

Decision
~~~~~~~~

Two packets can be decided per cycle, in lane 0 and lane 1. Lane 0 is decided
before lane 1, and lane 1 sees the charges of lane 0. Every packet still in
the admission pipeline is forwarded, so consecutive packets to one counter
always see each other. Which of two ports gets lane 0 in a cycle is decided
by the write arbiter and is not specified.

A packet from ingress port ``p`` with group ``g = pg``, class ``c = tc`` and
``cells`` written cells has a destination set ``D`` of egress ports. For a
unicast packet ``D = {dest}``. For a multicast packet ``D`` is the port mask
of group ``dest`` in the group table (see `Multicast`_), without the bits at
or above ``NUM_PORTS``. The queue of port ``e`` is
``q(e) = e * NUM_CLASSES + c``. The packet is decided in three steps.

Packet checks, where the first rule that matches drops the whole packet:

1. A reason known before the decision (error, oversize or doom): drop with
   that reason. ``DROP_INGRESS`` becomes ``DROP_HEADROOM`` when
   ``pg_cfg.lossless`` is set in the ingress profile of (``p``, ``g``).
2. Unicast with ``dest >= NUM_PORTS``, multicast with
   ``dest >= NUM_GROUPS``, or an empty ``D``: drop, ``DROP_BAD_DEST``.

Copy checks at the egress ports, where each port ``e`` of ``D`` is taken in
turn and the first rule that matches drops the copy for ``e``:

3. Port ``e`` is under flush: ``DROP_FLUSH``.
4. The watchdog drops queue ``q(e)`` (see `PFC watchdog`_):
   ``DROP_WATCHDOG``.

The remaining ports form ``D'``. When ``D'`` is empty the packet is dropped,
and it is counted by its copies only. Otherwise the packet checks go on:

5. The packet needs a pending entry (every multicast packet, and a unicast
   packet that is diverted as described under `Ordering`_), and
   ``Pused >= PEND_DEPTH - glb.pend_reserve`` for a lossy group, or
   ``Pused >= PEND_DEPTH`` for a lossless group: drop, ``DROP_PENDING_FULL``.
6. ``Dused + |D'| > DESC_CAP`` when the egress profile of every queue
   ``q(e)`` with ``e`` in ``D'`` is lossless, or
   ``Dused + |D'| > DESC_CAP - glb.desc_reserve`` otherwise: drop,
   ``DROP_DESC_POOL``. The right side is signed, so a reserve above
   ``DESC_CAP`` drops every packet with a lossy copy.

The limit of rule 5 is signed in the same way, so a ``pend_reserve`` above
``PEND_DEPTH`` drops every lossy packet that needs an entry.

Queue checks, for each port ``e`` of ``D'`` with ``q = q(e)``, where the first
rule that matches drops the copy for ``e``:

7. Lossless queue (``q_cfg.lossless`` in the egress profile of ``q``): admit
   the copy.
8. ``Qc[q] >= q_cfg.min + alpha(q_cfg.alpha[color], FSc)``:
   ``DROP_QUEUE_CELLS``. Color 3 uses the red alpha.
9. ``Qd[q] >= q_cfg.desc_min + alpha(q_cfg.desc_alpha, FDc)``:
   ``DROP_QUEUE_DESC``.
10. Otherwise admit the copy.

The admitted copies form the set ``A``. When ``A`` is empty the packet is
dropped and counted by its copies only. ``Qc``, ``Qd``, ``Dused``, ``Pused``
and ``Pcnt`` are the values before the packet, every sum is computed wide
enough not to overflow, and ``|X|`` is the number of ports in ``X``. A
dequeue or the release of a pending entry may reach these values up to two
cycles late. This can only make a decision stricter, or divert a unicast
packet whose ``Pcnt`` has just returned to zero.

Two packets decided in one cycle may come from one ingress port and may have
overlapping destination sets. Lane 1 then sees the copies, cells and pending
entry of lane 0 exactly as if it had been decided in the next cycle.

On admission each copy gets its own mark, and the counts are updated:

::

   mark(e)    = ecn and Qc[q(e)] >= q_cfg.mark      for e in A, with the profile of q(e)
   Qc[q(e)]  += cells                                   for e in A
   Qd[q(e)]  += 1                                       for e in A
   Dpg[p][g] += |A|
   Dused     += |A|
   Pused     += 1, Ppg[p][g] += 1, Pcnt[p][c] += 1      with a pending entry

A packet that needs no pending entry is appended to its queue at once.
Every other admitted packet takes one pending entry, and its copies are
appended from there (see `Replication`_). Each copy is sent with
``o_tx_tuser`` equal to its own mark. A marked copy is counted in
``Q_MARK_COUNT`` of its queue.

A packet dropped by a packet check is counted once under its reason
(``DROP_COUNT``), and also in ``Q_DROP_COUNT`` of queue ``q(dest)`` when it
is unicast with ``dest < NUM_PORTS``. A copy dropped by a copy or queue check
is counted once under its reason and once in ``Q_DROP_COUNT`` of its queue.
This holds for unicast packets too, which have one copy. The copies dropped
by rules 3 and 4 stay counted when rule 5 or 6 then drops the packet.
A packet with no admitted copy has its written cells, if any, released, and
they return to (``p``, ``g``) as they are freed. Released cells are freed at
up to two per cycle, shared with the frees of egress, so a sustained stream
of drops at admission does not leave cells charged.

When a copy is dequeued for transmission or for discard, its counts are
returned:

::

   Qc[q]     -= cells
   Qd[q]     -= 1
   Dpg[p][g] -= 1
   Dused     -= 1

Drop reasons
~~~~~~~~~~~~

==== ======================= ===============================================
code reason                  cause
==== ======================= ===============================================
0    ``DROP_NONE``           not dropped
1    ``DROP_ERROR``          ``i_rx_tuser`` set on the last beat
2    ``DROP_OVERSIZE``       longer than 9,216 bytes
3    ``DROP_INGRESS``        doomed in a lossy priority group
4    ``DROP_HEADROOM``       doomed in a lossless priority group (headroom
                             used up)
5    ``DROP_QUEUE_CELLS``    queue over its cell threshold
6    ``DROP_QUEUE_DESC``     queue over its descriptor threshold
7    ``DROP_DESC_POOL``      descriptor pool exhausted
8    ``DROP_FLUSH``          egress port under flush, at admission or from
                             its queues
9    not used
10   ``DROP_PENDING_FULL``   no pending-queue entry left for the packet
11   ``DROP_BAD_DEST``       unicast destination at or above ``NUM_PORTS``,
                             multicast group at or above ``NUM_GROUPS``, or
                             a group with no port
12   ``DROP_WATCHDOG``       queue drained by the PFC watchdog, at admission
                             or from the queue
==== ======================= ===============================================

A ``DROP_HEADROOM`` drop also sets the ``HEADROOM_DROP`` interrupt status,
because it means the headroom was sized too small. A ``DROP_PENDING_FULL``
drop of a packet of a lossless group sets the ``PENDING_FULL`` interrupt
status, because the pending reserve or the pending XOFF thresholds are too
small.

Configuration changes
~~~~~~~~~~~~~~~~~~~~~

Configuration writes go to shadow registers and take effect at a commit,
which applies every shadow register in one cycle. The commit falls between
two decisions, so every packet is decided against one consistent set.

The ingress accounting takes a new ingress profile or profile select later
than the decisions, which use it from the first clock edge after the commit.
The (port, priority group) pairs load their profiles in turn, one pair per
cycle, so a pair uses its new profile from edge
``NUM_PORTS * NUM_CLASSES + 2`` after the commit on at the latest (edge 18
with 4 ports and 4 classes, edge 130 with 16 ports and 8 classes). From then
on its charges and frees are split between the parts by the new profile, and
its XOFF and doom conditions use it. Until then the pair keeps the profile
index it had before the commit, with the ``lossless``, ``min``,
``headroom``, ``xon``, ``desc_xoff``, ``desc_xon``, ``pend_xoff`` and
``pend_xon`` values that profile had. Its XOFF threshold and, in a lossy
group, its doom threshold are those of the same profile index, and they
follow the committed ``xoff`` and ``alpha`` from the second edge after the
commit.

Headroom sizing
---------------

Software sizes the headroom of a lossless group with the formula below. A
lossless group with at least this headroom, and with the buffer not
oversubscribed, drops nothing.

::

   W        = 2 * cable_bytes + response_bytes + 2 * 9236 + 84
   headroom = ceil(2 * W / 149) + 8

``W`` is the number of wire bytes that can still arrive after ``o_xoff``
rises. ``cable_bytes`` is the cable's one-way propagation delay at 25 Gb/s,
counted in both directions. ``response_bytes`` is the link partner's
reaction time at 25 Gb/s. Two maximum frames of 9,236 wire bytes (9,216
bytes plus 20 bytes of preamble and gap) are included, because the local MAC
may have just started one when the PFC frame is due, and the partner may have
just started another when the PFC frame arrives. The last 84 bytes are the
PFC frame itself.

The factor 2/149 is the worst-case number of cells per wire byte, since a
129-byte frame fills two cells and takes 149 bytes on the wire. The constant
8 covers the block's own cells that are received but not yet charged (held
cells of the ingress port, the write pipeline, and the beats accepted during
the XOFF latency).

Because the headroom is part of the ingress profile, ports with different
cable lengths use different profiles. As an example, take lossless group 3,
a response of 3,840 bytes and cable at 5 ns/m. Port 0 has 10 m of cable, so
its one-way delay of 50 ns is 157 bytes at 25 Gb/s, rounded up. Port 1 has
100 m, so its delay of 500 ns is 1,563 bytes.

::

   port 0:  W = 2 * 157  + 3840 + 2 * 9236 + 84 = 22710
            headroom = ceil(45420 / 149) + 8 = 305 + 8 = 313 cells
   port 1:  W = 2 * 1563 + 3840 + 2 * 9236 + 84 = 25522
            headroom = ceil(51044 / 149) + 8 = 343 + 8 = 351 cells

Port 0 keeps its default ``pg_profile[0][3] = 3``, and ``pg_cfg[3]`` is
programmed lossless with a headroom of 313. Profile 5, when group 5 is not
used, is programmed as a copy of profile 3 with a headroom of 351, and
``pg_profile[1][3] = 5`` moves port 1 onto it. The buffer then reserves 664
headroom cells for group 3 of the two ports instead of 702.

Ordering
--------

Packets from one ingress port and class to one egress port leave in the
order in which they arrived, unicast packets and multicast copies alike.
Nothing is promised between classes, or between packets of different ingress
ports.

Multicast packets pass through the pending queue, so a unicast packet could
overtake an earlier multicast packet of its port and class. To avoid this,
``Pcnt[p][c]`` counts the pending entries of ingress port ``p`` and class
``c``. While it is not zero, a unicast packet of that port and class is
diverted into the pending queue as an entry with one copy, behind the
multicast packets. ``Pcnt`` is decremented only once the entry's last copy has
been appended to its queue. Unicast packets of other classes of the port
still go straight to their queues.

Scheduling
----------

Each egress port has its own scheduler over the ``NUM_CLASSES`` queues of the
port. Every queue has a scheduling group, a DWRR quantum and two shapers in
the scheduler registers, and every port has one shaper (see `Shaping`_):

================ ====== ====================================================
setting          width  meaning
================ ====== ====================================================
``group``        3      scheduling group, a larger number is served first
``quantum``      16     DWRR quantum, in bytes
``min_shaper``   40     minimum rate of the queue
``max_shaper``   40     maximum rate of the queue
================ ====== ====================================================

A queue may be served when it holds a packet, its class is not paused (see
`Pause`_) or the watchdog forwards it, neither its maximum shaper nor its port
shaper is below zero, and no earlier selection waits for its charge (see
`Shaping`_). A queue of a port under flush, or a queue that the watchdog
drains, may be served whenever it holds a packet, regardless of pause and
tokens. A drained queue of a port that is not under flush is also held back by
the drain rule of `Egress port flush`_. A queue that may be served is eligible
while its next descriptor is ready to be read, which it is again a few
cycles after each selection of the queue.

The scheduler of a port decides in this order:

1. Queues below their minimum rate, the highest group first. Within one
   group the turn rotates among them after every selection.
2. The other queues, the highest group first, with strict priority between
   groups.
3. Within a group, the queue with the largest deficit (see below).

The tier (step 1 or 2) and the group are decided over the queues that may
be served, and only an eligible queue is selected. While no queue chosen by
the steps is eligible the port waits, so a lower group never takes a slot
while a queue of a higher group may be served.

Within a group the queues share the port in proportion to their quanta by
deficit weighted round robin (DWRR). Every queue has a deficit in bytes. DWRR
counts the packet's own bytes, without preamble and gap, in its deficits and
in the shares below. The bytes of a packet are charged to the deficit of its
queue once its descriptor has been read, after the selection. The queues of
a group that hold packets and are neither paused nor held by the drain rule
take part in the credit, including those that wait for a shaper. Whenever
their deficits add up to less than zero, each of them adds its quantum to its
deficit, so credit is handed out in proportion to the quanta as fast as the
group sends. A port credits the group of the last packet charged on it, at
most once every two cycles. A queue whose deficit has reached 65,536 bytes
takes no credit and is left out of the sum. A queue has a selection
outstanding from its request until the selection is charged. While an
eligible queue of the group has no selection outstanding and a deficit of
zero or more, the scheduler selects the one of largest deficit among such
queues. Otherwise it takes the queue of largest deficit among the queues of
the group that may be served, and selects it once it is eligible. Between
equal deficits the turn rotates among the eligible queues.

A deficit can become negative, and the debt is carried. A queue that becomes
empty loses a positive deficit and keeps a negative one, and a paused queue
keeps its deficit. A packet selected under the minimum rate (step 1) is
charged to the minimum shaper and not to the deficit, and a drained packet
is charged to neither. The exact order between the queues of one group is
not specified beyond the shares below.

Backlogged queues of one group receive byte shares in proportion to their
quanta. Over every window of 256 KB sent on a port, the share of each
backlogged queue of the group differs from ``quantum / sum of quanta`` by at
most 0.02, measured with packets of 64 to 1,518 bytes and quanta of 64 to
4,096 bytes whose ratio is at most 1:16. The same holds inside a port shaper
below line rate. Software must program quanta of 64 to 4,096 bytes, which
allows every ratio up to 1:64. With a quantum outside that range the shares
are not specified, although no packet is lost.

Shaping
-------

Every queue has a minimum and a maximum shaper, and every egress port has a
port shaper. Each is a token bucket that counts bytes on the wire, that is
the packet's bytes plus 20 bytes of preamble and gap, and has two settings:

========= ====== ==========================================================
setting   width  meaning
========= ====== ==========================================================
``rate``  20     tokens added per cycle, in units of 1/65,536 byte
``burst`` 20     bucket size, in bytes
========= ====== ==========================================================

A rate of ``R`` bits per second is programmed as
``round(R / 8 / 425e6 * 65536)``. Line rate (25 Gb/s) is 481,882. The largest
code, 1,048,575, is about 54 Gb/s. A rate of zero turns a minimum shaper off
and removes the limit of a maximum or port shaper.

Tokens are added by a sweep that visits the buckets of one egress port per
cycle, so every bucket is refilled once every ``NUM_PORTS`` cycles (16) with
``NUM_PORTS * rate`` in one step, up to the burst size. The fraction of a
byte in that amount is carried as a whole byte at some of the refills, so
that any run of consecutive refills adds within 8 bytes of the exact amount,
and every 4,096 refills (at 16 ports) add it exactly. The long-run rate is
the programmed rate. The tokens of a bucket lag the continuous rule by less than
``NUM_PORTS * rate / 65536`` bytes plus those 8 bytes (126 bytes at line
rate, 264 bytes at the largest code). A bucket never holds more than its
burst. A bucket whose rate is zero is set to its burst at every refill, so a
shaper that is turned on starts with its burst.
The wire bytes of a packet are taken from the buckets that apply to it once its
descriptor has been read, after the packet is selected:

* the port shaper and the maximum shaper of the queue, for every packet,
* the minimum shaper of the queue, for a packet selected below the minimum
  rate,
* none of them, for a packet selected while its port is under flush or its
  queue is drained by the watchdog.

A queue is below its minimum rate while its minimum shaper is on and holds
more than zero tokens. A maximum or port shaper with a nonzero rate stops
selection while it holds fewer than zero tokens. Until a selection from a
queue with a maximum shaper, or from a port with a port shaper, has been
charged, no other packet of that queue or port is selected. A maximum or
port bucket therefore falls below zero by at most one packet of 9,236 wire
bytes, and a shaped queue or port is selected at most once every four
cycles. The minimum shaper does not wait for its charges, so a minimum
bucket falls below zero by at most two packets.

Over any interval in which a queue stays backlogged and eligible apart from
its maximum shaper, the bytes it sends differ from
``rate * cycles / 65536`` by no more than the burst plus one packet plus
the tokens of ``NUM_PORTS`` cycles and 8 bytes. The burst must be at least
one maximum packet plus the tokens of ``8 + NUM_PORTS`` cycles (24),
otherwise the tokens that arrive while a selection is pending are lost at
the bucket limit and the rate falls short. With such a burst the long-run
rate is within 1% of the programmed rate from zero to line rate. A port
cannot send more than line rate, so a shaper above line rate has no effect.

A minimum rate is guaranteed only when the port has the capacity for it
after the minimum rates of higher groups. A queue served through its
minimum rate is still held by its maximum shaper and by the port shaper.

A change to a shaper takes effect at the next refill of its bucket, at most
``NUM_PORTS`` cycles after the commit, and that refill adds the new rate for
all ``NUM_PORTS`` cycles since the last one. Tokens above a new, smaller burst
are removed by the same refill, and a shaper that is turned on or off is
taken as such from that refill on.

Pause
-----

``i_pause[p][c]`` is a level per egress port and class, sampled at every clock
edge. While it is high, no new packet of class ``c`` is selected on port
``p``. After ``i_pause[p][c]`` is sampled high at a clock edge, at most two
packets of class ``c`` begin on port ``p`` after that edge and before the edge
at which it is next sampled low, where a packet begins when its first beat is
presented. Packets already selected are never
held back, so a paused class never blocks another class. A packet that is
being sent when pause rises completes.

Pause has no effect on a port under flush, or on a queue that the watchdog
forwards or drains (see `PFC watchdog`_). Pause takes precedence over the
shapers: a paused queue is never selected because of its minimum rate, and
its tokens keep filling up to the burst while it waits.

Egress port flush
-----------------

Software starts a flush of port ``p`` by setting bit ``p`` of the ``FLUSH``
register. While the bit is set:

* the packets queued for port ``p`` are discarded, each counted once as
  ``DROP_FLUSH`` in the drop counter by reason and in the drop counter of
  its queue, and their cells are freed,
* new packets for port ``p`` are dropped at admission as ``DROP_FLUSH``,
* egress port ``p`` emits nothing for a discarded packet.

A queue that the PFC watchdog drops (see `PFC watchdog`_) is drained in the
same way, while the other queues of its port keep sending. A selected packet
of that queue that has not begun is discarded whole and counted as
``DROP_WATCHDOG`` if the drain is in force when the packet is handed to its
egress port or in any later cycle before it would begin, even when the drain
ends before the packet reaches the front of the port. Such a packet reads no
cell while it waits, and the packets behind it may take its room in the
port, so it could not be sent without a gap once the drain ended. A packet
that has begun is sent whole.

Discarded packets are freed through the release path that also frees dropped
packets (see `Release`_). Chains of packets dropped at admission are walked
first, so a flush never holds back admission on another port. A port has at
most two discarded packets waiting for the release path, and it waits for
one of them to be taken up before it discards a third.

A watchdog drain must not slow the other classes of its port. A packet that
is to be discarded in this way reads none of its cells and does not delay
the reads of the packets behind it. When it directly follows a packet that
is being sent, it is discarded no later than the cycle in which that
packet's last beat is loaded, and the next packet can begin in the following
cycle, so the discard takes no line time. This holds when the port has fewer
than two discarded packets waiting for the release path and no other record
waiting (see `Egress`_). Otherwise the discard waits at the front of the
port, and the packets behind it wait with it, until the waiting record has
been taken and a place is free. On a port that is not under flush, a packet
of a drained queue is therefore selected only when both of these hold:

* The packets of drained queues of the port that were selected and have not
  yet begun or been discarded are fewer than the port's free places for
  discarded packets (two, less the discarded packets waiting for the release
  path).
* The port is sending no packet of a queue that is not drained and holds no
  selected one, or no packet of a drained queue of the port has been
  selected in the last 4,096 cycles.

Otherwise the scheduler passes over the drained queue as if it held no
packet and serves the other queues of the port. A packet of another class
thus never waits for a place in the release path behind a discard, except
behind a packet that was selected before its queue was drained, and a port
whose other classes keep it busy discards at most one drained packet in
every 4,096 cycles. A flushed port has no other traffic, and the rule does
not apply to it.

A packet whose first beat has been presented is completed before the flush
takes the port. A packet that was selected but has not begun is either sent
whole or discarded and counted, never both, and which one happens is not
specified. Because a started packet completes, a port whose ``i_tx_tready``
is held low keeps the flush from finishing.

A port under flush discards its backlog at no less than one packet in every
16 cycles and one cell in every 4 cycles, whichever is slower for its
packets. This holds while every other port sends unicast packets at no more
than line rate, no other port is flushed and admission drops no packet. A
backlog of *P* packets in *C* cells is then discarded and ``FLUSH_DONE`` set
within max(16 *P*, 4 *C*) + 2,000 cycles of the write to ``FLUSH``, counted
from a port with no packet begun. Drops at admission share the release path
with discarded packets, so they can lower this rate.

A queue that the watchdog drains on a port whose other queues hold no packet
is discarded at the same rate and under the same conditions. A backlog of *P*
packets in *C* cells is then discarded within max(16 *P*, 4 *C*) + 2,000
cycles of the first cycle in which the storm state is visible, or of the
cycle in which the other queues became empty, whichever is later.

The flush is done when every queue of port ``p`` and its egress pipeline are
empty and no admitted packet for the port is still in flight between the
decision and its queue. Bit ``p`` of ``FLUSH_DONE`` is then set, together with
the ``FLUSH_DONE`` interrupt status. Clearing the flush bit returns the port
to normal operation, and packets admitted from then on are sent as usual.

Release
-------

Cells of dropped packets, of discarded packets and of multicast packets whose
last copy has finished are freed by the release path. Its chains are walked
by following the cell links, and its frees share the two free slots of each
cycle with the cells that egress frees as it sends them.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - bound
     - value
   * - release frees, under any read load
     - at least one cell in every 4 cycles in which release holds a cell
       ready (1/8 of the free slots)
   * - free slots left to sent cells while release has work
     - at least 1.75 per cycle
   * - from the end of the last copy of a multicast packet of *c* cells to
       the free of its last cell, with no other chain in the release path
     - 3 x ``NUM_PORTS`` + 7 *c* + 16 cycles (568 for 72 cells at 16 ports)
   * - each cell of other chains ahead of it in the release path
     - adds at most 7 cycles to the previous row

Egress keeps release supplied by delaying the reads of packets that have not
begun while frees are waiting, on the ports that have read ahead of line
rate. A packet that has begun is never delayed, so the no-gap rule of
`Egress`_ holds, and a port that has not read ahead of line rate keeps the
rate given there. The line-rate read load of 16 ports is at most 1.58 cells
per cycle (129-byte packets), below the slots left to sent cells.

Chains of packets dropped at admission and of multicast packets whose last
copy has finished are walked ahead of discarded packets, on walkers of their
own. Discarded packets take what they leave, and at least one in 8 of the
steps of each release lane while they have work. A flush or a watchdog drop
of long packets on one port therefore neither stalls admission nor delays
another port's records, and admission stalls only when its drops arrive
faster than the free slots left by the reads can carry them.

PFC watchdog
------------

The watchdog detects a queue that a pause storm holds back. Each queue
``q`` of port ``p`` and class ``c`` has a timer that counts prescaler ticks
while all of the following hold, and restarts from zero as soon as one of
them does not:

* ``wd_cfg[c].enable`` is set,
* ``i_pause[p][c]`` is high,
* the queue holds a packet,
* port ``p`` is not under flush.

The prescaler is shared by every queue. It ticks once every
``wd_prescale + 1`` cycles, counting from the end of reset, where
``wd_prescale`` is a 16-bit setting that takes effect at the commit. Every
class has these settings:

=============== ====== ====================================================
setting         width  meaning
=============== ====== ====================================================
``enable``      1      the watchdog runs for the class
``drop``        1      action in the storm state: 1 drains the queue,
                       0 forwards it regardless of pause
``time_limit``  16     ticks until the storm state is entered
``recovery``    16     ticks without pause until the storm state is left
=============== ====== ====================================================

With ``wd_prescale = 424`` a tick is one microsecond, so the time limit
ranges from 1 us to 65 ms. The largest prescaler, 65,535, gives about
154 us per tick and 10 s for the largest time limit.

The timers are examined one queue per cycle, so every queue is examined
once every ``NUM_QUEUES`` cycles (``NUM_PORTS * NUM_CLASSES``). A timer
counts from the first examination of its queue at or after the cycle in
which the condition started, and the storm state is entered at the first
examination after the timer has counted ``time_limit`` ticks, if the
condition has held in every cycle up to and including that examination. Let
the condition hold from cycle ``s`` on, and let ``P = wd_prescale + 1``. The
storm state, with its action, is visible from a cycle between
``s + (time_limit - 1) * P + 2`` and
``s + time_limit * P + 2 * NUM_QUEUES - 1``. A ``time_limit`` of zero makes
it visible from a cycle between ``s + 1`` and ``s + NUM_QUEUES``. No storm is
entered unless the condition has held in every cycle from ``s`` to the cycle
before the storm state is visible. With a ``time_limit`` of one or more, a
condition that lasts at most ``(time_limit - 1) * P + 1`` cycles never enters
one. At 128 queues the examination adds at most 254 cycles, 0.6 us at
425 MHz, to the exact timer.

The action is taken from ``drop`` when the storm state is entered and is
kept until it is left:

* Drop: the scheduler drains the queue as it drains a flushed port, every
  packet of the queue is discarded and counted as ``DROP_WATCHDOG``, and new
  copies for the queue are dropped at admission as ``DROP_WATCHDOG``.
* Forward: the queue is scheduled as if its class were not paused. Its
  shapers still apply.

The storm state is left when the queue's pause has been low for
``recovery`` ticks, counted and examined in the same way as the time limit.
If pause is low from cycle ``s`` on, the state is gone from a cycle between
``s + (recovery - 1) * P + 2`` and ``s + recovery * P + 2 * NUM_QUEUES - 1``,
and with a recovery of zero from a cycle between ``s + 1`` and
``s + NUM_QUEUES``. A pause that rises again during recovery restarts the
count. Clearing ``enable`` ends the storm state in the next cycle, without
waiting for an examination. A port flush does not end a storm. A packet that has begun is
always completed, because egress decides by the first beat of a packet
whether it is sent or discarded. Every entry into the storm state is
counted in ``WD_STORM_COUNT``, the storm state of each queue reads in
``WD_STATE``, and entering and leaving the storm state set the ``WD_STORM``
and ``WD_RESTORE`` interrupt status bits (see `Registers`_).

Reset and initialization
------------------------

``i_rst_n`` is synchronous and active low, and it resets the whole block,
which has one clock domain. A reset of one cycle is enough. While it is low, every output is at its reset
value:

================= =====================================================
output            value during reset
================= =====================================================
``o_rx_tready``   low
``o_meta_ready``  low
``o_tx_tvalid``   low
``o_xoff``        low
``o_irq``         low
``o_pready``      low, so no APB transfer completes
``o_pslverr``     low
================= =====================================================

After reset the free cell and descriptor lists are rebuilt by an
initialization sweep. It takes about ``NUM_CELLS / 16`` cycles and never more
than ``NUM_CELLS / 8 + 64`` cycles. No ingress port accepts a beat or a
metadata word until the sweep has ended, and the ``INIT_DONE`` bit of the
``STATUS`` register shows its end. APB accesses are accepted from the first
cycle after reset, during the sweep included.

A reset in mid-traffic discards every packet in the block. An egress packet
that is being sent is cut off, because ``o_tx_tvalid`` goes low during reset.
Every counter and register returns to its reset value. The ingress MAC and
the forwarding pipeline must restart at a packet boundary, since the first
beat that a port accepts after reset starts a packet, and the first metadata
word it accepts belongs to that packet. From then on the block behaves as
after power-up.

Requests that meet on one resource
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case
     - outcome
   * - Two packets to one queue decided in one cycle, with room for only
       one (the last free cell under the queue's threshold, or the last
       descriptor)
     - Lane order decides, and exactly one is admitted. The lane 0 packet is
       checked first and admitted, and the lane 1 packet sees its charge and
       is dropped. Which port gets lane 0 is decided by the write arbiter and
       is not specified.
   * - Consecutive admissions to one queue or one ingress group
     - Each decision sees the charges of every earlier decision.
   * - Two frees to one bank in one cycle
     - Both are taken.
   * - Register write during traffic
     - The write changes the shadow copy only. It takes effect at the
       commit, between two decisions.
   * - Flush during traffic
     - As in `Egress port flush`_. Every packet of the port is either sent whole,
       discarded and counted, or dropped at admission and counted.
   * - Metadata word before its packet
     - The word is held, and the next word waits until the packet's first
       beat is accepted.
   * - Pause rising while a packet of the class is being sent
     - The packet completes.
   * - Error flag on a packet whose cells were written
     - The packet is dropped as ``DROP_ERROR`` and its cells are released.
   * - Cell free and charge to one ingress group in one cycle
     - Both are applied.

Guarantees
----------

The block guarantees the following at its ports:

* Every admitted packet leaves exactly once or is counted in exactly one
  drop counter.
* No cell is freed while a packet still uses it, so the bytes sent always
  equal the bytes received.
* After drain every ``Imin``, ``Ishr`` and ``Ihdr``, ``S``, ``H``, every
  ``Dpg``, ``Dused``, every ``Qc`` and ``Qd`` is zero, and the free cell count
  equals ``NUM_CELLS``. The registers that show them are listed under
  `Accounting counts`_.
* Packets from one ingress port and class to one egress port leave in arrival
  order.
* A lossless group whose headroom meets the formula of `Headroom sizing`_
  drops nothing.
* Lossy traffic is dropped or marked only at the decision, never mid-packet.
* At every decision of a lossy packet to queue ``q``, the queue after the
  decision holds at most
  ``q_cfg.min + alpha(q_cfg.alpha[color], FSc)`` cells plus the cells of
  one packet.

Performance
-----------

.. list-table::
   :header-rows: 1
   :widths: 50 30

   * - case
     - result required
   * - uniform unicast on every port at line rate, any size from 64 to
       9,216 bytes, over 20,000 cycles
     - at least 99.5% of offered bytes delivered
   * - four ports onto one (hot spot)
     - every other port delivers at least 99% of offered load, lossless
       classes lose nothing
   * - backlogged DWRR queues
     - byte share within 0.02 of the weight over every 256 KB window
   * - XOFF after a counter crosses its threshold
     - at most 8 cycles

Line rate is 25 Gb/s with 20 bytes of preamble and gap per packet. Each
delivery figure counts the data bytes delivered in the measured window
against the bytes offered in that window, which are the data bytes, without
preamble and gap, that the sources present by their schedules. For the hot
spot, each port above 4 counts instead the bytes offered to it in the window
that it delivers, in the window or after it. Every offered byte that is
admitted must leave after drain.

In the hot-spot case ports 0 to 3 send back to back at line rate, half lossy
frames of the simple IMIX (64, 576 and 1,518 bytes in the ratio 7:4:1) and
half lossless 129-byte frames, which the link partner stops as
`Headroom sizing`_ assumes. Of each kind, 70% go to port 4 and the rest to
ports above 4 at random. The ports above 4 send lossy IMIX frames at a load of
80% among themselves, each frame to another of them at random, and they are
the other ports that the requirement measures. The pattern needs at least six
ports (at four ports there is no port 4).

Multicast
---------

A multicast packet names a group in ``dest``. The group table holds one port
mask of ``NUM_PORTS`` bits per group, and the packet is decided against the
mask that its group held when the packet was looked up, which happens during
its decision. The packet's cells are stored once. Each admitted copy is then
an independent packet in its own queue: it is scheduled, paused, marked,
sent or discarded by its own egress port at its own time, and a copy that
waits behind a paused class never holds back the copies of other ports. The
packet's cells are freed after the last of its copies has been sent or
discarded.

Group table
~~~~~~~~~~~

Software writes a group by writing its port mask to a staging register and
then a write command with the group number (see `Registers`_). The command
replaces the whole entry at once. Every packet is therefore replicated to
exactly the old mask or exactly the new mask, never to a mixture, and copies
already admitted are not changed by a later write. A packet whose decision
comes more than 16 cycles after the write command completes sees the new
mask. The table is cleared to zero by the initialization sweep after reset,
and an empty group drops its packets as ``DROP_BAD_DEST``. Software can read
any entry back through a read command.

Pending queue
~~~~~~~~~~~~~

Admitted multicast packets wait in a pending queue of ``PEND_DEPTH`` (1,024)
entries until their copies have been appended to their queues. Entries are
returned in admission order. ``Pused`` counts the entries in use and reads as
``PEND_USED``. An entry is held from the packet's decision until its last
copy has reached its queue.

The last ``glb.pend_reserve`` entries can be taken only by packets of
lossless priority groups. Each (ingress port, priority group) counts its
entries in ``Ppg[p][g]``, and for a lossless group XOFF also rises when
``Ppg[p][g] >= pg_cfg.pend_xoff`` and is released only when
``Ppg[p][g] < pg_cfg.pend_xon`` as well as the other XON conditions (see
`XOFF`_). Lossy multicast can therefore never take the entries that a
lossless port needs, and no packet ever waits in its ingress port for an
entry: a lossy packet without an entry is dropped at its decision as
``DROP_PENDING_FULL``. A lossless packet that finds no entry at all is also
dropped as ``DROP_PENDING_FULL`` and sets the ``PENDING_FULL`` interrupt,
because the reserve or the XOFF thresholds are set too small.

Replication
~~~~~~~~~~~

Copies leave the pending queue at up to two per cycle, entry by entry, in
ascending port order within an entry. Every admitted copy is appended to its
queue, even when its port has gone under flush or its queue under watchdog
drop since the decision. Such a copy is then discarded from the queue and
counted as ``DROP_FLUSH`` or ``DROP_WATCHDOG``. A copy is never dropped
between the decision and its queue.

A packet with exactly one admitted copy is handled like a unicast packet from
its queue on.

.. include:: registers.rst
