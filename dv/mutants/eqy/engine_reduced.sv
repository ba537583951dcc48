// Tree engine with a reduced ensemble, the top of equivalence proofs on mutation rows.
package engine_reduced_pkg;
  import mzg_pkg::*;

`ifndef ENGINE_TREES
  `define ENGINE_TREES 2
`endif

  function automatic mzg_cfg_t reduced_cfg();
    mzg_cfg_t cfg;
    cfg = MZG_CFG_DEFAULT;
    cfg.num_trees = `ENGINE_TREES;
    return cfg;
  endfunction

  localparam mzg_cfg_t CFG = reduced_cfg();
  localparam int unsigned NODES = num_nodes(CFG);
  localparam int unsigned LEAVES = num_leaves(CFG);
endpackage

module engine_reduced
  import mzg_pkg::*;
  import engine_reduced_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  mzg_timing_t                                          timing_i,
    input  mzg_cand_t                                            cand_i,
    input  logic                                                 bank_sel_i,
    input  logic                                                 bank_valid_i,
    input  logic        [1:0][ NODES-1:0][   FEAT_IDX_W-1:0] node_feature_i,
    input  logic        [1:0][ NODES-1:0][     THRESH_W-1:0] node_threshold_i,
    input  logic        [1:0][LEAVES-1:0][CFG.leaf_w-1:0]    leaf_i,
    input  logic        [1:0][NUM_WP-1:0][      SCORE_W-1:0] wp_i,
    input  logic        [1:0][CFG.num_trees-1:0]                 tree_class_i,
    input  logic        [1:0][NUM_WP-1:0]                        wp_select_i,
    output mzg_score_t                                           score_o
);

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
