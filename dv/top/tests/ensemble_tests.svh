localparam int ENS_ORBIT = 40;
localparam int ENS_ORBIT_CYCLES = 9 * ENS_ORBIT;

// COVER POINTS OF THE SECOND ENSEMBLE
// Sticky flags set by the scoreboard and the APB watcher below, so make coverage counts them
bit [12:0] cover_split_seen;        // splits in force in compared frames
bit        cover_list0_at_slots;    // list 0 pass count equal to 12-S, S above 0
bit        cover_list0_over_slots;  // list 0 pass count 13-S, S above 0
bit        cover_list1_at_slots;    // list 1 pass count equal to S, S above 0
bit        cover_list1_over_slots;  // list 1 pass count S+1, S above 0
bit        cover_score1_used;       // a candidate with a nonzero score 1
bit        cover_select1_decides;   // a pass on select 1 that score 0 would not give
bit        cover_ens1_invalid;      // split above 0 with ensemble 1 invalid
bit        cover_joint_accept;
bit        cover_joint_refuse;
bit        cover_joint_fire;
bit        cover_cancel_one_pending;  // joint cancel refused with one store pending
bit        cover_lane1_decoded;

cp_ens_split_every_value: cover property (@(posedge clk) &cover_split_seen);
cp_ens_list0_at_slots: cover property (@(posedge clk) cover_list0_at_slots);
cp_ens_list0_over_slots: cover property (@(posedge clk) cover_list0_over_slots);
cp_ens_list1_at_slots: cover property (@(posedge clk) cover_list1_at_slots);
cp_ens_list1_over_slots: cover property (@(posedge clk) cover_list1_over_slots);
cp_ens_class1_trees: cover property (@(posedge clk) cover_score1_used);
cp_ens_select1: cover property (@(posedge clk) cover_select1_decides);
cp_ens_ens1_invalid_split: cover property (@(posedge clk) cover_ens1_invalid);
cp_ens_joint_accept: cover property (@(posedge clk) cover_joint_accept);
cp_ens_joint_refuse: cover property (@(posedge clk) cover_joint_refuse);
cp_ens_joint_fire: cover property (@(posedge clk) cover_joint_fire);
cp_ens_cancel_refused: cover property (@(posedge clk) cover_cancel_one_pending);
cp_ens_lane1_crc: cover property (@(posedge clk) cover_lane1_decoded);

int ens_invalid_frames;    // frames with a split and ensemble 1 invalid, seen with list 1 empty
int ens_list_frames[2];    // frames whose list e was not empty

// Called by the scoreboard for every compared frame
function automatic void note_ensemble_cover(mzg_ref_out e);
  mzg_ref_crossing x;
  int split;
  x = e.detail;
  split = x.split;
  if (split <= REF_OBJECTS) cover_split_seen[split] = 1'b1;
  if (split > 0) begin
    if (x.list_count[0] == REF_OBJECTS - split) cover_list0_at_slots = 1'b1;
    if (x.list_count[0] == REF_OBJECTS - split + 1) cover_list0_over_slots = 1'b1;
    if (x.list_count[1] == split) cover_list1_at_slots = 1'b1;
    if (x.list_count[1] == split + 1) cover_list1_over_slots = 1'b1;
    if (!x.bank_valid[1]) begin
      cover_ens1_invalid = 1'b1;
      if (seen_words[1][7][8] && seen_words[1][7][5:0] == 6'h0) ens_invalid_frames++;
    end
  end
  for (int l = 0; l < 2; l++) if (x.list_count[l] > 0) ens_list_frames[l]++;
  for (int en = 0; en < REF_ENSEMBLES; en++) begin
    mzg_ref_bank bank;
    bank = predictor.stores[en].banks[x.bank_index[en]];  /*verilator unroll_disable*/
    for (int c = 0; c < REF_CANDS; c++) begin
      if (!x.cand_valid[c] || !x.bank_valid[en]) continue;
      if (x.score[en][c][1] != 0) cover_score1_used = 1'b1;
      for (int k = 0; k < REF_WPS; k++)
        if (bank.wp[k][17] && x.wp_pass[en][c][k] && x.score[en][c][0] < int'($signed(bank.wp[k][16:0])))
          cover_select1_decides = 1'b1;
    end
  end
  if (lane1_crc_errors > 0) cover_lane1_decoded = 1'b1;
endfunction

// Joint swaps and cancels as the host sees them complete
always @(posedge clk) begin
  if (rst_n && apb_bus.psel && apb_bus.penable && apb_bus.pready && apb_bus.pwrite &&
      (apb_bus.paddr == 16'(A_MODEL_SWAP) || apb_bus.paddr == 16'(A_MODEL_CANCEL)) && apb_bus.pwdata[17:16] == 2'b11) begin
    bit cancel;
    cancel = apb_bus.pwdata[31] || apb_bus.paddr == 16'(A_MODEL_CANCEL);
    if (!cancel && !apb_bus.pslverr) cover_joint_accept = 1'b1;
    if (!cancel && apb_bus.pslverr) cover_joint_refuse = 1'b1;
    if (cancel && apb_bus.pslverr && predictor.stores[0].swap_pending != predictor.stores[1].swap_pending)
      cover_cancel_one_pending = 1'b1;
  end
  if (predictor.joint_fires > 0) cover_joint_fire = 1'b1;
end

// HELPERS
function automatic bit [31:0] swap_word(bit [1:0] named, int target, bit cancel = 0);
  return {cancel, 13'h0, named, 4'h0, 12'(target)};
endfunction

// Every node compares 3x3 ET with one threshold, so a candidate with a seed goes to leaf 31 when
// the threshold is 0 and to leaf 0 when it is 0xFFFF. The passing model routes right and has
// every leaf at +2047, the failing one routes left onto leaf 0 at -2048. The two differ in their
// nodes as well as in every decision, which a pair of complements cannot.
function automatic void route_model(mzg_ref_bank bank, bit pass_all);
  for (int n = 0; n < REF_NODES; n++) bank.node[n] = {1'b0, 4'd1, pass_all ? 16'h0000 : 16'hFFFF};
  for (int l = 0; l < REF_LEAVES; l++) bank.leaf[l] = (!pass_all && (l % 32 == 0)) ? 12'h800 : 12'h7FF;
  for (int k = 0; k < REF_WPS; k++) bank.wp[k] = '0;
endfunction

function automatic int unsigned store_status_addr(int ens);
  return (ens == 0) ? A_MODEL_STATUS : A_MODEL1_STATUS;
endfunction

task automatic expect_store(int ens, bit [31:0] expected, bit [31:0] mask, string what);
  apb_expect(store_status_addr(ens), expected, mask, $sformatf("ensemble %0d: %s", ens, what));
endtask

function automatic int ens_tag_now();
  return sources.tag_of(sources.abs_of(predictor.cycle));
endfunction

// Cycle in which the first candidate of crossing tag enters the engines, for the next such
// crossing whose phase 0 is at least min_ahead cycles away
function automatic longint entry_cycle(int tag, int min_ahead);
  return next_crossing_cycle(tag, min_ahead) + longint'(predictor.align_in_force + 8 + REF_ENTRY);
endfunction

// Cycles from setup to PREADY of a model-window write, timed on a cancel that is refused
task automatic model_window_delay(output int delay);
  longint t;
  @(negedge clk);
  t = predictor.cycle + 1;
  track_transfers = 1;
  transfer_done.delete();
  apb_write(A_MODEL_CANCEL, swap_word(2'b11, 0), 1);
  track_transfers = 0;
  delay = int'(transfer_done[transfer_done.size() - 1] - t);
endtask

// Starts a write so that it completes in cycle t, and returns the cycle it completed in
task automatic write_done_at(int unsigned addr, bit [31:0] data, longint t, int delay, bit expect_err,
                             output longint done);
  @(negedge clk);
  while (predictor.cycle < t - delay - 1) @(negedge clk);
  track_transfers = 1;
  transfer_done.delete();
  apb_write(addr, data, expect_err);
  track_transfers = 0;
  done = transfer_done[transfer_done.size() - 1];
endtask

// Both ensembles loaded and swapped in jointly a few crossings ahead, traffic running
task automatic ens_bring_up(int align_depth, mzg_ref_bank bank0, mzg_ref_bank bank1);
  configure(ENS_ORBIT, align_depth);
  random_skews(align_depth);
  load_model(bank0, 1, 0);
  load_model(bank1, 1, 1);
  start_traffic(40);
  wait_for_step();
  while (!predictor.running) @(predictor_stepped);
  apb_write(A_MODEL_SWAP, swap_word(2'b11, (predictor.crossing + 3) % predictor.orbit_len_in_force));
endtask

// Rate counters of both ensembles, read in mid-orbit so no latch falls inside the reads
task automatic expect_rates(string what);
  wait_for_step();
  wait_cycles(int'(next_crossing_cycle(ENS_ORBIT / 2, 0) - predictor.cycle));
  for (int k = 0; k < 8; k++)
    apb_expect(A_RATE_COUNT0 + 4 * k, 32'(predictor.rate_count[k]), 32'hFFFF_FFFF,
               $sformatf("%s: RATE_COUNT%0d", what, k));
endtask

task automatic ens_end_checks();
  bit [STATUS_BITS-1:0] enables;
  apb_expect(A_TAG_ERR_COUNT, 32'h0, 32'h0000_FFFF, "no tag errors");
  apb_expect(A_STATUS, 32'h0, 32'h0000_0001, "STATUS tag-error bit clear");
  enables = predictor.irq_enable;
  apb_write(A_IRQ_ENABLE, 32'h1);
  wait_cycles(9);
  check(irq === 1'b0, "no interrupt with the tag-error bit enabled");
  apb_write(A_IRQ_ENABLE, 32'(enables));
  sources_on = 1;
  wait_cycles(predictor.anchor() + 30);
endtask

// SWAPS OF EACH ENSEMBLE ALONE AND JOINTLY
// Each bank is followed by its complement, so every candidate of a crossing classified by
// the wrong bank of either ensemble changes its decision.
task automatic test_ens_swap();
  mzg_ref_bank model0[2];
  mzg_ref_bank model1[2];
  mzg_ref_bank route_fail;
  mzg_ref_bank route_pass;
  int fired0;
  int fired1;
  int joint;
  for (int b = 0; b < 2; b++) begin
    model0[b] = new();
    model1[b] = new();
  end
  route_fail = new();
  route_pass = new();
  random_ensemble_model(test_rng, model0[0]);
  complement_model(model0[0], model0[1]);
  random_ensemble_model(test_rng, model1[0]);
  complement_model(model1[0], model1[1]);

  // class bit round trips: a root keeps bit 20, another node drops it
  apb_write(A_MODEL1_NODE + 4 * 31, 32'h0011_2345);
  apb_expect(A_MODEL1_NODE + 4 * 31, 32'h0011_2345, 32'hFFFF_FFFF, "class bit of a root node");
  apb_write(A_MODEL1_NODE + 4 * 32, 32'h0011_2345);
  apb_expect(A_MODEL1_NODE + 4 * 32, 32'h0001_2345, 32'hFFFF_FFFF, "bit 20 of a non-root node");
  apb_write(A_MODEL1_WP + 8, 32'hFFFF_FFFF);
  apb_expect(A_MODEL1_WP + 8, 32'h0003_FFFF, 32'hFFFF_FFFF, "working point with its score select");
  apb_write(A_MODEL_NODE, 32'h0010_0000);
  apb_expect(A_MODEL_NODE, 32'h0010_0000, 32'hFFFF_FFFF, "ensemble-0 class bit of tree 0");

  apb_write(A_WP_SEL, 32'd1);
  apb_write(A_WP_MASK1, 32'h5);
  apb_write(A_OBJ_SPLIT, 32'd5);
  ens_bring_up(4, model0[0], model1[0]);
  wait_cycles(ENS_ORBIT_CYCLES);
  expect_store(0, 32'h3, 32'h0000_0043, "bank 1 active and valid after the joint swap");
  expect_store(1, 32'h3, 32'h0000_0043, "bank 1 active and valid after the joint swap");
  apb_expect(A_STATUS, 32'h2100, 32'h0000_3180, "both swaps fired, no seal failure");
  apb_write(A_STATUS, 32'h2100);
  check(predictor.joint_fires == 1, $sformatf("%0d joint fires in the model", predictor.joint_fires));

  // ensemble 0 alone, ensemble 1 keeps its bank
  load_model(model0[1], 1, 0);
  readback_model(model0[1], 3, 0);
  fired1 = predictor.stores[1].swaps_fired;
  apb_write(A_MODEL_SWAP, swap_word(2'b01, (ens_tag_now() + 12) % ENS_ORBIT));
  expect_store(0, 32'h40, 32'h0000_0040, "ensemble 0 pending");
  expect_store(1, 32'h0, 32'h0000_0040, "ensemble 1 not pending");
  apb_write(A_MODEL_SWAP, swap_word(2'b11, 0, 1), 1);
  expect_store(0, 32'h40, 32'h0000_0040, "ensemble 0 still pending after a refused joint cancel");
  wait_cycles(ENS_ORBIT_CYCLES);
  check(predictor.stores[1].swaps_fired == fired1, "ensemble 1 did not swap with ensemble 0");
  expect_store(0, 32'h2, 32'h0000_0043, "ensemble 0 back on bank 0");
  expect_store(1, 32'h3, 32'h0000_0043, "ensemble 1 still on bank 1");
  apb_expect(A_STATUS, 32'h0100, 32'h0000_2100, "ensemble-0 swap flagged alone");
  apb_write(A_STATUS, 32'h2100);

  // ensemble 1 alone, named by bit 17 only
  load_model(model1[1], 1, 1);
  readback_model(model1[1], 3, 1);
  fired0 = predictor.swaps_fired;
  apb_write(A_MODEL_SWAP, swap_word(2'b10, (ens_tag_now() + 9) % ENS_ORBIT));
  wait_cycles(ENS_ORBIT_CYCLES);
  check(predictor.swaps_fired == fired0, "ensemble 0 did not swap with ensemble 1");
  expect_store(1, 32'h2, 32'h0000_0043, "ensemble 1 back on bank 0");
  apb_expect(A_STATUS, 32'h2000, 32'h0000_2100, "ensemble-1 swap flagged alone");
  apb_write(A_STATUS, 32'h2100);
  expect_rates("after the single swaps");

  // both again, jointly
  load_model(model0[0], 1, 0);
  load_model(model1[0], 1, 1);
  joint = predictor.joint_fires;
  apb_write(A_MODEL_SWAP, swap_word(2'b11, (ens_tag_now() + 10) % ENS_ORBIT));
  expect_store(0, 32'h40, 32'h0000_0040, "joint swap pending");
  expect_store(1, 32'h40, 32'h0000_0040, "joint swap pending");
  wait_cycles(ENS_ORBIT_CYCLES);
  check(predictor.joint_fires == joint + 1, "joint swap fired for one crossing in both stores");
  expect_store(0, 32'h3, 32'h0000_0043, "joint swap to bank 1");
  expect_store(1, 32'h3, 32'h0000_0043, "joint swap to bank 1");

  // the release 1.0 form: a mask of 0 names ensemble 0
  load_model(model0[1], 1, 0);
  fired1 = predictor.stores[1].swaps_fired;
  apb_write(A_MODEL_SWAP, 32'((ens_tag_now() + 14) % ENS_ORBIT));
  expect_store(1, 32'h0, 32'h0000_0040, "mask 0 leaves ensemble 1 alone");
  wait_cycles(ENS_ORBIT_CYCLES);
  check(predictor.stores[1].swaps_fired == fired1, "mask 0 swapped ensemble 0 alone");
  expect_store(0, 32'h2, 32'h0000_0043, "mask 0 swap to bank 0");
  expect_rates("after the joint swap");
  apb_write(A_COUNTER_CLEAR, 32'h4);
  for (int k = 0; k < 8; k++)
    apb_expect(A_RATE_COUNT0 + 4 * k, 32'(predictor.rate_count[k]), 32'hFFFF_FFFF, $sformatf("RATE_COUNT%0d cleared", k));

  // Joint swaps between banks that differ in their nodes. The crossing ahead of each swap has
  // its last slot in the node stage when the next crossing fires the swap, so it shows whether
  // that stage keeps its own crossing's bank.
  route_model(route_fail, 0);
  route_model(route_pass, 1);
  apb_write(A_WP_SEL, 32'd0);
  apb_write(A_WP_MASK1, 32'h1);
  for (int r = 0; r < 3; r++) begin
    load_model(route_fail, 1, 0);
    load_model(route_fail, 1, 1);
    apb_write(A_MODEL_SWAP, swap_word(2'b11, (ens_tag_now() + 6) % ENS_ORBIT));
    wait_cycles(ENS_ORBIT_CYCLES);
    load_model(route_pass, 1, 0);
    load_model(route_pass, 1, 1);
    apb_write(A_MODEL_SWAP, swap_word(2'b11, (ens_tag_now() + 6 + 7 * r) % ENS_ORBIT));
    wait_cycles(ENS_ORBIT_CYCLES);
  end
  expect_store(0, 32'h0, 32'h0000_0040, "no swap pending after the node-bank swaps");
  expect_store(1, 32'h0, 32'h0000_0040, "no swap pending after the node-bank swaps");

  check(bank_sensitive > 0, $sformatf("%0d crossings would differ under the other ensemble-0 bank", bank_sensitive));
  check(bank1_sensitive > 0, $sformatf("%0d crossings would differ under the other ensemble-1 bank", bank1_sensitive));
  check(ens_list_frames[1] > 0, $sformatf("%0d frames with list 1 not empty", ens_list_frames[1]));
  ens_end_checks();
endtask

// JOINT SWAP IN THE ENTRY CYCLE, REFUSED JOINT SWAPS AND CANCELS
task automatic test_ens_joint_entry();
  mzg_ref_bank model0[2];
  mzg_ref_bank model1[2];
  int delay;
  int target;
  int joint;
  int fired0;
  int fired1;
  longint entry;
  longint done;
  for (int b = 0; b < 2; b++) begin
    model0[b] = new();
    model1[b] = new();
  end
  random_ensemble_model(test_rng, model0[0]);
  complement_model(model0[0], model0[1]);
  random_ensemble_model(test_rng, model1[0]);
  complement_model(model1[0], model1[1]);
  apb_write(A_WP_MASK1, 32'hF);
  apb_write(A_OBJ_SPLIT, 32'd6);

  // refusals before any bank is sealed
  apb_write(A_MODEL_SWAP, swap_word(2'b11, 0), 1);
  apb_write(A_MODEL_SWAP, swap_word(2'b10, 0), 1);
  apb_write(A_MODEL_SWAP, swap_word(2'b11, 0, 1), 1);
  apb_write(A_MODEL_CANCEL, swap_word(2'b10, 0), 1);
  ens_bring_up(3, model0[0], model1[0]);
  wait_cycles(ENS_ORBIT_CYCLES);
  model_window_delay(delay);
  $display("cycles from setup to PREADY of a model-window write: %0d", delay);
  begin
    longint t;
    bit [31:0] data;
    @(negedge clk);
    t = predictor.cycle + 1;
    track_transfers = 1;
    transfer_done.delete();
    apb_read(A_MODEL1_STATUS, data);
    track_transfers = 0;
    check(transfer_done[transfer_done.size() - 1] - t == longint'(delay),
          $sformatf("MODEL_CANCEL answered in %0d cycles, a MODEL1_STATUS read in %0d", delay,
                    transfer_done[transfer_done.size() - 1] - t));
  end

  // A joint swap accepted in the cycle its crossing enters the engines fires an orbit later.
  // The window answers in the cycle after the accept, which is the cycle the swap takes
  // effect, and PREADY follows one cycle later.
  load_model(model0[1], 1, 0);
  load_model(model1[1], 1, 1);
  target = (ens_tag_now() + 8) % ENS_ORBIT;
  entry = entry_cycle(target, 2 * delay + 20);
  fired0 = predictor.swaps_fired;
  fired1 = predictor.stores[1].swaps_fired;
  write_done_at(A_MODEL_SWAP, swap_word(2'b11, target), entry + 2, delay, 0, done);
  check(done == entry + 2, $sformatf("joint swap accepted in cycle %0d, the entry cycle of crossing %0d is %0d",
                                     done - 2, target, entry));
  wait_cycles(60);
  check(predictor.swaps_fired == fired0 && predictor.stores[1].swaps_fired == fired1,
        "swap accepted in the entry cycle did not fire in the model");
  expect_store(0, {4'h0, 12'(target), 16'h0040}, 32'h0FFF_0040, "still pending after its crossing entered");
  expect_store(1, {4'h0, 12'(target), 16'h0040}, 32'h0FFF_0040, "still pending after its crossing entered");
  joint = predictor.joint_fires;
  wait_cycles(ENS_ORBIT_CYCLES);
  check(predictor.joint_fires == joint + 1, "both stores fired an orbit later for the same crossing");
  expect_store(0, 32'h2, 32'h0000_0043, "fired an orbit later");
  expect_store(1, 32'h2, 32'h0000_0043, "fired an orbit later");

  // Accepted one cycle earlier, it takes effect in the entry cycle and fires for this orbit's
  // crossing
  load_model(model0[0], 1, 0);
  load_model(model1[0], 1, 1);
  target = (ens_tag_now() + 8) % ENS_ORBIT;
  entry = entry_cycle(target, 2 * delay + 20);
  joint = predictor.joint_fires;
  write_done_at(A_MODEL_SWAP, swap_word(2'b11, target), entry + 1, delay, 0, done);
  check(done == entry + 1, $sformatf("joint swap accepted in cycle %0d, one before the entry cycle %0d", done - 2, entry));

  // in the drain after the fire, shadow writes are refused and a check is taken. It checks
  // the old bank against the CRC of the new one, so it fails and sets STATUS bit 12.
  wait_cycles(int'(entry - predictor.cycle) + 1);
  apb_write(A_MODEL1_LEAF + 4 * 9, 32'h0, 1);
  apb_write(A_MODEL_NODE + 4 * 9, 32'h0, 1);
  check(predictor.cycle < entry + longint'(REF_DRAIN), $sformatf("shadow writes inside the drain, cycle %0d after the fire",
                                                                 predictor.cycle - entry));
  apb_write(A_MODEL1_CHECK, 32'h1);
  wait_cycles(CHECK_CYCLES + 40);
  expect_store(1, 32'h20, 32'h0000_003C, "check taken in the drain fails on the old bank");
  apb_expect(A_STATUS, 32'h1000, 32'h0000_1080, "ensemble-1 seal failure flagged alone");
  apb_write(A_STATUS, 32'h1000);
  apb_expect(A_STATUS, 32'h0, 32'h0000_1000, "ensemble-1 seal failure cleared");
  check(predictor.joint_fires == joint + 1, "swap accepted the cycle before the entry fired at once");
  expect_store(0, 32'h3, 32'h0000_0043, "fired in this orbit");
  expect_store(1, 32'h3, 32'h0000_0043, "fired in this orbit");

  // joint swap refused while one store is not sealed: a shadow write since its seal
  load_model(model0[1], 1, 0);
  load_model(model1[1], 1, 1);
  apb_write(A_MODEL1_LEAF + 4 * 5, 32'(model1[1].leaf[5]));
  expect_store(1, 32'h0, 32'h0000_0004, "shadow write clears the seal");
  apb_write(A_MODEL_SWAP, swap_word(2'b11, (ens_tag_now() + 15) % ENS_ORBIT), 1);
  expect_store(0, 32'h04, 32'h0000_0044, "refused joint swap armed nothing, seal kept");
  expect_store(1, 32'h00, 32'h0000_0040, "refused joint swap armed nothing");

  // and while its check runs
  apb_write(A_MODEL1_CHECK, 32'h1);
  apb_write(A_MODEL_SWAP, swap_word(2'b11, (ens_tag_now() + 15) % ENS_ORBIT), 1);
  expect_store(0, 32'h04, 32'h0000_0044, "joint swap refused during a check armed nothing");
  expect_store(1, 32'h00, 32'h0000_0040, "joint swap refused during a check armed nothing");
  wait_cycles(CHECK_CYCLES + 40);
  expect_store(1, 32'h14, 32'h0000_0034, "check passed");

  // a swap for X at ORBIT_LEN is refused for both
  apb_write(A_MODEL_SWAP, swap_word(2'b11, ENS_ORBIT), 1);
  expect_store(0, 32'h0, 32'h0000_0040, "swap beyond the orbit armed nothing");
  expect_store(1, 32'h0, 32'h0000_0040, "swap beyond the orbit armed nothing");

  // a joint cancel with one store pending is refused, and that swap stays pending
  target = (ens_tag_now() + 30) % ENS_ORBIT;
  apb_write(A_MODEL_SWAP, swap_word(2'b01, target));
  apb_write(A_MODEL_SWAP, swap_word(2'b11, 0, 1), 1);
  apb_write(A_MODEL_CANCEL, swap_word(2'b11, 0), 1);
  apb_write(A_MODEL_CANCEL, swap_word(2'b10, 0), 1);
  expect_store(0, {4'h0, 12'(target), 16'h0040}, 32'h0FFF_0040, "pending swap kept after refused cancels");
  expect_store(1, 32'h0, 32'h0000_0040, "nothing pending");
  apb_write(A_MODEL_CHECK, 32'h1, 1);
  apb_write(A_MODEL_NODE + 4 * 7, 32'h0, 1);
  apb_expect(A_MODEL_SWAP, 32'h0, 32'hFFFF_FFFF, "MODEL_SWAP reads 0");
  apb_expect(A_MODEL_CANCEL, 32'h0, 32'hFFFF_FFFF, "MODEL_CANCEL reads 0");

  // the other store swaps on its own while ensemble 0 waits, then both cancel
  apb_write(A_MODEL_SWAP, swap_word(2'b10, (target + 1) % ENS_ORBIT));
  expect_store(1, {4'h0, 12'((target + 1) % ENS_ORBIT), 16'h0040}, 32'h0FFF_0040, "independent swap pending");
  apb_write(A_MODEL_SWAP, swap_word(2'b11, 0, 1));
  expect_store(0, 32'h0, 32'h0000_0040, "joint cancel");
  expect_store(1, 32'h0, 32'h0000_0040, "joint cancel");
  apb_write(A_MODEL_SWAP, swap_word(2'b11, 0, 1), 1);

  // MODEL_CANCEL with a mask of 0 names ensemble 0 alone
  target = (ens_tag_now() + 20) % ENS_ORBIT;
  apb_write(A_MODEL_SWAP, swap_word(2'b11, target));
  apb_write(A_MODEL_CANCEL, 32'h0);
  expect_store(0, 32'h0, 32'h0000_0040, "MODEL_CANCEL of ensemble 0");
  expect_store(1, 32'h40, 32'h0000_0040, "ensemble 1 still pending");
  apb_write(A_MODEL_CANCEL, 32'h0002_0000);
  expect_store(1, 32'h0, 32'h0000_0040, "MODEL_CANCEL of ensemble 1");
  check(predictor.stores[0].swap_pending == 0 && predictor.stores[1].swap_pending == 0, "model has nothing pending");

  // unmapped addresses of the model window
  apb_write(A_MODEL_STATUS + 32'h18, 32'h0, 1);
  apb_write(A_MODEL1_STATUS + 32'h10, 32'h0, 1);
  apb_write(A_MODEL1_STATUS + 32'h14, 32'h0, 1);
  apb_write(A_MODEL1_WP + 32'h10, 32'h0, 1);
  apb_write(A_MODEL_WP + 32'h10, 32'h0, 1);
  apb_write(32'h7FFC, 32'h0, 1);
  apb_write(A_MODEL1_NODE + 32'hFFC, 32'h0, 1);
  apb_expect(A_MODEL1_CRC, model1[1].crc32(), 32'hFFFF_FFFF, "MODEL1_COMPUTED_CRC");

  // a final joint swap goes through
  joint = predictor.joint_fires;
  apb_write(A_MODEL_SWAP, swap_word(2'b11, (ens_tag_now() + 6) % ENS_ORBIT));
  wait_cycles(ENS_ORBIT_CYCLES);
  check(predictor.joint_fires == joint + 1, "last joint swap fired");
  check(bank_sensitive > 0 && bank1_sensitive > 0,
        $sformatf("%0d and %0d crossings would differ under the other banks", bank_sensitive, bank1_sensitive));
  ens_end_checks();
endtask

// SWAPS NAMED FOR THE CROSSING OF A RESYNC
task automatic test_ens_resync();
  mzg_ref_bank model0[2];
  mzg_ref_bank model1[2];
  longint at;
  int fired;
  int joint;
  for (int b = 0; b < 2; b++) begin
    model0[b] = new();
    model1[b] = new();
  end
  random_ensemble_model(test_rng, model0[0]);
  complement_model(model0[0], model0[1]);
  random_ensemble_model(test_rng, model1[0]);
  complement_model(model1[0], model1[1]);
  apb_write(A_WP_MASK1, 32'h6);
  apb_write(A_OBJ_SPLIT, 32'd4);
  ens_bring_up(4, model0[0], model1[0]);
  wait_cycles(ENS_ORBIT_CYCLES);

  // ensemble 0, resync in crossing 25 and an agreeing marker
  load_model(model0[1], 1, 0);
  fired = predictor.swaps_fired;
  at = next_crossing_cycle(25, 20);
  apb_write(A_MODEL_SWAP, swap_word(2'b01, 25));
  schedule_fc(at + 3, 2);
  wait_cycles(int'(at - predictor.cycle) + ENS_ORBIT_CYCLES);
  check(predictor.swaps_fired == fired + 1, "ensemble-0 swap named for the resync crossing fired");
  apb_expect(A_TIMING_STATUS, 32'h1, 32'h0000_0003, "agreeing marker disarms");
  expect_store(0, 32'h2, 32'h0000_0043, "ensemble 0 on bank 0");

  // ensemble 1, resync in crossing 25 and a re-timing to ALIGN_DEPTH 6
  load_model(model1[1], 1, 1);
  apb_write(A_ALIGN_DEPTH, 32'd6);
  fired = predictor.stores[1].swaps_fired;
  at = next_crossing_cycle(25, 20);
  apb_write(A_MODEL_SWAP, swap_word(2'b10, 25));
  schedule_fc(at + 5, 2);
  wait_cycles(int'(at - predictor.cycle) + ENS_ORBIT_CYCLES);
  check(predictor.stores[1].swaps_fired == fired + 1, "ensemble-1 swap named for the resync crossing fired");
  apb_expect(A_TIMING_STATUS, {8'h0, 8'h0, 8'h0, 4'd6, 4'h1}, 32'h0000_00F3, "re-timed with ALIGN_DEPTH 6");
  expect_store(1, 32'h2, 32'h0000_0043, "ensemble 1 on bank 0");
  wait_cycles(ENS_ORBIT_CYCLES);
  expect_lanes_locked({48{1'b1}}, "lanes locked after re-timing");

  // both, resync in the last crossing of the orbit, whose marker re-times back to ALIGN_DEPTH 4
  // and flushes that crossing before it enters, so both stores fire for it an orbit later
  load_model(model0[0], 1, 0);
  load_model(model1[0], 1, 1);
  apb_write(A_ALIGN_DEPTH, 32'd4);
  joint = predictor.joint_fires;
  at = next_crossing_cycle(ENS_ORBIT - 1, 20);
  apb_write(A_MODEL_SWAP, swap_word(2'b11, ENS_ORBIT - 1));
  schedule_fc(at + 1, 2);
  wait_cycles(int'(at - predictor.cycle) + 9 + REF_ENTRY + 20);
  check(predictor.joint_fires == joint, "joint swap for the flushed crossing still pending in the model");
  expect_store(0, 32'h40, 32'h0000_0040, "pending after the flush");
  expect_store(1, 32'h40, 32'h0000_0040, "pending after the flush");
  wait_cycles(ENS_ORBIT_CYCLES);
  check(predictor.joint_fires == joint + 1, "joint swap named for the resync crossing fired in both stores");
  expect_store(0, 32'h3, 32'h0000_0043, "ensemble 0 on bank 1");
  expect_store(1, 32'h3, 32'h0000_0043, "ensemble 1 on bank 1");
  apb_expect(A_TIMING_STATUS, {8'h0, 8'h0, 8'h0, 4'd4, 4'h1}, 32'h0000_00F3, "re-timed with ALIGN_DEPTH 4");
  check(bank_sensitive > 0 && bank1_sensitive > 0,
        $sformatf("%0d and %0d crossings would differ under the other banks", bank_sensitive, bank1_sensitive));
  ens_end_checks();
endtask

// SPLIT SWEEP AND SPLIT CHANGES IN TRAFFIC
task automatic test_ens_split();
  mzg_ref_bank model0;
  mzg_ref_bank model1;
  longint t;
  int file_delay;
  bit on_time;
  int late;
  model0 = new();
  model1 = new();
  random_ensemble_model(test_rng, model0);
  random_ensemble_model(test_rng, model1);
  apb_write(A_WP_MASK1, 32'hF);
  ens_bring_up(2, model0, model1);
  wait_cycles(ENS_ORBIT_CYCLES);

  // refused values leave the split alone, bits above the field are ignored
  apb_write(A_OBJ_SPLIT, 32'd3);
  for (int v = 13; v < 16; v++) apb_write(A_OBJ_SPLIT, 32'(v), 1);
  apb_write(A_OBJ_SPLIT, 32'hFFFF_FFF0 | 32'd13, 1);
  apb_expect(A_OBJ_SPLIT, 32'd3, 32'hFFFF_FFFF, "OBJ_SPLIT after refused values");
  apb_write(A_OBJ_SPLIT, 32'hFFFF_FFF0 | 32'd7);
  apb_expect(A_OBJ_SPLIT, 32'd7, 32'hFFFF_FFFF, "OBJ_SPLIT ignores bits above its field");
  apb_write(A_WP_MASK1, 32'hFFFF_FFF5);
  apb_expect(A_WP_MASK1, 32'h5, 32'hFFFF_FFFF, "WP_MASK1 ignores bits above its field");
  apb_write(A_WP_MASK1, 32'hF);

  @(negedge clk);
  t = predictor.cycle + 1;
  apb_write(A_OBJ_SPLIT, 32'd0);
  file_delay = int'(last_write_cycle - t);

  // every split, each written at another phase, full crossings half of the time
  late = 0;
  for (int s = 0; s <= REF_OBJECTS; s++) begin
    sources.style_mix = s % 2;
    sources.style = SCENE_FULL;
    t = cycle_at_phase(s % 9, 9 + file_delay);
    write_at(A_OBJ_SPLIT, 32'(s), t, file_delay, on_time);
    if (!on_time) late++;
    wait_cycles(4 * 9 + int'(test_rng.below(9)));
  end
  check(late == 0, $sformatf("%0d split writes missed their cycle", late));
  sources.style_mix = 1;

  // split and mask changes back to back, at every phase
  for (int p = 0; p < 9; p++) begin
    wait_for_step();
    t = cycle_at_phase(p, 9 + file_delay);
    write_at(A_OBJ_SPLIT, 32'(test_rng.below(13)), t, file_delay, on_time);
    if (!on_time) late++;
    write_at(A_WP_MASK1, 32'(test_rng.below(16)), t + 1 + test_rng.below(9), file_delay, on_time);
    write_at(A_OBJ_SPLIT, 32'(test_rng.below(13)), cycle_at_phase((p + 1) % 9, 9 + file_delay), file_delay, on_time);
    if (!on_time) late++;
  end
  check(late == 0, $sformatf("%0d split writes missed their cycle", late));
  wait_cycles(ENS_ORBIT_CYCLES);
  check(&cover_split_seen, $sformatf("splits seen in compared frames %013b", cover_split_seen));
  check(write_sensitive > 0, $sformatf("%0d crossings would differ with the registers before a write", write_sensitive));
  expect_rates("split sweep");
  ens_end_checks();
endtask

// WP_MASK1 OF ZERO, EACH POINT AND ALL FOUR
task automatic test_ens_wp_mask();
  mzg_ref_bank model0;
  mzg_ref_bank model1;
  int frames;
  int masks[6] = '{0, 1, 2, 4, 8, 15};
  model0 = new();
  model1 = new();
  random_ensemble_model(test_rng, model0);
  random_ensemble_model(test_rng, model1);
  apb_write(A_OBJ_SPLIT, 32'd6);
  ens_bring_up(5, model0, model1);
  wait_cycles(ENS_ORBIT_CYCLES / 2);
  foreach (masks[i]) begin
    apb_write(A_WP_MASK1, 32'(masks[i]));
    wait_cycles(predictor.anchor() + 18);
    frames = ens_list_frames[1];
    wait_cycles(ENS_ORBIT_CYCLES / 2);
    if (masks[i] == 0)
      check(ens_list_frames[1] == frames, $sformatf("list 1 empty with WP_MASK1 0: %0d frames had entries",
                                                    ens_list_frames[1] - frames));
    else
      check(ens_list_frames[1] > frames, $sformatf("list 1 filled with WP_MASK1 %0h", masks[i]));
  end
  expect_rates("working-point masks");
  ens_end_checks();
endtask

// OVERFLOW AT EACH LIST'S BOUNDARY
// Every candidate passes working points 0 and 1 and none passes 2 and 3, and every crossing
// carries exactly the planned number of seeds, so a list's pass count is the seed count.
task automatic ens_overflow_step(int list, int split, int count, bit expected);
  int bit_index;
  bit [31:0] status;
  bit_index = (list == 0) ? ST_SORT_OVF : ST_LIST1_OVF;
  sources.count_plan = '{count};
  wait_cycles(predictor.anchor() + 27);
  apb_write(A_STATUS, 32'h4020);
  wait_cycles(6 * 9);
  apb_read(A_STATUS, status);
  check(status[bit_index] == expected,
        $sformatf("split %0d, %0d candidates in list %0d: STATUS bit %0d is %0b, expected %0b", split, count, list,
                  bit_index, status[bit_index], expected));
  check(predictor.status[bit_index] == expected, $sformatf("model STATUS bit %0d with split %0d and %0d candidates",
                                                          bit_index, split, count));
endtask

// STATUS bit 14 read to the cycle around crossing N, the first whose phase 0 follows a write of
// new_value to addr. A list overflow of crossing N sets the bit in cycle T(N)+49, so crossing N-1
// sets it in T(N)+40. The bit is cleared by a write completing in T(N)+clear_offset, placed
// between the sets of two crossings, and read by one completing in T(N)+read_offset.
task automatic list1_status_cycle(int unsigned addr, bit [31:0] old_value, bit [31:0] new_value, int clear_offset,
                                  int read_offset, bit expected, string what);
  longint read_latency;
  longint write_latency;
  longint p;
  longint last_word;
  longint done_at;
  bit [31:0] rdata;
  bit err;
  apb_write(addr, old_value);
  wait_cycles(predictor.anchor() + 30);
  mon_latency(0, A_STATUS, read_latency);
  mon_latency(1, A_STATUS, write_latency);
  apb_write(addr, new_value);
  p = last_write_cycle + 1;
  while (sources.phase_of(p) != 0) p++;
  last_word = p + predictor.align_in_force + 8;
  mon_access_at(last_word + clear_offset - write_latency, 1, A_STATUS, 32'h4000, rdata, err, done_at);
  check(!err && done_at == last_word + clear_offset,
        $sformatf("%s: STATUS bit 14 cleared in cycle T(N)+%0d, planned T(N)+%0d", what, done_at - last_word,
                  clear_offset));
  mon_access_at(last_word + read_offset - read_latency, 0, A_STATUS, 32'h0, rdata, err, done_at);
  check(!err && done_at == last_word + read_offset && rdata[ST_LIST1_OVF] == expected,
        $sformatf("%s: STATUS bit 14 read completing in cycle T(N)+%0d (done T(N)+%0d) reads %0b, expected %0b", what,
                  read_offset, done_at - last_word, rdata[ST_LIST1_OVF], expected));
endtask

task automatic test_ens_overflow();
  mzg_ref_bank model0;
  mzg_ref_bank model1;
  int splits[6] = '{0, 1, 5, 6, 11, 12};
  model0 = new();
  model1 = new();
  pass_all_model(test_rng, model0);
  pass_all_model(test_rng, model1);
  sources.style_mix = 0;
  sources.style = SCENE_COUNT;
  sources.count_plan = '{6};
  ens_bring_up(4, model0, model1);
  wait_cycles(ENS_ORBIT_CYCLES);

  foreach (splits[i]) begin
    int s;
    s = splits[i];
    apb_write(A_OBJ_SPLIT, 32'(s));

    // list 0 alone: WP_SEL 0 passes every candidate, list 1 is empty
    apb_write(A_WP_SEL, 32'd0);
    apb_write(A_WP_MASK1, 32'h0);
    ens_overflow_step(0, s, REF_OBJECTS - s, 0);
    ens_overflow_step(0, s, REF_OBJECTS - s + 1, 1);

    // list 1 alone: WP_SEL 2 passes none, WP_MASK1 names a point every candidate passes. With
    // split 0 the frame hides list 1, and STATUS bit 14 is not checked there.
    apb_write(A_WP_SEL, 32'd2);
    apb_write(A_WP_MASK1, (s % 2 == 0) ? 32'h1 : 32'h6);
    if (s > 0) begin
      ens_overflow_step(1, s, s, 0);
      ens_overflow_step(1, s, s + 1, 1);
    end

    // both lists at once, one above its slots
    apb_write(A_WP_SEL, 32'd1);
    sources.count_plan = '{REF_OBJECTS - s, s, s + 1, REF_OBJECTS - s + 1, 36, 0};
    wait_cycles(12 * 9);
  end

  // STATUS bit 14 at split 0, where the frame shows no object of list 1, with six candidates
  // in list 1 and none in list 0. The model sets the bit when it computes the crossing, so
  // these reads are checked against the cycles of the specification alone.
  sources.count_plan = '{6};
  apb_write(A_WP_SEL, 32'd2);
  apb_write(A_OBJ_SPLIT, 32'd0);
  list1_status_cycle(A_WP_MASK1, 32'h0, 32'h1, 45, JET_STATUS_DELAY + 1, 0, "split 0, WP_MASK1 0 to 1");
  list1_status_cycle(A_WP_MASK1, 32'h0, 32'h1, 45, JET_STATUS_DELAY + 2, 1, "split 0, WP_MASK1 0 to 1");

  // split written from 0 to 6 in traffic: crossing N-1 still sets the bit, N does not
  apb_write(A_WP_MASK1, 32'h1);
  list1_status_cycle(A_OBJ_SPLIT, 32'd0, 32'd6, 35, JET_STATUS_DELAY + 1 - 9, 0, "split 0 to 6, crossing N-1");
  list1_status_cycle(A_OBJ_SPLIT, 32'd0, 32'd6, 35, JET_STATUS_DELAY + 2 - 9, 1, "split 0 to 6, crossing N-1");
  list1_status_cycle(A_OBJ_SPLIT, 32'd0, 32'd6, 45, JET_STATUS_DELAY + 2, 0, "split 0 to 6, crossing N");

  // and back from 6 to 0
  list1_status_cycle(A_OBJ_SPLIT, 32'd6, 32'd0, 45, JET_STATUS_DELAY + 1, 0, "split 6 to 0");
  list1_status_cycle(A_OBJ_SPLIT, 32'd6, 32'd0, 45, JET_STATUS_DELAY + 2, 1, "split 6 to 0");
  check(cover_list0_at_slots && cover_list0_over_slots && cover_list1_at_slots && cover_list1_over_slots,
        "each list at its slots and one above");
  expect_rates("overflow");
  ens_end_checks();
endtask

// LANE 1 FAILS ITS CRC, LANE 0 DECODED ALONE
task automatic test_ens_lane1_crc();
  mzg_ref_bank model0;
  mzg_ref_bank model1;
  int splits[4] = '{8, 3, 12, 0};
  int corrupted;
  model0 = new();
  model1 = new();
  random_ensemble_model(test_rng, model0);
  random_ensemble_model(test_rng, model1);
  apb_write(A_WP_MASK1, 32'hF);
  sources.style = SCENE_FULL;
  ens_bring_up(4, model0, model1);
  wait_cycles(ENS_ORBIT_CYCLES);
  corrupted = 0;
  foreach (splits[i]) begin
    apb_write(A_OBJ_SPLIT, 32'(splits[i]));
    wait_cycles(predictor.anchor() + 18);
    corrupt_lane1 = 4;
    corrupted += 4;
    wait_cycles(8 * 9);
  end
  check(lane1_crc_errors == corrupted, $sformatf("%0d of %0d corrupted lane 1 frames caught", lane1_crc_errors, corrupted));
  ens_end_checks();
endtask

// ENSEMBLE 1 NEVER LOADED
task automatic test_ens_invalid();
  mzg_ref_bank model0[2];
  model0[0] = new();
  model0[1] = new();
  random_ensemble_model(test_rng, model0[0]);
  complement_model(model0[0], model0[1]);
  apb_write(A_WP_MASK1, 32'hF);
  apb_write(A_OBJ_SPLIT, 32'd7);
  configure(ENS_ORBIT, 3);
  random_skews(3);
  load_model(model0[0], 1, 0);
  expect_store(1, 32'h0, 32'hFFFF_FFFF, "MODEL1_STATUS of a store never loaded");
  apb_write(A_MODEL_SWAP, swap_word(2'b10, 3), 1);
  apb_write(A_MODEL_SWAP, swap_word(2'b11, 3), 1);
  expect_store(0, 32'h04, 32'h0000_0044, "joint swap with ensemble 1 unsealed armed nothing");
  start_traffic(40);
  wait_for_step();
  while (!predictor.running) @(predictor_stepped);
  apb_write(A_MODEL_SWAP, swap_word(2'b01, (predictor.crossing + 3) % ENS_ORBIT));
  wait_cycles(2 * ENS_ORBIT_CYCLES);
  load_model(model0[1], 1, 0);
  apb_write(A_MODEL_SWAP, swap_word(2'b11, (ens_tag_now() + 5) % ENS_ORBIT), 1);
  apb_write(A_MODEL_SWAP, swap_word(2'b00, (ens_tag_now() + 5) % ENS_ORBIT));
  wait_cycles(ENS_ORBIT_CYCLES);
  apb_write(A_OBJ_SPLIT, 32'd12);
  wait_cycles(ENS_ORBIT_CYCLES);
  check(ens_invalid_frames > ENS_ORBIT, $sformatf("%0d frames showed ensemble 1 invalid with list 1 empty",
                                                   ens_invalid_frames));
  check(ens_list_frames[1] == 0, "list 1 stayed empty");
  expect_store(1, 32'h0, 32'hFFFF_FFFF, "MODEL1_STATUS still 0");
  apb_expect(A_STATUS, 32'h0, 32'h0000_7000, "no ensemble-1 status bit");
  expect_rates("ensemble 1 invalid");
  ens_end_checks();
endtask

// RESET IN MID-TRAFFIC WITH BOTH ENSEMBLES LOADED
task automatic test_ens_reset();
  mzg_ref_bank model0;
  mzg_ref_bank model1;
  bit [31:0] data;
  bit err;
  int low_cycles;
  model0 = new();
  model1 = new();
  random_ensemble_model(test_rng, model0);
  random_ensemble_model(test_rng, model1);
  apb_write(A_WP_MASK1, 32'h3);
  apb_write(A_OBJ_SPLIT, 32'd4);
  apb_write(A_IRQ_ENABLE, 32'h7000);
  ens_bring_up(4, model0, model1);
  wait_cycles(ENS_ORBIT_CYCLES + 9 * 11 + int'(test_rng.below(9)));
  apb_write(A_MODEL_SWAP, swap_word(2'b11, (ens_tag_now() + 20) % ENS_ORBIT), 1);

  // reset alone, then a model-window read set up in the first cycle after it
  auto_markers = 0;
  reset_device(4);
  apb_bus.psel    = 1'b1;
  apb_bus.penable = 1'b0;
  apb_bus.pwrite  = 1'b0;
  apb_bus.paddr   = 16'(A_MODEL1_STATUS);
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
  check(data == 32'h0 && !err, $sformatf("MODEL1_STATUS read across the reset release: %08h err %0b", data, err));

  apb_expect(A_VERSION, VERSION_VALUE, 32'hFFFF_FFFF, "VERSION");
  apb_expect(A_WP_MASK1, 32'h0, 32'hFFFF_FFFF, "WP_MASK1 reset value");
  apb_expect(A_OBJ_SPLIT, 32'h0, 32'hFFFF_FFFF, "OBJ_SPLIT reset value");
  apb_expect(A_IRQ_ENABLE, 32'h0, 32'hFFFF_FFFF, "IRQ_ENABLE reset value");
  apb_expect(A_STATUS, 32'h0, 32'hFFFF_FFFF, "STATUS reset value");
  expect_store(0, 32'h0, 32'hFFFF_FFFF, "MODEL_STATUS after reset");
  expect_store(1, 32'h0, 32'hFFFF_FFFF, "MODEL1_STATUS after reset");
  apb_expect(A_MODEL1_CRC, 32'h0, 32'hFFFF_FFFF, "MODEL1_COMPUTED_CRC after reset");
  apb_expect(A_MODEL1_EXP_CRC, 32'h0, 32'hFFFF_FFFF, "MODEL1_EXPECTED_CRC after reset");
  apb_expect(A_MODEL1_NODE + 4 * 31, 32'h0, 32'hFFFF_FFFF, "ensemble-1 shadow cleared");
  for (int k = 4; k < 8; k++)
    apb_expect(A_RATE_COUNT0 + 4 * k, 32'h0, 32'hFFFF_FFFF, $sformatf("RATE_COUNT%0d after reset", k));
  apb_write(A_MODEL_SWAP, swap_word(2'b11, 0), 1);
  apb_write(A_IRQ_ENABLE, 32'hFFFF_FFFF);
  apb_expect(A_IRQ_ENABLE, 32'h3_FFFF, 32'hFFFF_FFFF, "IRQ_ENABLE holds bits 17:0");
  apb_write(A_IRQ_ENABLE, 32'h0);

  // set up again: both banks invalid at first, then a joint swap to crossing 0
  configure(ENS_ORBIT, 4);
  apb_write(A_WP_MASK1, 32'hC);
  apb_write(A_OBJ_SPLIT, 32'd9);
  apb_write(A_IRQ_ENABLE, 32'h2000);
  markers_from = next_crossing_cycle(0, 10) - 1;
  auto_markers = 1;
  wait_cycles(ENS_ORBIT_CYCLES);
  load_model(model1, 1, 0);
  load_model(model0, 1, 1);
  apb_write(A_MODEL_SWAP, swap_word(2'b11, 0));
  wait_cycles(2 * ENS_ORBIT_CYCLES);
  expect_store(0, 32'h3, 32'h0000_0043, "bank 1 after the joint swap");
  expect_store(1, 32'h3, 32'h0000_0043, "bank 1 after the joint swap");
  apb_expect(A_STATUS, 32'h2000, 32'h0000_2000, "ensemble-1 swap flagged");
  check(irq === 1'b1, "interrupt from the enabled ensemble-1 swap bit");
  apb_write(A_STATUS, 32'h2000);
  wait_cycles(3);
  check(irq === 1'b0, "interrupt drops when the bits are cleared");
  apb_write(A_IRQ_ENABLE, 32'h0);
  expect_lanes_locked({48{1'b1}}, "lanes locked after reset");
  expect_rates("after reset");
  ens_end_checks();
endtask

task automatic ens_print_cover();
  $display("ensemble cover flags: splits %013b, list 0 at/over %0b%0b, list 1 at/over %0b%0b, score 1 %0b, select 1 %0b, invalid %0b, joint accept/refuse/fire %0b%0b%0b, cancel refused %0b, lane 1 CRC %0b",
             cover_split_seen, cover_list0_at_slots, cover_list0_over_slots, cover_list1_at_slots,
             cover_list1_over_slots, cover_score1_used, cover_select1_decides, cover_ens1_invalid,
             cover_joint_accept, cover_joint_refuse, cover_joint_fire, cover_cancel_one_pending,
             cover_lane1_decoded);
endtask

`MZG_TOP_TEST("ens_swap", begin test_ens_swap(); ens_print_cover(); end)
`MZG_TOP_TEST("ens_joint_entry", begin test_ens_joint_entry(); ens_print_cover(); end)
`MZG_TOP_TEST("ens_resync", begin test_ens_resync(); ens_print_cover(); end)
`MZG_TOP_TEST("ens_split", begin test_ens_split(); ens_print_cover(); end)
`MZG_TOP_TEST("ens_wp_mask", begin test_ens_wp_mask(); ens_print_cover(); end)
`MZG_TOP_TEST("ens_overflow", begin test_ens_overflow(); ens_print_cover(); end)
`MZG_TOP_TEST("ens_lane1_crc", begin test_ens_lane1_crc(); ens_print_cover(); end)
`MZG_TOP_TEST("ens_invalid", begin test_ens_invalid(); ens_print_cover(); end)
`MZG_TOP_TEST("ens_reset", begin test_ens_reset(); ens_print_cover(); end)
