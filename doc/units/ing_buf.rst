Cellizers and cell buffer
=========================

tn_ing packs the ingress streams into cells and requests their writes.
tn_buf holds the cells and their links and schedules the bank reads. Both
follow the cell write and cell read paths of the microarchitecture manual.

Cellizer
--------

tn_ing contains one ``tn_ing_port`` per ingress port. Each port holds one
metadata word ahead of its packet and three cell slots in flops. One slot is
being filled while up to two complete cells wait for a grant. When three
cells are complete, ``o_rx_tready`` is lowered until a grant frees a slot. On
the first beat of a packet ``o_rx_tready`` also stays low until a metadata
word is held.

Beat *k* of a cell is placed at bits ``[64*k +: 64]``, so byte *i* of the
packet lands at bits ``[8*(i mod 128) +: 8]`` of its cell. Bytes of the last
beat that ``tkeep`` does not cover are written as zero. The byte count takes
``tkeep`` of the last beat as a run from byte 0.

The oldest complete cell of a port requests a write. The request is held in
flops (``o_arb_req``, ``o_arb_cell``, ``o_arb_last``) and decided in the
cycle before it is presented, for the head cell that remains after that
cycle's pop and push. A cell that completes in one cycle therefore requests
in the next, as does the cell behind a popped one. tn_arb qualifies the
request per column with the free lists' promise and the packet handshake,
so a marker request, which writes no cell, may take either column, and a
request that ends a packet waits for ``o_pkt_ready``.

A grant seen in cycle *s* pops the head and is carried out with the flags
the request had when it was granted, held in ``gnt_cell_r`` and
``gnt_doomed_r``. A doomed head that does not end its packet is skipped
without a grant, from a registered skip decision. The granted port takes the
address of its column from ``i_alloc_cell`` and remembers it as the previous
cell of the packet.

The grant mux is an AND-OR over the one-hot grant of each column, placed in
cycle *s* and followed by the lane registers. Every lane output in *s+1* is a
flop output. An end-of-packet descriptor waits in its lane register while
``o_pkt_ready`` was low in the cycle before, because the handshake may fall
between the grant and the pop.

Drops found while a packet arrives
----------------------------------

.. list-table::
   :header-rows: 1

   * - case
     - handling
     - ``reason``
   * - ``tuser`` set with ``tlast``
     - the last cell is still written
     - ``DROP_ERROR``
   * - length passes 9,216 bytes
     - the partial cell and the remaining beats are discarded, a marker ends
       the packet
     - ``DROP_OVERSIZE``
   * - ``i_doom`` set for the packet's (port, group) when one of its cells is
       about to request
     - no further cell is written, the remaining beats are discarded, a
       marker ends the packet
     - ``DROP_INGRESS``

``DROP_INGRESS`` takes precedence over the other two reasons, and
``DROP_OVERSIZE`` over ``DROP_ERROR``. A packet of exactly 9,216 bytes is
legal and writes 72 cells. The ``bytes`` field of an oversized packet holds
the count at the beat that passed the limit (at most 9,224). A doomed packet
keeps counting its bytes to ``tlast`` under the same limit. The
end-of-packet descriptor of a marker carries the cells already written, with
``head`` and ``tail`` zero when there are none.

Cell buffer
-----------

The data are held in eight banks of ``tn_ram_sp`` (1,024 bits by
``NUM_CELLS/8`` words). A cell address is ``{row, bank}``. Every bank is
read or written at most once per cycle. Reads have priority, and a write
never meets a read because tn_fl allocates only from banks that
``o_wr_bank_free`` shows free.

Write path
~~~~~~~~~~

tn_buf registers the write lanes in *s+1* and writes the data banks in
*s+2*. The bank and row of each lane are decoded from the lanes as they
arrive in *s+1* and registered in the data RAM wrapper, beside the data of
both lanes and the lane that writes each bank. In *s+2* tn_buf picks each
bank's write data from the two lane registers, so a bank takes one 1,024-bit
data input. A lane with
``link_valid`` places ``link[link_prev] = addr`` in the write queue of the
link bank of ``link_prev`` in the same cycle.

Each of the eight link banks is a ``tn_ram_1r1w`` of ``CELL_W`` bits by
``NUM_CELLS/8`` words behind a 16-entry write queue. The queue takes two
entries per cycle and writes one per cycle into the RAM, so a pair of link
writes to one bank never stalls the cell writes. A read of a link bank is
compared with every queue entry, including the one being written, and the
newest matching entry replaces the RAM data. An older entry for the same row
is hidden from the comparison when a newer one arrives. A link read issued in
*s+1* or later therefore returns the value written with the lane presented
in *s+1*.

Each bank holds two more link RAMs of the same shape, each behind its own
write queue. The skip bank holds, for every cell, the cell two places later
in its packet. tn_buf keeps the last two cells written by each ingress port,
and a lane that links cell *p* to the new cell also writes ``skip[c] = addr``
for the cell *c* before *p*, when *p* itself was written with a link to *c*.
The skip is read with the link by every data read and returned on
``o_rd_skip``, which lets tn_egr keep two reads of one packet in flight. The
link copy receives the same writes as the link bank and serves only the
link-only reads of the release engine.

The queues cannot overflow. Only the last written cell of each ingress port
can still receive a link write, and a cell can be written into a bank at
most once per cycle, while the queue drains one entry per cycle whenever it
is not empty. The sum of the queue occupancy and the number of ports whose
last cell lies in the bank therefore never exceeds ``NUM_PORTS`` + 1, and
the occupancy never exceeds ``NUM_PORTS``. A skip write goes to the cell
before a port's last cell, so up to two cells per port can still receive
one, and the skip queue holds ``2 * MAX_PORTS`` (32) entries.

A write that finds its queue full overwrites a waiting entry. Each bank
registers the overflow of its three queues, and ``o_error`` of tn_buf is the
OR of these 24 registers, so ``ERR_BUF_LINK`` is asserted in the cycle after
the overflow without a further register in tn_buf.

Read scheduler
~~~~~~~~~~~~~~

The scheduler grants up to two of the ports' requests per cycle, in distinct
banks. The first grant goes to the first requesting port at or after a
rotating pointer. The second grant goes to the first requesting port, in the
same rotation, whose cell lies in another bank. To keep the two grants from
following each other in the cycle, a second grant is found for each of the
eight banks beside the first grant, and the bank of the first grant picks
one. The pointer then moves to the port after the first grant. Link-only
reads use the link copy, which no data read touches. Both lanes are granted
unless they ask for one bank. Such a tie is won by the lane that lost the
previous one.

A read granted in cycle *g* uses its banks in RAM cycle *g+3*. Its bank and
row are chosen from the read pipeline in *g+2* and registered in the data
RAM wrapper, so that the address of a bank leaves a register in the RAM
cycle. The link stores take the same choice from a register of tn_buf.
``o_wr_bank_free`` in cycle *g+1* is the complement of the banks granted in
*g*, so a bank shown free in cycle *s* has no read in RAM cycle *s+2*. The
RAM outputs of each bank are registered in *g+4*, and the lane is selected
from those registers for the return in *g+5*.

Banks
~~~~~

Each bank is a ``tn_buf_bank``, which contains the data RAM, the link, skip
and link copy stores with their write queues, and the read data register of
the bank (1,024 flops). tn_buf keeps the read scheduler, the write lanes, the
last cells of the ports, the request registers of every bank and the data
registers of the two write lanes, and places one ``tn_buf_bank`` per bank, so that a bank can be laid
out once as a partition. The bank takes ``NUM_CELLS`` like tn_buf and holds
``NUM_CELLS/8`` rows, so it can be synthesized on its own with the
parameters of the other units. In the table, *r* is the RAM cycle of the
data RAM, which is also the cycle in which the link stores are read and
written.

.. list-table::
   :header-rows: 1

   * - port
     - cycle
     - function
   * - ``i_data_rd``, ``i_data_rd_row``
     - *r-1*
     - data read, registered in ``tn_ram_sp``
   * - ``i_data_wr``, ``i_data_wr_row``
     - *r-1*
     - data write, registered in ``tn_ram_sp``
   * - ``i_wr_data``
     - *r*
     - data of the write, picked by tn_buf from its two lane data registers
   * - ``i_rdata_en``
     - *r+1*
     - loads the RAM output into the read data register
   * - ``o_rdata``
     - *r+2*
     - read data register, held until the next read of the bank
   * - ``i_link_rd``, ``i_link_rd_row``
     - *r*
     - read of the link and skip stores beside the data read
   * - ``i_link_wr``, ``i_link_wr_row``
     - *r*
     - link writes of the two lanes, queued for the link store and the link
       copy
   * - ``i_skip_wr``, ``i_skip_wr_row``
     - *r*
     - skip writes of the two lanes
   * - ``i_wr_next``
     - *r*
     - cell addresses of the two lanes, written by the link and skip writes
   * - ``i_copy_rd``, ``i_copy_rd_row``
     - *r*
     - link-only read of the link copy
   * - ``o_link_next``, ``o_skip_next``, ``o_copy_next``
     - *r+2*
     - link, skip and link copy of the row read in *r*
   * - ``o_overflow``
     - *r+1*
     - overflow in *r* of the link, skip and link copy queues (bits 0 to 2),
       registered in the bank

Read-grant bound
~~~~~~~~~~~~~~~~

A read request held from cycle *t* is granted no later than cycle
*t + NUM_PORTS - 1*, that is within 16 cycles in the default build, whatever
the banks of the other requests. While the port waits, the first grant goes
to a port between the pointer and the waiting port, and the pointer moves
past that port, so the distance to the waiting port shrinks every cycle until
it is granted. The bound holds when every port requests one bank. It is
checked by the assertion ``read_grant_bound`` in tn_buf, which counts the
cycles each request has waited.
SymbiYosys proves it without a depth limit, using abc pdr, at 4 and 16 ports
with 16 cells and idle write lanes in ``tn_buf_grant_n4.sby`` and
``tn_buf_grant_n16.sby``.

A link-only request is granted in the cycle it is presented or in the next
one. This is checked by the assertion ``link_grant_bound`` and proven with
the read-grant bound in the same two proofs.

Write queue bound
~~~~~~~~~~~~~~~~~

SymbiYosys proves that neither the link queue (``NUM_PORTS`` entries) nor
the skip queue (``2 * NUM_PORTS`` entries) of one bank overflows, at 4 and
16 ports, in ``tn_buf_link_n4.sby`` and ``tn_buf_link_n16.sby``. The
testbench drives one bank from an abstract ingress that counts ports rather
than naming them: ports whose last cell lies in the bank, and ports whose
cell before the last lies there and is linked to it. In every cycle two
lanes of two ports each write a new cell, at most one of them into the bank,
and a lane that continues a packet writes the link of a counted last cell or
the skip of a counted earlier cell. Rows, link values and reads are tied
off, because they do not affect the occupancy, and the queue's own
assertions are left to simulation.

The proof is by induction (smtbmc, depth 3) with these invariants: the
queue entries form one run from the head, the link queue occupancy plus the
counted last cells is at most ``NUM_PORTS`` + 1, and the skip queue
occupancy plus both counts is at most ``2 * NUM_PORTS`` + 1. It takes 15
seconds at 16 ports (``make formal``). At 4 ports the bound was also
checked to be tight: the link queue reaches ``NUM_PORTS`` entries, and a skip
queue of only ``NUM_PORTS`` entries fails the proof.

Latencies
---------

.. list-table::
   :header-rows: 1

   * - path
     - latency in cycles
   * - write grant (*s*) to write lane at tn_buf
     - 1
   * - write grant (*s*) to data RAM write
     - 2
   * - write grant (*s*) to link value visible to reads
     - 3
   * - read grant to RAM cycle
     - 3
   * - read grant to ``o_rd_ret`` and ``o_rd_data``
     - 5
   * - link-only read grant to ``o_lnk_ret``
     - 5
   * - link-only request to grant
     - at most 1
   * - read grant to ``o_wr_bank_free``
     - 1

RAM wrappers
------------

Each wrapper contains one flop model of its array, which is used in every
build without ``TN_ASAP7``. With ``TN_ASAP7`` defined the wrappers place
ASAP7 macros instead, unless the array holds 4,096 bits or less, in which
case the flop model is kept.

``tn_ram_sp`` takes a read request and a write request one cycle ahead of
the RAM cycle and registers them. The write data come in the RAM cycle, and
the read data one cycle after it. A read wins over a write presented in the
same cycle, which tn_buf never does. The wrapper tiles ``fakeram7_256x256``
in width and depth (64 macros for a bank of 4,096 rows). Its request
registers are replicated, one copy of the read flag, the read address and
the write address for every group of at most eight macros and one chip
enable per row of macros, and the read or write address is chosen after the
copies, one multiplexer per group. No register or gate of the address path
therefore drives more than eight macro pins. The copies carry ``keep``. The
row select of the output is registered beside the macro output.

``tn_ram_1r1w`` tiles ``fakeregfile_128x64``. Entries narrower than the
macro word are packed two, four or eight to a word, and the write mask of
the macro selects the entry, so a 15-bit link bank of 4,096 words uses
eight macros. Read data are valid ``LATENCY`` cycles after
the read (1 by default, 2 for the pool banks of tn_qm) and hold no meaning in
other cycles. A write is seen by every read issued in a later cycle.

In the macro build of ``tn_ram_1r1w`` the write is registered and reaches
the macros one cycle late. The registers are replicated, one copy of the
word address, data and mask for every group of at most eight macros and one
write enable per row of macros, so that no write register drives more than
eight macro pins. They carry ``keep`` so that synthesis does not merge the
copies. With ``LATENCY`` 1 the read address goes to every macro directly from
the user's logic, which suits the wrappers of 16 macros or fewer, and a read of the entry written in the cycle before takes the written slices
from a forwarding register, because the macro does not define the bits it
writes in the cycle of the read. With ``LATENCY`` 2 the read address and the
row enables are registered per group like the write, so the macros see reads
and writes in their original order and no forwarding is needed. The row and
slot of the output are selected by one-hot registers, one row select per
macro column. The flop model adds a register after the array for
``LATENCY`` 2.

The Liberty views of the macros do not say what a read returns when its word
is written in the same cycle, so no unit may rely on it. In simulation every
build of ``tn_ram_1r1w`` returns the poison word ``16'hdead`` (repeated to
the entry width) for an entry read and written in the same cycle, and
``tn_ram_sp`` returns it from a write until the next read. The poison is
left out of synthesis and formal builds (``SYNTHESIS`` defined).

Simulation models of both macros are in ``syn/macros``. Their pin names
follow the LEF and Liberty views of the ASAP7 platform. The fakeregfile
model has separate read and write clocks and a bit-wise active-high write
mask, and both macros return read data one cycle after the read. The
fakeregfile model inverts the bits that are written in the cycle of a read
of the same word and returns the other bits unchanged. The fakeram model
returns the inverted old word after a write. The write-mask polarity is
taken from the pin name ``wmask_in`` in the LEF and Liberty, which give the
pin no function. The platform's own Verilog of the fakeregfile is a
single-port model without the pin.

The packing of narrow entries relies on the masked write leaving the other
bits of the macro word readable in the same cycle, because two entries of
one macro word can be read and written together. The Liberty does not state
this either.
