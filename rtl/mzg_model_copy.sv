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
    localparam int unsigned WORD_BITS = THRESH_W + FEAT_IDX_W + 1,
    localparam int unsigned BIT_W = $clog2(WORD_BITS),
    localparam int unsigned GROUP_BITS = $clog2(GROUP_WORDS),
    localparam int unsigned GROUP_ADDR_W = BANK_ADDR_W - GROUP_BITS
) (
    input logic clk,
    input logic rst_n,

    // Shadow write taken from the bus in this cycle, the same for every copy
    input logic                   write_i,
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

    // Injection into this copy taken in this cycle: bank, word and bit to complement
    input logic                   inject_i,
    input logic                   inject_bank_i,
    input logic [BANK_ADDR_W-1:0] inject_addr_i,
    input logic [      BIT_W-1:0] inject_bit_i,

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

  // REQUESTS
  // Every copy registers the shadow write and its injection itself. The registers of the three
  // copies are equal but for the injection's valid, so they carry keep: one register of each
  // would drive every word of all three copies, and an upset in it would reach all three.
  (* keep *)logic                   write_valid_q;
  (* keep *)logic                   write_bank_q;
  (* keep *)logic [BANK_ADDR_W-1:0] write_addr_q;
  (* keep *)logic [  WORD_BITS-1:0] write_data_q;
  logic                             inject_valid_q;
  (* keep *)logic                   inject_bank_q;
  (* keep *)logic [BANK_ADDR_W-1:0] inject_addr_q;
  (* keep *)logic [  WORD_BITS-1:0] inject_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q  <= 1'b0;
      inject_valid_q <= 1'b0;
    end else begin
      write_valid_q  <= write_i;
      inject_valid_q <= inject_i;
    end
  end

  always_ff @(posedge clk) begin
    write_bank_q  <= write_bank_i;
    write_addr_q  <= write_addr_i;
    write_data_q  <= write_data_i;
    inject_bank_q <= inject_bank_i;
    inject_addr_q <= inject_addr_i;
    for (int unsigned i = 0; i < WORD_BITS; i++) begin
      inject_mask_q[i] <= (32'(inject_bit_i) == i);
    end
  end

  // NEXT VALUE
  // Write, else the vote at a visit, else hold, and then the injected bits flip. Each step
  // walks only the group its select or address names, so a quiet cycle costs a simulator a copy
  // of the image and one pass over the group selects.
  logic [NUM_BANKS-1:0][ NUM_NODES-1:0][FEAT_IDX_W-1:0] feature_next;
  logic [NUM_BANKS-1:0][ NUM_NODES-1:0][  THRESH_W-1:0] threshold_next;
  logic [NUM_BANKS-1:0][NUM_LEAVES-1:0][    LEAF_W-1:0] leaf_next;
  logic [NUM_BANKS-1:0][    NUM_WP-1:0][   SCORE_W-1:0] wp_next;
  logic [NUM_BANKS-1:0][ NUM_TREES-1:0]                 class_next;
  logic [NUM_BANKS-1:0][    NUM_WP-1:0]                 select_next;
  logic [ GROUP_BITS-1:0]                               write_word;
  logic [GROUP_ADDR_W-1:0]                              write_group;
  logic [ GROUP_BITS-1:0]                               inject_word;
  logic [GROUP_ADDR_W-1:0]                              inject_group;

  assign write_word   = write_addr_q[GROUP_BITS-1:0];
  assign write_group  = write_addr_q[BANK_ADDR_W-1:GROUP_BITS];
  assign inject_word  = inject_addr_q[GROUP_BITS-1:0];
  assign inject_group = inject_addr_q[BANK_ADDR_W-1:GROUP_BITS];

  always_comb begin : p_next
    int unsigned word;  // address of the word at hand
    word           = 0;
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
            if (visit_word_i[w]) begin
              word = g * GROUP_WORDS + w;
              if (word < NUM_NODES) begin
                feature_next[b][word]   = feature_vote_i[b][word];
                threshold_next[b][word] = threshold_vote_i[b][word];
                if (word % TREE_NODES == 0) begin
                  class_next[b][word/TREE_NODES] = class_vote_i[b][word/TREE_NODES];
                end
              end
              if ((word >= WP_BASE) && (word < WP_BASE + NUM_WP)) begin
                wp_next[b][word-WP_BASE]     = wp_vote_i[b][word-WP_BASE];
                select_next[b][word-WP_BASE] = select_vote_i[b][word-WP_BASE];
              end
              if ((word >= LEAF_BASE) && (word < LEAF_BASE + NUM_LEAVES)) begin
                leaf_next[b][word-LEAF_BASE] = leaf_vote_i[b][word-LEAF_BASE];
              end
            end
          end
        end
      end
    end

    // shadow write
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        if (write_valid_q && (32'(write_bank_q) == b) && (32'(write_group) == g)) begin
          for (int unsigned w = 0; w < GROUP_WORDS; w++) begin
            if (32'(write_word) == w) begin
              word = g * GROUP_WORDS + w;
              if (word < NUM_NODES) begin
                threshold_next[b][word] = write_data_q[THRESH_W-1:0];
                feature_next[b][word]   = write_data_q[THRESH_W+:FEAT_IDX_W];
                if (word % TREE_NODES == 0) begin
                  class_next[b][word/TREE_NODES] = write_data_q[CLASS_BIT];
                end
              end
              if ((word >= WP_BASE) && (word < WP_BASE + NUM_WP)) begin
                wp_next[b][word-WP_BASE]     = write_data_q[SCORE_W-1:0];
                select_next[b][word-WP_BASE] = write_data_q[SELECT_BIT];
              end
              if ((word >= LEAF_BASE) && (word < LEAF_BASE + NUM_LEAVES)) begin
                leaf_next[b][word-LEAF_BASE] = write_data_q[LEAF_W-1:0];
              end
            end
          end
        end
      end
    end

    // injection, on top of what the word loads in this cycle
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        if (inject_valid_q && (32'(inject_bank_q) == b) && (32'(inject_group) == g)) begin
          for (int unsigned w = 0; w < GROUP_WORDS; w++) begin
            if (32'(inject_word) == w) begin
              word = g * GROUP_WORDS + w;
              if (word < NUM_NODES) begin
                threshold_next[b][word] = threshold_next[b][word] ^ inject_mask_q[THRESH_W-1:0];
                feature_next[b][word] = feature_next[b][word] ^
                    inject_mask_q[THRESH_W+:FEAT_IDX_W];
                if (word % TREE_NODES == 0) begin
                  class_next[b][word/TREE_NODES] = class_next[b][word/TREE_NODES] ^
                      inject_mask_q[CLASS_BIT];
                end
              end
              if ((word >= WP_BASE) && (word < WP_BASE + NUM_WP)) begin
                wp_next[b][word-WP_BASE] = wp_next[b][word-WP_BASE] ^ inject_mask_q[SCORE_W-1:0];
                select_next[b][word-WP_BASE] = select_next[b][word-WP_BASE] ^
                    inject_mask_q[SELECT_BIT];
              end
              if ((word >= LEAF_BASE) && (word < LEAF_BASE + NUM_LEAVES)) begin
                leaf_next[b][word-LEAF_BASE] = leaf_next[b][word-LEAF_BASE] ^
                    inject_mask_q[LEAF_W-1:0];
              end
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
    end else begin
      feature_q   <= feature_next;
      threshold_q <= threshold_next;
      leaf_q      <= leaf_next;
      wp_q        <= wp_next;
      class_q     <= class_next;
      select_q    <= select_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_RESET;
    end else begin
      state_q <= state_next_i ^ state_flip_i;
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

  a_write_apart_from_injection :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_valid_q && inject_valid_q));

  a_one_word_visited :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(visit_word_i));

endmodule
