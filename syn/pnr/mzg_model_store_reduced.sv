// Model store with a reduced ensemble, laid out in place of the full one.
module mzg_model_store_reduced
  import mzg_pkg::*;
#(
    parameter int unsigned NUM_TREES = 8,
    localparam int unsigned NUM_BANKS = 2,
    localparam int unsigned NUM_NODES = NUM_TREES * ((1 << MZG_CFG_DEFAULT.tree_depth) - 1),
    localparam int unsigned NUM_LEAVES = NUM_TREES * (1 << MZG_CFG_DEFAULT.tree_depth),
    localparam int unsigned LEAF_W = MZG_CFG_DEFAULT.leaf_w
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  mzg_timing_t                                                 timing_i,
    input  mzg_rbus_req_t                                               rbus_req_i,
    output mzg_rbus_rsp_t                                               rbus_rsp_o,
    input  logic                                                        xing_enter_i,
    input  logic        [    TAG_W-1:0]                                 xing_tag_i,
    input  logic                                                        swap_arm_i,
    input  logic                                                        swap_cancel_i,
    input  logic        [    TAG_W-1:0]                                 swap_target_i,
    output logic                                                        swap_ready_o,
    output logic                                                        cancel_ready_o,
    output logic        [    TAG_W-1:0]                                 pending_target_o,
    output logic                                                        bank_sel_o,
    output logic                                                        bank_valid_o,
    output logic        [NUM_BANKS-1:0][ NUM_NODES-1:0][FEAT_IDX_W-1:0] node_feature_o,
    output logic        [NUM_BANKS-1:0][ NUM_NODES-1:0][  THRESH_W-1:0] node_threshold_o,
    output logic        [NUM_BANKS-1:0][NUM_LEAVES-1:0][    LEAF_W-1:0] leaf_o,
    output logic        [NUM_BANKS-1:0][    NUM_WP-1:0][   SCORE_W-1:0] wp_o,
    output logic        [NUM_BANKS-1:0][ NUM_TREES-1:0]                 tree_class_o,
    output logic        [NUM_BANKS-1:0][    NUM_WP-1:0]                 wp_select_o,
    output logic                                                        check_fail_o,
    output logic                                                        swap_fired_o,
    output logic                                                        scrub_event_o
);

  // Every field but the tree count stays as configured
  function automatic mzg_cfg_t reduced_cfg();
    mzg_cfg_t cfg;
    cfg = MZG_CFG_DEFAULT;
    cfg.num_trees = NUM_TREES;
    return cfg;
  endfunction

  localparam mzg_cfg_t CFG = reduced_cfg();

  mzg_model_store #(
      .CFG(CFG)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .timing_i        (timing_i),
      .rbus_req_i      (rbus_req_i),
      .rbus_rsp_o      (rbus_rsp_o),
      .xing_enter_i    (xing_enter_i),
      .xing_tag_i      (xing_tag_i),
      .swap_arm_i      (swap_arm_i),
      .swap_cancel_i   (swap_cancel_i),
      .swap_target_i   (swap_target_i),
      .swap_ready_o    (swap_ready_o),
      .cancel_ready_o  (cancel_ready_o),
      .pending_target_o(pending_target_o),
      .bank_sel_o      (bank_sel_o),
      .bank_valid_o    (bank_valid_o),
      .node_feature_o  (node_feature_o),
      .node_threshold_o(node_threshold_o),
      .leaf_o          (leaf_o),
      .wp_o            (wp_o),
      .tree_class_o    (tree_class_o),
      .wp_select_o     (wp_select_o),
      .check_fail_o    (check_fail_o),
      .swap_fired_o    (swap_fired_o),
      .scrub_event_o   (scrub_event_o)
  );

endmodule
