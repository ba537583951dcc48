// Proof wrapper of the model store with one tree per bank.
module fv_model_store
  import mzg_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input mzg_timing_t               timing,
    input mzg_rbus_req_t             rbus_req,
    input logic                      xing_enter,
    input logic          [TAG_W-1:0] xing_tag,
    input logic                      swap_arm,
    input logic                      swap_cancel,
    input logic          [TAG_W-1:0] swap_target,
    input logic          [     10:0] watch_bit
);

  function automatic mzg_cfg_t proof_cfg();
    mzg_cfg_t cfg;
    cfg = MZG_CFG_DEFAULT;
    cfg.num_trees = 1;
    return cfg;
  endfunction

  localparam mzg_cfg_t CFG = proof_cfg();
  localparam int unsigned NUM_TREES = CFG.num_trees;
  localparam int unsigned NUM_NODES = num_nodes(CFG);
  localparam int unsigned NUM_LEAVES = num_leaves(CFG);
  localparam int unsigned LEAF_W = CFG.leaf_w;
  localparam int unsigned BANK_BITS = NUM_NODES * (FEAT_IDX_W + THRESH_W) + NUM_LEAVES * LEAF_W +
      NUM_WP * (SCORE_W + 1) + NUM_TREES;

  mzg_rbus_rsp_t                                       rbus_rsp;
  logic                                                bank_sel;
  logic                                                bank_valid;
  logic          [1:0][ NUM_NODES-1:0][FEAT_IDX_W-1:0] node_feature;
  logic          [1:0][ NUM_NODES-1:0][  THRESH_W-1:0] node_threshold;
  logic          [1:0][NUM_LEAVES-1:0][    LEAF_W-1:0] leaf;
  logic          [1:0][    NUM_WP-1:0][   SCORE_W-1:0] wp;
  logic          [1:0][ NUM_TREES-1:0]                 tree_class;
  logic          [1:0][    NUM_WP-1:0]                 wp_select;
  logic                                                swap_ready;
  logic                                                cancel_ready;
  logic                          [TAG_W-1:0]           pending_target;
  logic                                                check_fail;
  logic                                                swap_fired;
  logic                                                scrub_event;

  mzg_model_store #(
      .CFG(CFG)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .timing_i        (timing),
      .rbus_req_i      (rbus_req),
      .rbus_rsp_o      (rbus_rsp),
      .xing_enter_i    (xing_enter),
      .xing_tag_i      (xing_tag),
      .swap_arm_i      (swap_arm),
      .swap_cancel_i   (swap_cancel),
      .swap_target_i   (swap_target),
      .swap_ready_o    (swap_ready),
      .cancel_ready_o  (cancel_ready),
      .pending_target_o(pending_target),
      .bank_sel_o      (bank_sel),
      .bank_valid_o    (bank_valid),
      .node_feature_o  (node_feature),
      .node_threshold_o(node_threshold),
      .leaf_o          (leaf),
      .wp_o            (wp),
      .tree_class_o    (tree_class),
      .wp_select_o     (wp_select),
      .check_fail_o    (check_fail),
      .swap_fired_o    (swap_fired),
      .scrub_event_o   (scrub_event)
  );

  mzg_model_store_sva #(
      .CFG(CFG)
  ) u_sva (
      .clk             (clk),
      .rst_n           (rst_n),
      .orbit_len_i     (timing.orbit_len),
      .rbus_req_i      (rbus_req),
      .rbus_rsp_i      (rbus_rsp),
      .xing_enter_i    (xing_enter),
      .xing_tag_i      (xing_tag),
      .bank_sel_i      (bank_sel),
      .bank_valid_i    (bank_valid),
      .node_feature_i  (node_feature),
      .node_threshold_i(node_threshold),
      .leaf_i          (leaf),
      .wp_i            (wp),
      .tree_class_i    (tree_class),
      .wp_select_i     (wp_select),
      .swap_arm_i      (swap_arm),
      .swap_cancel_i   (swap_cancel),
      .swap_target_i   (swap_target),
      .swap_ready_i    (swap_ready),
      .cancel_ready_i  (cancel_ready),
      .pending_target_i(pending_target),
      .swap_fired_i    (swap_fired),
      .fire_i          (dut.fire),
      .active_i        (dut.active),
      .pending_i       (dut.pending),
      .target_i        (dut.target),
      .check_busy_i    (dut.check_busy_q),
      .sealed_i        (dut.sealed),
      .drain_i         (dut.drain_q),
      .read_accept_i   (dut.bank_read),
      .watch_bit_i     (watch_bit)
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
  logic                      past_valid_q;
  mzg_rbus_req_t             req_q;
  logic                      held_q;
  logic          [TAG_W-1:0] orbit_len_q;
  logic          [     10:0] watch_q;
  logic                      entered_q;
  logic          [TAG_W-1:0] last_tag_q;
  logic          [TAG_W-1:0] next_tag;

  assign next_tag = (last_tag_q + 1'b1 == timing.orbit_len) ? '0 : last_tag_q + 1'b1;

  always_ff @(posedge clk) begin
    past_valid_q <= !init_q;
    req_q        <= rbus_req;
    held_q       <= rbus_req.valid && !rbus_rsp.ready;
    orbit_len_q  <= timing.orbit_len;
    watch_q      <= watch_bit;
    if (init_q) begin
      entered_q <= 1'b0;
    end else if (xing_enter) begin
      entered_q  <= 1'b1;
      last_tag_q <= xing_tag;
    end
  end

  always_comb begin
    // Bus rule: valid is held with a stable request until ready, and is low in reset
    if (!rst_n) begin
      assume (!rbus_req.valid);
    end
    if (past_valid_q && held_q) begin
      assume (rbus_req == req_q);
    end

    // Swap unit rule: an arm or a cancel only when the store is ready for it, and never while
    // the window has a request open on this store
    if (!rst_n || rbus_req.valid) begin
      assume (!swap_arm && !swap_cancel);
    end
    if (swap_arm) begin
      assume (swap_ready && (swap_target < timing.orbit_len));
    end
    if (swap_cancel) begin
      assume (cancel_ready);
    end

    // Timing in force does not change, and crossings enter in orbit order
    assume (timing.orbit_len != '0);
    if (past_valid_q) begin
      assume (timing.orbit_len == orbit_len_q);
      assume (watch_bit == watch_q);
    end
    assume (32'(watch_bit) < BANK_BITS);
    if (xing_enter) begin
      assume (xing_tag < timing.orbit_len);
      if (entered_q) begin
        assume (xing_tag == next_tag);
      end
    end
  end

  // INDUCTION HELPERS
  // The seal check is longer than the drain, so a drain never overlaps a sealed shadow, a
  // pending swap or the end of a scan. Between entries, the misses so far plus the entries
  // still to come before the target never exceed one orbit.
  localparam int unsigned DRAIN = drain_cycles(CFG);

  logic [TAG_W-1:0] gap;
  logic [4:0] host_steps;  // host reads in the read mux steps

  assign host_steps = dut.step_valid_q & ~dut.step_scan_q;

  assign gap = (dut.target > last_tag_q) ? dut.target - last_tag_q - 1'b1 :
      dut.target + timing.orbit_len - last_tag_q - 1'b1;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!dut.check_busy_q || !dut.pending);
      assert (!dut.check_busy_q || !dut.sealed);
      assert (!dut.scan_issue_q || dut.check_busy_q);
      assert ((dut.step_last_q & ~(dut.step_valid_q & dut.step_scan_q)) == '0);
      if (dut.check_busy_q && !dut.scan_issue_q) begin
        assert ((dut.step_last_q != '0) && ((dut.step_last_q & (dut.step_last_q - 1'b1)) == '0));
      end else begin
        assert (dut.step_last_q == '0);
      end
      // A host read is in the mux steps exactly while the bus waits for it
      assert (dut.bus_state_q != 2'd3);
      if (dut.bus_state_q == 2'd1) begin  // BUS_READ
        assert ((host_steps != '0) && ((host_steps & (host_steps - 1'b1)) == '0));
      end else begin
        assert (host_steps == '0);
      end
      assert (u_sva.read_accept_q == host_steps[0]);
      assert (32'(dut.drain_q) <= DRAIN);
      if (dut.drain_q != '0) begin
        assert (!dut.sealed && !dut.pending);
        assert (dut.step_last_q == '0);
        assert (!dut.check_busy_q ||
                (dut.scan_issue_q && (32'(dut.scan_addr_q) + 32'(dut.drain_q) < DRAIN)));
      end
      if (dut.pending && (u_sva.misses_q != '0)) begin
        assert (entered_q);
        assert (dut.target != last_tag_q);
        assert (32'(u_sva.misses_q) + 32'(gap) < 32'(timing.orbit_len));
      end
      if (entered_q) begin
        assert (last_tag_q < timing.orbit_len);
      end
      if (dut.pending) begin
        assert (dut.target < timing.orbit_len);
      end
    end
  end

  // REACHABILITY
  // A seal takes a scan of the whole image, longer than the cover depth, so no arm, cancel or
  // fire is reachable here. The simulator form counts those events instead.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (u_sva.bank_changed != '0);
      cover (u_sva.write_rsp && rbus_rsp.err && dut.check_busy_q);
      cover (u_sva.read_rsp && (rbus_rsp.rdata[THRESH_W+FEAT_IDX_W] != 1'b0));
      cover (u_sva.read_rsp && (rbus_rsp.rdata[SCORE_W] != 1'b0) && (rbus_req.addr >= 14'h3E0));
      cover (rbus_rsp.ready && rbus_rsp.err && (rbus_req.addr == 14'h804));
      cover (xing_enter && entered_q && bank_sel == u_sva.active_now);
    end
  end

endmodule
