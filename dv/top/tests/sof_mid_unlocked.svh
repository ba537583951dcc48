// SOF IN WORD SLOTS 1 TO 7 ON LANES THAT ARE NOT LOCKED
// A frame n words early puts its sof in word slot 9-n of the frame before it. On an unlocked
// lane that frame is dropped without a class and the sof starts the early frame, which locks
// the lane when it is a good marker frame. A locked lane takes the same sof as a sof at
// another phase. Uses the helpers of early_sof_unlocked.

// n words early from crossing k on, so the sof lands in word slot 9-n of frame k-1
task automatic sof_mid_jump(int lane, longint k, int words);
  for (int i = 0; i < words; i++) sources.set_fault(lane, k, FAULT_EARLY_SLIP);
endtask

// The model saw the case: frames dropped by a sof in word slots 1 to 7 while the lane was not locked
function automatic void expect_mid_sof(int lane, int count, int slot, string what);
  check(predictor.lanes[lane].mid_sof_unlocked == count,
        $sformatf("%s: model dropped %0d frames on lane %0d, expected %0d", what,
                  predictor.lanes[lane].mid_sof_unlocked, lane, count));
  if (slot >= 0)
    check(predictor.lanes[lane].mid_sof_slots == 8'(1 << slot),
          $sformatf("%s: lane %0d dropped frames at word slots %08b, expected slot %0d", what, lane,
                    predictor.lanes[lane].mid_sof_slots, slot));
endfunction

task automatic test_sof_mid_unlocked();
  mzg_ref_bank bank;
  int from_reset[$];
  int before_marker[$];
  int at_marker[$];
  int mid_orbit;
  int locked_lane;
  int slipped[$];
  int quiet_lanes[$];
  int words[int];
  bank = new();
  from_reset = '{1, 2, 3, 4, 5, 6, 7};
  before_marker = '{12, 13, 14};
  at_marker = '{20, 21};
  mid_orbit = 30;
  locked_lane = 40;
  slipped = '{locked_lane};
  configure(ORBIT, 8);
  random_skews(8);
  foreach (from_reset[i]) sources.skew[from_reset[i]] = 8;
  foreach (before_marker[i]) sources.skew[before_marker[i]] = 8;
  foreach (at_marker[i]) sources.skew[at_marker[i]] = 8;
  sources.skew[mid_orbit] = 6;
  sources.skew[locked_lane] = 7;
  random_model(test_rng, bank, 1);
  load_model(bank);
  start_traffic(40);

  // first orbit from reset: crossing 1 two to eight words early, so the marker frame is dropped
  // with the sof in each of slots 7 down to 1
  foreach (from_reset[i]) begin
    words[from_reset[i]] = i + 2;
    sof_mid_jump(from_reset[i], 1, i + 2);
  end
  // after the resync: a mid-orbit frame, the marker frame, and the frame after the marker frame
  words[mid_orbit] = 6;
  sof_mid_jump(mid_orbit, ORBIT + 30, 6);
  words[12] = 3;
  words[13] = 5;
  words[14] = 8;
  foreach (before_marker[i]) sof_mid_jump(before_marker[i], 2 * ORBIT, words[before_marker[i]]);
  words[20] = 4;
  words[21] = 7;
  foreach (at_marker[i]) sof_mid_jump(at_marker[i], 2 * ORBIT + 1, words[at_marker[i]]);
  // a locked lane three words early in mid-orbit
  sof_mid_jump(locked_lane, 3 * ORBIT + 10, 3);
  // resync in crossing 20 of the second orbit; the marker that follows agrees
  schedule_fc(sources.p0 + 9 * (ORBIT + 20) + 4, 2);
  swap_soon();

  // first orbit: the dropped marker frame did not lock its lane
  wait_crossing(5);
  foreach (from_reset[i])
    expect_mid_sof(from_reset[i], 1, 9 - words[from_reset[i]], "marker frame dropped on a lane never locked");
  check(lock_mask() == lanes_except(from_reset), "model leaves lanes 1 to 7 unlocked in the first orbit");
  expect_lanes_locked(lanes_except(from_reset), "lanes with a dropped first marker frame not locked");
  expect_no_counts(from_reset, "dropped frame on a lane never locked");
  foreach (from_reset[i]) expect_model_skew(from_reset[i], 0, "lane never locked");
  expect_skews(5, "lanes 1 to 7 not locked since reset read 0");
  apb_expect(A_STATUS, 32'h0, 32'h0000_000C, "no bad frame or lock loss flagged for unlocked lanes");

  // second orbit: locked at the next marker frame, at the new skew
  wait_crossing(ORBIT + 5);
  check(lock_mask() == {48{1'b1}}, "model locks every lane at the second marker frame");
  expect_lanes_locked({48{1'b1}}, "every lane locked in the second orbit");
  foreach (from_reset[i])
    expect_model_skew(from_reset[i], 8 - words[from_reset[i]], "lane locked after a dropped marker frame");
  expect_skews(ORBIT + 5, "skews after the first orbit, two to eight less on lanes 1 to 7");

  check(predictor.cycle < sources.p0 + 9 * (ORBIT + 20), "second-orbit checks done before the resync");
  wait_crossing(ORBIT + 36);
  check(lock_mask() == '0, "model unlocks every lane after the resync");
  expect_lanes_locked('0, "every lane unlocked after the resync");
  expect_lane_skews("every lane keeps its skew after the resync");

  // third orbit: the early marker frame locks its lane, the dropped one does not
  wait_crossing(2 * ORBIT + 5);
  expect_mid_sof(mid_orbit, 1, 9 - words[mid_orbit], "mid-orbit frame dropped on a lane unlocked by the resync");
  foreach (before_marker[i])
    expect_mid_sof(before_marker[i], 1, 9 - words[before_marker[i]], "frame before the marker frame dropped");
  foreach (at_marker[i])
    expect_mid_sof(at_marker[i], 1, 9 - words[at_marker[i]], "marker frame dropped on a lane unlocked by the resync");
  foreach (from_reset[i]) expect_mid_sof(from_reset[i], 1, -1, "no further frame dropped");
  check(lock_mask() == lanes_except(at_marker), "model locks every lane but 20 and 21 in the third orbit");
  expect_lanes_locked(lanes_except(at_marker), "lanes 20 and 21 unlocked after a dropped marker frame");
  foreach (before_marker[i])
    expect_model_skew(before_marker[i], 8 - words[before_marker[i]], "early marker frame locks at its own skew");
  foreach (at_marker[i]) expect_model_skew(at_marker[i], 8, "lane unlocked by the resync keeps its old skew");
  expect_skews(2 * ORBIT + 5, "new skew after an early marker frame, lanes 20 and 21 at the old one");
  quiet_lanes = {from_reset, before_marker, at_marker};
  quiet_lanes.push_back(mid_orbit);
  expect_no_counts(quiet_lanes, "dropped frames on unlocked lanes");
  apb_expect(A_STATUS, 32'h0, 32'h0000_000C, "no bad frame or lock loss flagged for unlocked lanes");
  check(predictor.status[ST_BAD_FRAME] == 0 && predictor.status[ST_LOCK_LOST] == 0,
        "model flags no bad frame or lock loss");

  // fourth orbit: lanes 20 and 21 locked at the new skew, then the locked lane slips
  wait_crossing(3 * ORBIT + 5);
  check(lock_mask() == {48{1'b1}}, "model locks every lane in the fourth orbit");
  expect_lanes_locked({48{1'b1}}, "every lane locked in the fourth orbit");
  foreach (at_marker[i]) expect_model_skew(at_marker[i], 8 - words[at_marker[i]], "lane locked after a dropped marker frame");
  expect_skews(3 * ORBIT + 5, "lanes 20 and 21 at the new skew");
  wait_crossing(3 * ORBIT + 20);
  check(predictor.class_count[locked_lane][CLS_SLIPPED] == 1, "model counts the slipped frame of the locked lane");
  expect_mid_sof(locked_lane, 0, -1, "the locked lane drops no frame");
  check(lock_mask() == lanes_except(slipped), "model leaves the slipped lane unlocked");
  expect_lanes_locked(lanes_except(slipped), "lane 40 unlocked after the sof at another phase");
  expect_counters_match_model(locked_lane);
  apb_expect(A_STATUS, 32'(predictor.status), 32'h0000_000C, "bad frame and lock loss of the locked lane");

  // fifth orbit: the slipped lane locked again at the new skew
  wait_crossing(4 * ORBIT + 5);
  check(lock_mask() == {48{1'b1}}, "model locks every lane in the fifth orbit");
  expect_lanes_locked({48{1'b1}}, "every lane locked in the fifth orbit");
  expect_model_skew(locked_lane, 4, "locked lane after the slip");
  expect_skews(4 * ORBIT + 5, "every lane at its new skew");
  expect_no_counts(quiet_lanes, "dropped frames on unlocked lanes");
  expect_counters_match_model(locked_lane);
  check(predictor.status[ST_BAD_FRAME] == 1 && predictor.status[ST_LOCK_LOST] == 1,
        "model flags the locked lane's slipped frame and lock loss");
  check(skew_reads_never_locked > 0, "LANE_SKEW read of a lane not locked since reset");
  check(skew_reads_kept > 0, "LANE_SKEW read of a lane unlocked after a lock at a nonzero skew");
  wait_cycles(ORBIT_CYCLES);
  common_end_checks();
  drain_outputs();
endtask

`MZG_TOP_TEST("sof_mid_unlocked", test_sof_mid_unlocked())
