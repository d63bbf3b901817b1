tn_adm
======

tn_adm keeps the ingress, egress and pending-queue accounting in flops and
decides two packets per cycle against the admission rules of the interface
specification. A packet is decided as a set of copies, one per egress port of
its destination set, so unicast and multicast packets share one datapath. It
is built from these modules:

====================== ==========================================================
module                 contents
====================== ==========================================================
``tn_adm``             decision pipeline, packet checks, forwarding, pending
                       slack, outputs and the error flag
``tn_adm_pool``        descriptor-pool room, its compares for every shift, the
                       shift by the copies decided meanwhile, and the register
                       copies of the decided copy masks per slice
``tn_adm_queue_port``  one per port: Qc and Qd of the port's queues, Dpg of its
                       (port, group) pairs counted from a slice copy of the
                       decided masks, the egress profile of queue (port, tc)
                       for each lane, the counter lookup and the limit compares of
                       each lane for every hit pattern of the decisions before
``tn_adm_queue``       descriptors in use (Dused), the free descriptor count and
                       the egress thresholds of every profile
``tn_adm_dec``         decision stage: packet checks 5 and 6, queue checks, marks
                       and the lane 1 resolution
``tn_adm_ing_port``    one per port: ingress counters (Imin, Ishr, Ihdr and their
                       sum per group), the profile fields held per group, XOFF
                       and doom
``tn_adm_ing``         S, H, the free shared count, the alpha, XOFF and doom
                       thresholds per profile, the profile sweep and the port
                       blocks
``tn_adm_pend``        pending-entry counters Pused, Ppg per (port, group) and Pcnt
                       per (port, class)
``tn_adm_alpha``       alpha shifter, a 16-way mux used for every alpha term
====================== ==========================================================

The two port blocks hold the queue and ingress counters and the per-port
arithmetic of the lookup and slack stages. Each is instantiated once per port
with the same parameters and takes its port number as an input, so synthesis
at full size maps each of them once rather than sixteen times.

Decision pipeline
-----------------

The pipeline never stalls. A descriptor presented on ``i_pkt`` in cycle *c*
leaves on the outputs in cycle *c+5*, with lane order kept.

========== ======= ==============================================================
stage      cycle   work
========== ======= ==============================================================
input      c       ``o_grp_rd`` driven for a multicast packet
config     c+1     profiles selected, packet checks 1 and 2 (known reason,
                   destination range), egress profile of every queue (e, tc)
lookup     c+2     group mask taken from ``i_grp_ports``, copy checks 3 and 4
                   (flush, watchdog), thresholds per profile and their select
                   per port, Qc and Qd of every queue (e, tc) and the
                   descriptor-pool room, each with the updates of the cycle,
                   Pcnt of (port, tc)
slack      c+3     room left under each limit, per port, compared against
                   the updates of the cycle plus every way the decisions in
                   the decision stage can add to it
decision   c+4     compare results picked by the decisions of the cycle before,
                   packet checks 5 and 6, queue checks per port, marks, lane 1
                   resolved against lane 0
output     c+5     registered outputs, counters updated at the end of the cycle
========== ======= ==============================================================

The decision stage is registered together with its admit bit, so the
counter updates and the outputs start from flops. The profiles,
``i_glb_cfg`` and the ingress lossless bit are sampled in the config stage,
and ``i_flush``, ``i_wd_drop`` and the free counts in the lookup stage. A commit that lands while a packet is in the pipeline therefore never
mixes two settings in one decision.

Every lane carries one comparator set per egress port. For port *e* it holds
the thresholds of queue (*e*, tc) taken from that queue's own egress profile,
the slack of Qc against the cell threshold and the mark threshold, and the
slack of Qd against the descriptor threshold. The copy mask of a packet
selects which of them take effect. A unicast packet has a one-hot mask, so it
uses the same comparators as a multicast packet.

The egress thresholds are computed once per profile in ``tn_adm_queue``
(min plus alpha times the free count, the cell term once per lane for the
lane's color), and each lane of each port selects the one of its queue's
profile. The profiles and the lane colors are registered in the config stage
and the free counts are taken in the lookup stage, as before.

Forwarding
----------

The counters are updated from the output registers and from the registered
``i_deq`` and ``i_pend_done``. A packet reads its counters two cycles before
its decision. The lookup and slack stages each add the updates of their own
cycle, and the decision stage adds the copies decided in the cycle before.
For port *e* of lane *l* an update counts when its copy mask holds *e* and its
class equals the lane's class.

In the queue blocks the room under each limit is taken in the slack stage
from registers, and the updates of the slack cycle, which are narrow, are
added to the right side of each compare instead of being subtracted from the
room. The copies decided in the cycle before are still being decided while the
slack stage runs, so the slack stage makes every compare for each of the four
patterns in which the two decided lanes can hit the queue, with their cells
and one descriptor each. The decision stage then picks one result per port
by the hit bits. In the same way the pool room is compared against every copy
count the two decisions can add (0 to ``3 * NUM_PORTS`` with lane 0's copies
for lane 1), and Pused after the updates of the slack cycle against
the pending limit for 0 to 3 added entries.

The descriptor-pool room is registered in the lookup stage, once with the
reserve and once without, after the updates of that cycle. The slack stage
compares the room of the lane's reserve against every value from 0 to
``6 * NUM_PORTS + 2`` and shifts the results by the lane's own copy count plus
the copies and dequeues of the output stage, so that the copy counts, which
arrive late, drive a shift and not the compares. Each slice of eight results
takes its shift from register copies of its own (marked keep), which keeps
the fanout of the late count small. The room registers take the updates of
their cycle from the count of the last slice, whose shift drives the fewest
results, rather than from a count of their own. The same copies of the
decided masks feed the Dpg counters, two or three queue blocks per slice, and
each block counts the copies itself. The decision loop from one cycle's
decisions to the next thus holds selects, lane 0's copy count and the lane 1
resolution, and no adder or magnitude compare.

Lane 1 sees lane 0 through a few late terms only: lane 0's admitted copy mask,
its copy count, its cells and whether it took a pending entry. Each per-port
compare of lane 1 is built both with and without lane 0's copy, and lane 0's
mask picks one. Lane 1's descriptor-pool check is made for every copy count
lane 0 can take, and lane 0's count picks one. Two packets with overlapping copy sets in one cycle are therefore
decided as if one followed the other.

A decision in cycle *c+4* sees every dequeue and every pending-entry release
presented up to cycle *c+2*. Later ones are seen by later packets only, which
can only make a decision stricter or divert a unicast packet that need not be.

Pending entries and diversion
-----------------------------

Every admitted multicast packet takes one pending entry and leaves on
``o_pend``. A unicast packet takes one when Pcnt of its (ingress port, class),
with the entries of every packet still in the pipeline forwarded, is not zero.
It then leaves on ``o_pend`` with a one-hot copy mask instead of ``o_enq``.
Pused, Ppg and Pcnt rise when the entry leaves the output stage and fall on
the registered ``i_pend_done``. Pused never passes ``PEND_DEPTH``, because
packet check 5 compares it, with the pending entries forwarded, against
``PEND_DEPTH`` or ``PEND_DEPTH - pend_reserve``.

Ppg goes to ``tn_adm_ing`` and takes part in XOFF of lossless groups beside
the descriptor count.

Outputs
-------

================= ==============================================================
output            valid for
================= ==============================================================
``o_enq``         admitted unicast packet without a pending entry, queue
                  ``{dest, tc}``, ``desc.copies`` 1, ``desc.mark`` its mark
``o_pend``        admitted packet with a pending entry, copy mask A and mark
                  mask, ``desc.mark`` and ``desc.copies`` left zero
``o_rel``         packet with no admitted copy and at least one written cell
``o_drop_evt``    packet dropped by a packet check, ``queue_valid`` for a
                  unicast packet with ``dest < NUM_PORTS``
``o_copy_drop``   one port mask per copy reason (cells, desc, flush, watchdog),
                  unicast packets included
``o_mark_evt``    mark mask of an admitted packet
================= ==============================================================

The copy masks of flush and watchdog stay set when packet check 5 or 6 then
drops the packet, as the specification counts them. ``DROP_HEADROOM`` and
``DROP_PENDING_FULL`` of a lossless packet arrive on ``o_drop_evt`` with their
reason, which is all that tn_csr needs for the interrupt status.

``o_port_busy[e]`` is registered and set from the cycle after the lookup
stage of a packet whose copy mask, after the flush check, holds *e* until the
cycle its output is presented. From there tn_mcr covers a copy that waits in
the pending queue.

Profiles
--------

The ingress profile of (*p*, *g*) is ``i_pg_cfg[i_pg_profile[p][g]]``. The
decisions read it in the config stage. The ingress accounting holds it per
(port, group) instead, because a select of every field from the eight
profiles in every (port, group) did not route at the small size and took a
large part of the cell budget at full size.

Each group of a port block holds the fields that change only at a commit
(``lossless``, ``min``, ``headroom``, ``xon``, ``desc_xoff``, ``desc_xon``,
``pend_xoff`` and ``pend_xon``) and its profile index in one-hot form. A
sweep in ``tn_adm_ing`` visits one (port, group) per cycle, in the order of
the ``o_xoff`` bits, starting at (0, 0) in the first cycle after reset. In
the cycle of the visit it reads the group's index from ``i_pg_profile`` and
that profile's fields from ``i_pg_cfg``, so a group never pairs an old index
with a new profile. The record is registered and sent with the group's
address to every port block, and the addressed group writes it at the end of
the next cycle. A record read in cycle *r* is therefore in use from cycle
*r+2*, and a commit reaches a group between two and
``NUM_PORTS * NUM_CLASSES + 1`` cycles after the decisions take it.

Only the two thresholds that move with the free count are selected in every
cycle, the XOFF threshold ``min(xoff, alpha * FSc)`` and the doom threshold
of a lossy group (its alpha term). ``tn_adm_ing`` computes and registers them
once per profile, and each group takes its own by the held index as an
and-or of eight terms. The XOFF threshold never passes ``xoff``, and the
lossy doom threshold is held at ``2^COUNT_W`` when the alpha term passes the
count range, so both fit ``COUNT_W + 1`` bits and every group compare is as
wide as the counts. A lossless group compares its headroom part with its
held ``headroom``. Until the sweep reaches it, a group keeps its old index
and old fields, and the two thresholds of that index follow the committed
``alpha`` and ``xoff`` one cycle after the decisions.

Every group takes an idle record (lossy, ``min`` all ones, no profile
selected) in the first cycle after reset, and XOFF and doom are held low in
that cycle, so no field is unknown even after a reset of one cycle. The sweep
has written every group ``NUM_PORTS * NUM_CLASSES + 1`` cycles after reset,
long before the free lists are built (``NUM_CELLS / 16`` cycles), and no
charge or free can arrive before that.

The egress profile of queue *q* is ``i_q_cfg[i_q_profile[q]]``. Each
``tn_adm_queue_port`` selects it per lane in the config stage from the queues
of its port, with the packet's class as the select, and registers it.

Counter timing
--------------

Up to two charges and two frees can hit one ingress counter in a cycle. They
are merged in the order charges (lane 0, lane 1), then frees (lane 0, lane 1),
each step following the rules from the result of the one before. The same
holds for queue, descriptor and pending counters, with admissions before
dequeues and releases.

=============================== =================================================
input in cycle *t*              visible in cycle
=============================== =================================================
commit of ``i_pg_cfg`` or       *t* in the config stage of a packet, *t+1* in the
``i_pg_profile``                XOFF and lossy doom thresholds of each profile,
                                and in one cycle from *t+2* to *t* +
                                ``NUM_PORTS * NUM_CLASSES + 1`` in the ingress
                                split of charges, XOFF and doom of a group
``i_charge``, ``i_free``        *t+2* on ``o_ing_cells``, *t+3* on
                                ``o_shared_used`` and ``o_headroom_used``
``i_deq``                       *t+2* on ``o_q_cells``, ``o_q_desc``,
                                ``o_ing_desc``, ``o_desc_used``
``i_pend_done``                 *t+2* on ``o_pend_used``
decided packet on the outputs   one cycle later on every counter output
=============================== =================================================

XOFF and doom
-------------

XOFF and doom are registered from the registered counters. The unit testbench
measured the XOFF latency after the ingress counter (``o_ing_cells``) crosses
the threshold, with ``test_xoff_hysteresis`` and ``test_xoff_latency_alpha``:

=========================================== ========
threshold that is crossed                   latency
=========================================== ========
static XOFF threshold or descriptor count   1 cycle
alpha term through a falling free pool      3 cycles
=========================================== ========

Both are within the 8-cycle limit. A pending-entry crossing takes the same
path as the descriptor count.

Accounting errors
-----------------

Every accounting count is checked in the cycle it is updated. A count that
would pass zero or the top of its width (``COUNT_W`` bits for the ingress
parts and sums, S, H, Qc, Qd, Dpg and Dused, ``PEND_CNT_W`` bits for Ppg and
Pcnt) raises the flag, and so does Pused above ``PEND_DEPTH``. Each block
registers its own flag (``tn_adm_queue``, ``tn_adm_pend``, every port block,
and ``tn_adm_ing`` for S and H), so the flag logic is off the counter paths.
``tn_adm`` registers the OR of these flags as ``o_error`` (``ERR_ADM_COUNT``,
bit 0 of ``i_error`` in ``tn_csr``). It is high in the second cycle after the
update, for as long as updates keep failing the check.

The count is then held at the bound it would have passed, zero or its
maximum (``PEND_DEPTH`` for Pused), and the block keeps running. The
ingress, queue and descriptor counts take this step from one function,
``tn_count_step`` in ``tn_pkg``, which works on the unsigned count and the
unsigned sums of the admissions and the releases. A count
held at zero lets traffic through rather than blocking a queue or a group
with a wrapped count. The counts are no longer exact after such an event,
and they become exact again only after a reset, because nothing in the
block can tell which update was wrong. The other sums of the same packets
(for example the ingress parts against their sum) can disagree afterwards.

Only a fault elsewhere can raise the flag, for example a dequeue or a
pending-entry release without a matching admission, or a free of a cell
that was never charged.

Handshake
---------

``o_pkt_ready`` is the registered AND of ``i_enq_ready``, ``i_rel_ready`` and
the inverse of ``i_hold``. Because the pipeline holds five cycles of packets
and one more can arrive after a ready drops, at most 14 lane entries follow a
drop, within ``PKT_SKID``. ``o_pend`` has no ready, because tn_mcr holds
``PEND_DEPTH`` entries and Pused never passes it.

Assertions
----------

* Pused stays within ``PEND_DEPTH``.
* Imin is never raised above the group minimum, and the ingress parts add up
  to the ingress cell count, until the first accounting error.
* No charge or free arrives before the sweep has written every group since
  reset, and the held profile index of a group is one-hot or zero.
* No descriptor arrives after ``o_pkt_ready`` was low.
* Entries sent while a receiver's ready is low stay within ``PKT_SKID``.
* Every output lane carries the packet that arrived exactly five cycles
  earlier, which checks lane order.
* An admitted copy is never in a drop mask, and only admitted copies are
  marked.

Verification
------------

``dv/unit/test_adm.py`` runs against ``dv/unit/adm_model.py``, a cycle model
written from the rules. The model decides packets one at a time in lane order
with running counts, so it contains no forwarding logic. The testbench plays
the group table and tn_mcr (``i_grp_ports`` two cycles after the lookup,
``i_pend_done`` for entries in order) and compares every output and counter in
every cycle, ``o_error`` included, which is expected low in every test but
``test_count_error``. Both parameter ends pass with
``python3 -m pytest -q -n 2 dv/unit/test_adm.py``:

=========================== =====================================================
test                        what it covers
=========================== =====================================================
``test_last_cell_pair``     two packets to one queue with room for one
``test_back_to_back``       one queue fed every cycle on either lane
``test_alpha_codes``        every alpha code and color
``test_mark``               unicast marks at the mark threshold
``test_xoff_*``             XOFF hysteresis, headroom hold, latency
``test_lossy_doom``         doom of a lossy group and recovery
``test_descriptors``        queue descriptor limit, descriptor XOFF, reserve
``test_desc_pool_lossless`` lossless packets use every descriptor
``test_flush``              flushed copies
``test_mcast_overlap``      two multicast packets on one queue in one cycle
``test_mcast_marks``        marks per copy, lane 1 after lane 0
``test_pending_full``       lossy reserve, lossless full depth, diverted unicast
``test_pend_xoff``          XOFF on Ppg and release below ``pend_xon``
``test_diversion``          Pcnt diversion, forwarding and release
``test_profiles``           two ports and two queues with different profiles
``test_watchdog``           watchdog copy drops beside flush
``test_idle_lane``          an idle lane 0 with admissible fields beside lane 1
``test_random``             random masks, profiles, flush, watchdog, holds,
                            releases and backpressure for 6,000 cycles
``test_commit_collision``   commits that switch the ingress profile of a busy
                            (port, group) between lossless, lossy and the reset
                            setting, at every offset of its charges, frees and
                            packets
``test_commit_bound``       a switch of every group to a profile with a lower
                            XOFF threshold raises each ``o_xoff`` bit after the
                            commit and within the bound plus the XOFF limit,
                            and for the group reached last a commit that
                            clears ``lossless`` moves a charge split at the
                            bound into the shared part
``test_count_error``        a dequeue of an empty queue written into ``deq_r``
                            for one cycle: ``o_error`` high in the second cycle
                            after it only, Qd, Dpg and Dused held at zero, and
                            admission and drain go on as the model says
=========================== =====================================================

Known limitations
-----------------

* A decision ignores dequeues and pending-entry releases of the last two
  cycles before it, as described above.
* A commit reaches the ingress accounting, XOFF and doom of a group up to a
  whole sweep after the decisions, as described under `Profiles`_.
* At full size (``make synth-units UNITS=tn_adm TN_SIZE=full``) the RTL
  before the pool room registers had 577,905 cells and a worst path of
  +100 ps, from the copy masks of the output stage through the pool sum into
  the pool compares, with one stage of 368 ps at fanout 66. The RTL with the
  pool room registers had 629,759 cells and 25,973 flops, and its worst path
  (+192 ps, 35 cells) was still short of the 300 ps margin. It ran from the
  copy masks of the output stage through their copy count, which drives the
  Dpg counters of every queue block at fanout 97 (one stage of 450 ps), into
  the error flag. The wrap flags are now registered in each block, which ends
  such a path at the block's own flag, and the full size was not run after
  that change. At the small size (``make synth-units UNITS=tn_adm``) the
  RTL before the profile sweep had 82,578 cells and 6,050 flops, and its
  worst path (+800 ps) ran from ``i_pg_cfg`` into the XOFF thresholds, with
  +976 ps from register to register. With the profile sweep ``tn_adm`` has
  571,073 cells and 38,321 flops at full size and +823 ps at the WC corner
  (``make synth-units UNITS=tn_adm TN_SIZE=full``), and ``tn_adm_ing`` has
  31,880 cells at the small size.
* The cell count is not within the budget of 350,000. Before the profile
  sweep, at full size ``tn_adm_ing_port`` took 19,974 cells (15,900 after
  it) and ``tn_adm_queue_port`` 14,706, each sixteen times, because every (port,
  group) entry computed the charge split and a select of every profile field,
  and every queue entry every check for both lanes. The queue compares against
  the updates of the slack cycle cost about 2,200 cells per queue block over
  the compares against the pending copies alone.
