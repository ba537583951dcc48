// Jet row-group stream beside a copy with mutation row m95 applied, with the invariants of an
// unbounded proof. The tower datapath of both copies is cut into free values tied between
// the copies, because it is the same in both and reads nothing of the group counter.
module m95_miter
  import mzg_pkg::*;
  import mzg_jet_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          flush,
    input mzg_cluster_t  cluster,
    input jet_crossing_t crossing
);

  jet_batch_t batch_gold;
  jet_batch_t batch_mutant;

  mzg_jet_stream u_gold (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush_i   (flush),
      .cluster_i (cluster),
      .crossing_i(crossing),
      .batch_o   (batch_gold)
  );

  mzg_jet_stream_mutant u_mutant (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush_i   (flush),
      .cluster_i (cluster),
      .crossing_i(crossing),
      .batch_o   (batch_mutant)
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

  // TOWER DATAPATH
  // The configuration cuts the snapshot, the phi pass, the group buffer's towers, the window
  // maxima and the seed bits of both copies into free values. They load from the cluster input
  // and from each other under take, stream_q, max_use_q and the crossing's seed threshold,
  // which the invariants below keep equal, so both copies hold the same values in every cycle.
  always_comb begin
    assume (u_gold.snapshot_q == u_mutant.snapshot_q);
    assume (u_gold.front_et_q == u_mutant.front_et_q);
    assume (u_gold.front_quad_q == u_mutant.front_quad_q);
    assume (u_gold.front_triple_q == u_mutant.front_triple_q);
    for (int s = 0; s < SLOTS; s++) begin
      assume (u_gold.slot_towers_q[s] == u_mutant.slot_towers_q[s]);
    end
    assume (u_gold.low_q == u_mutant.low_q);
    assume (u_gold.high_q == u_mutant.high_q);
    assume (u_gold.extra_q == u_mutant.extra_q);
    assume (u_gold.seed_q == u_mutant.seed_q);
  end

  // The other registers without a reset start from the same unknown value in both copies
  always_comb begin
    if (init_q) begin
      assume (u_gold.batch_crossing_q == u_mutant.batch_crossing_q);
      assume (u_gold.batch_cands_q == u_mutant.batch_cands_q);
    end
  end

  // A group record whose valid bit is clear may differ in its group number alone
  function automatic logic same_group(jet_group_t a, jet_group_t b);
    if (a.valid) return a == b;
    a.group = '0;
    b.group = '0;
    return a == b;
  endfunction

  function automatic logic same_cands(jet_cand_t [LANES-1:0] a, jet_cand_t [LANES-1:0] b);
    for (int k = 0; k < LANES; k++) begin
      a[k].eta = '0;
      b[k].eta = '0;
    end
    return a == b;
  endfunction

  // PORTS
  // A batch whose valid bit is clear may differ in the eta of its candidates alone.
  always_comb begin
    if (!init_q) begin
      assert (batch_gold.valid == batch_mutant.valid);
      assert (batch_gold.first == batch_mutant.first);
      assert (batch_gold.last == batch_mutant.last);
      assert (batch_gold.crossing == batch_mutant.crossing);
      assert (same_cands(batch_gold.cands, batch_mutant.cands));
      if (batch_gold.valid) assert (batch_gold == batch_mutant);
    end
  end

  // INVARIANTS
  always_comb begin
    if (!init_q) begin
      assert (u_gold.stream_q == u_mutant.stream_q);
      assert (u_gold.seq_q == u_mutant.seq_q);
      assert (u_gold.crossing_q == u_mutant.crossing_q);
      if (u_gold.stream_q) assert (u_gold.group_q == u_mutant.group_q);
      assert (same_group(u_gold.front_group_q, u_mutant.front_group_q));
      for (int s = 0; s < SLOTS; s++) begin
        assert (same_group(u_gold.slot_group_q[s], u_mutant.slot_group_q[s]));
      end
      assert (u_gold.max_use_q == u_mutant.max_use_q);
      assert (u_gold.select_use_q == u_mutant.select_use_q);
      assert (same_group(u_gold.max_group_q, u_mutant.max_group_q));
      assert (same_group(u_gold.seed_group_q, u_mutant.seed_group_q));
      assert (u_gold.batch_valid_q == u_mutant.batch_valid_q);
      assert (u_gold.batch_first_q == u_mutant.batch_first_q);
      assert (u_gold.batch_last_q == u_mutant.batch_last_q);
      assert (u_gold.batch_crossing_q == u_mutant.batch_crossing_q);
      assert (same_cands(u_gold.batch_cands_q, u_mutant.batch_cands_q));
      if (u_gold.batch_valid_q) assert (u_gold.batch_cands_q == u_mutant.batch_cands_q);
    end
  end

endmodule
