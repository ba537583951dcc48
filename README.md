# Merzig-BDT

Merzig-BDT release 1.1 is the decision stage of a level-one calorimeter trigger, written in
SystemVerilog for ASAP7 at 360 MHz. Every 40 MHz bunch crossing it takes 48 link frames
(768 towers), checks each frame with a CRC seeded by the crossing number, deskews and
calibrates the towers, finds up to 36 cluster candidates, builds 16 features for each, and
classifies them with two 32-tree depth-5 boosted decision tree ensembles held in run-time
registers: ensemble 0 of release 1.0 and ensemble 1 for taus and photons. It sends the 12
highest passing objects, shared between the two ensembles' lists by a split, and the energy
sums on two output lanes at one fixed latency.

```
 48 lanes                                                                              2 lanes
 ---+----> link rx -> aligner -> calib -> cluster -> feature x4 -+-> ensemble 0: tree x4 -> sorter, list 0 -+-> framer ---+--->
    |        |  CRC,     ^  ^        |        |  gated grid      +-> ensemble 1: tree x4 -> sorter, list 1 -+   (split)   |
    |        |  classes  |  |   factor table  +-> energy sums -----------|----------------------|---------------+             |
    |        |           |  played frames                         model store 0, model store 1 (2 banks each)            |
    |        v           |                                        joint swap and cancel                                  |
    |   +-----------------------------------------------------+                                                         |
    +-->| monitoring block: 8 input and 2 output spy slots,   |<--------------------------------------------------------+
        | playback, lane error counters, rate counters        |
        +-----------------------------------------------------+
 fast commands -> control (timing, re-timing, test enable, tag checker)   APB4 -> register file -> windows
```

## Features

Release 1.1. Every feature below is built in the RTL and run by the tests named beside it,
all of which are part of `make ci` except where the row says otherwise.

| Feature | Tested by |
| --- | --- |
| 48 input lanes of 32-bit words, nine words per crossing, CRC-16 over the frame and the receiver's own crossing number, which is never sent | `unit-link_rx`, `top-clean_a0`, `top-clean_a4`, `top-clean_a8`, `top-bad_frames` |
| Five frame classes (lost, slipped, stale, repeated, corrupted) counted per lane, bad frames zeroed at one gate before any sum, a `sof` in the word-8 slot slipped on locked and unlocked lanes, a `sof` in word slots 1 to 7 dropping the unfinished frame of an unlocked lane | `unit-link_rx`, `top-bad_frames`, `top-faults_mix`, `top-early_slip`, `top-early_sof_unlocked`, `top-sof_mid_unlocked` |
| Per-lane lock on the orbit marker, deskew up to 8 words, lockstep release, lane masks, resync under traffic, re-timing with a pipeline flush (a frame whose word 0 has left by the flush cycle is sent whole) | `unit-aligner`, `top-mask_unmask`, `top-resync`, `top-resync_edges`, `top-orbit_change`, `top-retime_depths`, `top-misplaced_marker`, `top-slip_before_marker`, `formal-aligner` |
| Calibration by a 24 by 16 table of u3.9 factors, rounded half to even and saturated, written through a one-entry holding register applied between two crossings | `unit-calib`, `top-reg_writes`, `top-calib_reads`, `top-calib_first_marker` |
| 3x3 local maxima with an asymmetric tie-break over four quadrants with phi wrap, nine seeds per quadrant | `unit-cluster`, `top-clean_a8` |
| 16 features per candidate, ratios through a reciprocal table and one Newton-Raphson step | `unit-feature`, `unit-recip` |
| Four tree engines per ensemble of 32 depth-5 trees, 992 comparators each, one candidate a cycle, two scores by tree class and a score select per working point, two model banks per ensemble swapped at a named crossing after a CRC-32 seal check | `unit-tree`, `top-swap`, `agreement`, `agreement-heldout`, `agreement-ens1`, `agreement-ens1-heldout`, `formal-model_store`, `formal-crossing` |
| Top 12 objects by 3x3 ET among those passing a selected working point, in each list | `unit-sorter`, `formal-sorter` |
| Second ensemble (taus and photons) in its own store of two banks, class bits and two scores per candidate, score selects, one swap and cancel register naming either store or both | `top-ens_swap`, `top-ens_joint_entry`, `top-ens_resync`, `top-ens_invalid`, `top-ens_reset` |
| Two sorter lists (WP_SEL of ensemble 0, WP_MASK1 of ensemble 1) sharing the 12 objects by OBJ_SPLIT, each list's overflow against its own slots, the split sent on both lanes | `top-ens_split`, `top-ens_wp_mask`, `top-ens_overflow`, `top-ens_lane1_crc` |
| Total ET, HT and missing ET with a 16-iteration CORDIC | `unit-energy_sums`, `met-accuracy` |
| One fixed latency L (50) from the configuration struct, checked at elaboration against 54 | `top-latency` |
| One rule for datapath register writes in traffic: a write that takes effect in cycle t is used by every crossing whose phase 0 comes after t | `top-reg_writes`, `top-calib_reads`, `top-retime_depths`, `top-calib_first_marker` |
| Output framer with the CRC, flags and tag checker on two lanes | `unit-framer`, every top-level test; the tag checker by a deliberate test bug in `make planted-tag`, outside CI |
| Monitoring block with ten slots of 128 crossings: spy on eight selectable input lanes and both output lanes, playback of stored frames after the aligner from the test-enable command, per-lane error counters and per-working-point rate counters | `unit-monitor`, `top-mon_spy`, `top-mon_spy_faults`, `top-mon_out`, `top-mon_play`, `top-mon_play_faults`, `top-mon_retime`, `top-mon_reset`, `top-mon_regs`, `formal-monitor` |
| APB4 register file with an interrupt and the VERSION register reading 0x00010001 (release 1.1), eight rate counters, C register header in `sw/mzg_regs.h` | `unit-regfile`, `unit-regmap`, `top-registers`, `formal-regfile` |
| Asynchronous reset with every control output known after it | `top-reset`, `top-random-reset`, and `make netlist-sim` on the synthesized netlist, outside CI |

The software header `sw/mzg_regs.h` is kept consistent with the RTL by `make unit-regmap`,
which drives every access of its register-map bench through the header's offsets and reset
values. The specification is `doc/interface.rst`. The design notes are in `doc/design.rst`, the
verification plan in `doc/verification_plan.rst` and the review findings in
`doc/design_review.rst`. The tool commands, versions and the tool behind each step are in
`tools/`.

## Running the checks

The test command is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the shipped build `rtl/mzg.f`) and
`make elab` (synthesis lint of the whole design, refusing latches, loops, undriven and
multiply driven nets), then side by side `make test` (unit and top-level tests in the
simulator and in Verilator, the top-level tests from a random start state, the simulator
forms of the proved properties, and the measurements: missing-ET accuracy, decision
agreement and coverage), `make formal` (SymbiYosys proofs) and `make mutants` (the mutation
table in `dv/mutants/`). `make tests-list` prints every test target, and each runs alone,
for example `make unit-cluster` or `make top-swap`.

Each Verilator bench is built once, with line and branch coverage, and that build serves both
its tests and the coverage measurement. `make coverage` only merges and reports the data
after the runs, and fails when a run is missing or failed (`dv/coverage/README.rst`). Every
output, the proofs' included, goes under `$(BUILD)`, which is `build` by default.

Outside CI: `make synth` synthesizes the whole block and prints its worst paths,
`make netlist-sim` runs one top-level test on that netlist from unknown register values,
`make pnr` lays out the units named in `PNR_UNITS` and checks each routed netlist against its
RTL (`make pnr-<unit>` for one unit, `make pnr-eq-<unit>` for the check alone),
`make mutant-proofs` reruns the four equivalence proofs of the mutation table,
`make formal-planted` runs the proofs against deliberate faults, `make formal-crossing-cover`
runs the cover tasks of the crossing proof, and `make planted-tag` runs
top-level tests on copies of the RTL with deliberate faults (the tag fault and three bank-mix
faults).

## Measured results

Each figure names the make target that measured it. Targets are the requirements' figures.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Latency, last input word to output word 0 | at most 54 cycles, one value | 50 cycles for empty and full crossings, masks and two models | `make top-latency` |
| Throughput | 36 candidates a crossing, no bubble | 36 candidates in every crossing of two full orbits | `make top-latency` |
| Decision agreement, model A, working points 0 to 3 | 99.9% or better | 99.983%, 99.986%, 99.972%, 99.950% | `make agreement` |
| Decision agreement, model B, working points 0 to 3 | 99.9% or better | 99.980%, 99.984%, 99.973%, 99.933% | `make agreement` |
| Decision agreement, model C on held-out candidates, working points 0 to 3 | 99.9% or better | 99.985%, 99.982%, 99.966%, 99.953% (its first run gave the same figures) | `make agreement-heldout` |
| Decision agreement, ensemble 1, model D (taus on score 0, photons on score 1), working points 0 to 3 | 99.9% or better | 99.995%, 99.990%, 99.919%, 99.933% (second attempt, see the known issues) | `make agreement-ens1` |
| Decision agreement, ensemble 1, model E on held-out candidates, working points 0 to 3 | 99.9% or better | 99.999%, 99.989%, 99.858%, 99.928%, so working point 2 misses (its first run gave the same figures) | `make agreement-ens1-heldout` |
| Missing-ET magnitude above 20 GeV | within 1% | worst 0.838% over 4,130 events | `make met-accuracy` |
| Missing-ET phi | within one 8-bit step | worst 0.528 step | `make met-accuracy` |
| Ratio features | within one LSB of the exact quotient | worst 1 LSB after the clamp, every denominator below 2^21 | `make unit-recip` |
| Synthesis, whole block with both ensembles, ASAP7 slow corner | 360 MHz | 3,827,474 cells, 376,955 registers, area 448,618 um^2, clock missed by 331 ps by the tool's layout estimate (latest path in the energy sums' CORDIC, `rot_q[15]` to the gain correction's byte products `partial_q`), worst endpoint -614 ps before buffering (the feature builder's reciprocal), 708 s CPU and 4.2 GB with the tree engines and model stores kept as modules | `make synth` |
| Whole-block netlist, one top-level test from unknown register values | passes, control outputs known after reset | test `reset` on the netlist of the synthesis row above, with the memory macro models: 1,491 frames compared, 14,279 checks passed (the control outputs known after reset among them), 0 failed | `make netlist-sim` |
| Mutation table | 30 faults, at most two waived | 49 rows (30 drawn first, 4 more for the aligner and control block, 8 for the monitoring block and 10 on the lines of release 1.1, less 3 whose lines changed): 43 killed, 4 proved equivalent, 2 waived (m62 and m63, lint sinks) | `make mutants` |
| Line and branch coverage of the RTL | 90% each, every exclusion with a reason, the plan's cover points | 99.79% of lines, 98.79% of branches, 111 of 111 cover points hit (merged from the CI run below after its one exclusion line was moved) | `make coverage` |
| Proofs at small sizes | proved or bounded with depth | model store, model swap unit, sorter, register file and monitoring slot ownership proved by k-induction (depths 8, 4, 4, 4, 3), aligner release checked to a bound of 23 cycles from reset, every cover of these reached | `make formal` |
| Crossing proof of both ensembles | proved or bounded with depth | each ensemble's crossing properties (one bank per crossing, scores and pass bits of the crossing's own bank) proved by k-induction at depth 20, one task per ensemble (329 s and 494 s alone); the joint swap properties (both stores armed and fired together, equal swap state while a joint swap waits) checked to a bound of 20 cycles from reset (223 s); the cover tasks are not run in CI (see Known issues) | `make formal-crossing` |
| Unit layouts at 2778 ps, WC and BC | every net routed, no DRC, no negative slack, outputs within 30% of the period, netlist equal to RTL | see the table below | `make pnr-<unit>` |
| CI, `.ci/run` from a clean clone with an empty HOME on the 8-core machine | half an hour | 41.2 minutes (2,473 s) with no other job on the machine: 124 of 125 test targets passed (agreement-ens1-heldout a listed known failure), 7 proofs and 49 mutation rows passed; `make coverage` failed on an exclusion whose aligner lines had moved, mended after the run (the figure above is the same data merged again), and the whole run was not repeated | `.ci/run` |

Unit layouts of this release, each from `syn/pnr/config.mk` and `syn/mzg.sdc` at 2,778 ps
(times in ps, setup and output arrival at WC, hold at both corners, the output budget is
833 ps). The routed netlist of every unit that passed was proved equal to its RTL by the
equivalence checker. The SDC times the output rule directly, with an output delay of 70% of
the period, and every row below comes from a layout under it, except the full-size model
store's, which is the second attempt of release 1.0. In most rows the WC setup figure is the
output rule's slack (the budget less the latest output). The energy sums' row is from the
RTL with the CORDIC gain correction split over two stages.

| Unit | Size | Cells | WC setup | WC hold | BC hold | Latest output | DRC | Unrouted nets | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `mzg_link_rx` | full | 60,191 | 147.0 | 42.6 | 21.7 | 686.4 | 0 | 0 | pass |
| `mzg_aligner` | full | 61,555 | 417.5 | 61.3 | 28.1 | 415.9 | 0 | 0 | pass |
| `mzg_calib` | full | 96,238 | 465.9 | 49.7 | 21.6 | 367.5 | 0 | 0 | pass |
| `mzg_cluster` | full | 422,275 | 136.2 | 39.2 | 17.5 | 697.2 | 0 | 0 | pass |
| `mzg_feature` | full | 284,190 | 283.3 | 34.5 | 11.7 | 550.1 | 0 | 0 | pass |
| `mzg_tree_engine` | full, 32 trees | 301,692 | 162.8 | 55.1 | 22.4 | 670.6 | 0 | 0 | pass |
| `mzg_model_store` | full, 32 trees | 348,452 after clock-tree synthesis | 1,169.1 after clock-tree synthesis | 21.7 after clock-tree synthesis | | | | | missed, global routing congested |
| `mzg_model_store_reduced` | 8 of 32 trees | 88,697 | 124.6 | 56.3 | 22.6 | 582.3, `cancel_ready_o` 1,125.5 of 1,250.1 | 0 | 0 | pass |
| `mzg_sorter` | full | 8,622 | 438.4 | 76.4 | 36.1 | 246.3 | 0 | 0 | pass |
| `mzg_energy_sums` | full | 113,770 | 347.3 | 44.6 | 18.7 | 486.1 | 0 | 0 | pass |
| `mzg_out_framer` | full | 4,553 | 574.2 | 90.8 | 41.3 | 259.2 | 0 | 0 | pass |
| `mzg_control` | full | 656 | 454.9 | 96.6 | 42.2 | 378.5 | 0 | 0 | pass |
| `mzg_counters` | full | 22,713 | 555.8 | 99.8 | 46.2 | 277.6 | 0 | 0 | pass |
| `mzg_regfile` | full | 4,863 | 355.2 | 80.9 | 35.6 | 383.4 | 0 | 0 | pass |
| `mzg_monitor` | full, ten memory macros | 41,894 | 366.0 | 54.9 | 19.4 | 467.4 | 0 | 0 | pass |
| `mzg_model_swap` | full | 328 | 61.4 | 106.0 | 47.1 | forward and response 1,188.7 of 1,250.1, arm and cancel 1,412.1 of 1,666.8 | 0 | 0 | pass |

Each row is measured by `make pnr-<unit>` (`make pnr` runs every unit of `PNR_UNITS`, in which
the model store is the 8-tree stand-in). The swap unit's outputs and the store's
`cancel_ready_o` are judged against the later budgets of the model window (1,250.1 ps, and
1,666.8 ps for the arm and cancel pulses), as the design notes give them. The tree engine's
release 1.1 run was stopped by the kernel for memory in clock-tree synthesis and resumed from
its placement by a copy of the layout script kept outside the repository, and its flow steps
from clock-tree synthesis on took 1,868 s. The cluster finder's first run under this SDC was
stopped by the kernel for memory in clock-tree synthesis, and its second run, without the
setup margin that release 1.0 needed, passed in 2,001 s.

The agreement run (`make agreement`) trains models A and B again from their fixed seeds,
rebuilds the bank images, runs 100,000 generated candidates through the RTL model store and
tree engines, and compares each working point's decision with onnxruntime on NumPy float
features. Every disagreement is printed with its distance to the deciding threshold and its
node flips, and each flip with the quantization step that moved it. `make agreement-heldout`
does the same for model C, trained with model A's settings and working-point rule from a
training seed (303) and classifier seed (3) that no earlier run used, on 100,000 candidates
of a new seed (30000). Its first run gave 99.985%, 99.982%, 99.966% and 99.953%, and the
seeds stay fixed.

`make agreement-ens1` measures ensemble 1 on 100,000 candidates of a mixed set (seed 40000),
in which half of the candidates come from the generator of the other sets and a quarter each
are taus and photons. Model D packs two classifiers of 16 trees with model A's settings and
working-point rule into one bank: a tau classifier against the rest in trees 0 to 15 (class
0) and a photon classifier against the rest in trees 16 to 31 (class 1). Working points 0
and 1 are the tau classifier's at 95% and 85% of its training signal, on score 0, and
working points 2 and 3 the photon classifier's on score 1. Both classifiers are trained on
the integer features of the feature builder, and onnxruntime runs them on the float features.
`make agreement-ens1-heldout` does the same for model E, trained with model D's choices from
seeds that no other run uses (training seed 505, classifier seeds 51 and 52), on candidates
of seed 50000. The bank images are in `dv/tests/cases/`, and each run fails when the images
it rebuilds differ from them. Both targets share the harness build of `make agreement`. With
the harness built, `make agreement-ens1` took 106 s alone and `make agreement-ens1-heldout`
took 204 s beside two other agreement runs.

## Known issues

Timing closure and layout:

- Layout runs unit by unit, because the block is far past 40,000 cells, so the whole block is
  not laid out and its slack after layout is unknown. Paths between units hold only by the
  output rule of the design notes (every unit output within 30% of the period), and the
  reset is not timed.
- The full-size model store missed in both of its layout attempts, so the release lays it
  out at 8 of 32 trees (`mzg_model_store_reduced` in `syn/pnr`, which overrides `num_trees`
  only). The first attempt (950 um die) was stopped after detailed placement at -915 ps in
  the host read mux, which is now pipelined. The second (350 um die, pins on M4, M6, M3, M5
  and M7) met timing after clock-tree synthesis (+1,169 ps setup, +21.7 ps hold at WC) but
  stopped in global routing after 45 minutes: its 64,529 ports took 92% of the 70,188 pin
  slots, and 98% of the overflow lay within 20 um of the die edge. The full tree engine
  passed afterwards with its pins spread over four edges of a 560 um die at 79% of the slots,
  which was not tried on the store.
- Whole-block synthesis of release 1.1 misses the clock on the tool's layout estimate, where
  release 1.0 met it by 8 ps. Its latest path was the energy sums' CORDIC gain correction, a
  27-bit by 16-bit constant product in one stage (`rot_q[15]` to `scaled_q`, missed by 329 ps
  and 386 ps in two runs). The product was split into two byte products and their sum in the
  next stage (`sums_stages` 26, which takes one cycle from the energy sums' balancing delay
  and leaves L at 50), and the estimate still misses by 331 ps, now on the byte products
  (`rot_q[15]` to `partial_q`). Such a product takes well under the period on its own, and
  the energy sums' own layout met setup with 325 ps before the split, so the miss is likely
  the estimate's wires across a die of 3.8 million cells rather than the logic, but this was
  not analysed further. After these two attempts the miss stands at 331 ps (`make synth`).
  The worst endpoints before buffering (-614 ps) are in the feature builder's reciprocal, as
  in release 1.0.
- Whole-block synthesis was stopped by the kernel for memory three times on the shared
  machine: twice in the flat build (at 6.8 GB and 4.2 GB) and once with the tree engines and
  model stores kept as modules (at 3.5 GB, in its last report). The script now keeps those
  modules and writes the netlist before its reports, and the later runs finished in 4.2 GB.
- The model store's `cancel_ready_o` starts at the crossing tag input, because a cancel must
  be refused in the cycle its swap fires and the swap unit decides in that cycle. The swap
  unit's arm, cancel, forward and response paths are also combinational, to keep the wait
  states and the accept cycle of the model window. These ports cannot keep the output rule,
  so the SDC gives them later budgets (45% and 60% of the period) and times their receivers
  with the later arrival (design notes, Model window and joint swap). Each unit layout checks
  its own part. Whole-block synthesis, which keeps the model stores as modules, splits these
  paths at the store's ports by budgets of its own, and there the register file's request
  into the store's window misses by 102.5 ps (`u_regfile.req_addr_q` to the store's
  `rbus_req_i`, `make synth`). The
  reduced store's `cancel_ready_o` arrives at 1,125.5 ps against 1,250.1 ps, and the swap
  unit's ports at 1,188.7 ps against 1,250.1 ps (`make pnr-mzg_model_store_reduced`,
  `make pnr-mzg_model_swap`).
- Unit inputs are timed for hold from 15% of the period, on the assumption that the driving
  flops sit on the same clock tree with about the insertion delay of the receiving unit.
- The memory macro's Liberty view has one corner, so the monitoring block's macros are timed
  with the same figures at WC and BC.
- The full tree engine's hold repair added about 11,300 buffers on its input paths, because
  its clock insertion delay is about 610 ps on the 560 um die.

Verification:

- CI takes 41.2 minutes with the second ensemble (`.ci/run`, 2,473 s), over its half-hour
  aim. Its test step is the long one: 125 targets, four at a time, where release 1.0 had
  101. The top-level Verilator build took 793 s, and the top-level tests of both ensembles
  run longer in both simulators, for example `top-ens_swap` 361 s and `top-ens_joint_entry`
  241 s in the simulator. Each top-level test now runs in an initial block of its own
  (`dv/top/README.rst`), so the largest test coroutine is about 14,000 lines of C++ instead of
  129,000, and the build's C++ is compiled in as many groups as `NPROC` gives; the build took
  2,962 s before that change and 1,172 s after it on a loaded machine (`make vl-top-build`,
  NPROC 4).
- With each top-level test in an initial block of its own, the simulator runs the processes
  woken by one clock edge in another order. `make top-mon_play` then ends one cycle later
  and compares one more output frame (3,688 checks passed against 3,686 before, 1,735 frames
  against 1,734). The other 24 top-level tests compared in the simulator, and all 29 in
  Verilator, gave the same counts as before; `top-mon_out`, `top-mon_spy`, `top-reg_writes`
  and `top-calib_reads` were not compared in the simulator. The likely cause, not confirmed,
  is a wait whose length is computed from the predictor's cycle count in the cycle the
  predictor advances it.
- Model A's training settings (at least 200 candidates per leaf, learning rate 0.1) and the
  working-point placement rule (halfway between the score at the efficiency cut and the next
  lower score the ensemble produces) were chosen after a first agreement run missed the
  target, at 99.675% for model A and 99.890% for model B at working point 3. Model C repeats
  those choices from unused seeds on its own candidates and meets the target at every working
  point (`make agreement-heldout`).
- The held-out ensemble-1 model E misses the agreement target at working point 2 on its first
  run, at 99.858% (`make agreement-ens1-heldout`, listed in `dv/known_failures.txt`). Nearly
  all of its disagreements come from the 5x5 hadronic sum (feature 4) of a photon candidate
  lying exactly on a split threshold, for example a float value of 3.5 against a threshold
  of 3.5. The feature builder rounds the tie up to 4, so the fixed point takes the upper
  branch while the float model stays on the lower one. This happens at every threshold
  whose integer part is odd, and photon candidates have small hadronic sums, where such ties
  are frequent. Model D meets the target at working point 2 by 0.019%. Model E's first run
  used the Python fixed-point evaluation in place of the RTL, because the tree engines did
  not yet carry class bits, and the RTL run gave the same figures. The seeds stay fixed.
- Model D's first attempt was trained on float features, as model A is, and missed the
  target at working points 2 and 3: 99.976%, 99.955%, 99.711% and 99.691% at working points
  0 to 3, measured by `dv/agreement/compare.py` with the Python fixed-point evaluation
  before the RTL carried class bits. The photon classifier's thresholds on the hadronic sums
  fell between the rounding points of the feature builder. The second and last attempt
  trains both classifiers on the integer features, and model E repeats that choice.
- The missing-ET margin is small: the specified rounding and CORDIC give 0.838% at worst
  near 20 GeV against the 1% target.
- The clamp at zero of the second moments may be unreachable with a valid seed (about seven
  million searched cases found none), so its cover point is left out, and Verilator cannot
  count the early return that holds it. Features 0, 1, 3 and 8 to 15 cannot reach 0xFFFF,
  and the hadronic fractions cannot reach 1.0, so those saturation points are left out too.
- A seed threshold of 0 acting as 1 cannot be seen at the ports, because a zero tower is
  never a seed, so no test can tell it apart.
- No port can mistag a crossing, so the tag checker (the frame's tag-error bit, STATUS bit
  0, TAG_ERR_COUNT and `irq_o`) is raised only by a deliberate test bug in a copy of the
  framer, run by `make planted-tag` outside CI.
- Mutation rows m02, m17, m35 and m45 survive their tests because the faults do not change
  the ports. All four are proved equivalent (`make mutant-proofs`), m17 only at one tree, and
  m35 and m45 with both aligners or both monitoring slots read without their concurrent
  assertions. Rows m07 and m33 left the table because their tree-engine
  lines changed when the engine began to register its candidates, and four rows drawn on the
  monitoring slot did not build; all six are in `dv/mutants/removed.tsv` with the reason.
  Row m25 moved with its line when the energy sums began to register the tower ET ahead of
  the partial sums, and keeps its fault (a noise partial-sum term stuck at zero).
- Rows m51 to m64 were drawn on the lines that release 1.1 added or changed in the tree
  engine, model store, swap unit, sorter, framer and register file (`dv/mutants/draw.sh -s`).
  The draw found only four control lines among them, all in the swap unit, and three of those
  set an enum state to '0, which does not build. Rows m51, m52, m53 and m57 did not build and
  are in `dv/mutants/removed.tsv`, and four datapath rows took their place, so one of the ten
  rows of release 1.1 is in control logic. Rows m62 and m63 tie lint sinks of the framer and
  the store to zero and are waived, because the sinks drive nothing. That uses both waivers
  the table allows.
- The proofs remove each module's own concurrent assertions from the proof copies. The model
  store is proved with one tree per bank and no re-timing, the sorter with small ET values
  and no flush, and the sorter proof takes the working point the sorter sampled at phase 0,
  so the carry of WP_SEL is checked by `make unit-sorter` only. The aligner is checked with
  two lanes locked and the other 46 masked and silent, ORBIT_LEN 1 to 3, and the receiver's
  timing taken as an assumption. The crossing proof runs both ensembles, the swap unit and
  both lists with one tree of depth 1 in each store, nine seeds per quadrant as in the block
  and feature values below 4. It checks scores and pass bits on engine 0 of each ensemble
  only, and leaves the feature builder out. The monitoring proof keeps no memory contents and
  takes its timing from a copy of the control block's rules.
- The aligner's release is checked to a bound of 23 cycles from reset and is not proved
  beyond it. k-induction at depth 16 still fails from a start state that reset cannot reach.
- The bank-mix faults of the planted tables make one stage of the tree engine (node
  decisions, leaf select or working points) read the store's present bank select instead of
  the crossing's. A stage reads another bank only while the tail of one crossing is in the
  engine and a swap fires for the next, so the crossing proof now runs nine seeds per
  quadrant and checks scores and pass bits. From reset the node and working-point faults
  change a result only after both banks have been written, sealed and swapped in, which
  takes longer than the proof depth of 20 cycles, so only an induction failure can catch
  them. `make sva-crossing` catches all three on random stimulus, through the score and
  pass-bit assertions (and the leaf fault also through the leaf-bank assertion). Of the six
  bank-mix rows of `make formal-planted` (outside CI), the node row was caught as an
  induction failure by a proof of one ensemble on the release 1.0 engine, and the leaf row
  reached the table's 30-minute limit without a verdict against the single task of both
  ensembles. None was run against the per-ensemble tasks, because those runs were stopped to
  keep the machine free for the CI run.
- The crossing proof runs each ensemble's properties as a task of its own, so the logic that
  only the other ensemble's checker observes drops out of each proof, and both close by
  k-induction at depth 20. A single task with both ensembles failed its k-induction after 52
  minutes, from a start state in which the checker's joint flag was set while the two stores
  held different swap state. The joint swap properties, with the checker's rule that both
  stores hold the same pending flag and target while a joint swap waits, still fail
  k-induction (from a start state that reset cannot reach), so they are checked to a bound of
  20 cycles from reset only. A joint swap can wait an orbit, longer than that bound; the
  simulator form (`make sva-crossing`) checks the same properties over whole orbits.
- The crossing proof's cover tasks (`make formal-crossing-cover`) are not part of `make
  formal`: each reached its first cover points at step 17 and then ran for more than 25
  minutes without reaching the rest, so they have no verdict. The other proofs' covers run in
  CI. That the crossing properties are not vacuous rests on `make sva-crossing`, which fails
  when its stimulus leaves a property without events.
- The release 1.0 top-level test `swap` misses the node-stage bank-mix fault and catches the
  leaf and working-point faults (`dv/top/planted_faults.tsv`, run by `make planted-tag`
  outside CI, which therefore fails on that row). The node fault changes at most the last
  slot of the crossing before each swap. `top-ens_swap` catches all three: its complementary
  banks, which differ in every decision but share their nodes, show the leaf and
  working-point faults, and its joint swaps between banks that also differ in every node
  threshold show the node fault.
- Seven of the eight monitor tests take longer than a minute in Verilator, because every
  word of every captured slot is read back over APB, 2,304 transfers a slot.
- STATUS bit 14 is checked by the ensemble tests only with a split above 0. The
  specification sets it also while the split is 0 when list 1 holds a candidate, which the
  reference model follows, but no test reads it in that case.
- The reference model fires a swap when its crossing leaves the aligner, before the store
  does, so a cancel the block takes between those cycles is not followed. The tests cancel
  only well before the target.
- A slot word that was never written since reset is unknown in simulation, so playing it
  gives unknown tower words. The specification leaves such contents undefined, and the
  tests play only words they wrote or captured.
