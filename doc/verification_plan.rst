Verification plan
=================

The block has one transaction-level reference model, written from the interface
specification without reading the RTL. It works per crossing and is bit-exact in fixed
point. Unit testbenches exist only for the hardest units, and their expected values come
from reference functions written from the specification inside each bench.

Environment
-----------

- Link sources build crossings from noise towers plus compact and wide clusters, give every
  lane its own skew from 0 to 8, and inject bit errors, stale repeats, frozen lanes,
  crossing slips, word slips and lane loss.
- A global-trigger receiver checks the CRC of all three output lanes against its own crossing
  number, the orbit marker, the exact latency, and every word against the model.
- An APB4 host programs registers, loads, seals and swaps models and checks PSLVERR.
- A Python flow trains the ensembles, exports them to ONNX, quantizes the bank images and
  measures decision agreement.

Every test runs on fixed seeds with assertions on, in the simulator and in Verilator. A
cycle watchdog ends a hung test with an error.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bench
     - Cases
   * - link receiver
     - every class and the priority where conditions collide, the CRC worked example,
       crossing wrap, a frozen lane (stale then repeated, and a full orbit frozen on the
       marker frame), slips of plus and minus one, a word slip, lane loss, lane ID mismatch
       with a good CRC, the frame after each fault, the frame after the marker frame that
       acquires lock with a second ``sof`` on word 3, two words late, missing, masked, and
       one word late after a relock at another skew, resyncs in consecutive crossings with a
       late marker frame and while a lane sends nothing, and a second run at ORBIT_LEN 1
       (a repeated good frame, a repeated failed frame, a flipped marker, a late frame, two
       resyncs in a row)
   * - aligner and control
     - skews 0 to 8, lane masks, resync under traffic, ALIGN_DEPTH written in mid-traffic,
       a misplaced first marker, resync with lanes at skews 0 and 8, the tag checker at
       ALIGN_DEPTH 0, 4 and 8, frames one word early at skews 0 and 4 at ALIGN_DEPTH 8 with
       the crossing flags of the slipped crossings
   * - calibration
     - rounding ties, saturation, raw 1023, bin edges at equality, table access
   * - cluster finder
     - equal neighbours in every direction, plateaus, quadrant edge and phi wrap, more than
       nine seeds, eta 0 and 23, gating, random grids, a flush in every cycle of a crossing
       up to and including the cycle its event leaves, random crossings, flushes and resets
       at ORBIT_LEN 1
   * - feature builder
     - ratio exactly 1.0, isolation above 255, saturated 5x5 with h 7, hadronic sums off a
       whole count, eta 0 and 23, phi wrap, empty slots, random windows back to back, a flush
       inside a crossing, an event that meets a flush
   * - reciprocal
     - sweep of denominators with worst-case numerators against exact rational arithmetic
   * - energy sums
     - thresholds, saturation, random grids, flushes with events that meet them, and the
       missing-ET accuracy run
   * - jet finder
     - the worked edge and neighbour cases, flat pileup under an isolated jet on every row,
       equal towers four and five apart, lattices of 30 seeds, saturated windows, HT at its
       threshold, random grids, edge rows and lattices back to back, register changes at
       every phase, short orbits, flushes and a reset in traffic
   * - pileup
     - N against a model of the keep bits at thresholds 1 to 1023, a single ring, no ring, a
       single lane and no lane, N of 0 and 768, every bin with edges out of order, equal and
       above 768, every window address and refusal, PU_LAST reads, table writes taking effect
       at every phase, in the flush and resync cycles and while the holding entry is full,
       reads while a write waits, entries applied at a flush and without timing, writes
       around the first marker, re-timings, resets and short orbits in traffic
   * - tree engine and model store
     - feature equal to a threshold, padded trees, score at a working point, swap under
       traffic, swap for a passed crossing, refused target, cancel before and after firing,
       refused writes during check, pending swap and drain, seal pass and fail, invalid
       bank
   * - model store
     - the voted outputs against a single-copy store in every cycle under random injections
       into every field kind, both banks and every copy, with random shadow writes, checks,
       swaps and cancels, every state code, bit and copy, the visit order, the count and the
       last record at predicted cycles, their read-clear and the saturated count, a count
       clear, a record read, a write and an injection meeting a visit or an event, a word and
       a state event in one cycle, the scrubber off and on with two copies of one bit flipped,
       the swap guard, every refused injection, a reset in mid-pass
   * - sorter
     - ties, fewer than 12 passing, all 36 passing, working-point change at a crossing
       boundary
   * - register file
     - every PSLVERR case, RW1C, irq, wait states, an access in the first cycle after
       reset, an increment in the cycle of its clear

Top-level tests
---------------

- Clean traffic at ALIGN_DEPTH 0, 4 and 8, checked crossing by crossing, zero tag errors.
- Fixed latency for empty and full crossings, lane masks and models, 36 candidates every
  crossing with no bubble.
- Model load and first swap, then a second swap mid-run.
- Bad frames on several lanes, none of whose towers reach a seed, a feature or a sum.
- Reset alone in mid-traffic, then an APB access and a link word in the first cycle after
  reset ends.
- Resync under traffic, a swap named for the resync crossing, ALIGN_DEPTH written in
  mid-traffic, a misplaced first orbit marker.
- Every datapath register (both lane masks, the three thresholds, WP_SEL, calibration
  factors and bin edges) written in traffic so that the write completes at each phase 0 to
  8, at random cycles, back to back with a second calibration write waiting for the holding
  register, in the cycle of a resync, and in the cycles around the flush of a re-timing
  (``reg_writes``).
- Re-timings from every ALIGN_DEPTH 0 to 8 to the next, up and down, with the frames kept
  across each flush, the quiet cycles and the first re-timed frame compared. From
  ALIGN_DEPTH 5 a word 0 leaves in the flush cycle, and that frame must be seen whole. At
  ALIGN_DEPTH 7 a cluster event leaves in the flush cycle, and both of its consumers must drop
  it (``retime_depths``).
- Calibration factors and bin edges read back in traffic at once after their write, while
  the write waits in the holding register, in the cycles around its apply and after it,
  with writes back to back that wait for the holding entry, writes around a re-timing
  flush and a write lost at reset (``calib_reads``).
- Frames one word early on lanes that are not locked, before and at the marker frame that
  would lock them, with lock state, skews, class counters and output frames compared
  (``early_sof_unlocked``).
- Frames two to eight words early on lanes that are not locked, so that a sof lands in each
  of word slots 1 to 7, before and at the marker frame that would lock them, and on a locked
  lane for comparison, with the same checks (``sof_mid_unlocked``).
- A bad frame straight after the marker frame that acquires lock (a second ``sof`` on word
  3, a frame two words late, a dark lane, a frame one word late after a relock at another
  skew), every crossing at ORBIT_LEN 1, and resyncs in two consecutive crossings before lanes
  change skew, with the crossing flags, lock, skews, counters, STATUS bits and the total ET
  of the kept lanes checked against the rules (``rx_acquire_slip``, ``rx_acquire_late``,
  ``rx_acquire_dark``, ``rx_relock_late``, ``rx_orbit_len1``, ``rx_resync_pair``).
- A frame one word early on lanes at every skew from 0 to 8 at ALIGN_DEPTH 8 and 0 to 4 at
  ALIGN_DEPTH 4, with the slipped crossing flagged bad and unlocked only when another lane is
  (``verdict_early_word8``).
- A marker frame that acquires lock in phase 8 after a frame of the same crossing: on lanes
  at skew 8 after a frame one word late from P(0), both after a resync and before the first
  lock, and on lanes locked at skew 0 whose marker frame comes eight words late, with
  crossing 0's flags, sums, pileup estimate and jet count checked against the lanes kept
  (``acquire_after_late``, ``acquire_first_frame``, ``acquire_relock_skew8``).
- Lanes beyond ALIGN_DEPTH that move one to eight words earlier to a skew within it at their
  marker frame, at ALIGN_DEPTH 0 to 7, with the marker crossing's flags and towers,
  LANE_LOCK, LANE_SKEW and LANE_SKEW_ERR until the next resync (``skew_step_marker``).
- Re-timings that lower ALIGN_DEPTH with the flush on every cycle from four before to four
  after a locked lane's verdict, for skews 5 to 8 and several pairs of depths, with a higher
  and an equal depth as controls, so that no assertion fails in the flush cycle and the
  frames around it, LANE_LOCK and the relock follow the specification
  (``retime_lower_verdict``, ``retime_lower_sweep``).
- Re-timings whose flush comes one cycle before, in and one cycle after the cycle in which a
  pending swap's crossing would enter the engines, for each store and both, with the swap
  still pending until that crossing enters in the new timing (``swap_flush_entry``).
- LANE_LOCK read every second cycle around an acquisition against the register map's set
  and clear cycles: a re-timing flush at every offset from x-2 to x+12 of a marker frame's
  word-8 slot x, a flush from x+1 to x+5 after a frame slipped in slot x, lane masks taking effect around and straight after an acquisition, and a
  resync in every phase of the marker frame's crossing and the next, and in up to five
  consecutive crossings while a lane sends nothing (``rx_acquire_flush``,
  ``rx_acquire_mask``, ``rx_acquire_resync``).
- A CALIB_FACTOR and a BIN_EDGE write taking effect in the marker cycle that first
  establishes timing, read back across its apply cycle and checked against the frame of
  crossing 0 (``calib_first_marker``).
- LANE_SKEW of every lane, locked or not, against the skew of its last lock. It is read
  before the first lock, after a reset, with a marker frame beyond ALIGN_DEPTH, while lanes
  are unlocked by a slip, a mask or a resync, and after a re-timing and a re-lock at a new
  skew.
- MODEL_STATUS, MODEL1_STATUS and STATUS read around a swap's fire F, so that the store
  reads complete in F to F+3 and the STATUS reads in F+1 to F+3, against the specification
  and the model, the first fire after reset included (``win_fire_status``).
- The wait states of the counter window, the monitoring registers and the slot window,
  reads and writes, and a slot access refused at once, against the specified numbers, and a
  LANE_ERR_COUNT read sampling in the cycle before and in the first cycle a counted frame is
  held (``win_wait_states``).

Invariants checked on every top-level test:

- while the split in force is 0, lane 1 word 7 and bits 27:24 of lane 0 word 7 are zero,

- every output cycle of the three lanes matches the model, valid, sof and data, with quiet
  cycles quiet, around register writes, re-timings and resets too,
- lane 2 carries the status byte of lanes 0 and 1 with a clear tag-error bit,
- a datapath write taking effect in cycle t is used by exactly the crossings with P(N) > t,
- every calibration read returns the table as it stood two cycles before it completes, and
  no calibration write takes effect while an earlier one waits in the holding register,
- every output frame belongs to exactly the crossing that produced it, after the one
  latency,
- no crossing is classified by a mix of banks in either ensemble,
- no bad frame's towers reach any sum.

Cover points
------------

Each point is a labelled cover statement in the unit bench named, and ``make coverage``
fails when one is never hit.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Points
   * - receiver classes
     - each class on a locked lane, lost with slipped at once, stale then repeated, repeated
       after a failed frame on a CRC match
   * - lock
     - lock at each skew 0 to 8, skew above ALIGN_DEPTH, loss by phase, loss by four bad
       frames, re-lock after resync
   * - seeds
     - each tie direction, overflow in each quadrant, seed at eta 0 and 23, seed at the phi
       wrap
   * - features
     - 5x5 sum, both hadronic sums and isolation saturated, ratios 10 and 11 at exactly 1.0
       (the other features cannot reach 0xFFFF, and the clamp of a moment at zero was not
       reached in about seven million searched windows)
   * - model
     - check pass and fail, swap fired, cancel accepted and refused, each refused write
       reason, invalid bank classified
   * - model store
     - an injection into each field kind (threshold, feature index, class bit, working point,
       score select, leaf), into each bank and each copy, a state event of each code and each
       copy, a word event and one with two copies apart, a word and a state event in one
       cycle, a count clear and a record read meeting an event, the count saturated, the
       record's flags cleared by a read and bit 31 set, a write and an injection (on a clean
       word and on one with a copy apart) landing in the visit cycle, the scrubber off and
       enabled again, a wrong value kept by a visit after two upsets, an arm ignored for an
       unsealed shadow and for a pending swap, each refusal of MODEL_INJECT, a reset in
       mid-pass, an access in the first cycle after reset, a MODEL_SCRUB read, an injection
       into a sealed shadow, during a check, a pending swap and the drain, a state injection
       landing in a fire cycle and within three cycles of an arm and of a cancel, a swap
       fired, a cancel, a check passed and failed
   * - sorter
     - 0, 1 to 11, exactly 12 and over 12 passing, equal 3x3 ET among the 12
   * - jets
     - count 0, 1 to 7, 8 to 29 and 30, overflow, a jet sent with its seed at eta 0, at eta
       23 and with its window over the phi wrap, a seed whose J is clamped to zero, a jet ET
       saturated at 65535, jet HT saturated, a counted jet below JET_HT_THR, both JET_PU_EN
       values
   * - output framer
     - word 0 in the flush cycle, followed by the rest of its frame
   * - registers
     - each PSLVERR reason, wait state on each window, clear and increment together
   * - pileup
     - each bin 0 to 7 selected, N of 0 and of 768, a table write waiting for the holding
       entry, an entry applied at a flush and one applied while timing is not running
   * - pileup subtraction
     - a tower above zero clamped to zero by its ring's offset, a saturated tower kept under
       a nonzero offset

The pileup points are cover statements in the closing assertion sections of the pileup unit
and the cluster finder, so every Verilator run that holds those units counts them. One run of
``make vl-unit-pileup`` hit all 13 points of the pileup unit, N of 768 in 249 crossings. The
top-level pileup tests reach N of 768 as well. One run of ``make vl-unit-cluster`` hit the
clamp point 432 times and the saturated point 69 times.

Four top-level tests check cover points of their own and fail when one is never reached.
``calib_reads`` counts its points over the chains it checks. ``early_sof_unlocked`` and
``sof_mid_unlocked`` check in the model that each case took place on its lanes and count
their LANE_SKEW reads of each kind. ``calib_first_marker`` checks in the model that each
entry was applied at the end of the marker cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Points
   * - ``calib_reads``
     - a CALIB_FACTOR and a BIN_EDGE read while its write waits (old value), a read
       completing two cycles after the apply (old value), a read completing three cycles
       after it (new value), a read after it, a read of the first of two writes to one
       entry while the second waits, a CALIB_FACTOR and a BIN_EDGE write that waits for the
       holding entry, a read and a refused access while an entry waits (no extra wait
       state), a read after a write with timing not running, writes taking effect before
       the flush and in its marker cycle (applied at the end of the flush cycle), a write
       taking effect in the flush cycle, a write lost at reset
   * - ``early_sof_unlocked``
     - a slipped marker frame on a lane never locked since reset and on a lane unlocked by a
       resync, an early marker frame that locks an unlocked lane, an early frame in
       mid-orbit on an unlocked lane, an early marker frame on a locked lane, a LANE_SKEW
       read of a lane unlocked after a lock at a nonzero skew, a LANE_SKEW read of a lane
       not locked since reset whose link runs at a nonzero skew
   * - ``sof_mid_unlocked``
     - a frame dropped by a sof in each of word slots 1 to 7 on lanes never locked since
       reset, a dropped frame before the marker frame and of the marker frame on lanes
       unlocked by a resync, a dropped mid-orbit frame, no frame dropped on a locked lane, a
       LANE_SKEW read of a lane unlocked after a lock at a nonzero skew, a LANE_SKEW read of a
       lane not locked since reset whose link runs at a nonzero skew
   * - ``calib_first_marker``
     - a CALIB_FACTOR and a BIN_EDGE entry applied at the end of the marker cycle that first
       establishes timing, each changing the frame of crossing 0

Model store
-----------

The model store bench (``make unit-model_store``) drives the store in the default
configuration of 32 trees as the swap unit and the top do. A window request is held until the
one-cycle answer, with at least one idle cycle between two. An arm or a cancel pulse is decided
from the store's readiness in the cycle before it, by the swap unit's rule, and never meets a
window request. The first candidate of each crossing of a 16-crossing orbit enters at phase 0.
Only the swap guard case drives an arm past that rule.

The bench holds two models written from the specification. A single-copy store gives every
bank word and the store state, and the voted outputs are compared with it in every cycle.
Three copies of every image and state bit give the events: a visit two cycles after the
voted pointer names a word, the state compared in every cycle, each copy's next value by the
rule of the specification, the count and the last record at the end of the second cycle after
the event, and ``scrub_event_o`` in the third. Every window answer is compared with the models
too. Random injections never leave two copies of one bit apart from the third, so the vote
equals the single copy, except in the case that flips two copies on purpose, where the single
copy takes the voted value.

The directed cases run first. Then come 12,000 random operations (about 34,000 cycles), a reset
in mid-pass and the count driven to saturation. Every injection makes one event and the window
takes one every three cycles, so 65,544 state injections back to back, about 197,000 cycles,
take the count past 0xFFFF. The bench counts its own cover points, so a run in the simulator
also fails on a point never hit.

``make unit-model_store`` took 54 s and made 339,898 checks. ``make vl-unit-model_store`` built
in 70 s and ran in 13 s with 335,609 checks. The two simulators draw different random numbers,
so their check counts differ. Both runs hit all 59 cover points. The random part takes
``+RANDOM_OPS=N`` for a longer run by hand. With 300,000 operations (858,686 cycles) the
Verilator bench of ``make vl-unit-model_store``, run at seed 11, made 1,398,403 checks and
failed none, and seeds 2 to 7 of the default run failed none either.

The specification leaves these points open, and the bench takes them as follows:

- A register access is answered in the cycle after it arrives. No answer time is given for a
  bank word (a read takes six cycles and a write one), so a bank answer is expected from the
  state of the cycle before it.
- A check shows its result in its 2,026th cycle, counted from the answer of the MODEL_CHECK
  write. The store pauses the scan for one cycle at each host read of a bank word
  during the check, as release 1.3 did, so the bench allows one cycle more per such read.
- An accepted shadow write or MODEL_CHECK write clears the seal at the end of its accept
  cycle, so ``swap_ready_o`` is low in the answer cycle, as in release 1.3. The next-value
  rule alone would clear it a cycle later.
- A bank word read while a swap fires may return the word of either bank.
- The pending target is compared only while a swap is pending, and a state event records 0
  in bit 11.

Not reached: a scrub pointer outside the image. It needs two upsets in one pointer bit within
one cycle, and the window makes at most one injection a cycle.

Jet finder
----------

The jet bench (``make unit-jet``) drives the unit as the cluster finder and the register file
would. Each crossing's event comes ALIGN_DEPTH + 21 cycles after its phase 0, back to back,
with random bits in every field the jet finder does not read and between events. The three
jet registers are random in every cycle except phase 0 of a crossing with an event, so the
reference takes them as the ports hold them in phase 0. Every field of every list is compared
with a reference written from the specification, and each list must come exactly 35 cycles
after its event (``sort_ready_delay``). A list missing, late or with nothing due fails.

The reference first checks itself on the worked cases of the specification (the seed at eta
0 under flat pileup, the three single towers and the three compact jets in a row, the
lattice of 30 seeds) and on cases worked out by hand: equal towers four and five apart over
the phi wrap, a saturated window and block, an isolated jet under flat pileup below
JET_SEED_THR on each of rows 7 to 16, and ties at the seventh jet and at JET_HT_THR.

The same cases then run through the unit, with these as well:

- flat pileup below and at JET_SEED_THR under an isolated jet on each of the 24 rows, so the
  corner seed at (0,0) comes with the jet when the pileup reaches the threshold,
- pairs of equal towers at every offset inside the window, one pair over the phi wrap, and
  lattices stepped over the grid so that every tower is a seed once,
- lattices of 30 seeds, regular and with six seeds in three adjacent rows, with subtraction
  off (count 30, overflow) and on (every jet zero), and random lattices back to back,
- jets in the first rows with the last rows full, and the other way round, in alternate
  crossings back to back,
- the registers changed in each cycle 0 to 8 after phase 0 at ALIGN_DEPTH 0, 4 and 8,
- orbits of 1, 2, 3 and 7 crossings, so that crossings with one number and their own
  register values are in the unit together,
- flushes at any cycle of the traffic, a flush in the cycle an event arrives and one in the
  cycle a list is due, and asynchronous resets at six points of the traffic, one with an
  event during reset, each followed by crossing 0 at once.

A list due in the cycle of a flush may be sent or left out, because its frame would leave
after the flush and the framer drops it. The bench prints how many of each it saw.

The bench holds a covergroup and a cover statement for each jet cover point. It fails when a
point is never hit, and ``make coverage`` counts both. ``make jet-pileup``, outside CI,
measures the jet ET sent less the jet's own ET for jets of 20 to 200 GeV inside and at the
edges, under flat and random (Poisson) pileup of 0 to 8 counts per tower, with subtraction
off and on.

Proofs
------

The proofs run in SymbiYosys (``make formal``). Each sits in ``dv/formal/NAME/`` as a wrapper
that picks a reduced configuration through the configuration struct and states its
environment as assumptions, and a checker module that holds the properties. The proof front
end takes immediate assertions only, so every checker holds its properties twice: as
immediate assertions for the proof, and as concurrent assertions that ``make sva-NAME`` runs
in the simulator on random legal stimulus. The proof copies of the RTL leave out each
module's own concurrent assertions, which still run in every simulation. Every proof also
runs a cover task, which must reach each of its cover statements.

The wrappers and benches that need crossing timing take it from one copy in
``dv/formal/common/``. ``fv_timing`` keeps the counters as the control block does (running,
phase, crossing, ALIGN_DEPTH and ORBIT_LEN in force, and the flush with phase 0 of the new
crossing 0 after a marker that re-times) and puts out ``mzg_timing_t``. Its start, re-timing
marker, next depth and next orbit length are free inputs in a proof and random draws in a
bench. ``fv_release`` gives the word and tag that the aligner releases in each cycle, word j
of crossing C in P(C)+A+j+R, for any offset R. The pileup, aligner, crossing and holding
entry wrappers and the pileup, aligner, crossing and holding entry benches use these two. The
model store wrapper and bench include the scrub pointer order from ``fv_image_order.svh``.
The monitoring wrapper and bench still hold their own copy of the counters.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Proof
     - Configuration and environment
     - Properties
   * - model store
     - one depth-3 tree per bank (19 image words a bank, a scrub pass of 38 cycles), legal
       bus traffic, crossings entering in orbit order, no re-timing, arms in any cycle
       without an open request, upsets as MODEL_INJECT writes (any number into the store
       state and the other bits, at most one into the watched bit of each bank between two
       visits or writes of its word)
     - bank select, swap firing (also for an arm in the cycle its crossing enters), cancel
       (also in the cycle the swap would fire), readiness and pending target from the swap
       state, write lock; voted store state equal to a single-copy reference, no arm taken
       without the voted seal or with a swap pending, the scrub pointer and visit select on
       schedule, a visit keeping the vote and joining the copies, every word visited within
       a pass, every voted bit equal to the last value written, correction events,
       injection refusals and MODEL_SCRUB reads
   * - sorter
     - four slots per engine, 3x3 ET below 8, distinct seed towers, no flush
     - order, working point, pass count, place of a watched candidate, tag
   * - register file
     - APB side, unit windows that answer only a request in flight
     - handshake, PSLVERR cases, refused writes without effect
   * - aligner
     - lanes 0 and 47 locked at their own skews up to the depth in force, the other 46
       masked and silent, ORBIT_LEN 1 to 3, a re-timing with any new ALIGN_DEPTH in any cycle
     - release stream at P(N)+A+j+R with its word and tag, a watched word of each lane
       released with its frame's data exactly once and never under another crossing, word 8
       carrying each lane's verdict for its own crossing, a lane marked good only when its
       watched word was released in that crossing, the unlocked and bad-frame flags
   * - crossing
     - both ensembles (the swap unit, two model stores with one tree of depth 1, eight tree
       engines and both sorter lists), nine seeds per quadrant, feature values below 4, any
       WP_SEL, WP_MASK1 and split, legal bus traffic on the model window, candidates in
       lockstep with one tag per crossing on consecutive slots, slot 0 of crossing N
       entering at P(N) + ALIGN_DEPTH + 37 as in the full block, at most one crossing every
       nine cycles, a flush with phase 0 of the new crossing 0 in any cycle
     - per ensemble: node and leaf banks of every candidate equal to its store's bank select
       in the cycle after its crossing's first candidate entered, engine outputs carrying
       that bank, its validity and the crossing's tag, both scores and the pass bits of
       engine 0 equal to the ensemble worked out again on the crossing's bank at the cycles
       the engine reads it, every sorted list on time with its crossing's tag and bank;
       across ensembles: both lists of a crossing leaving in the same cycle, a store armed
       or cancelled only when it is ready, and a swap that armed both stores leaving both
       with the same pending flag and target while it waits and firing both in the same
       cycle, with the swap state invariants listed below
   * - monitoring slots
     - all eleven slots at 1,152 words, lane data tied to zero, each slot memory replaced by a
       model that keeps no contents and returns any word after a read, ORBIT_LEN 1 to 3, a
       re-timing with any ALIGN_DEPTH from 0 to 8 in any cycle, register requests held until
       ready, test enable only while timing runs
     - at most one user of a slot's port in a cycle, window requests only for an idle slot
       that nothing arms in that cycle and always served, capture writes only while capturing
       and below address 1,152, playback reads only while playing or in the cycle a playback
       starts and below address 1,152, every window write the second cycle of a read of the
       same word, one playback session on the shared read address at a time
   * - pileup
     - the whole unit at the default configuration, timing from the shared counters with
       ORBIT_LEN 1 to 3 and any ALIGN_DEPTH 0 to 8 at each (re-)timing, a re-timing in any
       cycle, the release stream at P(N)+A+j+R with any tower data, keep bits and settings
       and any word in the flush cycle, host accesses of any kind at the window held until
       answered, resets in any cycle, one watched offset entry of any ring and bin
     - stage 2 of every crossing reads all seven edges and the watched offset as written by
       exactly the writes that took effect before its phase 0, in the cycle T(N)+R+1 and in
       no other, and its result carries its tag, the bin of those edges and the watched
       offset; every access answered once, in the cycle after the window first sees it or,
       for a table write that finds the entry full, in the cycle after the entry is applied;
       no table write taking effect while the entry still holds another; PSLVERR exactly
       for the refused accesses; reads of an edge, the watched offset and PU_LAST returning
       the values in force in the cycle the window sampled them
   * - holding entry
     - the module alone at the default configuration, one task at APPLY_LAG 0 and one at 1,
       the entry a 12-bit word, timing from the shared counters with any ALIGN_DEPTH 0 to 8
       and any ORBIT_LEN at each (re-)timing, a re-timing in any cycle, a write taken in any
       cycle with room, resets in any cycle
     - the module's seven assertions; an entry applied at the end of T(C)+R+APPLY_LAG of the
       crossing C current when it took effect, at once while timing is not running, at a
       flush that comes after it took effect, and never otherwise; the value applied is the
       one written; room exactly when no entry is held or it is applied in that cycle; the
       crossing it names is C; word 8 of C released APPLY_LAG cycles before the apply

The model store, sorter, register file, monitoring, pileup and holding entry proofs close by
k-induction at depths 7, 4, 4, 3, 3 and 18. The crossing proof's tasks are described below.
The aligner is checked to a bound of 23 cycles from reset, which takes the first crossing
through its word 8 at every ALIGN_DEPTH with the release offset of 4. Its k-induction does
not close yet, and the invariants tried so far are kept in its wrapper.

A bounded check proves nothing past the step at which its assumptions stop being met, and
abc bmc3 does not report that. ``make formal-aligner`` therefore runs a reach task beside the
bmc task, on the same engine and bound. The reach task keeps every assumption, drops every
property and asserts that step 22 is never reached, and it must fail at step 22. If no trace
meets the assumptions through step 22, the task passes and the target fails. The cover task
cannot stand in for it, because its last cover is reached at step 16. In one run of ``make
formal-aligner`` on a shared machine the bmc task took 45 s of CPU, the reach task 3 s and the
cover task 6 s, and the target took 51 s of wall clock and 56 s of CPU, against 33 s and 42 s
before the reach task was added.

Two rows of the planted table show the reach task at work. Each adds to a copy of the aligner
wrapper an assumption that no trace meets, ``reach_unmet_in_reset`` from reset and
``reach_unmet_in_last_step`` only in step 22. Run through ``make formal-aligner`` on a copy of
the tree, the first left the bmc task passing with nothing checked and failed the target on
the reach and cover tasks. The second failed the target on the reach task alone.

The model store proof runs at one depth-3 tree per bank, smaller than the store's other
checks. At one depth-5 tree, with yices, its base case took over 4 minutes to reach step 5 and
the induction step had not closed after 8 minutes. Bitwuzla, which closes the smaller proof,
was not tried at that size. The smaller tree still keeps a seal check (19 words and the read
steps) longer than the drain, as at full size. An
upset is a MODEL_INJECT write, which the harness may send in any cycle the window is free:
any number into the store state and into the other image bits, and at most one into the
watched bit of each bank between two visits or writes of its word. An injection that takes
effect in the visit or write cycle counts after it. The swap unit may send an arm in any
cycle without an open request, as an upset decision register could, so the guard meets arms
with the shadow unsealed or a swap pending. Next to the earlier properties the checker
(``dv/formal/model_store/mzg_model_store_sva.sv``) proves:

- the voted active bank, valid bit, sealed bit, pending bit, target, scrub enable and scrub
  pointer equal in every cycle to a reference that keeps one copy and applies the next-state
  rule, so no state correction or injection moves a voted state bit,
- a swap pending or fired by an arm only when the voted sealed bit was set and the voted
  pending bit clear in the arm cycle,
- the visit select in every cycle naming the word the reference pointer named two cycles
  before, and nothing while the enable was clear,
- a visit of the watched word leaving its vote unchanged and its copies equal, unless an
  injection landed on it in the visit cycle,
- the watched word visited at least once in every 38 cycles with the enable set (one pass at
  this size, 4,040 cycles at full size),
- the watched bit's vote in both banks equal to the value last written to it,
- a correction event on ``scrub_event_o`` three cycles after a visit of the watched word that
  finds its copies apart with no write landing on it, or after a cycle with the state copies
  apart, and none after a cycle with neither and no other visit,
- MODEL_INJECT refused exactly in the specified cases, and MODEL_SCRUB reads returning the
  enable and pointer of the cycle before the answer.

The watched word and bit are free and held from reset, so each property covers every image
bit. The wrapper adds the invariants that close the induction: the registers of a taken
write, injection or MODEL_SCRUB write against the request the window still holds, the
scrubber's visit steps against the reference, at most one copy of the watched bit apart from
the value last written and only after an injection since the last visit or write, and the
cycles since the last visit of the watched word against the place of the visited pointer in
the pass.

The proof closes by k-induction at depth 7 with bitwuzla. In one run of ``make
formal-model_store``, side by side with ``make formal-crossing`` on a machine at a load average
of about 25, the prove task took 351 s of CPU, the cover task 135 s, and the target 14.5
minutes of wall clock and 8.5 minutes of CPU. A run on the store's previous RTL, on a less
loaded machine, took 5.3 minutes of wall clock and 5.9 minutes of CPU. The proof of release
1.3 took about 1 minute of CPU.

Its covers reach an injection into the watched bit before a visit that repairs it, an
injection in the visit cycle of its word, a state injection, an arm ignored by the guard, a
correction event, a scrub stopped by a MODEL_SCRUB write and a read of the watched word, the
last of them at step 10 of 12. A write
landing in the visit cycle of its word is out of reach at that depth, because the shadow after
reset is bank 1, which the pointer reaches only after bank 0. So is a second visit of a word,
and the simulator form counts both instead.

``make sva-model_store`` runs the same checks as concurrent assertions on every image word at
one depth-5 tree, with random bus traffic, crossings, word and state injections that keep to
the upset model, refused injections, MODEL_SCRUB stops and reads, writes and injections aimed
at the visit cycle of their word, and stray arms. The bench fails when a property has no event
to check. One run of 40,000 cycles (seed 1) took 2 s and counted 39,983 visits (73 that
repaired a word, 39,850 a full pass after the word's last visit), 75 word injections and 13
refused ones, 12 visits meeting an injection and 12 meeting a write, 20 cycles with the state
copies apart, 93 correction events, 12 arms ignored by the guard and 269 seals.

The aligner proof takes the receiver's side as given: a locked lane writes word j
rx_stages - 1 cycles after link word j (two with three receiver stages), gives its verdict
rx_stages cycles after word 8, and drops its frames at a re-timing. The receiver itself is
not proved. The crossing proof takes the bank select as the store puts it out, and the
stability of a bank's contents under a crossing is the model store proof's. Its timing
counters start in any state, as if the timing had run before reset. They are the shared
counters with their reset tied off, kept running and at their ORBIT_LEN, and assumed in the
ranges the control block keeps in every cycle. The proof copy of the sorter leaves out the
assertion that its working point was taken for the arriving crossing, so that relation is
checked only by ``make sva-crossing`` and ``make unit-sorter``.

The monitoring proof takes its timing from a copy of the control block's rules in the
wrapper, so the control block is not part of it. Its covers reach capture writes, a playback
start in the cycle of its first read, window reads and writes and a window access refused
because a test enable armed its slot. A full 1,152-word capture and the start of an output
slot's capture (about 60 cycles after its crossing begins) lie beyond the cover depth of 30.

The pileup proof states the rule for datapath registers and the holding entry of the
specification in its checker (``dv/formal/pileup/mzg_pileup_sva.sv``) without the unit's
counters. The checker keeps the table as written, the table as applied and one entry that
applies a write at the end of the cycle it takes effect while timing is not running, at the
end of a later flush, or else at the end of T(C)+R+1 of the crossing C current when it took
effect. At every phase 0 it takes the table as written, and stage 2 of the crossing must read
that copy. Every edge is tracked and one offset entry, whose ring and bin are free and held
from reset, so the proof covers every entry. The wrapper asserts the invariants that close
the induction: the unit's holding entry, its arm state and wait count against the checker's
entry and the cycles left to its apply point, the table in force against the applied one,
and each crossing in flight against the applied table with the entry added when the entry is
applied before that crossing's stage 2. The unit's counting of towers runs in the proof, but
no property of it checks the count. The unit bench checks the count.

The pileup cover task ties the tower data to zero, which drops the lane counts from its model
and still reaches every bin through the edges. Its covers reach a write taken in the apply
cycle of a waiting entry, entries applied at a flush and while timing is not running, a write
in the flush cycle, a crossing selected while a later write waits, a crossing selected at
ALIGN_DEPTH 8 with a write waiting, a result whose bin and ring carry a written offset, and a
read of the watched offset while its write waits. The last cover is reached at step 24 of 40.
In one run of ``make formal-pileup FORMAL_JOBS=2`` on a shared machine the prove task took
24 s and the cover task 166 s, side by side, and the target 2 minutes 47 seconds. An earlier
run under heavier load took 78 s and 186 s.

``make sva-pileup`` runs the checker on four watched offset entries at once, with random
crossings and tower densities, re-timings, resets and window traffic in which most table
writes meet a full entry. The bench fails when a property has no event to check. One run
of 60,000 cycles on the shared timing counters took 1.3 s and checked 6,289 selections and
8,016 answers.

The holding entry proof (``make formal-hold_entry``) takes ``mzg_hold_entry`` alone, so the
calibration unit's use of it at APPLY_LAG 0 is proved as well as the pileup unit's at 1. The
proof front end refuses the module's concurrent assertions, so the proof reads the module
without them and ``dv/formal/hold_entry/mzg_hold_entry_sva.sv`` restates each under its own
label as an immediate assertion, with its cover points. A disable by reset becomes a check
only out of reset, and the bounded response of ``a_applied_in_time`` is counted from the
oldest request not yet answered. ``a_take_with_room`` holds by the wrapper's assumption that
a write is taken only with room. The payload is the module's default type, the calibration
factor's 12 bits. The module only stores and passes its payload, so the pileup unit's wider
entry is not proved on its own.

The rule of the specification is checked by ``dv/formal/hold_entry/mzg_hold_rule_sva.sv``
from the ports alone. It keeps one entry with its value, its crossing C and the cycles since
P(C), and expects the apply at the end of T(C)+R+APPLY_LAG while timing runs, at the end of
the cycle the write takes effect while timing is not running, at the end of a flush that comes
after the write took effect, and in no other cycle. A write taking effect in the flush cycle
belongs to re-timed crossing 0. Reset empties the checker's entry as it empties the module's.
The checker asserts the apply cycle, the value applied, room exactly when no entry is held or
it is applied in that cycle, the crossing the module names, and that the cycle APPLY_LAG
before the apply is the one in which word 8 of C leaves in the shared release stream. The
wrapper adds the invariants that close the induction: the shared counters in their ranges, the
module's entry, arm state, wait count and due count against the checker's entry and the
cycles left to its apply, and the checker's crossing stepped on by its age against the
crossing in force. The depth of 18 lets the base case reach the apply of an entry written in
the first crossing, so a wrong apply cycle shows as a counterexample from reset.

The wrapper keeps ALIGN_DEPTH at 8 or below, as the register file does. In a probe outside the
make targets with any depth up to 15 in force, a bounded run failed ``a_apply_on_due`` at
step 22, because the module limited the depth to MAX_SKEW for its wait count but not for its
due count. The register file refuses such depths, so the block never meets this. The due
count, which only the assertions read, now takes the limited depth too, and the probe was not
run again.

Its covers reach every cover point of the module at both lags (an apply at a boundary, at a
flush and while timing is not running, an entry kept across the flush it took effect in, and
a write taken in an apply cycle), an apply at ALIGN_DEPTH 0 and 8, at ORBIT_LEN 1 and of an
entry written in a flush cycle, and a reset that meets a held entry. The deepest, the apply
at ALIGN_DEPTH 8, is reached at step 22 of 28 at APPLY_LAG 0 and at step 23 at 1.

``make sva-hold_entry`` runs the module at both lags with its own concurrent assertions and
the rule checker's concurrent form, on random timing with frequent re-timings, writes in
bursts that find the entry full, and resets. It fails when a checked case has no event.

In one run of ``make formal-hold_entry`` on a shared machine the four tasks, side by side,
took 6 s of wall clock and 13 s of CPU. One run of ``make sva-hold_entry`` (60,000 cycles,
seed 1) applied 2,021 entries at a boundary, 214 at a flush and 331 without timing at
APPLY_LAG 0, and 1,910, 210 and 347 at APPLY_LAG 1, with 11 entries at each lag written in a
flush cycle and applied at their boundary, over 472 re-timings and 43 resets (22 and 25 of
them with an entry held).

``make formal-planted`` applies each row of ``dv/formal/planted_faults.tsv`` to a copy of one
RTL file or proof wrapper and expects the proof to fail on a named assertion, or a reach task
to pass. The rows are deliberate test bugs and never part of the product. A row may name a
proof task after its unit. The rows
named ``crossing:prove_ensemble1`` run a task that asserts only ensemble 1's properties, so
they show that ensemble 1's checks catch a fault in the engine module both ensembles use.

Eight rows are faults of the triplicated store, each run against the model store proof:

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Row
     - Fault
     - Caught by
   * - ``scrub_visit_loads_copy0_only``
     - a visit loads copy 0 only
     - counterexample from reset, copies of a visited word not joined
   * - ``scrub_write_loses_to_visit``
     - a shadow write landing in any visit cycle is dropped
     - counterexample from reset, the watched bit's vote not the value last written (and the
       wrapper's invariant on its copies)
   * - ``scrub_skips_last_node``
     - the pointer skips the last node word
     - induction failure, voted pointer against the reference
   * - ``scrub_counts_written_visit``
     - a visit with a write landing on its word counts a correction
     - induction failure, correction events
   * - ``scrub_select_from_next_pointer``
     - the top step of the visit select is decoded from the next pointer
     - induction failure, visit select against the schedule
   * - ``arm_without_seal``
     - the guard takes an arm without the voted seal
     - counterexample from reset, fire cause and arm guard
   * - ``arm_while_pending``
     - the guard takes an arm while a swap is pending
     - induction failure, pending target against the reference
   * - ``state_vote_follows_copy0``
     - the state vote passes copy 0 whenever it is set
     - counterexample from reset, valid bit against the reference

The eight rows took 1,233 s together (2 to 3 minutes each), run through
``dv/formal/planted_faults.py`` with their names while ``make formal-crossing`` ran, so ``make
formal-planted`` as a whole was not run for them. The two earlier rows of the store proof
still fail it on the triplicated store, ``no_drain_lock`` by induction on the write lock and
``fire_any_tag`` by induction on the fire cause, in 325 s together. After the wrapper and
bench took the shared scrub pointer order, all ten store rows were run again together through
the script with their names. Each was caught with the same kind of failure as above, in
1,653 s of wall clock and 1,942 s of CPU.

Five rows are faults of the pileup holding entry and stage 2: the entry applied one cycle
early, a write taking effect in the flush cycle applied at once, a second write taken while
the entry is full, the entry armed one phase early, and stage 2 loading in the flush cycle.
The first four are applied to ``mzg_hold_entry``, which the pileup unit instantiates. Each
fails the pileup proof by induction. The first four fail on the invariants of the holding
entry and the table (the early apply also on the answer check), and the last on the check of
the stage 2 cycle. The base case of depth 3 ends before any crossing is selected, so the
proof shows no counterexample from reset for them. The same faults, applied to copies of the
unit outside the make targets, each fail the checker of ``make sva-pileup`` on its stage 2
reads, its results or its window answers.

Two rows are faults of the holding entry run against its own proof. In
``hold_applied_one_early_lag0`` the wait base is one cycle short, so at APPLY_LAG 0 the entry
is applied in the cycle before word 8 of its crossing leaves. The module's own due count takes
the same base, so ``a_apply_on_due`` does not see the fault. The proof fails with a
counterexample from reset on the wrapper's comparison of that due count with the rule
checker's count, and in a copy of the wrapper without its invariants on
``a_rule_apply_cycle`` at step 13. In ``hold_flush_take_applied_at_once`` an entry that takes
effect in the flush cycle is applied at once, and the APPLY_LAG 1 task fails with a
counterexample from reset on ``a_rule_apply_cycle`` and ``a_rule_one_entry``. Both faults,
applied to copies of the module outside the make targets, also fail ``make sva-hold_entry``.

The pileup, aligner and holding entry rows (thirteen) were last run together through
``dv/formal/planted_faults.py`` with their names, after the timing moved to the shared
counters, and all were caught in 79 s of wall clock and 70 s of CPU.

The crossing proof needs the full nine seeds for the bank-mix rows. A stage that reads the
store's present select in place of the crossing's reads another bank only while the tail of
one crossing is in the engine when a swap fires for the next. The node stage holds the last
slot of the previous crossing one cycle after that swap, so fewer seeds would leave it out.
The engine's bank registers stay right under such a fault, so only the score and pass-bit
checks see it.

The crossing proof runs as four tasks. Each ensemble's properties are proved by k-induction
at depth 20. The joint swap properties (a store armed or cancelled only when it is ready,
equal pending flag and target while a joint swap waits, both stores firing in the same
cycle) are proved by k-induction at depth 6 (``prove_joint``). The property that both lists
of a crossing leave in the same cycle is checked to a bound of 40 cycles from reset
(``bmc_lists``), because no invariant holds the two sorters and their engines in step. The
first list leaves at step 21 from reset, so the bound is set well past it. The proof's
cover tasks run alone in ``make formal-crossing-cover``, outside CI, because they did not
finish in 25 minutes. One run of ``make formal-crossing`` with the shared timing counters, on
a machine at a load average of about 20, passed all four tasks in 1,404 s of wall clock and
2,484 s of CPU (``prove`` 681 s, ``prove_ensemble1`` 789 s, ``prove_joint`` 353 s and
``bmc_lists`` 513 s of solver and front end time).

Without help the joint swap properties fail k-induction from start states that reset cannot
reach, in which a store's swap readiness changes between the swap unit's decision and its
pulse. The joint checker therefore asserts these invariants, in the proof and as concurrent
assertions in ``make sva-crossing``:

- while a joint swap waits, both stores hold a swap pending, except in the cycle after an
  arm that fired at once, in which both report the fire,
- a store never runs a seal check while its shadow is sealed or a swap is pending,
- the last word of a scan is in the store's read steps exactly once, and only during a check
  whose words have all been issued, and a scan issues words only during a check,
- a store's bus is busy only while the swap unit forwards a request to it, and the swap unit
  forwards to at most one store, exactly while it is in its store state,
- arm and cancel pulses leave only in the cycle the swap unit answers.

The bank-mix rows run against the two per-ensemble proof tasks, ``crossing:prove`` for
ensemble 0 and ``crossing:prove_ensemble1``. The last run of each row gave the verdicts
below. Of all the crossing rows, only ``bank_mix_leaf_ensemble1`` has run since the wrapper
took the shared timing counters. Each row was run alone by the script of ``make formal-planted``
(``dv/formal/planted_faults.py`` with the row's name), at most two side by side, on a
machine shared with other jobs at a load average of 12 to 48, so the times are long. A row
that reaches the table's limit of 1,800 s has no verdict, even where the solver had already
reported a failure, because the run had not ended.

.. list-table::
   :header-rows: 1
   :widths: 28 20 20 32

   * - Row
     - Task
     - Verdict
     - Assertion and time
   * - ``bank_mix_node``
     - ``prove``
     - caught
     - induction failure on the score check, 1,356 s
   * - ``bank_mix_node_ensemble1``
     - ``prove_ensemble1``
     - caught
     - induction failure on the score check, 1,274 s
   * - ``bank_mix_leaf``
     - ``prove``
     - caught
     - counterexample from reset on the leaf-bank check at step 18, 1,065 s
   * - ``bank_mix_leaf_ensemble1``
     - ``prove_ensemble1``
     - caught
     - counterexample from reset on the leaf-bank check at step 19, 540 s, with the shared
       timing counters (step 18 and 787 s before them)
   * - ``bank_mix_wp``
     - ``prove``
     - caught
     - induction failure on the pass-bit check, 704 s (the run before it reached 1,800 s
       without a verdict while it wrote its trace files, after the same failure at 1,020 s)
   * - ``bank_mix_wp_ensemble1``
     - ``prove_ensemble1``
     - caught
     - induction failure on the pass-bit check, 1,629 s

The top-level rows (``make planted-tag``) gave these verdicts in one run of 2,527 s:
``tag_one_ahead`` caught by ``top-clean_a4`` with all four tag checks (116 s), ``bank_mix_wp``
caught by ``top-swap`` (136 s), and ``bank_mix_node_ens_swap``, ``bank_mix_leaf_ens_swap``
and ``bank_mix_wp_ens_swap`` caught by ``top-ens_swap`` (676 s, 587 s and 846 s). The same
run found that ``top-swap`` passes with the leaf-select fault (164 s), and a run of the
node-stage row against ``top-swap`` on the same tree passed as well (176 s). Both rows left
the table, and the two faults run against ``top-ens_swap`` only.

Measurements
------------

- Decision agreement on 100,000 candidates against onnxruntime on float features, with every
  disagreement printed with its distance to the deciding threshold, the node-level flips
  counted and the rounding ties of each feature counted. Target 99.9% at each working point.
- The same measurement for ensemble 1, with its own candidates and models.
- Missing ET within 1% of double precision above 20 GeV and phi within one 8-bit step.
- Latency L at most 54 cycles and the same for every mask, model and occupancy.
- 36 candidates every crossing with no bubble.

Decision agreement
------------------

The agreement harness builds the model store and four tree engines in Verilator, loads a bank
image through the store's window, checks and seals it, arms the swap for crossing 0 and
streams 100,000 candidates, four a cycle. Every result is compared with the Python
fixed-point evaluation of the image, both scores and all four working-point bits, and every
working-point decision with onnxruntime on the float features of the same candidates.

Ensemble 0 is measured on electron-like candidates against jets, with models A and B and the
held-out model C. Ensemble 1 is measured on a mixed set. Half of its candidates come from the
ensemble-0 generator, and a quarter each are taus and photons:

- A tau is a narrow shower of the seed and up to two hot neighbours, with high hadronic
  codes on most hot towers and little energy outside them.
- A photon is a compact isolated shower with a low hadronic code, and a fifth of the photons
  are converted and share energy with a neighbour in phi.

Each ensemble-1 model is a tau classifier against the rest and a photon classifier against
the rest, 16 trees each, with model A's leaf floor and working-point rule. We pack them into
one bank, the tau trees as trees 0 to 15 with class bit 0 and the photon trees as trees 16
to 31 with class bit 1. Working points 0 and 1 are the tau classifier's at 95% and 85% of
its training signal on score 0, and working points 2 and 3 the photon classifier's on score
1. Each classifier has its own leaf scale, and its own base score is folded into its own
working points. The ensemble-1 classifiers are trained on the integer features that the
feature builder forms, so their thresholds fall halfway between integers. A float feature
exactly on such a threshold is a tie of a rounded feature, and its fixed-point value can lie
on either side. Models D and E are measured on sets of their own seeds, and model F is held
out, trained from seeds that no run used before the hadronic sums kept their eighths.

Each report counts the ties of every feature on its candidate set: float values halfway
between two steps, values that only the float32 cast of the onnxruntime input puts there, and
those of either kind that sit on a split threshold of the model. The unrounded features must
equal their float values and have no tie, or the run fails.

Mutation
--------

Thirty one-line faults drawn once across the units, half in control logic, are kept in one
table with old text, new text and the unit test that should catch each. They are deliberate
test bugs, applied to a copy of the tree and never to the product. A build error is no
kill, the testbench's cycle watchdog is.

Release 1.1 adds rows on the lines it added or changed in the tree engine, model store, swap
unit, sorter, framer and register file, drawn with ``dv/mutants/draw.sh -s`` from the last
commit of release 1.0. Rows that do not build leave for ``dv/mutants/removed.tsv`` and new
rows are drawn in their place. ``make mutants MUTANT_IDS="..."`` runs some rows alone.

The draw counts a line as control logic when it is a branch condition inside a process, a
counter, a mux whose select is a compare, or an assignment to a signal named for its role in
control (state, valid, ready, pending, fire, swap, arm, cancel, select, split and similar
words in ``dv/mutants/mutate.py``). A stuck enum register holds another member of its own
type, because '0 does not build there, and lint sinks (``unused_*``) are never drawn. The
first draw of release 1.1 found only four control lines, so eight control rows (m65 to m72)
were added on the sorter's selection, the framer's split, the store's swap arm and class-bit
write, and the swap unit. Nine of the release's eighteen rows are now control logic.

Rows m90 to m99 lie on the jet finder's lines, five in control logic and five in the
datapath, drawn with ``dv/mutants/draw.sh -f 'rtl/mzg_jet*.sv' 5 5`` and run against
``unit-jet``. Two survived the bench, and both changed a reset value that never reaches the
port. Rows m93 and m96 left the table in release 1.3, when the finder's balancing stages that
held their lines became the shared delay line, and the proof of m96 left with its row. Row
m95 resets the stream's group counter to its last group, which only
reaches the group number of records whose valid bit is clear and the eta of candidates in
batches that are not valid. The finder takes an invalid batch only into pipelines whose
results it drops (the energy lanes, the merge's input stages and the HT and count parts,
which add a batch only while it is valid). Its miter (``dv/mutants/formal/m95_miter.sv``)
covers the stream alone, with the tower datapath cut into free registers tied between the
copies, and its proof is listed in ``dv/mutants/equivalent.tsv``.

Release 1.3 moves rows m21, m59, m62 and m65 to their new lines in the framer and m29 in the
cluster finder, and adds rows m103 to m112 on the lines it added or changed in the pileup
unit, the cluster finder, the delay line, the framer and the register file, drawn with
``dv/mutants/draw.sh -s 6db0f00`` limited to those files, five in control logic and five in
the datapath by the draw's rule. By what the lines do, m105 is the adder of the kept lanes and
m109 the select of the entry's apply at a flush, so the split stays five and five. The pileup
rows run against ``unit-pileup`` and the cluster rows against ``unit-cluster``, and the delay
line's row against ``unit-pileup``, the cheapest bench that reads it.

One run of ``make mutants`` with the fifteen rows of release 1.3 (``MUTANT_JOBS=2``) took
66 s. The framer's rows m21, m59 and m65 and the cluster finder's m29 are killed, and m62
survives as before. Of the new rows, eight are killed: m103 (no estimate reaches the sorted
list), m104 and m110 (window answers), m105 (N against the sum of the kept lanes), m107 and
m109 (edges and offsets after a write), m108 (events against the reference) and m111 (the
unit's check that a corrected tower stays at or below its gated value). Three survivors are
proved equivalent in ``dv/mutants/equivalent.tsv`` and run by ``make mutant-proofs``:

- Row m62 ties a lint sink of the framer, and its eqy proof passed again on the framer of
  release 1.3 in 13 minutes with two jobs on a loaded machine. That is beyond the proof
  script's default limit of 600 s, so ``make mutant-proofs`` gives this proof 30 minutes.
- Row m106 resets the pileup window's error flag to 1, which shows only while no answer is
  out, and the register file takes the flag only with the answer (read in the register
  file, not proved). Its miter compares the flag in the cycles of an answer and every other
  port and register in every cycle. The proof took 1 to 2 minutes in two runs.
- Row m112 turns the cluster finder's elaboration check of its stage count from
  ``STAGES < SELECT`` to ``STAGES <= SELECT``. At the default configuration neither copy
  creates the check, so ``dv/mutants/netlist/prove.sh`` elaborates both with Yosys and
  finds their netlists equal line for line once source locations are removed (51 s). The
  copies differ only at cluster_stages 5, which the copy refuses at elaboration, and a build
  error is no kill.

Release 1.4 removes rows m34, m66 and m72, whose lines left the model store with the
triplicated copies, to ``dv/mutants/removed.tsv``, and moves rows m04, m60, m61, m63, m70 and
m100 to m102 to their new lines in the register file, the swap unit and the store. Rows m113
to m128 lie on the lines that the release added or changed. Twelve were drawn with
``dv/mutants/draw.sh -s e3a0a5b`` on the store, its copies and scrubber, the swap unit, the
register file and the top level, six in control logic and six in the datapath, and two more,
one of each, on the register file and the swap unit alone, so that the draw reaches the units
beside the store. All fourteen fell on the store and the register file. Row m119 does not
build ('0 cannot be assigned to the unpacked array of section words), and the line of m116
changed when each copy began to register the write it takes, so both left the table, and m127
and m128 were drawn in their places. Of the fourteen rows the draw labels seven control logic.
By what the lines do, m120 (the reset value of the event register), m122 and m127 (the
scrubber's visit), m124 (the engines' bank select) and m126 (the answer select) are control as
well, so only m121 and m123 (working points and class bits of a copy) are datapath.

The draw names the smallest unit bench that lists a file, and now reads the lists a bench
includes with ``-f``, so the lines of ``rtl/mzg_top.sv``, which only the regmap bench lists,
can be drawn. The changed lines of the top level are a declaration and two port connections,
which no operator of the list changes, so none was drawn there. The rows on the store, its
copies and the scrubber were first run against the top-level test that reads what the line
drives (``dv/mutants/run.sh`` takes a top-level test in a row, ``top-NAME``), and each was
killed there. Once the store's own bench built, the eleven rows m113 to m124 and m127 were
run against ``unit-model_store`` and each was killed there too, so the table names that
bench for them: it builds the store alone and took 38 to 69 s a row, against 87 to 247 s for
the baselines of the top-level tests. Row m128 runs against ``unit-tree``, which writes the
shadow during a check and while a swap is pending. The register file's rows run against
``unit-regfile``.

All fourteen rows are killed. In the top-level tests that killed them first:

- m113 (state and word injections told apart the wrong way round) by ``top-tmr_refused``,
  where refused injections were answered without PSLVERR,
- m114 (a write of MODEL_SCRUB_COUNT no longer clears it), m122 (no visit) and m127 (no
  group select) by ``top-tmr_field_short``, through MODEL_SCRUB_COUNT and MODEL_SCRUB_LAST,
- m115 (the sealed bit never kept), m121 (working points held at zero) and m123 (class bits
  cleared in every cycle) by ``top-tmr_field_short``, whose seal check fails on the loaded
  shadow,
- m124 (the engines always on bank 0) by ``top-tmr_field_short``, through the frames,
- m117 (every state correction recorded as code 0) by ``top-tmr_state_upsets``, through
  MODEL_SCRUB_LAST,
- m118 (a write or a check no longer unseals the shadow) by ``top-tmr_sealed_shadow``, which
  reads the status of a sealed shadow while it is checked again,
- m120 (the event register reset to 1) by ``top-tmr_reset_pass``, which reads STATUS bits 17
  and 16 set after the reset,

and every one of those eleven again by ``unit-model_store`` (``MUTANT_IDS`` run of the eleven
rows, 11 killed in 177 s wall with four jobs). The other three:

- m128 (the shadow left open during a check) by ``unit-tree``, which expects the shadow
  locked and a shadow write refused while the check runs,
- m125 (a window's error dropped) by ``unit-regfile``, whose check of every window answer
  at the port finds PSLVERR missing, and m126 (the counters' answer never taken) by the
  bench's watchdog on the hanging transfer.

The cluster, pileup and tree benches now draw their stimulus from generators of their own,
so the 23 rows that run against them were run again. They gave the same verdicts as before:
19 killed, m17, m106 and m112 surviving as proved and m63 as waived.

Two runs of ``make mutants`` over the whole table of 83 rows (``MUTANT_JOBS=2``) took 24
and 28 minutes, the second on the final RTL of the release at a load of about 20, and each
gave 74 killed, 8 proved equivalent and m63 waived. The baselines of the 19 tests took the
first 12 minutes of the first run. Its five top-level baselines took 87 to 247 s each, and
the unit baselines 44 s at most, so most of the run now goes to the top-level tests of the
new rows. ``make mutant-proofs`` was not run again. None of the units its proofs
read changed in this release, and the register file still takes a window's error flag only
with its ready, as the proof of m106 assumes (read in its RTL).

When the calibration and pileup units took one holding-entry module, the rows on their
lines moved with them, and m107 and m109, whose lines went into the module, left the table.
The proof of m106 names the module's registers now. Rows m129 to m134 were drawn on the
module with ``dv/mutants/draw.sh -f rtl/mzg_hold_entry.sv 3 3`` and run against
``unit-calib``, the bench the draw names, and also against ``unit-pileup``,
``top-pu_writes`` and ``top-calib_reads`` with the same verdicts. Four are killed. Row m132
(the elaboration check of the wait base) is proved equivalent by comparing the two units'
netlists at both apply lags, at the default configuration, and m134 (the wait count reset
to all ones) by k-induction over a miter at both apply lags, because the count is loaded
before any read of it.

Rows m135 to m140 lie on the lines of release 1.4 that no row had reached, drawn within
line ranges with the draw's ``-l`` option: ``-l rtl/mzg_model_scrub.sv:73-96 1 1`` (the
pointer's step), ``-l rtl/mzg_model_store.sv:224 1 0`` (the swap guard),
``-l rtl/mzg_model_swap.sv:67-68 -l rtl/mzg_model_swap.sv:75-76 0 2`` (the decode of the
scrub registers) and ``-l rtl/mzg_regfile.sv:583-584 0 1`` (STATUS bits 16 and 17). The
draw never takes a line between an ``ASSERTION STATE`` or ``ASSERTIONS`` heading and the end
of its module, and it can now stick a one-bit item of a concatenation at zero, which the
STATUS lines needed. Each row was killed by the bench the draw names (``unit-model_store``,
``unit-tree`` or ``unit-regfile``) and again by a top-level test (``top-tmr_field_short``
or ``top-win_fire_status``). The whole table of 93 rows gave 82 killed, 10 proved
equivalent and m63 waived, in 762 s of ``make mutants`` with ``MUTANT_JOBS=2`` on a loaded
machine.

No port can mistag a crossing, so the tag checker is shown the same way. A deliberate test
bug in a copy of the framer reports each frame's tag one crossing ahead, and a top-level
test on that copy must see the frame's tag-error bit, STATUS bit 0, TAG_ERR_COUNT and
``irq_o`` (``make planted-tag``, outside CI). The jet tag is shown by a jet delay line one
crossing long or short in a copy of the jet finder, against ``top-jet_flat_below``, which must
see the lane 2 tag-error bit, STATUS bit 0, TAG_ERR_COUNT and ``irq_o``.

Second ensemble
---------------

The reference model carries both ensembles, each with its own store of two banks, the two
scores of every candidate, both lists, the object split and the new frame fields. The cycle
wrapper keeps the joint swap and cancel register with its refusals and the MODEL1 window.
The release 1.0 tests run unchanged with ensemble 1 never loaded and the split at 0, and
the scoreboard checks every frame of them against the release 1.0 layout. The tests of the
second ensemble sit in ``dv/top/tests/ensemble_tests.svh``.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Test
   * - both ensembles loaded with different models and swapped in traffic, alone and
       jointly, each bank followed by its complement so that the wrong bank changes every
       candidate's decision
     - ``ens_swap``
   * - class bit on a root node kept, bit 20 of another node dropped, score select kept
     - ``ens_swap``
   * - joint swaps between banks that differ in every node threshold as well as in every
       decision, so a crossing whose last slot reads the next crossing's nodes is seen (the
       node-stage bank-mix fault of ``dv/top/planted_faults.tsv``)
     - ``ens_swap``
   * - joint swap accepted in the cycle its crossing's first candidate enters the engines
       (fires for both stores an orbit later), and one cycle earlier (fires at once)
     - ``ens_joint_entry``
   * - joint swap refused while one store is unsealed by a shadow write or runs a check,
       nothing armed in either store
     - ``ens_joint_entry``
   * - joint cancel with one store pending refused, the pending swap kept, cancels by mask
       and by MODEL_CANCEL
     - ``ens_joint_entry``
   * - swap named for a resync crossing on each ensemble, and a joint one whose crossing is
       flushed by the re-timing
     - ``ens_resync``
   * - every split 0 to 12, split and mask changes at every phase, OBJ_SPLIT 13 to 15
       refused
     - ``ens_split``
   * - WP_MASK1 of 0, of each working point and of all four
     - ``ens_wp_mask``
   * - each list at its slots and one above for splits 0, 1, 5, 6, 11 and 12, in the frame
       and in STATUS bits 5 and 14
     - ``ens_overflow``
   * - lane 1 frame failing its CRC, lane 0 decoded alone with the split from lane 0
     - ``ens_lane1_crc``
   * - ensemble 1 never loaded with a split above 0
     - ``ens_invalid``
   * - reset in mid-traffic with both ensembles loaded and a model-window access in the
       first cycle after it
     - ``ens_reset``

The review of the second ensemble maps to these tests:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Test
   * - T1
     - ``ens_joint_entry``, a joint swap accepted in the entry cycle of its crossing, a
       joint swap refused on one unsealed store and a joint cancel refused with one store
       pending
   * - T2
     - ``ens_lane1_crc``, and the split fields of both lanes compared in every frame
   * - T3
     - ``ens_overflow``
   * - T4
     - every release 1.0 top-level test, unchanged, with the scoreboard's check of the zero
       fields

Cover points of the second ensemble are cover statements in the top-level bench, counted by
``make coverage`` like those of the unit benches: every split value, each list at its slots
and one above, a class-1 tree in a score, a pass decided by select 1, a split with ensemble 1
invalid, a joint swap accepted, refused and fired, a joint cancel refused with one store
pending, and a lane 1 frame caught by its CRC.

Monitoring block
----------------

The top-level testbench models the monitoring block in its own package beside the cycle
wrapper: slot contents, states, done bits and counts, the arm and start rules, the playback
schedule and verdict, STATUS bits 9 to 11 and the slot window. The predictor's copy follows
the block's PSLVERR like the rest of the register map and replaces played frames after the
aligner, so every output frame during playback is compared with the model. A capture is
checked against a record of the ports kept by the testbench (what the link sources drove and
what the global-trigger receiver saw), from the start cycle the rules give, and the tests
also check that start cycle against the one the sources' skews and faults imply.

- Spy on lanes at skews 0, 5 and 8, on a masked lane that never locked, on a lane that loses
  its frame in crossing A, on a dead lane, on a lane at a new skew after a resync and on a
  lane that slips in mid-capture, every word of every slot read back, then each capture
  played back.
- Both output slots over 128 crossings against the receiver's frames, with an input slot
  armed at the same crossing holding the same crossings.
- Playback of captures and host frames on a dead lane, on a lane whose live link loses lock
  in mid-playback, with frames lacking sof or valid, at ORBIT_LEN 16, with two slots on one
  lane, on a masked lane, with a spy on the played lane and with MON_STOP.
- Re-timing during a capture and during a playback, reset during both, and the register
  rules (refusals, MON_STOP, done bits, STATUS bits 9 to 11, irq, an ignored test enable).

Counts cut by a MON_STOP or a re-timing are compared exactly with the model, which follows
the specification's write delays and its rule for the crossing in flight at a stop. The
individual tests and further limits are listed with the testbench.

Jet finder
----------

The reference model finds the jets of every crossing from the gated grid by the rules of the
specification, written without the RTL: the 9 by 9 key comparison with the phi wrap, the raw
sum, the four strips and the pileup estimate, the ranked list, the overflow flag and jet HT.
It builds lane 2 of every frame, and the cycle wrapper holds JET_SEED_THR, JET_PU_EN and
JET_HT_THR under the rule for datapath registers, STATUS bit 15 and output slot 10. Every
earlier top-level test compares lane 2 too, so the jets of random crossings are checked in
all of them.

The jet tests drive raw ETs through the link sources with calibration at its reset factor of
1.0, so E is the raw ET. Most crossings are planned grids repeated every orbit, and each
planned crossing is also checked against a jet list worked out by hand from the rules (a
second, shorter statement of the list rules ranks and sums it). The tests sit in
``dv/top/tests/jet_tests.svh``.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Test
   * - flat pileup below JET_SEED_THR under an isolated jet with its seed on each of rows 0
       to 23 in back-to-back crossings, the jet ET given back exactly on rows 7 to 16, and
       back-to-back crossings with jets on rows 0 and 23
     - ``jet_flat_below``
   * - flat pileup at and above JET_SEED_THR, with and without an isolated jet, the jet at
       eta 0, phi 0 expected, subtraction on and off
     - ``jet_flat_above``
   * - seeds at eta 0 and 23, across the phi wrap, equal towers four apart (one seed, the
       lower index) and five apart (two seeds), across the wrap as well
     - ``jet_edges``
   * - 30 seeds, six in every three rows, in back-to-back crossings with subtraction off
       (30 counted, overflow, jet HT past the seventh jet), then on (every jet zero), STATUS
       bit 15 and irq
     - ``jet_lattice``
   * - STATUS bit 15 read by reads completing in cycles T(N)+50 (clear) and T(N)+51 (set) of
       the first crossing that overflows after JET_PU_EN is cleared in traffic (the bit is
       set in T(N)+49)
     - ``jet_status_cycle``
   * - three compact jets five apart in phi, in eta and across the wrap, and three single
       towers, with subtraction on and off
     - ``jet_compact``
   * - a saturating window, grids of equal towers (saturated and not), four saturated jets
       with jet HT saturated, JET_HT_THR at 65535
     - ``jet_saturate``
   * - reset values, fields and refusals of the jet registers (JET_SEED_THR of 0 refused),
       each register written in traffic at every phase and back to back, STATUS bit 15 on
       random crossings
     - ``jet_regs``
   * - masked lanes under a jet (the seed's lane and lanes of its window) and bad frames with
       saturated towers on the seed's lane and a neighbour
     - ``jet_masked``
   * - lane 2 failing its CRC with lanes 0 and 1 decoded alone, and lane 1 failing beside a
       whole lane 2
     - ``jet_lane2_crc``
   * - output slot 10 armed with slot 8 and checked word by word against the receiver's
       frames, MON_WINDOW 10 taken and 11 refused, a capture of slot 10 stopped
     - ``jet_spy``
   * - reset in mid-traffic with the jet registers written and a JET_SEED_THR read in the
       first cycle after it, reset values, then a fresh start
     - ``jet_reset``

The review of the jet finder maps to these tests:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Test
   * - J1
     - ``jet_flat_below``
   * - J2
     - the jet delay line one crossing off as a deliberate test bug, against
       ``jet_flat_below``, and the lane 2 tag-error check of every frame
   * - J3
     - ``jet_lattice``
   * - J4
     - ``jet_lattice``, ``jet_flat_below``, ``jet_flat_above`` and ``jet_compact``

Cover points of the jet finder are cover statements in the top-level bench, counted by
``make coverage``: a counted jet on a row of each residue modulo three, at eta 0 and at eta
23, one whose window holds energy across the phi wrap, 30 seeds, overflow, seeds with every
jet zero, a saturated jet, a saturated jet HT, a jet left out of jet HT by JET_HT_THR and one
ranked below seventh counted in it, two sent jets of equal ET, the corner seed of a flat
grid, a lane 2 frame caught by its CRC, slot 10 filled by a capture, a JET_SEED_THR of 0
refused, and each jet register taken at every phase.

Pileup
------

The reference model counts N of every crossing from the words the aligner releases and the
gate's keep bits, selects the bin from the edges in force at its phase 0, takes the 24
offsets of that bin and applies them to the gated grid before the seeds, features, sums and
jets. It holds PU_TOWER_THR, PU_RING_MASK, the edges and the offsets under the rule for
datapath registers and the holding entry, and predicts PU_LAST and every window answer to
the cycle. Every expected frame carries the crossing's N and bin, so every top-level test
compares lane 1 word 6 as well. The pileup tests sit in ``dv/top/tests/pileup_tests.svh``.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Case
     - Test
   * - a cluster straddling two rings whose seed moves to the other row under higher offsets
       on odd or on even rings, so the seed crosses a lane boundary or the two halves of a
       word, with features compared against a phase with every offset zero
     - ``pu_ring_offsets``
   * - raw 1023 and calibrated 4095 towers kept at 4095 under an offset, 4094 lowered, small
       towers clamped to zero, a masked lane gated to zero with quality 3
     - ``pu_saturated``
   * - keep bits from a masked lane, a lane never locked, a lane with bit errors and a played
       lane, with good and bad played frames, N naming the lanes counted
     - ``pu_keep``
   * - every bin, edges out of order, N on an edge, N of 0 and 768, a calibration factor
       that would change a count of calibrated ET, PU_LAST read in T(C)+R+3 and T(C)+R+4
     - ``pu_bins``
   * - reset values, refusals and fields, writes before the first marker, PU_TOWER_THR,
       PU_RING_MASK, edges and offsets taking effect in P(C)-1 and P(C), a second write
       waiting for the holding entry, edge reads two and three cycles after the apply, a
       threshold of 0 refused in traffic
     - ``pu_writes``
   * - re-timings with offsets in force and an offset taking effect in the marker cycle and
       in the flush cycle, the last crossing binned before the flush, a reset with an entry
       waiting, accesses in the first cycle after the reset, reset values
     - ``pu_flush_reset``
   * - word 0 of every frame in T(N)+51 at ALIGN_DEPTH 0, 4 and 8 with offsets, edges,
       thresholds, ring masks and lane masks written in traffic
     - ``pu_latency``
   * - random offsets, edges, thresholds, ring masks and lane masks written in traffic and in
       chains that wait for the holding entry, with random reads
     - ``pu_random``

The pileup unit and the cluster finder hold these concurrent assertions, run in every
simulation:

- N of every crossing is at most 768 and equals the sum of the kept lanes' counts, and each
  lane's count equals its towers over threshold in the crossing's eight words,
- PU_TOWER_THR and PU_RING_MASK are sampled for the crossing whose word 0 is released and
  held for its other words, the edges and offsets change only when the holding entry is
  applied, and an entry is applied at the end of T(C)+R+1 of the crossing C current when it
  took effect, counted in cycles from its phase and checked by tag as well,
- the subtraction reads offsets carrying its crossing's tag, from exactly one pileup result
  delivered since the previous subtraction, so that a stale result is caught at ORBIT_LEN 1,
  where every crossing carries tag 0,
- a saturated tower stays 4095, no corrected tower exceeds its gated value, and the
  hadronic code, fine grain and quality pass unchanged.

The tag checks alone cannot tell neighbouring crossings apart at ORBIT_LEN 1, which is why
the cycle count of the apply point and the delivery flag of the subtraction stand beside
them. The pileup proof covers ORBIT_LEN 1 to 3 by its own record of phase 0, and
``make sva-pileup`` runs the unit's count at ORBIT_LEN 1 to 5. The cluster bench ends with
random crossings, flushes and resets at ORBIT_LEN 1. A copy of that bench that drops one
pileup result in seven at ORBIT_LEN 1 failed on the delivery check alone.

One run of ``make vl-unit-pileup`` covered 171 of 172 lines and 41 of 42 branches of
``rtl/mzg_pileup.sv``, with 9 lines of named property declarations excluded as for every
unit, and every line and branch of ``rtl/mzg_delay_line.sv``. The branch left is the clamp of
ALIGN_DEPTH above 8, which the register refuses, so no timing the control block sends can
reach it. These figures come from the unit bench alone. The block's figure is the merge of
``make coverage``.

With the assertions above in place, the eight pileup tests, ``retime_depths``,
``calib_first_marker``, ``reset``, ``resync``, ``orbit_change``, ``mon_play`` and
``mon_retime`` were run alone in the simulator on seed 1 and passed, each in 25 s to 3
minutes. So did ``make unit-pileup``, ``make unit-cluster``, ``make vl-unit-pileup``,
``make vl-unit-cluster``, ``make sva-pileup``, ``make formal-pileup`` and ``make lint``. The
other top-level tests and ``make coverage`` were not part of that run.

The same run of ``make vl-unit-cluster`` covered every line of ``rtl/mzg_cluster.sv``, the
subtraction stage included, and 35 of its 36 branches. The branch left is the false side of
the constant test that trims the last group of blocks.

Triplicated model registers
---------------------------

The top-level tests of the triplication and the scrubber sit in
``dv/top/tests/tmr_tests.svh``. They run with traffic, every frame compared with the
reference model, and cause every upset through MODEL_INJECT and MODEL1_INJECT. Each
scrub register read is checked against the model by the scoreboard and against the tests'
own account of the events from the specification.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Case
     - Test
   * - one upset in each field kind (threshold, feature index, class bit, working point,
       score select, leaf) of the active bank of both stores, with random models, the count
       and record read in the cycles around each visit, STATUS bits 16 and 17 read to the
       cycle, the interrupt with each enable
     - ``tmr_field_upsets``, ``tmr_field_short`` (sparse models, about 7,600 cycles)
   * - each state bit of both stores, the scrub enable and pointer while the pass goes on,
       the swap items again while a joint swap waits
     - ``tmr_state_upsets``
   * - upsets in a sealed shadow, during its check, while the swap waits and in the drain,
       the check passing and the swap firing as predicted
     - ``tmr_sealed_shadow``
   * - two copies of one threshold bit upset with the scrubber stopped, in the sealed
       shadow, which is then swapped in, so decisions change as predicted, and the scrubber
       started again keeping the wrong value and counting it
     - ``tmr_double_upset``
   * - a shadow write and an injection each landing in the visit cycle of their word, and a
       write landing one cycle after it
     - ``tmr_visit_collide``
   * - state injections in the fire cycle of a swap, 4 cycles before and 6 cycles after
       the accept of a swap and of a cancel, the nearest a single APB port allows
     - ``tmr_swap_state``
   * - a word and a state correction in one cycle
     - ``tmr_shared_cycle``
   * - reset in mid-pass, an access in the first cycle after it, the pass from word 0
       again
     - ``tmr_reset_pass``
   * - every refused injection, with no effect on any output or register
     - ``tmr_refused``

The review of the triplication maps to these top-level tests:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Test
   * - S1
     - ``tmr_state_upsets``, every bit of the scrub enable and the pointer upset in traffic
       with a word upset planned past them found at its visit
   * - S2
     - ``tmr_swap_state``, state injections around accept, fire and cancel
   * - S3
     - ``tmr_visit_collide``
   * - S5
     - ``tmr_shared_cycle`` and ``tmr_visit_collide``

The cover statements of these tests, counted by ``make coverage``, are set once a case took
place at its planned cycle: every field kind of both stores, every state item of both
stores, a shadow write and an injection in a visit cycle, a shared cycle, a double upset
kept, a state injection at a fire, an accept and a cancel, a count clear in the cycle an
event is counted, a record read in the cycle an event is recorded, every refused injection,
a reset in mid-pass and injections into a sealed shadow.
