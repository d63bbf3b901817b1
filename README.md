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

## Release status

This build is not a release. A release needs every feature, no known data
corruption or hang, `make pnr` passing and the synthesized netlist passing a
top-level test and leaving reset from X with every control output known.

| condition | state |
|---|---|
| every feature of the requirements built and tested | met |
| no known data corruption or hang | met since the release engine holds back shared-copy updates while its admission queue lacks room for their chains (known issue 35) |
| `make synth` at full size | met unit by unit: every unit met setup by at least 462 ps and the connection check passed in the last `make synth`, and after their last changes `tn_adm` meets it by 823 ps, `tn_sch` by 275 ps and `tn_egr_port` by 1,198 ps (`make synth-units UNITS=<unit> TN_SIZE=full`). `tn_egr` with its 16 port blocks and the connection check were not run again on the final RTL, and the whole netlist of `tn_top` was not timed with OpenSTA (known issue 1) |
| `make pnr`, every partition and split unit routed clean with setup and hold at both corners | not met: with the sign-off (both checks at both corners, hold against a 10 ps uncertainty) `tn_sch`, `tn_egr_port`, `tn_egr_rel`, `tn_qm_free`, `tn_arb`, `tn_adm_pool`, `tn_adm_pend`, `tn_wd`, `tn_ram_1r1w`, `tn_mcr_grp`, `tn_adm_queue_port` and `tn_adm_queue` are clean, and `tn_fl` and `tn_mcr_pend` miss hold at BC by 1.9 and 4.0 ps after two runs each. The other eight partitions and the split unit `tn_mcr` were routed on earlier builds with their present logic and timed for setup at WC and hold at BC only. The split unit `tn_egr` was placed and globally routed with no overflow but not detail-routed in two runs, `tn_ing` was stopped in detailed route, and `tn_csr`, `tn_adm`, `tn_qm` and `tn_buf` are not laid out (known issues 1 and 2) |
| netlist passes a top-level test and leaves reset from X with every control output known | met at the small size by one run of `make gate` from start to end on the final RTL, on the netlist of `tn_top` assembled from its units and run with no wrapper (known issue 3) |

## Features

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
- Multicast after the thesis's wide-sense call splitting (Chapter 2,
  Section 2.2.3): a group table of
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

It runs the tests once with coverage, and beside them lint, elaboration and
the proofs in one chain and the mutants in another. `.ci/run` installs the
Python packages of `dv/requirements.txt` and ccache, and fails when one of
the simulation or proof tools is missing.

| check | what it runs | fails when |
|---|---|---|
| `make lint` | Verilator and slang lint of both parameter ends, with and without the macro models, and the C header | a Verilator warning, a slang error or a compiler warning on the header |
| `make elab` | Yosys elaboration of both ends | a latch, loop, undriven or multiply driven net |
| `make coverage` | the cocotb unit and top-level tests of `make test` on Verilator through pytest, longest first, once, with line and branch coverage, then the per-unit report of `dv/coverage/report.py` and the top-level cover points of `dv/top/cover_points.py` | a test fails (other than the expected failures of the known issues), a unit is below 90% of its lines or branches and not listed in `dv/coverage/known_misses`, a counted cover point is not hit, an exclusion has no reason or matches no point, or a run left no data |
| `make formal` | the SymbiYosys proofs of `dv/formal` | a proof fails or is undecided |
| `make mutants` | every row of `dv/mutants/mutants.tsv` against the testcases that kill it, and the equivalence proofs of the rows proved equivalent, with the counts | a mutant survives |

The coverage run takes the whole job count (`JOBS`, by default the number of
cores the run may use). On two cores the two side chains run one after the
other with one job each, so that the time limits of the mutant runs hold,
and on more cores they run side by side with two jobs each. Two is the
limit because every equivalence check of the mutants starts one Yosys
process of about 1.6 GB per job. `make check` leaves toggle coverage out
(`COVERAGE_TOGGLE=0`), because it is reported but not gated and makes the
instrumented models slower to build and run. `make coverage` on its own
collects toggles of signals up to 8 bits unless `COVERAGE_TOGGLE=0` is
given. `make test` runs the same tests without instrumentation and is not
part of `make check`.

The requirements aim continuous integration at half an hour for these
checks. Continuous integration stops a run at 120 minutes, on a machine
that may have two cores (`taskset -c 0,1 make check JOBS=2`). The measured
times are given at the end of Measured results.

Outside `make check`, each with the reason it was left out:

| target | what it runs | why it is outside `make check` |
|---|---|---|
| `make measure` | the fixed-size uniform sweeps at 4 and 16 ports and the random mix over the full 20,000-cycle window (`make test` runs the mix over 8,000 cycles at both ends), and the same sizes in the fully meshed pattern at 16 ports; `max_shaper_rates`, `min_guarantee` and `shaper_commit` of `dv/top/test_shaping.py` at full length (`make test` runs them at 0.4 of it); the 16-port repeats of testcases that `make test` runs at 4 ports (`test_exact_admission`, `bus_rate_permutation`, `free_and_charge`, five of the six error bits and the reference-count half of `ERR_MCR`, five multicast cases, two pending-queue cases, `reset_restores_everything`, `reset_alone`), five `tn_sch` shaper measurements at 16 ports and the second seed of the soak that flushes every port | measurement-length runs and 16-port repeats, so that `make check` stays near the half hour that the requirements aim at |
| `make formal-qm` | the `tn_qm` conservation proof, 15 tasks | 23 CPU-minutes in the last run (longest task 378 CPU-s, 14 minutes on two jobs of a shared build machine) and 37 in the one before, more than the two-core limit of `make check` allows beside the other checks |
| `make synth` | each unit mapped on its own at full size and timed at the slow corner, with the area breakdown and the connection check (`syn/README`) | flow run |
| `make synth-units` | the same at the small size, or at full size with `TN_SIZE=full` | flow run |
| `make pnr` | the layout partitions at the small size through detailed route, then each split unit with its partitions as blocks, with the table of `syn/pnr_table.py` | flow run, about an hour for each partition of 30,000 cells and up to 19 GB for a split unit |
| `make gate` | a netlist of `tn_top` assembled from its units mapped with their hierarchy, with reset from X (outputs and macro enables) and the `broadcast` smoke test on it, in Icarus Verilog at the small size | flow run, about 50 minutes and 8.2 GB |
| `make gate-units` | unit tests of the `tn_sch` and `tn_egr_port` netlists in Icarus Verilog, started from X | flow run, and about 25 minutes of netlist simulation |

The flow targets need `FLOW_HOME` to name the flow folder of
OpenROAD-flow-scripts.

In the top-level cocotb environment (`dv/top/tn_env.py`) every ingress port
is driven by an AxiStreamSource of cocotbext-axi and the tready of every
egress port by an AxiStreamSink, the registers are accessed through
cocotbext-apb, and the frames are built with scapy. Line-rate pacing and
random egress backpressure are applied through the pause of these models.
The environment's own monitor reads every stream bus once per cycle and
checks held beats, tvalid inside a packet and the egress frames, so each
sink is given only tvalid, tready, tlast and tdata as one 64-bit lane. Each
model reaches its signals through a small wrapper. A write of the value that
the model already drives is left out, and a read of a signal that only the
model drives returns the value driven, which leaves the waveforms unchanged
and saves most of the models' VPI calls. The environment reads its buses as
integers from the simulator's bit strings and builds a cocotb value only for
a bus with unknown bits. The unit testbenches of `tn_ing` and `tn_egr`
drive the packed port vectors of their units directly.

## Measured results

Each figure below names the make target and the test that measured it. A
row's figures were read from the runs of its tests when the row was last
written, at both parameter ends unless it says otherwise, and some predate
the last changes of egress and the cocotbext-axi stream models. Every test
named passed in the last run of `make check` on this build (see the end of
this section), apart from the expected failures of the known issues.

Uniform unicast at 25GbE line rate on every port (20 bytes of preamble and
gap per packet), uniform destinations, 20,000-cycle window after a
2,000-cycle warm-up. The ratio in the first table is the window's delivered
bytes over those of an ideal output-queued switch fed the same arrivals, and
`uniform` requires at least 0.995 of it. Every offered byte left after the
drain in every run (`dv/top/test_top.py`). The fixed sizes and the
20,000-cycle mix were run by `make measure JOBS=3` on the RTL of this build
(60 runs in 10 minutes 27 seconds beside layout runs on a machine of eight
cores, 51 passed and 9 expected failures, those of known issues 36 and 37).
`make test` runs the random mix over an 8,000-cycle window at both ends.

| packet size (bytes) | 4 ports, 4,096 cells | 16 ports, 32,768 cells |
|---|---|---|
| 64 | 0.9998 | 1.0000 |
| 65 | 1.0000 | 0.9999 |
| 128 | 1.0001 | 1.0001 |
| 129 | 1.0001 | 1.0000 |
| 256 | 0.9999 | 1.0001 |
| 1,518 | 0.9996 | 0.9999 |
| 9,216 | 0.9998 | 0.9994 |
| random mix | 0.9999 | 0.9991 |

The requirement counts delivered bytes against offered bytes. Offered bytes
are the data bytes that the sources present in the window by their
schedules, without preamble and gap, each packet's bytes spread over its
data time at line rate from its scheduled start. `uniform_offered` checks
this quotient against 0.995 at 16 ports on the stimulus of `uniform`, and
both testcases log it for the ideal switch as well. The data bytes of the
ingress beats taken (`tvalid` and `tready` high) are logged beside the
offered bytes, and in every run below they agree with them to within 0.02%.

No size reaches 0.995, and the ideal switch fed the same arrivals falls
short by the same amount to within 0.0012 (known issue 36). The rows below
were measured on this build by the testcases that `make test` (8,000-cycle
rows) and `make measure` (20,000-cycle rows) run, through pytest two at a
time. At 4 ports only the short random mix was run for this quotient.

| packet size (bytes) | ports | window (cycles) | delivered/offered | ideal/offered | delivered/ideal |
|---|---|---|---|---|---|
| random mix | 4 | 8,000 | 0.8854 | 0.8861 | 0.9992 |
| random mix | 16 | 8,000 | 0.8061 | 0.8073 | 0.9985 |
| 64 | 16 | 20,000 | 0.9878 | 0.9878 | 1.0000 |
| 65 | 16 | 20,000 | 0.9874 | 0.9874 | 0.9999 |
| 128 | 16 | 20,000 | 0.9847 | 0.9847 | 1.0001 |
| 129 | 16 | 20,000 | 0.9786 | 0.9786 | 1.0000 |
| 256 | 16 | 20,000 | 0.9772 | 0.9771 | 1.0001 |
| 1,518 | 16 | 20,000 | 0.9258 | 0.9259 | 0.9999 |
| 9,216 | 16 | 20,000 | 0.8459 | 0.8464 | 0.9994 |
| random mix | 16 | 20,000 | 0.8895 | 0.8903 | 0.9991 |

The testcase `uniform_mesh` runs the fully meshed pattern of RFC 2889
("Benchmarking Methodology for LAN Switching Devices", Section 5.1). Every
port sends back to back at line rate, paced as in the other uniform runs.
Port p sends its packet number k, counted from 0, to port
(p + 1 + k mod (P - 1)) mod P, where P is the number of ports. Each port
therefore sends once to every other port in a turn of P - 1 packets, and
ports that keep in step send to distinct outputs. The class of each packet
is drawn over all classes as in `uniform`. The warm-up, the windows and the
offered bytes are those of `uniform_offered`, and the test requires
delivered over offered bytes of at least 0.995 and logs the ideal switch fed
the same arrivals beside it. The scoreboard, drop and counter checks are
those of `uniform`, and the bytes that left egress after the drain matched
those taken at ingress in every run. Each row below was measured on this
build by the testcase it names (`dv/top/test_top.py`), with the settings of
the make target it names, through pytest two at a time.

| packet size (bytes) | ports | window (cycles) | delivered/offered | ideal/offered | result | make target, testcase |
|---|---|---|---|---|---|---|
| random mix | 4 | 8,000 | 0.9054 | 0.9055 | expected failure | `make test`, `test_uniform_mesh_small[mix-short]` |
| random mix | 16 | 8,000 | 0.8964 | 0.8966 | expected failure | `make test`, `test_uniform_mesh_full[mix-short]` |
| 64 | 16 | 20,000 | 0.9999 | 1.0000 | passes | `make measure`, `test_uniform_mesh_full[64]` |
| 65 | 16 | 20,000 | 1.0001 | 1.0000 | passes | `make measure`, `test_uniform_mesh_full[65]` |
| 128 | 16 | 20,000 | 1.0002 | 1.0000 | passes | `make measure`, `test_uniform_mesh_full[128]` |
| 129 | 16 | 20,000 | 1.0000 | 1.0000 | passes | `make measure`, `test_uniform_mesh_full[129]` |
| 256 | 16 | 20,000 | 0.9999 | 1.0000 | passes | `make measure`, `test_uniform_mesh_full[256]` |
| 1,518 | 16 | 20,000 | 1.0001 | 1.0000 | passes | `make measure`, `test_uniform_mesh_full[1518]` |
| 9,216 | 16 | 20,000 | 0.9993 | 1.0000 | passes | `make measure`, `test_uniform_mesh_full[9216]` |
| random mix | 16 | 20,000 | 0.9036 | 0.9037 | expected failure | `make measure`, `test_uniform_mesh_full[mix]` |

Every fixed size meets the target at 16 ports. The random mix does not, at
either end, because each port draws its own sizes and the ports drift out of
step in their rotation, which oversubscribes an output at times. The ideal
switch falls short by the same amount (known issue 37).

| measurement | target | result | make target, test |
|---|---|---|---|
| four ports incast onto one, lossy and lossless classes, 16 ports | other ports at least 99% of offered, lossless loses nothing | passes; the test checks at least 0.99 of the ideal output-queued switch on every other port, not of the offered load, and no lossless drop | `make test`, `dv/top/test_admission.py` (`test_hot_spot_incast`) |
| 16-port lossy overload, 1,518-byte frames, 80% to port 0 | other ports at least 99% of offered | passes at both parameter ends; the test requires 0.99 of offered on every other port | `make test`, `dv/top/test_overload.py` (`test_lossy_overload`) |
| default-alpha incast, 4 and 16 ports | other ports at least 99% of offered | worst other port 1.0000 of offered at both ends, hot queue watermark 14,832 cells against a bound of 14,931 at 16 ports and 1,800 against 1,827 at 4; the hot port's backlog is flushed at the end and every discarded packet is counted. Confirmed by `make check` (coverage run) on this build | `make test`, `dv/top/test_profiles.py` (`test_default_alpha_incast`) |
| multicast mixed with unicast, Bernoulli arrivals, copy sets per output, constant fanout, broadcast | every admitted copy leaves once, in order per flow, counters as the model | passes at both parameter ends | `make test`, `dv/top/test_mcast.py` (`mcast_random`) |
| requirements' corner cases (paused and unpaused copies, group rewrite with copies pending, error flag after cells written, two admissions into the last free cell, flush beside shared copies) | as the model | passes at both parameter ends | `make test`, `dv/top/test_corners.py` |
| lossless incast of 129-byte frames, back to back at line rate, headroom at the formula (351 cells) | no drop | no drop, 231, 231 and 230 frames from three senders. Confirmed by `make check` (coverage run) on this build | `make test`, `dv/top/test_admission.py` (`test_lossless_incast_129`) |
| lossless headroom, 129-byte frames at line rate | no drop at the formula | no drop at 351 cells at both ends; at most 342 used, so 350 does not drop either, and the first drop comes at 339 (see known issues). Confirmed by `make check` (coverage run) on this build | `make test`, `dv/top/test_headroom.py` |
| DWRR byte shares, backlogged queues, every 256 KB window: at the top level one port with its egress at the bus rate and each class fed by its own ingress port, 64-byte packets with quantum 4,096 beside 256, and 64 to 128-byte packets with quanta 104, 1,664, 624 and 104 (104 for classes 4 to 7) and 203 and 3,248 beside 624 and 203; in the unit bench quanta of 64 to 4,096 bytes at ratios up to 1:16 in groups of four and eight queues (one, half or all but one at the top weight, the defect cases scaled into range, random sets), packets of 64, 65, 128, 129, 256, 512, 1,024, 1,500 and 1,518 bytes and random 64 to 1,518 | error at most 0.02 | top level, 64-byte packets and `i_tx_tready` high: worst 0.0023 at 16 ports (class 1 at 0.6963 against 0.6957) and 0.0007 at 4 (0.8419 against 0.8421); 64 to 128 bytes: at most 0.0030 at 16 ports and 0.0025 at 4. Unit bench: 16 ports worst 0.0136 (1,518 bytes, one quantum of 4,096 beside seven of 256), 0.0105 with random sizes and at most 0.0046 below 256 bytes; 4 ports worst 0.0150 (1,500 bytes, 4,096 beside three of 256), 0.0109 random and at most 0.0022 below 256 bytes. The unit bench runs sizes below 256 bytes with its egress at the bus rate (known issue 13). All figures are of the final RTL | `make test`, `dv/top/test_dwrr_bus.py` (`dwrr_bus_64`, `dwrr_bus_mixed`, `dwrr_bus_pair`); `make test` and `make measure` (16-port sizes below 256 bytes), `dv/unit/test_sch.py` (`dwrr_shares`, `dwrr_shares_long`, `dwrr_shares_mixed_sizes`, `dwrr_shares_mid`, `dwrr_shares_128`, `dwrr_shares_64`, `dwrr_shares_65`) |
| strict priority between groups with the top group's head refetched after every dequeue (64-byte packets of a group-1 queue from two ports and of a group-0 queue from a third, pause on every class released after 400 cycles; four 1,000-byte packets each in a group-7 and a group-0 queue released at once) | no lower-group packet while the top group holds one | no group-0 packet begins while the higher queue holds packets, with `i_tx_tready` high and high at random in 68% of cycles, and the order H H H H L L L L, at both ends | `make test`, `dv/top/test_priority_rate.py` (`priority_backlog_ready`, `priority_backlog_random`, `priority_release`), `dv/unit/test_sch.py` (`pause_release_priority`, `pause_release_order`), `dv/unit/test_sch_order.py` (`top_group_refetch`) |
| egress line rate beside release: 100 packets of 129 bytes queued per port behind pause, then errored 9,216-byte packets at the bus rate from every ingress port (or from four, behind line-rate MACs) | every port at least 7.353 wire bytes per cycle from first beat to last | `i_tx_tready` high: 7.863 on every port at 16 ports and 8.765 at 4; line-rate MACs: 7.362 on every port at both ends (see known issue 15); unit form with `tn_buf`'s grant and one 72-cell chain every 72 cycles: 7.871 to 8.015 | `make test`, `dv/top/test_priority_rate.py` (`rate_release_ready`, `rate_release_mac`), `dv/unit/test_egr.py` (`release_line_rate`) |
| maximum and port shaper rates, 1% to 100% of line rate | error at most 1% | at most 0.12% in `dv/top/test_shaping.py` (a queue maximum shaper at 10% under a port shaper at 60%, and a port shaper at 50%, both at 4 ports), and at most 0.02% for the maximum shapers alone at both ends (1% shaper). Measured by `make check` (coverage run) on this build | `make test`, `dv/unit/test_sch.py`, `dv/top/test_shaping.py` |
| watchdog storm entry and restore, queues visited one per cycle | inside the window the specification gives | 4 ports: entry at 2,011 cycles (window 1,903 to 2,034), restore at 470 (403 to 534), forward entry at 511 (453 to 534); 16 ports: entry at 2,091 (1,903 to 2,258), restore at 614 (403 to 758), forward entry at 559 (453 to 758). Confirmed by `make check` (coverage run) on this build | `make test`, `dv/top/test_watchdog.py` |
| XOFF after the counter update | at most 8 cycles | passes (the tests require 8 cycles) | `make test`, `dv/unit/test_adm.py` (`test_xoff_latency_alpha`, `test_xoff_hysteresis`) |
| XOFF seen from the ports, every port completing cells at once | at most 30 cycles after the beat (specification, XOFF) | worst 20 cycles as sampled at 16 ports, 8 at 4 ports. Confirmed by `make check` (coverage run) on this build | `make test`, `dv/top/test_contention.py` |
| packets of a class that start after its pause | at most 2 | at most 2 at every offset of a 64-byte stream | `make test`, `dv/unit/test_sch.py`, `dv/top/test_admission.py` (`test_pause_offsets`) |
| egress gap, every port reading one bank | no gap inside a packet | no gap | `make test`, `dv/unit/test_egr.py` (`same_bank_reads`), `dv/top/test_egress_gap.py` |
| flush of one port, two ports receiving broadcast copies, 64-byte packets at line rate on every port, 16 ports | other ports at least 99% of the ideal switch, no record past its bounds with room and counting every cycle, every packet for the flushed port discarded or dropped at admission | slowest other port 0.9983, longest record wait 1 cycle with room (bound 15) over 5,151 record cycles with room and 1 cycle counting every cycle (bound 273,343) over 5,149 records, room never withheld, `FLUSH_DONE` 11,410 cycles after the write and all 5,278 packets sent to the flushed port counted as `DROP_FLUSH`. Confirmed by `make check` (coverage run) on this build | `make test`, `dv/top/test_finish_fair.py` |
| flush of one port with a backlog of 64- and 1,518-byte packets while the others run at line rate | other ports at least 99% of the ideal switch, `FLUSH_DONE` within max(16 P, 4 C) + 2,000 cycles (specification, Egress port flush), with P and C counted from the packets sent to the port, and every queued packet counted once as `DROP_FLUSH` | 4 ports: 547 packets in 2,058 cells flushed in 2,647 cycles (bound 10,752), slowest other port 0.9959; 16 ports: 1,113 packets in 4,486 cells in 4,687 cycles (bound 19,944), slowest other port 0.9972. Confirmed by `make check` (coverage run) on this build | `make test`, `dv/top/test_flush.py` |
| flush of a port holding 9,216-byte packets (9,432 cells at 16 ports) while every port runs at line rate and two overloaded ports drop at admission | other ports at least 99% of the ideal switch, `o_pkt_ready` high in every cycle, no ingress stall beyond the write grant latency | 16 ports: slowest measured port 0.9958, `o_pkt_ready` never low, no ingress stall, 0.44 cells per cycle dropped at admission; 4 ports: 1.0001, never low. Measured by `make check` (coverage run) on this build | `make test`, `dv/top/test_flush_release.py` |
| watchdog drop of a queue holding 9,216-byte packets (48 at 4 ports, 64 at 16) while every port receives 129-byte packets at line rate from the next port | every other class of the port and every other port at least 99% of the ideal switch, every packet sent into the queue counted once | passes at both ends: the other classes of the port 0.9995 to 1.0001 at 4 ports and 0.9999 at 16, every other port 0.9998 or more, 1 and 2 packets discarded in the 1,945- and 6,950-cycle windows, 48 and 64 packets counted in `DROP_COUNT` and `Q_DROP_COUNT`, the numbers the test sent into the queue. A class or port that receives no packet in a measured window fails the test. Each class is measured over windows whose ends are spread over one turn of the classes. Over the one window that opens with the storm (`watchdog_isolation_single_window`) the other classes read 1.0000 to 1.0005 at 4 ports and 0.9987 to 1.0000 at 16, and port 0 reads 0.9998 of the ideal switch at 16 ports. These figures were measured by `make check` (coverage run) on this build | `make test`, `dv/top/test_watchdog_isolation.py` |
| release share under one-beat packets at the bus rate on every port | release never starved | 1.67 inline and 0.31 release frees per cycle, assertion `a_rel_share` | `make test`, `dv/unit/test_egr.py` (`release_share`) |
| time from a shared packet's last copy to its last cell freed | at most the specification's 3 x NUM_PORTS + 7 x cells + 16 cycles | passes (the test requires the bound) | `make test`, `dv/top/test_mcast.py` (`mcast_sixteen_copies`) |
| pending queue full: diverted lossy unicast, lossless unicast and multicast with the reserve too small, and the reserve guarding lossless traffic | drops as the specification's decision rules say, `PENDING_FULL` set only for lossless | 5 lossy drops counted as the model at 4 ports; 636 of 1,945 lossless packets dropped at 16 ports against 637 from the model, with 10 unicast and 4 multicast probes dropped; at 4 ports 144 of 2,425 against 137 but no probe dropped, an expected failure (see known issues); no lossless loss with the reserve. The drop figures were confirmed by `make check` (coverage run) on this build | `make test`, `dv/top/test_pending_full.py` (the 16-port lossy and reserve cases in `make measure`) |
| rules of the specification first tested in this build: a multicast packet dropped by the ingress limit, two admissions into the last free cell, `o_rx_tready` under uniform traffic, a metadata word held long before its packet, a free and a charge to one group in one cycle, release behind other chains, the record hold-back of egress, a flush held by `i_tx_tready` low | as the model or the bound the specification states | pass at 4 ports; at 16 ports the cases added to `make test` and `free_and_charge` (`make measure`) passed in runs of their own; every cell of two 72-cell chains free 468 cycles after the last copy against a bound of 1,036 at 4 ports, of eight chains 544 against 4,096 at 16; the longest gap between a port's packets 10 cycles alone and 23 beside the other ports' discard records at 16 ports, where 48 more are allowed; `o_rx_tready` never low beyond the write grant latency at both ends | `make test`, `dv/top/test_spec_cases.py`, `dv/top/test_spec_egress.py` |
| every error bit at the top level, with `IRQ_STATUS`, mask, W1C and `o_irq` | set and cleared as the register description says | passes for all six bits at 4 ports and for `ERR_FL` at 16 ports; the other cases passed at 16 ports in `make measure` on this build; the reference-count half of `ERR_MCR` (`err_mcr_ref`) passed at both ends in runs of its own, its packet keeping its cells until reset and a later packet of the group replicated and freed without an error | `make test`, `dv/top/test_errors.py` |
| interrupt status, mask and clear of `FLUSH_DONE`, `HEADROOM_DROP` and `INIT_DONE` | as the register description says | `o_irq` follows each status change after 2 edges, and a flush write after 7, at both ends. Confirmed by `make check` (coverage run) on this build | `make test`, `dv/top/test_irq.py` |
| random soak over every feature: unicast of every class and multicast of every group size up to broadcast on the lossless and strict-priority classes, every priority group, lossy and lossless profiles, congestion drops and ECN marks, random pause and shapers, and in each of three rounds a flush of one port with shared multicast copies queued, a watchdog storm that drains a paused queue and a burst of short packets, then a drain, seeds 1 to 4 | every copy leaves once in flow order with its bytes or is counted once under a reason that can apply to it, lossless copies are lost only to a flush or storm that ended after they were taken, nothing leaves a flushed port after `FLUSH_DONE` and no copy decided during a flush or storm leaves, storm entry and end fall inside the watchdog windows of the programmed prescale, time limit and recovery, every ECN mark and every unmarked ECN-capable copy agrees with bounds on its queue's cells at the decision, `PEND_WATERMARK` is at least every `PEND_USED` read and at most 1,024, and after the drain `FREE_COUNT` is `NUM_CELLS`, `PEND_USED` and every count are zero, no error bit is set and no assertion fires | with these checks, seeds 1 to 4 pass at both ends in `make check` (coverage run) on this build, which measured the figures below. At 4 ports 2,937 to 3,122 packets (5,220 to 5,976 copies) in 90,000 cycles, at 16 ports 6,954 to 7,439 packets (38,776 to 44,796 copies) in 60,000 cycles. Storm entry came 96 to 800 cycles after its window opened and 231 to 1,288 cycles before the latest cycle that the test's backlog reads allow, and the storm ended 88 to 184 cycles after its recovery window opened and 34 to 178 cycles before it closed. Every ECN-capable copy that left was checked against the mark bounds, 1,934 to 2,140 in a 4-port run and 14,080 to 15,311 at 16 ports. Each was held to both bounds apart from 15 to 23 copies in each of seeds 2 to 4 at 16 ports, decided during a flush or storm, for which the test has no lower bound. In every run a bound came within 2 cells of its threshold. `PEND_WATERMARK` read 3 or 4 at 4 ports and 258 to 265 at 16 ports. Every drop reason but `DROP_HEADROOM` was counted in each 16-port run apart from seed 2, which counted no `DROP_DESC_POOL`, and every one but `DROP_HEADROOM` and `DROP_PENDING_FULL` at 4 ports, where the ports cannot offer copies faster than the pending queue passes them on. The multicast classes never drop at their queues, so a lost multicast packet is known to be dropped whole or copy by copy. Only a packet that lost every copy at the flushed port or the stormed queue is held to the counters by bounds. Each case took at most 60 s at 4 ports and 124 to 167 s at 16 ports in that run, two at a time | `make test`, `dv/top/test_soak.py` (`soak`) |
| every port flushed at once: the soak with a flush of every port in each round (seeds 1 and 2, the second in `make measure`), and a directed case with 40 two-copy packets queued per port while errored 9,216-byte packets arrive at the bus rate on every port | in the soak the checks of the row above, and in the directed case no copy leaves, `DROP_FLUSH` and every `Q_DROP_COUNT` equal the copies that the test queued, `DROP_ERROR` counts the errored packets, and no assertion fires. In both, no record waits and no run without room lasts past the specification's bounds, and the directed case at 16 ports withholds room at least once | with these checks the soak passes for seeds 1 and 2 at 4 ports and the directed case at 4 ports, with 160 copies of 80 packets flushed (`python3 -m pytest -q -n 2 dv/top/test_soak.py -k small`). At 16 ports the soak passes for seed 1, with up to 619 copies queued when a flush began, and the directed case passes with 640 copies of 320 packets flushed (`-k "test_soak_flush_all_full and 1 or test_flush_all_backlog and full"`). Seed 2 passed at both ends in `make measure` on this build with every check, its longest record wait counting every cycle 1 cycle at 4 ports and 10 at 16 ports, with room never withheld. With the record checks, seed 1 and the directed case pass at both ends, and `make check` (coverage run) on this build confirmed their figures in this row. The longest record wait counting every cycle was 1 cycle in both at 4 ports (bound 40,687) and 10 in the soak at 16 ports, none of which withheld room, and 526 in the directed case at 16 ports (bound 273,343), where room was withheld twice for up to 516 cycles in a row (bound 17,083) | `make test`, `dv/top/test_soak.py` (`soak_flush_all`, `flush_all_backlog`) |
| initialization sweep | at most NUM_CELLS/8 + 64 cycles | 2,053 cycles at 32,768 cells (bound 4,160), 261 at 4,096 (bound 576). Confirmed by `make check` (coverage run) on this build | `make test`, `dv/top/test_reset.py` |
| reset of an idle block (`reset_alone`) and in mid-traffic (`reset_restores_everything`), each with an APB access presented in the first cycle after reset | the access answered with its wait states, no ingress beat or word taken while `STATUS` shows the sweep, every register at its reset value, clean traffic after | passes at 4 ports in `make test` and at 16 ports in `make measure` on this build | `make test`, `dv/top/test_reset.py` |
| reset of exactly one cycle while egress sends, in cycles in which the queue manager returns a descriptor on lane 0, on both lanes and on neither, then every port shaper and the maximum shapers of one port at line rate with a burst of 11,284 bytes | every register and counter at its reset value, every new packet out, no assertion | passes at both ends, four resets per run, every new packet out within 2,608 cycles of a budget of 4,500 | `make test`, `dv/top/test_reset.py` (`reset_one_cycle_charge`) |

The shaping tests and `default_alpha_incast` flush their backlogs at the end
(`dv/top/flush_backlog.py`). The copies still waiting for a flushed port
when the `FLUSH` write completes are taken from the scoreboard. After the
write a port may finish the packet it had begun and send at most two
selected packets of each class, the most that the pause rule leaves
selected, and `DROP_FLUSH` must equal the waiting copies that never left.
When copies were dropped in congestion before the flush, the scoreboard
cannot tell them from waiting copies, and `DROP_FLUSH` is then held between
the waiting copies less every congestion drop and the waiting copies less
those passed over by a later copy of their flow. In `default_alpha_incast`
it is also held to the packets that the hot queue's bound from the model can
hold, plus the two selected packets that may have left the queue's count. In
the flush tests a port with no arrival in a measured window fails its ratio
check. In the `make test` cases of this build, run through pytest,
`default_alpha_incast` flushed 148 packets at 4 ports against bounds of 148
and 154, and 1,235 at 16 ports against 1,235 and 1,246. Three of the six
shaping cases at 4 ports and `max_shaper_rates` at 16 ports counted no
congestion drop and were held exactly, and the other three were held by the
bounds (known issue 42).

Proofs (`make formal`, every proof passes; the `tn_qm` proof of `make formal-qm` is described below the table):

| proof | property | engine, depth | CPU s |
|---|---|---|---|
| `tn_arb_n4`, `tn_arb_n16` | write grant within 8 cycles (16 requesters, 2 grants), with the grant registered | smtbmc yices, k-induction | 1, 8 |
| `tn_buf_grant_n4`, `tn_buf_grant_n16` | data read granted within `NUM_PORTS` cycles, link-only reads within one | abc pdr | 41, 73 |
| `tn_buf_link_n4`, `tn_buf_link_n16` | link and skip write queues hold at most 16 and 32 entries | smtbmc yices, k-induction depth 3 | 0, 4 |
| `tn_fl` | no cell allocated twice, free count plus cells handed out equals `NUM_CELLS`, a promised lane is offered in the next cycle (64 cells) | smtbmc bitwuzla, k-induction depth 2 | 303 |
| `tn_mcr_ref` | reference counts never underflow, count plus finished copies equals admitted copies (64 cells) | smtbmc bitwuzla, k-induction depth 1 | 11 |

`make formal-qm` proves descriptor conservation in `tn_qm` at 16 slots and 4
queues by k-induction of depth 1 (smtbmc bitwuzla). A shadow model in the
harness gives every slot an owner, which is the free list, an append lane or
a queue, and for a queued slot its place from the head. The proof shows that
every free slot is listed exactly once by the free list and every allocated
slot is held by exactly one append lane, that the places of each queue from
head to tail are held by distinct slots linked in order, and that the free
list, the append lanes and the queue lengths add up to the pool
(`a_slots_conserved`). The slot at each place is named by a map in the shadow
model. The members of a queue are not counted over the slots, because that
count stayed undecided after 23 CPU-minutes, and the map with distinct places
states the same fact.

The invariants are split into 15 tasks. Each task proves one invariant group
or one part of it and assumes the groups of the cycle before, and every
assumed group is proven by another task. `design` proves the unit's own
assertions and `a_slots_conserved` from the groups of the same cycle, so the
other tasks assume the unit's assertions one cycle back and do not assume the
count. A task that fails, stays undecided or runs past its limit of one hour
fails the target. Every task passed in one run of `make formal-qm JOBS=2` on
the RTL of this build, which took 13 minutes 49 seconds and 1,383 CPU-seconds
beside two layout runs on a machine of eight cores:

| task | invariants | CPU s |
|---|---|---|
| `free` | pointers, levels and cache counts of the free list stripes agree | 22 |
| `banks` | bank write queues keep room for the rows past the take stage, their ring pointers agree with their counts, `o_error` stays low | 23 |
| `heads` | a queue that is not empty has exactly one head state (cached, refetch, pick, read, RAM or return), which carries the link of the head slot | 137 |
| `design` | the unit's own assertions and `a_slots_conserved` | 24 |
| `input` | input queue entries per queue and lane, held, backlog and descriptor counts, the skid rule | 113 |
| `writes_lanes` | write lanes carry the link of their slot, and only the tail of a queue has no pool write | 85 |
| `writes_queues` | a pending pool write lies inside its bank write queue, whose sequence numbers agree with its count | 39 |
| `writes_pool` | the pool entry of a written slot holds its link | 36 |
| `writes_entries` | no later write of a slot waits behind its own, and the latest carries its link | 378 |
| `writes_rows` | a pending write sits at the row of its slot | 42 |
| `shadow_free` | free list entries are free slots, each free slot is listed once, each allocated slot is in one append lane, `a_slots_conserved` | 67 |
| `shadow_ends` | head and tail are the slots at the first and last place of the queue | 49 |
| `shadow_links` | every member lies within the length of its queue, and no two share a place | 113 |
| `shadow_members` | the map names a member at every place from head to tail | 91 |
| `shadow_chain` | the link of every member but the tail is the member at the next place | 164 |

The count assertion `a_slots_conserved` also runs in every `tn_qm` unit test.

Mutants (`make mutants`, table `dv/mutants/mutants.tsv`, deliberate test
faults applied to a copy of the RTL): the table holds 123 rows. 16 are
retired because a redesign removed or rewrote their lines, and the other 107
(55 in control logic, 52 in data) are all killed or proved equivalent, with
none waived. 93 are killed by the named testcases of their unit tests (row
103 by the testbench's cycle watchdog), 2 are proved equivalent with eqy
(rows 1 and 36), and 12 by a miter of both copies in SymbiYosys (rows 26, 65,
74 and 114 combinationally, rows 5, 11, 20, 59, 73, 107, 118 and 120 by
k-induction from reset with a relation between the copies' registers). Row
106 is retired with the round-based DWRR, row 122 puts a fault on the sign
test of the credit sum, row 121 on the pace test of egress, and row 123, put
by hand, on the hold of a port for its queue of largest deficit. The target
ends with these counts and fails on any row that is open, survives, does not
build or is not decided. The unmutated side of the miters is read again at
the start of every run, so that no miter compares against a side kept from
other RTL.

Rows 108 to 120 came back to the table on this build. Rows 108 to 118 put
the faults of the retired rows 7, 15, 16, 19, 22, 55, 60, 66, 78, 86 and 91
on the lines that now do their jobs, because those rows had lost their line
to a rewrite while their logic stayed in the design (row 108 sits in
`tn_ram_sp`, where the bank enable of row 7 moved). Earlier, rows 27, 34, 40
and 41 had been redrawn in place with a new fault under the same id, row 41
with `minus_to_plus`, which is not an operator of `draw_mutants.py`, and row
44 had been deleted while still open, its fault moving to row 91. Rows 119
and 120 hold the first faults of rows 34 and 41 again. Rows 12, 43
and 90 stay retired, because row 12's allocation take has no zero default
left and the faults of rows 43 and 90 are now that of row 105. Each
retired or redrawn row says in its note where its fault went. Rows 118 and
120 survive their testcases and are proved equivalent instead.

The whole table of 122 rows took 20 minutes and 20 CPU-minutes with `taskset -c 4,5
make mutants` (two rows at a time), from an empty compiler cache, on a
machine shared with other jobs. Inside `make check` it runs beside the
coverage run (times at the end of this section). Each worker
copies the RTL into a slot folder of its own, so the models built in one
slot differ only in the faulted module and ccache compiles little else
again. Of row 14, run after row 13 in the same slot (`python3
dv/mutants/run_mutants.py 13`, then `14`, one job), `tn_adm` compiled 3 of
its 23 objects again, in 7.9 CPU-seconds against 35.6 for the first build.

| unit | live rows | killed | eqy | miter | waived | retired |
|---|---|---|---|---|---|---|
| `tn_adm` | 16 | 16 | 0 | 0 | 0 | 3 |
| `tn_arb` | 5 | 3 | 2 | 0 | 0 | 0 |
| `tn_buf` | 13 | 11 | 0 | 2 | 0 | 3 |
| `tn_csr` | 12 | 12 | 0 | 0 | 0 | 0 |
| `tn_egr` | 14 | 13 | 0 | 1 | 0 | 1 |
| `tn_fl` | 5 | 4 | 0 | 1 | 0 | 0 |
| `tn_ing` | 5 | 4 | 0 | 1 | 0 | 1 |
| `tn_mcr` | 10 | 8 | 0 | 2 | 0 | 0 |
| `tn_qm` | 12 | 10 | 0 | 2 | 0 | 2 |
| `tn_sch` | 8 | 6 | 0 | 2 | 0 | 6 |
| `tn_wd` | 7 | 6 | 0 | 1 | 0 | 0 |

Coverage (line and branch coverage of Verilator 5.052 over the tests of
`make test` at both parameter ends) was taken by the run of `make check`
through `.ci/run` on four cores described at the end of this section. Every
test passed apart from the six marked as expected failures
(`pending_full_lossless` at 4 ports, `egress_short_packets` at both ends,
`uniform_offered` at 16 ports and `uniform_mesh` at both ends over the
short random mix, known issues 8, 10, 36 and 37). Every unit is above the 90% target for lines and
branches, and all 76 counted top-level cover points were hit. The 4 points
excluded in `dv/top/cover.py` cannot be raised by the design, and the two
entries of `dv/coverage/exclusions` give their reasons in the file. The RTL
has no cover statements of its own. Toggles were not collected in that run.

| unit | lines | branches |
|---|---|---|
| tn_adm | 147/147 (100.0%) | 152/154 (98.7%) |
| tn_arb | 28/28 (100.0%) | 24/24 (100.0%) |
| tn_buf | 54/54 (100.0%) | 69/70 (98.6%) |
| tn_csr | 186/198 (93.9%) | 150/150 (100.0%) |
| tn_egr | 71/71 (100.0%) | 157/158 (99.4%) |
| tn_fl | 48/48 (100.0%) | 48/48 (100.0%) |
| tn_ing | 25/25 (100.0%) | 72/72 (100.0%) |
| tn_init | 2/2 (100.0%) | 6/6 (100.0%) |
| tn_mcr | 55/55 (100.0%) | 58/58 (100.0%) |
| tn_pkg | 2/2 (100.0%) | none |
| tn_qm | 88/91 (96.7%) | 80/82 (97.6%) |
| tn_ram | 35/35 (100.0%) | 57/58 (98.3%) |
| tn_sch | 83/85 (97.6%) | 62/62 (100.0%) |
| tn_top | 3/3 (100.0%) | none |
| tn_wd | 9/9 (100.0%) | 24/24 (100.0%) |

Of the 24 line and branch points left unhit, 8 are in the constant
functions that give the reset value of the `tn_csr` shadow configuration
and the scan masks of `tn_qm`, which run at elaboration only, and 9 are the
empty defaults of register-field cases in `tn_csr` that the address decode
never reaches. The other 7 are the two saturating exits of the pending
count in `tn_adm_pend`, a write to a row still waiting in the link queue of
`tn_buf_link`, the partial-write mask of one macro arrangement of `tn_ram_1r1w`, which no
tested instance uses with partial writes, the saturation of a DWRR deficit at
either bound in `tn_sch` (two lines), which `a_deficit_range` holds is never reached,
and one side of the finished-copy record condition at line 456 of `tn_egr.sv`.

Synthesis at full size (16 ports, 32,768 cells, 8 classes, 4,096 groups,
each unit mapped on its own with its per-port blocks mapped once, ASAP7 WC
corner, 2,353 ps clock, ideal clock, no wires, ports at 20% of the period),
measured by one run of `make synth` from start to end over all 13 units on
the RTL of this build before the scheduler changes and the read pace of
egress, in 49 minutes, one unit at a time on two threads. The `tn_sch` row
is of the final RTL. Every unit meets setup, `tn_sch` with the least slack
(+275 ps, below the 300 ps margin kept elsewhere, known issue 47).
The full tables, the largest structures of each unit and the connection
check are in `syn/README`.

| unit | cells | flops | macros | worst setup slack (ps) | note |
|---|---|---|---|---|---|
| tn_arb | 912 | 58 | 0 | +608 | grant registered, was +304 |
| tn_wd | 5,737 | 771 | 1 regfile | +1,011 | |
| tn_fl | 23,395 | 2,704 | 64 regfile | +1,059 | allocation promised a cycle ahead |
| tn_sch | 225,778 | 11,940 | 0 | +275 | DWRR by the largest deficit, measured by `make synth-units UNITS=tn_sch TN_SIZE=full` on the final RTL (+508 ps register to register); 137,069 cells and +462 ps with round-based DWRR |
| tn_csr | 216,786 | 39,229 | 1 regfile | +966 | |
| tn_adm | 624,316 | 26,011 | 0 | +811 | was 629,759 cells and +192 ps before the third timing attempt |
| tn_mcr | 28,725 | 5,182 | 64 regfile | +1,067 | |
| tn_qm | 344,883 | 42,119 | 576 regfile | +784 | own logic 179,555 cells, was 366,099; unit was 531,389 cells and -994 ps |
| tn_egr with 16 `tn_egr_port` | 671,280 | 99,101 | 0 | +909 | |
| tn_buf | 550,016 | 33,109 | 512 ram, 192 regfile | +579 | was -1,475 ps |
| tn_ing with 16 `tn_ing_port` | 303,123 | 55,565 | 0 | +945 | |

The whole netlist of `tn_top` was not timed with OpenSTA. Instead each unit
reports the arrival and required times at its ports, and the connection
check (`syn/port_budget.py`, the last step of `make synth`) adds them along
every path through the units with a margin of 300 ps. It passes. Of the 105
connections between units, 104 are timed and every one has at least 834 ps
to spare, the least on `u_csr.o_sch_cfg` to `u_sch.i_sch_cfg`, and one ends
at an input that reaches no register (`u_fl.i_bank_free`, read by an
assertion only). Inputs are timed in groups of 2,000 ports, so that the
port figures of `tn_sch` took 37 seconds in that run (`syn/README`,
Connections between units).

Layout (`make pnr`, small size, through detailed route, each run with
`make pnr PARTITIONS="<partitions>"` in a copy of the repository of its own,
two or three at a time, and the table of `syn/pnr_table.py` over each run).
A run is signed off when every net is routed, detailed route leaves no
violation, and setup and hold have no negative slack at either corner, with
hold timed against a clock uncertainty of 10 ps (`syn/README`, Constraints).
The runs of this build below were made with that sign-off on the final RTL.

| run | cells | area (um^2) | utilization | setup WC (ps) | hold WC (ps) | setup BC (ps) | hold BC (ps) | DRC errors | unrouted nets | wire (um) | signed off |
|---|---|---|---|---|---|---|---|---|---|---|---|
| tn_sch | 27,034 | 3,353 | 42% | +398.2 | +60.6 | +1,185.0 | +26.1 | 0 | 0 | 147,411 | yes |
| tn_egr_port | 32,503 | 4,716 | 32% | +1,032.5 | +84.0 | +1,469.5 | +37.4 | 0 | 0 | 172,732 | yes |
| tn_egr_rel | 26,288 | 3,563 | 41% | +798.8 | +89.8 | +1,161.6 | +40.3 | 0 | 0 | 114,755 | yes |
| tn_qm_free | 5,821 | 3,103 | 41% | +1,035.2 | +66.8 | +1,240.3 | +13.0 | 0 | 0 | 37,394 | yes |
| tn_arb | 199 | 26 | 48% | +1,444 | +142 | +1,664 | +66 | 0 | 0 | 525 | yes |
| tn_adm_pool | 1,617 | 199 | 42% | +1,175.6 | +103.1 | +1,540.2 | +84.5 | 0 | 0 | 4,430 | yes |
| tn_adm_pend | 3,919 | 506 | 43% | +808.3 | +90.9 | +1,122.6 | +41.2 | 0 | 0 | 13,215 | yes |
| tn_wd | 4,651 | 639 | 42% | +1,041.2 | +93.1 | +1,474.3 | +41.6 | 0 | 0 | 16,556 | yes |
| tn_ram_1r1w | 6,803 | 1,004 | 41% | +979.9 | +89.0 | +1,455.3 | +39.9 | 0 | 0 | 24,996 | yes |
| tn_mcr_grp | 7,522 | 1,028 | 41% | +1,063.0 | +79.0 | +1,483.0 | +34.9 | 0 | 0 | 32,497 | yes |
| tn_adm_queue_port | 9,100 | 1,040 | 43% | +532.8 | +94.6 | +1,232.5 | +43.0 | 0 | 0 | 33,195 | yes |
| tn_adm_queue | 9,288 | 1,123 | 43% | +433.2 | +96.5 | +943.5 | +44.1 | 0 | 0 | 37,613 | yes |
| tn_fl | 13,711 | 4,256 | 32% | +1,035.3 | +53.0 | +1,472.4 | -1.9 | 0 | 0 | 86,305 | no, hold at BC |
| tn_mcr_pend | 11,343 | 6,043 | 41% | +1,116.3 | +49.9 | +1,294.6 | -4.0 | 0 | 0 | 151,663 | no, hold at BC |

`tn_fl` misses hold at BC by 1.9 ps after two runs, the second with the
flow repairing hold to 15 ps beyond the uncertainty (the first, with the
repair aimed at zero, missed by 4.0 ps), so it holds by 8.1 ps without the
uncertainty. `tn_mcr_pend` misses it by 4.0 ps after two runs, the second
with the same repair margin (the first missed by 4.8 ps), so it holds by
6.0 ps without the uncertainty. `tn_adm_pool`, `tn_adm_pend`, `tn_wd`,
`tn_ram_1r1w`, `tn_mcr_grp`, `tn_mcr_pend`, `tn_adm_queue_port` and
`tn_adm_queue` were laid out again for the new sign-off, with their logic of the earlier runs. The partitions below
were laid out on earlier builds whose logic they share with this one, and
were timed for setup at WC and for hold at BC only, without the hold
uncertainty, so none of them is signed off by the rule above. The split
unit `tn_mcr` was laid out with its 18 blocks (16 `tn_ram_1r1w`) from the
earlier runs of its three partitions.

| run | cells | blocks | area (um^2) | utilization | setup at WC (ps) | hold at BC (ps) | DRC errors | unrouted nets | wire (um) |
|---|---|---|---|---|---|---|---|---|---|
| tn_mcr (blocks) | 4,869 | 18 | 65,784 | 25% | +250 | +34 | 0 | 0 | 132,892 |
| tn_csr_cnt | 18,079 | 0 | 2,524 | 43% | +1,009 | +47 | 0 | 0 | 106,255 |
| tn_ing_port | 16,134 | 0 | 2,490 | 42% | +692 | +48 | 0 | 0 | 78,281 |
| tn_csr_cfg | 21,921 | 0 | 3,132 | 32% | +991 | +56 | 0 | 0 | 141,434 |
| tn_adm_ing | 32,100 | 0 | 4,233 | 31% | +827 | +48 | 0 | 0 | 179,668 |
| tn_csr_sch | 15,689 | 0 | 2,366 | 43% | +978 | +56 | 0 | 0 | 120,127 |
| tn_qm_fifo | 14,446 | 0 | 1,969 | 42% | +1,055 | +52 | 0 | 0 | 64,149 |
| tn_qm_bank | 11,186 | 0 | 3,772 | 41% | +938 | +21 | 0 | 0 | 80,968 |

`tn_qm_fifo` and `tn_qm_bank` were laid out with the platform's grid
before the M7 supply pins were added, so their abstracts cannot be used by
their units. `tn_buf_bank` and the six other split units are not routed,
and `tn_ing` was stopped in detailed route (known issue 2).

Gate level (Icarus Verilog with the ASAP7 cell models, every flop starting
at X with reset the only initialization, small size). In one run of `make
gate` from start to end on the final RTL, in a clean copy of the
repository, the netlist of `tn_top` assembled from its units (955,218
cells, 136,316 flops, 64 RAM and 120 regfile macros) left reset from X with
every control output and every macro enable known through 1,000 idle
cycles, and passed the `broadcast` smoke test through the top-level
environment with no wrapper. The whole target took 27 minutes 39 seconds
beside `.ci/run` and three layout runs. An earlier run peaked at 8.2 GB.
`make gate-units` ran on the final RTL for both netlists: `tn_egr_port`
passed its reset check and all 17 testcases, and `tn_sch` (26,679 cells)
its reset check and all 13 testcases, in a test step of 28 minutes 40
seconds (`syn/README`, Gate level).

`make check` through `.ci/run` on a clean clone with an empty HOME passed on
the final RTL and tests, on four of the eight cores of the
build machine (`taskset -c 0-3 bash .ci/run`, so `JOBS=4`), in 34 minutes
21 seconds beside three layout runs.
It passed lint, elaboration and the 8 proofs, and 319 tests with the
six expected failures of known issues 8, 10, 36 and 37, each accepted only
on its documented shortfall. Every unit met the coverage gate, all 76
counted cover points were hit, and all 107 live mutants were killed (93) or
proved equivalent (2 by eqy, 12 by the miter). The two-core run, which is
of the RTL before the scheduler and egress changes, is given in known issue
38.

## Known issues

One list holds unbuilt features, missed targets, failing tests and
weaknesses found by review, by tests or by analysis.

Unbuilt or not run:

1. The top level is not assembled from the units as blocks, so the logic
   of `tn_top` itself (36 gates) is in no layout, and the whole netlist of
   `tn_top` was not timed with OpenSTA. Timing between units rests on the
   connection check of `make synth`, which passed on this build.
2. Layout is not complete (`make pnr`, small size), so `make pnr` over the
   whole list fails. The sign-off times setup and hold at both corners with
   a hold uncertainty of 10 ps. `tn_sch`, `tn_egr_port`, `tn_egr_rel`,
   `tn_qm_free`, `tn_arb`, `tn_adm_pool`, `tn_adm_pend`, `tn_wd`,
   `tn_ram_1r1w`, `tn_mcr_grp`, `tn_adm_queue_port` and `tn_adm_queue`
   pass. `tn_fl` misses
   hold at BC by 1.9 ps and `tn_mcr_pend` by 4.0 ps, each after two runs,
   the second with hold repaired to 15 ps beyond the uncertainty, so the
   repair does not survive detailed route there. The other eight partitions
   (`tn_ing_port`, `tn_adm_ing`, `tn_csr_cfg`, `tn_csr_cnt`,
   `tn_csr_sch`, `tn_qm_fifo`, `tn_qm_bank` and `tn_buf_bank`) keep figures of earlier builds (setup at WC and hold at BC
   without the uncertainty), and must be laid out again to be signed off.
   `tn_qm_fifo` and `tn_qm_bank` also have the platform's grid only, whose
   abstracts a unit cannot supply, and `tn_buf_bank` has no routed layout on
   any RTL. Of the seven split units only `tn_mcr` was routed, on earlier
   runs of its partitions. `tn_ing` was taken through global route with no
   overflow and +522 ps, and its detailed route was stopped twice to leave
   memory to other runs. `tn_egr` was run twice with its five blocks from
   partitions of the final RTL and has no routed layout. The first run
   stayed in routability-driven global placement for 1 hour 40 minutes. The
   second, with that mode off, placed in 15 minutes, met setup after clock
   tree synthesis (+84.8 ps at WC), and ended global route with no overflow
   after 28 of its 30 extra iterations (60 minutes), but the buffering
   after global route had 6,357 of its 29,357 nets left after 75 minutes
   and the run was stopped there (`syn/README`, Split unit runs). `tn_csr`,
   `tn_adm`, `tn_qm` and `tn_buf` have not been laid out as split units. A
   split unit needs every one of its partitions laid out in the same work
   folder first. It has taken up to 19 GB in detailed route and a partition
   up to 12.7 GB, so on a machine of 24 GB a split unit can run beside small
   partitions only.
3. The gate-level requirement is shown at the small size only, on a
   netlist of `tn_top` assembled from its units mapped with their
   hierarchy (`make gate`, `syn/README`). That netlist is not the flat
   mapping of `make synth-units` and `make pnr`. Each Icarus compile of it
   holds about 8.2 GB, so about 11 GB must be available when the test step
   of `make gate` starts.
4. `tn_qm` descriptor conservation is proven at 16 slots and 4 queues only
   (`make formal-qm`). At the full size it rests on that proof, simulation,
   `ERR_QM` and the count assertion `a_slots_conserved`, which runs in every
   `tn_qm` unit test. The proof is outside `make check` for its run time.
5. `make coverage` gates lines and branches only. Toggle coverage is
   reported but not gated, and `make check` does not collect it. Cover
   points credit a congestion drop to a class only when the drop counters cannot be explained by the lost packets of
   other classes, and scheduler outcomes are inferred from the waiting
   classes and the active settings, not read from the scheduler.
6. Six miter proofs of `make mutants` hold at a reduced size only: rows 20
   and 65 at 4 ports, 4,096 cells and 4 classes, row 114 at 4 ports and
   4,096 cells, and rows 107, 118 and 120 at 4 ports and 4 classes. That of
   row 59 covers the 16-entry link queue only, and the miter leaves out
   assertions.

Missed targets and failing checks:

7. Two area budgets are missed after two attempts each, which were measured
   with `make synth-units UNITS=<unit> TN_SIZE=full`. `tn_sch` has 225,778
   cells against 79,700 (was 239,045, 160,129 after the first attempt and
   137,069 after the second), most of it the 16-way multiplexers of the
   bucket sweep and, since DWRR selects by the largest deficit, the deficit
   compare matrices, the credit sums and one credit adder per queue (88,709
   cells more than with round-based DWRR), and `tn_adm` has 571,073 against 350,000 (was 700,551, then
   577,905 after the first attempt, 629,759 after the timing fixes and
   624,316 before its ingress profile fields were held per (port, priority
   group), with +823 ps of setup slack at 425 MHz). Its per (port, priority
   group) and per-queue counters still compute every check in every entry,
   and the held profile fields are 13,184 flops (the unit's flops rose from
   26,011 to 38,321). The units add up to about 2.9 million cells at full
   size, of which `tn_egr` (671,280), `tn_adm`, `tn_buf` (550,016, most of
   its area in the 704 macros), `tn_qm` (344,883), `tn_ing` (303,123) and
   `tn_csr` (216,786) are the largest. The shadow configuration of `tn_csr`
   (15,915 flops) is kept in flops for an atomic commit.
8. At 4 ports the lossless case of `dv/top/test_pending_full.py` fails its
   own stimulus check and is marked as a strict expected failure: no probe
   of port 0 is dropped while the pending queue is full (144 flood packets
   dropped against 137 from the model, `PEND_WATERMARK` at 1,022). The test
   raises `ExpectedShortfall` (`dv/top/tn_env.py`) for this shortfall once
   every other check has passed, and the mark accepts no other exception,
   so a further failing check, a time-out or a crash fails the case. The
   case passes at 16 ports. See item 31 for the fairness of freed entries.
9. The headroom formula is not tight. With a line-rate partner sending
   129-byte frames, a lossless group used at most 342 cells of the formula's
   351 at both ends, so a headroom of 350 cells drops nothing. Runs with
   smaller headrooms used fewer cells, and the first drops appear at 339 (`dv/top/test_headroom.py`). The formula is safe but
   about 9 cells generous.
10. At 4 ports `egress_short_packets` of `dv/top/test_spec_egress.py` fails
    and is marked as a strict expected failure. A port with a backlog of 40
    packets of 8 bytes spread over every class sends one every 6.4 cycles
    (250 cycles for the 40 in `make coverage`), where the line rate with
    preamble and gap needs one every 3.8 (149 cycles). The specification
    asks for line rate from 64 bytes, the smallest size of the requirements,
    so the case checks beyond it and stays as it was written. It fails in the
    same way at 16 ports (250 cycles), where it is also an expected failure.
    As in item 8, the test raises `ExpectedShortfall` for a span above the
    line rate once its other checks have passed, and the mark accepts
    nothing else. A span above the 250 cycles measured is an ordinary
    failure. With the strict mark the span was 250 cycles again at both
    ends (`python3 -m pytest dv/top/test_spec_egress.py -k
    egress_short_packets`).

Weaknesses:

11. While its port sends other classes, a queue that the watchdog drains is
    discarded at one packet in 4,096 cycles, as the specification states, so
    its cells stay in the buffer longer than under a flush. A discard takes
    no line time when the drained packet was doomed before it read a cell
    and finds a release credit and an empty record register. It still stops
    the port for a few cycles when the packet was selected before its queue
    was drained and had begun to read, or when a multicast record of the
    same port or a missing credit holds it at the front. The flush rate of
    the specification holds only while admission drops nothing. Chains
    dropped at admission are released first, and discarded chains then get
    at least one in eight release steps per lane.
12. `tn_fl` promises an allocation only while at least three banks will
    still hold a cell after a pop (four for both lanes), so up to about 12
    free cells are not offered when the buffer is nearly full
    (`dv/unit/test_fl.py`, `promised_takes`). Its input `i_bank_free` is read
    by an assertion only.
13. The DWRR share bound is measured in `dv/unit/test_sch.py` with one seed
    per case, over quanta of 64 to 4,096 bytes at ratios up to 1:16, groups
    of four and eight queues, and fixed sizes of 64 to 1,518 bytes and random
    ones, and at the top level (`dv/top/test_dwrr_bus.py`) for three
    settings only, not over every setting the specification allows. Of the
    top-level cases only `dwrr_bus_64` fails on the scheduler that took the
    largest deficit among the eligible queues. With 64 to 128-byte packets
    that scheduler kept every share within 0.01 in every stimulus tried, so
    a failure of it with such packets, with class 1 at 0.48 against 0.67,
    was not reproduced and the mixed-size cases do not guard against it. Sizes below 256
    bytes are run with the bench's egress at the bus rate of 8 bytes per
    cycle, because at four times line rate a queue of such packets is asked
    for one more often than the queue manager can give it one, and with the
    scheduler that took the largest deficit among the eligible queues only
    its share then fell to about half of its weight. The bench was not run
    at that rate with the final scheduler. At 16 ports the short packets are
    paced by the two dequeue lanes as well. Shares beside a queue held by its
    maximum shaper are not measured. A queue whose deficit reaches 65,536
    bytes takes no more credit, so a queue that cannot be dequeued as fast
    as its share asks gives the rest to the others.
14. `free_and_charge` of `dv/top/test_spec_cases.py` runs at 16 ports in
    `make measure` only, because its run there took 87 and 95 seconds in two
    runs on a loaded machine. Every other case of `dv/top/test_spec_cases.py` and
    `dv/top/test_spec_egress.py` runs at both ends in `make test`.
15. The pace hold of egress judges a port ahead of line rate from its reads
    alone. A port that filled its buffer early, as every port does when a
    pause ends, can be held from the first read of its next packet for
    longer than its unsent data lasts. With the egress RTL of this build and
    the scheduler before its strict-priority and DWRR changes, one port of
    16 behind MACs that take beats at exactly the line rate sent 7.351 wire
    bytes per cycle against the line rate of 7.353 in `rate_release_mac` of
    `dv/top/test_priority_rate.py`, its third packet starting 8 cycles late.
    With the final scheduler the case sends 7.362 on every port and passes
    with the same hold, probably because the selections come at other times,
    which was not examined. Judging a port by the data it holds unsent lifts
    that delay, but the skid then reaches the full hold, which holds every
    port below line rate. The full hold of every port from 10 skid entries
    is argued, not proven, never to engage at line-rate load. One-beat
    packets at the bus rate on every port are held to 1.67 inline frees per
    cycle beside 0.31 release frees (`release_share`).
16. The release-time bound is checked through `FREE_COUNT` in
    `mcast_sixteen_copies`, not chain by chain.
17. The error testcases hold a register for one cycle and give it back its
    value, with assertions off for two edges, so what a unit does after a
    real fault is exercised only by `err_mcr_ref`. That case raises the
    reference-count half of `ERR_MCR` by setting the copies of one reference
    update to zero, and keeps the assertions off until `tn_mcr` raises its
    error, because the assertion of `tn_mcr_ref` on the same condition fires
    after the two edges.
18. After a pending-queue overflow the dropped packet is never sent or
    released, and a write into a full link or skip queue of `tn_buf`
    overwrites a waiting entry, so `PEND_USED`, `FREE_COUNT` and the chains
    stay wrong until reset, as the register description says.
19. The RAM wrappers pack narrow entries several to a fakeregfile word and
    rely on the bits outside the write mask keeping their value. The mask is
    taken as active high from the pin name `wmask_in`, because neither the
    LEF nor the Liberty file gives its function. The poison word for a
    same-address read and write exists in simulation only, and the proofs
    read the wrappers with `SYNTHESIS` defined.
20. A double free is detected in hardware only when its bank would overflow
    (`ERR_FL`). Any other double free is caught only in simulation, by the
    ownership checker bound into every test that contains `tn_fl`.
21. The ingress accounting, XOFF and doom take a new ingress profile or
    profile select up to `NUM_PORTS * NUM_CLASSES + 1` cycles after the
    decisions do (129 cycles at full size), because each (port, group) holds
    its profile fields and a sweep rewrites one (port, group) per cycle.
    Until then a group keeps its old profile index, whose XOFF and lossy doom
    thresholds already follow the committed `alpha` and `xoff`. A shaper
    turned on or off by a commit is seen by the scheduler one cycle late,
    because the shaper-on bits are registered for timing.
22. A queue or port with a shaper on can be selected at most once every
    four cycles, which is above line rate for 64-byte packets but leaves no
    margin at the bus rate. Shaper accuracy assumes a burst of at least one
    maximum packet plus the tokens of 8 + NUM_PORTS cycles.
23. The descriptor free list of `tn_qm` is one list striped over four RAMs
    rather than banked with the pool, and a head refetch takes a registered
    bank pick and one of two read lanes with no read bypass, so one queue can
    be dequeued at most once every seven cycles, within the one in eight
    required (`dv/unit/test_qm.py`, `one_queue_rate`).
24. The link and skip write-queue bounds of `tn_buf` are proven over an
    abstract ingress model that counts ports, not over the real cellizers.
25. The top-level scoreboard identifies frames shorter than 7 bytes by
    content and order.
26. The `PENDING_FULL` interrupt and counter saturation are tested in the
    register block's unit test only, because a saturating 32-bit counter is
    out of reach of a top-level run.
27. The `tn_mcr_ref` proof harness has a formal-only environment and is not
    run in Verilator. The unit's own no-underflow assertion runs in every
    simulation.
28. The watchdog visits one queue per cycle, so storm entry and restore can
    come up to 2 x NUM_QUEUES - 2 cycles (254 cycles, 0.6 us) later than an
    exact timer would give. The specification gives the window.
29. `COUNTER_SAT` for `Q_DROP_COUNT` and `Q_MARK_COUNT` can be set up to
    2 x NUM_QUEUES cycles after the counter reaches its top, because these
    counters are folded into their RAM by a sweep.
30. `tn_ram_1r1w` with a latency of one cycle still takes its read address
    from the user's logic to every macro (up to 16). Its enable copies are
    reset, but its address and data copies are not, so the contents of a
    macro are unknown until written, and every user sweeps the RAM or forms
    entries before reading them.
31. A lossless packet can be dropped as `DROP_PENDING_FULL` while
    `PEND_WATERMARK` reads 1,022 at 4 ports, because a decision sees a
    released entry up to two cycles late. With the pending queue full under
    periodic traffic, freed entries can go to the same ports in every grant
    rotation (the specification does not ask for it, and no test measures
    it). The specification gives no fairness between ports for pending
    entries. At 4 ports the lossless fill of `test_pending_full` keeps a thin
    margin to the descriptor pool, so a change of egress rate could turn its
    drops into `DROP_DESC_POOL`.
32. Full-size synthesis of `tn_adm`, `tn_ing` and `tn_egr` relies on
    slang's instance caching (`--disable-instance-caching=false`), which
    upstream calls experimental. Without it each of the 16 port blocks is
    mapped on its own.
33. The `tn_qm` proof harness has 694 lines and a local macro, above the
    size at which a file is split.
34. `tn_adm` counts the copies of its output stage in several places: in
    every slice of `tn_adm_pool`, in every `tn_adm_queue_port` and in
    `tn_adm_queue` for the descriptor count. Each count is taken from
    registers kept beside its user for timing, so the adders are repeated.
35. Records of finished copies wait at most `NUM_PORTS` - 1 cycles in
    which the release engine has room. Room is withheld only while answers
    with `last` set have filled the admission queue past 28 chains, and then
    every port's records wait, and with them the next packet of each port
    that holds one. The specification bounds a run without room at 7,867 +
    576 x `NUM_PORTS` cycles (17,083 at 16 ports, 10,171 at 4), which
    `a_withheld_run` of `tn_egr_rel` holds in every test, and a record's
    wait counting every cycle at `NUM_PORTS` x (7,868 + 576 x
    `NUM_PORTS`) - 1 cycles (273,343 at 16 ports, 40,687 at 4). The run
    bound allows for every release walker holding a chain of a 9,216-byte
    packet and release freeing one cell in every 4 cycles. A port that sends
    multicast copies or discards packets can therefore stay below line rate
    for that long, which the specification states as an exception to its
    line-rate rule. The length of a run does not depend on the depth of
    the admission queue, so a deeper queue would not shorten it.
    `answer_flood` of `dv/unit/test_egr_flood.py` measured up to 24 cycles
    in a row without room and a record wait of 42 cycles counting every
    cycle at 16 ports. Without the room rule the queue could overflow and
    lose a chain of cells. The bound assumes that link-only reads are
    granted within one cycle, and `a_withheld_run` takes the release period
    of 4 cycles and the link latency of 5 from constants of `tn_egr_rel`
    that repeat those of `tn_egr` and `tn_buf`.
36. The uniform figure of the requirements, 99.5% of offered bytes delivered
    over 20,000 cycles, is not met at 16 ports at any size. Delivered over
    offered bytes ranges from 0.8459 (9,216 bytes) to 0.9878 (64 bytes), and
    an ideal output-queued switch fed the same arrivals reaches the same
    quotient to within 0.0009 over 20,000 cycles, so the shortfall comes from
    the traffic. At load 1 with uniform destinations every output is loaded
    to its line rate on average and oversubscribed at times, and the backlog
    that builds up is still queued when the window closes. Long packets make
    the backlog larger. `test_uniform_offered_full` of `dv/top/test_top.py`
    checks the requirement's quotient as written and is marked as an expected
    failure at every size, with its figures in the reason. The mark is
    strict and accepts only a run in which this quotient alone failed, every
    other check passed and the design delivered at least 0.995 of the ideal
    switch. The design's own figure against the ideal switch is at least
    0.9985 in every run. The fully meshed pattern of `uniform_mesh` meets
    the target at every fixed size (see Measured results).
37. With the random mix, the fully meshed runs of `uniform_mesh`
    (`dv/top/test_top.py`) miss the uniform figure of the requirements.
    Delivered over offered bytes is 0.9036 over 20,000 cycles at 16 ports,
    and 0.9054 and 0.8964 over 8,000 cycles at 4 and 16 ports. The ideal
    output-queued switch fed the same arrivals reaches the same quotient to
    within 0.0003. Each port draws its own sizes, so the ports fall out of
    step in their rotation and an output receives more than its line rate at
    times. The three cases are marked as expected failures with their
    figures in the reason, under the same strict mark as known issue 36. No
    other destination rule was tried for the mix.
38. `make check` is above the half hour that the requirements aim at on two
    cores, and was not timed on two cores on the final RTL, which runs 319
    tests against the 250 of the run below (the scheduler's share cases,
    the strict-priority, line-rate, top-level DWRR and one-cycle reset
    cases and the egress pace case among the new ones). The four-core
    `.ci/run` of 34 minutes 21 seconds (end of Measured results) took 126
    CPU-minutes of user time.
    On the RTL before those changes, `taskset -c 0,1 make check JOBS=2` in a
    clean copy of the repository passed in 44 minutes 30 seconds (82 CPU-
    minutes of user time), with every other job of the machine kept off its
    two cores. Its coverage run took 44 minutes 23 seconds for 250 tests and
    6 expected failures, and the lint, elaboration, proof and mutant chain
    ran beside it on one job. On an earlier build, before the soak, the
    fully meshed and offered-bytes cases and the cocotbext-axi stream
    models, it took 34 minutes 31 seconds. About two thirds of the CPU time
    of a top-level run is spent in Python (`perf record` of
    `test_uniform_small[mix-short]`), and the two top-level model builds
    take 190 and 393 CPU-seconds from an empty compiler cache at 4 and 16
    ports. The coverage run builds 50 models, none of them twice, and ccache
    serves the Verilator runtime to every model after the first.
39. `finish_fair` (`dv/top/test_finish_fair.py`) sees a finished-copy
    record only through `fin_ready` of `tn_egr`, which shows no record while
    room is withheld, so a record that reaches its port during a run without
    room is counted from the first cycle with room after it. The
    specification bounds both a run without room and a record's wait
    counting every cycle (known issue 35). `a_withheld_run` holds the first
    bound in every test, and `answer_flood` (`dv/unit/test_egr_flood.py`)
    checks both from the record registers of the ports, which the top-level
    tests do not read. `finish_fair`, `flush_all_backlog` and
    `soak_flush_all` (`dv/top/test_soak.py`) check every record's wait
    counting every cycle and every run without room against both bounds,
    through the record probe of `dv/top/flush_backlog.py`. A record that was
    waiting when room fell is counted on through the run, because no record
    is taken without room. `flush_all_backlog` at 16 ports fails if it does
    not withhold room, and it saw two runs, the longest of 516 cycles, and a
    record wait of 526 cycles. The other cases never withhold room (known
    issue 44).
40. The lower-group check of `shaped_out` (`dv/top/test_corners.py`) requires
    line rate from the start of the lower group's backlog to the end of the
    window, less the wire bytes that the shaped queue was seen to send and
    one packet cut by the end of the window. The backlog is taken to start at
    the later of the port's first beat and 22 cycles after the last beat of
    the lower group's first packet, because the specification gives no
    latency from a decision to the first beat. A fault that delays the
    port's first packet is therefore not seen by this check. The port runs
    at the bus rate in this test, above the line rate that the bound
    assumes, so the lower group sent 55,368 wire bytes against a bound of
    49,481 at both ends, and a fault that costs it less than about 800
    cycles of line time passes.
41. The soak checks ECN marks through bounds on the queue's cells at each
    decision, because the testbench cannot see that count. The bounds take a
    decision to follow its packet's last beat by at most 22 cycles (the write
    grant and charge bounds under Doom), which the specification implies but
    does not state, and a copy decided during a flush or storm gets no lower
    bound. The latest storm entry is bounded from the test's reads of
    `Q_DESC` and `PEND_USED` every 100 cycles, so that side of the window was
    checked up to 1,288 cycles looser than an exact start would give.
42. Where copies were dropped in congestion before the flush,
    `check_flushed_drops` (`dv/top/flush_backlog.py`) holds `DROP_FLUSH`
    exactly only through its sum with the congestion counters. Its own upper
    bound is the waiting copies less those passed over by a later copy of
    their flow, which seldom applies because the copies behind a dropped
    copy in its flow are mostly still queued at the write, and the shaping
    cases give no queue bound. At 4 ports `dwrr_line_rate` flushed 715
    copies against an upper bound of 1,335, `port_shaper_dwrr` 1,056 against
    3,132 and `shapers_together` 961 against 3,315 (`dv/top/test_shaping.py`).
43. The held ingress profile fields of `tn_adm_ing_port` are checked only
    through their effects, by `test_commit_bound` and the other cases of
    `dv/unit/test_adm.py` against the cycle model and by the top-level
    tests. No assertion compares a held field with the profile it was
    swept from, `a_profile_hot` holds by construction, and no mutant row
    lies on the sweep, because the rows were drawn before it was written.
44. The withheld-room bound is exercised only by `flush_all_backlog` at 16
    ports among the top-level tests and by `answer_flood` in the unit tests.
    The other cases that check it never withhold room, so there the check
    of a run's length cannot fail.
45. `test_hot_spot_incast` (`dv/top/test_admission.py`) holds every other
    port to 0.99 of an ideal output-queued switch fed the same arrivals over
    its window. It does not count, as the specification (Performance) does,
    the bytes offered to each port in the window that the port delivers in
    the window or after it.
46. `a_pace_hold` of `tn_egr_port` restates the pace term of the read issue,
    so it cannot fail while that term is in place, and no assertion checks
    that the start hold or the pace hold never delays a read of a packet
    that has begun. The egress line-rate cases of `dv/unit/test_egr.py` and
    `dv/top/test_priority_rate.py` check the rates that the holds must keep.
47. At full size `tn_sch` meets 425 MHz before placement by 275 ps, below
    the 300 ps margin that the other units keep and that the connection
    check demands between units (`make synth-units UNITS=tn_sch
    TN_SIZE=full`). The path starts at its input `i_deq_desc`, which the
    constraints give 471 ps of the period, and runs 43 cells into
    `deficit_r`. Register to register it has +508 ps. The connection check
    of `make synth`, which would time `i_deq_desc` from the register of
    `tn_qm` that drives it, was not run on the final RTL.
