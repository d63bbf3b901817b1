Queue manager and scheduler
===========================

This note covers ``tn_qm`` and ``tn_sch``. Their ports and the contracts
between them are given in the microarchitecture manual under "Queues",
"Scheduling" and "Initialization".

Queue manager
-------------

Every queue is a linked list in a descriptor pool of ``NUM_CELLS`` entries.
An entry contains one ``tn_desc_t`` and the index of the next entry. The pool
is split into eight ``tn_ram_1r1w`` banks by the low three bits of the entry
index. Each queue owns one pre-allocated, empty tail entry, so an enqueue is
a single pool write: the descriptor and a newly allocated next index are
written into the current tail entry, and the new entry becomes the tail. The
pool therefore holds at most ``DESC_CAP = NUM_CELLS - NUM_QUEUES``
descriptors. After reset, queue ``q`` owns entry ``q`` and every other entry
is on the free list.

The following state is kept in flops for every queue:

================ ========================================================
register         contents
================ ========================================================
``tail_r``       pre-allocated tail entry
``head_r``       entry holding the head descriptor
``len_r``        descriptors in the queue
``cached_r``     the head descriptor is held in ``cache_desc_r`` (this is
                 ``o_q_ready``)
``cache_desc_r`` head descriptor
``cache_next_r`` index of the entry after the head
``fetch_r``      the head entry must be read from the pool
``written_r``    the pool write of the head entry has completed
``wait_count_r`` entries of the head entry's bank write queue that must be
                 written before the head is read
================ ========================================================

Every update of these registers is an and-or over the lanes that match the
queue, because at most one append lane, one dequeue lane and one read lane
write a queue's head cache, tail or wait count in a cycle. Lane matches are
decoded once per lane: whether an append lane is the first or the last of
its queue in the cycle, and how many lanes of its queue it leads. The first
lane gives the head cache and the count, and the last lane gives the tail.
A dequeue lane reads the number of entries queued in the new head's bank
once for the queue it names.

Enqueue pipeline
~~~~~~~~~~~~~~~~

=========== ==============================================================
stage       work
=========== ==============================================================
input       Valid lanes of ``i_enq`` are packed in lane order into a
            32-entry input queue.
take        Up to four entries leave the input queue in order, each with a
            free entry from the free list. An entry is taken only when its
            free entry is available and every bank write queue has room.
append      Entries for one queue are chained in lane order. The first is
            written into the queue's tail entry, each later one into the
            entry allocated for the one before it. The tail and length are
            updated, and an empty queue loads its head cache directly from
            the lane.
write       The pool writes are pushed into per-bank write queues of 16
            entries, and each bank writes one entry per cycle.
=========== ==============================================================

``o_enq_ready`` is registered. It is low while more than 12 entries would be
held in the input queue after the current cycle, which leaves room for the
``PKT_SKID`` entries that may still arrive. The take stage stops while any
bank write queue would hold more than four entries, which covers the two rows
already past it. Every lane stalls together, so order between packets is
kept.

The input queue and the bank write queues are instances of ``tn_qm_fifo``.
It deals its entries round robin over four single-push rings, one per lane,
of a quarter of the depth each. Every valid push goes to the ring after the
one that took the entry before it, and head *k* is read from the *k*-th ring
after the one holding the oldest entry. Each ring therefore takes at most
one write per cycle, and only the four ring inputs need a multiplexer over
the push lanes. Order is the same as that of a single FIFO.

Dequeue and head refetch
~~~~~~~~~~~~~~~~~~~~~~~~

A dequeue presented on ``i_deq`` in cycle *t* returns the cached head
descriptor on ``o_deq_desc`` in *t+1*. The head entry goes back to the free
list, the next entry becomes the head, and ``o_q_ready`` falls. When the next
head is being appended in cycle *t* it is cached at once from the append
stage. Otherwise it is read from the pool.

The heads of one pool bank are read in rotating order. After a read for
queue *q* the bank's priority starts at queue *q* + 1 and rises with the
queue number, wrapping after the last queue, so every waiting queue of the
bank is read before any of them is read a second time.

A head read must not pass the pool write of the same entry, which may still
wait in a bank write queue. The dequeue records how many entries the new
head's bank still has to write, counting the pushes of the same cycle. The
queue's count falls by one on every write of that bank, and the queue asks
for a read only when the count is zero. A 5-bit count per queue replaces a
compare against the bank's write counter, which took a multiplexer and a
subtractor per queue.

The read takes two stages. In the first, each bank picks one of its waiting
queues with rotating priority, from the queues' registered fetch and written
flags and the bank bits of their registered head index. A single search for
the lowest set bit runs over the waiting queues at or above the bank's
pointer, or over all of them when none is, and its prefix or takes the
Brent-Kung form. The queue number is
held in a register until a read lane takes it, and the bank picks again in
the cycle it is taken. In the second, two read lanes take the held picks of
up to two banks, in rotating order over the banks, read the head index of
each queue and send its row to the bank. Two lanes match the two dequeues of
a cycle, and a held pick is taken within four cycles. The register between
the stages keeps the pick over all queues and the head multiplexer on
separate paths, at the cost of one cycle of dequeue rate. The pool RAMs have
a read latency of two cycles, because each bank spans 64 macros at full size
and its read address is registered inside the RAM wrapper before it reaches
them. Each lane's read data is selected from its bank, registered, and then
loaded into the head cache.

============================================== ===========================
path                                           latency
============================================== ===========================
``i_enq`` to ``o_q_ready``, empty queue, idle  3 cycles
``i_deq`` to ``o_deq_desc``                    1 cycle
``i_deq`` to ``o_q_ready``, head read needed   7 cycles or more
============================================== ===========================

One queue can therefore be dequeued at most once every seven cycles. The
microarchitecture manual asks for at least once every eight cycles under
"Queues", which covers 64-byte packets of one queue at the bus rate, and
``one_queue_rate`` checks it.

Free list
~~~~~~~~~

The free list is one FIFO striped over four ``tn_ram_1r1w`` memories of
``NUM_CELLS/4`` entries. The *k*-th allocation of a cycle is taken from the
stripe after the last one used, and frees are written to the stripes in the
same rotation, so the stripes never differ by more than one entry. Each
stripe keeps up to four entries prefetched in flops. This gives four
allocations and two frees per cycle. There is no initialization sweep,
because writing four entries per cycle would take longer than the
initialization time allows. After reset every stripe counts as full with the
entries above the queues' own tail entries in ascending order. During the
first pass of a stripe's read pointer, the entry at row ``r`` of stripe ``s``
is formed as ``4r + s`` instead of being read from the memory, and a free
writes a row only after that pass has read it. ``o_init_done`` rises in the
first cycle after reset.

Occupancy
~~~~~~~~~

Every queue also has ``held_r``, the number of its enqueues that are in the
input queue or the take stage and not yet in ``len_r``. ``o_q_backlog[q]`` is
registered from the next-state values and is set when either count of queue
``q`` is nonzero. It therefore rises in the cycle after the first ``i_enq``
of the queue and falls in the cycle after the dequeue of its last
descriptor, and it stays set while a head refetch is outstanding.
``o_port_empty[p]`` is set when no queue of port ``p`` is backlogged.

============================================== ===========================
path                                           latency
============================================== ===========================
``i_enq`` to ``o_q_backlog`` set               1 cycle
``i_deq`` of the last descriptor to clear      1 cycle
============================================== ===========================

The unit test compares ``o_q_backlog`` and ``o_port_empty`` with the
reference FIFOs of the testbench in every cycle.

Size and timing
~~~~~~~~~~~~~~~

Most of the unit's own logic is per-queue state. The head cache holds 79
bits per queue, written from the four append lanes and the two read lanes,
and the tail, length, wait count and held count are updated from the same
lane matches. The bank picks search all queues once per bank. The figures
below were measured with ``make synth-units UNITS=tn_qm TN_SIZE=full``. With
a read lane per bank, each queue's head cache was written from twelve lanes
and each bank read the head index of its own pick, and the own logic was
366,099 cells. With two read lanes, two Kogge-Stone searches per bank and a
compare of every waiting queue against its bank's write counter, the unit
was 355,225 cells with 189,684 of own logic and +746 ps of slack.

========================================== ==================================
quantity                                   result
========================================== ==================================
cells of ``tn_qm``                         344,911
own logic                                  179,555 (target 183,000)
nine ``tn_qm_fifo`` instances              91,808
twelve ``tn_ram_1r1w`` wrappers            68,869
flops                                      42,119
setup slack, slow corner, before placement +764 ps (target +300 ps)
========================================== ==================================

The worst path, 38 cells, runs from the read lanes' bank pointer through
the lane's head index into a row enable of a pool bank.

Scheduler
---------

Selection takes two stages. In cycle *t* each port chooses one queue and
registers it as a request. In cycle *t+1* a request is dropped when its
queue was selected in cycle *t*, its class has just been paused, or its
shaper waits for a charge, and ``tn_arb`` grants up to two of the remaining
ports with rotating priority. ``o_deq`` is registered and shows the grants
in cycle *t+2*. A port whose request is not granted asks again in the next
cycle.

The second stage reads registered state only. A queue selected in cycle *t*
was granted to its port in that cycle, so the request is compared with the
port's grant bit and class of the previous cycle (``granted_r`` and
``granted_class_r``) rather than with a decode of ``sel_r``. That compare
also covers the cycle in which the queue's busy bit is not yet set, so the
second stage's wait for a charge needs no ``sel_r`` term.

A queue may be served when it holds a packet (``i_q_backlog``), is not held
by the drain rule (see below), and no selection of it or of its port waits for
a charge, and when in addition its port is flushed or the watchdog drains it,
or its class is not paused (or the watchdog forwards it) and neither its
maximum bucket nor its port bucket is in debt. It is eligible when it may be
served, ``i_q_ready`` is set and it was not selected in the previous cycle.

Each port takes its tier and its group from the queues that may be served.
When one of them is below its minimum rate, the port is in the minimum tier
and only such queues count. The top group is the highest group among the
counted queues. The candidates are the queues of that tier and group that
may be served. In the minimum tier the chosen candidate is the first
eligible one from the class after the port's last selection. Otherwise it is
the candidate with the largest deficit, and equal deficits are taken in the
same rotating order among the eligible ones. A port requests only when the
chosen candidate is eligible, so neither a lower group nor a smaller deficit
takes a slot while the head of the chosen queue is being read again in
``tn_qm`` (seven cycles after every dequeue) or while the queue waits out the
cycle after its selection. A port requests when it holds a credit, counting
a request still waiting in the second stage as a credit already spent.

The deficits are compared in a registered matrix (``above_r``), which holds
for every pair of classes of a port whether the first has the larger
deficit. It is formed from ``deficit_r`` and is therefore one cycle late,
which keeps a comparator tree off the selection path. The charge of a
selection is seen in the matrix five cycles after the request. A queue is
therefore counted as outstanding while its request waits in the second stage
and while its busy bit is set (see Token buckets), and in the cycle between
the two it is not eligible. An outstanding candidate is passed over while
the group has an eligible candidate that is neither outstanding nor in debt,
and the largest deficit is then taken among those only. The debt
condition matters at short packets above line rate, where the port selects
more often than a charge returns. With 64-byte packets at four times line
rate, passing over in favour of queues in debt raised the worst share error
of the mixed and random sets of four queues from 0.0195 to 0.0513.

Credits
~~~~~~~

Each port starts with ``SEL_DEPTH`` credits. A selection uses one, and a
pulse of ``i_desc_taken`` returns one, so no more than ``SEL_DEPTH`` selected
packets of a port are waiting to begin.

Discard room
~~~~~~~~~~~~

Egress discards a drained packet only with a release credit, and a packet
that waits for one at the front of its port holds back every packet behind
it. Even with a credit, a discard takes the front of the port for a few
cycles, which a port sending other classes at line rate never gets back. On
a port that is not under flush, a queue that the watchdog drains is
therefore held (``held``) unless its port has room for the discard and the
discard is due.

``i_rel_credit`` carries the release credits of each port, from the credit
register of ``tn_egr_port``, and is registered in ``rel_credit_r``.
``drained_r`` holds one bit per selection still waiting in egress, oldest
first, set when the selection was drained. It is shifted by
``i_desc_taken`` and written at the grant, at the place given by the
scheduler credits. The credit register of egress and ``o_desc_taken`` are
both updated at the edge that ends the cycle in which a discard begins, so
``rel_credit_r`` and ``drained_r`` change together, and their difference is
the number of credits that no waiting selection has a claim on. The first
stage needs one more credit than the drained selections waiting when a
drained request is still in the second stage (``room_choice``). The second
stage needs one more than those waiting (``room_offer``).

A discard is due when the port is idle (``i_port_idle``, registered in
``port_idle_r``), when the last packet egress took was drained and every
selection still waiting is drained (``taken_drained_r``), or when
``DRAIN_PACE`` = 4,096 cycles have passed since the port's last drained
grant (``pace_r``). A drained selection takes one of the port's two places
ahead of the packet being sent, and its discard can still stop the port
when it has to wait at the front (see tn_egr). The pace limits both to one
packet in 4,096 cycles while the other classes run at line rate. When the other classes are idle
the drain runs at the rate of the release credits, because a drained
packet at the front of an otherwise empty port keeps the discard due.

A held queue may not be served, so the port's choice and its credits go on
among the other queues as if the held queue were empty. Both stages
read registered terms only, and ``a_drain_room`` checks room and pace at
every drained grant of a port that is not under flush. A selection made
before its queue was drained is not counted, so at the start of a storm
egress can still wait for a credit behind at most ``SEL_DEPTH`` such
packets. A drained selection that is sent or needs no chain (a shared copy,
or one whose cells were all read) leaves its credit unused, which only
makes the rule safe.

Deficits
~~~~~~~~

Each queue has a signed 19-bit deficit in bytes (``deficit_r``). The bytes
of a selected packet are subtracted when its descriptor arrives on
``i_deq_desc``, three cycles after the request. The two lanes always hold
different ports, so one subtractor per port does this on the deficit of the
charged class, after the multiplexer that picks it. A packet chosen in the
minimum tier is not charged, and neither is a drained packet, because a held
queue misses the credits and its debt would grow for as long as the drain
lasts.

Credit is handed out by a sum per port. ``credit_group_r`` holds the group of
the port's last charge. The queues of that group that hold packets and are
neither paused nor held by the drain rule (``open``) are registered in
``member_r``, which keeps the inputs of the unit off the sum. A queue that
waits for its maximum shaper, its port shaper or a charge stays a member. A
shaped queue may be served for only a cycle or two per packet, so as a
member only while it could be served it took about one credit per packet,
and at a quantum of 64 with 1,518-byte packets its debt grew until the
deficit saturated (``shaped_small_quanta`` of ``dv/unit/test_sch_order.py``).
In every cycle the deficits of the members are added, the sign is registered
in ``debt_r``, and the members are copied to ``credit_mask_r``. When
``debt_r`` is set, every queue of the mask adds its quantum to its deficit in
the next cycle. The sum of that cycle was taken before the credit, so it is
dropped (``bubble_r``), and a port credits at most once in two cycles. The
quantum is added by one adder per queue from registered terms, ahead of the
charge multiplexer, so a credit and a charge of the same queue in one cycle
are both taken and only the subtractor follows the returned descriptor.

A queue whose backlog bit is low loses a positive deficit and keeps a
negative one. A paused queue is left out of the sum and the mask, so it
keeps its deficit.

A queue whose deficit has reached 65,536 bytes (``DEFICIT_CAP``) is also left
out. This happens only when a queue cannot be dequeued as fast as its share
asks, which is the case for a large quantum among small ones with short
packets sent well above line rate. Without the cap the deficit of such a
queue grew by its quantum at every credit and the others fell in step, until
both saturated. A deficit that would leave its 19 bits saturates, and
``a_deficit_range`` checks that this never happens.

Token buckets
~~~~~~~~~~~~~

``tn_sch_bucket`` holds every bucket of the unit in flops. Each port owns
``2 * NUM_CLASSES + 1`` of them (the minimum shapers, the maximum shapers
and the port shaper), and each bucket is a signed 22-bit count of whole
bytes and an on bit.

================ ============================================================
register         contents
================ ============================================================
``tokens_r``     whole bytes of every bucket
``on_r``         rate not zero, taken at the refill
``sweep_r``      one-hot port whose buckets are refilled in this cycle
``pass_r``       passes of the sweep, ``16 - log2(NUM_PORTS)`` bits
================ ============================================================

The sweep refills the buckets of one port in every cycle, so a bucket is
refilled once every ``NUM_PORTS`` cycles with ``NUM_PORTS`` times its rate.
The whole bytes of that product are added, and one more byte when the low
``16 - log2(NUM_PORTS)`` bits of the rate are above ``pass_r`` with its
bits reversed. Over a full count of ``pass_r`` exactly the fraction is
added, and over any run of passes it stays within the 8 bytes that the
specification allows, so no bucket keeps a fraction of its own. The refill of the
``2 * NUM_CLASSES + 1`` buckets of the swept port is done by as many shared
adders behind a ``NUM_PORTS``-way multiplexer, and the new count and the
test against the burst are two sums of the same terms. A bucket whose rate
is zero is set to its burst when it is swept, and its on bit is taken at
the same time.

Charges are applied in the cycle they arrive. Each port has one charge
engine that reads the minimum and maximum bucket of the charged class and
the port bucket, and subtracts the wire bytes from those that apply and
are on. A charge to the swept port is taken by the sweep adders instead,
so every bucket has exactly one writer in a cycle. The credit and debt
outputs read ``on_r``, so a rate written to zero ends a debt, and a minimum
shaper's credit, at the bucket's next refill.

A selection travels with its lane as ``sel_r`` (shown on ``o_deq``) and then
``ret_r``, carrying whether it was made in the minimum tier and whether the
queue was being drained. The descriptor returned on ``i_deq_desc`` in the
lane of ``ret_r`` is decoded to its port in the same cycle and registered
per port as a charge bit, the class, the minimum-tier bit and the wire
bytes (``bytes + WIRE_OVERHEAD``). The two lanes always hold different
ports, so one register per port is enough. In the next cycle the bytes are
taken from the maximum and port buckets, and from the minimum bucket for a
minimum-tier selection. A drained selection charges no bucket. Each bucket
update therefore starts from flops.

The charge is seen four cycles after the grant, so a 2-bit count of
selections in flight is kept per queue and per port. A selection is added to
the count from ``sel_r``, one cycle after the grant, which keeps the arbiter
out of the count's update. A registered busy bit per port is set by the
grant itself and held while the count is not zero. The busy bit per queue is
registered from the count alone, so it is set one cycle after the grant, and
in that cycle the queue is covered by the ``sel_r`` decode that also keeps it
from being selected twice. A queue is busy while either term is set, which
gives the same bit as a grant-set register without a decode of the grant
ahead of the 128 queue flops. While a busy bit is set, a queue with a
maximum shaper, or any queue of a port with a port shaper, is not eligible.
Whether a shaper is on is read from ``on_r`` of its bucket, so no
configuration input lies ahead of the arbiter. A shaper that a commit turns
on is seen by this wait from the refill that fills its bucket, and the
selections made before it, at most ``SEL_DEPTH``, are charged to that full
burst. With the burst the specification asks for, they cannot take the
bucket below the bound that its assertion checks. The request formed in the
cycle of a grant is removed in the second stage by the same test. Apart
from the commit case above, a maximum or port bucket is therefore never
below zero by more than one packet, and a shaped queue or
port is selected at most once every four cycles, which is more than line
rate for 64-byte packets. The minimum tier has no such wait, because it
only orders the queues. Two of its selections can be in flight, so a
minimum bucket stays above minus two packets, which the bucket's assertion
checks.

Pause bound
~~~~~~~~~~~

``i_pause`` is registered once. A pause bit sampled high at the clock edge
that ends cycle *t* stops grants of its class from cycle *t+1*, in both
stages. A grant made in cycle *t* holds a credit after that edge like every
earlier one, so at most ``SEL_DEPTH`` = 2 packets of the class begin after
the pause bit is sampled high. ``i_flush``, ``i_wd_fwd`` and ``i_wd_drop``
are registered in the same way. A flush or a watchdog drop makes the queue
eligible regardless of pause and tokens, and a watchdog forward removes the
pause term only.

Verification
------------

Both testbenches run at 4 ports, 4,096 cells and 4 classes, and at 16 ports,
32,768 cells and 8 classes::

   python3 -m pytest -q -n 2 dv/unit/test_qm.py dv/unit/test_sch.py

Each ``tn_sch`` test is its own pytest item, so the two builds are shared by
the 23 items of ``test_sch.py`` and the 2 of ``test_sch_order.py`` each. ``bucket_exact`` runs once on a build of its own
(``test_sch_bucket``).

The ``tn_qm`` testbench checks every returned descriptor and its latency
against a FIFO model per queue, and checks ``o_q_backlog`` and
``o_port_empty`` in every cycle.
The ``tn_sch`` testbench models ``tn_qm`` as backlogged queues whose ready bit
drops for a random time after each dequeue, with the backlog bit set while
packets remain, and the egress as one packet at a time per port that returns
a credit when it takes a descriptor. Rates are measured in wire bytes from
the first packet start after a warm-up of 5,000 cycles to the last one, and
compared with the programmed rate code. Quanta of 300 to 4,800 bytes give
every port a weight ratio of 1:16.

================================ ============================================
test                             check
================================ ============================================
``all_lanes_one_queue``          four enqueues per cycle to one queue, with
                                 two dequeues per cycle
``enqueue_and_dequeue_together`` enqueue and dequeue of a one-entry queue
                                 in one cycle
``empty_queue_then_dequeue``     ready exactly 3 cycles after an enqueue to an
                                 empty queue, then an immediate dequeue
``pool_full``                    ``DESC_CAP`` descriptors, turned over at the
                                 limit, drained, and filled again
``random_traffic``               random lanes and dequeue rates, order per
                                 queue
``bank_conflicts``               four enqueues per cycle to one queue and
                                 one bank, which drops ``o_enq_ready``, and
                                 at least one stall followed by the whole
                                 skid of 16 entries on four lanes
``sparse_lanes``                 every subset of lanes, copy lanes 2 and 3
                                 alone for 200-cycle spans, order per queue
``refetch_rotation``             eight queues waiting for head reads from one
                                 bank are served in rotating order
``one_queue_rate``               one backlogged queue, dequeued whenever it is
                                 ready, first from a full backlog and then
                                 with enqueues arriving, is dequeued at least
                                 once in every 8 cycles
``fifo_random``                  ``tn_qm_fifo`` alone against a deque at 16,
                                 32 and 8 entries with one, four and two
                                 pops, random push masks, full and empty
``dwrr_shares``                  share error at most 0.02 over every 256 KB
                                 window of every port, packets of 64 to 1,518
                                 bytes, random quanta of 64 to 4,096 bytes
                                 with a ratio up to 1:16, groups of four and
                                 eight queues
``dwrr_shares_long`` and others  the same limit for sets of 4,096 and 256 or
                                 1,024 and 64 bytes (one queue, all but one
                                 or half of them at the large quantum), a
                                 mixed and a random set, with packets of
                                 1,518 and 1,500 (``_long``), 64 to 1,518
                                 (``_mixed_sizes``), 1,024, 512 and 256
                                 (``_mid``), 128 and 129, 64, and 65 bytes
``dwrr_shares_outside``          quanta outside the specified range, shares
                                 logged only
``pause_release_priority``       every class paused while a queue of group 1
                                 to 7 and a group-0 queue fill, then released,
                                 and no group-0 packet leaves before the 40
                                 packets of the higher queue
``pause_release_order``          four 1,000-byte packets of a group-7 queue
                                 and four of a group-0 queue leave as
                                 H H H H L L L L after pause
``top_group_refetch``            a group-7 queue whose head is read again for
                                 seven cycles after every dequeue keeps its
                                 port from a backlogged group-0 queue at line
                                 rate (``test_sch_order.py``)
``dwrr_lone_heavy``              one queue at 4,096 bytes among queues at 256
                                 bytes, 1,518-byte packets at line rate
                                 (``test_sch_order.py``)
``strict_priority``              every selection is from the highest group
                                 eligible two cycles earlier, with credits,
                                 pause and the previous-cycle rule checked in
                                 every cycle
``pause_bound``                  at most 2 packets of a paused class begin,
                                 at every offset from a 64-byte packet start,
                                 while other classes keep being served
``flush_ignores_pause``          a flushed port serves paused classes
``lone_queue``                   one backlogged queue is picked at least every
                                 fourth cycle
``max_shaper_rates``             one shaped queue per port at 1% to 100% of
                                 line rate, rate error at most 1%
``port_shaper_shares``           port shaper at 50% of line rate, rate error
                                 at most 1% and DWRR shares within 0.02
                                 inside it
``minimum_guarantee``            a group-0 queue with a minimum of 15% of line
                                 rate under a saturating group-3 queue gets
                                 its minimum within 1%
``shapers_together``             port shaper 60%, top queue capped at 20%,
                                 bottom queue guaranteed 15%, middle queue
                                 takes the remaining 25%, each within 1%
``shaper_reconfigured``          maximum rate changed from 30% to 5% to 70%
                                 in mid-traffic, each phase within 1%
``max_shaper_burst``             a full bucket of 74,752 bytes leaves at once
                                 at 50% of line rate, and the bytes of the
                                 first 1,000, 3,000 and 10,000 cycles are
                                 within two packets of burst plus rate
``watchdog_actions``             with every class paused, a forwarded queue is
                                 served but stays shaped, a drained queue is
                                 served at once regardless of its 1% shaper
                                 and the 2% port shaper, and the others wait
``drain_isolation``              a drained queue of 9,216-byte packets in
                                 the top group, whose discards hold a release
                                 credit for 300 cycles, never waits for a
                                 credit, is paced to one packet in 4,096
                                 cycles while the other classes keep their
                                 port busy for at least 0.99 of the cycles,
                                 and takes two packets per credit round trip
                                 once they are idle
``bucket_exact``                 ``tn_sch_bucket`` alone at 4 ports and 4
                                 classes, every count compared with the
                                 sweep rule in every cycle for 20,000
                                 cycles, with charges on the swept port and
                                 outside it, rate and burst changes in the
                                 cycle of a charge, bursts cut below the
                                 count, and rates turned off and on
================================ ============================================

The results below were measured with the largest-deficit selection, the
share rows at both sizes and the shaper rows at 4 ports. The share row
covers every weight set of ``dwrr_shares``, ``dwrr_shares_long``,
``dwrr_shares_mixed_sizes`` and ``dwrr_shares_mid`` and both tests of
``dwrr_lone_heavy``.

=========================================== ===============================
quantity                                    result
=========================================== ===============================
worst share error over 256 KB windows       0.0150 (limit 0.02)
worst share error inside a 50% port shaper  0.0081 (limit 0.02)
port shaper rate error at 50% of line rate  at most 0.0001 (limit 0.01)
maximum shaper rate error                   at most 0.0003 at 1%, 10%,
                                            37% and 100% of line rate
                                            (limit 0.01)
minimum rate error, 15% under a full queue  0.0020 (limit 0.01)
shapers together (port, capped, guaranteed) 0.6000, 0.1998 to 0.2012,
                                            0.1500 to 0.1501 of line rate
most packets begun after pause, any offset  1 (bound ``SEL_DEPTH`` = 2)
=========================================== ===============================

``dwrr_shares_128``, ``dwrr_shares_64`` and ``dwrr_shares_65`` fail for
the sets of four queues in which one queue, or at 64 and 65 bytes one or two
queues, hold the large quantum. The worst errors are 0.030 at 128 bytes,
0.036 with two large queues and 0.35 with one at 64 and 65 bytes. The
testbench sends at four times line rate, so a single large queue would need
a dequeue every 6.0 cycles at 128 bytes and every 3.0 cycles at 64 bytes,
and each of two every 6.1 cycles at 64 bytes. The model of ``tn_qm`` reads a
head again for up to four cycles after each dequeue, and a queue is not
selected in the cycle after its selection, so a queue is selected about once
in five cycles and the port serves the other queues in between. At line rate
a single queue needs one dequeue in 12 cycles at 64 bytes.

The figures below were measured in the slow corner before placement with
``make synth-units UNITS=tn_sch TN_SIZE=full``. The targets at full size
are 79,700 cells and a setup slack of at least +300 ps. The small size was
not measured again after the change to the largest-deficit selection.

============================== ==============
quantity                       full
============================== ==============
cells                          218,247
flops                          11,684
worst setup slack              +331 ps
register-to-register slack     +365 ps
============================== ==============

The worst path, 40 cells, runs from ``i_deq_desc`` through the charge
subtractor and the saturation into ``deficit_r``. The worst path between
registers, 52 cells, runs from ``flush_r`` through the discard room into
``drained_r``. The unit had 137,069 cells with the round-based DWRR. The
compare matrix, the credit sums and the adder per queue take most of the
81,178 cells added. With the credit sum taken directly from the queues that
may be served, the unit gave +44 ps over a path from ``i_q_backlog`` into
``debt_r``, and with the credit added after the charge it gave +292 ps from
``i_deq_desc``. The cell target is missed by 138,547 cells.

Rows 22, 90 and 91 of the mutant table are retired, because the second-stage
offer now reads ``repeated`` instead of ``repeat_r`` and the charge decode
per bucket no longer exists. Their logic is still in the design, so row 112
puts the fault of row 22 on the new offer line and row 118 puts that of row 91
on the default of the per-port charge decode. The fault of row 90 is that of
row 105. Row 118 is proved equivalent, because a port charged without a
packet has no bytes to take. Row 106 is retired, because rounds no longer
end. Row 122 inverts the sign test of the credit sum, the line that now
decides when a group is credited. Rows 21, 23, 105, 107, 112 and 118 follow
their lines to where they moved. Rows 23 and 112 are run with ``lone_queue``
and ``lone_queue_refetch``, because ``strict_priority`` fails at its end on
the unchanged design. Its random backlogs keep a higher group busy on every
port, so group 0 is never served under strict priority.

Conservation proof of tn_qm
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/formal/long/tn_qm.sby`` proves that ``tn_qm`` neither loses a
descriptor slot nor holds one in two places. It runs at one port, four
classes and 16 slots, the smallest size the unit elaborates at, because the
free list starts from the slots above the queues' own tail slots in rows of
four and each pool bank needs two rows. The input queue, the bank write
queues and the free-list caches keep their full depths, which the RTL fixes.

The harness ``dv/formal/tn_qm_formal.sv`` keeps a record of every slot. A
slot is free, taken by an allocation and waiting in the append stage, or
held by queue ``q`` at position ``i``, where 0 is the head and ``len_r[q]``
the pre-allocated tail. A queued slot ahead of the tail also records the
slot linked behind it and where its pool write is: in the write stage, in
its bank write queue under a sequence number, or in the pool. The record
follows the unit's allocations, appends, pool writes and dequeues, and the
proof shows in every cycle that the unit's structures agree with it. The
invariants form six groups. Each group is proven by one task of
``make formal-qm``, or by one task per part where a task for the whole group
stayed undecided:

============ ================== ==============================================
group        task               contents
============ ================== ==============================================
free list    ``free``           stripe pointers, the first pass, prefetch
                                caches, registered frees, and the stripes kept
                                level by the rotation
slot owners  ``shadow_free``    ``a_slots_conserved``, the free list holds
                                every free slot exactly once and no other
                                slot, every entry of the free list holds a
                                free slot, and every taken slot is in exactly
                                one append lane
\            ``shadow_ends``    ``head_r`` and ``tail_r`` name positions 0 and
                                ``len_r``
\            ``shadow_links``   positions are distinct and at most ``len_r``
\            ``shadow_members`` each queue holds ``len_r + 1`` slots
\            ``shadow_chain``   every link points to the next position
pool writes  ``writes_lanes``   write-stage entries carry the recorded link,
                                and a queued slot has no pool write exactly
                                when it is the tail
\            ``writes_queues``  a pending write is in its bank write queue,
                                whose sequence numbers match its count
\            ``writes_pool``    pool words of written slots carry the recorded
                                link
\            ``writes_entries`` no bank write queue entry belongs to a written
                                slot, no later write of a slot waits behind
                                its own, and the entry of a pending write
                                carries its link
\            ``writes_rows``    the entry of a pending write names its row
head caches  ``heads``          a non-empty queue has exactly one of a cached
                                head, a refetch, a read or read data, and the
                                cached link, read data and refetch wait agree
                                with the record
input queue  ``input``          skid rule, held counts per queue, backlog and
                                descriptor count, ring pointers of the input
                                queue
bank queues  ``banks``          write-queue room and ring pointers, and
                                ``o_error`` stays low
============ ================== ==============================================

The held count of a queue is checked against a count that the harness keeps
per queue and ring lane of the input queue, raised by a push and lowered by a
pop of that lane. Each lane count is compared with the entries of its lane.
A single count over the whole input queue stayed undecided after 6
CPU-minutes.

``a_slots_conserved`` states the count directly: the stored rows, cached
entries, fetches and registered frees of the four stripes, the valid append
lanes and ``len_r[q] + 1`` for every queue add up to ``NUM_CELLS``. It is
also a concurrent assertion, and the harness is the toplevel of the unit
test, so it runs in Verilator. The unit test passed with it at 4 ports and
4,096 cells; the run at 16 ports and 32,768 cells was not repeated with the
harness. The assertions of ``tn_qm``,
``tn_qm_free``, ``tn_qm_fifo`` and ``tn_qm_bank`` are checked by the proof
as well.

The environment is the one the microarchitecture manual gives under
"Packet handshake", "Queues" and "Initialization":

* reset is asserted in the first cycle, and no lane is valid during reset;
* enqueues arrive only after ``o_init_done``, with a queue number below
  ``NUM_QUEUES``;
* after ``o_enq_ready`` falls, at most ``PKT_SKID`` entries arrive until it
  rises again;
* a dequeue names a queue whose ``o_q_ready`` is set, the two lanes never
  name one queue, and no queue is dequeued in two consecutive cycles.

The proof is k-induction of depth 1 with smtbmc and bitwuzla. Each task
asserts its group, or one part of it, in the last step, and assumes in the
step before the groups that its step needs, through a register of each
group's result. The slot-owner tasks assume the free-list, slot-owner and
head-cache groups, the pool-write tasks the slot-owner, pool-write and
bank-queue groups, the input task its own group, and the other tasks all
six. Every task except ``design`` also assumes the assertions of the RTL and
``a_slots_conserved``. ``design`` asserts them and assumes all six groups in
the step before. Together the tasks form the induction step of the whole
set. At depth 1 the base case holds only the reset cycle, and the first
cycle after reset is checked by the induction step, whose first step can be
a reset cycle. ``make formal-qm`` runs the tasks, apart from ``make formal``
because of their run time.

The proof is not complete. ``shadow_members`` was still undecided when it was
stopped, after 23 CPU-minutes with bitwuzla and 18 with yices. An undecided task
is a failure, so ``make formal-qm`` fails and descriptor conservation is not
proven. Every task except ``input`` assumes the whole slot-owner group in the
step before, including the count of ``shadow_members``. That count follows
from the positions of ``shadow_ends``, ``shadow_links`` and ``shadow_chain``
(the links from the head reach every position up to ``len_r`` and positions
are distinct), so the part can be removed, but only with every other task
repeated without it. The tasks were run one at a time with ``sby``, several
at once on the shared build machine under a load of 15 to 30 processes on six
cores.

================== ========== ==============================================
task               result     CPU time
================== ========== ==============================================
``free``           passed     58 s
``banks``          passed     59 s
``heads``          passed     307 s, on the harness before the split
``design``         passed     53 s
``input``          passed     230 s
``writes_lanes``   passed     111 s, on an earlier form
``writes_queues``  passed     95 s
``writes_pool``    passed     85 s, on an earlier form
``writes_entries`` passed     916 s
``writes_rows``    passed     122 s
``shadow_free``    passed     108 s
``shadow_ends``    passed     143 s
``shadow_links``   passed     293 s, and 1,037 s on a form that also
                              asserted the links
``shadow_members`` undecided  stopped after 1,360 s (bitwuzla) and 1,108 s
                              (yices)
``shadow_chain``   passed     403 s
================== ========== ==============================================

The times include elaboration, and those of the undecided tasks are the
solver's when it was stopped. Three passed tasks ran on an earlier form of
the harness and were not repeated: ``heads`` before the groups were split,
and ``writes_lanes`` and ``writes_pool`` before the free-list entries were
stated free and the input queue was counted per lane. Their asserted
invariants are unchanged, and the final harness only adds to what they
assume. ``make formal-qm`` with ``JOBS=1`` was run on the harness before the
split, where ``free``, ``banks``, ``heads`` and ``design`` passed and
``input`` was stopped after 6 CPU-minutes of its solver. The tasks together
exceed the 10 CPU-minutes that ``make formal`` can give one proof, which is
why the proof has a target of its own.
