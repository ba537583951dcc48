Merzig-BDT design description
=============================

The block is one fixed-latency pipeline on a single 360 MHz clock. A crossing enters as 48
link frames of nine words and leaves as three output frames of nine words. Every stage
carries a valid bit and the 12-bit crossing tag, and there is no backpressure, so the
latency cannot depend on occupancy, lane mask or model.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Role
   * - ``mzg_top``
     - connects the units, the reset synchronizer and the register file
   * - ``mzg_control``
     - phase, crossing and orbit counters, fast-command decode, re-timing and the tag
       checker
   * - ``mzg_link_rx``
     - per-lane framing, crossing-seeded CRC-16 one word a cycle, verdict, class, and the
       lock and skew state of each lane
   * - ``mzg_aligner``
     - small per-lane delay lines, lockstep release at phase A+j+R, lane masks, played
       words and verdicts in place of the live ones
   * - ``mzg_calib``
     - ET bin, factor table in flops, rounded and saturated product, table window and the
       holding entry for writes
   * - ``mzg_pileup``
     - per-lane counts of towers over PU_TOWER_THR, the estimate N over the kept lanes, the
       pileup bin, the ring offsets of the bin, the edge and offset window with its holding
       entry, and the estimate's balancing delay to the framer
   * - ``mzg_cluster``
     - grid assembly, gate, pileup subtraction, local maxima, block winners, all-pairs rank,
       top nine per quadrant
   * - ``mzg_feature``
     - four lanes, 5x5 window select, sums, reciprocal with one Newton-Raphson step, 16
       features
   * - ``mzg_model_store``
     - one per ensemble: two flop banks with class bits and score selects in three copies
       read through a vote, register window, CRC-32 seal check, swap state, drain lock
   * - ``mzg_model_copy``
     - three instances per store: one copy of both banks and of the store's lasting state
   * - ``mzg_model_scrub``
     - one per store: scrub pointer step, visit select, correction events, count and last
       record
   * - ``mzg_model_swap``
     - model window split over the two stores, joint swap and cancel
   * - ``mzg_tree_engine``
     - four instances per ensemble, 992 comparators behind feature selects, leaf select,
       one adder tree per score, working points on the selected score
   * - ``mzg_sorter``
     - two instances, one list per ensemble: running top 12 of the candidates passing a
       working-point mask over the nine cycles of a crossing, pass count against the list's
       object slots
   * - ``mzg_crossing_sample``
     - a register value taken at phase 0 and presented where a unit uses it
   * - ``mzg_delay_line``
     - balancing delay of a per-crossing result to the sorted lists, used by the energy
       sums, the jet finder and the pileup estimate
   * - ``mzg_energy_sums``, ``mzg_cordic``
     - total ET, HT, phi-column vector sum and the vectoring CORDIC
   * - ``mzg_jet_finder``, ``mzg_jet_stream``, ``mzg_jet_energy``, ``mzg_jet_merge``
     - jet seeds over a 9 by 9 window, raw sum and donut strips, pileup-corrected jet ET,
       running top seven, count and jet HT
   * - ``mzg_out_framer``
     - object split of the two lists, jet lane, three output lanes with crossing-seeded
       CRC-16
   * - ``mzg_monitor``, ``mzg_monitor_slot``
     - eleven spy and playback slots, capture start at the lane's first ``sof``, playback read
       ahead of the aligner's read slot, MON register window
   * - ``mzg_ram_sp``
     - one-port RAM wrapper, flops up to 4,096 bits and ASAP7 2048x39 macros above
   * - ``mzg_regfile``, ``mzg_counters``
     - APB4 register file, windows to the calibration, pileup, counter, model and monitor
       units,
       rate counters of both ensembles, per-lane error counters

Latency
-------

All balancing comes from ``mzg_cfg_t`` in ``mzg_pkg``. Each unit implements exactly the
stage count of its field, and the package functions derive the release offset, the cluster
event time, the latency L, the anchor D, the energy-sum balancing delay and the model
drain time. An elaboration-time check in ``mzg_top`` stops the build when L exceeds 54.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Step (default configuration)
     - Cycles
     - Cumulative from the last input word
   * - receiver verdict and release register (R)
     - 4
     - 4
   * - calibration
     - 3
     - 7
   * - pileup subtraction on the gated snapshot
     - 1
     - 8
   * - gate, local maxima, rank and select
     - 6
     - 14
   * - nine slots of a quadrant
     - 8
     - 22
   * - feature builder
     - 16
     - 38
   * - tree engines
     - 8
     - 46
   * - sorter merge and output
     - 3
     - 49
   * - output framer
     - 2
     - 51

The energy sums and the jet finder start at the cluster event and are delayed to meet the
sorted list, so they add nothing to L. The pileup estimate runs beside calibration and is
ready before the subtraction needs it, so of its stages only the subtraction adds to L.

Playback adds nothing to L either. The monitor presents word j of a played crossing N in
cycle P(N)+A+j+2, in which the aligner's read slot holds that word, and the aligner selects
it in place of the buffer word before its one release register. The slot memory is
therefore read two cycles earlier, one cycle for the macro and one for the register in
front of ``play_o``. Every stage after the release register sees the same schedule whether
a lane is played or live.

Link receiver
-------------

Each lane of ``mzg_link_rx`` frames its input one word a cycle. A locked lane opens a
nine-word window at its skew phase whether or not ``sof`` is there, and an unlocked lane
follows ``sof``. The CRC of a frame runs from a zero state, and the crossing number enters
through the keys of N, N-1 and N+1, which the unit computes once for all lanes. The verdict
leaves two cycles after the frame's last word is classified, and the lock register changes
with it.

We test a frame for good apart from the class rows, with the conditions of the interface
specification: every word valid, no ``sof`` off its phase, a CRC match for N, the right lane
ID, a marker that agrees with N = 0, and no repeat of a failed frame. The class rows are only
used for a frame that is not good. With ORBIT_LEN 1 the keys of N-1, N and N+1 are equal, so
a good frame also matches the stale and slipped rows.

The next frame starts in the cycle after the last word, before the verdict, so the lane
forecasts a change of lock at the last word:

- A frame that will cost the lock (a ``sof`` off its phase, a masked frame, or the fourth bad
  frame in a row) keeps the next window shut, and the lane is framed by ``sof`` again.
- A frame that will acquire lock opens the next window at its own ``sof`` phase, if the next
  frame is of the same resync epoch. The frame after an acquisition is therefore framed as on
  a locked lane. A ``sof`` off that phase slips it, a missing ``sof`` loses it, and its
  verdict is counted.

Both forecasts go from the frame's good test through a few gates into a flop. The epoch
compare of the acquisition is registered with its forecast, and the unit sends the lanes a
registered pulse for the cycle in which the epoch moves on, so the window start only adds a
gate between two flops. LANE_LOCK shows the lock register and follows the verdict, so it
does not see the forecast of an acquisition. The lane registers the compare of its lock
epoch with the epoch of the next cycle, so the lock it shows leaves through one gate from
three flops.

A resync in crossing N steps a two-bit epoch at the start of N+1. Every frame carries the
epoch of its first word and is judged with the lock of its own epoch, so frames of crossings
up to N keep the lock state they had. A verdict comes less than a crossing after the frame's
last word, so the frames in flight span at most three epochs and two bits tell them apart. A
lane that sends nothing gets no verdict, and its lock would look current again once the
epoch wraps. The lane therefore drops a lock three epochs old, to which no frame in flight
can belong, without a lock-lost event.

Aligner
-------

The receiver writes each word into the lane's buffer of ``mzg_aligner`` at the word's index
in its frame, so the skew of a lane needs no tap select. The aligner reads word j of crossing
N in cycle P(N)+A+j+3 from a copy of the timing delayed by A plus the receiver stages, and
one release register brings it out in P(N)+A+j+R. Lane masks are taken at phase 0 and kept
for as long as a frame of that crossing is in flight.

Each lane holds one receiver verdict between two reads of word 8. A locked lane at skew s
gives the verdict of crossing N in P(N)+s+11, so the verdict of a lane at skew A comes in
the cycle word 8 is read and is taken straight from the receiver. The hold follows these
rules:

- A locked verdict replaces the held verdict of its crossing, and an unlocked verdict never
  does. In the read cycle a locked verdict is read in place of the held one. At A = 8 two
  frames of a lane can start in the cycles of one crossing, the second in phase 8, and its
  verdict comes in the read cycle. When a locked lane at skew 0 has its frame slipped by a
  frame one word early, the held verdict (locked and bad) stands against the early frame's
  (unlocked), so the crossing is flagged for a bad frame. When a marker frame in phase 8
  acquires lock after a slipped or lost frame, its verdict (locked and good) replaces the
  held one, so the frame that acquires lock is used.
- Outside the flush cycle, a verdict that comes while the read is below word 8-A belongs to
  the previous crossing of a lane beyond A. Such a lane is never locked, so the verdict is
  dropped, and the read sees the lane as unlocked, as the verdict itself would show it. In
  the flush cycle of a re-timing the read slot already follows the new depth, and the flush
  empties the hold.
- The read of word 8 and a flush empty the hold.

The aligner asserts that a held verdict stays unchanged until its read unless a locked
verdict comes, that a dropped verdict outside the flush cycle is never a locked one, and
that a locked verdict never meets a held one outside the read cycle.

Calibration and energy-sum stages
---------------------------------

The calibration splits its arithmetic so that no stage holds both the multiplier and the
rounding adder. Stage 2 registers the 22-bit product of raw ET and factor, together with a
flag for a raw ET of 1023, in place of the ET and the factor.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Calibration
   * - 1
     - unpack the towers, ET bin from the 15 edges
   * - 2
     - factor select by eta ring and bin, product of raw ET and factor
   * - 3
     - round half to even, saturate at 4095

The energy sums register the noise and HT threshold compares of every tower one stage ahead
of the partial sums. Each threshold reaches 768 compares, and its buffer tree and the compare
no longer share a cycle with the adders. The thresholds are still sampled for the cycle of
the cluster event, so the rule for register writes in traffic is unchanged.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Energy sums
   * - 1
     - noise and HT threshold compares, tower ET registered beside them
   * - 2
     - partial column sums of eight rows
   * - 3
     - column sums
   * - 4
     - quadrant fold of the columns, quarter totals
   * - 5
     - constant cosine and sine products, grid totals
   * - 6
     - vector sums, total ET and HT saturated to 16 bits
   * - 7
     - negated vector scaled to 1/64 GeV
   * - 8 to 26
     - CORDIC: 16 iterations, the gain correction as two byte products and their sum, the
       rounding

``sums_stages`` is 26 and must equal these stages, which the unit checks at elaboration.
The balancing delay fills the remaining nine cycles up to the sorted list, 35 cycles after the
cluster event. The gain correction took one stage in release 1.0. Its whole constant multiply
became the latest path in synthesis of the block with both ensembles, so it is now split in
two stages, which costs one cycle of the balancing delay and leaves L unchanged.

Reciprocal and quotient stages
------------------------------

Each feature lane forms two reciprocals (of E3 and E5) in six stages and nine quotients in
four stages after them. The seed table is read over two stages and every product is split
over two, so no stage holds a whole table read or a whole product beside other logic. The
table has two levels. The first level is a generated table of 128 rows, picked by the upper
seven bits of the index before rounding, and each row holds nine seeds (T[8r] to T[8r+8]).
The second level picks the column from the lower three bits plus the round bit. A carry out
of those bits selects column 8, which repeats column 0 of the next row, so rounding never
has to reach the row select.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Reciprocal (``mzg_recip``)
   * - 1
     - exponent k, normalized M, round bit, row and column of the table index
   * - 2
     - first table level, the nine seeds of the row
   * - 3
     - second table level (column select), M * y0 as four partial products of 6 by 21 bits
   * - 4
     - sum of the partial products, offset p - 2^20 as a 12-bit signed value
   * - 5
     - each 7-bit slice of y0 times the offset
   * - 6
     - y1 = y0 minus the three products, scaled by 2^-20

The quotient cuts the reciprocal into seven 3-bit slices, so the first stage holds seven
narrow products and the full product is summed in the second.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Quotient (``mzg_feature_quot``)
   * - 1
     - numerator times each 3-bit slice of y1
   * - 2
     - sum of the seven partial products
   * - 3
     - shift by k + 20 - f, guard and sticky bits, saturation flag
   * - 4
     - round half to even, clamp at the largest quotient

Both pipelines keep their stage counts, so the feature builder stays at 16 stages. Every
result is bit-identical to the ratio rule, which ``make unit-recip`` checks for every
denominator below 2^21.

Model banks
-----------

Both banks are flops because every node reads its threshold every cycle. A crossing's bank
select is latched when its first candidate enters the engines and travels with it, so every
stage that reads the model uses the select of the crossing it holds. The engines register
each candidate before they use it, and the store drives the select from the vote of its
three active-bank flops. A swap that fires on a crossing's first candidate has turned those
flops by the time the candidate leaves the input register, so the select reaches the engines
one cycle after the candidate, through one majority gate. After a swap the old bank stays
write-locked for the drain time, which covers every crossing still in the engines.

The top takes a crossing as entered when lane 0 presents slot 0 outside the flush cycle, and
both stores and the swap unit see that one entry signal. The engines' input register drops a
candidate of the flush cycle, so a crossing whose slot 0 comes then never enters and fires no
swap. A swap pending for its tag stays pending until a crossing with that tag enters in the
new timing, and the top asserts that no swap fire follows a flush cycle.

Host reads of a bank word and the seal scan share one read port into the shadow bank. At full
size each copy of the banks holds 64,464 flops, which sit beside their output pins around the
edge of the unit, so the read mux is cut into registered steps that each span only a few
cells. The mux reads the vote of the three copies, in these steps:

#. The port registers the address of a host read or of the next scanned word.
#. Every word of both banks gets its own select flop, set when the address matches and the
   bank is the shadow. The bank is taken in this cycle, one cycle after the read was accepted.
#. Each group of 16 words ORs its selected word into a group register.
#. Each section of 8 groups ORs its groups into a section register.
#. The 16 sections are ORed into the read register, which feeds the bus response and the
   CRC-32.

Only one select flop is set at a time, so every step after the select is an OR. A host read
answers on the bus six cycles after it was accepted, and a seal check of the 2020 words ends
2026 cycles after MODEL_CHECK was accepted when no host read takes the port meanwhile. The bus
window has a ready handshake, so the depth of the mux only changes the number of wait states.

Each bank also holds one class bit per tree and one score select per working point, as flops
beside the other fields and written by the same registered write. The class bit is bit 20 of
the tree's root node word and the select is bit 17 of the working-point word. Both are part of
the bank view, so a host read returns them and the seal scan feeds them into the CRC-32 like
every other field. Bit 20 of a node word below the root has no flop and reads 0.

The store keeps its pending flag, target and fire rule, but the swap unit decides every swap
and cancel. The store offers its swap state from flops and takes two one-cycle pulses:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Port
     - Meaning
   * - ``swap_ready_o``
     - sealed and no swap pending
   * - ``cancel_ready_o``
     - a swap is pending
   * - ``pending_target_o``
     - the crossing number of the pending swap
   * - ``swap_arm_i``
     - arm with target ``swap_target_i``
   * - ``swap_cancel_i``
     - drop the pending swap

A pulse acts in the cycle it arrives. An arm already fires for a crossing that enters with
its target in that cycle, and a cancel stops a fire of that cycle. The pending flag and
target change at the edge that ends the cycle. The store takes an arm only while its own
voted sealed flag is set and its voted pending flag is clear, whatever the swap unit decided,
and asserts that a cancel arrives only while a swap is pending and that no pulse arrives
while a request of its own window is open. A bank write taken in the cycle of an arm would
otherwise land in a bank that is about to fire.

Model window and joint swap
---------------------------

``mzg_model_swap`` sits between the register file's model window and the two stores. It
forwards each request to exactly one store, with the address moved into the store's own map,
and answers MODEL_SWAP, MODEL_CANCEL and every unmapped word itself:

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Window word address
     - Destination
     - Store word address
   * - 0x1000 to 0x17FF
     - store 0, bank words
     - 0x000 to 0x7FF
   * - 0x1800 to 0x1803
     - store 0, check registers
     - 0x800 to 0x803
   * - 0x1804, 0x1805
     - swap unit (MODEL_SWAP, MODEL_CANCEL)
     - none
   * - 0x1808 to 0x180B
     - store 0, scrub registers
     - 0x808 to 0x80B
   * - 0x1C00 to 0x1C03
     - store 1, check registers
     - 0x800 to 0x803
   * - 0x1C08 to 0x1C0B
     - store 1, scrub registers
     - 0x808 to 0x80B
   * - 0x2800 to 0x2FFF
     - store 1, bank words
     - 0x000 to 0x7FF
   * - any other
     - swap unit, answered with an error
     - none

The unit registers every request in the cycle it first sees it while idle, so each of its
outputs leaves from a flop and the model window keeps the output rule like every other
path between units. This costs the window one wait state, and the register file then sees
the same sequence one cycle later for every model word:

#. The register file drives the request from its flops, and the swap unit decodes it into
   a store request or its own decision registers.
#. A store takes its forwarded request, or the swap unit decides a swap or cancel from the
   held request, the stores' readiness, their pending targets and the entering crossing.
#. The store answers, or the swap unit answers and pulses ``swap_arm_o`` or
   ``swap_cancel_o`` for every named store. This is the cycle the access takes effect.
#. The register file drives PREADY.

A store's register page is 16 words, and the low four bits of the word address are passed
on unchanged, so the check and scrub registers keep their offsets. Words 4 to 7 and 12 to 15
of a page (bit 2 set) never go to a store: in store 0's page words 4 and 5 are MODEL_SWAP and
MODEL_CANCEL, and the rest are answered with an error like any other unmapped word. The scrub
registers therefore take the same path and wait states as MODEL_STATUS.

The stores answer the register file directly. A forwarded request is held until the store's
ready, which is also the cycle in which the register file drops its request, so the swap unit
is idle again when that request is gone.

The register file gates the answer of every window unit (the calibration, counter, monitor
and pileup units, both stores and the swap unit) by its own ready and by the window the
register file has open, and ORs them. The answer register loads that OR in every cycle it
waits, and the OR is zero until the unit answers. Release 1.3 selected the window's answer with
a multiplexer and loaded it under the ready. That put a multiplexer and an enable behind the
store's read-data flop (``rsp_rdata_q``), on the path that missed the clock by 17 ps in that
release's whole-block estimate (``make synth``). The new form gives the same value in the
same cycle of every access, and the register file asserts that its answer register holds
zero while it waits.

A store raises ``scrub_event_o`` for one cycle three cycles after a correction event, and the
register file sets STATUS bit 16 (store 0) or 17 (store 1) at the end of that cycle, like its
other sticky bits. No register is added between the store and STATUS. A write of one to the
bit in the same cycle leaves it set.

A swap or cancel is taken only when every named store is ready, and the pulse then reaches
all of them in one cycle. The decision is one cycle ahead of its pulse, so a store could fire
in the deciding cycle and no longer hold the swap that the cancel names. The swap unit
therefore compares the entering crossing's tag with each store's pending target itself and
refuses the cancel when a named store fires in the deciding cycle. In the pulse cycle the
store's own rules apply: the cancel stops a fire, and an arm fires at once when its crossing
enters. An arm needs no such check, because a store's swap readiness changes only through
the window, which serves one access at a time. A swap accepted in the cycle its crossing
enters therefore still fires an orbit later, and both stores of a joint swap fire on the same
crossing.

Model triplication
------------------

Each store holds its image and its lasting state in three copy arrays, and every reader
takes the bitwise majority of the three. The copies are the instances ``g_copy[0].u_copy``
to ``g_copy[2].u_copy`` of ``mzg_model_copy`` inside the store (in the block,
``g_ensemble[e].u_model_store.g_copy[c].u_copy``, and in the reduced layout
``u_store.g_copy[c].u_copy``). A copy holds both banks, 32,232 flops a bank at full size,
and 29 flops of store state:

.. list-table::
   :header-rows: 1
   :widths: 12 40 16 32

   * - State code
     - Item
     - State bits
     - Voted name in the store
   * - 0
     - active bank
     - 0
     - ``active``
   * - 1
     - active bank valid
     - 1
     - ``active_valid``
   * - 2
     - shadow sealed
     - 2
     - ``sealed``
   * - 3
     - swap pending
     - 3
     - ``pending``
   * - 4
     - pending target
     - 15:4
     - ``target``
   * - 5
     - scrub enable (reset 1)
     - 16
     - ``scrub_enable``
   * - 6
     - scrub pointer, bank in bit 11
     - 28:17
     - ``scrub_pointer``

The store's model outputs are the vote itself, one majority gate behind the copy flops and
in front of the engines' bank mux. The read mux, MODEL_STATUS, MODEL_SCRUB, the swap
readiness and every decision of the store read the vote as well. No register holds a voted
bit.

Next value of a copy
~~~~~~~~~~~~~~~~~~~~

Every copy flop loads, in order of priority, the write data, the vote of its word at a visit,
the next state, or its own value, and an injection then complements it. The sources are:

.. list-table::
   :header-rows: 1
   :widths: 18 42 20 20

   * - Source
     - Select
     - Data
     - Copies
   * - shadow write
     - the write taken in the cycle before, registered in each copy and decoded there
     - the write data
     - all three
   * - visit
     - group and word selects from ``u_scrub``, ANDed at the word
     - the word's vote
     - all three
   * - state
     - every cycle
     - ``state_next``, computed from the vote
     - all three
   * - injection
     - the MODEL_INJECT request taken in the cycle before
     - the complement of the named bit
     - the named copy

Each copy registers its own write request. The three sets are equal and carry keep, because
a single set would drive every word of all three copies and would be one point where an upset
reaches all of them. The injection path is the only difference between the copies' next-state
logic, and it is enough to keep synthesis from merging the copies. The reduced store
synthesized alone has 16,253 image and state flops in each copy, exactly the triplicated bits
of the 8-tree stand-in (``make synth-mzg_model_store_reduced`` with ``RTL_F`` set to a list
of the package, the three store files and the stand-in).

The state is corrected in every cycle: all three copies load ``state_next``, so a copy upset
in cycle t agrees with the others again from t+2. The store asserts that the voted state
always follows ``state_next``, and that the voted image does not change after a cycle in which
neither a shadow write nor a word injection landed.

Scrubber
~~~~~~~~

``mzg_model_scrub`` steps the pointer, decodes the visit select and keeps the correction
count and last record. The visit select is decoded in two registered steps so that no step
carries a decode across the store:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Step
   * - t
     - The voted pointer and enable are decoded into three one-hot registers: the bank with
       address bits 10:7 (zero while the enable is 0), bits 6:4 and bits 3:0. All copies
       load the stepped pointer.
   * - t+1
     - The first two are ANDed into one select per group of 16 words (``visit_group_q``)
       and the third is copied (``visit_word_q``).
   * - t+2
     - The visit. The word whose group and word selects are both set loads its vote in every
       copy. The selected group picks the word from each copy, finds the copies that differ
       from their majority and registers one flag per copy (``group_copies_q``).
   * - t+3
     - The group flags are ORed. The visit is an event if a copy differed and no shadow
       write landed on the word in t+2.
   * - t+4
     - MODEL_SCRUB_COUNT and MODEL_SCRUB_LAST take the event at the end of the cycle.
   * - t+5
     - ``scrub_event_o`` is high.

A state event is found in the cycle its copies differ and takes the same two registered
steps, so both kinds reach the count at the end of the second cycle after the event. Only
selects and flags are registered on the way, never image data.

The register reads sample in the accept cycle, and writes and injections take effect in the
answer cycle:

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - Register
     - Word address
     - Action
   * - MODEL_SCRUB
     - 0x808
     - the write loads bit 0 into the three enable copies in the answer cycle, the read
       returns the voted enable and pointer of the accept cycle
   * - MODEL_SCRUB_COUNT
     - 0x809
     - the write clears the count in the answer cycle, ahead of the events counted then
   * - MODEL_SCRUB_LAST
     - 0x80A
     - read only, the read clears bits 31 and 30 in the accept cycle, ahead of the event
       recorded then
   * - MODEL_INJECT
     - 0x80B
     - write only, refusals are decided in the accept cycle and the flip lands in the
       answer cycle

Response and CRC timing
~~~~~~~~~~~~~~~~~~~~~~~

The response flops (``rsp_ready_q``, ``rsp_err_q``, ``rsp_rdata_q``) load zero in every
cycle without an answer and have no hold path, so each one drives only its port. Release 1.3
held ``rsp_rdata_q`` between answers, and the feedback of that hold was a second load on the
path into the swap unit and the register file that missed the clock by 17 ps in that
release's whole-block estimate (``make synth``). The register file already gates every answer
by its ready, so no reader sees a change. The whole-block estimate has not been rerun on this
form.

The CRC-32 step is written as one parity per CRC bit over constant masks of the CRC and the
word, computed at elaboration from the loop form. The loop form synthesized into a chain of
the 32 steps, which decided the slack of the check result and of the sealed flag's copies.
The store asserts in simulation that both forms agree on every scanned word.

Synthesized alone at 8 trees (``make synth-paths-mzg_model_store_reduced`` with ``RTL_F`` as
above and the ports below as ``SYNTH_PATHS_mzg_model_store_reduced``), the store has 51,255
registers and 328,032 cells, against 18,117 and 66,787 for the release 1.3 store
synthesized the same way. By ideal clocks and before any repair the worst slack is -24.5 ps,
from the window address at its input delay into the enables of MODEL_EXPECTED_CRC, where one
unbuffered gate drives 34 loads. The release 1.3 store had +26.8 ps on the same kind of path
into the CRC register, and its worst slack, -5.5 ps, was on the check result behind the loop
form of the CRC-32 step. The least slack of the layout estimate is +33 ps, from a copy of the
pending flag to ``swap_ready_o``. Of the 833 ps output budget, ``rbus_rsp_o`` leaves 732 ps,
``node_threshold_o`` 674 ps, ``leaf_o`` 652 ps and ``bank_sel_o`` 631 ps unused on the
estimate's wires. The full store has four times the image and was not synthesized alone.

Simulation
~~~~~~~~~~

Both stores run in every top-level test, so the copies are written for a simulator that
does little work in a quiet cycle. Each copy computes its next image as a copy of the
current one and changes only the groups its write, visit or injection names, the group
compare walks only the selected group, and the read mux steps load only while a read is in
them. A clocked form that assigned only the named words ran an idle store faster in the
simulator, but synthesized to 400,520 cells at 8 trees with the same target, so the
combinational form was kept.

Measured on the shared machine against release 1.3 built from the same checkout, each pair
run back to back:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Target
     - Release 1.3, CPU time
     - Triplicated store, CPU time
   * - ``make NPROC=2 vl-top-build``
     - 365 s and 467 s
     - 386 s
   * - ``make vl-top-clean_a8`` (simulation alone)
     - 7.5 s
     - 8.5 s
   * - ``make top-clean_a8``
     - 29.4 s
     - 45.5 s

The simulator spends the difference in the stores, because the same bench with the release
1.3 store in the new block took 34.5 s against 33.8 s for release 1.3.

Feature fan-out
---------------

The tree engine's second stage holds one copy of the 16 features and of the bank select for
each tree, so every copy loads the 31 comparators of its own tree and sits beside them in the
layout. The copies are equal, and synthesis would join them into one register that drives all
992 comparators across the unit. They therefore carry the ``keep`` attribute, which holds
them apart in synthesis. The leaf stage's bank select is kept per tree for the same reason.

Two scores
----------

Each engine sums its leaves in two adder trees of the same shape, one for score 0 and one
for score 1. The leaf stage registers each tree's class bit beside its leaf value. The bit is
read through the per-tree bank select of the leaves, so a tree's leaf and its class always
come from one bank and the class mux adds no load to a shared select. In the first adder
stage a leaf enters the tree of its class and a zero enters the other. Both trees keep the
three adder stages of release 1.0, so ``tree_stages`` stays at 8.

The score select of each working point is read in the working-point stage, with the
crossing's bank that also picks the threshold there, and chooses one of the two registered
sums ahead of the compare. With the select the stage keeps 338 ps of slack at the slow
corner in ``make synth-mzg_tree_engine``. A bank whose
class bits and selects are all zero sends every leaf to score 0 and holds score 1 at zero,
so it classifies exactly as the single sum did.

Timing between units
--------------------

The block is laid out unit by unit, and each unit is timed alone from the one SDC. That SDC
assumes 30% of the period (833 ps) before every data input, so a path between two units holds
only if the driving unit's output arrives within that 30%. The SDC times this directly with an
output delay of 70% of the period, and synthesis and the layout's timing repair work to it.
We keep to one rule for this: every unit output leaves from a flop, or from a flop through a
few gates, and never from an input of the same unit. The layout report of ``make pnr`` times
every output port of a unit at the slow corner and fails the unit when one arrives later than
30% of the period. A register added to meet the rule on the latency path is counted in the
stage field of its unit in ``mzg_cfg_t``.

The register file and the aligner keep the rule as follows:

- The register file decodes an access to its own registers in the APB setup phase and
  drives PREADY, PSLVERR and PRDATA from flops in the first access cycle, so those registers
  still answer without wait states. The answer of a window unit arrives on an input, so it is
  registered first, which adds one wait state to every window access. The unit still acts in
  the cycle it answers, so a window access takes effect one cycle before PREADY.
- The COUNTER_CLEAR bits are decoded in setup into a register that is high exactly in the
  access cycle, and that register drives the lane counters' clear.
- LANE_LOCK, LANE_SKEW and LANE_SKEW_ERR read the receiver's flops straight, not through the
  aligner. The aligner sends the lane mask of the current crossing to the receiver through a
  register, so the receiver gets it one cycle late, in step with its registered input word
  and its copy of the timing. The mask cannot be registered one cycle ahead instead, because
  a re-timing starts a crossing in the cycle after its orbit marker, and only the control
  block sees the marker.

The receiver's frame flags (``frame_good_o``, ``frame_locked_o``) are worked out one cycle
before they are shown, from the verdict stage in front of the last and the next state of the
lock register. They leave from flops in the same cycle as their verdict, and no cycle is added.

The cluster finder drives its event valid straight from its last stage register. An event
that leaves in the flush cycle belongs to the old timing, and its two consumers drop it at
their input registers, which see the same flush. The feature windows neither start nor load
on it, and the energy sums keep it out of their valid line. Gating the valid with the flush
at the port would put an input that arrives at 30% of the period in front of an output, which
can never meet the rule.

For hold, the earliest input is taken at 15% of the period. The driving flops hang on the
same clock tree as the receiving ones, so both see about the same insertion delay, which the
unit layout counts only on the receiving side.

Whole-block synthesis estimate
------------------------------

``make synth`` keeps missing the clock on its layout estimate (415 ps in release 1.2, on the
CORDIC gain correction of the energy sums), while every unit laid out alone meets it. We
compared the estimate's latest paths in the whole block, in each unit synthesized alone, and
in the unit's layout. The synthesis figures below are slacks by ideal clocks and unrepaired
cells, with the estimate's wires and with the pin loads alone (``make synth-paths`` and
``make synth-paths-<unit>``), taken on the RTL before the jet finder was merged. The layout
figures are the slow-corner slacks of the same paths after routing (``make
pnr-paths-mzg_energy_sums``, ``make pnr-paths-mzg_feature``).

.. list-table::
   :header-rows: 1
   :widths: 30 10 10 10 10 10 10 10

   * - Path (endpoint)
     - Cells, block / unit
     - Largest fan-out, block / unit
     - Block, wires
     - Block, pins only
     - Unit, wires
     - Unit, pins only
     - Unit layout
   * - CORDIC gain byte product (``partial_q[85]``)
     - 38 / 37
     - 5 / 7
     - -428.9
     - +667.9
     - -358.0
     - +540.7
     - +796.8
   * - CORDIC iteration 11 (``rot_q[11][70]``)
     - 33 / 33
     - 47 / 47
     - -418.9
     - +639.3
     - -159.9
     - +641.8
     - +1,162.6
   * - reciprocal, third part (``u_recip5.part3_q[76]``)
     - 41 / 37
     - 23 / 19
     - -613.7
     - +529.5
     - -332.8
     - +561.1
     - +706.6
   * - calibration product (``s2_product_q[2283]``)
     - 35 / not taken
     - 12 / not taken
     - -362.7
     - +712.7
     - not taken
     - not taken
     - not taken

The cells alone take 2.0 to 2.2 ns of the 2,778 ps period on every path, with more than 500
ps to spare before any sizing, and the routed CORDIC path arrives 1,836 ps after its clock
edge. What the whole block adds is wire: 1.07 to 1.14 ns on these paths against 0.80 to 0.90
ns for the same logic in a unit of 100,000 to 230,000 cells, because the estimate scales its
wires with the die of four million cells. The estimate of the energy sums alone meets the
clock with 28 ps, and that of the feature builder alone with 7 ps. We therefore found no path
whose logic is too long, and the CORDIC was not split further. The miss is listed as the
estimate's wire model, and the real answer is a floorplan of the whole block, which is not
laid out.

Register writes in traffic
--------------------------

The datapath registers follow one rule: a crossing uses the value that the register file
held at its phase 0. The aligner reads LANE_MASK that way. SEED_THR, NOISE_THR, HT_THR,
WP_SEL, WP_MASK1 and OBJ_SPLIT are taken at phase 0 by ``mzg_crossing_sample`` and carried
to the cycle where their unit uses them, which is P(N) + A plus an offset derived from
``mzg_cfg_t`` (the cluster status word, the cluster event and slot 0 at the sorters). The
history holds one entry per crossing in flight, at most six for a sorter, and the entry is
picked by comparing A plus the offset with multiples of nine, so no divider is needed. Each
unit asserts that the entry it picked carries the tag of the crossing it is working on.

The calibration table cannot be double-buffered at a sensible cost (384 factors and 15
edges), so a write is held in one entry and applied between two crossings. The entry is
armed at phase 8 of the crossing current when the write took effect and applied A + R
cycles later, in the cycle in which word 8 of that crossing enters the unit. The edges are
read with word j and the factors with word j one cycle later, so word 7 still reads the old
factor in that cycle and word 0 of the next crossing reads the new edges. A second write
waits with its ready low until the entry is free. Without running timing the entry is
applied in the cycle the write takes effect, and a re-timing flush applies an entry that
took effect before it.

The calibration unit and the pileup unit hold their entries in one module,
``mzg_hold_entry``. Its payload is a type parameter (ring, bin or edge number and value in
both units), and APPLY_LAG sets the apply cycle after the release of word 8: 0 for
calibration and 1 for pileup, whose bin stage reads the table one cycle later. The module
carries the rule's assertions and cover points, among them a due count that checks the apply
cycle of the entry's crossing where ORBIT_LEN 1 makes the tag repeat. It also keeps the
crossing current when the entry took effect (``crossing_o``), which only the units'
assertions read, so synthesis removes it.

A re-timing does not cut the output lanes. The flush is a registered pulse of the control
block and is only known in its own cycle, which is too late to stop a word 0 already in the
output registers. We therefore send every frame whose word 0 is in those registers by the
flush cycle whole, and the flush only keeps the framer from starting another frame. The
ports are then driven straight from the output registers, which keeps the framer within the
output rule of the timing between units. The tag checker has judged every frame that started
before the flush. The frame that starts in the flush cycle meets the checker just after its
restart, so it is not judged and its tag-error bit stays clear.

Object lists and the split
--------------------------

Both ensembles classify every candidate in the same cycle, and each has its own sorter
instance. The top level gives each sorter a working-point mask and a slot count: list 0
gets the one-hot mask of WP_SEL and 12 - OBJ_SPLIT slots, list 1 gets WP_MASK1 and
OBJ_SPLIT slots. The sorter samples mask and slots together at phase 0 through one
``mzg_crossing_sample``, so they always belong to the same crossing. A candidate passes when
it has a seed, its bank is valid and its working-point bits meet the mask. The mask only
changes the pass bit in front of the presort, so the merge loop is the same as in release
1.0. The slots travel with the crossing to the output register, which sets the overflow flag
when the pass count exceeds them and reports the slots beside the list.

The framer takes list 1's slots as the split S. Object n comes from list 0 when n is below
12 - S and otherwise from list 1, which is first moved up by 12 - S object positions. The
shift and the select sit between the sorter's output flops and the frame register, a few
mux levels in a stage that held only wiring before, so the framer keeps its two stages and
L stays 50. The list 1 flags of lane 1 word 7 and the split fields are forced to zero while
S is 0, so that frame is the release 1.0 frame bit for bit.

The register file counts the passes of both ensembles in eight rate counters. The counters
of ensemble 1 latch and clear with those of ensemble 0, at the first candidate of crossing 0
as seen on ensemble 0's engine 0, because both ensembles see the same crossings in the
same cycles.

Jet finder
----------

The jet finder copies the ET of the gated grid at the cluster event, because the cluster
finder replaces its snapshot four cycles later, and streams the copy in eight groups of three
eta rows, one group a cycle. Summing the 81 towers of every position in one cycle would cost
more than the cluster finder, while the box sums and the window maximum are separable: a phi
pass works on the three rows of the group that arrives, and an eta pass reads a buffer of the
groups around the one that finishes. The maximum orders towers by the key {E, inverted
position index}, which is a total order, so the separable maximum is exact. Within a row the
key is {E, ~phi}, and across the rows of a window the relative row takes the place of eta.

Schedule
~~~~~~~~

Cycles count from the cluster event (cycle 0), and F is the group, 0 to 7. Each stage works
in the cycle given and registers its result at the end of it.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Stage
     - Cycle
     - Work
   * - snapshot
     - 0
     - ET of the 768 towers copied, then shifted down one group a cycle
   * - phi pass
     - 1+F, 2+F
     - sums of three and nine towers, maximum of two, four and then nine keys, with wrap
   * - buffer
     - 3+F to 10+F
     - group F in slot s in cycle 3+F+s
   * - maximum
     - 5+F, 6+F
     - F in slot 2: maxima of the window rows shared by the three rows of F and of the rows
       that differ, then the seed flags
   * - seed columns
     - 7+F
     - F in slot 4: the seed of each block of 3 rows by 4 columns and its column sums
   * - lane
     - 8+F to 11+F
     - three-row parts, R and the strips, pileup estimate, jet ET
   * - presort
     - 12+F, 13+F
     - pair order of the eight lanes, rank and select of six
   * - merge
     - 14+F
     - running top seven
   * - count and jet HT
     - 12+F to 15+F
     - masked jet ET, pairs, halves, accumulation
   * - output register
     - 23
     - list, count, overflow and HT of the crossing

The list of the crossing is complete in cycle 22 and the sums in cycle 23, which is still
before the first batch of the next crossing reaches the merge. ``jet_stages`` is 24, and the
balancing delay of 11 stages brings the list to the sorted list 35 cycles after the cluster
event, so L stays 50. The unit checks ``jet_stages`` against its own stage count at
elaboration.

Buffer and crossing tags
~~~~~~~~~~~~~~~~~~~~~~~~

The buffer holds eight groups. The maximum of F needs rows 3F-4 to 3F+6 (groups F-2 to F+2)
and reads them when F sits in slot 2. The strips need rows 3F-7 to 3F+9 (groups F-3 to F+3)
and are read when F sits in slot 4. A group therefore finishes while the next crossing
streams in, and the buffer holds groups of two crossings. Every slot carries a two-bit
crossing number, its group number and the crossing's registers, and shifts every cycle,
idle cycles included, so a group always sits in slot s exactly s cycles after it entered. A
slot of another crossing reads as zero for the group that finishes, which is what makes rows
outside eta 0 to 23 read as zero. Clearing the buffer at a crossing's start would instead
drop the rows that the last groups of the previous crossing still need.

Whether a slot belongs to the crossing of F is decided one cycle ahead, from the slots before
they shift, so the masks leave flops. The maximum's masks load three rows of keys in every
column, so they are kept as one copy per column with the ``keep`` attribute.

Seeds and lanes
~~~~~~~~~~~~~~~

A tower is a seed when the window maximum sits at its own place and its ET passes
JET_SEED_THR. The own row of a tower lies in one of the two halves of the shared window rows,
so the flag is a few compares of registered keys, with no select between them. Two seeds are
at least five rows or five columns apart, so a block of three rows by four columns holds one
seed at most, and an AND-OR takes it to one of eight lanes. Each lane carries the seed's
column: the nine-tower sums of rows -7 to 9 and the three-tower sums beside the window in rows
-4 to 6, all masked to the crossing. The lane picks the rows of the seed's own row in the
group, sums R and the four strips, forms the three sums that each leave out one strip beside
the six strip compares, and selects the one without the highest strip. The last stage
subtracts, clamps and saturates.

Merge
~~~~~

At most six of the eight lanes hold a jet, because three adjacent rows hold at most six
seeds. The presort compares each pair of lanes in one stage and ranks and selects in the
next. The merge into the held list is the one loop of the unit, as in the sorter, but both
lists are ordered, so the arrivals that beat a held entry and the held entries that an
arrival does not beat are each a run from the top. A shift is read from two neighbouring
compares, with no count in the loop. The first batch of a crossing replaces the list after
the merge, which keeps that select out of the loop. Count and jet HT add every jet of a
batch, not only those that stay in the list.

``make formal-jet_merge`` proves at three lanes, two arrivals and a list of three that the
finished list holds exactly the highest entries of the crossing: for a watched value chosen
freely, the list holds as many entries above it and at or above it as the crossing did, up to
the list length. ``make sva-jet_merge`` runs the same properties in the simulator at full size.

Area and timing
~~~~~~~~~~~~~~~

The copy of the grid takes 9,216 flops and the buffer most of the rest, about 55,000
registers in all. ``make synth-mzg_jet_finder`` gives 175,381 cells and 25,697 um^2, and the
tool's layout estimate meets the clock with 169 ps to spare. The unit layout
(``make pnr-mzg_jet_finder``) has 194,953 cells in 29,428 um^2, under half of the cluster
finder's 422,275 cells, and meets setup with 353 ps at WC and hold with 36 ps at WC and 16 ps at
BC. Its latest output arrives at 480 ps of the 833 ps budget. The routed netlist is equal to
the RTL.

Four paths set the stage split, each first seen with negative slack in synthesis before
buffering:

- The slot masks of the maximum load three rows of keys in every column. They are decided one
  cycle ahead, kept per column, and applied after the first compare of a slot's rows.
- Two compare-and-select levels in the seed stage were replaced by compares of the two halves
  against each other and against the rows that differ.
- The lane's last stage held a three-input sum before the clamp. The pileup estimate is now
  selected in the stage before, so the last stage holds one subtraction.
- The presort's pair compares, rank and select did not fit one stage, and a count in the merge
  loop did not either. The presort takes two stages, which set ``jet_stages`` to 24.

Jet lane and the jet tag check
------------------------------

The jet finder reads the same cluster event as the energy sums and delivers its list in the
cycle the sorted lists reach the framer, with the tag of the crossing it was found in. The
top level asserts that the jet list and list 0 are valid in the same cycles with equal tags,
and that the three lanes are valid and start their frames together.

The framer builds the lane 2 payload beside the object lanes in the stage in front of the
frame register. A jet word only places the fields of a valid entry and zeroes the others,
and word 7 packs jet HT, count, overflow and JET_PU_EN, so the stage gains no logic depth.
The frame register grows by eight words and the jet tag, and the word sequencer, CRC and
trailer logic run per lane as before. Lanes 0 and 1 are built exactly as in release 1.1.
Lane 2's CRC is seeded with the frame's crossing from list 0, the same seed as lanes 0 and
1, so a jet list with a wrong tag changes only lane 2's tag-error bit and never the CRC.

The framer puts the jet tag on ``out_jet_tag_o`` at word 0, beside ``out_tag_o``. The tag
checker compares both with its counter in the same cycle and answers at word 1:

- ``tag_err_o`` for the object tag or a word 0 at the wrong phase, which marks lane 1 word
  6 bit 9 and the status byte of all three lanes,
- ``jet_tag_err_o`` for a jet tag that differs from the counter, which marks only lane 2's
  status byte (a phase error is already flagged on every lane by the object check),
- ``frame_tag_err_o``, the OR of the two, which counts once in TAG_ERR_COUNT and sets STATUS
  bit 0.

The three jet registers are plain flops in the register file, wired straight to the finder,
which takes each one at phase 0 of a crossing like the other datapath registers. A write of
0 to JET_SEED_THR is refused through the same value check as ORBIT_LEN, and an assertion
keeps the register above zero. STATUS bit 15 is set by the valid jet list with its overflow
flag at the framer's input, the cycle in which the list overflow bits are set for the same
crossing.

Pileup estimate
---------------

``mzg_pileup`` sits on the aligner's release stream, beside calibration, so it sees the
played words and the keep bits exactly as the gate does. Each lane counts its two towers of
every word against PU_TOWER_THR and PU_RING_MASK into a 5-bit count. In the cycle that word
8 leaves the aligner, the counts of the lanes whose ``lane_good`` bit is set are added into
N and registered. The next stage compares N with the seven edges, counts the bin and selects
the 24 offsets of the bin, 192 eight-to-one selects of eight bits, into the offset register
that the cluster finder reads. Both stages are counted in ``pileup_stages``.

PU_TOWER_THR and PU_RING_MASK reach the unit as the register file holds them. A
``mzg_crossing_sample`` takes them at phase 0 and hands them over at word 0's release, and
the unit keeps them for the crossing's eight tower words, because the count runs up to 12
cycles after phase 0 and up to three crossings are in flight at A = 8.

The edges and the offset table live in the unit with their own window and one holding entry,
an instance of the calibration unit's ``mzg_hold_entry``. It is armed at phase 8 of the
crossing current when the write took effect, and is applied one cycle later than
calibration's (APPLY_LAG 1), after the bin stage has read the table for that crossing.

The cluster finder's gate is where it was. One stage after the gated snapshot, the
subtraction takes each tower's ring offset off its ET, keeps a tower at 4095, clamps at
zero and loads a second snapshot, which drives the seed search and the cluster event's grid.
The offsets are registered two cycles after word 8 leaves the aligner, and the subtraction
reads them four cycles after it, so the estimate is never the longer path. An elaboration
check in the cluster finder keeps ``pileup_stages`` within ``calib_stages +
subtract_stages``, and any extra subtraction stage is a delay on the gated towers. The
energy sums, the jet finder and the feature builder read the cluster event's grid as before
and need no change.

N and the bin travel to the framer through ``mzg_delay_line`` with the crossing's tag, sized
by ``pileup_balance``, and an assertion in ``mzg_top`` keeps the tag equal to the sorted
list's. The same module replaces the balancing delay lines of the energy sums and the jet
finder.

Monitoring block
----------------

Each of the eleven slots owns one 1,152 by 34-bit memory behind ``mzg_ram_sp``, which maps it
onto one ``fakeram7_2048x39`` macro. A capture or playback uses the memory port every cycle,
so the host reaches a slot only while it is idle.

In the aligner, a lane whose ``play_i.active`` bit is set takes ``play_i.data`` for words 0
to 7 and ``play_i.good`` as its verdict at word 8. For the crossing flags such a lane counts
as locked:

- the unlocked flag ignores it,
- the bad-frame flag is set when its played verdict is bad and the lane is unmasked,
- ``lane_good`` is the played verdict gated by the lane mask of the crossing.

The live receiver keeps its own lock, classes and counters, and the aligner's verdict hold
drops the live verdict at word 8 as usual. A flush kills the aligner's slots whether or not
a lane is played. The monitor plays whole crossings, and the aligner asserts that the set of
played lanes does not change within one.

The register file sends every access from 0x8000 to 0xFFFF, except the ensemble-1 model
window at 0xA000 to 0xBFFF, to the monitor as word address ``paddr[14:2]``, with wait states
until the monitor answers and one more for the registered answer. The monitor maps nothing
in 0xA000 to 0xBFFF. Both model regions go to the model window with the whole word address
``paddr[15:2]``, so the swap unit can tell the two ensembles apart. The monitor's three
event pulses set STATUS bits 9 to 11.

The output slots follow ``MON_OUT_SLOTS``, which equals the package's ``OUT_LANES``, so slot
10 on lane 2 is one more output slot instance with its own macro and the start rule of
slots 8 and 9. The 4-bit slot select still covers slots 0 to 10, and the MON_ARM, MON_STOP,
MON_WINDOW and MON_SLOT_STATUS decodes are sized by ``MON_SLOTS``.

Closure of the triplicated store
--------------------------------

A netlist that merged two copies of a bit, or folded the vote of equal copies, would still be
equal to the RTL, so the equivalence checker cannot see a lost copy. ``make synth`` therefore
counts the flops of the store module in the written netlist (``syn/flop_count.py``). The three
flops of each bit are matched by their names below the copy instances, and the target fails
when a bit lacks a copy or when fewer than 64,493 bits (64,464 image bits and 29 state bits)
have all three. In the whole-block synthesis the copy arrays stay modules of their own, so no
logic crosses their ports, and each is built once for its three instances.

Whole-block synthesis
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 36 49 15

   * - Figure
     - Measured
     - Make target
   * - Flops of each store
     - 201,475: 64,561 in each copy, all matched in three (the 64,493 bits and the copy's own
       68 write and injection registers), and 7,792 untriplicated
     - ``make synth``
   * - Flops of the reduced stand-in (8 of 32 trees)
     - 51,255: 16,321 in each copy (16,253 bits and the same 68 registers) and 2,292
       untriplicated
     - ``make synth-mzg_model_store_reduced``
   * - Whole block
     - 6,689,651 cells, 708,637 registers, 787,324 um^2 (release 1.3: 4,064,147 cells,
       447,793 registers)
     - ``make synth``
   * - Layout estimate
     - clock missed by 17 ps, latest path from the tree engine's ``out_side[5]`` flop to its
       port ``score_o[43]``
     - ``make synth``
   * - Store read-data flop to its port (``rsp_rdata_q`` to ``rbus_rsp_o``)
     - +3.5 ps in the estimate (release 1.3: -16.5 ps on ``rsp_rdata_q[14]``)
     - ``make synth``
   * - Paths from the copies through the vote into the engines, worst of each store
     - +810.4 ps by ideal clocks before repair, from ``g_copy[0].u_copy/feature_q[5115]``
       through the vote's majority cell to the engines' ``decision_q[286]``
     - ``make synth``
   * - Paths through the window response of each store
     - +1,912.4 ps and +1,929.3 ps, into the register file's ``rdata_q``
     - ``make synth``
   * - Run
     - 480 s of CPU on three threads, 4.9 GB to the netlist and 7.35 GB with the reports,
       21 minutes on a shared machine
     - ``make synth``

The read-data path of the store's window no longer misses. The estimate's latest path is a
port path of the tree engine, whose RTL did not change this release: a flop and one inverter
that gave -16.2 ps in release 1.3 and -17.3 ps now. The tree engine's own layout meets the
output rule with its latest output at 670.6 ps (``make pnr-mzg_tree_engine``, from an
earlier release). One more border path misses in the estimate: the swap unit's ``arm_q``
into a store's ``swap_arm_i`` (-4.9 ps), which the swap unit's layout meets with its latest
output at 241 ps of its 833 ps budget (``make pnr-mzg_model_swap``).

The first whole-block run of the triplicated store, with the copy arrays flattened into the
store, was stopped by the kernel for memory at 10.3 GB on the shared machine. The runs since
keep the copies as modules and held at most 4.9 GB up to the netlist. Each kept module's
build is cached beside the netlist, so a run stopped in the same way takes the modules it had
finished when it is started again.

Copy regions in layout
~~~~~~~~~~~~~~~~~~~~~~

A layout that minimizes wire would put the three copies of a bit side by side, where one
particle can upset two of them. The floorplan hook ``syn/pnr/copy_regions.tcl`` gives each
copy full-height stripes across the core, interleaved copy 0, 1, 2, 0, 1, 2, as inclusive
placement regions that the global and detailed placers honour. The gaps between stripes are
at least ``COPY_PITCH_UM`` wide (10 um, set in ``syn/pnr/config.mk`` with its reason). The
corner report (``syn/pnr/copy_distance.tcl``) matches the three flops of every bit by name
and gives the smallest gap between the outlines of two of them, and the layout summary fails
below the pitch, on a bit without all three copies, and on a report without the line. Only
the flops are kept apart and measured. Synthesis names only the flops after their copy, so
the vote and the copies' next-value logic are placed freely.

The reduced stand-in (8 of 32 trees) is laid out with eight stripes a copy on a 450 um die.
Each stripe is 6.48 um wide, sized for its copy's flops at 30% of its area, and the gaps are
11.61 um. The first attempt, four stripes a copy at 60% on a 400 um die, placed and passed
clock-tree synthesis but stayed about 150,000 tracks short in global routing after 15
rounds and was stopped. The second attempt routed, and passed on the RTL of that time.

Every store output is the vote of three copy flops, so the clock's insertion delay at those
flops counts in full against the output rule. After the read mux became a module of its own
and the copies took their final next-value form, the same floorplan missed: the tree builder
made an 11-level tree of 1,767 leaf buffers with 516 to 534 ps of latency, and the latest
output came at 871.4 ps, 893 of the 16,277 outputs late (WC setup -38.0 ps). The data path
itself was about 360 ps (copy flop, vote, two inverters across the die and the port buffer).
Clock trees alone were then built from the same placement:

.. list-table::
   :header-rows: 1
   :widths: 50 20 15 15

   * - Clock tree
     - Latency (ps)
     - Slack after its repair
     - Routed
   * - Default clusters
     - 516 to 534
     - -84.0 ps
     - -38.0 ps
   * - Clusters of up to 64 sinks within 100 um
     - 465 to 497
     - -26.3 ps
     - -6.0 ps
   * - The same with a slew aim of 60 ps
     - 503 to 530
     - -78.8 ps
     - not routed
   * - Default clusters, useful skew up to 10% of the period
     - 383 to 582
     - -11.4 ps
     - not routed
   * - Clusters of up to 64 within 100 um, useful skew up to 10%
     - 334 to 578
     - +1.6 ps
     - +43.5 ps

The last row is the store's setting in ``syn/pnr/config.mk`` (both store sizes). Larger
clusters take two levels off the tree, and useful skew lets the tree clock the copy flops
that drive outputs earlier than the rest. The skew it adds (244 ps) is repaired for hold
like any other. These trials ran outside the make targets, from the placement of the failing
run, and the last row was then laid out from the start by ``make
pnr-mzg_model_store_reduced`` with the same figures:

.. list-table::
   :header-rows: 1
   :widths: 40 45 15

   * - Figure
     - Measured
     - Make target
   * - Cells, area
     - 393,638 cells, 57,541 um^2
     - ``make pnr-mzg_model_store_reduced``
   * - Setup at WC, hold at WC and BC
     - +43.5 ps, +47.8 ps, +21.2 ps (setup at BC +386.5 ps)
     - ``make pnr-mzg_model_store_reduced``
   * - Latest output, against the 833 ps rule
     - 789.9 ps at ``node_threshold_o[6780]``, every one of the 16,277 outputs timed
     - ``make pnr-mzg_model_store_reduced``
   * - Router DRC, unrouted nets
     - 0, 0
     - ``make pnr-mzg_model_store_reduced``
   * - Smallest distance between two copies of one bit
     - 11.61 um (pitch 10 um) over 16,321 bits, each with all three copies
     - ``make pnr-mzg_model_store_reduced``
   * - Routed netlist against the RTL
     - equal (exit 0 of the equivalence checker, 129 s)
     - ``make pnr-mzg_model_store_reduced``

The smallest distance equals the gap between two stripes, so the placers kept every copy in
its own stripes. The latest output is the vote of a threshold bit, 43.5 ps inside the rule,
against 531.7 ps for the single-copy store of release 1.3 on its 300 um die.

Other units
~~~~~~~~~~~

The swap unit and the register file changed in this release, and both pass on their own
(``make pnr-mzg_model_swap``: 558 cells, setup +592.3 ps at WC, hold +87.9 ps at WC and
+41.1 ps at BC, latest output 241.1 ps; ``make pnr-mzg_regfile``: 5,415 cells, +355.4 ps,
+79.1 ps and +34.9 ps, latest output 404.6 ps). Both have no DRC and no unrouted net, and
both routed netlists are equal to their RTL.

Netlist simulation
~~~~~~~~~~~~~~~~~~

``make netlist-sim`` now also runs ``tmr_field_short``, which injects an upset into one copy of
each field kind in both stores and reads the correction count, the last record and the STATUS
bits at the predicted cycles. On the netlist of ``make synth`` it compared 550 frames and
passed 1,614 checks, 0 failed, with 12 correction events and 30 scrub register reads checked
(``make netlist-sim-tmr_field_short``, 178 s user and 128 s system, 10.6 GB). Three earlier
runs of the test were stopped by the kernel for memory on the shared machine, two of them
beside a layout. The whole target (``make netlist-sim``) was started once on this netlist and
was stopped by the kernel for memory in ``reset`` after about 19 minutes, without a verdict, so
``reset`` has not been run on the release 1.4 netlist. Two runs of ``pu_random`` alone ended
without a verdict, the first by a signal from outside the target and the second by the kernel
for memory at 13.6 GB, after the simulator had fallen back to its slower plain form, so
``pu_random`` has not been run to its end on this netlist either.

Full-size store
~~~~~~~~~~~~~~~

``make pnr-mzg_model_store`` was started once, on an 800 um die. Synthesis gave 1,376,440
cells, 201,473 registers and 211,636 um^2, and the layout estimate met the clock with 66 ps to
spare. The floorplan made the copy regions (eight stripes a copy, 14.31 um wide, gaps of
18.09 um), and global placement at 38% utilization reached an overflow of 0.166 after 220
rounds, when the kernel stopped it for memory at 13.9 GB on the shared machine. The full-size
store therefore has no routed figures in this release, and the reduced stand-in above is its
layout check. The clock-tree setting of the stand-in applies to the full size as well, and
has not been run there.

Design rules
------------

- One clock and one asynchronous active-low reset, released through ``mzg_reset_sync``.
- Memories sit behind ``mzg_ram_sp``. Arrays over 4,096 bits map to the ASAP7 2048x39
  macro, smaller ones stay in flops.
- Request and response payloads of every unit are type parameters, defaulting to the
  structs of ``mzg_pkg``.
- Every module ends with its concurrent assertions.
