// Crossings with joint and single swaps, cancels and flushes through both ensembles and lists.
module tb_crossing_sva
  import mzg_pkg::*;
#(
    parameter int unsigned CYCLES = 50000,
    parameter int unsigned ORBIT  = 7
);

  localparam mzg_cfg_t CFG = MZG_CFG_DEFAULT;
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned NUM_TREES = CFG.num_trees;
  localparam int unsigned NUM_NODES = num_nodes(CFG);
  localparam int unsigned NUM_LEAVES = num_leaves(CFG);
  localparam int unsigned LEAF_W = CFG.leaf_w;
  localparam int unsigned SLOTS = CFG.seeds_per_quad;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES * 4;
  localparam logic [13:0] BANK_BASE[NUM_ENSEMBLES] = '{14'h1000, 14'h2800};
  localparam logic [13:0] REG_BASE[NUM_ENSEMBLES] = '{14'h1800, 14'h1C00};
  localparam int unsigned REG_STATUS = 0;
  localparam int unsigned REG_EXPECTED = 1;
  localparam int unsigned REG_CHECK = 2;
  localparam int unsigned REG_COMPUTED = 3;
  localparam logic [13:0] REG_SWAP = 14'h1804;
  localparam logic [13:0] REG_CANCEL = 14'h1805;
  localparam int unsigned STATUS_BUSY = 3;
  localparam int unsigned MASK_LSB = 16;
  localparam int unsigned CANCEL_BIT = 31;

  logic                                  clk;
  logic                                  rst_n;
  mzg_timing_t                           timing;
  mzg_rbus_req_t                         rbus_req;
  mzg_rbus_rsp_t                         rbus_rsp;
  mzg_cand_t                             cand          [NUM_QUADS];
  logic                                  crossing_enter;
  mzg_rbus_req_t                         store_req     [NUM_ENSEMBLES];
  mzg_rbus_rsp_t                         store_rsp     [NUM_ENSEMBLES];
  logic          [NUM_ENSEMBLES-1:0]     swap_ready;
  logic          [NUM_ENSEMBLES-1:0]     cancel_ready;
  logic          [        TAG_W-1:0]     pending_target[NUM_ENSEMBLES];
  mzg_rbus_rsp_t                         window_rsp;
  logic          [NUM_ENSEMBLES-1:0]     swap_arm;
  logic          [NUM_ENSEMBLES-1:0]     swap_cancel;
  logic          [        TAG_W-1:0]     swap_target;
  logic          [NUM_ENSEMBLES-1:0]     seal_fail;
  logic          [NUM_ENSEMBLES-1:0]     swap_fired;
  logic          [NUM_ENSEMBLES-1:0]     scrub_event;
  logic          [NUM_ENSEMBLES-1:0]     bank_sel;
  mzg_score_t                            score         [NUM_ENSEMBLES][NUM_QUADS];
  mzg_sorted_t                           sorted        [NUM_ENSEMBLES];
  logic          [                1:0]   wp_sel = '0;
  logic          [NUM_WP-1:0]            wp_mask1 = '0;
  logic          [SPLIT_W-1:0]           split = '0;
  logic [NUM_ENSEMBLES-1:0][NUM_WP-1:0]  list_wp_mask;
  logic [NUM_ENSEMBLES-1:0][SPLIT_W-1:0] list_slots;

  assign crossing_enter = cand[0].active && (cand[0].slot == '0) && !timing.flush;

  mzg_model_swap #(
      .CFG(CFG)
  ) u_model_swap (
      .clk           (clk),
      .rst_n         (rst_n),
      .timing_i      (timing),
      .rbus_req_i      (rbus_req),
      .rbus_rsp_o      (rbus_rsp),
      .store_req_o     (store_req),
      .store_rsp_i     (store_rsp),
      .xing_enter_i    (crossing_enter),
      .xing_tag_i      (cand[0].tag),
      .swap_ready_i    (swap_ready),
      .cancel_ready_i  (cancel_ready),
      .pending_target_i(pending_target),
      .swap_arm_o      (swap_arm),
      .swap_cancel_o   (swap_cancel),
      .swap_target_o   (swap_target)
  );

  // The window's answer as the register file merges it
  always_comb begin
    window_rsp = rbus_rsp;
    for (int e = 0; e < NUM_ENSEMBLES; e++) begin
      if (store_rsp[e].ready) begin
        window_rsp = store_rsp[e];
      end
    end
  end

  for (genvar ensemble = 0; ensemble < NUM_ENSEMBLES; ensemble++) begin : g_ensemble
    logic                                                 bank_valid;
    logic [NUM_BANKS-1:0][ NUM_NODES-1:0][FEAT_IDX_W-1:0] node_feature;
    logic [NUM_BANKS-1:0][ NUM_NODES-1:0][  THRESH_W-1:0] node_threshold;
    logic [NUM_BANKS-1:0][NUM_LEAVES-1:0][    LEAF_W-1:0] leaf_value;
    logic [NUM_BANKS-1:0][    NUM_WP-1:0][   SCORE_W-1:0] working_point;
    logic [NUM_BANKS-1:0][ NUM_TREES-1:0]                 tree_class;
    logic [NUM_BANKS-1:0][    NUM_WP-1:0]                 wp_select;
    logic [NUM_TREES-1:0]                                 node_bank  [NUM_QUADS];
    logic [NUM_TREES-1:0]                                 leaf_bank  [NUM_QUADS];

    mzg_model_store #(
        .CFG(CFG)
    ) u_model_store (
        .clk             (clk),
        .rst_n           (rst_n),
        .timing_i        (timing),
        .rbus_req_i      (store_req[ensemble]),
        .rbus_rsp_o      (store_rsp[ensemble]),
        .xing_enter_i    (crossing_enter),
        .xing_tag_i      (cand[0].tag),
        .swap_arm_i      (swap_arm[ensemble]),
        .swap_cancel_i   (swap_cancel[ensemble]),
        .swap_target_i   (swap_target),
        .swap_ready_o    (swap_ready[ensemble]),
        .cancel_ready_o  (cancel_ready[ensemble]),
        .pending_target_o(pending_target[ensemble]),
        .bank_sel_o      (bank_sel[ensemble]),
        .bank_valid_o    (bank_valid),
        .node_feature_o  (node_feature),
        .node_threshold_o(node_threshold),
        .leaf_o          (leaf_value),
        .wp_o            (working_point),
        .tree_class_o    (tree_class),
        .wp_select_o     (wp_select),
        .check_fail_o    (seal_fail[ensemble]),
        .swap_fired_o    (swap_fired[ensemble]),
        .scrub_event_o   (scrub_event[ensemble])
    );

    for (genvar engine = 0; engine < NUM_QUADS; engine++) begin : g_engine
      mzg_tree_engine #(
          .CFG(CFG)
      ) u_tree_engine (
          .clk             (clk),
          .rst_n           (rst_n),
          .timing_i        (timing),
          .cand_i          (cand[engine]),
          .bank_sel_i      (bank_sel[ensemble]),
          .bank_valid_i    (bank_valid),
          .node_feature_i  (node_feature),
          .node_threshold_i(node_threshold),
          .leaf_i          (leaf_value),
          .wp_i            (working_point),
          .tree_class_i    (tree_class),
          .wp_select_i     (wp_select),
          .score_o         (score[ensemble][engine])
      );

      assign node_bank[engine] = u_tree_engine.node_bank_q;
      assign leaf_bank[engine] = u_tree_engine.leaf_bank_q;
    end

    mzg_sorter #(
        .CFG(CFG)
    ) u_sorter (
        .clk      (clk),
        .rst_n    (rst_n),
        .timing_i (timing),
        .score_i  (score[ensemble]),
        .wp_mask_i(list_wp_mask[ensemble]),
        .slots_i  (list_slots[ensemble]),
        .sorted_o (sorted[ensemble])
    );

    // CHECKER
    mzg_crossing_sva #(
        .CFG(CFG)
    ) u_sva (
        .clk             (clk),
        .rst_n           (rst_n),
        .flush_i         (timing.flush),
        .bank_sel_i      (bank_sel[ensemble]),
        .bank_valid_i    (bank_valid),
        .node_feature_i  (node_feature),
        .node_threshold_i(node_threshold),
        .leaf_i          (leaf_value),
        .wp_i            (working_point),
        .tree_class_i    (tree_class),
        .wp_select_i     (wp_select),
        .cand_i          (cand),
        .node_bank_i     (node_bank),
        .leaf_bank_i     (leaf_bank),
        .score_i         (score[ensemble]),
        .sorted_i        (sorted[ensemble])
    );
  end

  logic [NUM_ENSEMBLES-1:0] swap_pending;
  logic [        TAG_W-1:0] swap_target_held[NUM_ENSEMBLES];

  assign swap_pending[0] = g_ensemble[0].u_model_store.pending;
  assign swap_pending[1] = g_ensemble[1].u_model_store.pending;
  assign swap_target_held[0] = g_ensemble[0].u_model_store.target;
  assign swap_target_held[1] = g_ensemble[1].u_model_store.target;

  logic [NUM_ENSEMBLES-1:0] store_check_busy;
  logic [NUM_ENSEMBLES-1:0] store_sealed;
  localparam int unsigned READ_STEPS = 5;  // the store's read mux steps
  logic [NUM_ENSEMBLES-1:0] store_scan_issue;
  logic [READ_STEPS-1:0] store_step_last [NUM_ENSEMBLES];
  logic [READ_STEPS-1:0] store_step_scan [NUM_ENSEMBLES];
  logic [              1:0] store_bus_state[NUM_ENSEMBLES];

  assign store_check_busy[0]  = g_ensemble[0].u_model_store.check_busy_q;
  assign store_check_busy[1]  = g_ensemble[1].u_model_store.check_busy_q;
  assign store_sealed[0]      = g_ensemble[0].u_model_store.sealed;
  assign store_sealed[1]      = g_ensemble[1].u_model_store.sealed;
  assign store_scan_issue[0] = g_ensemble[0].u_model_store.scan_issue_q;
  assign store_scan_issue[1] = g_ensemble[1].u_model_store.scan_issue_q;
  assign store_step_last[0] = g_ensemble[0].u_model_store.step_last_q;
  assign store_step_last[1] = g_ensemble[1].u_model_store.step_last_q;
  assign store_step_scan[0] = g_ensemble[0].u_model_store.step_valid_q &
      g_ensemble[0].u_model_store.step_scan_q;
  assign store_step_scan[1] = g_ensemble[1].u_model_store.step_valid_q &
      g_ensemble[1].u_model_store.step_scan_q;
  assign store_bus_state[0]   = g_ensemble[0].u_model_store.bus_state_q;
  assign store_bus_state[1]   = g_ensemble[1].u_model_store.bus_state_q;

  assign list_wp_mask[0] = NUM_WP'(1) << wp_sel;
  assign list_wp_mask[1] = wp_mask1;
  assign list_slots[0]   = SPLIT_W'(NUM_OBJECTS) - split;
  assign list_slots[1]   = split;

  mzg_joint_swap_sva u_joint_sva (
      .clk           (clk),
      .rst_n         (rst_n),
      .swap_ready_i  (swap_ready),
      .cancel_ready_i(cancel_ready),
      .swap_arm_i    (swap_arm),
      .swap_cancel_i (swap_cancel),
      .swap_fired_i  (swap_fired),
      .bank_sel_i    (bank_sel),
      .pending_i     (swap_pending),
      .target_i      (swap_target_held),
      .check_busy_i  (store_check_busy),
      .sealed_i      (store_sealed),
      .scan_issue_i  (store_scan_issue),
      .step_last_i   (store_step_last),
      .step_scan_i   (store_step_scan),
      .bus_state_i   (store_bus_state),
      .window_state_i(u_model_swap.state_q),
      .forward_i     (u_model_swap.store_valid_q),
      .sorted_i      (sorted)
  );

  // CLOCK AND WATCHDOG
  int unsigned cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: stimulus still running after %0d cycles", cycle);
    end
  end

  // TIMING
  // The timing starts in the first cycle after reset, and now and then a marker re-times with
  // a new ALIGN_DEPTH, the flush coming with phase 0 of the new crossing 0.
  logic                  retime_marker;
  logic [WORD_IDX_W-1:0] next_depth;
  int unsigned           flushes = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retime_marker <= 1'b0;
    end else begin
      retime_marker <= ($urandom_range(599) == 0);
    end
  end

  always @(posedge clk) begin
    next_depth <= WORD_IDX_W'($urandom_range(15));
    flushes <= flushes + 32'(rst_n && timing.flush);
  end

  fv_timing u_timing (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (1'b1),
      .retime    (retime_marker),
      .next_depth(next_depth),
      .next_orbit(TAG_W'(ORBIT)),
      .timing_o  (timing)
  );

  // CROSSINGS
  // Slot n of crossing N enters the engines in cycle P(N) + ALIGN_DEPTH + ENTRY_OFFSET + n, as
  // behind the feature stage of the full block, so the sorter sees it ARRIVAL_OFFSET cycles
  // after P(N) + ALIGN_DEPTH. A flush drops every crossing not yet entered.
  localparam int unsigned ARRIVAL_OFFSET = FRAME_WORDS - 1 + cluster_event_delay(CFG)
      + CFG.feature_stages + CFG.tree_stages;
  localparam int unsigned ENTRY_OFFSET = ARRIVAL_OFFSET - CFG.tree_stages;
  localparam int unsigned PLAN_LEN = MAX_SKEW + ENTRY_OFFSET + SLOTS;

  typedef struct packed {
    logic              active;
    logic [SLOT_W-1:0] slot;
    logic [ TAG_W-1:0] tag;
  } plan_t;

  plan_t       plan[PLAN_LEN];  // entry k is due k + 1 cycles from now
  int unsigned depth;

  assign depth = (32'(timing.align_depth) > MAX_SKEW) ? MAX_SKEW : 32'(timing.align_depth);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < PLAN_LEN; k++) begin
        plan[k] = '0;
      end
      for (int q = 0; q < NUM_QUADS; q++) begin
        cand[q] <= '0;
      end
      wp_sel <= '0;
      wp_mask1 <= '0;
      split <= '0;
    end else begin
      if (timing.flush) begin
        for (int k = 0; k < PLAN_LEN; k++) begin
          plan[k] = '0;
        end
      end
      if (timing.crossing_start) begin
        for (int n = 0; n < SLOTS; n++) begin
          plan[depth+ENTRY_OFFSET+n-1] = '{active: 1'b1, slot: SLOT_W'(n), tag: timing.crossing};
        end
      end

      for (int q = 0; q < NUM_QUADS; q++) begin
        cand[q] <= '0;
        cand[q].eta <= ETA_W'($urandom);
        cand[q].phi <= PHI_W'($urandom);
        for (int f = 0; f < NUM_FEATURES; f++) begin
          cand[q].features[f] <= FEATURE_W'($urandom);
        end
        if (plan[0].active) begin
          cand[q].valid  <= $urandom_range(3) != 0;
          cand[q].active <= 1'b1;
          cand[q].slot   <= plan[0].slot;
          cand[q].tag    <= plan[0].tag;
        end
      end

      for (int k = 0; k < PLAN_LEN - 1; k++) begin
        plan[k] = plan[k+1];
      end
      plan[PLAN_LEN-1] = '0;
      wp_sel <= 2'($urandom);
      if ($urandom_range(99) == 0) begin
        wp_mask1 <= NUM_WP'($urandom);
        split <= SPLIT_W'($urandom_range(NUM_OBJECTS));
      end
    end
  end

  // BUS MASTER
  task automatic access (input logic write, input logic [13:0] addr, input logic [31:0] wdata,
                         output logic [31:0] rdata, output logic err);
    rbus_req.valid <= 1'b1;
    rbus_req.write <= write;
    rbus_req.addr  <= addr;
    rbus_req.wdata <= wdata;
    do begin
      @(posedge clk);
    end while (!window_rsp.ready);
    rdata = window_rsp.rdata;
    err   = window_rsp.err;
    rbus_req.valid <= 1'b0;
    @(posedge clk);
  endtask

  function automatic logic [10:0] random_bank_word();
    unique case ($urandom_range(2))
      0: return 11'($urandom_range(NUM_NODES - 1));
      1: return 11'('h3E0 + $urandom_range(NUM_WP - 1));
      default: return 11'('h400 + $urandom_range(NUM_LEAVES - 1));
    endcase
  endfunction

  function automatic logic [13:0] reg_addr(int unsigned ensemble, int unsigned index);
    return REG_BASE[ensemble] + 14'(index);
  endfunction

  task automatic wait_check_done(int unsigned ensemble);
    logic [31:0] rdata;
    logic        err;
    do begin
      access (1'b0, reg_addr(ensemble, REG_STATUS), '0, rdata, err);
    end while (rdata[STATUS_BUSY]);
  endtask

  // Check once to learn the image CRC, then check against it so that the shadow is sealed
  task automatic seal(int unsigned ensemble);
    logic [31:0] rdata;
    logic        err;
    access (1'b1, reg_addr(ensemble, REG_CHECK), '0, rdata, err);
    wait_check_done(ensemble);
    access (1'b0, reg_addr(ensemble, REG_COMPUTED), '0, rdata, err);
    access (1'b1, reg_addr(ensemble, REG_EXPECTED), rdata, rdata, err);
    access (1'b1, reg_addr(ensemble, REG_CHECK), '0, rdata, err);
    wait_check_done(ensemble);
  endtask

  // Random contents in every word of the shadow, so that the two banks give different scores.
  // Class bits and selects come from the random words too.
  task automatic fill_shadow(int unsigned ensemble);
    logic [31:0] rdata;
    logic        err;
    for (int n = 0; n < NUM_NODES; n++) begin
      access (1'b1, BANK_BASE[ensemble] + 14'(n), $urandom, rdata, err);
    end
    for (int k = 0; k < NUM_WP; k++) begin
      access (1'b1, BANK_BASE[ensemble] + 14'('h3E0 + k), $urandom, rdata, err);
    end
    for (int l = 0; l < NUM_LEAVES; l++) begin
      access (1'b1, BANK_BASE[ensemble] + 14'('h400 + l), $urandom, rdata, err);
    end
  endtask

  function automatic logic [31:0] swap_word(logic cancel, logic [1:0] mask, int unsigned target);
    logic [31:0] word;
    word = 32'(target);
    word[MASK_LSB+:NUM_ENSEMBLES] = mask;
    word[CANCEL_BIT] = cancel;
    return word;
  endfunction

  task automatic joint_swap_and_wait();
    logic [31:0] rdata;
    logic        err;
    access (1'b1, REG_SWAP, swap_word(1'b0, 2'b11, $urandom_range(ORBIT - 1)), rdata, err);
    if (err) begin
      $fatal(1, "joint swap of two sealed shadows refused");
    end
    wait_joint_fire();
  endtask

  int unsigned joint_swaps = 0;

  // Both stores fire for one crossing, which comes within an orbit unless flushes intervene
  task automatic wait_joint_fire();
    int unsigned waited;
    waited = 0;
    while (!(&swap_fired) && waited < 8 * ORBIT * FRAME_WORDS) begin
      @(posedge clk);
      waited++;
    end
    if (!(&swap_fired)) begin
      $error("joint swap did not fire in both stores within %0d cycles", waited);
      u_joint_sva.failures++;
    end
  endtask

  task automatic random_operation();
    logic        [31:0] rdata;
    logic               err;
    logic        [ 1:0] mask;
    int unsigned        pick;
    int unsigned        ensemble;
    pick = $urandom_range(99);
    ensemble = $urandom_range(NUM_ENSEMBLES - 1);
    mask = 2'($urandom);
    if (pick < 20) begin
      access (1'b1, BANK_BASE[ensemble] + 14'(random_bank_word()), $urandom, rdata, err);
    end else if (pick < 40) begin
      seal(ensemble);
      if ($urandom_range(1)) begin
        seal(1 - ensemble);
        access (1'b1, REG_SWAP, swap_word(1'b0, 2'b11, $urandom_range(ORBIT - 1)), rdata, err);
        if (!err) begin
          joint_swaps++;
          wait_joint_fire();
        end
      end
    end else if (pick < 75) begin
      access (1'b1, REG_SWAP, swap_word(1'b0, mask, $urandom_range(ORBIT - 1)), rdata, err);
      if (!err) begin
        joint_swaps += 32'(mask == 2'b11);
        repeat ($urandom_range(1, (ORBIT + 1) * FRAME_WORDS)) @(posedge clk);
      end
    end else if (pick < 85) begin
      if ($urandom_range(1)) begin
        access (1'b1, REG_SWAP, swap_word(1'b1, mask, $urandom), rdata, err);
      end else begin
        access (1'b1, REG_CANCEL, {14'($urandom), mask, 16'($urandom)}, rdata, err);
      end
    end else begin
      repeat ($urandom_range(1, 40)) @(posedge clk);
    end
  endtask

  // SEQUENCE
  int unsigned passed;
  int unsigned failed;

  function automatic void tally(int unsigned ensemble, int unsigned candidates, int unsigned lists,
                                int unsigned lists_bank1, int unsigned lists_invalid,
                                int unsigned failures);
    $display("ensemble %0d: candidates %0d, lists %0d (%0d of bank 1, %0d of an invalid bank)",
             ensemble, candidates, lists, lists_bank1, lists_invalid);
    passed += candidates + lists;
    failed += failures;
    if (lists_bank1 == 0 || lists_invalid == 0 || lists == lists_bank1) begin
      $error("stimulus left a property of ensemble %0d without events", ensemble);
      failed++;
    end
  endfunction

  initial begin
    rst_n = 1'b0;
    rbus_req = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int e = 0; e < NUM_ENSEMBLES; e++) begin
      fill_shadow(e);
      seal(e);
    end
    joint_swap_and_wait();
    for (int e = 0; e < NUM_ENSEMBLES; e++) begin
      fill_shadow(e);
    end
    while (cycle < CYCLES) begin
      random_operation();
    end
    repeat (40) @(posedge clk);

    passed = 0;
    failed = u_joint_sva.failures;
    tally(0, g_ensemble[0].u_sva.candidates, g_ensemble[0].u_sva.lists,
          g_ensemble[0].u_sva.lists_bank1, g_ensemble[0].u_sva.lists_invalid,
          g_ensemble[0].u_sva.failures);
    tally(1, g_ensemble[1].u_sva.candidates, g_ensemble[1].u_sva.lists,
          g_ensemble[1].u_sva.lists_bank1, g_ensemble[1].u_sva.lists_invalid,
          g_ensemble[1].u_sva.failures);
    $display("joint swaps %0d accepted, %0d fired together, flushes %0d", joint_swaps,
             u_joint_sva.joint_fires, flushes);
    if (u_joint_sva.joint_fires < 2 || flushes == 0) begin
      $error("stimulus left a property without events");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "crossing properties failed");
    end
    $finish;
  end

endmodule
