# Merzig-BDT

Merzig-BDT release 1.4 is the decision stage of a level-one calorimeter trigger, written in
SystemVerilog for ASAP7 at 360 MHz. Every 40 MHz bunch crossing it takes 48 link frames
(768 towers), checks each frame with a CRC seeded by the crossing number, deskews and
calibrates the towers, and subtracts from each tower a pileup offset of its eta ring chosen
by the crossing's own pileup estimate. It finds up to 36 cluster candidates on the corrected
grid, builds 16 features for each, and classifies them with two 32-tree depth-5 boosted
decision tree ensembles held in run-time registers: ensemble 0 of release 1.0 and ensemble 1
for taus and photons. It sends the 12 highest passing objects, shared between the two
ensembles' lists by a split, the energy sums and the pileup estimate on two output lanes,
and up to seven jets of a 9x9 jet finder with pileup subtraction, their count and jet HT on
a third lane, all at one fixed latency. Every model bit of both banks of both model stores is
held in three copies read through a majority vote, and a scrubber in each store repairs the
copies one word a cycle, so a single-event upset in a copy changes no decision.

```
 48 lanes                                                                                                                  3 lanes
 ---+--> link rx --> aligner -+-> calib --> cluster --+-> feature x4 -+-> ensemble 0: tree x4 -> sorter, list 0 -+-> framer --+-->
    |      CRC,          ^    |   factor     ^ offsets|               +-> ensemble 1: tree x4 -> sorter, list 1 -+  lanes 0,1 |
    |      classes       |    |   table      |        +-> energy sums -------------------------------------------+  (split)   |
    |                    |    |              |        +-> jet finder (9x9 seeds, donut, top seven) --------------+  lane 2    |
    |                    |    +-> pileup ----+--- N, bin (lane 1 word 6) ----------------------------------------+            |
    |      played frames |                                    model store 0, model store 1 (2 banks each, 3 copies voted,     |
    |                    |                                    scrubber one word a cycle)                                      |
    |                    |                                    swap unit: registered model window, joint swap                  |
    |   +-----------------------------------------------------+                                                               |
    +-->| monitoring block: 8 input and 3 output spy slots,   |<--------------------------------------------------------------+
        | playback, lane error counters, rate counters        |
        +-----------------------------------------------------+
 fast commands -> control (timing, re-timing, test enable, tag checker of both paths)   APB4 -> register file -> windows
```

## Features

Release 1.4. Every feature below is built in the RTL and run by the tests named beside it,
all of which are part of `make ci` except where the row says otherwise.

| Feature | Tested by |
| --- | --- |
| 48 input lanes of 32-bit words, nine words per crossing, CRC-16 over the frame and the receiver's own crossing number, which is never sent | `unit-link_rx`, `top-clean_a0`, `top-clean_a4`, `top-clean_a8`, `top-bad_frames` |
| Five frame classes (lost, slipped, stale, repeated, corrupted) counted per lane, bad frames zeroed at one gate before any sum, a `sof` in the word-8 slot slipped on locked and unlocked lanes, a `sof` in word slots 1 to 7 dropping the unfinished frame of an unlocked lane | `unit-link_rx`, `top-bad_frames`, `top-faults_mix`, `top-early_slip`, `top-early_sof_unlocked`, `top-sof_mid_unlocked`, `top-rx_acquire_slip`, `top-rx_acquire_late`, `top-rx_acquire_dark`, `top-rx_relock_late`, `top-rx_orbit_len1` |
| Per-lane lock on the orbit marker, deskew up to 8 words, lockstep release, lane masks, resync under traffic, re-timing with a pipeline flush (a frame whose word 0 has left by the flush cycle is sent whole) | `unit-aligner`, `top-mask_unmask`, `top-resync`, `top-resync_edges`, `top-rx_resync_pair`, `top-orbit_change`, `top-retime_depths`, `top-misplaced_marker`, `top-slip_before_marker`, `top-verdict_early_word8`, `top-acquire_after_late`, `top-acquire_first_frame`, `top-acquire_relock_skew8`, `top-skew_step_marker`, `top-retime_lower_verdict`, `top-retime_lower_sweep`, `formal-aligner` |
| Calibration by a 24 by 16 table of u3.9 factors, rounded half to even and saturated, written through a one-entry holding register applied between two crossings (one module for the calibration and pileup windows) | `unit-calib`, `top-reg_writes`, `top-calib_reads`, `top-calib_first_marker`, `top-hold_calib_sweep`, `top-hold_flush_idle`, `formal-hold_entry`, `sva-hold_entry` |
| Pileup estimate per crossing: towers with raw ET at or above PU_TOWER_THR on the rings of PU_RING_MASK, counted after the playback substitution on the lanes the gate keeps (N, 0 to 768), binned against seven edges in any order, and the 24 ring offsets of the bin subtracted from the gated grid (a tower at 4095 stays saturated, none goes below zero); the edges and the 24 by 8 offset table written through a holding entry applied between two crossings; N and the bin on lane 1 word 6 and in PU_LAST | `unit-pileup`, `top-pu_ring_offsets`, `top-pu_saturated`, `top-pu_keep`, `top-pu_bins`, `top-pu_writes`, `top-pu_flush_reset`, `top-pu_latency`, `top-pu_random`, `top-hold_pu_sweep`, `top-hold_flush_idle`, `formal-pileup`, `sva-pileup`, `formal-hold_entry`, `sva-hold_entry`; `make pileup-study` outside CI |
| 3x3 local maxima on the corrected grid with an asymmetric tie-break over four quadrants with phi wrap, nine seeds per quadrant | `unit-cluster`, `top-clean_a8` |
| 16 features per candidate, ratios through a reciprocal table and one Newton-Raphson step, hadronic sums kept in eighths of a count with no rounding | `unit-feature`, `unit-recip` |
| Four tree engines per ensemble of 32 depth-5 trees, 992 comparators each, one candidate a cycle, two scores by tree class and a score select per working point, two model banks per ensemble swapped at a named crossing after a CRC-32 seal check | `unit-tree`, `top-swap`, `top-swap_flush_entry`, `agreement`, `agreement-heldout`, `agreement-ens1`, `agreement-ens1-heldout`, `agreement-ens1-f`, `formal-model_store`, `formal-crossing` |
| Triplicated model registers: every image bit of both banks of both stores in three copy arrays, each its own instance, read only through a combinational majority by the engines, the host read-back and the CRC check; the store state (active bank and its valid bit, sealed, swap pending and its crossing, scrub enable and pointer) in three copies corrected every cycle; one next-value rule for every copy; a scrubber per store visiting the 4,040 image words of both banks one a cycle (11.2 us a pass); correction count and last record; MODEL_INJECT for in-system test of every field and state bit; each store arms a swap only with its own voted seal | `unit-model_store`, `top-tmr_field_upsets`, `top-tmr_field_short`, `top-tmr_state_upsets`, `top-tmr_sealed_shadow`, `top-tmr_double_upset`, `top-tmr_visit_collide`, `top-tmr_swap_state`, `top-tmr_shared_cycle`, `top-tmr_reset_pass`, `top-tmr_refused`, `top-tmr_drain_edge`, `formal-model_store`, `sva-model_store` |
| Top 12 objects by 3x3 ET among those passing a selected working point, in each list | `unit-sorter`, `formal-sorter` |
| Second ensemble (taus and photons) in its own store of two banks, class bits and two scores per candidate, score selects, one swap and cancel register naming either store or both, a registered model window whose swap and cancel are decided from flops | `top-ens_swap`, `top-ens_joint_entry`, `top-ens_resync`, `top-ens_invalid`, `top-ens_reset`, `top-ens_cancel_window`, `formal-model_swap`, `formal-crossing` |
| Two sorter lists (WP_SEL of ensemble 0, WP_MASK1 of ensemble 1) sharing the 12 objects by OBJ_SPLIT, each list's overflow against its own slots, the split sent on both lanes | `top-ens_split`, `top-ens_wp_mask`, `top-ens_overflow`, `top-ens_lane1_crc` |
| Total ET, HT and missing ET with a 16-iteration CORDIC | `unit-energy_sums`, `met-accuracy` |
| Jet finder on the corrected grid: seeds by the largest key in a 9x9 window with phi wrap, raw sum of 81 towers less the three lowest of four 3x9 donut strips (JET_PU_EN), the seven highest jets, count to 30, overflow and jet HT over every counted jet, streamed three rows a cycle with a crossing tag on every buffered row | `unit-jet`, `formal-jet_merge`, `sva-jet_merge`, `top-jet_flat_below`, `top-jet_flat_above`, `top-jet_edges`, `top-jet_lattice`, `top-jet_compact`, `top-jet_saturate`, `top-jet_regs`, `top-jet_masked`, `top-jet_reset` |
| One fixed latency L (51) from the configuration struct, checked at elaboration against 54 | `top-latency`, `top-pu_latency` |
| One rule for datapath register writes in traffic: a write that takes effect in cycle t is used by every crossing whose phase 0 comes after t | `top-reg_writes`, `top-calib_reads`, `top-retime_depths`, `top-calib_first_marker` |
| Output framer with the CRC, flags and tag checker on three lanes, lane 1 word 6 carrying the pileup bin and N, lane 2 carrying the jets, jet HT, count and overflow, the jet list's own crossing tag checked beside the classifier's | `unit-framer`, every top-level test, `top-jet_lane2_crc`, `top-jet_status_cycle`; the tag checker of both paths by deliberate test bugs in `make planted-tag`, outside CI |
| Monitoring block with eleven slots of 128 crossings: spy on eight selectable input lanes and all three output lanes, playback of stored frames after the aligner from the test-enable command, per-lane error counters and per-working-point rate counters | `unit-monitor`, `top-mon_spy`, `top-mon_spy_faults`, `top-mon_out`, `top-mon_play`, `top-mon_play_faults`, `top-mon_retime`, `top-mon_reset`, `top-mon_regs`, `top-jet_spy`, `formal-monitor` |
| APB4 register file with an interrupt and the VERSION register reading 0x00010004 (release 1.4), STATUS bits 16 and 17 for a correction in each model store, the wait states of every window stated in cycles, eight rate counters, the jet registers JET_SEED_THR, JET_PU_EN and JET_HT_THR, the pileup registers PU_TOWER_THR, PU_RING_MASK and the pileup window (edges, PU_LAST, offsets), C register header in `sw/mzg_regs.h` | `unit-regfile`, `unit-regmap`, `top-registers`, `top-pu_writes`, `top-win_wait_states`, `top-win_fire_status`, `formal-regfile` |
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

It starts the top-level Verilator build (`make vl-top-build`) beside `make lint` (Verilator
`-Wall` and slang on the shipped build `rtl/mzg.f`) and `make elab` (synthesis lint of the
whole design, refusing latches, loops, undriven and multiply driven nets). Once both pass,
`make test` (unit and top-level tests in the simulator and in Verilator, the top-level tests
from a random start state, the simulator forms of the proved properties, and the
measurements: missing-ET accuracy, decision agreement and coverage), `make formal`
(SymbiYosys proofs) and `make mutants` (the mutation table in `dv/mutants/`) run side by side.
The tests run one a core up to six at a time (`JOBS`) below the build's priority, and the
proofs and mutants below the tests'. `make tests-list` prints every test target, and each runs
alone, for example `make unit-cluster` or `make top-swap`; `PLUSARGS=+WRITE_LOG` passes
plusargs to one run. The test runner fails on a target listed in `dv/known_failures.txt`
that passes, so the list stays true.

Each Verilator bench is built once, with line and branch coverage, and that build serves both
its tests and the coverage measurement. `make coverage` only merges and reports the data
after the runs, and fails when a run is missing or failed (`dv/coverage/README.rst`). Every
output, the proofs' included, goes under `$(BUILD)`, which is `build` by default.

Outside CI: `make synth` synthesizes the whole block and prints its worst paths,
`make netlist-sim` runs top-level tests on that netlist from unknown register values (the reset
test, and a pileup test that writes the ring offsets, bin edges and tower threshold),
`make pnr` lays out the units named in `PNR_UNITS` and checks each routed netlist against its
RTL (`make pnr-<unit>` for one unit, `make pnr-eq-<unit>` for the check alone),
`make mutant-proofs` reruns the eight equivalence proofs of the mutation table,
`make formal-planted` runs the proofs against deliberate faults, `make formal-crossing-cover`
runs the cover tasks of the crossing proof, and `make planted-tag` runs
top-level tests on copies of the RTL with deliberate faults (the tag fault, the jet delay line
one crossing long and one short, the working-point bank-mix fault against `top-swap` and three
bank-mix faults against `top-ens_swap`). `make jet-pileup` measures the jet ET under pileup, `make pileup-study` the cluster, jet and total ET under generated pileup with and without the offset table,
`make synth-paths` reports the whole-block estimate's latest paths with and without wires,
`make pnr-paths-<unit>` reports the same paths in a unit's layout, and
`make pnr-resume-<unit>` continues a layout that was stopped.

## Measured results

Each figure names the make target that measured it. Targets are the requirements' figures.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Latency, last input word to output word 0 | at most 54 cycles, one value | 51 cycles for empty and full crossings, masks, two models, and at several alignment depths, bins and offsets | `make top-latency`, `make top-pu_latency` |
| Throughput | 36 candidates a crossing, no bubble | 36 candidates in every crossing of two full orbits | `make top-latency` |
| Decision agreement, model A, working points 0 to 3 | 99.9% or better | 99.989%, 99.990%, 99.976%, 99.963% | `make agreement` |
| Decision agreement, model B, working points 0 to 3 | 99.9% or better | 99.980%, 99.984%, 99.972%, 99.927% | `make agreement` |
| Decision agreement, model C on held-out candidates, working points 0 to 3 | 99.9% or better | 99.989%, 99.989%, 99.979%, 99.969% | `make agreement-heldout` |
| Decision agreement, ensemble 1, model D (taus on score 0, photons on score 1), working points 0 to 3 | 99.9% or better | 99.998%, 100.000%, 100.000%, 99.995% | `make agreement-ens1` |
| Decision agreement, ensemble 1, model E, working points 0 to 3 | 99.9% or better | 100.000%, 99.998%, 99.993%, 99.997% (it missed working point 2 at 99.858% while the hadronic sums were rounded to whole counts) | `make agreement-ens1-heldout` |
| Decision agreement, ensemble 1, model F on held-out candidates, working points 0 to 3 | 99.9% or better | 99.999%, 100.000%, 99.996%, 99.997% (its first and only run) | `make agreement-ens1-f` |
| Missing-ET magnitude above 20 GeV | within 1% | worst 0.838% over 4,130 events | `make met-accuracy` |
| Missing-ET phi | within one 8-bit step | worst 0.528 step | `make met-accuracy` |
| Ratio features | within one LSB of the exact quotient | worst 1 LSB after the clamp, every denominator below 2^21 | `make unit-recip` |
| Cluster 3x3 ET, jet ET and total ET under generated pileup, with offsets 0 and from the derived table | no target | 3x3 ET from +2.2 to +36.2 GeV with offsets 0 to -2.1 to +1.2 GeV with the table over densities of 0.5 to 8 counts a tower; the table below | `make pileup-study` |
| Jet ET sent less the jet's own ET, jets of 20 to 200 GeV, 100 a case | no target | flat pileup of k counts a tower: +40.5 k GeV without subtraction and 0 with it inside eta 7 to 16, +10.1 to +78.2 GeV with it at the eta edges for k 1 to 8; random pileup of mean 1, 2, 4, 8 counts: about +40, +82, +165, +328 GeV without subtraction and +2.2 ± 6.5, +5.3 ± 8.8, +8.9 ± 12.9, +13.4 ± 15.8 GeV with it | `make jet-pileup` |
| Synthesis, whole block with both ensembles, the triplicated model stores, the jet finder and the pileup unit, ASAP7 slow corner | 360 MHz | 6,543,958 cells, 708,874 registers, area 773,092 um^2, clock missed by 20 ps by the tool's layout estimate at the border of the kept tree engine (latest path from the reset register `out_side[2]` to the port `score_o[40]`, a register and the inverter that restores its polarity, no logic; within the 3% by which layouts part from the estimate, see the known issues); at the top level the swap unit's arm registers into the stores' swap-arm inputs miss by 2.5 ps and its store address register into a store's request by 0.9 ps; 363 s CPU, 4.8 GB at its results, 4.4 minutes on three threads, with the tree engines, model stores and copy arrays kept as modules, on the RTL after the change of the aligner's verdict hold, and with the same figures in the run before the last `make pnr` (6 min 7 s, 7.8 GB) | `make synth` |
| Flop count of each model store | three times the triplicated bits plus the rest, no copy collapsed | 201,475 flops a store: 64,561 in each of the three copy instances (64,464 image bits, 29 state bits and the copy's own 68 write and injection request flops), every one found in all three copies, and 7,792 others; the check fails on the release 1.3 store, which has no copies | `make synth` |
| Whole-block netlist, top-level tests from unknown register values | passes, control outputs known after reset | the whole target on the netlist of `make synth` above (6,543,958 cells, after the change of the aligner's verdict hold), with the memory macro models and all three lanes compared, passed its three tests in 10 min 42 s (784 s user, 98 s system, 12.4 GB at most): `reset` 14,683 checks (1,716 frames), `pu_random` 3,189 (309 frames with N, bin and latency checked), `tmr_field_short`, which injects an upset into each field kind of both stores and reads the count, the last record and STATUS at their cycles, 1,658 (548 frames), 0 failed. The first whole attempt of release 1.4 was stopped by the kernel for memory in `reset` while other runs grew on the shared machine | `make netlist-sim` |
| Mutation table | 30 faults, at most two waived | 93 rows (30 drawn first, 4 more for the aligner and control block, 8 for the monitoring block, 10 on the lines of release 1.1 and 11 more control rows on them, 10 on the jet finder, 10 on the lines of release 1.3, 14 on the lines of release 1.4, 6 on the shared holding entry and 6 more on release 1.4's scrub pointer, swap guard, swap unit decode and STATUS bits, less 16 whose lines changed or that did not build): 82 killed, 10 proved equivalent, 1 waived (m63, a lint sink), in the CI run below; the whole target took 762 s on a loaded machine on its branch | `make mutants` |
| Line and branch coverage of the RTL | 90% each, every exclusion with a reason, the plan's cover points | 99.81% of lines (4,779 of 4,788), 99.02% of branches (812 of 820), 262 of 262 cover points hit, from the data of the CI run below (111 runs merged); the holding entry 48 of 49 lines and 11 of 12 branches (the limit of ALIGN_DEPTH to 8, which the register file never exceeds) | `make coverage` |
| Proofs at small sizes | proved or bounded with depth | model store (triplicated, one depth-3 tree a bank: voted state against a single-copy reference, no arm without the voted seal, the visit schedule and a 38-cycle pass, the last value written kept under one upset per bit between visits, event timing, injection refusals), model swap unit, sorter, register file, monitoring slot ownership, the jet finder's top-seven merge, the pileup unit's table versions and window handshake, and the shared holding entry alone at both apply lags against a checker of the specified rule proved by k-induction (depths 7, 4, 4, 4, 3, 4, 3, 18), aligner release checked to a bound of 23 cycles from reset with a reach task that fails the target when the assumptions cannot be met through step 22, every cover of these reached | `make formal` |
| Crossing proof of both ensembles | proved or bounded with depth | each ensemble's crossing properties (one bank per crossing, scores and pass bits of the crossing's own bank) proved by k-induction at depth 20, one task each (2,216 s and 2,308 s on a loaded machine); the joint swap properties proved by k-induction at depth 6 with swap-state invariants (819 s), each time from release 1.2 on a loaded machine; both lists leaving together checked to a bound of 40 cycles, past the first lists at step 21 (158 s of CPU run alone; the earlier bound of 20 ended before them, see Known issues); the whole target 2,049 s wall and 2,170 s of CPU in the CI run below, with the crossing entry's flush rule in its harness; the cover tasks are not run in CI (see Known issues) | `make formal-crossing` |
| Unit layouts at 2778 ps, WC and BC | every net routed, no router DRC, no negative setup or hold slack at WC and BC, an early and a late delay on every port, outputs within 30% of the period, netlist equal to RTL | 18 of 18 units passed in one run of `make pnr` after `make synth`, from a clean checkout on the 8-core machine, in 2 h 21 min (8.0 GB at most, with the first CI run of these changes beside it for an hour); the table below | `make pnr` |
| CI, `.ci/run` from a clean clone with an empty HOME on the 8-core machine | half an hour | 48.4 minutes (2,904 s), 354.6 CPU minutes (343.3 user, 11.4 system), alone on the machine: 244 of 244 test targets, 10 proofs and 93 mutation rows (82 killed, 10 equivalent, 1 waived) passed, coverage 99.81% of lines and 99.02% of branches, 262 of 262 cover points, on the code of the final commit but one (after it the store's clock-tree lines moved within the layout config, which CI does not read, and the README, design notes and tool notes changed); the run before it, with a layout beside it, failed when the kernel stopped a crossing proof task for memory. The 35.1 minutes and 250.7 CPU minutes of the run before these changes were not reached again, with no test, proof or RTL changed; the cause was not analysed | `.ci/run` |

Unit layouts, all from one run of `make synth` and then `make pnr` from a clean checkout of
the final RTL on the 8-core machine, each unit from `syn/pnr/config.mk` and `syn/mzg.sdc` at
2,778 ps (times in ps, setup and output arrival at WC, hold at both corners, the output budget
is 833 ps). `make pnr` lays out every unit of `PNR_UNITS` in turn, the model store as the
8-tree stand-in, and proves each routed netlist equal to its RTL with the equivalence checker.
Every module of the block lies in one of these units, and only the top's own gates between
them are not laid out (see the known issues). The SDC times the output rule directly, with an
output delay of 70% of the period, so in most rows the WC setup figure is the output rule's
slack. Every output, the model window's included, is judged against the rule, and the layout
summary fails a unit on any of the checks listed in `tools/README.rst`.

| Unit | Size | Cells | WC setup | WC hold | BC hold | Latest output | DRC | Unrouted nets | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `mzg_reset_sync` | full | 10 | 684.0 | 66.8 | 31.0 | 149.4 | 0 | 0 | pass |
| `mzg_control` | full | 688 | 471.2 | 95.2 | 41.1 | 362.2 | 0 | 0 | pass |
| `mzg_sorter` | full | 8,635 | 421.6 | 67.8 | 30.8 | 245.1 | 0 | 0 | pass |
| `mzg_out_framer` | full, three lanes | 6,011 | 588.2 | 73.5 | 33.5 | 245.2 | 0 | 0 | pass |
| `mzg_link_rx` | full | 60,784 | 345.1 | 52.1 | 18.2 | 488.3 | 0 | 0 | pass |
| `mzg_energy_sums` | full | 114,311 | 370.9 | 45.8 | 20.1 | 462.5 | 0 | 0 | pass |
| `mzg_counters` | full | 22,713 | 555.8 | 99.8 | 46.2 | 277.6 | 0 | 0 | pass |
| `mzg_regfile` | full | 5,415 | 355.4 | 79.1 | 34.9 | 404.6 | 0 | 0 | pass |
| `mzg_aligner` | full | 61,815 | 410.8 | 57.1 | 27.4 | 422.6 | 0 | 0 | pass |
| `mzg_calib` | full | 96,610 | 444.5 | 48.5 | 20.9 | 388.9 | 0 | 0 | pass |
| `mzg_pileup` | full | 16,681 | 457.9 | 74.6 | 33.3 | 375.5 | 0 | 0 | pass |
| `mzg_cluster` | full, with the subtraction stage | 504,659 | 43.0 | 12.4 | 12.2 | 790.4 | 0 | 0 | pass |
| `mzg_feature` | full | 271,623 | 299.8 | 31.2 | 15.3 | 533.6 | 0 | 0 | pass |
| `mzg_model_store_reduced` | 8 of 32 trees, triplicated, copies in stripes | 393,638 | 43.5 | 47.8 | 21.2 | 789.9 | 0 | 0 | pass |
| `mzg_tree_engine` | full, 32 trees | 301,692 | 162.8 | 55.1 | 22.4 | 670.6 | 0 | 0 | pass |
| `mzg_monitor` | full, eleven memory macros | 42,353 | 373.3 | 57.9 | 18.1 | 460.1 | 0 | 0 | pass |
| `mzg_model_swap` | full | 558 | 592.3 | 87.9 | 41.1 | 241.1 | 0 | 0 | pass |
| `mzg_jet_finder` | full | 193,622 | 361.1 | 37.5 | 15.2 | 472.4 | 0 | 0 | pass |

The model store's three copy arrays sit in stripes of their own, eight a copy interleaved
across a 450 um core, made by `syn/pnr/copy_regions.tcl` in the flow's floorplan hook, and the
layout report measures the least distance between the three registers of every triplicated
bit and fails below COPY_PITCH_UM (10 um, set in `syn/pnr/config.mk` with its reason). The
least distance is 11.61 um over 16,321 bits, none missing. Every store output is the vote of
three copy flops, so the clock's insertion delay at those flops counts in full against the
output rule. With the flow's default clock tree the store missed it after its read mux and
copies took their final form (latest output 871.4 ps, 893 outputs late, an 11-level tree of
about 515 ps). The store's clock tree now takes sink clusters of up to 64 within 100 um and
useful skew of up to 10% of the period, which clock the copy flops that drive outputs early
(latency 334 to 578 ps). The trials behind this setting are in the design notes (Copy
regions in layout).

Two layouts are not part of `make pnr` and were not run again on the final RTL: the full-size
model store of release 1.3, a single copy at 32 trees (`make pnr-mzg_model_store`: 293,418
cells, WC setup 105.1 ps, hold 66.6 and 30.7 ps, latest output 728.3 ps, passed on the tree
engine's 560 um die and pin layers), and the tree engine's 8-tree stand-in
(`make pnr-mzg_tree_engine_reduced`), which the full-size tree engine above replaces.

The pileup study (`make pileup-study`, outside CI, 5 min 48 s) derives an offset table from
2,000 generated pileup-only crossings in each of eight density classes (the test case
`dv/tests/cases/pileup_offsets.txt`, written by `dv/pileup/pileup_gen.py`, which the target
checks against its generator's output). Each offset is the mean calibrated ET of a tower of
its ring and class, rounded, and each edge lies between the mean N of two classes. It then
runs 300 other generated crossings at each of five densities through the top-level bench,
each crossing with four isolated clusters and one jet, once with every offset at 0 and once
with the table, each with JET_PU_EN off and on. PU_TOWER_THR is 3 counts and the edges are
7, 79, 168, 293, 400, 522 and 631. Densities are mean raw counts a tower (0.5 GeV a count),
and the figures are the mean and spread of the value sent less the true value, in GeV.

| Density | Mean N, crossing / pileup alone | Bins seen | 3x3 ET, offsets 0 | 3x3 ET, table | Jet ET, offsets 0 | Jet ET, table | Total ET, offsets 0 | Total ET, table |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| 0.5 | 108.4 / 53.5 | 2 | +2.24 ± 1.91 | -2.12 ± 1.91 | +16.53 ± 4.74 | -8.65 ± 5.00 | +192.6 ± 17.6 | +76.6 ± 14.3 |
| 1 | 166.1 / 113.4 | 2, 3 | +4.53 ± 2.70 | -1.97 ± 3.48 | +32.41 ± 7.14 | -2.69 ± 9.71 | +384.8 ± 24.7 | +152.4 ± 52.4 |
| 2 | 281.6 / 236.0 | 3, 4 | +9.05 ± 3.93 | -0.86 ± 3.97 | +64.27 ± 9.78 | +11.40 ± 10.37 | +767.0 ± 35.1 | +287.6 ± 45.9 |
| 4 | 479.2 / 448.6 | 5 | +18.35 ± 6.30 | +0.98 ± 5.24 | +130.75 ± 14.39 | +29.05 ± 12.44 | +1,538.9 ± 46.4 | +479.1 ± 35.6 |
| 8 | 679.4 / 668.0 | 7 | +36.18 ± 9.74 | +1.23 ± 6.95 | +259.80 ± 20.27 | +44.37 ± 16.16 | +3,078.8 ± 66.7 | +682.7 ± 46.6 |

The jet columns are with JET_PU_EN off. With it on, the jet ET is +2.02 to -2.07 GeV with
the offsets at 0, and -15.53 to -20.35 GeV with the table, because the donut then subtracts
pileup that the offsets have already removed. Every cluster and jet was found in every run.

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
of seed 50000, and `make agreement-ens1-f` for model F, held out in release 1.2 (training seed
606, classifier seeds 61 and 62, candidates of seed 60000), whose only run is the one
reported. Every run prints the rounding ties of each feature on its set. The bank images are in `dv/tests/cases/`, and each run fails when the images
it rebuilds differ from them. The three targets share the harness build of `make agreement`. With
the harness built, `make agreement-ens1` took 106 s alone and `make agreement-ens1-heldout`
took 204 s beside two other agreement runs.

## Known issues

Timing closure and layout:

- Layout runs unit by unit, because the block is far past 40,000 cells, so the whole block is
  not laid out and its slack after layout is unknown. Paths between units hold only by the
  output rule of the design notes (every unit output within 30% of the period), which leaves
  no time for the top's own gates and wires between the units. Those are not laid out as a
  unit: the 48 skew-error registers (one a lane) and their OR into the STATUS event, the
  crossing-entry gate in front of the swap unit and both stores, list 0's working-point
  decode and slot count, and the STATUS flags of the sums, jets and sorters (from reading
  `rtl/mzg_top.sv`).
- The reset is not timed. The SDC's one timing exception, the false path from `rst_n`, holds
  at the top, where the reset is asynchronous and released through the reset synchronizer. In
  a unit, `rst_n` comes from that synchronizer's flop, so the same line leaves the recovery
  and removal checks of every unit's registers untimed. A timing analysis outside the make
  targets, on the layouts of that `make pnr` run with the false path removed and `rst_n` given
  the data inputs' delays, found recovery and removal met at both corners in 15 of the 18
  units and three misses at WC. The reduced model store misses recovery by 1,336 ps at 15,208
  of its 49,356 reset pins, because the layout buffered the untimed reset net for load alone,
  up to 81 cells deep. The cluster finder and the tree engine miss removal by 67 ps and 32 ps
  (18 and 9 pins), because the earliest release (15% of the period and a buffer or two) comes
  before the clock's insertion delay of about 480 and 500 ps. All three meet both checks at
  BC. Closing them needs the units' layouts to time the reset from the synchronizer's real
  release, which was not done.
- `make pnr` still lays out the model store at 8 of 32 trees (`mzg_model_store_reduced` in
  `syn/pnr`, which overrides `num_trees` only). The single-copy full size of release 1.3
  passed on a 560 um die with the tree engine's pin layers, 64,629 pins on 81,428 slots (`make
  pnr-mzg_model_store`). Two earlier attempts at it missed. A 950 um die was stopped after
  detailed placement at -915 ps in the host read mux, which is now pipelined, and a 350 um die
  with pins on M3 to M7 stopped in global routing with 92% of its pin slots taken.
- The full store's layout was stopped twice by the kernel for memory in clock-tree synthesis
  on a shared machine. `make pnr-resume-<unit>` then redid every step from the floorplan,
  because the flow found no output of its own synthesis step, so a resumed run now marks
  those outputs old. The run that passed went on from the placement by a copy of the layout
  script with that change, and its layout took 1,518 s from clock-tree synthesis on, after
  348 s of floorplan and placement. The resume target has since run: on a layout of the swap
  unit stopped after detailed placement, `make pnr-resume-mzg_model_swap` kept every result
  up to the detailed placement, ran clock-tree synthesis, routing, fill and the reports, and
  passed the equivalence check with the figures of the full run (55 s resumed), and the
  triplicated store's detailed routing went on from its global route the same way.
- Whole-block synthesis misses the clock on the tool's layout estimate by 20 ps, at the border
  of the kept tree engine: from the reset register `out_side[2]` to the port `score_o[40]`,
  which is the register's inverted output and one inverter, with no logic (`make synth`; 17 ps
  from `out_side[5]` to `score_o[43]` in the first release 1.4 run, before the holding entries
  became one module). At the top level the run after the change of the aligner's verdict hold
  gives -2.5 ps from the swap unit's arm registers `arm_q[1]` and `arm_q[0]` into the stores'
  swap-arm inputs and -0.9 ps from its store address register `store_addr_q[11]` into a
  store's request. The run before it, after the fixes of the receiver, the aligner and the
  crossing entry, gave -18.2 ps from the register file's address register into the counters'
  response register and -10.9 ps from a tree engine's score port into the register file's rate
  counters, and neither path is among the latest of this run. No unit on these paths changed
  its RTL between the runs, the cause of the moves was not analysed, and no further attempt was
  made. The estimate needs a module's output at about 136 ps, and a register with an
  asynchronous reset and the inverter take about 153 ps. The release 1.3 miss, from the model
  store's read-data register `rsp_rdata_q[14]` to its port, was fixed in the RTL (the response
  registers load zero in every cycle without an answer and drive only their ports) and meets
  with 3.5 ps. A second attempt registered every field of the tree engine's score output in a
  register of its own, with the flush mask and the invalid-bank flag computed one stage
  earlier: the estimate then missed by 16 ps (15.8 ps, `out_side[2]` to `score_o[40]`, the
  same register and inverter) and by 1.1 ps from the swap unit's arm register into a store,
  so the change was not kept: the paths it moved carry no logic, and every register with an
  asynchronous reset that drives a kept module's port has the same form (only a register
  without reset, whose port would be unknown until the first clock edge, would be faster).
  A third attempt after the holding-entry change set the synthesis build step's options
  (`make synth SYNTH_BUILD_OPTIONS="-effort high"`, then `"-goal speed"`, tool notes in
  `tools/`): at higher effort the estimate missed by 21 ps on the same register and inverter,
  with 6,382,886 cells and new top-level misses of 12.1 ps (the swap unit's write-data register
  into a store), 9.3 ps (into the counters' response) and 7.1 ps (into the calibration unit's
  response), in 1,384 s of CPU and 7.7 GB; with the speed goal the balanced build was kept in
  every module and every figure equalled the default run's. `make synth` keeps its default.
  After these three attempts the miss stands at 16 to 21 ps, within
  the 3% by which the tool says layouts part from its estimate, and the tree engine's own
  layout meets the output rule (705.7 ps of 833 ps). Release 1.3 missed by 17 ps on the
  store's port path (`make synth`), a miss within the same 3%.
  Release 1.2 missed by 415 ps (331 ps in release 1.1) on the energy sums' CORDIC gain
  correction (`rot_q[15]` to the byte products `partial_q`). By ideal clocks before repair the
  CORDIC and reciprocal paths still miss with the estimate's wires (-638 ps and -688 ps into
  `partial_q[85]` and `part3_q[76]`) and meet without them (+558 ps and +533 ps, `make
  synth-paths`). The design notes (Whole-block synthesis estimate) compare the estimate's
  latest paths in the whole block, in each unit alone and in the unit's layout (`make
  synth-paths-<unit>`, `make pnr-paths-<unit>`). The same CORDIC path meets the clock by 797 ps
  in the energy sums' layout (`make pnr-paths-mzg_energy_sums`), the reciprocal path by 707 ps
  in the feature builder's layout (`make pnr-paths-mzg_feature`), and the store's port path
  is within the output rule in the full store's layout. No path with logic too long was found,
  so no RTL was changed for it, and the miss stands as the estimate's wire model over the
  whole die, which only a floorplan of the whole block would settle. The worst endpoints
  before buffering were in the feature builder's second moments and reciprocal (-774 ps in
  release 1.3), which the feature builder's own layout meets. In the latest run they are the
  sorters' presort registers `pre_q` fed from the kept tree engines' `out_side` (241 of the 300
  worst, -1,066 ps at worst, through nets of fan-out 35 and 16 on small cells), across a kept
  module's border before repair; the sorter's own layout passes, and this was not analysed
  further.
- Whole-block synthesis was stopped by the kernel for memory three times on the shared
  machine: twice in the flat build (at 6.8 GB and 4.2 GB) and once with the tree engines and
  model stores kept as modules (at 3.5 GB, in its last report). The script now keeps those
  modules and writes the netlist before its reports, and the later runs finished in 4.2 GB.
- The swap unit registers every model-window request and decides swap and cancel from flops,
  so a model-window access has three wait states, one more than the other windows, and every
  unit output keeps the output rule; the SDC has no budget of its own for the window now. In
  whole-block synthesis the request into a kept model store now leaves from the swap unit's
  address flops, and the estimate gives that port path -27.6 ps against the store's input
  budget (`make synth`), which the unit layouts of the swap unit and the store meet on their
  own sides (`make pnr-mzg_model_swap`, `make pnr-mzg_model_store_reduced`).
- Unit inputs are timed for hold from 15% of the period, on the assumption that the driving
  flops sit on the same clock tree with about the insertion delay of the receiving unit.
- The memory macro's Liberty view has one corner, so the monitoring block's macros are timed
  with the same figures at WC and BC.
- The full tree engine's hold repair added about 11,300 buffers on its input paths, because
  its clock insertion delay is about 610 ps on the 560 um die.

Triplicated model registers:

- The full-size triplicated store (about 1.38 million cells after synthesis for layout, which
  met the clock by 66 ps in its estimate) has not been laid out: its one attempt, on an 800 um
  die with the copy stripes made, was stopped by the kernel for memory in global placement at
  13.9 GB (`make pnr-mzg_model_store`). The layout table's full-size row is release 1.3's
  single-copy store, and the 8-tree triplicated store stands for it.
- The copy stripes separate the copies' registers only. The vote and the next-value logic
  are placed freely, and the copy-distance report measures registers alone. The 10 um pitch
  rests on an assumed reach of one particle's upset (a few micrometres), not on a
  measurement.
- One netlist run takes about 12 GB, because the simulator forks a check process beside its
  run that shares part of its memory, so `make netlist-sim` runs its tests one after the other
  and needs a machine with little else running: its first whole run of this release was
  stopped by the kernel for memory in `reset`, and the second passed (12 min 17 s). The
  simulator's own check could be lowered to save memory, which was not tried.

- The scheme masks one upset per bit between two visits of its word, which come every
  4,040 cycles (11.2 us) while the scrubber runs. Two upsets in two copies of one bit between
  visits change the voted bit, and the visit then loads the wrong value into all three
  copies. Nothing in the block detects that, and the CRC is checked only when a bank is
  sealed. The specification states this limit, and `top-tmr_double_upset` shows it (the
  decisions follow the wrong threshold, and the visit keeps and counts it).
- The items held once and their exposure are listed in the specification (the check scan
  and its CRC registers, the drain count, the diagnostics, the swap unit's request and
  decision registers, the entering crossing's tag and first-candidate flag, the request
  registers, the registered visit select, the pipeline and the other register tables).
- No top-level test can show a store ignoring an arm without its voted seal, because one
  APB port cannot upset two copies of the sealed or pending bit in one cycle and the state is
  corrected every cycle. The guard is checked by `make unit-model_store`, which drives the
  arm directly, and proved by `make formal-model_store`.
- An injection and another APB access cannot take effect in one cycle, so `top-tmr_swap_state`
  lands its state injections exactly in the fire cycle, but only 4 cycles before a swap's
  accept (injection first) and 6 cycles after it or after a cancel (request first).
- A scrub pointer outside the image needs two upsets in one pointer bit, which one injection a
  cycle cannot make, so no simulation reaches it; the proof allows any number of state
  injections. The reference model knows only one upset per cycle, and it takes the result of
  a seal check from the block, so a change of the voted shadow during a check is not
  predicted by it.
- The reference model took a shadow write taking effect in the last two cycles of the drain
  (F+17 and F+18) that the block refuses, and showed MODEL_STATUS bit 7 clear when sampled in
  F+17, because it judged the lock one cycle late. `top-tmr_drain_edge` writes the shadow and
  reads MODEL_STATUS in each cycle from F+15 to F+20 for both stores, the model now judges a
  write in the store's accept cycle with the lock through F+17, and the block follows the
  specification there.
- `rtl/mzg_model_store.sv` holds about 640 lines of logic before its assertions, past the
  600 the house style gives for a split. The copies, the scrubber and the read mux are
  modules of their own; the state vote and its next state could follow.
- The first form of the copies' next value made Verilator's expand pass take over 17 GB for
  the store alone; the committed form (one process that changes only the group a visit,
  write or injection names) takes about 1.5 GB for the whole top-level bench
  (`make vl-top-build`). The design notes give the form.
- With the triplicated stores the simulator restarts some top-level runs after an internal
  fault of its own ("starting anew ... a turn of policy did not end"), and the run then
  starts again from the beginning. The runs still pass with the same check counts, but take
  longer: `make top-ens_swap` took 606 s of CPU with one restart against 297 s in the release
  1.3 CI run, and 3,817 s once with two restarts on a loaded machine. The restarts were also
  seen in `top-clean_a8`, `top-ens_cancel_window` and `top-tmr_swap_state`, not in every run.
- Rows m135 to m140 lie on the scrub pointer's step, the swap guard, the swap unit's decode of
  the scrub registers and STATUS bit 17, drawn within those lines (`draw.sh -l`). Rows m138
  and m139 run against `unit-tree`, the bench the draw's rule gives for the swap unit.
- A CI run on six cores beside a two-core run timed out three `unit-tree` rows (m60, m102 and
  m128, 614 to 621 s against the row limit of 600 s), because the tree bench printed every
  failure to the end of its run (235 s for its passing baseline). The bench now stops after
  50 failed checks, and a row's limit is three times its test's baseline where that is longer
  than 600 s: the three rows and m138 and m139 were then killed in 4 to 13 s each
  (`dv/mutants/run.sh m60 m102 m128 m138 m139`).

Receiver, aligner and crossing entry:

- The reference model sets STATUS bits 2, 4, 5 and 14 at the frame's verdict or at T(N), not
  in T(N)+49, and does not apply the rule that a crossing dropped by a flush before T(N)+49
  sets none of them. The tests of the receiver read these bits only where both timings agree.
  The model also sets bit 2 with every counted frame, where the specification sets it only
  for a crossing whose lane 1 word 6 bit 1 is set: a lane locked at skew 0 whose marker frame
  comes eight words late has its lost frame counted, and crossing 0 takes the acquiring frame,
  so the block leaves bit 2 clear (`acquire_relock_skew8` checks the block against the
  specification there and does not compare the model's bit).
- The model holds each judged frame's count, bad-frame bit and lock-lost bit for two cycles,
  so that a re-timing flush can drop them. The behavioural stand-in therefore shows STATUS
  bits 2 and 3 of a counted frame from x+2, where x is its word-8 slot (bit 2 is due in
  T(N)+49, see above, and the specification gives no cycle for bit 3).
- The model removes at a flush the LANE_LOCK clear of a resync decoded in F-3 or F-2, which
  falls in F or earlier when the resync comes in phase 7 or 8, where the register map keeps
  it. This was found by reading the model, no test sends it, and the block's behaviour there
  was not checked.
- The aligner proof models only locked lanes with one frame a crossing and no verdict in a
  flush cycle, and it reads the aligner without the verdict hold's assertions. The hold's
  rules (a locked verdict replaces a held one and an unlocked one never does, and a verdict
  that comes while the read is below word 8-A is dropped outside the flush cycle) are
  therefore checked by `unit-aligner`, by the top-level tests `acquire_after_late`,
  `acquire_first_frame`, `acquire_relock_skew8`, `skew_step_marker`, `verdict_early_word8`,
  `retime_lower_verdict` and `retime_lower_sweep`, and by the aligner's assertions in them. No
  bench sends a locked verdict over a held one outside the read cycle of word 8, which the
  assertion `a_one_verdict` rules out, so the hold's load of such a verdict is never run.
- The receiver's unit bench has no flush. An acquisition met by a flush is run by the
  top-level tests `rx_acquire_flush`, `resync_edges`, `orbit_change` and `retime_depths`.
- The lines changed in `rtl/mzg_link_rx.sv` and `rtl/mzg_link_rx_lane.sv` by the fixes of
  the receiver's lock forecasts and resync epoch were not run through the formatter, so their
  new port connections and flops are not column-aligned with the unchanged lines beside them.

Verification:

- CI runs 35.1 minutes (2,104 s) on the 8-core machine and 250.7 CPU minutes, against 30.0
  minutes and 209.6 CPU minutes in the run before the aligner's verdict hold change. The
  simulator's top-level tests took 114.8 CPU minutes (92.9), with six new tests and ten more
  trials in `rx_acquire_flush`, the proofs 49.9 (45.4), mostly the crossing proof (36.2), the
  Verilator top-level tests 26.2 (20.2), the Verilator unit benches 18.9 (17.3), the agreement
  runs 5.0, the simulator's unit tests and property runs 3.8, and the top-level Verilator
  build, lint, elaboration, mutants and coverage the remaining 31.8 (25.5). The new tests
  account for about 3 CPU minutes in each simulator; the rest of the rise was not analysed,
  and `top-ens_swap` alone took 470 s (297 s in the release 1.3 run, see the simulator's
  restarts above). The test runner writes each target's wall, user and system seconds to
  `logs/times.txt` under the build folder.
- CI on two cores misses its two-hour limit by its CPU time and has not passed there. From
  the 232 CPU minutes of the earlier run a machine of two cores needs at least 116 minutes
  (177 from the 354.6 of the last run) with both cores busy
  throughout. One run on two cores of this machine (`taskset -c 6,7 .ci/run`, six other cores
  busy with layouts, synthesis and a second CI run), on an earlier commit of this work, took
  1 h 54 min of wall time and 189 CPU minutes and failed: the store and crossing proofs were
  stopped by the test runner's one-hour limit after 188 and 364 s of CPU, because at their
  lower priority they waited behind the tests; three `unit-tree` mutation rows timed out; the
  coverage exclusion of the calibration unit and three mutation rows had not yet followed the
  holding-entry change. The proofs' limit is now two hours, the mutation rows' limit follows
  their test's baseline and the tree bench stops after 50 failures (known issue above), and a complete
  run needs about 40 more CPU minutes for the two proofs, so a two-core run would take about
  two hours. It was not repeated. The largest single costs are the simulator's top-level
  tests with its restarts, the crossing proof and the Verilator builds.
- Bench builds. The generated C++ of the regmap and top-level benches is mostly the block's
  own units (the cluster finder 18 MB, the model store 13 MB and the jet stream 11 MB of about
  77 MB for the regmap bench), and Verilator's own step, which runs on one core, spent half
  its time in its DFG and reorder passes (28 s and 18 s of 99 s for the regmap bench on an
  idle machine, from `verilator --stats`). Every bench but the pileup bench is now built
  without those passes, which halved that step. The top-level bench's own C++ came mostly from
  helpers inlined into every caller with their loops unrolled (the CRC functions about 67
  times, whole-grid copies as 768 assignments at 14 places, the calibration of each tower in
  the grid builder), which are now compiled once (`dv/top/README.rst`); its C++ files fell
  from 105.6 to 87.1 MB between the two CI runs. The tree bench spent most of its CPU in the
  run at -O0 and is now compiled at -O1, the cluster bench's checking helpers are compiled
  once, and the feature bench compiles each unit once for its four lanes. In the CI runs of
  release 1.3 and of the results table, the regmap bench took 871 and 357 s wall and 393 and
  222 s of CPU (build and run, `make vl-unit-regmap`), the tree bench 542 and 192 s wall and
  191 and 105 s of CPU, the cluster bench 562 and 176 s wall and 206 and 97 s of CPU, and the
  top-level build 559 and 224 s wall (`make vl-top-build`; its CPU is not counted per target).
  Built one after the other on the shared machine at loads of 17 to 44, the top-level bench
  took 1,046 s of CPU with the passes and 820 s without, and 990 s before its helpers were
  compiled once against 642 and 693 s after; the two changes were not measured together apart
  from CI. Check counts are unchanged in every bench (regmap 246, tree 442,237, cluster 773,
  and every top-level test), and so is every coverage point and whether it was hit, in all 78
  coverage runs. Hit counts differ in 11 runs: the cluster bench's own points moved with five
  added lines, one combinational block of the jet energy stage runs a few more times a run
  without the passes (eight top-level tests and the jet bench), and the tree bench drew other
  random values (below).
- The regmap bench still builds the whole block, about four CPU minutes of the run. One
  build serving both the regmap and top-level benches (both as tops of one model, each idle
  in the other's runs) was tried and not kept: Verilator wrote every unit's code once per
  copy of the block, so the C++ grew from 101.5 to 168.1 MB and the shared build took
  1,309 s of CPU against 1,251 s for the two builds apart, and the idle copy added 1 to 14%
  to each top-level run.
- The cluster, pileup and tree benches drew stimulus from `$urandom` in more than one
  process or in inlined copies of their helpers, so at a given seed their stimulus followed
  Verilator's evaluation order and options. Each now draws from generators of its own, one a
  process, seeded from `+SEED`, and prints a count and digest of its draws: at seed 1 the
  simulator and Verilator built with and without the DFG and reorder passes draw the same
  values and make the same checks (cluster 766, pileup 12,191, tree 442,237; before, cluster
  775, 773 and 773 and pileup 12,146, 12,132 and 12,166), so the pileup bench is now built
  like the others (`make unit-<name>`, `make vl-unit-<name>`). The tree bench's Verilator
  figures were measured on the release 1.3 store.
- The simulator's runs are capped at two build threads (`tools/README.rst`), which took 11%
  less CPU over twelve top-level tests run six at a time. Sharing one simulator compile
  between the top-level tests was not tried.
- The aligner's bounded proof runs on abc's bit-level BMC. A reach task on the same engine
  and bound now runs with it in `make formal-aligner` and fails the target when no trace
  meets the assumptions through step 22, which two deliberate test bugs of
  `make formal-planted` show (an assumption that cannot be met in reset, and one that cannot
  be met in the last step, which the cover task alone would not catch).
  The cover tasks of the pileup, model store and sorter proofs write their traces by
  simulating the solver's witness, which reached the same covers at the same steps.
- Top-level tests read the reference model after the predictor's step in every wait, the
  monitor waits, `swap_soon`, the pileup tests' waits and the waits planned from the model's
  cycle among them, because a read at the rising edge gave `top-mon_play` a different frame
  count in the two simulators. In the CI run of the results table every one of the 87 top-level tests gave
  the same check count in both simulators.
- Model A's training settings (at least 200 candidates per leaf, learning rate 0.1) and the
  working-point placement rule (halfway between the score at the efficiency cut and the next
  lower score the ensemble produces) were chosen after a first agreement run missed the
  target, at 99.675% for model A and 99.890% for model B at working point 3. Model C repeats
  those choices from unused seeds on its own candidates and meets the target at every working
  point (`make agreement-heldout`).
- Model E missed working point 2 at 99.858% while the hadronic sums (features 3 and 4) were
  rounded to whole counts, because float values on a half count sat on split thresholds. The
  sums now keep their eighths, with no rounding, and model E measures 100.000%, 99.998%,
  99.993% and 99.997% (`make agreement-ens1-heldout`); model F, held out in its place, meets
  the target on its only run (`make agreement-ens1-f`). Features 5 to 11 still round, and the
  specification leaves a tie of the rounded quotient free to go either way. On the generated
  sets each has up to about 120 exact ties and about 80 more made by the float32 cast, and 0
  to 6 ties per model sit on a split threshold, printed by every agreement run.
- The hadronic sums saturate at 8,191.875 counts. 0.14% to 0.21% of the generated candidates
  saturate feature 4, some without a saturated tower; the float features take the same clamp,
  so no decision differs.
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
  count the early return that holds it. Features 0, 1 and 8 to 15 cannot reach 0xFFFF,
  and the hadronic fractions cannot reach 1.0, so those saturation points are left out too.
- A seed threshold of 0 acting as 1 cannot be seen at the ports, because a zero tower is
  never a seed, so no test can tell it apart.
- No port can mistag a crossing, so the tag checker (the frame's tag-error bit, STATUS bit
  0, TAG_ERR_COUNT and `irq_o`) is raised only by deliberate test bugs in copies of the
  framer and of the jet finder (its delay line one crossing long and one short, review row
  J2), run by `make planted-tag` outside CI. Both jet rows are caught by `top-jet_flat_below`
  through the lane 2 tag-error bit, STATUS, TAG_ERR_COUNT and `irq_o`.
- Mutation rows m02, m17, m35, m45, m62, m95, m106, m112, m132 and m134 survive their tests
  because the faults do not change the ports. All ten are proved equivalent (`make
  mutant-proofs`); m35's proof was run again after the aligner's verdict hold changed, and
  closed by k-induction as before. Row m132 changes the holding entry's elaboration check and is proved by
  comparing the calibration and pileup units' netlists with and without it, at the default
  configuration only, and m134 (the wait count's reset value) by k-induction over a miter at
  both apply lags. The others are proved as follows: m17
  only at one tree, m35, m45 and m106 with both aligners, monitoring slots or pileup units
  read without their concurrent assertions, m62 by eqy on every partition of the framer, m95
  with the jet stream's tower datapath cut into free registers tied between the copies, and
  m112 by comparing the two elaborated netlists. Row m106 (the pileup window's error flag
  reset to 1) is proved equal at the unit's ports only in the cycles of its ready, and that
  the register file reads the flag only then rests on reading its RTL. Row m112 changes the
  cluster finder's elaboration check of its stage count and is equivalent only at the default
  configuration: at five cluster stages the mutant does not elaborate, which is no kill. Row
  m63, a lint sink, is the one waiver. Rows m07 and m33 left the table because their
  tree-engine lines changed when the engine began to register its candidates, four rows
  drawn on the monitoring slot did not build, m18 lost its line to the hadronic sums in
  eighths, m54, m64, m67, m69 and m71 lost theirs to the registered model window, and m93
  and m96 theirs to the shared delay line, m107 and m109 theirs to the shared holding entry;
  all are in `dv/mutants/removed.tsv` with the reason.
- Rows m103 to m112 lie on the lines of release 1.3 (the pileup unit, the delay line and the
  cluster finder's subtraction). The draw labels m103 to m107 control and m108 to m112
  datapath. By what the lines do, m105 is an adder and m109 control, and m112 is an
  elaboration check. The draw labels m133, m134, m136 and m138 to m140 datapath, which by what
  the lines do are control (an apply select, a wait count, the pointer step, decode selects
  and a status event bit), and m132 is an elaboration check.
- Rows m51 to m64 were drawn on the lines that release 1.1 added or changed, when the draw
  still stuck enum registers at '0 (which does not build) and drew lint sinks, so only one of
  them is control logic. The draw now sticks an enum register at another member of its type
  and leaves lint sinks out. Eight control rows (m65 to m72) were drawn on the sorter's
  selection, the framer's split, the store's swap logic and the swap unit, and all were
  killed. Three of them lost their lines when the swap unit was registered, so three control
  rows (m100 to m102) were drawn on the new swap unit and killed, and release 1.1 now has 8
  control rows of 16. Rows m90 to m99 lie on the jet finder, five in control logic.
- The proofs remove each module's own concurrent assertions from the proof copies, because the
  proof front end does not take them; the holding-entry proof restates the module's seven
  assertions as immediate ones under the same names. Its `a_take_with_room` holds by the
  proof's own assumption that a write is taken only with room, and its `a_apply_on_due`
  counts from the same wait base as the apply, so a wrong base is caught by the proof's rule
  checker, not by the module's assertions. The monitoring proof and its bench keep their own
  copy of the timing counters (they start ORBIT_LEN at other values), and the sorter bench its
  own timing, while the pileup, aligner and crossing pairs share one. The model
  store is proved with one tree per bank and no re-timing, the sorter with small ET values
  and no flush, and the sorter proof takes the working point the sorter sampled at phase 0,
  so the carry of WP_SEL is checked by `make unit-sorter` only. The aligner is checked with
  two lanes locked and the other 46 masked and silent, ORBIT_LEN 1 to 3, and the receiver's
  timing taken as an assumption. The crossing proof runs both ensembles, the swap unit and
  both lists with one tree of depth 1 in each store, nine seeds per quadrant as in the block
  and feature values below 4. It checks scores and pass bits on engine 0 of each ensemble
  only, and leaves the feature builder out. The monitoring proof keeps no memory contents and
  takes its timing from a copy of the control block's rules. The jet merge is proved at three
  lanes, two arrivals, a list of three and crossings of at most four batches; at full size it
  is checked in the simulator only (`make sva-jet_merge`).
- The aligner's release is checked to a bound of 23 cycles from reset and is not proved
  beyond it. k-induction at depth 16 still fails from a start state that reset cannot reach.
- The bank-mix faults of the planted tables make one stage of the tree engine (node
  decisions, leaf select or working points) read the store's present bank select instead of
  the crossing's. All six bank-mix rows of `make formal-planted` (outside CI) are caught by the
  per-ensemble tasks of the crossing proof: the leaf rows by a counterexample from reset at
  step 18, the node and working-point rows only as induction failures (787 s to 1,629 s each,
  times in the verification plan). `make sva-crossing` catches all three on random stimulus.
- The crossing proof runs each ensemble's properties as a task of its own, and both close by
  k-induction at depth 20. The joint swap properties are now proved by k-induction at depth 6
  with invariants on the two stores' swap state, each also a concurrent assertion of `make
  sva-crossing`. Both lists leaving together is not a joint swap property and is checked to
  a bound of 40 cycles only, because no invariant keeps the sorters in step. `make
  formal-crossing` took 975 s in the CI run of the results table and runs in CI.
- The bound on both lists leaving together (task `bmc_lists` of `make formal-crossing`) was
  20 cycles until this release, and it ended before any list left. From reset the first list
  leaves at step 21, so within that bound the property saw only two invalid lists. A copy of
  the checker that also asserts that no list is valid passed at 20 and failed at step 21 with
  a bound of 40, so the bound is now 40 cycles (158 s of CPU on yices, run alone).
- The crossing proof's cover tasks (`make formal-crossing-cover`) are not part of `make
  formal`: each reached its first cover points at step 17 and then ran for more than 25
  minutes without reaching the rest, so they have no verdict. The other proofs' covers run in
  CI. That the crossing properties are not vacuous rests on `make sva-crossing`, which fails
  when its stimulus leaves a property without events.
- The release 1.0 test `top-swap` catches only the working-point bank-mix fault. It passes
  with the node and leaf faults, which change at most the last slot before a swap and gave no
  differing frame with that test's random banks, so those two rows run against `top-ens_swap`
  only and `make planted-tag` passes every row.
- Seven of the eight monitor tests take longer than a minute in Verilator, because every
  word of every captured slot is read back over APB, 2,304 transfers a slot.
- A cancel taking effect one to five cycles after a swap's accept cannot be made on the one
  APB port, because the swap's own transfer is still completing, so `top-ens_cancel_window`
  cancels from the sixth cycle to one cycle after the fire. The specification now states the
  status around a fire (a MODEL_STATUS or STATUS read completing in F+2 or earlier returns
  the state before the fire, one completing in F+3 or later shows it), and
  `top-win_fire_status` reads in each of those cycles.
- A slot word that was never written since reset is unknown in simulation, so playing it
  gives unknown tower words. The specification leaves such contents undefined, and the
  tests play only words they wrote or captured.
- The pileup estimate counts every tower at or above PU_TOWER_THR, so the towers of clusters
  and jets count in N beside the pileup. At low density this moves a crossing up a bin or
  two: at 0.5 counts a tower the generated crossings read a mean N of 108.4 against 53.5 from
  their pileup alone, and every crossing took bin 2 where its pileup alone gave bin 1
  (`make pileup-study`). The specification counts raw towers by design, and the study's
  table was derived from pileup-only crossings.
- The subtraction clamps each tower at zero, so towers with less pileup than the offset of
  their ring give back less than the offset. With the derived table the total ET stays +77 to
  +683 GeV above the truth over densities 0.5 to 8, and the jet ET +11 to +44 GeV above it at
  densities 2 to 8 (`make pileup-study`). The cluster 3x3 ET, whose towers lie well above
  their offsets, stays within 2.2 GeV of the truth in the mean.
- The offsets are whole calibrated counts (0.5 GeV at a factor of 1.0) and the derived
  table's largest is 12, so a ring's mean pileup is rounded to a count.
- With the offset table and JET_PU_EN both on, a jet's pileup is removed twice, once by the
  offsets and once by the donut, and the jet ET falls 15.5 to 20.4 GeV below the truth in the
  study. The specification leaves both switches to the user.
- The jet finder subtracts pileup by the three lowest donut strips. A strip that holds part
  of a neighbouring jet is counted as pileup, so jets with neighbours five to seven towers
  away on two sides are over-subtracted, and a lattice of jets five apart clamps to zero. Jets
  at eta 0 to 4 and 19 to 23 keep part of their pileup, because their outer strips lie outside
  the grid (`make jet-pileup`: +10 to +78 GeV under flat pileup at the edges). The
  specification states both with worked cases, and the rule is kept (review row J4).
- The units of release 1.3 were laid out once each, up to three at a time on a machine
  shared with other runs. The feature builder's release 1.2 layout was stopped by the kernel for memory in clock-tree synthesis and
  went on from its placement (`make pnr-resume-mzg_feature`), 1,846 s of layout in all.
- The specification now gives the wait states of the counter and monitoring windows (two
  for the counters and the monitor registers, three for the slot window), the stand-in
  follows them, and `top-win_wait_states` counts them at the port. MON_MODE, MON_WINDOW and
  MON_LANE writes are held from the end of the first access cycle, one cycle earlier than the
  general window rule, which the specification states, and no test reads a test enable
  against a MON_MODE write in that cycle. On the stand-in, `top-ref-ens_overflow` fails on
  the cycle of STATUS bit 14 (a limit of the stand-in), and the other tests were last run on
  it before release 1.4's VERSION and IRQ_ENABLE changes.
