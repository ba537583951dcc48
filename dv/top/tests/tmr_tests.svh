localparam int TMR_ORBIT  = 64;
localparam int TMR_DEPTH  = 4;
localparam int TMR_WINDOW = 4;     // model window transfer, setup to PREADY
localparam int TMR_REG_SCRUB  = 0;
localparam int TMR_REG_COUNT  = 1;
localparam int TMR_REG_LAST   = 2;
localparam int TMR_REG_INJECT = 3;
localparam bit [31:0] TMR_IRQ_BITS = 32'h0003_0000;
localparam int TMR_WORDS = 2020;   // image words of one bank
localparam int TMR_PASS  = 2 * TMR_WORDS;

// COVER POINTS OF THE TRIPLICATION
// Set by the tests once the case took place at its planned cycle
bit [11:0] tmr_cover_field;        // field kind k of store e upset and repaired, bit 6e+k
bit [13:0] tmr_cover_state;        // state item i of store e upset and corrected, bit 7e+i
bit        tmr_cover_write_visit;  // shadow write landing in the visit cycle of its word
bit        tmr_cover_inject_visit; // injection landing in the visit cycle of its word
bit        tmr_cover_shared;       // word and state event in one cycle
bit        tmr_cover_double;       // two copies of one bit upset, the wrong value kept
bit        tmr_cover_fire;         // state injection in the cycle a swap fires
bit        tmr_cover_accept;       // state injections next to an accepted swap
bit        tmr_cover_cancel;       // state injections next to an accepted cancel
bit        tmr_cover_count_clear;  // MODEL_SCRUB_COUNT cleared in the cycle an event is counted
bit        tmr_cover_last_read;    // MODEL_SCRUB_LAST sampled in the cycle an event is recorded
bit        tmr_cover_refused;      // every refused injection
bit        tmr_cover_reset;        // reset in mid-pass
bit        tmr_cover_sealed;       // injections into a sealed shadow, a check and a pending swap

cp_tmr_field_kinds: cover property (@(posedge clk) &tmr_cover_field);
cp_tmr_state_items: cover property (@(posedge clk) &tmr_cover_state);
cp_tmr_write_on_visit: cover property (@(posedge clk) tmr_cover_write_visit);
cp_tmr_inject_on_visit: cover property (@(posedge clk) tmr_cover_inject_visit);
cp_tmr_shared_cycle: cover property (@(posedge clk) tmr_cover_shared);
cp_tmr_double_upset: cover property (@(posedge clk) tmr_cover_double);
cp_tmr_inject_at_fire: cover property (@(posedge clk) tmr_cover_fire);
cp_tmr_inject_at_accept: cover property (@(posedge clk) tmr_cover_accept);
cp_tmr_inject_at_cancel: cover property (@(posedge clk) tmr_cover_cancel);
cp_tmr_count_clear_event: cover property (@(posedge clk) tmr_cover_count_clear);
cp_tmr_last_read_event: cover property (@(posedge clk) tmr_cover_last_read);
cp_tmr_refused: cover property (@(posedge clk) tmr_cover_refused);
cp_tmr_reset_mid_pass: cover property (@(posedge clk) tmr_cover_reset);
cp_tmr_sealed_shadow: cover property (@(posedge clk) tmr_cover_sealed);

// SPECIFICATION BOOKKEEPING
// Every correction event the tests cause, placed by the rules of the specification, and the
// clears and reads that act on the count and the record. The scoreboard compares every scrub
// register read with the reference model as well.
int        tmr_event_store[$];
longint    tmr_event_at[$];
bit [18:0] tmr_event_record[$];
bit        tmr_event_word[$];
int        tmr_clear_store[$];     // MODEL_SCRUB_COUNT writes, cycle they landed in
longint    tmr_clear_at[$];
int        tmr_read_store[$];      // MODEL_SCRUB_LAST reads, cycle they sampled in
longint    tmr_read_at[$];
int        tmr_status_store[$];    // STATUS bits 17:16 written 1, cycle the write completed
longint    tmr_status_at[$];

// Scrub pointer of each store: position anchor_position named in cycle anchor_cycle, and from
// there moving one word a cycle or held
longint    tmr_anchor_cycle[REF_ENSEMBLES];
int        tmr_anchor_position[REF_ENSEMBLES];
bit        tmr_anchor_moving[REF_ENSEMBLES];
bit        tmr_anchored[REF_ENSEMBLES];

mzg_ref_bank tmr_model[REF_ENSEMBLES][2];   // contents of bank b of store e as loaded
int        tmr_active[REF_ENSEMBLES];
int        tmr_events_planned;
int        tmr_reads_checked;

function automatic int unsigned tmr_address(int e, int index);
  return ((e == 0) ? A_MODEL_SCRUB : A_MODEL1_SCRUB) + 32'(4 * index);
endfunction

function automatic int unsigned tmr_word_address(int e, int addr);
  return ((e == 0) ? A_MODEL_NODE : A_MODEL1_NODE) + 32'(4 * addr);
endfunction

function automatic bit [31:0] tmr_word_injection(int b, int addr, int bit_index, int copy);
  return {6'h0, 2'(copy), 3'h0, 5'(bit_index), 4'h0, 1'(b), 11'(addr)};
endfunction

function automatic bit [31:0] tmr_state_injection(int code, int bit_index, int copy);
  return {1'b1, 5'h0, 2'(copy), 3'h0, 5'(bit_index), 5'h0, 11'(code)};
endfunction

function automatic int tmr_state_width(int code);
  return (code == 4 || code == 6) ? 12 : 1;
endfunction

// Place of a word in the pass: nodes, working points, then leaves of bank 0, then of bank 1
function automatic int tmr_position_of(int b, int addr);
  return b * TMR_WORDS + ((addr < 32'h400) ? addr : addr - 32'h400 + 996);
endfunction

function automatic bit [11:0] tmr_pointer_of(int position);
  int index;
  index = position % TMR_WORDS;
  return {1'(position / TMR_WORDS), 11'((index < 996) ? index : index - 996 + 32'h400)};
endfunction

function automatic void tmr_forget();
  tmr_event_store.delete();
  tmr_event_at.delete();
  tmr_event_record.delete();
  tmr_event_word.delete();
  tmr_clear_store.delete();
  tmr_clear_at.delete();
  tmr_read_store.delete();
  tmr_read_at.delete();
  tmr_status_store.delete();
  tmr_status_at.delete();
  for (int e = 0; e < REF_ENSEMBLES; e++) tmr_anchored[e] = 0;
endfunction

function automatic void tmr_note_event(int e, longint t, bit [18:0] record, bit word);
  tmr_event_store.push_back(e);
  tmr_event_at.push_back(t);
  tmr_event_record.push_back(record);
  tmr_event_word.push_back(word);
  tmr_events_planned++;
endfunction

function automatic bit [18:0] tmr_word_record(int b, int addr, bit [2:0] copies);
  return {copies, 4'h0, 1'(b), 11'(addr)};
endfunction

function automatic bit [18:0] tmr_state_record(int code, bit [2:0] copies);
  return {copies, 3'h0, 1'b1, 1'b0, 11'(code)};
endfunction

// MODEL_SCRUB_COUNT held in cycle s: an event of cycle t counts at the end of t+2, and a clear
// landing in cycle w keeps the events counted at the end of w
function automatic bit [31:0] tmr_spec_count(int e, longint s);
  longint from;
  int     count;
  from = -1;
  foreach (tmr_clear_at[i]) if (tmr_clear_store[i] == e && tmr_clear_at[i] < s && tmr_clear_at[i] > from) from = tmr_clear_at[i];
  count = 0;
  foreach (tmr_event_at[i])
    if (tmr_event_store[i] == e && tmr_event_at[i] + 2 >= from && tmr_event_at[i] + 2 < s) count++;
  return (count > 65535) ? 32'hFFFF : 32'(count);
endfunction

// MODEL_SCRUB_LAST held in cycle s: the latest event recorded, the word of a shared cycle, and
// bits 30 and 31 for one and for more events recorded since the read that sampled last
function automatic bit [31:0] tmr_spec_last(int e, longint s);
  longint    from;
  longint    latest;
  bit        latest_word;
  bit [18:0] record;
  int        seen;
  from = -1;
  foreach (tmr_read_at[i]) if (tmr_read_store[i] == e && tmr_read_at[i] < s && tmr_read_at[i] > from) from = tmr_read_at[i];
  latest = -1;
  latest_word = 0;
  record = '0;
  seen = 0;
  foreach (tmr_event_at[i]) begin
    if (tmr_event_store[i] != e || tmr_event_at[i] + 2 >= s) continue;
    if (tmr_event_at[i] + 2 >= from) seen++;
    if (tmr_event_at[i] > latest || (tmr_event_at[i] == latest && tmr_event_word[i] && !latest_word)) begin
      latest = tmr_event_at[i];
      latest_word = tmr_event_word[i];
      record = tmr_event_record[i];
    end
  end
  return {seen >= 2, seen >= 1, 11'h0, record};
endfunction

// STATUS bit 16+e in a read set up in cycle s: set at the end of t+3, and an event that sets
// it in the cycle a write of 1 completes wins
function automatic bit tmr_spec_status(int e, longint s);
  longint from;
  from = -1;
  foreach (tmr_status_at[i]) if (tmr_status_store[i] == e && tmr_status_at[i] < s && tmr_status_at[i] > from) from = tmr_status_at[i];
  foreach (tmr_event_at[i])
    if (tmr_event_store[i] == e && tmr_event_at[i] + 3 >= from && tmr_event_at[i] + 3 < s) return 1;
  return 0;
endfunction

// Position the pointer names in cycle t, from the anchor
function automatic int tmr_position_at(int e, longint t);
  if (!tmr_anchor_moving[e]) return tmr_anchor_position[e];
  return int'((longint'(tmr_anchor_position[e]) + t - tmr_anchor_cycle[e]) % TMR_PASS);
endfunction

// First visit of word addr of bank b in cycle from or later: the word named in cycle t is
// visited in t+2. -1 while the scrubber is stopped.
function automatic longint tmr_spec_visit(int e, int b, int addr, longint from);
  longint named;
  longint visit;
  if (!tmr_anchor_moving[e]) return -1;
  named = tmr_anchor_cycle[e] +
          longint'((tmr_position_of(b, addr) - tmr_anchor_position[e] + TMR_PASS) % TMR_PASS);
  visit = named + 2;
  while (visit < from) visit += TMR_PASS;
  return visit;
endfunction

// The visit as the specification places it, checked against the model's helper
function automatic longint tmr_visit(int e, int b, int addr, longint from);
  longint spec_visit;
  longint model_visit;
  spec_visit = tmr_spec_visit(e, b, addr, from);
  model_visit = predictor.scrub_visit_at(e, b, addr, from);
  check(spec_visit == model_visit,
        $sformatf("store %0d bank %0d word %03h: visit in cycle %0d by the specification, %0d by the model", e, b,
                  addr, spec_visit, model_visit));
  return spec_visit;
endfunction

// Nearest word of bank b whose visit comes at least lead cycles from now
function automatic int tmr_word_ahead(int e, int b, int lead);
  int position;
  position = tmr_position_at(e, predictor.cycle + longint'(lead));
  if (position / TMR_WORDS != b) position = b * TMR_WORDS;
  return int'(tmr_pointer_of(position) & 12'h7FF);
endfunction

// Word visited lead cycles from now, in whichever bank, as {bank, address}
function automatic int tmr_any_word_ahead(int e, int lead);
  return int'(tmr_pointer_of(tmr_position_at(e, predictor.cycle + longint'(lead))));
endfunction

// A MODEL_SCRUB read that completed in cycle done. The first read after a reset or in a test
// sets the anchor, and every later one must agree with it.
function automatic void tmr_check_pointer(int e, longint done, bit [31:0] value, string what);
  longint sample;
  int     position;
  sample = done - 2;
  position = tmr_position_of(int'(value[27]), int'(value[26:16]));
  if (!tmr_anchored[e]) begin
    tmr_anchored[e] = 1;
    tmr_anchor_cycle[e] = sample;
    tmr_anchor_position[e] = position;
    tmr_anchor_moving[e] = value[0];
    return;
  end
  check(value[0] == tmr_anchor_moving[e] && position == tmr_position_at(e, sample),
        $sformatf("%s: MODEL%0sSCRUB %08h in cycle %0d, the pass gives pointer %03h enable %0b", what,
                  (e == 0) ? "_" : "1_", value, done, tmr_pointer_of(tmr_position_at(e, sample)),
                  tmr_anchor_moving[e]));
endfunction

function automatic void tmr_check_read(int e, int index, longint done, bit [31:0] value, string what);
  bit [31:0] expected;
  longint    sample;
  sample = done - 2;
  tmr_reads_checked++;
  case (index)
    TMR_REG_SCRUB: tmr_check_pointer(e, done, value, what);
    TMR_REG_COUNT: begin
      expected = tmr_spec_count(e, sample);
      check(value == expected, $sformatf("%s: store %0d MODEL_SCRUB_COUNT %0d in cycle %0d, expected %0d", what, e,
                                         value, done, expected));
    end
    default: begin
      expected = tmr_spec_last(e, sample);
      check(value == expected, $sformatf("%s: store %0d MODEL_SCRUB_LAST %08h in cycle %0d, expected %08h", what, e,
                                         value, done, expected));
      tmr_read_store.push_back(e);
      tmr_read_at.push_back(sample);
    end
  endcase
endfunction

// ACCESSES
// Scrub register read set up in cycle at, or at once for 0
task automatic tmr_read(int e, int index, longint at, output bit [31:0] value, input string what);
  bit     err;
  longint done;
  if (at == 0) begin
    wait_for_step();
    at = predictor.cycle + 1;
  end
  mon_access_at(at, 0, tmr_address(e, index), 32'h0, value, err, done);
  check(!err && done == at + TMR_WINDOW,
        $sformatf("%s: scrub register read set up in cycle %0d completed in %0d, err %0b", what, at, done, err));
  tmr_check_read(e, index, done, value, what);
endtask

// Window write landing in cycle landing (0: at once), the cycle before it completes
task automatic tmr_write_at(int unsigned addr, bit [31:0] data, longint landing, output longint landed,
                            input string what);
  bit [31:0] rdata;
  bit        err;
  longint    done;
  if (landing == 0) begin
    wait_for_step();
    landing = predictor.cycle + 1 + TMR_WINDOW - 1;
  end
  mon_access_at(landing - TMR_WINDOW + 1, 1, addr, data, rdata, err, done);
  landed = done - 1;
  check(!err && landed == landing,
        $sformatf("%s: write %04h <= %08h landed in cycle %0d, planned %0d, err %0b", what, addr, data, landed,
                  landing, err));
endtask

// One copy of one bit of an image word upset. Its copies must agree before, so the event comes
// at the first visit after the landing cycle: a visit in the landing cycle finds them equal.
task automatic tmr_upset_word(int e, int b, int addr, int bit_index, int copy, longint landing, output longint visit,
                              input string what);
  longint landed;
  tmr_write_at(tmr_address(e, TMR_REG_INJECT), tmr_word_injection(b, addr, bit_index, copy), landing, landed, what);
  wait_for_step();
  visit = tmr_visit(e, b, addr, landed + 1);
  tmr_note_event(e, visit, tmr_word_record(b, addr, 3'(1 << copy)), 1);
endtask

// One copy of one state bit upset, found and corrected in the cycle after it lands
task automatic tmr_upset_state(int e, int code, int bit_index, int copy, longint landing, output longint landed,
                               input string what);
  tmr_write_at(tmr_address(e, TMR_REG_INJECT), tmr_state_injection(code, bit_index, copy), landing, landed, what);
  tmr_note_event(e, landed + 1, tmr_state_record(code, 3'(1 << copy)), 0);
endtask

// MODEL_SCRUB write: the enable of every copy from the cycle after it lands
task automatic tmr_enable_write(int e, bit value, longint landing);
  longint landed;
  int     position;
  tmr_write_at(tmr_address(e, TMR_REG_SCRUB), {31'h0, value}, landing, landed, "scrub enable written");
  position = tmr_position_at(e, landed + 1);
  tmr_anchor_cycle[e] = landed + 1;
  tmr_anchor_position[e] = position;
  tmr_anchor_moving[e] = value;
endtask

task automatic tmr_count_clear(int e, longint landing, output longint landed);
  tmr_write_at(tmr_address(e, TMR_REG_COUNT), 32'h0, landing, landed, "MODEL_SCRUB_COUNT cleared");
  tmr_clear_store.push_back(e);
  tmr_clear_at.push_back(landed);
endtask

// STATUS read set up in cycle at; the register file returns the value of the setup cycle
task automatic tmr_status_at_cycle(longint at, output bit [31:0] value);
  bit     err;
  longint done;
  mon_access_at(at, 0, A_STATUS, 32'h0, value, err, done);
  check(!err && done == at + 1, $sformatf("STATUS read set up in cycle %0d completed in %0d", at, done));
endtask

// STATUS bits 17:16 against the bookkeeping, then cleared
task automatic tmr_status_clear(string what);
  bit [31:0] value;
  longint    at;
  wait_for_step();
  at = predictor.cycle + 1;
  tmr_status_at_cycle(at, value);
  for (int e = 0; e < REF_ENSEMBLES; e++)
    check(value[ST_SCRUB + e] == tmr_spec_status(e, at),
          $sformatf("%s: STATUS bit %0d is %0b in a read set up in cycle %0d, expected %0b", what, ST_SCRUB + e,
                    value[ST_SCRUB + e], at, tmr_spec_status(e, at)));
  tmr_status_write(TMR_IRQ_BITS);
endtask

// Transfers back to back, with the cycle each completed in
task automatic tmr_chain(bit write[$], int unsigned addr[$], bit [31:0] data[$], output longint done[$],
                         output bit [31:0] rdata[$], output bit err[$]);
  int access[$];
  track_transfers = 1;
  transfer_done.delete();
  host.chain(write, addr, data, access, rdata, err);
  track_transfers = 0;
  done = transfer_done;
  check(done.size() == addr.size(), $sformatf("%0d of %0d chained transfers seen", done.size(), addr.size()));
endtask

// The same, the first transfer set up in cycle at
task automatic tmr_chain_at(longint at, bit write[$], int unsigned addr[$], bit [31:0] data[$], output longint done[$],
                            output bit [31:0] rdata[$], output bit err[$]);
  do @(negedge clk); while (predictor.cycle < at - 1);
  check(predictor.cycle == at - 1, $sformatf("chain planned for cycle %0d, now %0d", at, predictor.cycle + 1));
  tmr_chain(write, addr, data, done, rdata, err);
endtask

// STATUS bits written 1, noted for the bookkeeping of bits 17:16
task automatic tmr_status_write(bit [31:0] bits);
  track_transfers = 1;
  transfer_done.delete();
  apb_write(A_STATUS, bits);
  track_transfers = 0;
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    if (!bits[ST_SCRUB + e]) continue;
    tmr_status_store.push_back(e);
    tmr_status_at.push_back(transfer_done[transfer_done.size() - 1]);
  end
endtask

// MODELS
// Node words stay zero, so a seeded candidate goes right at every node (its seed ET is above
// 0) and reaches leaf 31 of every tree. Leaf 31, the class bits of the roots and the working
// points are all that is written. Tree 0 carries most of score 0, so a threshold of 0x8000 at
// its root takes 600 off every candidate and fails working point 2.
function automatic void tmr_sparse_model(mzg_ref_bank bank, int e, bit negative);
  int sums[2];
  sums[0] = 0;
  sums[1] = 0;
  for (int i = 0; i < REF_NODES; i++) bank.node[i] = '0;
  for (int i = 0; i < REF_LEAVES; i++) bank.leaf[i] = '0;
  for (int t = 0; t < REF_TREES; t++) begin
    int value;
    bit class_bit;
    class_bit = (t % 4) == 1;
    value = (t == 0) ? 600 : 20 + t + 3 * e;
    bank.node[t * 31] = {class_bit, 20'h0};
    bank.leaf[t * 32 + 31] = 12'(negative ? -value : value);
    sums[class_bit] += value;
  end
  bank.wp[0] = {1'b0, 17'(0)};
  bank.wp[1] = {1'b1, 17'(0)};
  bank.wp[2] = {1'b0, 17'(sums[0] - 300)};
  bank.wp[3] = {1'b1, 17'(sums[1] - 50)};
endfunction

// Writes the words in which the shadow of store e differs from bank, back to back
task automatic tmr_fill_shadow(int e, mzg_ref_bank bank);
  mzg_ref_bank shadow;
  int unsigned addr[$];
  bit [31:0]   data[$];
  wait_for_step();
  shadow = predictor.stores[e].shadow(predictor.cycle);
  for (int i = 0; i < REF_NODES; i++)
    if (shadow.node[i] != bank.node[i]) begin
      addr.push_back(tmr_word_address(e, i));
      data.push_back(32'(bank.node[i]));
    end
  for (int k = 0; k < REF_WPS; k++)
    if (shadow.wp[k] != bank.wp[k]) begin
      addr.push_back(tmr_word_address(e, 32'h3E0 + k));
      data.push_back(32'(bank.wp[k]));
    end
  for (int i = 0; i < REF_LEAVES; i++)
    if (shadow.leaf[i] != bank.leaf[i]) begin
      addr.push_back(tmr_word_address(e, 32'h400 + i));
      data.push_back(32'(bank.leaf[i]));
    end
  while (addr.size() > 0) begin
    int unsigned part_addr[$];
    bit [31:0]   part_data[$];
    while (addr.size() > 0 && part_addr.size() < 64) begin
      part_addr.push_back(addr.pop_front());
      part_data.push_back(data.pop_front());
    end
    host.write_chain(part_addr, part_data);
  end
endtask

// Checks and seals the shadows of the named stores, the checks running side by side
task automatic tmr_seal(bit [1:0] named);
  bit [31:0] status;
  int        polls;
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    if (!named[e]) continue;
    apb_write(store_status_addr(e) + 4, tmr_model[e][1 - tmr_active[e]].crc32());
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
    check(!status[3] && status[4] && status[2], $sformatf("store %0d: check of the shadow passed, status %08h", e, status));
    apb_expect(store_status_addr(e) + 12, tmr_model[e][1 - tmr_active[e]].crc32(), 32'hFFFF_FFFF,
               $sformatf("store %0d: computed CRC", e));
  end
endtask

// Both stores loaded (random models, or the sparse ones) and swapped in jointly in traffic,
// the datapath set so that working point 2 of each ensemble fills its list. Bank 0 of each
// store keeps the sparse model with negative leaves for a later load.
task automatic tmr_bring_up(bit full);
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    for (int b = 0; b < 2; b++) tmr_model[e][b] = new();
    if (full) random_ensemble_model(test_rng, tmr_model[e][1]);
    else tmr_sparse_model(tmr_model[e][1], e, 0);
    tmr_sparse_model(tmr_model[e][0], e, 1);
    tmr_active[e] = 0;
  end
  tmr_forget();
  tmr_events_planned = 0;
  tmr_reads_checked = 0;
  apb_write(A_WP_SEL, 32'd2);
  apb_write(A_WP_MASK1, 32'h4);
  apb_write(A_OBJ_SPLIT, 32'd6);
  configure(TMR_ORBIT, TMR_DEPTH);
  random_skews(TMR_DEPTH);
  sources.orbit_len = TMR_ORBIT;
  tmr_fill_shadow(0, tmr_model[0][1]);
  tmr_fill_shadow(1, tmr_model[1][1]);
  tmr_seal(2'b11);
  start_traffic(40);
  wait_for_step();
  while (!predictor.running) @(predictor_stepped);
  apb_write(A_MODEL_SWAP, swap_word(2'b11, (predictor.crossing + 3) % TMR_ORBIT));
  wait_cycles(9 * TMR_ORBIT);
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    bit [31:0] value;
    tmr_active[e] = 1;
    expect_store(e, 32'h3, 32'h0000_0047, "bank 1 active and valid after the joint swap");
    tmr_read(e, TMR_REG_SCRUB, 0, value, "pointer after the bring-up");
    check(value[0], $sformatf("store %0d scrubs from reset", e));
  end
  apb_write(A_STATUS, 32'h2100);
endtask

// Frames of crossings classified by bank b of store e that the clean bank would classify
// otherwise, over the given cycles
task automatic tmr_count_changed(int e, int b, mzg_ref_bank clean, int cycles, output int changed, output int seen);
  bit done[longint];
  changed = 0;
  seen = 0;
  repeat (cycles / 9) begin
    wait_cycles(9);
    wait_for_step();
    foreach (predictor.outputs[i]) begin
      mzg_ref_out      o;
      mzg_ref_crossing x;
      bit              differs;
      o = predictor.outputs[i];
      if (done.exists(o.abs_crossing) || o.detail.bank_index[e] != b || o.detail.candidates() == 0) continue;
      done[o.abs_crossing] = 1;
      seen++;
      x = new();
      x.copy_input_from(o.detail);
      x.compute(o.regs, (e == 0) ? clean : predictor.stores[0].banks[o.detail.bank_index[0]],
                (e == 1) ? clean : predictor.stores[1].banks[o.detail.bank_index[1]]);
      differs = 0;
      for (int lane = 0; lane < 2; lane++)
        for (int j = 0; j < 8; j++) if (x.out[lane][j] != o.words[lane][j]) differs = 1;
      if (differs) changed++;
    end
  end
endtask

task automatic tmr_end(string name, int voted_changes);
  check(predictor.voted_changes == voted_changes,
        $sformatf("%0d voted words changed by injections, expected %0d", predictor.voted_changes, voted_changes));
  $display("%s: %0d correction events planned, %0d scrub register reads checked against the specification", name,
           tmr_events_planned, tmr_reads_checked);
  ens_end_checks();
endtask

// Reads around an event of store e in cycle t, in one of four patterns: the count in the cycle
// before it counts, the record in the first cycle it holds the event, the record sampled in
// the cycle the event is recorded, and the count cleared in the cycle the event is counted
task automatic tmr_reads_around(int e, longint t, int pattern, string what);
  bit [31:0] value;
  longint    landed;
  case (pattern)
    0: begin
      tmr_read(e, TMR_REG_COUNT, t, value, {what, ", count read before it counts"});
      tmr_read(e, TMR_REG_LAST, 0, value, {what, ", record after it"});
    end
    1: begin
      tmr_read(e, TMR_REG_LAST, t + 1, value, {what, ", record read in the first cycle that holds it"});
      tmr_read(e, TMR_REG_COUNT, 0, value, {what, ", count after it"});
    end
    2: begin
      tmr_read(e, TMR_REG_LAST, t, value, {what, ", record read in the cycle it is recorded"});
      tmr_read(e, TMR_REG_LAST, 0, value, {what, ", recorded after the clear of bits 31:30"});
      tmr_read(e, TMR_REG_COUNT, 0, value, {what, ", count after it"});
      tmr_cover_last_read = 1;
    end
    default: begin
      tmr_count_clear(e, t + 2, landed);
      tmr_read(e, TMR_REG_COUNT, 0, value, {what, ", counted after the clear in its own cycle"});
      tmr_read(e, TMR_REG_LAST, 0, value, {what, ", record after it"});
      tmr_cover_count_clear = 1;
    end
  endcase
endtask

// ONE UPSET IN EACH FIELD KIND
// Twelve injections into bank 1, the active bank of both stores, all made while the pointer
// is in bank 0 and visited in address order in the next half pass
task automatic test_tmr_field(bit full);
  string     kinds[6] = '{"threshold", "feature index", "class bit", "working point", "score select", "leaf"};
  int        store[12];
  int        kind[12];
  int        addr[12];
  int        bit_index[12];
  longint    visit[12];
  bit [31:0] value;
  longint    landed;
  int        position;
  tmr_bring_up(full);
  apb_write(A_IRQ_ENABLE, TMR_IRQ_BITS);
  apb_expect(A_IRQ_ENABLE, TMR_IRQ_BITS, 32'hFFFF_FFFF, "IRQ_ENABLE holds bits 17:16");
  apb_expect(A_STATUS, 32'h0, TMR_IRQ_BITS, "no correction after the loads");
  check(irq === 1'b0, "no interrupt before the first correction");
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    tmr_read(e, TMR_REG_COUNT, 0, value, "no correction after the loads");
    tmr_read(e, TMR_REG_LAST, 0, value, "no correction after the loads");
  end

  // the plan, in the order of the visits
  for (int j = 0; j < 12; j++) begin
    store[j] = j % 2;
    case (j / 2)
      0: begin kind[j] = 0; addr[j] = 64 + 96 * store[j] + int'(test_rng.below(30)); bit_index[j] = int'(test_rng.below(16)); end
      1: begin kind[j] = 1; addr[j] = 256 + 96 * store[j] + int'(test_rng.below(30)); bit_index[j] = 16 + int'(test_rng.below(4)); end
      2: begin kind[j] = 2; addr[j] = 31 * (15 + 3 * store[j]); bit_index[j] = 20; end
      3: begin kind[j] = 3; addr[j] = 32'h3E0 + store[j]; bit_index[j] = int'(test_rng.below(17)); end
      4: begin kind[j] = 4; addr[j] = 32'h3E2 + store[j]; bit_index[j] = 17; end
      default: begin kind[j] = 5; addr[j] = 32'h480 + 256 * store[j] + int'(test_rng.below(64)); bit_index[j] = int'(test_rng.below(12)); end
    endcase
  end

  // wait for the pointer to enter bank 0, well ahead of the first word
  wait_for_step();
  position = tmr_position_at(0, predictor.cycle);
  if (position > TMR_WORDS - 200) wait_cycles(TMR_PASS - position + 4);
  for (int j = 0; j < 12; j++)
    tmr_upset_word(store[j], 1, addr[j], bit_index[j], j % 3, 0, visit[j],
                   $sformatf("store %0d %s", store[j], kinds[kind[j]]));
  for (int j = 1; j < 12; j++)
    check(visit[j] > visit[j - 1], $sformatf("visits in the planned order: %0d after %0d", visit[j], visit[j - 1]));
  check(visit[0] > predictor.cycle + 8, "first visit after the injections");

  // STATUS bit 16 read in the cycle before it is set, bit 17 in the first cycle it is set
  tmr_status_at_cycle(visit[0] + 3, value);
  check(value[17:16] == 2'b00, $sformatf("STATUS %08h read set up in the cycle the first event sets bit 16", value));
  tmr_read(0, TMR_REG_LAST, 0, value, "threshold of store 0, record");
  tmr_read(0, TMR_REG_COUNT, 0, value, "threshold of store 0, count");
  wait_cycles(4);
  check(irq === 1'b1, "interrupt from STATUS bit 16");
  tmr_status_at_cycle(visit[1] + 4, value);
  check(value[17:16] == 2'b11, $sformatf("STATUS %08h read set up in the first cycle bit 17 is set", value));
  tmr_read(1, TMR_REG_COUNT, 0, value, "threshold of store 1, count");
  tmr_read(1, TMR_REG_LAST, 0, value, "threshold of store 1, record");
  tmr_status_clear("after the thresholds");
  wait_cycles(4);
  check(irq === 1'b0, "interrupt drops with STATUS bits 17:16 cleared");

  for (int j = 2; j < 6; j++) tmr_reads_around(store[j], visit[j], j % 4, $sformatf("store %0d %s", store[j], kinds[kind[j]]));

  // the four working points are visited in four cycles: the count before, then both records
  // with bit 31, each store having two events since its last read
  tmr_read(0, TMR_REG_COUNT, visit[6], value, "working points of store 0, count before");
  tmr_read(1, TMR_REG_LAST, 0, value, "working points of store 1, record");
  check(value[31:30] == 2'b11, "two events since the last read set bit 31");
  tmr_read(0, TMR_REG_LAST, 0, value, "working points of store 0, record");
  tmr_read(0, TMR_REG_COUNT, 0, value, "working points of store 0, count after");
  tmr_read(1, TMR_REG_COUNT, 0, value, "working points of store 1, count after");
  tmr_read(1, TMR_REG_LAST, 0, value, "record with bits 31:30 cleared");

  tmr_reads_around(0, visit[10], 3, "leaf of store 0");
  tmr_reads_around(1, visit[11], 2, "leaf of store 1");
  for (int j = 0; j < 12; j++) tmr_cover_field[6 * store[j] + kind[j]] = 1;

  // each enable on its own
  wait_cycles(8);
  apb_write(A_IRQ_ENABLE, 32'h0001_0000);
  wait_cycles(4);
  check(irq === 1'b1, "interrupt with IRQ_ENABLE bit 16 alone");
  tmr_status_write(32'h0001_0000);
  wait_cycles(4);
  check(irq === 1'b0, "no interrupt from bit 17 with bit 16 enabled alone");
  apb_write(A_IRQ_ENABLE, 32'h0002_0000);
  wait_cycles(4);
  check(irq === 1'b1, "interrupt with IRQ_ENABLE bit 17 alone");
  tmr_status_clear("after the leaves");
  apb_write(A_IRQ_ENABLE, 32'h0);

  // a pass later every copy agrees again, so nothing more is counted
  if (full) begin
    wait_for_step();
    wait_cycles(int'(visit[11] + TMR_PASS + 8 - predictor.cycle));
    for (int e = 0; e < REF_ENSEMBLES; e++) begin
      tmr_read(e, TMR_REG_COUNT, 0, value, "a pass after the upsets");
      tmr_read(e, TMR_REG_SCRUB, 0, value, "a pass after the upsets");
    end
  end
  tmr_end(full ? "tmr_field_upsets" : "tmr_field_short", 0);
endtask

// EVERY STATE BIT
// Each bit of both stores' state is upset in one copy, first with the shadows sealed and no
// swap pending, then the swap items again while a joint swap waits. The scrub enable and the
// pointer come first, and a word upset planned beyond them must still be found at its visit.
task automatic test_tmr_state_upsets();
  int        codes[7] = '{STATE_ENABLE, STATE_POINTER, STATE_ACTIVE, STATE_VALID, STATE_SEALED, STATE_PENDING, STATE_TARGET};
  int        swap_codes[5] = '{STATE_PENDING, STATE_SEALED, STATE_ACTIVE, STATE_VALID, STATE_TARGET};
  bit [31:0] value;
  longint    landed;
  longint    visit[REF_ENSEMBLES];
  int        n;
  int        target;
  int        joint;
  int        word;
  tmr_bring_up(1);
  tmr_fill_shadow(0, tmr_model[0][0]);
  tmr_fill_shadow(1, tmr_model[1][0]);
  tmr_seal(2'b11);

  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    wait_for_step();
    word = tmr_any_word_ahead(e, 1200 + 300 * e);
    tmr_upset_word(e, word >> 11, word & 32'h7FF, 3, e, 0, visit[e], "word planned past the state upsets");
  end

  n = 0;
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    foreach (codes[k]) begin
      for (int b = 0; b < tmr_state_width(codes[k]); b++) begin
        tmr_upset_state(e, codes[k], b, n % 3, 0, landed, $sformatf("store %0d state %0d bit %0d", e, codes[k], b));
        tmr_read(e, TMR_REG_LAST, 0, value, $sformatf("store %0d state %0d bit %0d", e, codes[k], b));
        n++;
      end
      tmr_cover_state[7 * e + codes[k]] = 1;
    end
    tmr_read(e, TMR_REG_COUNT, 0, value, "after every state bit");
    tmr_read(e, TMR_REG_SCRUB, 0, value, "pointer after the enable and pointer upsets");
  end
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    wait_for_step();
    check(visit[e] > predictor.cycle + 4, $sformatf("store %0d: planned word visit still ahead", e));
    tmr_reads_around(e, visit[e], 1, "word visited on time after the state upsets");
  end
  expect_store(0, 32'h7, 32'h0000_0047, "state unchanged by the upsets");
  expect_store(1, 32'h7, 32'h0000_0047, "state unchanged by the upsets");

  // the swap items again with a joint swap pending
  joint = predictor.joint_fires;
  target = (ens_tag_now() + 56) % TMR_ORBIT;
  apb_write(A_MODEL_SWAP, swap_word(2'b11, target));
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    foreach (swap_codes[k]) begin
      for (int b = 0; b < tmr_state_width(swap_codes[k]); b++) begin
        tmr_upset_state(e, swap_codes[k], b, n % 3, 0, landed,
                        $sformatf("store %0d state %0d bit %0d with a swap pending", e, swap_codes[k], b));
        tmr_read(e, TMR_REG_LAST, 0, value, $sformatf("store %0d state %0d bit %0d, swap pending", e, swap_codes[k], b));
        n++;
      end
    end
  end
  wait_for_step();
  check(predictor.stores[0].pending_at(predictor.cycle) && predictor.stores[1].pending_at(predictor.cycle),
        "every upset made while the joint swap waited");
  for (int e = 0; e < REF_ENSEMBLES; e++)
    expect_store(e, {4'h0, 12'(target), 16'h0047}, 32'h0FFF_0047, "joint swap still pending with its target");
  wait_cycles(9 * TMR_ORBIT);
  check(predictor.joint_fires == joint + 1, "the joint swap fired for one crossing in both stores");
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    tmr_active[e] = 0;
    expect_store(e, 32'h2, 32'h0000_0047, "bank 0 active after the swap");
    tmr_read(e, TMR_REG_COUNT, 0, value, "after the swap items");
    tmr_read(e, TMR_REG_SCRUB, 0, value, "pointer at the end");
  end
  apb_expect(A_STATUS, 32'h0003_2100, 32'h0003_2100, "swaps and corrections of both stores flagged");
  check(bank_sensitive > 0 && bank1_sensitive > 0,
        $sformatf("%0d and %0d crossings would differ under the other banks", bank_sensitive, bank1_sensitive));
  tmr_end("tmr_state_upsets", 0);
endtask

// AN UPSET IN A SEALED SHADOW
// Upsets in the sealed shadow, during its check, while the swap waits and in the drain after
// it: none unseals, refuses or fails anything, and the swapped-in bank classifies as loaded.
task automatic test_tmr_sealed_shadow();
  bit [31:0] value;
  bit [31:0] status;
  longint    visit;
  longint    entry;
  int        target;
  int        polls;
  tmr_bring_up(0);
  tmr_fill_shadow(0, tmr_model[0][0]);
  tmr_fill_shadow(1, tmr_model[1][0]);
  tmr_seal(2'b11);

  // the sign bit of the leaf that carries tree 0, in the sealed shadow
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    tmr_upset_word(e, 0, 32'h400 + 31, 11, e, 0, visit, "sealed shadow leaf");
    expect_store(e, 32'h4, 32'h0000_0044, "shadow still sealed after the injection");
  end

  // a check of each, with the root threshold of tree 0 upset while it runs
  for (int e = 0; e < REF_ENSEMBLES; e++) apb_write(store_status_addr(e) + 8, 32'h1);
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    tmr_upset_word(e, 0, 0, 15, 2 - e, 0, visit, "root threshold during the check");
    expect_store(e, 32'h8, 32'h0000_000C, "check still running after the injection");
  end
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    polls = 0;
    do begin
      apb_read(store_status_addr(e), status);
      polls++;
      if (status[3]) wait_cycles(64);
    end while (status[3] && polls < 100);
    check(status[4] && status[2] && !status[5], $sformatf("store %0d: check passes over the upset copies, status %08h", e, status));
    apb_expect(store_status_addr(e) + 12, tmr_model[e][0].crc32(), 32'hFFFF_FFFF, "computed CRC of the voted image");
  end
  apb_expect(A_STATUS, 32'h0, 32'h0000_1080, "no seal failure");

  // The model takes the check result from the block, so the busy bit read above is the one
  // place the injection is shown to land inside the check (2,026 cycles from its start).
  // a working point upset while the joint swap waits, and an upset of the old bank in the drain
  target = (ens_tag_now() + 10) % TMR_ORBIT;
  entry = entry_cycle(target, 20);
  apb_write(A_MODEL_SWAP, swap_word(2'b11, target));
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    tmr_upset_word(e, 0, 32'h3E2, 16, e, 0, visit, "working point while the swap waits");
    expect_store(e, 32'h44, 32'h0000_0044, "pending and sealed after the injection");
  end
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    tmr_upset_word(e, 1, 32'h400 + 32 * 5 + 31, 4, 1, entry + 2 + 7 * e, visit, "old bank in the drain");
    check(entry + 2 + 7 * e < entry + REF_DRAIN, "injection inside the drain");
  end
  wait_for_step();
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    check(entered_bank(entry, e) == 0, $sformatf("store %0d: crossing %0d classified by bank 0", e, target));
    tmr_active[e] = 0;
    expect_store(e, 32'h2, 32'h0000_0047, "bank 0 active, nothing sealed or pending");
  end
  tmr_cover_sealed = 1;

  // every upset is found at its visit
  wait_for_step();
  foreach (tmr_event_at[i]) if (tmr_event_at[i] > visit) visit = tmr_event_at[i];
  wait_cycles(int'(visit - predictor.cycle) + 8);
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    tmr_read(e, TMR_REG_COUNT, 0, value, "every shadow upset counted");
    tmr_read(e, TMR_REG_LAST, 0, value, "last shadow upset recorded");
  end
  tmr_status_write(32'h0003_2100);
  check(bank_sensitive > 0, $sformatf("%0d crossings would differ under the other bank", bank_sensitive));
  tmr_end("tmr_sealed_shadow", 0);
endtask

// TWO UPSETS IN ONE BIT
// The flips go into the sealed shadow with the scrubber stopped, and the bank is then swapped
// in, so every crossing that reads the changed threshold enters the engines after it changed
// and the model predicts each one. While stopped, the state is still corrected, and a word
// upset waits for the scrubber to start again.
task automatic test_tmr_double_upset();
  bit [31:0] value;
  longint    landed;
  longint    visit;
  int        held_word[REF_ENSEMBLES];
  int        target;
  int        changed;
  int        seen;
  tmr_bring_up(0);
  // bank 0 gets the model of bank 1, so the change alone tells the two apart
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    tmr_sparse_model(tmr_model[e][0], e, 0);
    tmr_fill_shadow(e, tmr_model[e][0]);
  end
  tmr_seal(2'b11);

  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    tmr_enable_write(e, 0, 0);
    tmr_read(e, TMR_REG_SCRUB, 0, value, "scrubber stopped");
    wait_cycles(20);
    tmr_read(e, TMR_REG_SCRUB, 0, value, "pointer holds while stopped");
  end
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    tmr_upset_state(e, STATE_TARGET, 5, e, 0, landed, "state corrected while the scrubber is stopped");
    tmr_read(e, TMR_REG_LAST, 0, value, "state corrected while the scrubber is stopped");
    // the word the held pointer names next, whose visit waits for the enable
    held_word[e] = int'(tmr_pointer_of((tmr_position_at(e, predictor.cycle) + 12) % TMR_PASS));
    if (held_word[e] == 0) held_word[e] = 1;
    tmr_write_at(tmr_address(e, TMR_REG_INJECT),
                 tmr_word_injection(held_word[e] >> 11, held_word[e] & 32'h7FF, 0, 2), 0, landed, "word upset while stopped");
  end

  // copies 0 and 1 of threshold bit 15 at the root of tree 0 in the sealed shadow
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    for (int c = 0; c < 2; c++)
      tmr_write_at(tmr_address(e, TMR_REG_INJECT), tmr_word_injection(0, 0, 15, c), 0, landed, "double upset");
    wait_for_step();
    check(predictor.voted_word(e, 0, 0) == 32'h8000, $sformatf("store %0d: voted root threshold %08h in the model", e,
                                                               predictor.voted_word(e, 0, 0)));
    expect_store(e, 32'h4, 32'h0000_0044, "shadow still sealed with the changed threshold");
  end

  // swapped in, the changed threshold changes decisions as the model predicts
  target = (ens_tag_now() + 6) % TMR_ORBIT;
  apb_write(A_MODEL_SWAP, swap_word(2'b11, target));
  wait_cycles(9 * TMR_ORBIT);
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    tmr_active[e] = 0;
    expect_store(e, 32'h2, 32'h0000_0047, "bank 0 active");
  end
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    tmr_count_changed(e, 0, tmr_model[e][0], 9 * 24, changed, seen);
    check(changed > 0, $sformatf("store %0d: %0d of %0d crossings decided otherwise than by the loaded bank", e, changed, seen));
  end
  for (int e = 0; e < REF_ENSEMBLES; e++) tmr_read(e, TMR_REG_COUNT, 0, value, "nothing visited while stopped");

  // started again: the visit keeps the wrong value in all three copies and counts copy 2
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    tmr_enable_write(e, 1, 0);
    wait_for_step();
    tmr_note_event(e, tmr_visit(e, held_word[e] >> 11, held_word[e] & 32'h7FF, predictor.cycle),
                   tmr_word_record(held_word[e] >> 11, held_word[e] & 32'h7FF, 3'b100), 1);
    tmr_note_event(e, tmr_visit(e, 0, 0, predictor.cycle), tmr_word_record(0, 0, 3'b100), 1);
  end
  wait_for_step();
  visit = 0;
  foreach (tmr_event_at[i]) if (tmr_event_at[i] > visit) visit = tmr_event_at[i];
  wait_cycles(int'(visit - predictor.cycle) + 8);
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    tmr_read(e, TMR_REG_COUNT, 0, value, "double upset counted once");
    tmr_read(e, TMR_REG_LAST, 0, value, "double upset recorded, copy 2 against the majority");
    check(predictor.voted_word(e, 0, 0) == 32'h8000, $sformatf("store %0d: wrong threshold kept in the model", e));
  end

  // a pass later nothing more is found, and the bank swapped out reads back the wrong value
  wait_cycles(TMR_PASS + 8);
  for (int e = 0; e < REF_ENSEMBLES; e++) tmr_read(e, TMR_REG_COUNT, 0, value, "a pass after the double upset");
  tmr_seal(2'b11);
  apb_write(A_MODEL_SWAP, swap_word(2'b11, (ens_tag_now() + 6) % TMR_ORBIT));
  wait_cycles(9 * TMR_ORBIT);
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    tmr_active[e] = 1;
    apb_expect(tmr_word_address(e, 0), 32'h0000_8000, 32'hFFFF_FFFF, "the visit kept the wrong threshold");
  end
  tmr_cover_double = 1;
  tmr_status_write(32'h0003_2100);
  tmr_end("tmr_double_upset", 2);
endtask

// WRITES AND INJECTIONS IN THE VISIT CYCLE
// The pointer is read and each access planned so that its store answer lands in the cycle the
// word is visited (or the cycle after, for comparison). The model's own count of events in
// that cycle is checked beside the count the block reports.
task automatic test_tmr_visit_collide();
  bit [31:0] value;
  bit [31:0] data;
  longint    landed;
  longint    visit;
  longint    last_visit;
  int        word;
  tmr_bring_up(0);
  last_visit = 0;
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    // shadow write on the visit of a word with an upset copy: the write wins, nothing counted
    tmr_read(e, TMR_REG_SCRUB, 0, value, "pointer before the planned write");
    word = tmr_word_ahead(e, 0, 80);
    wait_for_step();
    visit = tmr_visit(e, 0, word, predictor.cycle + 40);
    tmr_write_at(tmr_address(e, TMR_REG_INJECT), tmr_word_injection(0, word, 2, 1), 0, landed, "copy upset before the write");
    data = 32'h0000_0155 + 32'(e);
    tmr_write_at(tmr_word_address(e, word), data, visit, landed, "shadow write in the visit cycle");
    wait_for_step();
    check(landed == visit && predictor.scrub_events_at(e, visit) == 0,
          $sformatf("store %0d: write landed in cycle %0d, visit %0d, model counts %0d events there", e, landed, visit,
                    predictor.scrub_events_at(e, visit)));
    apb_expect(tmr_word_address(e, word), data, 32'hFFFF_FFFF, "shadow word holds the write");
    tmr_read(e, TMR_REG_COUNT, 0, value, "nothing counted for the write in the visit cycle");
    tmr_cover_write_visit = 1;

    // the same one cycle after the visit: the visit counts the upset copy first
    word = tmr_word_ahead(e, 0, 80);
    tmr_upset_word(e, 0, word, 1, 0, 0, visit, "copy upset before a write after the visit");
    tmr_write_at(tmr_word_address(e, word), data, visit + 1, landed, "shadow write in the cycle after the visit");
    wait_for_step();
    check(predictor.scrub_events_at(e, visit) == 1, "model counts the visit before the write");
    tmr_read(e, TMR_REG_LAST, 0, value, "upset counted before the write");
    apb_expect(tmr_word_address(e, word), data, 32'hFFFF_FFFF, "shadow word holds the later write");

    // injection on the visit of a word whose copies agree: found a pass later
    word = tmr_word_ahead(e, 1, 80);
    wait_for_step();
    visit = tmr_visit(e, 1, word, predictor.cycle + 40);
    tmr_write_at(tmr_address(e, TMR_REG_INJECT), tmr_word_injection(1, word, 6, 2), visit, landed, "injection in the visit cycle");
    wait_for_step();
    check(predictor.scrub_events_at(e, visit) == 0, "model counts nothing for an injection on the visit of equal copies");
    tmr_note_event(e, visit + TMR_PASS, tmr_word_record(1, word, 3'b100), 1);
    if (visit + TMR_PASS > last_visit) last_visit = visit + TMR_PASS;

    // injection on the visit of a word with an upset copy: counted now, and its own copy a
    // pass later
    word = tmr_word_ahead(e, 1, 80);
    wait_for_step();
    visit = tmr_visit(e, 1, word, predictor.cycle + 40);
    tmr_write_at(tmr_address(e, TMR_REG_INJECT), tmr_word_injection(1, word, 4, 0), 0, landed, "copy upset before the visit");
    tmr_note_event(e, visit, tmr_word_record(1, word, 3'b001), 1);
    tmr_write_at(tmr_address(e, TMR_REG_INJECT), tmr_word_injection(1, word, 5, 2), visit, landed, "second injection in the visit cycle");
    wait_for_step();
    check(predictor.scrub_events_at(e, visit) == 1, "model counts the copy that differed before the visit");
    tmr_note_event(e, visit + TMR_PASS, tmr_word_record(1, word, 3'b100), 1);
    if (visit + TMR_PASS > last_visit) last_visit = visit + TMR_PASS;
    tmr_read(e, TMR_REG_LAST, 0, value, "injection in the visit cycle after an upset, record");
    tmr_read(e, TMR_REG_COUNT, 0, value, "injection in the visit cycle after an upset, count");
    tmr_cover_inject_visit = 1;
  end

  // a pass later the injections made in the visit cycles are found
  wait_for_step();
  wait_cycles(int'(last_visit - predictor.cycle) + 8);
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    tmr_read(e, TMR_REG_COUNT, 0, value, "injections in the visit cycles found a pass later");
    tmr_read(e, TMR_REG_LAST, 0, value, "injections in the visit cycles found a pass later");
  end
  tmr_status_write(32'h0003_0000);
  tmr_end("tmr_visit_collide", 0);
endtask

// STATE INJECTIONS AROUND ACCEPT, FIRE AND CANCEL
// An injection and another APB access cannot take effect in one cycle. The nearest an
// injection lands to a swap or cancel is 4 cycles before its accept (injection first, the
// request chained behind it) and 6 cycles after it (request first). The injection in the fire
// cycle is planned on the entry of the crossing.
task automatic test_tmr_swap_state();
  int          fire_codes[4] = '{STATE_PENDING, STATE_SEALED, STATE_TARGET, STATE_ACTIVE};
  int          near_codes[4] = '{STATE_SEALED, STATE_PENDING, STATE_TARGET, STATE_ACTIVE};
  bit          write[$];
  int unsigned addr[$];
  bit [31:0]   data[$];
  longint      done[$];
  bit [31:0]   rdata[$];
  bit          err[$];
  bit [31:0]   value;
  longint      entry[REF_ENSEMBLES];
  int          target[REF_ENSEMBLES];
  longint      landed;
  tmr_bring_up(0);
  tmr_fill_shadow(0, tmr_model[0][0]);
  tmr_fill_shadow(1, tmr_model[1][0]);

  for (int round = 0; round < 4; round++) begin
    tmr_seal(2'b11);
    for (int e = 0; e < REF_ENSEMBLES; e++) begin
      int pre_code;
      int post_code;
      pre_code = near_codes[(round + e) % 4];
      post_code = near_codes[(round + e + 1) % 4];
      wait_for_step();
      target[e] = (ens_tag_now() + 10 + 3 * e) % TMR_ORBIT;
      write = '{1'b1, 1'b1, 1'b1};
      addr = '{tmr_address(e, TMR_REG_INJECT), A_MODEL_SWAP, tmr_address(e, TMR_REG_INJECT)};
      data = '{tmr_state_injection(pre_code, round % 2, round % 3), swap_word(2'(1 << e), target[e]),
               tmr_state_injection(post_code, round, (round + 1) % 3)};
      if (post_code != STATE_TARGET) data[2] = tmr_state_injection(post_code, 0, (round + 1) % 3);
      if (pre_code != STATE_TARGET) data[0] = tmr_state_injection(pre_code, 0, round % 3);
      tmr_chain(write, addr, data, done, rdata, err);
      check(!err[0] && !err[1] && !err[2], $sformatf("round %0d store %0d: injections and swap taken", round, e));
      check(done[1] - 2 - (done[0] - 1) == 4 && (done[2] - 1) - (done[1] - 2) == 6,
            $sformatf("round %0d store %0d: injections land 4 cycles before and 6 after the accept", round, e));
      tmr_note_event(e, done[0], tmr_state_record(pre_code, 3'(1 << (round % 3))), 0);
      tmr_note_event(e, done[2], tmr_state_record(post_code, 3'(1 << ((round + 1) % 3))), 0);
      entry[e] = entry_cycle(target[e], int'(done[1] - predictor.cycle));
      check(predictor.stores[e].pending_at(predictor.cycle), $sformatf("round %0d store %0d: swap pending", round, e));
    end
    tmr_cover_accept = 1;

    // the fire cycles, ensemble 0 first; each crossing's bank is looked up before its frame leaves
    for (int e = 0; e < REF_ENSEMBLES; e++) begin
      int code;
      code = fire_codes[(round + 2 * e) % 4];
      tmr_upset_state(e, code, (code == STATE_TARGET) ? 11 - round : 0, (round + e) % 3, entry[e], landed,
                      $sformatf("round %0d store %0d: state %0d in the fire cycle", round, e, code));
      wait_for_step();
      while (predictor.cycle < entry[e] + 3) @(predictor_stepped);
      check(entered_bank(entry[e], e) == 1 - tmr_active[e] && entered_bank(entry[e] - 9, e) == tmr_active[e],
            $sformatf("round %0d store %0d: crossing %0d takes bank %0d, the one before bank %0d", round, e, target[e],
                      entered_bank(entry[e], e), entered_bank(entry[e] - 9, e)));
    end
    for (int e = 0; e < REF_ENSEMBLES; e++) begin
      tmr_active[e] = 1 - tmr_active[e];
      expect_store(e, {31'h1, 1'(tmr_active[e])}, 32'h0000_0047, "fired with the upset copy corrected");
      tmr_read(e, TMR_REG_COUNT, 0, value, "three state upsets around the swap");
      tmr_read(e, TMR_REG_LAST, 0, value, "three state upsets around the swap");
    end
    apb_expect(A_STATUS, 32'h2100, 32'h2100, "both swaps flagged");
    apb_write(A_STATUS, 32'h2100);
    tmr_cover_fire = 1;
  end

  // cancels with a state injection chained before and after them, shadows staying sealed
  tmr_seal(2'b11);
  for (int trial = 0; trial < 4; trial++) begin
    int     e;
    int     code;
    longint cancel_entry;
    e = trial % 2;
    code = near_codes[trial];
    wait_for_step();
    target[0] = (ens_tag_now() + 12) % TMR_ORBIT;
    apb_write(A_MODEL_SWAP, swap_word(2'b11, target[0]));
    cancel_entry = entry_cycle(target[0], 0);
    if (trial < 2) begin
      write = '{1'b1, 1'b1};
      addr = '{tmr_address(e, TMR_REG_INJECT), A_MODEL_CANCEL};
      data = '{tmr_state_injection(code, 0, trial % 3), {14'h0, 2'b11, 16'h0}};
    end else begin
      write = '{1'b1, 1'b1};
      addr = '{A_MODEL_CANCEL, tmr_address(e, TMR_REG_INJECT)};
      data = '{{14'h0, 2'b11, 16'h0}, tmr_state_injection(code, (code == STATE_TARGET) ? 7 : 0, trial % 3)};
    end
    tmr_chain(write, addr, data, done, rdata, err);
    check(!err[0] && !err[1], $sformatf("cancel trial %0d: injection and cancel taken", trial));
    if (trial < 2) begin
      check(done[1] - 2 - (done[0] - 1) == 4, $sformatf("cancel trial %0d: injection lands 4 cycles before the accept", trial));
      tmr_note_event(e, done[0], tmr_state_record(code, 3'(1 << (trial % 3))), 0);
    end else begin
      check((done[1] - 1) - (done[0] - 2) == 6, $sformatf("cancel trial %0d: injection lands 6 cycles after the accept", trial));
      tmr_note_event(e, done[1], tmr_state_record(code, 3'(1 << (trial % 3))), 0);
    end
    wait_for_step();
    while (predictor.cycle < cancel_entry + 3) @(predictor_stepped);
    for (int s = 0; s < REF_ENSEMBLES; s++) begin
      check(entered_bank(cancel_entry, s) == tmr_active[s],
            $sformatf("cancel trial %0d store %0d: crossing %0d keeps bank %0d", trial, s, target[0], tmr_active[s]));
      expect_store(s, {29'h0, 1'b1, 1'b1, 1'(tmr_active[s])}, 32'h0000_0047, "cancelled, shadow still sealed");
    end
    tmr_read(e, TMR_REG_LAST, 0, value, "state upset next to a cancel");
  end
  tmr_cover_cancel = 1;
  for (int e = 0; e < REF_ENSEMBLES; e++) tmr_read(e, TMR_REG_COUNT, 0, value, "every state upset counted once");
  apb_expect(A_STATUS, 32'h0, 32'h2100, "no swap fired in the cancel trials");
  tmr_status_write(32'h0003_0000);
  check(bank_sensitive > 0 && bank1_sensitive > 0,
        $sformatf("%0d and %0d crossings would differ under the other banks", bank_sensitive, bank1_sensitive));
  tmr_end("tmr_swap_state", 0);
endtask

// A WORD AND A STATE CORRECTION IN ONE CYCLE
// The state injection lands in the cycle before the word's visit, so the state event falls in
// the visit cycle. The record is read in the first cycle it holds the pair.
task automatic test_tmr_shared_cycle();
  int        codes[4] = '{STATE_TARGET, STATE_POINTER, STATE_SEALED, STATE_ENABLE};
  bit [31:0] value;
  bit [31:0] count_before;
  longint    visit;
  int        word;
  bit          write[$];
  int unsigned addr[$];
  bit [31:0]   data[$];
  longint      done[$];
  bit [31:0]   rdata[$];
  bit          err[$];
  tmr_bring_up(0);
  for (int trial = 0; trial < 4; trial++) begin
    int e;
    int b;
    e = trial % 2;
    b = (trial < 2) ? 1 : 0;
    tmr_read(e, TMR_REG_COUNT, 0, count_before, "count before the shared cycle");
    word = tmr_word_ahead(e, b, 80);
    tmr_upset_word(e, b, word, trial, 0, 0, visit, "word upset for the shared cycle");
    write = '{1'b1, 1'b0};
    addr = '{tmr_address(e, TMR_REG_INJECT), tmr_address(e, TMR_REG_LAST)};
    data = '{tmr_state_injection(codes[trial], (codes[trial] == STATE_POINTER) ? 11 : 0, 2), 32'h0};
    tmr_chain_at(visit - TMR_WINDOW, write, addr, data, done, rdata, err);
    check(!err[0] && !err[1] && done[0] == visit && done[1] == visit + 5,
          $sformatf("trial %0d: state injection landed in cycle %0d, the visit is in %0d", trial, done[0] - 1, visit));
    tmr_note_event(e, visit, tmr_state_record(codes[trial], 3'b100), 0);
    check(predictor.scrub_events_at(e, visit) == 2, $sformatf("trial %0d: model has two events in cycle %0d", trial, visit));
    value = rdata[1];
    tmr_check_read(e, TMR_REG_LAST, done[1], value, "shared cycle, record in the first cycle that holds it");
    check(value[31:30] == 2'b11 && value[12] == 1'b0 && value[18:16] == 3'b001,
          $sformatf("trial %0d: record %08h gives the word, copy 0 and bit 31", trial, value));
    tmr_read(e, TMR_REG_COUNT, 0, value, "shared cycle, count");
    check(value == count_before + 2, $sformatf("trial %0d: count stepped from %0d to %0d", trial, count_before, value));
  end
  tmr_cover_shared = 1;
  tmr_status_write(32'h0003_0000);
  tmr_end("tmr_shared_cycle", 0);
endtask

// RESET IN MID-PASS
task automatic test_tmr_reset_pass();
  bit [31:0] value;
  bit        err;
  longint    landed;
  longint    visit;
  longint    first;
  longint    done;
  int        low_cycles;
  int        word;
  tmr_bring_up(0);
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    tmr_upset_state(e, STATE_TARGET, 2, e, 0, landed, "state upset before the reset");
    word = tmr_any_word_ahead(e, 2000);
    tmr_upset_word(e, word >> 11, word & 32'h7FF, 7, 1, 0, visit, "word upset still ahead at the reset");
    tmr_read(e, TMR_REG_LAST, 0, value, "record before the reset");
  end
  tmr_enable_write(1, 0, 0);
  apb_write(A_IRQ_ENABLE, TMR_IRQ_BITS);
  wait_for_step();
  check(tmr_position_at(0, predictor.cycle) != 0, "reset in mid-pass");
  tmr_cover_reset = 1;

  // Reset, then a MODEL_SCRUB read set up in the first cycle after it. The logic leaves reset
  // on the second rising edge after rst_n rises, so the pointer names word 0 in cycle first+2.
  auto_markers = 0;
  reset_device(4);
  tmr_forget();
  first = predictor.cycle;
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    tmr_anchored[e] = 1;
    tmr_anchor_cycle[e] = first + 2;
    tmr_anchor_position[e] = 0;
    tmr_anchor_moving[e] = 1;
    tmr_active[e] = 0;
  end
  apb_bus.psel    = 1'b1;
  apb_bus.penable = 1'b0;
  apb_bus.pwrite  = 1'b0;
  apb_bus.paddr   = 16'(A_MODEL_SCRUB);
  @(negedge clk);
  apb_bus.penable = 1'b1;
  low_cycles = 0;
  do begin
    @(posedge clk);
    if (apb_bus.pready !== 1'b1) low_cycles++;
  end while (apb_bus.pready !== 1'b1 && low_cycles < 100);
  value = apb_bus.prdata;
  err = apb_bus.pslverr === 1'b1;
  done = first + 1 + longint'(low_cycles);
  @(negedge clk);
  apb_bus.psel = 1'b0;
  apb_bus.penable = 1'b0;
  check(!err, "MODEL_SCRUB read from the first cycle after reset");
  $display("MODEL_SCRUB read set up in the first cycle after reset completed %0d cycles later", done - first);
  tmr_check_read(0, TMR_REG_SCRUB, done, value, "pointer from the first cycle after reset");

  // reset values of both stores
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    tmr_read(e, TMR_REG_SCRUB, 0, value, "scrubber enabled again by the reset");
    tmr_read(e, TMR_REG_COUNT, 0, value, "count after reset");
    tmr_read(e, TMR_REG_LAST, 0, value, "record after reset");
    check(value == 32'h0, "MODEL_SCRUB_LAST reset value");
    expect_store(e, 32'h0, 32'hFFFF_FFFF, "store after reset");
  end
  apb_expect(A_STATUS, 32'h0, 32'hFFFF_FFFF, "STATUS after reset");
  apb_expect(A_IRQ_ENABLE, 32'h0, 32'hFFFF_FFFF, "IRQ_ENABLE after reset");
  apb_expect(A_VERSION, 32'h0001_0004, 32'hFFFF_FFFF, "VERSION of release 1.4");

  // traffic again, and a full pass from the reset with nothing to correct
  configure(TMR_ORBIT, TMR_DEPTH);
  apb_write(A_WP_SEL, 32'd2);
  apb_write(A_WP_MASK1, 32'h4);
  apb_write(A_OBJ_SPLIT, 32'd6);
  markers_from = next_crossing_cycle(0, 10) - 1;
  auto_markers = 1;
  tmr_fill_shadow(0, tmr_model[0][1]);
  tmr_fill_shadow(1, tmr_model[1][1]);
  tmr_seal(2'b11);
  wait_for_step();
  while (!predictor.running) @(predictor_stepped);
  apb_write(A_MODEL_SWAP, swap_word(2'b11, (predictor.crossing + 3) % TMR_ORBIT));
  wait_cycles(9 * TMR_ORBIT);
  for (int e = 0; e < REF_ENSEMBLES; e++) tmr_active[e] = 1;
  wait_for_step();
  if (predictor.cycle < first + TMR_PASS + 8) wait_cycles(int'(first + TMR_PASS + 8 - predictor.cycle));
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    tmr_read(e, TMR_REG_COUNT, 0, value, "a pass from the reset with nothing to correct");
    tmr_read(e, TMR_REG_SCRUB, 0, value, "the pass runs on from the reset");
  end

  // and an upset found at its visit in the new pass
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    wait_for_step();
    word = tmr_any_word_ahead(e, 60);
    tmr_upset_word(e, word >> 11, word & 32'h7FF, 9, 2, 0, visit, "upset after the reset");
    tmr_reads_around(e, visit, 0, "upset after the reset");
  end
  apb_write(A_IRQ_ENABLE, 32'h0);
  tmr_status_write(32'h0003_2000);
  tmr_end("tmr_reset_pass", 0);
endtask

// REFUSED INJECTIONS
task automatic test_tmr_refused();
  bit [31:0] status[REF_ENSEMBLES];
  bit [31:0] value;
  int        refused;
  tmr_bring_up(0);
  tmr_fill_shadow(0, tmr_model[0][0]);
  tmr_fill_shadow(1, tmr_model[1][0]);
  tmr_seal(2'b11);
  apb_write(A_IRQ_ENABLE, TMR_IRQ_BITS);
  for (int e = 0; e < REF_ENSEMBLES; e++) apb_read(store_status_addr(e), status[e]);

  refused = 0;
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    int unsigned inject;
    inject = tmr_address(e, TMR_REG_INJECT);
    apb_write(inject, tmr_word_injection(1, 32'h405, 0, 3), 1);
    apb_write(inject, tmr_state_injection(STATE_SEALED, 0, 3), 1);
    refused += 2;
    for (int b = 0; b < 2; b++) begin
      for (int a = 32'h3E4; a < 32'h400; a++) begin
        apb_write(inject, tmr_word_injection(b, a, 0, a % 3), 1);
        refused++;
      end
      apb_write(inject, tmr_word_injection(b, 1, 20, 0), 1);
      apb_write(inject, tmr_word_injection(b, 31, 21, 1), 1);
      apb_write(inject, tmr_word_injection(b, 32'h3E2, 18, 2), 1);
      apb_write(inject, tmr_word_injection(b, 32'h400 + 77, 12, 0), 1);
      refused += 4;
    end
    apb_write(inject, tmr_state_injection(7, 0, 0), 1);
    refused++;
    for (int code = 0; code < 7; code++) begin
      apb_write(inject, tmr_state_injection(code, tmr_state_width(code), code % 3), 1);
      refused++;
    end
    // the record is read-only and the injection register reads 0
    apb_write(tmr_address(e, TMR_REG_LAST), 32'h0, 1);
    apb_expect(inject, 32'h0, 32'hFFFF_FFFF, "MODEL_INJECT reads 0");
  end
  check(refused == 2 * 74, $sformatf("%0d injections refused", refused));
  tmr_cover_refused = 1;

  // nothing changed: state, the shadow words named, and a whole pass with nothing to correct
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    expect_store(e, status[e], 32'hFFFF_FFFF, "store state after the refusals");
    apb_expect(tmr_word_address(e, 1), 32'(tmr_model[e][0].node[1]), 32'hFFFF_FFFF, "non-root node unchanged");
    apb_expect(tmr_word_address(e, 31), 32'(tmr_model[e][0].node[31]), 32'hFFFF_FFFF, "root node unchanged");
    apb_expect(tmr_word_address(e, 32'h3E2), 32'(tmr_model[e][0].wp[2]), 32'hFFFF_FFFF, "working point unchanged");
    apb_expect(tmr_word_address(e, 32'h400 + 77), 32'(tmr_model[e][0].leaf[77]), 32'hFFFF_FFFF, "leaf unchanged");
  end
  wait_cycles(TMR_PASS + 8);
  for (int e = 0; e < REF_ENSEMBLES; e++) begin
    tmr_read(e, TMR_REG_COUNT, 0, value, "a pass after the refusals");
    tmr_read(e, TMR_REG_LAST, 0, value, "a pass after the refusals");
    tmr_read(e, TMR_REG_SCRUB, 0, value, "a pass after the refusals");
  end
  apb_expect(A_STATUS, 32'h0, TMR_IRQ_BITS, "no correction flagged");
  check(irq === 1'b0, "no interrupt from the refusals");
  apb_write(A_IRQ_ENABLE, 32'h0);
  tmr_end("tmr_refused", 0);
endtask

task automatic tmr_print_cover();
  $display("triplication cover flags: fields %012b, state %014b, write/inject on visit %0b%0b, shared %0b, double %0b, fire/accept/cancel %0b%0b%0b, clear/read in the event cycle %0b%0b, refused %0b, reset %0b, sealed %0b",
           tmr_cover_field, tmr_cover_state, tmr_cover_write_visit, tmr_cover_inject_visit, tmr_cover_shared,
           tmr_cover_double, tmr_cover_fire, tmr_cover_accept, tmr_cover_cancel, tmr_cover_count_clear,
           tmr_cover_last_read, tmr_cover_refused, tmr_cover_reset, tmr_cover_sealed);
endtask

`MZG_TOP_TEST("tmr_field_upsets", begin test_tmr_field(1); tmr_print_cover(); end)
`MZG_TOP_TEST("tmr_field_short", begin test_tmr_field(0); tmr_print_cover(); end)
`MZG_TOP_TEST("tmr_state_upsets", begin test_tmr_state_upsets(); tmr_print_cover(); end)
`MZG_TOP_TEST("tmr_sealed_shadow", begin test_tmr_sealed_shadow(); tmr_print_cover(); end)
`MZG_TOP_TEST("tmr_double_upset", begin test_tmr_double_upset(); tmr_print_cover(); end)
`MZG_TOP_TEST("tmr_visit_collide", begin test_tmr_visit_collide(); tmr_print_cover(); end)
`MZG_TOP_TEST("tmr_swap_state", begin test_tmr_swap_state(); tmr_print_cover(); end)
`MZG_TOP_TEST("tmr_shared_cycle", begin test_tmr_shared_cycle(); tmr_print_cover(); end)
`MZG_TOP_TEST("tmr_reset_pass", begin test_tmr_reset_pass(); tmr_print_cover(); end)
`MZG_TOP_TEST("tmr_refused", begin test_tmr_refused(); tmr_print_cover(); end)
