// Pileup unit beside a copy with mutation row m106 applied, with the invariants of an unbounded proof.
module m106_miter
  import mzg_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input mzg_timing_t                  timing,
    input mzg_release_t                 release_stream,
    input logic          [RAW_ET_W-1:0] tower_thr,
    input logic          [ETA_ROWS-1:0] ring_mask,
    input mzg_rbus_req_t                rbus_req
);

  localparam mzg_cfg_t CFG = MZG_CFG_DEFAULT;

  // Register depths as the units derive them
  localparam int unsigned SAMPLE_DEPTH = (MAX_SKEW + release_offset(CFG) - 2) / FRAME_WORDS + 1;
  localparam int unsigned BALANCE_DEPTH = pileup_balance(CFG);

  // BOTH COPIES
  mzg_pileup_t   pileup_gold;
  mzg_pileup_t   pileup_mutant;
  mzg_pu_est_t   estimate_gold;
  mzg_pu_est_t   estimate_mutant;
  mzg_rbus_rsp_t rsp_gold;
  mzg_rbus_rsp_t rsp_mutant;

  mzg_pileup #(
      .CFG(CFG)
  ) u_gold (
      .clk        (clk),
      .rst_n      (rst_n),
      .timing_i   (timing),
      .release_i  (release_stream),
      .tower_thr_i(tower_thr),
      .ring_mask_i(ring_mask),
      .pileup_o   (pileup_gold),
      .estimate_o (estimate_gold),
      .rbus_req_i (rbus_req),
      .rbus_rsp_o (rsp_gold)
  );

  mzg_pileup_mutant #(
      .CFG(CFG)
  ) u_mutant (
      .clk        (clk),
      .rst_n      (rst_n),
      .timing_i   (timing),
      .release_i  (release_stream),
      .tower_thr_i(tower_thr),
      .ring_mask_i(ring_mask),
      .pileup_o   (pileup_mutant),
      .estimate_o (estimate_mutant),
      .rbus_req_i (rbus_req),
      .rbus_rsp_o (rsp_mutant)
  );

  // RESET IN THE FIRST CYCLE
  // Later resets are left free, so a reset in mid-traffic is part of the proof. The lane
  // counts and the stage 1 registers have no reset and start from the same unknown value.
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
      assume (u_gold.lane_count_q == u_mutant.lane_count_q);
      assume (u_gold.s1_tag_q == u_mutant.s1_tag_q);
      assume (u_gold.s1_count_q == u_mutant.s1_count_q);
    end
  end

  // PORTS
  // The register file takes a window's error flag only with its ready, in the cycle that ends
  // the access, so the flag is compared in that cycle alone.
  always_comb begin
    if (!init_q) begin
      assert (pileup_gold == pileup_mutant);
      assert (estimate_gold == estimate_mutant);
      assert (rsp_gold.ready == rsp_mutant.ready);
      assert (rsp_gold.rdata == rsp_mutant.rdata);
      assert (!rsp_gold.ready || (rsp_gold.err == rsp_mutant.err));
    end
  end

  // INVARIANTS
  // The copies differ only in the error register while no answer is out. Every other register
  // is the same in both.
  always_comb begin
    if (!init_q) begin
      assert (!u_gold.bus_ready_q || (u_gold.bus_err_q == u_mutant.bus_err_q));
      assert (u_gold.bus_ready_q == u_mutant.bus_ready_q);
      assert (u_gold.bus_rdata_q == u_mutant.bus_rdata_q);
      for (int k = 0; k < SAMPLE_DEPTH; k++) begin
        assert (u_gold.u_settings.history_q[k] == u_mutant.u_settings.history_q[k]);
      end
      assert (u_gold.u_settings.out_q == u_mutant.u_settings.out_q);
      assert (u_gold.settings_held_q == u_mutant.settings_held_q);
      assert (u_gold.held_crossing_q == u_mutant.held_crossing_q);
      assert (u_gold.lane_count_q == u_mutant.lane_count_q);
      assert (u_gold.s1_valid_q == u_mutant.s1_valid_q);
      assert (u_gold.s1_tag_q == u_mutant.s1_tag_q);
      assert (u_gold.s1_count_q == u_mutant.s1_count_q);
      assert (u_gold.pu_valid_q == u_mutant.pu_valid_q);
      assert (u_gold.pu_tag_q == u_mutant.pu_tag_q);
      assert (u_gold.pu_count_q == u_mutant.pu_count_q);
      assert (u_gold.pu_bin_q == u_mutant.pu_bin_q);
      assert (u_gold.pu_offset_q == u_mutant.pu_offset_q);
      assert (u_gold.u_balance.valid_q == u_mutant.u_balance.valid_q);
      for (int k = 0; k < BALANCE_DEPTH; k++) begin
        assert (u_gold.u_balance.data_q[k] == u_mutant.u_balance.data_q[k]);
      end
      assert (u_gold.u_hold.valid_q == u_mutant.u_hold.valid_q);
      assert (u_gold.u_hold.new_q == u_mutant.u_hold.new_q);
      assert (u_gold.u_hold.entry_q.offset == u_mutant.u_hold.entry_q.offset);
      assert (u_gold.u_hold.entry_q.ring == u_mutant.u_hold.entry_q.ring);
      assert (u_gold.u_hold.entry_q.index == u_mutant.u_hold.entry_q.index);
      assert (u_gold.u_hold.entry_q.value == u_mutant.u_hold.entry_q.value);
      assert (u_gold.u_hold.armed_q == u_mutant.u_hold.armed_q);
      assert (u_gold.u_hold.wait_q == u_mutant.u_hold.wait_q);
      assert (u_gold.edge_q == u_mutant.edge_q);
      assert (u_gold.offset_q == u_mutant.offset_q);
    end
  end

endmodule
