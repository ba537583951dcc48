localparam int MON_ORBIT = 40;

mzg_ref_monitor monitor;

// PORT RECORD
// What the link sources drove and what the global-trigger receiver saw, per cycle: lanes 0 to
// 47, then output lanes 0 to 2, each as {unknown, sof, valid, data}.
typedef bit [34:0] mon_row_t[REF_LANES + REF_OUT_LANES];

bit       mon_recording;
longint   mon_port_cycle;
mon_row_t mon_record[longint];

// words of the last slot read
bit [31:0] mon_seen_data[MON_WORDS];
bit [31:0] mon_seen_flags[MON_WORDS];
bit        mon_seen_err[MON_WORDS];

// words for a slot write
bit [31:0] mon_new_data[MON_WORDS];
bit [1:0]  mon_new_flags[MON_WORDS];

function automatic void attach_monitor();
  monitor = new(predictor);
  predictor.mon = monitor;
  mon_recording = 0;
endfunction

// The predictor advances its cycle at the rising edge, so the cycle the next edge samples is
// read at the falling edge.
always @(negedge clk) if (predictor != null) mon_port_cycle = predictor.cycle;

always @(posedge clk) begin
  if (mon_recording) begin
    mon_row_t row;
    for (int l = 0; l < REF_LANES; l++) row[l] = {1'b0, link_sof[l] === 1'b1, link_valid[l] === 1'b1, 32'(link_data[l])};
    for (int i = 0; i < REF_OUT_LANES; i++)
      row[REF_LANES+i] = {$isunknown(out_data[i]), out_sof[i] === 1'b1, out_valid[i] === 1'b1, 32'(out_data[i])};
    mon_record[mon_port_cycle] = row;
  end
end

// HELPERS
function automatic bit [31:0] mon_arm_word(bit [REF_MON_SLOTS-1:0] slots, int crossing);
  return {5'h0, slots, 4'h0, 12'(crossing)};
endfunction

function automatic longint mon_p(longint abs_crossing);
  return sources.p0 + 9 * abs_crossing;
endfunction

function automatic longint mon_abs_now();
  return sources.abs_of(predictor.cycle);
endfunction

task automatic mon_wait_until(longint at);
  wait_for_step();
  while (predictor.cycle < at) @(predictor_stepped);
endtask

task automatic mon_start(int orbit, int depth, bit with_model, int wp_style);
  mzg_ref_bank bank;
  sources.orbit_len = orbit;
  configure(orbit, depth);
  if (with_model) begin
    bank = new();
    random_model(test_rng, bank, wp_style);
    mon_load_model(bank);
  end
  start_traffic(40);
  if (with_model) swap_soon();
endtask

// Waits for the model to end every named slot, then leaves the device a few cycles.
task automatic mon_wait_idle(bit [REF_MON_SLOTS-1:0] slots, int limit, string what);
  int waited;
  bit busy;
  waited = 0;
  wait_for_step();
  do begin
    busy = 0;
    for (int s = 0; s < REF_MON_SLOTS; s++) if (slots[s] && monitor.active(s)) busy = 1;
    if (busy) @(predictor_stepped);
    waited++;
  end while (busy && waited < limit);
  check(!busy, $sformatf("%s: model slots %03h idle within %0d cycles", what, slots, limit));
  wait_cycles(16);
endtask

task automatic mon_wait_count(int slot, int target_count, int limit);
  int waited;
  waited = 0;
  wait_for_step();
  while (monitor.count[slot] < target_count && waited < limit) begin
    @(predictor_stepped);
    waited++;
  end
  check(monitor.count[slot] >= target_count, $sformatf("model slot %0d reached count %0d", slot, target_count));
endtask

// MON_SLOT_STATUS against the model; the count may differ by the tolerance where the read
// takes cycles while the count moves
task automatic mon_expect_status(int slot, string what, int tolerance, output int seen_count);
  bit [31:0] seen;
  bit [31:0] expected;
  int diff;
  expected = monitor.status_word(slot);
  apb_read(A_MON_STATUS + 4 * slot, seen);
  seen_count = int'(seen[26:16]);
  diff = seen_count - monitor.count[slot];
  if (diff < 0) diff = -diff;
  check(seen[2:0] == expected[2:0] && seen[15:3] == '0 && seen[31:27] == '0 && diff <= tolerance,
        $sformatf("%s: MON_SLOT_STATUS%0d reads %08h, model %08h (count tolerance %0d)", what, slot, seen,
                  expected, tolerance));
endtask

task automatic mon_expect_done(bit [REF_MON_SLOTS-1:0] slots, string what);
  int seen_count;
  for (int s = 0; s < REF_MON_SLOTS; s++) if (slots[s]) mon_expect_status(s, what, 0, seen_count);
endtask

// Back-to-back slot window reads of the slot in MON_WINDOW, each set up in the cycle after the
// last completed, to keep full-slot reads short
task automatic mon_read_burst(int first, int n);
  int waited;
  @(negedge clk);
  for (int i = 0; i < 2 * n; i++) begin
    int a;
    a = first + i / 2;
    apb_bus.psel    = 1'b1;
    apb_bus.penable = 1'b0;
    apb_bus.pwrite  = 1'b0;
    apb_bus.pstrb   = 4'h0;
    apb_bus.paddr   = 16'((i % 2 == 1) ? A_MON_FLAGS + 8 * a : A_MON_DATA + 8 * a);
    @(negedge clk);
    apb_bus.penable = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (apb_bus.pready !== 1'b1 && waited < 5000);
    if (i % 2 == 1) mon_seen_flags[a] = apb_bus.prdata;
    else mon_seen_data[a] = apb_bus.prdata;
    if (i % 2 == 0) mon_seen_err[a] = 0;
    if (apb_bus.pslverr !== 1'b0 || waited >= 5000) mon_seen_err[a] = 1;
    @(negedge clk);
  end
  apb_bus.psel    = 1'b0;
  apb_bus.penable = 1'b0;
endtask

// Back-to-back writes, each set up in the cycle after the last completed
task automatic mon_burst_write(int unsigned addresses[$], bit [31:0] values[$], string what);
  int waited;
  int refused;
  refused = 0;
  @(negedge clk);
  foreach (addresses[i]) begin
    apb_bus.psel    = 1'b1;
    apb_bus.penable = 1'b0;
    apb_bus.pwrite  = 1'b1;
    apb_bus.pstrb   = 4'hF;
    apb_bus.paddr   = 16'(addresses[i]);
    apb_bus.pwdata  = values[i];
    @(negedge clk);
    apb_bus.penable = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (apb_bus.pready !== 1'b1 && waited < 5000);
    if (apb_bus.pslverr !== 1'b0 || waited >= 5000) refused++;
    @(negedge clk);
  end
  apb_bus.psel    = 1'b0;
  apb_bus.penable = 1'b0;
  apb_bus.pwrite  = 1'b0;
  check(refused == 0, $sformatf("%s: %0d of %0d writes refused", what, refused, addresses.size()));
endtask

task automatic mon_write_burst(int first, int n);
  int unsigned addresses[$];
  bit [31:0]   values[$];
  for (int a = first; a < first + n; a++) begin
    addresses.push_back(A_MON_DATA + 8 * a);
    values.push_back(mon_new_data[a]);
    addresses.push_back(A_MON_FLAGS + 8 * a);
    values.push_back({30'h0, mon_new_flags[a]});
  end
  mon_burst_write(addresses, values, $sformatf("slot words %0d to %0d", first, first + n - 1));
endtask

// The shadow bank written back to back, then checked and sealed
task automatic mon_load_model(mzg_ref_bank bank);
  int unsigned addresses[$];
  bit [31:0]   values[$];
  bit [31:0]   status;
  int          polls;
  for (int i = 0; i < REF_NODES; i++) begin
    addresses.push_back(A_MODEL_NODE + 4 * i);
    values.push_back({12'h0, bank.node[i]});
  end
  for (int k = 0; k < REF_WPS; k++) begin
    addresses.push_back(A_MODEL_WP + 4 * k);
    values.push_back({15'h0, bank.wp[k]});
  end
  for (int i = 0; i < REF_LEAVES; i++) begin
    addresses.push_back(A_MODEL_LEAF + 4 * i);
    values.push_back({20'h0, bank.leaf[i]});
  end
  mon_burst_write(addresses, values, "model bank");
  apb_write(A_MODEL_EXP_CRC, bank.crc32());
  apb_write(A_MODEL_CHECK, 32'h1);
  polls = 0;
  do begin
    wait_cycles(200);
    apb_read(A_MODEL_STATUS, status);
    polls++;
  end while (status[3] && polls < 100);
  check(!status[3] && status[4] && status[2], $sformatf("model check passed: MODEL_STATUS %08h", status));
endtask

// Empty crossings while a whole slot is read keep the long read cheap to simulate.
task automatic mon_read_slot(int slot);
  scene_e style;
  int mix;
  style = sources.style;
  mix = sources.style_mix;
  sources.style = SCENE_EMPTY;
  sources.style_mix = 0;
  apb_write(A_MON_WINDOW, 32'(slot));
  mon_read_burst(0, MON_WORDS);
  sources.style = style;
  sources.style_mix = mix;
endtask

function automatic int mon_column(int slot);
  return slot < MON_INPUTS ? monitor.lane[slot] : REF_LANES + slot - MON_INPUTS;
endfunction

// Words below the count against the port record from the capture's start, the rest against
// the contents the slot held when it was armed. Reads the whole slot.
task automatic mon_check_capture(int slot, int seen_count, string what);
  int bad;
  int column;
  column = mon_column(slot);
  mon_read_slot(slot);
  bad = 0;
  for (int a = 0; a < MON_WORDS; a++) begin
    bit ok;
    ok = !mon_seen_err[a] && mon_seen_flags[a][31:2] == '0;
    if (a < seen_count) begin
      longint t;
      t = monitor.start[slot] + a;
      if (!mon_record.exists(t)) begin
        ok = 0;
      end else begin
        bit [34:0] word;
        word = mon_record[t][column];
        if (mon_seen_flags[a][1:0] != word[33:32]) ok = 0;
        if (!word[34] && mon_seen_data[a] != word[31:0]) ok = 0;
        if (!ok && bad < PRINT_LIMIT)
          $display("  slot %0d word %0d: seen %08h flags %0d, port at cycle %0d sent %08h flags %0d", slot, a,
                   mon_seen_data[a], mon_seen_flags[a], t, word[31:0], word[33:32]);
      end
    end else if (monitor.before_known[slot][a]) begin
      if (mon_seen_data[a] != monitor.before_data[slot][a] || mon_seen_flags[a][1:0] != monitor.before_flags[slot][a])
        ok = 0;
      if (!ok && bad < PRINT_LIMIT)
        $display("  slot %0d word %0d: seen %08h flags %0d, earlier contents %08h flags %0d", slot, a,
                 mon_seen_data[a], mon_seen_flags[a], monitor.before_data[slot][a], monitor.before_flags[slot][a]);
    end
    if (!ok) bad++;
  end
  check(bad == 0, $sformatf("%s: slot %0d, %0d of %0d words differ (%0d written by the capture)", what, slot, bad,
                            MON_WORDS, seen_count));
endtask

// Frame n of the last slot read carries crossing (first + n) of lane lane_id
task automatic mon_check_crossings(int first, int lane_id, string what);
  int bad;
  bad = 0;
  for (int n = 0; n < MON_FRAMES; n++) begin
    bit [31:0] w[9];
    int tag;
    tag = (first + n) % predictor.orbit_len_in_force;
    for (int j = 0; j < 9; j++) w[j] = mon_seen_data[9 * n + j];
    if (frame_crc(tag, w) != w[8][31:16] || w[8][15:10] != 6'(lane_id) || mon_seen_flags[9 * n][1:0] != 2'b11) begin
      if (bad < PRINT_LIMIT) $display("  frame %0d is not lane %0d's frame of crossing %0d", n, lane_id, tag);
      bad++;
    end
  end
  check(bad == 0, $sformatf("%s: %0d of %0d frames hold another crossing", what, bad, MON_FRAMES));
endtask

function automatic void mon_expect_start(int slot, longint expected, string what);
  check(monitor.start[slot] == expected, $sformatf("%s: model starts slot %0d at cycle %0d, the sources put it at %0d",
                                                   what, slot, monitor.start[slot], expected));
endfunction

// One APB access set up in cycle at; done_at is the cycle PREADY completes it
task automatic mon_access_at(longint at, bit write, int unsigned addr, bit [31:0] wdata, output bit [31:0] rdata,
                             output bit err, output longint done_at);
  int waited;
  do @(negedge clk); while (predictor.cycle < at);
  check(predictor.cycle == at, $sformatf("access to %04h set up in cycle %0d, planned for %0d", addr, predictor.cycle, at));
  apb_bus.psel    = 1'b1;
  apb_bus.penable = 1'b0;
  apb_bus.pwrite  = write;
  apb_bus.paddr   = 16'(addr);
  apb_bus.pwdata  = wdata;
  apb_bus.pstrb   = write ? 4'hF : 4'h0;
  @(negedge clk);
  apb_bus.penable = 1'b1;
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
  end while (apb_bus.pready !== 1'b1 && waited < 5000);
  rdata = apb_bus.prdata;
  err = apb_bus.pslverr !== 1'b0 || waited >= 5000;
  done_at = at + waited;
  @(negedge clk);
  apb_bus.psel    = 1'b0;
  apb_bus.penable = 1'b0;
  apb_bus.pwrite  = 1'b0;
endtask

// Cycles from setup to completion of an access, which the specification leaves to the block.
// A MON_STOP naming no slot and a read change nothing.
task automatic mon_latency(bit write, int unsigned addr, output longint latency);
  bit [31:0] rdata;
  bit err;
  longint at;
  longint done_at;
  at = predictor.cycle + 2;
  mon_access_at(at, write, addr, 32'h0, rdata, err, done_at);
  check(!err, $sformatf("access to %04h for its latency taken", addr));
  latency = done_at - at;
endtask

// A window write that takes effect in a chosen cycle, which is the cycle before it completes
task automatic mon_write_taking_effect_at(longint target, int unsigned addr, bit [31:0] value);
  bit [31:0] rdata;
  bit err;
  longint done_at;
  longint latency;
  mon_latency(1, A_MON_STOP, latency);
  check(target + 1 - latency > predictor.cycle + 2, $sformatf("write for cycle %0d planned in time", target));
  mon_access_at(target + 1 - latency, 1, addr, value, rdata, err, done_at);
  check(!err && done_at == target + 1, $sformatf("write %04h <= %08h completed in cycle %0d, planned %0d, err %0b",
                                                 addr, value, done_at, target + 1, err));
endtask

task automatic mon_stop(bit [REF_MON_SLOTS-1:0] slots);
  apb_write(A_MON_STOP, {21'h0, slots});
endtask

// A write that completes well inside a crossing, away from the phase 0 that samples it
task automatic mon_write_mid_crossing(int unsigned addr, bit [31:0] value);
  do @(negedge clk); while (sources.phase_of(predictor.cycle) != 1);
  apb_write(addr, value);
endtask

// Test enable at a cycle; returns the absolute crossing playback starts with
function automatic longint mon_test_enable(longint at);
  longint p0_next;
  schedule_fc(at, 3);
  p0_next = at + 1;
  while (sources.phase_of(p0_next) != 0 || sources.tag_of(sources.abs_of(p0_next)) != 0) p0_next++;
  return sources.abs_of(p0_next);
endfunction

// One frame per crossing: a tower of ET 200 in word k mod 8, the rest zero, sof on word 0
function automatic void mon_tower_frames();
  for (int k = 0; k < MON_FRAMES; k++) begin
    for (int j = 0; j < 9; j++) begin
      mon_new_data[9 * k + j] = '0;
      mon_new_flags[9 * k + j] = (j == 0) ? 2'b11 : 2'b01;
    end
    mon_new_data[9 * k + k % 8] = {16'h0, tower(200, 2, 0, 0)};
  end
endfunction

task automatic mon_check_irq(int status_bit);
  apb_write(A_IRQ_ENABLE, 32'h1 << status_bit);
  wait_cycles(2);
  check(irq === 1'b1, $sformatf("interrupt for enabled STATUS bit %0d", status_bit));
  apb_write(A_STATUS, 32'h1 << status_bit);
  wait_cycles(2);
  check(irq === 1'b0, $sformatf("interrupt drops when STATUS bit %0d is cleared", status_bit));
  apb_write(A_IRQ_ENABLE, 32'h0);
endtask

task automatic mon_end_checks();
  check(monitor.unknown_played == 0, $sformatf("%0d played words were never defined", monitor.unknown_played));
  common_end_checks();
  drain_outputs();
endtask

// SPY ON HEALTHY LANES AT SKEWS 0, 5 AND 8 AND ON A MASKED LANE, THEN PLAYBACK
// Lane 40 is masked from the start, so it never locks and its LANE_SKEW stays 0 while it
// sends at skew 7. Its capture is played on lane 41 so that its words reach the towers.
task automatic test_mon_spy();
  int     lanes[4] = '{2, 14, 27, 40};
  int     skews[4] = '{0, 5, 8, 7};
  longint a_abs;
  longint first;
  int     seen_count;
  random_skews(8);
  for (int s = 0; s < 4; s++) sources.skew[lanes[s]] = skews[s];
  apb_write(A_LANE_MASK1, 32'h0000_0100);
  mon_start(MON_ORBIT, 8, 0, 0);
  for (int s = 0; s < 4; s++) apb_write(A_MON_LANE + 4 * s, 32'(lanes[s]));
  mon_wait_until(mon_p(MON_ORBIT + 5));
  apb_expect(A_LANE_SKEW0 + 20, 32'h0, 32'h0000_000F, "masked lane 40 has no recorded skew");

  a_abs = MON_ORBIT + 10;
  mon_recording = 1;
  apb_write(A_MON_ARM, mon_arm_word(10'h00F, 10));
  apb_expect(A_MON_ARM, mon_arm_word(10'h00F, 10), 32'hFFFF_FFFF, "MON_ARM reads the accepted value");
  mon_wait_idle(10'h00F, 2000 + MON_WORDS, "spy");
  for (int s = 0; s < 4; s++) begin
    mon_expect_start(s, mon_p(a_abs) + skews[s], $sformatf("lane %0d at skew %0d", lanes[s], skews[s]));
    mon_expect_status(s, "capture complete", 0, seen_count);
    mon_check_capture(s, MON_WORDS, $sformatf("spy of lane %0d at skew %0d", lanes[s], skews[s]));
    mon_check_crossings(int'(a_abs % MON_ORBIT), lanes[s], $sformatf("lane %0d", lanes[s]));
  end
  apb_expect(A_STATUS, 32'h200, 32'h0000_0200, "capture ended");
  mon_recording = 0;
  mon_record.delete();

  // play each capture back
  apb_write(A_MON_LANE + 12, 32'd41);
  apb_write(A_MON_MODE, 32'h0F);
  first = mon_test_enable(next_crossing_cycle(20, 20));
  mon_wait_until(mon_p(first) + 9 * MON_FRAMES);
  mon_wait_idle(10'h00F, 100, "playback");
  mon_expect_done(10'h00F, "playback complete");
  apb_expect(A_STATUS, 32'h400, 32'h0000_0400, "playback ended");
  mon_end_checks();
endtask

// SPY ON A LANE THAT LOSES ITS FRAME IN CROSSING A, A DEAD LANE, A LANE THAT RE-LOCKS AT A NEW
// SKEW AFTER A RESYNC AND A LANE THAT SLIPS MID-CAPTURE, THEN PLAYBACK
task automatic test_mon_spy_faults();
  int     lanes[4] = '{5, 18, 31, 44};
  int     starts[4] = '{3, 6, 7, 4};   // from P(A): LANE_SKEW, LANE_SKEW, sof, sof
  longint a_abs;
  longint first;
  int     seen_count;
  random_skews(8);
  sources.skew[5] = 3;
  sources.skew[18] = 6;
  sources.skew[31] = 2;
  sources.skew[44] = 4;
  a_abs = MON_ORBIT + 10;
  sources.set_fault(5, a_abs, FAULT_LOSS);
  for (longint k = MON_ORBIT; k < a_abs + MON_FRAMES + 4; k++) sources.set_fault(18, k, FAULT_LOSS);
  // lane 31 moves from skew 2 to 7 two crossings after the resync
  for (int i = 0; i < 5; i++) sources.set_fault(31, MON_ORBIT + 7, FAULT_WORD_SLIP);
  sources.set_fault(44, a_abs + 50, FAULT_WORD_SLIP);
  mon_start(MON_ORBIT, 8, 0, 0);
  schedule_fc(mon_p(MON_ORBIT + 5) + 4, 2);
  for (int s = 0; s < 4; s++) apb_write(A_MON_LANE + 4 * s, 32'(lanes[s]));

  mon_wait_until(mon_p(MON_ORBIT + 8));
  mon_recording = 1;
  apb_write(A_MON_ARM, mon_arm_word(10'h00F, int'(a_abs % MON_ORBIT)));
  mon_wait_until(mon_p(a_abs) - 2);
  check(!predictor.lanes[31].locked && predictor.lanes[31].skew == 2,
        "model: lane 31 unlocked at P(A) with its old skew 2");
  check(!predictor.lanes[18].locked && predictor.lanes[18].skew == 6, "model: dead lane 18 unlocked with skew 6");
  mon_wait_idle(10'h00F, 2000 + MON_WORDS, "spy");
  for (int s = 0; s < 4; s++) begin
    mon_expect_start(s, mon_p(a_abs) + starts[s], $sformatf("lane %0d", lanes[s]));
    mon_expect_status(s, "capture complete", 0, seen_count);
    mon_check_capture(s, MON_WORDS, $sformatf("spy of lane %0d", lanes[s]));
  end
  mon_recording = 0;
  mon_record.delete();
  apb_expect(A_LANE_SKEW0 + 12, 32'h7000_0000, 32'hF000_0000, "lane 31 locked again at skew 7");

  apb_write(A_MON_MODE, 32'h0F);
  first = mon_test_enable(next_crossing_cycle(20, 20));
  mon_wait_until(mon_p(first) + 9 * MON_FRAMES);
  mon_wait_idle(10'h00F, 100, "playback");
  mon_expect_done(10'h00F, "playback complete");
  mon_end_checks();
endtask

// OUTPUT SLOTS
// Both output lanes and input lane 0 armed together at crossing 30, so the 128 crossings run
// across three orbit ends.
task automatic test_mon_out();
  int seen_count;
  longint a_abs;
  random_skews(4);
  mon_start(MON_ORBIT, 4, 1, 0);
  mon_wait_until(mon_p(MON_ORBIT + 5));
  a_abs = MON_ORBIT + 30;
  mon_recording = 1;
  apb_write(A_MON_ARM, mon_arm_word(10'h301, 30));
  mon_wait_idle(10'h301, 2000 + MON_WORDS + 70, "output spy");
  mon_expect_start(8, mon_p(a_abs) + 4 + MON_D_OFFSET, "output lane 0");
  mon_expect_start(9, mon_p(a_abs) + 4 + MON_D_OFFSET, "output lane 1");
  for (int s = 8; s < 10; s++) begin
    mon_expect_status(s, "output capture complete", 0, seen_count);
    mon_check_capture(s, MON_WORDS, $sformatf("output lane %0d against the receiver", s - 8));
    mon_check_crossings(30, s - 8, $sformatf("output lane %0d", s - 8));
  end
  mon_expect_status(0, "input capture complete", 0, seen_count);
  mon_check_capture(0, MON_WORDS, "input lane 0");
  mon_check_crossings(30, 0, "input lane 0 armed with the output slots");
  mon_recording = 0;
  mon_record.delete();
  mon_end_checks();
endtask

// PLAYBACK OF CAPTURES AND HOST-WRITTEN FRAMES
// Slot 0 replays lane 3 with a frame without sof and one with a word not valid, slot 1 replays
// lane 22 while its live link sends four corrupted frames, slot 2 plays host frames on lane 20,
// which is dead from the start and never locks.
task automatic test_mon_play();
  longint first;
  longint at;
  int seen_count;
  random_skews(6);
  sources.skew[3] = 0;
  sources.skew[22] = 6;
  for (longint k = 0; k < 3000; k++) sources.set_fault(20, k, FAULT_LOSS);
  mon_start(MON_ORBIT, 6, 1, 0);
  apb_write(A_MON_LANE + 0, 32'd3);
  apb_write(A_MON_LANE + 4, 32'd22);
  apb_write(A_MON_LANE + 8, 32'd20);
  mon_wait_until(mon_p(MON_ORBIT + 2));
  apb_write(A_MON_ARM, mon_arm_word(10'h003, 8));
  mon_wait_idle(10'h003, 2000 + MON_WORDS, "captures to replay");
  mon_expect_done(10'h003, "captures to replay");

  // host frames on slot 2: frame 7 without sof, frame 11 with word 4 and frame 13 with
  // word 8 not valid
  mon_tower_frames();
  mon_new_flags[9 * 7] = 2'b01;
  mon_new_flags[9 * 11 + 4] = 2'b00;
  mon_new_flags[9 * 13 + 8] = 2'b00;
  apb_write(A_MON_WINDOW, 32'd2);
  mon_write_burst(0, MON_WORDS);

  // frame 5 of slot 0 without sof, frame 9 with word 3 not valid
  apb_write(A_MON_WINDOW, 32'd0);
  apb_write(A_MON_FLAGS + 8 * (9 * 5), 32'h1);
  apb_write(A_MON_FLAGS + 8 * (9 * 9 + 3), 32'h0);
  apb_expect(A_MON_DATA + 8 * (9 * 5), monitor.data[0][9 * 5], 32'hFFFF_FFFF, "data kept by a flags write");

  apb_write(A_MON_MODE, 32'h07);
  at = next_crossing_cycle(20, 20);
  first = mon_test_enable(at);
  for (int i = 0; i < 4; i++) sources.set_fault(22, first + 40 + i, FAULT_BIT_ERROR);

  // test enables while the slots are armed and while they play are ignored
  schedule_fc(at + 9 * 5 + 2, 3);
  mon_wait_until(at + 9 * 5 + 20);
  apb_expect(A_STATUS, 32'h800, 32'h0000_0800, "test enable while armed flagged");
  for (int s = 0; s < 3; s++) mon_expect_status(s, "armed", 0, seen_count);
  apb_write(A_STATUS, 32'h800);
  mon_wait_until(mon_p(first) + 9 * 20);
  for (int s = 0; s < 3; s++) mon_expect_status(s, "playing", 1, seen_count);
  at = mon_p(first + 60) + 3;
  schedule_fc(at, 3);
  mon_wait_until(at + 20);
  apb_expect(A_STATUS, 32'h800, 32'h0000_0800, "test enable while playing flagged");
  check(monitor.test_ignored == 2, "model ignored the test enables while armed and while playing");
  mon_wait_until(mon_p(first) + 9 * MON_FRAMES);
  mon_wait_idle(10'h007, 100, "playback");
  mon_expect_done(10'h007, "playback complete with 128 crossings");
  apb_expect(A_STATUS, 32'hC0C, 32'h0000_0C0C, "playback ended, test enable ignored, bad frame and lock lost");
  mon_check_irq(10);
  mon_check_irq(11);
  check(predictor.class_count[22][CLS_CORRUPTED] == 4,
        $sformatf("model counts %0d corrupted frames on lane 22, the source sent 4",
                  predictor.class_count[22][CLS_CORRUPTED]));
  expect_counters_match_model(22);
  expect_lanes_locked(lock_mask(), "lock state matches the model");
  apb_write(A_MON_WINDOW, 32'd2);
  mon_read_burst(9 * 7, 9 * 7);
  for (int a = 9 * 7; a < 9 * 14; a++)
    check(!mon_seen_err[a] && mon_seen_data[a] == mon_new_data[a] && mon_seen_flags[a] == {30'h0, mon_new_flags[a]},
          $sformatf("host word %0d of slot 2 kept through playback", a));
  mon_end_checks();
endtask

// PLAYBACK OVER ORBIT_LEN 16, TWO SLOTS ON ONE LANE, A MASKED PLAYED LANE, SPY ON A PLAYED LANE
// AND MON_STOP IN MID-PLAYBACK
task automatic test_mon_play_faults();
  localparam int SHORT = 16;
  longint first;
  longint a_abs;
  int seen_count;
  random_skews(3);
  mon_start(SHORT, 3, 1, 0);
  apb_write(A_MON_LANE + 0, 32'd7);
  apb_write(A_MON_LANE + 4, 32'd8);
  apb_write(A_MON_LANE + 8, 32'd9);
  apb_write(A_MON_LANE + 12, 32'd7);
  mon_wait_until(mon_p(SHORT + 2));
  apb_write(A_MON_ARM, mon_arm_word(10'h007, 8));
  mon_wait_idle(10'h007, 2000 + MON_WORDS, "captures to replay");
  mon_expect_done(10'h007, "captures to replay");

  // slot 1 moves to lane 7 below slot 0, lane 9 is masked while slot 2 plays it
  apb_write(A_MON_LANE + 4, 32'd7);
  apb_write(A_MON_MODE, 32'h07);
  mon_write_mid_crossing(A_LANE_MASK0, 32'h0000_0200);
  first = mon_test_enable(next_crossing_cycle(8, 20));
  mon_wait_until(mon_p(first) + 2);
  a_abs = first + 3;
  mon_recording = 1;
  apb_write(A_MON_ARM, mon_arm_word(10'h008, int'(a_abs % SHORT)));
  mon_wait_until(mon_p(first) + 9 * MON_FRAMES);
  mon_wait_idle(10'h00F, 2000, "playback over eight orbits");
  mon_expect_done(10'h00F, "playback over eight orbits");
  mon_expect_start(3, mon_p(a_abs) + sources.skew[7], "spy on the played lane 7");
  mon_check_capture(3, MON_WORDS, "spy on lane 7 records the live link while it is played");
  mon_check_crossings(int'(a_abs % SHORT), 7, "spy on the played lane");
  mon_recording = 0;
  mon_record.delete();

  // MON_STOP ends slots 0 and 2 after 30 crossings, and slot 1 takes lane 7 over. The write
  // takes effect in phase 2, when the next crossing is already taken from slot 0 but has not
  // reached the aligner's release, so that crossing passes to slot 1.
  apb_write(A_STATUS, 32'h400);
  first = mon_test_enable(next_crossing_cycle(8, 20));
  mon_wait_until(mon_p(first + 29));
  mon_write_taking_effect_at(mon_p(first + 31) + 2, A_MON_STOP, 32'h005);
  wait_cycles(20);
  check(monitor.handed_over > 0, "model handed a crossing taken from slot 0 over to slot 1");
  mon_expect_status(0, "slot 0 stopped", 0, seen_count);
  check(seen_count == 31, $sformatf("slot 0 stopped after %0d played crossings, expected 31", seen_count));
  mon_expect_status(2, "slot 2 stopped", 0, seen_count);
  apb_expect(A_STATUS, 32'h400, 32'h0000_0400, "stopped playback flagged");
  mon_expect_status(1, "slot 1 still playing", 1, seen_count);
  mon_wait_until(mon_p(first) + 9 * MON_FRAMES);
  mon_wait_idle(10'h002, 100, "slot 1 to the end");
  mon_expect_done(10'h002, "slot 1 played all 128 crossings");
  mon_write_mid_crossing(A_LANE_MASK0, 32'h0);
  wait_cycles(ORBIT_CYCLES);
  mon_end_checks();
endtask

// RE-TIMING DURING A CAPTURE AND DURING A PLAYBACK
// The capture is armed with ALIGN_DEPTH 8 in force and 4 held. The re-timing ends it, and the
// words after the count keep the contents of the capture before. Playback is then cut by a
// second re-timing, and the slot is read in its first idle cycle.
task automatic test_mon_retime();
  longint a_abs;
  longint first;
  longint flush_at;
  int     seen_count[REF_MON_SLOTS];
  bit [31:0] data;
  bit     err;
  int     waited;
  random_skews(4);
  mon_start(MON_ORBIT, 8, 0, 0);
  apb_write(A_MON_LANE + 0, 32'd10);
  apb_write(A_MON_LANE + 4, 32'd11);
  mon_wait_until(mon_p(MON_ORBIT + 2));
  mon_recording = 1;
  apb_write(A_MON_ARM, mon_arm_word(10'h101, 8));
  mon_wait_idle(10'h101, 2000 + MON_WORDS + 70, "first capture");
  mon_expect_done(10'h101, "first capture");
  mon_record.delete();

  // capture from crossing 20, resync in crossing 10 of the next orbit, re-timing at its end
  apb_write(A_ALIGN_DEPTH, 32'd4);
  a_abs = MON_ORBIT * ((mon_abs_now() + 5) / MON_ORBIT + 1) + 20;
  mon_wait_until(mon_p(a_abs) - 9 * 5);
  apb_write(A_MON_ARM, mon_arm_word(10'h101, 20));
  schedule_fc(mon_p(a_abs + 30) + 2, 2);
  mon_wait_until(mon_p(a_abs + 31));
  apb_write(A_MON_ARM, mon_arm_word(10'h002, 5));
  flush_at = mon_p(a_abs + 60) - 1;
  mon_wait_until(flush_at + 20);
  check(predictor.align_in_force == 4, "model re-timed with ALIGN_DEPTH 4");
  mon_expect_status(0, "input capture cut by the re-timing", 0, seen_count[0]);
  mon_expect_status(8, "output capture cut by the re-timing", 0, seen_count[8]);
  mon_expect_status(1, "armed slot ended by the re-timing", 0, seen_count[1]);
  check(seen_count[1] == 0, "armed slot ends with count 0");

  // the flush acts in the cycle after the marker, where the input slot writes the word sent
  // 2+8 cycles before and the output slot the one sent 2 cycles before
  check(monitor.count[0] == int'(flush_at + 1 - 10 - monitor.start[0] + 1),
        $sformatf("model input count %0d at the flush", monitor.count[0]));
  check(monitor.count[8] == int'(flush_at + 1 - 2 - monitor.start[8] + 1),
        $sformatf("model output count %0d at the flush", monitor.count[8]));
  apb_expect(A_STATUS, 32'h200, 32'h0000_0200, "capture ended");
  mon_check_capture(0, seen_count[0], "input words before the flush");
  mon_check_capture(8, seen_count[8], "output words before the flush");
  mon_recording = 0;
  mon_record.delete();

  // playback cut at played crossing 40 by a re-timing to ALIGN_DEPTH 6
  apb_write(A_MON_MODE, 32'h01);
  apb_write(A_MON_WINDOW, 32'd0);
  apb_write(A_STATUS, 32'h600);
  first = mon_test_enable(next_crossing_cycle(20, 20));
  apb_write(A_ALIGN_DEPTH, 32'd6);
  schedule_fc(mon_p(first + 20) + 5, 2);
  flush_at = mon_p(first + 40) - 1;

  // read set up in the first idle cycle, two cycles after the marker
  mon_wait_until(flush_at - 20);
  check(monitor.state[0] == MON_PLAYING, "model playing before the re-timing");
  do @(negedge clk); while (monitor.active(0) && predictor.cycle < flush_at + 10);
  check(predictor.cycle == flush_at + 2 && !monitor.active(0),
        $sformatf("model slot idle from cycle %0d, the marker came in cycle %0d", predictor.cycle, flush_at));
  apb_bus.psel    = 1'b1;
  apb_bus.penable = 1'b0;
  apb_bus.pwrite  = 1'b0;
  apb_bus.paddr   = 16'(A_MON_DATA + 8 * 5);
  @(negedge clk);
  apb_bus.penable = 1'b1;
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
  end while (apb_bus.pready !== 1'b1 && waited < 5000);
  data = apb_bus.prdata;
  err = apb_bus.pslverr === 1'b1;
  @(negedge clk);
  apb_bus.psel = 1'b0;
  apb_bus.penable = 1'b0;
  check(!err && data == monitor.data[0][5],
        $sformatf("slot read in the first idle cycle: %08h err %0b, expected %08h", data, err, monitor.data[0][5]));
  check(predictor.align_in_force == 6, "model re-timed with ALIGN_DEPTH 6");
  check(monitor.count[0] == 39, $sformatf("model played %0d crossings, word 8 of 39 left before the flush",
                                         monitor.count[0]));
  mon_expect_status(0, "playback cut by the re-timing", 0, seen_count[0]);
  apb_expect(A_STATUS, 32'h400, 32'h0000_0400, "playback ended");
  wait_cycles(2 * ORBIT_CYCLES);
  expect_lanes_locked({48{1'b1}}, "lanes locked after the re-timings");
  mon_end_checks();
endtask

// RESET IN MID-CAPTURE AND IN MID-PLAYBACK
task automatic mon_access_after_reset(bit write, int unsigned addr, bit [31:0] wdata, output bit [31:0] data,
                                      output bit err, output int low_cycles);
  reset_device(5);
  apb_bus.psel    = 1'b1;
  apb_bus.penable = 1'b0;
  apb_bus.pwrite  = write;
  apb_bus.paddr   = 16'(addr);
  apb_bus.pwdata  = wdata;
  apb_bus.pstrb   = 4'hF;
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
  apb_bus.pwrite = 1'b0;
endtask

task automatic mon_expect_reset_values(string what);
  apb_expect(A_MON_MODE, 32'h0, 32'hFFFF_FFFF, {what, ": MON_MODE"});
  apb_expect(A_MON_ARM, 32'h0, 32'hFFFF_FFFF, {what, ": MON_ARM"});
  for (int s = 0; s < MON_INPUTS; s++)
    apb_expect(A_MON_LANE + 4 * s, 32'(s), 32'hFFFF_FFFF, $sformatf("%s: MON_LANE%0d", what, s));
  for (int s = 0; s < REF_MON_SLOTS; s++)
    apb_expect(A_MON_STATUS + 4 * s, 32'h0, 32'hFFFF_FFFF, $sformatf("%s: MON_SLOT_STATUS%0d", what, s));
  apb_expect(A_STATUS, 32'h0, 32'h0000_0FFF, {what, ": STATUS"});
endtask

task automatic mon_restart();
  configure(MON_ORBIT, 4);
  markers_from = next_crossing_cycle(0, 10) - 1;
  auto_markers = 1;
  wait_cycles(2 * ORBIT_CYCLES);
endtask

task automatic test_mon_reset();
  bit [31:0] data;
  bit err;
  int low_cycles;
  longint first;
  random_skews(4);
  mon_start(MON_ORBIT, 4, 0, 0);
  apb_write(A_MON_LANE, 32'd1);
  mon_wait_until(mon_p(MON_ORBIT + 2));
  apb_write(A_MON_ARM, mon_arm_word(10'h101, 6));
  mon_wait_count(0, 300, 2000);
  check(monitor.state[8] == MON_CAPTURING, "model output capture running at the reset");

  // reset with a slot status read in the first cycle after it
  auto_markers = 0;
  mon_access_after_reset(0, A_MON_STATUS, 32'h0, data, err, low_cycles);
  check(data == 32'h0 && !err, $sformatf("MON_SLOT_STATUS0 read across the reset release: %08h err %0b", data, err));
  check(low_cycles >= 1, $sformatf("PREADY low for %0d cycles after the release", low_cycles));
  mon_expect_reset_values("after a reset in mid-capture");

  // playback of a new capture, cut by a reset with a write in the first cycle after it
  mon_restart();
  apb_write(A_MON_ARM, mon_arm_word(10'h001, 3));
  mon_wait_idle(10'h001, 2000 + MON_WORDS, "capture to replay");
  apb_write(A_MON_MODE, 32'h01);
  first = mon_test_enable(next_crossing_cycle(20, 20));
  mon_wait_until(mon_p(first + 20) + 3);
  check(monitor.state[0] == MON_PLAYING, "model playing at the reset");
  auto_markers = 0;
  mon_access_after_reset(1, A_MON_WINDOW, 32'h3, data, err, low_cycles);
  check(!err, "MON_WINDOW write across the reset release taken");
  check(low_cycles >= 1, $sformatf("PREADY low for %0d cycles after the release", low_cycles));
  apb_expect(A_MON_WINDOW, 32'h3, 32'hFFFF_FFFF, "MON_WINDOW written in the first cycle after reset");
  apb_write(A_MON_WINDOW, 32'h0);
  mon_expect_reset_values("after a reset in mid-playback");
  mon_restart();
  expect_lanes_locked({48{1'b1}}, "lanes locked after the reset");
  mon_end_checks();
endtask

// REGISTER BEHAVIOUR
task automatic test_mon_regs();
  bit [31:0] data;
  int seen_count;
  int stopped_count;
  longint at;
  longint first;
  random_skews(4);
  sources.skew[1] = 2;
  configure(MON_ORBIT, 4);
  mon_expect_reset_values("reset values");
  apb_expect(A_MON_WINDOW, 32'h0, 32'hFFFF_FFFF, "MON_WINDOW reset value");

  // before timing a test enable does nothing, and A is checked against ORBIT_LEN 3564
  apb_write(A_MON_MODE, 32'h01);
  schedule_fc(predictor.cycle + 4, 3);
  wait_cycles(20);
  check(monitor.state[0] == MON_IDLE, "model: test enable before timing does nothing");
  apb_expect(A_MON_STATUS, 32'h0, 32'hFFFF_FFFF, "slot 0 idle after a test enable before timing");
  apb_expect(A_STATUS, 32'h0, 32'h0000_0E00, "no monitor STATUS bit before timing");
  apb_write(A_MON_MODE, 32'h0);
  apb_write(A_MON_ARM, mon_arm_word(10'h002, 3564), 1);
  apb_write(A_MON_ARM, mon_arm_word(10'h000, 5), 1);
  apb_write(A_MON_ARM, mon_arm_word(10'h006, 5));
  apb_write(A_MON_ARM, mon_arm_word(10'h010, 3563));
  apb_expect(A_MON_ARM, mon_arm_word(10'h010, 3563), 32'hFFFF_FFFF, "MON_ARM holds the last accepted value");
  apb_write(A_MON_ARM, mon_arm_word(10'h020, 4095), 1);
  apb_expect(A_MON_ARM, mon_arm_word(10'h010, 3563), 32'hFFFF_FFFF, "MON_ARM unchanged by a refusal");
  apb_expect(A_MON_STATUS + 4, 32'h1, 32'hFFFF_FFFF, "slot 1 armed");

  // slots 1 and 2 armed before timing start at crossing 5 of the first orbit
  mon_recording = 1;
  start_traffic(40);
  mon_wait_until(mon_p(5) + 20);
  mon_expect_start(1, mon_p(5) + 2, "slot 1 armed before timing");
  check(monitor.state[1] == MON_CAPTURING, "model slot 1 capturing");

  // refusals while slot 1 captures
  apb_write(A_MON_ARM, mon_arm_word(10'h002, 7), 1);
  apb_write(A_MON_ARM, mon_arm_word(10'h022, 7), 1);
  apb_expect(A_MON_STATUS + 20, 32'h0, 32'h0000_0003, "slot 5 not armed by a refused request");
  apb_write(A_MON_ARM, mon_arm_word(10'h020, MON_ORBIT), 1);
  apb_write(A_MON_LANE + 4, 32'd9, 1);
  apb_write(A_MON_LANE + 12, 32'd48, 1);
  apb_write(A_MON_LANE + 12, 32'd47);
  apb_expect(A_MON_LANE + 12, 32'd47, 32'hFFFF_FFFF, "MON_LANE3 takes lane 47");
  apb_write(A_MON_LANE + 12, 32'hFFFF_FF03);
  apb_expect(A_MON_LANE + 12, 32'd3, 32'hFFFF_FFFF, "MON_LANE ignores bits outside its field");
  apb_write(A_MON_MODE, 32'h02, 1);
  apb_write(A_MON_MODE, 32'h08);
  apb_write(A_MON_ARM, mon_arm_word(10'h008, 7), 1);
  apb_write(A_MON_WINDOW, 32'd11, 1);
  apb_write(A_MON_WINDOW, 32'd1);
  apb_expect(A_MON_WINDOW, 32'd1, 32'hFFFF_FFFF, "MON_WINDOW after a refused 11");
  apb_read(A_MON_DATA, data, 1);
  apb_read(A_MON_FLAGS + 8 * 1151, data, 1);
  apb_write(A_MON_DATA + 8 * 3, 32'h1234_5678, 1);
  apb_write(A_MON_STATUS + 4, 32'h0, 1);
  apb_write(A_MON_WINDOW, 32'd9, 1, 4'h7);
  apb_read(32'h8010, data, 1);
  apb_read(32'h806C, data, 1);
  apb_read(A_MON_END, data, 1);
  apb_read(A_MON_DATA + 2, data, 1);
  apb_expect(A_MON_STOP, 32'h0, 32'hFFFF_FFFF, "MON_STOP reads zero");

  // MON_STOP on the capturing slot 1 and on slot 4, armed for a crossing that never comes
  mon_wait_until(monitor.start[1] + 400);
  mon_stop(10'h012);
  wait_cycles(10);
  mon_expect_status(1, "capture stopped", 0, stopped_count);
  check(stopped_count > 390 && stopped_count < 420, $sformatf("stopped capture wrote %0d words", stopped_count));
  mon_expect_status(4, "armed slot stopped", 0, seen_count);
  check(seen_count == 0, "armed slot stops with count 0");
  apb_expect(A_STATUS, 32'h200, 32'h0000_0E00, "capture ended flagged");
  mon_check_irq(9);
  apb_write(A_MON_ARM, mon_arm_word(10'h010, 30));
  apb_expect(A_MON_STATUS + 16, 32'h1, 32'hFFFF_FFFF, "done cleared when slot 4 is armed again");
  mon_stop(10'h010);

  // MON_STOP taking effect in the cycle slot 2 writes its last word ends it once, with the
  // full count
  mon_write_taking_effect_at(monitor.start[2] + MON_WORDS - 1 + monitor.delay[2], A_MON_STOP, 32'h004);
  mon_wait_idle(10'h004, 2000, "slot 2 capture");
  mon_expect_status(2, "stopped in the cycle it ends by itself", 0, seen_count);
  check(seen_count == MON_WORDS, $sformatf("slot 2 ends with %0d words", seen_count));
  mon_check_capture(1, stopped_count, "words before the stop");
  mon_recording = 0;
  mon_record.delete();

  // window round trip on output slot 9, each half written alone
  apb_write(A_MON_WINDOW, 32'd9);
  apb_write(A_MON_DATA + 8 * 700, 32'hCAFE_0001);
  apb_write(A_MON_FLAGS + 8 * 700, 32'hFFFF_FFFE);
  apb_expect(A_MON_DATA + 8 * 700, 32'hCAFE_0001, 32'hFFFF_FFFF, "data kept by a flags write");
  apb_expect(A_MON_FLAGS + 8 * 700, 32'h2, 32'hFFFF_FFFF, "flags read back in bits 1:0");
  apb_write(A_MON_DATA + 8 * 700, 32'h0BAD_F00D);
  apb_expect(A_MON_FLAGS + 8 * 700, 32'h2, 32'hFFFF_FFFF, "flags kept by a data write");
  apb_expect(A_MON_DATA + 8 * 1151, monitor.data[9][1151], 32'h0, "last word of the window answers");

  // slot 2 replays its capture; the test enable in the cycle before P(0) starts at that P(0),
  // and a window read set up in that cycle ends with PSLVERR
  apb_write(A_MON_MODE, 32'h04);
  apb_write(A_MON_WINDOW, 32'd2);
  at = next_crossing_cycle(0, 20) - 1;
  first = mon_test_enable(at);
  check(mon_p(first) == at + 1, "playback starts at the P(0) after the command");
  begin
    bit [31:0] rdata;
    bit err;
    longint done_at;
    mon_access_at(at, 0, A_MON_DATA + 8 * 7, 32'h0, rdata, err, done_at);
    check(err, $sformatf("window read in progress when the test enable arms its slot: PSLVERR %0b", err));
  end
  mon_wait_until(at + 30);
  mon_expect_status(2, "playing from the P(0) after a test enable in the cycle before", 1, seen_count);
  schedule_fc(mon_p(first + 50) + 4, 3);
  mon_wait_until(mon_p(first) + 9 * MON_FRAMES);
  mon_wait_idle(10'h004, 100, "playback");
  mon_expect_done(10'h004, "playback unchanged by the ignored test enable");
  apb_expect(A_STATUS, 32'hC00, 32'h0000_0C00, "playback ended and test enable ignored");
  mon_check_irq(10);
  mon_check_irq(11);

  // with no slot in playback mode a test enable does nothing
  apb_write(A_STATUS, 32'hE00);
  apb_write(A_MON_MODE, 32'h0);
  schedule_fc(predictor.cycle + 10, 3);
  wait_cycles(9 * MON_ORBIT);
  apb_expect(A_STATUS, 32'h0, 32'h0000_0E00, "test enable with no playback slot sets no bit");
  mon_end_checks();
endtask

// TEST PROCESSES
`MZG_TOP_TEST("mon_spy", test_mon_spy())
`MZG_TOP_TEST("mon_spy_faults", test_mon_spy_faults())
`MZG_TOP_TEST("mon_out", test_mon_out())
`MZG_TOP_TEST("mon_play", test_mon_play())
`MZG_TOP_TEST("mon_play_faults", test_mon_play_faults())
`MZG_TOP_TEST("mon_retime", test_mon_retime())
`MZG_TOP_TEST("mon_reset", test_mon_reset())
`MZG_TOP_TEST("mon_regs", test_mon_regs())
