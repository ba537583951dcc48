// One of the three copies of a model store's image bits of both banks and of its lasting state.
module mzg_model_copy
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter int unsigned STATE_W = 1,
    parameter logic [STATE_W-1:0] STATE_RESET = '0,
    localparam int unsigned NUM_BANKS = 2,
    localparam int unsigned NUM_TREES = CFG.num_trees,
    localparam int unsigned NUM_NODES = num_nodes(CFG),
    localparam int unsigned NUM_LEAVES = num_leaves(CFG),
    localparam int unsigned LEAF_W = CFG.leaf_w,
    localparam int unsigned BANK_ADDR_W = 11,
    localparam int unsigned GROUP_WORDS = 16,
    localparam int unsigned NUM_GROUPS = (1 << BANK_ADDR_W) / GROUP_WORDS,
    localparam int unsigned WORD_BITS = THRESH_W + FEAT_IDX_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Shadow write landing in this cycle, the same for every copy
    input logic                   write_valid_i,
    input logic                   write_bank_i,
    input logic [BANK_ADDR_W-1:0] write_addr_i,
    input logic [  WORD_BITS-1:0] write_data_i,

    // Registered visit select and the vote it loads
    input logic [NUM_BANKS-1:0][ NUM_GROUPS-1:0]                 visit_group_i,
    input logic [GROUP_WORDS-1:0]                                visit_word_i,
    input logic [NUM_BANKS-1:0][  NUM_NODES-1:0][FEAT_IDX_W-1:0] feature_vote_i,
    input logic [NUM_BANKS-1:0][  NUM_NODES-1:0][  THRESH_W-1:0] threshold_vote_i,
    input logic [NUM_BANKS-1:0][ NUM_LEAVES-1:0][    LEAF_W-1:0] leaf_vote_i,
    input logic [NUM_BANKS-1:0][     NUM_WP-1:0][   SCORE_W-1:0] wp_vote_i,
    input logic [NUM_BANKS-1:0][  NUM_TREES-1:0]                 class_vote_i,
    input logic [NUM_BANKS-1:0][     NUM_WP-1:0]                 select_vote_i,

    // Injection into this copy: the bits of one word to complement
    input logic                   inject_valid_i,
    input logic                   inject_bank_i,
    input logic [BANK_ADDR_W-1:0] inject_addr_i,
    input logic [  WORD_BITS-1:0] inject_mask_i,

    // Store state: the next value from the vote, and this copy's injected bits
    input logic [STATE_W-1:0] state_next_i,
    input logic [STATE_W-1:0] state_flip_i,

    output logic [NUM_BANKS-1:0][ NUM_NODES-1:0][FEAT_IDX_W-1:0] feature_o,
    output logic [NUM_BANKS-1:0][ NUM_NODES-1:0][  THRESH_W-1:0] threshold_o,
    output logic [NUM_BANKS-1:0][NUM_LEAVES-1:0][    LEAF_W-1:0] leaf_o,
    output logic [NUM_BANKS-1:0][    NUM_WP-1:0][   SCORE_W-1:0] wp_o,
    output logic [NUM_BANKS-1:0][ NUM_TREES-1:0]                 class_o,
    output logic [NUM_BANKS-1:0][    NUM_WP-1:0]                 select_o,
    output logic [  STATE_W-1:0]                                 state_o
);

  localparam int unsigned WP_BASE = 'h3E0;
  localparam int unsigned LEAF_BASE = 'h400;
  localparam int unsigned TREE_NODES = (1 << CFG.tree_depth) - 1;
  localparam int unsigned CLASS_BIT = THRESH_W + FEAT_IDX_W;
  localparam int unsigned SELECT_BIT = SCORE_W;

  // STATE
  logic [NUM_BANKS-1:0][ NUM_NODES-1:0][FEAT_IDX_W-1:0] feature_q;
  logic [NUM_BANKS-1:0][ NUM_NODES-1:0][  THRESH_W-1:0] threshold_q;
  logic [NUM_BANKS-1:0][NUM_LEAVES-1:0][    LEAF_W-1:0] leaf_q;
  logic [NUM_BANKS-1:0][    NUM_WP-1:0][   SCORE_W-1:0] wp_q;
  logic [NUM_BANKS-1:0][ NUM_TREES-1:0]                 class_q;
  logic [NUM_BANKS-1:0][    NUM_WP-1:0]                 select_q;
  logic [  STATE_W-1:0]                                 state_q;

  logic [NUM_BANKS-1:0][ NUM_NODES-1:0][FEAT_IDX_W-1:0] feature_next;
  logic [NUM_BANKS-1:0][ NUM_NODES-1:0][  THRESH_W-1:0] threshold_next;
  logic [NUM_BANKS-1:0][NUM_LEAVES-1:0][    LEAF_W-1:0] leaf_next;
  logic [NUM_BANKS-1:0][    NUM_WP-1:0][   SCORE_W-1:0] wp_next;
  logic [NUM_BANKS-1:0][ NUM_TREES-1:0]                 class_next;
  logic [NUM_BANKS-1:0][    NUM_WP-1:0]                 select_next;

  // NEXT VALUE
  // Write, else the vote at a visit, else hold, and then the injected bits flip. Each step
  // walks only the words its select names, so a cycle without a write or an injection costs a
  // simulator one pass over the group selects.
  always_comb begin
    feature_next   = feature_q;
    threshold_next = threshold_q;
    leaf_next      = leaf_q;
    wp_next        = wp_q;
    class_next     = class_q;
    select_next    = select_q;

    // visit
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        if (visit_group_i[b][g]) begin
          for (int unsigned w = 0; w < GROUP_WORDS; w++) begin
            if (visit_word_i[w] && (g * GROUP_WORDS + w < NUM_NODES)) begin
              feature_next[b][g*GROUP_WORDS+w]   = feature_vote_i[b][g*GROUP_WORDS+w];
              threshold_next[b][g*GROUP_WORDS+w] = threshold_vote_i[b][g*GROUP_WORDS+w];
              if ((g * GROUP_WORDS + w) % TREE_NODES == 0) begin
                class_next[b][(g*GROUP_WORDS+w)/TREE_NODES] =
                    class_vote_i[b][(g*GROUP_WORDS+w)/TREE_NODES];
              end
            end
            if (visit_word_i[w] && (g * GROUP_WORDS + w >= WP_BASE) &&
                (g * GROUP_WORDS + w < WP_BASE + NUM_WP)) begin
              wp_next[b][g*GROUP_WORDS+w-WP_BASE]     = wp_vote_i[b][g*GROUP_WORDS+w-WP_BASE];
              select_next[b][g*GROUP_WORDS+w-WP_BASE] = select_vote_i[b][g*GROUP_WORDS+w-WP_BASE];
            end
            if (visit_word_i[w] && (g * GROUP_WORDS + w >= LEAF_BASE) &&
                (g * GROUP_WORDS + w < LEAF_BASE + NUM_LEAVES)) begin
              leaf_next[b][g*GROUP_WORDS+w-LEAF_BASE] = leaf_vote_i[b][g*GROUP_WORDS+w-LEAF_BASE];
            end
          end
        end
      end
    end

    // shadow write
    if (write_valid_i) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (32'(write_bank_i) == b) begin
          for (int unsigned n = 0; n < NUM_NODES; n++) begin
            if (32'(write_addr_i) == n) begin
              threshold_next[b][n] = write_data_i[THRESH_W-1:0];
              feature_next[b][n]   = write_data_i[THRESH_W+:FEAT_IDX_W];
            end
          end
          for (int unsigned t = 0; t < NUM_TREES; t++) begin
            if (32'(write_addr_i) == t * TREE_NODES) begin
              class_next[b][t] = write_data_i[CLASS_BIT];
            end
          end
          for (int unsigned k = 0; k < NUM_WP; k++) begin
            if (32'(write_addr_i) == WP_BASE + k) begin
              wp_next[b][k]     = write_data_i[SCORE_W-1:0];
              select_next[b][k] = write_data_i[SELECT_BIT];
            end
          end
          for (int unsigned l = 0; l < NUM_LEAVES; l++) begin
            if (32'(write_addr_i) == LEAF_BASE + l) begin
              leaf_next[b][l] = write_data_i[LEAF_W-1:0];
            end
          end
        end
      end
    end

    // injection
    if (inject_valid_i) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (32'(inject_bank_i) == b) begin
          for (int unsigned n = 0; n < NUM_NODES; n++) begin
            if (32'(inject_addr_i) == n) begin
              threshold_next[b][n] = threshold_next[b][n] ^ inject_mask_i[THRESH_W-1:0];
              feature_next[b][n]   = feature_next[b][n] ^ inject_mask_i[THRESH_W+:FEAT_IDX_W];
            end
          end
          for (int unsigned t = 0; t < NUM_TREES; t++) begin
            if (32'(inject_addr_i) == t * TREE_NODES) begin
              class_next[b][t] = class_next[b][t] ^ inject_mask_i[CLASS_BIT];
            end
          end
          for (int unsigned k = 0; k < NUM_WP; k++) begin
            if (32'(inject_addr_i) == WP_BASE + k) begin
              wp_next[b][k]     = wp_next[b][k] ^ inject_mask_i[SCORE_W-1:0];
              select_next[b][k] = select_next[b][k] ^ inject_mask_i[SELECT_BIT];
            end
          end
          for (int unsigned l = 0; l < NUM_LEAVES; l++) begin
            if (32'(inject_addr_i) == LEAF_BASE + l) begin
              leaf_next[b][l] = leaf_next[b][l] ^ inject_mask_i[LEAF_W-1:0];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        for (int unsigned n = 0; n < NUM_NODES; n++) begin
          feature_q[b][n]   <= '0;
          threshold_q[b][n] <= '0;
        end
        for (int unsigned l = 0; l < NUM_LEAVES; l++) begin
          leaf_q[b][l] <= '0;
        end
        wp_q[b]     <= '0;
        class_q[b]  <= '0;
        select_q[b] <= '0;
      end
      state_q <= STATE_RESET;
    end else begin
      feature_q   <= feature_next;
      threshold_q <= threshold_next;
      leaf_q      <= leaf_next;
      wp_q        <= wp_next;
      class_q     <= class_next;
      select_q    <= select_next;
      state_q     <= state_next_i ^ state_flip_i;
    end
  end

  assign feature_o   = feature_q;
  assign threshold_o = threshold_q;
  assign leaf_o      = leaf_q;
  assign wp_o        = wp_q;
  assign class_o     = class_q;
  assign select_o    = select_q;
  assign state_o     = state_q;

  // ELABORATION CHECKS
  if (NUM_NODES > WP_BASE) begin : g_nodes_fit
    $error("mzg_model_copy: %0d node words overlap the working points", NUM_NODES);
  end
  if (WORD_BITS < SELECT_BIT + 1 || WORD_BITS < LEAF_W) begin : g_word_bits
    $error("mzg_model_copy: a field lies outside the %0d word bits", WORD_BITS);
  end

  // ASSERTIONS
  a_one_group_visited :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(visit_group_i));

  a_one_word_visited :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(visit_word_i));

endmodule
