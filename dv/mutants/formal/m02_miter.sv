// Sorter beside a copy with mutation row m02 applied, with the invariants of an unbounded proof.
module m02_miter
  import mzg_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input mzg_timing_t                           timing,
    input mzg_score_t  [NUM_QUADS-1:0]           score,
    input logic        [   NUM_WP-1:0]           wp_mask,
    input logic        [  SPLIT_W-1:0]           slots
);

  mzg_score_t  score_in[NUM_QUADS];
  mzg_sorted_t sorted_gold;
  mzg_sorted_t sorted_mutant;

  always_comb begin
    for (int q = 0; q < NUM_QUADS; q++) begin
      score_in[q] = score[q];
    end
  end

  mzg_sorter u_gold (
      .clk     (clk),
      .rst_n   (rst_n),
      .timing_i(timing),
      .score_i (score_in),
      .wp_mask_i(wp_mask),
      .slots_i (slots),
      .sorted_o(sorted_gold)
  );

  mzg_sorter_mutant u_mutant (
      .clk     (clk),
      .rst_n   (rst_n),
      .timing_i(timing),
      .score_i (score_in),
      .wp_mask_i(wp_mask),
      .slots_i (slots),
      .sorted_o(sorted_mutant)
  );

  // RESET IN THE FIRST CYCLE
  // Later resets are left free, so a reset in mid-traffic is part of the proof.
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // PORTS
  // The list fields are compared only while the list is valid, because the output register
  // has no reset and starts from a different value in each copy.
  always_comb begin
    if (!init_q && rst_n) begin
      assert (sorted_gold.valid == sorted_mutant.valid);
      if (sorted_gold.valid) assert (sorted_gold == sorted_mutant);
    end
  end

  // INVARIANTS
  // The copies differ only in the held list and its count, and in the valid flag of the
  // presort stage while it still holds its reset value. The held list may differ only while no
  // crossing is past its first slot, and the first slot clears it in both copies.
  logic dirty;
  logic crossing_loaded;

  assign dirty = (u_gold.list_q != u_mutant.list_q) || (u_gold.count_q != u_mutant.count_q);
  assign crossing_loaded = (u_gold.in_crossing_q && !u_gold.pre_first_q) || u_gold.pre_last_q
      || u_gold.list_last_q;

  // Both copies take the mask and slots from the same phase-0 history, as deep as the sorter's.
  localparam int unsigned ARRIVAL_OFFSET = FRAME_WORDS - 1 + cluster_event_delay(MZG_CFG_DEFAULT)
      + MZG_CFG_DEFAULT.feature_stages + MZG_CFG_DEFAULT.tree_stages;
  localparam int unsigned HISTORY_DEPTH = (MAX_SKEW + ARRIVAL_OFFSET - 2) / FRAME_WORDS + 1;

  always_comb begin
    if (!init_q) begin
      assert (u_gold.u_select.out_q == u_mutant.u_select.out_q);
      for (int k = 0; k < HISTORY_DEPTH; k++) begin
        assert (u_gold.u_select.history_q[k] == u_mutant.u_select.history_q[k]);
      end
    end
  end

  always_comb begin
    if (!init_q) begin
      assert (u_gold.pre_valid_q == u_mutant.pre_valid_q || (!u_gold.pre_valid_q
              && !u_gold.in_crossing_q && !u_gold.pre_first_q && !u_gold.pre_last_q
              && !u_gold.list_last_q));
      assert (!dirty || (!u_gold.pre_last_q && !u_gold.list_last_q
              && (u_gold.pre_first_q || !u_gold.in_crossing_q)));
      assert (!u_gold.pre_first_q || (u_gold.pre_valid_q && u_mutant.pre_valid_q));
      assert (!u_gold.pre_last_q || u_gold.pre_valid_q);
      assert (u_gold.in_crossing_q == u_mutant.in_crossing_q);
      assert (u_gold.select_q == u_mutant.select_q);
      assert (u_gold.pre_first_q == u_mutant.pre_first_q);
      assert (u_gold.pre_last_q == u_mutant.pre_last_q);
      assert (u_gold.pre_q == u_mutant.pre_q);
      assert (u_gold.pre_count_q == u_mutant.pre_count_q);
      assert (u_gold.pre_tag_q == u_mutant.pre_tag_q);
      assert (u_gold.pre_bank_q == u_mutant.pre_bank_q);
      assert (u_gold.pre_bank_invalid_q == u_mutant.pre_bank_invalid_q);
      assert (u_gold.pre_slots_q == u_mutant.pre_slots_q);
      assert (u_gold.list_last_q == u_mutant.list_last_q);
      assert (u_gold.out_valid_q[0] == u_mutant.out_valid_q[0]);
      if (crossing_loaded) begin
        assert (u_gold.list_tag_q == u_mutant.list_tag_q);
        assert (u_gold.list_bank_q == u_mutant.list_bank_q);
        assert (u_gold.list_bank_invalid_q == u_mutant.list_bank_invalid_q);
        assert (u_gold.list_slots_q == u_mutant.list_slots_q);
      end
      if (u_gold.out_valid_q[0]) assert (u_gold.out_payload_q[0] == u_mutant.out_payload_q[0]);
    end
  end

endmodule
