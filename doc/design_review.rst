Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and
the plan. A second set of cases came later from a reading of the plan and the requirements,
with nothing run. The monitoring block had a review of its own before it was built, from a
reading of the requirements, the plan and the specification's monitoring, timing and
register sections. The second ensemble of release 1.1 had a review of its own, from a
reading of the requirements, the plan and the specification of the built block. Each row gives the failing case in the project's terms, its severity, the
fix that is now in the specification, and the test or run that covers it. A cover entry
names a make target only where that target exists and runs the case. The jet finder of
release 1.2 has a table of its own, in which the fixes of J1 and J3 are in the RTL, and so
has the pileup estimate of release 1.3, reviewed from the requirements, the plan and the
specification of the built block before its RTL was written. The findings of a code review
of release 1.3 and their fixes follow, and the faults that top-level runs against the
specification found in release 1.4 close the document.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Cover
   * - R1
     - At ALIGN_DEPTH 8 a tag checker started L cycles after the main counter reads crossing
       N+1 when crossing N's word 0 leaves, so every frame is flagged. The output spy armed
       at A would hold A-1 to A+125.
     - high
     - One anchor D = ALIGN_DEPTH + 8 + L from phase 0, used by the tag checker (and by the
       output spy once built).
     - ``make top-clean_a0``, ``top-clean_a4`` and ``top-clean_a8`` (zero tag errors,
       every frame compared), and ``make unit-aligner`` (the checker at the three depths)
   * - R2
     - ALIGN_DEPTH written from 8 to 4 under traffic lets words of crossings N and N+1 share
       release cycles, and a lane at skew 8 is released early under the new tag.
     - high
     - ALIGN_DEPTH and ORBIT_LEN are timing registers, used only when timing is established
       (reset or a re-timing with flush and re-lock).
     - ``make unit-aligner`` (write in mid-traffic, resync, re-timing, new release timing)
       and ``make top-resync`` (ALIGN_DEPTH changed at a re-timing, no mixed crossing)
   * - R3
     - Seed over 3x3 of an isolated tower is 1.0 and wraps in Q0.16. Isolation 20.7 wraps in
       Q4.12. A saturated 5x5 with h 7 wraps the hadronic sum.
     - high
     - Ratios bounded by one in Q1.15, isolation in Q8.8, every feature saturating at
       0xFFFF, the same clamp in the float features.
     - ``make unit-feature`` (ratio 1.0, isolation above 255, saturated 5x5 with h 7)
   * - R4
     - 40 counts in phi column 0 and 17 in column 8 give 21.731 GeV. The nearest 0.5 GeV
       codes are 1.06% and 1.24% off.
     - high
     - Missing-ET magnitude at 0.125 GeV, CORDIC inputs at 1/64 GeV, one rounding at the
       end.
     - ``make met-accuracy`` (this case is one of the directed events)
   * - R5
     - A spy slot started at phase 0 on a lane at skew 5 holds words 4 to 8 of the previous
       crossing, and playback would inject a CRC word as towers.
     - medium
     - Each input slot starts at its lane's sof. Playback reads words 0 to 7 at the release
       slots. A slot is in spy or playback mode.
     - ``make top-mon_spy`` (captures at skews 0, 5 and 8, each played back) and finding M3
   * - R6
     - A swap requested for crossing 3600 with ORBIT_LEN 3564 never fires and locks the
       shadow bank until reset.
     - medium
     - Targets at or above ORBIT_LEN are refused, ORBIT_LEN changes only at timing
       establishment, and a pending swap can be cancelled until it fires.
     - ``make unit-tree`` (refused target, cancel before, in and after the firing cycle,
       shadow writable after cancel) and ``make formal-model_store``
   * - R7
     - A first orbit marker decoded one cycle late leaves every lane failing its CRC, and no
       later marker or resync can correct it.
     - medium
     - Resync re-arms timing, and the next marker re-times the counters with a flush if it
       disagrees.
     - ``make unit-aligner`` (late first marker corrected by resync) and
       ``make top-misplaced_marker``
   * - R8
     - A 10-bit lookup reciprocal gives seed over 3x3 of 1025/2051 16 LSB low, and a table
       fine enough for one LSB needs about half a megabit.
     - medium
     - A 1025-entry seed table indexed by the normalized denominator rounded half to even,
       one Newton-Raphson step, each ratio within one LSB of the exact quotient.
     - ``make unit-recip`` (every denominator below 2^21, six numerators each) and the
       node flips counted by ``make agreement``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Cover
   * - S1
     - A lane frozen on its crossing-0 frame is stale, then repeated, and unlocks. One orbit
       later the old frame matches crossing 0 again and would relock the lane with towers
       an orbit old, every orbit.
     - high
     - The receiver keeps the previous CRC field and whether that frame failed, across
       unlock and resync. A frame matching N whose CRC field equals that of a failed
       previous frame is repeated. A lone coincidence after a good frame stays good.
     - ``make unit-link_rx`` (lane frozen on its crossing-0 frame over a 16-crossing orbit
       never relocks, a genuine repeat of a good CRC field stays good)
   * - S2
     - Resync drops lock at a clock cycle. With ALIGN_DEPTH 8 a skew-0 lane and a skew-8
       lane of the same crossing can be judged on different sides of the drop, so one
       crossing loses only some lanes.
     - medium
     - Lock state travels with each frame. A resync in crossing N unlocks every lane from
       crossing N+1. The marker frame that acquires lock is used.
     - ``make unit-link_rx`` (resync with lanes at skews 0 and 8) and
       ``make top-resync_edges``
   * - S3
     - An input spy armed for crossing A on a lane that loses its frame starts at the next
       sof, which belongs to A+1, or never starts on a dead lane, leaving the slot busy.
     - medium
     - Start each input capture at phase 0 of A plus the lane's last recorded skew, without
       waiting for sof, and always stop after 1,152 cycles.
     - ``make top-mon_spy_faults`` (a frame lost in crossing A and a dead lane, each starting
       at P(A) plus the recorded skew and ending after 1,152 words). The start rule was
       refined by finding M3.

Monitoring block
----------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Cover
   * - M1
     - 128 crossings of nine words on two output lanes are 2,304 lane words, 68 bits a cycle,
       and one slot of 1,152 by 34 bits holds half of them. Objects 6 to 11 and the crossing
       flags are lost, or only 64 crossings fit.
     - high
     - One slot of 1,152 by 34 bits for each output lane (slots 8 and 9), each read through
       the slot window on its own.
     - ``make top-mon_out`` (both output slots over 128 crossings across three orbit ends,
       every word against the frames the global-trigger receiver saw, each frame's CRC
       against its crossing, an input slot armed with them holding the same crossings)
   * - M2
     - Lane 0 is dead and never locked, and slot 0 plays a tower of ET 200 on it. The gate
       zeroes the unlocked lane, so no object appears. A played lane whose live link sends
       four corrupted frames loses lock, and the rest of its playback is zeroed. The
       crossing flags follow live events.
     - high
     - For a played crossing the played verdict replaces the live one everywhere after the
       aligner, and a played lane counts as locked for the flags. The live receiver keeps
       its classes, counters and lock.
     - ``make top-mon_play`` (host frames on a lane dead from reset, a replayed lane whose
       live link sends four corrupted frames in mid-playback, every output frame against
       the model, that lane's counters and lock against the model)
   * - M3
     - Lane 7 at skew 5, never locked, is armed at A = 0. A capture started at phase 0
       holds words 4 to 8 of the previous crossing at addresses 9n to 9n+4, and playback
       sends word 8 (CRC and status) as towers of up to 511.5 GeV. The same happens after a
       resync at a new skew, on a masked lane and after a slip.
     - high
     - The capture starts at the first sof from P(A) to P(A)+ALIGN_DEPTH and falls back to
       the recorded skew only when there is none. A played frame whose first word has no
       sof, or with a word not valid, is bad.
     - ``make top-mon_spy`` (skews 0, 5 and 8, and a masked lane at skew 7 that never
       locked, each played back), ``make top-mon_spy_faults`` (a lane at a new skew after a
       resync and a lane that slips in mid-capture, each played back) and
       ``make top-mon_play`` (played frames without sof or with a word not valid)
   * - M4
     - With ORBIT_LEN 16, or a re-timing at played crossing 60, playback waits for crossing
       127 for ever, and the slot refuses host access until reset or plays an undefined
       set.
     - medium
     - Playback covers 128 consecutive crossings from the first crossing 0 after the test
       enable, across orbit ends. A re-timing flush ends it with the count of played
       crossings in the slot status.
     - ``make top-mon_play_faults`` (ORBIT_LEN 16, eight orbits of playback) and
       ``make top-mon_retime`` (re-timing at played crossing 40, then a slot read set up in
       the first idle cycle)
   * - M5
     - Armed at A = 100 with ALIGN_DEPTH 8 in force and 4 held, a resync in crossing 140
       and a re-timing marker at the end of crossing 150. Later crossings land one row off
       in the input slot and four words off in the output slot.
     - medium
     - A re-timing flush ends every capture, and the slot status gives the number of words
       written.
     - ``make top-mon_retime`` (the same case on a 40-crossing orbit, the counts of an input,
       an output and an armed slot, the words before the flush against the port record and
       those after it unchanged)

Findings after the first release
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Cover
   * - C1
     - A CALIB_FACTOR or BIN_EDGE write went straight into the table, so a crossing whose
       words were being calibrated saw the old value for some tower words and the new one
       for others, and a reference model could not predict the frame. SEED_THR, NOISE_THR,
       HT_THR and WP_SEL were sampled by each unit at its own point in the pipeline, so the
       crossing that first used a write depended on the unit.
     - medium
     - One rule for every datapath register: a write completing in cycle t is used by
       every crossing N with P(N) > t. Thresholds are taken at phase 0 and carried with the
       crossing. Table writes wait in a one-entry holding register and are applied between
       two crossings.
     - ``make top-reg_writes`` (writes at P(N)-1 and P(N), a second table write waiting,
       writes at a flush), with ``make unit-calib``, ``unit-cluster``, ``unit-energy_sums``
       and ``unit-sorter`` for the unit side
   * - C2
     - With ALIGN_DEPTH 7 in force the cluster event of a crossing falls on phase 0, so at a
       re-timing it can meet the flush cycle. The feature builder dropped it and the energy
       sums did not, so the two paths fell out of step for one crossing and assertions in
       both fired, although no frame of that crossing was sent.
     - medium
     - Both consumers drop an event that meets the flush at their input registers. The
       feature windows neither start nor load on it, and the energy sums keep it out of
       their valid line. The cluster finder drives its event valid straight from its last
       stage register. A first fix withdrew the event at the cluster finder's output, which
       put the flush input in front of that port, and the unit layout failed the output
       rule on it.
     - ``make top-retime_depths`` (re-timings through every ALIGN_DEPTH, 0 up to 8 and back),
       ``make top-reg_writes``, ``make unit-cluster`` (a flush in the cycle the event
       leaves), ``make unit-feature`` and ``make unit-energy_sums`` (events sent in a flush
       cycle) and ``make pnr-mzg_cluster`` (every output within 30% of the period)
   * - C3
     - An unlocked lane at skew 0 with ALIGN_DEPTH 8 sends a good marker frame, and the next
       frame starts one word early, so its sof sits in the marker frame's word-8 slot. The
       marker frame was judged good and locked the lane, while the early frame's word 0 had
       already replaced its word 0 in the aligner.
     - high
     - A frame whose word-8 slot carries a sof is slipped whether or not the lane is locked,
       so it never locks a lane and its towers are zeroed.
     - ``make unit-link_rx`` (the early sof after a marker frame and after an ordinary frame
       of an unlocked lane, lock taken at the next marker frame)
   * - C4
     - The output framer withdrew at its ports the word 0 that its output registers held in
       the flush cycle. That put a gate from the flush input in front of every output port,
       so 68 of its 80 outputs arrived later than 30% of the period and the unit layout
       failed the output rule.
     - medium
     - A frame whose word 0 leaves in the flush cycle is sent whole, like the frames that
       started before it, and only frames whose word 0 would leave later are dropped. The
       ports are driven straight from the output registers.
     - ``make pnr-mzg_out_framer`` (every output within 30% of the period),
       ``make unit-framer`` (word 0 at every cycle from F-9 to F+1) and
       ``make top-retime_depths`` (the re-timings from ALIGN_DEPTH 5 put a word 0 in the
       flush cycle)

Review of the second ensemble
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Cover
   * - T1
     - Two swap requests named for the same crossing, written one after the other, can
       straddle the cycle in which that crossing enters the engines. Ensemble 0 then fires at
       crossing 100 of this orbit and ensemble 1 an orbit later, while the old bank is
       already unsealed.
     - high
     - One swap and cancel register (MODEL_SWAP) with an ensemble mask. A swap is accepted
       only when every named store is sealed with no swap pending, and it arms all of them
       in the same cycle. A cancel is all or nothing in the same way.
     - ``make top-ens_joint_entry`` (a joint swap accepted in the entry cycle of its
       crossing, a joint swap refused on one unsealed store, a joint cancel refused with one
       store pending), ``make formal-model_swap`` and ``make formal-crossing``
   * - T2
     - The split was sent only on lane 1, so a CRC failure on lane 1 left lane 0's objects
       undecodable.
     - medium
     - The split in force is carried on both lanes (lane 0 word 7 bits 27:24 and lane 1
       word 7 bits 19:16).
     - ``make top-ens_lane1_crc`` (lane 1 corrupted, lane 0 decoded alone), and every
       frame's split fields compared on both lanes by the scoreboard
   * - T3
     - With OBJ_SPLIT 6 and eight passing candidates two are dropped, but an overflow
       defined as more than 12 stays clear.
     - medium
     - Each list's overflow is its pass count above the slots the split gives it, 12-S for
       list 0 and S for list 1, in the frame and in STATUS bits 5 and 14.
     - ``make top-ens_overflow`` (each list at and one above its slots for several splits)
       and ``make unit-sorter``
   * - T4
     - With OBJ_SPLIT 0 the invalid-bank flag of a never-loaded ensemble 1 made lane 1
       word 7 non-zero, so the frame was not the release 1.0 frame.
     - low
     - Ensemble 1's frame fields and the split fields are zero while the split in force is
       0.
     - every release 1.0 top-level test, unchanged, with ensemble 1 never loaded, and the
       scoreboard's check of the zero fields

Review of the jet finder
------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Cover
   * - J1
     - The eta buffer was sized for one finishing row. The strip rows of a three-row group
       were lost, and clearing the buffer at a crossing start erased rows that the last
       group of the crossing before still needed.
     - medium-high
     - The buffer holds every row that any row of the group needs (11 rows for the window
       and 17 for the strips), and each slot carries its crossing.
     - ``make top-jet_flat_below`` (flat pileup below JET_SEED_THR under an isolated jet
       with its seed on each of rows 0 to 23, so on every row modulo three, and
       back-to-back crossings with jets on rows 0 and 23, each jet ET against the worked
       case)
   * - J2
     - Nothing checked the crossing of lane 2, so a jet delay line one crossing off sent the
       jets of crossing N+1 in frame N with a good CRC.
     - medium
     - The jet list carries the tag of its crossing to the framer, and the tag checker
       compares it with its counter. A jet tag error sets the tag-error bit of lane 2,
       STATUS bit 0 and TAG_ERR_COUNT.
     - a jet delay line one crossing long or short as a deliberate test bug on a copy of the
       RTL, run against ``top-jet_flat_below`` (lane 2 tag-error bit, STATUS tag-error bit,
       TAG_ERR_COUNT and irq), and the receiver's check of the lane 2 tag-error bit in every
       frame of every test
   * - J3
     - A two-cycle top-seven merge that took a batch every other cycle overran into the next
       crossing when six seeds came in every three rows.
     - medium
     - The merge takes one batch a cycle.
     - ``make top-jet_lattice`` (30 seeds, six in every three rows, in back-to-back
       crossings with subtraction off, 30 jets counted and overflow set in every one)
   * - J4
     - With subtraction on, the 30 seeds of the lattice all clamp to zero, and flat pileup
       above the seed threshold makes tower (0,0) a seed, so two planned cases tested
       nothing.
     - medium
     - The rule stays. The specification states the over-subtraction with worked cases, the
       30-seed case runs with subtraction off and on, and flat pileup runs below and above
       the threshold.
     - ``make top-jet_lattice`` (subtraction off, then on with every jet zero),
       ``top-jet_flat_below``, ``top-jet_flat_above`` (the jet at eta 0, phi 0 expected)
       and ``top-jet_compact`` (three compact jets five apart)

Pileup estimate feeding calibration
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Cover
   * - P1
     - Played lanes gave three different estimates. A good frame played on a lane whose live
       link is unlocked was kept by the gate but dropped by a count gated on the live lock,
       and a bad played frame on a good live lane was zeroed by the gate but counted, so a
       bad frame moved the bin and every corrected tower.
     - high
     - One per-lane keep bit, formed after the playback substitution, is shared by the gate
       and the estimate, and the towers are counted after the substitution.
     - ``make top-pu_keep`` (a good played frame counted, a bad played frame and the live
       frame of a played lane left out, masked and unlocked lanes and bad frames left out,
       N checked in PU_LAST and lane 1 word 6), ``make unit-pileup`` (every keep pattern)
   * - P2
     - Summing 48 counts, seven edge compares, the bin count and 192 eight-to-one selects
       were planned for the one cycle in which word 8 leaves the aligner.
     - medium
     - Two registered stages (sum, then bin and select), the subtraction one stage after the
       gate on the gated snapshot, both counted in the configuration struct (pileup_stages,
       subtract_stages), so L is 51 for every setting and the elaboration check against 54
       stays.
     - ``make top-pu_latency`` (word 0 at T(N)+51 at several depths, masks, bins and
       offsets), ``make top-latency``, and the new stages' paths in ``make synth``
   * - P3
     - A holding entry applied only between two crossings' selects never applies while
       timing is not running, so a second write before the first orbit marker hangs the
       bus, and at A = 8 a write applied in the next gap reaches crossings that must use the
       old value.
     - medium
     - The calibration table's rule in full: applied after the last read by the crossing
       current when the write takes effect, at once while timing is not running, at a
       re-timing flush, lost at reset. A second write waits for the entry.
     - ``make top-pu_writes`` (writes on both sides of each first crossing, a second write
       waiting, writes before the first orbit marker), ``make unit-pileup``, the holding
       entry proof in ``make formal-pileup``
   * - P4
     - PU_TOWER_THR and PU_RING_MASK are first read A+R cycles after P(C), so a value read
       when the stream starts lets a write in the A+R cycles after P(C) reach crossing C.
     - medium
     - Both are taken at P(C) and carried with the crossing to its count.
     - ``make top-pu_writes`` and ``make unit-pileup`` (each written in the cycles around
       P(C) at ALIGN_DEPTH 8)
   * - P5
     - The new count field of lane 1 word 6 is not zero in the reset state, which broke the
       promises that lane 1 is the release 1.0 frame while the split is 0 and that lanes 0
       and 1 are unchanged by the jet finder.
     - low
     - Both promises exclude the new fields and the CRC over them from release 1.3 on, and
       the reference model predicts the fields in every frame.
     - every top-level test, which compares lane 1 word 6 with the model's N and bin, and
       ``make top-pu_bins``

Triplicated model registers with a scrubber
-------------------------------------------

Reviewed from the requirements, the plan and the specification of the built block before
the triplication's RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Cover
   * - S1
     - The scrub enable and the scrub pointer were single flops. An upset that clears the
       enable stops the scrubber for good with the count and STATUS quiet, so two upsets in
       one bit build up over hours instead of one pass of 11.2 us, and an upset of pointer
       bit 11 skips 2,048 words.
     - high
     - The enable and the pointer are triplicated store state, corrected every cycle from
       the vote, injectable by state code and counted like the other state.
     - ``make top-tmr_state_upsets`` (each bit of the enable and the pointer upset in
       traffic, the pass going on as predicted), ``make unit-model_store``
   * - S2
     - Arm and fire hang on single-copy registers: an upset swap decision arms a swap with
       no seal check, so a half-loaded shadow becomes active, and an upset of the entering
       crossing's tag moves a fire.
     - medium
     - Each store arms only when its own voted sealed bit is set and its voted pending bit
       clear in the arm cycle. The tag compare and the swap unit's request registers stay
       single copies, and the specification lists them with their exposure.
     - ``make formal-model_store`` and ``make sva-model_store`` (no arm without the voted
       seal), ``make unit-model_store`` (arm with the shadow unsealed ignored), ``make
       top-tmr_swap_state`` (state injections around accept, fire and cancel)
   * - S3
     - A correction landing some cycles after its visit is either written into all copies
       when an upset falls between the visit and the load, or changes a voted bit, and a
       skipped word carries an upset for two passes.
     - medium
     - The visit is the cycle the registered word select reaches the word, and the compare
       and the load act on the live copies in that cycle. Only the select is registered.
     - ``make formal-model_store`` (one upset per bit between visits keeps every voted
       bit, every word visited in a pass), ``make top-tmr_visit_collide`` (a write and an
       injection each landing in the visit cycle)
   * - S4
     - A layout that minimizes wire puts the three copies of a bit side by side, where one
       particle flips two, and a copy distance reported with no limit lets it pass.
     - medium
     - Each copy array is its own instance, placed in a region of its own at a pitch the
       layout configuration names. The layout report gives the smallest distance between
       two copies of one bit and fails below that pitch.
     - the copy-distance report of ``make pnr-mzg_model_store_reduced``
   * - S5
     - The count and the last record were ambiguous when a word and a state correction meet
       in one cycle, and when a state injection meets a state change. An injection and a
       host write in one cycle cannot be driven through one APB port.
     - low
     - One next-value rule for every copy (write, else visit, else next state, else hold,
       and an injection complements the named copy's next value). The count steps by the
       number of events in a cycle, and the last record keeps the word and flags the second
       event.
     - ``make top-tmr_shared_cycle`` (a word and a state correction in one cycle), ``make
       top-tmr_visit_collide``, ``make unit-model_store``

Code review after the pileup estimate
-------------------------------------

Findings from a reading of the release 1.3 RTL, testbenches and proofs, with the checks of
the closing runs. None changes the block's function.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Cover
   * - R1
     - The pileup unit repeated the calibration unit's holding-entry control (arm at phase 8,
       wait count, apply at the boundary, at once without timing, at a flush) with another
       apply cycle and payload, and the reference model and the proof harnesses kept the
       same rule twice, so a fix could reach one window and miss the other.
     - low
     - One module, ``mzg_hold_entry``, with the payload as a type parameter and the apply
       lag as a parameter, holds the rule and its assertions for both units. The model has
       one holding-entry class, and the proof harnesses share one timing and release
       stimulus.
     - ``make unit-calib``, ``make unit-pileup``, ``make formal-pileup``, ``make
       formal-hold_entry``, ``make top-hold_calib_sweep``, ``make top-hold_pu_sweep``,
       ``make top-hold_flush_idle``, ``make pnr-mzg_calib``, ``make pnr-mzg_pileup``
   * - R2
     - The cluster, pileup and tree benches drew stimulus from several processes, so one
       seed gave other stimulus in the two simulators and under other compile options.
     - low
     - Each bench draws from generators it owns, one a process, and prints a count and
       digest of its draws.
     - ``make unit-cluster``, ``make unit-pileup``, ``make unit-tree`` and their
       ``vl-unit-`` forms (same draws and check counts)
   * - R3
     - The specification did not say whether a status read in the cycle of a swap's fire
       shows the fire, nor the wait states of the counter and monitoring windows.
     - low
     - Both are specified in cycles.
     - ``make top-win_fire_status``, ``make top-win_wait_states``
   * - R4
     - The aligner's bounded proof passed without showing that its assumptions can be met
       to its full bound, so an assumption that no trace meets would have passed it.
     - medium
     - A reach task on the same engine and bound runs with the proof and fails the target
       when no trace meets the assumptions through step 22.
     - ``make formal-aligner``, ``make formal-planted`` (two deliberate test bugs in the
       assumptions)
   * - R5
     - The reference model locked the shadow bank one cycle short of the drain, so the
       stand-in took a shadow write that the block refuses.
     - low
     - The model judges a shadow write in the store's accept cycle, locked through F+17.
     - ``make top-tmr_drain_edge``

Faults found at the ports in release 1.4
----------------------------------------

Top-level runs against the specification showed seven faults in the RTL of the receiver, the
aligner and the crossing entry. The reference model shared three of them, because the
existing tests did not reach those cases. Each fix is in the RTL, and each cover named below
failed on the RTL before the fix. Rows P6 and P7 came from the fix of P3.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Cover
   * - P1
     - The frame after the marker frame that acquires lock started before the lock was set,
       so it was framed by ``sof``. A second ``sof`` on its word 3 dropped it without a
       verdict, a frame two words late or a dark lane was not judged at the locked phase,
       and a frame one word late after a relock at another skew was taken as good and used.
     - high
     - The receiver forecasts an acquisition at the marker frame's last word, as it does a
       loss, and opens the next window at the new skew unless a resync or a flush comes.
     - ``make top-rx_acquire_slip``, ``top-rx_acquire_late``, ``top-rx_acquire_dark``,
       ``top-rx_relock_late``, ``make unit-link_rx``
   * - P2
     - With ORBIT_LEN 1 the keys of N-1, N and N+1 are equal, so every good frame matched
       the slipped or stale row, no lane locked and every tower was zeroed. The reference
       model had the same fault.
     - high
     - Good is tested with the specification's conditions before the class table, in the
       receiver and in the model.
     - ``make top-rx_orbit_len1``, ``make unit-link_rx``
   * - P3
     - At ALIGN_DEPTH 8 a frame one word early on a lane at skew 0 latches the same crossing
       as the frame it slips, and its verdict (unlocked) came in the cycle of the word-8 read
       and replaced the crossing's own, so the crossing was flagged unlocked instead of bad.
       The reference model had the same fault.
     - medium
     - An unlocked verdict never replaces a held one in the aligner's hold, and only a
       verdict of the crossing being read is held. The model keeps a crossing's locked
       verdict.
     - ``make top-verdict_early_word8``, ``make unit-aligner``
   * - P4
     - The one-bit resync epoch came back to a lane's last verdict after resyncs in two
       consecutive crossings, so an old lock opened windows at the old skew and cut the
       next marker frames of lanes whose skew had grown, which stayed unlocked for an orbit.
       The reference model let the second resync cancel the first one's unlock.
     - high
     - A two-bit epoch, a lock three epochs old dropped, and in the model every resync
       point kept for the lanes still locked from before it.
     - ``make top-rx_resync_pair``, ``make unit-link_rx``
   * - P5
     - A re-timing whose flush cycle was the cycle in which a pending swap's crossing would
       enter the engines fired the swap for a crossing that the flush drops.
     - medium
     - The crossing entry excludes the flush cycle, for both stores and the swap unit, and
       in the crossing proof's harness.
     - ``make top-swap_flush_entry``, ``make formal-crossing``
   * - P6
     - With the first verdict of a crossing standing, an unlocked lane at skew 8 lost the
       crossing whose marker frame acquired lock when the frame before it also started in
       phase 0 of that crossing. The slipped frame's verdict (unlocked) was held, and the
       acquiring frame's verdict in the read cycle was discarded, so the crossing was flagged
       unlocked and the lane zeroed. A lane locked at skew 0 whose marker frame came eight
       words late lost its crossing the same way, flagged for a bad frame.
     - medium
     - A locked verdict replaces the held one of its crossing, and an unlocked verdict never
       does, so the frame that acquires lock is used. The model already kept the later frame
       unless it was unlocked and the earlier one locked.
     - ``make top-acquire_after_late``, ``make top-acquire_first_frame``,
       ``make top-acquire_relock_skew8``, ``make unit-aligner``
   * - P7
     - The aligner's assertion that a dropped verdict is never locked failed in the flush
       cycle of a re-timing that lowers ALIGN_DEPTH, in which a locked lane's verdict comes
       while the read slot already follows the new depth. Simulation stopped on legal input.
     - low
     - The assertion excludes the flush cycle, which empties the hold.
     - ``make top-retime_lower_verdict``, ``make top-retime_lower_sweep``,
       ``make unit-aligner``
