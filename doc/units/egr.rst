tn_egr
======

tn_egr turns selected descriptors into egress streams, frees the cells it has
read, reports finished copies of multicast packets to tn_mcr and walks the
chains of dropped and discarded packets. It is built from four modules.
``tn_egr_port`` is the engine of one egress port and is instantiated
``NUM_PORTS`` times. ``tn_egr_rel`` is the release engine with its two
input queues, and ``tn_egr_rel_lane`` is one of its two walker lanes. ``tn_egr``
steers descriptors and read returns to the ports and arbitrates the two free
lanes and the finished-copy lanes (discard events, reference updates and
discarded chains).

Port engine
-----------

A descriptor on ``i_deq_desc`` goes to port ``qid >> log2(NUM_CLASSES)``. Both
lanes may carry descriptors for one port in the same cycle, and they are taken
in lane order. Each port has four packet contexts, used in selection order.
The scheduler's credits allow ``SEL_DEPTH`` packets that have not started.
The third context holds the packet being sent or discarded, and the fourth a
packet discarded ahead of the send pointer (see Flush).

Cells are read in chain order. Every read return carries two links of the
chain: ``next`` (the following cell) and ``i_rd_skip`` (the cell after
that, from tn_buf's skip links). A context keeps the next two addresses it
may read, so it can have two reads in flight. The first read uses
``desc.head``, and a two-cell packet reads ``desc.tail`` right behind it.
When a read returns with no other read of the context in flight, its
``next`` and skip become the next two addresses. When one is still in
flight, the skip is the next address and the one after it comes with the
later return.

A read request is registered on ``o_rd_req`` and ``o_rd_cell`` and held
until ``i_rd_gnt``. The contexts share one request register and two tags, so
the port never has more than two reads between request and return. Only the
oldest context that still has cells to read may issue, so the reads of the
packet being sent are never queued behind those of a later packet. A doomed
context (see Flush) never issues and is passed over in this order. Returns
are matched to their context and slot through the two-entry tag FIFO,
because tn_buf returns a port's reads in grant order.

Cell storage
------------

Each port holds five 1,024-bit cell slots in flops. A slot is taken when a
read is issued and given back when the last beat of its cell has been loaded
into the output register. A context may hold at most three cells, counting
those in flight. Because a younger context reads only after every older one
that can still be sent has issued its last read, the packet being sent never waits for a slot or a
tag taken by a later one, and its three cells and the first two of the next
packet fit in the five slots.

A slot holds its cell as 16 beats of 64 bits. Each time a beat is loaded into
the output register, the slot it came from moves down by one beat, so the beat
to send is always beat 0 of the first slot of the sending context. The send
multiplexer therefore chooses among the five beat-0 registers (320 flop
outputs) and not among the 5,120 bits of the five cells. A cell flop takes its
next value from itself, from the flop one beat above it in the same slot or
from its bit of ``i_ret_data``. A read return never writes the slot being sent
from, because a context sends only from cells it already holds.

Gap bound
~~~~~~~~~

The read of cell *j* of a packet is issued no later than the cycle in which
cell *j* - 3 has been sent, because by then the slot is free, the address has
come with the return of cell *j* - 2, and the request register has passed the
read of cell *j* - 1. The request register passes one read per grant wait,
at most 16 cycles at the read-grant bound, which is the time of one full cell
at the bus rate. From issue to use a read takes at most 22 cycles: one cycle
into the request register, up to 15 waiting, the return latency *L* = 5 and
one cycle to load the slot. Cell *j* is therefore held at least 10 cycles
before its first beat is due, and a packet cannot have a gap as long as the
read-grant bound does not exceed 16 cycles. At the start the packet holds
two cells, which covers the first read issued after it.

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

Every cell of a unicast packet (``desc.copies`` of 1) is freed when its read
returns, since its data is then held in a slot. The free carries the
return's address and the ingress port and group of the descriptor that owns
the read. The two return lanes map onto the two free lanes, so inline frees
alone never exceed the free slots. Cells of a shared copy
(``desc.copies`` above 1) are read but never freed inline.

``o_free`` is registered. Inline frees are placed in return lane order, and
the release engine fills the lanes left over, alternating which of its lanes
goes first in every cycle, lane 0 in the first cycle after reset. Discarded packets are freed by the release engine, so apart from
reads already in flight when a discard begins, inline frees come only from
cells that are sent.

Release share
~~~~~~~~~~~~~

The ports together can ask for two reads in every cycle (single-cell packets
at the bus rate), and their inline frees would then take every free slot. To
avoid starving release, a cell that the release engine holds ready to free
waits at most ``REL_PERIOD`` - 1 = 3 cycles. In the cycle its wait reaches 3,
it takes the first lane, ahead of the inline frees. The release engine
therefore frees at least one cell in every 4 cycles in which it has a cell
ready, whatever the read load.

An inline free that loses its lane to release is placed in a 16-entry skid
FIFO, whose entries go ahead of the inline frees of later cycles. The skid
can grow by at most one entry per reserved cycle. Two registered holds keep
it short, each set and cleared at different fills. Both delay only the reads
of packets that have not started, so neither makes a gap inside a packet.

* The pace hold (``hold_ahead_r``) is set when the skid reaches 4 entries
  and cleared when it is empty. While it is set, a port that is ahead of its
  read pace issues no first read for a packet that has not started. Later
  reads of a packet whose first read has been issued are not held, so a
  packet once begun gathers the cells it needs to start.
* The full hold (``hold_start_r``) is set when the skid reaches 10 entries
  and cleared when it holds fewer than 4. While it is set, no port issues a
  read for a packet that has not started. This leaves only the reads of
  packets being sent, at most one per port per 16 cycles, so the skid
  drains. The full hold is a bound for loads the pace hold does not cover,
  and the unit testbench never saw it set in ``release_line_rate`` or
  ``release_share``.

The read pace of a port (``pace_r``) is a 6-bit count that rises by 2 in
every cycle up to 63 and falls by ``PACE_COST`` = 19 for every read issued,
floored at zero. The port is ahead while the count is below 56. It therefore
allows two cells per 19 cycles, and from a full count a port can begin one
packet before it is ahead. A port is held only while it has issued more than
two reads per 19 cycles since its count was last at 56 or more, and it
issues its next first read in the cycle in which the count is back at 56. A
port held in every cycle therefore still reads two cells per 19 cycles on
average while it has packets to read.

The hold rests on these bounds:

* Sending at line rate takes at most two cells per 20.27 cycles, for 129-byte
  packets (149 bytes with preamble and gap, at 7.35 bytes per cycle). A port
  that is held has therefore read ahead of line rate.
* Two cells per 19 cycles carry at least 7.84 wire bytes per cycle for any
  packet of 64 bytes or more, since 129-byte packets have the fewest wire
  bytes per cell (74.5), or the bus rate where that is lower. The pace hold
  thus never holds a port below line rate on average. It counts reads, not
  the data a port holds unsent, so a port that read ahead while its MAC kept
  it at line rate can be held from the first read of its next packet for
  longer than its unsent data lasts, and start that packet a few cycles late
  (README, known issue 15).
* Sixteen ports held at their pace read 16 x 2 / 19 = 1.68 cells per cycle,
  below the 1.75 slots per cycle that the reserved lane leaves to inline
  frees, so the skid drains under the pace hold once every port is ahead.

=================== ========= ===============================================
constant            value     meaning
=================== ========= ===============================================
``REL_PERIOD``      4         longest wait of a ready release cell, plus one
``SKID_DEPTH``      16        inline frees waiting for a lane
``SKID_HOLD``       4         skid entries that set the pace hold, and below
                              which the full hold is cleared
``SKID_FULL``       10        skid entries that set the full hold
``PACE_COST``       19        fall of a port's pace count per read, against a
                              rise of 2 per cycle
``PACE_AHEAD``      56        pace count below which a port is ahead
=================== ========= ===============================================

The reserved lane takes at most one free slot in 4 cycles, and only while
release has work, which leaves the reads at least 1.75 slots per cycle. With
one-beat packets on 16 ports at the bus rate (``release_share``), the unit
testbench measured 1.67 inline and 0.31 release frees per cycle and a skid
of at most 6 entries. With 129-byte packets on 16 ports at the bus rate and
a 72-cell chain every 72 cycles (``release_line_rate``), every port sent
7.87 to 8.02 wire bytes per cycle from its first beat to its last, against
the line rate of 7.35, release freed 0.31 cells per cycle and the skid held
at most 8 entries.

Shared copies
-------------

A context of a shared copy owes one reference update. It is owed when the
last read of the copy returns, or when a discard of the copy ends, and the
update names the descriptor's ``tail``, ``copies``, ``head``, ``cells``,
``port`` and ``pg``. A discarded shared copy needs no walk, because its
descriptor already holds the tail.

Each port has one record register that carries at most one finished copy:
a discard event, a discarded chain, a reference update, or an event together
with its chain or update. A context that owes a record keeps its
descriptor until the record is taken, and no context of the port starts or
begins a discard while another context owes one. This keeps the contexts
that hold a packet or a record at three, besides one discarded ahead, and it
keeps the discard events of a port in selection order.
A discard that finds the record register empty and no context owing writes
its record into the register in the cycle it is decided, and its context
never owes one.

Record service
~~~~~~~~~~~~~~

tn_egr takes up to two records per cycle onto ``o_disc_evt``, ``o_ref_upd``
and the release engine, all registered. The ports are served in rotating
priority. Priority starts at the port after the last one taken
(``fin_first_r``), the first grant goes to the first waiting port in ring
order from there, and the second grant to the next one. When both records
carry updates whose tails lie in one bank, the second grant is not given,
and that port is first in the next cycle. No later port is taken in its
place, because that would move the priority past it.

Records are taken only while the release engine shows room for updates
(``o_upd_room`` of ``tn_egr_rel``). Without room no record is taken and the
priority does not move. A record is taken in any cycle with room in which
it wins, and the priority moves at least one place towards a record that
loses. A record therefore waits at most ``NUM_PORTS`` - 1 cycles with room
(15 at 16 ports) before it is taken (``a_fin_wait``, from a wait counter per
port that counts the cycles with room). A port holds one record at a time,
and at most three of its contexts can owe one, so a finished copy reaches
the record outputs within 3 x ``NUM_PORTS`` cycles with room. How long room
can be withheld, and with it the wait counted in every cycle, is given under
Withheld room.

A discarded chain has its entry reserved by the release credit taken when
its discard began (see Flush), so it never waits for room. An update takes
an entry of the admission queue for the chain its answer may bring, and the
room for it is computed in the release engine (see Release engine).

Each answer on ``i_ref_ret`` with ``last`` set enters the admission queue of
the release engine as a chain. Answers come a fixed number of cycles after their update, without
backpressure, so the room for the chain is taken when the update is issued.

Flush
-----

While ``i_flush[p]`` is set, or the bit of the packet's queue in
``i_wd_drop`` is set, a context that reaches the send pointer before it has
started is discarded instead of sent. ``o_desc_taken`` pulses as for a start.
The context issues no further reads. Cells already held are dropped from
their slots, one per cycle, and reads in flight are awaited (a unicast cell
that returns is freed inline as usual). The discard then ends and the
context owes a record with a ``DROP_FLUSH`` event (``DROP_WATCHDOG`` when
only the queue's watchdog bit was set), with ``queue_valid``, the queue and
the ingress port and group. A unicast copy adds the rest of its chain (the
next address to read and the cells not yet read) for the release engine,
and a shared copy adds its reference update unless it was already sent. A
packet whose first beat has been presented is completed normally.

A context that has not started is doomed in the first cycle in which the
``i_wd_drop`` bit of its queue is set, and stays doomed until it is
discarded, even if the bit falls. A doomed context issues no read, and the
contexts behind it read as if it were not there. Its doom is kept because
they may by then hold the slots it would need to be sent without a gap.

A context doomed before its first read holds no cell and has no read in
flight. Its discard takes no cycle of the send pointer when the record
register is empty, no context owes a record and, for a unicast copy, a
release credit is free:

* At the send pointer it is discarded and freed in one cycle, and the send
  pointer moves on in the same cycle (``quick_discard``).
* Right behind a packet being sent, it is discarded ahead of the send pointer
  (``ahead_discard``), either in the cycle in which that packet's last beat
  is loaded or earlier, as soon as a packet that is not doomed waits behind
  it. Its context is marked (``ctx_gone_r``), and the send pointer steps over
  it at the last beat of the packet being sent, so the next packet can begin
  in the following cycle.

In both cases the record goes straight into the record register. An early
discard returns the scheduler credit while the packet ahead is still sent,
so the scheduler can fill both of its places again before that packet ends.
It waits for a packet behind it because the scheduler takes a drained
selection, returned while no other selection waits, as a sign that the port
has nothing else to send, and would then select the drained queue again
(see the scheduler's note). Under a flush alone no context is doomed,
because the port has no other traffic, and a context that holds no cell is
discarded at the send pointer in one cycle under the same conditions.

Each port holds two release credits. A unicast copy that still has cells to
read takes one when its discard begins and waits at the send pointer while
the port has none. The credit comes back when the chain is loaded into a
release walker. A context at the send pointer that is due to be discarded
issues no read, so the chain named in the record is the one counted when the
credit was taken. A port therefore never has more than two discarded chains
between its discard and a walker, and a slow release holds back only the
discards of that port.

The credit register of each port is an output of tn_egr, ``o_rel_credit``,
so that the scheduler can select a packet of a watchdog-drained queue only
while its discard will find a credit, and the register is read there one
cycle later. The scheduler also reads ``o_port_idle`` to pace such
selections while the port has other traffic (see the scheduler's note). A
discard still stops the port when its context was doomed after it had begun
to read, or when it has to wait for the record register or a credit.

``o_port_idle[p]`` is registered and set when port *p* has no context in use,
no beat in its output register and no record waiting.

Release engine
--------------

The engine has two queues in flops. The admission queue takes up to four
chains per cycle: two from ``i_rel`` and two answers with ``last`` set, in
the order ``i_rel`` lane 0, ``i_rel`` lane 1, answer lane 0, answer lane 1.
The discard queue takes the two discarded chains of the record service, each
with the egress port whose credit it holds. It has 2 x ``NUM_PORTS``
entries, rounded up to a power of two, which is the most that the credits
allow. The engine also counts the updates whose answer has not come.

The admission queue is one FIFO of 64 entries stored as four banks of 16,
one bank per arrival. Entry *i* of the FIFO is kept in bank *i* mod 4, so
the chains of one cycle go to consecutive banks from the write bank on, and
the two chains loaded in a cycle are the heads of consecutive banks from the
read bank. Each bank has its own write and read row pointers and takes at
most one write and one read per cycle. Only the four arrival lanes are
steered to the banks, and no entry has a multiplexer over the arrivals or
is read by more than one 16-way multiplexer. The order, the count and the
limits below are those of a single 64-entry FIFO.

================ ========== ====================================================
limit            value      effect
================ ========== ====================================================
ready            28         ``o_rel_ready`` (registered) is high while the
                            admission queue plus the answers owed hold at most
                            28, which leaves room in the 64 entries for the two
                            chains of the cycle it falls, ``PKT_SKID`` after,
                            and the answers owed rising to their limit
answers owed     16         updates are taken while the answers owed are at
                            most 12, which allows for the picks of two cycles
                            that the registered count has not seen
update room      64         updates are taken while the admission queue, the
                            answers owed, 4 uncounted picks and the chains that
                            ``i_rel`` may still bring add up to at most 64
================ ========== ====================================================

The room for updates (``o_upd_room``) is registered. It is high when both
limits on updates hold for the counts of the next cycle. After
``o_rel_ready`` falls, ``i_rel`` may bring ``PKT_SKID`` + 2 = 18 chains
(``REL_SKID``), two in the cycle it falls and ``PKT_SKID`` after. The engine
counts the chains taken while ``o_rel_ready`` is low (``rel_skid_r``, cleared
while it is high) and keeps the rest of the 18 free for them. The queue
term is therefore

  queue + owed + 4 + 18 - ``rel_skid_r`` <= 64.

Admission's chains never withhold room on their own. While ``o_rel_ready``
is high the queue and the answers owed hold at most 28, and from then on
admission adds at most 2 + 18 chains, which leaves at least 16 entries for
the answers owed. Room is withheld only while the answers owed are above 12
or the admission queue holds more than 28 chains. tn_mcr answers in a fixed
3 cycles, so far fewer answers are ever owed and only the second case
arises. ``i_rel`` is then held back and no update is issued, so the queue
gains no chain beyond those already counted, and room comes back as the
walkers load chains.

Each lane has twelve walkers: eight for admission chains and four for
discarded chains. In every cycle each queue can load one chain into each lane
that has a free walker of its kind, so discarded chains never keep a walker
from admission's chains. A walker holds the current cell of its chain, the
cells left, and the ingress port and group. A walker whose current cell is
not the last one requests a link read on its lane's ``o_lnk_req``, which is
registered and held until ``i_lnk_gnt``. When the link returns, the walker is
found by address, the cell is pushed into the lane's free FIFO, and the
walker moves to the next cell. The last cell of a chain needs no link read
and is pushed directly when no link return uses the FIFO in that cycle. No
cell is freed before its link has been read, so a freed cell can be
reallocated and its link rewritten without harm.

The link read and the push of a last cell of each cycle go to admission's
walkers first, in rotating order among them. A discarded chain's walker is
served when no admission walker asks for the same step, or once admission's
walkers have taken ``EGR_PERIOD`` - 1 = 7 steps while discarded chains
asked. From then until a discarded chain is served the admission walkers are
held, so that the FIFO gains the room a link read needs. Discarded packets therefore take at
least one in 8 of a lane's steps while they have work and no more than
admission leaves.

=========================== ============================================
sizing                      value
=========================== ============================================
admission queue             64 chains in four banks of 16
discard queue               2 x ``NUM_PORTS`` chains, power of two
walkers                     8 admission and 4 discard per lane
free FIFO                   16 cells per lane
link reads per walker       one per *L* + 2 cycles
``EGR_PERIOD``              8 cycles
=========================== ============================================

A link read is issued only while the lane's free FIFO has room for every link
read in flight and one last cell, so a return always finds room. With *L* = 5
the eight admission walkers of a lane issue up to 8/7 link reads per cycle,
which exceeds the lane's share of the free slots. The unit testbench measured
1.88 frees per cycle for chains of one to 20 cells with every free slot
available.

Release time
~~~~~~~~~~~~

The time from the end of a shared packet's last copy (its last read return,
or the end of its discard) to the free of the packet's last cell is made of
these steps. Here *c* is the packet's cells, *L* = 5 the link latency, and
the release engine has no other work.

====================================== ==========================
step                                   cycles at most
====================================== ==========================
record service, three records deep     3 x ``NUM_PORTS``
answer from tn_mcr                     3
queue entry and load into a walker     2
link reads                             (*c* - 1) x (*L* + 2)
last cell through the free FIFO        1
free lane and ``o_free`` register      ``REL_PERIOD`` + 1
====================================== ==========================

The sum is within 3 x ``NUM_PORTS`` + 7 *c* + 16 cycles (568 for a 9,216-byte
packet at 16 ports). With other chains in the engine, each cell of the
chains ahead of it adds at most 7 cycles, because a walker that holds a
chain frees at least one cell per *L* + 2 cycles and each ready cell finds a
lane within ``REL_PERIOD`` cycles. Discarded chains count among the other
chains only for the steps they take, at most one in 8 per lane while
admission's walkers ask for the same kind of step.

Withheld room
~~~~~~~~~~~~~

Room for updates is low while the queue term of the update room fails, that
is while the queue and the answers owed, less ``rel_skid_r``, exceed 42
(64 less 4 uncounted picks and 18 chains of ``i_rel``). While
``o_rel_ready`` is low, a chain from ``i_rel`` raises both the queue and
``rel_skid_r``, and an answer with ``last`` set moves an entry from the
answers owed to the queue. The difference therefore rises only with updates
and falls with every load and every answer without ``last``. Room is
computed for the counts of the next cycle and misses the picks of two
cycles, so the difference never passes 42 + ``UPD_SLACK`` = 46, and a run
without room ends after at most ``UPD_SLACK`` = 4 loads. The queue depth,
the ready limit and ``PKT_SKID`` do not enter the bound, and a deeper queue
would not shorten a run. The owed limit never withholds room,
because tn_mcr answers in 3 cycles, so at most 6 answers are owed against
the 12 that room allows.

A load needs an idle admission walker. While room is withheld the queue
holds more than 28 chains, so all 16 admission walkers hold a chain, each of
at most 72 cells (``MAX_PKT_CELLS``, a 9,216-byte packet and also the part
of an oversized packet that is written). Before 4 of them have finished,
they push at most 16 x 71 + 3 x 72 cells. No record is taken while room is
withheld, so no discarded chain joins the engine, and the discard walkers
push at most the chains that the release credits allow and the 8 chains
they hold. The one-in-8 share of ``EGR_PERIOD`` does not bound these
pushes, because a discarded chain's last cell is pushed whenever no
admission walker holds a last cell, and it can take the free FIFO place that
an admission link read waits for. Every push needs a place in a free FIFO,
and the two FIFOs may hold 32 cells when the run begins. tn_egr frees a
release cell in every ``REL_PERIOD`` = 4 cycles in which one is ready, which
is the release rate of the specification under any read load. With eight
busy walkers per lane, link-only reads granted within one cycle (the cell
read path of the microarchitecture) and *L* = 5, the engine keeps that rate
from its first link round trip on.

=============== ===============================================================
term            cells or cycles
=============== ===============================================================
admission cells 2 x ``ADM_CHAINS`` x (``MAX_PKT_CELLS`` - 1) plus
                (``UPD_SLACK`` - 1) x ``MAX_PKT_CELLS``, 1,352
discarded cells (``EGR_CREDITS`` x ``NUM_PORTS`` + 2 x ``EGR_CHAINS``) x
                ``MAX_PKT_CELLS`` = 144 x ``NUM_PORTS`` + 576
free FIFO cells 2 x ``FREE_DEPTH`` held when the run begins, and 4 pushes of
                its last two cycles, 36 in all
cycles per cell ``REL_PERIOD`` = 4
fixed cycles    *L* + 6 = 11, for the first link round trip, the last push,
                the load and the room register
=============== ===============================================================

A run without room therefore lasts at most 4 x (1,352 + 144 x
``NUM_PORTS`` + 576 + 36) + 11 = 7,867 + 576 x ``NUM_PORTS`` cycles, which is
10,171 at 4 ports and 17,083 at 16 ports (``WITHHELD_BOUND`` of
``tn_egr_rel``). A record waits at most ``NUM_PORTS`` - 1 cycles with room,
and one run can fall before each of them and before the cycle in which it
is taken. It therefore waits at most ``NUM_PORTS`` x (7,868 + 576 x
``NUM_PORTS``) - 1 cycles counting every cycle, 40,687 at 4 ports and
273,343 at 16 ports. This second bound is loose, because the walkers that
end one long run are most of the way through their chains in the next, but
it needs no count across runs.

While room is withheld, a port whose next packet waits behind its record
sends nothing, so a port that sends multicast copies or discards packets
can fall below line rate for the length of a run. Under the conditions of the
flush rate only the flushed port holds records, and the chains that withhold
room are its own, so its discards keep the pace at which release frees its
cells.

Detected errors
---------------

``o_error`` (``ERR_EGR``) is registered and set for one cycle after an event
that has no owner:

* a read return for a port with no read between request and return, or
  for a port at or above ``NUM_PORTS``,
* a link return whose address no walker waits for,
* an answer on ``i_ref_ret`` beyond the updates whose answer has not come.

The event is dropped and the block keeps running. A stray read return is
neither stored nor freed, a stray link return frees nothing and moves no
walker, and a stray answer enters no chain and leaves the count of answers
owed unchanged. Every other packet, chain and copy continues as before.

A top-level test can raise the bit through the answer flops of tn_mcr. A
plain write (not a force) of ``1 << 63`` to ``u_mcr.u_ref.o_ref_ret`` below
``tn_top`` after a falling clock edge, while no update is in flight (for
example when the block is idle after the initialization sweep), gives an
answer on lane 1 for one cycle, because the flops reload at the next edge.
``o_error`` of tn_egr is high in the following cycle, and ``ERROR_STATUS``
then reads ``0x20``.

Assertions
----------

* A port has at most two reads between request and return, and the reads in
  flight of its contexts add up to its tags.
* A port's record is held until it is taken, and the two update lanes of a
  cycle name tails in distinct banks.
* The admission queue never overflows counting the answers owed, the
  answers owed stay within their limit, and the discard queue never
  overflows.
* Room for updates is withheld only while the answers owed are above 12 or
  the admission queue holds more than 28 chains (``a_room_withheld``), and
  ``i_rel`` brings at most 18 chains while ``o_rel_ready`` is low
  (``a_rel_skid``).
* Each bank of the admission queue holds exactly the entries of the FIFO
  that fall to it, and the write bank is ahead of the read bank by the count
  modulo 4.
* Read and link requests are held until granted.
* Every descriptor finds a free context that owes no record.
* The slots in use equal the cells held plus the reads in flight.
* ``o_tx_tvalid`` never drops inside a packet, and a beat is held while
  ``i_tx_tready`` is low.
* ``o_tx_tkeep`` is all ones before the last beat and a contiguous run from
  byte 0 on it.
* The free FIFOs never overflow, and no link return matches two walkers.
* A finished-copy record waits at most ``NUM_PORTS`` - 1 cycles with room
  (``a_fin_wait``, from a wait counter per port that counts the cycles with
  room).
* Room for updates is never withheld for more than 7,867 + 576 x
  ``NUM_PORTS`` cycles in a row (``a_withheld_run``, from a saturating count
  of the cycles without room).
* A port never holds more than two release credits, and every discarded
  chain it names has at least one cell.
* While a lane's discarded chains are due, no admission walker of the lane
  takes a link read or a push.
* A release cell that has waited ``REL_PERIOD`` - 1 cycles takes a lane, and
  the skid never overflows.
* Under the pace hold a port issues the first read of a packet only while
  it is not ahead (``a_pace_hold``), and the full hold is set only together
  with the pace hold (``a_hold_nested``).
* The two free lanes never carry the same cell, every freed cell is within
  ``NUM_CELLS``, and lane 1 is used only with lane 0.

Verification
------------

``dv/unit/test_egr.py`` drives tn_egr with a model of tn_buf (fixed-latency
data and link reads of a filled memory with ``next`` and skip links, two
grants per cycle in distinct banks), a scheduler model that keeps
``SEL_DEPTH`` credits per port, a release sender that uses the full
``PKT_SKID`` allowance, and a model of tn_mcr that counts the updates of each
stored packet and answers them four cycles later. It checks every packet's
bytes, ``tkeep`` and ``tuser``, the discard events and their reasons, and
that every cell is freed exactly once to its ingress port and group, never
before its data or link was read and, for a shared packet, never before its
last copy has finished. A case ends as soon as every packet has been sent or
discarded and every cell freed. It runs with ``pytest dv/unit/test_egr.py``
at 4 ports, 4,096 cells and 4 classes and at 16 ports, 32,768 cells and 8
classes.

.. list-table::
   :header-rows: 1

   * - case
     - stimulus
     - result at 16 ports
   * - ``mixed_traffic``, ``back_to_back``, ``long_read_waits``, ``flush_port``
     - random unicast traffic, line rate, 16-cycle read waits, flush
     - pass, no idle cycle between queued packets at line rate
   * - ``release_rate``
     - 400 chains of 1 to 20 cells, every free slot available
     - 1.88 frees per cycle
   * - ``shared_copies``
     - packets with 2 to ``NUM_PORTS`` copies, port 0 flushed for 1,500
       cycles
     - pass, one update per copy, every chain released once
   * - ``update_collisions``
     - every port flushed, 1-cell shared packets with copies on every port
       and tails in bank 0
     - pass, updates that met wait in turn (43 cycles with more than one
       waiting), never two in one bank in a cycle
   * - ``watchdog_drop``
     - watchdog drop on class 1 of every port and all of port 0
     - pass, every discard is ``DROP_WATCHDOG`` from a dropped queue
   * - ``same_bank_reads``
     - every cell in bank 0, tn_buf's rotating grant, 9,216-byte packets,
       ``i_tx_tready`` always high
     - pass, no gap, longest grant wait 15 cycles
   * - ``flush_isolation``
     - port 0 flushed with 64-byte packets, the others at line rate, a chain
       every 6 cycles
     - pass, ``o_rel_ready`` low for at most 1 cycle in a row

   * - ``release_share``
     - 100 chains of 20 cells, 1,600 one-beat packets at the bus rate,
       tn_buf's rotating grant
     - pass, 1.67 inline and 0.31 release frees per cycle, skid at most 6
       entries (4 ports: 0.89 and 1.09, read-bound)
   * - ``release_line_rate``
     - 100 packets of 129 bytes on every port at the bus rate, tn_buf's
       rotating grant, a 72-cell chain every 72 cycles
     - pass, every port 7.87 to 8.02 wire bytes per cycle from its first
       beat to its last (line rate 7.35), skid at most 8 entries, full hold
       never set (4 ports: 8.76, skid empty)
   * - ``flush_long_chains``
     - port 0 flushed with 9,216-byte packets, one-beat packets at the bus
       rate on every other port, tn_buf's rotating grant, an admission chain
       of one or two cells every 5 cycles
     - pass, ``o_rel_ready`` never low in 2,423 cycles, 15 packets
       discarded (low in 2,134 of 2,436 cycles before admission's chains had
       walkers of their own), ``o_rel_credit`` of port 0 between the bounds
       set by its discards, events and walked chains in every cycle, down to
       zero, and two on every other port
   * - ``record_rotation``
     - ports 0, ``NUM_PORTS`` / 2 and ``NUM_PORTS`` - 1 flushed with 64-byte
       packets, broadcast copies on every port
     - pass, longest record wait 9 cycles with room and in all (bound 15),
       1 cycle at 4 ports, room never withheld
   * - ``orphan_returns``
     - a read return for a port with no read out, a link return for a cell
       no walker holds, an answer with none owed, among normal traffic
     - pass, ``o_error`` in the cycle after each of the three, the stray cell
       never freed, the traffic unharmed
   * - ``admission_order``
     - 400 dropped chains of one to three cells and two-copy shared packets
       on every port, every port flushed
     - pass, 1,360 chains loaded into walkers in arrival order, up to 39 in
       the queue, four arrivals in 7 cycles

``dv/unit/test_egr_flood.py`` runs ``answer_flood`` at both sizes. Every
port is flushed with two-copy shared packets while 400 dropped chains of up
to 12 cells hold the walkers and link reads are granted half the time. The
test checks that every chain that enters the admission queue is loaded into
a walker in order, that room is withheld only behind more than 28 queued
chains (or more than 12 answers owed), and that no record waits more than
``NUM_PORTS`` - 1 cycles with room. It also holds the runs without room and
every record's wait counted in every cycle, from the record registers of the
ports, to the bounds of Withheld room. The queue count, the answers owed and
``o_rel_ready`` are held to the testbench's own counts in every cycle. The
figures below are from ``python3 -m pytest dv/unit/test_egr_flood.py`` (part
of ``make test``), with the queue peak taken from the testbench's count.

============ ================ ============== ============== ==============
size         chains loaded    queue peak     room withheld  record wait
============ ================ ============== ============== ==============
4 ports      640              62             68 cycles,     2 cycles with
                                             24 in a row    room, 25 in all
16 ports     1,360            62             361 cycles,    9 cycles with
                                             24 in a row    room, 42 in all
============ ================ ============== ============== ==============

Before room was bounded by the queue's fill, the same test overflowed the
queue (``a_queue_room``) after 180 cycles at 4 ports and 54 at 16 ports.

Layout
------

``make pnr PARTITIONS=tn_egr_rel`` lays out the release engine on its own at
4 ports, 4,096 cells, 4 classes and 256 groups, with the common settings of
``syn/config.mk`` (40% utilization, placement density 0.55). Every net was
routed with no violation left and no antenna violation. The figures below
are those of that run.

================================= ==========
result                            value
================================= ==========
cells                             25,975
area                              3,533 um2
utilization                       41%
setup slack at WC                 +864 ps
hold slack at BC                  +50 ps
DRC violations                    0
wire                              117,010 um
================================= ==========

Global route had no overflow, 157,105 um of wire and +558 ps of setup
slack at WC. Detailed route took 49 minutes on two threads with a peak of
8.5 GB. Its first pass left 6,929 violations, and the next four iterations
brought them to 800, 526, 7 and none. The earlier layout, with the
admission queue as one array, was stopped at 30% of its first pass with
4,228 violations.

The layout was run before the room for updates was bounded by the
admission queue. The release engine was synthesized and timed again after
that change, on its own by the unit flow of ``make synth-units``
(``UNITS=tn_egr_rel``). No layout has been run since.

========== ============== ================== ====================
size       worst setup    worst internal     internal path before
           slack at WC    setup slack at WC  the change
========== ============== ================== ====================
small      +910 ps        +1,332 ps          not run
full       +853 ps        +1,280 ps          +1,330 ps
========== ============== ================== ====================

The worst path runs from ``i_lnk_ret`` to ``o_orphan`` at both sizes. At
full size the worst internal path now ends at the room register
(``room_r``).

Layout
------

``tn_egr_port`` is laid out on its own at the small size with ``make pnr
PARTITIONS=tn_egr_port``, at the 30% utilization and 0.45 placement density
that ``syn/config.mk`` gives it. On the shifting slots it was routed with no
router violation and no negative slack. The routed figures are from
``syn/pnr_table.py``, and the global-route figures from the flow's report of
that step.

========================================== ==========================================
figure                                     value
========================================== ==========================================
cells                                      31,116
cell area                                  4,542 um^2 (32%)
gates of the send multiplexer              512
setup slack, WC, routed                    +1,092 ps
hold slack, BC, routed                     +47 ps
routed wire                                166,007 um
global-route wire                          215,372 um, no overflow
M2, M3 and M4 usage after global route     31.0%, 21.6%, 6.3%
violations after the first detailed pass   6,031 (3,126 M2 end-of-line keep-out)
later passes                               472, 161, 1, 0
detailed route                             44 minutes on two threads, 11.8 GB
========================================== ==========================================

The same steps on the earlier send path, which chose a beat from the whole
cell, gave 4,457 um^2, 7,044 multiplexer gates, 228,624 um of global-route
wire and 29.1%, 25.0% and 10.3% usage. Its first detailed pass was stopped
by the machine's memory limit at 20% of the pass, and two earlier runs had
left 8,542 (40% utilization) and 8,287 (30%) violations after it. The worst
setup path now runs from ``i_flush`` through the start decision to the shift
enables of the slots.

The layout was run before the read pace was added. With the pace,
tn_egr_port was synthesized and timed on its own at full size by ``make
synth-units UNITS=tn_egr_port TN_SIZE=full``, and the same was run on the
design without it.

========================== ============= =============
figure                     with the pace without it
========================== ============= =============
cells                      36,836        36,704
area                       4,722 um^2    4,709 um^2
worst setup slack at WC    +1,198 ps     +1,158 ps
internal setup slack at WC +1,461 ps     +1,436 ps
========================== ============= =============

The worst path runs from ``i_wd_drop`` to the context registers in both
(``ctx_rd_addr_r`` with the pace, ``ctx_held_r`` without it).

Known limitations
-----------------

* While answers with ``last`` set fill the admission queue faster than the
  walkers load it, every port's records wait for room, and with them the
  next packet of each port that holds one. Room can be withheld for up to
  17,083 cycles in a row at 16 ports (see Withheld room), and a port whose
  next packet waits behind its records sends nothing meanwhile.
  ``answer_flood`` measured up to 24 cycles in a row.
* The first packets after a port has been idle wait for their reads together,
  so a two-cell packet right behind a short first packet can start a few
  cycles late.
* A port whose record (discard event, chain or update) waits holds back the
  start of its next packet, so a multicast copy can start a few cycles later
  than a unicast packet would.
* A port whose two release credits are out stops discarding until one of its
  chains is loaded into a walker. Discarded packets get only what admission
  leaves of the free slots, with at least one in 8 of each lane's steps, so
  a flush of long packets can take long while admission drops at a high rate
  and the reads take all but the reserved slots.
