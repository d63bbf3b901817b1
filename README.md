# Tenino-TM

Tenino-TM is a 16-port, 400 Gb/s shared-buffer traffic manager for a
16 x 25GbE switch chip, written in SystemVerilog for one 425 MHz clock on
ASAP7. Packets arrive on 64-bit AXI4-Stream ports with a metadata word from
the forwarding pipeline, are packed into 128-byte cells and written once into
an eight-bank 4 MiB buffer. A packet is admitted or dropped as a whole after
its last cell is written, against a per-queue dynamic threshold over the free
shared pool, per (port, priority group) minimums and headroom, and a
descriptor budget. Admitted packets wait in 128 linked-list queues, are
chosen by per-port strict-priority and DWRR schedulers, read back and sent on
64-bit AXI4-Stream egress ports with an ECN mark bit.

```
 rx AXI-S x16 --> tn_ing (cellizers) --requests--> tn_arb (2 grants/cycle)
 metadata x16 -->   |                                 |
                    | end-of-packet descriptors       v
                    v                         tn_fl (2 allocations/cycle)
                 tn_adm (admission, XOFF) --> o_xoff       |
                    | admitted   | dropped                 v
                    v            v                 tn_buf (8 data banks,
                 tn_qm (queues)  release engine     link RAM, bank reads)
                    ^   |              \                   ^
          dequeues  |   v descriptors   \ frees            | 2 reads/cycle
                 tn_sch (SP + DWRR) --> tn_egr (reassembly, frees, flush) --> tx AXI-S x16
                    ^ i_pause
 APB4 --> tn_csr (configuration with shadow and commit, counters, o_irq)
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
- Admission of two packets per cycle: ingress accounting per (port, priority
  group) with minimum, shared and headroom parts; per-queue cell and
  descriptor thresholds with alpha per class and color; ECN marking; XOFF with
  hysteresis held until headroom drains; doom of packets still arriving.
- 128 queues in a banked descriptor pool, four enqueue lanes and two dequeues
  per cycle; strict priority between scheduling groups and DWRR by bytes;
  pause with at most two packets started after it.
- Egress reassembly without gaps inside a packet, inline free of each cell,
  a multi-chain release engine for dropped packets, and port flush.
- APB4 registers with shadow configuration applied by a commit, drop counters
  by reason, per-queue drop, mark and watermark counters, interrupts, and the
  C header `sw/tn_regs.h`.

The specification is `doc/interface.rst` (ports, admission rules, registers);
the internal interfaces are in `doc/microarchitecture.rst` and the unit notes
in `doc/units/`. The design review record is `doc/design_review.rst`.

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
`dv/mutants/mutants.tsv`, each run against its test). Python packages are
listed in `dv/requirements.txt`. `make synth` and `make pnr` run the
OpenROAD flow on ASAP7 and need `FLOW_HOME`; they are outside `make check`
(see `syn/README`).

## Measured results

Each figure below names the test that measured it: tests under `dv/` run in
`make test`, proofs in `make formal`, mutants in `make mutants`, and timing
comes from `make synth`.

Uniform unicast at 25GbE line rate on every port (20 bytes of preamble and
gap per packet), uniform destinations, 20,000-cycle window after a
2,000-cycle warm-up. The ratio is the window's delivered bytes over those of
an ideal output-queued switch fed the same arrivals; the target is at least
0.995. Every offered byte left after the drain in every run
(`dv/top/test_top.py`, `test_uniform_small` and `test_uniform_full`).

| packet size (bytes) | 4 ports, 4,096 cells | 16 ports, 32,768 cells |
|---|---|---|
| 64 | 0.9996 | 1.0000 |
| 65 | 0.9997 | 0.9999 |
| 128 | 1.0000 | 1.0001 |
| 129 | 1.0001 | 0.9999 |
| 256 | 0.9999 | 1.0001 |
| 1,518 | 0.9997 | 0.9999 |
| 9,216 | 1.0001 | 0.9995 |
| random mix | 1.0001 | 0.9991 |

| measurement | target | result | test |
|---|---|---|---|
| four ports incast onto one, lossy and lossless classes, 16 ports | other ports at least 99% of offered, lossless loses nothing | every other port at least 0.999 of the ideal switch, no lossless drop | `dv/top/test_admission.py`, `test_hot_spot_incast` |
| 16-port lossy overload, 1,518-byte frames, 80% to port 0 | other ports at least 99% of offered | 1.0000 of offered on every other port (0.9998 of the ideal switch in the window), at both parameter ends | `dv/top/test_overload.py`, `test_lossy_overload` |
| lossless incast of 129-byte frames, headroom set by the specification's formula | no drop | no drop | `dv/top/test_admission.py`, `test_lossless_incast_129` |
| DWRR byte shares, backlogged queues, 64 to 1,518 bytes, every 256 KB window | error at most 0.02 | worst error 0.0137 | `dv/unit/test_sch.py` |
| XOFF after the counter update | at most 8 cycles | 1 cycle (static or descriptor threshold), 3 cycles (alpha threshold) | `dv/unit/test_adm.py`, `test_xoff_latency_alpha` and `test_xoff_hysteresis` |
| packets of a class that start after its pause | at most 2 | at most 2 at every offset of a 64-byte stream | `dv/unit/test_sch.py`, `dv/top/test_admission.py` (`test_pause_offsets`) |
| egress rate of a backlogged port | 25GbE line rate | 1.0000 of line rate (hot port of the lossy overload) | `dv/top/test_overload.py`, `test_lossy_overload` |
| release of dropped chains | near two frees per cycle | 1.88 to 1.91 frees per cycle | `dv/unit/test_egr.py`, `release_rate` |
| write grant bound (16 requesters, 2 grants) | stated bound | 8 cycles, proven unbounded by induction | `make formal`, `tn_arb_n16` |
| read grant bound | stated bound | `NUM_PORTS` cycles, proven at 4 and 16 ports | `make formal`, `tn_buf_grant_n4`, `tn_buf_grant_n16` |
| no cell allocated twice | proof | proven by induction at 64 cells | `make formal`, `tn_fl` |

Synthesis (`make synth`, ASAP7 slow corner, 2,353 ps clock, before
placement and without wire delay) has been completed only at the small end
of the parameters; at full size it did not finish (see known issues).

| build | cells | flops | macros | area (um^2) | worst setup slack |
|---|---|---|---|---|---|
| 4 ports, 4,096 cells, 4 classes, 256 groups | 604,349 | 75,751 | 64 `fakeram7_256x256`, 88 `fakeregfile_128x64` | 279,447 | +488 ps (path into `tn_ing`) |
| 16 ports, 32,768 cells, 8 classes, 4,096 groups | not finished | | | | |

The small run was synthesized before the clock period reached abc's delay
target, so its slack is from a mapping for area.

Mutants (`make mutants`, table `dv/mutants/mutants.tsv`): of the 30 drawn
one-line faults, 25 are killed by their unit tests, 3 are proved equivalent
with eqy (rows 1, 20 and 26), and 2 are waived as equivalent with the reason
written in the table (rows 5 and 11: a free-list write mask that only differs
when no write happens, and a packet-id counter that counts down instead of up,
which renames the ids without changing any comparison). The eqy proof of
row 20 alone takes about 20 minutes.

## Known issues

One list holds unbuilt features, missed targets, failing tests and
weaknesses found by review or by the tests' authors. No test of the suite
fails at present.

Unbuilt features:

1. Multicast replication (`tn_mcr`: group table, pending queue, reference
   counts, copy lanes 2 and 3 of `tn_qm`) is not built. Every multicast
   packet is dropped at admission and counted as `DROP_MCAST`. The
   unicast diversion that keeps order behind pending multicast packets, and
   the design-review cases that concern multicast (first review 1, 2, 5, 7
   and 8 in part; second review 3 and 5), have their rules in the
   specification but no test.
2. The PFC watchdog (`tn_wd`) is not built.
3. The minimum and maximum token-bucket shapers per queue and the port shaper
   are not built; eligibility in `tn_sch` is the term they will join.
4. `make coverage` does not exist yet.
5. Full-size synthesis (`make synth`) did not finish on the 24 GB build
   machine: the flat run was stopped for lack of memory twice (Yosys at
   9.5 GB, abc at 13.4 GB), and a hierarchical run was still mapping units
   after 30 minutes. The best figure is the small build's +488 ps before
   placement. `make pnr` at the small size ran through the floorplan only
   (600,000 cells is far more than this machine routes in an hour, and the
   unit-by-unit route for blocks past 40,000 cells is not set up), so hold
   after clock-tree synthesis is unchecked. The worst paths found are the
   `tkeep` count and size compare into the cell write enable in `tn_ing_port`,
   the compacting four-push write of `tn_qm_fifo` (the largest mux count of the
   design), and the allocation path through `tn_fl`, `tn_ing` and `tn_arb`,
   which a review estimated at 2.15 ns of the 2.353 ns cycle before wires.

Weaknesses:

6. `tn_egr` keeps one cell read in flight per packet (two per port across
   packets). Three or more consecutive reads that each wait the full read-grant
   bound would leave a gap inside a packet. No test has produced one; every
   top-level test checks that `tvalid` never drops inside a packet.
7. Release frees use only the free slots that inline egress frees leave, so a
   flush discarding at the full read rate can starve the release engine and
   stall admission on every port through `o_pkt_ready` until it ends.
8. Link-only reads of the release engine have no grant bound; a link bank with
   a data read in every cycle delays them until that stream stops.
9. The link write queue of `tn_buf` (16 entries per bank) has no
   backpressure. Its occupancy bound is argued in the unit notes and checked by
   an assertion, not proven.
10. The descriptor free list of `tn_qm` is one list striped over four RAMs
   rather than banked with the pool, so bank conflicts are absorbed by the
   per-bank write queues (and stall all enqueue lanes together when these
   fill). A head refetch has no read bypass, so one queue can be dequeued at
   most once every five cycles.
11. `tn_sch` detects an empty queue by its ready bit and its requests in the
    last 15 cycles; a refetch delayed longer would make a backlogged queue
    lose its positive deficit. DWRR shares were measured with quanta of 600 to
    3,000 bytes only; the error grows with the sum of a group's quanta.
12. A double free into `tn_fl` is not detected and would hand a cell out
    twice. The no-double-allocation proof runs at 64 cells.
13. The XOFF bound seen from the ports (12 cycles after the beat that
    completes the crossing cell) assumes the cell's write is granted at once;
    with many ports contending for the write arbiter it was tested only with
    one packet in flight.
14. An end-of-packet marker (an empty last beat on a cell boundary, or an
    oversize marker) does not check doom, so a group doomed between the
    packet's last data cell and its marker still admits the packet.
15. The fakeregfile write mask is assumed active high; the Liberty file does
    not say. The free-list prefetch reads a word whose other half is written
    in the same cycle and relies on the macro returning the old data, as the
    project's macro model does.
16. The top-level scoreboard identifies frames shorter than 7 bytes by
    content and order, and the exact-admission test uses frames of 51 bytes
    and more. The lossy overload runs with a green alpha of 1/16, so the
    default alpha is not exercised under incast. A run with headroom one cell
    below the formula (to show it is tight) is not written.
17. `make check` takes 27 minutes on eight cores from a clean clone, well
    over the ten-minute aim (the eqy proof of mutant row 20 takes about 20
    minutes of it; the tests take 5).
18. Egress unit tests run each case to its full cycle limit because their
    outstanding-work check never empties, which costs about 1.5 minutes of
    wall time per run.
