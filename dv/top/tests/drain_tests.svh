// SHADOW WRITES AT THE END OF THE DRAIN
// The old bank of a swap fired in cycle F stays write-locked for the 17 cycles after F. The
// store decides on a shadow write one cycle before the write takes effect, so the last write
// refused takes effect in F+18 and the first one taken in F+19.
localparam int DRAIN_SPEC       = 17;   // drain cycles of the default configuration
localparam int DRAIN_WP         = 2;    // the working point both lists are filled by
localparam int DRAIN_FIRST_FREE = DRAIN_SPEC + 2;
localparam int DRAIN_WRITES[6]  = '{15, 16, 17, 18, 19, 20};
localparam int DRAIN_READS[4]   = '{16, 17, 18, 19};
localparam bit [17:0] DRAIN_NONE_PASS = {1'b0, 17'h0FFFF};
localparam bit [17:0] DRAIN_ALL_PASS  = {1'b0, 17'h10000};

bit [17:0] drain_loaded_wp[REF_ENSEMBLES][2];   // working point 2 of each bank as loaded
int        drain_refused[REF_ENSEMBLES][$];      // offsets from F of the refused writes
int        drain_taken[REF_ENSEMBLES][$];
int        drain_changed;                        // crossings the written working point decides
int        drain_written_swaps;                  // swaps that brought in a bank changed by a write
bit        drain_written[REF_ENSEMBLES][2];      // bank b of store e changed since its last swap-in

// Value written to working point 2 of bank b of store e: the opposite decision of what it holds
function automatic bit [17:0] drain_other_wp(int e, int b);  /*verilator no_inline_task*/
  if (tmr_model[e][b].wp[DRAIN_WP] != drain_loaded_wp[e][b]) return drain_loaded_wp[e][b];
  return (tmr_model[e][b].leaf[31][11]) ? DRAIN_ALL_PASS : DRAIN_NONE_PASS;
endfunction

// Loads and seals the shadow of store e and fires a swap of that store alone. Returns F.
task automatic drain_fire(int e, output longint fire);  /*verilator no_inline_task*/
  int target;
  tmr_fill_shadow(e, tmr_model[e][1 - tmr_active[e]]);
  tmr_seal(2'(1 << e));
  target = (ens_tag_now() + 6) % TMR_ORBIT;
  fire = entry_cycle(target, 20);
  apb_write(A_MODEL_SWAP, swap_word(2'(1 << e), target));
endtask

// The crossings of bank b of store e, compared with the block by the scoreboard, whose frame
// the other value of working point 2 would change
task automatic drain_count_changed(int e, int b);  /*verilator no_inline_task*/
  mzg_ref_bank other;
  int          changed;
  int          seen;
  other = new();
  other.copy_from(tmr_model[e][b]);
  other.wp[DRAIN_WP] = drain_other_wp(e, b);
  tmr_count_changed(e, b, other, 9 * 8, changed, seen);
  drain_changed += changed;
  if (drain_written[e][b]) begin
    drain_written_swaps++;
    check(changed > 0, $sformatf("store %0d: %0d of %0d crossings of written bank %0d decided by its working point",
                                 e, changed, seen, b));
    drain_written[e][b] = 0;
  end
endtask

// A shadow write of working point 2 taking effect in cycle F+offset
task automatic drain_write_round(int e, int offset);  /*verilator no_inline_task*/
  longint      fire;
  longint      at;
  longint      done;
  int          b;
  int unsigned addr;
  bit [17:0]   old_value;
  bit [17:0]   value;
  bit [31:0]   rdata;
  bit          err;
  bit          expect_err;
  drain_fire(e, fire);
  b = tmr_active[e];
  addr = tmr_word_address(e, WP_ADDRESS + DRAIN_WP);
  old_value = tmr_model[e][b].wp[DRAIN_WP];
  value = drain_other_wp(e, b);
  expect_err = offset < DRAIN_FIRST_FREE;
  at = fire + longint'(offset) - longint'(TMR_WINDOW) + 1;
  tmr_access_at(at, 1, addr, 32'(value), rdata, err, done);
  tmr_active[e] = 1 - b;
  check(done == fire + longint'(offset) + 1,
        $sformatf("store %0d: shadow write planned to take effect in F+%0d (F %0d) completed in %0d", e, offset, fire,
                  done));
  check(predictor.stores[e].active == tmr_active[e], $sformatf("store %0d: swap fired in cycle %0d", e, fire));
  check(err == expect_err,
        $sformatf("store %0d: shadow write taking effect in F+%0d, PSLVERR %0b, expected %0b (locked through F+%0d)",
                  e, offset, err, expect_err, DRAIN_SPEC));
  if (err) begin
    drain_refused[e].push_back(offset);
  end else begin
    drain_taken[e].push_back(offset);
    tmr_model[e][b].wp[DRAIN_WP] = value;
    drain_written[e][b] = 1;
  end
  apb_expect(addr, 32'(err ? old_value : value), 32'hFFFF_FFFF,
             $sformatf("store %0d: working point read back after a write in F+%0d, PSLVERR %0b", e, offset, err));
  check(predictor.stores[e].banks[b].wp[DRAIN_WP] == tmr_model[e][b].wp[DRAIN_WP],
        $sformatf("store %0d: model bank %0d holds working point %05h, the bench %05h", e, b,
                  predictor.stores[e].banks[b].wp[DRAIN_WP], tmr_model[e][b].wp[DRAIN_WP]));
  drain_count_changed(e, tmr_active[e]);
endtask

// A status read of store e sampling cycle F+offset, two cycles before it completes
task automatic drain_status_round(int e, int offset);  /*verilator no_inline_task*/
  longint    fire;
  longint    at;
  longint    done;
  bit [31:0] rdata;
  bit        err;
  bit        locked;
  drain_fire(e, fire);
  at = fire + longint'(offset) - 2;
  tmr_access_at(at, 0, store_status_addr(e), 32'h0, rdata, err, done);
  tmr_active[e] = 1 - tmr_active[e];
  locked = offset <= DRAIN_SPEC;
  check(!err && done == fire + longint'(offset) + 2,
        $sformatf("store %0d: status read sampling F+%0d completed in %0d, F %0d", e, offset, done, fire));
  check((rdata & 32'h0000_00C7) == {24'h0, locked, 1'b0, 3'b000, 1'b0, 1'b1, 1'(tmr_active[e])},
        $sformatf("store %0d: status %08h sampled in F+%0d, expected write-lock %0b, bank %0d active and valid, nothing sealed or pending",
                  e, rdata, offset, locked, tmr_active[e]));
  drain_count_changed(e, tmr_active[e]);
endtask

// Each round fires a swap of one store and writes or reads around the end of its drain. A
// written bank is sealed and swapped in by the next round of its store, so the crossings it
// classifies show which value the block kept.
task automatic test_tmr_drain_edge();
  string refused;
  check(REF_DRAIN == DRAIN_SPEC, $sformatf("configured drain %0d cycles, specified %0d", REF_DRAIN, DRAIN_SPEC));
  tmr_bring_up(0);
  for (int e = 0; e < REF_ENSEMBLES; e++)
    for (int b = 0; b < 2; b++) begin
      drain_loaded_wp[e][b] = tmr_model[e][b].wp[DRAIN_WP];
      drain_written[e][b] = 0;
    end
  drain_changed = 0;
  drain_written_swaps = 0;
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    for (int i = 0; i < $size(DRAIN_WRITES); i++) drain_write_round(e, DRAIN_WRITES[i]);
    for (int i = 0; i < $size(DRAIN_READS); i++) drain_status_round(e, DRAIN_READS[i]);
  end
  apb_write(A_STATUS, 32'h2100);

  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    refused = "";
    for (int i = 0; i < drain_refused[e].size(); i++) refused = {refused, $sformatf(" F+%0d", drain_refused[e][i])};
    $display("store %0d: shadow writes refused when taking effect in%s, %0d taken", e, refused, drain_taken[e].size());
  end
  $display("%0d crossings decided by a written working point, %0d swaps brought in a written bank", drain_changed,
           drain_written_swaps);
  check(drain_written_swaps >= 2 * REF_ENSEMBLES, $sformatf("%0d swaps brought in a written bank", drain_written_swaps));
  tmr_end("tmr_drain_edge", 0);
endtask

`MZG_TOP_TEST("tmr_drain_edge", test_tmr_drain_edge())
