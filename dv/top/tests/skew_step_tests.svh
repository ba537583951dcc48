// LANE BEYOND ALIGN_DEPTH MOVING EARLIER BEFORE ITS MARKER FRAME
// Lanes beyond the depth never lock, and their first marker frame sets LANE_SKEW_ERR. Before
// the marker frame of the second orbit each moves one to eight words earlier, to a skew within
// the depth, so its sof lands in word slot 9-n of the frame before. The marker frame must
// acquire lock and be used. The other lanes stay locked and one masked lane stays beyond the
// depth, so crossing 0 is clean only when every moved lane is locked and good. A resync later
// in that orbit clears LANE_SKEW_ERR. ALIGN_DEPTH 8 has no skew beyond it, so the cases run
// at 0 to 7. Uses the helpers of rx_lock_tests.svh and the LANE_LOCK reads of
// rx_edge_tests.svh.

localparam int STEP_LEN    = 12;   // ORBIT_LEN of every case
localparam int STEP_RESYNC = 8;    // resync in this crossing of the second orbit
localparam int STEP_MASKED = 28;   // masked lane beyond the depth, never moved

int        step_from[REF_LANES];   // skew of a moved lane before its marker frame, -1 for the others
int        step_to[REF_LANES];     // skew of its marker frame
int        step_lanes[$];
bit [47:0] step_moved;
bit [47:0] step_locked;            // lanes locked from the first marker frame
int        step_cases;

// SETUP
// Every moved lane takes one pair of skews, from above the depth to within it. The one-word
// move is sent on two lanes. Lanes 3, 10, 17, ... keep the moved lanes in LANE_LOCK0.
function automatic void step_assign(int depth);
  int pairs_from[$];
  int pairs_to[$];
  pairs_from.push_back(depth + 1);
  pairs_to.push_back(depth);
  for (int from = depth + 1; from <= 8; from++)
    for (int to = 0; to <= depth; to++) begin
      pairs_from.push_back(from);
      pairs_to.push_back(to);
    end
  for (int l = 0; l < REF_LANES; l++) begin
    step_from[l] = -1;
    step_to[l] = -1;
    sources.skew[l] = int'(test_rng.below(depth + 1));
  end
  sources.skew[0] = depth;
  sources.skew[REF_LANES - 1] = 0;
  sources.skew[STEP_MASKED] = depth + 1;
  step_lanes.delete();
  step_moved = '0;
  foreach (pairs_from[i]) begin
    int lane;
    lane = (7 * i + 3) % 32;
    step_lanes.push_back(lane);
    step_moved[lane] = 1'b1;
    step_from[lane] = pairs_from[i];
    step_to[lane] = pairs_to[i];
    sources.skew[lane] = pairs_from[i];
  end
  step_locked = ~step_moved;
  step_locked[STEP_MASKED] = 1'b0;
endfunction

// Light noise and a few clusters, so the total ET never saturates. Every lane sends some ET,
// and the first moved lane carries a cluster in the marker frame's crossing.
task automatic step_plan_grids();
  for (int tag = 0; tag < STEP_LEN; tag++) begin
    sources.scene.make(SCENE_NOISE);
    for (int i = 0; i < 3; i++)
      sources.scene.compact(int'(test_rng.below(REF_ETA)), int'(test_rng.below(REF_PHI)), 40 + int'(test_rng.below(360)));
    if (tag == 0)
      sources.scene.compact(2 * (step_lanes[0] % 12), 8 * (step_lanes[0] / 12) + 3, 500);
    for (int l = 0; l < REF_LANES; l++) begin
      int sum;
      sum = 0;
      for (int half = 0; half < 2; half++)
        for (int j = 0; j < 8; j++) sum += int'(sources.scene.grid[2 * (l % 12) + half][8 * (l / 12) + j][9:0]);
      if (sum == 0) sources.scene.grid[2 * (l % 12) + 1][8 * (l / 12) + 5] = tower(2 + l % 5, 0, 1'b0, 0);
    end
    plan_grid(sources, tag, sources.scene.grid);
  end
endtask

// Reset between cases, timing registers and the mask, then the sources with the moves planned
task automatic step_start(int depth);
  if (step_cases > 0) begin
    auto_markers = 0;
    reset_device(5);
  end
  step_cases++;
  step_assign(depth);
  step_plan_grids();
  configure(STEP_LEN, depth);
  apb_write(A_LANE_MASK0, 32'(1) << STEP_MASKED);
  wait_for_step();
  sources.restart(predictor.cycle + 40, STEP_LEN);
  foreach (step_lanes[i])
    for (int n = 0; n < step_from[step_lanes[i]] - step_to[step_lanes[i]]; n++)
      sources.set_fault(step_lanes[i], STEP_LEN, FAULT_EARLY_SLIP);
  schedule_fc(rx_p(STEP_LEN + STEP_RESYNC) + longint'(depth), 2);
  markers_from = sources.p0 - 1;
  auto_markers = 1;
  sources_on = 1;
  rx_watch = 1'b1;
  port_record = 1'b1;
endtask

// CHECKS
function automatic bit [31:0] step_skew_word(int w, bit moved_locked);
  bit [31:0] value;
  value = '0;
  for (int i = 0; i < 8; i++) begin
    int l;
    int skew;
    l = 8 * w + i;
    if (l == STEP_MASKED) skew = 0;
    else if (step_moved[l]) skew = moved_locked ? step_to[l] : 0;
    else skew = sources.skew[l];
    value[4 * i +: 4] = 4'(skew);
  end
  return value;
endfunction

// LANE_SKEW from the skews sent, 0 for lanes not locked since reset
task automatic step_expect_skews(bit moved_locked, string what);
  for (int w = 0; w < 6; w++)
    apb_expect(A_LANE_SKEW0 + 4 * w, step_skew_word(w, moved_locked), 32'hFFFF_FFFF, what);
endtask

task automatic step_expect_skew_err(bit [47:0] expected, string what);
  bit [47:0] model;
  apb_expect(A_SKEW_ERR0, expected[31:0], 32'hFFFF_FFFF, what);
  apb_expect(A_SKEW_ERR1, {16'h0, expected[47:32]}, 32'h0000_FFFF, what);
  for (int l = 0; l < REF_LANES; l++) model[l] = predictor.lanes[l].skew_err;
  check(model == expected, $sformatf("%s: model holds LANE_SKEW_ERR %012h, expected %012h", what, model, expected));
endtask

function automatic void step_expect_model_locks(bit [47:0] expected, string what);
  for (int l = 0; l < REF_LANES; l++) rx_expect_lane_locked(l, expected[l], what);
endfunction

// The model framed the move as the rules say: a slipped frame for one word, a frame ended in
// word slot 9-n for n words
function automatic void step_expect_model_moves(string what);
  foreach (step_lanes[i]) begin
    int lane;
    int words;
    lane = step_lanes[i];
    words = step_from[lane] - step_to[lane];
    check(predictor.lanes[lane].early_sof_unlocked == ((words == 1) ? 1 : 0) &&
          predictor.lanes[lane].mid_sof_unlocked == ((words == 1) ? 0 : 1) &&
          predictor.lanes[lane].mid_sof_slots == ((words == 1) ? 8'h0 : 8'(1 << (9 - words))),
          $sformatf("%s: lane %0d moved %0d words, model saw %0d slipped and %0d ended frames (slots %08b)", what,
                    lane, words, predictor.lanes[lane].early_sof_unlocked, predictor.lanes[lane].mid_sof_unlocked,
                    predictor.lanes[lane].mid_sof_slots));
  end
endfunction

// The moved lanes' towers in the marker frame's crossing: every moved lane sends ET there, so
// the total ET checked by rx_expect_frame tells them apart from a crossing without them
function automatic void step_expect_moved_towers(longint k, string what);
  longint start;
  int     total;
  int     moved;
  int     seen;
  start = rx_start_of(k);
  if (!rx_sums_seen.exists(start) || !rx_lane_et.exists(k)) begin
    fail($sformatf("%s: no output frame of crossing %0d at cycle %0d", what, k, start), 1);
    return;
  end
  total = 0;
  moved = 0;
  for (int l = 0; l < REF_LANES; l++) begin
    if (step_locked[l] || step_moved[l]) total += rx_lane_et[k][l];
    if (step_moved[l]) begin
      check(rx_lane_et[k][l] > 0, $sformatf("%s: moved lane %0d sends ET in crossing %0d", what, l, k));
      moved += rx_lane_et[k][l];
    end
  end
  check(total < 65535, $sformatf("%s: total ET %0d of crossing %0d below saturation", what, total, k));
  seen = int'(rx_sums_seen[start][15:0]);
  if (seen != total) begin
    foreach (step_lanes[i])
      if (total - seen == rx_lane_et[k][step_lanes[i]])
        $display("  %s: total ET short by exactly the towers of moved lane %0d", what, step_lanes[i]);
    if (total - seen == moved) $display("  %s: total ET short by exactly the towers of every moved lane", what);
  end
  check(seen == total, $sformatf("%s: crossing %0d total ET %0d, expected %0d with %0d from the moved lanes", what, k,
                                 seen, total, moved));
endfunction

// ONE ALIGN_DEPTH
task automatic step_case(int depth);
  string  what;
  bit [47:0] all_used;
  longint resync;
  what = $sformatf("ALIGN_DEPTH %0d", depth);
  step_start(depth);
  all_used = step_locked | step_moved;
  resync = rx_p(STEP_LEN + STEP_RESYNC) + longint'(depth);
  $display("%s: phase 0 of crossing 0 at cycle %0d, moved lanes %0d, resync in cycle %0d", what, sources.p0,
           step_lanes.size(), resync);

  // first orbit: the moved lanes are beyond the depth
  rx_wait_until(rx_p(3));
  expect_lanes_locked(step_locked, {what, ": lanes beyond the depth not locked in the first orbit"});
  step_expect_model_locks(step_locked, {what, ": first orbit"});
  step_expect_skew_err(step_moved, {what, ": marker frames beyond the depth"});
  apb_expect(A_STATUS, 32'h40, 32'h0000_004E, {what, ": skew error and nothing else in the first orbit"});
  step_expect_skews(0, {what, ": moved lanes not locked since reset"});
  apb_write(A_STATUS, 32'h40);
  apb_expect(A_STATUS, 32'h0, 32'h0000_0040, {what, ": STATUS skew error cleared"});

  // LANE_LOCK around the marker frame of the second orbit, set from x+4 on the moved lanes
  edge_plan_clear();
  for (int l = 0; l < REF_LANES; l++) edge_plan(l, 0, step_locked[l]);
  foreach (step_lanes[i])
    edge_plan(step_lanes[i], rx_p(STEP_LEN) + longint'(step_to[step_lanes[i]]) + 8 + 4, 1'b1);
  edge_lock_reads(rx_p(STEP_LEN) - 2 + longint'(depth % 2), rx_p(STEP_LEN) + 24, 1'b0,
                  {what, ": acquisition after the move"});

  // second orbit: every unmasked lane locked, LANE_SKEW_ERR kept until the resync
  rx_wait_until(rx_p(STEP_LEN + 3));
  expect_lanes_locked(all_used, {what, ": moved lanes locked on their marker frames"});
  step_expect_model_locks(all_used, {what, ": second orbit"});
  step_expect_model_moves(what);
  step_expect_skew_err(step_moved, {what, ": LANE_SKEW_ERR kept until the next resync"});
  apb_expect(A_STATUS, 32'h0, 32'h0000_004E, {what, ": no skew error, bad frame or lock loss from the moves"});
  step_expect_skews(1, {what, ": moved lanes at the skew of their marker frames"});
  check(predictor.cycle < resync, $sformatf("%s: second-orbit reads done before the resync", what));

  // after the resync: every lane unlocked and LANE_SKEW_ERR clear
  rx_wait_until(rx_p(STEP_LEN + STEP_RESYNC + 2));
  expect_lanes_locked('0, {what, ": every lane unlocked after the resync"});
  step_expect_model_locks('0, {what, ": after the resync"});
  step_expect_skew_err('0, {what, ": LANE_SKEW_ERR cleared by the resync"});

  // third orbit: every unmasked lane locked again, no skew error
  rx_wait_until(rx_p(2 * STEP_LEN + 3));
  expect_lanes_locked(all_used, {what, ": every unmasked lane locked on the third marker frame"});
  step_expect_model_locks(all_used, {what, ": third orbit"});
  step_expect_skew_err('0, {what, ": no skew error in the third orbit"});
  step_expect_skews(1, {what, ": skews of the third orbit"});

  // frames of the three orbits
  rx_wait_until(rx_start_of(2 * STEP_LEN + 1) + 10);
  for (int k = 0; k < STEP_LEN; k++)
    rx_expect_frame(k, 2'b01, step_locked, $sformatf("%s: first orbit, moved lanes beyond the depth", what));
  rx_expect_frame(STEP_LEN, 2'b00, all_used, {what, ": marker frames after the move acquire and are used"});
  expect_crossing_flags(rx_start_of(STEP_LEN), 1'b0, 1'b0, {what, ": crossing 0 after the move"});
  step_expect_moved_towers(STEP_LEN, {what, ": crossing 0 after the move"});
  for (int k = STEP_LEN + 1; k <= STEP_LEN + STEP_RESYNC; k++)
    rx_expect_frame(k, 2'b00, all_used, $sformatf("%s: second orbit up to the resync", what));
  for (int k = STEP_LEN + STEP_RESYNC + 1; k < 2 * STEP_LEN; k++)
    rx_expect_frame(k, 2'b01, '0, $sformatf("%s: second orbit after the resync", what));
  for (int k = 2 * STEP_LEN; k <= 2 * STEP_LEN + 1; k++)
    rx_expect_frame(k, 2'b00, all_used, $sformatf("%s: third orbit", what));

  // nothing counted on the moved lanes, the masked lane or the lanes at the extremes
  apb_expect(A_STATUS, 32'h0, 32'h0000_004E, {what, ": no marker, frame, lock or skew error at the end"});
  foreach (step_lanes[i]) rx_expect_counts(step_lanes[i], 0, 0, {what, ": moved lane"});
  rx_expect_counts(STEP_MASKED, 0, 0, {what, ": masked lane"});
  rx_expect_counts(0, 0, 0, {what, ": lane at the depth"});
  rx_expect_counts(REF_LANES - 1, 0, 0, {what, ": lane at skew 0"});
endtask

task automatic test_skew_step_marker();
  step_cases = 0;
  for (int depth = 0; depth <= 7; depth++) step_case(depth);
  $display("skew_step_marker: %0d LANE_LOCK bits checked", edge_lock_checks);
  check(edge_lock_checks > 0, "skew_step_marker: LANE_LOCK bits checked");
  common_end_checks();
  drain_outputs();
  rx_watch = 1'b0;
  port_record = 1'b0;
endtask

`MZG_TOP_TEST("skew_step_marker", test_skew_step_marker())
