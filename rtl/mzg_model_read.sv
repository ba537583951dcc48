// Read mux of a model store's voted banks, cut into registered one-hot select and OR steps.
module mzg_model_read
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    localparam int unsigned NUM_BANKS = 2,
    localparam int unsigned NUM_TREES = CFG.num_trees,
    localparam int unsigned NUM_NODES = num_nodes(CFG),
    localparam int unsigned NUM_LEAVES = num_leaves(CFG),
    localparam int unsigned LEAF_W = CFG.leaf_w,
    localparam int unsigned BANK_ADDR_W = 11,
    localparam int unsigned WORD_W = 32,
    localparam int unsigned LOAD_STEPS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [ LOAD_STEPS-1:0] load_i,  // a read is in the step ahead of each register
    input logic                   bank_i,
    input logic [BANK_ADDR_W-1:0] addr_i,

    input logic [NUM_BANKS-1:0][ NUM_NODES-1:0][FEAT_IDX_W-1:0] feature_i,
    input logic [NUM_BANKS-1:0][ NUM_NODES-1:0][  THRESH_W-1:0] threshold_i,
    input logic [NUM_BANKS-1:0][NUM_LEAVES-1:0][    LEAF_W-1:0] leaf_i,
    input logic [NUM_BANKS-1:0][    NUM_WP-1:0][   SCORE_W-1:0] wp_i,
    input logic [NUM_BANKS-1:0][ NUM_TREES-1:0]                 class_i,
    input logic [NUM_BANKS-1:0][    NUM_WP-1:0]                 select_i,

    output logic [WORD_W-1:0] word_o
);

  localparam int unsigned BANK_WORDS = 1 << BANK_ADDR_W;
  localparam int unsigned WP_BASE = 'h3E0;
  localparam int unsigned LEAF_BASE = 'h400;
  localparam int unsigned TREE_NODES = (1 << CFG.tree_depth) - 1;
  localparam int unsigned CLASS_BIT = THRESH_W + FEAT_IDX_W;
  localparam int unsigned GROUP_WORDS = 16;
  localparam int unsigned GROUP_BITS = $clog2(GROUP_WORDS);
  localparam int unsigned NUM_GROUPS = BANK_WORDS / GROUP_WORDS;
  localparam int unsigned SECTION_GROUPS = 8;
  localparam int unsigned NUM_SECTIONS = NUM_GROUPS / SECTION_GROUPS;

  // Register value of word a of bank b, zero-extended. Unmapped words read zero.
  function automatic logic [WORD_W-1:0] bank_word(int unsigned b, int unsigned a);
    logic [WORD_W-1:0] word;
    word = '0;
    if (a < NUM_NODES) begin
      word = WORD_W'({feature_i[b][a], threshold_i[b][a]});
      if (a % TREE_NODES == 0) begin
        word[CLASS_BIT] = class_i[b][a/TREE_NODES];
      end
    end
    if ((a >= WP_BASE) && (a < WP_BASE + NUM_WP)) begin
      word = WORD_W'({select_i[b][a-WP_BASE], wp_i[b][a-WP_BASE]});
    end
    if ((a >= LEAF_BASE) && (a < LEAF_BASE + NUM_LEAVES)) begin
      word = WORD_W'(leaf_i[b][a-LEAF_BASE]);
    end
    return word;
  endfunction

  // STEPS
  // Every word of both banks has a select flop, and each step loads only when a read is in it
  logic [NUM_BANKS-1:0][BANK_WORDS-1:0] word_sel_q;
  logic [   WORD_W-1:0]                 group_word_q     [  NUM_GROUPS];
  logic [   WORD_W-1:0]                 section_word_q   [NUM_SECTIONS];
  logic [   WORD_W-1:0]                 read_word_q;
  logic [NUM_BANKS-1:0][BANK_WORDS-1:0] word_sel_next;
  logic [   WORD_W-1:0]                 group_word_next  [  NUM_GROUPS];
  logic [   WORD_W-1:0]                 section_word_next[NUM_SECTIONS];
  logic [   WORD_W-1:0]                 read_word_next;

  always_comb begin
    word_sel_next = word_sel_q;
    if (load_i[0]) begin
      word_sel_next = '0;
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        if (32'(addr_i[BANK_ADDR_W-1:GROUP_BITS]) == g) begin
          for (int unsigned w = 0; w < GROUP_WORDS; w++) begin
            for (int unsigned b = 0; b < NUM_BANKS; b++) begin
              word_sel_next[b][g*GROUP_WORDS+w] = (32'(bank_i) == b) &&
                  (32'(addr_i[GROUP_BITS-1:0]) == w);
            end
          end
        end
      end
    end

    // Every step after the select is an OR, because at most one word carries a select
    group_word_next = group_word_q;
    if (load_i[1]) begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        group_word_next[g] = '0;
        for (int unsigned w = 0; w < GROUP_WORDS; w++) begin
          for (int unsigned b = 0; b < NUM_BANKS; b++) begin
            if (word_sel_q[b][g*GROUP_WORDS+w]) begin
              group_word_next[g] = group_word_next[g] | bank_word(b, g * GROUP_WORDS + w);
            end
          end
        end
      end
    end

    section_word_next = section_word_q;
    if (load_i[2]) begin
      for (int unsigned s = 0; s < NUM_SECTIONS; s++) begin
        section_word_next[s] = '0;
        for (int unsigned i = 0; i < SECTION_GROUPS; i++) begin
          section_word_next[s] = section_word_next[s] | group_word_q[s*SECTION_GROUPS+i];
        end
      end
    end

    read_word_next = read_word_q;
    if (load_i[3]) begin
      read_word_next = '0;
      for (int unsigned s = 0; s < NUM_SECTIONS; s++) begin
        read_word_next = read_word_next | section_word_q[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    word_sel_q     <= word_sel_next;
    group_word_q   <= group_word_next;
    section_word_q <= section_word_next;
    read_word_q    <= read_word_next;
  end

  assign word_o = read_word_q;

  // ELABORATION CHECKS
  if (BANK_WORDS != NUM_SECTIONS * SECTION_GROUPS * GROUP_WORDS) begin : g_read_mux_size
    $error("mzg_model_read: read mux steps do not cover %0d words", BANK_WORDS);
  end

  // ASSERTIONS
  // The selects hold between reads and are not reset, so from power-up they are checked only
  // where a read takes them. The first read clears every select before it sets its own.
  a_one_word_selected :
  assert property (@(posedge clk) disable iff (!rst_n) load_i[1] |-> $onehot0(word_sel_q));

endmodule
