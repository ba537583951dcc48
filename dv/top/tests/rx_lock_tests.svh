// RECEIVER LOCK AROUND ACQUISITION, ORBIT_LEN 1 AND RESYNC PAIRS
// Besides the usual comparison with the model, these tests check lane 1 word 6, the total ET
// and the receiver registers against the lock rules directly. Calibration, thresholds and
// pileup offsets stay at their reset values, so the total ET of a crossing is the sum of the
// calibrated raw ET of the lanes whose towers are used (ET 1023 counts 4095).
// STATUS bit 2 is set in cycle T(N)+49 of a crossing with a bad frame, while the model sets it
// at the frame's word 8, so it is read only before the first bad frame and after T(N)+49.

localparam int RX_LANE = 5;

// OUTPUT AND SOURCE RECORD
// Lane 0 and lane 1 word 6 of every output frame by the cycle of word 0, and the ET each lane
// sent in crossing k, taken once every lane has sent its word 8. Cycle numbers are those of
// the predictor.
bit        rx_watch = 1'b0;
longint    rx_cycle = 0;
longint    rx_frame_start = -100;
bit [31:0] rx_sums_seen[longint];             // lane 0 word 6
bit [31:0] rx_flags_seen[longint];            // lane 1 word 6
int        rx_lane_et[longint][REF_LANES];

function automatic void rx_note_lane_et(longint c);
  longint k;
  if (!sources_on || c < sources.p0 + 17 || (c - sources.p0 - 17) % 9 != 0) return;
  k = (c - sources.p0 - 17) / 9;
  if (!sources.grids.exists(k)) return;
  for (int l = 0; l < REF_LANES; l++) begin
    int sum;
    sum = 0;
    for (int half = 0; half < 2; half++)
      for (int j = 0; j < 8; j++) begin
        int et;
        et = int'(sources.grids[k][2 * (l % 12) + half][8 * (l / 12) + j][9:0]);
        sum += (et == 1023) ? 4095 : et;
      end
    rx_lane_et[k][l] = sum;
  end
endfunction

always @(posedge clk) begin
  if (rx_watch) begin
    if (out_valid[1] === 1'b1 && out_sof[1] === 1'b1) rx_frame_start = rx_cycle;
    if (rx_cycle == rx_frame_start + 6) begin
      rx_sums_seen[rx_frame_start] = out_data[0];
      rx_flags_seen[rx_frame_start] = out_data[1];
    end
    rx_note_lane_et(rx_cycle);
  end
  rx_cycle++;
end

// TIMING HELPERS
function automatic longint rx_p(longint k);
  return sources.p0 + 9 * k;
endfunction

function automatic longint rx_start_of(longint k);
  return rx_p(k) + longint'(predictor.align_in_force + SPEC_D_OFFSET);
endfunction

// A register read started here has cycle `at` as its setup cycle
task automatic rx_wait_until(longint at);
  wait_for_step();
  if (at > predictor.cycle) wait_cycles(int'(at - predictor.cycle));
endtask

function automatic bit [47:0] rx_all_but(int lane);
  bit [47:0] value;
  value = {48{1'b1}};
  if (lane >= 0) value[lane] = 1'b0;
  return value;
endfunction

// SETUP
// One grid per tag, in which every lane sends at least one tower with ET
task automatic rx_plan_grids(int orbit_len);
  for (int tag = 0; tag < orbit_len; tag++) begin
    sources.scene.make(SCENE_CLUSTERS);
    for (int l = 0; l < REF_LANES; l++) begin
      int sum;
      sum = 0;
      for (int half = 0; half < 2; half++)
        for (int j = 0; j < 8; j++) sum += int'(sources.scene.grid[2 * (l % 12) + half][8 * (l / 12) + j][9:0]);
      if (sum == 0) sources.scene.grid[2 * (l % 12)][8 * (l / 12) + 3] = tower(3 + l % 4, 0, 1'b0, 0);
    end
    plan_grid(sources, tag, sources.scene.grid);
  end
endtask

// Timing established by the marker before crossing 0, the sources started with it
task automatic rx_start(int orbit_len, int align_depth);
  configure(orbit_len, align_depth);
  sources.orbit_len = orbit_len;
  start_traffic(40);
  rx_watch = 1'b1;
endtask

// OUTCOME CHECKS
// Lane 1 word 6 bits 1:0 of crossing k, and its total ET with the towers of the lanes in used
function automatic void rx_expect_frame(longint k, bit [1:0] flags, bit [47:0] used, string what);
  longint start;
  int     total;
  start = rx_start_of(k);
  if (!rx_flags_seen.exists(start) || !rx_lane_et.exists(k)) begin
    fail($sformatf("%s: no output frame of crossing %0d at cycle %0d", what, k, start), 1);
    return;
  end
  check(rx_flags_seen[start][1:0] == flags,
        $sformatf("%s: crossing %0d lane 1 word 6 bits 1:0 are %02b, expected %02b", what, k,
                  rx_flags_seen[start][1:0], flags));
  total = 0;
  for (int l = 0; l < REF_LANES; l++) if (used[l]) total += rx_lane_et[k][l];
  if (total > 65535) total = 65535;
  check(rx_sums_seen[start][15:0] == 16'(total),
        $sformatf("%s: crossing %0d total ET %0d, expected %0d from the lanes whose towers are used", what, k,
                  rx_sums_seen[start][15:0], total));
endfunction

// LANE_ERR_COUNT of a lane by class, in the model and in the registers
task automatic rx_expect_counts(int lane, int lost, int slipped, string what);
  int expected[5];
  expected = '{lost, slipped, 0, 0, 0};
  for (int c = 0; c < 5; c++) begin
    check(predictor.class_count[lane][c] == expected[c],
          $sformatf("%s: model counts %0d frames of lane %0d in class %0d, expected %0d", what,
                    predictor.class_count[lane][c], lane, c, expected[c]));
    apb_expect(A_LANE_ERR + 4 * (8 * lane + c), 32'(expected[c]), 32'h0000_FFFF,
               $sformatf("%s: lane %0d class %0d count", what, lane, c));
  end
endtask

task automatic rx_expect_no_counts(int skip, string what);
  for (int l = 0; l < REF_LANES; l++) if (l != skip) rx_expect_counts(l, 0, 0, what);
endtask

function automatic void rx_expect_lane_locked(int lane, bit locked, string what);
  check(predictor.lanes[lane].locked == locked,
        $sformatf("%s: model has lane %0d locked %0b, expected %0b", what, lane, predictor.lanes[lane].locked, locked));
endfunction

// LOCK ACQUIRED ON CROSSING 0, THEN A BAD FRAME IN CROSSING 1
// ORBIT_LEN 6 and ALIGN_DEPTH 8, lane 5 at skew 4 and the other lanes clean. The crossing-1
// frame is judged on a locked lane: counted, flagged, and the lane is zeroed until its next
// marker frame.
task automatic rx_item1_start();
  random_skews(8);
  sources.skew[RX_LANE] = 4;
  rx_plan_grids(6);
  rx_start(6, 8);
endtask

// Cases a and b: one bad frame in crossing 1 that also loses lock
task automatic rx_acquire_bad(fault_e fault, int words, int lost, int slipped, string what);
  bit [47:0] others;
  others = rx_all_but(RX_LANE);
  rx_item1_start();
  if (fault == FAULT_WORD_SLIP) begin
    for (int i = 0; i < words; i++) sources.set_fault(RX_LANE, 1, FAULT_WORD_SLIP);
    for (int i = 0; i < words; i++) sources.set_fault(RX_LANE, 2, FAULT_EARLY_SLIP);
  end else begin
    sources.set_fault(RX_LANE, 1, fault);
  end

  // marker frame judged in P(1)+3, crossing-1 frame in P(2)+3
  rx_wait_until(rx_p(1) + 9);
  apb_expect(A_LANE_LOCK0, 32'(1) << RX_LANE, 32'(1) << RX_LANE, {what, ": lane 5 locked on its marker frame"});
  apb_expect(A_STATUS, 32'h0, 32'h0000_000C, {what, ": no bad frame or lock loss before crossing 1 is judged"});
  rx_wait_until(rx_p(3));
  apb_expect(A_STATUS, 32'h0000_0008, 32'h0000_0008, {what, ": lock loss flagged"});
  expect_lanes_locked(others, {what, ": lane 5 unlocked by its crossing-1 frame"});
  rx_expect_lane_locked(RX_LANE, 0, what);
  rx_expect_counts(RX_LANE, lost, slipped, {what, ": crossing-1 frame counted"});

  // lane 5 zeroed until the marker frame of the next orbit
  rx_wait_until(rx_start_of(7) + 10);
  apb_expect(A_STATUS, 32'h0000_000C, 32'h0000_000C, {what, ": bad frame and lock loss flagged"});
  rx_expect_frame(0, 2'b00, {48{1'b1}}, {what, ": the marker frame that acquires lock is used"});
  rx_expect_frame(1, 2'b10, others, {what, ": crossing-1 frame of a locked lane is bad"});
  for (int k = 2; k < 6; k++) rx_expect_frame(k, 2'b01, others, {what, ": lane 5 unlocked after the loss"});
  for (int k = 6; k < 8; k++) rx_expect_frame(k, 2'b00, {48{1'b1}}, {what, ": lane 5 locked again"});
  expect_lanes_locked({48{1'b1}}, {what, ": every lane locked in the second orbit"});
  rx_expect_counts(RX_LANE, lost, slipped, {what, ": nothing counted after the loss"});
  rx_expect_no_counts(RX_LANE, {what, ": clean lanes"});
  common_end_checks();
  drain_outputs();
endtask

// Case a: a second sof on word 3 of the crossing-1 frame, in P(1)+7
task automatic test_rx_acquire_slip();
  rx_acquire_bad(FAULT_SOF_WORD3, 0, 0, 1, "sof on word 3 after acquisition");
endtask

// Case b: crossing-1 frame two words late, crossing-2 frame on time
task automatic test_rx_acquire_late();
  rx_acquire_bad(FAULT_WORD_SLIP, 2, 1, 0, "frame two words late after acquisition");
endtask

// Case c: lane 5 dark in crossings 1 to 5, back for the next marker frame. Four lost frames,
// lock lost on the fourth, crossing 4.
task automatic test_rx_acquire_dark();
  bit [47:0] others;
  string what;
  what = "lane dark after acquisition";
  others = rx_all_but(RX_LANE);
  rx_item1_start();
  for (int k = 1; k < 6; k++) sources.set_fault(RX_LANE, k, FAULT_LOSS);

  // crossing-2 frame judged in P(3)+3, crossing 4 begins in P(4)+4 and is judged in P(5)+3
  rx_wait_until(rx_p(4));
  apb_expect(A_LANE_LOCK0, 32'(1) << RX_LANE, 32'(1) << RX_LANE, {what, ": lane 5 locked after two lost frames"});
  rx_wait_until(rx_p(5));
  apb_expect(A_STATUS, 32'h0, 32'h0000_0008, {what, ": no lock loss before the fourth lost frame"});
  rx_wait_until(rx_p(6));
  apb_expect(A_LANE_LOCK0, 32'h0, 32'(1) << RX_LANE, {what, ": lane 5 unlocked after the fourth lost frame"});
  apb_expect(A_STATUS, 32'h0000_0008, 32'h0000_0008, {what, ": lock loss flagged"});
  rx_expect_lane_locked(RX_LANE, 0, what);
  rx_expect_counts(RX_LANE, 4, 0, {what, ": four lost frames counted"});

  rx_wait_until(rx_start_of(7) + 10);
  apb_expect(A_STATUS, 32'h0000_000C, 32'h0000_000C, {what, ": bad frame and lock loss flagged"});
  rx_expect_frame(0, 2'b00, {48{1'b1}}, {what, ": the marker frame that acquires lock is used"});
  for (int k = 1; k < 5; k++) rx_expect_frame(k, 2'b10, others, {what, ": lost frame of a locked lane"});
  rx_expect_frame(5, 2'b01, others, {what, ": lane 5 unlocked after the fourth lost frame"});
  for (int k = 6; k < 8; k++) rx_expect_frame(k, 2'b00, {48{1'b1}}, {what, ": lane 5 locked again"});
  expect_lanes_locked({48{1'b1}}, {what, ": every lane locked in the second orbit"});
  rx_expect_counts(RX_LANE, 4, 0, {what, ": nothing counted while unlocked"});
  rx_expect_no_counts(RX_LANE, {what, ": clean lanes"});
  common_end_checks();
  drain_outputs();
endtask

// Case d: in the second orbit the crossing-0 frame comes one word early, so the crossing-5
// frame is slipped and the lane locks again at skew 3. The crossing-1 frame comes at skew 4,
// one word late against that lock, so it is lost and the lane waits for the third orbit.
task automatic test_rx_relock_late();
  bit [47:0] others;
  string what;
  what = "late frame after a relock";
  others = rx_all_but(RX_LANE);
  rx_item1_start();
  sources.set_fault(RX_LANE, 6, FAULT_EARLY_SLIP);
  sources.set_fault(RX_LANE, 7, FAULT_WORD_SLIP);

  // crossing-5 frame judged in P(6)+3, the early marker frame in P(7)+2, crossing 1 in P(8)+2
  rx_wait_until(rx_p(6));
  apb_expect(A_STATUS, 32'h0, 32'h0000_000C, {what, ": clean first orbit"});
  rx_wait_until(rx_p(7));
  apb_expect(A_STATUS, 32'h0000_0008, 32'h0000_0008, {what, ": lock lost by the slipped crossing-5 frame"});
  apb_write(A_STATUS, 32'h0000_0008);
  rx_wait_until(rx_p(7) + 8);
  apb_expect(A_LANE_LOCK0, 32'(1) << RX_LANE, 32'(1) << RX_LANE, {what, ": lane 5 locked on the early marker frame"});
  rx_wait_until(rx_p(9));
  apb_expect(A_STATUS, 32'h0000_0008, 32'h0000_0008, {what, ": lock lost again by the late crossing-1 frame"});
  apb_expect(A_LANE_LOCK0, 32'h0, 32'(1) << RX_LANE, {what, ": lane 5 unlocked by the late frame"});
  apb_expect(A_LANE_SKEW0, 32'(3) << (4 * RX_LANE), 32'hF << (4 * RX_LANE), {what, ": skew 3 of the relock kept"});
  rx_expect_lane_locked(RX_LANE, 0, what);
  rx_expect_counts(RX_LANE, 1, 1, {what, ": slipped and lost frame counted"});

  rx_wait_until(rx_start_of(13) + 10);
  apb_expect(A_STATUS, 32'h0000_000C, 32'h0000_000C, {what, ": bad frames flagged"});
  for (int k = 0; k < 5; k++) rx_expect_frame(k, 2'b00, {48{1'b1}}, {what, ": first orbit"});
  rx_expect_frame(5, 2'b10, others, {what, ": frame slipped by the early sof"});
  rx_expect_frame(6, 2'b00, {48{1'b1}}, {what, ": early marker frame acquires lock and is used"});
  rx_expect_frame(7, 2'b10, others, {what, ": frame one word late against the new lock"});
  for (int k = 8; k < 12; k++) rx_expect_frame(k, 2'b01, others, {what, ": lane 5 unlocked after the loss"});
  for (int k = 12; k < 14; k++) rx_expect_frame(k, 2'b00, {48{1'b1}}, {what, ": lane 5 locked again at skew 4"});
  expect_lanes_locked({48{1'b1}}, {what, ": every lane locked in the third orbit"});
  apb_expect(A_LANE_SKEW0, 32'(4) << (4 * RX_LANE), 32'hF << (4 * RX_LANE), {what, ": skew 4 after the third marker frame"});
  rx_expect_counts(RX_LANE, 1, 1, {what, ": nothing counted while unlocked"});
  rx_expect_no_counts(RX_LANE, {what, ": clean lanes"});
  common_end_checks();
  drain_outputs();
endtask

// ORBIT_LEN 1
// Every crossing is crossing 0 and every frame is a good marker frame with new towers, so
// every lane locks on its first marker frame and every crossing carries every tower.
task automatic test_rx_orbit_len1();
  string what;
  what = "ORBIT_LEN 1";
  random_skews(5);
  sources.style = SCENE_CLUSTERS;
  sources.style_mix = 0;
  rx_start(1, 5);

  rx_wait_until(rx_p(3));
  apb_expect(A_TIMING_STATUS, {4'h0, 12'd1, 8'h0, 4'd5, 4'h1}, 32'h0FFF_00F3, {what, ": in force"});
  expect_lanes_locked({48{1'b1}}, {what, ": every lane locked on its first marker frame"});
  rx_wait_until(rx_start_of(24) + 10);
  for (int k = 0; k < 25; k++) begin
    rx_expect_frame(k, 2'b00, {48{1'b1}}, {what, ": every lane locked and good"});
    check(rx_sums_seen[rx_start_of(k)][15:0] != 16'h0, $sformatf("%s: crossing %0d carries towers", what, k));
  end
  expect_lanes_locked({48{1'b1}}, {what, ": every lane still locked"});
  apb_expect(A_STATUS, 32'h0, 32'h0000_004E, {what, ": no marker, frame, lock or skew error"});
  apb_expect(A_MISPLACED, 32'h0, 32'h0000_FFFF, {what, ": every marker in place"});
  rx_expect_no_counts(-1, what);
  common_end_checks();
  drain_outputs();
endtask

// RESYNCS IN TWO CONSECUTIVE CROSSINGS
// ORBIT_LEN 8, every lane locked at skew 4. A resync in phase 7 of crossing 6 and another in
// phase 3 of crossing 7 of the second orbit, and the marker after crossing 7 agrees. Every lane
// is unlocked for crossing 7 from the first resync, and from the third orbit on the lanes send
// at skews 3 to 7, each locking on its crossing-0 marker frame.
task automatic test_rx_resync_pair();
  string what;
  what = "resyncs in crossings 6 and 7";
  for (int l = 0; l < REF_LANES; l++) sources.skew[l] = 4;
  rx_plan_grids(8);
  rx_start(8, 8);
  schedule_fc(rx_p(14) + 7, 2);
  schedule_fc(rx_p(15) + 3, 2);
  for (int l = 0; l < REF_LANES; l++) begin
    if (l % 5 == 0) sources.set_fault(l, 16, FAULT_EARLY_SLIP);
    for (int i = 0; i < l % 5 - 1; i++) sources.set_fault(l, 16, FAULT_WORD_SLIP);
  end

  rx_wait_until(rx_p(14));
  expect_lanes_locked({48{1'b1}}, {what, ": every lane locked before the resyncs"});
  // crossing-7 frames judged in P(16)+3, the first marker frame at skew 3 in P(16)+11
  rx_wait_until(rx_p(16) + 5);
  expect_lanes_locked('0, {what, ": every lane unlocked for crossing 7"});
  // the marker frame at skew 7 is judged in P(17)+6
  rx_wait_until(rx_p(18) + 6);
  expect_lanes_locked({48{1'b1}}, {what, ": every lane locked on its crossing-0 marker frame"});
  apb_expect(A_TIMING_STATUS, 32'h1, 32'h0000_0003, {what, ": the agreeing marker disarms"});
  for (int w = 0; w < 6; w++) begin
    bit [31:0] skews;
    for (int i = 0; i < 8; i++) skews[4 * i +: 4] = 4'(3 + (8 * w + i) % 5);
    apb_expect(A_LANE_SKEW0 + 4 * w, skews, 32'hFFFF_FFFF, {what, ": skews 3 to 7 recorded"});
  end
  for (int l = 0; l < REF_LANES; l++) rx_expect_lane_locked(l, 1, what);

  rx_wait_until(rx_start_of(17) + 10);
  for (int k = 0; k < 15; k++) rx_expect_frame(k, 2'b00, {48{1'b1}}, {what, ": crossings up to the first resync"});
  rx_expect_frame(15, 2'b01, '0, {what, ": crossing 7 unlocked from the first resync"});
  for (int k = 16; k < 18; k++) rx_expect_frame(k, 2'b00, {48{1'b1}}, {what, ": every lane locked again"});
  apb_expect(A_STATUS, 32'h0, 32'h0000_000E, {what, ": no marker, frame or lock error"});
  rx_expect_no_counts(-1, what);
  common_end_checks();
  drain_outputs();
endtask

`MZG_TOP_TEST("rx_acquire_slip", test_rx_acquire_slip())
`MZG_TOP_TEST("rx_acquire_late", test_rx_acquire_late())
`MZG_TOP_TEST("rx_acquire_dark", test_rx_acquire_dark())
`MZG_TOP_TEST("rx_relock_late", test_rx_relock_late())
`MZG_TOP_TEST("rx_orbit_len1", test_rx_orbit_len1())
`MZG_TOP_TEST("rx_resync_pair", test_rx_resync_pair())
