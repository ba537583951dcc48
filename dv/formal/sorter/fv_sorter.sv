// Proof wrapper of the sorter with four slots per engine.
module fv_sorter
  import mzg_pkg::*;
#(
    localparam int unsigned ET3_FREE_W = 3
) (
    input logic                        clk,
    input logic                        rst_n,
    input mzg_timing_t                 timing,
    input mzg_score_t  [NUM_QUADS-1:0] score,
    input logic        [   NUM_WP-1:0] wp_mask,
    input logic        [  SPLIT_W-1:0] slots,
    input logic        [    ETA_W-1:0] watch_eta,
    input logic        [    PHI_W-1:0] watch_phi,
    input logic        [ OBJ_ET_W-1:0] watch_et3
);

  function automatic mzg_cfg_t proof_cfg();
    mzg_cfg_t cfg;
    cfg = MZG_CFG_DEFAULT;
    cfg.seeds_per_quad = 4;
    return cfg;
  endfunction

  localparam mzg_cfg_t CFG = proof_cfg();
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(CFG.seeds_per_quad - 1);

  mzg_score_t  score_in[NUM_QUADS];
  mzg_sorted_t sorted;

  always_comb begin
    for (int q = 0; q < NUM_QUADS; q++) begin
      score_in[q] = score[q];
    end
  end

  mzg_sorter #(
      .CFG(CFG)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .timing_i(timing),
      .score_i (score_in),
      .wp_mask_i(wp_mask),
      .slots_i (slots),
      .sorted_o(sorted)
  );

  mzg_sorter_sva #(
      .CFG(CFG)
  ) u_sva (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (timing.flush),
      .score_i    (score_in),
      .wp_mask_i  (dut.crossing_select.wp_mask),
      .slots_i    (dut.crossing_select.slots),
      .sorted_i   (sorted),
      .watch_eta_i(watch_eta),
      .watch_phi_i(watch_phi),
      .watch_et3_i(watch_et3)
  );

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init_q);
  end

  // ENVIRONMENT
  logic              active_q;
  logic [SLOT_W-1:0] slot_q;

  always_ff @(posedge clk) begin
    active_q <= !init_q && score[0].active;
    slot_q   <= score[0].slot;
  end

  always_comb begin
    // No re-timing while the proof runs
    assume (!timing.flush);
    assume (timing.running);

    // Engines in lockstep, slots 0 to LAST_SLOT on consecutive cycles
    for (int q = 1; q < NUM_QUADS; q++) begin
      assume (score[q].active == score[0].active);
      assume (score[q].slot == score[0].slot);
      assume (score[q].tag == score[0].tag);
      assume (score[q].bank == score[0].bank);
      assume (score[q].bank_invalid == score[0].bank_invalid);
    end
    if (!rst_n) begin
      assume (!score[0].active);
    end
    if (score[0].active) begin
      assume (score[0].slot <= LAST_SLOT);
    end
    if (active_q && (slot_q != LAST_SLOT)) begin
      assume (score[0].active && (score[0].slot == slot_q + 1'b1));
    end
    if (!active_q || (slot_q == LAST_SLOT)) begin
      assume (!score[0].active || (score[0].slot == '0));
    end

    // Seeds of one crossing sit at distinct towers: engine q reads phi 8q to 8q+7, and the
    // slot number is taken as the low bits of eta. Small 3x3 ET values make ties common.
    for (int q = 0; q < NUM_QUADS; q++) begin
      assume (score[q].phi[PHI_W-1:PHI_W-2] == 2'(q));
      assume (score[q].eta[SLOT_W-1:0] == score[q].slot);
      assume (score[q].et3[OBJ_ET_W-1:ET3_FREE_W] == '0);
    end
  end

  // INDUCTION HELPERS
  // The held list is checked against the observer after every merge, so the proof needs one
  // merge per step instead of a whole crossing. The list holds the arrivals up to two cycles
  // back, which the observer registers one cycle after the arrival.
  localparam int unsigned KEY_W = OBJ_ET_W + ETA_W + PHI_W;
  localparam int unsigned COUNT_W = PASS_CNT_W + 1;

  logic                       started_q;
  logic                       started_d;
  logic        [  SLOT_W-1:0] arrival_slot_q;
  logic        [  SLOT_W-1:0] arrival_slot_d;
  logic        [ COUNT_W-1:0] count_d;
  logic        [ COUNT_W-1:0] ahead_d;
  logic                       seen_d;
  mzg_object_t                object_d;
  logic        [  NUM_WP-1:0] mask_d;
  logic        [ SPLIT_W-1:0] slots_d;
  logic        [   ETA_W-1:0] watch_eta_d;
  logic        [   PHI_W-1:0] watch_phi_d;
  logic        [OBJ_ET_W-1:0] watch_et3_d;

  always_ff @(posedge clk) begin
    if (init_q) begin
      started_q <= 1'b0;
      started_d <= 1'b0;
    end else begin
      if (score[0].active && (score[0].slot == '0)) begin
        started_q <= 1'b1;
      end
      started_d <= started_q;
    end
    if (score[0].active) begin
      arrival_slot_q <= score[0].slot;
    end
    arrival_slot_d <= arrival_slot_q;
    count_d        <= u_sva.count_q;
    ahead_d        <= u_sva.ahead_q;
    seen_d         <= u_sva.seen_q;
    object_d       <= u_sva.object_q;
    mask_d         <= u_sva.mask_q;
    slots_d        <= u_sva.slots_q;
    watch_eta_d    <= u_sva.watch_eta_q;
    watch_phi_d    <= u_sva.watch_phi_q;
    watch_et3_d    <= u_sva.watch_et3_q;
  end

  function automatic logic [KEY_W-1:0] key(mzg_object_t object);
    return {object.et3, ~{object.eta, object.phi}};
  endfunction

  // Presorted arrivals of the previous cycle against the observer
  logic [  KEY_W-1:0] pre_watch_key;
  logic [COUNT_W-1:0] pre_beat;
  logic [COUNT_W-1:0] pre_valid_count;
  logic               pre_hit;
  logic [COUNT_W-1:0] base_count;
  logic [COUNT_W-1:0] base_ahead;
  logic               base_seen;

  assign pre_watch_key = {u_sva.watch_et3_q, ~{u_sva.watch_eta_q, u_sva.watch_phi_q}};
  assign base_count = dut.pre_first_q ? '0 : count_d;
  assign base_ahead = dut.pre_first_q ? '0 : ahead_d;
  assign base_seen = dut.pre_first_q ? 1'b0 : seen_d;

  always_comb begin
    pre_beat = '0;
    pre_valid_count = '0;
    pre_hit = 1'b0;
    for (int j = 0; j < NUM_QUADS; j++) begin
      pre_beat = pre_beat + COUNT_W'(dut.pre_q[j].valid && (key(dut.pre_q[j]) > pre_watch_key));
      pre_valid_count = pre_valid_count + COUNT_W'(dut.pre_q[j].valid);
      pre_hit = pre_hit || (dut.pre_q[j].valid && (dut.pre_q[j].eta == u_sva.watch_eta_q) &&
          (dut.pre_q[j].phi == u_sva.watch_phi_q) && (dut.pre_q[j].et3 == u_sva.watch_et3_q));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!dut.pre_first_q || dut.pre_valid_q);
      assert (!dut.pre_last_q || dut.pre_valid_q);
      if (started_q) begin
        assert (32'(u_sva.count_q) <= NUM_QUADS * (32'(arrival_slot_q) + 1));
        assert (arrival_slot_q <= LAST_SLOT);
      end else begin
        assert (u_sva.count_q == '0);
      end
      if (u_sva.seen_q) begin
        assert (u_sva.object_q.valid && (u_sva.object_q.eta == u_sva.watch_eta_q) &&
                (u_sva.object_q.phi == u_sva.watch_phi_q) &&
                (u_sva.object_q.et3 == u_sva.watch_et3_q));
        assert (u_sva.object_q.et3[OBJ_ET_W-1:ET3_FREE_W] == '0);
        assert (u_sva.object_q.eta[SLOT_W-1:0] <= arrival_slot_q);
        assert ((u_sva.object_q.wp_pass & u_sva.mask_q) != '0);
      end else begin
        assert (u_sva.object_q == '0);
      end
      if (started_d && !dut.pre_first_q) begin
        assert (u_sva.watch_eta_q == watch_eta_d);
        assert (u_sva.watch_phi_q == watch_phi_d);
        assert (u_sva.watch_et3_q == watch_et3_d);
        assert (u_sva.mask_q == mask_d);
        assert (u_sva.slots_q == slots_d);
        assert (pre_hit || (u_sva.object_q == object_d));
      end
      if (dut.pre_valid_q) begin
        assert (dut.pre_first_q || started_d);
        assert (32'(dut.pre_count_q) == 32'(pre_valid_count));
        assert (dut.pre_slots_q == u_sva.slots_q);
        assert (u_sva.count_q == base_count + COUNT_W'(dut.pre_count_q));
        assert (u_sva.ahead_q == base_ahead + pre_beat);
        assert (u_sva.seen_q == (base_seen || pre_hit));
        for (int j = 0; j < NUM_QUADS; j++) begin
          assert (dut.pre_q[j].valid || (dut.pre_q[j] == '0));
          assert (!dut.pre_q[j].valid || ((dut.pre_q[j].wp_pass & u_sva.mask_q) != '0));
          assert (!dut.pre_q[j].valid || (dut.pre_q[j].eta[SLOT_W-1:0] == arrival_slot_q));
          assert (!(dut.pre_q[j].valid && (dut.pre_q[j].eta == u_sva.watch_eta_q) &&
                    (dut.pre_q[j].phi == u_sva.watch_phi_q) &&
                    (dut.pre_q[j].et3 == u_sva.watch_et3_q)) || (dut.pre_q[j] == u_sva.object_q));
          for (int k = j + 1; k < NUM_QUADS; k++) begin
            assert (!dut.pre_q[k].valid || ({dut.pre_q[j].eta, dut.pre_q[j].phi} !=
                                             {dut.pre_q[k].eta, dut.pre_q[k].phi}));
          end
        end
        for (int j = 0; j < NUM_QUADS - 1; j++) begin
          assert (!dut.pre_q[j+1].valid ||
                  (dut.pre_q[j].valid && (key(dut.pre_q[j]) > key(dut.pre_q[j+1]))));
        end
      end else if (started_d) begin
        assert (u_sva.count_q == count_d);
        assert (u_sva.ahead_q == ahead_d);
        assert (u_sva.seen_q == seen_d);
      end
    end
  end

  // Held entries that sort ahead of the watched candidate
  logic [COUNT_W-1:0] beat_count;

  always_comb begin
    beat_count = '0;
    for (int i = 0; i < NUM_OBJECTS; i++) begin
      beat_count = beat_count + COUNT_W'(
          dut.list_q[i].valid && (key(dut.list_q[i]) > {watch_et3_d, ~{watch_eta_d, watch_phi_d}}));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (dut.in_crossing_q == (active_q && (slot_q != LAST_SLOT)));
      assert (!dut.pre_valid_q || started_q);
      assert (dut.select_q.wp_mask == u_sva.mask_q);
      assert (dut.select_q.slots == u_sva.slots_q);
      assert (!u_sva.aborted_q);
      assert (32'(u_sva.ahead_q) + 32'(u_sva.seen_q) <= 32'(u_sva.count_q));
      assert (!dut.pre_first_q || (dut.pre_tag_q == u_sva.tag_q));
      assert (dut.pre_first_q || !started_d || (dut.list_tag_q == u_sva.tag_q));
      assert (dut.pre_first_q || !started_d || (dut.list_slots_q == u_sva.slots_q));
      assert (!started_d || started_q);
      assert (u_sva.due_q[0] == dut.pre_last_q);
      assert (u_sva.due_q[1] == dut.list_last_q);
      assert (u_sva.due_q[2] == dut.out_valid_q[0]);
      if (dut.list_last_q) begin
        assert (started_d);
        assert (u_sva.exp_count_q == count_d);
        assert (u_sva.exp_ahead_q == ahead_d);
        assert (u_sva.exp_seen_q == seen_d);
        assert (u_sva.exp_object_q == object_d);
        assert (u_sva.exp_mask_q == mask_d);
        assert (u_sva.exp_slots_q == slots_d);
        assert (u_sva.exp_eta_q == watch_eta_d);
        assert (u_sva.exp_phi_q == watch_phi_d);
        assert (u_sva.exp_et3_q == watch_et3_d);
        assert (u_sva.exp_tag_q == dut.list_tag_q);
      end
      if (started_d) begin
        assert (32'(dut.count_q) == 32'(count_d));
        for (int i = 0; i < NUM_OBJECTS; i++) begin
          assert (dut.list_q[i].valid == (32'(count_d) > i));
          assert (dut.list_q[i].valid || (dut.list_q[i] == '0));
          assert (!dut.list_q[i].valid || ((dut.list_q[i].wp_pass & mask_d) != '0));
          assert (!dut.list_q[i].valid || (dut.list_q[i].eta[SLOT_W-1:0] <= arrival_slot_d));
          assert (dut.list_q[i].et3[OBJ_ET_W-1:ET3_FREE_W] == '0);
          for (int j = i + 1; j < NUM_OBJECTS; j++) begin
            assert (!dut.list_q[j].valid ||
                    ({dut.list_q[i].eta, dut.list_q[i].phi} !=
                     {dut.list_q[j].eta, dut.list_q[j].phi}));
          end
          if (!seen_d) begin
            assert (!dut.list_q[i].valid || (dut.list_q[i].eta != watch_eta_d) ||
                    (dut.list_q[i].phi != watch_phi_d) || (dut.list_q[i].et3 != watch_et3_d));
          end
        end
        for (int i = 0; i < NUM_OBJECTS - 1; i++) begin
          assert (!dut.list_q[i+1].valid || (key(dut.list_q[i]) > key(dut.list_q[i+1])));
        end
        if (seen_d && (32'(ahead_d) < NUM_OBJECTS)) begin
          assert (dut.list_q[ahead_d[3:0]] == object_d);
        end
        assert (32'(ahead_d) + 32'(seen_d) <= 32'(count_d));
        assert (arrival_slot_d <= LAST_SLOT);
        assert (32'(beat_count) == ((32'(ahead_d) < NUM_OBJECTS) ? 32'(ahead_d) : NUM_OBJECTS));
      end
    end
  end

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (sorted.valid && sorted.overflow);
      cover (sorted.valid && u_sva.exp_seen_q && (u_sva.exp_ahead_q == 7'd3));
      cover (sorted.valid && (sorted.pass_count == 6'd5) && !sorted.overflow);
      cover (sorted.valid && sorted.overflow && (sorted.pass_count == 6'd5));
      cover (sorted.valid && (sorted.slots == '0) && !sorted.overflow);
    end
  end

endmodule
