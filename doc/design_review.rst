Design review
=============

The plan was reviewed before design work by reviewers who had no part in
it. They worked concrete cases through it (operations meeting on the same
state, full queues, errors and resets in mid-operation), recomputed its
budgets, and reported only faults they could show with a failing case. A
second review of the plan followed the same rules. The faults of these two
reviews were fixed in the plan or in the specification before the RTL that
they concern was written. Later faults were fixed in the RTL or in the
specification, except where a row says that no fix was made.

The last column names the test or run that covers the case.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 1
     - A multicast packet waits in a long pending queue while a later
       unicast packet of the same ingress port and class goes straight to
       its queue and leaves first.
     - high
     - A per (ingress port, class) count of pending entries diverts later
       unicast packets into the pending queue while it is not zero.
     - ``dv/top/test_mcast.py`` (``mcast_order_behind_pending``, and the
       per-flow order check of ``mcast_random``); ``dv/unit/test_adm.py``
       (``test_diversion``)
   * - 2
     - A storm of one-cell broadcast packets uses 16 descriptors per cell,
       so the descriptor pool empties long before the cells and lossless
       copies of other tenants are dropped.
     - high
     - Descriptors are an admitted resource: a committed count charged at
       admission, a per-queue minimum and dynamic threshold for lossy
       copies, a per (port, group) count with XOFF, and a lossless reserve.
     - ``dv/unit/test_adm.py`` (``test_descriptors``,
       ``test_desc_pool_lossless``); ``dv/top/test_mcast.py``
       (``mcast_storm_beside_lossless``)
   * - 3
     - A cell freed inline by egress does not say which ingress (port,
       group) it was charged to, so that counter never returns to zero and
       XOFF sticks.
     - high
     - Descriptors, release requests and every free carry the ingress port
       and priority group.
     - drain check at the end of every top-level test
       (``dv/top/test_top.py``, ``dv/top/test_admission.py``)
   * - 4
     - Back-to-back 64-byte packets need more than one packet selected
       ahead, and at pause either these start or they block other classes.
     - high
     - Selected packets are never held back, pause stops new selections at
       once, and the specification bounds the packets started after pause
       at two.
     - ``dv/unit/test_sch.py`` (pause at every offset);
       ``dv/top/test_admission.py`` (``test_pause_offsets``)
   * - 5
     - Copies of one packet decrement its reference count on consecutive
       cycles and overlap a read-modify-write. Consecutive admissions to one
       queue compare stale counts.
     - high
     - Reference counts forward across the read-modify-write window
       (multicast). Admission forwards every charge still in its pipeline
       and uses a conservatively reduced free count.
     - ``dv/unit/test_adm.py`` (``test_back_to_back``,
       ``test_last_cell_pair``); ``dv/unit/test_mcr.py`` (back-to-back
       updates to one count); formal ``tn_mcr_ref``;
       ``dv/top/test_mcast.py`` (``mcast_sixteen_copies``)
   * - 6
     - Lossy groups fill the shared pool, and a lossless group still below
       its static XOFF threshold finds no cell, so its packet is lost with
       its headroom unused.
     - high
     - The lossless XOFF threshold is the smaller of its static value and
       alpha times the free shared pool, XOFF also rises when the pool is
       used up, and headroom is reserved from lossy traffic.
     - ``dv/top/test_admission.py`` (``test_lossy_pool_then_lossless``)
   * - 7
     - A port is flushed while a copy for it waits in the pending queue;
       the flush reports done, then the copy is enqueued and never leaves.
     - medium
     - Superseded by case 5 of the second review: every admitted copy is
       enqueued and discarded by the flushed port.
     - ``dv/top/test_mcast.py`` (``mcast_flush_pending_copy``)
   * - 8
     - RAM port budgets: two free-list pushes per cycle into one bank, four
       descriptor enqueues each writing two entries, no descriptor free
       list, three reference-count writes per cycle.
     - high
     - Two entries per word with a write mask in the free lists, a
       pre-allocated tail slot per queue with per-bank write queues, a
       descriptor free list, and reference counts indexed by the last cell.
     - ``dv/unit/test_fl.py`` (``frees_to_one_bank``); ``dv/unit/test_qm.py``
       (``all_lanes_one_queue``, ``bank_conflicts``); formal ``tn_fl``;
       ``dv/unit/test_mcr.py`` (updates in distinct banks every cycle)
   * - 9
     - A port's next cell waits behind 15 copies in one bank, and with one
       read in flight the egress packet has a gap (a MAC underrun).
     - medium
     - Two reads in flight per port, two cells held before a packet starts,
       a stated read-grant bound, and bus-rate bursts absorbed by ``tready``.
     - ``dv/unit/test_buf.py`` (``one_bank_grant_bound``);
       ``dv/unit/test_egr.py`` (``same_bank_reads``, every port reading one
       bank); ``dv/top/test_egress_gap.py``; formal ``tn_buf_grant_n4`` and
       ``tn_buf_grant_n16``; egress gap check in every top-level test
   * - 10
     - Headroom sized in bytes misses cell packing (a 129-byte frame fills
       two cells) and the cells the block holds before charging them.
     - high
     - The specification gives the headroom formula in cells with the
       worst-case packing and the block's own uncharged cells.
     - ``dv/top/test_admission.py`` (``test_lossless_incast_129``);
       ``dv/top/test_headroom.py`` (no drop at the formula, and none at one
       cell below it either, because the formula proved about 9 cells
       generous, which the README lists)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 1
     - A lossless group in XOFF fills its headroom, another group frees a
       few cells, XOFF is released although the headroom is still full, and
       the next XOFF finds no headroom.
     - high
     - XOFF is held until the group's headroom count is zero.
     - ``dv/unit/test_adm.py`` (``test_xoff_held_by_headroom``);
       ``dv/top/test_admission.py`` (``test_repeated_xoff_paused``)
   * - 2
     - The headroom formula misses the maximum frame in front of the
       outgoing PFC frame and the PFC frame itself, so correctly sized
       headroom overflows.
     - high
     - The formula counts two maximum frames, the PFC frame and the cable
       in both directions.
     - ``dv/top/test_admission.py`` (``test_lossless_incast_129``, MAC
       model sends PFC behind a maximum frame)
   * - 3
     - Lossy multicast fills the pending queue, and a lossless packet on
       another port waits in its cellizer without raising XOFF until its
       MAC overflows.
     - high
     - Entries are reserved for lossless groups, a per (port, group) entry
       count raises XOFF, and a lossy packet without an entry is dropped at
       its decision, so no packet waits in its cellizer for an entry.
     - ``dv/top/test_mcast.py`` (``mcast_pending_full``);
       ``dv/unit/test_adm.py`` (``test_pending_full``, ``test_pend_xoff``)
   * - 4
     - A bank conflict stalls one enqueue lane and a later packet of the
       same flow overtakes the stalled one.
     - high
     - tn_qm stalls all four lanes together, and the pending count is
       decremented only after the copy is appended.
     - ``dv/unit/test_qm.py`` (``bank_conflicts``, order checked per queue)
   * - 5
     - A copy dropped by the replicator during a flush never releases its
       reference, so the packet's cells leak.
     - high
     - The replicator never drops a copy. The flushed port discards every
       copy it finds, counts it and sends its reference update, and the
       last update releases the cells.
     - ``dv/top/test_mcast.py`` (``mcast_flush_pending_copy``,
       ``mcast_flush_shared_copies``); ``dv/unit/test_egr.py`` (discard of
       shared copies)
   * - 6
     - One release engine following links frees at most one cell every two
       cycles, below the drop rate of a 16-port lossy overload.
     - high
     - The release engine walks several chains at once, interleaved across
       link banks.
     - ``dv/unit/test_egr.py`` (``release_rate``);
       ``dv/top/test_overload.py`` (``test_lossy_overload``, 16 ports)

Review of the first build
-------------------------

The RTL of the first build was read against the specification and
the known issues, with the same rules. The faults below were fixed in the RTL
or in the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 1
     - A link or skip write queue overflows, a free list overflows, a
       descriptor count passes zero, a pending queue overflows or a read
       returns to a port with no read in flight, and nothing reports it,
       because the error input of tn_csr is tied to zero.
     - medium
     - Registered detection in tn_adm, tn_fl, tn_buf, tn_qm, tn_mcr and
       tn_egr drives ``ERROR_STATUS``. Each unit keeps running as the
       register description says.
     - ``dv/top/test_errors.py`` (one case per bit at 4 ports, all six at
       16 ports); ``dv/unit/test_adm.py`` (``test_count_error``);
       ``dv/unit/test_fl.py`` (``free_into_full_bank``);
       ``dv/unit/test_mcr.py`` (``pending_overflow``);
       ``dv/unit/test_egr.py`` (``orphan_returns``); ``ERROR_STATUS`` read
       after the drain of every top-level test
   * - 2
     - Ports 0, 8 and 15 are flushed with 64-byte packets while every port
       receives broadcast copies. Finished-copy records are taken from the
       lowest and the highest waiting port, and a record of a middle port
       waits 110 cycles, so its next packet waits too.
     - high
     - Records are served two per cycle in rotating priority. A same-bank
       pair keeps the skipped port first in the next cycle. The wait bound
       is stated and asserted.
     - ``dv/unit/test_egr.py`` (``record_rotation``);
       ``dv/top/test_finish_fair.py``; assertion ``a_fin_wait`` in every
       test
   * - 3
     - One-beat packets read at the bus rate on every port leave the
       release engine 0.038 free slots per cycle, so dropped chains are not
       released and admission stalls on every port.
     - high
     - Release takes a free slot once its ready cell has waited three
       cycles. Inline frees that lose their slot wait in a skid buffer, and
       packets that have not started stop reading while it fills.
     - ``dv/unit/test_egr.py`` (``release_share``); assertion
       ``a_rel_share`` in every test
   * - 4
     - The specification gives no bound on the time from a shared packet's
       last copy to the return of its last cell, so the multicast tests
       accept 4,000 cycles.
     - medium
     - The bound is stated in the specification, and the tests use it.
     - ``dv/top/test_mcast.py`` (``mcast_sixteen_copies``, 600 cycles)
   * - 5
     - The free-list prefetch reads a word in the cycle it is written, the
       group lookup reads a word being rewritten, and a count read meets the
       write-back of the other count of its word. Each relies on the macro
       returning the old word, which its Liberty file does not state.
     - high
     - The prefetch read waits a cycle, group and count RAMs are split into
       even and odd rows with the written mask forwarded, and the
       simulation models return a poison word on a same-address read and
       write.
     - ``dv/unit/test_fl.py``; ``dv/unit/test_mcr.py``
       (``count_forwarding``, ``init_and_lookups``, ``readback_with_hold``);
       formal ``tn_fl`` and ``tn_mcr_ref``
   * - 6
     - All 16 ports complete 129-byte frames in the same cycles. 32 cells
       wait for two write grants a cycle, the crossing cell is charged late,
       and ``o_xoff`` rises 18 cycles after its last beat, beyond the 12
       that the specification claimed from the ports.
     - medium
     - The specification counts the write grant wait of up to 16 cycles. The
       requirement of 8 cycles from the counter update is unchanged and
       holds.
     - ``dv/top/test_contention.py`` (``xoff_contention``, 4 and 16 ports)
   * - 7
     - The lossless incast partner waited for each frame to finish, so it
       sent below line rate and a headroom shortfall could hide.
     - medium
     - The partner sends back to back at line rate.
     - ``dv/top/test_admission.py`` (``test_lossless_incast_129``)
   * - 8
     - At full size tn_sch fails setup by 1,047 ps, from the port shaper
       through the arbiter into the flight counts, and tn_adm's profile
       select drives about 270 loads into the doom registers.
     - high
     - Flight counts and busy bits are taken from the registered selection,
       the shaper-on bits and the bucket enable are registered, and the
       ingress profile and its thresholds are registered per (port, group).
     - ``make synth-units UNITS=tn_sch TN_SIZE=full`` (+324 ps);
       ``dv/unit/test_sch.py``; ``dv/top/test_shaping.py``;
       ``dv/unit/test_adm.py`` (``test_commit_collision``)
   * - 9
     - The free-count conservation property added to the ``tn_fl`` proof
       does not close by induction in 40 minutes, so ``make formal`` cannot
       decide it.
     - medium
     - A strengthening assertion equates the handed-out count with the sum
       of the per-bank handed-out counts.
     - ``make formal`` (``tn_fl``, k-induction)
   * - 10
     - ``make check`` needs about 83 minutes of two-core time, and CI allows
       120 minutes on what may be a two-core machine.
     - high
     - Models are compiled at -O1 with ccache for the Verilator runtime, the
       fixed-size 16-port sweeps moved to ``make measure``, coverage and
       tests are one run, and mutants are checked for a build with slang.
     - ``make check`` (time in the README, Measured results)

Closure review
--------------

These faults were found while the first build was brought to full size and
its verification was closed, by synthesis, by the mutants, by new tests and
by a second look at earlier decisions.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 11
     - One gate drives the write mask of every macro of a ``tn_ram_1r1w``
       (240 pins in ``tn_qm``, 120 in ``tn_buf``, 96 in ``tn_fl``, 64 in
       ``tn_mcr``), so the four units fail setup at full size by up to
       5,507 ps.
     - high
     - The wrapper registers its write one cycle late, one copy of the
       registers per group of at most eight macros, and forwards the
       delayed write to a read of the same entry in the next cycle.
     - ``dv/unit/test_ram.py`` (macro build, latency 1);
       ``make synth SYNTH_UNITS=tn_fl`` (+1,051 ps) and ``tn_mcr``
       (+1,070 ps)
   * - 12
     - Once the mask is buffered, the read address of a ``tn_qm`` pool bank
       drives every macro of the bank (-2,135 ps).
     - high
     - The pool banks read with a latency of two cycles, the address and row
       enables registered per group of macros, and ``tn_qm`` has one more
       read-return stage.
     - ``dv/unit/test_ram.py`` (latency 2); ``dv/unit/test_qm.py``;
       ``make synth-units UNITS=tn_qm TN_SIZE=full`` (-994 ps then, fixed by
       item 27)
   * - 13
     - Full-size synthesis of ``tn_adm`` never finishes. abc was killed
       for memory after 45 minutes on ``tn_adm_ing`` (6.4 GB).
     - high
     - Per-port ingress and queue blocks with the port number as an input,
       so the 16 instances are one module that abc maps once.
     - ``make synth-units UNITS=tn_adm TN_SIZE=full`` (11 minutes,
       3.5 GB, +189 ps); ``dv/unit/test_adm.py``
   * - 14
     - After that split, a broadcast to all 4 ports at the small size raises
       ``ERR_ADM_COUNT``. The copy count is cast to its width straight from
       ``$countones``, keeps its sign, and a count of 4 (16 at full size) is
       added to the descriptor total as negative.
     - high
     - The count is held in an unsigned variable before it is added.
     - ``dv/top/test_mcast_smoke.py``; ``dv/top/test_mcast.py``
       (``test_mcast_small``)
   * - 15
     - ``tn_wd`` keeps a timer and a recovery count per queue in flops, each
       with its own logic: 46,930 cells at 128 queues.
     - medium
     - One RAM entry per queue visited once per sweep, with a tick stamp and
       a per-queue broken flag. The specification gives the resulting
       window.
     - ``dv/unit/test_wd.py`` (``storm_window``,
       ``pause_clears_in_time``); ``dv/top/test_watchdog.py``;
       ``make synth SYNTH_UNITS=tn_wd`` (5,265 cells)
   * - 16
     - Each queue drop and mark counter of ``tn_csr`` has its own 32-bit
       saturating adder (8,192 flops).
     - medium
     - One RAM entry per queue, small waiting counts folded in by a sweep,
       and a bus read that borrows the read port with a bypass.
     - ``dv/unit/test_csr.py`` (``event_counters``,
       ``queue_counter_phases``, ``counter_saturation``);
       ``make synth SYNTH_UNITS=tn_csr`` (216,029 cells)
   * - 17
     - A partition layout stops in clock tree synthesis. Its inputs appear a
       whole insertion delay early, 5,523 endpoints fail hold and the
       buffer limit is reached.
     - high
     - ``syn/layout_io.tcl`` refers the port delays to the clock pin of a
       flop before clock tree synthesis.
     - ``make pnr PARTITIONS=tn_egr_port`` (no hold violation after clock
       tree synthesis and global route)
   * - 18
     - The egress gate-level runs needed random X resolution, which could
       hide an unknown control bit, and two testcases read registers that
       the netlist no longer has.
     - medium
     - The testbench reads payload and lane fields only under their valid
       bits and counts through ports.
     - ``make gate`` (``tn_egr_port``, 17 testcases)
   * - 19
     - Mutant 91 (every max shaper charged) was recorded as equivalent, but
       it charges every class of a port for one class's packet.
     - medium
     - The row names ``shapers_together``, which kills it.
     - ``make mutants`` (row 91)
   * - 20
     - No testcase checks the refetch order of a pool bank or which release
       lane leads on ``o_free`` after reset, and the unit notes do not state
       either.
     - low
     - The unit notes state both orders, and two testcases check them.
     - ``dv/unit/test_qm.py`` (``refetch_rotation``);
       ``dv/unit/test_egr.py`` (``release_lane_order``)
   * - 21
     - eqy cannot prove a mutant that changes only a reset value, because its
       engine starts both copies from any state, and its truncation proofs
       did not finish.
     - medium
     - A miter of both copies in SymbiYosys, from reset where the copies'
       registers need a relation.
     - ``make mutants`` (rows 5, 11, 20, 59, 65, 73, 74, 107)
   * - 22
     - No top-level test fills the pending queue, so the lossless limit of
       the decision rules, the drop of a diverted unicast packet and
       ``PENDING_FULL`` are unchecked at the top level.
     - medium
     - Three testcases fill it with lossy, lossless and guarded traffic.
     - ``dv/top/test_pending_full.py`` (4 and 16 ports)
   * - 23
     - A run that loses lossless multicast and diverted lossless unicast to
       ``DROP_PENDING_FULL`` credits neither cover point, because credit
       needed every lost copy to share one class.
     - low
     - Credit is given when the counts force it, after expected drops are
       subtracted.
     - ``dv/top/test_cover_credit.py``
   * - 24
     - Each 16-port error case spends four fifths of its run draining a hot
       port, the error tests compile two models of their own, and the
       16-port environment spends 3.5 ms of Python per simulated cycle.
     - medium
     - The error tests share the top models and offer the hot port about
       twice its rate, one loop drives and reads every port, and the long
       tests flush their end backlogs with every discard counted.
     - ``dv/top/test_errors.py``; ``dv/top/test_profiles.py``;
       ``dv/top/test_shaping.py``; ``make check`` (time in the README,
       Measured results)
   * - 25
     - ``make synth-units ... TN_SIZE=full`` ran at the small size, because
       the target passed its own size to the flow, so a full-size figure
       named with it could not be repeated.
     - low
     - The target passes ``TN_SIZE`` through, small by default.
     - ``make synth-units UNITS=tn_qm TN_SIZE=full`` and
       ``UNITS=tn_adm`` (full-size work folders)

Full-size redesign review
-------------------------

These faults were left by the closure above at full size, where four paths
missed the clock margin, the per-entry logic of three units set their size,
and two cases of the release path had no test. The fix of each was built
and reviewed against the same rules as the plan. Figures name the make
target that measured them.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 26
     - The address of a packet data bank drives ``addr_in`` of its 64
       ``fakeram7_256x256`` macros from one gate, so ``tn_buf`` fails setup
       at full size by 1,475 ps.
     - high
     - The bank request (bank, row, lane) is chosen a cycle before the RAM
       cycle, and ``tn_ram_sp`` registers its read and write requests once
       per group of at most eight macros, with the address multiplexer
       after the copies. The read latency seen by ``tn_egr`` is unchanged.
     - ``dv/unit/test_buf.py`` on the behavioral and the macro build;
       ``make synth SYNTH_UNITS=tn_buf`` (+580 ps)
   * - 27
     - The refetch choice of ``tn_qm`` runs from the written flags of the
       queues through the pick of each bank into the row enables of the
       pool RAM in one cycle, 103 cells, and fails setup by 994 ps.
     - high
     - Each bank's pick is registered and served by one of two read lanes,
       and the head slot is read in the next stage. One queue can be
       dequeued at most once every seven cycles, enough for 64-byte
       packets of one queue at the bus rate (one in eight cycles).
     - ``dv/unit/test_qm.py`` (``one_queue_rate``);
       ``make synth-units UNITS=tn_qm TN_SIZE=full`` (+764 ps)
   * - 28
     - The second admission lane is resolved from the registered pending
       count into ``out_admit`` in one cycle, 60 cells, +189 ps at full
       size, below the 300 ps margin.
     - medium
     - The limit compares are made a stage early for every way the two
       previous decisions can land on a queue, and the decision only picks
       the results. The pool room is registered and compared against
       constants, and the late copy counts select among the results.
     - ``dv/unit/test_adm.py``; the admission top-level tests at both ends;
       ``make synth-units UNITS=tn_adm TN_SIZE=full`` (+192 ps then, below
       the margin, followed up by item 41)
   * - 29
     - The write grant runs from the offer of ``tn_fl`` through the request
       of ``tn_ing``, the arbiter and the take of ``tn_ing`` back into
       ``tn_fl`` in one cycle, across three unit boundaries, with +28 ps
       before wires.
     - high
     - ``tn_ing`` requests from its own flops, ``tn_arb`` registers its
       grant, and ``tn_fl`` promises an allocation a cycle ahead, so no
       path crosses more than one boundary. The XOFF bound seen from the
       ports rises from 28 to 30 cycles.
     - ``dv/unit/test_arb.py``, ``test_fl.py`` (``promised_takes``),
       ``test_ing.py``; ``tn_arb`` and ``tn_fl`` proofs;
       ``dv/top/test_contention.py``, ``test_top.py``,
       ``test_admission.py``, ``test_headroom.py``
   * - 30
     - The connection check between units had no figures for ``tn_adm``
       and no timed path into or out of the 16 port modules of ``tn_ing``
       and ``tn_egr``, which were black boxes, so 53 connections were not
       checked.
     - medium
     - ``tn_ing`` and ``tn_egr`` are synthesized with their port modules,
       each mapped once. Every unit writes the arrival of its outputs, the
       required time of its inputs and the delay of every input to output
       path, and the check adds them along each path through the units.
       ``tn_ing_port`` takes its port number as an input, so that one
       module serves every port.
     - ``make synth`` (``syn/port_budget.py``)
   * - 31
     - Every one of the 272 token buckets of ``tn_sch`` adds its rate in
       every cycle, so the scheduler has 239,045 cells at full size.
     - medium
     - The buckets of one port are refilled per cycle by a sweep with
       shared adders, a charge is applied by one engine per port, and the
       deficits are charged per port. The specification gives the refill
       period, the burst floor and the accuracy bound.
     - ``dv/unit/test_sch.py`` (``bucket_exact`` and the shaper rates);
       ``dv/top/test_shaping.py``; ``make synth-units UNITS=tn_sch
       TN_SIZE=full`` (see the known issues for the budget)
   * - 32
     - Every (port, priority group) counter of ``tn_adm`` computes every
       threshold and check in every cycle, about 3,300 cells each, so the
       unit has 700,551 cells at full size.
     - medium
     - Egress thresholds are computed once per profile and cycle, the
       ingress profile select is one-hot per (port, group) and the doom
       threshold is chosen once per profile. The saturating count update
       is one function with unsigned inputs.
     - ``dv/unit/test_adm.py``; the admission top-level tests;
       ``make synth-units UNITS=tn_adm TN_SIZE=full`` (see the known
       issues for the budget)
   * - 33
     - The own logic of ``tn_qm`` is 366,099 cells at full size, most of it
       eight 128-way head reads and a head cache written from twelve lanes
       per queue, each lane compared against every queue.
     - medium
     - Two read lanes serve the registered bank picks, the head cache is
       written from six lanes, each lane is decoded once, each bank pick is
       one search, and a countdown per queue replaces the compare of its
       write sequence.
     - ``dv/unit/test_qm.py`` at both sizes; ``make synth-units
       UNITS=tn_qm TN_SIZE=full`` (own logic 179,555 cells, budget
       183,000)
   * - 34
     - Port 0 flushes a backlog of 9,216-byte packets while every port runs
       at line rate and two overloaded ports drop at admission. The long
       chains hold the release walkers, ``o_pkt_ready`` is low in 3,810 of
       8,000 cycles, and the other ports deliver 0.53 to 0.71 of the ideal
       switch at 16 ports.
     - high
     - Chains dropped at admission and chains of finished multicast packets
       have their own release queue and walkers and go first. Discarded
       chains take at least one in eight release steps, and a port holds at
       most two of them ahead of the walkers.
     - ``dv/top/test_flush_release.py`` (4 and 16 ports);
       ``dv/unit/test_egr.py`` (``flush_long_chains``)
   * - 35
     - The wait bound of a finished-copy record counts only cycles in which
       the release path has room, so admission's own chains can hold a
       record, and the next packet of its port, without a bound.
     - high
     - Discarded chains are reserved by release credits when they are
       discarded, and answer chains go to the admission queue, so a record
       waits at most ``NUM_PORTS`` - 1 cycles, counting every cycle. Row 60
       later counts only the cycles with room, which admission's own chains
       cannot withhold.
     - assertion ``a_fin_wait`` in every test; ``dv/unit/test_egr.py``
       (``record_rotation``); ``dv/top/test_finish_fair.py``
   * - 36
     - The specification gave no discard rate for a flush, so a flush of
       any speed passed its test.
     - medium
     - The specification states one packet in 16 cycles and one cell in 4,
       whichever is slower, with the load it assumes.
     - ``dv/top/test_flush.py`` (both terms, 4 and 16 ports)
   * - 37
     - The reference model floored the shaper burst at one packet plus 8
       cycles of tokens and bounded the shaped bytes without the refill
       period, after the sweep changed both in the specification.
     - low
     - The model takes the burst floor of 8 + ``NUM_PORTS`` cycles and the
       bound of the specification.
     - ``dv/model/test_model.py``; ``dv/top/test_shaping.py``;
       ``dv/top/test_corners.py``
   * - 38
     - ``make check`` needed at least 76 minutes on two cores, beyond the
       half hour that the requirements aim at, and six top-level tests ran at the
       small end only.
     - medium
     - Each top-level test keeps one or two 16-port runs in ``make test``,
       the other 16-port repeats and the full-length windows move to
       ``make measure``, and the six tests gained a 16-port run.
     - ``taskset -c 0,1 make check JOBS=2`` (time in the README)

Closing review
--------------

These faults were found while the build was closed, by new
top-level tests of the specification's cases, by the mutants and by a
reading of the last changes. Figures name the make target that measured them.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 39
     - The specification promised line rate at egress for packets of every
       size. A backlogged port sends one-beat packets once in 6.4 cycles,
       because each takes its own decision, head read and finished-copy
       record, while line rate for an 8-byte packet is one in 3.8. The
       requirements ask for line rate from 64 bytes.
     - medium
     - The specification states line rate for packets of at least 64 bytes
       and says that shorter packets are forwarded but can leave below it.
     - ``dv/top/test_top.py`` at 64 bytes (``make measure``);
       ``dv/top/test_spec_egress.py`` (``egress_short_packets``, an expected
       failure in the known issues)
   * - 40
     - Eight rules of the specification had no test that checks them: a
       multicast packet dropped by the ingress limit, the lane order of two
       admissions into the last free cell at the top level, the three-record
       limit and the 3 x ``NUM_PORTS`` hold-back of egress, the 7 cycles per
       cell of other chains ahead in release, ``o_rx_tready`` low no longer
       than the write grant latency, a flush held by ``i_tx_tready`` low, a
       metadata word held long before its packet, and a free and a charge to
       one ingress group in the same cycle.
     - medium
     - Each rule is checked against the reference model or the stated
       bound.
     - ``dv/top/test_spec_cases.py``; ``dv/top/test_spec_egress.py`` (both
       ends, ``free_and_charge`` at 16 ports in ``make measure``)
   * - 41
     - ``tn_adm`` took the copy count of lane 0's decision after its pool
       and pending checks had settled, so the count sat in series with the
       decision loop, and the descriptor pool's room and shift were
       computed beside the decision pipeline in one file of about 800
       lines.
     - medium
     - Lane 0's copies are counted from the masks before the checks settle
       and gated by them after, and the admit bits come from the masks. The
       pool's room and shift are in ``tn_adm_pool``, which counts the copies
       of the last decisions from its own slice registers.
     - ``dv/unit/test_adm.py`` at both ends; ``make synth-units
       UNITS=tn_adm TN_SIZE=full``
   * - 42
     - The copy count of a port mask was written in three ``tn_adm`` files,
       and an earlier sign slip came from such a count.
     - low
     - One unsigned ``tn_count_copies`` in ``tn_pkg`` serves them all.
     - ``dv/unit/test_adm.py``; ``dv/top/test_mcast.py``
   * - 43
     - The RAM wrappers wrote their flop model twice, once for the macro
       build and once for the generic build, so a fix to one could miss the
       other.
     - low
     - The flop model is written once and chosen by a local parameter.
     - ``dv/unit/test_ram.py`` (both builds, both latencies)
   * - 44
     - The data RAM, link stores and read data register of a ``tn_buf``
       bank were written inside ``tn_buf``, so the unit could not be split
       along a module boundary into partitions that lay out.
     - medium
     - Each bank is a ``tn_buf_bank`` instance.
     - ``dv/unit/test_buf.py`` (behavioral and macro builds, both sizes);
       ``make formal`` (``tn_buf_grant_n4``, ``tn_buf_grant_n16``)
   * - 45
     - Twelve mutant rows still counted although a redesign had removed or
       rewritten their lines, and two rows had been deleted from the table.
     - low
     - ``dv/mutants/draw_mutants.py --relocate`` follows every row to its
       line and retires the rows whose line is gone, the deleted rows are
       kept as retired, and sixteen rows were drawn for the units left
       short.
     - ``make mutants``
   * - 46
     - ``make check`` built every top-level model with VPI write access to
       every signal and ran its lint steps one after another.
     - low
     - Write access is given only to the signals the tests write (listed in
       the visibility files), and the lint steps run side by side.
     - ``taskset -c 0,1 make check JOBS=2`` (time in the README)
   * - 47
     - The ``tn_qm`` proof harness read the RAM wrapper's read data by a
       hierarchical name that moved when the flop model was written once,
       so every task of ``make formal-qm`` failed to elaborate, and nothing
       in ``make check`` reads that harness.
     - medium
     - The harness reads the new name.
     - ``make formal-qm``
   * - 48
     - ``make lint`` never built the RAM wrappers with ``TN_ASAP7``, so an
       array left undriven and unread in the macro build went unseen.
     - low
     - The array is waived with its reason in the macro build, and
       ``make lint`` runs Verilator and slang on the macro build at both
       ends.
     - ``make lint``
   * - 49
     - A ``tn_buf_bank`` took both 1,024-bit write lanes and picked one
       inside, so a bank partition had twice the data input pins it needs.
       Its ``o_overflow`` was combinational from the queue counts, so the
       path into the error register of tn_buf crossed the bank boundary
       twice.
     - low
     - tn_buf picks each bank's lane from its two lane data registers in
       the RAM cycle, as the bank did, so a bank has one data input and
       nothing is added to the area or the write latency. The bank
       registers its overflow, and ``o_error`` of tn_buf is the OR of those
       registers, which keeps the one-cycle error latency.
     - ``dv/unit/test_buf.py`` (behavioral and macro builds, both sizes);
       ``dv/top/test_errors.py`` (``err_buf_link``)
   * - 50
     - The error flag of tn_adm was an OR of the blocks' wrap bits taken
       after the counter adders, so the flag sat at the end of the longest
       counter paths.
     - low
     - Each block registers its own wrap bit and tn_adm ORs the registered
       bits, so the error bit rises one cycle later. The port checks still
       stop in the first cycle after a wrap.
     - ``dv/unit/test_adm.py`` (``test_count_error``, both sizes);
       ``dv/top/test_errors.py`` (``err_adm_count``)
   * - 51
     - The connection check between units could not run, because the port
       figures of tn_sch did not finish. Each input port with a delay gets
       a tag of its own in the timer, and finding a tag took longer the
       more there were, so one update of the 14,129 inputs of tn_sch took
       minutes and every search by bus repeated it.
     - medium
     - The report step loads the WC corner only and times the inputs in
       groups of at most 2,000 ports, each bus launched by a clock of its
       own. The figures agree line for line with the earlier method on
       every unit that had them.
     - ``make synth`` (``syn/port_budget.py`` passes, 102 connections
       timed)
   * - 52
     - The reference-count half of ``ERR_MCR`` was raised by no test,
       because the assertion on the same condition stopped the simulation
       one edge after the assertions were turned back on.
     - low
     - The error testcases keep the assertions off until the unit raises
       its error.
     - ``dv/top/test_errors.py`` (``err_mcr_ref``, both sizes)
   * - 53
     - Mutant rows left the table or changed their fault although the
       logic of their line was still in the design. Eleven retired rows
       (7, 15, 16, 19, 22, 55, 60, 66, 78, 86 and 91) had their line
       reworded or moved into another module, not removed. Row 44 was
       deleted while it was still open, and its fault went to row 91.
       Rows 27, 34, 40 and 41 were redrawn in place with a new fault under
       the same id, row 41 with ``minus_to_plus``, which is not an
       operator of ``dv/mutants/draw_mutants.py``.
     - medium
     - The eleven faults and the first faults of rows 34 and 41 came back
       as rows 108 to 120, each on the line that now does its job. The
       retired and redrawn rows keep their ids, and their notes say where
       each fault went or why its operator has nothing left to change.
     - ``make mutants`` (rows 108 to 120)
   * - 54
     - ``make mutants`` passed with rows marked open, which were neither
       killed nor proved, and its summary did not tell kills from proofs.
     - medium
     - Open rows, unknown values of the ci column, waivers without a
       reason and more than two waivers fail the run, and the last lines
       give the count of every outcome with the wall and CPU time.
     - ``make mutants``
   * - 55
     - A watchdog drain of 9,216-byte packets on one class cost the other
       classes of its port 2 to 4% of the ideal switch while every port ran
       129-byte packets at line rate (0.9675 of the ideal at 4 ports,
       0.9773 at 16). The scheduler chose the drained queue whenever it was
       eligible, every discard stopped the front of the port for 3.5 to 10
       cycles, and a discard without a release credit waited there.
     - high
     - A drained queue of a port that is not under flush is selected only
       while a release credit is free for it beyond the drained selections
       still waiting in egress (``o_rel_credit``), and, while the port holds
       a packet of another class, only once in 4,096 cycles. The rule and
       the drain rate with the other classes idle are in the specification
       under "Egress port flush".
     - ``dv/top/test_watchdog_isolation.py`` passes at both ends, every
       other class of the port at 0.9947 or more of the ideal switch over
       windows whose ends are spread over one turn of the classes;
       ``dv/unit/test_sch.py`` (``drain_isolation``, both sizes);
       ``dv/unit/test_egr.py`` (``flush_long_chains``, release credits)
   * - 57
     - The enable and chip-select copies of ``tn_ram_1r1w`` and
       ``tn_ram_sp`` had no reset, so a random row of a macro could be
       written or selected in the first cycle after power-up, against the
       rule that control state is reset.
     - medium
     - Both wrappers take ``i_rst_n`` and reset their write enable, read
       enable and chip-select copies and the forwarding valid bit. The
       address and data copies stay without reset. The one-row assertions
       of ``tn_ram_1r1w`` now start at reset.
     - ``make elab``; ``dv/unit/test_ram.py``; reset from X on the
       ``tn_top`` netlist (``make gate``), where all 368 enable pins of
       the 184 macros are known in every checked cycle
   * - 58
     - The ``tn_qm`` conservation proof was circular. sby turns an
       assertion of another task into an assumption of the same cycle, so
       every task but ``design`` assumed the count ``a_slots_conserved`` in
       the cycle it proved, and ``design`` proved the count from the groups
       of that cycle. ``shadow_members`` also stayed undecided.
     - medium
     - The tasks take the unit's assertions one cycle back
       (``assume_early off``), only ``design`` keeps the count, and
       ``shadow_free`` proves it. ``shadow_members`` names the slot at
       every place of each queue in a map of the shadow model instead of
       counting members over the slots.
     - ``make formal-qm`` (15 tasks pass, 2,236 CPU-s); a copy of the free
       list that loses a take fails ``shadow_free``, and a map without its
       append update fails ``shadow_members``
   * - 59
     - Continuous integration ran lint, elaboration, the tests and the
       proofs, but neither the coverage gate nor the mutants, so a change
       that lost coverage or let a mutant survive passed.
     - medium
     - ``make check`` runs the tests once with line and branch coverage,
       and lint, elaboration and the proofs in one chain and the whole
       mutant table in another beside them. An unhit counted cover point
       now fails the run.
     - ``.ci/run`` (times in the README)
   * - 60
     - Every port flushes two-copy shared packets while long dropped chains
       keep the release walkers busy. The answers with ``last`` set keep
       turning owed entries into queued chains, and the admission queue of
       ``tn_egr_rel`` overflows (``a_queue_room``) after 180 cycles at 4
       ports and 54 at 16, which would lose a chain of cells.
     - high
     - Updates are taken only while the admission queue, the answers owed,
       the picks not yet counted and the chains that ``i_rel`` may still
       bring fit in its 64 entries. ``o_rel_ready`` keeps admission's chains
       below that point, so room is withheld only while answer chains fill
       the queue past 28 and comes back as the walkers load them. The
       specification now bounds a record's wait at ``NUM_PORTS`` - 1 cycles
       with room.
     - ``dv/unit/test_egr_flood.py`` (``answer_flood``, both sizes, with
       chain order, room and record-wait checks); assertions ``a_queue_room``,
       ``a_room_withheld`` and ``a_fin_wait`` in every test
   * - 63
     - The stream ports of the top-level tests were driven by the
       testbench's own per-cycle source, and cocotbext-axi had been left out
       of ``dv/requirements.txt``, although the requirements name
       cocotbext-axi for the ports.
     - low
     - Every ingress port is driven by an AxiStreamSource of cocotbext-axi
       0.1.28 and the tready of every egress port by an AxiStreamSink, paced
       through their ``pause``. A source consults its pause only while no
       beat is waiting, so a presented beat is never withdrawn. The monitor
       of row 24 still reads every bus once per cycle, so each sink is given
       one 64-bit lane and no tkeep or tuser. A source applies a pause at the
       edge that charges the credit or the next one, a sink one edge later,
       and every beat taken is charged, so line-rate pacing offers the same
       load. The simulators of the ``dv/top`` tests of ``make test`` spend
       about 27% more CPU time at both sizes, 571 and 603 CPU-seconds in
       two runs against 446 and 475 at 4 ports, and 727 and 834 against 594
       and 629 at 16 ports, on a shared machine.
     - ``make test``, every ``dv/top`` test at both sizes (108 passed, the
       three expected failures unchanged). The offered bytes of the
       random mix of ``dv/top/test_top.py`` are unchanged at 4 ports and
       16 fewer of 920,496 at 16 ports, where the window edges fall
       differently.
   * - 64
     - A flood of answers with ``last`` set keeps the admission queue of
       ``tn_egr_rel`` past its room limit while the release walkers hold long
       chains. Room for updates is then withheld from every port at once,
       and the specification gave no limit on how long, so a port holding a
       record could wait without bound. ``answer_flood`` saw 24 cycles in a
       row, and chains of 72 cells kept room withheld for over 500 cycles.
     - medium
     - The specification bounds a run without room at 7,867 + 576 x
       ``NUM_PORTS`` cycles and a record's wait, counted in every cycle, at
       ``NUM_PORTS`` x (7,868 + 576 x ``NUM_PORTS``) - 1. Both follow from
       the walkers that must finish four chains, the discarded chains that
       the release credits allow, and one free in every 4 cycles. A deeper
       queue would not shorten a run, so the queue is unchanged, and the
       specification states that a port holding records can fall below line
       rate while room is withheld.
     - assertion ``a_withheld_run`` in every test;
       ``dv/unit/test_egr_flood.py`` (``answer_flood``, both sizes, withheld
       runs and every record's wait in every cycle); ``dv/unit/test_egr.py``
       (``record_rotation``)

Layout review
-------------

These faults were found while the partitions were laid out with
``make pnr``. Figures name the make target that measured them.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 56
     - The first pass of detailed route on ``tn_egr_rel`` had 4,228
       violations at 30% after 50 minutes and was stopped. Its admission
       queue was one array of 64 chains written at four positions that
       depend on the arrivals and read at two, so every entry had a
       four-way write multiplexer and fed two 64-way read multiplexers. A
       global route of its placement found the most used tenth of the block
       almost wholly over the queue's flops, write decode and
       multiplexers.
     - medium
     - The queue is stored as four banks of 16, one per arrival, with entry
       *i* in bank *i* mod 4. Only the four arrivals are steered to the
       banks, each bank has one write and one read per cycle, and the order
       and limits are those of the single FIFO. Synthesis in
       ``make pnr PARTITIONS=tn_egr_rel`` gives 26,995 cells in place of
       39,097.
     - ``dv/unit/test_egr.py`` (``admission_order``, both sizes);
       ``make pnr PARTITIONS=tn_egr_rel`` (routed, no violation, +864 ps
       setup slack at WC and +50 ps hold slack at BC)
   * - 61
     - Detailed route of ``tn_egr_port`` left 8,542 and 8,287 violations
       after its first pass, mostly M2 end-of-line keep-out. The send path
       chose one beat from the whole of the five 1,024-bit cell slots, so
       7,044 of the partition's 22,220 gates were its multiplexer, placed
       among the 5,120 cell flops across the whole core, and its nets took
       42% of the global-route wiring on M2 and M3.
     - high
     - Each slot moves down one beat when its beat is loaded into the
       output register, and the send multiplexer reads beat 0 of the five
       slots (512 gates). Throughput and every latency are unchanged.
     - ``dv/unit/test_egr.py`` (both sizes); ``dv/top/test_egress_gap.py``,
       ``dv/top/test_spec_egress.py``, ``dv/top/test_flush.py`` and
       ``dv/top/test_top.py`` (both sizes); ``make pnr
       PARTITIONS=tn_egr_port`` (routed with no violation, +1,092 ps
       setup at WC, +47 ps hold at BC)
   * - 62
     - At 16 ports ``watchdog_isolation_single_window`` measured classes 1
       and 3 of the stormed port at 0.9796 and 0.9823 of the ideal switch.
       A trace of port 0 showed 22 and 28 cycles without a beat between the
       packets on either side of each discard, against one. The drained
       context waited behind the packet being sent, read three cells it
       would never send and, being older, kept the packet behind it from
       reading. At the send pointer it then dropped its held cells one per
       cycle, waited for its reads in flight and handed over its record (6
       and 11 cycles). Only then could the packet behind it read its two
       cells, behind the discarded reads that still held the tags, and its
       second read waited 13 cycles for a grant.
     - medium
     - A context whose queue is drained before it starts is doomed. It
       reads nothing, and the contexts behind it read past it. Right behind
       a packet being sent it is discarded ahead of the send pointer, at
       that packet's last beat or as soon as another packet waits behind
       it, with its record written straight into the record register. A
       fourth context holds it until the send pointer steps over it. The
       watchdog rule of the specification (Egress port flush) now discards
       a packet that was doomed even if the drain ends before it reaches
       the front.
     - ``dv/unit/test_egr.py`` (``discard_between_packets``, both sizes);
       ``dv/top/test_watchdog_isolation.py`` (both cases, both sizes)
   * - 65
     - Detailed route of ``tn_adm_ing`` failed twice at the small size
       (11,545 violations at 80% of the first pass at 40% utilization, 13,494
       at half of the second pass at 30%), and at full size ``tn_adm`` had
       624,316 cells against its budget of 350,000, of which 308,336 were
       the sixteen ``tn_adm_ing_port`` blocks. Every (port, priority group)
       built nine profile fields, 120 bits at full size, as an and-or over all eight
       profiles, and the eight profiles were wired to every port block
       (4,630 AO22 and 2,237 AO221 cells at the small size).
     - high
     - Each (port, priority group) holds the profile fields that change only
       at a commit, and its one-hot profile index, in flops beside its
       counters. A sweep in ``tn_adm_ing`` reads the index and the profile of
       one pair per cycle in the same cycle and broadcasts them as one
       registered record to the port blocks. Only the XOFF threshold and the
       lossy doom threshold, which follow the free count, are still selected
       per pair every cycle. A commit reaches the ingress accounting, XOFF
       and doom of every pair at most ``NUM_PORTS * NUM_CLASSES + 1`` cycles
       after the decisions, as the specification now states (Configuration
       changes). At the small size synthesis gives 31,880 cells with 2,531
       AO22 and AO221 cells, against 34,924 and 6,863.
     - ``dv/unit/test_adm.py`` (``test_commit_bound``,
       ``test_commit_collision``, both sizes); ``make pnr
       PARTITIONS=tn_adm_ing``; ``make synth-units UNITS=tn_adm
       TN_SIZE=full``

Scheduler and egress review
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 66
     - One egress port, a group-1 queue fed with 64-byte packets from two
       ports and a group-0 queue from a third, every class paused for 400
       cycles and then released. The port sends H L H L while the H queue
       holds more than 30 cells, and four 1,000-byte packets in each of a
       group-7 and a group-0 queue leave as H L H H H L L L. The top group
       is taken from the queues whose head is ready, and the head of the H
       queue is refetched for several cycles after every dequeue.
     - high
     - The tier and the top group are taken from the queues that may be
       served, and the port waits while none of that group is eligible
       (specification, Scheduling).
     - ``dv/top/test_priority_rate.py`` (``priority_backlog_ready``,
       ``priority_backlog_random``, ``priority_release``, both sizes);
       ``dv/unit/test_sch.py`` (``pause_release_priority``,
       ``pause_release_order``); ``dv/unit/test_sch_order.py``
       (``top_group_refetch``)
   * - 67
     - Backlogged queues of one group with seven quanta of 391 and one of
       6,256, 1,518-byte packets: the worst share over 256 KB windows is
       0.0211, and quanta of 4,000 and 64,000 give 0.0269 and 0.0365. In
       round-based DWRR the queues of the lowest weight turn positive in
       the same rounds and send their long packets one after another, and a
       large quantum sends alone for most of a round.
     - medium
     - DWRR selects by the largest deficit (row 72) and credits
       a group whenever its deficits add up to less than zero, so credit
       follows the bytes the group sends. Quanta are limited to 64 to 4,096
       bytes (specification, Scheduling).
     - ``dv/unit/test_sch.py`` (``dwrr_shares`` and the six other share
       cases, both sizes); ``dv/unit/test_sch_order.py``
       (``dwrr_lone_heavy``); ``dv/model/test_model.py``
   * - 68
     - A queue under a maximum shaper alone in its group with a quantum of
       64 and 1,518-byte packets, and two queues of quanta 64 and 1,024
       under a port shaper at 50%. A shaped queue may be served for a cycle
       or two per packet and is a credit member only then, so it takes
       about one credit per packet, its debt grows until the deficit
       saturates, and the pair shares its port with an error of 0.126.
     - high
     - A queue that waits for a shaper stays a credit member (specification,
       Scheduling).
     - ``dv/unit/test_sch_order.py`` (``shaped_small_quanta``, both sizes)
   * - 69
     - 16 ports, 100 packets of 129 bytes queued per port behind pause, then
       errored 9,216-byte packets from every ingress port for release to
       free. Ten ports send 6.84 to 6.87 wire bytes per cycle against a line
       rate of 7.35 while six keep the bus rate. The start hold stops the
       unstarted reads of every port whenever the free skid holds four
       entries, with no hysteresis.
     - high
     - Each port keeps a read pace. From four skid entries until the skid is
       empty only ports ahead of two cells in 19 cycles are held, and only
       from the first read of a packet not yet begun. Every port is held
       from 10 entries. The pace is judged from reads alone (README, known
       issue 15).
     - ``dv/unit/test_egr.py`` (``release_line_rate``, ``release_share``);
       ``dv/top/test_priority_rate.py`` (``rate_release_ready``,
       ``rate_release_mac``, both sizes)
   * - 70
     - The layout table times setup at WC and hold at BC only, the gate of
       ``make pnr`` checks only those two, and several partitions hold by 5
       to 9 ps at BC with no hold uncertainty.
     - medium
     - Every routed run reports setup and hold at both corners to a tenth
       of a picosecond and fails on any negative slack. Hold is timed with
       a clock uncertainty of 10 ps and repaired to 15 ps beyond it.
     - ``dv/unit/test_pnr_table.py`` (report cases of a negative slack at
       each corner, a -0.0 slack, router violations, unrouted nets and a
       missing report or figure); ``make pnr PARTITIONS=<partition>``
       (``syn/README``, Routed partitions)
   * - 71
     - Eight classes of a port in one group with quantum 1,024 and
       1,518-byte packets, seven of them under maximum shapers at 1% of line
       rate. The shaped queues stay credit members and climb towards the
       cap, so the unshaped queue falls to about minus seven caps before the
       sum turns negative, and its 19-bit deficit clips at -262,144
       (``a_deficit_range``).
     - medium
     - The deficit width follows from the cap, the width of the quantum
       field and the largest packet: 21 bits at eight classes and 20 at
       four. Every request is asserted to name an eligible queue.
     - ``dv/unit/test_sch_order.py`` (``shaped_members_debt``, both sizes;
       fails at 16 ports with the 19-bit deficit)
   * - 72
     - One port, every class in one group, quantum 4,096 for class 1 and
       256 for the others, 64-byte packets from one ingress port per class
       at the bus rate. Class 1 never sends two packets in a row and takes
       0.500 of the bytes against 0.842 at 4 ports and 0.696 at 16. The
       largest deficit was taken among the eligible queues only, so while
       class 1 refetched its next descriptor every credit of the port went
       to a queue of a smaller deficit, however deep its debt.
     - high
     - Unless an eligible queue of the group that is not in debt has no
       selection outstanding, the largest deficit is taken over the queues
       of the group that may be served, and the port waits while that queue
       is not eligible. Between equal deficits the turn rotates among the
       eligible ones.
     - ``dv/top/test_dwrr_bus.py`` (``dwrr_bus_64``, both sizes; fails on
       the old choice)
   * - 73
     - ``i_rst_n`` low for one cycle while ``tn_qm`` returns a dequeued
       descriptor. ``charge_r`` of ``tn_sch`` had no reset, so the
       descriptor stayed valid across the reset and decremented the flight
       counters that the reset had just cleared. They wrapped to 3, and the
       charged queue under a maximum shaper and every queue of a port under
       a port shaper then waited for a charge that never came.
     - high
     - ``charge_r`` is reset. A charge is asserted to find its queue and
       port in flight (``a_charge_in_flight``).
     - ``dv/top/test_reset.py`` (``reset_one_cycle_charge``, both sizes)
