localparam int PU_ORBIT         = 40;
localparam int PU_ORBIT_CYCLES  = 9 * PU_ORBIT;
localparam int PU_SPEC_L        = 51;   // last input word to word 0 from release 1.3 on
localparam int PU_SPEC_D_OFFSET = 59;   // anchor D = ALIGN_DEPTH + 59
localparam int PU_SPEC_R        = 4;    // release offset of the aligner
localparam int PU_SELECT        = PU_SPEC_R + 1;  // T(C) to the cycle that selects C's bin and offsets
localparam int PU_NUM_EDGES     = 7;
localparam int PU_NUM_BINS      = 8;
localparam int PU_LANE_TOWERS   = 16;
localparam int PU_ALL_TOWERS    = REF_LANES * PU_LANE_TOWERS;
localparam int PU_OFFSETS       = REF_ETA * PU_NUM_BINS;

localparam int unsigned PU_A_TOWER_THR  = 32'h00D4;
localparam int unsigned PU_A_RING_MASK  = 32'h00D8;
localparam int unsigned PU_A_WINDOW     = 32'h3000;
localparam int unsigned PU_A_EDGE       = 32'h3000;
localparam int unsigned PU_A_LAST       = 32'h3020;
localparam int unsigned PU_A_OFFSET     = 32'h3400;
localparam int unsigned PU_A_WINDOW_END = 32'h4000;
localparam bit [31:0]   PU_VERSION      = 32'h0001_0004;
localparam bit [23:0]   PU_ALL_RINGS    = 24'hFF_FFFF;

// register kinds of the history
localparam int PU_KIND_THR      = 0;
localparam int PU_KIND_MASK     = 1;
localparam int PU_KIND_EDGE     = 2;
localparam int PU_KIND_OFFSET   = 3;
localparam int PU_KIND_LAST     = 4;
localparam int PU_KIND_UNMAPPED = 5;

// Loops over crossings, rings, lanes and towers run to these variables, not to constants, so that
// the Verilator build does not unroll them into the test processes.
int pu_crossings = PU_ORBIT;
int pu_rings     = REF_ETA;
int pu_columns   = REF_PHI;
int pu_lanes     = REF_LANES;
int pu_towers    = PU_LANE_TOWERS;

bit pu_active;          // a pileup test runs, so the checks below are on
bit pu_worked_check;    // every compared frame also against the worked correction

// COUNTS FOR THE SUMMARY
int pu_frames_checked;
int pu_worked_frames;
int pu_worked_printed;
int pu_reads_checked;
int pu_last_reads;
int pu_accesses_timed;
int pu_waits;           // window writes that waited for the holding entry
int pu_max_wait;        // longest of those waits, in cycles beyond the two wait states
int pu_refusals;
int pu_failed[string];  // failures of the checks above, by check
bit [7:0] pu_bins_seen;

function automatic void pu_fail(string check_name, string what);
  if (pu_failed.exists(check_name)) pu_failed[check_name]++;
  else pu_failed[check_name] = 1;
  fail(what);
endfunction

// ADDRESSES AND FIELDS
function automatic int pu_decode(int unsigned addr, output int index);
  index = 0;
  if (addr == PU_A_TOWER_THR) return PU_KIND_THR;
  if (addr == PU_A_RING_MASK) return PU_KIND_MASK;
  if (addr < PU_A_WINDOW || addr >= PU_A_WINDOW_END) return -1;
  if (addr[1:0] != 2'b00) return PU_KIND_UNMAPPED;
  if (addr < PU_A_EDGE + 4 * PU_NUM_EDGES) begin
    index = int'(addr - PU_A_EDGE) / 4;
    return PU_KIND_EDGE;
  end
  if (addr == PU_A_LAST) return PU_KIND_LAST;
  if (addr >= PU_A_OFFSET && addr < PU_A_OFFSET + 4 * PU_OFFSETS) begin
    index = int'(addr - PU_A_OFFSET) / 4;
    return PU_KIND_OFFSET;
  end
  return PU_KIND_UNMAPPED;
endfunction

function automatic bit pu_in_window(int kind);
  return kind >= PU_KIND_EDGE;
endfunction

function automatic int unsigned pu_offset_addr(int ring, int bin);
  return PU_A_OFFSET + 4 * (PU_NUM_BINS * ring + bin);
endfunction

function automatic int pu_reset_value(int kind, int index);
  case (kind)
    PU_KIND_THR:  return 1;
    PU_KIND_MASK: return int'(PU_ALL_RINGS);
    PU_KIND_EDGE: return 96 * (index + 1);
    default:      return 0;
  endcase
endfunction

function automatic int pu_field(int kind, bit [31:0] data);
  case (kind)
    PU_KIND_THR, PU_KIND_EDGE: return int'(data[9:0]);
    PU_KIND_MASK:              return int'(data[23:0]);
    default:                   return int'(data[7:0]);
  endcase
endfunction

// TIMING IN FORCE
// Every establishment and re-timing the predictor makes, and every reset, so that the cycle
// a pileup window entry is applied in follows from the cycle it took effect in.
longint pu_timing_start[$] = '{0};   // phase 0 of crossing 0, or the cycle of a reset
int     pu_timing_depth[$] = '{-1};  // ALIGN_DEPTH in force, -1 while timing waits
bit     pu_timing_flush[$] = '{0};

// Cycle at whose end an entry taking effect in cycle t is applied: the cycle that selects the
// bin and offsets of the crossing current in t, or t while timing waits, or at most the flush
// cycle of a re-timing that comes first.
function automatic longint pu_apply_cycle(longint t);
  int     k;
  longint a;
  k = -1;
  for (int i = 0; i < pu_timing_start.size(); i++) if (pu_timing_start[i] <= t) k = i;
  if (k < 0 || pu_timing_depth[k] < 0) return t;
  a = t - (t - pu_timing_start[k]) % 9 + pu_timing_depth[k] + 8 + PU_SELECT;
  for (int i = k + 1; i < pu_timing_start.size(); i++) begin
    if (pu_timing_depth[i] < 0) break;
    if (pu_timing_flush[i] && pu_timing_start[i] <= a) return pu_timing_start[i];
  end
  return a;
endfunction

// P(C) of the crossing current in cycle t, -1 while timing waits
function automatic longint pu_phase0_of(longint t);
  int k;
  k = -1;
  for (int i = 0; i < pu_timing_start.size(); i++) if (pu_timing_start[i] <= t) k = i;
  if (k < 0 || pu_timing_depth[k] < 0) return -1;
  return t - (t - pu_timing_start[k]) % 9;
endfunction

// REGISTER HISTORY
// Accepted writes with the cycle each took effect in, cleared by reset
int     pu_hist_kind[$];
int     pu_hist_index[$];
int     pu_hist_value[$];
longint pu_hist_cycle[$];
longint pu_entry_effect = -1;   // the last pileup window write, which holds the entry until applied

function automatic void pu_history_clear();
  pu_hist_kind.delete();
  pu_hist_index.delete();
  pu_hist_value.delete();
  pu_hist_cycle.delete();
  pu_entry_effect = -1;
endfunction

// Value used by the crossing with phase 0 in cycle p: the last one taking effect before p
function automatic int pu_used(int kind, int index, longint p);
  for (int i = pu_hist_kind.size() - 1; i >= 0; i--)
    if (pu_hist_kind[i] == kind && pu_hist_index[i] == index && pu_hist_cycle[i] < p) return pu_hist_value[i];
  return pu_reset_value(kind, index);
endfunction

// Value a read completing in cycle done returns. A register of the file answers with the value
// of its setup cycle, the window with the entries applied by the end of cycle done-3.
function automatic int pu_read_value(int kind, int index, longint done);
  for (int i = pu_hist_kind.size() - 1; i >= 0; i--) begin
    if (pu_hist_kind[i] != kind || pu_hist_index[i] != index) continue;
    if (pu_in_window(kind)) begin
      if (pu_apply_cycle(pu_hist_cycle[i]) <= done - 3) return pu_hist_value[i];
    end else if (pu_hist_cycle[i] < done - 1) begin
      return pu_hist_value[i];
    end
  end
  return pu_reset_value(kind, index);
endfunction

// ESTIMATE OF ONE CROSSING
function automatic int pu_bin_of(int count, longint p);
  int bin;
  bin = 0;
  for (int i = 0; i < PU_NUM_EDGES; i++) if (pu_used(PU_KIND_EDGE, i, p) <= count) bin++;
  return bin;
endfunction

// N from the words the aligner releases and the gate's keep bits, with the threshold and ring
// mask held at P(C)
function automatic void pu_estimate(mzg_ref_out e, output int count, output int bin);
  int        thr;
  bit [23:0] rings;
  thr = pu_used(PU_KIND_THR, 0, e.p_time);
  rings = 24'(pu_used(PU_KIND_MASK, 0, e.p_time));
  count = 0;
  for (int l = 0; l < pu_lanes; l++) begin
    if (!e.detail.lane_good[l]) continue;
    for (int j = 0; j < 8; j++) begin
      for (int half = 0; half < 2; half++) begin
        int ring;
        ring = 2 * (l % 12) + half;
        if (rings[ring] && int'(e.detail.lane_words[l][j][16 * half +: 10]) >= thr) count++;
      end
    end
  end
  bin = pu_bin_of(count, e.p_time);
endfunction

// CROSSINGS BINNED
// Every crossing the predictor finished, with its estimate, for the PU_LAST reads
longint pu_rec_abs[$];
longint pu_rec_p[$];
longint pu_rec_select[$];    // T(C)+R+1, stage 2 loads at its end
int     pu_rec_tag[$];
int     pu_rec_count[$];
int     pu_rec_bin[$];
longint pu_rec_last_abs = -1;

function automatic void pu_records_clear();
  pu_rec_abs.delete();
  pu_rec_p.delete();
  pu_rec_select.delete();
  pu_rec_tag.delete();
  pu_rec_count.delete();
  pu_rec_bin.delete();
  pu_rec_last_abs = -1;
endfunction

function automatic void pu_record(mzg_ref_out e);
  int count;
  int bin;
  int depth;
  pu_estimate(e, count, bin);
  depth = e.anchor - 8 - REF_L;
  pu_rec_abs.push_back(e.abs_crossing);
  pu_rec_p.push_back(e.p_time);
  pu_rec_select.push_back(e.p_time + depth + 8 + PU_SELECT);
  pu_rec_tag.push_back(e.tag);
  pu_rec_count.push_back(count);
  pu_rec_bin.push_back(bin);
  pu_rec_last_abs = e.abs_crossing;
  if (pu_rec_abs.size() > 128) begin
    void'(pu_rec_abs.pop_front());
    void'(pu_rec_p.pop_front());
    void'(pu_rec_select.pop_front());
    void'(pu_rec_tag.pop_front());
    void'(pu_rec_count.pop_front());
    void'(pu_rec_bin.pop_front());
  end
endfunction

// A re-timing flush in a cycle F after P(C) drops C unless its bin was selected before F
function automatic bit pu_rec_flushed(int i);
  for (int k = 0; k < pu_timing_start.size(); k++)
    if (pu_timing_flush[k] && pu_timing_start[k] > pu_rec_p[i] && pu_timing_start[k] <= pu_rec_select[i]) return 1;
  return 0;
endfunction

function automatic bit [31:0] pu_last_word(int tag, int count, int bin);
  return {4'h0, 12'(tag), 1'b0, 3'(bin), 2'b00, 10'(count)};
endfunction

// PU_LAST as a read completing in cycle done returns it
function automatic bit [31:0] pu_last_expected(longint done);
  for (int i = pu_rec_abs.size() - 1; i >= 0; i--) begin
    if (pu_rec_select[i] > done - 3 || pu_rec_flushed(i)) continue;
    return pu_last_word(pu_rec_tag[i], pu_rec_count[i], pu_rec_bin[i]);
  end
  return 32'h0;
endfunction

// APB ACCESSES TO THE PILEUP REGISTERS
// Every access is checked for PSLVERR, for the cycle it completes in and for the value a read
// returns. Accepted writes go to the history.
longint pu_setup = -1;
longint pu_release = -1;    // first cycle with rst_n high after the last reset

function automatic void pu_access(longint c, bit write, int unsigned addr, bit [31:0] wdata, bit [3:0] strb,
                                  bit [31:0] rdata, bit err);
  int     kind;
  int     index;
  bit     refused;
  longint expected_done;
  string  what;
  kind = pu_decode(addr, index);
  if (kind < 0) return;
  what = $sformatf("%s %04h (setup cycle %0d, PREADY in cycle %0d)", write ? "write" : "read", addr, pu_setup, c);
  refused = kind == PU_KIND_UNMAPPED || (write && strb != 4'hF) || (write && kind == PU_KIND_LAST) ||
            (write && kind == PU_KIND_THR && wdata[9:0] == 10'h0);
  if (refused) pu_refusals++;
  if (err == refused) pass("pileup register PSLVERR");
  else pu_fail("register PSLVERR", $sformatf("pileup %s: PSLVERR %0b, expected %0b", what, err, refused));

  // Access cycles, away from a reset release. The specification gives no wait states for a
  // window write refused for its strobes, so those are not timed.
  if (pu_setup >= pu_release + 4 && !(pu_in_window(kind) && write && strb != 4'hF)) begin
    if (!pu_in_window(kind)) begin
      expected_done = pu_setup + 1;
    end else begin
      expected_done = pu_setup + 3;
      if (write && !refused && pu_entry_effect >= 0) begin
        longint apply;
        apply = pu_apply_cycle(pu_entry_effect);
        if (apply >= pu_setup + 1 && apply + 2 > expected_done) expected_done = apply + 2;
      end
    end
    pu_accesses_timed++;
    if (c == expected_done) pass("pileup register access cycles");
    else pu_fail("register access cycles", $sformatf("pileup %s completed in cycle %0d, expected %0d by the holding entry rules", what, c,
                        expected_done));
    if (pu_in_window(kind) && write && !refused && expected_done > pu_setup + 3) begin
      pu_waits++;
      if (expected_done - pu_setup - 3 > pu_max_wait) pu_max_wait = int'(expected_done - pu_setup - 3);
    end
  end

  if (write && !refused && kind != PU_KIND_LAST) begin
    longint effect;
    effect = pu_in_window(kind) ? c - 1 : c;
    pu_hist_kind.push_back(kind);
    pu_hist_index.push_back(index);
    pu_hist_value.push_back(pu_field(kind, wdata));
    pu_hist_cycle.push_back(effect);
    if (pu_in_window(kind)) pu_entry_effect = effect;
  end

  if (!write && !refused) begin
    bit [31:0] expected;
    if (kind == PU_KIND_LAST) begin
      expected = pu_last_expected(c);
      pu_last_reads++;
    end else begin
      expected = 32'(pu_read_value(kind, index, c));
    end
    pu_reads_checked++;
    if (rdata == expected) pass("pileup register read");
    else pu_fail(kind == PU_KIND_LAST ? "PU_LAST read" : "register read", $sformatf("pileup %s returned %08h, expected %08h", what, rdata, expected));
  end
endfunction

always @(posedge clk) begin
  longint c;
  c = mon_port_cycle;
  if (rst_n !== 1'b1) begin
    pu_history_clear();
    pu_release = -1;
  end else begin
    if (pu_release < 0) pu_release = c;
    if (pu_active && apb_bus.psel === 1'b1) begin
      if (apb_bus.penable !== 1'b1) pu_setup = c;
      else if (apb_bus.pready === 1'b1)
        pu_access(c, apb_bus.pwrite, int'(apb_bus.paddr), apb_bus.pwdata, apb_bus.pstrb, apb_bus.prdata,
                  apb_bus.pslverr === 1'b1);
    end
  end
end

// OUTPUT WORD 0 OF EVERY FRAME
bit pu_sof[longint];        // cycles with sof on output lane 0
bit pu_sof_logging;

always @(posedge clk) if (pu_sof_logging && rst_n === 1'b1 && out_valid[0] === 1'b1 && out_sof[0] === 1'b1)
  pu_sof[mon_port_cycle] = 1'b1;

// COMPARED FRAMES
// Every frame the scoreboard compared, by the source crossing, as the receiver saw it
bit [31:0]  pu_frames[longint][27];
mzg_ref_out pu_last_compared;

function automatic void pu_check_frame(mzg_ref_out e);
  int        count;
  int        bin;
  int        depth;
  longint    abs;
  bit [31:0] flags;
  pu_estimate(e, count, bin);
  abs = sources.abs_of(e.p_time);
  for (int i = 0; i < REF_OUT_LANES; i++)
    for (int j = 0; j < 9; j++) pu_frames[abs][9 * i + j] = seen_words[i][j];
  if (pu_frames.exists(abs - 400)) pu_frames.delete(abs - 400);
  pu_frames_checked++;
  pu_bins_seen[bin] = 1'b1;

  flags = seen_words[1][6];
  if (flags[31:22] == 10'(count) && flags[12:10] == 3'(bin)) begin
    pass("lane 1 word 6 estimate and bin");
  end else begin
    pu_fail("lane 1 word 6", $sformatf("crossing %0d (P %0d): lane 1 word 6 %08h carries N %0d bin %0d, the words and keep bits give N %0d bin %0d",
                   e.tag, e.p_time, flags, flags[31:22], flags[12:10], count, bin));
  end

  depth = e.anchor - 8 - REF_L;
  if (seen_start[0] == e.p_time + depth + PU_SPEC_D_OFFSET) pass("word 0 at T(N)+51");
  else pu_fail("word 0 at T(N)+51", $sformatf("crossing %0d: word 0 in cycle %0d, %0d cycles after its last input word, expected %0d",
                      e.tag, seen_start[0], seen_start[0] - e.p_time - depth - 8, PU_SPEC_L));
  if (pu_worked_check) pu_check_worked(e, count, bin);
endfunction

// Calibration and gate of the model, then the correction: a tower of 4095 stays, the rest
// lose the offset of their ring and bin, down to zero.
function automatic void pu_corrected_grid(mzg_ref_crossing x, mzg_ref_regs regs, int offsets[REF_ETA]);
  for (int l = 0; l < pu_lanes; l++) begin
    for (int j = 0; j < 8; j++) begin
      for (int half = 0; half < 2; half++) begin
        int        eta;
        int        phi;
        int        value;
        bit [15:0] raw;
        eta = 2 * (l % 12) + half;
        phi = 8 * (l / 12) + j;
        raw = x.lane_words[l][j][16 * half +: 16];
        if (x.lane_good[l]) begin
          value = calibrate(regs, eta, raw[9:0]);
          if (value != 4095) value = (value > offsets[eta]) ? value - offsets[eta] : 0;
          x.et[eta][phi]   = value;
          x.had[eta][phi]  = int'(raw[12:10]);
          x.fine[eta][phi] = raw[13];
          x.qual[eta][phi] = int'(raw[15:14]);
        end else begin
          x.et[eta][phi]   = 0;
          x.had[eta][phi]  = 0;
          x.fine[eta][phi] = 1'b0;
          x.qual[eta][phi] = 3;
        end
      end
    end
  end
endfunction

// The frame worked out from the crossing's released words with the offsets of its bin
function automatic void pu_check_worked(mzg_ref_out e, int count, int bin);
  mzg_ref_crossing x;
  mzg_ref_bank     banks[REF_ENSEMBLES];
  int              offsets[REF_ETA];
  bit              ok;
  for (int r = 0; r < pu_rings; r++) offsets[r] = pu_used(PU_KIND_OFFSET, PU_NUM_BINS * r + bin, e.p_time);
  x = new();
  x.copy_input_from(e.detail);
  pu_corrected_grid(x, e.regs, offsets);
  x.find_seeds(e.regs);
  for (int i = 0; i < REF_ENSEMBLES; i++) banks[i] = predictor.stores[i].banks[x.bank_index[i]];
  x.classify(banks, e.regs);
  x.energy_sums(e.regs);
  x.find_jets(e.regs);
  x.build_frames();
  x.out[1][6][31:22] = 10'(count);
  x.out[1][6][12:10] = 3'(bin);
  x.out[1][8][31:16] = frame_crc(x.tag, x.out[1]);
  ok = 1;
  for (int i = 0; i < REF_OUT_LANES; i++)
    for (int j = 0; j < 9; j++) if (seen_words[i][j] != x.out[i][j]) ok = 0;
  pu_worked_frames++;
  if (ok) begin
    pass("frame against the worked correction");
    return;
  end
  pu_fail("worked correction", $sformatf("crossing %0d (P %0d, N %0d, bin %0d): frame differs from the worked correction", e.tag, e.p_time,
                 count, bin));
  if (pu_worked_printed < PRINT_LIMIT) begin
    for (int i = 0; i < REF_OUT_LANES; i++)
      for (int j = 0; j < 9; j++)
        if (seen_words[i][j] != x.out[i][j])
          $display("  crossing %0d lane %0d word %0d: worked %08h, seen %08h", e.tag, i, j, x.out[i][j], seen_words[i][j]);
  end
  pu_worked_printed++;
endfunction

// After the predictor's step: timing, crossings finished, frames compared
always @(predictor_stepped) begin
  if (rst_n !== 1'b1) begin
    if (pu_timing_depth[$] >= 0) begin
      pu_timing_start.push_back(predictor.cycle);
      pu_timing_depth.push_back(-1);
      pu_timing_flush.push_back(1'b0);
    end
    pu_records_clear();
  end else if (pu_active) begin
    int first;
    if (predictor.timing_event) begin
      pu_timing_start.push_back(predictor.p0_time);
      pu_timing_depth.push_back(predictor.align_in_force);
      pu_timing_flush.push_back(predictor.flush_event);
    end
    first = expected_frames.size();
    while (first > 0 && expected_frames[first - 1].abs_crossing > pu_rec_last_abs) first--;
    for (int i = first; i < expected_frames.size(); i++) pu_record(expected_frames[i]);
    if (previous_frame != null && previous_frame != pu_last_compared) begin
      pu_last_compared = previous_frame;
      pu_check_frame(previous_frame);
    end
  end
end

// DIRECTED EXPECTATIONS
function automatic bit pu_have_frame(longint abs, string what);
  if (pu_frames.exists(abs)) return 1;
  fail($sformatf("%s: no compared frame of source crossing %0d (tag %0d)", what, abs, sources.tag_of(abs)), 1);
  return 0;
endfunction

function automatic bit [31:0] pu_word(longint abs, int lane, int word);
  return pu_frames[abs][9 * lane + word];
endfunction

function automatic void pu_expect_estimate(longint abs, int count, int bin, string what);  /*verilator no_inline_task*/
  bit [31:0] flags;
  if (!pu_have_frame(abs, what)) return;
  flags = pu_word(abs, 1, 6);
  check(flags[31:22] == 10'(count) && flags[12:10] == 3'(bin),
        $sformatf("%s: crossing %0d (tag %0d) lane 1 word 6 %08h carries N %0d bin %0d, worked case N %0d bin %0d",
                  what, abs, sources.tag_of(abs), flags, flags[31:22], flags[12:10], count, bin));
endfunction

function automatic void pu_expect_word(longint abs, int lane, int word, bit [31:0] expected, string what);  /*verilator no_inline_task*/
  bit [31:0] seen;
  if (!pu_have_frame(abs, what)) return;
  seen = pu_word(abs, lane, word);
  check(seen == expected, $sformatf("%s: crossing %0d (tag %0d) lane %0d word %0d %08h, worked case %08h", what, abs,
                                    sources.tag_of(abs), lane, word, seen, expected));
endfunction

function automatic void pu_expect_total(longint abs, int total, string what);
  pu_expect_word(abs, 0, 6, {16'(total), 16'(total)}, {what, ", total ET and HT"});
endfunction

function automatic int pu_bin_for(int count, int edges[PU_NUM_EDGES]);
  int bin;
  bin = 0;
  for (int i = 0; i < PU_NUM_EDGES; i++) if (edges[i] <= count) bin++;
  return bin;
endfunction

function automatic void pu_default_edges(output int edges[PU_NUM_EDGES]);
  for (int i = 0; i < PU_NUM_EDGES; i++) edges[i] = 96 * (i + 1);
endfunction

// PLANNED GRIDS OF RAW ET
bit [15:0] pu_grid[REF_ETA][REF_PHI];

function automatic void pu_fill(int raw);
  for (int eta = 0; eta < pu_rings; eta++)
    for (int phi = 0; phi < pu_columns; phi++) pu_grid[eta][phi] = tower(raw, 0, 0, 0);
endfunction

function automatic void pu_put(int eta, int phi, int raw, int had);
  if (eta < 0 || eta >= REF_ETA) return;
  pu_grid[eta][(phi + REF_PHI) % REF_PHI] = tower(raw, had, 0, 0);
endfunction

// Tower i (0 to 15) of a lane: word i/2, bits 15:0 for even i and 31:16 for odd i
function automatic void pu_lane_put(int lane, int i, int raw);
  pu_put(2 * (lane % 12) + i % 2, 8 * (lane / 12) + i / 2, raw, 0);
endfunction

// Every lane sends raw ET 1 to 16 on its towers 0 to 15, so a ring 2p carries 1, 3, ..., 15
// and a ring 2p+1 carries 2, 4, ..., 16, each four times.
function automatic void pu_ramp();
  for (int l = 0; l < pu_lanes; l++)
    for (int i = 0; i < pu_towers; i++) pu_lane_put(l, i, i + 1);
endfunction

function automatic int pu_ramp_count(int thr, bit [23:0] rings);  /*verilator no_inline_task*/
  int count;
  count = 0;
  for (int r = 0; r < pu_rings; r++)
    if (rings[r])
      for (int j = 0; j < 8; j++) if (2 * j + 1 + r % 2 >= thr) count += 4;
  return count;
endfunction

// Total ET of the ramp with one offset per ring
function automatic int pu_ramp_total(int offsets[REF_ETA]);  /*verilator no_inline_task*/
  int total;
  total = 0;
  for (int r = 0; r < pu_rings; r++)
    for (int j = 0; j < 8; j++) begin
      int value;
      value = 2 * j + 1 + r % 2 - offsets[r];
      if (value > 0) total += 4 * value;
    end
  return total;
endfunction

function automatic void pu_plan_all();
  for (int tag = 0; tag < pu_crossings; tag++) plan_grid(sources, tag, pu_grid);
endfunction

// HELPERS
task automatic pu_begin();
  pu_active = 1;
  pu_worked_check = 1;
  sources.style = SCENE_EMPTY;
  sources.style_mix = 0;
endtask

task automatic pu_run(int align_depth, int max_skew);
  configure(PU_ORBIT, align_depth);
  random_skews(max_skew);
  start_traffic(40);
  wait_for_step();
  while (!predictor.running) @(predictor_stepped);
endtask

// Until the frame of source crossing abs has been compared
task automatic pu_wait_frame(longint abs);
  mon_wait_until(mon_p(abs) + predictor.align_in_force + PU_SPEC_D_OFFSET + 12);
endtask

// One orbit of frames, all made with the registers written before the call
task automatic pu_collect(output longint first);
  wait_for_step();
  first = sources.abs_of(predictor.cycle) + 1;
  pu_wait_frame(first + PU_ORBIT - 1);
endtask

// Writes back to back, each starting in the cycle after the last one completed
task automatic pu_write_chain(int unsigned addrs[$], bit [31:0] values[$]);
  host.write_chain(addrs, values);
endtask

// Every offset of the given bins (all bins for a mask of 8'hFF) from a function of ring and bin
task automatic pu_write_offsets(bit [7:0] bin_set, int style);
  int unsigned addrs[$];
  bit [31:0]   values[$];
  for (int r = 0; r < pu_rings; r++) begin
    for (int b = 0; b < PU_NUM_BINS; b++) begin
      if (!bin_set[b]) continue;
      addrs.push_back(pu_offset_addr(r, b));
      values.push_back(32'(pu_offset_style(style, r, b)));
    end
  end
  pu_write_chain(addrs, values);
endtask

function automatic int pu_offset_style(int style, int ring, int bin);
  case (style)
    0: return 0;
    1: return ((ring % 2 == 1) ? 20 : 5) + bin;   // odd rings high
    2: return ((ring % 2 == 0) ? 20 : 5) + bin;   // even rings high
    3: return bin;
    4: return (ring == 10 || ring == 11) ? 60 : 100;
    5: return 3 + (ring + bin) % 5;
    default: return (ring + 3 * bin) % 11 + 1;
  endcase
endfunction

// A window access set up in cycle at, which completes three cycles later with the entry empty
task automatic pu_access_at(longint at, bit write, int unsigned addr, bit [31:0] wdata, output bit [31:0] rdata,
                            output longint done);
  bit err;
  mon_access_at(at, write, addr, wdata, rdata, err, done);
endtask

// A window write taking effect in cycle t, with the entry empty
task automatic pu_window_write_at(longint t, int unsigned addr, bit [31:0] value, string what);
  bit [31:0] rdata;
  longint    done;
  pu_access_at(t - 2, 1, addr, value, rdata, done);
  check(done == t + 1, $sformatf("%s: window write completed in cycle %0d, planned %0d so that it takes effect in %0d",
                                 what, done, t + 1, t));
endtask

// A PU_LAST read completing in cycle T(C)+R+offset of source crossing abs
task automatic pu_read_last_at(longint abs, int offset, output bit [31:0] rdata);
  longint done;
  longint target;
  target = mon_p(abs) + predictor.align_in_force + 8 + PU_SPEC_R + offset;
  pu_access_at(target - 3, 0, PU_A_LAST, 32'h0, rdata, done);
  check(done == target, $sformatf("PU_LAST read completed in cycle %0d, planned T(C)+R+%0d = %0d", done, offset, target));
endtask

task automatic pu_expect_last(longint abs, int offset, int tag, int count, int bin, string what);
  bit [31:0] rdata;
  pu_read_last_at(abs, offset, rdata);
  check(rdata == pu_last_word(tag, count, bin),
        $sformatf("%s: PU_LAST read completing in T(C)+R+%0d of crossing %0d reads %08h, expected crossing %0d, N %0d, bin %0d",
                  what, offset, abs, rdata, tag, count, bin));
endtask

// File write delay: cycles from the setup a write_at plans to the cycle the write completes
task automatic pu_file_delay(output int delay);
  longint t;
  @(negedge clk);
  t = predictor.cycle + 1;
  apb_write(A_NOISE_THR, 32'(predictor.regs.noise_thr));
  delay = int'(last_write_cycle - t);
endtask

task automatic pu_end_checks();
  bit [STATUS_BITS-1:0] enables;
  apb_expect(A_TAG_ERR_COUNT, 32'h0, 32'h0000_FFFF, "TAG_ERR_COUNT zero after pileup traffic");
  apb_expect(A_STATUS, 32'h0, 32'h0000_0001, "STATUS tag-error bit clear");
  enables = predictor.irq_enable;
  apb_write(A_IRQ_ENABLE, 32'h1);
  wait_cycles(9);
  check(irq === 1'b0, "no irq with only the tag-error bit enabled");
  apb_write(A_IRQ_ENABLE, 32'(enables));
  drain_outputs();
  check(pu_frames_checked > 0, $sformatf("%0d frames checked for the estimate", pu_frames_checked));
  $display("pileup: %0d frames checked for N, bin and latency, %0d against the worked correction, bins seen %08b",
           pu_frames_checked, pu_worked_frames, pu_bins_seen);
  $display("pileup: %0d register reads checked (%0d of PU_LAST), %0d accesses timed, %0d window writes waited (longest %0d cycles), %0d refused",
           pu_reads_checked, pu_last_reads, pu_accesses_timed, pu_waits, pu_max_wait, pu_refusals);
  foreach (pu_failed[name]) $display("pileup: %0d failures of check \"%s\"", pu_failed[name], name);
endtask

// SEEDS ACROSS A RING BOUNDARY
// A cluster on rows s-1 to s+2 around column c with a pair of towers 100 over 95 at rows s and
// s+1. Offsets higher on odd rings move the seed from row s to s+1 when s is odd, and offsets
// higher on even rings do so when s is even, so the seed crosses a lane boundary in one case
// and the two halves of a word in the other. Even crossings carry flat raw 3 on rows 14 to 23.
bit [31:0] pu_snap[int][27];    // frames of one phase by phase*64+tag

function automatic int pu_cluster_row(int tag);
  return 1 + tag % 11;
endfunction

function automatic int pu_cluster_column(int tag);
  return (7 * tag) % REF_PHI;
endfunction

function automatic void pu_cluster(int s, int c);
  for (int dp = -1; dp <= 1; dp++) begin
    pu_put(s - 1, c + dp, 10, 0);
    pu_put(s, c + dp, (dp == 0) ? 100 : 30, (dp == 0) ? 4 : 0);
    pu_put(s + 1, c + dp, (dp == 0) ? 95 : 25, (dp == 0) ? 4 : 0);
    pu_put(s + 2, c + dp, 10, 0);
  end
endfunction

// The cluster after the offsets of its rings: the seed is the larger of the pair (row s+1 on
// a tie, which the seed rule gives), the jet seed the larger key (row s on a tie), E3 and H3
// over the three rows around the seed.
function automatic void pu_cluster_case(int s, int offsets[REF_ETA], output int seed_row, output int jet_row,
                                        output int e3, output int seed_et, output int h3, output int total);
  int raw[4][3];
  int value[4][3];
  int first;
  raw = '{'{10, 10, 10}, '{30, 100, 30}, '{25, 95, 25}, '{10, 10, 10}};
  total = 0;
  for (int row = 0; row < 4; row++)
    for (int col = 0; col < 3; col++) begin
      value[row][col] = raw[row][col] - offsets[s - 1 + row];
      if (value[row][col] < 0) value[row][col] = 0;
      total += value[row][col];
    end
  seed_row = (value[1][1] > value[2][1]) ? s : s + 1;
  jet_row = (value[1][1] >= value[2][1]) ? s : s + 1;
  first = seed_row - s;
  e3 = 0;
  for (int row = first; row < first + 3; row++)
    for (int col = 0; col < 3; col++) e3 += value[row][col];
  seed_et = value[seed_row - s + 1][1];
  h3 = 4 * (value[1][1] + value[2][1]);
endfunction

// Trees on the 3x3 ET (feature 1), the 3x3 hadronic sum (feature 3) and the seed ET (feature
// 0). Working point 0 passes on E3 > 300, 1 on E3 > 300 or seed ET > 92, 2 on H3 > 730, and 3
// passes every candidate and admits it to list 0.
function automatic void pu_feature_model(mzg_ref_bank bank);
  for (int i = 0; i < REF_NODES; i++) bank.node[i] = {1'b0, 4'd0, 16'hFFFF};
  for (int i = 0; i < REF_LEAVES; i++) bank.leaf[i] = 12'h0;
  bank.node[0] = {1'b0, 4'd1, 16'd300};
  bank.leaf[16] = 12'd100;
  bank.node[31] = {1'b1, 4'd3, 16'd730};
  bank.leaf[32 + 16] = 12'd100;
  bank.node[62] = {1'b0, 4'd0, 16'd92};
  bank.leaf[64 + 16] = 12'd10;
  bank.leaf[96] = 12'd1000;
  bank.wp[0] = {1'b0, 17'd1100};
  bank.wp[1] = {1'b0, 17'd1010};
  bank.wp[2] = {1'b1, 17'd100};
  bank.wp[3] = {1'b0, 17'h10000};
endfunction

function automatic void pu_ring_check(longint first, int style, string what);
  for (int n = 0; n < pu_crossings; n++) begin
    longint    abs;
    int        tag;
    int        s;
    int        c;
    bit        background;
    int        bin;
    int        offsets[REF_ETA];
    int        seed_row;
    int        jet_row;
    int        e3;
    int        seed_et;
    int        h3;
    int        total;
    int        flat;
    bit [3:0]  wp;
    bit [31:0] object;
    abs = first + n;
    tag = sources.tag_of(abs);
    s = pu_cluster_row(tag);
    c = pu_cluster_column(tag);
    background = tag % 2 == 0;
    bin = background ? 3 : 0;
    for (int r = 0; r < pu_rings; r++) offsets[r] = pu_offset_style(style, r, bin);
    pu_cluster_case(s, offsets, seed_row, jet_row, e3, seed_et, h3, total);
    flat = 0;
    if (background)
      for (int r = 14; r < REF_ETA; r++) if (offsets[r] < 3) flat += 32 * (3 - offsets[r]);
    wp = {1'b1, h3 > 730, e3 > 300 || seed_et > 92, e3 > 300};
    object = {1'b1, 1'b0, wp, 5'(c), 5'(seed_row), 16'(e3)};
    if (!pu_have_frame(abs, what)) continue;
    pu_expect_estimate(abs, background ? 332 : 12, bin, what);
    pu_expect_word(abs, 0, 0, object, $sformatf("%s: object of the seed on row %0d", what, seed_row));
    for (int j = 1; j < 12; j++)
      pu_expect_word(abs, j / 6, j % 6, 32'h0, $sformatf("%s: object %0d empty", what, j));
    pu_expect_total(abs, total + flat, what);
    if (flat == 0) begin
      pu_expect_word(abs, REF_JET_LANE, 0, {1'b1, 5'h0, 5'(c), 5'(jet_row), 16'(total)},
                     $sformatf("%s: jet of the cluster", what));
      pu_expect_word(abs, REF_JET_LANE, 7, {9'h0, 1'b0, 1'b0, 5'd1, 16'(total)}, $sformatf("%s: one jet", what));
    end
    for (int i = 0; i < 27; i++) pu_snap[64 * style + tag][i] = pu_frames[abs][i];
  end
endfunction

// Words of the offsets phase that must differ from the phase with every offset zero
function automatic void pu_ring_differs(int style, string what);
  int same[4];
  int words[4];
  words = '{0, 6, 7, 18 + 0};
  same = '{0, 0, 0, 0};
  for (int tag = 0; tag < pu_crossings; tag++) begin
    if (!pu_snap.exists(64 * style + tag) || !pu_snap.exists(tag)) continue;
    for (int w = 0; w < 4; w++) if (pu_snap[64 * style + tag][words[w]] == pu_snap[tag][words[w]]) same[w]++;
  end
  check(same[0] == 0, $sformatf("%s: object 0 (3x3 ET, seed, working points) changed in every crossing, %0d unchanged", what, same[0]));
  check(same[1] == 0, $sformatf("%s: total ET and HT changed in every crossing, %0d unchanged", what, same[1]));
  check(same[2] == 0, $sformatf("%s: missing ET changed in every crossing, %0d unchanged", what, same[2]));
  check(same[3] == 0, $sformatf("%s: jet 0 changed in every crossing, %0d unchanged", what, same[3]));
endfunction

task automatic test_pu_ring_offsets();
  mzg_ref_bank bank;
  longint      first;
  int          styles[3];
  int          phases;
  pu_begin();
  for (int tag = 0; tag < pu_crossings; tag++) begin
    pu_fill(0);
    if (tag % 2 == 0)
      for (int eta = 14; eta < pu_rings; eta++)
        for (int phi = 0; phi < pu_columns; phi++) pu_put(eta, phi, 3, 0);
    pu_cluster(pu_cluster_row(tag), pu_cluster_column(tag));
    plan_grid(sources, tag, pu_grid);
  end
  bank = new();
  pu_feature_model(bank);
  mon_load_model(bank);
  apb_write(A_WP_SEL, 32'd3);

  // odd rings high on every bin before the first orbit marker, then bins 0 and 3 (the bins
  // the crossings take) zero and even rings high in traffic
  pu_write_offsets(8'hFF, 1);
  pu_run(4, 4);
  swap_soon();
  wait_cycles(PU_ORBIT_CYCLES);
  styles = '{1, 0, 2};
  phases = 3;
  for (int phase = 0; phase < phases; phase++) begin
    if (phase > 0) pu_write_offsets(8'b0000_1001, styles[phase]);
    pu_collect(first);
    pu_ring_check(first, styles[phase], $sformatf("offset style %0d", styles[phase]));
  end
  pu_ring_differs(1, "odd rings high against offsets zero");
  pu_ring_differs(2, "even rings high against offsets zero");
  check(predictor.swaps_fired == 1, "feature model active");
  pu_end_checks();
endtask

// SATURATED AND CLAMPED TOWERS
// Offsets of 100 (60 on rings 10 and 11). A raw 1023 gives 4095, and so does a raw 600 with a
// factor of 4000 on ring 16, and both stay 4095. A raw 524 with that factor on ring 20 gives
// 4094, which loses its offset, and a raw 1022 gives 922. Raw 50 and 60 on ring 10 clamp to
// zero. Lane 30 is masked, so its 1023 at (12, 18) is gated to zero with quality 3. Odd
// crossings add raw 2 on rows 21 to 23, which the offsets clear.
function automatic void pu_saturated_grid(bit small_towers);
  pu_fill(0);
  pu_put(3, 5, 1023, 7);
  for (int de = 0; de < 3; de++)
    for (int dp = 0; dp < 3; dp++) pu_put(5 + de, 10 + dp, 1023, 7);
  pu_put(10, 20, 50, 0);
  pu_put(10, 21, 60, 0);
  pu_put(11, 20, 61, 0);
  pu_put(12, 18, 1023, 7);
  pu_put(16, 12, 600, 0);
  pu_put(20, 28, 524, 0);
  pu_put(15, 3, 1022, 0);
  if (small_towers)
    for (int eta = 21; eta < pu_rings; eta++)
      for (int phi = 0; phi < pu_columns; phi++) pu_put(eta, phi, 2, 0);
endfunction

function automatic void pu_saturated_check(longint first, bit offsets_on, string what);
  int eta[6];
  int phi[6];
  int e3[6];
  int jet_eta[6];
  int jet_phi[6];
  int jet_value[6];
  eta = '{7, 3, 16, 20, 15, 11};
  phi = '{12, 5, 12, 28, 3, 20};
  e3 = offsets_on ? '{16380, 4095, 4095, 3994, 922, 1} : '{16380, 4095, 4095, 4094, 1022, 171};
  jet_eta = '{5, 3, 16, 20, 15, 11};
  jet_phi = '{10, 5, 12, 28, 3, 20};
  jet_value = offsets_on ? '{36855, 4095, 4095, 3994, 922, 1} : '{36855, 4095, 4095, 4094, 1022, 171};
  for (int n = 0; n < pu_crossings; n++) begin
    longint abs;
    int     tag;
    bit     small_towers;
    abs = first + n;
    tag = sources.tag_of(abs);
    small_towers = tag % 2 == 1;
    if (!pu_have_frame(abs, what)) continue;
    pu_expect_estimate(abs, small_towers ? 112 : 16, small_towers ? 1 : 0, what);
    if (small_towers && !offsets_on) continue;
    for (int o = 0; o < 6; o++)
      pu_expect_word(abs, 0, o, {1'b1, o == 5, 4'b0011, 5'(phi[o]), 5'(eta[o]), 16'(e3[o])},
                     $sformatf("%s: object %0d", what, o));
    for (int o = 0; o < 6; o++) pu_expect_word(abs, 1, o, 32'h0, $sformatf("%s: object %0d empty", what, o + 6));
    pu_expect_total(abs, offsets_on ? 49962 : 50332, what);
    case_clear();
    for (int j = 0; j < 6; j++) case_add(jet_eta[j], jet_phi[j], jet_value[j]);
    expect_case(tag, 0, 0, $sformatf("%s: six jets", what));
  end
endfunction

task automatic test_pu_saturated();
  mzg_ref_bank bank;
  longint      first;
  pu_begin();
  for (int tag = 0; tag < pu_crossings; tag++) begin
    pu_saturated_grid(tag % 2 == 1);
    plan_grid(sources, tag, pu_grid);
  end
  bank = new();
  pass_all_model(test_rng, bank);
  mon_load_model(bank);
  apb_write(A_LANE_MASK0, 32'h4000_0000);
  apb_write(A_CALIB_FACTOR + 4 * (16 * 16 + 9), 32'd4000);
  apb_write(A_CALIB_FACTOR + 4 * (16 * 20 + 8), 32'd4000);
  pu_write_offsets(8'hFF, 4);
  pu_run(4, 4);
  swap_soon();
  wait_cycles(PU_ORBIT_CYCLES);
  pu_collect(first);
  pu_saturated_check(first, 1, "offsets 100 and 60");
  pu_write_offsets(8'b0000_0011, 0);
  pu_collect(first);
  pu_saturated_check(first, 0, "offsets zero");
  pu_end_checks();
endtask

// KEEP BITS WITH MASKS, LOCKS, BAD FRAMES AND PLAYBACK
// Every tower is raw 10, below a threshold of 20, except a number of towers of raw 30 on a few
// lanes, chosen so that N names the lanes counted: lane 5 (masked) 1, lane 17 (dead, never
// locked) 2, lane 29 (bit errors in some crossings) 4, lane 40 8. Slots 0 to 2 capture the
// masked lanes 41 (16 towers), 42 (2) and 43 (1) and play them on lanes 40, 17 and 5, with
// frames 5 and 9 of slot 0 and frame 7 of slot 1 made bad.
localparam int PU_KEEP_MASKED = 5;
localparam int PU_KEEP_DEAD   = 17;
localparam int PU_KEEP_FAULTY = 29;
localparam int PU_KEEP_PLAYED = 40;

longint pu_keep_faults[$];

function automatic int pu_keep_count(longint k, longint first);
  int  count;
  bit  played;
  int  frame;
  bit  faulty;
  played = k >= first && k < first + MON_FRAMES;
  frame = int'(k - first);
  faulty = 0;
  foreach (pu_keep_faults[i]) if (pu_keep_faults[i] == k) faulty = 1;
  count = faulty ? 0 : 4;
  if (!played) return count + 8;
  if (frame != 5 && frame != 9) count += 16;
  if (frame != 7) count += 2;
  return count;
endfunction

task automatic test_pu_keep();
  longint first;
  longint k;
  int     counts[5];
  int     lanes[7];
  int     bin;
  int     edges[PU_NUM_EDGES];
  int     seen_played;
  pu_begin();
  lanes = '{PU_KEEP_MASKED, PU_KEEP_DEAD, PU_KEEP_FAULTY, PU_KEEP_PLAYED, 41, 42, 43};
  pu_fill(10);
  counts = '{1, 2, 4, 8, 16};
  for (int i = 0; i < 7; i++) begin
    int towers;
    towers = (i < 5) ? counts[i] : (i == 5) ? 2 : 1;
    for (int t = 0; t < towers; t++) pu_lane_put(lanes[i], t, 30);
  end
  pu_plan_all();
  for (longint c = 0; c < 3000; c++) sources.set_fault(PU_KEEP_DEAD, c, FAULT_LOSS);
  apb_write(PU_A_TOWER_THR, 32'd20);
  apb_write(A_LANE_MASK0, 32'h1 << PU_KEEP_MASKED);
  apb_write(A_LANE_MASK1, 32'h0000_0E00);
  apb_write(A_MON_LANE + 0, 32'd41);
  apb_write(A_MON_LANE + 4, 32'd42);
  apb_write(A_MON_LANE + 8, 32'd43);
  pu_run(4, 4);
  mon_wait_until(mon_p(PU_ORBIT + 2));
  apb_write(A_MON_ARM, mon_arm_word(10'h007, 8));
  mon_wait_idle(10'h007, 2000 + MON_WORDS, "captures to play");
  mon_expect_done(10'h007, "captures to play");

  // frames 5 (no sof) and 9 (word 3 not valid) of slot 0, frame 7 (word 8 not valid) of slot 1
  apb_write(A_MON_WINDOW, 32'd0);
  apb_write(A_MON_FLAGS + 8 * (9 * 5), 32'h1);
  apb_write(A_MON_FLAGS + 8 * (9 * 9 + 3), 32'h0);
  apb_write(A_MON_WINDOW, 32'd1);
  apb_write(A_MON_FLAGS + 8 * (9 * 7 + 8), 32'h0);
  apb_write(A_MON_LANE + 0, 32'(PU_KEEP_PLAYED));
  apb_write(A_MON_LANE + 4, 32'(PU_KEEP_DEAD));
  apb_write(A_MON_LANE + 8, 32'(PU_KEEP_MASKED));
  apb_write(A_MON_MODE, 32'h07);
  first = mon_test_enable(next_crossing_cycle(20, 20));
  pu_keep_faults = '{first - 3, first + 3, first + 10, first + 11, first + 60, first + MON_FRAMES + 2};
  foreach (pu_keep_faults[i]) sources.set_fault(PU_KEEP_FAULTY, pu_keep_faults[i], FAULT_BIT_ERROR);

  // PU_LAST of a crossing with a bad played frame and of one with a bit error
  pu_default_edges(edges);
  for (int i = 0; i < 2; i++) begin
    k = first + ((i == 0) ? 5 : 10);
    mon_wait_until(mon_p(k) - 9);
    pu_expect_last(k, 4 + 3 * i, sources.tag_of(k), pu_keep_count(k, first),
                   pu_bin_for(pu_keep_count(k, first), edges), "keep bits");
  end
  pu_wait_frame(first + MON_FRAMES + 6);
  mon_wait_idle(10'h007, 100, "playback");
  mon_expect_done(10'h007, "playback of 128 crossings");

  seen_played = 0;
  for (k = first - 8; k < first + MON_FRAMES + 6; k++) begin
    int count;
    count = pu_keep_count(k, first);
    bin = pu_bin_for(count, edges);
    pu_expect_estimate(k, count, bin, $sformatf("keep bits, played crossing %0d", k - first));
    if (pu_frames.exists(k) && count >= 16) begin
      bit [31:0] flags;
      flags = pu_word(k, 1, 6);
      if (flags[31:22] == 10'(count)) seen_played++;
    end
  end
  check(seen_played > 100, $sformatf("%0d crossings counted a good played frame", seen_played));
  check(predictor.lanes[PU_KEEP_FAULTY].locked && !predictor.lanes[PU_KEEP_DEAD].locked,
        "model: lane 29 locked through its bit errors, lane 17 never locked");
  pu_end_checks();
endtask

// EVERY BIN, EDGES OUT OF ORDER, N ON AN EDGE, N OF 0 AND 768
// Crossing tag n carries a planned number of towers of raw 5 at a threshold of 5 and raw 4
// elsewhere, so N is that number. A calibration factor of 2.0 makes every tower 8 or 10, so a
// count of calibrated ET would reach 768 in every crossing. Offset b is on every ring of bin
// b, so the total ET names the bin as well.
int pu_bin_counts[PU_ORBIT] = '{0, 1, 95, 96, 97, 140, 191, 192, 193, 240, 287, 288, 289, 330, 383, 384, 385, 430,
                               479, 480, 481, 520, 575, 576, 577, 620, 671, 672, 673, 700, 767, 768, 768, 0, 100,
                               200, 300, 400, 500, 600};

function automatic void pu_counted_grid(int n, int high, int low);
  pu_fill(low);
  for (int i = 0; i < n; i++) pu_lane_put(i / PU_LANE_TOWERS, i % PU_LANE_TOWERS, high);
endfunction

// N of a counted grid at a threshold and ring mask
function automatic int pu_counted(int n, int thr, bit [23:0] rings);
  int count;
  count = 0;
  for (int i = 0; i < PU_ALL_TOWERS; i++) begin
    int ring;
    ring = 2 * ((i / PU_LANE_TOWERS) % 12) + i % 2;
    if (rings[ring] && ((i < n) ? 5 : 4) >= thr) count++;
  end
  return count;
endfunction

function automatic int pu_counted_total(int n, int bin);
  return n * (10 - bin) + (PU_ALL_TOWERS - n) * (8 - bin);
endfunction

function automatic void pu_bins_check(longint first, int thr, bit [23:0] rings, int edges[PU_NUM_EDGES], string what,
                                      inout bit [7:0] reached);
  for (int n = 0; n < pu_crossings; n++) begin
    longint abs;
    int     tag;
    int     count;
    int     bin;
    abs = first + n;
    tag = sources.tag_of(abs);
    count = pu_counted(pu_bin_counts[tag], thr, rings);
    bin = pu_bin_for(count, edges);
    reached[bin] = 1'b1;
    pu_expect_estimate(abs, count, bin, what);
    pu_expect_total(abs, pu_counted_total(pu_bin_counts[tag], bin), what);
  end
endfunction

// PU_LAST of three crossings ahead, read in T(C)+R+4, and of the crossing before, read in T(C)+R+3
task automatic pu_bins_last(int thr, bit [23:0] rings, int edges[PU_NUM_EDGES], string what);
  for (int i = 0; i < 3; i++) begin
    longint k;
    int     offset;
    int     tag;
    int     count;
    wait_for_step();
    k = sources.abs_of(predictor.cycle) + 2;
    offset = (i == 2) ? 3 : 4;
    tag = sources.tag_of(k - ((offset == 3) ? 1 : 0));
    count = pu_counted(pu_bin_counts[tag], thr, rings);
    pu_expect_last(k, offset, tag, count, pu_bin_for(count, edges), what);
  end
endtask

task automatic test_pu_bins();
  longint      first;
  int          edges[PU_NUM_EDGES];
  int          order[PU_NUM_EDGES];
  int          values[PU_NUM_EDGES];
  int unsigned addrs[$];
  bit [31:0]   data[$];
  bit [7:0]    reached;
  bit [7:0]    reached_default;
  pu_begin();
  for (int tag = 0; tag < pu_crossings; tag++) begin
    pu_counted_grid(pu_bin_counts[tag], 5, 4);
    plan_grid(sources, tag, pu_grid);
  end
  apb_write(PU_A_TOWER_THR, 32'd5);
  for (int r = 0; r < pu_rings; r++) begin
    addrs.push_back(A_CALIB_FACTOR + 4 * 16 * r);
    data.push_back(32'd1024);
  end
  pu_write_chain(addrs, data);
  pu_write_offsets(8'hFF, 3);
  check(pu_waits == 0, $sformatf("%0d of 192 offset writes before the first orbit marker waited", pu_waits));
  pu_run(2, 2);
  wait_cycles(PU_ORBIT_CYCLES);

  // default edges: every bin, N on each edge and one either side
  pu_default_edges(edges);
  reached = '0;
  pu_collect(first);
  pu_bins_check(first, 5, PU_ALL_RINGS, edges, "default edges", reached);
  reached_default = reached;
  check(reached == 8'hFF, $sformatf("bins %08b reached with the default edges", reached));
  pu_bins_last(5, PU_ALL_RINGS, edges, "default edges");

  // edges written in traffic out of index order, not ascending, one repeated
  order = '{6, 2, 0, 4, 1, 5, 3};
  values = '{500, 100, 700, 100, 0, 1023, 300};
  addrs.delete();
  data.delete();
  for (int i = 0; i < PU_NUM_EDGES; i++) begin
    addrs.push_back(PU_A_EDGE + 4 * order[i]);
    data.push_back(32'(values[order[i]]));
  end
  pu_write_chain(addrs, data);
  edges = values;
  pu_collect(first);
  pu_bins_check(first, 5, PU_ALL_RINGS, edges, "edges out of order", reached);
  pu_bins_last(5, PU_ALL_RINGS, edges, "edges out of order");

  // every tower counted, then 16 rings at the old threshold
  apb_write(PU_A_TOWER_THR, 32'd4);
  pu_collect(first);
  pu_bins_check(first, 4, PU_ALL_RINGS, edges, "threshold 4, N of 768", reached);
  apb_write(PU_A_TOWER_THR, 32'd5);
  apb_write(PU_A_RING_MASK, 32'h000F_F0FF);
  pu_collect(first);
  pu_bins_check(first, 5, 24'h0F_F0FF, edges, "rings 0 to 7 and 12 to 19", reached);
  pu_bins_last(5, 24'h0F_F0FF, edges, "rings 0 to 7 and 12 to 19");
  check(reached == 8'hFF, $sformatf("bins %08b reached", reached));
  pu_end_checks();
endtask

// REGISTER WRITES, THE HOLDING ENTRY AND READS
// Every lane carries the ramp, so N is 768 at a threshold of 1 over all rings, 528 at 6 and 288
// at 11. Bin b takes offset b on every ring (bin7 holds the offsets of bin 7 by ring), and
// edge 0 is 90 from before the first marker.
function automatic void pu_ramp_expect(longint abs, int thr, bit [23:0] rings, int edges[PU_NUM_EDGES],
                                       int bin7[REF_ETA], string what);
  int count;  /*verilator no_inline_task*/
  int bin;
  int offsets[REF_ETA];
  count = pu_ramp_count(thr, rings);
  bin = pu_bin_for(count, edges);
  for (int r = 0; r < pu_rings; r++) offsets[r] = (bin == 7) ? bin7[r] : bin;
  pu_expect_estimate(abs, count, bin, what);
  pu_expect_total(abs, pu_ramp_total(offsets), what);
endfunction

task automatic test_pu_writes();
  int          delay;
  bit          on_time;
  longint      k[8];
  longint      c1;
  longint      c2;
  longint      p1;
  longint      apply;
  longint      t;
  longint      done;
  bit [31:0]   rdata;
  int          bad;
  int          edges[PU_NUM_EDGES];
  int          moved[PU_NUM_EDGES];
  int          bin7[REF_ETA];
  int          later7[REF_ETA];
  int unsigned unmapped[6];
  bit          write[$];
  int unsigned addr[$];
  bit [31:0]   data[$];
  longint      dones[$];
  int          access[$];
  bit [31:0]   rdatas[$];
  bit          errs[$];
  pu_begin();
  pu_fill(0);
  pu_ramp();
  pu_plan_all();

  // VERSION AND RESET VALUES
  apb_expect(A_VERSION, PU_VERSION, 32'hFFFF_FFFF, "VERSION of release 1.4");
  apb_expect(PU_A_TOWER_THR, 32'h1, 32'hFFFF_FFFF, "PU_TOWER_THR reset value");
  apb_expect(PU_A_RING_MASK, 32'h00FF_FFFF, 32'hFFFF_FFFF, "PU_RING_MASK reset value");
  for (int i = 0; i < PU_NUM_EDGES; i++)
    apb_expect(PU_A_EDGE + 4 * i, 32'(96 * (i + 1)), 32'hFFFF_FFFF, $sformatf("PU_EDGE %0d reset value", i));
  apb_expect(PU_A_LAST, 32'h0, 32'hFFFF_FFFF, "PU_LAST reset value");
  for (int i = 0; i < PU_OFFSETS; i++) begin
    write.push_back(1'b0);
    addr.push_back(PU_A_OFFSET + 4 * i);
    data.push_back(32'h0);
  end
  host.chain(write, addr, data, access, rdatas, errs);
  bad = 0;
  foreach (rdatas[i]) if (rdatas[i] != 32'h0 || errs[i]) bad++;
  check(bad == 0, $sformatf("%0d of 192 PU_OFFSET entries read other than 0 after reset", bad));

  // REFUSALS AND FIELDS
  apb_write(PU_A_TOWER_THR, 32'h0, 1);
  apb_write(PU_A_TOWER_THR, 32'h0000_0400, 1);
  apb_write(PU_A_TOWER_THR, 32'h0000_0005, 1, 4'h7);
  apb_expect(PU_A_TOWER_THR, 32'h1, 32'hFFFF_FFFF, "PU_TOWER_THR kept by refused writes");
  apb_write(PU_A_TOWER_THR, 32'hFFFF_FC07);
  apb_expect(PU_A_TOWER_THR, 32'h7, 32'hFFFF_FFFF, "PU_TOWER_THR keeps bits 9:0");
  apb_write(PU_A_RING_MASK, 32'hFF00_0F0F);
  apb_expect(PU_A_RING_MASK, 32'h0000_0F0F, 32'hFFFF_FFFF, "PU_RING_MASK keeps bits 23:0");
  apb_write(PU_A_LAST, 32'h1, 1);
  apb_expect(PU_A_LAST, 32'h0, 32'hFFFF_FFFF, "PU_LAST unchanged by a write");
  unmapped = '{32'h301C, 32'h3024, 32'h3100, 32'h33FC, 32'h3700, 32'h3FFC};
  foreach (unmapped[i]) begin
    apb_read(unmapped[i], rdata, 1);
    apb_write(unmapped[i], 32'h5, 1);
  end
  apb_write(PU_A_EDGE + 12, 32'hFFFF_FC05);
  apb_expect(PU_A_EDGE + 12, 32'h5, 32'hFFFF_FFFF, "PU_EDGE keeps bits 9:0");
  apb_write(pu_offset_addr(7, 2), 32'hFFFF_FF3C);
  apb_expect(pu_offset_addr(7, 2), 32'h3C, 32'hFFFF_FFFF, "PU_OFFSET keeps bits 7:0");
  apb_write(pu_offset_addr(7, 2), 32'h0, 1, 4'hE);
  apb_expect(pu_offset_addr(7, 2), 32'h3C, 32'hFFFF_FFFF, "PU_OFFSET kept by a partial-strobe write");
  pu_write_chain('{PU_A_TOWER_THR, PU_A_RING_MASK, PU_A_EDGE + 12, pu_offset_addr(7, 2)},
                 '{32'h1, 32'h00FF_FFFF, 32'd384, 32'h0});

  // WRITES BEFORE THE FIRST ORBIT MARKER
  // Every offset back to back, then an edge and an offset each read back at once
  pu_write_offsets(8'hFF, 3);
  check(pu_waits == 0, $sformatf("%0d window writes before the first orbit marker waited", pu_waits));
  track_transfers = 1;
  calib_chain('{1, 0, 1, 0}, '{PU_A_EDGE, PU_A_EDGE, pu_offset_addr(3, 7), pu_offset_addr(3, 7)},
              '{32'd90, 32'h0, 32'd9, 32'h0}, dones, access, rdatas, errs);
  check(access.size() == 4 && access[0] == 3 && access[2] == 3 && rdatas[1] == 32'd90 && rdatas[3] == 32'd9,
        $sformatf("edge and offset written and read back before the first marker: access cycles %p, reads %p", access, rdatas));
  apb_write(pu_offset_addr(3, 7), 32'd7);
  edges = '{90, 192, 288, 384, 480, 576, 672};
  for (int r = 0; r < pu_rings; r++) bin7[r] = 7;

  pu_run(4, 4);
  wait_cycles(PU_ORBIT_CYCLES);
  pu_file_delay(delay);

  // THRESHOLD AND RING MASK TAKING EFFECT IN P(C)-1 AND IN P(C)
  wait_for_step();
  k[0] = sources.abs_of(predictor.cycle) + 3;
  write_at(PU_A_TOWER_THR, 32'd6, mon_p(k[0]) - 1, delay, on_time);
  check(on_time, $sformatf("PU_TOWER_THR write completed in P(C)-1 (cycle %0d)", mon_p(k[0]) - 1));
  write_at(PU_A_TOWER_THR, 32'd11, mon_p(k[0] + 3), delay, on_time);
  check(on_time, $sformatf("PU_TOWER_THR write completed in P(C) (cycle %0d)", mon_p(k[0] + 3)));
  k[1] = k[0] + 7;
  write_at(PU_A_RING_MASK, 32'h00_FFF0, mon_p(k[1]) - 1, delay, on_time);
  check(on_time, $sformatf("PU_RING_MASK write completed in P(C)-1 (cycle %0d)", mon_p(k[1]) - 1));
  write_at(PU_A_RING_MASK, 32'h00_00FF, mon_p(k[1] + 3), delay, on_time);
  check(on_time, $sformatf("PU_RING_MASK write completed in P(C) (cycle %0d)", mon_p(k[1] + 3)));
  wait_cycles(12);
  apb_write(PU_A_TOWER_THR, 32'h1);
  apb_write(PU_A_RING_MASK, 32'h00FF_FFFF);

  // EDGE 6 AND AN OFFSET TAKING EFFECT IN P(C)-1 AND IN P(C)
  // Edge 6 at 769 moves N of 768 from bin 7 to bin 6, and back at 768.
  wait_cycles(18);
  wait_for_step();
  k[2] = sources.abs_of(predictor.cycle) + 3;
  pu_window_write_at(mon_p(k[2]) - 1, PU_A_EDGE + 24, 32'd769, "edge 6 taking effect in P(C)-1");
  pu_window_write_at(mon_p(k[2] + 3), PU_A_EDGE + 24, 32'd768, "edge 6 taking effect in P(C)");
  k[3] = k[2] + 7;
  pu_window_write_at(mon_p(k[3]) - 1, pu_offset_addr(5, 7), 32'd15, "ring 5 offset taking effect in P(C)-1");
  pu_window_write_at(mon_p(k[3] + 3), pu_offset_addr(5, 7), 32'd2, "ring 5 offset taking effect in P(C)");

  // A SECOND WRITE WAITING FOR THE HOLDING ENTRY
  // Reads and refused accesses in the same chain never wait.
  k[4] = k[3] + 7;
  mon_wait_until(mon_p(k[4]) + 1);
  calib_chain('{1, 0, 0, 1, 0, 0, 0, 1},
              '{pu_offset_addr(9, 7), pu_offset_addr(9, 7), PU_A_LAST, PU_A_EDGE + 24, PU_A_EDGE + 24,
                pu_offset_addr(9, 7), 32'h3104, 32'h3108},
              '{32'd12, 32'h0, 32'h0, 32'd769, 32'h0, 32'h0, 32'h0, 32'h1}, dones, access, rdatas, errs);
  track_transfers = 0;
  if (dones.size() == 8) begin
    p1 = pu_phase0_of(dones[0] - 1);
    apply = p1 + predictor.align_in_force + 8 + PU_SELECT;
    c1 = sources.abs_of(p1);
    c2 = sources.abs_of(pu_phase0_of(dones[3] - 1));
    check(access[0] == 3, $sformatf("first offset write in %0d access cycles with the entry empty", access[0]));
    check(dones[3] == apply + 2, $sformatf("edge write waiting for the entry completed in cycle %0d, T(C)+R+3 is %0d",
                                           dones[3], apply + 2));
    check(access[3] > 3, $sformatf("edge write waited %0d cycles with PREADY low beyond its two wait states",
                                   access[3] - 3));
    $display("second window write: PREADY low for %0d access cycles, %0d beyond the two wait states", access[3] - 1,
             access[3] - 3);
    check(dones[1] <= apply + 2 && rdatas[1] == 32'd7,
          $sformatf("offset read while its write waits returns the old value: %08h", rdatas[1]));
    check(rdatas[4] == 32'd768, $sformatf("edge read while its write waits returns the old value: %08h", rdatas[4]));
    check(dones[5] >= apply + 3 && rdatas[5] == 32'd12,
          $sformatf("offset read after its apply returns the new value: %08h", rdatas[5]));
    check(access[2] == 3 && access[6] == 3 && access[7] == 3 && errs[6] && errs[7] && !errs[2],
          $sformatf("PU_LAST read and refused accesses in three access cycles while the entry waits: %p", access));
  end else begin
    c1 = k[4];
    c2 = k[4];
  end
  apb_write(PU_A_EDGE + 24, 32'd672);

  // PU_LAST READ IN T(C)+R+3 AND T(C)+R+4
  wait_cycles(40);
  wait_for_step();
  k[5] = sources.abs_of(predictor.cycle) + 2;
  pu_expect_last(k[5], 3, sources.tag_of(k[5] - 1), 768, 7, "PU_LAST in T(C)+R+3 holds the crossing before");
  k[6] = k[5] + 2;
  pu_expect_last(k[6], 4, sources.tag_of(k[6]), 768, 7, "PU_LAST in T(C)+R+4 holds crossing C");

  // EDGE READS COMPLETING TWO AND THREE CYCLES AFTER THE APPLY
  wait_for_step();
  t = mon_p(sources.abs_of(predictor.cycle) + 2) + 3;
  pu_window_write_at(t, PU_A_EDGE + 8, 32'd200, "edge 2 before a read two cycles after its apply");
  apply = pu_apply_cycle(t);
  check(apply == pu_phase0_of(t) + 4 + 8 + PU_SELECT, $sformatf("edge 2 applied in T(C)+R+1, cycle %0d", apply));
  pu_access_at(apply - 1, 0, PU_A_EDGE + 8, 32'h0, rdata, done);
  check(done == apply + 2 && rdata == 32'd288,
        $sformatf("PU_EDGE read completing two cycles after the apply (%0d) returns the old value: %08h", done, rdata));
  wait_for_step();
  t = mon_p(sources.abs_of(predictor.cycle) + 2) + 5;
  pu_window_write_at(t, PU_A_EDGE + 16, 32'd470, "edge 4 before a read three cycles after its apply");
  apply = pu_apply_cycle(t);
  pu_access_at(apply, 0, PU_A_EDGE + 16, 32'h0, rdata, done);
  check(done == apply + 3 && rdata == 32'd470,
        $sformatf("PU_EDGE read completing three cycles after the apply (%0d) returns the new value: %08h", done, rdata));

  // A THRESHOLD OF 0 REFUSED IN TRAFFIC
  apb_write(PU_A_TOWER_THR, 32'h0, 1);
  apb_expect(PU_A_TOWER_THR, 32'h1, 32'hFFFF_FFFF, "PU_TOWER_THR kept by a refused 0 in traffic");
  wait_for_step();
  k[7] = sources.abs_of(predictor.cycle) + 1;
  pu_wait_frame(k[7] + 2);

  // CROSSINGS ON BOTH SIDES OF EACH WRITE
  pu_ramp_expect(k[0] - 1, 1, PU_ALL_RINGS, edges, bin7, "threshold before its write");
  pu_ramp_expect(k[0], 6, PU_ALL_RINGS, edges, bin7, "threshold written in P(C)-1");
  pu_ramp_expect(k[0] + 3, 6, PU_ALL_RINGS, edges, bin7, "threshold written in P(C)");
  pu_ramp_expect(k[0] + 4, 11, PU_ALL_RINGS, edges, bin7, "threshold written in P(C), next crossing");
  pu_ramp_expect(k[1] - 1, 11, PU_ALL_RINGS, edges, bin7, "ring mask before its write");
  pu_ramp_expect(k[1], 11, 24'h00_FFF0, edges, bin7, "ring mask written in P(C)-1");
  pu_ramp_expect(k[1] + 3, 11, 24'h00_FFF0, edges, bin7, "ring mask written in P(C)");
  pu_ramp_expect(k[1] + 4, 11, 24'h00_00FF, edges, bin7, "ring mask written in P(C), next crossing");
  moved = edges;
  moved[6] = 769;
  pu_ramp_expect(k[2] - 1, 1, PU_ALL_RINGS, edges, bin7, "edge 6 before its write");
  pu_ramp_expect(k[2], 1, PU_ALL_RINGS, moved, bin7, "edge 6 taking effect in P(C)-1");
  pu_ramp_expect(k[2] + 3, 1, PU_ALL_RINGS, moved, bin7, "edge 6 taking effect in P(C)");
  pu_ramp_expect(k[2] + 4, 1, PU_ALL_RINGS, edges, bin7, "edge 6 taking effect in P(C), next crossing");
  later7 = bin7;
  pu_ramp_expect(k[3] - 1, 1, PU_ALL_RINGS, edges, later7, "ring 5 offset before its write");
  later7[5] = 15;
  pu_ramp_expect(k[3], 1, PU_ALL_RINGS, edges, later7, "ring 5 offset taking effect in P(C)-1");
  pu_ramp_expect(k[3] + 3, 1, PU_ALL_RINGS, edges, later7, "ring 5 offset taking effect in P(C)");
  later7[5] = 2;
  pu_ramp_expect(k[3] + 4, 1, PU_ALL_RINGS, edges, later7, "ring 5 offset taking effect in P(C), next crossing");
  pu_ramp_expect(c1, 1, PU_ALL_RINGS, edges, later7, "crossing current when the offset write took effect");
  later7[9] = 12;
  pu_ramp_expect(c1 + 1, 1, PU_ALL_RINGS, edges, later7, "crossing after the offset write");
  pu_ramp_expect(c2, 1, PU_ALL_RINGS, edges, later7, "crossing current when the waiting edge write took effect");
  pu_ramp_expect(c2 + 1, 1, PU_ALL_RINGS, moved, later7, "crossing after the waiting edge write");
  check(c2 >= c1 + 2, $sformatf("waiting edge write belongs to crossing %0d, two after the offset's %0d", c2, c1));
  moved = '{90, 192, 200, 384, 470, 576, 672};
  pu_ramp_expect(k[7], 1, PU_ALL_RINGS, moved, later7, "after a refused threshold of 0");
  pu_end_checks();
endtask

// RE-TIMING FLUSH AND RESET WITH OFFSETS IN FORCE
// The ramp on every lane, so every crossing is N 768 in bin 7, under offsets 3 + (r + b) mod 5.
// The bin 7 offset of ring 3 changes at each re-timing.
function automatic int pu_flush_total(int ring3);
  int offsets[REF_ETA];
  for (int r = 0; r < pu_rings; r++) offsets[r] = pu_offset_style(5, r, 7);
  offsets[3] = ring3;
  return pu_ramp_total(offsets);
endfunction

// Resync in crossing 38 with a new ALIGN_DEPTH, so the marker closing the orbit re-times and
// flush is the flush cycle F. Crossings up to 38 keep their locks.
task automatic pu_retime(int depth, output longint flush);
  longint t;
  apb_write(A_ALIGN_DEPTH, 32'(depth));
  t = next_crossing_cycle(PU_ORBIT - 2, 20);
  schedule_fc(t, 2);
  flush = next_crossing_cycle(0, int'(t - predictor.cycle) + 9);
endtask

task automatic test_pu_flush_reset();
  longint    flush;
  longint    k;
  longint    done;
  bit [31:0] rdata;
  bit [31:0] data;
  bit        err;
  int        low_cycles;
  int        ring3;
  pu_begin();
  pu_fill(0);
  pu_ramp();
  pu_plan_all();
  pu_write_offsets(8'hFF, 5);
  ring3 = pu_offset_style(5, 3, 7);
  pu_run(4, 4);
  wait_cycles(PU_ORBIT_CYCLES);

  // Re-timing to ALIGN_DEPTH 6 with an offset taking effect in the marker cycle F-1. The entry
  // is applied at the end of F and used from re-timed crossing 0. Crossing 38 is the last one
  // binned, in cycle F-1, and crossing 39 is dropped.
  pu_retime(6, flush);
  pu_window_write_at(flush - 1, pu_offset_addr(3, 7), 32'd40, "ring 3 offset taking effect in the marker cycle");
  check(pu_apply_cycle(flush - 1) == flush, "entry of the marker cycle applied at the end of the flush cycle");
  pu_access_at(flush + 2, 0, PU_A_LAST, 32'h0, rdata, done);
  check(rdata == pu_last_word(PU_ORBIT - 2, 768, 7),
        $sformatf("PU_LAST read in cycle F+%0d after the flush reads %08h, crossing %0d binned in F-1", done - flush,
                  rdata, PU_ORBIT - 2));
  pu_access_at(flush + 6 + 8 + PU_SPEC_R, 0, PU_A_LAST, 32'h0, rdata, done);
  check(done == flush + 6 + 8 + PU_SPEC_R + 3 && rdata == pu_last_word(PU_ORBIT - 2, 768, 7),
        $sformatf("PU_LAST read completing in T'(0)+R+3 (cycle %0d) still reads crossing %0d: %08h", done, PU_ORBIT - 2,
                  rdata));
  k = sources.abs_of(flush);
  pu_wait_frame(k + 2);
  pu_expect_total(k - 8, pu_flush_total(ring3), "old crossing sent whole before the flush");
  pu_expect_total(k, pu_flush_total(40), "re-timed crossing 0 with the offset of the marker cycle");
  pu_expect_estimate(k, 768, 7, "re-timed crossing 0");
  wait_cycles(PU_ORBIT_CYCLES);

  // Back to 4, with an offset taking effect in F itself. It belongs to re-timed crossing 0 and
  // is used from re-timed crossing 1. At ALIGN_DEPTH 6 crossing 38 would be binned in F+1, so
  // crossing 37 is the last one binned.
  pu_retime(4, flush);
  pu_window_write_at(flush, pu_offset_addr(3, 7), 32'd10, "ring 3 offset taking effect in the flush cycle");
  check(pu_apply_cycle(flush) == flush + 4 + 8 + PU_SELECT, "entry of the flush cycle applied in T'(0)+R+1");
  pu_access_at(flush + 3, 0, PU_A_LAST, 32'h0, rdata, done);
  check(rdata == pu_last_word(PU_ORBIT - 3, 768, 7),
        $sformatf("PU_LAST read after the flush reads %08h, crossing %0d binned before it", rdata, PU_ORBIT - 3));
  pu_access_at(flush + 4 + 8 + PU_SPEC_R + 1, 0, PU_A_LAST, 32'h0, rdata, done);
  check(done == flush + 4 + 8 + PU_SPEC_R + 4 && rdata == pu_last_word(0, 768, 7),
        $sformatf("PU_LAST read completing in T'(0)+R+4 (cycle %0d) reads re-timed crossing 0: %08h", done, rdata));
  k = sources.abs_of(flush);
  pu_wait_frame(k + 2);
  pu_expect_total(k, pu_flush_total(40), "re-timed crossing 0 before the offset of the flush cycle");
  pu_expect_total(k + 1, pu_flush_total(10), "re-timed crossing 1 with the offset of the flush cycle");
  wait_cycles(PU_ORBIT_CYCLES);

  // RESET WITH AN ENTRY WAITING, AND A READ IN THE FIRST CYCLE AFTER IT
  wait_for_step();
  mon_wait_until(mon_p(sources.abs_of(predictor.cycle) + 1) + 1);
  apb_write(pu_offset_addr(2, 7), 32'd50);
  check(pu_entry_effect >= 0 && pu_apply_cycle(pu_entry_effect) > predictor.cycle + 1,
        "ring 2 offset still in the holding entry when the reset comes");
  auto_markers = 0;
  mon_access_after_reset(0, pu_offset_addr(2, 7), 32'h0, data, err, low_cycles);
  check(data == 32'h0 && !err, $sformatf("PU_OFFSET read across the reset release: %08h err %0b", data, err));
  check(low_cycles >= 1, $sformatf("PREADY low for %0d cycles after the release", low_cycles));
  apb_expect(PU_A_TOWER_THR, 32'h1, 32'hFFFF_FFFF, "PU_TOWER_THR reset value");
  apb_expect(PU_A_RING_MASK, 32'h00FF_FFFF, 32'hFFFF_FFFF, "PU_RING_MASK reset value");
  for (int i = 0; i < PU_NUM_EDGES; i++)
    apb_expect(PU_A_EDGE + 4 * i, 32'(96 * (i + 1)), 32'hFFFF_FFFF, "PU_EDGE reset value");
  apb_expect(PU_A_LAST, 32'h0, 32'hFFFF_FFFF, "PU_LAST cleared by reset");
  apb_expect(pu_offset_addr(3, 7), 32'h0, 32'hFFFF_FFFF, "PU_OFFSET reset value");
  apb_expect(pu_offset_addr(2, 7), 32'h0, 32'hFFFF_FFFF, "PU_OFFSET of the lost entry");
  apb_expect(A_VERSION, PU_VERSION, 32'hFFFF_FFFF, "VERSION after reset");

  // a second reset with a PU_EDGE write in the first cycle after it
  mon_access_after_reset(1, PU_A_EDGE + 4, 32'd123, data, err, low_cycles);
  check(!err && low_cycles >= 1, $sformatf("PU_EDGE write across the reset release: err %0b, PREADY low for %0d cycles",
                                          err, low_cycles));
  apb_expect(PU_A_EDGE + 4, 32'd123, 32'hFFFF_FFFF, "PU_EDGE written in the first cycle after reset");

  // a fresh start with every offset zero
  configure(PU_ORBIT, 4);
  markers_from = next_crossing_cycle(0, 10) - 1;
  auto_markers = 1;
  wait_for_step();
  while (!predictor.running) @(predictor_stepped);
  apb_expect(PU_A_LAST, 32'h0, 32'hFFFF_FFFF, "PU_LAST zero before the first crossing after reset is binned");
  wait_cycles(2 * PU_ORBIT_CYCLES);
  pu_collect(k);
  for (int n = 0; n < pu_crossings; n++) begin
    pu_expect_estimate(k + n, 768, 7, "after reset");
    pu_expect_total(k + n, 6528, "after reset, offsets zero");
  end
  expect_lanes_locked({48{1'b1}}, "lanes locked after the reset");
  pu_end_checks();
endtask

// FIXED LATENCY UNDER PILEUP SETTINGS
// ALIGN_DEPTH 0 with offsets zero, 4 with offsets on every bin and low edges, 8 with other
// offsets, a threshold and a ring mask, each after a reset, with lane masks, thresholds and
// ring masks written in traffic. Every frame's word 0 must leave in T(N)+51.
task automatic test_pu_latency();
  int          depths[3];
  int          runs;
  longint      k0;
  longint      k1;
  int          missing;
  int          stray;
  int unsigned addrs[$];
  bit [31:0]   values[$];
  pu_begin();
  sources.style = SCENE_CLUSTERS;
  sources.style_mix = 1;
  pu_sof_logging = 1;
  depths = '{0, 4, 8};
  runs = 3;
  for (int run = 0; run < runs; run++) begin
    int depth;
    depth = depths[run];
    if (run > 0) begin
      auto_markers = 0;
      reset_device(5);
      wait_cycles(4);
    end
    random_skews(depth);
    configure(PU_ORBIT, depth);
    if (run == 1) begin
      pu_write_offsets(8'hFF, 6);
      addrs.delete();
      values.delete();
      for (int i = 0; i < PU_NUM_EDGES; i++) begin
        addrs.push_back(PU_A_EDGE + 4 * i);
        values.push_back(32'(20 + 40 * i));
      end
      pu_write_chain(addrs, values);
    end else if (run == 2) begin
      pu_write_offsets(8'hFF, 5);
      apb_write(PU_A_TOWER_THR, 32'd2);
      apb_write(PU_A_RING_MASK, 32'h00FF_F0FF);
    end
    if (run == 0) begin
      start_traffic(40);
    end else begin
      markers_from = next_crossing_cycle(0, 10) - 1;
      auto_markers = 1;
    end
    wait_for_step();
    while (!predictor.running) @(predictor_stepped);
    wait_cycles(PU_ORBIT_CYCLES);

    // STATUS bit 15 of a jet overflow, held from T(N)+50, on the lattice of the jet tests
    if (run == 0) begin
      for (int tag = 0; tag < pu_crossings; tag++) begin
        grid_fill(0);
        grid_lattice(40 + tag);
        plan_grid(sources, tag, jet_grid);
      end
      wait_cycles(PU_ORBIT_CYCLES);
      jet_status_cycle(PU_SPEC_L - 1, 0);
      jet_status_cycle(PU_SPEC_L, 1);
      sources.planned.delete();
      wait_cycles(PU_ORBIT_CYCLES);
    end

    wait_for_step();
    k0 = sources.abs_of(predictor.cycle) + 1;
    apb_write(A_LANE_MASK0, 32'h0010_0402);
    apb_write(PU_A_TOWER_THR, 32'(1 + 2 * run));
    wait_cycles(PU_ORBIT_CYCLES / 2);
    apb_write(A_LANE_MASK0, 32'h0);
    apb_write(PU_A_RING_MASK, 32'h00F0_FFFF);
    wait_cycles(PU_ORBIT_CYCLES);
    wait_for_step();
    k1 = sources.abs_of(predictor.cycle) - (depth + PU_SPEC_D_OFFSET + 9) / 9 - 1;
    missing = 0;
    stray = 0;
    for (longint k = k0; k <= k1; k++) if (!pu_sof.exists(mon_p(k) + depth + PU_SPEC_D_OFFSET)) missing++;
    foreach (pu_sof[c]) begin
      longint offset;
      offset = c - mon_p(k0) - depth - PU_SPEC_D_OFFSET;
      if (offset >= 0 && c <= mon_p(k1) + depth + PU_SPEC_D_OFFSET && offset % 9 != 0) stray++;
    end
    check(k1 - k0 > 40 && missing == 0 && stray == 0,
          $sformatf("ALIGN_DEPTH %0d: word 0 of crossings %0d to %0d in P(N)+A+59, %0d missing, %0d at other cycles",
                    depth, k0, k1, missing, stray));
    apb_expect(A_LATENCY, {16'h0, 8'(depth + PU_SPEC_D_OFFSET), 8'(PU_SPEC_L)}, 32'h0000_FFFF,
               $sformatf("LATENCY at ALIGN_DEPTH %0d", depth));
  end
  check(pu_bins_seen != 8'h01 && pu_bins_seen != 8'h00, $sformatf("bins %08b in the compared frames", pu_bins_seen));
  pu_end_checks();
endtask

// RANDOM SETTINGS, TRAFFIC AND WRITES
function automatic bit [31:0] pu_random_offset();
  return test_rng.chance(1, 4) ? 32'(test_rng.below(256)) : 32'(test_rng.below(12));
endfunction

task automatic pu_random_step();
  int unsigned addrs[$];
  bit [31:0]   values[$];
  bit [31:0]   value;
  bit [31:0]   rdata;
  bit [47:0]   mask;
  case (test_rng.below(10))
    0, 1: apb_write(pu_offset_addr(int'(test_rng.below(REF_ETA)), int'(test_rng.below(PU_NUM_BINS))), pu_random_offset());
    2: apb_write(PU_A_EDGE + 4 * test_rng.below(PU_NUM_EDGES), 32'(test_rng.below(420)));
    3: begin
      value = 32'(test_rng.below(10));
      apb_write(PU_A_TOWER_THR, value, value == 0);
    end
    4: apb_write(PU_A_RING_MASK, test_rng.next() | 32'h0081_8181);
    5: begin
      mask = predictor.lane_mask;
      if (mask != 0 && test_rng.chance(1, 2)) mask = '0;
      else mask[test_rng.below(REF_LANES)] = 1'b1;
      apb_write(A_LANE_MASK0, mask[31:0]);
      apb_write(A_LANE_MASK1, {16'h0, mask[47:32]});
    end
    6: begin
      for (int i = 0; i < 3; i++) begin
        if (test_rng.chance(1, 2)) begin
          addrs.push_back(pu_offset_addr(int'(test_rng.below(REF_ETA)), int'(test_rng.below(PU_NUM_BINS))));
          values.push_back(pu_random_offset());
        end else begin
          addrs.push_back(PU_A_EDGE + 4 * test_rng.below(PU_NUM_EDGES));
          values.push_back(32'(test_rng.below(420)));
        end
      end
      pu_write_chain(addrs, values);
    end
    7: apb_read(PU_A_LAST, rdata);
    8: begin
      if (test_rng.chance(1, 2)) apb_read(PU_A_EDGE + 4 * test_rng.below(PU_NUM_EDGES), rdata);
      else apb_read(pu_offset_addr(int'(test_rng.below(REF_ETA)), int'(test_rng.below(PU_NUM_BINS))), rdata);
    end
    default: apb_read(test_rng.chance(1, 2) ? PU_A_TOWER_THR : PU_A_RING_MASK, rdata);
  endcase
endtask

task automatic test_pu_random();
  mzg_ref_bank bank;
  int          depth;
  int          steps;
  int          bin_count;
  int unsigned addrs[$];
  bit [31:0]   values[$];
  pu_begin();
  sources.style = SCENE_CLUSTERS;
  sources.style_mix = 1;
  depth = int'(test_rng.below(9));
  bank = new();
  random_model(test_rng, bank, 1);
  mon_load_model(bank);
  for (int i = 0; i < PU_OFFSETS; i++) begin
    addrs.push_back(PU_A_OFFSET + 4 * i);
    values.push_back(pu_random_offset());
  end
  for (int i = 0; i < PU_NUM_EDGES; i++) begin
    addrs.push_back(PU_A_EDGE + 4 * i);
    values.push_back(32'(test_rng.below(420)));
  end
  pu_write_chain(addrs, values);
  apb_write(PU_A_TOWER_THR, 32'(1 + test_rng.below(6)));
  apb_write(PU_A_RING_MASK, test_rng.next() | 32'h0081_8181);
  $display("pu_random: ALIGN_DEPTH %0d", depth);
  pu_run(depth, depth);
  swap_soon();
  wait_cycles(PU_ORBIT_CYCLES);
  steps = 90;
  for (int n = 0; n < steps; n++) begin
    pu_random_step();
    wait_cycles(int'(test_rng.below(24)));
  end
  apb_write(A_LANE_MASK0, 32'h0);
  apb_write(A_LANE_MASK1, 32'h0);
  wait_cycles(2 * PU_ORBIT_CYCLES);
  bin_count = 0;
  for (int b = 0; b < PU_NUM_BINS; b++) if (pu_bins_seen[b]) bin_count++;
  check(bin_count >= 3, $sformatf("%0d bins in the compared frames (%08b)", bin_count, pu_bins_seen));
  check(pu_waits > 5, $sformatf("%0d window writes waited for the holding entry", pu_waits));
  check(pu_worked_frames > 6 * PU_ORBIT, $sformatf("%0d frames against the worked correction", pu_worked_frames));
  pu_end_checks();
endtask

// TEST PROCESSES
`MZG_TOP_TEST("pu_ring_offsets", test_pu_ring_offsets())
`MZG_TOP_TEST("pu_saturated", test_pu_saturated())
`MZG_TOP_TEST("pu_keep", test_pu_keep())
`MZG_TOP_TEST("pu_bins", test_pu_bins())
`MZG_TOP_TEST("pu_writes", test_pu_writes())
`MZG_TOP_TEST("pu_flush_reset", test_pu_flush_reset())
`MZG_TOP_TEST("pu_latency", test_pu_latency())
`MZG_TOP_TEST("pu_random", test_pu_random())
