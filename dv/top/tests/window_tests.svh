localparam int WIN_ORBIT   = 40;
localparam int WIN_DEPTH   = 4;
localparam int WIN_LEAD    = 60;   // a swap is written at least this many cycles before its fire
localparam int WIN_SHOWN   = 3;    // first read to show a fire completes in F+3
localparam int WIN_COUNTED = 5;    // a frame with its word-8 slot in x is held from x+5

// Wait states the specification gives, setup to completion less one
localparam int WIN_COUNTER_WAITS = 2;
localparam int WIN_MON_REG_WAITS = 2;
localparam int WIN_SLOT_WAITS    = 3;

// MODEL STATE AS HELD
// STATUS, MODEL1_STATUS and MODEL_STATUS of the model as held in each cycle of a round. The
// record is taken before the step of the cycle, so a swap that fired in the cycle before is
// already shown and the store has not yet been committed.
bit        win_recording;
bit [95:0] win_held[longint];
int        win_reads;          // status reads checked at a fire
int        win_timed;          // window transfers whose wait states were counted
bit        win_valid[REF_ENSEMBLES];  // active bank valid before the round's fires

always @(predictor_stepped) begin
  if (win_recording)
    win_held[predictor.cycle] = {32'(predictor.status), predictor.stores[1].status_word(predictor.cycle),
                                 predictor.stores[0].status_word(predictor.cycle)};
end

// HELPERS
// One transfer set up in the next cycle, its wait states against the specified number
task automatic win_timed_access(string what, bit write, int unsigned addr, bit [31:0] wdata, int waits, bit expect_err,
                                output bit [31:0] rdata);  /*verilator no_inline_task*/
  bit     err;
  longint at;
  longint done;
  at = 0;
  tmr_access_at(at, write, addr, wdata, rdata, err, done);
  check(err == expect_err, $sformatf("%s: PSLVERR %0b, expected %0b", what, err, expect_err));
  check(done - at - 1 == longint'(waits), $sformatf("%s: set up in cycle %0d, completed in %0d, %0d wait states, specified %0d",
                                                    what, at, done, done - at - 1, waits));
  win_timed++;
endtask

// STATUS READS AROUND A FIRE
// Expected word of a read completing in done, from the specification: a fire in F shows in
// reads completing in F+3 on, in the store and in STATUS alike
function automatic bit [31:0] win_expected(int unsigned addr, longint done, longint fire[REF_ENSEMBLES]);
  bit [31:0] value;
  bit        shown[REF_ENSEMBLES];
  int        e;
  for (int s = 0; s < REF_ENSEMBLES; s++) shown[s] = done >= fire[s] + WIN_SHOWN;
  value = '0;
  if (addr == A_STATUS) begin
    value[ST_SWAP] = shown[0];
    value[ST_SWAP1] = shown[1];
  end else begin
    e = (addr == A_MODEL_STATUS) ? 0 : 1;
    value[0] = shown[e] ? 1'(1 - tmr_active[e]) : 1'(tmr_active[e]);
    value[1] = shown[e] || win_valid[e];
    value[2] = !shown[e];
    value[6] = !shown[e];
  end
  return value;
endfunction

// Store 0 swaps for the first crossing entering the engines at least WIN_LEAD cycles ahead, in
// cycle F0, and store 1 for the crossing two later, in F1 = F0+18. Each read is given by its
// address, the store near whose fire it completes and the cycle it completes in relative to
// that fire. A read marked chained follows the one before it at once, which a single transfer
// after another cannot. Both shadows are sealed on entry, and with reseal the old banks are
// sealed again on return.
task automatic win_fire_round(int unsigned addr[$], int near[$], int offset[$], bit chained[$], bit reseal = 1);
  /*verilator no_inline_task*/
  longint    fire[REF_ENSEMBLES];
  longint    at;
  longint    done[$];
  longint    read_done[$];
  longint    swap_done;
  longint    sample;
  int        target;
  int        first;
  bit        err;
  bit        group_write[$];
  int unsigned group_addr[$];
  bit [31:0] group_data[$];
  bit [31:0] group_rdata[$];
  bit        group_err[$];
  bit [31:0] value[$];
  bit [31:0] unused;
  bit [31:0] expected;
  bit [31:0] held;
  bit [31:0] mask;
  string     name;
  string     what;
  wait_for_step();
  fire[0] = cancel_entry(WIN_LEAD, target);
  fire[1] = fire[0] + 18;
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    at = 0;
    tmr_access_at(at, 1, A_MODEL_SWAP, swap_word(2'(1 << e), (target + 2 * e) % TMR_ORBIT), unused, err, swap_done);
    check(!err, $sformatf("store %0d: swap for crossing %0d accepted", e, (target + 2 * e) % TMR_ORBIT));
  end
  win_recording = 1;

  // the reads, one chain of transfers at a time
  first = 0;
  while (first < addr.size()) begin
    group_write.delete();
    group_addr.delete();
    group_data.delete();
    for (int i = first; i < addr.size() && (i == first || chained[i]); i++) begin
      group_write.push_back(1'b0);
      group_addr.push_back(addr[i]);
      group_data.push_back(32'h0);
    end
    at = fire[near[first]] + longint'(offset[first]) - ((addr[first] == A_STATUS) ? 1 : TMR_WINDOW);
    tmr_wait_setup(at);
    // the model ties each swap to its crossing when the crossing leaves the aligner
    if (first == 0)
      for (int e = 0; e < REF_ENSEMBLES; e++)
        check(predictor.stores[e].fire_at == fire[e],
              $sformatf("store %0d: model fires in cycle %0d, planned %0d", e, predictor.stores[e].fire_at, fire[e]));
    tmr_chain_at(at, group_write, group_addr, group_data, done, group_rdata, group_err);
    for (int j = 0; j < group_addr.size(); j++) begin
      check(!group_err[j], $sformatf("status read %04h of a chain: no PSLVERR", group_addr[j]));
      value.push_back(group_rdata[j]);
    end
    for (int j = 0; j < group_addr.size(); j++) begin
      read_done.push_back((j < done.size()) ? done[j] : -1);
      check(read_done[first + j] == fire[near[first + j]] + longint'(offset[first + j]),
            $sformatf("status read %04h planned for cycle %0d completed in %0d", addr[first + j],
                      fire[near[first + j]] + longint'(offset[first + j]), read_done[first + j]));
    end
    first += group_addr.size();
  end
  while (predictor.cycle < fire[1] + 4) @(predictor_stepped);

  // STATUS is returned as held in the setup cycle, a store as held two cycles before the
  // read completes. The bench's model takes the seal from the block, so the sealed bit is
  // compared with the specification only.
  for (int i = 0; i < addr.size(); i++) begin
    name = (addr[i] == A_STATUS) ? "STATUS" : (addr[i] == A_MODEL_STATUS) ? "MODEL_STATUS" : "MODEL1_STATUS";
    what = $sformatf("%s read completing in F%0d%0s%0d (F0 %0d, F1 %0d)", name, near[i], (offset[i] < 0) ? "-" : "+",
                     (offset[i] < 0) ? -offset[i] : offset[i], fire[0], fire[1]);
    sample = (addr[i] == A_STATUS) ? read_done[i] - 1 : read_done[i] - 2;
    expected = win_expected(addr[i], read_done[i], fire);
    mask = (addr[i] == A_STATUS) ? (32'(1 << ST_SWAP) | 32'(1 << ST_SWAP1)) : 32'h47;
    check(win_held.exists(sample), $sformatf("%s: model state recorded for cycle %0d", what, sample));
    held = (addr[i] == A_STATUS) ? win_held[sample][95:64] : (addr[i] == A_MODEL_STATUS) ? win_held[sample][31:0] :
                                                                                             win_held[sample][63:32];
    check((value[i] & mask) == expected, $sformatf("%s: %08h, specified %08h under mask %08h", what, value[i], expected,
                                                   mask));
    if (addr[i] != A_STATUS) mask = 32'h43;
    check((value[i] & mask) == (held & mask), $sformatf("%s: %08h, model %08h under mask %08h", what, value[i], held, mask));
    win_reads++;
  end
  win_recording = 0;
  win_held.delete();

  // the old banks are the shadows, sealed again after the drain
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    tmr_active[e] = 1 - tmr_active[e];
    win_valid[e] = 1;
    expect_store(e, {25'h0, 1'b0, 3'h0, 1'b0, 1'b1, 1'(tmr_active[e])}, 32'h47, "after the fire");
  end
  apb_write(A_STATUS, 32'(1 << ST_SWAP) | 32'(1 << ST_SWAP1));
  if (!reseal) return;
  wait_cycles(REF_DRAIN);
  for (int e = 0; e < REF_ENSEMBLES; e++) tmr_fill_shadow(e, tmr_model[e][1 - tmr_active[e]]);
  tmr_seal(2'b11);
endtask

// MODEL_STATUS, MODEL1_STATUS AND STATUS AT A FIRE
// Sparse models, the one with negative leaves in bank 0, so a crossing classified by the
// wrong bank changes its objects. The first round is the first swap after reset, so the
// valid bit changes at its fire too. Every register is read so that it completes in F+1,
// F+2 and F+3 of a fire, and the stores also in F.
task automatic test_win_fire_status();
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    for (int b = 0; b < 2; b++) tmr_model[e][b] = new();
    tmr_sparse_model(tmr_model[e][1], e, 0);
    tmr_sparse_model(tmr_model[e][0], e, 1);
    tmr_active[e] = 0;
    win_valid[e] = 0;
  end
  tmr_forget();
  win_reads = 0;
  apb_write(A_WP_SEL, 32'd2);
  apb_write(A_WP_MASK1, 32'h4);
  apb_write(A_OBJ_SPLIT, 32'd6);
  configure(TMR_ORBIT, TMR_DEPTH);
  random_skews(TMR_DEPTH);
  sources.orbit_len = TMR_ORBIT;
  for (int e = 0; e < REF_ENSEMBLES; e++) tmr_fill_shadow(e, tmr_model[e][1]);
  tmr_seal(2'b11);
  start_traffic(40);
  wait_for_step();
  while (!predictor.running) @(predictor_stepped);

  win_fire_round('{A_MODEL_STATUS, A_STATUS, A_MODEL1_STATUS, A_STATUS}, '{0, 0, 1, 1}, '{1, 3, 1, 3}, '{0, 1, 0, 1});
  win_fire_round('{A_MODEL_STATUS, A_MODEL1_STATUS}, '{0, 1}, '{2, 2}, '{0, 0});
  win_fire_round('{A_MODEL_STATUS, A_MODEL1_STATUS}, '{0, 1}, '{3, 3}, '{0, 0});
  win_fire_round('{A_MODEL_STATUS, A_STATUS, A_MODEL1_STATUS, A_STATUS}, '{0, 0, 1, 1}, '{0, 2, 0, 2}, '{0, 1, 0, 1});
  win_fire_round('{A_STATUS, A_STATUS}, '{0, 1}, '{1, 1}, '{0, 0}, 0);
  check(win_reads == 14, $sformatf("%0d status reads at a fire", win_reads));
  check(predictor.stores[0].swaps_fired == 5 && predictor.stores[1].swaps_fired == 5,
        $sformatf("model fired %0d and %0d swaps", predictor.stores[0].swaps_fired, predictor.stores[1].swaps_fired));
  check(bank_sensitive > 0, $sformatf("%0d crossings would differ under the other bank", bank_sensitive));
  $display("win_fire_status: %0d status reads checked at a fire", win_reads);
  tmr_end("win_fire_status", 0);
endtask

// COUNTER READ AT AN INCREMENT
// A bit error on a locked lane in a crossing a few ahead, and a LANE_ERR_COUNT read that
// samples the counter in cycle x+offset of the frame's word-8 slot x
task automatic win_counter_edge(int lane, int offset);  /*verilator no_inline_task*/
  int unsigned addr;
  longint      k;
  longint      x;
  longint      at;
  longint      done;
  bit          err;
  bit [31:0]   count_before;
  bit [31:0]   value;
  bit [31:0]   expected;
  addr = A_LANE_ERR + 4 * (8 * lane + CLS_CORRUPTED);
  apb_read(addr, count_before);
  wait_for_step();
  check(count_before == 32'(predictor.class_count[lane][CLS_CORRUPTED]),
        $sformatf("lane %0d corrupted count %0d, model %0d", lane, count_before, predictor.class_count[lane][CLS_CORRUPTED]));
  k = sources.abs_of(predictor.cycle) + 4;
  if (sources.tag_of(k) == 0) k++;
  sources.set_fault(lane, k, FAULT_BIT_ERROR);
  x = sources.p0 + 9 * k + longint'(sources.skew[lane]) + 8;
  at = x + longint'(offset) - 1;
  tmr_access_at(at, 0, addr, 32'h0, value, err, done);
  check(!err && done == x + longint'(offset) + 2,
        $sformatf("lane %0d counter read set up in cycle %0d completed in %0d, err %0b", lane, at, done, err));
  expected = count_before + 32'(offset >= WIN_COUNTED);
  check(value == expected, $sformatf("lane %0d counter read completing in x+%0d of the word-8 slot x = %0d: %0d, specified %0d",
                                     lane, done - x, x, value, expected));
  wait_for_step();
  check(predictor.class_count[lane][CLS_CORRUPTED] == int'(count_before) + 1,
        $sformatf("model counts the bit error on lane %0d: %0d", lane, predictor.class_count[lane][CLS_CORRUPTED]));
endtask

// WAIT STATES OF THE COUNTER AND MONITOR WINDOWS
task automatic test_win_wait_states();
  bit [31:0] value;
  bit [31:0] unused;
  win_timed = 0;
  configure(WIN_ORBIT, WIN_DEPTH);
  random_skews(WIN_DEPTH);
  sources.orbit_len = WIN_ORBIT;
  start_traffic(40);
  wait_for_step();
  while (!predictor.running) @(predictor_stepped);
  wait_cycles(2 * 9 * WIN_ORBIT);
  expect_lanes_locked(48'hFFFF_FFFF_FFFF, "every lane locked");

  // counter window
  win_timed_access("LANE_ERR_COUNT read", 0, A_LANE_ERR + 4 * (8 * 9 + CLS_CORRUPTED), 32'h0, WIN_COUNTER_WAITS, 0, value);
  win_timed_access("LANE_ERR_COUNT write", 1, A_LANE_ERR, 32'h1, WIN_COUNTER_WAITS, 1, unused);
  win_counter_edge(9, WIN_COUNTED - 1);
  win_counter_edge(9, WIN_COUNTED);
  win_counter_edge(30, WIN_COUNTED - 1);
  win_counter_edge(30, WIN_COUNTED);

  // monitoring registers
  win_timed_access("MON_WINDOW write", 1, A_MON_WINDOW, 32'h0, WIN_MON_REG_WAITS, 0, unused);
  win_timed_access("MON_WINDOW read", 0, A_MON_WINDOW, 32'h0, WIN_MON_REG_WAITS, 0, value);
  check(value == 32'h0, $sformatf("MON_WINDOW reads %08h", value));
  win_timed_access("MON_SLOT_STATUS read", 0, A_MON_STATUS, 32'h0, WIN_MON_REG_WAITS, 0, value);
  check(value[1:0] == 2'd0, $sformatf("slot 0 idle, MON_SLOT_STATUS %08h", value));
  win_timed_access("MON_LANE write", 1, A_MON_LANE, 32'd12, WIN_MON_REG_WAITS, 0, unused);
  win_timed_access("MON_LANE read", 0, A_MON_LANE, 32'h0, WIN_MON_REG_WAITS, 0, value);
  check(value == 32'd12, $sformatf("MON_LANE reads %08h", value));

  // slot window of the idle slot 0
  win_timed_access("MON_DATA write", 1, A_MON_DATA + 8 * 3, 32'h1234_5678, WIN_SLOT_WAITS, 0, unused);
  win_timed_access("MON_FLAGS write", 1, A_MON_FLAGS + 8 * 3, 32'h3, WIN_SLOT_WAITS, 0, unused);
  win_timed_access("MON_DATA read", 0, A_MON_DATA + 8 * 3, 32'h0, WIN_SLOT_WAITS, 0, value);
  check(value == 32'h1234_5678, $sformatf("MON_DATA word 3 reads %08h", value));
  win_timed_access("MON_FLAGS read", 0, A_MON_FLAGS + 8 * 3, 32'h0, WIN_SLOT_WAITS, 0, value);
  check(value == 32'h3, $sformatf("MON_FLAGS word 3 reads %08h", value));

  // slot 0 armed for a crossing half an orbit ahead, so the slot window refuses it at once
  wait_for_step();
  win_timed_access("MON_ARM write", 1, A_MON_ARM, mon_arm_word(11'h1, (predictor.crossing + WIN_ORBIT / 2) % WIN_ORBIT),
                   WIN_MON_REG_WAITS, 0, unused);
  win_timed_access("MON_DATA read of an armed slot", 0, A_MON_DATA + 8 * 3, 32'h0, WIN_SLOT_WAITS - 1, 1, value);
  win_timed_access("MON_FLAGS write of an armed slot", 1, A_MON_FLAGS + 8 * 3, 32'h0, WIN_SLOT_WAITS - 1, 1, unused);
  win_timed_access("MON_STOP write", 1, A_MON_STOP, 32'h1, WIN_MON_REG_WAITS, 0, unused);
  win_timed_access("MON_DATA read after the stop", 0, A_MON_DATA + 8 * 3, 32'h0, WIN_SLOT_WAITS, 0, value);
  check(value == 32'h1234_5678, $sformatf("MON_DATA word 3 kept by the stopped slot: %08h", value));
  apb_write(A_STATUS, 32'(1 << ST_CAPTURE_END));

  $display("win_wait_states: %0d window transfers timed", win_timed);
  ens_end_checks();
endtask

`MZG_TOP_TEST("win_fire_status", test_win_fire_status())
`MZG_TOP_TEST("win_wait_states", test_win_wait_states())
