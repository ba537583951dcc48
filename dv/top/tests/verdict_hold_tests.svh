// ACQUISITION BY A MARKER FRAME IN THE WORD-8 SLOT OF A SLIPPED FRAME
// At ALIGN_DEPTH 8 a frame starting in P(0) has its word-8 slot in P(0)+8, where a lane at skew
// 8 starts its marker frame, so both frames latch crossing 0. The first is slipped and the
// second acquires lock and is used. Besides the comparison with the model, the tests check the
// flags, status bytes, total ET, HT, pileup estimate, bin and jet count of the crossings they
// name against the planned towers of the lanes the rules keep. Calibration, thresholds and
// pileup registers stay at their reset values.

localparam int ACQ_DEPTH = 8;

// OUTPUT RECORD
// Words of every output frame by the cycle of its word 0. Cycle c has its rising edge at time
// 5 + 2c.
bit        acq_record = 1'b0;
longint    acq_start = -100;
bit [31:0] acq_sums[longint];       // lane 0 word 6
bit [31:0] acq_flags[longint];      // lane 1 word 6
bit [31:0] acq_jets[longint];       // lane 2 word 7
bit [23:0] acq_status[longint];     // status bytes of lanes 2, 1 and 0

always @(posedge clk) begin
  longint c;
  if (acq_record && rst_n === 1'b1 && $time >= 5) begin
    c = longint'(($time - 5) / 2);
    if (out_valid[1] === 1'b1 && out_sof[1] === 1'b1) acq_start = c;
    if (out_valid[1] === 1'b1 && c == acq_start + 6) begin
      acq_sums[acq_start] = out_data[0];
      acq_flags[acq_start] = out_data[1];
    end
    if (out_valid[2] === 1'b1 && c == acq_start + 7) acq_jets[acq_start] = out_data[2];
    if (out_valid[1] === 1'b1 && c == acq_start + 8)
      acq_status[acq_start] = {out_data[2][7:0], out_data[1][7:0], out_data[0][7:0]};
  end
end

// EXPECTED FRAMES
bit [1:0]  acq_due_flags[longint];
bit [47:0] acq_due_used[longint];
int        acq_due_tag[longint];
string     acq_due_what[longint];
int        acq_frames_checked;

// Lane 1 word 6 bits 1:0 and the lanes used for crossing k of the sources' timeline
function automatic void acq_expect(longint k, bit [1:0] flags, bit [47:0] used, string what);
  longint start;
  start = sources.p0 + 9 * k + longint'(ACQ_DEPTH + SPEC_D_OFFSET);
  acq_due_flags[start] = flags;
  acq_due_used[start] = used;
  acq_due_tag[start] = sources.tag_of(k);
  acq_due_what[start] = $sformatf("%s, crossing %0d (tag %0d)", what, k, sources.tag_of(k));
endfunction

// Calibrated ET of a lane's towers for a tag, and how many have a raw ET of 1 or more
function automatic void acq_lane_towers(int tag, int lane, output int et, output int towers);
  et = 0;
  towers = 0;
  for (int half = 0; half < 2; half++)
    for (int j = 0; j < 8; j++) begin
      int raw;
      raw = int'(sources.planned[tag][2 * (lane % 12) + half][8 * (lane / 12) + j][9:0]);
      et += (raw == 1023) ? 4095 : raw;
      if (raw > 0) towers++;
    end
endfunction

function automatic void acq_check_frames();
  foreach (acq_due_flags[start]) begin
    int    total;
    int    towers;
    int    bin;
    bit [1:0] flags;
    string what;
    what = acq_due_what[start];
    flags = acq_due_flags[start];
    if (!acq_flags.exists(start) || !acq_jets.exists(start) || !acq_status.exists(start)) begin
      fail($sformatf("%s: no output frame at cycle %0d", what, start), 1);
      continue;
    end
    total = 0;
    towers = 0;
    for (int l = 0; l < REF_LANES; l++) begin
      int et;
      int count;
      if (!acq_due_used[start][l]) continue;
      acq_lane_towers(acq_due_tag[start], l, et, count);
      total += et;
      towers += count;
    end
    if (total > 65535) total = 65535;
    bin = 0;
    for (int i = 0; i < 7; i++) if (96 * (i + 1) <= towers) bin++;

    check(acq_flags[start][1:0] == flags,
          $sformatf("%s: lane 1 word 6 is %08h, bits 1:0 expected %02b", what, acq_flags[start], flags));
    check(acq_status[start][1:0] == flags && acq_status[start][9:8] == flags && acq_status[start][17:16] == flags,
          $sformatf("%s: status bytes %06h, expected bits 1:0 %02b on every lane", what, acq_status[start], flags));
    check(acq_sums[start][15:0] == 16'(total),
          $sformatf("%s: total ET %0d, expected %0d from the lanes whose towers are used", what,
                    acq_sums[start][15:0], total));
    check(acq_sums[start][31:16] == 16'(total),
          $sformatf("%s: HT %0d, expected %0d", what, acq_sums[start][31:16], total));
    check(acq_flags[start][31:22] == 10'(towers) && acq_flags[start][12:10] == 3'(bin),
          $sformatf("%s: pileup estimate %0d and bin %0d, expected %0d and %0d", what, acq_flags[start][31:22],
                    acq_flags[start][12:10], towers, bin));
    check((acq_jets[start][20:16] != 5'd0) == (towers != 0),
          $sformatf("%s: jet count %0d with %0d towers used", what, acq_jets[start][20:16], towers));
    acq_frames_checked++;
  end
  acq_due_flags.delete();
  acq_due_used.delete();
  acq_due_tag.delete();
  acq_due_what.delete();
endfunction

task automatic acq_expect_skews(int skews[REF_LANES], string what);
  for (int w = 0; w < 6; w++) begin
    bit [31:0] value;
    for (int i = 0; i < 8; i++) value[4 * i +: 4] = 4'(skews[8 * w + i]);
    apb_expect(A_LANE_SKEW0 + 4 * w, value, 32'hFFFF_FFFF, what);
  end
endtask

task automatic acq_end_checks(int skews[REF_LANES], string what);
  acq_check_frames();
  check(acq_frames_checked > 0, $sformatf("%s: %0d frames checked", what, acq_frames_checked));
  $display("%s: %0d frames checked", what, acq_frames_checked);
  apb_expect(A_STATUS, 32'h0, 32'h0000_004E, {what, ": no marker, frame, lock or skew error"});
  expect_lanes_locked({48{1'b1}}, {what, ": every lane locked at the end"});
  acq_expect_skews(skews, {what, ": LANE_SKEW"});
  common_end_checks();
  drain_outputs();
  acq_record = 0;
endtask

// A LATE FRAME BEFORE THE MARKER FRAME, AFTER A RESYNC
// ORBIT_LEN 7, every lane at skew 8 and locked. Trial i resyncs in phase i of crossing 2 of its
// orbit, which unlocks every lane from crossing 3. Every lane sends its crossing-6 frame one
// word late, in P(0) to P(0)+8 of the next orbit, and the marker frame on time from P(0)+8.
localparam int ACQ_LATE_LEN = 7;
localparam int ACQ_LATE_TRIALS = 9;

task automatic test_acquire_after_late();
  int     skews[REF_LANES];
  longint base;
  string  what;
  what = "acquire_after_late";
  for (int l = 0; l < REF_LANES; l++) begin
    sources.skew[l] = 8;
    skews[l] = 8;
  end
  rx_plan_grids(ACQ_LATE_LEN);
  acq_record = 1;
  rx_start(ACQ_LATE_LEN, ACQ_DEPTH);

  // RESYNCS AND FAULTS
  for (int trial = 0; trial < ACQ_LATE_TRIALS; trial++) begin
    base = ACQ_LATE_LEN * (trial + 1);
    schedule_fc(rx_p(base + 2) + trial, 2);
    for (int l = 0; l < REF_LANES; l++) begin
      sources.set_fault(l, base + 6, FAULT_WORD_SLIP);
      sources.set_fault(l, base + 7, FAULT_EARLY_SLIP);
    end
  end

  // EXPECTED FRAMES
  for (int k = 0; k <= ACQ_LATE_LEN; k++) acq_expect(k, 2'b00, {48{1'b1}}, "first orbit");
  for (int trial = 0; trial < ACQ_LATE_TRIALS; trial++) begin
    string name;
    name = $sformatf("resync in phase %0d", trial);
    base = ACQ_LATE_LEN * (trial + 1);
    for (int k = 1; k < 3; k++) acq_expect(base + k, 2'b00, {48{1'b1}}, {name, ", lanes locked"});
    for (int k = 3; k < ACQ_LATE_LEN; k++) acq_expect(base + k, 2'b01, '0, {name, ", lanes unlocked"});
    acq_expect(base + ACQ_LATE_LEN, 2'b00, {48{1'b1}}, {name, ", marker frame after the late frame acquires"});
  end
  base = ACQ_LATE_LEN * (ACQ_LATE_TRIALS + 1);
  for (int k = 1; k < 3; k++) acq_expect(base + k, 2'b00, {48{1'b1}}, "after the last trial");

  // LANE_LOCK cleared from P(3)+1 and set from P(7)+20, four cycles after the marker frame's word 8
  for (int trial = 0; trial < ACQ_LATE_TRIALS; trial++) begin
    string name;
    name = $sformatf("resync in phase %0d", trial);
    base = ACQ_LATE_LEN * (trial + 1);
    edge_plan_clear();
    for (int l = 0; l < REF_LANES; l++) begin
      edge_plan(l, 0, 1'b1);
      edge_plan(l, rx_p(base + 3) + 1, 1'b0);
      edge_plan(l, rx_p(base + ACQ_LATE_LEN) + 20, 1'b1);
    end
    edge_lock_reads(rx_p(base + 3) - 3 + trial % 2, rx_p(base + ACQ_LATE_LEN) + 21, trial % 2, name);
  end

  rx_wait_until(rx_start_of(base + 2) + 10);
  check(edge_lock_checks > 0, $sformatf("%s: %0d LANE_LOCK bits checked", what, edge_lock_checks));
  rx_expect_no_counts(-1, {what, ": slipped frames of unlocked lanes"});
  acq_end_checks(skews, what);
endtask

// A FRAME IN P(0) BEFORE THE FIRST MARKER FRAME OF A TIMING
// ORBIT_LEN 6, every third lane at skew 8 and the others at skews 0 to 7. Trial 0 runs on the
// timing established after reset, and trials 1 to 4 each re-time inside the third orbit after a
// resync in its crossing 2. In each trial a set of lanes at skew 8 sends the frame before the
// marker frame one word late, from P(0). A bad lane sends a corrupted marker frame, stays
// unlocked for the orbit and sends the frame before the next marker frame one word late. Trial
// 3 masks two lanes, one of them late.
localparam int ACQ_FIRST_LEN = 6;
localparam int ACQ_FIRST_TRIALS = 5;

function automatic void acq_first_roles(int trial, output bit [47:0] late, output bit [47:0] bad,
                                        output bit [47:0] mask);
  late = '0;
  bad = '0;
  mask = '0;
  for (int l = 0; l < REF_LANES; l += 3) begin
    case (trial)
      0: late[l] = (l / 3) % 2 == 0;
      1: late[l] = (l / 3) % 2 == 1;
      4: late[l] = l < 24;
      default: late[l] = 1'b1;
    endcase
  end
  case (trial)
    0: bad[21] = 1'b1;
    1: bad[4] = 1'b1;
    2: bad[9] = 1'b1;
    3: begin
      mask[3] = 1'b1;
      mask[10] = 1'b1;
    end
    default: begin
      bad[30] = 1'b1;
      bad[47] = 1'b1;
    end
  endcase
endfunction

// Faults of a trial on the sources' present timeline
function automatic void acq_first_faults(int trial);
  bit [47:0] late;
  bit [47:0] bad;
  bit [47:0] mask;
  acq_first_roles(trial, late, bad, mask);
  for (int l = 0; l < REF_LANES; l++) begin
    if (late[l]) begin
      sources.set_fault(l, -1, FAULT_WORD_SLIP);
      sources.set_fault(l, 0, FAULT_EARLY_SLIP);
    end
    if (bad[l]) begin
      sources.set_fault(l, 0, FAULT_BIT_ERROR);
      sources.set_fault(l, ACQ_FIRST_LEN - 1, FAULT_WORD_SLIP);
      sources.set_fault(l, ACQ_FIRST_LEN, FAULT_EARLY_SLIP);
    end
  end
endfunction

// Frames of the first two orbits and LANE_LOCK after each marker frame
task automatic acq_first_watch(int trial);
  bit [47:0] late;
  bit [47:0] bad;
  bit [47:0] mask;
  string     what;
  acq_first_roles(trial, late, bad, mask);
  what = $sformatf("trial %0d", trial);
  for (int k = 0; k < ACQ_FIRST_LEN; k++)
    acq_expect(k, {1'b0, |(bad & ~mask)}, ~mask & ~bad, {what, ", first orbit"});
  for (int k = ACQ_FIRST_LEN; k < ACQ_FIRST_LEN + 2; k++)
    acq_expect(k, 2'b00, ~mask, {what, ", second orbit"});
  rx_wait_until(rx_p(2) + 4);
  expect_lanes_locked(~mask & ~bad, {what, ": lanes locked by their first marker frame"});
  rx_wait_until(rx_p(ACQ_FIRST_LEN + 2) + 4);
  expect_lanes_locked(~mask, {what, ": bad lanes locked by the next marker frame"});
endtask

task automatic acq_first_retime(int trial);
  bit [47:0] late;
  bit [47:0] bad;
  bit [47:0] mask;
  longint    flush;
  acq_first_roles(trial, late, bad, mask);
  apb_write(A_LANE_MASK0, mask[31:0]);
  apb_write(A_LANE_MASK1, {16'h0, mask[47:32]});
  schedule_fc(rx_p(2 * ACQ_FIRST_LEN + 2) + 2 * trial, 2);
  flush = rx_p(2 * ACQ_FIRST_LEN + 4) + (2 * trial + 1) % 9;

  // the sources move to the new timeline in F-2, so its marker falls in F-1
  wait_for_step();
  while (predictor.cycle < flush - 2) @(predictor_stepped);
  check(predictor.cycle == flush - 2,
        $sformatf("trial %0d: sources switched in cycle %0d, planned %0d", trial, predictor.cycle, flush - 2));
  sources.restart(flush, ACQ_FIRST_LEN);
  acq_first_faults(trial);
  while (predictor.cycle <= flush) @(predictor_stepped);
  check(predictor.flush_time == flush,
        $sformatf("trial %0d: model flushed in cycle %0d, planned %0d", trial, predictor.flush_time, flush));
endtask

task automatic test_acquire_first_frame();
  int    skews[REF_LANES];
  string what;
  what = "acquire_first_frame";
  for (int l = 0; l < REF_LANES; l++) begin
    sources.skew[l] = (l % 3 == 0) ? 8 : l % 8;
    skews[l] = sources.skew[l];
  end
  rx_plan_grids(ACQ_FIRST_LEN);
  acq_record = 1;
  acq_first_faults(0);
  rx_start(ACQ_FIRST_LEN, ACQ_DEPTH);
  acq_first_watch(0);
  for (int trial = 1; trial < ACQ_FIRST_TRIALS; trial++) begin
    acq_first_retime(trial);
    acq_first_watch(trial);
  end
  rx_wait_until(rx_start_of(ACQ_FIRST_LEN + 1) + 10);
  rx_expect_no_counts(-1, {what, ": frames of unlocked lanes"});
  acq_end_checks(skews, what);
endtask

// A LOCKED LANE WHOSE MARKER FRAME COMES EIGHT WORDS LATE
// ORBIT_LEN 8, lane l at skew l%9 and locked. In trial t some lanes at skew 0 send the marker
// frame of orbit 3t+2 eight words late, from P(0)+8, and stay at skew 8. The frame at their
// locked phase is lost, counted and loses lock, and the marker frame acquires lock at skew 8.
// The specification does not say which of the two frames gives the lane's flags for crossing 0.
// The test takes the lane as locked and good, because the frame that acquires lock is used, so
// lane 1 word 6 bits 1:0 are expected clear. STATUS bit 2 is checked against the bit 1 seen in
// the frames, because a crossing sets it when its bit 1 is set.
localparam int ACQ_RELOCK_LEN = 8;
localparam int ACQ_RELOCK_TRIALS = 4;

function automatic bit [47:0] acq_relock_lanes(int trial);
  bit [47:0] lanes;
  lanes = '0;
  case (trial)
    0: lanes[0] = 1'b1;
    1: begin
      lanes[9] = 1'b1;
      lanes[18] = 1'b1;
    end
    2: begin
      lanes[36] = 1'b1;
      lanes[45] = 1'b1;
    end
    default: lanes[27] = 1'b1;
  endcase
  return lanes;
endfunction

function automatic longint acq_relock_base(int trial);
  return longint'(ACQ_RELOCK_LEN * (3 * trial + 2));
endfunction

// STATUS bit 2 from the bit 1 of the frames seen. Crossing N sets it in T(N)+49, two cycles
// before its word 0, and a read with its setup in T(N)+50 or later returns it.
function automatic bit acq_bad_since(longint cleared, longint setup);
  bit value;
  value = 1'b0;
  foreach (acq_flags[start]) if (start - 2 > cleared && start - 1 <= setup) value |= acq_flags[start][1];
  return value;
endfunction

task automatic test_acquire_relock_skew8();
  int          skews[REF_LANES];
  bit [47:0]   relocked;
  longint      base;
  longint      cleared;
  bit          model_bad;
  bit          write[$];
  int unsigned addr[$];
  bit [31:0]   wdata[$];
  longint      setup[$];
  bit [31:0]   rdata[$];
  string       what;
  what = "acquire_relock_skew8";
  for (int l = 0; l < REF_LANES; l++) begin
    sources.skew[l] = l % 9;
    skews[l] = l % 9;
  end
  rx_plan_grids(ACQ_RELOCK_LEN);
  acq_record = 1;
  rx_start(ACQ_RELOCK_LEN, ACQ_DEPTH);
  for (int trial = 0; trial < ACQ_RELOCK_TRIALS; trial++) begin
    bit [47:0] lanes;
    lanes = acq_relock_lanes(trial);
    base = acq_relock_base(trial);
    for (int l = 0; l < REF_LANES; l++)
      if (lanes[l]) for (int i = 0; i < 8; i++) sources.set_fault(l, base, FAULT_WORD_SLIP);
  end
  for (int k = 0; k < acq_relock_base(0); k++) acq_expect(k, 2'b00, {48{1'b1}}, "before the trials");
  cleared = -1;
  relocked = '0;

  for (int trial = 0; trial < ACQ_RELOCK_TRIALS; trial++) begin
    bit [47:0] lanes;
    string     name;
    lanes = acq_relock_lanes(trial);
    base = acq_relock_base(trial);
    name = $sformatf("trial %0d", trial);
    for (int k = -1; k < 8; k++)
      acq_expect(base + k, 2'b00, {48{1'b1}},
                 (k == 0) ? {name, ", marker frame eight words late relocks at skew 8 and is used"} : name);

    // LANE_LOCK of the late lanes cleared from P(0)+10 by the lost frame and set from P(0)+20
    edge_plan_clear();
    for (int l = 0; l < REF_LANES; l++) begin
      edge_plan(l, 0, 1'b1);
      if (lanes[l]) begin
        edge_plan(l, rx_p(base) + 10, 1'b0);
        edge_plan(l, rx_p(base) + 20, 1'b1);
      end
    end
    edge_lock_reads(rx_p(base) + 2 + trial % 2, rx_p(base) + 28, trial == 2, name);

    // STATUS once the crossing-0 frame has left, then cleared
    rx_wait_until(rx_p(base) + 78);
    model_bad = predictor.status[ST_BAD_FRAME];
    write.delete();
    addr.delete();
    wdata.delete();
    for (int i = 0; i < 3; i++) begin
      write.push_back(i == 1);
      addr.push_back(A_STATUS);
      wdata.push_back((i == 1) ? 32'h0000_000C : 32'h0);
    end
    edge_chain(rx_p(base) + 80, write, addr, wdata, setup, rdata, {name, ": STATUS"});
    rx_wait_until(rx_p(base) + 100);
    if (setup.size() == 3) begin
      bit bad_seen;
      bad_seen = acq_bad_since(cleared, setup[0]);
      $display("%s: STATUS %08h read in cycle %0d, model bit 2 %0b", name, rdata[0], setup[0], model_bad);
      check(rdata[0][ST_LOCK_LOST], $sformatf("%s: STATUS lock lost set by the lost frame", name));
      check(rdata[0][ST_BAD_FRAME] == bad_seen,
            $sformatf("%s: STATUS bad frame %0b, lane 1 word 6 bit 1 seen %0b", name, rdata[0][ST_BAD_FRAME],
                      bad_seen));
      cleared = setup[1] + 1;
      check(rdata[2][3:2] == {1'b0, acq_bad_since(cleared, setup[2])},
            $sformatf("%s: STATUS %08h after the clear", name, rdata[2]));
    end

    relocked |= lanes;
    for (int l = 0; l < REF_LANES; l++) begin
      if (!lanes[l]) continue;
      skews[l] = 8;
      rx_expect_counts(l, 1, 0, {name, ": lost frame at the locked phase counted"});
    end
    acq_expect_skews(skews, {name, ": LANE_SKEW after the relock"});
  end

  rx_wait_until(rx_start_of(acq_relock_base(ACQ_RELOCK_TRIALS - 1) + 7) + 10);
  check(edge_lock_checks > 0, $sformatf("%s: %0d LANE_LOCK bits checked", what, edge_lock_checks));
  for (int l = 0; l < REF_LANES; l++)
    rx_expect_counts(l, int'(relocked[l]), 0, {what, ": lost frames of the late lanes only"});
  acq_end_checks(skews, what);
endtask

`MZG_TOP_TEST("acquire_after_late", test_acquire_after_late())
`MZG_TOP_TEST("acquire_first_frame", test_acquire_first_frame())
`MZG_TOP_TEST("acquire_relock_skew8", test_acquire_relock_skew8())
