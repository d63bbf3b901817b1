Multicast replicator
====================

tn_mcr holds the group table, the pending queue of admitted multicast
packets and the reference counts of shared cells. It contains three parts,
each in its own module: ``tn_mcr_grp`` (group table and software readback),
``tn_mcr_pend`` (pending queue and replication onto lanes 2 and 3 of tn_qm)
and ``tn_mcr_ref`` (finished-copy counts). ``o_init_done`` is the AND of the
init flags of the group table and of the counts.

.. list-table:: tn_mcr parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Use
   * - ``NUM_PORTS``
     - 16
     - egress ports, width of the port masks kept in RAM
   * - ``NUM_CELLS``
     - 32768
     - cells, one count per cell
   * - ``NUM_CLASSES``
     - 8
     - classes, for the queue number of each copy
   * - ``NUM_GROUPS``
     - 4096
     - groups in the table

Group table
-----------

The table is kept twice, one copy per lookup lane. Each copy is split into
two ``tn_ram_1r1w`` of ``NUM_GROUPS / 2`` words of ``NUM_PORTS`` bits, one
for the even and one for the odd groups. Group ``g`` sits in word ``g / 2``
of the RAM that ``g[0]`` selects, and a lookup reads only that RAM. A group
write from tn_csr is registered and written into both copies in the next
cycle, so the whole mask changes at once. A group at or above
``NUM_GROUPS`` is not written.

.. list-table:: Lookup timing
   :header-rows: 1

   * - Cycle
     - Step
   * - *t*
     - ``i_grp_rd[l]`` addresses the copy of lane ``l``
   * - *t+1*
     - RAM output, the half picked by the registered ``g[0]``
   * - *t+2*
     - ``o_grp_ports[l]`` (registered), upper bits zero

A lookup in the cycle of a write to its group returns the old mask, and a
lookup in any later cycle returns the new one. A lookup in the cycle after
the write reads the RAM while the registered write is applied to the same
word, and the RAM does not define the word it returns then. The address of
every lookup is therefore compared with the registered write, and on a match
the registered mask replaces the RAM output in *t+1*. The half select and
this mux are the only logic between the RAM output and the output register,
because the lookup latency of two cycles is fixed by the interface.

Readback
~~~~~~~~

A read command from tn_csr (``i_grp_rd_req``) is stored and issued on the
lane 1 copy in the first cycle without a lane 1 lookup. The answer
(``o_grp_rd_ack`` with ``o_grp_rd_data``) comes two cycles after the issue.
If the request finds lane 1 busy, ``o_hold`` is raised from the next cycle
until the read is issued. tn_adm lowers ``o_pkt_ready`` in answer, which
frees a lookup slot two cycles after ``o_hold`` rises.

A readback is therefore answered at most 6 cycles after its request: the
request in *t* is stored in *t+1*, ``o_hold`` rises in *t+2*, the free slot
comes in *t+4* at the latest, and the answer in *t+6*. Without a lane 1
lookup in *t+1* the answer comes in *t+3*. Only one read command may be
outstanding, which an assertion checks.

Pending queue
-------------

Entries are held in two ``tn_ram_1r1w`` banks of 512 entries. Entry ``n``
of the queue lies in bank ``n[0]``, so the two pushes of one cycle always go
to different banks. A push is placed at the write pointer plus the number of
valid lanes before it. Each entry holds the copy mask, the mark mask, the
class, the lossless bit, the number of copies (counted at the push) and the
descriptor fields head, tail, bytes, cells, ingress port and group. No
ready is needed, because tn_adm never holds more than ``PEND_DEPTH``
entries. A push that would raise the entries held (the RAM banks, the reads
in flight and the staging ring) above ``PEND_DEPTH`` is dropped and raises
``ERR_MCR``, and an assertion checks the occupancy. The count of held
entries that the pushes are checked against (``held_r``) is registered and
is rebuilt every cycle from the pointers and stage counts.

Up to two entries per cycle are read in queue order into a staging ring of
eight entries in flops. A read is issued only when the ring, counted with
the reads in flight, has room for it.

.. list-table:: Path of an entry
   :header-rows: 1

   * - Cycle
     - Step
   * - *t*
     - ``i_pend`` written into its bank
   * - *t+1*
     - read issued
   * - *t+2*
     - RAM output, registered in ``arrive_r``
   * - *t+3*
     - entry in the staging ring, first copies chosen
   * - *t+4*
     - first copies on ``o_enq`` (registered)

Replication
~~~~~~~~~~~

Each ring entry keeps a mask of the copies not yet sent. The head entry
gives its lowest remaining port to lane 2 (``o_enq[0]``) and its next port
to lane 3. When the head has one copy left, lane 3 takes the first copy of
the next entry instead. Two copies leave in every cycle in which
``i_enq_ready`` is set and the ring holds enough copies, and up to two
entries are retired per cycle. The ports are found with two find-first
steps over the flop mask.

A copy has ``qid = port * NUM_CLASSES + tc``, the entry's descriptor,
``mark`` from the port's bit of the mark mask and ``copies`` equal to the
number of copies of the entry. ``i_enq_ready`` gates the choice of copies in
the cycle it is seen, so at most one cycle of copies (two lane entries) is
presented after it falls, well inside ``PKT_SKID``. Every presented copy is
therefore accepted, and none is ever dropped.

``o_pend_done`` is raised in the cycle after the entry's last copy is
presented, in lane order, with the ingress port, class, group and lossless
bit of the entry. ``o_port_busy[p]`` comes from a count per egress port of
the copies owed. The count rises with the copy masks pushed and falls with
the copies presented, and the flag is registered from the updated count, so
it is set in the cycle after the push and clears in the cycle after the last
copy for the port is presented.

Reference counts
----------------

The count of finished copies of a packet is kept at the packet's last cell.
It lies in one of eight banks chosen by ``tail[2:0]``. Each bank holds two
``tn_ram_1r1w`` of ``NUM_CELLS / 16`` words of ``REF_W`` bits, one for the
even and one for the odd rows, so that a write-back never shares a RAM word
with a read of another count. All counts start at zero after init. The two
updates of a cycle go to distinct banks, so each bank runs its own
read-modify-write pipeline.

.. list-table:: Update timing
   :header-rows: 1

   * - Cycle
     - Step
   * - *t*
     - ``i_ref_upd[l]`` reads its bank
   * - *t+1*
     - RAM output, compared rows of the two updates ahead
   * - *t+2*
     - count chosen (RAM or forwarded), incremented and written back
   * - *t+3*
     - ``o_ref_ret[l]`` (registered)

The read of an update misses the write-backs of the two updates before it
in the same bank. Their rows are compared in *t+1*, and in *t+2* the newer
matching write-back value replaces the RAM value. The older of the two is
written in the cycle of the read, so the RAM word read then is undefined and
is always replaced. An update that finds ``count + 1 == copies`` answers
with ``last`` and ``rel.valid`` set and writes zero back, so the cell can
carry a new packet at once and the replicator never writes a count. Any
order of updates to one count, back to back from both lanes, is counted
exactly once each.

An update that finds its count at or above its copies has more finished
copies than the packet has. It writes zero back, answers without ``last``
and raises ``ERR_MCR``. The cells of that packet are not released.

Assertions check that an update never finds a count of ``copies`` or more,
that an update carries at least two copies, that the two lanes of a cycle
use distinct banks and that no update arrives before init is done.

Initialization
--------------

The group table and the eight count banks are cleared in parallel, one
word of each RAM per cycle, by a ``tn_init_sweep`` in each of
``tn_mcr_grp`` and ``tn_mcr_ref``. Init takes ``max(NUM_GROUPS / 2,
NUM_CELLS / 16)`` cycles, which is 256 cycles for 4,096 cells and 256
groups and 2,048 cycles for 32,768 cells and 4,096 groups, inside the bound
of ``NUM_CELLS / 8 + 64`` cycles. The pending queue needs no clearing.
Group writes are not accepted before ``o_init_done``, which an assertion
checks.

Detected errors
---------------

``o_error`` is a register, set for one cycle after a cycle with either of
these events and carried to ``ERR_MCR`` in tn_csr:

* a push that finds the pending queue holding ``PEND_DEPTH`` entries, or the
  second push of a cycle that finds it one short of that;
* a count update that finds the count at or above the copies of its packet.

In both cases the block keeps running. The push is dropped, so its copies
are never sent and no done pulse is given for it. The count is cleared and
the packet's cells are not released. Neither event occurs while tn_adm and
tn_egr keep their contracts, so software should reset the block.

Connection in tn_top
--------------------

tn_mcr takes the lookups, pushes and ``o_hold`` handshake of tn_adm, the
group commands of tn_csr and the finished copies of tn_egr, and drives lanes
2 and 3 of tn_qm with the ready that lanes 0 and 1 use. ``o_port_busy`` is
ORed with the busy flags of tn_adm into the flush-done condition of tn_csr,
and ``o_init_done`` joins the init flags of tn_fl and tn_qm. The test
``dv/top/test_mcast_smoke.py`` writes a group of every port through the
registers, reads it back, and sends a 1-cell and a 3-cell packet to it at
the small parameter set. Every port receives each packet once, and
``FREE_COUNT`` returns to ``NUM_CELLS``.

Verification
------------

The testbench ``dv/unit/test_mcr.py`` drives every port of tn_mcr and
checks it against its own models of the table, the queue and the counts,
at 4 ports, 4,096 cells, 4 classes and 256 groups and at 16 ports, 32,768
cells, 8 classes and 4,096 groups.

.. list-table:: Unit tests
   :header-rows: 1

   * - Test
     - What is checked
   * - ``init_and_lookups``
     - exact init time, an empty table, random writes and lookups on both
       lanes with writes to the looked-up group in the same cycle
   * - ``readback_with_hold``
     - 300 readbacks under lookups, answer within 6 cycles, ``o_hold`` used
   * - ``pending_full``
     - 1,024 entries of lossy and lossless groups held while tn_qm stalls,
       then every copy in order and every done pulse
   * - ``two_copies_per_cycle``
     - two pushes per cycle of entries to every port, two copies per cycle
   * - ``one_copy_entries``
     - one-copy entries at two per cycle, and the next entry's first copy
       beside the head's last
   * - ``random_traffic``
     - pushes, back-pressure, group rewrites, lookups and count updates
       together
   * - ``count_forwarding``
     - one count updated by every port in consecutive cycles, two counts of
       one word taking turns beside a second bank, two counts of one word in
       turns of two cycles, a count reused at once
   * - ``pending_overflow``
     - 1,023 entries held while tn_qm stalls, then two pushes of which the
       second is dropped, then two pushes that are both dropped, with one
       error pulse after each, and every kept entry sent afterwards
   * - ``overflow_by_force``
     - ``held_r`` of ``tn_mcr_pend`` written to 1,024 for one cycle under a
       push, which is dropped with an error pulse while the queue runs on

Every test checks copy order and content, ``o_pend_done`` timing,
``o_port_busy`` and ``o_error`` in every cycle, and every count answer with
its latency. The RAM wrappers return a poison word in simulation for an
entry read and written in the same cycle (see "Cellizers and cell buffer",
RAM wrappers), so a lookup or count that used such a word would fail these
checks. No test raises the count error, because the module's own assertion
on the same condition stops the simulation first.
Both parameter sets pass. The figures below were measured by these tests.

.. list-table:: Measured results (``dv/unit/test_mcr.py``)
   :header-rows: 1

   * - Measurement
     - 4 ports, 4,096 cells
     - 16 ports, 32,768 cells
     - Test
   * - cycles from reset to ``o_init_done``
     - 256
     - 2,048
     - ``init_and_lookups``
   * - copies of entries to every port, from the first push
     - 1,600 in 805 cycles
     - 6,400 in 3,205 cycles
     - ``two_copies_per_cycle``
   * - copies of one-copy and mixed entries, from the first push
     - 988 in 499 cycles
     - 1,080 in 545 cycles
     - ``one_copy_entries``

The check ``tn_mcr_ref`` (in ``make formal``) runs tn_mcr_ref at 64 cells
and 4 ports with two watched packets of any tails and copy counts, where
every update belongs to one of them. It asserts that no update finds its
count at or above its copies, and that the answer to a watched packet sets
``last`` exactly when the updates answered so far reach its copies, so the
count plus the finished copies equals the admitted copies. It is a bounded
model check (``abc bmc3``) of 16 cycles from reset, which covers init and a
whole packet of 4 copies with back-to-back updates. An unbounded proof with
``abc pdr`` did not finish within 20 minutes. With the forwarding of the
newer write-back removed, the check fails at step 10 and the tests
``random_traffic`` and ``count_forwarding`` fail.
