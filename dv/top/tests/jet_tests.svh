localparam int JET_ORBIT = 40;
localparam int JET_ORBIT_CYCLES = 9 * JET_ORBIT;
// Loops over the planned crossings run to this variable, not to the constant, so Verilator does
// not unroll them. Each pass copies a whole grid, and forty unrolled copies made one test's C++
// too large to compile in reasonable time.
int jet_crossings = JET_ORBIT;

// COVER POINTS OF THE JET FINDER
// Sticky flags set by the scoreboard and the APB watcher below, so make coverage counts them
bit [2:0] cover_jet_row_mod3;       // a counted jet seeded on a row of each residue modulo three
bit       cover_jet_eta0;
bit       cover_jet_eta23;
bit       cover_jet_phi_wrap;       // a counted jet with E in its window across the phi wrap
bit       cover_jet_thirty;         // 30 seeds in one crossing
bit       cover_jet_overflow;
bit       cover_jet_all_zero;       // seeds, every jet ET zero
bit       cover_jet_saturated;      // a jet ET of 65535
bit       cover_jet_ht_saturated;   // jet HT of 65535 from a larger sum
bit       cover_jet_ht_below_thr;   // a counted jet left out of jet HT by JET_HT_THR
bit       cover_jet_ht_past_seventh;  // a jet ranked below seventh adds to jet HT
bit       cover_jet_tie;            // two sent jets of equal ET
bit       cover_jet_corner;         // the seed at eta 0, phi 0 of a flat grid
bit       cover_jet_lane2_crc;
bit       cover_jet_slot10;         // slot 10 filled by a capture of lane 2
bit       cover_jet_seed_refused;   // a JET_SEED_THR write of 0 refused
bit [8:0] cover_jet_write_phase[3]; // JET_SEED_THR, JET_PU_EN and JET_HT_THR taken at each phase

cp_jet_row_mod3: cover property (@(posedge clk) &cover_jet_row_mod3);
cp_jet_eta0: cover property (@(posedge clk) cover_jet_eta0);
cp_jet_eta23: cover property (@(posedge clk) cover_jet_eta23);
cp_jet_phi_wrap: cover property (@(posedge clk) cover_jet_phi_wrap);
cp_jet_thirty_seeds: cover property (@(posedge clk) cover_jet_thirty);
cp_jet_overflow: cover property (@(posedge clk) cover_jet_overflow);
cp_jet_all_zero: cover property (@(posedge clk) cover_jet_all_zero);
cp_jet_saturated: cover property (@(posedge clk) cover_jet_saturated);
cp_jet_ht_saturated: cover property (@(posedge clk) cover_jet_ht_saturated);
cp_jet_ht_below_thr: cover property (@(posedge clk) cover_jet_ht_below_thr);
cp_jet_ht_past_seventh: cover property (@(posedge clk) cover_jet_ht_past_seventh);
cp_jet_tie: cover property (@(posedge clk) cover_jet_tie);
cp_jet_corner: cover property (@(posedge clk) cover_jet_corner);
cp_jet_lane2_crc: cover property (@(posedge clk) cover_jet_lane2_crc);
cp_jet_slot10: cover property (@(posedge clk) cover_jet_slot10);
cp_jet_seed_refused: cover property (@(posedge clk) cover_jet_seed_refused);
cp_jet_write_every_phase: cover property (@(posedge clk)
  &cover_jet_write_phase[0] && &cover_jet_write_phase[1] && &cover_jet_write_phase[2]);

// lane 2 words as the receiver saw them, by crossing tag, for the worked cases
bit [31:0] jet_seen[int][9];
int        jet_leak_visible;     // crossings whose jets a leak of bad-frame towers would change

// Called by the scoreboard for every compared frame
function automatic void note_jet_cover(mzg_ref_out e);
  mzg_ref_crossing x;
  int sent_values[$];
  x = e.detail;
  for (int j = 0; j < 9; j++) jet_seen[e.tag][j] = seen_words[REF_JET_LANE][j];
  for (int n = 0; n < x.jet_count; n++) begin
    int s;
    int eta;
    int phi;
    int value;
    s = x.jet_rank[n];
    eta = x.jet_seed_eta[s];
    phi = x.jet_seed_phi[s];
    value = x.jet_value[s];
    cover_jet_row_mod3[eta % 3] = 1'b1;
    if (eta == 0) cover_jet_eta0 = 1'b1;
    if (eta == REF_ETA - 1) cover_jet_eta23 = 1'b1;
    for (int dp = -REF_JET_HALF; dp <= REF_JET_HALF; dp++) begin
      if (phi + dp >= 0 && phi + dp < REF_PHI) continue;
      for (int de = -REF_JET_HALF; de <= REF_JET_HALF; de++) if (x.e_at(eta + de, phi + dp) > 0) cover_jet_phi_wrap = 1'b1;
    end
    if (value == 65535) cover_jet_saturated = 1'b1;
    if (value < int'(e.regs.jet_ht_thr)) cover_jet_ht_below_thr = 1'b1;
    if (n >= REF_JETS_SENT && value >= int'(e.regs.jet_ht_thr)) cover_jet_ht_past_seventh = 1'b1;
    if (n < REF_JETS_SENT) begin
      foreach (sent_values[i]) if (sent_values[i] == value) cover_jet_tie = 1'b1;
      sent_values.push_back(value);
    end
    if (eta == 0 && phi == 0 && x.e_at(0, 1) == x.e_at(0, 0) && x.e_at(1, 0) == x.e_at(0, 0)) cover_jet_corner = 1'b1;
  end
  if (x.jet_seeds == REF_JET_SEEDS) cover_jet_thirty = 1'b1;
  if (x.jet_overflow) cover_jet_overflow = 1'b1;
  if (x.jet_seeds > 0 && x.jet_count == 0) cover_jet_all_zero = 1'b1;
  if (x.jet_ht == 65535) begin
    longint sum;
    sum = 0;
    for (int n = 0; n < x.jet_count; n++)
      if (x.jet_value[x.jet_rank[n]] >= int'(e.regs.jet_ht_thr)) sum += x.jet_value[x.jet_rank[n]];
    if (sum > 65535) cover_jet_ht_saturated = 1'b1;
  end
  if (lane2_crc_errors > 0) cover_jet_lane2_crc = 1'b1;

  // towers of a bad frame must not reach a jet
  if (x.bad_frame) begin
    mzg_ref_crossing leak;
    leak = new();
    leak.copy_input_from(x);
    for (int l = 0; l < REF_LANES; l++) if (leak.lane_bad[l]) leak.lane_good[l] = 1'b1;
    leak.compute(e.regs, predictor.stores[0].banks[x.bank_index[0]], predictor.stores[1].banks[x.bank_index[1]]);
    for (int j = 0; j < 8; j++) begin
      if (leak.out[REF_JET_LANE][j] != e.words[REF_JET_LANE][j]) begin
        jet_leak_visible++;
        break;
      end
    end
  end
endfunction

// Jet register writes as the scoreboard takes them, with the phase they completed in
function automatic void note_jet_write(int addr);
  int kind;
  case (addr)
    A_JET_SEED_THR: kind = 0;
    A_JET_PU_EN:    kind = 1;
    A_JET_HT_THR:   kind = 2;
    default:        kind = -1;
  endcase
  if (kind >= 0 && predictor.running) cover_jet_write_phase[kind][predictor.phase] = 1'b1;
endfunction

always @(posedge clk) begin
  if (rst_n && apb_bus.psel && apb_bus.penable && apb_bus.pready && apb_bus.pwrite &&
      apb_bus.paddr == 16'(A_JET_SEED_THR) && apb_bus.pwdata[11:0] == 12'h0 && apb_bus.pslverr)
    cover_jet_seed_refused = 1'b1;
  if (monitor != null && monitor.count[10] == MON_WORDS && !monitor.playback[10]) cover_jet_slot10 = 1'b1;
end

function automatic void jet_print_cover();
  $display("jet cover: rows mod 3 %03b, eta 0 %0b, eta 23 %0b, phi wrap %0b, 30 seeds %0b, overflow %0b, all zero %0b",
           cover_jet_row_mod3, cover_jet_eta0, cover_jet_eta23, cover_jet_phi_wrap, cover_jet_thirty,
           cover_jet_overflow, cover_jet_all_zero);
  $display("jet cover: saturated %0b, HT saturated %0b, below JET_HT_THR %0b, past seventh %0b, tie %0b, corner %0b",
           cover_jet_saturated, cover_jet_ht_saturated, cover_jet_ht_below_thr, cover_jet_ht_past_seventh,
           cover_jet_tie, cover_jet_corner);
  $display("jet cover: lane 2 CRC %0b, slot 10 %0b, seed threshold 0 refused %0b, write phases %09b %09b %09b",
           cover_jet_lane2_crc, cover_jet_slot10, cover_jet_seed_refused, cover_jet_write_phase[0],
           cover_jet_write_phase[1], cover_jet_write_phase[2]);
endfunction

// GRIDS OF RAW ET
// Calibration is at its reset factor of 1.0, so E equals the raw ET below 1023.
// The grid being planned, one crossing at a time
bit [15:0] jet_grid[REF_ETA][REF_PHI];

function automatic void grid_fill(int raw);  /*verilator no_inline_task*/
  for (int eta = 0; eta < REF_ETA; eta++)
    for (int phi = 0; phi < REF_PHI; phi++) jet_grid[eta][phi] = tower(raw, 0, 0, 0);
endfunction

function automatic void grid_put(int eta, int phi, int raw);
  if (eta < 0 || eta >= REF_ETA) return;
  jet_grid[eta][(phi + REF_PHI) % REF_PHI] = tower(raw, 0, 0, 0);
endfunction

// a centre tower with the eight around it, as in the specification's compact jets
function automatic void grid_compact(int eta, int phi, int centre, int ring);  /*verilator no_inline_task*/
  for (int de = -1; de <= 1; de++)
    for (int dp = -1; dp <= 1; dp++) grid_put(eta + de, phi + dp, (de == 0 && dp == 0) ? centre : ring);
endfunction

// a 9 by 9 window whose centre is the largest tower
function automatic void grid_window(int eta, int phi, int centre, int rest);  /*verilator no_inline_task*/
  for (int de = -REF_JET_HALF; de <= REF_JET_HALF; de++)
    for (int dp = -REF_JET_HALF; dp <= REF_JET_HALF; dp++)
      grid_put(eta + de, phi + dp, (de == 0 && dp == 0) ? centre : rest);
endfunction

function automatic void grid_lattice(int raw);
  for (int eta = 0; eta < REF_ETA; eta += 5)
    for (int phi = 0; phi < 30; phi += 5) grid_put(eta, phi, raw);
endfunction

// EXPECTED JETS OF THE WORKED CASES
function automatic int rows_in(int first, int last);
  int n;
  n = 0;
  for (int r = first; r <= last; r++) if (r >= 0 && r < REF_ETA) n++;
  return n;
endfunction

// Jet ET of one seed tower of E top on a grid of flat E k, nothing else within seven towers.
// Rows outside the grid hold no pileup, so a seed near eta 0 or 23 keeps part of its own.
function automatic int flat_jet(int eta, int top, int k, bit pu_en);
  longint window_rows;
  longint raw;
  longint strip[4];
  longint pileup;
  longint largest;
  window_rows = rows_in(eta - 4, eta + 4);
  raw = top + k * (9 * window_rows - 1);
  strip[0] = 9 * k * rows_in(eta + 5, eta + 7);
  strip[1] = 9 * k * rows_in(eta - 7, eta - 5);
  strip[2] = 3 * k * window_rows;
  strip[3] = 3 * k * window_rows;
  pileup = 0;
  largest = 0;
  foreach (strip[i]) begin
    pileup += strip[i];
    if (strip[i] > largest) largest = strip[i];
  end
  pileup -= largest;
  if (pu_en) raw = (raw > pileup) ? raw - pileup : 0;
  return (raw > 65535) ? 65535 : int'(raw);
endfunction

// The jets of one crossing as a list of seeds and jet ETs
int jet_case_eta[$];
int jet_case_phi[$];
int jet_case_value[$];

function automatic void case_clear();
  jet_case_eta.delete();
  jet_case_phi.delete();
  jet_case_value.delete();
endfunction

function automatic void case_add(int eta, int phi, int value);
  jet_case_eta.push_back(eta);
  jet_case_phi.push_back((phi + REF_PHI) % REF_PHI);
  jet_case_value.push_back(value);
endfunction

// Lane 2 words 0 to 7 of the listed jets, ranked and summed by the List rules
function automatic void case_words(bit pu_en, int ht_thr, output bit [31:0] words[8]);
  int order[$];
  int count;
  longint ht;
  foreach (jet_case_value[i]) if (jet_case_value[i] > 0) order.push_back(i);
  for (int a = 1; a < order.size(); a++) begin
    for (int b = a; b > 0; b--) begin
      int x;
      int y;
      bit swap;
      x = order[b];
      y = order[b - 1];
      swap = jet_case_value[x] > jet_case_value[y] ||
             (jet_case_value[x] == jet_case_value[y] &&
              jet_case_eta[x] * REF_PHI + jet_case_phi[x] < jet_case_eta[y] * REF_PHI + jet_case_phi[y]);
      if (!swap) break;
      order[b] = y;
      order[b - 1] = x;
    end
  end
  count = order.size();
  ht = 0;
  foreach (order[n]) if (jet_case_value[order[n]] >= ht_thr) ht += jet_case_value[order[n]];
  if (ht > 65535) ht = 65535;
  for (int n = 0; n < REF_JETS_SENT; n++) begin
    words[n] = '0;
    if (n < count)
      words[n] = {1'b1, 5'h0, 5'(jet_case_phi[order[n]]), 5'(jet_case_eta[order[n]]), 16'(jet_case_value[order[n]])};
  end
  words[7] = {9'h0, pu_en, count > REF_JETS_SENT, 5'(count), 16'(ht)};
endfunction

// Lane 2 of crossing tag as the receiver saw it against the listed jets
function automatic void expect_case(int tag, bit pu_en, int ht_thr, string what);
  bit [31:0] words[8];
  bit ok;
  case_words(pu_en, ht_thr, words);
  if (!jet_seen.exists(tag)) begin
    fail($sformatf("%s: no compared frame of crossing %0d", what, tag), 1);
    return;
  end
  ok = 1;
  for (int j = 0; j < 8; j++) if (jet_seen[tag][j] != words[j]) ok = 0;
  check(ok, $sformatf("%s: lane 2 of crossing %0d against the worked case", what, tag));
  if (!ok)
    for (int j = 0; j < 8; j++)
      $display("  crossing %0d lane 2 word %0d: worked case %08h, seen %08h", tag, j, words[j], jet_seen[tag][j]);
endfunction

// HELPERS
// Crossings without a planned grid are empty, and no model is loaded, so lanes 0 and 1 carry
// the seeds of the planned grids with an invalid bank.
task automatic jet_start(int align_depth, int seed_thr, bit pu_en, int ht_thr);
  sources.style = SCENE_EMPTY;
  sources.style_mix = 0;
  configure(JET_ORBIT, align_depth);
  random_skews(align_depth);
  apb_write(A_JET_SEED_THR, 32'(seed_thr));
  apb_write(A_JET_PU_EN, 32'(pu_en));
  apb_write(A_JET_HT_THR, 32'(ht_thr));
  start_traffic(40);
  wait_for_step();
  while (!predictor.running) @(predictor_stepped);
  wait_cycles(JET_ORBIT_CYCLES);
endtask

// One orbit of frames, all made with the registers written before the call
task automatic jet_collect();
  wait_cycles(predictor.anchor() + 20);
  jet_seen.delete();
  wait_cycles(JET_ORBIT_CYCLES + 9);
endtask

task automatic jet_end_checks();
  bit [STATUS_BITS-1:0] enables;
  apb_expect(A_TAG_ERR_COUNT, 32'h0, 32'h0000_FFFF, "TAG_ERR_COUNT zero after jet traffic");
  apb_expect(A_STATUS, 32'h0, 32'h0000_0001, "STATUS tag-error bit clear");
  enables = predictor.irq_enable;
  apb_write(A_IRQ_ENABLE, 32'h1);
  wait_cycles(9);
  check(irq === 1'b0, "no irq with only the tag-error bit enabled");
  apb_write(A_IRQ_ENABLE, 32'(enables));
  drain_outputs();
endtask

// Crossings that overflow keep setting the bit, so the irq is dropped by its enable.
task automatic expect_jet_overflow_irq(bit expected, string what);
  apb_expect(A_STATUS, expected ? 32'h8000 : 32'h0, 32'h0000_8000, {what, ": STATUS bit 15"});
  apb_write(A_IRQ_ENABLE, 32'h8000);
  wait_cycles(2);
  check(irq === expected, $sformatf("%s: irq %b from STATUS bit 15 alone, expected %0b", what, irq, expected));
  apb_write(A_IRQ_ENABLE, 32'h0);
  wait_cycles(2);
  check(irq === 1'b0, $sformatf("%s: irq drops with its enable", what));
  apb_write(A_STATUS, 32'h8000);
endtask

// FLAT PILEUP BELOW JET_SEED_THR UNDER AN ISOLATED JET
// The seed tower is X on top of the pileup k, so away from the eta edges R - P gives X back.
// Crossings 0 to 23 put the seed on rows 0 to 23, back to back, so every row of a three-row
// group is first, middle and last once. Crossings 24 to 31 hold one jet on row 0 and one on
// row 23. The rest hold pileup alone.
localparam int FLAT_K = 5;

function automatic int flat_below_x(int tag);
  return 200 + 7 * tag;
endfunction

task automatic test_jet_flat_below();
  for (int tag = 0; tag < jet_crossings; tag++) begin
    grid_fill(FLAT_K);
    if (tag < REF_ETA) begin
      grid_put(tag, 7 * tag + 3, flat_below_x(tag) + FLAT_K);
    end else if (tag < 32) begin
      grid_put(0, 4 * (tag - 24), 150 + tag + FLAT_K);
      grid_put(REF_ETA - 1, 4 * (tag - 24) + 16, 170 + tag + FLAT_K);
    end
    plan_grid(sources, tag, jet_grid);
  end
  jet_start(4, 16, 1, 0);
  jet_collect();
  for (int tag = 0; tag < jet_crossings; tag++) begin
    case_clear();
    if (tag < REF_ETA) begin
      case_add(tag, 7 * tag + 3, flat_jet(tag, flat_below_x(tag) + FLAT_K, FLAT_K, 1));
      if (tag >= 7 && tag <= 16 && jet_seen.exists(tag))
        check(jet_seen[tag][0][15:0] == 16'(flat_below_x(tag)),
              $sformatf("flat pileup below the threshold: jet on row %0d comes back as %0d, seen %0d", tag,
                        flat_below_x(tag), jet_seen[tag][0][15:0]));
    end else if (tag < 32) begin
      case_add(0, 4 * (tag - 24), flat_jet(0, 150 + tag + FLAT_K, FLAT_K, 1));
      case_add(REF_ETA - 1, 4 * (tag - 24) + 16, flat_jet(REF_ETA - 1, 170 + tag + FLAT_K, FLAT_K, 1));
    end
    expect_case(tag, 1, 0, "flat pileup below JET_SEED_THR");
  end
  check(&cover_jet_row_mod3, $sformatf("counted jets on rows of residues %03b modulo three", cover_jet_row_mod3));
  jet_end_checks();
endtask

// FLAT PILEUP AT AND ABOVE JET_SEED_THR
// Every tower of a flat grid has a lower-index neighbour of the same E except the one at eta
// 0, phi 0, which is a seed with R = 45k and P = 30k.
task automatic test_jet_flat_above();
  int k[JET_ORBIT];
  bit with_jet[JET_ORBIT];
  for (int tag = 0; tag < jet_crossings; tag++) begin
    k[tag] = (tag < 10) ? 4 : (tag < 20) ? 6 : (tag < 30) ? 3 : 4 + tag % 5;
    with_jet[tag] = tag >= 10 && tag < 30;
    grid_fill(k[tag]);
    if (with_jet[tag]) grid_put(12, 16, 300 + k[tag]);
    plan_grid(sources, tag, jet_grid);
  end
  jet_start(6, 4, 1, 0);
  for (int pass = 0; pass < 2; pass++) begin
    bit pu_en;
    pu_en = pass == 0;
    if (pass == 1) apb_write(A_JET_PU_EN, 32'h0);
    jet_collect();
    for (int tag = 0; tag < jet_crossings; tag++) begin
      case_clear();
      if (k[tag] >= 4) case_add(0, 0, flat_jet(0, k[tag], k[tag], pu_en));
      if (with_jet[tag]) case_add(12, 16, flat_jet(12, 300 + k[tag], k[tag], pu_en));
      expect_case(tag, pu_en, 0, $sformatf("flat pileup with JET_PU_EN %0b", pu_en));
    end
    if (pu_en && jet_seen.exists(0))
      check(jet_seen[0][0] == {1'b1, 15'h0, 16'd60} && jet_seen[0][7][20:16] == 5'd1,
            $sformatf("flat pileup of 4 at JET_SEED_THR 4: the corner jet at eta 0, phi 0 with J = 15k = 60, seen %08h",
                      jet_seen[0][0]));
  end
  check(cover_jet_corner, "corner seed of a flat grid reached");
  jet_end_checks();
endtask

// SEEDS AT THE ETA EDGES, ACROSS THE PHI WRAP, AND EQUAL TOWERS FOUR AND FIVE APART
task automatic test_jet_edges();
  for (int tag = 0; tag < jet_crossings; tag++) begin
    grid_fill((tag < 2 || tag == 10 || tag == 11) ? 2 : 0);
    case (tag)
      0: grid_put(0, 9, 150);
      1: grid_put(23, 20, 150);
      2: begin
        grid_put(0, 30, 200);
        grid_put(0, 1, 120);
      end
      3: begin
        grid_put(18, 30, 100);
        grid_put(18, 2, 100);
      end
      4: begin
        grid_put(10, 6, 100);
        grid_put(10, 10, 100);
      end
      5: begin
        grid_put(14, 2, 100);
        grid_put(14, 7, 100);
      end
      6: begin
        grid_put(6, 29, 100);
        grid_put(6, 2, 100);
      end
      7: begin
        grid_put(0, 15, 100);
        grid_put(4, 15, 100);
      end
      8: begin
        grid_put(23, 25, 100);
        grid_put(19, 25, 100);
      end
      9: begin
        grid_put(23, 25, 130);
        grid_put(19, 25, 100);
      end
      10: grid_put(23, 31, 90);
      11: grid_put(0, 0, 90);
      default: ;
    endcase
    plan_grid(sources, tag, jet_grid);
  end
  jet_start(8, 10, 1, 0);
  jet_collect();
  for (int tag = 0; tag < jet_crossings; tag++) begin
    case_clear();
    case (tag)
      0: case_add(0, 9, flat_jet(0, 150, 2, 1));
      1: case_add(23, 20, flat_jet(23, 150, 2, 1));
      2: case_add(0, 30, 320);
      3: case_add(18, 2, 200);
      4: case_add(10, 6, 200);
      5: begin
        case_add(14, 2, 100);
        case_add(14, 7, 100);
      end
      6: begin
        case_add(6, 2, 100);
        case_add(6, 29, 100);
      end
      7: case_add(0, 15, 200);
      8: case_add(19, 25, 200);
      9: case_add(23, 25, 230);
      10: case_add(23, 31, flat_jet(23, 90, 2, 1));
      11: case_add(0, 0, flat_jet(0, 90, 2, 1));
      default: ;
    endcase
    expect_case(tag, 1, 0, "edges and equal towers");
  end
  check(cover_jet_eta0 && cover_jet_eta23 && cover_jet_phi_wrap && cover_jet_tie,
        "jets at eta 0 and 23, across the phi wrap and tied");
  jet_end_checks();
endtask

// STATUS bit 15 read so that the read completes in cycle T(N)+offset, for the first crossing N
// that overflows after JET_PU_EN is cleared in traffic. Subtraction keeps every earlier
// crossing of the lattice at zero.
task automatic jet_status_cycle(int offset, bit expected);
  longint latency;
  longint t;
  longint p;
  longint last_word;
  longint done_at;
  bit [31:0] rdata;
  bit err;
  apb_write(A_JET_PU_EN, 32'h1);
  wait_cycles(predictor.anchor() + 30);
  apb_write(A_STATUS, 32'h8000);
  mon_latency(0, A_STATUS, latency);
  apb_write(A_JET_PU_EN, 32'h0);
  t = last_write_cycle;
  p = t + 1;
  while (sources.phase_of(p) != 0) p++;
  last_word = p + predictor.align_in_force + 8;
  mon_access_at(last_word + offset - latency, 0, A_STATUS, 32'h0, rdata, err, done_at);
  check(!err && done_at == last_word + offset && rdata[15] == expected,
        $sformatf("STATUS bit 15 read completing in cycle T(N)+%0d (%0d, done %0d) reads %0b, expected %0b", offset,
                  last_word + offset, done_at, rdata[15], expected));
endtask

// 30 SEEDS, SIX IN EVERY THREE ROWS, IN BACK-TO-BACK CROSSINGS
// With subtraction off every crossing counts 30 jets. With it on every strip inside the grid
// holds one neighbour, so every jet is zero.
task automatic test_jet_lattice();
  for (int tag = 0; tag < jet_crossings; tag++) begin
    grid_fill(0);
    grid_lattice(40 + tag);
    plan_grid(sources, tag, jet_grid);
  end
  jet_start(3, 1, 0, 0);
  for (int pass = 0; pass < 2; pass++) begin
    bit pu_en;
    pu_en = pass == 1;
    if (pass == 1) begin
      // written in traffic, halfway through a crossing
      do @(negedge clk); while (sources.phase_of(predictor.cycle) != 4);
      apb_write(A_JET_PU_EN, 32'h1);
    end
    jet_collect();
    for (int tag = 0; tag < jet_crossings; tag++) begin
      case_clear();
      for (int eta = 0; eta < REF_ETA; eta += 5)
        for (int phi = 0; phi < 30; phi += 5) case_add(eta, phi, pu_en ? 0 : 40 + tag);
      expect_case(tag, pu_en, 0, $sformatf("30 seeds with JET_PU_EN %0b", pu_en));
    end
    if (pass == 0) begin
      check(cover_jet_thirty && cover_jet_overflow && cover_jet_ht_past_seventh, "30 seeds, overflow, HT past the seventh");
      expect_jet_overflow_irq(1, "30 jets counted");
    end else begin
      check(cover_jet_all_zero, "30 seeds with every jet zero");
      wait_cycles(predictor.anchor() + 20);
      apb_write(A_STATUS, 32'h8000);
      wait_cycles(2 * 9);
      expect_jet_overflow_irq(0, "30 jets at zero");
    end
  end
  jet_end_checks();
endtask

// STATUS BIT 15 TO THE CYCLE
// The lattice with subtraction on, cleared in traffic twice. The register holds the bit from
// T(N)+50 and a read returns the value of its setup cycle, so a read completing in T(N)+50
// sees bit 15 clear and one completing in T(N)+51 sees it set.
task automatic test_jet_status_cycle();
  for (int tag = 0; tag < jet_crossings; tag++) begin
    grid_fill(0);
    grid_lattice(40 + tag);
    plan_grid(sources, tag, jet_grid);
  end
  jet_start(4, 1, 1, 0);
  jet_status_cycle(JET_STATUS_DELAY + 1, 0);
  jet_status_cycle(JET_STATUS_DELAY + 2, 1);
  jet_end_checks();
endtask

// THREE COMPACT JETS FIVE APART
// The middle one takes a column of each neighbour into its window and holds one in each of
// its left and right strips.
task automatic test_jet_compact();
  for (int tag = 0; tag < jet_crossings; tag++) begin
    grid_fill(0);
    case (tag % 4)
      0: for (int i = 0; i < 3; i++) grid_compact(12, 5 + 5 * i, 100, 20);
      1: for (int i = 0; i < 3; i++) grid_put(12, 5 + 5 * i, 150);
      2: for (int i = 0; i < 3; i++) grid_compact(5 + 5 * i, 12, 100, 20);
      default: for (int i = 0; i < 3; i++) grid_compact(8, 30 + 5 * i, 100, 20);
    endcase
    plan_grid(sources, tag, jet_grid);
  end
  jet_start(2, 10, 1, 0);
  for (int pass = 0; pass < 2; pass++) begin
    bit pu_en;
    int middle;
    pu_en = pass == 0;
    if (pass == 1) apb_write(A_JET_PU_EN, 32'h0);
    middle = pu_en ? 180 : 380;
    jet_collect();
    for (int tag = 0; tag < jet_crossings; tag++) begin
      case_clear();
      case (tag % 4)
        0: begin
          case_add(12, 5, 320);
          case_add(12, 10, middle);
          case_add(12, 15, 320);
        end
        1: begin
          case_add(12, 5, 150);
          case_add(12, 10, pu_en ? 0 : 150);
          case_add(12, 15, 150);
        end
        2: begin
          case_add(5, 12, 320);
          case_add(10, 12, middle);
          case_add(15, 12, 320);
        end
        default: begin
          case_add(8, 30, 320);
          case_add(8, 3, middle);
          case_add(8, 8, 320);
        end
      endcase
      expect_case(tag, pu_en, 0, $sformatf("three compact jets with JET_PU_EN %0b", pu_en));
    end
  end
  jet_end_checks();
endtask

// SATURATING WINDOWS AND GRIDS OF EQUAL TOWERS
// R of a window of towers near 1023 needs 19 bits and sends 65535, and so does a jet HT
// of four such jets.
task automatic test_jet_saturate();
  for (int tag = 0; tag < jet_crossings; tag++) begin
    grid_fill(0);
    case (tag % 4)
      0: grid_window(12, 16, 1023, 1022);
      1: grid_fill(1023);
      2: grid_fill(50);
      default: begin
        grid_window(4, 4, 1023, 1022);
        grid_window(4, 20, 1023, 1022);
        grid_window(16, 4, 1023, 1022);
        grid_window(16, 20, 1023, 1022);
      end
    endcase
    plan_grid(sources, tag, jet_grid);
  end
  jet_start(5, 1, 1, 0);
  for (int pass = 0; pass < 2; pass++) begin
    bit pu_en;
    int ht_thr;
    pu_en = pass == 0;
    ht_thr = pu_en ? 0 : 65535;
    if (pass == 1) begin
      apb_write(A_JET_PU_EN, 32'h0);
      apb_write(A_JET_HT_THR, 32'(ht_thr));
    end
    jet_collect();
    for (int tag = 0; tag < jet_crossings; tag++) begin
      case_clear();
      case (tag % 4)
        0: case_add(12, 16, 65535);
        1: case_add(0, 0, pu_en ? 15 * 4095 : 65535);
        2: case_add(0, 0, pu_en ? 15 * 50 : 45 * 50);
        default: begin
          case_add(4, 4, 65535);
          case_add(4, 20, 65535);
          case_add(16, 4, 65535);
          case_add(16, 20, 65535);
        end
      endcase
      expect_case(tag, pu_en, ht_thr, $sformatf("saturation with JET_PU_EN %0b and JET_HT_THR %0d", pu_en, ht_thr));
    end
  end
  check(cover_jet_saturated && cover_jet_ht_saturated && cover_jet_ht_below_thr,
        "saturated jet, saturated jet HT and a jet below JET_HT_THR");
  jet_end_checks();
endtask

// JET REGISTERS: RESET VALUES, FIELDS, REFUSALS AND WRITES IN TRAFFIC AT EVERY PHASE
function automatic bit [31:0] jet_register_value(int kind, output int unsigned addr);
  case (kind)
    0: begin
      addr = A_JET_SEED_THR;
      return (predictor.regs.jet_seed_thr < 20) ? 32'(20 + test_rng.below(80)) : 32'(1 + test_rng.below(8));
    end
    1: begin
      addr = A_JET_PU_EN;
      return {31'h0, !predictor.regs.jet_pu_en};
    end
    default: begin
      addr = A_JET_HT_THR;
      return 32'(test_rng.below(400));
    end
  endcase
endfunction

task automatic test_jet_regs();
  int file_delay;
  int late;
  int unsigned addr;
  bit [31:0] value;
  longint t;
  bit on_time;
  apb_expect(A_VERSION, 32'h0001_0004, 32'hFFFF_FFFF, "VERSION of release 1.4");
  apb_expect(A_JET_SEED_THR, 32'h1, 32'hFFFF_FFFF, "JET_SEED_THR reset value");
  apb_expect(A_JET_PU_EN, 32'h0, 32'hFFFF_FFFF, "JET_PU_EN reset value");
  apb_expect(A_JET_HT_THR, 32'h0, 32'hFFFF_FFFF, "JET_HT_THR reset value");
  apb_write(A_JET_SEED_THR, 32'h0, 1);
  apb_expect(A_JET_SEED_THR, 32'h1, 32'hFFFF_FFFF, "JET_SEED_THR after a refused 0");
  apb_write(A_JET_SEED_THR, 32'h0000_1000, 1);
  apb_expect(A_JET_SEED_THR, 32'h1, 32'hFFFF_FFFF, "JET_SEED_THR after a refused 0 in bits 11:0 with bit 12 set");
  apb_write(A_JET_SEED_THR, 32'hFFFF_F000, 1);
  apb_expect(A_JET_SEED_THR, 32'h1, 32'hFFFF_FFFF, "JET_SEED_THR after a refused 0 in bits 11:0 with bits 31:12 set");
  apb_write(A_JET_SEED_THR, 32'hFFFF_F00C);
  apb_expect(A_JET_SEED_THR, 32'h00C, 32'hFFFF_FFFF, "JET_SEED_THR keeps bits 11:0");
  apb_write(A_JET_SEED_THR, 32'h0000_0077, 1, 4'h3);
  apb_expect(A_JET_SEED_THR, 32'h00C, 32'hFFFF_FFFF, "JET_SEED_THR after a partial-strobe write");
  apb_write(A_JET_PU_EN, 32'hFFFF_FFFF);
  apb_expect(A_JET_PU_EN, 32'h1, 32'hFFFF_FFFF, "JET_PU_EN keeps bit 0");
  apb_write(A_JET_PU_EN, 32'hFFFF_FFFE);
  apb_expect(A_JET_PU_EN, 32'h0, 32'hFFFF_FFFF, "JET_PU_EN cleared by bit 0");
  apb_write(A_JET_HT_THR, 32'hFFFF_1234);
  apb_expect(A_JET_HT_THR, 32'h1234, 32'hFFFF_FFFF, "JET_HT_THR keeps bits 15:0");
  apb_write(A_IRQ_ENABLE, 32'hFFFF_FFFF);
  apb_expect(A_IRQ_ENABLE, 32'h3_FFFF, 32'hFFFF_FFFF, "IRQ_ENABLE holds bits 17:0");
  apb_write(A_IRQ_ENABLE, 32'h0);

  // random crossings with clusters, jets of every size
  sources.style = SCENE_CLUSTERS;
  sources.style_mix = 1;
  configure(JET_ORBIT, 4);
  random_skews(4);
  apb_write(A_JET_SEED_THR, 32'd3);
  apb_write(A_JET_HT_THR, 32'd0);
  start_traffic(40);
  wait_for_step();
  while (!predictor.running) @(predictor_stepped);
  wait_cycles(JET_ORBIT_CYCLES);

  @(negedge clk);
  t = predictor.cycle + 1;
  apb_write(A_JET_HT_THR, 32'd50);
  file_delay = int'(last_write_cycle - t);

  // each register taking effect at every phase, a crossing or more apart
  late = 0;
  for (int phase = 0; phase < 9; phase++) begin
    for (int kind = 0; kind < 3; kind++) begin
      value = jet_register_value(kind, addr);
      t = cycle_at_phase(phase, 9 + file_delay);
      write_at(addr, value, t, file_delay, on_time);
      if (!on_time) late++;
      wait_cycles(9 + int'(test_rng.below(9)));
    end
  end
  check(late == 0, $sformatf("%0d jet register writes missed their cycle", late));

  // back to back, and a refused 0 in traffic
  for (int n = 0; n < 6; n++) begin
    int unsigned addrs[$];
    bit [31:0] values[$];
    longint done[$];
    for (int kind = 0; kind < 3; kind++) begin
      values.push_back(jet_register_value(kind, addr));
      addrs.push_back(addr);
    end
    wait_for_step();
    chain_at(addrs, values, cycle_at_phase(n, 9 + file_delay), file_delay, done);
    wait_cycles(3 * 9);
    if (n == 3) apb_write(A_JET_SEED_THR, 32'h0, 1);
  end
  apb_expect(A_JET_SEED_THR, 32'(predictor.regs.jet_seed_thr), 32'hFFFF_FFFF, "JET_SEED_THR kept by a refused 0");
  wait_cycles(JET_ORBIT_CYCLES);
  check(write_sensitive > 10, $sformatf("%0d crossings would differ with the registers before a write", write_sensitive));
  check(cover_jet_seed_refused, "JET_SEED_THR of 0 refused in traffic");
  for (int kind = 0; kind < 3; kind++)
    check(&cover_jet_write_phase[kind], $sformatf("jet register %0d taken at phases %09b", kind, cover_jet_write_phase[kind]));

  // the random crossings count more than seven jets at a low threshold
  apb_write(A_JET_SEED_THR, 32'd1);
  apb_write(A_JET_PU_EN, 32'd0);
  wait_cycles(predictor.anchor() + 4 * 9 + 20);
  check(predictor.status[ST_JET_OVF], "model: jet overflow at JET_SEED_THR 1 on random crossings");
  expect_jet_overflow_irq(1, "random crossings at JET_SEED_THR 1");
  jet_end_checks();
endtask

// MASKED LANES AND BAD FRAMES UNDER A JET
// The jet's seed sits on lane 30 (rows 12 and 13, phi 16 to 23), and its window reaches
// lanes 28 to 32 and 40 to 44.
task automatic test_jet_masked();
  longint k;
  for (int tag = 0; tag < jet_crossings; tag++) begin
    grid_fill(2);
    for (int de = -2; de <= 2; de++)
      for (int dp = -2; dp <= 2; dp++) begin
        int ring;
        ring = ((de < 0 ? -de : de) > (dp < 0 ? -dp : dp)) ? (de < 0 ? -de : de) : (dp < 0 ? -dp : dp);
        grid_put(12 + de, 22 + dp, (ring == 0) ? 300 + tag : (ring == 1) ? 150 : 60);
      end
    plan_grid(sources, tag, jet_grid);
  end
  sources.hot_faults = 1;
  jet_start(4, 5, 1, 0);

  // the seed's lane masked, then a lane under the window's lower rows
  apb_write(A_LANE_MASK0, 32'h4000_0000);
  wait_cycles(JET_ORBIT_CYCLES / 2);
  apb_write(A_LANE_MASK0, 32'h8000_0000);
  wait_cycles(JET_ORBIT_CYCLES / 2);
  apb_write(A_LANE_MASK1, 32'h0000_0400);
  wait_cycles(JET_ORBIT_CYCLES / 2);
  apb_write(A_LANE_MASK0, 32'h0);
  apb_write(A_LANE_MASK1, 32'h0);
  wait_cycles(2 * JET_ORBIT_CYCLES);
  expect_lanes_locked({48{1'b1}}, "lanes locked again after the masks");

  // bad frames carrying saturated towers on the seed's lane and on the lane above it
  wait_for_step();
  k = sources.abs_of(predictor.cycle) + 6;
  for (int i = 0; i < 4; i++) begin
    sources.set_fault(30, k + 5 * i, (i % 2 == 0) ? FAULT_BIT_ERROR : FAULT_STALE);
    sources.set_fault(29, k + 5 * i + 2, FAULT_BIT_ERROR);
  end
  sources.set_fault(42, k + 22, FAULT_LOSS);
  wait_cycles(9 * 30 + predictor.anchor());
  check(jet_leak_visible >= 8, $sformatf("%0d crossings would show leaked bad-frame towers in their jets", jet_leak_visible));
  expect_counters_match_model(29);
  expect_counters_match_model(30);
  jet_end_checks();
endtask

// LANE 2 FAILING ITS CRC
// Lane 2 is corrupted on the way into the receiver, which decodes lanes 0 and 1 alone. A
// corrupted lane 1 leaves lane 2 whole.
task automatic test_jet_lane2_crc();
  sources.style = SCENE_CLUSTERS;
  sources.style_mix = 1;
  configure(JET_ORBIT, 4);
  random_skews(4);
  apb_write(A_JET_SEED_THR, 32'd4);
  apb_write(A_JET_PU_EN, 32'd1);
  start_traffic(40);
  wait_for_step();
  while (!predictor.running) @(predictor_stepped);
  wait_cycles(JET_ORBIT_CYCLES);
  for (int n = 0; n < 3; n++) begin
    corrupt_lane2 = 4;
    wait_cycles(8 * 9);
  end
  corrupt_lane1 = 2;
  wait_cycles(4 * 9);
  check(lane2_crc_errors == 12, $sformatf("%0d of 12 corrupted lane 2 frames caught", lane2_crc_errors));
  check(lane1_crc_errors == 2, $sformatf("%0d of 2 corrupted lane 1 frames caught", lane1_crc_errors));
  jet_end_checks();
endtask

// SPY ON LANE 2
// Slot 10 and slot 8 armed at crossing 30, every word of slot 10 against the receiver's
// frames, then a capture of slot 10 stopped part way.
task automatic test_jet_spy();
  int seen_count;
  longint a_abs;
  sources.style = SCENE_CLUSTERS;
  sources.style_mix = 1;
  apb_write(A_JET_SEED_THR, 32'd3);
  mon_start(MON_ORBIT, 4, 0, 0);
  mon_wait_until(mon_p(MON_ORBIT + 5));
  apb_write(A_MON_WINDOW, 32'd11, 1);
  apb_write(A_MON_WINDOW, 32'd10);
  apb_expect(A_MON_WINDOW, 32'd10, 32'hFFFF_FFFF, "MON_WINDOW takes slot 10");
  a_abs = MON_ORBIT + 30;
  mon_recording = 1;
  apb_write(A_MON_ARM, mon_arm_word(11'h500, 30));
  apb_expect(A_MON_ARM, mon_arm_word(11'h500, 30), 32'hFFFF_FFFF, "MON_ARM reads slot 10 in bit 26");
  mon_wait_idle(11'h500, 2000 + MON_WORDS + 70, "lane 2 spy");
  mon_expect_start(10, mon_p(a_abs) + 4 + MON_D_OFFSET, "output lane 2");
  mon_expect_start(8, mon_p(a_abs) + 4 + MON_D_OFFSET, "output lane 0");
  mon_expect_status(10, "lane 2 capture complete", 0, seen_count);
  mon_check_capture(10, MON_WORDS, "output lane 2 against the receiver");
  mon_check_crossings(30, REF_JET_LANE, "output lane 2");
  apb_expect(A_STATUS, 32'h200, 32'h0000_0200, "capture ended");
  check(cover_jet_slot10, "slot 10 filled by a capture");
  mon_recording = 0;
  mon_record.delete();

  // a second capture of slot 10 stopped after about 400 words
  apb_write(A_MON_ARM, mon_arm_word(11'h400, 5));
  mon_wait_until(next_crossing_cycle(5, 0) + 4 + MON_D_OFFSET + 400);
  check(monitor.state[10] == MON_CAPTURING, "model slot 10 capturing at the stop");
  mon_stop(11'h400);
  wait_cycles(10);
  mon_expect_status(10, "lane 2 capture stopped", 0, seen_count);
  check(seen_count > 390 && seen_count < 420, $sformatf("stopped lane 2 capture wrote %0d words", seen_count));
  mon_end_checks();
endtask

// RESET IN MID-TRAFFIC
// The jet registers hold other values when the reset comes, and a JET_SEED_THR read starts in
// the first cycle after it.
task automatic test_jet_reset();
  bit [31:0] data;
  bit err;
  int low_cycles;
  sources.style = SCENE_CLUSTERS;
  sources.style_mix = 1;
  configure(JET_ORBIT, 4);
  random_skews(4);
  apb_write(A_JET_SEED_THR, 32'd7);
  apb_write(A_JET_PU_EN, 32'd1);
  apb_write(A_JET_HT_THR, 32'd50);
  start_traffic(40);
  wait_for_step();
  while (!predictor.running) @(predictor_stepped);
  wait_cycles(JET_ORBIT_CYCLES + 9 * 7 + int'(test_rng.below(9)));

  auto_markers = 0;
  reset_device(5);
  apb_bus.psel    = 1'b1;
  apb_bus.penable = 1'b0;
  apb_bus.pwrite  = 1'b0;
  apb_bus.paddr   = 16'(A_JET_SEED_THR);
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
  check(data == 32'h1 && !err, $sformatf("JET_SEED_THR read across the reset release: %08h err %0b", data, err));
  check(low_cycles >= 1, $sformatf("PREADY low for %0d cycles after the release", low_cycles));
  apb_expect(A_JET_PU_EN, 32'h0, 32'hFFFF_FFFF, "JET_PU_EN reset value");
  apb_expect(A_JET_HT_THR, 32'h0, 32'hFFFF_FFFF, "JET_HT_THR reset value");
  apb_expect(A_STATUS, 32'h0, 32'hFFFF_FFFF, "STATUS clear after reset");
  apb_expect(A_VERSION, VERSION_VALUE, 32'hFFFF_FFFF, "VERSION");

  // a fresh start with subtraction on
  configure(JET_ORBIT, 4);
  apb_write(A_JET_PU_EN, 32'd1);
  apb_write(A_JET_SEED_THR, 32'd5);
  markers_from = next_crossing_cycle(0, 10) - 1;
  auto_markers = 1;
  wait_cycles(3 * JET_ORBIT_CYCLES);
  expect_lanes_locked({48{1'b1}}, "lanes locked after reset");
  jet_end_checks();
endtask

// TEST PROCESSES
`MZG_TOP_TEST("jet_flat_below", begin test_jet_flat_below(); jet_print_cover(); end)
`MZG_TOP_TEST("jet_flat_above", begin test_jet_flat_above(); jet_print_cover(); end)
`MZG_TOP_TEST("jet_edges", begin test_jet_edges(); jet_print_cover(); end)
`MZG_TOP_TEST("jet_lattice", begin test_jet_lattice(); jet_print_cover(); end)
`MZG_TOP_TEST("jet_status_cycle", begin test_jet_status_cycle(); jet_print_cover(); end)
`MZG_TOP_TEST("jet_compact", begin test_jet_compact(); jet_print_cover(); end)
`MZG_TOP_TEST("jet_saturate", begin test_jet_saturate(); jet_print_cover(); end)
`MZG_TOP_TEST("jet_regs", begin test_jet_regs(); jet_print_cover(); end)
`MZG_TOP_TEST("jet_masked", begin test_jet_masked(); jet_print_cover(); end)
`MZG_TOP_TEST("jet_lane2_crc", begin test_jet_lane2_crc(); jet_print_cover(); end)
`MZG_TOP_TEST("jet_spy", begin test_jet_spy(); jet_print_cover(); end)
`MZG_TOP_TEST("jet_reset", begin test_jet_reset(); jet_print_cover(); end)
