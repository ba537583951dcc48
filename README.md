# Merzig-BDT

Merzig-BDT is the decision stage of a level-one calorimeter trigger, written in
SystemVerilog for ASAP7 at 360 MHz. Every 40 MHz bunch crossing it takes 48 link frames
(768 towers), checks each frame with a CRC seeded by the crossing number, deskews and
calibrates the towers, finds up to 36 cluster candidates, builds 16 features for each,
classifies them with a 32-tree depth-5 boosted decision tree ensemble held in run-time
registers, and sends the 12 highest passing objects and the energy sums on two output lanes
at one fixed latency.

```
 48 lanes                                                               2 lanes
 --------> link rx -> aligner -> calib -> cluster -> feature x4 -> tree x4 -> sorter -> framer -------->
             |  crossing-seeded     |        |  gated grid            ^             ^
             |  CRC, classes        |        +-> energy sums ---------|-------------+
             v                      |                                 |
          counters             factor table                      model store (2 banks)
 fast commands -> control (timing, re-timing, tag checker)     APB4 -> register file -> windows
```

## Features

- 48 input lanes of 32-bit words, nine words per crossing, CRC-16 over the frame and the
  receiver's own crossing number, which is never sent.
- Five frame classes (lost, slipped, stale, repeated, corrupted) counted per lane, with bad
  frames zeroed at one gate before any sum.
- Per-lane lock on the orbit marker, deskew up to 8 words, lockstep release, lane masks,
  resync under traffic and re-timing with a pipeline flush.
- Calibration by a 24 by 16 table of u3.9 factors, rounded half to even and saturated.
- 3x3 local maxima with an asymmetric tie-break over four quadrants with phi wrap, nine
  seeds per quadrant.
- 16 features per candidate, ratios through a reciprocal table and one Newton-Raphson step.
- Four tree engines, 992 comparators each, one candidate a cycle, two model banks swapped
  at a named crossing after a CRC-32 seal check.
- Top 12 objects by 3x3 ET among those passing a selected working point.
- Total ET, HT and missing ET with a 16-iteration CORDIC.
- One fixed latency L from the configuration struct, checked at elaboration against 54.
- APB4 register file with an interrupt, C register header in `sw/mzg_regs.h`.

The software header `sw/mzg_regs.h` is kept consistent with the RTL by `make unit-regmap`,
which drives every access of its register-map bench through the header's offsets and reset
values. The specification is `doc/interface.rst`. The design notes are in `doc/design.rst`, the
verification plan in `doc/verification_plan.rst` and the review findings in
`doc/design_review.rst`.

## Running the checks

The test command is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the shipped build `rtl/mzg.f`),
`make elab` (synthesis lint of the whole design, refusing latches, loops, undriven and
multiply driven nets), `make test` (unit and top-level tests in the simulator and in
Verilator, the top-level tests from a random start state, the simulator forms of the proved
properties, and the measurements: missing-ET accuracy, decision agreement and coverage), `make formal` (SymbiYosys proofs) and
`make mutants` (the mutation table in `dv/mutants/`). `make tests-list` prints every test
target, and each runs alone, for example `make unit-cluster` or `make top-swap`.

Outside CI: `make synth` synthesizes the whole block and prints its worst paths, `make
netlist-sim` runs one top-level test on that netlist from unknown register values, `make pnr`
lays out the units named in `PNR_UNITS` and checks each routed netlist against its RTL
(`make pnr-<unit>` for one unit, `make pnr-eq-<unit>` for the check alone), `make mutant-proofs` reruns the two
equivalence proofs of the mutation table, and `make formal-planted` runs the proofs against
deliberate faults. The tool commands, versions and the tool behind each step are in
`tools/`.

## Measured results

Each figure names the make target that measured it. Targets are the requirements' figures.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Latency, last input word to output word 0 | at most 54 cycles, one value | 50 cycles for empty and full crossings, masks and two models | `make top-latency` |
| Throughput | 36 candidates a crossing, no bubble | 36 candidates in every crossing of two full orbits | `make top-latency` |
| Decision agreement, model A, working points 0 to 3 | 99.9% or better | 99.983%, 99.986%, 99.972%, 99.950% | `make agreement` |
| Decision agreement, model B, working points 0 to 3 | 99.9% or better | 99.980%, 99.984%, 99.973%, 99.933% | `make agreement` |
| Missing-ET magnitude above 20 GeV | within 1% | worst 0.838% over 4,121 events | `make met-accuracy` |
| Missing-ET phi | within one 8-bit step | worst 0.563 step | `make met-accuracy` |
| Ratio features | within one LSB of the exact quotient | worst 1 LSB after the clamp, every denominator below 2^21 | `make unit-recip` |
| Synthesis, whole block, ASAP7 slow corner | 360 MHz | 1,959,087 cells, 201,498 registers, area 224,803 um^2, clock met with 4 ps by the tool's layout estimate (worst endpoint -571 ps before buffering, in the calibration product) | `make synth` |
| Whole-block netlist, one top-level test from unknown register values | passes, control outputs known after reset | test `reset`: 1,261 frames compared, 12,702 checks passed, 0 failed, in about 3.5 minutes; `clean_a8` also passes | `make netlist-sim` |
| Mutation table | 30 faults, at most two waived | 34 rows (30 drawn first, 4 more for the aligner and control block): 31 killed, 2 proved equivalent, 1 waived | `make mutants` |
| Line and branch coverage of the RTL | 90% each, every exclusion with a reason, the plan's cover points | 99.86% of lines, 98.79% of branches, 73 of 73 cover points hit | `make coverage` |
| Proofs at small sizes | proved or bounded with depth | model store, sorter and register file proved by k-induction (depths 6, 4, 4), every cover reached | `make formal` |
| Unit layouts at 2778 ps, WC and BC | every net routed, no DRC, no negative slack, outputs within 30% of the period, netlist equal to RTL | see the table below | `make pnr-<unit>` |

Unit layouts, each from `syn/pnr/config.mk` and `syn/mzg.sdc` at 2,778 ps (times in ps, setup
and output arrival at WC, hold at both corners, the output budget is 833 ps):

| Unit | Size | Cells | WC setup | WC hold | BC hold | Latest output | DRC | Unrouted nets | Equivalence | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `mzg_link_rx` | full | 59,078 | 1,117.7 | 53.4 | 20.8 | 826.9, 0 late | 0 | 0 | passed | pass |
| `mzg_counters` | full | 22,938 | 1,372.0 | 53.0 | 46.1 | 345.4, 0 late | 0 | 0 | passed | pass |
| `mzg_regfile` | full | 3,474 | 541.2 | 66.2 | 38.5 | 1,051.9, 35 late | 0 | 0 | passed | fail |
| `mzg_aligner` | full | 64,566 | 893.7 | 42.1 | 23.5 | 1,050.9, 336 late | 0 | 0 | passed | fail |
| `mzg_feature` | full | 278,381 | 702.1 | 30.1 | 13.3 | 675.9, 0 late | 0 | 0 | passed | pass |
| `mzg_tree_engine_reduced` | 8 of 32 trees | 83,397 | 1,229.9 | 58.2 | 27.7 | 483.8, 0 late | 0 | 0 | passed | pass |
| `mzg_model_store_reduced` | 8 of 32 trees | 86,550 | 1,262.1 | 53.9 | 24.6 | 586.0, 0 late | 0 | 0 | passed | pass |
| `mzg_control` | full | 646 | 481.2 | 79.7 | 42.2 | not checked | 0 | 0 | passed | pass, earlier run |
| `mzg_sorter` | full | 8,356 | 483.9 | 70.7 | 33.6 | not checked | 0 | 0 | passed | pass, earlier run |
| `mzg_out_framer` | full | 3,017 | 1,382.3 | 56.1 | 41.6 | not checked | 0 | 0 | passed | pass, earlier run |
| `mzg_energy_sums` | full | 98,358 | 296.8 | 48.3 | 20.8 | not checked | 0 | 0 | passed | pass, earlier run |
| `mzg_tree_engine` | full | 228,394 | -1,233 in repair | | | | | | not run | missed, stopped |
| `mzg_model_store` | full | 235,151 | -915 after placement | | | | | | not run | missed, stopped |
| `mzg_calib` | full | | | | | | | | | not laid out |
| `mzg_cluster` | full | | | | | | | | | not laid out |

The agreement run trains both models again from their fixed seeds, rebuilds the bank
images, runs 100,000 generated candidates through the RTL model store and tree engines, and
compares each working point's decision with onnxruntime on NumPy float features. Every
disagreement is printed with its distance to the deciding threshold and its node flips.

## Known issues

- The monitoring block (spy and playback memories) is not built. A test-enable command has
  no effect, the spy addresses answer PSLVERR, and the review cases on spy anchoring and on
  capture of a lost frame are covered only by rules in the specification and the
  verification plan.
- Layout runs unit by unit, because the block is far past 40,000 cells, so the whole block is
  not laid out and its slack after layout is unknown. Paths between units hold only by the
  output rule of the design notes, and the reset is not timed.
- Full-block synthesis meets the clock by 4 ps on the tool's layout estimate, which trades
  spare time for area (the same run estimates some 945 ps to spare in a build for speed).
  Before buffering, the calibration product (`s2_tower_q` to `s3_tower_q` in `mzg_calib`, a
  multiply with rounding and saturation in one stage) misses by up to 571 ps, and the
  estimate's latest path runs from the noise and HT threshold registers through the tower
  compares into the partial sums of `mzg_energy_sums`. The first wants the product apart from
  its rounding (calib_stages 4, L 51), the second the compares registered ahead of the
  partial sums (sums_stages 25, L unchanged). Neither is done here.
- The full-size tree engine missed in its one layout attempt, which was stopped after
  15 minutes at a setup WNS of -1,233 ps in the repair after clock-tree synthesis (-1,174 ps
  after placement, 228,394 cells). The die is sized for its 64,800 ports (950 um a side), and
  synthesis merges the per-tree copies of the feature register, so each feature bit reaches
  992 comparators spread over the die through some 20 buffers. No second attempt fitted in
  the time. `PNR_UNITS` lays it out at 8 of 32 trees (`mzg_tree_engine_reduced` in
  `syn/pnr`, which overrides `num_trees` only). A full-size layout needs the feature copies
  kept apart and a smaller die with pins on more layers.
- The full-size model store missed in its one layout attempt, which was stopped at a
  10-minute cap after detailed placement with a setup WNS of -915 ps (235,151 cells, 65,155
  of them registers). The worst path is the first step of the host read mux
  (`port_addr_q` to `group_word_q`), whose 64-word groups are spread over the 950 um die that
  the 64,500 ports need. No second attempt fitted in the time. `PNR_UNITS` lays it out at 8
  of 32 trees (`mzg_model_store_reduced`). A full-size layout needs the read mux split by
  region, or a smaller die with pins on more layers.
- The register file and the aligner fail the output rule, although their slack, DRC and
  equivalence pass. In the register file `pready_o`, `pslverr_o` and `prdata_o` follow
  `psel_i`, `penable_i` and the window responses without a register, and
  `lane_counter_clear_o` follows the APB write (latest 1,052 ps). In the aligner `lock_o`,
  `skew_o` and `skew_err_o` pass the receiver's outputs straight through, and `mask_o` takes
  `lane_mask_i` in the phase-0 cycle (latest 1,051 ps). The fixes are a registered counter
  clear, the lock and skew status wired from the receiver to the register file at the top,
  and the mask in use registered a cycle ahead of phase 0.
- Unit inputs are timed for hold from 15% of the period, on the assumption that the driving
  flops hang on the same clock tree with about the insertion delay of the receiving unit. A
  unit beside one with a much shorter tree would have less hold margin on the chip than its
  layout shows. The counters, register file and aligner were laid out before this change,
  with 5%, which is stricter.
- `mzg_control`, `mzg_sorter`, `mzg_out_framer` and `mzg_energy_sums` were not laid out again,
  so their figures come from the earlier layout, without the output check and with the 5%
  hold budget. By the RTL their outputs leave from flops, but no layout measured it.
- `mzg_calib` and `mzg_cluster` were not laid out, because the layouts above took the time
  there was. They are in `PNR_UNITS`, so `make pnr` runs them.
- The receiver's first layout here, with two stages, failed the output rule: its word write
  left through the flush input and the framing logic (`word_write_o`, 1,179 ps, 318 outputs
  late). The third stage (rx_stages 3, R 4, L 50) registers the word and verdict outputs. The
  second layout still had `frame_good_o` and `frame_locked_o` late (959 ps, 80 outputs),
  through the one ALIGN_DEPTH register shared by 48 lanes, so the depth compare now rides in
  each lane's verdict pipeline. The third layout passes, with its latest output
  (`frame_good_o`) only 6.5 ps inside the budget. The whole-block synthesis and netlist test
  above are of the RTL before that last change.
- `make agreement`, `make coverage`, `make mutants` and `make formal` were not run again after
  the tree engine, feature and receiver stages changed, so those rows come from the earlier
  RTL. The model store proof (`make formal-model_store`) and the mutation rows of the tree
  engine and model store (m07, m17, m26, m33, m34) were run again and pass as before.
- CI takes longer than its aim of ten minutes on a 2-core machine (half an hour once
  coverage, proofs and mutants run). A full `.ci/run` from a clean clone with an empty HOME
  took 29.5 minutes of wall time and 117 minutes of CPU on the 8-core machine, so a 2-core
  machine will take well over an hour. The Verilator builds of the benches, with and
  without coverage, take most of it.
- Model A's training settings (at least 200 candidates per leaf, learning rate 0.1) and the
  working-point placement rule (halfway between the score at the efficiency cut and the next
  lower score the ensemble produces) were chosen after a first agreement run missed the
  target, at 99.675% for model A and 99.890% for model B at working point 3.
- The missing-ET margin is small: the specified rounding and CORDIC give 0.838% at worst
  near 20 GeV against the 1% target.
- The clamp at zero of the second moments may be unreachable with a valid seed (about seven
  million searched cases found none), so its cover point is left out, and Verilator cannot
  count the early return that holds it. Features 0, 1, 3 and 8 to 15 cannot reach 0xFFFF,
  and the hadronic fractions cannot reach 1.0, so those saturation points are left out too.
- A seed threshold of 0 acting as 1 cannot be seen at the ports, because a zero tower is
  never a seed, so no test can tell it apart.
- Top-level tests compare no frame within 9 cycles before to 4 cycles after a re-timing or
  reset, and after a register write in traffic they check only format, tag and latency for
  about D+30 cycles. No test produces a tag error, because the ports offer no way to mistag
  a crossing.
- Mutation rows m02 and m17 survive their tests because the faults do not change the ports.
  Both are proved equivalent (`make mutant-proofs`), m17 only at one tree. Row m35 is
  waived: it is believed equivalent by reading, but no proof was run.
- The proofs remove each module's own concurrent assertions from the proof copies. The model
  store is proved with one tree per bank and no re-timing, the sorter with small ET values
  and no flush.
