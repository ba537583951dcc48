// RE-TIMING THAT LOWERS ALIGN_DEPTH AROUND A VERDICT
// Every lane is locked when a resync and a marker in F-1 re-time the block to new timing
// registers. The flush drops every frame whose word-8 slot is F-3 or later, so the verdict a
// locked lane gives in F (word-8 slot F-3) belongs to a dropped frame. The sources move to the
// new timing and to skews within the new ALIGN_DEPTH in F-2, after the step of F-3, so the old
// frames are cut only where the flush drops them. Besides the comparison with the model, each
// re-timing reads LANE_LOCK every second cycle from F-12 to F+22 against the register map,
// checks lane 1 word 6 bits 1:0 of the frames sent around it, that no old frame starts after
// F, TIMING_STATUS, LANE_SKEW and STATUS bits 1, 2, 3 and 6.

localparam int RV_LEAD = 24;   // least cycles from the timing writes to phase 0 of crossing N

// SOURCE SWITCH
longint rv_restart_at = -1;
int     rv_restart_len = 1;
int     rv_restart_skew[REF_LANES];

always @(predictor_stepped) begin
  if (rv_restart_at >= 0 && predictor.cycle == rv_restart_at - 2) begin
    sources.restart(rv_restart_at, rv_restart_len);
    for (int l = 0; l < REF_LANES; l++) sources.skew[l] = rv_restart_skew[l];
    rv_restart_at = -1;
  end
end

// TIMING IN FORCE
int rv_len;
int rv_depth;
int rv_retimings;

function automatic bit rv_same_skews(int skew[REF_LANES]);
  for (int l = 0; l < REF_LANES; l++) if (sources.skew[l] != skew[l]) return 0;
  return 1;
endfunction

// Skew of a lane once ALIGN_DEPTH is lowered to depth
function automatic int rv_fit_skew(int skew, int depth);
  return (skew <= depth) ? skew : skew % (depth + 1);
endfunction

task automatic rv_start(int orbit_len, int depth, int skew[REF_LANES], int tags);
  sources.skew = skew;
  rx_plan_grids(tags);
  rx_start(orbit_len, depth);
  rv_len = orbit_len;
  rv_depth = depth;
  rx_wait_until(rx_p(3));
  expect_lanes_locked({48{1'b1}}, "every lane locked on its first marker frame");
endtask

// ONE RE-TIMING
// Crossing N is the next source crossing with the given tag, taken modulo the running
// ORBIT_LEN, whose phase 0 is at least RV_LEAD cycles ahead, and F = P(N)+offset. Resync mode 0
// sends the resync in the crossing of F-2 and mode 1 in crossing N, at a phase taken from pick.
// Either way the frames of crossing N are judged on locked lanes.
task automatic rv_retime(int new_len, int new_depth, int new_skew[REF_LANES], int tag, int offset, int resync_mode,
                         int pick, int trial, string what, output longint n_cycle, output longint flush,
                         output int resync_after);
  longint n;
  longint resync_crossing;
  longint resync;
  longint clear_at;
  longint old_p0;
  int     old_len;
  int     old_depth;
  int     old_skew[REF_LANES];
  longint first;
  longint new_start;

  old_p0 = sources.p0;
  old_len = sources.orbit_len;
  old_depth = rv_depth;
  old_skew = sources.skew;
  for (int l = 0; l < REF_LANES; l++) rx_expect_lane_locked(l, 1, {what, ": before the re-timing"});

  // timing registers, held until the marker
  apb_write(A_ORBIT_LEN, 32'(new_len));
  apb_write(A_ALIGN_DEPTH, 32'(new_depth));
  wait_for_step();
  n_cycle = next_crossing_cycle(tag % sources.orbit_len, RV_LEAD);
  n = sources.abs_of(n_cycle);
  flush = n_cycle + longint'(offset);
  if (resync_mode == 0) begin
    resync_crossing = sources.abs_of(flush - 2);
    resync = rx_p(resync_crossing) + longint'(pick % (sources.phase_of(flush - 2) + 1));
  end else begin
    resync_crossing = n;
    resync = n_cycle + longint'(pick % 9);
  end
  resync_after = int'(resync_crossing - n);
  $display("%s: crossing N at cycle %0d, resync in %0d, marker in %0d, flush in %0d", what, n_cycle, resync, flush - 1,
           flush);
  check(resync > predictor.cycle && resync < flush - 1,
        $sformatf("%s: resync in cycle %0d between the writes and the marker", what, resync));

  // fast commands and the source switch
  schedule_fc(resync, 2);
  for (longint c = resync + 1; c <= flush - 2; c++)
    if ((c + 1 - old_p0) % (9 * longint'(old_len)) == 0) schedule_fc(c, 0);
  rv_restart_at = flush;
  rv_restart_len = new_len;
  rv_restart_skew = new_skew;

  // LANE_LOCK plan
  clear_at = rx_p(resync_crossing + 1) + 1;
  edge_plan_clear();
  for (int l = 0; l < REF_LANES; l++) begin
    edge_plan(l, 0, 1'b1);
    if (clear_at <= flush) edge_plan(l, clear_at, 1'b0);
    for (longint k = resync_crossing + 1; k <= n + 3; k++) begin
      if (sources.tag_of(k) == 0) begin
        longint x;
        x = rx_p(k) + longint'(old_skew[l]) + 8;
        if (x <= flush - 4) edge_plan(l, x + 4, 1'b1);
        break;
      end
    end
    // A new-timing sof in the old frame's word-8 slot at F-2 slips that frame, which loses
    // lock although the flush drops it, so the bit clears from F.
    if (new_skew[l] == 7 && (flush - 2 - old_p0 - longint'(old_skew[l])) % 9 == 8) edge_plan(l, flush, 1'b0);
    edge_plan(l, flush + 1, 1'b0);
    edge_plan(l, flush + longint'(new_skew[l]) + 12, 1'b1);
  end

  // lane 1 word 6 of the frames sent around the flush, and no old frame after F
  new_start = flush + longint'(new_depth + SPEC_D_OFFSET);
  for (longint k = n - 8; k <= n + 3; k++) begin
    longint start;
    if (k < 0) continue;
    start = rx_p(k) + longint'(old_depth + SPEC_D_OFFSET);
    if (start <= flush)
      edge_expect_flags(start, 2'b00, $sformatf("%s, old crossing %0d", what, sources.tag_of(k)));
    else if (start < new_start)
      edge_absent[start] = $sformatf("%s, old crossing %0d dropped", what, sources.tag_of(k));
  end
  for (int k = 0; k < 3; k++)
    edge_expect_flags(new_start + 9 * k, 2'b00, $sformatf("%s, re-timed crossing %0d", what, k));

  // reads every second cycle, at both parities of F over the trials
  first = flush - 12 + longint'(trial % 2);
  edge_lock_reads(first, flush + 22, (trial / 2) % 2 == 1, what);
  check(predictor.flush_time == flush, $sformatf("%s: model flushed in cycle %0d", what, predictor.flush_time));
  rv_len = new_len;
  rv_depth = new_depth;
  rv_retimings++;
  apb_expect(A_STATUS, 32'h0, 32'h0000_004E, {what, ": no marker, frame, lock or skew error"});

  // the re-timed crossings leave the block
  rx_wait_until(new_start + 9 * 2 + 12);
  edge_check_flags();
  apb_expect(A_TIMING_STATUS, {4'h0, 12'(new_len), 8'h0, 4'(new_depth), 4'h1}, 32'h0FFF_00F3,
             {what, ": new timing in force"});
  for (int w = 0; w < 6; w++) begin
    bit [31:0] skews;
    for (int i = 0; i < 8; i++) skews[4 * i +: 4] = 4'(new_skew[8 * w + i]);
    apb_expect(A_LANE_SKEW0 + 4 * w, skews, 32'hFFFF_FFFF, $sformatf("%s: LANE_SKEW%0d of the relock", what, w));
  end
  expect_lanes_locked({48{1'b1}}, {what, ": every lane locked again"});
  for (int l = 0; l < REF_LANES; l++) rx_expect_lane_locked(l, 1, {what, ": after the re-timing"});
endtask

// FOUND CASES
// ORBIT_LEN 5 and ALIGN_DEPTH 7 with lane 6 at skew 6 and every other lane at skew l mod 5.
// ORBIT_LEN 6 and ALIGN_DEPTH 4 are written, the resync comes in P(N)+4 and the marker in
// P(N)+16, so lane 6 gives the verdict of its crossing-N frame (word-8 slot P(N)+14) in
// F = P(N)+17. Then the same with lane 6 at skew 7, the resync in P(N+1)+3 and F = P(N)+18.
localparam int RV_FOUND_LANE = 6;

task automatic test_retime_lower_verdict();
  int     old_skew[REF_LANES];
  int     new_skew[REF_LANES];
  longint n_cycle;
  longint flush;
  int     resync_after;
  string  what;
  what = "retime_lower_verdict";
  for (int l = 0; l < REF_LANES; l++) old_skew[l] = l % 5;
  old_skew[RV_FOUND_LANE] = 6;
  rv_start(5, 7, old_skew, 6);
  wait_cycles(9 * 5);

  for (int found = 0; found < 2; found++) begin
    string case_what;
    case_what = $sformatf("lane %0d at skew %0d, ALIGN_DEPTH 7 to 4", RV_FOUND_LANE, 6 + found);
    for (int l = 0; l < REF_LANES; l++) new_skew[l] = rv_fit_skew(old_skew[l], 4);
    rv_retime(6, 4, new_skew, 2 + found, 17 + found, 1 - found, (found == 0) ? 4 : 3, found, case_what, n_cycle,
              flush, resync_after);
    check(flush == n_cycle + 8 + longint'(old_skew[RV_FOUND_LANE]) + 3,
          $sformatf("%s: flush in the verdict cycle of the crossing-N frame", case_what));
    check(resync_after == found, $sformatf("%s: resync in crossing N+%0d", case_what, resync_after));
    wait_cycles(9 * 6);

    // back to ORBIT_LEN 5 and ALIGN_DEPTH 7, with lane 6 at skew 7 for the second case
    if (found == 0) begin
      old_skew[RV_FOUND_LANE] = 7;
      rv_retime(5, 7, old_skew, 0, 12, 0, 0, 2, "back to ALIGN_DEPTH 7", n_cycle, flush, resync_after);
      wait_cycles(9 * 5);
    end
  end
  check(rv_retimings == 3, $sformatf("%s: %0d re-timings", what, rv_retimings));
  edge_end_checks(what);
endtask

// SWEEP
// For each pair of old and new ALIGN_DEPTH, lane l sends at skew l mod (A+1), so every skew up
// to the old depth is present, and the flush is placed on P(N)+12 up to P(N)+A+15. That puts F
// from four cycles before to four cycles after the crossing-N verdict (P(N)+s+11) of every
// skew s from 5 up to the old depth. Before each trial the block is re-timed back to the old
// registers. The last two pairs raise ALIGN_DEPTH and keep it, as controls.
localparam int RV_PAIRS = 6;
localparam int RV_SPAN  = 4;   // cycles either side of a verdict

bit rv_hit[RV_PAIRS][9][2 * RV_SPAN + 1];   // flush at verdict+d of a locked frame at skew s

task automatic test_retime_lower_sweep();
  int     old_depth[RV_PAIRS] = '{8, 8, 7, 8, 7, 8};
  int     new_depth[RV_PAIRS] = '{4, 0, 4, 6, 8, 8};
  int     old_len[RV_PAIRS]   = '{5, 6, 5, 7, 5, 6};
  int     new_len[RV_PAIRS]   = '{6, 5, 6, 5, 6, 5};
  int     old_skew[REF_LANES];
  int     new_skew[REF_LANES];
  longint n_cycle;
  longint flush;
  int     resync_after;
  int     trial;
  string  what;
  what = "retime_lower_sweep";
  for (int l = 0; l < REF_LANES; l++) old_skew[l] = l % (old_depth[0] + 1);
  rv_start(old_len[0], old_depth[0], old_skew, 7);
  trial = 0;

  for (int p = 0; p < RV_PAIRS; p++) begin
    for (int l = 0; l < REF_LANES; l++) begin
      old_skew[l] = l % (old_depth[p] + 1);
      new_skew[l] = rv_fit_skew(old_skew[l], new_depth[p]);
    end
    for (int offset = 12; offset <= old_depth[p] + 15; offset++) begin
      string trial_what;
      if (rv_depth != old_depth[p] || rv_len != old_len[p] || !rv_same_skews(old_skew))
        rv_retime(old_len[p], old_depth[p], old_skew, (trial + 1) % old_len[p], 12 + (7 * trial) % 12, trial % 2,
                  5 * trial + 1, trial + 1, $sformatf("back to ALIGN_DEPTH %0d", old_depth[p]), n_cycle, flush,
                  resync_after);
      trial_what = $sformatf("ALIGN_DEPTH %0d to %0d, F = P(N)+%0d", old_depth[p], new_depth[p], offset);
      rv_retime(new_len[p], new_depth[p], new_skew, trial % old_len[p], offset, trial % 2, 3 * trial, trial,
                trial_what, n_cycle, flush, resync_after);

      // verdicts of locked frames near F, crossing N+k
      for (int s = 0; s <= old_depth[p]; s++)
        for (int k = -1; k <= resync_after; k++) begin
          longint d;
          d = flush - (n_cycle + 9 * longint'(k) + longint'(s) + 11);
          if (d >= -RV_SPAN && d <= RV_SPAN) rv_hit[p][s][d + RV_SPAN] = 1'b1;
        end
      trial++;
    end
  end

  for (int p = 0; p < RV_PAIRS; p++)
    for (int s = 5; s <= old_depth[p]; s++)
      for (int d = -RV_SPAN; d <= RV_SPAN; d++)
        check(rv_hit[p][s][d + RV_SPAN],
              $sformatf("%s: ALIGN_DEPTH %0d to %0d, flush at verdict%s%0d of a locked lane at skew %0d", what,
                        old_depth[p], new_depth[p], (d < 0) ? "-" : "+", (d < 0) ? -d : d, s));
  $display("%s: %0d trials, %0d re-timings", what, trial, rv_retimings);
  edge_end_checks(what);
endtask

`MZG_TOP_TEST("retime_lower_verdict", test_retime_lower_verdict())
`MZG_TOP_TEST("retime_lower_sweep", test_retime_lower_sweep())
