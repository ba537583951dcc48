// Crossing tag and bank properties from the model store through the tree engines to the sorter.
module mzg_crossing_sva
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter int unsigned SCORE_ENGINES = NUM_QUADS,  // engines whose scores are checked
    parameter bit ASSERT_ON = 1'b1,
    localparam int unsigned NUM_BANKS = 2,
    localparam int unsigned NUM_TREES = CFG.num_trees,
    localparam int unsigned NUM_NODES = num_nodes(CFG),
    localparam int unsigned NUM_LEAVES = num_leaves(CFG),
    localparam int unsigned LEAF_W = CFG.leaf_w
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                flush_i,
    input logic                                bank_sel_i,               // store output
    input logic                                bank_valid_i,             // store output
    input logic [NUM_BANKS-1:0][ NUM_NODES-1:0][FEAT_IDX_W-1:0] node_feature_i,    // store output
    input logic [NUM_BANKS-1:0][ NUM_NODES-1:0][  THRESH_W-1:0] node_threshold_i,  // store output
    input logic [NUM_BANKS-1:0][NUM_LEAVES-1:0][    LEAF_W-1:0] leaf_i,            // store output
    input logic [NUM_BANKS-1:0][    NUM_WP-1:0][   SCORE_W-1:0] wp_i,              // store output
    input logic [NUM_BANKS-1:0][ NUM_TREES-1:0]                 tree_class_i,      // store output
    input logic [NUM_BANKS-1:0][    NUM_WP-1:0]                 wp_select_i,       // store output
    input mzg_cand_t                           cand_i     [NUM_QUADS],
    input logic        [NUM_TREES-1:0]         node_bank_i[NUM_QUADS],   // engine internal
    input logic        [NUM_TREES-1:0]         leaf_bank_i[NUM_QUADS],   // engine internal
    input mzg_score_t                          score_i    [NUM_QUADS],
    input mzg_sorted_t                         sorted_i
);

  localparam int unsigned STAGES = CFG.tree_stages;
  localparam int unsigned SORT_STAGES = CFG.sorter_stages;
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(CFG.seeds_per_quad - 1);

  // A candidate with the bank and tag of its crossing. The engine registers each candidate at
  // its input, so slot 0 takes the store's selection one cycle after it enters, and later slots
  // keep the tag and bank of their crossing.
  typedef struct packed {
    logic             active;
    logic             valid;
    logic             first;
    logic             last;
    logic [TAG_W-1:0] tag;
    logic             bank;
    logic             bank_valid;
  } entry_t;

  entry_t input_q   [NUM_QUADS];
  entry_t crossing_q[NUM_QUADS];
  entry_t line      [NUM_QUADS][STAGES];
  entry_t line_q    [NUM_QUADS][STAGES];

  always_comb begin
    for (int e = 0; e < NUM_QUADS; e++) begin
      line[e][0] = crossing_q[e];
      if (input_q[e].active && input_q[e].first) begin
        line[e][0].tag        = input_q[e].tag;
        line[e][0].bank       = bank_sel_i;
        line[e][0].bank_valid = bank_valid_i;
      end
      line[e][0].active = input_q[e].active;
      line[e][0].valid  = input_q[e].valid;
      line[e][0].first  = input_q[e].first;
      line[e][0].last   = input_q[e].last;
      for (int k = 1; k < STAGES; k++) begin
        line[e][k] = line_q[e][k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_QUADS; e++) begin
        input_q[e]    <= '0;
        crossing_q[e] <= '0;
        for (int k = 0; k < STAGES; k++) begin
          line_q[e][k] <= '0;
        end
      end
    end else begin
      for (int e = 0; e < NUM_QUADS; e++) begin
        input_q[e].active     <= cand_i[e].active && !flush_i;
        input_q[e].valid      <= cand_i[e].valid;
        input_q[e].first      <= cand_i[e].slot == '0;
        input_q[e].last       <= cand_i[e].slot == LAST_SLOT;
        input_q[e].tag        <= cand_i[e].tag;
        input_q[e].bank       <= 1'b0;
        input_q[e].bank_valid <= 1'b0;
        crossing_q[e]         <= line[e][0];
        for (int k = 1; k < STAGES; k++) begin
          line_q[e][k]        <= line[e][k-1];
          line_q[e][k].active <= line[e][k-1].active && !flush_i;
        end
      end
    end
  end

  // ENGINE CHECKS
  // Node decisions read the bank two cycles after the candidate enters, leaves three cycles after.
  logic [NUM_QUADS-1:0] node_ok;
  logic [NUM_QUADS-1:0] leaf_ok;
  logic [NUM_QUADS-1:0] out_active_ok;
  logic [NUM_QUADS-1:0] out_bank_ok;
  logic [NUM_QUADS-1:0] out_tag_ok;

  always_comb begin
    for (int e = 0; e < NUM_QUADS; e++) begin
      entry_t at_out;
      at_out = line[e][STAGES-1];
      node_ok[e] = !line[e][1].active || (node_bank_i[e] == {NUM_TREES{line[e][1].bank}});
      leaf_ok[e] = !line[e][2].active || (leaf_bank_i[e] == {NUM_TREES{line[e][2].bank}});
      out_active_ok[e] = score_i[e].active == at_out.active;
      out_bank_ok[e] = !at_out.active ||
          ((score_i[e].bank == at_out.bank) && (score_i[e].bank_invalid == !at_out.bank_valid));
      out_tag_ok[e] = !at_out.active || (score_i[e].tag == at_out.tag);
    end
  end

  // SCORE CHECKS
  // The ensemble again on the crossing's bank, at the cycles the engine reads it: node
  // decisions two cycles after the candidate enters, leaves and class bits three cycles after,
  // working points and score selects one cycle before the output. A stage that reads the
  // store's present select instead gives another score or pass bit once a swap turns the bank
  // under the tail of a crossing.
  localparam int unsigned DEPTH = CFG.tree_depth;
  localparam int unsigned TREE_NODES = (1 << DEPTH) - 1;
  localparam int unsigned TREE_LEAVES = 1 << DEPTH;
  localparam int unsigned NODE_STAGE = 1;
  localparam int unsigned LEAF_STAGE = 2;
  localparam int unsigned WP_STAGE = STAGES - 2;

  typedef logic [NUM_FEATURES-1:0][FEATURE_W-1:0] features_t;
  typedef logic signed [SCORE_W-1:0] score_t;

  features_t                                 features_in_q  [NUM_QUADS];
  features_t                                 features_node_q[NUM_QUADS];
  logic      [NUM_TREES-1:0][TREE_NODES-1:0] decision       [NUM_QUADS];
  logic      [NUM_TREES-1:0][TREE_NODES-1:0] decision_q     [NUM_QUADS];
  score_t                                    leaf_sum       [NUM_QUADS][NUM_SCORES];
  score_t                                    sum_line       [NUM_QUADS][STAGES][NUM_SCORES];
  score_t                                    sum_line_q     [NUM_QUADS][STAGES][NUM_SCORES];
  logic      [NUM_WP-1:0]                    wp_pass        [NUM_QUADS];
  logic      [NUM_WP-1:0]                    wp_pass_q      [NUM_QUADS];
  score_t                                    score_q        [NUM_QUADS][NUM_SCORES];

  always_comb begin
    for (int e = 0; e < NUM_QUADS; e++) begin
      logic                  bank;
      logic [FEAT_IDX_W-1:0] feature_index;
      logic                  select;

      // Node decisions
      bank = line[e][NODE_STAGE].bank;
      for (int t = 0; t < NUM_TREES; t++) begin
        for (int n = 0; n < TREE_NODES; n++) begin
          feature_index = node_feature_i[bank][t*TREE_NODES+n];
          decision[e][t][n] = features_node_q[e][feature_index] >
              node_threshold_i[bank][t*TREE_NODES+n];
        end
      end

      // Leaf walk, root first, into the score of the tree's class
      bank = line[e][LEAF_STAGE].bank;
      for (int c = 0; c < NUM_SCORES; c++) begin
        leaf_sum[e][c] = '0;
      end
      for (int t = 0; t < NUM_TREES; t++) begin
        int node;
        int leaf;
        node = 0;
        leaf = 0;
        for (int d = 0; d < DEPTH; d++) begin
          leaf = 2 * leaf + int'(decision_q[e][t][node]);
          node = 2 * node + 1 + int'(decision_q[e][t][node]);
        end
        for (int c = 0; c < NUM_SCORES; c++) begin
          if (tree_class_i[bank][t] == 1'(c)) begin
            leaf_sum[e][c] = leaf_sum[e][c] + SCORE_W'($signed(leaf_i[bank][t*TREE_LEAVES+leaf]));
          end
        end
      end

      for (int k = 0; k < STAGES; k++) begin
        for (int c = 0; c < NUM_SCORES; c++) begin
          if (k < LEAF_STAGE) begin
            sum_line[e][k][c] = '0;
          end else begin
            sum_line[e][k][c] = (k == LEAF_STAGE) ? leaf_sum[e][c] : sum_line_q[e][k][c];
          end
        end
      end

      // Working points on the score each one selects
      bank = line[e][WP_STAGE].bank;
      for (int k = 0; k < NUM_WP; k++) begin
        select = wp_select_i[bank][k];
        wp_pass[e][k] = line[e][WP_STAGE].valid && line[e][WP_STAGE].bank_valid &&
            (sum_line[e][WP_STAGE][select] >= $signed(wp_i[bank][k]));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < NUM_QUADS; e++) begin
      features_in_q[e]   <= cand_i[e].features;
      features_node_q[e] <= features_in_q[e];
      decision_q[e]      <= decision[e];
      for (int k = LEAF_STAGE + 1; k < STAGES; k++) begin
        sum_line_q[e][k] <= sum_line[e][k-1];
      end
      wp_pass_q[e] <= wp_pass[e];
      score_q[e]   <= sum_line[e][WP_STAGE];
    end
  end

  logic [NUM_QUADS-1:0] out_score_ok;
  logic [NUM_QUADS-1:0] out_pass_ok;

  always_comb begin
    for (int e = 0; e < NUM_QUADS; e++) begin
      out_score_ok[e] = (e >= SCORE_ENGINES) || !line[e][STAGES-1].active ||
          (($signed(score_i[e].score[0]) == score_q[e][0]) &&
           ($signed(score_i[e].score[1]) == score_q[e][1]));
      out_pass_ok[e] = (e >= SCORE_ENGINES) || !line[e][STAGES-1].active ||
          (score_i[e].wp_pass == wp_pass_q[e]);
    end
  end

  // SORTER CHECKS
  // A crossing's list leaves sorter_stages cycles after its last slot arrives, unless a flush
  // comes first.
  entry_t due_q[SORT_STAGES];
  entry_t at_sorter;

  assign at_sorter = line[0][STAGES-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < SORT_STAGES; k++) begin
        due_q[k] <= '0;
      end
    end else begin
      due_q[0]        <= at_sorter;
      due_q[0].active <= at_sorter.active && at_sorter.last && !flush_i;
      for (int k = 1; k < SORT_STAGES; k++) begin
        due_q[k]        <= due_q[k-1];
        due_q[k].active <= due_q[k-1].active && !flush_i;
      end
    end
  end

  logic sorted_valid_ok;
  logic sorted_crossing_ok;

  assign sorted_valid_ok = sorted_i.valid == due_q[SORT_STAGES-1].active;
  assign sorted_crossing_ok = !sorted_i.valid ||
      ((sorted_i.tag == due_q[SORT_STAGES-1].tag) &&
       (sorted_i.bank == due_q[SORT_STAGES-1].bank) &&
       (sorted_i.bank_invalid == !due_q[SORT_STAGES-1].bank_valid));

  // ASSERTIONS
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n && ASSERT_ON) begin
      for (int e = 0; e < NUM_QUADS; e++) begin
        assert (node_ok[e]);
        assert (leaf_ok[e]);
        assert (out_active_ok[e]);
        assert (out_bank_ok[e]);
        assert (out_tag_ok[e]);
        assert (out_score_ok[e]);
        assert (out_pass_ok[e]);
      end
      assert (sorted_valid_ok);
      assert (sorted_crossing_ok);
    end
  end
`else
  int unsigned failures = 0;
  int unsigned candidates = 0;
  int unsigned lists = 0;
  int unsigned lists_bank1 = 0;
  int unsigned lists_invalid = 0;

  for (genvar e = 0; e < NUM_QUADS; e++) begin : g_engine
    a_node_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        line[e][1].active |-> node_bank_i[e] == {NUM_TREES{line[e][1].bank}})
    else begin
      failures++;
      $error("a_node_bank: engine %0d", e);
    end

    a_leaf_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        line[e][2].active |-> leaf_bank_i[e] == {NUM_TREES{line[e][2].bank}})
    else begin
      failures++;
      $error("a_leaf_bank: engine %0d", e);
    end

    a_out_active :
    assert property (@(posedge clk) disable iff (!rst_n)
        score_i[e].active == line[e][STAGES-1].active)
    else begin
      failures++;
      $error("a_out_active: engine %0d", e);
    end

    a_out_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        line[e][STAGES-1].active |->
        score_i[e].bank == line[e][STAGES-1].bank &&
        score_i[e].bank_invalid == !line[e][STAGES-1].bank_valid)
    else begin
      failures++;
      $error("a_out_bank: engine %0d, crossing %0d", e, score_i[e].tag);
    end

    a_out_score :
    assert property (@(posedge clk) disable iff (!rst_n)
        line[e][STAGES-1].active |->
        $signed(score_i[e].score[0]) == score_q[e][0] &&
        $signed(score_i[e].score[1]) == score_q[e][1])
    else begin
      failures++;
      $error("a_out_score: engine %0d, scores %0d and %0d for %0d and %0d of crossing %0d", e,
             $signed(score_i[e].score[0]), $signed(score_i[e].score[1]), score_q[e][0],
             score_q[e][1], line[e][STAGES-1].tag);
    end

    a_out_pass :
    assert property (@(posedge clk) disable iff (!rst_n)
        line[e][STAGES-1].active |-> score_i[e].wp_pass == wp_pass_q[e])
    else begin
      failures++;
      $error("a_out_pass: engine %0d, pass bits %b for %b of crossing %0d", e,
             score_i[e].wp_pass, wp_pass_q[e], line[e][STAGES-1].tag);
    end

    a_out_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
        line[e][STAGES-1].active |-> score_i[e].tag == line[e][STAGES-1].tag)
    else begin
      failures++;
      $error("a_out_tag: engine %0d, tag %0d for crossing %0d", e, score_i[e].tag,
             line[e][STAGES-1].tag);
    end
  end

  a_sorted_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sorted_i.valid == due_q[SORT_STAGES-1].active)
  else begin
    failures++;
    $error("a_sorted_valid");
  end

  a_sorted_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      sorted_i.valid |->
      sorted_i.tag == due_q[SORT_STAGES-1].tag && sorted_i.bank == due_q[SORT_STAGES-1].bank &&
      sorted_i.bank_invalid == !due_q[SORT_STAGES-1].bank_valid)
  else begin
    failures++;
    $error("a_sorted_crossing: crossing %0d", sorted_i.tag);
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      candidates <= candidates + 32'(line[0][STAGES-1].active);
      lists <= lists + 32'(sorted_i.valid);
      lists_bank1 <= lists_bank1 + 32'(sorted_i.valid && sorted_i.bank);
      lists_invalid <= lists_invalid + 32'(sorted_i.valid && sorted_i.bank_invalid);
    end
  end
`endif

endmodule
