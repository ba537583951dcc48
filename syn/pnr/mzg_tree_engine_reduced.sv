// Tree engine with a reduced ensemble, laid out in place of the full one.
module mzg_tree_engine_reduced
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
    input  mzg_cand_t                                                   cand_i,
    input  logic                                                        bank_sel_i,
    input  logic                                                        bank_valid_i,
    input  logic        [NUM_BANKS-1:0][ NUM_NODES-1:0][FEAT_IDX_W-1:0] node_feature_i,
    input  logic        [NUM_BANKS-1:0][ NUM_NODES-1:0][  THRESH_W-1:0] node_threshold_i,
    input  logic        [NUM_BANKS-1:0][NUM_LEAVES-1:0][    LEAF_W-1:0] leaf_i,
    input  logic        [NUM_BANKS-1:0][    NUM_WP-1:0][   SCORE_W-1:0] wp_i,
    input  logic        [NUM_BANKS-1:0][ NUM_TREES-1:0]                 tree_class_i,
    input  logic        [NUM_BANKS-1:0][    NUM_WP-1:0]                 wp_select_i,
    output mzg_score_t                                                  score_o
);

  // Every field but the tree count stays as configured
  function automatic mzg_cfg_t reduced_cfg();
    mzg_cfg_t cfg;
    cfg = MZG_CFG_DEFAULT;
    cfg.num_trees = NUM_TREES;
    return cfg;
  endfunction

  localparam mzg_cfg_t CFG = reduced_cfg();

  mzg_tree_engine #(
      .CFG(CFG)
  ) u_engine (
      .clk             (clk),
      .rst_n           (rst_n),
      .timing_i        (timing_i),
      .cand_i          (cand_i),
      .bank_sel_i      (bank_sel_i),
      .bank_valid_i    (bank_valid_i),
      .node_feature_i  (node_feature_i),
      .node_threshold_i(node_threshold_i),
      .leaf_i          (leaf_i),
      .wp_i            (wp_i),
      .tree_class_i    (tree_class_i),
      .wp_select_i     (wp_select_i),
      .score_o         (score_o)
  );

endmodule
