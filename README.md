# Merzig-BDT

Merzig-BDT release 1.0 is the decision stage of a level-one calorimeter trigger, written in
SystemVerilog for ASAP7 at 360 MHz. Every 40 MHz bunch crossing it takes 48 link frames
(768 towers), checks each frame with a CRC seeded by the crossing number, deskews and
calibrates the towers, finds up to 36 cluster candidates, builds 16 features for each,
classifies them with a 32-tree depth-5 boosted decision tree ensemble held in run-time
registers, and sends the 12 highest passing objects and the energy sums on two output lanes
at one fixed latency.

```
 48 lanes                                                                         2 lanes
 ---+----> link rx -> aligner -> calib -> cluster -> feature x4 -> tree x4 -> sorter -> framer ---+--->
    |        |  CRC,     ^  ^        |        |  gated grid        ^             ^                |
    |        |  classes  |  |   factor table  +-> energy sums -----|-------------+                |
    |        |           |  played frames                          |                              |
    |        v           |                                   model store (2 banks)                |
    |   +-----------------------------------------------------+                                   |
    +-->| monitoring block: 8 input and 2 output spy slots,   |<----------------------------------+
        | playback, lane error counters, rate counters        |
        +-----------------------------------------------------+
 fast commands -> control (timing, re-timing, test enable, tag checker)   APB4 -> register file -> windows
```

## Features

Release 1.0. Every feature below is built in the RTL and run by the tests named beside it,
all of which are part of `make ci` except where the row says otherwise.

| Feature | Tested by |
| --- | --- |
| 48 input lanes of 32-bit words, nine words per crossing, CRC-16 over the frame and the receiver's own crossing number, which is never sent | `unit-link_rx`, `top-clean_a0`, `top-clean_a4`, `top-clean_a8`, `top-bad_frames` |
| Five frame classes (lost, slipped, stale, repeated, corrupted) counted per lane, bad frames zeroed at one gate before any sum, a `sof` in the word-8 slot slipped on locked and unlocked lanes | `unit-link_rx`, `top-bad_frames`, `top-faults_mix`, `top-early_slip`, `top-early_sof_unlocked` |
| Per-lane lock on the orbit marker, deskew up to 8 words, lockstep release, lane masks, resync under traffic, re-timing with a pipeline flush (a frame whose word 0 has left by the flush cycle is sent whole) | `unit-aligner`, `top-mask_unmask`, `top-resync`, `top-resync_edges`, `top-orbit_change`, `top-retime_depths`, `top-misplaced_marker`, `top-slip_before_marker`, `formal-aligner` |
| Calibration by a 24 by 16 table of u3.9 factors, rounded half to even and saturated, written through a one-entry holding register applied between two crossings | `unit-calib`, `top-reg_writes`, `top-calib_reads` |
| 3x3 local maxima with an asymmetric tie-break over four quadrants with phi wrap, nine seeds per quadrant | `unit-cluster`, `top-clean_a8` |
| 16 features per candidate, ratios through a reciprocal table and one Newton-Raphson step | `unit-feature`, `unit-recip` |
| Four tree engines of 32 depth-5 trees, 992 comparators each, one candidate a cycle, two model banks swapped at a named crossing after a CRC-32 seal check | `unit-tree`, `top-swap`, `agreement`, `agreement-heldout`, `formal-model_store`, `formal-crossing` |
| Top 12 objects by 3x3 ET among those passing a selected working point | `unit-sorter`, `formal-sorter` |
| Total ET, HT and missing ET with a 16-iteration CORDIC | `unit-energy_sums`, `met-accuracy` |
| One fixed latency L (50) from the configuration struct, checked at elaboration against 54 | `top-latency` |
| One rule for datapath register writes in traffic: a write that takes effect in cycle t is used by every crossing whose phase 0 comes after t | `top-reg_writes`, `top-calib_reads`, `top-retime_depths` |
| Output framer with the CRC, flags and tag checker on two lanes | `unit-framer`, every top-level test; the tag checker by a deliberate test bug in `make planted-tag`, outside CI |
| Monitoring block with ten slots of 128 crossings: spy on eight selectable input lanes and both output lanes, playback of stored frames after the aligner from the test-enable command, per-lane error counters and per-working-point rate counters | `unit-monitor`, `top-mon_spy`, `top-mon_spy_faults`, `top-mon_out`, `top-mon_play`, `top-mon_play_faults`, `top-mon_retime`, `top-mon_reset`, `top-mon_regs`, `formal-monitor` |
| APB4 register file with an interrupt and the VERSION register reading 0x00010000 (release 1.0), C register header in `sw/mzg_regs.h` | `unit-regfile`, `unit-regmap`, `top-registers`, `formal-regfile` |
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
`make formal-planted` runs the proofs against deliberate faults, and `make planted-tag` runs a
top-level test on a copy of the RTL with a deliberate tag fault.

## Measured results

Each figure names the make target that measured it. Targets are the requirements' figures.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Latency, last input word to output word 0 | at most 54 cycles, one value | 50 cycles for empty and full crossings, masks and two models | `make top-latency` |
| Throughput | 36 candidates a crossing, no bubble | 36 candidates in every crossing of two full orbits | `make top-latency` |
| Decision agreement, model A, working points 0 to 3 | 99.9% or better | 99.983%, 99.986%, 99.972%, 99.950% | `make agreement` |
| Decision agreement, model B, working points 0 to 3 | 99.9% or better | 99.980%, 99.984%, 99.973%, 99.933% | `make agreement` |
| Decision agreement, model C on held-out candidates, working points 0 to 3 | 99.9% or better | 99.985%, 99.982%, 99.966%, 99.953% (its first run gave the same figures) | `make agreement-heldout` |
| Missing-ET magnitude above 20 GeV | within 1% | worst 0.838% over 4,130 events | `make met-accuracy` |
| Missing-ET phi | within one 8-bit step | worst 0.528 step | `make met-accuracy` |
| Ratio features | within one LSB of the exact quotient | worst 1 LSB after the clamp, every denominator below 2^21 | `make unit-recip` |
| Synthesis, whole block with both ensembles, ASAP7 slow corner | 360 MHz | 3,833,073 cells, 376,902 registers, area 448,842 um^2, clock missed by 329 ps by the tool's layout estimate (latest path in the energy sums' CORDIC, `rot_q` to `scaled_q`), worst endpoint -657 ps before buffering (the feature builder's reciprocal), 705 s CPU and 3.5 GB with the tree engines and model stores kept as modules; no netlist was written, because the kernel stopped the run for memory in its last report | `make synth` |
| Whole-block netlist, one top-level test from unknown register values | passes, control outputs known after reset | not run on release 1.1, because the synthesis row above left no netlist | `make netlist-sim` |
| Mutation table | 30 faults, at most two waived | 40 rows (30 drawn first, 4 more for the aligner and control block, 8 for the monitoring block, less 2 whose lines changed): 36 killed, 4 proved equivalent, 0 waived | `make mutants` |
| Line and branch coverage of the RTL | 90% each, every exclusion with a reason, the plan's cover points | 99.79% of lines, 98.73% of branches, 91 of 91 cover points hit | `make coverage` |
| Proofs at small sizes | proved or bounded with depth | model store, sorter, register file, crossing tags and banks, and monitoring slot ownership proved by k-induction (depths 8, 4, 4, 20, 3), aligner release checked to a bound of 23 cycles from reset, every cover reached | `make formal` |
| Unit layouts at 2778 ps, WC and BC | every net routed, no DRC, no negative slack, outputs within 30% of the period, netlist equal to RTL | see the table below | `make pnr-<unit>` |
| CI, `.ci/run` from a clean clone with an empty HOME on the 8-core machine | half an hour | 27.6 minutes (1,657 s) on an otherwise idle machine, every target passed (101 test targets, 6 proofs, 40 mutation rows); an earlier run of the same targets took 30.9 minutes while a unit layout and whole-block synthesis shared the machine | `.ci/run` |

Unit layouts of this release, each from `syn/pnr/config.mk` and `syn/mzg.sdc` at 2,778 ps
(times in ps, setup and output arrival at WC, hold at both corners, the output budget is
833 ps). The routed netlist of every unit that passed was proved equal to its RTL by the
equivalence checker.

| Unit | Size | Cells | WC setup | WC hold | BC hold | Latest output | DRC | Unrouted nets | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `mzg_link_rx` | full | 59,167 | 1,187.1 | 45.9 | 21.6 | 757.5 | 0 | 0 | pass |
| `mzg_aligner` | full | 61,513 | 1,349.7 | 55.3 | 22.5 | 460.8 | 0 | 0 | pass |
| `mzg_calib` | full | 95,897 | 830.8 | 47.5 | 20.1 | 504.6 | 0 | 0 | pass |
| `mzg_cluster` | full | 422,908 | 1,185.7 | 56.1 | 24.2 | 759.0 | 0 | 0 | pass |
| `mzg_feature` | full | 286,749 | 921.1 | 38.5 | 10.9 | 635.7 | 0 | 0 | pass |
| `mzg_tree_engine` | full, 32 trees | 301,692 | 162.8 | 55.1 | 22.4 | 670.6 | 0 | 0 | pass |
| `mzg_model_store` | full, 32 trees | 348,452 after clock-tree synthesis | 1,169.1 after clock-tree synthesis | 21.7 after clock-tree synthesis | | | | | missed, global routing congested |
| `mzg_model_store_reduced` | 8 of 32 trees | 88,697 | 124.6 | 56.3 | 22.6 | 582.3, `cancel_ready_o` 1,125.5 of 1,250.1 | 0 | 0 | pass |
| `mzg_sorter` | full | 8,622 | 438.4 | 76.4 | 36.1 | 246.3 | 0 | 0 | pass |
| `mzg_energy_sums` | full | 115,728 | 448.0 | 42.4 | 14.6 | 530.9 | 0 | 0 | pass |
| `mzg_out_framer` | full | 4,553 | 574.2 | 90.8 | 41.3 | 259.2 | 0 | 0 | pass |
| `mzg_control` | full | 653 | 504.6 | 95.0 | 43.5 | 359.1 | 0 | 0 | pass |
| `mzg_counters` | full | 22,938 | 1,372.0 | 53.0 | 46.1 | 345.4 | 0 | 0 | pass |
| `mzg_regfile` | full | 4,863 | 355.2 | 80.9 | 35.6 | 383.4 | 0 | 0 | pass |
| `mzg_monitor` | full, ten memory macros | 42,111 | 1,131.6 | 54.7 | 15.7 | 701.3 | 0 | 0 | pass |
| `mzg_model_swap` | full | 328 | 61.4 | 106.0 | 47.1 | forward and response 1,188.7 of 1,250.1, arm and cancel 1,412.1 of 1,666.8 | 0 | 0 | pass |

Each row is measured by `make pnr-<unit>` (`make pnr` runs every unit of `PNR_UNITS`, in which
the model store is the 8-tree stand-in). The swap unit's outputs and the store's
`cancel_ready_o` are judged against the later budgets of the model window (1,250.1 ps, and
1,666.8 ps for the arm and cancel pulses), as the design notes give them. The tree engine's
release 1.1 run was stopped by the kernel for memory in clock-tree synthesis and resumed from
its placement, and its flow steps from clock-tree synthesis on took 1,868 s. The counters' row is from the previous layout of
the same RTL. The cluster finder's run was resumed after its final copy step, with placement
and routing kept, because the disk filled for a moment; its flow steps took 2,552 s.

The agreement run (`make agreement`) trains models A and B again from their fixed seeds,
rebuilds the bank images, runs 100,000 generated candidates through the RTL model store and
tree engines, and compares each working point's decision with onnxruntime on NumPy float
features. Every disagreement is printed with its distance to the deciding threshold and its
node flips, and each flip with the quantization step that moved it. `make agreement-heldout`
does the same for model C, trained with model A's settings and working-point rule from a
training seed (303) and classifier seed (3) that no earlier run used, on 100,000 candidates
of a new seed (30000). Its first run gave 99.985%, 99.982%, 99.966% and 99.953%, and the
seeds stay fixed.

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
- Whole-block synthesis of release 1.1 misses the clock by 329 ps (11.8%) on the tool's
  layout estimate, where release 1.0 met it by 8 ps. The estimate's latest path is the
  energy sums' CORDIC scaling (`rot_q[15]` to `scaled_q`), a unit that release 1.1 did not
  change, and the worst endpoints before buffering (-657 ps) are in the feature builder's
  reciprocal and moment units, as before. The block has 79% more cells and the estimate's
  clock tree is 342 ps deep. Why the CORDIC path became the latest was not analysed, and no
  RTL was changed for it.
- Whole-block synthesis was stopped by the kernel for memory three times on the shared
  machine: twice in the flat build (at 6.8 GB and 4.2 GB) and once with the tree engines and
  model stores kept as modules (at 3.5 GB, in the last report, before the netlist was
  written). The script now writes the netlist before its reports. Without a netlist,
  `make netlist-sim` was not run on release 1.1.
- The shared SDC puts unit outputs at 30% of the period as an output delay, so the timing
  repair of a layout may use 70% of the period on an output path while the output rule
  allows 30%. The cluster finder needed a setup margin (`SETUP_SLACK_MARGIN` 1150) to keep
  its grid outputs inside the rule. Timing the rule directly in the SDC is not done.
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

- CI takes 27.6 minutes, close to its half-hour aim. Its serial step is the top-level
  Verilator build with coverage (1,193 s, against 494 s to 569 s in the runs of the previous
  release): one coroutine of about 129,000 lines of C++ holds the testbench's tests and is
  compiled by one core. Splitting the tests out of the initial block would shorten it. No
  2-core machine was timed.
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
- No port can mistag a crossing, so the tag checker (the frame's tag-error bit, STATUS bit
  0, TAG_ERR_COUNT and `irq_o`) is raised only by a deliberate test bug in a copy of the
  framer, run by `make planted-tag` outside CI.
- Mutation rows m02, m17, m35 and m45 survive their tests because the faults do not change
  the ports. All four are proved equivalent (`make mutant-proofs`), m17 only at one tree, and
  m35 and m45 with both aligners or both monitoring slots read without their concurrent
  assertions. No row is waived. Rows m07 and m33 left the table because their tree-engine
  lines changed when the engine began to register its candidates, and four rows drawn on the
  monitoring slot did not build; all six are in `dv/mutants/removed.tsv` with the reason.
  Row m25 moved with its line when the energy sums began to register the tower ET ahead of
  the partial sums, and keeps its fault (a noise partial-sum term stuck at zero).
- The proofs remove each module's own concurrent assertions from the proof copies. The model
  store is proved with one tree per bank and no re-timing, the sorter with small ET values
  and no flush, and the sorter proof takes the working point the sorter sampled at phase 0,
  so the carry of WP_SEL is checked by `make unit-sorter` only. The aligner is checked with
  two lanes locked and the other 46 masked and silent, ORBIT_LEN 1 to 3, and the receiver's
  timing taken as an assumption. The crossing proof runs one tree of depth 1 and three seeds
  per quadrant and leaves the feature builder out. The monitoring proof keeps no memory
  contents and takes its timing from a copy of the control block's rules.
- The aligner's release is checked to a bound of 23 cycles from reset and is not proved
  beyond it. k-induction at depth 16 still fails from a start state that reset cannot reach.
- Two faults that make the tree engines take the store's bank select for every slot instead
  of the one latched at slot 0 pass the crossing proof, because the store moves its select
  only when a crossing's first candidate enters. They are not in the planted table.
- The specification does not say what a `sof` in word slots 1 to 7 of a frame does on an
  unlocked lane, so the top-level tests leave it unchecked.
- No test writes a calibration entry that takes effect in the marker cycle that first
  establishes timing, so that branch of the reference model is not run.
- Seven of the eight monitor tests take longer than a minute in Verilator, because every
  word of every captured slot is read back over APB, 2,304 transfers a slot.
- A slot word that was never written since reset is unknown in simulation, so playing it
  gives unknown tower words. The specification leaves such contents undefined, and the
  tests play only words they wrote or captured.
