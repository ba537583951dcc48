localparam int ORBIT = 40;
localparam int ORBIT_CYCLES = 9 * ORBIT;

// COMMON START
// Reset is already released. Configures timing, loads a model that goes live at crossing 0
// and starts the sources.
task automatic bring_up(int align_depth, int max_skew, int wp_style, mzg_ref_bank bank);
  configure(ORBIT, align_depth);
  random_skews(max_skew);
  random_model(test_rng, bank, wp_style);
  load_model(bank);
  start_traffic(40);
  swap_soon();
endtask

// Swap a few crossings ahead once timing runs. The test registers covers a swap named
// before timing is established.
task automatic swap_soon();
  wait_for_step();
  while (!predictor.running) @(predictor_stepped);
  apb_write(A_MODEL_SWAP, 32'((predictor.crossing + 3) % predictor.orbit_len_in_force));
endtask

task automatic drain_outputs();
  sources_on = 1;
  wait_cycles(predictor.anchor() + 30);
endtask

task automatic common_end_checks();
  bit [STATUS_BITS-1:0] enables;
  apb_expect(A_TAG_ERR_COUNT, 32'h0, 32'h0000_FFFF, "no tag errors");
  apb_expect(A_STATUS, 32'h0, 32'h0000_0001, "STATUS tag-error bit clear");
  enables = predictor.irq_enable;
  apb_write(A_IRQ_ENABLE, 32'h1);
  wait_cycles(9);
  if (irq !== 1'b0) fail("no interrupt with the tag-error bit enabled", 1);
  else pass("no interrupt with the tag-error bit enabled");
  apb_write(A_IRQ_ENABLE, 32'(enables));
endtask

// CLEAN TRAFFIC
task automatic test_clean(int align_depth);
  mzg_ref_bank bank;
  bank = new();
  // thresholds and calibration differ per depth so each run covers other settings
  if (align_depth == 4) begin
    apb_write(A_SEED_THR, 32'd12);
    apb_write(A_NOISE_THR, 32'd3);
    apb_write(A_HT_THR, 32'd40);
    apb_write(A_WP_SEL, 32'd2);
    for (int n = 0; n < 48; n++)
      apb_write(A_CALIB_FACTOR + 4 * test_rng.below(REF_ETA * 16), 32'(test_rng.below(4096)));
    for (int i = 0; i < 15; i++) apb_write(A_BIN_EDGE + 4 * i, 32'(test_rng.below(1024)));
  end else if (align_depth == 8) begin
    apb_write(A_SEED_THR, 32'd6);
    apb_write(A_NOISE_THR, 32'd1);
    apb_write(A_HT_THR, 32'd100);
    apb_write(A_WP_SEL, 32'd3);
  end
  bring_up(align_depth, align_depth, 1, bank);
  wait_cycles(ORBIT_CYCLES);
  apb_expect(A_LATENCY, {16'h0, 8'(align_depth + SPEC_D_OFFSET), 8'(SPEC_L)}, 32'h0000_FFFF, "LATENCY");
  apb_expect(A_TIMING_STATUS, {4'h0, 12'(ORBIT), 8'h0, 4'(align_depth), 4'h1}, 32'h0FFF_00F3,
             "TIMING_STATUS running");
  expect_lanes_locked({48{1'b1}}, "every lane locked");
  for (int l = 0; l < REF_LANES; l++) expect_model_skew(l, sources.skew[l], "clean traffic");
  expect_lane_skews("LANE_SKEW");
  wait_cycles(3 * ORBIT_CYCLES);
  wait_for_step();
  wait_cycles(int'(next_crossing_cycle(ORBIT / 2, 0) - predictor.cycle));
  for (int k = 0; k < 4; k++)
    apb_expect(A_RATE_COUNT0 + 4 * k, 32'(predictor.rate_count[k]), 32'hFFFF_FFFF, $sformatf("RATE_COUNT%0d", k));
  common_end_checks();
  apb_expect(A_STATUS, 32'h0, 32'h0000_004E, "no marker, frame, lock or skew error");
  check(irq === 1'b0, "no interrupt while IRQ_ENABLE is zero");
  drain_outputs();
  check(n_compared >= 3 * ORBIT, $sformatf("%0d crossings compared", n_compared));
endtask

// FIXED LATENCY OVER OCCUPANCY, MASKS AND MODELS
task automatic test_latency();
  mzg_ref_bank first;
  mzg_ref_bank second;
  bit [47:0] mask;
  first = new();
  second = new();
  sources.style_mix = 0;
  sources.style = SCENE_EMPTY;
  bring_up(6, 6, 0, first);
  wait_cycles(ORBIT_CYCLES);

  // every crossing full, every candidate passes working point 0
  sources.style = SCENE_FULL;
  full_crossings = 0;
  wait_cycles(2 * ORBIT_CYCLES);
  check(full_crossings >= ORBIT, $sformatf("%0d crossings carried 36 candidates back to back", full_crossings));

  // masks change under traffic
  mask = '0;
  mask[5] = 1;
  mask[30] = 1;
  mask[44] = 1;
  apb_write(A_LANE_MASK0, mask[31:0]);
  apb_write(A_LANE_MASK1, {16'h0, mask[47:32]});
  sources.style_mix = 1;
  wait_cycles(ORBIT_CYCLES);

  // thresholds, working point and calibration in traffic
  apb_write(A_WP_SEL, 32'd1);
  apb_write(A_SEED_THR, 32'd4);
  apb_write(A_NOISE_THR, 32'd2);
  apb_write(A_HT_THR, 32'd30);
  for (int n = 0; n < 16; n++)
    apb_write(A_CALIB_FACTOR + 4 * test_rng.below(REF_ETA * 16), 32'(test_rng.below(4096)));
  apb_write(A_BIN_EDGE + 4 * 2, 32'd40);
  wait_cycles(ORBIT_CYCLES);

  // another model with other working points
  random_model(test_rng, second, 1);
  load_model(second);
  apb_write(A_MODEL_SWAP, 32'(sources.tag_of(sources.abs_of(predictor.cycle)) + 20) % ORBIT);
  wait_cycles(2 * ORBIT_CYCLES);
  common_end_checks();
  check(predictor.swaps_fired == 2, $sformatf("%0d swaps fired", predictor.swaps_fired));
  drain_outputs();
endtask

// MODEL LOAD AND SWAPS
task automatic test_swap();
  mzg_ref_bank first;
  mzg_ref_bank second;
  mzg_ref_bank third;
  bit [31:0] status;
  int target;
  first = new();
  second = new();
  third = new();
  configure(ORBIT, 4);
  random_skews(4);

  // before any swap both banks are invalid
  apb_expect(A_MODEL_STATUS, 32'h0, 32'h0000_00FF, "MODEL_STATUS after reset");
  apb_write(A_MODEL_SWAP, 32'h0, 1);
  apb_write(A_MODEL_CANCEL, 32'h0, 1);
  start_traffic(40);
  wait_cycles(ORBIT_CYCLES);

  // first load, a failing check, then the right CRC
  random_model(test_rng, first, 1);
  load_model(first, 0);
  apb_write(A_MODEL_SWAP, 32'h0, 1);
  apb_write(A_MODEL_EXP_CRC, first.crc32());
  apb_write(A_MODEL_CHECK, 32'h1);
  wait_cycles(2 * REF_IMAGE_WORDS + 200);
  apb_expect(A_MODEL_STATUS, 32'h14, 32'h0000_00FC, "shadow sealed after a passing check");
  readback_model(first, 4);
  apb_expect(A_MODEL_STATUS, 32'h04, 32'h0000_0004, "reads keep the seal");
  apb_write(A_MODEL_SWAP, 32'(ORBIT), 1);
  target = (sources.tag_of(sources.abs_of(predictor.cycle)) + 12) % ORBIT;
  apb_write(A_MODEL_SWAP, 32'(target));
  apb_expect(A_MODEL_STATUS, {4'h0, 12'(target), 16'h0040}, 32'h0FFF_0040, "swap pending");
  apb_write(A_MODEL_NODE, 32'h1, 1);
  apb_write(A_MODEL_CHECK, 32'h1, 1);
  apb_write(A_MODEL_SWAP, 32'(target), 1);
  apb_write(A_MODEL_CANCEL, 32'h0);
  apb_write(A_MODEL_CANCEL, 32'h0, 1);
  target = (sources.tag_of(sources.abs_of(predictor.cycle)) + 15) % ORBIT;
  apb_write(A_MODEL_SWAP, 32'(target));
  wait_cycles(2 * ORBIT_CYCLES);
  apb_expect(A_MODEL_STATUS, 32'h2, 32'h0000_0042, "active bank valid, nothing pending");
  apb_expect(A_STATUS, 32'h100, 32'h0000_0100, "swap fired");
  apb_write(A_STATUS, 32'h100);
  apb_write(A_MODEL_CANCEL, 32'h0, 1);
  check(predictor.swaps_fired == 1, "first swap fired in the model");

  // second model mid-run
  random_model(test_rng, second, 0);
  load_model(second);
  target = (sources.tag_of(sources.abs_of(predictor.cycle)) + 10) % ORBIT;
  apb_write(A_MODEL_SWAP, 32'(target));
  wait_cycles(ORBIT_CYCLES);
  check(predictor.swaps_fired == 2, "second swap fired in the model");

  // third, named for a crossing that has already entered the engines, so it waits an orbit
  random_model(test_rng, third, 1);
  load_model(third);
  target = (sources.tag_of(sources.abs_of(predictor.cycle)) + ORBIT - 5) % ORBIT;
  apb_write(A_MODEL_SWAP, 32'(target));
  wait_cycles(200);
  check(predictor.swaps_fired == 2, "swap for a passed crossing still pending in the model");
  apb_expect(A_MODEL_STATUS, 32'h40, 32'h0000_0040, "swap for a passed crossing still pending");
  wait_cycles(ORBIT_CYCLES);
  check(predictor.swaps_fired == 3, "third swap fired in the model an orbit later");
  check(bank_sensitive > 0, $sformatf("%0d crossings would differ under the other bank", bank_sensitive));
  common_end_checks();
  drain_outputs();
endtask

// BAD FRAMES
task automatic test_bad_frames();
  mzg_ref_bank bank;
  longint k;
  int expected[REF_LANES][5];
  for (int l = 0; l < REF_LANES; l++)
    for (int c = 0; c < 5; c++) expected[l][c] = 0;
  bank = new();
  configure(ORBIT, 8);
  random_skews(6);
  random_model(test_rng, bank, 1);
  load_model(bank);
  sources.hot_faults = 1;
  start_traffic(40);
  swap_soon();

  // faults in the second orbit, clear of the marker frames
  k = ORBIT + 5;
  sources.set_fault(3, k, FAULT_BIT_ERROR);              expected[3][CLS_CORRUPTED]++;
  sources.set_fault(10, k + 1, FAULT_STALE);             expected[10][CLS_STALE]++;
  for (int i = 0; i < 3; i++) sources.set_fault(20, k + 2 + i, FAULT_STALE);
  expected[20][CLS_STALE]++;
  expected[20][CLS_REPEATED] += 2;
  sources.set_fault(25, k + 3, FAULT_SLIP_PLUS);         expected[25][CLS_SLIPPED]++;
  sources.set_fault(30, k + 4, FAULT_SLIP_MINUS);        expected[30][CLS_SLIPPED]++;
  sources.set_fault(40, k + 5, FAULT_LOSS);
  sources.set_fault(40, k + 6, FAULT_LOSS);              expected[40][CLS_LOST] += 2;
  sources.set_fault(7, k + 7, FAULT_LANE_ID);            expected[7][CLS_CORRUPTED]++;
  sources.set_fault(15, k + 8, FAULT_WORD_SLIP);         expected[15][CLS_LOST]++;
  for (int i = 0; i < 5; i++) sources.set_fault(33, k + 9 + i, FAULT_STALE);
  expected[33][CLS_STALE]++;
  expected[33][CLS_REPEATED] += 3;
  for (int i = 0; i < 3; i++) sources.set_fault(12 + i, k + 12, FAULT_BIT_ERROR);
  for (int i = 0; i < 3; i++) expected[12 + i][CLS_CORRUPTED]++;

  wait_cycles(2 * ORBIT_CYCLES + 100);
  for (int l = 0; l < REF_LANES; l++) begin
    bit touched;
    touched = 0;
    for (int c = 0; c < 5; c++) if (expected[l][c] != 0 || predictor.class_count[l][c] != 0) touched = 1;
    if (touched) begin
      for (int c = 0; c < 5; c++) begin
        check(predictor.class_count[l][c] == expected[l][c],
              $sformatf("model counts lane %0d class %0d: %0d, the source injected %0d", l, c,
                        predictor.class_count[l][c], expected[l][c]));
        apb_expect(A_LANE_ERR + 4 * (8 * l + c), 32'(expected[l][c]), 32'h0000_FFFF,
                   $sformatf("lane %0d class %0d counter", l, c));
      end
    end
  end
  apb_expect(A_LANE_ERR + 4 * (8 * 0 + 0), 32'h0, 32'h0000_FFFF, "clean lane 0 lost counter");
  apb_expect(A_STATUS, 32'h0C, 32'h0000_000C, "bad frame and lock lost flagged");
  apb_write(A_IRQ_ENABLE, 32'h4);
  wait_cycles(2);
  check(irq === 1'b1, "interrupt for an enabled bad-frame bit");
  apb_write(A_STATUS, 32'h1FF);
  wait_cycles(2);
  check(irq === 1'b0, "interrupt drops when the bit is cleared");
  apb_expect(A_STATUS, 32'h0, 32'h0000_000C, "bad frame and lock lost cleared");
  apb_write(A_IRQ_ENABLE, 32'h0);

  // lanes 15 and 33 lost lock and take it again at the next marker frame
  wait_cycles(ORBIT_CYCLES);
  expect_lanes_locked({48{1'b1}}, "every lane locked again");
  check(leak_visible > 0, $sformatf("%0d crossings would show leaked bad-frame towers in total ET", leak_visible));
  apb_write(A_COUNTER_CLEAR, 32'h1);
  apb_expect(A_LANE_ERR + 4 * (8 * 3 + CLS_CORRUPTED), 32'h0, 32'h0000_FFFF, "counters cleared");
  common_end_checks();
  drain_outputs();
endtask

// RESET IN MID-TRAFFIC
task automatic test_reset();
  mzg_ref_bank bank;
  bit [31:0] data;
  bit err;
  int low_cycles;
  bank = new();
  bring_up(4, 4, 1, bank);
  wait_cycles(ORBIT_CYCLES + 9 * 7 + int'(test_rng.below(9)));

  // reset alone; the sources keep sending and no marker comes until the block is set up
  auto_markers = 0;
  reset_device(5);
  // first cycle after reset: a link word is on the lanes and an APB read starts
  apb_bus.psel    = 1'b1;
  apb_bus.penable = 1'b0;
  apb_bus.pwrite  = 1'b0;
  apb_bus.paddr   = 16'(A_ID);
  @(negedge clk);
  apb_bus.penable = 1'b1;
  low_cycles = 0;
  do begin
    @(posedge clk);
    if (apb_bus.pready !== 1'b1) low_cycles++;
  end while (apb_bus.pready !== 1'b1 && low_cycles < 100);
  data = apb_bus.prdata;
  err = apb_bus.pslverr === 1'b1;
  @(negedge clk);
  apb_bus.psel = 1'b0;
  apb_bus.penable = 1'b0;
  check(data == ID_VALUE && !err, $sformatf("ID read across the reset release: %08h err %0b", data, err));
  check(low_cycles >= 1, $sformatf("PREADY low for %0d cycles after the release", low_cycles));

  apb_expect(A_ORBIT_LEN, 32'd3564, 32'h0000_0FFF, "ORBIT_LEN reset value");
  apb_expect(A_ALIGN_DEPTH, 32'd8, 32'h0000_000F, "ALIGN_DEPTH reset value");
  apb_expect(A_TIMING_STATUS, 32'h0, 32'h0000_0003, "timing waits for a marker");
  apb_expect(A_MODEL_STATUS, 32'h0, 32'h0000_00FF, "banks invalid after reset");
  apb_expect(A_SEED_THR, 32'h1, 32'h0000_0FFF, "SEED_THR reset value");
  apb_expect(A_CALIB_FACTOR + 4 * 37, 32'd512, 32'h0000_0FFF, "calibration factor reset value");
  apb_expect(A_BIN_EDGE + 4 * 3, 32'd256, 32'h0000_03FF, "bin edge reset value");
  expect_lanes_locked('0, "no lane locked after reset");
  expect_model_skew(0, 0, "reset");
  expect_lane_skews("LANE_SKEW cleared by reset");
  apb_expect(A_STATUS, 32'h0, 32'h0000_01FF, "STATUS clear after reset");

  // set up again, first crossing with an invalid model, then the model goes live
  configure(ORBIT, 4);
  markers_from = next_crossing_cycle(0, 10) - 1;
  auto_markers = 1;
  wait_cycles(ORBIT_CYCLES);
  load_model(bank);
  apb_write(A_MODEL_SWAP, 32'(0));
  wait_cycles(2 * ORBIT_CYCLES);
  expect_lanes_locked({48{1'b1}}, "lanes locked after reset");
  common_end_checks();
  drain_outputs();
endtask

// RESYNC, ALIGN_DEPTH CHANGE AND A SWAP FOR THE RESYNC CROSSING
task automatic test_resync();
  mzg_ref_bank first;
  mzg_ref_bank second;
  longint at;
  bit [47:0] locks;
  first = new();
  second = new();
  bring_up(4, 4, 1, first);
  wait_cycles(ORBIT_CYCLES + 100);

  // resync in crossing 10: lanes unlock from crossing 11 and re-lock at crossing 0
  wait_for_step();
  at = next_crossing_cycle(10, 0) + 4;
  schedule_fc(at, 2);
  wait_cycles(int'(at - predictor.cycle) + 9 * 5);
  apb_expect(A_TIMING_STATUS, 32'h3, 32'h0000_0003, "armed after resync");
  locks = lock_mask();
  check(locks == '0, "model shows every lane unlocked after resync");
  expect_lanes_locked('0, "lanes unlocked after resync");
  expect_model_skew(0, 4, "resync");
  expect_lane_skews("LANE_SKEW kept after resync");
  wait_cycles(ORBIT_CYCLES);
  apb_expect(A_TIMING_STATUS, 32'h1, 32'h0000_0003, "agreeing marker disarms");
  expect_lanes_locked({48{1'b1}}, "lanes locked again");

  // ALIGN_DEPTH written in traffic is held
  apb_write(A_ALIGN_DEPTH, 32'd6);
  wait_cycles(ORBIT_CYCLES);
  apb_expect(A_TIMING_STATUS, {8'h0, 8'h0, 8'h0, 4'd4, 4'h1}, 32'h0000_00F3, "ALIGN_DEPTH in force unchanged");
  apb_expect(A_LATENCY, {16'h0, 8'(4 + SPEC_D_OFFSET), 8'(SPEC_L)}, 32'h0000_FFFF, "LATENCY before re-timing");
  apb_expect(A_ALIGN_DEPTH, 32'd6, 32'h0000_000F, "ALIGN_DEPTH reads back as written");

  // swap named for the crossing that carries the resync
  random_model(test_rng, second, 0);
  load_model(second);
  at = next_crossing_cycle(25, 20);
  apb_write(A_MODEL_SWAP, 32'd25);
  schedule_fc(at + 3, 2);
  wait_cycles(int'(at - predictor.cycle) + ORBIT_CYCLES);
  check(predictor.swaps_fired == 2, "swap named for the resync crossing fired");
  apb_expect(A_TIMING_STATUS, {8'h0, 8'h0, 8'h0, 4'd6, 4'h1}, 32'h0000_00F3, "re-timed with the new ALIGN_DEPTH");
  apb_expect(A_LATENCY, {16'h0, 8'(6 + SPEC_D_OFFSET), 8'(SPEC_L)}, 32'h0000_FFFF, "LATENCY after re-timing");
  wait_cycles(ORBIT_CYCLES);
  expect_lanes_locked({48{1'b1}}, "lanes locked after re-timing");
  expect_lane_skews("LANE_SKEW after re-timing");
  common_end_checks();
  drain_outputs();
endtask

// MISPLACED FIRST MARKER
task automatic test_misplaced_marker();
  mzg_ref_bank bank;
  longint at;
  bank = new();
  configure(ORBIT, 4);
  random_skews(4);
  random_model(test_rng, bank, 1);
  load_model(bank);

  // the first marker comes five crossings late, so the block runs offset
  aligned_check = 0;
  sources.p0 = predictor.cycle + 40;
  sources_on = 1;
  auto_markers = 1;
  markers_from = sources.p0 + 9 * 5 - 1;
  schedule_fc(markers_from, 1);
  markers_from = sources.p0 + 9 * 6;
  swap_soon();
  wait_cycles(2 * ORBIT_CYCLES);
  expect_lanes_locked('0, "no lane locks on offset timing");
  check(predictor.misplaced_count >= 1, "model counts the misplaced markers");
  apb_expect(A_MISPLACED, 32'(predictor.misplaced_count), 32'h0000_FFFF, "misplaced markers counted");
  apb_expect(A_STATUS, 32'h2, 32'h0000_0002, "misplaced marker flagged");

  // resync, then the next marker re-times
  at = next_crossing_cycle(20, 0);
  schedule_fc(at, 2);
  wait_cycles(ORBIT_CYCLES + 60);
  aligned_check = 1;
  wait_cycles(2 * ORBIT_CYCLES);
  expect_lanes_locked({48{1'b1}}, "lanes locked after correction");
  apb_expect(A_TIMING_STATUS, {8'h0, 8'h0, 8'h0, 4'd4, 4'h1}, 32'h0000_00F3, "running, not armed");
  common_end_checks();
  drain_outputs();
endtask

// MODEL SELF-CHECK
// Checks the reference model against the worked examples and exact arithmetic.
task automatic test_model_selftest();
  bit [31:0] w[9];
  mzg_ref_bank bank;
  mzg_ref_crossing x;
  mzg_ref_regs regs;
  int off_by_one;
  int worst;
  longint expected_cos[4] = '{32610, 31357, 28899, 25330};
  longint expected_sin[4] = '{3212, 9512, 15447, 20788};
  int expected_atan[16] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0};
  expect_frames = 0;

  // CRC worked examples
  for (int j = 0; j < 9; j++) w[j] = '0;
  w[0] = 32'h5;
  w[8] = 32'h0C00;
  check(frame_crc(12'h123, w) == 16'hF5A5, $sformatf("CRC example: %04h", frame_crc(12'h123, w)));
  w[8] = 32'h0E00;
  check(frame_crc(0, w) == 16'h34F5, $sformatf("CRC example with marker: %04h", frame_crc(0, w)));
  bank = new();
  predictor.clear_bank(bank);
  check(bank.crc32() == 32'h26AA_27F3, $sformatf("CRC-32 of an empty bank: %08h", bank.crc32()));

  // constants
  for (int c = 0; c < 4; c++) begin
    check(cos_const(c) == expected_cos[c], $sformatf("cos constant %0d: %0d", c, cos_const(c)));
    check(sin_const(c) == expected_sin[c], $sformatf("sin constant %0d: %0d", c, sin_const(c)));
  end
  for (int i = 0; i < 16; i++)
    check(atan_const(i) == expected_atan[i], $sformatf("atan constant %0d: %0d", i, atan_const(i)));
  check(recip_seed(0) == 1048576 && recip_seed(1024) == 524288, "reciprocal seed ends");

  // ratio against the exactly rounded quotient
  off_by_one = 0;
  worst = 0;
  for (int n = 0; n < 20000; n++) begin
    longint den;
    longint num;
    longint exact;
    longint got;
    int frac;
    longint diff;
    den = (n < 10000) ? longint'(n + 1) * 13 : 1 + longint'(test_rng.below(2097151));
    // numerators span what each format carries: isolation to 24, moments to 4, fractions to 1
    frac = (n % 3 == 0) ? 8 : ((n % 3 == 1) ? 13 : 15);
    num = longint'(test_rng.below(32'((frac == 8 ? 24 : (frac == 13 ? 4 : 1)) * den + 1)));
    exact = rne_div(num <<< frac, den);
    got = ratio_q(num, den, frac);
    diff = (got > exact) ? got - exact : exact - got;
    if (diff != 0) off_by_one++;
    if (diff > worst) worst = int'(diff);
  end
  check(worst <= 1, $sformatf("ratio within one LSB of the exact quotient (worst %0d)", worst));
  $display("ratio: %0d of 20000 one LSB off the exact quotient", off_by_one);

  // an isolated tower
  regs = new();
  x = new();
  x.clear_input();
  for (int e = 0; e < REF_ETA; e++)
    for (int p = 0; p < REF_PHI; p++) begin
      x.et[e][p] = 0;
      x.had[e][p] = 0;
      x.fine[e][p] = 0;
      x.qual[e][p] = 0;
    end
  x.et[10][5] = 100;
  x.had[10][5] = 4;
  x.find_seeds(regs);
  check(x.seed_count[0] == 1 && x.seed_eta[0][0] == 10 && x.seed_phi[0][0] == 5, "single seed found");
  begin
    bit [15:0] f[16];
    x.candidate_features(10, 5, f);
    check(f[0] == 100 && f[1] == 100 && f[2] == 100 && f[3] == 400 && f[5] == 0,
          $sformatf("isolated tower sums %0d %0d %0d %0d %0d", f[0], f[1], f[2], f[3], f[5]));
    check(f[6] == 16384 && f[10] == 32768 && f[11] == 32768 && f[8] == 0 && f[9] == 0,
          $sformatf("isolated tower ratios %0d %0d %0d %0d %0d", f[6], f[10], f[11], f[8], f[9]));
    check(f[12] == 100 && f[13] == 1 && f[14] == 0 && f[15] == 0, "isolated tower counts");
  end

  // equal neighbours: the larger phi and the larger eta win
  x.et[10][5] = 0;
  x.et[5][3] = 50;
  x.et[5][4] = 50;
  x.et[15][27] = 70;
  x.et[16][27] = 70;
  x.find_seeds(regs);
  check(x.seed_count[0] == 1 && x.seed_phi[0][0] == 4, "phi tie goes to the larger phi");
  check(x.seed_count[3] == 1 && x.seed_eta[3][0] == 16, "eta tie goes to the larger eta");

  // missing ET of the design-review case and of random vectors
  x.et[5][3] = 0;
  x.et[5][4] = 0;
  x.et[15][27] = 0;
  x.et[16][27] = 0;
  x.et[0][0] = 40;
  x.et[0][8] = 17;
  x.energy_sums(regs);
  check(x.met > 0 && met_error(x) < 0.01, $sformatf("MET of 40 and 17 counts: %0d, error %f", x.met, met_error(x)));
  worst = 0;
  for (int n = 0; n < 300; n++) begin
    for (int e = 0; e < REF_ETA; e++)
      for (int p = 0; p < REF_PHI; p++) x.et[e][p] = test_rng.chance(1, 40) ? int'(test_rng.below(600)) : 0;
    x.energy_sums(regs);
    if (met_exact(x) > 20.0 && (met_error(x) >= 0.01 || phi_steps(x) > 1)) worst++;
  end
  check(worst == 0, $sformatf("%0d of 300 random vectors above 20 GeV off by 1%% or one phi step", worst));
  model_selftest_pileup(bank);
endtask

// PILEUP ARITHMETIC
// Six lanes of towers at raw ET 20 put the estimate on the first edge (96), one saturated
// tower among them, and a bad lane of high towers that must not count.
task automatic model_selftest_pileup(mzg_ref_bank bank);
  mzg_ref_regs regs;
  mzg_ref_crossing x;
  bit unsorted_ok;
  check(pileup_correct(4095, 255) == 4095 && pileup_correct(4094, 255) == 3839,
        "a saturated tower stays at 4095 under an offset, one below it does not");
  check(pileup_correct(30, 45) == 0 && pileup_correct(45, 45) == 0 && pileup_correct(46, 45) == 1 &&
        pileup_correct(0, 7) == 0, "a tower at or below its offset is clamped to 0");
  regs = new();
  check(pileup_bin(regs, 0) == 0 && pileup_bin(regs, 95) == 0 && pileup_bin(regs, 96) == 1 &&
        pileup_bin(regs, 671) == 6 && pileup_bin(regs, 672) == 7 && pileup_bin(regs, 768) == 7,
        "estimate below, on and above the reset edges");
  regs.pu_edge = '{10'd500, 10'd10, 10'd10, 10'd1023, 10'd0, 10'd300, 10'd768};
  unsorted_ok = pileup_bin(regs, 9) == 1 && pileup_bin(regs, 10) == 3 && pileup_bin(regs, 768) == 6;
  check(unsorted_ok, "edges out of order are counted, equal edges both count");

  regs = new();
  regs.pu_tower_thr = 10'd20;
  for (int r = 0; r < REF_ETA; r++) regs.pu_offset[r][1] = 8'd30;
  regs.pu_offset[3][1] = 8'd5;
  x = new();
  x.clear_input();
  x.tag = 7;
  for (int l = 0; l < 6; l++) begin
    x.lane_good[l] = 1;
    for (int j = 0; j < 8; j++) x.lane_words[l][j] = {16'(20), 16'(20)};
  end
  x.lane_words[2][4][15:0] = 16'(1023);
  x.lane_good[7] = 0;
  x.lane_bad[7] = 1;
  for (int j = 0; j < 8; j++) x.lane_words[7][j] = {16'(500), 16'(500)};
  x.compute(regs, bank, bank);
  check(x.pu_count == 96 && x.pu_bin == 1, $sformatf("estimate %0d bin %0d on the first edge", x.pu_count, x.pu_bin));
  check(x.et[4][4] == 4095 && x.et[5][4] == 0 && x.et[0][0] == 0 && x.et[3][2] == 15 && x.et[6][0] == 0,
        $sformatf("corrected towers: saturated %0d, clamped %0d %0d, ring 3 offset 5 gives %0d",
                  x.et[4][4], x.et[5][4], x.et[0][0], x.et[3][2]));
  check(x.out[1][6][31:22] == 10'd96 && x.out[1][6][12:10] == 3'd1 && x.out[1][6][15:13] == 3'd0,
        $sformatf("lane 1 word 6 %08h carries the estimate and the bin", x.out[1][6]));
  check(frame_crc(x.tag, x.out[1]) == x.out[1][8][31:16], "lane 1 CRC covers the estimate and the bin");
  check(x.total_et == 4095 + 8 * 15, $sformatf("total ET %0d from the corrected grid", x.total_et));

  // one tower under the threshold takes the estimate below the edge, and bin 0 has no offset
  x.lane_words[5][7][31:16] = 16'(19);
  x.compute(regs, bank, bank);
  check(x.pu_count == 95 && x.pu_bin == 0 && x.et[0][0] == 20 && x.et[4][4] == 4095,
        $sformatf("estimate %0d bin %0d below the first edge, tower %0d uncorrected", x.pu_count, x.pu_bin, x.et[0][0]));

  // ring 0 out of the mask, and a threshold that a tower reaches exactly
  regs.pu_ring_mask[0] = 1'b0;
  x.compute(regs, bank, bank);
  check(x.pu_count == 87, $sformatf("estimate %0d without ring 0", x.pu_count));
  regs.pu_tower_thr = 10'd19;
  x.compute(regs, bank, bank);
  check(x.pu_count == 88 && x.pu_bin == 0, $sformatf("estimate %0d with the threshold at 19", x.pu_count));
endtask

function automatic real met_exact(mzg_ref_crossing x);
  real ex;
  real ey;
  ex = 0.0;
  ey = 0.0;
  for (int c = 0; c < REF_PHI; c++) begin
    ex += 0.5 * real'(x.column_sum[c]) * $cos((real'(c) + 0.5) * 2.0 * 3.14159265358979 / 32.0);
    ey += 0.5 * real'(x.column_sum[c]) * $sin((real'(c) + 0.5) * 2.0 * 3.14159265358979 / 32.0);
  end
  return $sqrt(ex * ex + ey * ey);
endfunction

function automatic real met_error(mzg_ref_crossing x);
  real exact;
  real diff;
  exact = met_exact(x);
  diff = real'(x.met) * 0.125 - exact;
  if (diff < 0) diff = -diff;
  return diff / exact;
endfunction

function automatic int phi_steps(mzg_ref_crossing x);
  real ex;
  real ey;
  real angle;
  int exact_phi;
  int diff;
  ex = 0.0;
  ey = 0.0;
  for (int c = 0; c < REF_PHI; c++) begin
    ex -= real'(x.column_sum[c]) * $cos((real'(c) + 0.5) * 2.0 * 3.14159265358979 / 32.0);
    ey -= real'(x.column_sum[c]) * $sin((real'(c) + 0.5) * 2.0 * 3.14159265358979 / 32.0);
  end
  angle = $atan2(ey, ex);
  if (angle < 0) angle += 2.0 * 3.14159265358979;
  exact_phi = int'($floor(angle * 256.0 / (2.0 * 3.14159265358979) + 0.5)) % 256;
  diff = (x.met_phi - exact_phi + 256) % 256;
  return (diff > 128) ? 256 - diff : diff;
endfunction

// RANDOM FAULTS, SKEW ERROR AND A LANE FROZEN ON ITS MARKER FRAME
task automatic test_faults_mix();
  mzg_ref_bank first;
  mzg_ref_bank second;
  int depth;
  bit [47:0] skew_err;
  first = new();
  second = new();
  depth = 3 + int'(test_rng.below(5));
  apb_write(A_SEED_THR, 32'(1 + test_rng.below(20)));
  apb_write(A_NOISE_THR, 32'(test_rng.below(8)));
  apb_write(A_HT_THR, 32'(test_rng.below(200)));
  apb_write(A_WP_SEL, 32'(test_rng.below(4)));
  configure(ORBIT, depth);
  random_skews(depth - 1);
  // one lane beyond the depth never locks and is flagged
  sources.skew[9] = depth + 1;
  random_model(test_rng, first, 1);
  load_model(first);
  sources.hot_faults = test_rng.chance(1, 2);
  start_traffic(40);
  swap_soon();

  // lane 21 repeats its crossing-0 frame for more than an orbit
  for (int i = 0; i < ORBIT + 3; i++) sources.set_fault(21, 2 * ORBIT + 1 + i, FAULT_STALE);

  // random faults on the other lanes from the second orbit on
  for (longint k = ORBIT + 1; k < 5 * ORBIT; k++) begin
    for (int l = 0; l < REF_LANES; l++) begin
      if (l != 21 && l != 9 && test_rng.chance(1, 150)) begin
        case (test_rng.below(7))
          0: sources.set_fault(l, k, FAULT_BIT_ERROR);
          1: sources.set_fault(l, k, FAULT_STALE);
          2: sources.set_fault(l, k, FAULT_SLIP_PLUS);
          3: sources.set_fault(l, k, FAULT_SLIP_MINUS);
          4: sources.set_fault(l, k, FAULT_LOSS);
          5: sources.set_fault(l, k, FAULT_LANE_ID);
          default: if (sources.delay_of(l, k) < depth) sources.set_fault(l, k, FAULT_WORD_SLIP);
        endcase
      end
    end
  end

  wait_cycles(2 * ORBIT_CYCLES);
  skew_err = '0;
  skew_err[9] = 1;
  apb_expect(A_SKEW_ERR0, skew_err[31:0], 32'hFFFF_FFFF, "skew error on lane 9 only");
  apb_expect(A_SKEW_ERR1, 32'h0, 32'h0000_FFFF, "no skew error on lanes 47 to 32");
  apb_expect(A_STATUS, 32'h40, 32'h0000_0040, "skew error flagged");
  expect_model_skew(9, 0, "lane beyond the depth");
  expect_lane_skews("LANE_SKEW with a marker frame beyond the depth");

  // a second model under the faults
  random_model(test_rng, second, 0);
  load_model(second);
  apb_write(A_MODEL_SWAP, 32'((predictor.crossing + 7) % ORBIT));
  wait_cycles(3 * ORBIT_CYCLES);
  for (int l = 0; l < REF_LANES; l++) expect_counters_match_model(l);
  check(!predictor.lanes[9].locked, "lane beyond the depth stays unlocked in the model");
  expect_lanes_locked(lock_mask(), "lock state matches the model");
  common_end_checks();
  drain_outputs();
endtask

// LOCK LOST IN THE LAST CROSSING OF AN ORBIT
// The next frame is the marker frame, so the lane must lock again at once.
task automatic test_slip_before_marker();
  mzg_ref_bank bank;
  bank = new();
  bring_up(6, 4, 1, bank);
  // word slip on lane 6 in the last crossing of the second orbit
  sources.set_fault(6, 2 * ORBIT - 1, FAULT_WORD_SLIP);
  // four lost frames on lane 30 ending there
  for (int i = 0; i < 4; i++) sources.set_fault(30, 2 * ORBIT - 4 + i, FAULT_LOSS);
  // word slip on lane 41 in mid-orbit for comparison
  sources.set_fault(41, 2 * ORBIT - 20, FAULT_WORD_SLIP);
  wait_cycles(int'(sources.p0 + 9 * (2 * ORBIT + 3) - predictor.cycle));
  check(predictor.lanes[6].locked && predictor.lanes[30].locked && predictor.lanes[41].locked,
        "model locks lanes 6, 30 and 41 again at the marker frame");
  expect_lanes_locked({48{1'b1}}, "lanes locked again at the first marker frame after the loss");
  wait_cycles(ORBIT_CYCLES);
  expect_counters_match_model(6);
  expect_counters_match_model(30);
  expect_counters_match_model(41);
  common_end_checks();
  drain_outputs();
endtask

// RESYNC AT ORBIT EDGES
task automatic test_resync_edges();
  mzg_ref_bank bank;
  longint at;
  bank = new();
  bring_up(5, 5, 1, bank);
  wait_cycles(ORBIT_CYCLES);

  // last cycle of crossing ORBIT-2: crossing ORBIT-1 unlocked, the marker frame locks again
  wait_for_step();
  at = next_crossing_cycle(ORBIT - 2, 0) + 8;
  schedule_fc(at, 2);
  wait_cycles(int'(at - predictor.cycle) + 9 * 4);
  expect_lanes_locked({48{1'b1}}, "locked again one crossing after a resync in crossing ORBIT-2");

  // first cycle of crossing ORBIT-1: the marker frame right after locks again
  wait_for_step();
  at = next_crossing_cycle(ORBIT - 1, 0);
  schedule_fc(at, 2);
  wait_cycles(int'(at - predictor.cycle) + 9 * 4);
  expect_lanes_locked({48{1'b1}}, "locked again at once after a resync in crossing ORBIT-1");

  // first cycle of crossing 0: its frames keep their lock, later ones wait an orbit
  wait_for_step();
  at = next_crossing_cycle(0, 0);
  schedule_fc(at, 2);
  wait_cycles(int'(at - predictor.cycle) + 9 * 4);
  expect_lanes_locked('0, "unlocked after a resync in crossing 0");
  check(lock_mask() == '0, "model unlocks every lane after a resync in crossing 0");
  expect_model_skew(0, 5, "resync in crossing 0");
  expect_lane_skews("LANE_SKEW kept after a resync in crossing 0");
  wait_cycles(ORBIT_CYCLES);
  expect_lanes_locked({48{1'b1}}, "locked at the next orbit");
  common_end_checks();
  drain_outputs();
endtask

// ORBIT_LEN CHANGED AT A RE-TIMING
task automatic test_orbit_change();
  mzg_ref_bank bank;
  longint boundary;
  localparam int SHORT = 30;
  bank = new();
  bring_up(5, 5, 1, bank);
  wait_cycles(ORBIT_CYCLES);
  apb_write(A_ORBIT_LEN, 32'(SHORT));
  wait_cycles(ORBIT_CYCLES);
  apb_expect(A_TIMING_STATUS, {4'h0, 12'(ORBIT), 16'h0051}, 32'h0FFF_00F3, "ORBIT_LEN in force unchanged");

  // resync, and the sources switch to the short orbit at the next orbit boundary
  schedule_fc(next_crossing_cycle(10, 0), 2);
  boundary = next_crossing_cycle(0, 9 * 12);
  $display("re-timing marker expected in cycle %0d (time %0t)", boundary - 1, 5 + 2 * (boundary - 1));
  wait_cycles(int'(boundary - predictor.cycle - 1));
  @(negedge clk);
  sources.restart(boundary, SHORT);
  wait_cycles(2 * 9 * SHORT);
  apb_expect(A_TIMING_STATUS, {4'h0, 12'(SHORT), 16'h0051}, 32'h0FFF_00F3, "ORBIT_LEN in force after re-timing");
  expect_lanes_locked({48{1'b1}}, "lanes locked on the short orbit");
  random_model(test_rng, bank, 0);
  load_model(bank);
  apb_write(A_MODEL_SWAP, 32'(SHORT + 2), 1);
  apb_write(A_MODEL_SWAP, 32'((predictor.crossing + 5) % SHORT));
  wait_cycles(2 * 9 * SHORT);
  check(predictor.swaps_fired == 2, "swap on the short orbit fired in the model");
  common_end_checks();
  drain_outputs();
endtask

// REGISTER ACCESS RULES
task automatic test_registers();
  mzg_ref_bank bank;
  bit [31:0] data;
  bank = new();
  apb_expect(A_ID, ID_VALUE, 32'hFFFF_FFFF, "ID");
  apb_expect(A_VERSION, VERSION_VALUE, 32'hFFFF_FFFF, "VERSION");
  apb_expect(A_LATENCY, {16'h0, 8'(8 + SPEC_D_OFFSET), 8'(SPEC_L)}, 32'h0000_FFFF, "LATENCY reset value");

  // refused accesses change nothing
  apb_write(A_ID, 32'h1234, 1);
  apb_write(A_ORBIT_LEN, 32'h0, 1);
  apb_expect(A_ORBIT_LEN, 32'd3564, 32'h0000_0FFF, "ORBIT_LEN after a refused zero");
  apb_write(A_ALIGN_DEPTH, 32'd9, 1);
  apb_expect(A_ALIGN_DEPTH, 32'd8, 32'h0000_000F, "ALIGN_DEPTH after a refused 9");
  apb_write(A_SEED_THR, 32'd77, 1, 4'h3);
  apb_expect(A_SEED_THR, 32'd1, 32'h0000_0FFF, "SEED_THR after a partial-strobe write");
  apb_write(A_SEED_THR, 32'd77);
  apb_expect(A_SEED_THR, 32'd77, 32'h0000_0FFF, "SEED_THR written");
  apb_write(32'h00C, 32'h0, 1);
  apb_read(32'h00C, data, 1);
  // the pileup window holds edges at 0x3000 to 0x3018 and PU_LAST at 0x3020
  apb_read(32'h301C, data, 1);
  apb_read(32'h3024, data, 1);
  apb_read(32'h8010, data, 1);
  apb_read(32'hF000, data, 1);
  apb_write(A_LANE_LOCK0, 32'h0, 1);
  apb_write(A_LANE_ERR, 32'h5, 1);
  apb_write(A_MODEL_STATUS, 32'h0, 1);
  apb_write(A_MODEL_CRC, 32'h0, 1);
  apb_write(A_BIN_EDGE + 4 * 15, 32'h0, 1);
  apb_write(A_CALIB_FACTOR + 4 * (REF_ETA * 16), 32'h0, 1);
  apb_write(A_LANE_ERR + 4 * 5, 32'h0, 1);
  apb_read(A_LANE_ERR + 4 * 5, data, 1);
  apb_write(A_MODEL_LEAF - 4, 32'h0, 1);
  apb_write(A_MODEL_CANCEL, 32'h0, 1);
  apb_expect(A_COUNTER_CLEAR, 32'h0, 32'hFFFF_FFFF, "write-only register reads zero");

  // calibration window and shadow bank round trips
  apb_write(A_CALIB_FACTOR + 4 * 100, 32'hABC);
  apb_expect(A_CALIB_FACTOR + 4 * 100, 32'hABC, 32'h0000_0FFF, "calibration factor round trip");
  apb_write(A_BIN_EDGE + 4 * 14, 32'h3FF);
  apb_expect(A_BIN_EDGE + 4 * 14, 32'h3FF, 32'h0000_03FF, "bin edge round trip");
  random_model(test_rng, bank, 1);
  apb_write(A_MODEL_NODE + 4 * 991, {12'h0, bank.node[991]});
  apb_expect(A_MODEL_NODE + 4 * 991, {12'h0, bank.node[991]}, 32'hFFFF_FFFF, "last node round trip");
  apb_write(A_MODEL_WP + 12, {15'h0, bank.wp[3]});
  apb_expect(A_MODEL_WP + 12, {15'h0, bank.wp[3]}, 32'hFFFF_FFFF, "working point round trip");
  apb_write(A_MODEL_LEAF + 4 * 1023, {20'h0, bank.leaf[1023]});
  apb_expect(A_MODEL_LEAF + 4 * 1023, {20'h0, bank.leaf[1023]}, 32'hFFFF_FFFF, "last leaf round trip");

  // timing registers are held until timing is established
  expect_lane_skews("LANE_SKEW before any lock");
  configure(ORBIT, 3);
  apb_expect(A_TIMING_STATUS, 32'h0DEC_0080, 32'h0FFF_00F3, "reset values in force before timing");

  // a swap named before timing runs is taken against the ORBIT_LEN in force (3564)
  load_model(bank);
  apb_write(A_MODEL_SWAP, 32'h0);
  apb_write(A_MODEL_SWAP, 32'd3564, 1);
  random_skews(3);
  start_traffic(40);
  wait_cycles(ORBIT_CYCLES + 9 * 5 + 2);
  apb_expect(A_TIMING_STATUS, {4'h0, 12'(ORBIT), 16'h0031}, 32'h0FFF_00F3, "timing in force");
  apb_expect(A_LATENCY, {16'h0, 8'(3 + SPEC_D_OFFSET), 8'(SPEC_L)}, 32'h0000_FFFF, "LATENCY for depth 3");
  expect_lane_skews("LANE_SKEW after the first lock");
  apb_expect(A_ORBIT_COUNT, 32'(predictor.orbit_count), 32'hFFFF_FFFF, "ORBIT_COUNT");
  wait_for_step();
  while (predictor.phase != 1) @(predictor_stepped);
  apb_expect(A_CROSSING, 32'(predictor.crossing), 32'h0000_0FFF, "CROSSING number");
  apb_write(A_ORBIT_LEN, 32'd50);
  apb_expect(A_ORBIT_LEN, 32'd50, 32'h0000_0FFF, "ORBIT_LEN reads back as written");
  apb_expect(A_TIMING_STATUS, {4'h0, 12'(ORBIT), 16'h0031}, 32'h0FFF_00F3, "ORBIT_LEN in force unchanged");
  wait_cycles(ORBIT_CYCLES);
  common_end_checks();
  drain_outputs();
endtask

// A LOCKED LANE MASKED AND UNMASKED IN TRAFFIC
// The interface specification says a masked lane never locks, so the model drops its lock
// when it is masked and takes it again at the next marker frame after the unmask.
task automatic test_mask_unmask();
  mzg_ref_bank bank;
  longint at;
  bank = new();
  bring_up(4, 4, 1, bank);
  wait_cycles(ORBIT_CYCLES);
  wait_for_step();
  at = next_crossing_cycle(8, 0);
  wait_cycles(int'(at - predictor.cycle));
  apb_write(A_LANE_MASK0, 32'h0000_0008);
  wait_cycles(9 * 3);
  apb_write(A_LANE_MASK0, 32'h0);
  wait_cycles(9 * 4);
  check(!predictor.lanes[3].locked, "model keeps lane 3 unlocked after the unmask");
  expect_lanes_locked(lock_mask(), "lock state after mask and unmask");
  expect_model_skew(3, sources.skew[3], "masked lane");
  expect_lane_skews("LANE_SKEW kept by a masked lane");
  wait_cycles(ORBIT_CYCLES);
  expect_lanes_locked({48{1'b1}}, "lane 3 locked at the next marker frame");
  expect_lane_skews("LANE_SKEW after the unmask");
  common_end_checks();
  drain_outputs();
endtask

// A FRAME ONE WORD EARLY
// The frame before it loses its word 8 to the early sof. The model counts that frame as
// slipped, drops lock, and frames the early one from that sof without locking on it.
task automatic test_early_slip();
  mzg_ref_bank bank;
  bank = new();
  configure(ORBIT, 6);
  random_skews(6);
  sources.skew[12] = 5;
  sources.skew[13] = 3;
  random_model(test_rng, bank, 1);
  load_model(bank);
  start_traffic(40);
  swap_soon();
  sources.set_fault(12, ORBIT + 10, FAULT_EARLY_SLIP);
  sources.set_fault(13, ORBIT + 20, FAULT_EARLY_SLIP);

  // unlocked by the slip, the old skew stays until the next marker frame
  wait_crossing(ORBIT + 25);
  check(!predictor.lanes[12].locked && !predictor.lanes[13].locked, "model unlocks lanes 12 and 13");
  expect_model_skew(12, 5, "lane 12 after its slip");
  expect_model_skew(13, 3, "lane 13 after its slip");
  expect_lane_skews("LANE_SKEW kept after a slip");
  wait_crossing(2 * ORBIT + 5);
  expect_model_skew(12, 4, "lane 12 locked again");
  expect_model_skew(13, 2, "lane 13 locked again");
  expect_lane_skews("LANE_SKEW at the skew of the new lock");
  check(predictor.class_count[12][CLS_SLIPPED] == 1 && predictor.class_count[13][CLS_SLIPPED] == 1,
        "model counts one slipped frame on each lane");
  expect_counters_match_model(12);
  expect_counters_match_model(13);
  expect_lanes_locked({48{1'b1}}, "lanes 12 and 13 locked again at the marker frame");
  common_end_checks();
  drain_outputs();
endtask

// REGISTER WRITES IN TRAFFIC
// Every datapath register at each phase, back to back, in the cycle of a resync and around
// re-timings. A write that completes in cycle t is used from the first crossing with P(N) > t.
function automatic string kind_name(int kind);
  case (kind)
    0: return "LANE_MASK0";
    1: return "LANE_MASK1";
    2: return "SEED_THR";
    3: return "NOISE_THR";
    4: return "HT_THR";
    5: return "WP_SEL";
    6: return "CALIB_FACTOR";
    default: return "BIN_EDGE";
  endcase
endfunction

// First cycle at or after min_ahead cycles from now with the given phase
function automatic longint cycle_at_phase(int phase, int min_ahead);
  longint c;
  c = predictor.cycle + min_ahead;
  return c + longint'((phase - (predictor.phase + min_ahead) % 9 + 9) % 9);
endfunction

// A new value for one register kind, with its address
function automatic bit [31:0] next_value(int kind, output int unsigned addr);
  case (kind)
    0: begin
      addr = A_LANE_MASK0;
      return (predictor.lane_mask[31:0] != 0) ? 32'h0 : 32'h1 << test_rng.below(32);
    end
    1: begin
      addr = A_LANE_MASK1;
      return (predictor.lane_mask[47:32] != 0) ? 32'h0 : 32'h1 << test_rng.below(16);
    end
    2: begin
      addr = A_SEED_THR;
      return 32'(1 + test_rng.below(24));
    end
    3: begin
      addr = A_NOISE_THR;
      return 32'(test_rng.below(12));
    end
    4: begin
      addr = A_HT_THR;
      return 32'(test_rng.below(150));
    end
    5: begin
      addr = A_WP_SEL;
      return 32'((predictor.regs.wp_sel + 1 + test_rng.below(3)) % 4);
    end
    6: begin
      addr = A_CALIB_FACTOR + 4 * (16 * test_rng.below(REF_ETA) + test_rng.below(4));
      return 32'(256 + test_rng.below(1024));
    end
    default: begin
      addr = A_BIN_EDGE + 4 * test_rng.below(5);
      return 32'(test_rng.below(320));
    end
  endcase
endfunction

// Starts a write so that it completes in cycle t, given the cycles from setup to PREADY
task automatic write_at(int unsigned addr, bit [31:0] data, longint t, int delay, output bit on_time);
  @(negedge clk);
  while (predictor.cycle < t - delay - 1) @(negedge clk);
  apb_write(addr, data);
  on_time = last_write_cycle == t;
endtask

// Back-to-back writes whose first one completes in cycle t
task automatic chain_at(int unsigned addr[$], bit [31:0] data[$], longint t, int delay, output longint done[$]);
  int first;
  @(negedge clk);
  while (predictor.cycle < t - delay - 1) @(negedge clk);
  first = write_log.size();
  host.write_chain(addr, data);
  done.delete();
  for (int i = first; i < write_log.size(); i++) done.push_back(write_log[i]);
endtask

task automatic test_reg_writes();
  mzg_ref_bank bank;
  int file_delay;
  int window_delay;
  int delay;
  int calib_waits;
  int unsigned addr;
  int unsigned addrs[$];
  bit [31:0] values[$];
  bit [31:0] value;
  longint done[$];
  longint t;
  longint marker;
  bit on_time;
  bank = new();
  bring_up(5, 5, 1, bank);
  wait_cycles(ORBIT_CYCLES);

  // setup-to-PREADY cycles of a register write and of a calibration write that finds the
  // holding register empty
  @(negedge clk);
  t = predictor.cycle + 1;
  apb_write(A_HT_THR, 32'd20);
  file_delay = int'(last_write_cycle - t);
  @(negedge clk);
  t = predictor.cycle + 1;
  apb_write(A_CALIB_FACTOR + 4 * 17, 32'd600);
  window_delay = int'(last_write_cycle - t);
  $display("cycles from setup to PREADY: %0d for a register, %0d for a calibration write", file_delay,
           window_delay);

  // every register at every phase, one crossing apart
  for (int phase = 0; phase < 9; phase++) begin
    for (int kind = 0; kind < 8; kind++) begin
      int attempts;
      attempts = 0;
      delay = (kind >= 6) ? window_delay : file_delay;
      do begin
        value = next_value(kind, addr);
        t = cycle_at_phase(phase, 9 + delay);
        write_at(addr, value, t, delay, on_time);
        attempts++;
      end while (!phase_hit[kind][phase] && attempts < 4);
    end
  end

  // random writes at random gaps
  for (int n = 0; n < 40; n++) begin
    value = next_value(int'(test_rng.below(8)), addr);
    apb_write(addr, value);
    wait_cycles(int'(test_rng.below(20)));
  end

  // back to back, including calibration writes that find the holding register full
  calib_waits = 0;
  for (int n = 0; n < 8; n++) begin
    addrs.delete();
    values.delete();
    case (n % 4)
      0: for (int kind = 0; kind < 6; kind++) begin
        values.push_back(next_value(kind, addr));
        addrs.push_back(addr);
      end
      1: repeat (2) begin
        values.push_back(next_value(6, addr));
        addrs.push_back(addr);
      end
      2: for (int kind = 7; kind >= 2; kind--) begin
        values.push_back(next_value(kind, addr));
        addrs.push_back(addr);
      end
      default: for (int i = 0; i < 3; i++) begin
        values.push_back(next_value(6 + i % 2, addr));
        addrs.push_back(addr);
      end
    endcase
    wait_for_step();
    t = cycle_at_phase(int'(test_rng.below(9)), 9 + window_delay);
    chain_at(addrs, values, t, register_kind(addrs[0]) >= 6 ? window_delay : file_delay, done);
    check(done.size() == addrs.size(), $sformatf("%0d of %0d back-to-back writes completed", done.size(), addrs.size()));
    for (int i = 1; i < done.size(); i++)
      if (register_kind(addrs[i]) >= 6 && register_kind(addrs[i-1]) >= 6 && done[i] - done[i-1] - 1 > window_delay)
        calib_waits++;
    wait_cycles(9 + int'(test_rng.below(9)));
  end
  check(calib_waits > 0, $sformatf("%0d calibration writes waited for the holding register", calib_waits));

  // a write completing in the cycle of a resync in the last crossing; the marker frame that
  // follows locks every lane again
  for (int kind = 2; kind < 8; kind += 4) begin
    int attempts;
    attempts = 0;
    delay = (kind >= 6) ? window_delay : file_delay;
    do begin
      wait_for_step();
      t = next_crossing_cycle(ORBIT - 1, 9 + delay) + test_rng.below(8);
      schedule_fc(t, 2);
      value = next_value(kind, addr);
      write_at(addr, value, t, delay, on_time);
      attempts++;
      wait_cycles(9 * 4);
    end while (!on_time && attempts < 3);
    check(on_time, $sformatf("%s write completed in the cycle of a resync", kind_name(kind)));
    expect_lanes_locked(lock_mask(), "lock state after a resync with a write");
  end

  // re-timings by ALIGN_DEPTH, with writes completing just before, in and after the flush
  // cycle F, one cycle after the marker
  for (int n = 0; n < 3; n++) begin
    int kinds[2];
    int delays[2];
    apb_write(A_ALIGN_DEPTH, (n == 1) ? 32'd5 : 32'd7);
    t = next_crossing_cycle(10, 20);
    schedule_fc(t, 2);
    marker = next_crossing_cycle(0, int'(t - predictor.cycle) + 9) - 1;
    case (n)
      0: kinds = '{2, 3};
      1: kinds = '{6, 4};
      default: kinds = '{6, -1};
    endcase
    addrs.delete();
    values.delete();
    for (int i = 0; i < 2; i++) begin
      delays[i] = (kinds[i] >= 6) ? window_delay : file_delay;
      if (kinds[i] >= 0) begin
        values.push_back(next_value(kinds[i], addr));
        addrs.push_back(addr);
      end
    end
    // first write in cycle F-2, F-1 or F
    chain_at(addrs, values, marker - 1 + n, delays[0], done);
    check(done.size() == addrs.size() && done[0] == marker - 1 + n &&
          (done.size() == 1 || done[1] == done[0] + 1 + delays[1]),
          $sformatf("writes around the re-timing marker of cycle %0d completed in cycles %p", marker, done));
    wait_cycles(2 * ORBIT_CYCLES);
    apb_expect(A_TIMING_STATUS, {8'h0, 8'h0, 8'h0, 4'((n == 1) ? 5 : 7), 4'h1}, 32'h0000_00F3,
               "re-timed with the new ALIGN_DEPTH");
  end

  for (int kind = 0; kind < 8; kind++)
    for (int phase = 0; phase < 9; phase++)
      check(phase_hit[kind][phase], $sformatf("%s written at phase %0d", kind_name(kind), phase));
  check(write_sensitive > 20, $sformatf("%0d crossings changed by the write just before them", write_sensitive));
  $display("%0d crossings changed by the write just before them", write_sensitive);
  common_end_checks();
  drain_outputs();
endtask

// RE-TIMING FROM EVERY ALIGN_DEPTH
// Up from 0 to 8 and down again, so the flush meets every old and new anchor. The kept
// frames, the quiet cycles and the first re-timed frame are compared at each step.
task automatic test_retime_depths();
  mzg_ref_bank bank;
  longint t;
  longint marker;
  int depths[16] = '{1, 2, 3, 4, 5, 6, 7, 8, 7, 6, 5, 4, 3, 2, 1, 0};
  bank = new();
  bring_up(0, 0, 1, bank);
  wait_cycles(ORBIT_CYCLES);
  foreach (depths[i]) begin
    apb_write(A_ALIGN_DEPTH, 32'(depths[i]));
    t = next_crossing_cycle(10, 20);
    schedule_fc(t, 2);
    marker = next_crossing_cycle(0, int'(t - predictor.cycle) + 9) - 1;
    $display("re-timing to ALIGN_DEPTH %0d, marker in cycle %0d (time %0t)", depths[i], marker, 5 + 2 * marker);
    wait_cycles(int'(marker - predictor.cycle) + 9 * 12);
    apb_expect(A_TIMING_STATUS, {8'h0, 8'h0, 8'h0, 4'(depths[i]), 4'h1}, 32'h0000_00F3,
               "re-timed with the new ALIGN_DEPTH");
    apb_expect(A_LATENCY, {16'h0, 8'(depths[i] + SPEC_D_OFFSET), 8'(SPEC_L)}, 32'h0000_FFFF,
               "LATENCY after the re-timing");
  end
  // From ALIGN_DEPTH 5 the old word 0 falls on phase 0, so it leaves in the flush cycle
  check(n_flush_frames >= 2, $sformatf("%0d frames sent whole from a flush cycle", n_flush_frames));
  expect_lanes_locked({48{1'b1}}, "lanes locked after the last re-timing");
  common_end_checks();
  drain_outputs();
endtask

// CALIBRATION TABLE READS IN TRAFFIC
// A calibration write takes effect in the cycle before its PREADY. Reads return the table as
// it stood two cycles before they complete, so a write applied at the end of cycle T(C)+R is
// seen by reads completing from T(C)+R+3 on. Every read is compared with the model in the
// cycle it completes, and the chains below are also checked against the rules directly.
localparam int SPEC_R = 4;

int calib_write_access;    // access cycles of a calibration write that finds the holding register empty
int calib_read_access;
int calib_refused_access[2];   // refused read, refused write
int calib_cover[string];

// Cycle at whose end a calibration write taking effect in cycle t is applied. The timing has
// phase 0 in cycle p0 and depth A. A re-timing flush in cycle flush (or none when -1) starts
// a timing with depth new_depth.
function automatic longint calib_apply_at(longint t, longint p0, int depth, longint flush, int new_depth);
  longint a;
  if (flush >= 0 && t >= flush) return t - (t - flush) % 9 + new_depth + 8 + SPEC_R;
  a = t - (t - p0) % 9 + depth + 8 + SPEC_R;
  if (flush >= 0 && a > flush) a = flush;
  return a;
endfunction

function automatic void calib_hit(string point);
  if (calib_cover.exists(point)) calib_cover[point]++;
  else calib_cover[point] = 1;
endfunction

function automatic bit [31:0] calib_field(int unsigned addr, bit [31:0] data);
  return (addr >= A_BIN_EDGE) ? {22'h0, data[9:0]} : {20'h0, data[11:0]};
endfunction

// One chain of calibration transfers, back to back, with the cycle each completed in
task automatic calib_chain(bit write[$], int unsigned addr[$], bit [31:0] data[$], output longint done[$],
                           output int access[$], output bit [31:0] rdata[$], output bit err[$]);
  int first;
  first = transfer_done.size();
  host.chain(write, addr, data, access, rdata, err);
  done.delete();
  for (int i = first; i < transfer_done.size(); i++) done.push_back(transfer_done[i]);
  check(done.size() == addr.size(), $sformatf("%0d of %0d chained transfers seen", done.size(), addr.size()));
endtask

// Checks one chain against the rules for calibration writes and reads and counts the cover
// points it reaches. The holding register is empty when the chain starts, and start holds the
// applied value of every address the chain touches.
function automatic void check_calib_chain(bit write[$], int unsigned addr[$], bit [31:0] data[$], longint done[$],
                                          int access[$], bit [31:0] rdata[$], bit err[$],
                                          bit [31:0] start[int unsigned], bit running, longint p0, int depth,
                                          longint flush, int new_depth);
  longint      pending;  /*verilator no_inline_task*/
  int unsigned written_addr[$];
  bit [31:0]   written_value[$];
  longint      written_apply[$];
  pending = -1;
  if (done.size() != addr.size()) return;
  for (int i = 0; i < addr.size(); i++) begin
    longint setup;
    bit     bin_edge;
    int     index;
    bit     refused;
    string  what;
    setup = done[i] - access[i];
    what = $sformatf("%s %04h completing in cycle %0d", write[i] ? "write" : "read", addr[i], done[i]);
    if (i > 0) check(setup == done[i-1] + 1, $sformatf("%s: setup right after the previous transfer", what));
    refused = !predictor.calib_decode(addr[i], bin_edge, index);
    check(err[i] == refused, $sformatf("%s: PSLVERR %0b, expected %0b", what, err[i], refused));

    // refused accesses and reads never wait for the holding register
    if (refused || !write[i]) begin
      int idle;
      idle = refused ? calib_refused_access[write[i]] : calib_read_access;
      if (pending >= done[i]) begin
        check(access[i] == idle, $sformatf("%s while an entry waits: %0d access cycles, %0d with the entry empty", what,
                                           access[i], idle));
        calib_hit(refused ? "refused access while an entry waits" : "read while an entry waits");
      end
    end
    if (refused) continue;

    if (write[i]) begin
      longint apply;
      if (running && pending >= setup + 2) begin
        check(done[i] == pending + 2, $sformatf("%s: waited for the entry applied in cycle %0d, so completes in %0d",
                                                what, pending, pending + 2));
        calib_hit(bin_edge ? "BIN_EDGE write waited for the holding register"
                           : "CALIB_FACTOR write waited for the holding register");
      end else begin
        check(done[i] == setup + 3, $sformatf("%s: two wait states with the holding register empty (setup in cycle %0d)",
                                              what, setup));
      end
      apply = running ? calib_apply_at(done[i] - 1, p0, depth, flush, new_depth) : done[i] - 1;
      written_addr.push_back(addr[i]);
      written_value.push_back(calib_field(addr[i], data[i]));
      written_apply.push_back(apply);
      pending = apply;
    end else begin
      bit [31:0] expected;
      bit        waiting;
      bit        from_chain;
      expected = start[addr[i]];
      waiting = 0;
      from_chain = 0;
      for (int j = 0; j < written_addr.size(); j++) begin
        if (written_addr[j] != addr[i]) continue;
        if (written_apply[j] <= done[i] - 3) begin
          expected = written_value[j];
          from_chain = 1;
          if (written_apply[j] == done[i] - 3) calib_hit("read completing three cycles after the apply returns the new value");
          else calib_hit("read after the apply returns the new value");
        end else begin
          waiting = 1;
          if (written_apply[j] == done[i] - 2) calib_hit("read completing two cycles after the apply returns the old value");
          else calib_hit(bin_edge ? "BIN_EDGE read while its write waits returns the old value"
                                  : "CALIB_FACTOR read while its write waits returns the old value");
        end
      end
      if (waiting && from_chain) calib_hit("read returns the first of two writes to one entry while the second waits");
      if (!running && from_chain) calib_hit("read after a write with timing not running returns the new value");
      check(rdata[i] == expected, $sformatf("%s: %08h, expected %08h by the rules of the holding entry", what,
                                            rdata[i], expected));
    end
  end
endfunction

// Runs a chain so that its first transfer completes in cycle target (when its access cycles
// are first_access), and checks it
task automatic calib_run(bit write[$], int unsigned addr[$], bit [31:0] data[$], longint target, int first_access,
                         longint flush, int new_depth, output longint done[$]);
  bit [31:0] start[int unsigned];
  int        access[$];
  bit [31:0] rdata[$];
  bit        err[$];
  bit        running;
  longint    p0;
  int        depth;
  bit        bin_edge;
  int        index;
  while (predictor.calib_holding()) @(negedge clk);
  @(negedge clk);
  // a target already passed moves on by whole crossings, except one set by a flush
  while (flush < 0 && target >= 0 && predictor.cycle > target - first_access - 1) target += 9;
  if (target >= 0) while (predictor.cycle < target - first_access - 1) @(negedge clk);
  foreach (addr[i])
    if (predictor.calib_decode(addr[i], bin_edge, index)) start[addr[i]] = {20'h0, predictor.table_value(bin_edge, index)};
  running = predictor.running;
  p0 = predictor.p0_time;
  depth = predictor.align_in_force;
  calib_chain(write, addr, data, done, access, rdata, err);
  check_calib_chain(write, addr, data, done, access, rdata, err, start, running, p0, depth, flush, new_depth);
endtask

// A new value for a factor of bins 0 to 3 or an edge 0 to 4, which the generated crossings use
function automatic bit [31:0] calib_new_value(bit bin_edge, output int unsigned addr);
  int index;
  bit [31:0] value;
  if (bin_edge) begin
    index = int'(test_rng.below(5));
    addr = A_BIN_EDGE + 4 * index;
  end else begin
    index = int'(16 * test_rng.below(REF_ETA) + test_rng.below(4));
    addr = A_CALIB_FACTOR + 4 * index;
  end
  do begin
    value = bin_edge ? 32'(test_rng.below(320)) : 32'(256 + test_rng.below(1024));
  end while (value == {20'h0, predictor.table_value(bin_edge, index)});
  return value;
endfunction

task automatic test_calib_reads();
  mzg_ref_bank bank;
  bit          write[$];
  int unsigned addr[$];
  bit [31:0]   data[$];
  longint      done[$];
  int          access[$];
  bit [31:0]   rdata[$];
  bit          err[$];
  int unsigned a0;
  int unsigned a1;
  int unsigned a2;
  bit [31:0]   v0;
  bit [31:0]   v1;
  bit [31:0]   v2;
  longint      t;
  longint      marker;
  longint      flush;
  bit          held;
  int          applies;
  string       points[$];
  bank = new();
  track_transfers = 1;
  check(REF_R == SPEC_R, $sformatf("release offset %0d of the configuration against the specified %0d", REF_R, SPEC_R));

  // access cycles with the holding register empty, before timing runs
  calib_chain('{1, 0, 0, 1}, '{A_CALIB_FACTOR + 4 * 5, A_CALIB_FACTOR + 4 * 5, A_BIN_EDGE + 4 * 15, A_BIN_EDGE + 4 * 15},
              '{32'd700, 32'h0, 32'h0, 32'h0}, done, access, rdata, err);
  calib_write_access = access[0];
  calib_read_access = access[1];
  calib_refused_access[0] = access[2];
  calib_refused_access[1] = access[3];
  $display("access cycles in the calibration window: write %0d, read %0d, refused read %0d, refused write %0d",
           calib_write_access, calib_read_access, calib_refused_access[0], calib_refused_access[1]);
  check(calib_write_access == 3, $sformatf("calibration write with the entry empty in %0d access cycles, specified 3",
                                           calib_write_access));

  // with timing not running a write is applied at the end of its own cycle
  for (int n = 0; n < 4; n++) begin
    v0 = calib_new_value(n % 2, a0);
    v1 = calib_new_value(1 - n % 2, a1);
    calib_run('{1, 0, 1, 0, 0}, '{a0, a0, a1, a1, a0}, '{v0, 0, v1, 0, 0}, -1, 0, -1, 0, done);
  end

  bring_up(6, 4, 1, bank);
  wait_cycles(ORBIT_CYCLES);

  // a write taking effect at each phase, then reads of it back to back over its apply cycle
  for (int phase = 0; phase < 9; phase++) begin
    for (int kind = 0; kind < 2; kind++) begin
      int unsigned other;
      v0 = calib_new_value(kind, a0);
      void'(calib_new_value(1 - kind, other));
      write = '{1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
      addr = '{a0, a0, other, a0, a0, a0, a0, a0, a0, a0, a0};
      data = '{v0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
      wait_for_step();
      calib_run(write, addr, data, cycle_at_phase(phase, 12) + 1, calib_write_access, -1, 0, done);
      check((done[0] - 1 - predictor.p0_time) % 9 == phase, $sformatf("write took effect at phase %0d, aimed at %0d",
                                                                      (done[0] - 1 - predictor.p0_time) % 9, phase));
      wait_cycles(int'(test_rng.below(20)));
    end
  end

  // back-to-back writes that wait for the holding entry, reads in between and refused accesses
  for (int n = 0; n < 12; n++) begin
    v0 = calib_new_value(n % 2, a0);
    v1 = calib_new_value(test_rng.below(2), a1);
    v2 = calib_new_value(test_rng.below(2), a2);
    case (n % 6)
      0: calib_run('{1, 1, 0, 0, 0, 0, 0, 0, 0, 0}, '{a0, a1, a0, a1, a1, a1, a1, a1, a1, a0},
                   '{v0, v1, 0, 0, 0, 0, 0, 0, 0, 0}, cycle_at_phase(n % 9, 12), calib_write_access, -1, 0, done);
      1: begin
        // one entry written twice: the first value shows while the second waits
        v1 = (a0 >= A_BIN_EDGE) ? 32'(test_rng.below(320)) : 32'(256 + test_rng.below(1024));
        calib_run('{1, 1, 0, 0, 0, 0, 0, 0, 0, 0}, '{a0, a0, a0, a0, a0, a0, a0, a0, a0, a0},
                  '{v0, v1, 0, 0, 0, 0, 0, 0, 0, 0}, cycle_at_phase(n % 9, 12), calib_write_access, -1, 0, done);
      end
      2: calib_run('{1, 1, 1, 0, 0, 0, 0, 0, 0, 0, 0}, '{a0, a1, a2, a0, a1, a2, a2, a2, a2, a2, a2},
                   '{v0, v1, v2, 0, 0, 0, 0, 0, 0, 0, 0}, cycle_at_phase(n % 9, 12), calib_write_access, -1, 0, done);
      3: calib_run('{1, 0, 1, 0, 0, 0, 0, 0, 0}, '{a0, a0, a1, a0, a1, a1, a1, a1, a1},
                   '{v0, 0, v1, 0, 0, 0, 0, 0, 0}, cycle_at_phase(n % 9, 12), calib_write_access, -1, 0, done);
      4: calib_run('{1, 1, 0, 1, 0, 0, 0, 0, 0}, '{a0, A_BIN_EDGE + 4 * 15, A_CALIB_FACTOR + 4 * (REF_ETA * 16), a1, a0,
                                                 a1, a1, a1, a1},
                   '{v0, 32'h1, 0, v1, 0, 0, 0, 0, 0}, cycle_at_phase(n % 9, 12), calib_write_access, -1, 0, done);
      default: calib_run('{1, 0, 1, 0, 1, 0, 0, 0, 0, 0, 0}, '{a0, a1, a1, a0, a2, a1, a2, a2, a2, a2, a2},
                         '{v0, 0, v1, 0, v2, 0, 0, 0, 0, 0, 0}, cycle_at_phase(n % 9, 12), calib_write_access, -1, 0, done);
    endcase
    wait_cycles(int'(test_rng.below(30)));
  end

  // reads of random entries at random gaps while writes go on
  for (int n = 0; n < 30; n++) begin
    if (test_rng.chance(1, 3)) begin
      v0 = calib_new_value(test_rng.below(2), a0);
      apb_write(a0, v0);
    end
    if (test_rng.chance(1, 2)) a1 = A_BIN_EDGE + 4 * test_rng.below(15);
    else a1 = A_CALIB_FACTOR + 4 * test_rng.below(REF_ETA * 16);
    apb_read(a1, v1);
    wait_cycles(int'(test_rng.below(12)));
  end

  // re-timings: writes taking effect two cycles before the flush cycle F, in the marker cycle
  // just before it, and in F itself
  for (int n = 0; n < 3; n++) begin
    int new_depth;
    new_depth = (n % 2 == 0) ? 4 : 8;
    apb_write(A_ALIGN_DEPTH, 32'(new_depth));
    t = next_crossing_cycle(10, 20);
    schedule_fc(t, 2);
    marker = next_crossing_cycle(0, int'(t - predictor.cycle) + 9) - 1;
    flush = marker + 1;
    v0 = calib_new_value(n, a0);
    calib_run('{1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0}, '{a0, a0, a0, a0, a0, a0, a0, a0, a0, a0, a0, a0},
              '{v0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0}, flush - 1 + n, calib_write_access, flush, new_depth, done);
    check(done[0] == flush - 1 + n, $sformatf("write around the re-timing completed in cycle %0d, aimed at %0d",
                                              done[0], flush - 1 + n));
    if (done[0] - 1 == flush - 1) calib_hit("write taking effect in the marker cycle, applied at the end of the flush cycle");
    else if (done[0] - 1 < flush) calib_hit("write taking effect before the flush, applied at the end of the flush cycle");
    else if (done[0] - 1 == flush) calib_hit("write taking effect in the flush cycle, applied for re-timed crossing 1");
    wait_cycles(ORBIT_CYCLES);
    apb_expect(A_TIMING_STATUS, {24'h0, 4'(new_depth), 4'h1}, 32'h0000_00F3, "re-timed with the new ALIGN_DEPTH");
  end

  // reset while an entry waits: the entry is lost and the table reads its reset values
  v0 = calib_new_value(0, a0);
  void'(calib_new_value(1, a1));
  calib_run('{1}, '{a0}, '{v0}, cycle_at_phase(0, 12), calib_write_access, -1, 0, done);
  held = predictor.calib_holding();
  applies = predictor.calib_applies;
  auto_markers = 0;
  reset_device(3);
  check(held && predictor.calib_applies == 0, "write still held when the reset came, and not applied after it");
  apb_expect(a0, 32'd512, 32'hFFFF_FFFF, "factor written just before the reset reads its reset value");
  apb_expect(a1, 32'(64 * ((a1 - A_BIN_EDGE) / 4 + 1)), 32'hFFFF_FFFF, "bin edge reads its reset value after the reset");
  if (held) calib_hit("entry lost at reset");

  // a fresh start with the reset table
  configure(ORBIT, 6);
  markers_from = next_crossing_cycle(0, 10) - 1;
  auto_markers = 1;
  wait_cycles(ORBIT_CYCLES);
  load_model(bank);
  apb_write(A_MODEL_SWAP, 32'(0));
  wait_cycles(2 * ORBIT_CYCLES);

  points = '{"read while an entry waits", "refused access while an entry waits",
             "CALIB_FACTOR write waited for the holding register", "BIN_EDGE write waited for the holding register",
             "CALIB_FACTOR read while its write waits returns the old value",
             "BIN_EDGE read while its write waits returns the old value",
             "read completing two cycles after the apply returns the old value",
             "read completing three cycles after the apply returns the new value",
             "read after the apply returns the new value",
             "read returns the first of two writes to one entry while the second waits",
             "read after a write with timing not running returns the new value",
             "write taking effect before the flush, applied at the end of the flush cycle",
             "write taking effect in the marker cycle, applied at the end of the flush cycle",
             "write taking effect in the flush cycle, applied for re-timed crossing 1", "entry lost at reset"};
  foreach (points[i]) begin
    int hits;
    hits = calib_cover.exists(points[i]) ? calib_cover[points[i]] : 0;
    check(hits > 0, $sformatf("cover: %s (%0d)", points[i], hits));
    $display("cover %s: %0d", points[i], hits);
  end
  $display("%0d calibration reads compared with the model, %0d entries applied before the reset, %0d crossings changed by the write just before them",
           calib_reads, applies, write_sensitive);
  check(write_sensitive > 10, $sformatf("%0d crossings changed by the write just before them", write_sensitive));
  track_transfers = 0;
  common_end_checks();
  drain_outputs();
endtask

// EARLY SOF ON LANES THAT ARE NOT LOCKED
// A frame whose word-8 slot carries a sof is slipped on an unlocked lane too. It is not
// counted, it never locks the lane, and the sof in that slot starts the next frame. The lanes
// are unlocked once from reset and once by a resync whose next marker agrees, so no flush
// comes between.
function automatic bit [47:0] lanes_except(int lanes[$]);
  bit [47:0] value;
  value = {48{1'b1}};
  foreach (lanes[i]) value[lanes[i]] = 1'b0;
  return value;
endfunction

// Locked lanes hold the skew the sources send in crossing k, the others the skew of their
// last lock, which is 0 for a lane not locked since reset
task automatic expect_skews(longint k, string what);
  for (int l = 0; l < REF_LANES; l++)
    if (predictor.lanes[l].locked) expect_model_skew(l, sources.delay_of(l, k), what);
  expect_lane_skews(what);
endtask

task automatic expect_no_counts(int lanes[$], string what);
  foreach (lanes[i]) begin
    int total;
    total = 0;
    for (int c = 0; c < 5; c++) total += predictor.class_count[lanes[i]][c];
    check(total == 0, $sformatf("%s: model counts %0d frames on lane %0d", what, total, lanes[i]));
    expect_counters_match_model(lanes[i]);
  end
endtask

// The model saw the case: frames slipped by an early sof while the lane was not locked
function automatic void expect_early_sof(int lanes[$], int count, string what);
  foreach (lanes[i])
    check(predictor.lanes[lanes[i]].early_sof_unlocked == count,
          $sformatf("%s: model saw %0d such frames on lane %0d, expected %0d", what,
                    predictor.lanes[lanes[i]].early_sof_unlocked, lanes[i], count));
endfunction

task automatic wait_crossing(longint k);
  wait_for_step();
  wait_cycles(int'(sources.p0 + 9 * k - predictor.cycle));
endtask

task automatic test_early_sof_unlocked();
  mzg_ref_bank bank;
  int first_orbit[$];
  int before_marker[$];
  int at_marker[$];
  int mid_orbit[$];
  int quiet_lanes[$];
  int locked_lane;
  bank = new();
  first_orbit = '{2, 3};
  before_marker = '{12, 13};
  at_marker = '{20, 21};
  mid_orbit = '{30};
  locked_lane = 40;
  configure(ORBIT, 6);
  random_skews(6);
  sources.skew[2] = 4;
  sources.skew[3] = 6;
  sources.skew[12] = 5;
  sources.skew[13] = 1;
  sources.skew[20] = 6;
  sources.skew[21] = 2;
  sources.skew[30] = 3;
  sources.skew[locked_lane] = 4;
  random_model(test_rng, bank, 1);
  load_model(bank);
  start_traffic(40);

  // first orbit from reset: crossing 1 one word early, so the first marker frame is slipped
  foreach (first_orbit[i]) sources.set_fault(first_orbit[i], 1, FAULT_EARLY_SLIP);
  // after the resync: a mid-orbit frame early, the marker frame early, the frame after it early
  foreach (mid_orbit[i]) sources.set_fault(mid_orbit[i], ORBIT + 30, FAULT_EARLY_SLIP);
  foreach (before_marker[i]) sources.set_fault(before_marker[i], 2 * ORBIT, FAULT_EARLY_SLIP);
  foreach (at_marker[i]) sources.set_fault(at_marker[i], 2 * ORBIT + 1, FAULT_EARLY_SLIP);
  // a locked lane whose marker frame comes early locks again on it at once
  sources.set_fault(locked_lane, 3 * ORBIT, FAULT_EARLY_SLIP);
  // resync in crossing 20 of the second orbit; the marker that follows agrees
  schedule_fc(sources.p0 + 9 * (ORBIT + 20) + 4, 2);
  swap_soon();

  // first orbit: the slipped marker frame did not lock its lane
  wait_crossing(5);
  expect_early_sof(first_orbit, 1, "first marker frame slipped on a lane never locked");
  check(lock_mask() == lanes_except(first_orbit), "model leaves lanes 2 and 3 unlocked in the first orbit");
  expect_lanes_locked(lanes_except(first_orbit), "lanes with a slipped first marker frame not locked");
  expect_no_counts(first_orbit, "slipped frame on a lane never locked");
  foreach (first_orbit[i]) expect_model_skew(first_orbit[i], 0, "lane never locked");
  expect_skews(5, "lanes 2 and 3 not locked since reset read 0");
  apb_expect(A_STATUS, 32'h0, 32'h0000_000C, "no bad frame or lock loss flagged for unlocked lanes");

  // second orbit: locked at the next marker frame, at the new skew
  wait_crossing(ORBIT + 5);
  check(lock_mask() == {48{1'b1}}, "model locks every lane at the second marker frame");
  expect_lanes_locked({48{1'b1}}, "every lane locked in the second orbit");
  expect_skews(ORBIT + 5, "skews after the first orbit, one less on lanes 2 and 3");
  expect_no_counts(first_orbit, "lanes locked after a slipped marker frame");

  check(predictor.cycle < sources.p0 + 9 * (ORBIT + 20), "second-orbit checks done before the resync");
  wait_crossing(ORBIT + 36);
  check(lock_mask() == '0, "model unlocks every lane after the resync");
  expect_lanes_locked('0, "every lane unlocked after the resync");
  expect_lane_skews("every lane keeps its skew after the resync");

  // third orbit: the early marker frame locks its lane, the slipped one does not
  wait_crossing(2 * ORBIT + 5);
  expect_early_sof(mid_orbit, 1, "mid-orbit frame slipped on a lane unlocked by the resync");
  expect_early_sof(before_marker, 1, "frame before the marker frame slipped on an unlocked lane");
  expect_early_sof(at_marker, 1, "marker frame slipped on a lane unlocked by the resync");
  check(lock_mask() == lanes_except(at_marker), "model locks every lane but 20 and 21 in the third orbit");
  expect_lanes_locked(lanes_except(at_marker), "lanes 20 and 21 unlocked after a slipped marker frame");
  foreach (at_marker[i])
    expect_model_skew(at_marker[i], sources.delay_of(at_marker[i], ORBIT + 5), "lane unlocked by the resync");
  expect_skews(2 * ORBIT + 5, "new skew after an early marker frame, lanes 20 and 21 at the old one");
  quiet_lanes = {first_orbit, before_marker, at_marker, mid_orbit};
  expect_no_counts(quiet_lanes, "slipped frames on unlocked lanes");
  expect_counters_match_model(locked_lane);
  apb_expect(A_STATUS, 32'h0, 32'h0000_000C, "no bad frame or lock loss flagged for unlocked lanes");
  check(predictor.status[ST_BAD_FRAME] == 0 && predictor.status[ST_LOCK_LOST] == 0,
        "model flags no bad frame or lock loss");

  // fourth orbit: lanes 20 and 21 locked; the locked lane lost lock and took it again
  wait_crossing(3 * ORBIT + 5);
  check(lock_mask() == {48{1'b1}}, "model locks every lane in the fourth orbit");
  check(predictor.class_count[locked_lane][CLS_SLIPPED] == 1, "model counts the slipped frame of the locked lane");
  expect_lanes_locked({48{1'b1}}, "every lane locked in the fourth orbit");
  expect_skews(3 * ORBIT + 5, "lanes 20, 21 and 40 at the new skew");
  expect_no_counts(quiet_lanes, "slipped frames on unlocked lanes");
  expect_counters_match_model(locked_lane);
  apb_expect(A_STATUS, 32'(predictor.status), 32'h0000_000C, "bad frame and lock loss of the locked lane");
  check(predictor.status[ST_BAD_FRAME] == 1 && predictor.status[ST_LOCK_LOST] == 1,
        "model flags the locked lane's slipped frame and lock loss");
  check(skew_reads_never_locked > 0, "LANE_SKEW read of a lane not locked since reset");
  check(skew_reads_kept > 0, "LANE_SKEW read of a lane unlocked after a lock at a nonzero skew");
  wait_cycles(ORBIT_CYCLES);
  common_end_checks();
  drain_outputs();
endtask

// TEST PROCESSES
`MZG_TOP_TEST("model_selftest", test_model_selftest())
`MZG_TOP_TEST("clean_a0", test_clean(0))
`MZG_TOP_TEST("clean_a4", test_clean(4))
`MZG_TOP_TEST("clean_a8", test_clean(8))
`MZG_TOP_TEST("latency", test_latency())
`MZG_TOP_TEST("swap", test_swap())
`MZG_TOP_TEST("bad_frames", test_bad_frames())
`MZG_TOP_TEST("reset", test_reset())
`MZG_TOP_TEST("resync", test_resync())
`MZG_TOP_TEST("misplaced_marker", test_misplaced_marker())
`MZG_TOP_TEST("faults_mix", test_faults_mix())
`MZG_TOP_TEST("slip_before_marker", test_slip_before_marker())
`MZG_TOP_TEST("resync_edges", test_resync_edges())
`MZG_TOP_TEST("orbit_change", test_orbit_change())
`MZG_TOP_TEST("registers", test_registers())
`MZG_TOP_TEST("mask_unmask", test_mask_unmask())
`MZG_TOP_TEST("early_slip", test_early_slip())
`MZG_TOP_TEST("reg_writes", test_reg_writes())
`MZG_TOP_TEST("retime_depths", test_retime_depths())
`MZG_TOP_TEST("calib_reads", test_calib_reads())
`MZG_TOP_TEST("early_sof_unlocked", test_early_sof_unlocked())
