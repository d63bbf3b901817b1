# Tenino-TM

Tenino-TM is a 16-port, 400 Gb/s shared-buffer traffic manager for a
16 x 25GbE switch chip, written in SystemVerilog for one 425 MHz clock on
ASAP7. Packets arrive on 64-bit AXI4-Stream ports with a metadata word from
the forwarding pipeline, are packed into 128-byte cells and written once into
an eight-bank 4 MiB buffer. A packet is admitted or dropped as a whole after
its last cell is written. Each copy is checked against its queue's dynamic
threshold over the free shared pool, beside per (port, priority group)
minimums and headroom and a descriptor budget. A multicast packet is
replicated into one descriptor per admitted copy, every copy pointing at the
same stored cells. Admitted copies wait in 128 linked-list queues, are chosen
by per-port schedulers with token-bucket shapers, strict priority and DWRR,
read back and sent on 64-bit AXI4-Stream egress ports with an ECN mark bit.

```
 rx AXI-S x16 --> tn_ing (cellizers) --requests--> tn_arb (2 grants/cycle)
 metadata x16 -->   |                                 |
                    | end-of-packet descriptors       v
                    v                         tn_fl (2 allocations/cycle)
    o_xoff <-- tn_adm (admission) <-- group masks --+      |
                |        | multicast, diverted      |      v
       unicast  |        v                          |  tn_buf (8 data banks,
                |     tn_mcr (group table, pending queue,  link RAM, reads)
                |      replicator, reference counts)        ^
                v        | copies (2/cycle)                 | 2 reads/cycle
             tn_qm (4 enqueues, 2 dequeues) <--+            |
                |   ^                          |            |
    descriptors v   | dequeues                 |            |
             tn_sch (shapers, SP + DWRR) ---> tn_egr (reassembly, frees,
                ^   ^                           reference updates, release,
   i_pause -----+   tn_wd (PFC watchdog)        flush) --> tx AXI-S x16
 APB4 --> tn_csr (profiles, shadow and commit, counters, interrupts) --> o_irq
```

## Features in this build

- 4 to 16 ports, 4,096 to 32,768 cells, 4 or 8 classes, 256 to 4,096 groups
  (parameters of `tn_top`; the defaults are the largest).
- Two cell writes and two cell reads per cycle in eight banks, free lists with
  two allocations and two frees per cycle, writes steered away from banks
  being read.
- The cyclic-priority write arbiter of "Multicast Packet Switching:
  Scheduling, Contention Resolution, Modeling, and Architecture" (1992
  thesis), Chapter 3, Section 3.2, with a proven grant bound.
- Admission of two packets per cycle, copy by copy: ingress accounting per
  (port, priority group) with minimum, shared and headroom parts; per-queue
  cell and descriptor thresholds with alpha per color; ECN marking per copy;
  XOFF with hysteresis held until headroom drains; doom of packets still
  arriving. Eight ingress profiles selected per (port, priority group) and
  eight egress profiles selected per queue.
- Multicast after the thesis's weak-sense call splitting: a group table of
  port masks with atomic rewrites, a 1,024-entry pending queue with entries
  reserved for lossless groups, two copies per cycle, reference counts per
  packet, and unicast diverted behind pending multicast of its port and class
  so that order is kept.
- 128 queues in a banked descriptor pool, four enqueue lanes and two dequeues
  per cycle. Per-port scheduling with minimum and maximum token buckets per
  queue and a port shaper, minimum rates first, then strict priority between
  groups and DWRR by bytes; pause with at most two packets started after it.
- PFC watchdog per (port, class) with a prescaled timer, drop or forward
  action, recovery time, counter and interrupts.
- Egress with two reads in flight per packet and no gap inside a packet,
  inline frees, shared copies that only update their reference count, a
  multi-chain release engine and port flush.
- APB4 registers with shadow configuration applied by a commit, the group
  table behind a staging register and commands, saturating drop, mark and
  watermark counters, eight interrupt sources, and the C header
  `sw/tn_regs.h`.

The specification is `doc/interface.rst` (ports, admission, multicast,
scheduling, shaping, watchdog and registers); the internal interfaces are in
`doc/microarchitecture.rst` and the unit notes in `doc/units/`. The design
review record is `doc/design_review.rst`.

## Building and testing

The test command, which continuous integration runs through `.ci/run`, is:

```
make check
```

It runs `lint` (Verilator `-Wall` and slang at both parameter ends, and a
compile check of the C header), `test` (cocotb unit and top-level tests on
Verilator through pytest), `elab` (Yosys reads the whole design at both ends
and fails on latches, loops, undriven or multiply driven nets), `formal`
(SymbiYosys proofs) and `mutants` (the drawn one-line faults of
`dv/mutants/mutants.tsv`, each run against the testcase that kills it).
Python packages are listed in `dv/requirements.txt`. `make synth`,
`make synth-units` and `make pnr` run the OpenROAD flow on ASAP7 and need
`FLOW_HOME`; they are outside `make check` (see `syn/README`).

## Measured results

Each figure below names the test that measured it: tests under `dv/` run in
`make test`, proofs in `make formal`, mutants in `make mutants`. The figures
are from one run of the whole suite on the final design, before the last
change to `tn_qm` (its held counts, a timing fix), after which the `tn_qm`
unit test, the smoke tests, mutant rows 19 and 20 and the lint and
elaboration checks were run again.

Uniform unicast at 25GbE line rate on every port (20 bytes of preamble and
gap per packet), uniform destinations, 20,000-cycle window after a
2,000-cycle warm-up. The ratio is the window's delivered bytes over those of
an ideal output-queued switch fed the same arrivals; the target is at least
0.995. Every offered byte left after the drain in every run
(`dv/top/test_top.py`, `test_uniform_small` and `test_uniform_full`).

| packet size (bytes) | 4 ports, 4,096 cells | 16 ports, 32,768 cells |
|---|---|---|
| 64 | 0.9997 | 1.0000 |
| 65 | 1.0000 | 0.9999 |
| 128 | 1.0000 | 1.0001 |
| 129 | 1.0000 | 1.0000 |
| 256 | 0.9998 | 1.0001 |
| 1,518 | 0.9997 | 0.9999 |
| 9,216 | 1.0001 | 0.9996 |
| random mix | 1.0000 | 0.9991 |

| measurement | target | result | test |
|---|---|---|---|
| four ports incast onto one, lossy and lossless classes, 16 ports | other ports at least 99% of offered, lossless loses nothing | passes; the test requires at least 0.99 of the ideal switch on every other port and no lossless drop | `dv/top/test_admission.py`, `test_hot_spot_incast` |
| 16-port lossy overload, 1,518-byte frames, 80% to port 0 | other ports at least 99% of offered | passes at both parameter ends; the test requires 0.99 of offered on every other port | `dv/top/test_overload.py`, `test_lossy_overload` |
| multicast mixed with unicast, Bernoulli arrivals, copy sets per output, constant fanout, broadcast | every admitted copy leaves once, in order per flow, counters as the model | passes at both parameter ends | `dv/top/test_mcast.py`, `mcast_random` |
| lossless headroom, 129-byte frames at line rate | no drop at the formula | no drop at 351 cells; at most 342 used, so 350 does not drop either (see known issues) | `dv/top/test_headroom.py` |
| DWRR byte shares, backlogged queues, weights up to 1:16 across eight queues, 64 to 1,518 bytes, every 256 KB window | error at most 0.02 | worst error 0.0152; 0.0139 inside a 50% port shaper | `dv/unit/test_sch.py` |
| maximum and port shaper rates, 1% to 100% of line rate | error at most 1% | below 0.01% | `dv/unit/test_sch.py`; `dv/top/test_shaping.py` |
| minimum rate of a low-priority queue under a saturating high-priority queue | error at most 1% | 5.0000 Gb/s for 5 Gb/s configured | `dv/top/test_shaping.py`, `min_guarantee` |
| watchdog storm entry and restore | inside the window the specification gives | entry at 1,998 cycles (window 1,903 to 2,004), restore at 478 (403 to 504) | `dv/top/test_watchdog.py` |
| XOFF after the counter update | at most 8 cycles | 1 cycle (static or descriptor threshold), 3 cycles (alpha threshold) | `dv/unit/test_adm.py`, `test_xoff_latency_alpha` and `test_xoff_hysteresis` |
| packets of a class that start after its pause | at most 2 | at most 2 at every offset of a 64-byte stream | `dv/unit/test_sch.py`, `dv/top/test_admission.py` (`test_pause_offsets`) |
| egress gap, every port reading one bank | no gap inside a packet | no gap; longest read-grant wait 15 cycles | `dv/unit/test_egr.py`, `same_bank_reads`; `dv/top/test_egress_gap.py` |
| flush of one port with a full backlog while the others run at line rate | other ports at least 99% of offered | at least 0.998 (4 ports) and 0.996 (16 ports) of the ideal switch; 1.95 and 1.13 cells discarded per cycle | `dv/top/test_flush.py` |
| release of dropped chains | near two frees per cycle | 1.88 frees per cycle | `dv/unit/test_egr.py`, `release_rate` |
| replication | two copies per cycle | 6,400 broadcast copies in 3,205 cycles | `dv/unit/test_mcr.py` |
| initialization sweep | at most NUM_CELLS/8 + 64 cycles | 2,053 cycles at 32,768 cells (bound 4,160), 261 at 4,096 (bound 576) | `dv/top/test_reset.py` |
| write grant bound (16 requesters, 2 grants) | stated bound | 8 cycles, proven unbounded by induction | `make formal`, `tn_arb_n16` |
| read grant bound, data and link-only reads | stated bound | `NUM_PORTS` cycles for data, one cycle for link-only reads, proven at 4 and 16 ports | `make formal`, `tn_buf_grant_n4`, `tn_buf_grant_n16` |
| link and skip write queues of `tn_buf` | no overflow | at most 16 and 32 entries, proven by induction | `make formal`, `tn_buf_link_n4`, `tn_buf_link_n16` |
| no cell allocated twice | proof | proven by induction at 64 cells | `make formal`, `tn_fl` |
| reference counts never underflow, count plus finished copies equals admitted copies | proof | bounded proof, 16 cycles from reset | `make formal`, `tn_mcr_ref` |

The whole suite (`make test`, 182 tests) passed in 34 minutes on eight
shared cores, using 6,770 CPU-seconds. `make formal` (8 proofs) used 465
CPU-seconds.

Mutants (`make mutants`, table `dv/mutants/mutants.tsv`): of the 35 drawn
one-line faults, 30 are killed by the named testcases of their unit tests, 3
are proved equivalent with eqy (rows 1, 20 and 26), and 2 are waived as
equivalent with the reason written in the table (rows 5 and 11). Each row
names the cocotb testcase that kills it, so a mutant runs that testcase
only. Row 20 (a reset value that is never seen) is proved with one eqy
partition per net and the pdr engine in 7 to 12 minutes.

Synthesis (`make synth-units`, each unit alone at the small end of the
parameters, ASAP7 slow corner, 2,353 ps clock, ideal clock, no wires, ports
at 20% of the period; the full table is in `syn/README`):

| unit | cells | flops | worst setup slack (ps) |
|---|---|---|---|
| tn_ing | 75,994 | 15,560 | +884 |
| tn_arb | 125 | 4 | +1,075 |
| tn_fl | 9,541 | 1,122 | +928 |
| tn_buf | 246,128 | 25,475 | +906 |
| tn_adm | 100,615 | 5,579 | +132 |
| tn_mcr | 131,262 | 23,348 | +1,214 |
| tn_qm | 147,436 | 17,465 | +1,091 |
| tn_sch | 26,984 | 1,902 | +378 |
| tn_wd | 4,371 | 592 | +1,387 |
| tn_egr | 164,216 | 26,277 | +1,046 |
| tn_csr | 53,512 | 9,332 | +1,311 |

## Known issues

One list holds unbuilt features, missed targets, failing tests and
weaknesses found by review, by the tests' authors or by reasoning.

Unbuilt or not run:

1. `make coverage` does not exist yet, so line, branch and cover-point
   coverage are unmeasured.
2. Full-size synthesis (`make synth`) has not finished. A hierarchical run of
   the previous release was still mapping units with abc after 2 hours 45
   minutes (abc took about 100 minutes on `tn_adm` alone) and was stopped.
   The timing figures of this release come from `make synth-units`, one unit
   at a time at the small size, before wires. `tn_adm` (+132 ps, a profile
   select with about 270 loads) and `tn_sch` (+378 ps) are close enough that
   wire delay is likely to make them fail.
3. `make pnr` has not been run past the floorplan of `tn_fl`. The
   unit-by-unit partition is planned in `syn/README`, but six units are above
   50,000 cells at the small size and must be split first, `tn_buf` has no
   per-bank module and the four `tn_ing_port` instances differ by a
   parameter, so neither can be laid out once and placed several times, and
   the top assembly is not set up. Wire delay, hold and routing are
   unchecked, and the gate-level test from X in Icarus has not been run.
4. No unit drives the error inputs of `tn_csr` (`i_error` is tied to zero),
   so `ERROR_STATUS` and the `ERROR` interrupt are never set.
5. The `PENDING_FULL` interrupt and counter saturation are tested in the
   register block's unit test only. A saturating 32-bit counter is out of
   reach of a top-level run.

Missed targets and failing checks:

6. The headroom formula is not tight. With a line-rate partner sending
   129-byte frames, a lossless group used at most 342 cells of the formula's
   351, so a headroom of 350 cells (one below the formula) drops nothing, and
   the first drops appear at 339 (`dv/top/test_headroom.py`). The formula is
   safe but about 9 cells generous, and the design review's claim that one
   cell less may drop does not hold.
7. `make check` is not shown to fit in 60 minutes on two cores. It was not
   run on a two-core machine; its parts used about 6,800 CPU-seconds for
   `make test`, 2,700 for `make mutants` and 470 for `make formal` on a
   shared eight-core machine, about 83 minutes of two-core time. The
   mutants now run only their killing testcases, the proofs run in parallel
   and beside the tests, but the top-level tests at 16 ports dominate.

Weaknesses:

8. The release engine has no reserved free slot. It takes the free slots
   that inline frees of sent cells leave, which are none while the ports
   together read two cells in every cycle. At line rate there is room, and a
   flush of a full port leaves the other ports at 0.996 of the ideal switch
   or better (`dv/top/test_flush.py`), but a sustained bus-rate read load
   would stall release and, through `o_pkt_ready`, admission on every port.
9. Finished-copy records in egress (discard events, chains and reference
   updates) are taken from the lowest and highest waiting port first, so a
   port in the middle can wait, and a port whose record waits holds back the
   start of its next packet.
10. The reference-count check of `tn_mcr` (`make formal`, `tn_mcr_ref`) is
    bounded at 16 cycles from reset; an unbounded proof did not finish in 20
    minutes. The same properties run as assertions in every simulation.
11. The link and skip write-queue bounds of `tn_buf` are proven over an
    abstract ingress model that counts ports, not over the real cellizers.
12. The RAM wrappers' macros are assumed to return the old word when a word
    is read and written in one cycle (free-list prefetch, reference counts,
    group table), as the project's macro models do, and the fakeregfile
    write mask is assumed active high. The Liberty files do not say.
13. A double free or double allocation is caught only in simulation, by the
    ownership checker bound into every test that contains `tn_fl`; the
    hardware does not detect it.
14. A queue or port with a shaper on can be selected at most once every
    four cycles, which is above line rate for 64-byte packets but leaves no
    margin at the bus rate. Shaper accuracy assumes a burst of at least one
    maximum packet plus eight cycles of tokens, as the specification says.
15. The descriptor free list of `tn_qm` is one list striped over four RAMs
    rather than banked with the pool, and a head refetch has no read bypass,
    so one queue can be dequeued at most once every five cycles.
16. The XOFF bound seen from the ports (12 cycles after the beat that
    completes the crossing cell) assumes the cell's write is granted at once;
    with many ports contending for the write arbiter it was tested only with
    one packet in flight.
17. The specification gives no bound on the time from a shared packet's last
    copy to the release of its cells, so the multicast tests allow 4,000
    cycles. The group-rewrite test times each packet from the acceptance of
    its last beat and assumes its decision follows within 200 cycles, which
    holds without a flush, a `tn_qm` stall or release back-pressure in that
    window. Under congestion the multicast tests check marks and drops by
    per-queue accounting rather than packet by packet.
18. `test_lossless_incast_129` uses a partner that waits for each frame to
    finish, so it sends below line rate and its no-drop result is weaker than
    the headroom test's. The default-alpha incast runs at the small size only.
19. The top-level scoreboard identifies frames shorter than 7 bytes by
    content and order.
20. `tn_adm.sv` holds about 850 lines, above the 600-line guide for one
    file.
