// Scrub pointer step, registered visit select, correction events, count and last record of a model store.
module mzg_model_scrub
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter int unsigned NUM_ITEMS = 7,
    localparam int unsigned NUM_COPIES = 3,
    localparam int unsigned NUM_BANKS = 2,
    localparam int unsigned NUM_TREES = CFG.num_trees,
    localparam int unsigned NUM_NODES = num_nodes(CFG),
    localparam int unsigned NUM_LEAVES = num_leaves(CFG),
    localparam int unsigned LEAF_W = CFG.leaf_w,
    localparam int unsigned BANK_ADDR_W = 11,
    localparam int unsigned POINTER_W = BANK_ADDR_W + 1,
    localparam int unsigned GROUP_WORDS = 16,
    localparam int unsigned NUM_GROUPS = (1 << BANK_ADDR_W) / GROUP_WORDS,
    localparam int unsigned ITEM_W = $clog2(NUM_ITEMS),
    localparam int unsigned COUNT_W = 16,
    localparam int unsigned WORD_W = 32
) (
    input logic clk,
    input logic rst_n,

    // Voted scrub state, and the pointer it moves to
    input  logic                 enable_i,
    input  logic [POINTER_W-1:0] pointer_i,
    output logic [POINTER_W-1:0] pointer_next_o,

    output logic [NUM_BANKS-1:0][ NUM_GROUPS-1:0] visit_group_o,
    output logic [GROUP_WORDS-1:0]                visit_word_o,

    // Every copy of the image, for the compare in the visit cycle
    input logic [NUM_COPIES-1:0][NUM_BANKS-1:0][ NUM_NODES-1:0][FEAT_IDX_W-1:0] feature_i,
    input logic [NUM_COPIES-1:0][NUM_BANKS-1:0][ NUM_NODES-1:0][  THRESH_W-1:0] threshold_i,
    input logic [NUM_COPIES-1:0][NUM_BANKS-1:0][NUM_LEAVES-1:0][    LEAF_W-1:0] leaf_i,
    input logic [NUM_COPIES-1:0][NUM_BANKS-1:0][    NUM_WP-1:0][   SCORE_W-1:0] wp_i,
    input logic [NUM_COPIES-1:0][NUM_BANKS-1:0][ NUM_TREES-1:0]                 class_i,
    input logic [NUM_COPIES-1:0][NUM_BANKS-1:0][    NUM_WP-1:0]                 select_i,

    // Shadow write landing in this cycle
    input logic                   write_valid_i,
    input logic                   write_bank_i,
    input logic [BANK_ADDR_W-1:0] write_addr_i,

    // Copies of each state item that differ from its majority in this cycle
    input logic [NUM_ITEMS-1:0][NUM_COPIES-1:0] state_differ_i,

    input  logic               count_clear_i,  // write of the count taking effect
    input  logic               last_read_i,    // read of the last record sampling it
    output logic [COUNT_W-1:0] count_o,
    output logic [ WORD_W-1:0] last_o,
    output logic               event_o
);

  localparam int unsigned WP_BASE = 'h3E0;
  localparam int unsigned LEAF_BASE = 'h400;
  localparam int unsigned TREE_NODES = (1 << CFG.tree_depth) - 1;
  localparam int unsigned WORD_BITS = THRESH_W + FEAT_IDX_W + 1;
  localparam int unsigned GROUP_BITS = $clog2(GROUP_WORDS);
  localparam int unsigned MID_W = 3;
  localparam int unsigned NUM_MIDS = 1 << MID_W;
  localparam int unsigned NUM_HIGHS = NUM_BANKS * NUM_GROUPS / NUM_MIDS;
  localparam int unsigned VISIT_STEPS = 2;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // Last record fields
  localparam int unsigned LAST_BANK_BIT = BANK_ADDR_W;
  localparam int unsigned LAST_STATE_BIT = 12;
  localparam int unsigned LAST_COPIES_LSB = 16;
  localparam int unsigned LAST_SEEN_BIT = 30;
  localparam int unsigned LAST_MORE_BIT = 31;

  // POINTER STEP
  // Image words in address order, bank 0 then bank 1. An address outside the image, which
  // takes two upsets in one pointer bit, goes on to the next image word.
  logic                   pointer_bank;
  logic [BANK_ADDR_W-1:0] pointer_addr;
  logic [  POINTER_W-1:0] pointer_step;

  assign pointer_bank = pointer_i[BANK_ADDR_W];
  assign pointer_addr = pointer_i[BANK_ADDR_W-1:0];

  always_comb begin
    pointer_step = {pointer_bank, pointer_addr + 1'b1};
    if ((32'(pointer_addr) >= NUM_NODES - 1) && (32'(pointer_addr) < WP_BASE)) begin
      pointer_step = {pointer_bank, BANK_ADDR_W'(WP_BASE)};
    end
    if ((32'(pointer_addr) >= WP_BASE + NUM_WP - 1) && (32'(pointer_addr) < LEAF_BASE)) begin
      pointer_step = {pointer_bank, BANK_ADDR_W'(LEAF_BASE)};
    end
    if (32'(pointer_addr) >= LEAF_BASE + NUM_LEAVES - 1) begin
      pointer_step = {!pointer_bank, BANK_ADDR_W'(0)};
    end
  end

  assign pointer_next_o = enable_i ? pointer_step : pointer_i;

  // VISIT SELECT
  // The first step decodes the bank with the top address bits, the next three bits and the
  // low four bits apart; the second forms the group select. The word select is the AND of a
  // group and a word bit, taken at the copies.
  logic [  NUM_HIGHS-1:0]                 high_q;
  logic [   NUM_MIDS-1:0]                 mid_q;
  logic [GROUP_WORDS-1:0]                 low_q;
  logic [NUM_BANKS-1:0][ NUM_GROUPS-1:0]  visit_group_q;
  logic [GROUP_WORDS-1:0]                 visit_word_q;
  logic [VISIT_STEPS-1:0]                 visit_on_q;
  logic [  POINTER_W-1:0]                 visit_pointer_q[VISIT_STEPS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_q          <= '0;
      mid_q           <= '0;
      low_q           <= '0;
      visit_group_q   <= '0;
      visit_word_q    <= '0;
      visit_on_q      <= '0;
      visit_pointer_q <= '{default: '0};
    end else begin
      high_q <= '0;
      if (enable_i) begin
        high_q[pointer_i[POINTER_W-1:GROUP_BITS+MID_W]] <= 1'b1;
      end
      mid_q <= '0;
      mid_q[pointer_addr[GROUP_BITS+:MID_W]] <= 1'b1;
      low_q <= '0;
      low_q[pointer_addr[GROUP_BITS-1:0]] <= 1'b1;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
          visit_group_q[b][g] <= high_q[(b*NUM_GROUPS+g)/NUM_MIDS] && mid_q[g%NUM_MIDS];
        end
      end
      visit_word_q       <= low_q;
      visit_on_q         <= {visit_on_q[0], enable_i};
      visit_pointer_q[0] <= pointer_i;
      visit_pointer_q[1] <= visit_pointer_q[0];
    end
  end

  assign visit_group_o = visit_group_q;
  assign visit_word_o  = visit_word_q;

  // WORD COMPARE
  // In the visit cycle the selected group picks its word from each copy and finds the copies
  // that differ from the majority. Only the group flags are registered.
  logic                  visit_on;
  logic [POINTER_W-1:0]  visit_pointer;
  logic                  write_on_visit;

  assign visit_on = visit_on_q[VISIT_STEPS-1];
  assign visit_pointer = visit_pointer_q[VISIT_STEPS-1];
  assign write_on_visit = write_valid_i && (write_bank_i == visit_pointer[BANK_ADDR_W]) &&
      (write_addr_i == visit_pointer[BANK_ADDR_W-1:0]);

  logic [NUM_BANKS-1:0][NUM_GROUPS-1:0][NUM_COPIES-1:0] group_copies_next;

  always_comb begin : p_compare
    logic        [NUM_COPIES-1:0][WORD_BITS-1:0] word;
    logic        [ WORD_BITS-1:0]                majority;
    int unsigned                                 address;
    word     = '0;
    majority = '0;
    address  = 0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        group_copies_next[b][g] = '0;
        if (visit_group_q[b][g]) begin
          word = '0;
          for (int unsigned w = 0; w < GROUP_WORDS; w++) begin
            address = g * GROUP_WORDS + w;
            for (int unsigned c = 0; c < NUM_COPIES; c++) begin
              if (visit_word_q[w] && (address < NUM_NODES)) begin
                word[c][THRESH_W-1:0] = word[c][THRESH_W-1:0] | threshold_i[c][b][address];
                word[c][THRESH_W+:FEAT_IDX_W] = word[c][THRESH_W+:FEAT_IDX_W] |
                    feature_i[c][b][address];
                if (address % TREE_NODES == 0) begin
                  word[c][WORD_BITS-1] = word[c][WORD_BITS-1] |
                      class_i[c][b][address/TREE_NODES];
                end
              end
              if (visit_word_q[w] && (address >= WP_BASE) && (address < WP_BASE + NUM_WP)) begin
                word[c][SCORE_W-1:0] = word[c][SCORE_W-1:0] | wp_i[c][b][address-WP_BASE];
                word[c][SCORE_W] = word[c][SCORE_W] | select_i[c][b][address-WP_BASE];
              end
              if (visit_word_q[w] && (address >= LEAF_BASE) &&
                  (address < LEAF_BASE + NUM_LEAVES)) begin
                word[c][LEAF_W-1:0] = word[c][LEAF_W-1:0] | leaf_i[c][b][address-LEAF_BASE];
              end
            end
          end
          majority = (word[0] & word[1]) | (word[0] & word[2]) | (word[1] & word[2]);
          for (int unsigned c = 0; c < NUM_COPIES; c++) begin
            group_copies_next[b][g][c] = (word[c] != majority);
          end
        end
      end
    end
  end

  // EVENT STEPS
  // Events of cycle t are found in t, reduced in t+1, and counted and recorded at the end of
  // t+2.
  logic [NUM_BANKS-1:0][NUM_GROUPS-1:0][NUM_COPIES-1:0] group_copies_q;
  logic                                                 visit_count_q;
  logic [  POINTER_W-1:0]                               visit_addr_q;
  logic                                                 word_event_q;
  logic [  POINTER_W-1:0]                               word_addr_q;
  logic [ NUM_COPIES-1:0]                               word_copies_q;
  logic [ NUM_COPIES-1:0]                               group_copies;

  logic                                                 state_event;
  logic [     ITEM_W-1:0]                               state_item;
  logic [ NUM_COPIES-1:0]                               state_copies;
  logic [VISIT_STEPS-1:0]                               state_event_q;
  logic [     ITEM_W-1:0]                               state_item_q  [VISIT_STEPS];
  logic [ NUM_COPIES-1:0]                               state_copies_q[VISIT_STEPS];

  // lowest-coded item that differs
  always_comb begin
    state_event  = 1'b0;
    state_item   = '0;
    state_copies = '0;
    for (int i = NUM_ITEMS - 1; i >= 0; i--) begin
      if (state_differ_i[i] != '0) begin
        state_event  = 1'b1;
        state_item   = ITEM_W'(i);
        state_copies = state_differ_i[i];
      end
    end
  end

  always_comb begin
    group_copies = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        group_copies = group_copies | group_copies_q[b][g];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_copies_q <= '0;
      visit_count_q  <= 1'b0;
      visit_addr_q   <= '0;
      word_event_q   <= 1'b0;
      word_addr_q    <= '0;
      word_copies_q  <= '0;
      state_event_q  <= '0;
      state_item_q   <= '{default: '0};
      state_copies_q <= '{default: '0};
    end else begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
          group_copies_q[b][g] <= group_copies_next[b][g];
        end
      end
      visit_count_q     <= visit_on && !write_on_visit;
      visit_addr_q      <= visit_pointer;
      word_event_q      <= visit_count_q && (group_copies != '0);
      word_addr_q       <= visit_addr_q;
      word_copies_q     <= group_copies;

      state_event_q     <= {state_event_q[0], state_event};
      state_item_q[0]   <= state_item;
      state_item_q[1]   <= state_item_q[0];
      state_copies_q[0] <= state_copies;
      state_copies_q[1] <= state_copies_q[0];
    end
  end

  // COUNT AND LAST RECORD
  logic [COUNT_W-1:0] count_q;
  logic [ WORD_W-1:0] last_q;
  logic               event_q;
  logic               state_counted;
  logic [        1:0] events;
  logic [COUNT_W-1:0] count_base;
  logic [  COUNT_W:0] count_sum;
  logic [ WORD_W-1:0] last_next;
  logic               seen_base;
  logic               more_base;

  assign state_counted = state_event_q[VISIT_STEPS-1];
  assign events = 2'(word_event_q) + 2'(state_counted);
  assign count_base = count_clear_i ? '0 : count_q;
  assign count_sum = {1'b0, count_base} + (COUNT_W + 1)'(events);
  assign seen_base = last_q[LAST_SEEN_BIT] && !last_read_i;
  assign more_base = last_q[LAST_MORE_BIT] && !last_read_i;

  always_comb begin
    last_next = last_q;
    if (word_event_q) begin
      last_next = '0;
      last_next[BANK_ADDR_W-1:0] = word_addr_q[BANK_ADDR_W-1:0];
      last_next[LAST_BANK_BIT] = word_addr_q[BANK_ADDR_W];
      last_next[LAST_COPIES_LSB+:NUM_COPIES] = word_copies_q;
    end else if (state_counted) begin
      last_next = '0;
      last_next[ITEM_W-1:0] = state_item_q[VISIT_STEPS-1];
      last_next[LAST_STATE_BIT] = 1'b1;
      last_next[LAST_COPIES_LSB+:NUM_COPIES] = state_copies_q[VISIT_STEPS-1];
    end
    last_next[LAST_SEEN_BIT] = seen_base || (events != '0);
    last_next[LAST_MORE_BIT] = more_base || (seen_base && (events != '0)) || (events == 2'd2);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      last_q  <= '0;
      event_q <= 1'b0;
    end else begin
      count_q <= count_sum[COUNT_W] ? COUNT_MAX : count_sum[COUNT_W-1:0];
      last_q  <= last_next;
      event_q <= (events != '0);
    end
  end

  assign count_o = count_q;
  assign last_o  = last_q;
  assign event_o = event_q;

  // ELABORATION CHECKS
  if (NUM_HIGHS != (1 << (POINTER_W - GROUP_BITS - MID_W))) begin : g_select_split
    $error("mzg_model_scrub: %0d top selects do not cover the pointer", NUM_HIGHS);
  end
  if (NUM_ITEMS > (1 << ITEM_W)) begin : g_item_code
    $error("mzg_model_scrub: %0d state items need a wider code", NUM_ITEMS);
  end

  // ASSERTIONS
  logic pointer_in_image;

  assign pointer_in_image = (32'(pointer_addr) < NUM_NODES) ||
      ((32'(pointer_addr) >= WP_BASE) && (32'(pointer_addr) < WP_BASE + NUM_WP)) ||
      ((32'(pointer_addr) >= LEAF_BASE) && (32'(pointer_addr) < LEAF_BASE + NUM_LEAVES));

  a_one_group_selected :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(visit_group_q));

  a_one_word_selected :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(visit_word_q));

  a_pointer_stays_in_image :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pointer_in_image |=> pointer_in_image);

  a_pointer_holds_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !enable_i |=> $stable(pointer_i));

  // The next image word is one address on, or the first word of the next region or bank
  a_pointer_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && enable_i && pointer_in_image |=>
      (pointer_i == $past(pointer_i) + 1'b1) ||
      ((32'(pointer_addr) == WP_BASE) && (32'($past(pointer_addr)) == NUM_NODES - 1)) ||
      ((32'(pointer_addr) == LEAF_BASE) && (32'($past(pointer_addr)) == WP_BASE + NUM_WP - 1)) ||
      ((pointer_addr == '0) && (pointer_bank != $past(pointer_bank)) &&
       (32'($past(pointer_addr)) == LEAF_BASE + NUM_LEAVES - 1)));

  a_visit_on_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
      visit_on |-> visit_group_q[visit_pointer[BANK_ADDR_W]][visit_pointer[BANK_ADDR_W-1:GROUP_BITS]]
      && visit_word_q[visit_pointer[GROUP_BITS-1:0]]);

  a_no_visit_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !visit_on |-> visit_group_q == '0);

  a_count_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !count_clear_i && (32'(count_q) + 32'(events) <= 32'(COUNT_MAX)) |=>
      count_q == $past(count_q) + COUNT_W'($past(events)));

  a_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !count_clear_i && (count_q == COUNT_MAX) |=> count_q == COUNT_MAX);

  c_word_event :
  cover property (@(posedge clk) disable iff (!rst_n) word_event_q);

  c_state_event :
  cover property (@(posedge clk) disable iff (!rst_n) state_counted);

  c_shared_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) word_event_q && state_counted);

  c_write_on_visit :
  cover property (@(posedge clk) disable iff (!rst_n) visit_on && write_on_visit);

endmodule
