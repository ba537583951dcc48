// Boosted decision tree ensemble for one feature lane, one candidate a cycle.
module mzg_tree_engine
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter type req_t = mzg_cand_t,
    parameter type rsp_t = mzg_score_t,
    localparam int unsigned NUM_BANKS = 2,
    localparam int unsigned NUM_TREES = CFG.num_trees,
    localparam int unsigned NUM_NODES = num_nodes(CFG),
    localparam int unsigned NUM_LEAVES = num_leaves(CFG),
    localparam int unsigned LEAF_W = CFG.leaf_w
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  mzg_timing_t                                                 timing_i,
    input  req_t                                                        cand_i,
    input  logic                                                        bank_sel_i,
    input  logic                                                        bank_valid_i,
    input  logic        [NUM_BANKS-1:0][ NUM_NODES-1:0][FEAT_IDX_W-1:0] node_feature_i,
    input  logic        [NUM_BANKS-1:0][ NUM_NODES-1:0][  THRESH_W-1:0] node_threshold_i,
    input  logic        [NUM_BANKS-1:0][NUM_LEAVES-1:0][    LEAF_W-1:0] leaf_i,
    input  logic        [NUM_BANKS-1:0][    NUM_WP-1:0][   SCORE_W-1:0] wp_i,
    input  logic        [NUM_BANKS-1:0][ NUM_TREES-1:0]                 tree_class_i,
    input  logic        [NUM_BANKS-1:0][    NUM_WP-1:0]                 wp_select_i,
    output rsp_t                                                        score_o
);

  // ENSEMBLE SHAPE
  localparam int unsigned DEPTH = CFG.tree_depth;
  localparam int unsigned TREE_NODES = (1 << DEPTH) - 1;
  localparam int unsigned TREE_LEAVES = 1 << DEPTH;

  // PIPELINE SHAPE
  // Fixed steps are the input register, the fan-out register, node decisions, leaf select and
  // working points. The remaining stages form the adder tree, with the smallest radix that
  // reaches one sum.
  localparam int unsigned STAGES = CFG.tree_stages;
  localparam int unsigned FIXED_STAGES = 5;
  localparam int unsigned ADD_STAGES = (STAGES > FIXED_STAGES) ? STAGES - FIXED_STAGES : 1;
  localparam int unsigned MAX_RADIX = 4;
  localparam int unsigned SIDE_STAGES = STAGES - 2;

  function automatic int unsigned ceil_div(int unsigned num, int unsigned den);
    return (num + den - 1) / den;
  endfunction

  function automatic int unsigned adder_radix(int unsigned terms, int unsigned levels);
    int unsigned radix;
    int unsigned count;
    radix = 2;
    forever begin
      count = terms;
      for (int unsigned g = 0; g < levels; g++) begin
        count = ceil_div(count, radix);
      end
      if (count <= 1) break;
      radix++;
    end
    return radix;
  endfunction

  function automatic int unsigned level_count(int unsigned terms, int unsigned radix,
                                              int unsigned level);
    int unsigned count;
    count = terms;
    for (int unsigned g = 0; g < level; g++) begin
      count = ceil_div(count, radix);
    end
    return count;
  endfunction

  localparam int unsigned ADD_RADIX = adder_radix(NUM_TREES, ADD_STAGES);

  // Data that rides beside the ensemble
  typedef struct packed {
    logic                valid;
    logic                active;
    logic [SLOT_W-1:0]   slot;
    logic [TAG_W-1:0]    tag;
    logic [ETA_W-1:0]    eta;
    logic [PHI_W-1:0]    phi;
    logic [OBJ_ET_W-1:0] et3;
    logic                quality;
    logic                bank;
    logic                bank_valid;
  } side_t;

  localparam int unsigned ET3_FEATURE = 1;
  localparam int unsigned QUALITY_FEATURE = 15;

  // INPUT REGISTER
  // The store's bank select arrives one cycle after the crossing's first candidate.
  req_t cand_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_q <= '0;
    end else begin
      cand_q <= cand_i;
      if (timing_i.flush) begin
        cand_q.valid  <= 1'b0;
        cand_q.active <= 1'b0;
      end
    end
  end

  // CROSSING BANK
  // Slot 0 takes the store's select and later slots reuse the one latched for the crossing.
  logic slot_first;
  logic crossing_bank_q;
  logic crossing_bank_valid_q;
  logic bank_now;
  logic bank_valid_now;

  assign slot_first = cand_q.active && (cand_q.slot == '0);
  assign bank_now = slot_first ? bank_sel_i : crossing_bank_q;
  assign bank_valid_now = slot_first ? bank_valid_i : crossing_bank_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crossing_bank_q <= 1'b0;
      crossing_bank_valid_q <= 1'b0;
    end else if (slot_first) begin
      crossing_bank_q <= bank_sel_i;
      crossing_bank_valid_q <= bank_valid_i;
    end
  end

  // SIDE DATA
  side_t side_in;
  side_t side_q  [SIDE_STAGES];

  always_comb begin
    side_in.valid = cand_q.valid && cand_q.active;
    side_in.active = cand_q.active;
    side_in.slot = cand_q.slot;
    side_in.tag = cand_q.tag;
    side_in.eta = cand_q.eta;
    side_in.phi = cand_q.phi;
    side_in.et3 = cand_q.features[ET3_FEATURE];
    side_in.quality = (cand_q.features[QUALITY_FEATURE] != '0);
    side_in.bank = bank_now;
    side_in.bank_valid = bank_valid_now;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < SIDE_STAGES; s++) begin
        side_q[s] <= '0;
      end
    end else begin
      side_q[0] <= side_in;
      for (int unsigned s = 1; s < SIDE_STAGES; s++) begin
        side_q[s] <= side_q[s-1];
      end
      if (timing_i.flush) begin
        for (int unsigned s = 0; s < SIDE_STAGES; s++) begin
          side_q[s].valid  <= 1'b0;
          side_q[s].active <= 1'b0;
        end
      end
    end
  end

  // FEATURE FAN-OUT
  // One copy of the features and of the bank select per tree bounds the load of each register.
  // The copies are equal, so they carry keep. Without it synthesis joins them into one register
  // that drives every comparator of the ensemble.
  (* keep *)logic [NUM_TREES-1:0][NUM_FEATURES-1:0][FEATURE_W-1:0] feature_q;
  (* keep *)logic [NUM_TREES-1:0]                                  node_bank_q;

  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < NUM_TREES; t++) begin
      feature_q[t]   <= cand_q.features;
      node_bank_q[t] <= bank_now;
    end
  end

  // NODE DECISIONS
  logic [NUM_TREES-1:0][TREE_NODES-1:0] decision;
  logic [NUM_TREES-1:0][TREE_NODES-1:0] decision_q;
  (* keep *)logic [NUM_TREES-1:0]                 leaf_bank_q;

  always_comb begin
    logic [FEAT_IDX_W-1:0] feature_index;
    logic [  THRESH_W-1:0] threshold;
    for (int unsigned t = 0; t < NUM_TREES; t++) begin
      for (int unsigned n = 0; n < TREE_NODES; n++) begin
        feature_index = node_bank_q[t] ? node_feature_i[1][t*TREE_NODES+n] :
            node_feature_i[0][t*TREE_NODES+n];
        threshold = node_bank_q[t] ? node_threshold_i[1][t*TREE_NODES+n] :
            node_threshold_i[0][t*TREE_NODES+n];
        decision[t][n] = (feature_q[t][feature_index] > threshold);
      end
    end
  end

  always_ff @(posedge clk) begin
    decision_q  <= decision;
    leaf_bank_q <= node_bank_q;
  end

  // LEAF SELECT
  // A leaf is taken when every decision on its path matches its index bits, root first. The
  // class bit is read through the same bank copy as the leaves, so a tree's leaf and its class
  // always come from one bank.
  logic        [NUM_TREES-1:0][LEAF_W-1:0] leaf_value;
  logic signed [   LEAF_W-1:0]             leaf_value_q [NUM_TREES];
  logic        [NUM_TREES-1:0]             leaf_class_q;

  always_comb begin
    logic hit;
    int unsigned node;
    for (int unsigned t = 0; t < NUM_TREES; t++) begin
      leaf_value[t] = '0;
      for (int unsigned l = 0; l < TREE_LEAVES; l++) begin
        hit  = 1'b1;
        node = 0;
        for (int unsigned d = 0; d < DEPTH; d++) begin
          hit  = hit && (decision_q[t][node] == l[DEPTH-1-d]);
          node = 2 * node + 1 + 32'(l[DEPTH-1-d]);
        end
        if (hit) begin
          leaf_value[t] = leaf_value[t] | (leaf_bank_q[t] ? leaf_i[1][t*TREE_LEAVES+l] :
              leaf_i[0][t*TREE_LEAVES+l]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < NUM_TREES; t++) begin
      leaf_value_q[t] <= $signed(leaf_value[t]);
      leaf_class_q[t] <= leaf_bank_q[t] ? tree_class_i[1][t] : tree_class_i[0][t];
    end
  end

  // ADDER TREES
  // One tree per score. A leaf enters the tree of its class and a zero enters the other.
  logic signed [SCORE_W-1:0] score_sum[NUM_SCORES];

  for (genvar c = 0; c < NUM_SCORES; c++) begin : g_score
    for (genvar g = 0; g < ADD_STAGES; g++) begin : g_add
      localparam int unsigned IN_COUNT = level_count(NUM_TREES, ADD_RADIX, g);
      localparam int unsigned OUT_COUNT = level_count(NUM_TREES, ADD_RADIX, g + 1);

      logic signed [SCORE_W-1:0] term [ IN_COUNT];
      logic signed [SCORE_W-1:0] sum  [OUT_COUNT];
      logic signed [SCORE_W-1:0] sum_q[OUT_COUNT];

      if (g == 0) begin : g_leaves
        for (genvar t = 0; t < NUM_TREES; t++) begin : g_term
          assign term[t] = (leaf_class_q[t] == 1'(c)) ? SCORE_W'(leaf_value_q[t]) : '0;
        end
      end else begin : g_sums
        for (genvar i = 0; i < IN_COUNT; i++) begin : g_term
          assign term[i] = g_add[g-1].sum_q[i];
        end
      end

      always_comb begin
        for (int unsigned o = 0; o < OUT_COUNT; o++) begin
          sum[o] = '0;
          for (int unsigned r = 0; r < ADD_RADIX; r++) begin
            if (o * ADD_RADIX + r < IN_COUNT) begin
              sum[o] = sum[o] + term[o*ADD_RADIX+r];
            end
          end
        end
      end

      always_ff @(posedge clk) begin
        sum_q <= sum;
      end
    end

    assign score_sum[c] = g_add[ADD_STAGES-1].sum_q[0];
  end

  // WORKING POINTS
  // Thresholds and score selects of the crossing's own bank, and no pass at all with an
  // invalid bank
  side_t                     wp_side;
  logic        [ NUM_WP-1:0] wp_pass;
  logic        [ NUM_WP-1:0] wp_pass_q;
  logic signed [SCORE_W-1:0] score_q   [NUM_SCORES];

  assign wp_side = side_q[SIDE_STAGES-1];

  always_comb begin
    logic                      select;
    logic signed [SCORE_W-1:0] selected;
    for (int unsigned k = 0; k < NUM_WP; k++) begin
      select = wp_side.bank ? wp_select_i[1][k] : wp_select_i[0][k];
      selected = select ? score_sum[1] : score_sum[0];
      wp_pass[k] = wp_side.valid && wp_side.bank_valid &&
          (selected >= $signed(wp_side.bank ? wp_i[1][k] : wp_i[0][k]));
    end
  end

  always_ff @(posedge clk) begin
    score_q   <= score_sum;
    wp_pass_q <= wp_pass;
  end

  side_t out_side;
  logic  out_valid_q;
  logic  out_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_side <= '0;
      out_valid_q <= 1'b0;
      out_active_q <= 1'b0;
    end else begin
      out_side <= wp_side;
      out_valid_q <= wp_side.valid && !timing_i.flush;
      out_active_q <= wp_side.active && !timing_i.flush;
    end
  end

  always_comb begin
    score_o = '0;
    score_o.valid = out_valid_q;
    score_o.active = out_active_q;
    score_o.slot = out_side.slot;
    score_o.tag = out_side.tag;
    score_o.eta = out_side.eta;
    score_o.phi = out_side.phi;
    score_o.et3 = out_side.et3;
    score_o.quality = out_side.quality;
    for (int unsigned c = 0; c < NUM_SCORES; c++) begin
      score_o.score[c] = score_q[c];
    end
    score_o.wp_pass = wp_pass_q & {NUM_WP{out_valid_q}};
    score_o.bank = out_side.bank;
    score_o.bank_invalid = !out_side.bank_valid;
  end

  // Timing fields other than the flush, and output flags that have their own registers
  logic unused_bits;
  assign unused_bits = ^{timing_i.running, timing_i.phase, timing_i.crossing,
                           timing_i.crossing_start, timing_i.orbit_len, timing_i.align_depth,
                           timing_i.resync, out_side.valid, out_side.active};

  // ELABORATION CHECKS
  if (STAGES < FIXED_STAGES + 1) begin : g_stage_check
    $error("mzg_tree_engine: tree_stages %0d, at least %0d needed", STAGES, FIXED_STAGES + 1);
  end
  if (ADD_RADIX > MAX_RADIX) begin : g_radix_check
    $error(
        "mzg_tree_engine: %0d trees need an adder radix of %0d in %0d stages",
        NUM_TREES,
        ADD_RADIX,
        ADD_STAGES
    );
  end
  if (LEAF_W + unsigned'($clog2(NUM_TREES)) > SCORE_W) begin : g_score_width
    $error("mzg_tree_engine: %0d leaves of %0d bits can overflow the score", NUM_TREES, LEAF_W);
  end
  if (FEAT_IDX_W != unsigned'($clog2(NUM_FEATURES))) begin : g_feature_index
    $error("mzg_tree_engine: feature index width does not match the feature count");
  end
  if (NUM_SCORES != 2) begin : g_score_count
    $error("mzg_tree_engine: a class bit names one of two scores, not %0d", NUM_SCORES);
  end

  // ASSERTIONS
  a_one_bank_per_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      (side_q[0].active && side_q[1].active && (side_q[0].slot != '0) &&
       (side_q[0].tag == side_q[1].tag)) |->
      ((side_q[0].bank == side_q[1].bank) && (side_q[0].bank_valid == side_q[1].bank_valid)));

  a_output_only_when_active :
  assert property (@(posedge clk) disable iff (!rst_n) score_o.valid |-> score_o.active);

  a_invalid_bank_passes_none :
  assert property (@(posedge clk) disable iff (!rst_n) score_o.bank_invalid |-> (score_o.wp_pass == '0));

  a_flush_clears :
  assert property (@(posedge clk) disable iff (!rst_n) timing_i.flush |=> !score_o.active);

  // The bank of a crossing in the engines is write-locked, so its class bits and selects are
  // still those of the crossing when its result leaves.
  a_score1_needs_class1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (score_o.valid && (tree_class_i[score_o.bank] == '0)) |-> (score_o.score[1] == '0));

  a_score0_needs_class0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (score_o.valid && (tree_class_i[score_o.bank] == '1)) |-> (score_o.score[0] == '0));

  // Working points worked out again from the result that leaves
  logic [NUM_WP-1:0] wp_expected;

  always_comb begin
    for (int unsigned k = 0; k < NUM_WP; k++) begin
      wp_expected[k] = $signed(score_o.score[wp_select_i[score_o.bank][k]]) >=
          $signed(wp_i[score_o.bank][k]);
    end
  end

  a_wp_uses_selected_score :
  assert property (@(posedge clk) disable iff (!rst_n)
      (score_o.valid && !score_o.bank_invalid) |-> (score_o.wp_pass == wp_expected));

endmodule
