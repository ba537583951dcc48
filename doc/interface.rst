Merzig-BDT interface specification
==================================

Merzig-BDT is the decision stage of a level-one calorimeter trigger. Every 40 MHz bunch
crossing it takes 48 link frames carrying 768 towers, calibrates them, takes a pileup offset
chosen by the crossing's own tower occupancy off every tower, finds up to 36 cluster
candidates, classifies each with two 32-tree depth-5 boosted decision tree ensembles held in
run-time registers, and sends the 12 highest passing objects and the energy sums on two
output lanes and up to seven jets on a third. Ensemble 0 is the release 1.0 classifier.
Ensemble 1 runs beside it on the same candidates and is meant for taus and photons. Every
output frame leaves at one fixed latency after its crossing's last input word.

This document specifies what is seen at the ports and registers. It is written so that a
testbench and a reference model can be built from it alone. Numbers given here bind the RTL.
The configuration named in the tables is the default configuration (``MZG_CFG_DEFAULT``).

Clock, reset and timing
-----------------------

There is one clock, ``clk``, at 360 MHz. A bunch crossing lasts nine cycles, numbered by a
phase 0 to 8. Crossings are numbered 0 to ORBIT_LEN-1 within an orbit. We write P(N) for the
cycle of phase 0 of crossing N.

There is one active-low asynchronous reset, ``rst_n``. It is released inside the block
through a two-flop synchronizer, so the logic leaves reset on the second rising edge of
``clk`` after ``rst_n`` rises. While ``rst_n`` is low and until the synchronized reset is
released:

- link words and fast commands are ignored,
- the output lanes are invalid,
- ``pready_o`` is low, so an APB transfer started in that time is held in its access phase.
  It completes as if its setup cycle were the first cycle after the release (the first cycle
  after ``rst_n`` rises is a legal start).

After reset every register holds its reset value, every counter, lock and valid bit is
clear, both model banks are invalid, and timing waits for an orbit marker. The block has
a single clock domain, so there is no partial reset.

Timing is established by the first orbit-marker fast command after reset. A marker in cycle
t makes cycle t+1 phase 0 of crossing 0. While timing runs, a marker is expected exactly in
the last cycle of crossing ORBIT_LEN-1. A marker anywhere else is misplaced. It is counted
in MISPLACED_MARKER_COUNT and flagged in STATUS, and the counters do not move.

A resync fast command re-arms timing. The next orbit marker is then compared with the
running timing. If it agrees and no timing register was written to a new value, nothing
moves. Otherwise the counters are re-timed to the marker (cycle t+1 becomes phase 0 of
crossing 0), the held timing registers take effect, and every valid bit in the pipeline is
cleared. The output lanes around a re-timing follow the rule below.

ORBIT_LEN and ALIGN_DEPTH are timing registers. A write is held in the register and only
takes effect when timing is next established, after reset or at a re-timing. TIMING_STATUS
shows the values in force.

Register writes and the crossings that use them
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The datapath registers are LANE_MASK0, LANE_MASK1, SEED_THR, NOISE_THR, HT_THR, WP_SEL,
WP_MASK1, OBJ_SPLIT, JET_SEED_THR, JET_PU_EN, JET_HT_THR, PU_TOWER_THR, PU_RING_MASK, every
CALIB_FACTOR and BIN_EDGE entry, and every PU_EDGE and PU_OFFSET entry. A write takes effect
in cycle t. For a register of the register file, t is the access-phase cycle in which the
write completes, with ``pready_o`` high and ``pslverr_o`` low. CALIB_FACTOR and BIN_EDGE sit
behind the calibration window, and PU_EDGE and PU_OFFSET behind the pileup window. Each of
these units answers one cycle before the write completes, so for them t is the cycle before
``pready_o`` is high. One rule holds for all of them:

- every crossing N with P(N) > t uses the written value,
- every crossing N with P(N) <= t uses the value from before the write.

A write taking effect in cycle P(N)-1 is therefore used by crossing N, and a write taking
effect in cycle P(N) is used from crossing N+1 on. A crossing uses exactly one value of each
datapath register for all of its towers, seeds, sums and candidates. P(N) counts in the
timing in force, so after a re-timing the rule applies to the re-timed crossings with P'(N).
A write that took effect before timing is established is used by every crossing of that
timing. Crossings dropped by a flush produce no output, so the value they would have used is
never seen.

The registers of the register file complete in the access phase without wait states. A
CALIB_FACTOR or BIN_EDGE write goes through the calibration window, and a PU_EDGE or
PU_OFFSET write through the pileup window. When the window's holding entry is free, the
window takes the write in the first access cycle and answers in the second, in which the
write takes effect. The write completes one cycle later, in the third access cycle (two wait
states), because the register file registers every window answer before it drives
``pready_o``.

PU_TOWER_THR and PU_RING_MASK are taken by the pileup unit in cycle P(C) and carried with
crossing C until its towers are counted, A+R cycles later, so a crossing's estimate uses the
values the registers held in cycle P(C) even when up to three crossings are in flight.

Calibration writes and the holding entry
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The calibration table and the bin edges are changed only between two crossings. A
CALIB_FACTOR or BIN_EDGE write taking effect in cycle t is placed in a one-entry holding
register and applied to the table later:

- While timing runs, let C be the crossing current in cycle t (P(C) <= t < P(C+1)). The entry
  is applied at the end of cycle T(C)+R, the cycle in which word 8 of crossing C leaves the
  aligner (T(C) = P(C)+A+8, and R is the release offset of the aligner schedule below). Crossing C and earlier ones
  are calibrated entirely with the old table and crossing C+1 and later ones entirely with
  the new table.
- While timing is not running, the entry is applied at the end of cycle t.
- At a re-timing flush in cycle F, an entry that took effect before F is applied at the end
  of cycle F. A write taking effect in cycle F itself belongs to re-timed crossing 0 and is
  applied at the end of cycle T'(0)+R.
- Reset empties the holding register and the entry is lost.

A CALIB_FACTOR or BIN_EDGE write that finds the holding register full waits with
``pready_o`` low. It is taken in the cycle the waiting entry is applied and takes effect in
the following cycle, so while timing runs it takes effect in cycle T(C)+R+1 and completes in
cycle T(C)+R+2. Its own crossing follows from the cycle it takes effect in. A refused access
(an unmapped offset inside the window) and a read never wait for the holding register.

Reads of CALIB_FACTOR and BIN_EDGE return the applied table as it stood two cycles before the
read completes. A read of an entry whose write still waits in the holding register returns
the value from before that write.

Pileup writes and the holding entry
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The edges and offsets of crossing C are read once, in cycle T(C)+R+1, when its bin is
counted and the 24 offsets of the bin are selected, one cycle after word 8 of C leaves the
aligner. A PU_EDGE or PU_OFFSET write taking effect in cycle t is placed in a one-entry
holding register of the pileup unit, with the rule of the calibration table:

- While timing runs, let C be the crossing current in cycle t. The entry is applied at the
  end of cycle T(C)+R+1, after the last read by C. Crossing C and earlier ones use the old
  values, and crossing C+1 and later ones the new.
- While timing is not running, the entry is applied at the end of cycle t.
- At a re-timing flush in cycle F, an entry that took effect before F is applied at the end
  of cycle F. A write taking effect in cycle F itself belongs to re-timed crossing 0 and is
  applied at the end of cycle T'(0)+R+1.
- Reset empties the holding register and the entry is lost.

A PU_EDGE or PU_OFFSET write that finds the holding register full waits with ``pready_o``
low. It is taken in the cycle the waiting entry is applied and takes effect in the following
cycle, so while timing runs it takes effect in cycle T(C)+R+2 and completes in cycle
T(C)+R+3, which is at most 22 cycles after it started at A = 8. A host that writes the
table before the first orbit marker waits one extra cycle at most per write. A refused
access and a read never wait for the holding register. The calibration and pileup windows
have one holding register each, so a calibration write never waits for a pileup write.

Reads of PU_EDGE and PU_OFFSET return the applied values as they stood two cycles before the
read completes, and a read of an entry whose write still waits returns the value from before
that write. PU_LAST holds the values of crossing C from cycle T(C)+R+2 on, and a read returns
the value it held two cycles before the read completes. A crossing whose bin would be
selected in the flush cycle or later is never binned, so PU_LAST never shows it. A crossing
binned before the flush keeps its PU_LAST value even when its output frame is dropped.

Output lanes around reset and re-timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While ``rst_n`` is low, ``out_valid_o`` and ``out_sof_o`` are low. The reset acts at once,
without a clock edge, so a frame in flight is cut. After the release the lanes stay invalid
until word 0 of crossing 0 of the first established timing, in cycle P(0)+D.

Let F be the flush cycle of a re-timing, which is phase 0 of re-timed crossing 0 (the cycle
after the orbit marker that re-times). Then:

- An output frame whose word 0 leaves the block in cycle F or earlier is sent whole. All
  nine words follow at the usual spacing, and the CRC and flags are those of its crossing.
  Such a frame ends at the latest in cycle F+8.
- Every frame of the old timing whose word 0 would leave after F is dropped. No word of a
  dropped frame is valid.
- ``out_valid_o`` stays low from the cycle after the last word of the frame sent whole (or
  from F, if no frame is in flight) until word 0 of re-timed crossing 0 in cycle P'(0)+D',
  where D' = A'+8+L uses the ALIGN_DEPTH A' now in force.

The tag checker restarts at the re-timing and judges word 0 from cycle P'(0)+D'. A frame
whose word 0 left before F keeps the tag error bit decided for it before F. The word 0 that
leaves in cycle F is not judged, so its frame carries a clear tag error bit and does not
count in TAG_ERR_COUNT.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - 360 MHz clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``link_valid_i``
     - in
     - 48
     - per lane, word valid
   * - ``link_sof_i``
     - in
     - 48
     - per lane, start of frame (word 0)
   * - ``link_data_i``
     - in
     - 48 x 32
     - per lane, data word
   * - ``fc_valid_i``
     - in
     - 1
     - fast command valid
   * - ``fc_code_i``
     - in
     - 2
     - 1 orbit marker, 2 resync, 3 test enable, 0 none
   * - ``out_valid_o``
     - out
     - 3
     - per output lane, word valid
   * - ``out_sof_o``
     - out
     - 3
     - per output lane, start of frame
   * - ``out_data_o``
     - out
     - 3 x 32
     - per output lane, data word
   * - ``paddr_i``
     - in
     - 16
     - APB4 byte address
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes (writes need all four)
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, ignored
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``pready_o``
     - out
     - 1
     - APB4 ready
   * - ``pslverr_o``
     - out
     - 1
     - APB4 error, the access had no effect
   * - ``irq_o``
     - out
     - 1
     - OR of the enabled sticky STATUS bits

The block has no backpressure. Link words arrive from the SerDes elastic buffers already in
the ``clk`` domain.

Input frames
------------

Each lane sends a nine-word frame every crossing. ``link_sof_i`` marks word 0 and counts
only in a cycle with ``link_valid_i`` high. A lane at skew s (0 to 8) sends word j of the
crossing-N frame in cycle P(N)+s+j. The integrator sets ALIGN_DEPTH to the largest skew of
the installed lanes.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Word
     - Content
   * - 0 to 7
     - two towers: bits 15:0 at eta row 2p, bits 31:16 at eta row 2p+1, both at phi column
       8q+j, for lane 12q+p (q = 0 to 3, p = 0 to 11) and word j
   * - 8
     - bits 31:16 CRC-16, bits 15:10 lane ID (lane l sends l), bit 9 orbit marker (set in
       the frame of crossing 0 only), bit 8 reserved, bits 7:0 front-end status

The reserved bit and the front-end status are covered by the CRC and otherwise not checked.

A tower is 16 bits:

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 9:0
     - ET
     - transverse energy, 0.5 GeV per count, 1023 means saturated
   * - 12:10
     - h
     - hadronic-fraction code, hadronic ET is ET times h/8
   * - 13
     - fine grain
     - front-end fine-grain bit
   * - 15:14
     - quality
     - front-end quality, 3 is reserved for towers zeroed by this block

CRC-16
~~~~~~

The frame CRC is CRC-16 with polynomial 0x1021, initial value 0xFFFF, most significant bit
first, no reflection and no final XOR. It runs over 288 bits in this order: the receiver's
crossing number as ``{4'b0, crossing[11:0]}``, words 0 to 7 (bit 31 first), then bits 15:0
of word 8. The crossing number is never sent. The sender and the receiver both know it, so a
frame built for another crossing fails the check. This is the alternating-phase code of the
reference thesis on self-calibrating link checkers (Sec. 5.5.2, Alternating-Phase Encoding
With Linear Codes), with the phase bit widened to the crossing number.

Worked example: crossing 0x123, word 0 = 0x00000005, words 1 to 7 zero, word 8 bits 15:0 =
0x0C00 (lane 3, no marker, status 0). The message bytes are ``01 23 00 00 00 05`` followed
by 28 zero bytes and ``0C 00``, and the CRC is 0xF5A5. The same frame as crossing 0 with the
orbit marker set (bits 15:0 = 0x0E00) has CRC 0x34F5.

Receiver classes
~~~~~~~~~~~~~~~~

The receiver latches the crossing number at ``sof`` and checks the frame against it. It
keeps, per lane, the previous frame's CRC field and whether that frame failed its own CRC
check. This history is kept while the lane is unlocked and across a resync, and only reset
clears it. A frame is good when its CRC matches its crossing number N, its lane ID is right,
no word is missing, its ``sof`` is at the locked phase, its orbit marker agrees with N = 0,
and it is not a repeat of a failed frame. Every other frame gets exactly one class, the
first that matches:

.. list-table::
   :header-rows: 1
   :widths: 8 17 75

   * - Order
     - Class
     - Condition
   * - 1
     - lost
     - a word of the frame has ``valid`` low, or no ``sof`` at the locked phase
   * - 2
     - slipped
     - ``sof`` at a phase other than the locked one, ``sof`` in the word-8 slot on a locked or
       unlocked lane, or a CRC match for N with an orbit marker that disagrees with N = 0
   * - 3
     - stale
     - CRC field equal to the previous frame's, and CRC matches N-1
   * - 4
     - repeated
     - CRC field equal to the previous frame's, no match for N-1, and either no match for N
       or the previous frame failed its CRC
   * - 5
     - slipped
     - CRC matches N-1 or N+1
   * - 6
     - corrupted
     - anything else, including a lane ID mismatch with a matching CRC

N-1 and N+1 wrap at ORBIT_LEN. The repeated row with a match for N catches a lane frozen on
its crossing-0 frame: a whole orbit later the old frame matches crossing 0 again, but the
frame before it failed, so it is not taken as good. A genuine frame whose CRC field happens
to equal a good predecessor's is still good.

Classes are counted per lane (see the counter window) only for lanes that are locked for
that frame and not masked. A counted frame whose word-8 slot is cycle x is held in its counter
from cycle x+5 on.

Lock and alignment
~~~~~~~~~~~~~~~~~~

- Before timing is established, link words are ignored. No frame is judged, counted or
  locked.
- An unlocked, unmasked lane locks on a good frame that carries the orbit marker at crossing
  0, and records the frame's ``sof`` phase as its skew. The frame that acquires lock is used.
- A marker frame at a skew above the ALIGN_DEPTH in force does not lock the lane and sets
  its LANE_SKEW_ERR bit until the next resync.
- A locked lane loses lock on a ``sof`` at another phase, or after four consecutive bad
  frames. The frame that causes the loss is counted. Later frames are zeroed and not
  counted until the lane locks again at its next orbit-marker frame.
- A masked lane never locks and never sets its LANE_SKEW_ERR bit, and its towers are
  zeroed. Masking a locked lane unlocks it without a lock-lost event, and so do a resync
  and a re-timing.
- A frame whose word-8 slot carries a ``sof`` is slipped, whether or not the lane is locked.
  This is what a frame one word early does to the frame before it. The slipped frame never
  acquires lock, and the word in that slot starts the next frame.
- On an unlocked lane, a ``sof`` in word slots 1 to 7 of a frame ends that frame without a
  class. This is what a frame two to eight words early does to the frame before it. The
  unfinished frame is not counted, never acquires lock and leaves the lane's history
  unchanged, and the ``sof`` starts the next frame, which is judged as usual and can acquire
  lock. On a locked lane the same ``sof`` is at another phase, so the frame is slipped. That
  ``sof`` starts no frame, and the lane is framed again from the first ``sof`` after the
  slipped frame.
- A locked lane whose frame comes one word late has no ``sof`` at the locked phase, so that
  frame is lost. A locked lane whose next frame comes one word early has its frame slipped by
  the rule above. Either way the lane loses lock and is framed again from its next ``sof``.
- A resync decoded in any cycle of crossing N leaves frames of crossings up to N with the
  lock state they had, and makes every lane unlocked for frames of crossing N+1 onward. Lanes
  re-lock at their next orbit-marker frames. Processing never stops.
- A re-timing flush in cycle F drops every frame whose word-8 slot is cycle F-3 or later,
  without a class or a count.

The aligner releases all lanes in lockstep. Word j of crossing N leaves the aligner in cycle
P(N)+A+j+R, where A is the ALIGN_DEPTH in force and R = 4 is the receiver's verdict latency
plus one register. The schedule depends only on A, never on masks or lock state. The last
input word of crossing N is word 8 of a lane at skew A, in cycle T(N) = P(N)+A+8.

The lane masks used for the frames of crossing N are the values in the register in cycle
P(N), as given by the rule for register writes.

Processing
----------

The rules below are exact. The reference model implements them bit for bit. ``rne(x)``
rounds to the nearest integer with ties to even. ``sat16(x)`` is min(x, 65535).

Calibration
~~~~~~~~~~~

The ET bin of a tower is the number of the 15 bin edges (10-bit, programmable) that are at
or below its raw ET, so a bin is 0 to 15. The factor is the table entry for the tower's eta
ring and bin, a 12-bit unsigned u3.9 value (512 is 1.0). The calibrated ET is
``min(rne(ET * factor / 512), 4095)``, and a raw ET of 1023 always gives 4095. The h code,
fine grain and quality pass unchanged. Edges need not be ascending, the count is still used.
Every tower of a crossing is calibrated with one version of the table and the edges, chosen
as described under calibration writes.

Gate
~~~~

The grid is 24 eta rows by 32 phi columns of calibrated towers. A lane's towers are zeroed
(ET, h and fine grain to 0, quality to 3) when its frame is bad, when the lane is not locked
for that frame, or when it is masked. This is the only place where towers are zeroed, and
every later step reads the gated grid, after the pileup correction below. No tower of a bad
frame reaches a seed, a feature or an energy sum.

Pileup estimate and correction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every crossing gets a pileup estimate N from its own towers. N is the number of towers whose
raw ET (the 10-bit ET of the link word, before calibration) is at least PU_TOWER_THR, on the
eta rings whose bit is set in PU_RING_MASK, counted only on lanes whose towers the gate
keeps. A lane is kept for a crossing when it is unmasked and either its live frame is good
and the lane is locked for that frame, or the lane is played and its played frame is good.
The gate and the estimate use this one keep bit, and the towers are counted after the
playback substitution, so a good played frame counts, while a bad played frame and the live
frame of a played lane do not. N is 0 to 768. Raw ET is counted so that N does not move
when the calibration table is rewritten.

The pileup bin is the number of the seven 10-bit edges PU_EDGE_0 to PU_EDGE_6 that are at or
below N, so 0 to 7. Edges need not be ascending, and an edge above 768 is never reached.

PU_OFFSET holds an 8-bit offset in calibrated counts for each of the 24 eta rings and eight
bins. Every tower E of the gated grid of the crossing is replaced by

- E when E is 4095 (saturated towers stay saturated),
- max(E - PU_OFFSET[ring][bin], 0) otherwise,

where the ring is the tower's eta row. The h code, fine grain and quality pass unchanged,
so a zeroed tower stays zero with quality 3, and the hadronic sums follow the corrected E.
The seeds, features, energy sums and jets all read the corrected grid. With every offset at
0, the reset state, the outputs are those of release 1.2 apart from the latency and the N
and bin fields of lane 1 word 6.

Crossing C uses exactly one value of PU_TOWER_THR, PU_RING_MASK, each edge and each offset
for all of its towers, by the rule for datapath registers. PU_LAST shows N, the bin and the
crossing number of the latest crossing binned.

Seeds
~~~~~

Let E be the calibrated ET of the corrected grid. Phi wraps modulo 32, and a tower outside eta
0 to 23 reads as all zero. A tower at (eta, phi) is a seed when all of these hold:

- E >= max(SEED_THR, 1),
- E > E at (eta+1, phi-1), (eta+1, phi), (eta+1, phi+1) and (eta, phi+1),
- E >= E at (eta-1, phi-1), (eta-1, phi), (eta-1, phi+1) and (eta, phi-1).

Two adjacent towers can never both be seeds. Quadrant q holds the seeds with phi 8q to
8q+7. Its seeds are ranked by E, larger first, with ties to the lower position index
eta*32+phi. The nine highest go to the feature builder in rank order. A quadrant with more
than nine seeds sets its overflow flag.

Features
~~~~~~~~

Each candidate gets 16 unsigned 16-bit features from the 5x5 window centred on its seed
(phi wraps, eta outside 0 to 23 reads as zero). A candidate slot without a seed carries zero
position and zero features, and never passes a working point. E3 and E5 are the exact 3x3 and 5x5 sums of
E, H3 and H5 the exact sums of E*h over the same windows.

.. list-table::
   :header-rows: 1
   :widths: 6 34 60

   * - #
     - Feature
     - Value
   * - 0
     - seed ET
     - E at the seed
   * - 1
     - 3x3 ET sum
     - sat16(E3)
   * - 2
     - 5x5 ET sum
     - sat16(E5)
   * - 3
     - 3x3 hadronic ET, 1/8 count
     - sat16(H3)
   * - 4
     - 5x5 hadronic ET, 1/8 count
     - sat16(H5)
   * - 5
     - isolation, Q8.8
     - sat16(RQ(E5-E3, E3, 8))
   * - 6
     - 3x3 hadronic fraction, Q1.15
     - RQ(H3, 8*E3, 15)
   * - 7
     - 5x5 hadronic fraction, Q1.15
     - RQ(H5, 8*E5, 15)
   * - 8
     - eta second moment, Q3.13
     - central moment over the 5x5 in eta, below
   * - 9
     - phi second moment, Q3.13
     - central moment over the 5x5 in phi, below
   * - 10
     - 3x3 over 5x5, Q1.15
     - RQ(E3, E5, 15)
   * - 11
     - seed over 3x3, Q1.15
     - RQ(E at the seed, E3, 15)
   * - 12
     - largest 2x2 sum
     - the largest of the four 2x2 sums that contain the seed
   * - 13
     - folded eta ring
     - 11-eta for eta below 12, else eta-12
   * - 14
     - fine-grain count
     - towers of the 3x3 with fine grain set
   * - 15
     - quality count
     - towers of the 5x5 with quality other than 0

Features 0 to 4 and 12 to 15 are exact sums and counts and are never rounded. The hadronic
sums keep the eighths that the hadronic code gives, so their unit is 1/8 of an ET count
(1/16 GeV), and they saturate at 65535, which is 8,191.875 counts of hadronic ET.

Features 5 to 11 are rounded, the ratios by RQ and the second moments by RQ and
rne(m1*m1/8192), as written below. A tie is a candidate whose exact feature value lies halfway
between two steps. RQ can round a tie either way, because it rounds the product with the
reciprocal y1 and not the exact quotient.

The second moments use d, the offset of a tower from the seed (-2 to 2) in eta or in phi.
With S1 = sum of E*d and S2 = sum of E*d*d over the 5x5:

- m1 = sign(S1) * RQ(abs(S1), E5, 13)
- m2 = RQ(S2, E5, 13)
- feature = sat16(max(0, m2 - rne(m1*m1 / 8192)))

Ratios are formed without a divider. For N >= 0 and 1 <= D < 2^21:

#. k = floor(log2 D), and M = D shifted left by 23-k, so M has 24 bits with the top bit set.
#. a = floor(M / 2^13) and r = M mod 2^13. Add 1 to a when r > 2^12, or when r = 2^12 and a
   is odd. The table index is i = a - 1024 (0 to 1024).
#. y0 = T[i] = rne(2^30 / (1024+i)). T is a constant table of 1025 entries of 21 bits.
#. p = floor(M * y0 / 2^23), c = 2^21 - p, and y1 = floor(y0 * c / 2^20) (one Newton-Raphson
   step).
#. RQ(N, D, f) = rne(N * y1 / 2^(k+20-f)).

After the clamp at 65535, every ratio is within one LSB of the exactly rounded quotient
N*2^f/D, for every D. The
denominators are never zero, because a seed has E of at least 1. The ratios bounded by one
can reach exactly 32768 (1.0 in Q1.15). The float features used for the agreement
measurement, and for training the ensemble-0 test models, apply the same clamp at 65535 in
the same units. The ensemble-1 test models are trained on the fixed-point features.

Trees
~~~~~

Each ensemble has 32 trees of 31 nodes and 32 leaves, and both follow the same rules on
their own banks. Node n (0 to 30) of tree t is model word t*31+n, with its threshold in
bits 15:0 and its feature index in bits 19:16. Bit 20 of the root node word (n = 0) is the
tree's class bit. Its decision is ``feature > threshold`` (unsigned). A decision of 0 goes to
child 2n+1 and a 1 to child 2n+2. The five decisions along the path, root first and most
significant first, form the leaf index l, and the tree's value is leaf word t*32+l, a
signed 12-bit number in bits 11:0. A pruned tree is loaded padded to depth 5 (a padding
node has threshold 0xFFFF, and its leaf value is repeated), so latency never depends on the
model.

Every candidate gets two scores per ensemble. Score 0 is the 17-bit signed sum of the
values of the trees whose class bit is 0, and score 1 the sum over the trees whose class bit
is 1. Neither can overflow. Working point k (0 to 3) is a signed 17-bit value in bits 16:0
of its word, and bit 17 is its score select. A candidate passes working point k when the
score named by the select is at or above the working point. A bank whose class bits and
selects are all 0 has score 1 at 0 and classifies exactly as in release 1.0.

A crossing is classified in each ensemble by one bank of that ensemble, chosen when its
first candidate enters the tree engines, which is in cycle T(N)+30 = P(N)+A+38 for crossing
N in the default configuration. Both ensembles take the candidate in the same cycle.
If the chosen bank is invalid, none of the crossing's candidates passes any working point of
that ensemble.

Sorter
~~~~~~

There are two lists. A candidate enters list 0 when it has a seed and passes the ensemble-0
working point named by WP_SEL. It enters list 1 when it has a seed and passes at least one
ensemble-1 working point whose bit is set in WP_MASK1, so a WP_MASK1 of 0 leaves list 1
empty. A candidate can be in both lists. Each list is ordered by feature 1 (3x3 ET), larger
first, with ties to the lower eta*32+phi, and each has a pass count, the number of
candidates in it (0 to 36).

The split S (OBJ_SPLIT, 0 to 12) shares the 12 object slots between the lists. Objects 0 to
11-S are the first 12-S entries of list 0, and objects 12-S to 11 are the first S entries of
list 1. An object carries the four working-point pass bits of its own ensemble. Unused
objects are all zero. List 0's overflow flag is set when its pass count exceeds 12-S, and
list 1's when its pass count exceeds S, so no candidate is cut by the split without a flag.
With S = 0 the objects and flags are those of release 1.0.

An object's quality bit is set when feature 15 of its candidate is not zero.

Energy sums
~~~~~~~~~~~

Over the corrected grid, towers with E >= NOISE_THR are summed into the total ET and into 32
phi-column sums C_c. Towers with E >= HT_THR are summed into HT. Total ET and HT are
sat16 of the sums, at 0.5 GeV per count.

The vector sum uses the constants cos_c = rne(32768 * cos(x_c)) and sin_c = rne(32768 *
sin(x_c)) with x_c = (c + 0.5) * 2 pi / 32, as 16-bit signed values. Ex and Ey are the exact
sums of C_c*cos_c and C_c*sin_c. Missing ET is the negated vector, scaled to 1/64 GeV:
X0 = -rne(Ex / 2^10) and Y0 = -rne(Ey / 2^10), where rne rounds the magnitude and keeps the
sign.

A vectoring CORDIC forms magnitude and angle. If X0 < 0, it starts from (-X0, -Y0) with
z = 32768, else from (X0, Y0) with z = 0. For i = 0 to 15, with arithmetic right shifts:

- if Y >= 0: X' = X + (Y >>> i), Y' = Y - (X >>> i), z' = z + a_i
- else: X' = X - (Y >>> i), Y' = Y + (X >>> i), z' = z - a_i

where a_i = rne(atan(2^-i) * 65536 / (2 pi)) and z is kept modulo 2^16. The missing-ET
magnitude is sat16(rne(X * 39797 / 2^19)) at 0.125 GeV per count (39797 is rne(2^16 times
the CORDIC gain correction)). The missing-ET phi is floor((z + 128) / 256) mod 256, where
phi 0 is the +x axis and column c is centred on phi 8c+4.

Jets
~~~~

The jet finder reads the same corrected grid E as the seeds and the energy sums, as one 24 by
32 grid without quadrants. Phi wraps modulo 32 and a tower outside eta 0 to 23 reads as
zero. The position index of a tower is eta*32+phi, and its key orders towers by E first and
then prefers the lower index. Every crossing uses one value of JET_SEED_THR, JET_PU_EN and
JET_HT_THR, chosen by the rule for datapath registers.

Seeds. A tower at (eta, phi) is a jet seed when both hold:

- E >= JET_SEED_THR,
- its key is the largest in the 9 by 9 window of rows eta-4 to eta+4 and columns phi-4 to
  phi+4, that is, E is strictly greater than E of every window tower with a lower index
  and at least E of every window tower with a higher index.

The index comparison uses the tower's own phi after the wrap, so for a seed at phi 1 the
window tower at phi 31 has the higher index. Two jet seeds are at least five rows or five
columns apart, so a crossing has at most 30 jet seeds and any three adjacent rows hold at
most six.

Raw sum and donut. R is the exact sum of E over the 81 towers of the seed's window. Four
strips of 27 towers lie just outside it:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Strip
     - Rows
     - Columns
   * - upper
     - eta+5 to eta+7
     - phi-4 to phi+4
   * - lower
     - eta-7 to eta-5
     - phi-4 to phi+4
   * - right
     - eta-4 to eta+4
     - phi+5 to phi+7
   * - left
     - eta-4 to eta+4
     - phi-7 to phi-5

With S_u, S_l, S_r and S_f the exact strip sums, the pileup estimate is
P = S_u + S_l + S_r + S_f - max(S_u, S_l, S_r, S_f), the sum of the three lowest strips,
which cover 81 towers like the window. The jet ET is J = sat16(max(R - P, 0)) when
JET_PU_EN is 1 and J = sat16(R) when it is 0, at 0.5 GeV per count. R needs 19 bits, so a
window of saturated towers sends 65535.

List. A seed whose J is above zero is a counted jet. The count is the number of counted
jets (0 to 30). The counted jets are ranked by J, larger first, with ties to the lower seed
index, and the seven highest are sent. The overflow flag is set when the count is above 7.
Jet HT is sat16 of the sum of J over every counted jet with J >= JET_HT_THR, including those
ranked below seventh.

A crossing N whose jet overflow flag is set sets STATUS bit 15 in cycle T(N)+49, in which
its jet list reaches the framer together with the sorted lists, the same cycle in which a
list overflow of that crossing sets bit 5 or 14. The register holds the bit from cycle
T(N)+50, so the first STATUS read that returns it has its setup phase in T(N)+50 and
completes in T(N)+51.

Edges and neighbouring jets. These effects follow from the rules and are not corrected:

- Strip towers outside eta 0 to 23 read as zero. For a seed at eta 0 the lower strip is
  empty, it is the lowest strip, and P is the sum of the two lowest of the other three.
  Under flat pileup k per tower a jet at eta 0 to 4 therefore subtracts the pileup of its
  two lowest strips' rows that exist, so it keeps part of its own pileup. For example a
  seed at eta 0 with raw sum R over 45 towers in the grid (rows 0 to 4) under flat k has
  S_u = 27k, S_r = S_f = 15k and S_l = 0, so P = 30k and J = R - 30k, while its window holds
  45k of pileup.
- A strip can hold part of another jet, because seeds can be five towers apart and the
  strips lie five to seven away. Only the highest strip is dropped, so a jet with
  neighbours on two sides is over-subtracted. Three single-tower jets of ET X in one row at
  phi 5, 10 and 15, with nothing else in the grid, give the middle one R = X and P = X (its
  left and right strips hold one neighbour each), so J = 0, while the outer two keep
  J = X. With compact jets of a centre tower of 100 and eight towers of 20 around it at
  the same places, the middle window also takes one column of each neighbour (R = 380),
  its left and right strips hold 200 each, P = 200 and J = 180. The outer jets get R = 320,
  P = 0 and J = 320.
- A lattice of single-tower seeds of equal ET at rows 0, 5, 10, 15, 20 and columns 0, 5,
  ..., 25 has 30 seeds. Every strip that lies inside the grid holds exactly one neighbour,
  and at least three strips of each seed do, so P >= R. With JET_PU_EN at 1 every jet is
  zero and the count is 0. With JET_PU_EN at 0 the same crossing counts 30 jets and sets
  overflow.
- Under flat pileup k >= JET_SEED_THR with no jet, the tower at eta 0, phi 0 is a seed,
  because every window tower has the same E and a higher index. Its J with JET_PU_EN at 1
  is R - P = 45k - 30k = 15k.

Output frames
-------------

The three output lanes send a nine-word frame for every crossing once the pipeline has
filled. Lanes 0 and 1 carry the objects and the energy sums, and lane 2 the jets. The three
lanes are valid and start their frames in the same cycles. Word 0 of every lane leaves exactly L = 51 cycles after the crossing's last input word,
that is in cycle T(N)+51. Measured from phase 0 of the crossing, word 0 leaves at the anchor
D = A + 8 + L = A + 59, which is readable in the LATENCY register. L is derived from the
configuration struct and the elaboration fails if it exceeds 54.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Word
     - Lane 0
     - Lane 1
   * - 0 to 5
     - objects 0 to 5
     - objects 6 to 11
   * - 6
     - bits 15:0 total ET, bits 31:16 HT
     - crossing flags and pass count, below
   * - 7
     - bits 15:0 missing-ET magnitude, bits 23:16 missing-ET phi, bits 27:24 the split S in
       force, bits 31:28 zero
     - ensemble 1 and split, below
   * - 8
     - like input word 8, lane ID 0
     - like input word 8, lane ID 1

An object word holds bits 15:0 3x3 ET, 20:16 eta, 25:21 phi, 29:26 the four working-point
pass bits (bit 26 is working point 0), 30 quality and 31 valid.

Lane 1 word 6:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Flag
   * - 0
     - an unmasked lane was not locked for this crossing
   * - 1
     - a locked unmasked lane sent a bad frame for this crossing
   * - 5:2
     - cluster overflow of quadrants 3 to 0 (bit 2 is quadrant 0)
   * - 6
     - list 0 overflow (its pass count exceeds 12-S)
   * - 7
     - ensemble-0 bank that classified the crossing
   * - 8
     - that bank was invalid
   * - 9
     - tag error of this frame
   * - 12:10
     - pileup bin of the crossing
   * - 21:16
     - list 0 pass count
   * - 31:22
     - pileup estimate N of the crossing
   * - others
     - zero

Lane 1 word 7:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - 5:0
     - list 1 pass count
   * - 6
     - list 1 overflow (its pass count exceeds S)
   * - 7
     - ensemble-1 bank that classified the crossing
   * - 8
     - that bank was invalid
   * - 19:16
     - the split S in force
   * - others
     - zero

The split in force is sent on both lanes, so the objects of either lane can be decoded from
that lane alone when the other lane's frame fails its CRC. While the split in force is 0,
lane 1 word 7 and bits 27:24 of lane 0 word 7 are zero whatever ensemble 1 holds, and the
frame is the release 1.0 frame in every bit except the pileup fields of lane 1 word 6 (bits
12:10 and 31:22, zero before release 1.3) and the CRC that covers them. Lanes 0 and 1 are
likewise unchanged by the jet finder in every bit except those fields and that CRC.

Lane 2:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Word
     - Lane 2
   * - 0 to 6
     - jets 0 to 6, highest first
   * - 7
     - bits 15:0 jet HT, 20:16 jet count, 21 jet overflow (count above 7), 22 JET_PU_EN in
       force for the crossing, bits 31:23 zero
   * - 8
     - like input word 8, lane ID 2

A jet word holds bits 15:0 jet ET, 20:16 eta, 25:21 phi of the seed and 31 valid, with
bits 30:26 zero, so it reads like an object word with no working-point or quality bit. Jet
k is valid when the count is above k. A word of a jet that is not sent is zero.

Word 8 carries the frame's CRC-16, computed as for input frames over the frame's own words
and seeded with the crossing number of the output frame, the lane ID, the orbit marker for crossing 0, bit 8 zero, and the status byte
``{4'b0, tag error, invalid model, bad frame, unlocked lane}``, where invalid model is the
ensemble-0 bank flag of lane 1 word 6 bit 8. The three lanes carry the same status byte,
except that the tag error bit of lane 2 is also set by a jet tag error, which leaves lanes 0
and 1 as they are.

The tag checker in the control block keeps a second crossing counter that starts at the
anchor D after phase 0 of crossing 0 of the established timing. Every output word 0 whose
crossing tag differs from that counter, or that arrives at another phase of it, sets the
frame's tag error bit on all three lanes, counts in TAG_ERR_COUNT and sets STATUS bit 0.
The jet list carries the tag of the crossing it was found in up to the framer, and the
checker compares it with the same counter. A jet tag that differs sets the tag error bit of
lane 2 only, counts and sets STATUS bit 0. A frame counts once in TAG_ERR_COUNT when either
tag differs.

Model load, seal and swap
-------------------------

Each ensemble has its own model store with two banks. In each store one bank is active and
classifies crossings, and the other is the shadow, which the host loads. The two stores share
no bank state. Each has its own window, check, seal, drain and status, with the same rules.
Only the swap and cancel register is shared. The ensemble-0 registers are named MODEL_* and
the ensemble-1 registers MODEL1_*. Every bank is invalid after reset.

#. The host writes the shadow bank through the store's model window, in any order, and can
   read it back. Every accepted write clears the shadow's sealed state.
#. The host writes the expected CRC (MODEL_EXPECTED_CRC or MODEL1_EXPECTED_CRC) and then the
   store's check register. The store scans the shadow bank 32 bits a cycle (2020 words). A
   match seals the bank. The store's status register shows busy, pass and fail, and a
   failed check sets STATUS bit 7 (ensemble 0) or bit 12 (ensemble 1).
#. The host writes MODEL_SWAP with a crossing number X and a mask of ensembles (bit 16
   ensemble 0, bit 17 ensemble 1, and a mask of 0 names ensemble 0 alone, as release 1.0
   software writes it). The request is accepted only when every named store is sealed and
   has no swap pending, and X is below the ORBIT_LEN in force. It then arms every named
   store in the same cycle with target X. Otherwise it is refused with PSLVERR and no store
   is armed. A store fires for the first crossing with tag X whose first candidate enters
   the engines after the request was accepted, which can be up to an orbit later. Both
   stores see the same crossings enter in the same cycle, so the stores of a joint swap fire
   for the same crossing. That crossing and every later one are classified by the new bank,
   and STATUS bit 8 (ensemble 0) or bit 13 (ensemble 1) is set.
#. A pending swap can be cancelled until it fires, by MODEL_SWAP with bit 31 set and the
   same kind of mask (X is ignored). The cancel is accepted only when every named store has
   a swap pending that does not fire in that cycle, and then cancels all of them in the same
   cycle. Otherwise it is refused with PSLVERR and every pending swap stays. A write to
   MODEL_CANCEL acts exactly as a MODEL_SWAP write with bit 31 set and the mask of its bits
   17:16.
#. After the swap the old bank is the shadow, and it is no longer sealed, so a swap back
   needs a new check. It stays write-locked for the drain time (17
   cycles in the default configuration, derived from the configuration struct) so that no
   crossing in the engines sees a changed model.

A MODEL_SWAP or MODEL_CANCEL request is accepted or refused in the cycle before the model
window answers, and it takes effect in the cycle the window answers (one cycle before
``pready_o`` is high), like every window write. Counted from the transfer, the request is
accepted in the second access cycle, takes effect in the third and completes in the fourth
(three wait states). An accepted swap arms the named stores from the cycle it takes effect,
so a store fires for crossing X when X's first candidate enters the engines in that cycle
or later. A swap accepted in the very cycle X enters takes effect in the cycle after, and
fires an orbit later. A cancel is refused when a named store fires in the cycle the cancel
is accepted, and it stops a swap that would fire in the cycle the cancel takes effect.

A read of MODEL_STATUS or MODEL1_STATUS returns the store as it stood two cycles before the
read completes. A swap fires in cycle F, the cycle its crossing's first candidate enters the
engines, and changes the store at the end of F. A read completing in F+2 therefore returns
the active bank, valid, sealed and pending bits from before the fire, and the first read to
show the fire completes in F+3. STATUS bit 8 or 13 is set at the end of cycle F+1, so the
first STATUS read to show the fire also completes in F+3.

After reset bank 0 of each store is active and bank 1 is the shadow, and both are invalid,
so MODEL_STATUS and MODEL1_STATUS read 0. Starting a check clears the sealed state, and the
check compares against the expected CRC held when the last word is scanned. Host reads of
the shadow bank are allowed during a check. A read takes the store's read port for one cycle
and the scan waits that cycle, so each bank read during a check makes it one cycle longer.
A check is accepted during the drain.

An accepted shadow write or MODEL_CHECK write clears the sealed state from the cycle the store
accepts it, one cycle before its answer, so the swap unit sees the shadow unsealed from that
cycle on. The copies of the sealed bit load the cleared value at the end of the accept cycle.

The CRC-32 is the Ethernet CRC (as computed by zlib.crc32) over the bank image: the 2020
words in address order (992 node words, 4 working points, 1024 leaves), each word taken as
its zero-extended 32-bit register value in little-endian byte order, so the class bits and
score selects are covered. The CRC of an all-zero image is 0x26AA27F3.

Model triplication and scrubbing
--------------------------------

Every stored model bit is held in three copies, so that a single-event upset in one copy
changes no decision, no read-back and no check. A scrubber in each store visits the image
words one a cycle and repairs a word whose copies differ, so upsets do not build up into two
in one bit. Each store has its own scrubber, counters and registers (MODEL_SCRUB,
MODEL_SCRUB_COUNT, MODEL_SCRUB_LAST and MODEL_INJECT for ensemble 0, MODEL1_* for ensemble 1).

What is triplicated
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Copies
   * - every image bit of both banks: node thresholds, feature indices and class bits,
       working points and their score selects, leaves (32,232 bits a bank)
     - three copy arrays, each its own instance, copy 0 to 2
   * - store state: active bank, active bank valid, shadow sealed, swap pending, pending
       target (12 bits), scrub enable, scrub pointer (12 bits)
     - three copies of each bit

Every reader sees the bitwise majority of the three copies: the tree engines, the host
read-back of the bank words, the CRC-32 check scan, MODEL_STATUS, MODEL_SCRUB and the swap
decisions. The vote is combinational and no register holds a voted bit. One upset in one
copy of any bit therefore changes no output, read or check in any bank state.

The items below are held once. Their exposure is the time an upset in them can act.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Exposure
   * - check scan, its address, CRC and expected and computed CRC registers, check status
       bits
     - while a check runs (2,026 cycles) a wrong result can seal a shadow whose CRC does not
       match, or fail a good one. MODEL_EXPECTED_CRC can be upset at any time before a check
   * - drain count
     - the 17 cycles after a swap fires: the old bank can unlock early or late
   * - MODEL_SCRUB_COUNT, MODEL_SCRUB_LAST and the event pipeline behind them
     - diagnostics only, a wrong count or record
   * - the swap unit's request, named-store, target and decision registers
     - a few cycles per request. An arm reaches a store only when that store's voted
       sealed bit is set and its voted pending bit is clear, so no upset there makes an
       unsealed shadow active. An upset of a registered cancel can cancel a pending swap
   * - the crossing tag and first-candidate flag that a pending swap compares at the
       engines' entry
     - the entry cycle of every crossing: an upset can move a fire to another crossing,
       with the same sealed bank, or to an orbit later
   * - the shadow write and injection request registers
     - the cycle between the store taking a request and acting on it
   * - the scrubber's registered word select
     - one cycle per visit. A wrong select loads a word with its own majority, which
       changes no voted bit
   * - every other pipeline register, the bank selects in the engines
     - the crossings in flight
   * - the calibration, pileup and other register tables
     - until rewritten

Next value of a copy
~~~~~~~~~~~~~~~~~~~~

In every cycle each copy of each bit loads one next value:

#. the write data, in the cycle a shadow write lands on its word (all three copies),
#. else the majority of the three live copies, in the cycle the scrubber visits its word,
#. else, for a state bit, the next state computed from the voted state (all three copies),
#. else its own value.

An injection complements the next value of the one copy and bit it names, in the cycle it
takes effect, on top of whatever that cycle loads. This rule settles every meeting of
writes, visits, injections, swaps and cancels. A shadow write lands in the cycle the store
answers the write, which is the cycle the write takes effect.

Scrubber
~~~~~~~~

The scrub pointer names a bank and a word address. While the voted scrub enable is 1 the
pointer moves one image word a cycle: node words 0x000 to 0x3DF, working points 0x3E0 to
0x3E3, leaves 0x400 to 0x7FF, in address order, first of bank 0 and then of bank 1, and from
bank 1's last leaf back to bank 0's word 0. A pass takes 4,040 cycles (11.2 us at 360 MHz).
From an address outside the image, which only two upsets in one pointer bit can make, the
pointer moves to the next image word of the same bank, or to word 0 of the other bank after
0x7FF. After reset the pointer is bank 0, word 0, and the enable is 1, so in the first cycle
after the synchronized reset is released the pointer names word 0 and it moves from there.

The word the voted pointer names in cycle t, with the voted enable 1 in cycle t, is visited
in cycle t+2. The select is decoded in two registered steps and only the select is
registered. In the visit cycle the three copies of the word are compared and all three load
their majority, which leaves every voted bit as it was. While the voted enable is 0 the
pointer holds its place and no word is visited, but the state is still corrected every
cycle. A visit is not a shadow write: it neither unseals nor waits for the drain, and it
runs in the active bank, the shadow and during a check alike.

A word is visited every 4,040 cycles while the scrubber runs. Between two visits of a word
one upset per bit is masked and then repaired. Two upsets in two copies of one bit between
two visits change the voted bit, and the visit then loads the wrong value into all three
copies. Nothing in the block detects that, and the CRC is checked only when a bank is
sealed. This is the limit of the scheme.

Corrections, count and last record
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A store has a correction event:

- in a visit cycle in which the visited word's copies differ in any bit and no shadow
  write lands on that word (a write landing on the visited word wins and nothing is
  counted),
- in a cycle in which the copies of any triplicated state bit differ.

So a cycle has 0, 1 or 2 events. An event in cycle t is counted in MODEL_SCRUB_COUNT and
recorded in MODEL_SCRUB_LAST at the end of cycle t+2, and sets STATUS bit 16 (ensemble 0) or
17 (ensemble 1) at the end of cycle t+3. The count is 16 bits and saturates at 0xFFFF. A
write to MODEL_SCRUB_COUNT clears it in the cycle the write takes effect, and the events
counted at the end of that cycle count after the clear.

MODEL_SCRUB_LAST records one event: the word event when the cycle has both. For a word
event it holds the bank and the word address, for a state event the state code below, and
in both cases the copies whose value differs from the majority in any bit of the recorded
word or state item (for a state event, the lowest-coded item that differed). Bit 30 is set
by every recorded event and bit 31 by an event recorded while bit 30 was already set, and by
the second event of a shared cycle. A read of MODEL_SCRUB_LAST clears bits 31 and 30 in the
cycle it samples the register, and the events recorded at the end of that cycle are recorded
after the clear.

.. list-table::
   :header-rows: 1
   :widths: 15 35 15

   * - State code
     - Item
     - Bits
   * - 0
     - active bank
     - 0
   * - 1
     - active bank valid
     - 0
   * - 2
     - shadow sealed
     - 0
   * - 3
     - swap pending
     - 0
   * - 4
     - pending target
     - 11:0
   * - 5
     - scrub enable
     - 0
   * - 6
     - scrub pointer (10:0 word address, 11 bank)
     - 11:0

An upset of a state bit in copy c in cycle t is found in cycle t+1, in which all three
copies load the next state from the vote, so a state injection taking effect in cycle t
makes an event in cycle t+1.

Injection
~~~~~~~~~

A MODEL_INJECT write names either a bank, an image word, a bit and a copy, or a state code,
a bit and a copy. It complements that copy's next value in the cycle the write takes effect
(the cycle the store answers, one cycle before the write completes), in either bank, in any
store state, and also during a check, a pending swap or the drain. An injection is not a
shadow write: it does not unseal the shadow and is never refused for a locked shadow. It is
the in-system test of the triplication and the tests' model of an upset. It is refused with
PSLVERR, with no effect, for:

- copy 3,
- a word address that is not an image word (0x3E4 to 0x3FF),
- a bit that the word does not hold: above 19 in a node word that is not a tree's root
  (node n with n mod 31 not 0), above 20 in a root node word, above 17 in a working point,
  above 11 in a leaf,
- a state code above 6, or a bit above the item's width in the table above.

Reads and writes of the scrub registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write to MODEL_SCRUB, MODEL_SCRUB_COUNT or MODEL_INJECT takes effect in the cycle the
store answers, one cycle before ``pready_o`` is high. A MODEL_SCRUB write loads its bit 0
into the three copies of the scrub enable (the write data wins over the state's next value),
so the pointer moves from the cycle after with the new enable. A read of MODEL_SCRUB,
MODEL_SCRUB_COUNT or MODEL_SCRUB_LAST samples the register two cycles before the read
completes, the cycle before the store answers. The word a MODEL_SCRUB read returns, with the
enable read as 1, is visited in the cycle the read completes.

Swap guard
~~~~~~~~~~

A store takes an arm from the swap unit only when its own voted sealed bit is set and its
voted pending bit is clear in the arm cycle, whatever the swap unit decided. The swap unit
decides from the same voted bits, so in the absence of upsets the guard never refuses an
arm. A pending swap fires on the crossing tag that the pipeline carries into the engines.

Outcomes where requests meet
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - shadow-bank write during a check, a pending swap or the drain
     - refused with PSLVERR, the bank is unchanged and stays sealed
   * - MODEL_CHECK while a check runs or a swap is pending
     - refused with PSLVERR
   * - MODEL_SWAP naming a store whose shadow is unsealed or that has a swap pending, or for
       X at or above ORBIT_LEN
     - refused with PSLVERR, no store is armed, even a named store that was ready
   * - joint MODEL_SWAP while one named store runs a check, or after a shadow write to it
       since its seal
     - refused with PSLVERR, no store is armed
   * - MODEL_SWAP accepted in the cycle that crossing X enters the engines, so taking
       effect in the cycle after
     - every named store fires the next time crossing X enters, an orbit later
   * - MODEL_SWAP taking effect in the cycle that crossing X enters the engines
     - every named store fires for that crossing
   * - MODEL_SWAP naming one store while the other has a swap pending
     - accepted when the named store is ready, and the two swaps fire independently
   * - MODEL_SWAP naming a store in its drain
     - refused with PSLVERR, because a fired swap unseals its store and a check (2,026
       cycles) cannot pass before the drain (17 cycles) ends
   * - cancel after the swap fired, or with nothing pending
     - refused with PSLVERR
   * - cancel naming both stores while only one has a swap pending
     - refused with PSLVERR, the pending swap stays
   * - cancel accepted in the cycle a named store's swap fires
     - the swaps fire and the cancel is refused, also for a named store that does not fire
       in that cycle
   * - cancel taking effect in the cycle a named store's swap would fire
     - the swap is cancelled and does not fire
   * - check or shadow write of a store whose swap is pending
     - refused with PSLVERR, as for each store alone
   * - shadow write landing on a word in the cycle the scrubber visits it
     - the write data loads all three copies, no event is counted
   * - injection taking effect in the cycle its word is visited
     - the copies load their majority, then the named copy its complement, so one copy
       differs until the next visit. An event is counted if the copies differed before
   * - injection into a sealed shadow, during a check, a pending swap or the drain
     - accepted, the shadow stays sealed, the check and the swap go on
   * - state injection taking effect in the cycle a swap fires, or around an accepted swap
       or cancel
     - the swap fires, arms or is cancelled by the voted state, the copy is corrected in the
       next cycle and one event is counted
   * - word event and state event in one cycle
     - the count steps by 2, MODEL_SCRUB_LAST records the word with bit 31 set
   * - MODEL_SCRUB_COUNT write in the cycle events are counted
     - the events count after the clear
   * - MODEL_SCRUB_LAST read in the cycle an event is recorded
     - the read returns the record before the event, and the event is recorded after the
       clear of bits 31 and 30
   * - arm from the swap unit while the store's voted sealed bit is clear or its voted
       pending bit set
     - ignored by that store
   * - PU_EDGE or PU_OFFSET write while the pileup holding register is full
     - waits with ``pready_o`` low until the entry is applied, then takes effect in the
       next cycle
   * - PU_EDGE or PU_OFFSET write and a re-timing flush in the same cycle
     - the write belongs to re-timed crossing 0, as under pileup writes
   * - CALIB_FACTOR and PU_OFFSET writes in traffic at the same time
     - independent, each through its own holding register
   * - PU_TOWER_THR or PU_RING_MASK write completing in cycle P(C)
     - crossing C uses the old value, crossing C+1 the new one
   * - PU_TOWER_THR write with bits 9:0 zero
     - refused with PSLVERR, the threshold is unchanged
   * - read of PU_EDGE or PU_OFFSET whose write waits in the holding register
     - returns the value from before the write, and the read does not wait
   * - counter increment in the cycle of its clear
     - the increment counts after the clear, so the counter reads 1
   * - LANE_ERR_COUNT read around the count of a frame whose word-8 slot is cycle x
     - a read completing in x+6 returns the count before the frame, one completing in x+7
       includes it
   * - MODEL_STATUS, MODEL1_STATUS or STATUS read around a swap that fires in cycle F
     - a read completing in F+2 or earlier returns the state before the fire, one completing
       in F+3 or later shows the fire
   * - STATUS bit written 1 in the cycle its event occurs
     - the event wins and the bit stays set
   * - CALIB_FACTOR or BIN_EDGE write taking effect in cycle t while crossing C is current
     - held, then applied at the end of cycle T(C)+R. Crossings up to C use the old table,
       crossings from C+1 on the new one
   * - second CALIB_FACTOR or BIN_EDGE write while the first waits in the holding register
     - ``pready_o`` stays low until the first entry is applied. The second write takes effect
       in the cycle after, T(C)+R+1, completes in T(C)+R+2, and its crossing follows from the
       cycle it takes effect in
   * - CALIB_FACTOR or BIN_EDGE write taking effect in the cycle of a resync
     - the resync does not touch the holding entry, so the usual rule holds. If the next
       marker re-times, the entry is applied at the flush if it is still waiting
   * - CALIB_FACTOR or BIN_EDGE write taking effect in the flush cycle F
     - belongs to re-timed crossing 0, applied at the end of cycle T'(0)+R, used from
       re-timed crossing 1 on. An entry that took effect before F is applied at the end of F
       and used from re-timed crossing 0 on
   * - datapath register write taking effect in cycle P(N)-1
     - used by crossing N and every later one
   * - datapath register write taking effect in cycle P(N)
     - not used by crossing N, used from crossing N+1 on
   * - datapath register written twice before P(N)
     - crossing N uses the later value
   * - ORBIT_LEN or ALIGN_DEPTH written while timing runs
     - held, read back as written, and used only at the next establishment of timing
   * - resync while a swap is pending
     - the swap stays pending and fires for the first crossing with tag X that enters the
       engines, counted from the re-timed counters if a re-timing happens
   * - swap named for the crossing in which a resync arrives
     - the same rule: if a re-timing flushes that crossing before it reaches the engines, the
       swap fires the next time a crossing with that tag enters. A crossing whose first
       candidate would enter the engines in the flush cycle is flushed, so it does not fire
       the swap. The stores of a joint swap still fire together
   * - OBJ_SPLIT or WP_MASK1 written while crossings are in flight
     - each crossing uses the values in force at its phase 0, so one crossing's objects come
       from one split and one mask
   * - misplaced orbit marker while timing runs and no resync is pending
     - counted and flagged, counters unchanged
   * - orbit marker after resync that agrees with the running timing, no timing register
       changed
     - nothing moves, no flush
   * - test enable while a playback slot is armed or playing
     - ignored, STATUS bit 11 set, the running playback goes on unchanged
   * - test enable in the cycle before P(0)
     - playback starts at that crossing 0, because its P(0) is later than the command
   * - MON_ARM naming a slot that is not idle, or an input slot in playback mode
     - refused with PSLVERR, no slot is armed
   * - slot window access while its slot is armed, capturing or playing
     - refused with PSLVERR, nothing changes
   * - slot window access in progress when a test enable arms its slot
     - the access ends with PSLVERR and changes nothing, the playback goes on
   * - re-timing flush during a capture or playback, or while a slot is armed
     - the slot ends with the count reached (0 for an armed slot), done set, STATUS bit 9
       or 10 set
   * - MON_STOP in the cycle a capture or playback ends by itself
     - the slot ends once, with the full count
   * - MON_STOP acting in the cycle after a test enable that arms its slot
     - a test enable in cycle t arms its slots at the end of cycle t+1. A slot window access
       that takes effect in t+1 is refused, and a MON_STOP that acts in t+1 or earlier finds
       the slots idle and does not end them
   * - two playback slots on one lane
     - the lower-numbered slot is played
   * - spy and playback on the same lane
     - the spy slot records the live link, the playback slot replaces its frames after the
       aligner
   * - two fast commands
     - one command per cycle by construction of the port

Register map
------------

All registers are 32 bits at word-aligned byte addresses. An access with ``paddr_i`` bits
1:0 not zero, an access to an unmapped address,
a write to a read-only register, a refused value, a write with ``pstrb_i`` other than 0xF,
or a refusal by a unit returns PSLVERR and changes nothing. Refusals of a value look only at
the register's fields, and bits outside the fields are ignored on write and read as zero. Reads of write-only registers
return zero. Registers of the register file itself answer without wait states, and a read
of one returns the value it holds in the transfer's setup cycle, the cycle before
``pready_o`` is high. Accesses to
the calibration, pileup, counter, model and monitor windows insert wait states until the unit answers,
and one more, because the register file registers the unit's answer before it drives
``pready_o``, ``pslverr_o`` and ``prdata_o``. A window access takes effect in the cycle its unit
answers, one cycle before ``pready_o`` is high. The model window covers 0x4000 to 0x7FFF and
0xA000 to 0xBFFF, and MODEL_SWAP and MODEL_CANCEL answer with the wait states of the model
window. The model window registers every request before a store or the swap and cancel
register sees it, so each of its accesses has one wait state more than its unit's answer
needs. A shadow-bank word write completes with three wait states and a read with eight.

A misaligned access and a write with ``pstrb_i`` other than 0xF are refused without wait
states, also inside a window. An access to an unmapped address from 0x1000 up is refused
with two wait states, or three in the model window. One to an unmapped address below 0x1000
is refused without wait states.

The counter and monitor windows answer as follows, counted from the transfer's setup cycle s.

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - Access
     - Completes
     - Value and effect
   * - LANE_ERR_COUNT read
     - s+3
     - the counter as it stood in s+1, two cycles before the read completes
   * - LANE_ERR_COUNT write
     - s+3
     - refused with PSLVERR
   * - MON_MODE to MON_SLOT_STATUS, read or write
     - s+3
     - a read returns the register as it stood in s+1. A MON_ARM or MON_STOP write takes
       effect in s+2, and a MON_MODE, MON_WINDOW or MON_LANE write is held from s+2 on
   * - MON_DATA or MON_FLAGS, read or write
     - s+4
     - a read returns the slot word as it stood in s+1, and a write lands in the slot at the
       end of s+2
   * - MON_DATA or MON_FLAGS, slot not idle in s+1
     - s+3
     - refused with PSLVERR

The C header ``sw/mzg_regs.h`` holds the same map for software.

.. list-table::
   :header-rows: 1
   :widths: 10 24 8 12 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4D5A4742
     - block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010004
     - 31:16 major and 15:0 minor release number, 0x00010004 is release 1.4
   * - 0x008
     - LATENCY
     - RO
     - 51, 67
     - 7:0 L, 15:8 D for the ALIGN_DEPTH in force
   * - 0x010
     - ORBIT_LEN
     - RW
     - 3564
     - 11:0 crossings per orbit, 0 refused, timing register
   * - 0x014
     - ALIGN_DEPTH
     - RW
     - 8
     - 3:0 largest lane skew, above 8 refused, timing register
   * - 0x018
     - TIMING_STATUS
     - RO
     - 0x0DEC0080
     - 0 running, 1 armed by resync, 7:4 ALIGN_DEPTH in force, 27:16 ORBIT_LEN in force
   * - 0x01C
     - CROSSING
     - RO
     - 0
     - 11:0 crossing number, 19:16 phase
   * - 0x020
     - ORBIT_COUNT
     - RO
     - 0
     - orbits since timing was established
   * - 0x030
     - LANE_MASK0
     - RW
     - 0
     - lanes 31 to 0, 1 masks the lane
   * - 0x034
     - LANE_MASK1
     - RW
     - 0
     - 15:0 lanes 47 to 32
   * - 0x038
     - LANE_LOCK0
     - RO
     - 0
     - lanes 31 to 0 locked. A lane's bit is set from cycle x+4, where x is the word-8 slot
       of the frame that locks it. It is cleared from x+2 after the word-8 slot x of a frame
       that loses lock or is masked, also when a flush then drops that frame, from P(N+1)+1
       after a resync in crossing N, and from F+1 at a re-timing
   * - 0x03C
     - LANE_LOCK1
     - RO
     - 0
     - 15:0 lanes 47 to 32 locked, timed as LANE_LOCK0
   * - 0x040
     - LANE_SKEW_ERR0
     - RO
     - 0
     - lanes 31 to 0 whose marker frame came at a skew above ALIGN_DEPTH
   * - 0x044
     - LANE_SKEW_ERR1
     - RO
     - 0
     - 15:0 lanes 47 to 32
   * - 0x050 to 0x064
     - LANE_SKEW0 to 5
     - RO
     - 0
     - skew of lane 8w+i in bits 4i+3:4i of word w, as recorded when the lane last locked.
       It is kept while the lane is unlocked and is 0 until the lane first locks after reset
   * - 0x070
     - SEED_THR
     - RW
     - 1
     - 11:0 seed threshold in calibrated counts, 0 acts as 1
   * - 0x074
     - NOISE_THR
     - RW
     - 0
     - 11:0 tower threshold for total ET and missing ET
   * - 0x078
     - HT_THR
     - RW
     - 0
     - 11:0 tower threshold for HT
   * - 0x07C
     - WP_SEL
     - RW
     - 0
     - 1:0 ensemble-0 working point of list 0
   * - 0x080
     - STATUS
     - RW1C
     - 0
     - sticky: 0 tag error, 1 misplaced marker, 2 bad frame, 3 lane lock lost, 4 cluster
       overflow, 5 list 0 overflow, 6 skew error, 7 ensemble-0 seal check failed, 8
       ensemble-0 swap fired, 9 capture ended, 10 playback ended, 11 test enable ignored,
       12 ensemble-1 seal check failed, 13 ensemble-1 swap fired, 14 list 1 overflow (also
       while S is 0, when list 1 holds a candidate that the frame does not show), 15 jet
       overflow (a crossing counted more than seven jets), 16 ensemble-0 model corrected, 17
       ensemble-1 model corrected (a correction event of that store). Crossing N sets bit 2
       when its lane 1 word 6 bit 1 is set and bit 4 when one of bits 5:2 is set, in cycle
       T(N)+49 like bits 5, 14 and 15. A crossing that a flush drops before cycle T(N)+49
       sets none of bits 2, 4, 5, 14 and 15
   * - 0x084
     - IRQ_ENABLE
     - RW
     - 0
     - 17:0 enables for the STATUS bits
   * - 0x088
     - TAG_ERR_COUNT
     - RO
     - 0
     - 15:0 tag errors, saturating
   * - 0x08C
     - MISPLACED_MARKER_COUNT
     - RO
     - 0
     - 15:0 misplaced orbit markers, saturating
   * - 0x090
     - COUNTER_CLEAR
     - WO
     - 
     - 0 lane error counters, 1 tag and marker counts, 2 rate counters
   * - 0x0A0 to 0x0AC
     - RATE_COUNT0 to 3
     - RO
     - 0
     - candidates passing ensemble-0 working point k in the last full orbit, 32-bit
       saturating
   * - 0x0B0 to 0x0BC
     - RATE_COUNT4 to 7
     - RO
     - 0
     - candidates passing ensemble-1 working point k (RATE_COUNT4+k) in the last full orbit,
       32-bit saturating
   * - 0x0C0
     - WP_MASK1
     - RW
     - 0
     - 3:0 ensemble-1 working points that admit a candidate to list 1
   * - 0x0C4
     - OBJ_SPLIT
     - RW
     - 0
     - 3:0 split S, object slots of list 1, above 12 refused
   * - 0x0C8
     - JET_SEED_THR
     - RW
     - 1
     - 11:0 jet seed threshold in calibrated counts, 0 refused
   * - 0x0CC
     - JET_PU_EN
     - RW
     - 0
     - 0 pileup subtraction of the jet ET
   * - 0x0D0
     - JET_HT_THR
     - RW
     - 0
     - 15:0 jet ET threshold for jet HT
   * - 0x0D4
     - PU_TOWER_THR
     - RW
     - 1
     - 9:0 raw-ET threshold of a tower counted in the pileup estimate, 0 refused
   * - 0x0D8
     - PU_RING_MASK
     - RW
     - 0x00FFFFFF
     - 23:0 eta rings counted in the pileup estimate (bit r for ring r)
   * - 0x1000 + 4*(16r+b)
     - CALIB_FACTOR
     - RW
     - 512
     - 11:0 u3.9 factor of eta ring r (0 to 23), bin b (0 to 15)
   * - 0x1800 + 4*i
     - BIN_EDGE
     - RW
     - 64*(i+1)
     - 9:0 edge i (0 to 14)
   * - 0x2000 + 4*(8l+c)
     - LANE_ERR_COUNT
     - RO
     - 0
     - 15:0 frames of lane l in class c (0 lost, 1 slipped, 2 stale, 3 repeated, 4
       corrupted), saturating
   * - 0x3000 + 4*i
     - PU_EDGE
     - RW
     - 96*(i+1)
     - 9:0 pileup bin edge i (0 to 6)
   * - 0x3020
     - PU_LAST
     - RO
     - 0
     - 9:0 estimate N, 14:12 bin, 27:16 crossing number of the latest crossing binned
   * - 0x3400 + 4*(8r+b)
     - PU_OFFSET
     - RW
     - 0
     - 7:0 offset of eta ring r (0 to 23) for pileup bin b (0 to 7), in calibrated counts
   * - 0x4000 + 4*(31t+n)
     - MODEL_NODE
     - RW
     - 0
     - ensemble-0 shadow bank node n of tree t: 15:0 threshold, 19:16 feature index, 20
       class bit of tree t (root node n = 0 only)
   * - 0x4F80 + 4*k
     - MODEL_WP
     - RW
     - 0
     - ensemble-0 shadow bank working point k: 16:0 signed, 17 score select
   * - 0x5000 + 4*(32t+l)
     - MODEL_LEAF
     - RW
     - 0
     - ensemble-0 shadow bank leaf l of tree t: 11:0 signed
   * - 0x6000
     - MODEL_STATUS
     - RO
     - 0
     - 0 active bank, 1 active bank valid, 2 shadow sealed, 3 check busy, 4 last check
       passed, 5 last check failed (4 and 5 cleared when a check starts), 6 swap pending, 7
       shadow write-locked (a check, a pending swap or the drain), 27:16 the last target
       named, also when no swap is pending
   * - 0x6004
     - MODEL_EXPECTED_CRC
     - RW
     - 0
     - CRC-32 the host expects
   * - 0x6008
     - MODEL_CHECK
     - WO
     - 
     - any write starts a check
   * - 0x600C
     - MODEL_COMPUTED_CRC
     - RO
     - 0
     - CRC-32 of the last check
   * - 0x6010
     - MODEL_SWAP
     - WO
     - 
     - 11:0 target crossing X, 16 names ensemble 0, 17 names ensemble 1 (0 in both names
       ensemble 0), 31 cancel instead of swap
   * - 0x6014
     - MODEL_CANCEL
     - WO
     - 
     - cancel of the pending swaps of the stores named in 17:16 (0 names ensemble 0), as a
       MODEL_SWAP write with bit 31 set
   * - 0x6020
     - MODEL_SCRUB
     - RW
     - 0x00000001
     - 0 scrub enable (written to all three copies), 26:16 pointer word address and 27
       pointer bank (read only, the voted pointer, ignored on write)
   * - 0x6024
     - MODEL_SCRUB_COUNT
     - RW
     - 0
     - 15:0 correction events, saturating, any write clears
   * - 0x6028
     - MODEL_SCRUB_LAST
     - RO
     - 0
     - last correction event: 10:0 word address or state code, 11 bank (0 for a state
       event), 12 state event, 18:16
       copies that differed (bit 16+c for copy c), 30 an event since the last read, 31 more
       than one event since the last read. A read clears bits 31 and 30
   * - 0x602C
     - MODEL_INJECT
     - WO
     - 
     - 10:0 word address or state code, 11 bank, 20:16 bit, 25:24 copy (3 refused), 31
       state code instead of word (bit 11 is then ignored)
   * - 0x7000
     - MODEL1_STATUS
     - RO
     - 0
     - as MODEL_STATUS, for the ensemble-1 store
   * - 0x7004
     - MODEL1_EXPECTED_CRC
     - RW
     - 0
     - CRC-32 the host expects for the ensemble-1 shadow bank
   * - 0x7008
     - MODEL1_CHECK
     - WO
     - 
     - any write starts a check of the ensemble-1 shadow bank
   * - 0x700C
     - MODEL1_COMPUTED_CRC
     - RO
     - 0
     - CRC-32 of the last ensemble-1 check
   * - 0x7020 to 0x702C
     - MODEL1_SCRUB, MODEL1_SCRUB_COUNT, MODEL1_SCRUB_LAST, MODEL1_INJECT
     - as MODEL_*
     - as MODEL_*
     - as MODEL_SCRUB to MODEL_INJECT, for the ensemble-1 store
   * - 0x8000
     - MON_MODE
     - RW
     - 0
     - 7:0 input slot s in playback mode when bit s is set, a change for a slot that is not
       idle refused
   * - 0x8004
     - MON_ARM
     - RW
     - 0
     - 11:0 crossing A, 26:16 slots to arm (bit 16+s for slot s). A write arms, a read
       returns the last accepted value
   * - 0x8008
     - MON_STOP
     - WO
     - 
     - 10:0 slots to stop: each named slot that is armed, capturing or playing ends now
   * - 0x800C
     - MON_WINDOW
     - RW
     - 0
     - 3:0 slot in the slot window, above 10 refused
   * - 0x8020 + 4*s
     - MON_LANE
     - RW
     - s
     - 5:0 lane of input slot s (0 to 7), above 47 refused, refused while the slot is not
       idle
   * - 0x8040 + 4*s
     - MON_SLOT_STATUS
     - RO
     - 0
     - slot s (0 to 10): 1:0 state (0 idle, 1 armed, 2 capturing, 3 playing), 2 done (the
       last capture or playback ended, cleared when the slot is armed again), 26:16 count
       (words written by a capture, crossings played by a playback)
   * - 0xA000 + 4*(31t+n)
     - MODEL1_NODE
     - RW
     - 0
     - ensemble-1 shadow bank node n of tree t, fields as MODEL_NODE
   * - 0xAF80 + 4*k
     - MODEL1_WP
     - RW
     - 0
     - ensemble-1 shadow bank working point k, fields as MODEL_WP
   * - 0xB000 + 4*(32t+l)
     - MODEL1_LEAF
     - RW
     - 0
     - ensemble-1 shadow bank leaf l of tree t, fields as MODEL_LEAF
   * - 0xC000 + 8*a
     - MON_DATA
     - RW
     - undefined
     - data of word a (0 to 1151) of the slot named in MON_WINDOW
   * - 0xC004 + 8*a
     - MON_FLAGS
     - RW
     - undefined
     - word a of that slot: 0 valid, 1 sof

Rate counters count candidates with a seed that pass each working point as they leave the
engines, four for each ensemble. At the first candidate of crossing 0 the counts of the previous orbit are latched
into RATE_COUNT and the counting restarts. The first value after reset or a clear covers a
partial orbit. COUNTER_CLEAR bit 2 clears both the running and the latched counts of all
eight.

Timing registers and thresholds in use
--------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Value used
   * - ORBIT_LEN, ALIGN_DEPTH
     - the value held when timing is established or re-timed, for the whole of that timing
   * - LANE_MASK0, LANE_MASK1, SEED_THR, NOISE_THR, HT_THR, WP_SEL, WP_MASK1, OBJ_SPLIT,
       JET_SEED_THR, JET_PU_EN, JET_HT_THR
     - for crossing N, the last value written by a write taking effect in a cycle t < P(N)
   * - CALIB_FACTOR, BIN_EDGE
     - for crossing N, the last value written by a write taking effect in a cycle t < P(N),
       applied through the holding entry described under calibration writes

Monitoring block
----------------

The monitoring block holds eleven slots of 1,152 words, enough for 128 crossings of nine
words. Slots 0 to 7 are input slots. Each is tied to one link lane chosen in MON_LANE, and
is either a spy slot, which records what the lane sent, or a playback slot, which replaces
the lane's frames after the aligner (MON_MODE). Slots 8, 9 and 10 spy on output lanes 0, 1 and 2.
A slot word holds 34 bits: ``valid``, ``sof`` and the 32-bit data word. The per-lane error
counters and the rate counters are described with their registers and belong to the same
block.

Each slot is in one of four states, shown in MON_SLOT_STATUS: idle, armed (a capture waits
for its crossing, or a playback waits for crossing 0), capturing and playing. An armed slot
turns capturing at P(A), with A the crossing written to MON_ARM, and playing at P(0) of its
first played crossing. MON_SLOT_STATUS shows the new state from the cycle after. Only an idle
slot can be read or written by the host, so the host, a capture and a playback never use a
slot in the same cycle. When a capture or playback ends for any reason, the slot returns to
idle, its done bit is set, and its count shows how far it got.

Spy
~~~

The host writes MON_ARM with a crossing number A and a set of slots. The request is refused
with PSLVERR when A is at or above the ORBIT_LEN in force, the set is empty, a named slot is
not idle, or a named input slot is in playback mode. Otherwise the named slots become armed
together, and capture begins at the first P(A) after the cycle in which the write took
effect, which can be up to an orbit later. A slot armed before timing is established waits for the
first crossing A of the established timing.

An input slot records the link port of its lane (``link_valid_i``, ``link_sof_i`` and
``link_data_i``) exactly as the lane sent it, in 1,152 consecutive cycles S to S+1151, at
addresses 0 to 1151. The start S is chosen as follows, with A_d the ALIGN_DEPTH in force:

#. the first cycle from P(A) to P(A)+A_d, both included, in which the lane has ``valid`` and
   ``sof`` high,
#. if there is none, P(A) plus the lane's LANE_SKEW (the skew recorded when the lane last
   locked, 0 if it never locked since reset) as it stands in cycle P(A)+A_d. This start can
   lie beyond P(A)+A_d when LANE_SKEW is above the ALIGN_DEPTH now in force.

So address 9n+j holds word j of crossing A+n for as long as the lane keeps its skew. A lost,
slipped, repeated or dead frame is recorded as it came, including cycles with ``valid`` low.
The lane is recorded whether or not it is masked or locked.

An output slot records its output lane (``out_valid_o``, ``out_sof_o`` and ``out_data_o``)
in the 1,152 cycles from P(A)+D, with D the anchor for the ALIGN_DEPTH in force at P(A).
Address 9n+j then holds word j of output crossing A+n on that lane, and input and output
slots armed together hold the same crossings.

A capture ends after 1,152 words with a count of 1152. MON_STOP, a re-timing flush or a
reset end it early. The count is then the number of words written, and addresses from the
count up keep their earlier contents. An armed slot whose crossing has not come yet is ended
by MON_STOP or a flush with a count of 0. The end of a capture sets STATUS bit 9.

The word that a lane sent in cycle x is written in cycle x+2+A_d by an input slot and in
cycle x+2 by an output slot. MON_STOP acts in the cycle in which its write takes effect (the
cycle before PREADY is high), and a re-timing acts in the first cycle of the new timing (the
cycle after its orbit marker). A word written in the cycle that a capture is ended counts.

Playback
~~~~~~~~

An input slot in playback mode holds 128 frames, written by the host or left by an earlier
capture. A test-enable command on the fast-command port in cycle t makes every idle input
slot in playback mode armed. Playback then covers the 128 consecutive crossings that begin
with the first crossing 0 whose P(0) is later than t, and runs across orbit ends when
ORBIT_LEN is below 128. Played crossing k (0 to 127) uses, for the slot's lane:

- addresses 9k to 9k+7 as tower words 0 to 7, in place of the words the aligner holds for
  the lane, at the aligner's release slots,
- a verdict that is good exactly when the stored words at addresses 9k to 9k+8 all have
  ``valid`` set and the word at address 9k has ``sof`` set. The data of address 9k+8 is not
  used and no CRC is checked.

For a played crossing the played frame replaces the live frame of that lane everywhere after
the aligner. A played lane counts as locked for the crossing flags, so lane 1 word 6 bit 0
ignores it, and bit 1 is set when its played verdict is bad. A bad played frame is zeroed at
the gate like a bad live frame. The lane mask still applies, so a masked lane stays zeroed.
The live link keeps its own receiver classes, counters, lock and skew as usual, whatever is
played. When two playback slots name the same lane, the lower-numbered slot is played.

Playback ends after crossing 127 with a count of 128. MON_STOP, a re-timing flush or a reset
end it early, and the count is the number of played crossings whose word 8 had left the
aligner, one leaving in the flush cycle included. A playback that is armed and not yet
started is ended by MON_STOP or a flush with a count of 0. The end of a playback sets STATUS
bit 10.

MON_STOP never cuts a played crossing, so that no crossing mixes played and live words. It
lets the crossing finish that has a word leaving the aligner three cycles after the write
takes effect, and no later crossing is played. The slot ends in the cycle that word 8 of that
crossing leaves the aligner, and the count includes it. A slot whose first played word would
leave the aligner later than that ends at once with a count of 0. A re-timing flush ends a
playback at once, because the aligner drops the crossings in flight. When two playback slots
name the same lane, the higher-numbered one runs and counts as usual but is not seen.

A test-enable command while any slot in playback mode is armed or playing is ignored and
sets STATUS bit 11. A test-enable command with no idle playback slot, or before timing is
established, does nothing and sets no bit.

Host access to the slots
~~~~~~~~~~~~~~~~~~~~~~~~

MON_WINDOW selects the slot seen in the slot window. Word a (0 to 1151) of that slot is at
byte offset 0xC000 + 8a (data) and 0xC004 + 8a (bit 0 ``valid``, bit 1 ``sof``). A write to
one half keeps the other half of the word. Window accesses insert wait states. An access to
a slot that is not idle, or that leaves idle before the access takes effect, returns PSLVERR
and changes nothing. After a reset the slot contents are undefined, and until the
synchronized reset is released no access is accepted (PREADY is low).

