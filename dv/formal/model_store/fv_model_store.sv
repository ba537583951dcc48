// Proof wrapper of the model store with one depth-3 tree per bank.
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
    input logic          [     10:0] watch_addr,
    input logic          [      4:0] watch_pos
);

  function automatic mzg_cfg_t proof_cfg();
    mzg_cfg_t cfg;
    cfg = MZG_CFG_DEFAULT;
    cfg.num_trees = 1;
    cfg.tree_depth = 3;
    return cfg;
  endfunction

  localparam mzg_cfg_t CFG = proof_cfg();
  localparam int unsigned NUM_TREES = CFG.num_trees;
  localparam int unsigned NUM_NODES = num_nodes(CFG);
  localparam int unsigned NUM_LEAVES = num_leaves(CFG);
  localparam int unsigned LEAF_W = CFG.leaf_w;
  localparam int unsigned WP_BASE = 'h3E0;
  localparam int unsigned LEAF_BASE = 'h400;
  localparam int unsigned IMAGE_WORDS = NUM_NODES + NUM_WP + NUM_LEAVES;
  localparam int unsigned PASS = 2 * IMAGE_WORDS;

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
      .scrub_event_i   (scrub_event),
      .fire_i          (dut.fire),
      .active_i        (dut.active),
      .pending_i       (dut.pending),
      .target_i        (dut.target),
      .sealed_i        (dut.sealed),
      .scrub_enable_i  (dut.scrub_enable),
      .scrub_pointer_i (dut.scrub_pointer),
      .check_busy_i    (dut.check_busy_q),
      .check_done_i    (dut.check_done),
      .check_pass_i    (dut.check_pass),
      .drain_i         (dut.drain_q),
      .read_accept_i   (dut.bank_read),
      .copy_feature_i  (dut.copy_feature),
      .copy_threshold_i(dut.copy_threshold),
      .copy_leaf_i     (dut.copy_leaf),
      .copy_wp_i       (dut.copy_wp),
      .copy_class_i    (dut.copy_class),
      .copy_select_i   (dut.copy_select),
      .copy_state_i    (dut.copy_state),
      .visit_group_i   (dut.visit_group),
      .visit_word_i    (dut.visit_word),
      .watch_addr_i    (watch_addr),
      .watch_pos_i     (watch_pos)
  );

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init_q);
  end

  // WATCHED BIT
  // Any bit of any image word, the same in both banks and held from reset
  localparam int unsigned WORD_BITS = THRESH_W + FEAT_IDX_W + 1;
  localparam int unsigned TREE_NODES = (1 << CFG.tree_depth) - 1;

  logic [WORD_BITS-1:0] watch_mask;

  always_comb begin
    watch_mask = '0;
    if (32'(watch_addr) < NUM_NODES) begin
      watch_mask = (32'(watch_addr) % TREE_NODES == 0) ? '1 : WORD_BITS'((1 << (WORD_BITS - 1)) - 1);
    end else if ((32'(watch_addr) >= WP_BASE) && (32'(watch_addr) < WP_BASE + NUM_WP)) begin
      watch_mask = WORD_BITS'((1 << (SCORE_W + 1)) - 1);
    end else if ((32'(watch_addr) >= LEAF_BASE) && (32'(watch_addr) < LEAF_BASE + NUM_LEAVES)) begin
      watch_mask = WORD_BITS'((1 << LEAF_W) - 1);
    end
  end

  // ENVIRONMENT
  logic                      past_valid_q;
  mzg_rbus_req_t             req_q;
  logic                      held_q;
  logic          [TAG_W-1:0] orbit_len_q;
  logic          [     10:0] watch_addr_q;
  logic          [      4:0] watch_pos_q;
  logic                      entered_q;
  logic          [TAG_W-1:0] last_tag_q;
  logic          [TAG_W-1:0] next_tag;

  assign next_tag = (last_tag_q + 1'b1 == timing.orbit_len) ? '0 : last_tag_q + 1'b1;

  always_ff @(posedge clk) begin
    past_valid_q <= !init_q;
    req_q        <= rbus_req;
    held_q       <= rbus_req.valid && !rbus_rsp.ready;
    orbit_len_q  <= timing.orbit_len;
    watch_addr_q <= watch_addr;
    watch_pos_q  <= watch_pos;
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

    // Swap unit rule: a cancel only when the store is ready for it, and neither an arm nor a
    // cancel while the window has a request open on this store. An arm may come in any other
    // cycle, as from an upset decision register, and the store's guard must ignore it unless
    // the shadow is sealed with no swap pending.
    if (!rst_n || rbus_req.valid) begin
      assume (!swap_arm && !swap_cancel);
    end
    if (swap_arm) begin
      assume (swap_target < timing.orbit_len);
    end
    if (swap_cancel) begin
      assume (cancel_ready);
    end

    // Upset model: injections through MODEL_INJECT, any number into the state and into other
    // bits, and at most one into the watched bit of each bank between two visits or writes of
    // its word
    assume (u_sva.upset_rule_ok);

    // Timing in force does not change, and crossings enter in orbit order
    assume (timing.orbit_len != '0);
    if (past_valid_q) begin
      assume (timing.orbit_len == orbit_len_q);
      assume (watch_addr == watch_addr_q);
      assume (watch_pos == watch_pos_q);
    end
    assume ((32'(watch_pos) < WORD_BITS) && watch_mask[watch_pos]);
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
                (dut.scan_issue_q && (pass_place({1'b0, dut.scan_addr_q}) + 32'(dut.drain_q) < DRAIN)));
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

  // WINDOW INDUCTION HELPERS
  // A register access is answered in the cycle after it was taken, with its request still
  // held, and a write, an injection or a MODEL_SCRUB write takes effect from the registers the
  // store loaded from that request
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert ((dut.bus_state_q == 2'd2) == rbus_rsp.ready);  // BUS_DONE
      if (dut.bus_state_q != 2'd0) begin
        assert (past_valid_q && held_q);
      end
      if (dut.bus_state_q == 2'd1) begin  // BUS_READ
        assert (!rbus_req.write && u_sva.bank_word);
      end
      assert (dut.write_valid_q == u_sva.write_ok);
      if (dut.write_valid_q) begin
        assert ((dut.write_addr_q == rbus_req.addr[10:0]) && (dut.write_bank_q == !dut.active));
      end
      assert ((dut.inject_word_q || dut.inject_state_q) == u_sva.inject_ok);
      if (u_sva.inject_ok) begin
        assert ((dut.inject_state_q == rbus_req.wdata[31]) &&
                (dut.inject_index_q == rbus_req.wdata[10:0]) &&
                (dut.inject_bit_q == rbus_req.wdata[20:16]) &&
                (dut.inject_copy_q == rbus_req.wdata[25:24]));
      end
      assert (dut.scrub_write_q == u_sva.scrub_write);
      if (dut.scrub_write_q) begin
        assert (dut.scrub_data_q == rbus_req.wdata[0]);
      end
      assert (dut.g_copy[0].u_copy.write_valid_q == dut.write_valid_q);
      assert (dut.g_copy[1].u_copy.write_valid_q == dut.write_valid_q);
      assert (dut.g_copy[2].u_copy.write_valid_q == dut.write_valid_q);
      assert (dut.g_copy[0].u_copy.inject_valid_q == (dut.inject_word_q && (dut.inject_copy_q == 2'd0)));
      assert (dut.g_copy[1].u_copy.inject_valid_q == (dut.inject_word_q && (dut.inject_copy_q == 2'd1)));
      assert (dut.g_copy[2].u_copy.inject_valid_q == (dut.inject_word_q && (dut.inject_copy_q == 2'd2)));
      if (dut.write_valid_q) begin
        assert ((dut.g_copy[0].u_copy.write_bank_q == dut.write_bank_q) &&
                (dut.g_copy[0].u_copy.write_addr_q == dut.write_addr_q) &&
                (dut.g_copy[0].u_copy.write_data_q == rbus_req.wdata[WORD_BITS-1:0]));
        assert ((dut.g_copy[1].u_copy.write_bank_q == dut.write_bank_q) &&
                (dut.g_copy[1].u_copy.write_addr_q == dut.write_addr_q) &&
                (dut.g_copy[1].u_copy.write_data_q == rbus_req.wdata[WORD_BITS-1:0]));
        assert ((dut.g_copy[2].u_copy.write_bank_q == dut.write_bank_q) &&
                (dut.g_copy[2].u_copy.write_addr_q == dut.write_addr_q) &&
                (dut.g_copy[2].u_copy.write_data_q == rbus_req.wdata[WORD_BITS-1:0]));
      end
      if (dut.inject_word_q) begin
        assert ((dut.g_copy[0].u_copy.inject_bank_q == rbus_req.wdata[11]) &&
                (dut.g_copy[0].u_copy.inject_addr_q == rbus_req.wdata[10:0]) &&
                (dut.g_copy[0].u_copy.inject_mask_q == WORD_BITS'(1) << rbus_req.wdata[20:16]));
        assert ((dut.g_copy[1].u_copy.inject_bank_q == rbus_req.wdata[11]) &&
                (dut.g_copy[1].u_copy.inject_addr_q == rbus_req.wdata[10:0]) &&
                (dut.g_copy[1].u_copy.inject_mask_q == WORD_BITS'(1) << rbus_req.wdata[20:16]));
        assert ((dut.g_copy[2].u_copy.inject_bank_q == rbus_req.wdata[11]) &&
                (dut.g_copy[2].u_copy.inject_addr_q == rbus_req.wdata[10:0]) &&
                (dut.g_copy[2].u_copy.inject_mask_q == WORD_BITS'(1) << rbus_req.wdata[20:16]));
      end
    end
  end

  // SCRUB INDUCTION HELPERS
  // The reference pointer stays in the image and its two delayed copies follow it. Each bank's
  // watched bit has at most one copy apart from the value last written, and only after an
  // injection since the last visit or write of its word. The cycles counted since the last
  // visit of the watched word follow from the place of the visited pointer in the pass.
  function automatic int unsigned pass_place(logic [11:0] pointer);
    int unsigned addr;
    addr = 32'(pointer[10:0]);
    if (addr >= LEAF_BASE) begin
      addr = addr - LEAF_BASE + NUM_NODES + NUM_WP;
    end else if (addr >= WP_BASE) begin
      addr = addr - WP_BASE + NUM_NODES;
    end
    return 32'(pointer[11]) * IMAGE_WORDS + addr;
  endfunction

  // Steps from the word after place first to place last, round the pass
  function automatic int unsigned pass_distance(int unsigned first, int unsigned last);
    return (last > first) ? last - first - 1 : last + PASS - first - 1;
  endfunction

  `include "fv_image_order.svh"

  logic [1:0] seen_q;

  always_ff @(posedge clk) begin
    if (init_q) begin
      seen_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (u_sva.watch_visit[b]) begin
          seen_q[b] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (dut.u_scrub.visit_on_q == u_sva.visit_on_q);
      assert (dut.u_scrub.visit_pointer_q[0] == u_sva.visit_pointer_q[0]);
      assert (dut.u_scrub.visit_pointer_q[1] == u_sva.visit_pointer_q[1]);
      assert (in_image(u_sva.pointer_q));
      assert (in_image(u_sva.visit_pointer_q[0]));
      assert (in_image(u_sva.visit_pointer_q[1]));
      assert (u_sva.pointer_q == (u_sva.visit_on_q[0] ?
          pointer_step(u_sva.visit_pointer_q[0]) : u_sva.visit_pointer_q[0]));
      assert (u_sva.visit_pointer_q[0] == (u_sva.visit_on_q[1] ?
          pointer_step(u_sva.visit_pointer_q[1]) : u_sva.visit_pointer_q[1]));
      for (int b = 0; b < 2; b++) begin
        if (u_sva.watch_copy[b] != {3{u_sva.written_q[b]}}) begin
          assert (u_sva.upset_q[b]);
          assert (((u_sva.watch_copy[b] ^ {3{u_sva.written_q[b]}}) &
                   ((u_sva.watch_copy[b] ^ {3{u_sva.written_q[b]}}) - 1'b1)) == '0);
        end
        if (seen_q[b]) begin
          assert (32'(u_sva.gap_q[b]) == pass_distance(pass_place({1'(b), watch_addr}),
                                                        pass_place(u_sva.visit_pointer)));
        end else begin
          assert (32'(u_sva.gap_q[b]) == pass_place(u_sva.visit_pointer));
          assert (pass_place(u_sva.visit_pointer) <= pass_place({1'(b), watch_addr}));
        end
      end
    end
  end

  // REACHABILITY
  // A seal takes a scan of the whole image, longer than the cover depth, so no arm, cancel or
  // fire is reachable here. Nor is a write landing on its word's visit, because the shadow bank
  // after reset is bank 1, which the pointer reaches after all of bank 0. The simulator form
  // counts those events instead.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (u_sva.bank_changed != '0);
      cover (u_sva.write_rsp && rbus_rsp.err && dut.check_busy_q);
      cover (u_sva.read_rsp && (rbus_rsp.rdata[THRESH_W+FEAT_IDX_W] != 1'b0));
      cover (u_sva.read_rsp && (rbus_rsp.rdata[SCORE_W] != 1'b0) && (rbus_req.addr >= 14'h3E0));
      cover (rbus_rsp.ready && rbus_rsp.err && (rbus_req.addr == 14'h804));
      cover (xing_enter && entered_q && bank_sel == u_sva.active_now);
      cover (u_sva.watch_visit[0] && (u_sva.watch_copy[0] != '0) && (u_sva.watch_copy[0] != '1));
      cover (u_sva.kept_q && u_sva.kept_injected_q);
      cover (u_sva.state_apart && !dut.pending);
      cover (swap_arm && !u_sva.arm_guard);
      cover (scrub_event);
      cover (!dut.scrub_enable && u_sva.visit_on_q[0]);
      cover (u_sva.read_rsp && (rbus_req.addr[10:0] == watch_addr) && (rbus_rsp.rdata != '0));
    end
  end

endmodule
