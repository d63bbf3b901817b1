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
  being read. Write requests come from flops, the arbiter registers its
  grants, and the free lists promise their allocations a cycle ahead, so no
  path of the write grant crosses more than one unit boundary.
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
  queue and a port shaper, refilled by a sweep of one port per cycle,
  minimum rates first, then strict priority between groups and DWRR by
  bytes; pause with at most two packets started after it.
- PFC watchdog per (port, class) with a prescaled timer, drop or forward
  action, recovery time, counter and interrupts.
- Egress with two reads in flight per packet and no gap inside a packet,
  inline frees, shared copies that only update their reference count, a
  multi-chain release engine with a reserved free slot in every four cycles,
  finished copies served two per cycle in rotating priority, and port flush
  at a stated discard rate. Chains dropped at admission are released on
  walkers of their own ahead of flushed chains, so a flush never stalls
  admission on another port.
- Detected errors in six units (accounting counts, free lists, link queues,
  descriptor lists, pending queue and reference counts, returns with no
  owner) reported in a sticky `ERROR_STATUS` with an interrupt.
- RAM wrappers that never depend on the word read in the cycle it is
  written, with simulation models that return a poison word if it happens.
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
compile check of the C header), then `elab` (Yosys reads the whole design at
both ends and fails on latches, loops, undriven or multiply driven nets),
`test` and `formal` side by side. `test` runs the cocotb unit and top-level
tests on Verilator through pytest, longest first, and `formal` runs the
SymbiYosys proofs. Python packages are listed in `dv/requirements.txt`, and
`.ci/run` installs them and ccache.

Outside `make check`, each with the reason it was left out:

| target | what it runs | why it is outside `make check` |
|---|---|---|
| `make coverage` | the tests of `make test` with line and branch coverage (and toggle coverage with `COVERAGE_TOGGLE=1`), the per-unit report of `dv/coverage/report.py` and the top-level cover points of `dv/top/cover_points.py` | about 5 CPU-minutes of model builds beyond `make test`, taken out with the mutants so that `make check` fits in 60 minutes on two cores |
| `make mutants` | each one-line fault of `dv/mutants/mutants.tsv` against the testcase that kills it, and the equivalence proofs of the rows proved equivalent | about 34 CPU-minutes |
| `make measure` | the fixed-size uniform sweeps at 4 and 16 ports and the random mix over the full 20,000-cycle window (`make test` runs the mix over 8,000 cycles at both ends); `max_shaper_rates`, `min_guarantee` and `shaper_commit` of `dv/top/test_shaping.py` at full length (`make test` runs them at 0.4 of it); the 16-port repeats of testcases that `make test` runs at 4 ports (`test_exact_admission`, `bus_rate_permutation`, five of the six error bits, five multicast cases, two pending-queue cases, `reset_restores_everything`) and five `tn_sch` shaper measurements at 16 ports | measurement-length runs and 16-port repeats, so that `make check` fits in 60 minutes on two cores |
| `make formal-qm` | the `tn_qm` conservation proof | it does not finish (see the known issues) |
| `make synth` | each unit mapped on its own at full size and timed at the slow corner, with the area breakdown and the connection check (`syn/README`) | flow run |
| `make synth-units` | the same at the small size, or at full size with `TN_SIZE=full` | flow run |
| `make pnr` | the layout partitions at the small size through detailed route, with the table of `syn/pnr_table.py` | flow run |
| `make gate` | unit tests of the `tn_sch` and `tn_egr_port` netlists in Icarus Verilog, started from X | flow run |

The flow targets need `FLOW_HOME` to name the flow folder of
OpenROAD-flow-scripts.

## Measured results

Each figure below names the make target and the test that measured it.
Unless a row says otherwise, the figures were measured by the tests named,
at both parameter ends, in the last run of `make check` (see the end of this
section), in which every test of `make test` passed apart from the expected
failure listed in the known issues.

Uniform unicast at 25GbE line rate on every port (20 bytes of preamble and
gap per packet), uniform destinations, 20,000-cycle window after a
2,000-cycle warm-up. The ratio is the window's delivered bytes over those of
an ideal output-queued switch fed the same arrivals, and the target is at
least 0.995. Every offered byte left after the drain in every run
(`dv/top/test_top.py`). The fixed sizes and the 20,000-cycle mix are run by
`make measure`, which was not run on this build, so the fixed sizes below
are those of an earlier build, before the changes to `tn_sch`, `tn_adm`, the
write grant and the RAM wrappers. `make test` runs the random mix over an
8,000-cycle window at both ends, and on this build it gave 0.9994 at 4 ports
and 0.9986 at 16 ports.

| packet size (bytes) | 4 ports, 4,096 cells (`make measure`, earlier build) | 16 ports, 32,768 cells (`make measure`, earlier build) |
|---|---|---|
| 64 | 0.9997 | 1.0000 |
| 65 | 1.0000 | 0.9999 |
| 128 | 1.0000 | 1.0001 |
| 129 | 1.0000 | 1.0000 |
| 256 | 0.9998 | 1.0001 |
| 1,518 | 0.9997 | 0.9999 |
| 9,216 | 1.0001 | 0.9996 |
| random mix, 8,000-cycle window (this build) | 0.9994 (`make test`) | 0.9986 (`make test`) |

| measurement | target | result | make target, test |
|---|---|---|---|
| four ports incast onto one, lossy and lossless classes, 16 ports | other ports at least 99% of offered, lossless loses nothing | passes; the test requires at least 0.99 of the ideal switch on every other port and no lossless drop | `make test`, `dv/top/test_admission.py` (`test_hot_spot_incast`) |
| 16-port lossy overload, 1,518-byte frames, 80% to port 0 | other ports at least 99% of offered | passes at both parameter ends; the test requires 0.99 of offered on every other port | `make test`, `dv/top/test_overload.py` (`test_lossy_overload`) |
| default-alpha incast, 4 and 16 ports | other ports at least 99% of offered | worst other port 1.0000 of offered at both ends, hot queue watermark 14,832 cells against a bound of 14,931 at 16 ports and 1,800 against 1,827 at 4; the hot port's backlog is flushed at the end and every discarded packet is counted | `make test`, `dv/top/test_profiles.py` (`test_default_alpha_incast`) |
| multicast mixed with unicast, Bernoulli arrivals, copy sets per output, constant fanout, broadcast | every admitted copy leaves once, in order per flow, counters as the model | passes at both parameter ends | `make test`, `dv/top/test_mcast.py` (`mcast_random`) |
| requirements' corner cases (paused and unpaused copies, group rewrite with copies pending, error flag after cells written, two admissions into the last free cell, flush beside shared copies) | as the model | passes at both parameter ends | `make test`, `dv/top/test_corners.py` |
| lossless incast of 129-byte frames, back to back at line rate, headroom at the formula (351 cells) | no drop | no drop, 231, 231 and 230 frames from three senders | `make test`, `dv/top/test_admission.py` (`test_lossless_incast_129`) |
| lossless headroom, 129-byte frames at line rate | no drop at the formula | no drop at 351 cells at both ends; at most 342 used, so 350 does not drop either, and the first drop comes at 339 (see known issues) | `make test`, `dv/top/test_headroom.py` |
| DWRR byte shares, backlogged queues, weights up to 1:16 across eight queues, 64 to 1,518 bytes, every 256 KB window | error at most 0.02 | worst 0.0173 over both sizes | `make test`, `dv/unit/test_sch.py` (`dwrr_shares`) |
| maximum and port shaper rates, 1% to 100% of line rate | error at most 1% | at most 0.02% (queue maximum shaper at 1%, 16 ports) | `make test`, `dv/unit/test_sch.py`, `dv/top/test_shaping.py` |
| watchdog storm entry and restore, queues visited one per cycle | inside the window the specification gives | 4 ports: entry at 2,011 cycles (window 1,903 to 2,034), restore at 470 (403 to 534), forward entry at 511 (453 to 534); 16 ports: entry at 2,091 (1,903 to 2,258), restore at 614 (403 to 758), forward entry at 559 (453 to 758) | `make test`, `dv/top/test_watchdog.py` |
| XOFF after the counter update | at most 8 cycles | passes (the tests require 8 cycles) | `make test`, `dv/unit/test_adm.py` (`test_xoff_latency_alpha`, `test_xoff_hysteresis`) |
| XOFF seen from the ports, every port completing cells at once | at most 30 cycles after the beat (specification, XOFF) | worst 20 cycles as sampled at 16 ports, 8 at 4 ports | `make test`, `dv/top/test_contention.py` |
| packets of a class that start after its pause | at most 2 | at most 2 at every offset of a 64-byte stream | `make test`, `dv/unit/test_sch.py`, `dv/top/test_admission.py` (`test_pause_offsets`) |
| egress gap, every port reading one bank | no gap inside a packet | no gap | `make test`, `dv/unit/test_egr.py` (`same_bank_reads`), `dv/top/test_egress_gap.py` |
| flush of one port, two ports receiving broadcast copies, 64-byte packets at line rate on every port, 16 ports | other ports at least 99% of the ideal switch, no record past its bound | slowest other port 0.9983, longest record wait 1 cycle counting every cycle (bound 15) | `make test`, `dv/top/test_finish_fair.py` |
| flush of one port with a backlog of 64- and 1,518-byte packets while the others run at line rate | other ports at least 99% of the ideal switch, `FLUSH_DONE` within max(16 P, 4 C) + 2,000 cycles (specification, Egress port flush) | 4 ports: 547 packets in 2,058 cells flushed in 2,719 cycles (bound 10,752), slowest other port 0.9959; 16 ports: 1,113 packets in 4,486 cells in 5,083 cycles (bound 19,944), slowest other port 0.9972 | `make test`, `dv/top/test_flush.py` |
| flush of a port holding 9,216-byte packets (9,432 cells at 16 ports) while every port runs at line rate and two overloaded ports drop at admission | other ports at least 99% of the ideal switch, `o_pkt_ready` high in every cycle, no ingress stall beyond the write grant latency | 16 ports: slowest measured port 0.9955, `o_pkt_ready` never low, no ingress stall, 0.44 cells per cycle dropped at admission; 4 ports: 0.9996, never low | `make test`, `dv/top/test_flush_release.py` |
| release share under one-beat packets at the bus rate on every port | release never starved | 1.51 inline and 0.48 release frees per cycle, assertion `a_rel_share` | `make test`, `dv/unit/test_egr.py` (`release_share`) |
| time from a shared packet's last copy to its last cell freed | at most the specification's 3 x NUM_PORTS + 7 x cells + 16 cycles | passes (the test requires the bound) | `make test`, `dv/top/test_mcast.py` (`mcast_sixteen_copies`) |
| pending queue full: diverted lossy unicast, lossless unicast and multicast with the reserve too small, and the reserve guarding lossless traffic | drops as the specification's decision rules say, `PENDING_FULL` set only for lossless | 5 lossy drops counted as the model at 4 ports; 636 of 1,945 lossless packets dropped at 16 ports against 637 from the model, with 10 unicast and 4 multicast probes dropped; at 4 ports 144 of 2,425 against 137 but no probe dropped, an expected failure (see known issues); no lossless loss with the reserve | `make test`, `dv/top/test_pending_full.py` (the 16-port lossy and reserve cases in `make measure`) |
| every error bit at the top level, with `IRQ_STATUS`, mask, W1C and `o_irq` | set and cleared as the register description says | passes for all six bits at 4 ports and for `ERR_FL` at 16 ports; the other five bits at 16 ports are in `make measure` | `make test`, `dv/top/test_errors.py` |
| interrupt status, mask and clear of `FLUSH_DONE`, `HEADROOM_DROP` and `INIT_DONE` | as the register description says | `o_irq` follows each status change after 2 edges, and a flush write after 7, at both ends | `make test`, `dv/top/test_irq.py` |
| initialization sweep | at most NUM_CELLS/8 + 64 cycles | 2,053 cycles at 32,768 cells (bound 4,160), 261 at 4,096 (bound 576) | `make test`, `dv/top/test_reset.py` |

Proofs (`make formal`, every proof passes; the `tn_qm` proof of `make formal-qm` does not finish and is listed below the table):

| proof | property | engine, depth | CPU s |
|---|---|---|---|
| `tn_arb_n4`, `tn_arb_n16` | write grant within 8 cycles (16 requesters, 2 grants), with the grant registered | smtbmc yices, k-induction | 1, 8 |
| `tn_buf_grant_n4`, `tn_buf_grant_n16` | data read granted within `NUM_PORTS` cycles, link-only reads within one | abc pdr | 41, 73 |
| `tn_buf_link_n4`, `tn_buf_link_n16` | link and skip write queues hold at most 16 and 32 entries | smtbmc yices, k-induction depth 3 | 0, 4 |
| `tn_fl` | no cell allocated twice, free count plus cells handed out equals `NUM_CELLS`, a promised lane is offered in the next cycle (64 cells) | smtbmc bitwuzla, k-induction depth 2 | 303 |
| `tn_mcr_ref` | reference counts never underflow, count plus finished copies equals admitted copies (64 cells) | smtbmc bitwuzla, k-induction depth 1 | 11 |

`make formal-qm` checks descriptor conservation in `tn_qm` at 16 slots and 4
queues (no slot lost or held twice, free list, append lanes and queue lengths
adding up to the pool) by k-induction of depth 1 (smtbmc bitwuzla), split
into six invariant groups. The free-list group (46 CPU-s) and the bank-queue
group (50 CPU-s) pass, the head-cache group passed on an earlier version of
the harness (418 CPU-s), and the slot-owner, pool-write and input-queue
groups were undecided after 4 to 10 CPU-minutes each, so the target fails.
The harness's count assertion `a_slots_conserved` runs in every `tn_qm` unit
test.

Mutants (`make mutants`, table `dv/mutants/mutants.tsv`, deliberate test
faults applied to a copy of the RTL): on the previous build, of the 89 drawn
one-line faults, 78 were killed by the named testcases of their unit tests,
4 proved equivalent with eqy (rows 1, 20, 26 and 36), 5 proved equivalent by
a miter of both copies in SymbiYosys (rows 60, 65 and 74 combinationally,
rows 59 and 73 by k-induction from reset with a relation between the
copies' registers), and 2 were waived as equivalent with the reason written
in the table (rows 5 and 11). `make mutants` was not run on this build (see
the known issues).

Synthesis at full size (16 ports, 32,768 cells, 8 classes, 4,096 groups,
each unit mapped on its own with its per-port blocks mapped once, ASAP7 WC
corner, 2,353 ps clock, ideal clock, no wires, ports at 20% of the period).
Every row describes the RTL of this build. `tn_arb`, `tn_fl`, `tn_ing` and
`tn_egr` were run with `make synth SYNTH_UNITS="tn_arb tn_fl tn_ing tn_egr"`,
`tn_buf`, `tn_wd`, `tn_mcr` and `tn_csr` with `make synth` on unchanged RTL,
and `tn_sch`, `tn_qm` and `tn_adm` with `make synth-units UNITS=<unit>
TN_SIZE=full`. The full tables, the largest structures of each unit and the
connection check are in `syn/README`.

| unit | cells | flops | macros | worst setup slack (ps) | note |
|---|---|---|---|---|---|
| tn_arb | 912 | 58 | 0 | +608 | grant registered, was +304 |
| tn_wd | 5,736 | 771 | 1 regfile | +1,011 | |
| tn_fl | 23,418 | 2,704 | 64 regfile | +1,053 | allocation promised a cycle ahead |
| tn_sch | 132,928 | 10,148 | 0 | +457 | bucket sweep, was 239,045 cells and +324 ps |
| tn_csr | 216,976 | 39,229 | 1 regfile | +975 | |
| tn_adm | 629,759 | 25,973 | 0 | +192 | was 700,551 cells and +189 ps; below the 300 ps margin |
| tn_mcr | 28,551 | 5,182 | 64 regfile | +1,066 | |
| tn_qm | 344,911 | 42,119 | 576 regfile | +764 | own logic 179,555 cells, was 366,099; unit was 531,389 cells and -994 ps |
| tn_egr with 16 `tn_egr_port` | 539,650 | 96,848 | 0 | +901 | |
| tn_buf | 540,818 | 33,086 | 512 ram, 192 regfile | +580 | was -1,475 ps |
| tn_ing with 16 `tn_ing_port` | 303,123 | 55,565 | 0 | +945 | |

The connection check (`syn/port_budget.py`, the last step of `make synth`)
was run over these unit runs. Of the 103 connections between units, 92 are
timed and every one of them has at least 971 ps to spare, the least on
`u_buf.o_wr_bank_free_next` to `u_fl.i_bank_free_next` (arrival 959 ps,
required 1,930 ps), and one ends at an input that reaches no register
(`u_fl.i_bank_free`, read by an assertion only). The 10 connections into and
out of `tn_sch` have no figures, because the port-figure step of its report
had not finished after 35 minutes, so the check fails.

Layout (`make pnr`, small size, through detailed route): three partitions
are routed with no router violation and no negative slack at either corner.
`tn_fl` was laid out on its RTL before the write grant was registered.

| partition | cells | area (um^2) | utilization | setup at WC (ps) | hold at BC (ps) | DRC errors | wire (um) |
|---|---|---|---|---|---|---|---|
| tn_wd | 4,503 | 629 | 42% | +1,383 | +51 | 0 | 13,176 |
| tn_arb | 138 | 15 | 49% | +1,036 | +80 | 0 | 315 |
| tn_fl | 12,304 | 4,158 | 31% | +1,048 | +3 | 0 | 87,000 |

`tn_egr_port` reached global route with no overflow and +696 ps of setup
slack, but detailed route did not finish in two attempts: its first pass
left 8,542 violations at 42% utilization and 8,287 at 30% (`make pnr
PARTITIONS=tn_egr_port`), and both runs were stopped. The split of the units
above 50,000 cells into partitions is planned in `syn/README`.

Gate level (`make gate`, Icarus Verilog with the ASAP7 cell models, every
flop starting at X with reset the only initialization): the `tn_sch` netlist
passed the reset check and all 13 of its testcases, and `tn_egr_port` passed
the reset check and all 17 of its testcases. `minimum_guarantee` of `tn_sch`
was stopped at the run's deadline after 136,447 of its 160,004 cycles and
passed when run again alone (`syn/README`). No control state was found that
reset leaves unknown.

`make check` was run through `.ci/run` on a clean clone with an empty HOME on
the shared build machine, on eight cores, before the last changes to
`tn_qm` and `tn_adm` of this build. It took 20 minutes and 89 CPU-minutes
(78 of them in the tests). Lint, elaboration and the proofs passed, and 211
tests passed with the one expected failure of the known issues. After those
changes `dv/unit/test_qm.py` and `dv/unit/test_adm.py` at both ends, the
uniform mix and the multicast tests of `make test` at 16 ports and
`dv/top/test_admission.py` at 4 ports were run again and passed. On two cores
(`taskset -c 0,1 make check JOBS=2`, clean clone) an earlier state of the
test set, before the 16-port runs of six top-level tests, the flush of long
packets and the write-grant tests were added, took 47 minutes and 69
CPU-minutes.

## Known issues

One list holds unbuilt features, missed targets, failing tests and
weaknesses found by review, by the tests' authors or by reasoning. Because
of items 1 to 10 this build is not named release 1.0.

Unbuilt or not run:

1. The whole netlist of `tn_top` was not timed with OpenSTA, and the
   connection check between units (`syn/port_budget.py`) fails because the
   10 connections of `tn_sch` have no figures (its port-figure report had
   not finished after 35 minutes). The other 92 connections are timed with
   at least 971 ps to spare.
2. `make pnr` has routed `tn_wd`, `tn_arb` and `tn_fl`. `tn_wd` and `tn_arb`
   were laid out before the port delays were referred to the clock tree, and
   `tn_fl` on its RTL before the write grant was registered. `tn_egr_port`
   failed detailed route twice after a clean global route (8,542 and 8,287
   violations after the first pass, mostly M2 end-of-line rules) and has no
   routed figures. `tn_ing_port`, `tn_egr_rel` and `tn_sch` were not laid
   out. The units above 50,000 cells are not split (`tn_buf` and `tn_qm` need
   a bank module and a module for the per-queue state first), and the top
   assembly is not set up.
3. `make gate` does not finish in one run of 93 minutes on the shared build
   machine. `minimum_guarantee` of `tn_sch` was stopped at the deadline and
   passed only when run again alone. No top-level test has run on a
   netlist.
4. `make check` was not measured on two cores on this build. It used 89
   CPU-minutes on eight cores, where an earlier state of the test set used
   69 CPU-minutes and took 47 minutes on two cores, so this build needs
   about 61 minutes there, above the 60-minute target. The runs added since
   that measurement (16-port runs of six top-level tests, the flush of long
   packets, the promised allocations of `dv/unit/test_fl.py`) account for the
   difference.
5. `tn_qm` descriptor conservation is not proven. Three of the six invariant
   groups of `make formal-qm` were undecided after 4 to 10 CPU-minutes each
   on the previous build, and the target was not run on this build, whose
   harness adds the registered bank pick and the read lanes. Conservation
   rests on simulation, `ERR_QM` and the harness's count assertion
   `a_slots_conserved`, which runs in every `tn_qm` unit test.
6. `make coverage` was not run on this build. On an earlier build every unit
   reached at least 93.5% of lines and 95.7% of branches and 73 of the 76
   top-level cover points were hit (the other three by a coverage run of
   `dv/top/test_pending_full.py`). Some cover points may now be reached only
   by the 16-port runs that moved to `make measure`. Toggle coverage is
   reported but not gated. Cover points credit a congestion drop to a class
   only when the drop counters cannot be explained by the lost packets of
   other classes, and scheduler outcomes are inferred from the waiting
   classes and the active settings, not read from the scheduler.
7. `make mutants` was not run on this build, and it runs outside
   `make check`, so a change that lets a mutant survive is found only when
   the target is run. The lines of rows 7, 12, 15, 19, 22, 60, 86, 90 and 91
   were removed or rewritten by this build's redesign, so these rows leave
   the count and new rows must be drawn for `tn_buf`, `tn_ing`, `tn_adm`,
   `tn_qm`, `tn_egr` and `tn_sch`. Rows 5 and 11 are waived as equivalent
   without a proof. The miter proofs of rows 60 and 65 ran at 4 ports and
   4,096 cells, that of row 59 covers the 16-entry link queue only, and the
   miter leaves out assertions.
8. `make measure` was not run on this build. It holds the fixed-size uniform
   sweeps and the 20,000-cycle random mix at both ends, three shaping cases
   at full length, twelve 16-port repeats of top-level testcases and five
   16-port `tn_sch` shaper measurements. The default-alpha incast and the
   shaping tests flush their backlogs at the end instead of sending them, so
   they check that every discarded packet is counted rather than delivered.

Missed targets and failing checks:

9. `tn_adm` meets setup at full size with +192 ps only, short of the 300 ps
   margin, after two attempts (`make synth-units UNITS=tn_adm
   TN_SIZE=full`; +100 ps after the first). The worst path runs from the copy
   count of the output stage through one unbuffered AND3 that drives the
   descriptor counters of all 16 `tn_adm_queue_port` blocks (fanout 97,
   450 ps) into the error flag, 35 cells. Kept copies of the copy masks per
   block should remove that stage.
10. Two area budgets are missed after two attempts each (`make synth-units
    UNITS=<unit> TN_SIZE=full`): `tn_sch` has 132,928 cells against 79,700
    (was 239,045; 160,129 after the first attempt), most of it the 16-way
    multiplexers of the bucket sweep, and `tn_adm` has 629,759 against
    350,000 (was 700,551). `tn_adm` had 577,905 cells after its first
    attempt, and the timing fix of the second added about 35,000 in the
    queue compares. Its per (port, priority group) and per-queue counters
    still compute every check in every entry, and one lookup per lane was not
    built. The units add up to about 2.8 million cells at full size, of which
    `tn_buf` (540,818, mostly the 704 macros), `tn_egr` (539,650),
    `tn_adm`, `tn_qm` (344,911), `tn_ing` (303,123) and `tn_csr` (216,976)
    are the largest. The shadow configuration of `tn_csr` (15,915 flops) is
    kept in flops for an atomic commit.
11. At 4 ports the lossless case of `dv/top/test_pending_full.py` fails its
    own stimulus check and is marked as an expected failure: no probe of
    port 0 is dropped while the pending queue is full (144 flood packets
    dropped against 137 from the model, PEND_USED at 1,022). With the probes
    queued shortly before the queue fills, so that they overlap the cycles in
    which flood packets are dropped, none of them is dropped either, while the
    other ports' flood packets keep finding free entries (44, 22 and 83 in
    those cycles). The case passes at 16 ports. See item 33 for the fairness
    of freed entries.
12. The headroom formula is not tight. With a line-rate partner sending
    129-byte frames, a lossless group used at most 342 cells of the formula's
    351 at both ends, so a headroom of 350 cells drops nothing, and the first
    drops appear at 339 (`dv/top/test_headroom.py`). The formula is safe but
    about 9 cells generous.

Weaknesses:

13. The flush rate of the specification holds only while admission drops
    nothing. Chains dropped at admission are released first, and discarded
    chains then get at least one in eight release steps per lane. A port
    holds at most two discarded chains ahead of a walker, so a watchdog drop
    of long packets holds back the other classes of its own port at its
    release rate.
14. `tn_fl` promises an allocation only while at least three banks will
    still hold a cell after a pop (four for both lanes), so up to about 12
    free cells are not offered when the buffer is nearly full
    (`dv/unit/test_fl.py`, `promised_takes`). Its input `i_bank_free` is read
    by an assertion only.
15. The DWRR quanta of a round are added one queue per port per cycle, so a
    round's refill is spread over up to 8 cycles. The worst byte-share error
    rose from 0.0152 to 0.0173 of the 0.02 allowed (`dv/unit/test_sch.py`).
16. The specification's cases that no test checks definitely: a multicast
    packet dropped by the ingress limit, the lane 0 and lane 1 decision of
    two admissions into the last free cell at the top level (checked in
    `dv/unit/test_adm.py` only), the three-record limit per egress port and
    the 3 x NUM_PORTS hold-back of another port's packet, the 7 cycles per
    cell of other chains ahead in release, `o_rx_tready` low no longer than
    the write grant latency under plain uniform traffic, a flush held by
    `i_tx_tready` low, a metadata word held long before its packet, and a
    free and a charge to one ingress group in the same cycle.
17. The start hold of egress slows one-beat packets at the bus rate to about
    1.5 reads per cycle while release has work, more than the reserved slot
    needs, because the hold has no hysteresis.
18. The release-time bound is checked through `FREE_COUNT` in
    `mcast_sixteen_copies`, not chain by chain.
19. The error testcases hold a register for one cycle and give it back its
    value, with assertions off for two edges, so what a unit does after a
    real fault is not exercised. The reference-count half of `ERR_MCR` is
    raised by no test, because the assertion of `tn_mcr_ref` on the same
    condition stops the simulation first.
20. After a pending-queue overflow the dropped packet is never sent or
    released, and a write into a full link or skip queue of `tn_buf`
    overwrites a waiting entry, so `PEND_USED`, `FREE_COUNT` and the chains
    stay wrong until reset, as the register description says.
21. The RAM wrappers pack narrow entries several to a fakeregfile word and
    rely on the bits outside the write mask keeping their value. The mask is
    taken as active high from the pin name `wmask_in`, because neither the
    LEF nor the Liberty file gives its function. The poison word for a
    same-address read and write exists in simulation only, and the proofs
    read the wrappers with `SYNTHESIS` defined.
22. A double free is detected in hardware only when its bank would overflow
    (`ERR_FL`). Any other double free is caught only in simulation, by the
    ownership checker bound into every test that contains `tn_fl`.
23. The ingress accounting, XOFF and doom see a commit one cycle after the
    decisions do, and a shaper turned on or off by a commit is seen by the
    scheduler one cycle late, because the profile select and the shaper-on
    bits are registered for timing.
24. A queue or port with a shaper on can be selected at most once every
    four cycles, which is above line rate for 64-byte packets but leaves no
    margin at the bus rate. Shaper accuracy assumes a burst of at least one
    maximum packet plus the tokens of 8 + NUM_PORTS cycles.
25. The descriptor free list of `tn_qm` is one list striped over four RAMs
    rather than banked with the pool, and a head refetch takes a registered
    bank pick and one of two read lanes with no read bypass, so one queue can
    be dequeued at most once every seven cycles, within the one in eight
    required (`dv/unit/test_qm.py`, `one_queue_rate`).
26. The link and skip write-queue bounds of `tn_buf` are proven over an
    abstract ingress model that counts ports, not over the real cellizers.
27. The top-level scoreboard identifies frames shorter than 7 bytes by
    content and order.
28. The `PENDING_FULL` interrupt and counter saturation are tested in the
    register block's unit test only, because a saturating 32-bit counter is
    out of reach of a top-level run.
29. The `tn_mcr_ref` proof harness has a formal-only environment and is not
    run in Verilator. The unit's own no-underflow assertion runs in every
    simulation.
30. The watchdog visits one queue per cycle, so storm entry and restore can
    come up to 2 x NUM_QUEUES - 2 cycles (254 cycles, 0.6 us) later than an
    exact timer would give. The specification gives the window.
31. `COUNTER_SAT` for `Q_DROP_COUNT` and `Q_MARK_COUNT` can be set up to
    2 x NUM_QUEUES cycles after the counter reaches its top, because these
    counters are folded into their RAM by a sweep.
32. `tn_ram_1r1w` with a latency of one cycle still takes its read address
    from the user's logic to every macro (up to 16), and its write copies
    have no reset, so a random row can be written in the first cycle after
    power-up. Every user sweeps the RAM or forms entries before reading
    them.
33. A lossless packet can be dropped as `DROP_PENDING_FULL` while
    `PEND_WATERMARK` reads 1,022 at 4 ports, because a decision sees a
    released entry up to two cycles late. With the pending queue full under
    periodic traffic, freed entries can go to the same ports in every grant
    rotation (in one 16-port run only ports 0 and 8 got entries for 440
    cycles). The specification gives no fairness between ports for pending
    entries. At 4 ports the lossless fill of `test_pending_full` keeps a thin
    margin to the descriptor pool, so a change of egress rate could turn its
    drops into `DROP_DESC_POOL`.
34. Full-size synthesis of `tn_adm`, `tn_ing` and `tn_egr` relies on
    slang's instance caching (`--disable-instance-caching=false`), which
    upstream calls experimental. Without it each of the 16 port blocks is
    mapped on its own.
35. The `tn_qm` proof harness has 684 lines and a local macro, above the
    size at which a file is split.
