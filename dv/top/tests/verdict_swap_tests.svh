// CROSSING VERDICT AT THE WORD-8 READ AND SWAP ENTRY AT A FLUSH

// OUTPUT FRAMES AT THE PORTS
// Lane 1 words 6 and 7 and the status bytes of every frame, keyed by the cycle of word 0. The
// record is taken from the ports, so the tests below check the flags and banks without the
// model. Cycle c has its rising edge at time 5 + 2c.
bit        port_record;
longint    port_start;
bit [31:0] port_flags[longint];    // lane 1 word 6
bit [31:0] port_split[longint];    // lane 1 word 7
bit [23:0] port_status[longint];   // status bytes of lanes 2, 1 and 0

always @(posedge clk) begin
  longint c;
  if (port_record && rst_n === 1'b1 && $time >= 5) begin
    c = longint'(($time - 5) / 2);
    if (out_valid[1] === 1'b1 && out_sof[1] === 1'b1) port_start = c;
    if (out_valid[1] === 1'b1 && c == port_start + 6) port_flags[port_start] = out_data[1];
    if (out_valid[1] === 1'b1 && c == port_start + 7) port_split[port_start] = out_data[1];
    if (out_valid[1] === 1'b1 && c == port_start + 8)
      port_status[port_start] = {out_data[2][7:0], out_data[1][7:0], out_data[0][7:0]};
  end
end

// Lane 1 word 6 bits 1:0 and the status bytes of the frame starting in cycle start
function automatic void expect_crossing_flags(longint start, bit unlocked, bit bad, string what);
  bit [23:0] status;
  if (!port_flags.exists(start) || !port_status.exists(start)) begin
    fail($sformatf("%s: no output frame starts in cycle %0d", what, start), 1);
    return;
  end
  status = port_status[start];
  check(port_flags[start][1:0] == {bad, unlocked},
        $sformatf("%s: lane 1 word 6 bits 1:0 are %02b, expected %02b (bad frame %0b, unlocked lane %0b)", what,
                  port_flags[start][1:0], {bad, unlocked}, bad, unlocked));
  check(status[1:0] == {bad, unlocked} && status[9:8] == {bad, unlocked} && status[17:16] == {bad, unlocked},
        $sformatf("%s: status bytes %06h, expected bits 1:0 %02b on every lane", what, status, {bad, unlocked}));
endfunction

// A FRAME ONE WORD EARLY AT EVERY SKEW
localparam int EARLY_ORBIT = 12;
localparam int EARLY_LANE  = 20;    // lane 20+s sends at skew s

int early_slips[REF_LANES];         // slipped frames counted on each lane, as the checks expect them

// One case: in the orbit starting at crossing base every lane is locked. The lane at skew
// first_skew sends frame base+3 one word early, so frame base+2 is slipped and the lane is
// unlocked for the rest of the orbit. The lane at skew second_skew does the same with frame
// base+7, so crossing base+6 has a locked lane with a bad frame and an unlocked lane. A word
// slip two crossings later puts each lane back at its skew, so both lock again at the next
// marker frame.
task automatic early_word8_case(int depth, int first_skew, int second_skew);
  longint base;
  longint start;
  int     lanes[2];
  string  what;
  wait_for_step();
  base = sources.abs_of(predictor.cycle) + 2;
  base = base + longint'(EARLY_ORBIT) - 1 - (base + longint'(EARLY_ORBIT) - 1) % longint'(EARLY_ORBIT);
  lanes[0] = EARLY_LANE + first_skew;
  lanes[1] = EARLY_LANE + second_skew;
  sources.set_fault(lanes[0], base + 3, FAULT_EARLY_SLIP);
  sources.set_fault(lanes[0], base + 5, FAULT_WORD_SLIP);
  sources.set_fault(lanes[1], base + 7, FAULT_EARLY_SLIP);
  sources.set_fault(lanes[1], base + 9, FAULT_WORD_SLIP);
  early_slips[lanes[0]]++;
  early_slips[lanes[1]]++;

  // every frame of the orbit has left
  wait_cycles(int'(sources.p0 + 9 * (base + EARLY_ORBIT) + longint'(depth + SPEC_D_OFFSET) + 10 - predictor.cycle));
  check(predictor.align_in_force == depth, $sformatf("ALIGN_DEPTH %0d in force in the model", predictor.align_in_force));
  for (int k = 0; k < EARLY_ORBIT; k++) begin
    what = $sformatf("ALIGN_DEPTH %0d, skews %0d and %0d, crossing %0d", depth, first_skew, second_skew, k);
    start = sources.p0 + 9 * (base + k) + longint'(depth + SPEC_D_OFFSET);
    expect_crossing_flags(start, k >= 3, k == 2 || k == 6, what);
  end
  foreach (lanes[i]) begin
    apb_expect(A_LANE_ERR + 4 * (8 * lanes[i] + CLS_SLIPPED), 32'(early_slips[lanes[i]]), 32'h0000_FFFF,
               $sformatf("ALIGN_DEPTH %0d: LANE_ERR_COUNT of lane %0d (skew %0d) counts its slipped frames", depth,
                         lanes[i], sources.skew[lanes[i]]));
    expect_counters_match_model(lanes[i]);
  end
  apb_expect(A_STATUS, 32'h0000_000C, 32'h0000_000C,
             $sformatf("ALIGN_DEPTH %0d, skews %0d and %0d: STATUS bad frame and lock lost", depth, first_skew,
                       second_skew));
  apb_write(A_STATUS, 32'h0000_000C);
  apb_expect(A_STATUS, 32'h0, 32'h0000_000C, "STATUS bits 2 and 3 cleared");
endtask

// Every lane skew from 0 to the depth slipped alone, and each but skew 0 beside the lane at
// skew 0. The lane at skew 0 is slipped alone, and beside an unlocked lane in every other case.
task automatic early_word8_depth(int depth);
  for (int s = 0; s <= depth; s++) early_word8_case(depth, s, (s == 0) ? depth : 0);
endtask

task automatic test_verdict_early_word8();
  bit [31:0] mask;
  int depths[2] = '{8, 4};
  port_record = 1;
  configure(EARLY_ORBIT, depths[0]);
  sources.orbit_len = EARLY_ORBIT;
  random_skews(depths[1]);
  for (int s = 0; s <= 8; s++) sources.skew[EARLY_LANE + s] = s;
  for (int l = 0; l < REF_LANES; l++) early_slips[l] = 0;
  start_traffic(40);
  wait_for_step();
  while (!predictor.running) @(predictor_stepped);
  wait_cycles(2 * 9 * EARLY_ORBIT);
  expect_lanes_locked({48{1'b1}}, "every lane locked at ALIGN_DEPTH 8");
  early_word8_depth(depths[0]);

  // ALIGN_DEPTH 4 from the next orbit, with the lanes at skews 5 to 8 masked
  mask = '0;
  for (int s = depths[1] + 1; s <= 8; s++) mask[EARLY_LANE + s] = 1'b1;
  apb_write(A_LANE_MASK0, mask);
  apb_write(A_ALIGN_DEPTH, 32'(depths[1]));
  schedule_fc(next_crossing_cycle(EARLY_ORBIT / 2, 9) + 2, 2);
  wait_cycles(int'(next_crossing_cycle(0, 9 * (EARLY_ORBIT / 2 + 2)) - predictor.cycle) + 9 * 2);
  apb_expect(A_TIMING_STATUS, {8'h0, 8'h0, 8'h0, 4'(depths[1]), 4'h1}, 32'h0000_00F3, "re-timed to ALIGN_DEPTH 4");
  expect_lanes_locked(~{16'h0, mask}, "every unmasked lane locked at ALIGN_DEPTH 4");
  apb_write(A_STATUS, 32'h0000_000C);
  early_word8_depth(depths[1]);

  expect_lanes_locked(~{16'h0, mask}, "every unmasked lane locked again at the end");
  check(predictor.class_count[EARLY_LANE][CLS_SLIPPED] == early_slips[EARLY_LANE],
        $sformatf("model counts %0d slipped frames on the lane at skew 0, expected %0d",
                  predictor.class_count[EARLY_LANE][CLS_SLIPPED], early_slips[EARLY_LANE]));
  common_end_checks();
  drain_outputs();
  port_record = 0;
endtask

`MZG_TOP_TEST("verdict_early_word8", test_verdict_early_word8())

// SWAP PENDING ACROSS A FLUSH AT ITS ENTRY CYCLE
localparam int FLUSH_ORBIT   = 9;
localparam int FLUSH_RETIMED = 10;     // ORBIT_LEN written before the re-timing
localparam int FLUSH_SKEW    = 3;

mzg_ref_bank flush_bank[REF_ENSEMBLES][2];
int          flush_active[REF_ENSEMBLES];
bit          flush_valid[REF_ENSEMBLES][2];
int          flush_delay;              // model window, setup to PREADY

// Bank bits of one ensemble in the frame starting in cycle start: lane 1 word 6 bits 8:7 for
// ensemble 0, lane 1 word 7 bits 8:7 for ensemble 1
function automatic bit [1:0] frame_bank_bits(int ens, longint start);
  return (ens == 0) ? port_flags[start][8:7] : port_split[start][8:7];
endfunction

// Checks and seals the shadows of the named stores, the checks running side by side
task automatic flush_seal(bit [1:0] named);
  bit [31:0] status;
  int        polls;
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    if (!named[e]) continue;
    apb_write(store_status_addr(e) + 4, flush_bank[e][1 - flush_active[e]].crc32());
    apb_write(store_status_addr(e) + 8, 32'h1);
  end
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    if (!named[e]) continue;
    polls = 0;
    do begin
      apb_read(store_status_addr(e), status);
      polls++;
      if (status[3]) wait_cycles(64);
    end while (status[3] && polls < 100);
    check(!status[3] && status[4] && status[2], $sformatf("store %0d: shadow sealed, status %08h", e, status));
  end
endtask

// Store status of ensemble e after a swap fired or while it is still pending
task automatic flush_expect_store(int e, bit pending, bit fired, int target, string what);
  int bank;
  bank = fired ? 1 - flush_active[e] : flush_active[e];
  if (pending)
    expect_store(e, {4'h0, 12'(target), 8'h0, 1'b0, 1'b1, 3'h0, 1'b1, flush_valid[e][bank], 1'(bank)}, 32'h0FFF_0047, what);
  else if (fired)
    expect_store(e, {25'h0, 1'b0, 3'h0, 1'b0, 1'b1, 1'(bank)}, 32'h0000_0047, what);
  else
    expect_store(e, {25'h0, 1'b0, 4'h0, flush_valid[e][bank], 1'(bank)}, 32'h0000_0043, what);
endtask

// Moves the sources to a new timing that starts in cycle p0, so that the marker of the new
// timing falls in cycle p0-1. The sources switch in cycle p0-2, after the step of p0-3.
task automatic flush_restart(longint p0, int orbit_len);
  wait_for_step();
  while (predictor.cycle < p0 - 2) @(predictor_stepped);
  check(predictor.cycle == p0 - 2, $sformatf("sources switched in cycle %0d, planned %0d", predictor.cycle, p0 - 2));
  sources.restart(p0, orbit_len);
  while (predictor.cycle <= p0) @(predictor_stepped);
  check(predictor.flush_time == p0, $sformatf("model flushed in cycle %0d, the marker planned it for %0d",
                                              predictor.flush_time, p0));
endtask

// One trial. A swap of the named stores for crossing X is accepted two cycles after the
// previous crossing X entered the engines. ORBIT_LEN is written to 10, a resync comes in
// crossing X, and the marker makes the flush cycle F the entry cycle of crossing X plus
// offset. A crossing whose first candidate would enter in F or later is dropped, so for an
// offset of -1 or 0 the swap stays pending and fires at re-timed crossing X. For +1 crossing X
// entered before F and the swap fired for it.
task automatic flush_trial(bit [1:0] named, int offset, int target, int next_depth);
  longint previous_entry;
  longint entry;
  longint flush;
  longint retimed_entry;
  longint done;
  longint start;
  longint boundary;
  int     depth;
  int     fired[REF_ENSEMBLES];
  bit     entered;
  bit [31:0] status;
  string  what;
  what = $sformatf("stores %02b, crossing %0d, flush at its entry %s%0d", named, target, (offset < 0) ? "-" : "+",
                   (offset < 0) ? -offset : offset);
  entered = offset > 0;
  depth = predictor.align_in_force;
  for (int e = 0; e < REF_ENSEMBLES; e++) fired[e] = predictor.stores[e].swaps_fired;

  // swap accepted after the previous crossing X entered
  previous_entry = entry_cycle(target, 2 * flush_delay + 20);
  write_done_at(A_MODEL_SWAP, swap_word(named, target), previous_entry + 4, flush_delay, 0, done);
  check(done == previous_entry + 4, $sformatf("%s: swap accepted %0d cycles after the previous entry", what,
                                              done - 2 - previous_entry));
  entry = previous_entry + 9 * FLUSH_ORBIT;
  flush = entry + longint'(offset);

  // ORBIT_LEN 10, resync in phase 1 of crossing X, marker in F-1
  apb_write(A_ORBIT_LEN, 32'(FLUSH_RETIMED));
  check(predictor.cycle + 2 < entry - longint'(depth + 8 + REF_ENTRY) + 1, $sformatf("%s: resync still ahead", what));
  schedule_fc(entry - longint'(depth + 8 + REF_ENTRY) + 1, 2);
  flush_restart(flush, FLUSH_RETIMED);
  retimed_entry = flush + 9 * longint'(target) + longint'(depth + 8 + REF_ENTRY);

  // the stores and STATUS after the flush, before re-timed crossing X enters
  for (int e = 0; e < REF_ENSEMBLES; e++)
    flush_expect_store(e, named[e] && !entered, named[e] && entered, target,
                       $sformatf("%s, after the flush", what));
  apb_read(A_STATUS, status);
  check(status[ST_SWAP] == (named[0] && entered) && status[ST_SWAP1] == (named[1] && entered),
        $sformatf("%s: STATUS swap bits %0b and %0b after the flush, expected %0b and %0b", what, status[ST_SWAP],
                  status[ST_SWAP1], named[0] && entered, named[1] && entered));
  check(predictor.cycle < retimed_entry + 1, $sformatf("%s: reads after the flush done %0d cycles before the entry",
                                                       what, retimed_entry + 1 - predictor.cycle));
  for (int e = 0; e < REF_ENSEMBLES; e++)
    check(predictor.stores[e].swaps_fired == fired[e] + int'(named[e] && entered),
          $sformatf("%s: model fired %0d swaps of store %0d after the flush", what,
                    predictor.stores[e].swaps_fired - fired[e], e));

  // re-timed crossing X enters and the swap has fired
  wait_cycles(int'(retimed_entry + 4 - predictor.cycle));
  for (int e = 0; e < REF_ENSEMBLES; e++)
    flush_expect_store(e, 0, named[e], target, $sformatf("%s, after re-timed crossing %0d entered", what, target));
  apb_read(A_STATUS, status);
  check(status[ST_SWAP] == named[0] && status[ST_SWAP1] == named[1],
        $sformatf("%s: STATUS swap bits %0b and %0b after the entry", what, status[ST_SWAP], status[ST_SWAP1]));
  for (int e = 0; e < REF_ENSEMBLES; e++)
    check(predictor.stores[e].swaps_fired == fired[e] + int'(named[e]),
          $sformatf("%s: model fired %0d swaps of store %0d", what, predictor.stores[e].swaps_fired - fired[e], e));

  // banks of the frames: old-timing crossing X is never sent, re-timed crossings before X
  // take the old bank unless X entered before the flush
  wait_cycles(int'(flush + 9 * longint'(target + 1) + longint'(depth + SPEC_D_OFFSET) + 10 - predictor.cycle));
  check(!port_flags.exists(entry - longint'(REF_ENTRY) + longint'(REF_L)),
        $sformatf("%s: no frame of the flushed crossing %0d", what, target));
  for (int k = 0; k <= target + 1; k++) begin
    start = flush + 9 * longint'(k) + longint'(depth + SPEC_D_OFFSET);
    if (!port_flags.exists(start) || !port_split.exists(start) || !port_status.exists(start)) begin
      fail($sformatf("%s: no frame of re-timed crossing %0d in cycle %0d", what, k, start), 1);
      continue;
    end
    for (int e = 0; e < REF_ENSEMBLES; e++) begin
      int bank;
      bank = (named[e] && (entered || k >= target)) ? 1 - flush_active[e] : flush_active[e];
      check(frame_bank_bits(e, start) == {!(flush_valid[e][bank] || bank != flush_active[e]), 1'(bank)},
            $sformatf("%s: re-timed crossing %0d carries ensemble-%0d bank bits %02b, expected bank %0d%s", what, k,
                      e, frame_bank_bits(e, start), bank,
                      (flush_valid[e][bank] || bank != flush_active[e]) ? "" : " invalid"));
    end
    check(port_status[start][2] == port_flags[start][8] && port_status[start][10] == port_flags[start][8] &&
          port_status[start][18] == port_flags[start][8],
          $sformatf("%s: status bytes %06h of re-timed crossing %0d against lane 1 word 6 bit 8", what,
                    port_status[start], k));
  end

  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    if (!named[e]) continue;
    flush_active[e] = 1 - flush_active[e];
    flush_valid[e][flush_active[e]] = 1;
  end
  apb_write(A_STATUS, 32'(1 << ST_SWAP) | 32'(1 << ST_SWAP1));

  // back to ORBIT_LEN 9 at the next orbit boundary, then the new shadows sealed
  apb_write(A_ORBIT_LEN, 32'(FLUSH_ORBIT));
  apb_write(A_ALIGN_DEPTH, 32'(next_depth));
  wait_for_step();
  boundary = next_crossing_cycle(0, 9 * 3);
  schedule_fc(boundary - 9 * 3 + 4, 2);
  flush_restart(boundary, FLUSH_ORBIT);
  wait_cycles(9 * FLUSH_ORBIT);
  apb_expect(A_TIMING_STATUS, {4'h0, 12'(FLUSH_ORBIT), 8'h0, 4'(next_depth), 4'h1}, 32'h0FFF_00F3,
             $sformatf("%s: ORBIT_LEN 9 again", what));
  expect_lanes_locked({48{1'b1}}, $sformatf("%s: lanes locked again", what));
  flush_seal(named);
endtask

// Both stores start with bank 0 invalid and a sparse model sealed in bank 1 whose candidates
// fail every working point. After the first swap bank 0 holds the zero image, which passes
// every candidate, so each later swap changes the objects as well as the bank bits.
task automatic test_swap_flush_entry();
  bit [1:0] named[3] = '{2'b01, 2'b10, 2'b11};
  int depths[3] = '{3, 6, 8};
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    for (int b = 0; b < 2; b++) begin
      flush_bank[e][b] = new();
      flush_valid[e][b] = 0;
    end
    tmr_sparse_model(flush_bank[e][1], e, 1);
    flush_active[e] = 0;
  end
  port_record = 1;
  apb_write(A_WP_MASK1, 32'h1);
  apb_write(A_OBJ_SPLIT, 32'd6);
  configure(FLUSH_ORBIT, depths[0]);
  sources.orbit_len = FLUSH_ORBIT;
  random_skews(FLUSH_SKEW);
  tmr_fill_shadow(0, flush_bank[0][1]);
  tmr_fill_shadow(1, flush_bank[1][1]);
  flush_seal(2'b11);
  start_traffic(40);
  wait_for_step();
  while (!predictor.running) @(predictor_stepped);
  wait_cycles(2 * 9 * FLUSH_ORBIT);
  expect_lanes_locked({48{1'b1}}, "every lane locked");
  model_window_delay(flush_delay);
  check(flush_delay == 4, $sformatf("model window answers %0d cycles after the setup", flush_delay));

  foreach (named[n]) begin
    for (int offset = -1; offset <= 1; offset++) begin
      int next_depth;
      next_depth = (offset == 1 && n < 2) ? depths[n + 1] : predictor.align_in_force;
      flush_trial(named[n], offset, 1 + (3 * n + offset + 1) % 3, next_depth);
    end
  end
  check(predictor.stores[0].swaps_fired == 6 && predictor.stores[1].swaps_fired == 6,
        $sformatf("model fired %0d and %0d swaps", predictor.stores[0].swaps_fired, predictor.stores[1].swaps_fired));
  check(bank_sensitive > 0 && bank1_sensitive > 0,
        $sformatf("%0d and %0d crossings would differ under the other banks", bank_sensitive, bank1_sensitive));
  ens_end_checks();
  port_record = 0;
endtask

`MZG_TOP_TEST("swap_flush_entry", test_swap_flush_entry())
