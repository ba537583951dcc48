// Two triplicated banks of one tree ensemble with the host window, CRC-32 seal check, swap state and scrubber.
module mzg_model_store
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter type bus_req_t = mzg_rbus_req_t,
    parameter type bus_rsp_t = mzg_rbus_rsp_t,
    localparam int unsigned NUM_BANKS = 2,
    localparam int unsigned NUM_TREES = CFG.num_trees,
    localparam int unsigned NUM_NODES = num_nodes(CFG),
    localparam int unsigned NUM_LEAVES = num_leaves(CFG),
    localparam int unsigned LEAF_W = CFG.leaf_w
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  mzg_timing_t                                                 timing_i,
    input  bus_req_t                                                    rbus_req_i,
    output bus_rsp_t                                                    rbus_rsp_o,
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

  // WINDOW LAYOUT
  localparam int unsigned WORD_W = 32;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned BANK_ADDR_W = 11;
  localparam int unsigned BANK_WORDS = 1 << BANK_ADDR_W;
  localparam int unsigned WP_BASE = 'h3E0;
  localparam int unsigned LEAF_BASE = 'h400;
  localparam int unsigned TREE_NODES = (1 << CFG.tree_depth) - 1;
  localparam int unsigned CLASS_BIT = THRESH_W + FEAT_IDX_W;  // root node words only
  localparam int unsigned SELECT_BIT = SCORE_W;
  localparam int unsigned WORD_BITS = CLASS_BIT + 1;  // widest image word
  localparam int unsigned DRAIN = drain_cycles(CFG);
  localparam int unsigned DRAIN_W = $clog2(DRAIN + 1);
  localparam int unsigned NUM_COPIES = 3;
  localparam int unsigned COPY_W = $clog2(NUM_COPIES + 1);
  localparam int unsigned POINTER_W = BANK_ADDR_W + 1;
  localparam int unsigned BIT_W = 5;
  localparam int unsigned COUNT_W = 16;

  localparam logic [13:0] REG_STATUS = 14'h800;
  localparam logic [13:0] REG_EXPECTED = 14'h801;
  localparam logic [13:0] REG_CHECK = 14'h802;
  localparam logic [13:0] REG_COMPUTED = 14'h803;
  localparam logic [13:0] REG_SCRUB = 14'h808;
  localparam logic [13:0] REG_SCRUB_COUNT = 14'h809;
  localparam logic [13:0] REG_SCRUB_LAST = 14'h80A;
  localparam logic [13:0] REG_INJECT = 14'h80B;

  // MODEL_INJECT fields
  localparam int unsigned INJECT_BANK_BIT = 11;
  localparam int unsigned INJECT_BIT_LSB = 16;
  localparam int unsigned INJECT_COPY_LSB = 24;
  localparam int unsigned INJECT_STATE_BIT = 31;

  // Store state held in three copies, one item per state code
  localparam int unsigned NUM_ITEMS = 7;
  localparam int unsigned ITEM_ACTIVE = 0;
  localparam int unsigned ITEM_VALID = 1;
  localparam int unsigned ITEM_SEALED = 2;
  localparam int unsigned ITEM_PENDING = 3;
  localparam int unsigned ITEM_TARGET = 4;
  localparam int unsigned ITEM_ENABLE = 5;
  localparam int unsigned ITEM_POINTER = 6;
  localparam int unsigned ITEM_WIDTH[NUM_ITEMS] = '{1, 1, 1, 1, TAG_W, 1, POINTER_W};
  localparam int unsigned ITEM_LSB[NUM_ITEMS] = '{0, 1, 2, 3, 4, 4 + TAG_W, 5 + TAG_W};
  localparam int unsigned STATE_W = 5 + TAG_W + POINTER_W;
  localparam logic [STATE_W-1:0] STATE_RESET = STATE_W'(1) << ITEM_LSB[ITEM_ENABLE];

  // Bank read mux in registered steps: a decoded select per word and bank, one word of every
  // Visit select of the scrubber: one select per group of 16 words and one per word of a group
  localparam int unsigned GROUP_WORDS = 16;
  localparam int unsigned NUM_GROUPS = BANK_WORDS / GROUP_WORDS;
  localparam int unsigned READ_STEPS = 5;  // port, select, group, section, word

  localparam logic [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;

  // Reflected CRC-32, one 32-bit word a call, byte 0 first and LSB first
  function automatic logic [CRC_W-1:0] crc32_word(logic [CRC_W-1:0] crc, logic [WORD_W-1:0] word);
    logic [CRC_W-1:0] c;
    c = crc;
    for (int unsigned i = 0; i < WORD_W; i++) begin
      c = (c[0] ^ word[i]) ? ((c >> 1) ^ CRC_POLY) : (c >> 1);
    end
    return c;
  endfunction

  // The step is linear in the CRC and the word, so bit j of the next CRC is the parity of the
  // input bits in mask j. Written this way each bit is one balanced XOR tree instead of the
  // 32 chained steps of the loop above.
  function automatic logic [CRC_W-1:0][CRC_W+WORD_W-1:0] crc32_masks();
    logic [CRC_W-1:0][CRC_W+WORD_W-1:0] masks;
    logic [CRC_W+WORD_W-1:0]            unit;
    logic [       CRC_W-1:0]            column;
    masks = '0;
    for (int unsigned k = 0; k < CRC_W + WORD_W; k++) begin
      unit = '0;
      unit[k] = 1'b1;
      column = crc32_word(unit[CRC_W-1:0], unit[CRC_W+:WORD_W]);
      for (int unsigned j = 0; j < CRC_W; j++) begin
        masks[j][k] = column[j];
      end
    end
    return masks;
  endfunction

  localparam logic [CRC_W-1:0][CRC_W+WORD_W-1:0] CRC_MASKS = crc32_masks();

  typedef enum logic [1:0] {
    BUS_IDLE,
    BUS_READ,
    BUS_DONE
  } bus_state_e;

  // COPIES
  logic [NUM_COPIES-1:0][NUM_BANKS-1:0][ NUM_NODES-1:0][FEAT_IDX_W-1:0] copy_feature;
  logic [NUM_COPIES-1:0][NUM_BANKS-1:0][ NUM_NODES-1:0][  THRESH_W-1:0] copy_threshold;
  logic [NUM_COPIES-1:0][NUM_BANKS-1:0][NUM_LEAVES-1:0][    LEAF_W-1:0] copy_leaf;
  logic [NUM_COPIES-1:0][NUM_BANKS-1:0][    NUM_WP-1:0][   SCORE_W-1:0] copy_wp;
  logic [NUM_COPIES-1:0][NUM_BANKS-1:0][ NUM_TREES-1:0]                 copy_class;
  logic [NUM_COPIES-1:0][NUM_BANKS-1:0][    NUM_WP-1:0]                 copy_select;
  logic [NUM_COPIES-1:0][  STATE_W-1:0]                                 copy_state;

  logic [NUM_COPIES-1:0]                                                copy_inject;  // taken this cycle
  logic [NUM_COPIES-1:0][  STATE_W-1:0]                                 state_flip;
  logic [   STATE_W-1:0]                                                state_next;

  logic [NUM_BANKS-1:0][ NUM_GROUPS-1:0]                                visit_group;
  logic [GROUP_WORDS-1:0]                                               visit_word;

  // VOTE
  // Every reader takes the bitwise majority of the three copies, and no register holds it
  assign node_feature_o = (copy_feature[0] & copy_feature[1]) |
      (copy_feature[0] & copy_feature[2]) | (copy_feature[1] & copy_feature[2]);
  assign node_threshold_o = (copy_threshold[0] & copy_threshold[1]) |
      (copy_threshold[0] & copy_threshold[2]) | (copy_threshold[1] & copy_threshold[2]);
  assign leaf_o = (copy_leaf[0] & copy_leaf[1]) | (copy_leaf[0] & copy_leaf[2]) |
      (copy_leaf[1] & copy_leaf[2]);
  assign wp_o = (copy_wp[0] & copy_wp[1]) | (copy_wp[0] & copy_wp[2]) | (copy_wp[1] & copy_wp[2]);
  assign tree_class_o = (copy_class[0] & copy_class[1]) | (copy_class[0] & copy_class[2]) |
      (copy_class[1] & copy_class[2]);
  assign wp_select_o = (copy_select[0] & copy_select[1]) | (copy_select[0] & copy_select[2]) |
      (copy_select[1] & copy_select[2]);

  logic [  STATE_W-1:0] state;
  logic                 active;  // bank that classifies entering crossings
  logic                 active_valid;
  logic                 sealed;
  logic                 pending;
  logic [    TAG_W-1:0] target;
  logic                 scrub_enable;
  logic [POINTER_W-1:0] scrub_pointer;

  assign state = (copy_state[0] & copy_state[1]) | (copy_state[0] & copy_state[2]) |
      (copy_state[1] & copy_state[2]);
  assign active = state[ITEM_LSB[ITEM_ACTIVE]];
  assign active_valid = state[ITEM_LSB[ITEM_VALID]];
  assign sealed = state[ITEM_LSB[ITEM_SEALED]];
  assign pending = state[ITEM_LSB[ITEM_PENDING]];
  assign target = state[ITEM_LSB[ITEM_TARGET]+:TAG_W];
  assign scrub_enable = state[ITEM_LSB[ITEM_ENABLE]];
  assign scrub_pointer = state[ITEM_LSB[ITEM_POINTER]+:POINTER_W];

  // Copies of each state item that differ from its vote
  logic [NUM_ITEMS-1:0][NUM_COPIES-1:0] state_differ;

  always_comb begin
    for (int unsigned i = 0; i < NUM_ITEMS; i++) begin
      for (int unsigned c = 0; c < NUM_COPIES; c++) begin
        state_differ[i][c] = 1'b0;
        for (int unsigned s = ITEM_LSB[i]; s < ITEM_LSB[i] + ITEM_WIDTH[i]; s++) begin
          state_differ[i][c] = state_differ[i][c] | (copy_state[c][s] ^ state[s]);
        end
      end
    end
  end

  // SINGLE-COPY STATE
  logic [  DRAIN_W-1:0] drain_q;
  logic                 check_busy_q;
  logic                 check_passed_q;
  logic                 check_failed_q;
  logic [    CRC_W-1:0] expected_q;
  logic [    CRC_W-1:0] computed_q;
  logic [    CRC_W-1:0] crc_q;
  logic                 scan_issue_q;  // words of the image still to be issued
  logic [BANK_ADDR_W-1:0] scan_addr_q;

  bus_state_e           bus_state_q;
  logic                 rsp_ready_q;
  logic                 rsp_err_q;
  logic [   WORD_W-1:0] rsp_rdata_q;

  // SWAP FIRE
  // The swap unit's pulses act in the cycle they arrive: an arm already fires for a crossing
  // entering in that cycle, and a cancel stops a fire of that cycle. An arm is taken only with
  // the voted seal and no swap pending, whatever the swap unit decided.
  logic arm_taken;
  logic pending_fire;
  logic armed_fire;
  logic fire;
  logic shadow;
  logic locked;

  assign arm_taken = swap_arm_i && sealed && !pending;
  assign pending_fire = pending && !swap_cancel_i && (xing_tag_i == target);
  assign armed_fire = arm_taken && (xing_tag_i == swap_target_i);
  assign fire = xing_enter_i && (pending_fire || armed_fire);
  assign shadow = ~active;
  assign locked = check_busy_q || pending || (drain_q != '0);

  // The swap unit finds a fire of its deciding cycle from the pending target itself
  assign swap_ready_o = sealed && !pending;
  assign cancel_ready_o = pending;
  assign pending_target_o = target;

  // The engines read the select one cycle after a crossing's first candidate, when a swap that
  // fired on it has already turned the active bank
  assign bank_sel_o = active;
  assign bank_valid_o = active_valid;

  // ADDRESS DECODE
  logic [           13:0] addr;
  logic [BANK_ADDR_W-1:0] bank_addr;
  logic                   in_bank_space;
  logic                   is_node;
  logic                   is_wp;
  logic                   is_leaf;
  logic                   is_bank_word;

  assign addr = rbus_req_i.addr;
  assign bank_addr = addr[BANK_ADDR_W-1:0];
  assign in_bank_space = (addr[13:BANK_ADDR_W] == '0);
  assign is_node = in_bank_space && (32'(bank_addr) < NUM_NODES);
  assign is_wp = in_bank_space && (32'(bank_addr) >= WP_BASE) && (32'(bank_addr) < WP_BASE + NUM_WP);
  assign is_leaf = in_bank_space && (32'(bank_addr) >= LEAF_BASE) &&
      (32'(bank_addr) < LEAF_BASE + NUM_LEAVES);
  assign is_bank_word = is_node || is_wp || is_leaf;

  // INJECTION FIELDS
  // A word injection names an image word and a bit it holds, a state injection a state code
  // and a bit of its item. Copy 3 does not exist.
  logic [BANK_ADDR_W-1:0] inject_index;
  logic [      BIT_W-1:0] inject_bit;
  logic [     COPY_W-1:0] inject_copy;
  logic                   inject_state;
  logic                   inject_refused;

  assign inject_index = rbus_req_i.wdata[BANK_ADDR_W-1:0];
  assign inject_bit   = rbus_req_i.wdata[INJECT_BIT_LSB+:BIT_W];
  assign inject_copy  = rbus_req_i.wdata[INJECT_COPY_LSB+:COPY_W];
  assign inject_state = rbus_req_i.wdata[INJECT_STATE_BIT];

  always_comb begin
    inject_refused = 1'b1;
    if (inject_state) begin
      for (int unsigned i = 0; i < NUM_ITEMS; i++) begin
        if ((32'(inject_index) == i) && (32'(inject_bit) < ITEM_WIDTH[i])) begin
          inject_refused = 1'b0;
        end
      end
    end else if (32'(inject_index) < NUM_NODES) begin
      inject_refused = (32'(inject_index) % TREE_NODES == 0) ? (32'(inject_bit) > CLASS_BIT) :
          (32'(inject_bit) >= CLASS_BIT);
    end else if ((32'(inject_index) >= WP_BASE) && (32'(inject_index) < WP_BASE + NUM_WP)) begin
      inject_refused = (32'(inject_bit) > SELECT_BIT);
    end else if ((32'(inject_index) >= LEAF_BASE) &&
                 (32'(inject_index) < LEAF_BASE + NUM_LEAVES)) begin
      inject_refused = (32'(inject_bit) >= LEAF_W);
    end
    if (32'(inject_copy) >= NUM_COPIES) begin
      inject_refused = 1'b1;
    end
  end

  // BUS REQUESTS
  logic accept;
  logic reg_write;
  logic bank_write;
  logic bank_read;
  logic reg_write_err;
  logic check_start;
  logic expected_write;
  logic scrub_write;
  logic count_write;
  logic inject_write;
  logic last_read;

  assign accept = (bus_state_q == BUS_IDLE) && rbus_req_i.valid;
  assign reg_write = accept && rbus_req_i.write;
  assign bank_read = accept && !rbus_req_i.write && is_bank_word;
  assign bank_write = reg_write && is_bank_word && !locked;
  assign expected_write = reg_write && (addr == REG_EXPECTED);
  assign check_start = reg_write && (addr == REG_CHECK) && !check_busy_q && !pending;
  assign scrub_write = reg_write && (addr == REG_SCRUB);
  assign count_write = reg_write && (addr == REG_SCRUB_COUNT);
  assign inject_write = reg_write && (addr == REG_INJECT) && !inject_refused;
  assign last_read = accept && !rbus_req_i.write && (addr == REG_SCRUB_LAST);

  always_comb begin
    reg_write_err = 1'b1;
    if (is_bank_word) begin
      reg_write_err = locked;
    end else begin
      case (addr)
        REG_EXPECTED:    reg_write_err = 1'b0;
        REG_CHECK:       reg_write_err = check_busy_q || pending;
        REG_SCRUB:       reg_write_err = 1'b0;
        REG_SCRUB_COUNT: reg_write_err = 1'b0;
        REG_INJECT:      reg_write_err = inject_refused;
        default:         reg_write_err = 1'b1;
      endcase
    end
  end

  // WRITES TAKING EFFECT
  // A taken write or injection acts one cycle later from registers, in the cycle the store
  // answers, which keeps the word decode off the bus inputs. Nothing can read or swap the shadow
  // in that cycle because the bus is still busy. Each copy registers its own shadow write and
  // word injection, and the store keeps the write's word for the scrubber.
  logic                   write_valid_q;
  logic                   write_bank_q;
  logic [BANK_ADDR_W-1:0] write_addr_q;
  logic                   scrub_write_q;
  logic                   scrub_data_q;
  logic                   count_clear_q;
  logic                   inject_word_q;
  logic                   inject_state_q;
  logic [BANK_ADDR_W-1:0] inject_index_q;
  logic [     COPY_W-1:0] inject_copy_q;
  logic [      BIT_W-1:0] inject_bit_q;

  always_comb begin
    for (int unsigned c = 0; c < NUM_COPIES; c++) begin
      copy_inject[c] = inject_write && !inject_state && (32'(inject_copy) == c);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q  <= 1'b0;
      scrub_write_q  <= 1'b0;
      count_clear_q  <= 1'b0;
      inject_word_q  <= 1'b0;
      inject_state_q <= 1'b0;
    end else begin
      write_valid_q  <= bank_write;
      scrub_write_q  <= scrub_write;
      count_clear_q  <= count_write;
      inject_word_q  <= inject_write && !inject_state;
      inject_state_q <= inject_write && inject_state;
    end
  end

  always_ff @(posedge clk) begin
    write_bank_q   <= shadow;
    write_addr_q   <= bank_addr;
    scrub_data_q   <= rbus_req_i.wdata[0];
    inject_index_q <= inject_index;
    inject_copy_q  <= inject_copy;
    inject_bit_q   <= inject_bit;
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_COPIES; c++) begin
      state_flip[c] = '0;
      for (int unsigned i = 0; i < NUM_ITEMS; i++) begin
        for (int unsigned s = 0; s < ITEM_WIDTH[i]; s++) begin
          state_flip[c][ITEM_LSB[i]+s] = inject_state_q && (32'(inject_copy_q) == c) &&
              (32'(inject_index_q) == i) && (32'(inject_bit_q) == s);
        end
      end
    end
  end

  // COPY ARRAYS
  for (genvar c = 0; c < NUM_COPIES; c++) begin : g_copy
    mzg_model_copy #(
        .CFG        (CFG),
        .STATE_W    (STATE_W),
        .STATE_RESET(STATE_RESET)
    ) u_copy (
        .clk             (clk),
        .rst_n           (rst_n),
        .write_i         (bank_write),
        .write_bank_i    (shadow),
        .write_addr_i    (bank_addr),
        .write_data_i    (rbus_req_i.wdata[WORD_BITS-1:0]),
        .visit_group_i   (visit_group),
        .visit_word_i    (visit_word),
        .feature_vote_i  (node_feature_o),
        .threshold_vote_i(node_threshold_o),
        .leaf_vote_i     (leaf_o),
        .wp_vote_i       (wp_o),
        .class_vote_i    (tree_class_o),
        .select_vote_i   (wp_select_o),
        .inject_i        (copy_inject[c]),
        .inject_bank_i   (rbus_req_i.wdata[INJECT_BANK_BIT]),
        .inject_addr_i   (inject_index),
        .inject_bit_i    (inject_bit),
        .state_next_i    (state_next),
        .state_flip_i    (state_flip[c]),
        .feature_o       (copy_feature[c]),
        .threshold_o     (copy_threshold[c]),
        .leaf_o          (copy_leaf[c]),
        .wp_o            (copy_wp[c]),
        .class_o         (copy_class[c]),
        .select_o        (copy_select[c]),
        .state_o         (copy_state[c])
    );
  end

  // SCRUBBER
  logic [POINTER_W-1:0] pointer_next;
  logic [  COUNT_W-1:0] scrub_count;
  logic [   WORD_W-1:0] scrub_last;

  mzg_model_scrub #(
      .CFG      (CFG),
      .NUM_ITEMS(NUM_ITEMS)
  ) u_scrub (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable_i      (scrub_enable),
      .pointer_i     (scrub_pointer),
      .pointer_next_o(pointer_next),
      .visit_group_o (visit_group),
      .visit_word_o  (visit_word),
      .feature_i     (copy_feature),
      .threshold_i   (copy_threshold),
      .leaf_i        (copy_leaf),
      .wp_i          (copy_wp),
      .class_i       (copy_class),
      .select_i      (copy_select),
      .write_valid_i (write_valid_q),
      .write_bank_i  (write_bank_q),
      .write_addr_i  (write_addr_q),
      .state_differ_i(state_differ),
      .count_clear_i (count_clear_q),
      .last_read_i   (last_read),
      .count_o       (scrub_count),
      .last_o        (scrub_last),
      .event_o       (scrub_event_o)
  );

  // READ PORT
  // A host read takes the port in the cycle it is accepted and the scan waits one cycle.
  logic                   scan_issue;
  logic                   scan_last;
  logic [BANK_ADDR_W-1:0] scan_next_addr;
  logic                   port_issue;
  logic [BANK_ADDR_W-1:0] port_addr;
  logic [BANK_ADDR_W-1:0] port_addr_q;

  logic [ READ_STEPS-1:0] step_valid_q;  // one bit a step, the port in bit 0
  logic [ READ_STEPS-1:0] step_scan_q;
  logic [ READ_STEPS-1:0] step_last_q;
  logic                   read_valid;
  logic                   read_scan;
  logic                   read_last;

  assign scan_issue = scan_issue_q && !bank_read;
  assign scan_last  = (32'(scan_addr_q) == LEAF_BASE + NUM_LEAVES - 1);

  always_comb begin
    scan_next_addr = scan_addr_q + 1'b1;
    if (32'(scan_addr_q) == NUM_NODES - 1) begin
      scan_next_addr = BANK_ADDR_W'(WP_BASE);
    end
    if (32'(scan_addr_q) == WP_BASE + NUM_WP - 1) begin
      scan_next_addr = BANK_ADDR_W'(LEAF_BASE);
    end
  end

  assign port_issue = bank_read || scan_issue;
  assign port_addr  = bank_read ? bank_addr : scan_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_q <= '0;
      step_scan_q  <= '0;
      step_last_q  <= '0;
    end else begin
      step_valid_q <= {step_valid_q[READ_STEPS-2:0], port_issue};
      step_scan_q  <= {step_scan_q[READ_STEPS-2:0], !bank_read};
      step_last_q  <= {step_last_q[READ_STEPS-2:0], scan_issue && scan_last};
    end
  end

  assign read_valid = step_valid_q[READ_STEPS-1];
  assign read_scan  = step_scan_q[READ_STEPS-1];
  assign read_last  = step_last_q[READ_STEPS-1];

  // READ MUX
  // The bank is the shadow of the cycle after the read was accepted, from a register of its own,
  // which keeps the select decode off the vote of the active bank and bank_sel_o.
  logic              read_bank_q;
  logic [WORD_W-1:0] read_word_q;

  always_ff @(posedge clk) begin
    read_bank_q <= fire ? active : shadow;
    port_addr_q <= port_addr;
  end

  mzg_model_read #(
      .CFG(CFG)
  ) u_read (
      .clk        (clk),
      .rst_n      (rst_n),
      .load_i     (step_valid_q[READ_STEPS-2:0]),
      .bank_i     (read_bank_q),
      .addr_i     (port_addr_q),
      .feature_i  (node_feature_o),
      .threshold_i(node_threshold_o),
      .leaf_i     (leaf_o),
      .wp_i       (wp_o),
      .class_i    (tree_class_o),
      .select_i   (wp_select_o),
      .word_o     (read_word_q)
  );

  // SEAL CHECK
  // A rewrite of the expected CRC during a scan counts if it lands before the last word.
  logic             scan_word;
  logic             check_done;
  logic [CRC_W-1:0] crc_next;
  logic [CRC_W-1:0] crc_final;
  logic             check_pass;

  assign scan_word  = read_valid && read_scan;
  assign check_done = scan_word && read_last;
  always_comb begin
    for (int unsigned j = 0; j < CRC_W; j++) begin
      crc_next[j] = ^(CRC_MASKS[j] & {read_word_q, crc_q});
    end
  end

  assign crc_final  = ~crc_next;
  assign check_pass = (crc_final == expected_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_busy_q <= 1'b0;
      check_passed_q <= 1'b0;
      check_failed_q <= 1'b0;
      check_fail_o <= 1'b0;
      expected_q <= '0;
      computed_q <= '0;
      crc_q <= CRC_INIT;
      scan_issue_q <= 1'b0;
      scan_addr_q <= '0;
    end else begin
      check_fail_o <= 1'b0;
      if (expected_write) begin
        expected_q <= rbus_req_i.wdata;
      end
      if (check_start) begin
        check_busy_q <= 1'b1;
        check_passed_q <= 1'b0;
        check_failed_q <= 1'b0;
        crc_q <= CRC_INIT;
        scan_issue_q <= 1'b1;
        scan_addr_q <= '0;
      end else begin
        if (scan_issue) begin
          scan_addr_q <= scan_next_addr;
          if (scan_last) begin
            scan_issue_q <= 1'b0;
          end
        end
        if (scan_word) begin
          crc_q <= crc_next;
        end
        if (check_done) begin
          check_busy_q <= 1'b0;
          computed_q <= crc_final;
          check_passed_q <= check_pass;
          check_failed_q <= !check_pass;
          check_fail_o <= !check_pass;
        end
      end
    end
  end

  // NEXT STORE STATE
  // Computed from the vote and loaded into all three copies every cycle, which corrects an
  // upset copy in the cycle after it happened
  logic sealed_next;
  logic pending_next;

  always_comb begin
    sealed_next = sealed;
    if (bank_write || check_start) begin
      sealed_next = 1'b0;
    end
    if (check_done) begin
      sealed_next = check_pass;
    end
    if (fire) begin
      sealed_next = 1'b0;
    end

    pending_next = pending;
    if (arm_taken) begin
      pending_next = 1'b1;
    end
    if (swap_cancel_i || fire) begin
      pending_next = 1'b0;
    end

    state_next = state;
    state_next[ITEM_LSB[ITEM_ACTIVE]] = fire ? shadow : active;
    state_next[ITEM_LSB[ITEM_VALID]] = active_valid || fire;
    state_next[ITEM_LSB[ITEM_SEALED]] = sealed_next;
    state_next[ITEM_LSB[ITEM_PENDING]] = pending_next;
    state_next[ITEM_LSB[ITEM_TARGET]+:TAG_W] = arm_taken ? swap_target_i : target;
    state_next[ITEM_LSB[ITEM_ENABLE]] = scrub_write_q ? scrub_data_q : scrub_enable;
    state_next[ITEM_LSB[ITEM_POINTER]+:POINTER_W] = pointer_next;
  end

  // DRAIN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= '0;
      swap_fired_o <= 1'b0;
    end else begin
      swap_fired_o <= fire;
      if (fire) begin
        drain_q <= DRAIN_W'(DRAIN);
      end else if (drain_q != '0) begin
        drain_q <= drain_q - 1'b1;
      end
    end
  end

  // REGISTER READS
  // A register read samples its value in the cycle it is accepted
  logic [WORD_W-1:0] status_word;
  logic [WORD_W-1:0] scrub_word;
  logic [WORD_W-1:0] reg_rdata;
  logic              reg_read_err;

  always_comb begin
    status_word = '0;
    status_word[0] = active;
    status_word[1] = active_valid;
    status_word[2] = sealed;
    status_word[3] = check_busy_q;
    status_word[4] = check_passed_q;
    status_word[5] = check_failed_q;
    status_word[6] = pending;
    status_word[7] = locked;
    status_word[16+:TAG_W] = target;

    scrub_word = '0;
    scrub_word[0] = scrub_enable;
    scrub_word[16+:POINTER_W] = scrub_pointer;

    reg_rdata = '0;
    reg_read_err = 1'b0;
    case (addr)
      REG_STATUS:      reg_rdata = status_word;
      REG_EXPECTED:    reg_rdata = expected_q;
      REG_COMPUTED:    reg_rdata = computed_q;
      REG_CHECK:       reg_rdata = '0;
      REG_SCRUB:       reg_rdata = scrub_word;
      REG_SCRUB_COUNT: reg_rdata = WORD_W'(scrub_count);
      REG_SCRUB_LAST:  reg_rdata = scrub_last;
      REG_INJECT:      reg_rdata = '0;
      default:         reg_read_err = 1'b1;
    endcase
  end

  // BUS RESPONSE
  // The response flops drive the port alone and load zero outside an answer, so no hold path
  // or other load sits on the read data on its way to the swap unit and the register file.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_state_q <= BUS_IDLE;
      rsp_ready_q <= 1'b0;
      rsp_err_q   <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      rsp_ready_q <= 1'b0;
      rsp_err_q   <= 1'b0;
      rsp_rdata_q <= '0;
      unique case (bus_state_q)
        BUS_IDLE: begin
          if (bank_read) begin
            bus_state_q <= BUS_READ;
          end else if (accept) begin
            bus_state_q <= BUS_DONE;
            rsp_ready_q <= 1'b1;
            if (rbus_req_i.write) begin
              rsp_err_q <= reg_write_err;
            end else begin
              rsp_err_q   <= reg_read_err;
              rsp_rdata_q <= reg_read_err ? '0 : reg_rdata;
            end
          end
        end
        BUS_READ: begin
          if (read_valid && !read_scan) begin
            bus_state_q <= BUS_DONE;
            rsp_ready_q <= 1'b1;
            rsp_rdata_q <= read_word_q;
          end
        end
        BUS_DONE: begin
          bus_state_q <= BUS_IDLE;
        end
      endcase
    end
  end

  always_comb begin
    rbus_rsp_o = '0;
    rbus_rsp_o.ready = rsp_ready_q;
    rbus_rsp_o.err = rsp_err_q;
    rbus_rsp_o.rdata = rsp_rdata_q;
  end

  // The swap unit checks the target against the orbit length, so the timing bundle is unused
  logic unused_timing;
  assign unused_timing = ^timing_i;

  // ELABORATION CHECKS
  if (NUM_NODES > WP_BASE) begin : g_nodes_fit
    $error("mzg_model_store: %0d node words overlap the working points", NUM_NODES);
  end
  if (NUM_LEAVES > BANK_WORDS - LEAF_BASE) begin : g_leaves_fit
    $error("mzg_model_store: %0d leaves do not fit the leaf window", NUM_LEAVES);
  end
  if (WORD_BITS > WORD_W || SELECT_BIT >= WORD_BITS || LEAF_W > WORD_BITS) begin : g_field_width
    $error("mzg_model_store: a field lies outside the %0d image word bits", WORD_BITS);
  end
  if (WORD_BITS > (1 << BIT_W)) begin : g_inject_bit
    $error("mzg_model_store: MODEL_INJECT cannot name bit %0d", WORD_BITS - 1);
  end
  if (ITEM_LSB[NUM_ITEMS-1] + ITEM_WIDTH[NUM_ITEMS-1] != STATE_W) begin : g_state_layout
    $error("mzg_model_store: state items do not fill %0d bits", STATE_W);
  end

  // ASSERTIONS
  a_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rbus_rsp_o.ready |=> !rbus_rsp_o.ready);

  a_ready_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) rbus_rsp_o.ready |-> rbus_req_i.valid);

  a_err_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rbus_rsp_o.err |-> rbus_rsp_o.ready);

  a_rdata_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !rbus_rsp_o.ready |-> rbus_rsp_o.rdata == '0);

  a_no_write_while_locked :
  assert property (@(posedge clk) disable iff (!rst_n) bank_write |-> !locked);

  a_no_check_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pending |-> !check_busy_q);

  a_active_stays_valid :
  assert property (@(posedge clk) disable iff (!rst_n) active_valid |=> active_valid);

  a_bank_flips_only_on_fire :
  assert property (@(posedge clk) disable iff (!rst_n) !fire |=> $stable(active));

  a_fired_bank_selected :
  assert property (@(posedge clk) disable iff (!rst_n) fire |=> bank_sel_o == $past(shadow) && bank_valid_o);

  a_drain_after_fire :
  assert property (@(posedge clk) disable iff (!rst_n) fire |=> (drain_q == DRAIN_W'(DRAIN)));

  a_read_bank_is_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 read_bank_q == shadow);

  // The guard takes an arm only with the voted seal and no swap pending
  a_arm_needs_seal :
  assert property (@(posedge clk) disable iff (!rst_n) !pending ##1 pending |-> $past(sealed));

  a_fire_needs_seal :
  assert property (@(posedge clk) disable iff (!rst_n) fire && !pending |-> swap_arm_i && sealed);

  a_cancel_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) swap_cancel_i |-> cancel_ready_o);

  // The window serves one access at a time, so no request of this store is open while the swap
  // unit answers a swap or a cancel. A bank write taken beside an arm would land in a pending bank.
  a_arm_outside_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap_arm_i || swap_cancel_i |-> !rbus_req_i.valid);

  a_fire_needs_swap :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> pending || arm_taken);

  a_cancel_stops_fire :
  assert property (@(posedge clk) disable iff (!rst_n) swap_cancel_i |-> !fire);

  a_crc_masks :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_word |-> crc_next == crc32_word(crc_q, read_word_q));

  a_scan_port_single_use :
  assert property (@(posedge clk) disable iff (!rst_n) !(bank_read && scan_issue));

  // A state correction loads the next state into every copy, and an injection flips one copy,
  // so the vote always moves to the next state
  a_state_vote_kept :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> state == $past(state_next));

  // Visits and injections of one copy leave every voted image bit as it was, so only a landing
  // shadow write changes the vote
  a_image_vote_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !write_valid_q && !inject_word_q |=>
      $stable(node_feature_o) && $stable(node_threshold_o) && $stable(leaf_o) && $stable(wp_o) &&
      $stable(tree_class_o) && $stable(wp_select_o));

  a_one_copy_injected :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(copy_inject) && $onehot0({inject_word_q, inject_state_q}) && $onehot0(state_flip));

  c_refused_injection :
  cover property (@(posedge clk) disable iff (!rst_n)
      rbus_rsp_o.err && rbus_req_i.write && (addr == REG_INJECT));

  c_state_injection :
  cover property (@(posedge clk) disable iff (!rst_n) inject_state_q);

  c_arm_refused :
  cover property (@(posedge clk) disable iff (!rst_n) swap_arm_i && !arm_taken);

endmodule
