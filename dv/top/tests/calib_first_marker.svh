// CALIBRATION WRITE TAKING EFFECT IN THE MARKER CYCLE THAT FIRST ESTABLISHES TIMING
// Timing does not run yet in the marker cycle, so the entry is applied at the end of that
// cycle and crossing 0 is calibrated with it. The entry is aimed at the largest tower of
// crossing 0, so the frame of crossing 0 differs from one made with the old table. One round
// writes a CALIB_FACTOR entry after the first reset, a second a BIN_EDGE entry after another.

// Eta ring and raw ET of the largest unsaturated tower of source crossing k
function automatic void calib_target_tower(longint k, output int eta, output int et);
  bit [15:0] grid[REF_ETA][REF_PHI];
  sources.grid_of(k, grid);
  eta = 0;
  et = 0;
  for (int e = 0; e < REF_ETA; e++)
    for (int p = 0; p < REF_PHI; p++)
      if (int'(grid[e][p][9:0]) > et && grid[e][p][9:0] != 10'h3FF) begin
        eta = e;
        et = int'(grid[e][p][9:0]);
      end
endfunction

function automatic int calib_bin_of(int et);
  int bin;
  bin = 0;
  for (int i = 0; i < 15; i++) if (int'(predictor.calib_table.bin_edge[i]) <= et) bin++;
  return bin;
endfunction

// One round: the marker planned in cycle marker, the write aimed to take effect in it
task automatic calib_marker_round(bit bin_edge, longint marker, longint source_crossing);
  int          eta;
  int          et;
  int          bin;
  int          new_bin;
  int          edge_index;
  int unsigned addr;
  bit [31:0]   value;
  longint      done[$];
  mzg_ref_regs old_regs;
  mzg_ref_out  first;
  mzg_ref_crossing old_table;
  bit          differs;
  string       what;

  what = bin_edge ? "BIN_EDGE" : "CALIB_FACTOR";
  calib_target_tower(source_crossing, eta, et);
  check(et > 0, $sformatf("%s round: crossing 0 has a tower to calibrate (ET %0d at eta %0d)", what, et, eta));
  bin = calib_bin_of(et);
  if (!bin_edge) begin
    addr = A_CALIB_FACTOR + 4 * (16 * eta + bin);
    value = 32'(predictor.calib_table.factor[eta][bin] == 12'd768 ? 640 : 768);
  end else begin
    // move the tower one bin down, or up from bin 0, onto a factor that differs
    if (bin > 0) begin
      edge_index = bin - 1;
      value = 32'(et + 1);
      new_bin = bin - 1;
    end else begin
      edge_index = 0;
      value = 32'(et);
      new_bin = 1;
    end
    apb_write(A_CALIB_FACTOR + 4 * (16 * eta + new_bin),
              32'(predictor.calib_table.factor[eta][bin] == 12'd768 ? 640 : 768));
    addr = A_BIN_EDGE + 4 * edge_index;
  end
  while (predictor.calib_holding()) @(negedge clk);
  old_regs = new();
  old_regs.copy_from(predictor.regs_in_use);
  check(!predictor.running, $sformatf("%s round: timing not yet established before the marker", what));

  // the write, then reads across its apply cycle
  calib_run('{1, 0, 0, 0, 0, 0}, '{addr, addr, addr, addr, addr, addr}, '{value, 0, 0, 0, 0, 0}, marker + 1,
            3, -1, 0, done);
  check(done.size() > 0 && done[0] == marker + 1,
        $sformatf("%s write completed in cycle %0d, one cycle after the marker in %0d", what,
                  done.size() > 0 ? done[0] : -1, marker));
  check(predictor.running && predictor.p0_time == marker + 1,
        $sformatf("%s round: timing established by the marker in cycle %0d", what, marker));
  check(predictor.calib_first_marker == 1 && !predictor.calib_holding(),
        $sformatf("%s round: the model applied the entry at the end of the marker cycle (%0d such entries)", what,
                  predictor.calib_first_marker));

  // crossing 0 against a copy made with the table from before the write
  wait_cycles(predictor.align_in_force + 8 + 20);
  first = null;
  foreach (expected_frames[i]) if (first == null && expected_frames[i].p_time == marker + 1) first = expected_frames[i];
  check(first != null, $sformatf("%s round: model frame of crossing 0 waiting for the output", what));
  if (first != null) begin
    if (bin_edge) check(first.regs.bin_edge[edge_index] == value[9:0], "BIN_EDGE round: crossing 0 uses the edge written in the marker cycle");
    else check(first.regs.factor[eta][bin] == value[11:0], "CALIB_FACTOR round: crossing 0 uses the factor written in the marker cycle");
    old_table = recompute(first, old_regs);
    differs = 0;
    for (int i = 0; i < 2; i++)
      for (int j = 0; j < 9; j++) if (old_table.out[i][j] != first.words[i][j]) differs = 1;
    check(differs, $sformatf("%s round: crossing 0 differs from its frame with the old table", what));
  end
  swap_soon();
  wait_cycles(2 * ORBIT_CYCLES);
endtask

task automatic test_calib_first_marker();
  mzg_ref_bank bank;
  longint      marker;
  bank = new();
  track_transfers = 1;

  // first round from the reset of the bench
  configure(ORBIT, 5);
  random_skews(5);
  random_model(test_rng, bank, 1);
  load_model(bank);
  start_traffic(80);
  calib_marker_round(0, sources.p0 - 1, 0);

  // second round after a reset, with the sources running on
  auto_markers = 0;
  reset_device(3);
  configure(ORBIT, 5);
  load_model(bank);
  marker = next_crossing_cycle(0, 80) - 1;
  markers_from = marker;
  auto_markers = 1;
  calib_marker_round(1, marker, sources.abs_of(marker + 1));

  track_transfers = 0;
  common_end_checks();
  drain_outputs();
endtask

`MZG_TOP_TEST("calib_first_marker", test_calib_first_marker())
