// Jet finder beside a copy with mutation row m96 applied, with the invariants of an unbounded
// proof. The submodules are free stand-ins whose outputs are tied between the copies, because
// they are the same in both and read nothing of the balancing stages.
module m96_miter
  import mzg_pkg::*;
  import mzg_jet_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input mzg_timing_t                timing,
    input mzg_cluster_t               cluster,
    input logic        [CAL_ET_W-1:0] seed_thr,
    input logic                       pu_en,
    input logic        [   SUM_W-1:0] ht_thr
);

  localparam int unsigned BALANCE_STAGES = jet_balance(MZG_CFG_DEFAULT);
  localparam int unsigned EVENT_OFFSET = FRAME_WORDS - 1 + cluster_event_delay(MZG_CFG_DEFAULT);
  localparam int unsigned HISTORY_DEPTH = (MAX_SKEW + EVENT_OFFSET - 2) / FRAME_WORDS + 1;

  mzg_jets_t jets_gold;
  mzg_jets_t jets_mutant;

  mzg_jet_finder u_gold (
      .clk       (clk),
      .rst_n     (rst_n),
      .timing_i  (timing),
      .cluster_i (cluster),
      .seed_thr_i(seed_thr),
      .pu_en_i   (pu_en),
      .ht_thr_i  (ht_thr),
      .jets_o    (jets_gold)
  );

  mzg_jet_finder_mutant u_mutant (
      .clk       (clk),
      .rst_n     (rst_n),
      .timing_i  (timing),
      .cluster_i (cluster),
      .seed_thr_i(seed_thr),
      .pu_en_i   (pu_en),
      .ht_thr_i  (ht_thr),
      .jets_o    (jets_mutant)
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

  // The registers without a reset start from the same unknown value in both copies, which
  // differ only in the reset of the first balancing stage.
  always_comb begin
    if (init_q) begin
      for (int s = 0; s < ENERGY_STAGES; s++) assume (u_gold.lane_side_q[s] == u_mutant.lane_side_q[s]);
      for (int s = 0; s < SUM_STAGES; s++) assume (u_gold.sum_side_q[s] == u_mutant.sum_side_q[s]);
      for (int s = 0; s < SUM_STAGES - 1; s++) begin
        assume (u_gold.count_part_q[s] == u_mutant.count_part_q[s]);
      end
      assume (u_gold.ht_part_q == u_mutant.ht_part_q);
      assume (u_gold.ht_pair_q == u_mutant.ht_pair_q);
      assume (u_gold.ht_half_q == u_mutant.ht_half_q);
      assume (u_gold.ht_acc_q == u_mutant.ht_acc_q);
      assume (u_gold.count_acc_q == u_mutant.count_acc_q);
    end
  end

  // SUBMODULE OUTPUTS
  always_comb begin
    assume (u_gold.batch == u_mutant.batch);
    assume (u_gold.list_done == u_mutant.list_done);
    for (int b = 0; b < LANES; b++) assume (u_gold.lane_jet[b] == u_mutant.lane_jet[b]);
    for (int k = 0; k < NUM_JETS; k++) assume (u_gold.list[k] == u_mutant.list[k]);
  end

  // PORTS
  always_comb begin
    if (!init_q) assert (jets_gold == jets_mutant);
  end

  // INVARIANTS
  // Every register of the two copies is equal, except the first balancing stage's data while
  // its valid bit is clear.
  always_comb begin
    if (!init_q) begin
      assert (u_gold.u_settings.out_q == u_mutant.u_settings.out_q);
      for (int k = 0; k < HISTORY_DEPTH; k++) begin
        assert (u_gold.u_settings.history_q[k] == u_mutant.u_settings.history_q[k]);
      end
      assert (u_gold.lane_valid_q == u_mutant.lane_valid_q);
      for (int s = 0; s < ENERGY_STAGES; s++) begin
        assert (u_gold.lane_side_q[s] == u_mutant.lane_side_q[s]);
      end
      assert (u_gold.sum_valid_q == u_mutant.sum_valid_q);
      for (int s = 0; s < SUM_STAGES; s++) assert (u_gold.sum_side_q[s] == u_mutant.sum_side_q[s]);
      for (int s = 0; s < SUM_STAGES - 1; s++) begin
        assert (u_gold.count_part_q[s] == u_mutant.count_part_q[s]);
      end
      assert (u_gold.ht_part_q == u_mutant.ht_part_q);
      assert (u_gold.ht_pair_q == u_mutant.ht_pair_q);
      assert (u_gold.ht_half_q == u_mutant.ht_half_q);
      assert (u_gold.ht_acc_q == u_mutant.ht_acc_q);
      assert (u_gold.count_acc_q == u_mutant.count_acc_q);
      assert (u_gold.out_valid_q == u_mutant.out_valid_q);
      assert (u_gold.out_q == u_mutant.out_q);
      assert (u_gold.g_balance.balance_valid_q == u_mutant.g_balance.balance_valid_q);
      for (int s = 1; s < BALANCE_STAGES; s++) begin
        assert (u_gold.g_balance.balance_q[s] == u_mutant.g_balance.balance_q[s]);
      end
      if (u_gold.g_balance.balance_valid_q[0]) begin
        assert (u_gold.g_balance.balance_q[0] == u_mutant.g_balance.balance_q[0]);
      end
    end
  end

endmodule
