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
- Monitoring block with ten slots of 128 crossings: spy on eight selectable input lanes and
  both output lanes, and playback of stored frames in place of a lane's frames after the
  aligner.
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

Each Verilator bench is built once, with line and branch coverage, and that build serves both
its tests and the coverage measurement. The `vl-unit-*` and `vl-top-*` targets write their
coverage data, and `make coverage` only merges and reports it after they have run, failing
when a run is missing or failed (`dv/coverage/README.rst`). Every output, the proofs'
included, goes under `$(BUILD)`, which is `build` by default.

Outside CI: `make synth` synthesizes the whole block, `make pnr` lays out the units named
in `PNR_UNITS` and checks each routed netlist against its RTL, `make mutant-proofs` reruns the three
equivalence proofs of the mutation table, `make formal-planted` runs the proofs against
deliberate faults, and `make planted-tag` runs a top-level test on a copy of the RTL with a
deliberate tag fault. The tool commands, versions and the tool behind each step are in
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
| Decision agreement, model C on held-out candidates, working points 0 to 3 | 99.9% or better | 99.985%, 99.982%, 99.966%, 99.953% | `make agreement-heldout` |
| Missing-ET magnitude above 20 GeV | within 1% | worst 0.838% over 4,121 events | `make met-accuracy` |
| Missing-ET phi | within one 8-bit step | worst 0.563 step | `make met-accuracy` |
| Ratio features | within one LSB of the exact quotient | worst 1 LSB after the clamp, every denominator below 2^21 | `make unit-recip` |
| Synthesis, whole block, ASAP7 slow corner | 360 MHz | 1,974,851 cells (ten of them 2048x39 memory macros), 200,519 registers, area 259,975 um^2 with the macros, clock met with 7 ps by the tool's layout estimate | `make synth` |
| Mutation table | 30 faults, at most two waived | 42 rows (30 drawn first, 4 more for the aligner and control block, 8 for the monitoring block): 38 killed, 4 proved equivalent, 0 waived | `make mutants` |
| Line and branch coverage of the RTL | 90% each, every exclusion with a reason, the plan's cover points | 99.86% of lines, 98.79% of branches, 73 of 73 cover points hit | `make coverage` |
| Proofs at small sizes | proved or bounded with depth | model store, sorter, register file, crossing tags and banks, and monitoring slot ownership proved by k-induction (depths 6, 4, 4, 20, 3), aligner release bounded at 23 cycles from reset, every cover reached | `make formal` |
| Unit layouts at 2778 ps, WC and BC | every net routed, no DRC, no negative slack, netlist equal to RTL | met for mzg_control, mzg_sorter, mzg_out_framer, mzg_link_rx and mzg_energy_sums (worst WC setup slack 296.81 ps, worst hold 19.14 ps at BC, 0 DRC, equivalence passed) | `make pnr` |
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

The agreement run (`make agreement`) trains models A and B again from their fixed seeds,
rebuilds the bank images, runs 100,000 generated candidates through the RTL model store and
tree engines, and compares each working point's decision with onnxruntime on NumPy float
features. Every disagreement is printed with its distance to the deciding threshold and its
node flips, and each flip with the quantization step that moved it. `make agreement-heldout`
does the same for model C, trained with model A's settings and working-point rule from a
training seed (303) and classifier seed (3) that no earlier run used, on 100,000 candidates
of a new seed (30000). Its figures are those of its first run, and the seeds stay fixed. It
takes about 70 s once the shared environment and harness are built, so it is part of
`make test`.

## Known issues

- Layout runs unit by unit, because the block is far past 40,000 cells. Five units are laid
  out (`PNR_UNITS` in the Makefile). The aligner, calibration, cluster finder, feature
  builder, model store, tree engines, counters, register file and the whole block are not,
  the synthesized netlist has not run a top-level test, and no start-from-X reset check of a
  netlist was run. Unit layouts time their ports against fixed budgets of the SDC, so paths
  between units are not covered, and the reset is not timed.
- Full-block synthesis meets the clock by 7 ps on the tool's estimate before layout, so the
  slack after layout is unknown. The ten slot memory macros are not placed in any layout
  yet.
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
  engine and model store (m07, m17, m26, m33, m34) were run again and pass as before. The
  aligner and crossing proofs, their simulator forms and their planted rows were run again
  on the current RTL, and the other proofs were not.
- CI takes longer than its aim of ten minutes on a 2-core machine (half an hour once
  coverage, proofs and mutants run). A full `.ci/run` from a clean clone with an empty HOME
  took 29.5 minutes of wall time and 117 minutes of CPU on the 8-core machine, so a 2-core
  machine will take well over an hour. The Verilator builds of the benches, with and
  without coverage, take most of it.
- Full-block synthesis meets the clock by 8 ps on the tool's estimate before layout, so the
  slack after layout is unknown.
- CI takes longer than its aim of ten minutes on a 2-core machine. A full `.ci/run` from a
  clean clone with an empty HOME took 29.5 minutes of wall time and 117 minutes of CPU on the
  8-core machine before each Verilator bench was built only once, and `.ci/run` has not been
  timed as a whole since. `make test` from a cold build folder with the CI settings (NPROC 8,
  four tests at a time) was timed on that machine while other jobs kept its load average
  between 35 and 55: 71.0 minutes of wall time and 61.2 minutes of CPU with a plain and a
  coverage build of each bench, 54.9 minutes and 54.2 minutes with one coverage build each.
  Both runs lost tests to the 20-minute limit a test had then (before: `vl-top-swap`,
  `agreement` and `coverage`; after: `vl-top-build`, whose build the next top-level test
  finished, and `vl-unit-regmap`, so `coverage` failed on its missing data). A test now has
  an hour, as a coverage run had. The top-level Verilator tests took 15 to 64 seconds each on
  the optimized coverage build, against 180 to 793 seconds on the plain one.
- Model A's training settings (at least 200 candidates per leaf, learning rate 0.1) and the
  working-point placement rule (halfway between the score at the efficiency cut and the next
  lower score the ensemble produces) were chosen after a first agreement run missed the
  target, at 99.675% for model A and 99.890% for model B at working point 3. Model C repeats
  those choices from unused seeds on its own candidates and meets the target at every working
  point (`make agreement-heldout`).
- The missing-ET margin is small: the specified rounding and CORDIC give 0.838% at worst
  near 20 GeV against the 1% target.
- The clamp at zero of the second moments may be unreachable with a valid seed (about seven
  million searched cases found none), so its cover point is left out, and Verilator cannot
  count the early return that holds it. Features 0, 1, 3 and 8 to 15 cannot reach 0xFFFF,
  and the hadronic fractions cannot reach 1.0, so those saturation points are left out too.
- A seed threshold of 0 acting as 1 cannot be seen at the ports, because a zero tower is
  never a seed, so no test can tell it apart.
- Six of the eight monitor tests take longer than a minute in Verilator (up to 260 s for
  `make vl-top-mon_spy` on the loaded 8-core machine), because every word of every captured
  slot is read back over APB, 2,304 transfers a slot. Their limits are listed in
  `dv/top/README.rst`.
- No port can mistag a crossing, so the tag checker (the frame's tag-error bit, STATUS bit
  0, TAG_ERR_COUNT and `irq_o`) is raised only by a deliberate test bug in a copy of the
  framer, run by `make planted-tag` outside CI.
- Mutation rows m02, m17, m35 and m45 survive their tests because the faults do not change
  the ports. All four are proved equivalent (`make mutant-proofs`), m17 only at one tree, and
  m35 and m45 with both aligners or both monitoring slots read without their concurrent
  assertions. No row is waived. Four rows drawn on the monitoring slot set an enumerated
  state to 0, which does not build, so they moved to `dv/mutants/removed.tsv` and four more
  were drawn.
- The proofs remove each module's own concurrent assertions from the proof copies. The model
  store is proved with one tree per bank and no re-timing, the sorter with small ET values
  and no flush. The sorter proof checks the list against the working point that the sorter
  took at phase 0 of the crossing, so the carry of WP_SEL from phase 0 to slot 0 is checked
  only by `make unit-sorter` and the sorter's tag assertion.
- The rules for register writes in traffic, the calibration holding entry and frames across
  a re-timing are checked by the unit benches (`make unit-calib`, `unit-cluster`,
  `unit-energy_sums`, `unit-sorter` and `unit-framer`) and at the top level, where the
  reference model predicts every output cycle (`make top-reg_writes`, `top-retime_depths`).
  and no flush. The aligner is proved with two lanes (0 and 47) locked and the other 46
  masked and silent, ORBIT_LEN 1 to 3, and the receiver's locked-lane timing taken as an
  assumption, so the receiver itself is not proved. The crossing proof runs one tree of
  depth 1 and three seeds per quadrant, takes a crossing at most every nine cycles with its
  candidates in lockstep and its slot 0 at P(N) + ALIGN_DEPTH + 37 as in the full block,
  and leaves the feature builder out.
- The aligner's release is checked to a bound of 23 cycles from reset, which takes the
  first crossing through its word 8 at every ALIGN_DEPTH with the release offset of 4, and
  is not proved beyond it.
  k-induction at depth 16 with the invariants in `dv/formal/aligner/fv_aligner.sv` still
  fails from a start state that reset cannot reach (the owner a checker records for its
  watched word disagrees with the lane's last write).
- Two faults that make the tree engines take the store's bank select for every slot instead
  of the one latched at slot 0 pass the crossing proof. The store moves its select only when
  a crossing's first candidate enters, so with the store as it is the latch cannot change a
  result, and those faults are not in the planted table.
- A frame whose word-8 slot carries a `sof` is slipped on a locked or unlocked lane. The
  unlocked case (an orbit-marker frame at skew 0 with ALIGN_DEPTH 8, and an ordinary frame)
  is run only in `make unit-link_rx` (lane 15). No top-level test sends an early frame on an
  unlocked lane, so the release of a word written over word 0 in that case is not checked at
  the top level.
