// Proof wrapper of both ensembles, the swap unit and both sorter lists with one tree of depth one.
module fv_crossing
  import mzg_pkg::*;
#(
    parameter logic [NUM_ENSEMBLES-1:0] CHECKED = '1,  // ensembles whose properties are asserted
    parameter bit JOINT = 1'b1,  // joint swap properties asserted
    parameter bit LISTS = 1'b0   // both lists of a crossing leaving together asserted
) (
    input logic          clk,
    input logic          rst_n,
    input logic          retime,      // marker that re-times, flush in the next cycle
    input logic [WORD_IDX_W-1:0] next_depth,  // ALIGN_DEPTH taken at a re-timing
    input mzg_rbus_req_t rbus_req,
    input mzg_cand_t     cand_in  [NUM_QUADS],
    input logic [1:0]    wp_sel,
    input logic [NUM_WP-1:0] wp_mask1,
    input logic [SPLIT_W-1:0] split
);

  function automatic mzg_cfg_t proof_cfg();
    mzg_cfg_t cfg;
    cfg = MZG_CFG_DEFAULT;
    cfg.num_trees = 1;
    cfg.tree_depth = 1;
    // Nine seeds as in the block, so the tail of one crossing is still in the engines when the
    // next crossing enters and a swap turns the store's select.
    return cfg;
  endfunction

  localparam mzg_cfg_t CFG = proof_cfg();
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned NUM_TREES = CFG.num_trees;
  localparam int unsigned NUM_NODES = num_nodes(CFG);
  localparam int unsigned NUM_LEAVES = num_leaves(CFG);
  localparam int unsigned LEAF_W = CFG.leaf_w;
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(CFG.seeds_per_quad - 1);
  localparam int unsigned GAP_W = 4;
  localparam int unsigned SINCE_W = 6;
  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(FRAME_WORDS - 1);
  localparam int unsigned ARRIVAL_OFFSET = FRAME_WORDS - 1 + cluster_event_delay(CFG)
      + CFG.feature_stages + CFG.tree_stages;
  localparam int unsigned ENTRY_OFFSET = ARRIVAL_OFFSET - CFG.tree_stages;

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init_q);
  end

  // TIMING
  // The counters start in any state, as if the timing had run before reset, so their reset is
  // tied off and the orbit length in force is kept at every re-timing.
  logic [SINCE_W-1:0] since_flush_q;
  logic [SINCE_W-1:0] since_flush;
  mzg_timing_t        timing;

  fv_timing u_timing (
      .clk       (clk),
      .rst_n     (1'b1),
      .start     (1'b1),
      .retime    (retime),
      .next_depth(next_depth),
      .next_orbit(timing.orbit_len),
      .timing_o  (timing)
  );

  assign since_flush = timing.flush ? '0 : since_flush_q;

  always_ff @(posedge clk) begin
    since_flush_q <= (since_flush == '1) ? since_flush : since_flush + 1'b1;
  end

  // Slot 0 of crossing N enters the engines in cycle P(N) + ALIGN_DEPTH + ENTRY_OFFSET, as
  // behind the feature stage of the full block, so it reaches the sorter ARRIVAL_OFFSET cycles
  // after P(N) + ALIGN_DEPTH. That is word 0 of a release stream ENTRY_OFFSET cycles late.
  logic [           7:0] entry_delay;
  logic [WORD_IDX_W-1:0] entry_word;
  logic [     TAG_W-1:0] entry_tag;

  fv_release #(
      .OFFSET(ENTRY_OFFSET)
  ) u_entry (
      .timing_i(timing),
      .delay_o (entry_delay),
      .word_o  (entry_word),
      .tag_o   (entry_tag)
  );

  // CANDIDATES
  // Features below 2^FEATURE_BITS keep the score datapath small. The banks are free, so two
  // banks still give different decisions for the same candidate.
  localparam int unsigned FEATURE_BITS = 2;

  mzg_cand_t cand[NUM_QUADS];

  always_comb begin
    for (int q = 0; q < NUM_QUADS; q++) begin
      cand[q] = cand_in[q];
      for (int f = 0; f < NUM_FEATURES; f++) begin
        cand[q].features[f] = FEATURE_W'(cand_in[q].features[f][FEATURE_BITS-1:0]);
      end
    end
  end

  // DESIGN
  logic                                                crossing_enter;
  mzg_rbus_rsp_t                                       rbus_rsp;
  mzg_rbus_req_t                                       store_req   [NUM_ENSEMBLES];
  mzg_rbus_rsp_t                                       store_rsp   [NUM_ENSEMBLES];
  logic [NUM_ENSEMBLES-1:0]                            swap_ready;
  logic [NUM_ENSEMBLES-1:0]                            cancel_ready;
  logic [        TAG_W-1:0]                            pending_target[NUM_ENSEMBLES];
  logic [NUM_ENSEMBLES-1:0]                            swap_arm;
  logic [NUM_ENSEMBLES-1:0]                            swap_cancel;
  logic [        TAG_W-1:0]                            swap_target;
  logic [NUM_ENSEMBLES-1:0]                            seal_fail;
  logic [NUM_ENSEMBLES-1:0]                            swap_fired;
  logic [NUM_ENSEMBLES-1:0]                            scrub_event;
  logic [NUM_ENSEMBLES-1:0]                            bank_sel;
  mzg_score_t                                          score       [NUM_ENSEMBLES][NUM_QUADS];
  mzg_sorted_t                                         sorted      [NUM_ENSEMBLES];
  logic [NUM_ENSEMBLES-1:0][NUM_WP-1:0]                list_wp_mask;
  logic [NUM_ENSEMBLES-1:0][SPLIT_W-1:0]               list_slots;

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
    // Scores are checked on engine 0, the four engines being copies of one module in lockstep
    mzg_crossing_sva #(
        .CFG(CFG),
        .SCORE_ENGINES(1),
        .ASSERT_ON(CHECKED[ensemble])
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

  mzg_joint_swap_sva #(
      .ASSERT_ON(JOINT),
      .LISTS_ON (LISTS)
  ) u_joint_sva (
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

  // ENVIRONMENT
  logic                      past_valid_q;
  mzg_rbus_req_t             req_q;
  logic                      held_q;
  logic                      active_q;
  logic          [SLOT_W-1:0] slot_q;
  logic          [TAG_W-1:0] tag_q;
  logic                      flush_q;
  logic          [GAP_W-1:0] since_entry_q;

  always_ff @(posedge clk) begin
    past_valid_q <= !init_q;
    req_q        <= rbus_req;
    held_q       <= rbus_req.valid && !rbus_rsp.ready && !store_rsp[0].ready &&
        !store_rsp[1].ready;
    active_q     <= cand[0].active;
    slot_q       <= cand[0].slot;
    tag_q        <= cand[0].tag;
    flush_q      <= timing.flush;
    if (init_q) begin
      since_entry_q <= '1;
    end else if (crossing_enter) begin
      since_entry_q <= GAP_W'(1);
    end else if (since_entry_q != '1) begin
      since_entry_q <= since_entry_q + 1'b1;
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
    assume (split <= SPLIT_W'(NUM_OBJECTS));

    // Timing that had run before reset
    assume (timing.running);
    assume (timing.phase <= PHASE_LAST);
    assume (timing.orbit_len != '0);
    assume (timing.crossing < timing.orbit_len);
    assume (!timing.flush || ((timing.phase == '0) && (timing.crossing == '0)));

    // Feature lanes in lockstep, one tag per crossing
    for (int q = 1; q < NUM_QUADS; q++) begin
      assume (cand[q].active == cand[0].active);
      assume (cand[q].slot == cand[0].slot);
      assume (cand[q].tag == cand[0].tag);
    end
    if (!rst_n) begin
      assume (!cand[0].active);
    end
    if (cand[0].active) begin
      assume (cand[0].slot <= LAST_SLOT);
    end

    // Slots 0 to LAST_SLOT on consecutive cycles. A flush ends the crossing in flight, and
    // crossings enter at most once a crossing time.
    if (past_valid_q && active_q && (slot_q != LAST_SLOT) && !flush_q) begin
      assume (cand[0].active && (cand[0].slot == slot_q + 1'b1) && (cand[0].tag == tag_q));
    end
    if (cand[0].active && (cand[0].slot != '0)) begin
      assume (past_valid_q && active_q && !flush_q && (cand[0].slot == slot_q + 1'b1) &&
              (cand[0].tag == tag_q));
    end
    if (crossing_enter) begin
      assume (32'(since_entry_q) >= FRAME_WORDS);
    end
    if (crossing_enter && !timing.flush) begin
      assume ((entry_word == '0) && (cand[0].tag == entry_tag));
      assume (32'(since_flush) >= 32'(entry_delay));
    end
  end

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < NUM_ENSEMBLES; e++) begin
        if (CHECKED[e]) begin
          cover (sorted[e].valid && sorted[e].bank_invalid);
          cover (sorted[e].valid && !sorted[e].bank_invalid);
          cover (sorted[e].valid && sorted[e].bank);
          cover (swap_fired[e] && score[e][0].active);
        end
      end
      if (JOINT) begin
        cover (&swap_fired);
        cover (swap_fired[1] && !swap_fired[0]);
      end
      if (CHECKED[0]) begin
        cover (g_ensemble[0].u_sva.line[0][1].active && g_ensemble[0].u_sva.line[0][1].last &&
               (g_ensemble[0].u_sva.line[0][1].bank != bank_sel[0]));
      end
      if (CHECKED[1]) begin
        cover (g_ensemble[1].u_sva.line[0][1].active && g_ensemble[1].u_sva.line[0][1].last &&
               (g_ensemble[1].u_sva.line[0][1].bank != bank_sel[1]));
      end
    end
  end

endmodule
