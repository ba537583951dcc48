localparam int CANCEL_ORBIT = 12;
localparam int CANCEL_DEPTH = 4;
localparam int CANCEL_SWAP_LEAD = 40;   // swap accepted this many cycles before the entry

int cancel_active[REF_ENSEMBLES];       // active bank of each store as the trials expect it
bit cancel_sealed[REF_ENSEMBLES];       // shadow sealed, so a cancelled trial leaves it sealed
int cancel_fires;                       // store fires in the trials

// Cycle in which the first crossing entering at least lead cycles from now enters the engines
function automatic longint cancel_entry(int lead, output int target);
  longint p;
  p = predictor.cycle + longint'(lead) - longint'(predictor.align_in_force + 8 + REF_ENTRY);
  while (sources.phase_of(p) != 0) p++;
  target = sources.tag_of(sources.abs_of(p));
  return p + longint'(predictor.align_in_force + 8 + REF_ENTRY);
endfunction

// The bank the model gave the crossing that entered the engines in cycle entry, while its
// frame is still to be sent
function automatic int entered_bank(longint entry, int ens);
  for (int i = 0; i < predictor.outputs.size(); i++)
    if (predictor.entry_of(predictor.outputs[i]) == entry) return predictor.outputs[i].detail.bank_index[ens];
  return -1;
endfunction

// One trial: a swap of the named stores accepted CANCEL_SWAP_LEAD cycles before its entry F,
// and a cancel taking effect offset cycles before F (-1 is the cycle after F). The cancel
// is refused, and the swap fires, only when it is accepted in F. The two earliest cancels
// need their transfer to follow the swap's at once (a chain) or after one idle cycle.
task automatic cancel_trial(bit [1:0] named, int offset, int delay);
  longint entry;
  longint swap_done;
  longint done;
  int     target;
  bit     fire;
  bit [31:0] status;
  string  what;
  entry = cancel_entry(CANCEL_SWAP_LEAD + 2 * delay + 8, target);
  fire = offset < 0;
  swap_done = entry - CANCEL_SWAP_LEAD + 2;
  what = $sformatf("mask %02b, cancel taking effect at F%0s%0d", named, (offset > 0) ? "-" : "+",
                   (offset > 0) ? offset : -offset);

  if (offset > CANCEL_SWAP_LEAD - 8) begin
    bit        write[$];
    int unsigned addr[$];
    bit [31:0] data[$];
    int        access[$];
    bit [31:0] rdata[$];
    bit        err[$];
    @(negedge clk);
    while (predictor.cycle < swap_done - delay - 1) @(negedge clk);
    track_transfers = 1;
    transfer_done.delete();
    if (offset == CANCEL_SWAP_LEAD - 6) begin
      write = '{1'b1, 1'b1};
      addr = '{A_MODEL_SWAP, A_MODEL_CANCEL};
      data = '{swap_word(named, target), {14'h0, named, 16'h0}};
      host.chain(write, addr, data, access, rdata, err);
      check(!err[0] && err[1] == fire, $sformatf("%s: chained swap and cancel PSLVERR %0b and %0b", what, err[0], err[1]));
    end else begin
      apb_write(A_MODEL_SWAP, swap_word(named, target));
      apb_write(A_MODEL_CANCEL, {14'h0, named, 16'h0}, fire);
    end
    track_transfers = 0;
    check(transfer_done.size() == 2, $sformatf("%s: %0d transfers seen", what, transfer_done.size()));
    check(transfer_done[0] == swap_done,
          $sformatf("%s: swap for crossing %0d accepted in F-%0d", what, target, entry - transfer_done[0] + 2));
    done = transfer_done[transfer_done.size() - 1];
  end else begin
    write_done_at(A_MODEL_SWAP, swap_word(named, target), swap_done, delay, 0, done);
    check(done == swap_done, $sformatf("%s: swap for crossing %0d accepted in F-%0d", what, target, entry - done + 2));
    write_done_at(A_MODEL_CANCEL, {14'h0, named, 16'h0}, entry - offset + 1, delay, fire, done);
  end
  check(done == entry - offset + 1, $sformatf("%s: cancel took effect in F%0s%0d", what,
                                              (done - 1 > entry) ? "+" : "-",
                                              (done - 1 > entry) ? done - 1 - entry : entry - done + 1));

  // the model's choice for crossing X, after every access dated up to F+1
  while (predictor.cycle < entry + 2) @(negedge clk);
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    int expected;
    expected = (named[e] && fire) ? 1 - cancel_active[e] : cancel_active[e];
    check(entered_bank(entry, e) == expected,
          $sformatf("%s: model classifies crossing %0d with bank %0d of ensemble %0d, expected %0d", what,
                    target, entered_bank(entry, e), e, expected));
  end

  // the stores and STATUS as the block holds them
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    if (named[e] && fire) begin
      cancel_active[e] = 1 - cancel_active[e];
      cancel_sealed[e] = 0;
      cancel_fires++;
    end
    expect_store(e, {25'h0, 1'b0, 3'h0, cancel_sealed[e], 1'b0, 1'(cancel_active[e])}, 32'h0000_0045, what);
  end
  apb_read(A_STATUS, status);
  check(status[ST_SWAP] == (named[0] && fire) && status[ST_SWAP1] == (named[1] && fire),
        $sformatf("%s: STATUS swap bits %0b and %0b", what, status[ST_SWAP], status[ST_SWAP1]));
  if (fire) apb_write(A_STATUS, 32'(1 << ST_SWAP) | 32'(1 << ST_SWAP1));
endtask

// Trials for every cancel cycle from the first one a transfer reaches after the swap's own
// up to the cycle after the fire
task automatic cancel_series(bit [1:0] named, int first, int last, int delay);
  for (int offset = first; offset >= last; offset--) cancel_trial(named, offset, delay);
endtask

// CANCELS AROUND THE FIRE
// Both shadows are loaded before traffic with the actives left invalid, so a crossing that takes
// the wrong bank of either store changes its frame whenever it has a candidate.
task automatic test_ens_cancel_window();
  mzg_ref_bank model0[2];
  mzg_ref_bank model1;
  int delay;
  int first;
  int last;
  int joint;
  for (int b = 0; b < 2; b++) model0[b] = new();
  model1 = new();
  random_ensemble_model(test_rng, model0[0]);
  complement_model(model0[0], model0[1]);
  random_ensemble_model(test_rng, model1);

  configure(CANCEL_ORBIT, CANCEL_DEPTH);
  sources.orbit_len = CANCEL_ORBIT;
  random_skews(CANCEL_DEPTH);
  load_model(model0[0], 1, 0);
  load_model(model1, 1, 1);
  cancel_active[0] = 0;
  cancel_active[1] = 0;
  cancel_sealed[0] = 1;
  cancel_sealed[1] = 1;
  cancel_fires = 0;
  start_traffic(40);
  while (!predictor.running) @(posedge clk);
  wait_cycles(3 * 9 * CANCEL_ORBIT);
  model_window_delay(delay);
  check(delay == 4, $sformatf("model window answers %0d cycles after the setup", delay));
  // The swap completes two cycles after its accept, and a cancel whose setup follows at once
  // is accepted three cycles later, so the first cancel takes effect six cycles after the
  // swap's accept. The first cancel comes before crossing X leaves the aligner.
  first = CANCEL_SWAP_LEAD - 6;
  last = -1;
  check(first > REF_ENTRY, $sformatf("first cancel at F-%0d, crossing X leaves the aligner at F-%0d", first, REF_ENTRY));

  // both stores by one joint swap, then a joint cancel
  joint = predictor.joint_fires;
  cancel_series(2'b11, first, last, delay);
  check(predictor.joint_fires == joint + 1, $sformatf("%0d joint fires in the model", predictor.joint_fires - joint));

  // one store, with the complement loaded into its shadow
  wait_cycles(REF_DRAIN);
  load_model(model0[1], 1, 0);
  cancel_sealed[0] = 1;
  cancel_series(2'b01, first, last, delay);
  check(cancel_fires == 3, $sformatf("%0d store fires in the trials", cancel_fires));
  check(predictor.stores[0].swaps_fired == 2 && predictor.stores[1].swaps_fired == 1,
        $sformatf("model fired %0d and %0d swaps", predictor.stores[0].swaps_fired, predictor.stores[1].swaps_fired));
  check(bank_sensitive > 0, $sformatf("%0d crossings would differ under the other bank", bank_sensitive));
  ens_end_checks();
endtask

`MZG_TOP_TEST("ens_cancel_window", test_ens_cancel_window())
