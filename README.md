# Veery-L1T

Veery-L1T is a calorimeter jet and dijet-mass trigger processor for a
hadron-collider Level-1 trigger, written in SystemVerilog for the ASAP7 PDK
at 360.72 MHz. It sees one bunch crossing in nine, so a new event of 4,608
towers (56 central eta rows and 4 forward rows of non-uniform width on each
side, by 72 phi) arrives every 81 clocks over 36 AXI4-Stream lanes. For every
event it finds 9x9 jets with pile-up subtraction, keeps the 12 hardest,
evaluates all 66 pair masses with the cosh term taken by the eta positions of
the two jets and the 20 trijet masses of the six hardest, finds the MHT
direction and every listed jet's angle to it, finds electron, photon and tau
candidates and keeps the 12 hardest of each kind, measures the event's
pile-up density RHO to correct jets and isolation in the same event, forms 32
trigger items and throttles accepts with byte-based leaky buckets, at one
fixed latency whatever the input.

The `ID` register reads 0x56590104 ("VY", version 1.4). The rows are numbered
0 to 63 since version 1.2, so settings written for version 1.1 must be
converted as *Veery-L1T interface*, section *Converting version 1.1
settings*, gives. Word 0 of every record carries the format number 4 of the
60-word record, whose word 9 holds the event's `RHO` and G since version 1.4.
With the settings of the estimator at reset every result is that of version
1.3, except for the timebase. A lane is on time with its header from 6 clocks
before to 6 clocks after the lock, and every phase from the lane verdicts to
the largest trijet code comes 2 clocks later. The menu result comes at phase
180 and the decision at phase 181, at most 120 clocks after the nominal
trailer while more than half of the lanes keep to their spans during the
lock search.

## Block diagram

```
 36 lanes, AXI4-Stream 32 bit
   |
   v
 +----------------+   +-------------+   +----------------+   +---------------+
 | vy_link_rx x36 |-->| vy_aligner  |-->| vy_tower_cond  |-->| vy_jet_finder |
 | CRC-32, header |   | lock, frame |   | parity, mask,  |   | 9x9 sums,     |
 | length, skew   |   | store,      |   | scale, sat, em,|   | strips, local |
 | FIFO           |   | verdicts    |   | vy_hot_tower   |   | max, pile-up  |
 +----------------+   +------+------+   +-------+--------+   +---+-------+---+
                             |                  |                |       |
                             v                  v      9x9 sums  |       v
                       +-----------+    +----------------+       |  +---------------+
                       | vy_spy    |    | vy_cluster     |<------+  | vy_jet_calib  |
                       +-----------+    | e/gamma, tau,  |          | LUT, clamp    |
                       | vy_rho    |--->| isolation, RHO |          +-------+-------+
                       | pile-up   |    +-------+--------+                  |
                       | density   |            |                           |
                       +-----------+            |                           |
                  RHO also to the jet finder,   |                           |
                  RHO and G to the record       v                           v
                                        +----------------+          +---------------+
                                        | vy_cand_sort x2|          | vy_jet_sort   |
                                        | top 12 of each |          | top 12 jets   |
                                        +-------+--------+          +-------+-------+
                                                |                           |
                 candidate lists  +-------------+               jet list    |
                                  |                  +------------+---------+--------+
                                  |                  v            v                  |
                                  |    +----------------+ +----------------+         |
                                  |    | vy_energy_sums | | vy_pair_mass   |         |
                                  |    | HT, MHT, MHT   | | 66 pairs       |         |
                                  |    | direction      | +-------+--------+         |
                                  |    +-------+--------+         v                  |
                                  |            |          +----------------+         |
                                  |            |          | vy_trijet      |         |
                                  |            |          | 20 triplets    |         |
                                  |            |          +-------+--------+         |
                                  |            +---------+--------+                  |
                                  |                      v                           |
                                  |              +---------------+                   |
                                  +------------->| vy_menu       |                   |
                                  |              | 32 items      |                   |
                                  |              +-------+-------+                   |
                                  |                      v                           |
                                  |              +---------------+                   |
                                  |  daq_busy_i->| vy_throttle   |--> decision       |
                                  |              +-------+-------+                   |
                                  |                      v                           |
                                  |              +---------------+                   |
                                  +------------->| vy_jet_out    |<------------------+
                                                 | AXI4-Stream   |--> records (64 bit)
                                                 +---------------+

 vy_ctrl: APB4 registers, two settings banks, counters, tables
```

## Features

- 36 lane receivers with CRC-32, header, length and skew checks, and a
  majority lock over two observation windows that no single bad lane can
  stop.
- Alignment to a common row index at fixed latency. The lock takes the
  latest header that a majority of the lanes agrees with, so while more
  than half of the lanes keep to their 7-clock spans of jitter and skew
  during the search, phase 0 falls inside those spans. A lane is on time
  with its header from 6 clocks before to 6 clocks after phase 0, so every
  lane that keeps to its span is on time whatever the other lanes sent
  during the search, also a lane that was disabled, sent bad frames or sent
  outside its span then. A late, missing or corrupt frame zeroes its lane
  for that event and is flagged in the quality word.
- Forward towers: 4 rows on each side, 3, 5, 7 and 9 units of 0.087 wide, in
  every frame, sum, window and list, with a banked seed-row range that keeps
  forward jets under pile-up from pushing central jets out of the list.
- Tower conditioning with parity, saturation, a 4,608-bit manual mask, per-eta
  scale and the zero-suppressed tower count. Hot-tower auto-masking with
  hysteresis, which also catches a stuck saturation bit.
- 9x9 sliding-window jets for all 72 phi positions per clock with phi wrap,
  an 80-neighbour local maximum on the centre tower with an asymmetric tie
  rule, chunky-donut pile-up and a seed threshold.
- Event-level pile-up density RHO, measured on the raw towers of the 56
  central rows of the good lanes while the aligner stores them, as the mean
  ET of towers at or below a banked cap (towers above it count but add
  nothing), by a 37-entry reciprocal table without a divider. In the same
  event it replaces the chunky donut of every jet by RHO times a banked
  per-row area (`PU_MODE` 1) and raises the isolation limits of e/gamma and
  tau candidates by RHO times their own per-row areas.
- Calibration LUT (16 eta by 32 ET bins), top-12 sort, HT and MHT.
- Electron/photon and tau candidates from 3x3 seeds of the central rows
  under the same tie rule (forward towers count as neighbours and in the
  sums), with e/gamma ET (seed and largest edge neighbour), tau ET (3x3), 5x5 and
  9x9 isolation sums against two 16 by 16 threshold tables, and the 12
  hardest of each kind with the number found in the event. One sorter design
  serves jets and both candidate kinds.
- All 66 pair masses in parallel as a 24-bit floating code, with dEta taken
  from the row positions of the two jets (0 to 95 units) and a 96-entry cosh
  table, the maximum and 8 mass windows with dEta cuts.
- Trijet masses of every triplet of the six hardest jets as the sum of their
  three pair codes, with four windows on the mass, the smallest jet ET and the
  largest pair dEta, and the largest trijet mass in the record.
- The MHT direction as a 5° column from eight constant tangents, without a
  divider, and four jet-MHT conditions on the angle of the leading jets to it,
  each tied to an MHT threshold so that a vanishing MHT never decides.
- 32 trigger items with fractional prescalers and masks, each combining jet,
  HT, MHT, mass-window, e/gamma, tau, trijet, jet-MHT and quality terms, 33
  byte-based leaky buckets, 4 sliding-window trigger rules and DAQ busy. The
  menu and the throttle take one clock each after the pair masses.
- A 60-word record per event with the jets, sums, masses, decision, both
  candidate lists, and the event's RHO and number of good lanes.
- APB4 register block with two settings banks committed at event
  boundaries, each unit fed with its own settings of both banks, error and
  event counters, and a spy buffer for one event. Mask, LUT and isolation
  table writes can take effect between the rows of an event in flight, in
  APB order.

The ports and registers are specified in *Veery-L1T interface* and the C
header is `sw/vy_l1t_regs.h`. The rules of operation are in *Veery-L1T
functional specification*. Both documents are in `doc/`.

## Measured results

Every figure below was measured on the RTL of this version by the make target
named beside it.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| latency L from the nominal trailer | at most 120 clocks, the same for every event | decision at phase 181: 114 to 120 clocks after the nominal trailer by where in their span the lock saw the headers (120 when it saw them 4 clocks late, 116 on nominal headers, 114 at the jitter limit), whatever one lane sent outside its span during the search, the same for every event of a run, clean, corrupt, saturated, full of candidates and full of forward towers, with trijet and jet-MHT items firing, and with RHO correcting jets and isolation; after a lock taken with no lane enabled, lanes enabled later see 108 to 126 until `RESYNC` (*Known issues*) | `make test` (top/e2e, top/clusters, top/forward, top/topo, top/rho, top/link) |
| throughput | one event every 81 clocks, none dropped | events back to back every 81 clocks, every decision and 60-word record present, records back to back with `tready` high, also in RHO mode | `make test` (top/e2e, top/clusters, top/forward, top/topo, top/rho) |
| m² accuracy | within 2^-11 relative of float64 | worst 6.6e-5 relative (0.135 of 2^-11) over the random lists of the pair-mass test, 3.1e-5 over every pair of rows, and 1.85e-5 over the forward-occupancy events of the top, each against float64 from the row centres | `make test` (unit/pair_mass, top/forward) |
| trijet m² accuracy | within 2^-11 relative of a float64 four-vector sum of the three jets | worst 6.4e-5 relative over 2,915 triplets of the trijet unit's random lists, and 1.8e-5 over 156 triplets of the random top-level events, 99 of them with a forward jet (`make test`); worst 6.85e-5 (0.140 of 2^-11) over about 49,000 triplets of the unit's long seeds and 2.8e-5 over the top-level long seeds (`make test-long`) | `make test` (unit/trijet, top/topo), `make test-long` |
| RHO against the exact mean | truncated to 12 fraction bits, below the mean by less than 2^-12 (specification) | every RHO exactly floor(4096 × mean) of the specification, for G from 0 to 36, every cap from 0 to 15 and every verdict kind; every record's RHO and G as the model in the top-level tests | `make test` (unit/rho, top/rho) |
| hot tower masked | within the programmed window plus two events | within the bound, also with a corrupt-lane event inside the window | `make test` (unit/tower_cond) |
| accepts at cost 1,500, credit 12 | one every 125 ticks | one every 125 ticks | `make test` (unit/throttle) |
| lanes inside their span of jitter and skew | only late, missing or corrupt frames zeroed | every lane good in every event after the lock when all lanes sent at the jitter limit during the search and at skews 0 to 4 after it, when one lane (0, 17, 35 and others) was disabled or sent bad CRCs through the whole search, when one lane (0, 17, 35) sent 1 or 6 clocks before its span during the search with the others at the jitter limit (L = 114), and when one lane sent 1 to 6 clocks after its span with the others at skew 4 (L = 120); lanes at 6 clocks before and after the lock good, at 7 late | `make test` (unit/aligner, top/link) |
| broken lanes | only the broken lane zeroed, L unchanged, recovery at the next clean frame | met for stuck valid, back-to-back, over-long, doubled and unterminated frames | `make test` (top/hardening) |
| line and branch coverage of the RTL | 90% each | 93.7% of lines (878/937), 97.5% of branches (883/906) over the ci suite (*Line and branch coverage*) | `make coverage` |
| cover points of the test plan | every point hit | 344 of 345 hit, the overflow verdict excluded because it is proved unreachable; all 37 cover properties inside the RTL reached | `make coverage` |
| formal proofs | aligner latency and bucket bounds at small sizes | proved by k-induction (unbounded) in 20 configurations, each with a cover task and a time limit of its own: aligner release timing at 66-word frames with the registered receiver boundary, bucket bounds, skew FIFO never above 13 rows for any lane input, every frame-store read in its own event's bank, every counter at its limit, the shared saturating adder, spy address wrap at 8,191 and no register read in the first clock after reset, settings banks in flight, pair-mass code exponent at most 59, row positions of the listed jets, record word index inside the record, candidates only in central rows, the central-row flag of the seed search, the pair compares of the candidate sorter, the trijet sum at a reduced width against the specified rule, the MHT direction at a 12-bit component width, the reset values of the trijet valids, the jet-MHT dPhi bound and the staging read register never reaching an output, the capped sum of the pile-up estimator at 2 lanes, 4 rows and 4 thresholds against the sum of ET at or below the cap over the good lanes, and the RHO that every valid candidate slot reads coming from a pulse since reset | `make formal` |
| mutants | 30 one-line faults, each caught or proved equivalent | 119 rows (60 control, 59 data): 95 caught, 22 proved equivalent (seven on a miter of design and mutant, fifteen by proofs that the changed value never reaches an output), 2 waived as equivalent with reasons (*Mutants*, `dv/mutants`) | `make mutants` |
| long random suite | every seed passes | 71 of 71 runs clean, 812 tests, in 54 minutes with `JOBS=5` on commit 85665c0 (the RTL and tests of this tree), with the CI runs and the sign-off runs sharing the machine | `make test-long` |
| synthesis of the whole top | 2,772 ps at the slow corner | met: +66.7 ps under ideal clocks (the skew FIFOs of the lane receivers, +1,024.6 ps once the unit is laid out), +6 ps by the layout estimate (tower conditioner); 1,144,428 cells, 42 SRAM macros; fast-corner hold before repair -40.5 ps (*Synthesis results*) | `make synth` |
| layout, unit by unit at full size | every net routed, no DRC violation, no negative setup (slow corner) or hold (fast corner) slack | met by all 17 units: worst setup +274.1 ps (slow, trijet unit), worst hold +4.6 ps (fast, spy buffer and register block); the aligner (+674.4 ps, +18.6 ps) and the menu (+479.2 ps, +8.0 ps) laid out again at full size on this RTL, with no ECO and so no ECO scripts, the fifteen others as laid out before, their logic proved unchanged (*Layout results*, *Sign-off runs*) | `make pnr` |
| equivalence of the routed units | each proved equal to its RTL | 17 of 17 proved: the routed aligner and menu against this RTL, and the netlists of the previous RTL of the other 15 units proved equal to this RTL and to the RTL they came from, so their routed netlists, proved equal to that RTL before, stand (*Sign-off runs*) | `make equiv` |
| gate-level run of the synthesized top | one top-level test passes; every control output known after reset from unknown state | passes on the netlist of this RTL: 11 events sent with lane errors and backpressure, 7 decided, 5 of them with a lane error, every decision and 60-word record of format 4 as the model (7 kept, none dropped); from unknown state, every control output known in all 600 clocks after reset (*Sign-off runs*) | `make gls` |
| CI run on a clean clone, empty `HOME` | about half an hour on 8 cores, well inside two hours on 2 | commit 7093d04 (the RTL and tests of this tree; two later commits restructure the model and a cover module without a change of result, *CI run*) passed in 1,306 s on the 8-core machine while `make test-long` (5 jobs) and the sign-off runs shared it (lint and elaboration 94 s, proofs 384 s, tests 772 s, mutants 1,146 s, coverage 1,306 s); 376 tests, 393 model checks and one expected failure, 20 proof configurations, 93.7% of lines and 97.5% of branches, 344 of 345 cover points; held to 2 CPUs of the same machine (`taskset -c 6,7`) it passed in 2,628 s with the same results (*CI run*) | `.ci/run` |

Layout per unit at 2,772 ps (`make pnr`, every unit at full size, 0 router
DRC violations and 0 unrouted nets in each):

| unit | cells | pins | setup, slow corner | hold, fast corner | equivalence (`make equiv`) |
| --- | --- | --- | --- | --- | --- |
| `vy_link_rx` (lane 0 of 36) | 4,107 | 109 | +1,024.6 ps | +8.9 ps | proved |
| `vy_aligner` | 47,902 | 5,092 | +683.3 ps | +6.6 ps | proved |
| `vy_tower_cond` | 84,229 | 3,854 | +882.2 ps | +10.6 ps | proved |
| `vy_rho` | 42,660 | 1,370 | +694.2 ps | +8.9 ps | proved |
| `vy_spy` | 10,713 | 1,429 | +931.5 ps | +4.6 ps | proved |
| `vy_jet_out` | 75,390 | 4,306 | +1,165.6 ps | +10.6 ps | proved |
| `vy_menu` | 46,564 | 12,265 | +499.2 ps | +7.5 ps | proved |
| `vy_throttle` | 26,401 | 3,093 | +1,046.5 ps | +9.0 ps | proved |
| `vy_ctrl` | 211,561 | 22,515 | +946.7 ps | +4.6 ps | proved |
| `vy_jet_finder` | 204,553 | 4,820 | +902.1 ps | +6.7 ps | proved |
| `vy_jet_calib` | 40,307 | 1,592 | +863.7 ps | +8.4 ps | proved |
| `vy_jet_sort` | 45,413 | 894 | +1,188.5 ps | +8.3 ps | proved |
| `vy_energy_sums` | 42,701 | 1,170 | +503.6 ps | +7.5 ps | proved |
| `vy_pair_mass` | 351,242 | 5,667 | +566.4 ps | +20.9 ps | proved |
| `vy_trijet` | 24,729 | 3,642 | +274.1 ps | +9.2 ps | proved |
| `vy_cluster` | 172,344 | 8,715 | +949.6 ps | +7.2 ps | proved |
| `vy_cand_sort` (one of two) | 73,262 | 1,306 | +1,233.0 ps | +7.8 ps | proved |

The pin counts include the two supply pins of each unit. The whole top is not
laid out in one piece, and we have not tried it: at about 1,145,000 cells it
is three times the largest unit laid out here (the pair-mass engine), so each
of the 17 units of the top (one lane receiver for the 36, one candidate
sorter for the two) is laid out alone at full size from the same
configuration and constraints (`syn/`).

## Layout of the repository

| folder | content |
| --- | --- |
| `rtl/` | RTL, one module per file, with `.f` file lists (`rtl/vy_l1t.f` is the whole design) |
| `dv/` | reference model (`dv/model`), cocotb tests (`dv/tests`), suite, coverage and result-check scripts (`dv/sim`), cover points (`dv/cover`), mutant table (*Mutants*, `dv/mutants`) |
| `formal/` | formal proofs, each a SymbiYosys configuration and its harness |
| `doc/` | specification, interface, microarchitecture, verification, coverage, synthesis, layout, sign-off, review, known issues |
| `syn/` | timing constraints and the layout configuration |
| `sw/` | C register header |
| `scripts/` | table generators, the mutant scripts and the layout report |
| `tools/` | everything that names a particular simulator or synthesis tool (see *Tool flow* in `tools/`) |

## Running

```
make lint     # Verilator -Wall and slang, flop and macro builds
make test     # reference-model checks and the cocotb suite on fixed seeds
make elab     # synthesis elaboration: no latch, loop, undriven or multiply driven net
make formal   # SymbiYosys proofs and cover traces of every configuration in formal/
make coverage # the ci suite under Verilator: line and branch coverage, cover points
make mutants  # one-line faults, each against the test named in its row
make synth    # synthesis at the ASAP7 slow corner, hold at the fast corner (outside CI)
make pnr      # layout of every unit, or UNIT=name (outside CI)
make equiv    # equivalence of the routed units (outside CI, after make pnr)
make gls      # gate-level runs of the synthesized top (outside CI, after make synth)
make test-long  # the long random suite (outside CI)
```

CI runs `.ci/run`, which installs the Python packages of `dv/requirements.txt`
and runs lint, test, elab, formal, coverage and mutants side by side on one
pool of job slots, one per core, so that no more jobs run than there are
cores. Run alone, each target spreads its runs over `JOBS` processes, by
default one per core. The longer random
suites run with `make test-long`. The commands of the simulator, synthesis,
the router and the equivalence checker are kept in `tools/` (see
*Tool flow* in `tools/`).

Open items and failing checks are listed in *Known issues*.
