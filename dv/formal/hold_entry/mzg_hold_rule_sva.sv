// The holding-entry rule of the calibration and pileup windows, checked from the ports.
module mzg_hold_rule_sva
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter type entry_t = logic [FACTOR_W-1:0],
    parameter int unsigned APPLY_LAG = 0  // apply cycles after the release of word 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input mzg_timing_t                timing_i,
    input logic                       take_i,
    input entry_t                     entry_i,
    input logic                       room_i,
    input logic                       apply_i,
    input entry_t                     entry_o_i,
    input logic       [   TAG_W-1:0]  crossing_o_i,
    input logic       [WORD_IDX_W-1:0] release_word_i,  // word the aligner releases
    input logic       [   TAG_W-1:0]  release_tag_i
);

  // An entry taking effect in cycle t, while timing runs, belongs to the crossing C current in
  // t and is applied at the end of T(C) + R + APPLY_LAG, with T(C) = P(C) + A + 8. The count
  // age is the number of cycles since P(C). Without timing the entry is applied at the end of
  // t, and a flush applies an entry that took effect before it. Reset loses the entry.
  localparam int unsigned RELEASE_OFFSET = release_offset(CFG);
  localparam int unsigned AGE_W = $clog2(FRAME_WORDS + MAX_SKEW + RELEASE_OFFSET + APPLY_LAG + 1);

  logic              took_q;  // a write takes effect in this cycle
  entry_t            took_entry_q;
  logic              held_q;  // an entry that took effect earlier waits
  entry_t            held_entry_q;
  logic [TAG_W-1:0]  crossing_q;
  logic              retimed_q;  // the entry took effect in a flush cycle
  logic [AGE_W-1:0]  age_q;
  logic [AGE_W-1:0]  due;
  logic              present;
  logic              expect_apply;
  entry_t            expect_entry;
  logic [TAG_W-1:0]  expect_crossing;

  assign due = AGE_W'(32'(timing_i.align_depth) + FRAME_WORDS - 1 + RELEASE_OFFSET + APPLY_LAG);
  assign present = held_q || took_q;
  assign expect_entry = held_q ? held_entry_q : took_entry_q;
  assign expect_crossing = held_q ? crossing_q : timing_i.crossing;

  always_comb begin
    if (held_q) begin
      expect_apply = !timing_i.running || timing_i.flush || (age_q == due);
    end else begin
      expect_apply = took_q && !timing_i.running;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      took_q       <= 1'b0;
      took_entry_q <= '0;
      held_q       <= 1'b0;
      held_entry_q <= '0;
      crossing_q   <= '0;
      retimed_q    <= 1'b0;
      age_q        <= '0;
    end else begin
      took_q <= take_i;
      if (take_i) begin
        took_entry_q <= entry_i;
      end
      held_q <= present && !expect_apply;
      if (took_q) begin
        held_entry_q <= took_entry_q;
        crossing_q   <= timing_i.crossing;
        retimed_q    <= timing_i.flush;
        age_q        <= AGE_W'(timing_i.phase) + 1'b1;
      end else if (held_q) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // CHECKED RELATIONS
  // The word-8 check ties the count to the release stream: the cycle APPLY_LAG before the
  // apply is the one in which word 8 of the entry's crossing leaves the aligner.
  logic word8_cycle;
  logic apply_ok;
  logic entry_ok;
  logic one_entry_ok;
  logic crossing_ok;
  logic word8_ok;

  assign word8_cycle = held_q && timing_i.running && !timing_i.flush &&
      (32'(age_q) + APPLY_LAG == 32'(due));
  assign apply_ok = apply_i == expect_apply;
  assign entry_ok = !expect_apply || (entry_o_i == expect_entry);
  assign one_entry_ok = room_i == (!present || expect_apply);
  assign crossing_ok = !(held_q && timing_i.running) || (crossing_o_i == crossing_q);
  assign word8_ok = !word8_cycle || ((release_word_i == WORD_IDX_W'(TOWER_WORDS)) &&
                                     (release_tag_i == crossing_q));

  // ASSERTIONS
`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      a_rule_apply_cycle : assert (apply_ok);
      a_rule_entry : assert (entry_ok);
      a_rule_one_entry : assert (one_entry_ok);
      a_rule_crossing : assert (crossing_ok);
      a_rule_word8 : assert (word8_ok);
    end
  end

  always_comb begin
    if (rst_n) begin
      c_rule_boundary_depth0 : cover (held_q && apply_i && timing_i.running && !timing_i.flush &&
                                      (timing_i.align_depth == '0));
      c_rule_boundary_depth8 : cover (held_q && apply_i && timing_i.running && !timing_i.flush &&
                                      (timing_i.align_depth == WORD_IDX_W'(MAX_SKEW)));
      c_rule_retimed_applied : cover (held_q && retimed_q && apply_i && !timing_i.flush);
      c_rule_orbit_one : cover (held_q && apply_i && timing_i.running && !timing_i.flush &&
                                (timing_i.orbit_len == TAG_W'(1)));
    end
  end
`else
  int unsigned failures = 0;

  a_rule_apply_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) apply_ok)
  else begin
    failures++;
    $error("a_rule_apply_cycle: apply %0d, expected %0d (age %0d of %0d)", $sampled(apply_i),
           $sampled(expect_apply), $sampled(age_q), $sampled(due));
  end

  a_rule_entry :
  assert property (@(posedge clk) disable iff (!rst_n) entry_ok)
  else begin
    failures++;
    $error("a_rule_entry: applied %h, expected %h", $sampled(entry_o_i), $sampled(expect_entry));
  end

  a_rule_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n) one_entry_ok)
  else begin
    failures++;
    $error("a_rule_one_entry: room %0d with an entry %0d and an apply %0d", $sampled(room_i),
           $sampled(present), $sampled(expect_apply));
  end

  a_rule_crossing :
  assert property (@(posedge clk) disable iff (!rst_n) crossing_ok)
  else begin
    failures++;
    $error("a_rule_crossing: crossing %0d, expected %0d", $sampled(crossing_o_i),
           $sampled(crossing_q));
  end

  a_rule_word8 :
  assert property (@(posedge clk) disable iff (!rst_n) word8_ok)
  else begin
    failures++;
    $error("a_rule_word8: release word %0d tag %0d, expected word 8 of crossing %0d",
           $sampled(release_word_i), $sampled(release_tag_i), $sampled(crossing_q));
  end

  // EVENT COUNTS
  int unsigned applied_at_boundary = 0;
  int unsigned applied_at_flush = 0;
  int unsigned applied_idle = 0;
  int unsigned kept_at_flush = 0;  // took effect in a flush cycle, applied at its boundary
  int unsigned takes_at_apply = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      applied_at_boundary <= applied_at_boundary +
          32'(held_q && apply_i && timing_i.running && !timing_i.flush);
      applied_at_flush <= applied_at_flush + 32'(held_q && apply_i && timing_i.flush);
      applied_idle <= applied_idle + 32'(apply_i && !timing_i.running);
      kept_at_flush <= kept_at_flush + 32'(held_q && retimed_q && apply_i && !timing_i.flush);
      takes_at_apply <= takes_at_apply + 32'(apply_i && take_i);
    end
  end
`endif

endmodule
