// Two flop banks of one tree ensemble with the host window, CRC-32 seal check and swap state.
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
    output logic                                                        swap_fired_o
);

  // WINDOW LAYOUT
  localparam int unsigned WORD_W = 32;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned BANK_ADDR_W = 11;
  localparam int unsigned BANK_WORDS = 1 << BANK_ADDR_W;
  localparam int unsigned WP_BASE = 'h3E0;
  localparam int unsigned LEAF_BASE = 'h400;
  localparam int unsigned WP_INDEX_W = $clog2(NUM_WP);
  localparam int unsigned TREE_NODES = (1 << CFG.tree_depth) - 1;
  localparam int unsigned CLASS_BIT = THRESH_W + FEAT_IDX_W;  // root node words only
  localparam int unsigned SELECT_BIT = SCORE_W;
  localparam int unsigned NODE_WORD_W = CLASS_BIT + 1;
  localparam int unsigned WP_WORD_W = SELECT_BIT + 1;
  localparam int unsigned WIDEST_FIELD_W = (WP_WORD_W > LEAF_W) ? WP_WORD_W : LEAF_W;
  localparam int unsigned WRITE_DATA_W = (NODE_WORD_W > WIDEST_FIELD_W) ? NODE_WORD_W : WIDEST_FIELD_W;
  localparam int unsigned DRAIN = drain_cycles(CFG);
  localparam int unsigned DRAIN_W = $clog2(DRAIN + 1);

  localparam logic [13:0] REG_STATUS = 14'h800;
  localparam logic [13:0] REG_EXPECTED = 14'h801;
  localparam logic [13:0] REG_CHECK = 14'h802;
  localparam logic [13:0] REG_COMPUTED = 14'h803;

  // Bank read mux in registered steps: a decoded select per word and bank, one word of every
  // group, one group of every section, then the section
  localparam int unsigned GROUP_WORDS = 16;
  localparam int unsigned NUM_GROUPS = BANK_WORDS / GROUP_WORDS;
  localparam int unsigned SECTION_GROUPS = 8;
  localparam int unsigned NUM_SECTIONS = NUM_GROUPS / SECTION_GROUPS;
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

  typedef enum logic [1:0] {
    BUS_IDLE,
    BUS_READ,
    BUS_DONE
  } bus_state_e;

  // STATE
  logic [NUM_BANKS-1:0][NUM_NODES-1:0][FEAT_IDX_W-1:0] node_feature_q;
  logic [NUM_BANKS-1:0][NUM_NODES-1:0][THRESH_W-1:0] node_threshold_q;
  logic [NUM_BANKS-1:0][NUM_LEAVES-1:0][LEAF_W-1:0] leaf_q;
  logic [NUM_BANKS-1:0][NUM_WP-1:0][SCORE_W-1:0] wp_q;
  logic [NUM_BANKS-1:0][NUM_TREES-1:0] tree_class_q;
  logic [NUM_BANKS-1:0][NUM_WP-1:0] wp_select_q;

  logic active_q;  // bank that classifies entering crossings
  logic active_valid_q;
  logic sealed_q;
  logic pending_q;
  logic [TAG_W-1:0] target_q;
  logic [DRAIN_W-1:0] drain_q;
  logic check_busy_q;
  logic check_passed_q;
  logic check_failed_q;
  logic [CRC_W-1:0] expected_q;
  logic [CRC_W-1:0] computed_q;
  logic [CRC_W-1:0] crc_q;
  logic scan_issue_q;  // words of the image still to be issued
  logic [BANK_ADDR_W-1:0] scan_addr_q;

  bus_state_e bus_state_q;
  logic rsp_ready_q;
  logic rsp_err_q;
  logic [WORD_W-1:0] rsp_rdata_q;

  // SWAP FIRE
  // The swap unit's pulses act in the cycle they arrive: an arm already fires for a crossing
  // entering in that cycle, and a cancel stops a fire of that cycle.
  logic pending_fire;
  logic armed_fire;
  logic fire;
  logic shadow;
  logic locked;

  assign pending_fire = pending_q && !swap_cancel_i && (xing_tag_i == target_q);
  assign armed_fire = swap_arm_i && (xing_tag_i == swap_target_i);
  assign fire = xing_enter_i && (pending_fire || armed_fire);
  assign shadow = ~active_q;
  assign locked = check_busy_q || pending_q || (drain_q != '0);

  // Readiness leaves from flops. The swap unit finds a fire of its deciding cycle from the
  // pending target itself.
  assign swap_ready_o = sealed_q && !pending_q;
  assign cancel_ready_o = pending_q;
  assign pending_target_o = target_q;

  // The engines read the select one cycle after a crossing's first candidate, when a swap that
  // fired on it has already turned the active bank, so the select leaves from that register.
  assign bank_sel_o = active_q;
  assign bank_valid_o = active_valid_q;

  assign node_feature_o = node_feature_q;
  assign node_threshold_o = node_threshold_q;
  assign leaf_o = leaf_q;
  assign wp_o = wp_q;
  assign tree_class_o = tree_class_q;
  assign wp_select_o = wp_select_q;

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

  // BUS REQUESTS
  logic accept;
  logic bank_write;
  logic bank_read;
  logic reg_write_err;
  logic check_start;
  logic expected_write;

  assign accept = (bus_state_q == BUS_IDLE) && rbus_req_i.valid;
  assign bank_read = accept && !rbus_req_i.write && is_bank_word;
  assign bank_write = accept && rbus_req_i.write && is_bank_word && !locked;
  assign expected_write = accept && rbus_req_i.write && (addr == REG_EXPECTED);
  assign check_start = accept && rbus_req_i.write && (addr == REG_CHECK) && !check_busy_q &&
      !pending_q;

  always_comb begin
    reg_write_err = 1'b1;
    if (is_bank_word) begin
      reg_write_err = locked;
    end else begin
      case (addr)
        REG_EXPECTED: reg_write_err = 1'b0;
        REG_CHECK:    reg_write_err = check_busy_q || pending_q;
        default:      reg_write_err = 1'b1;
      endcase
    end
  end

  logic [WORD_W-1:0] status_word;

  always_comb begin
    status_word = '0;
    status_word[0] = active_q;
    status_word[1] = active_valid_q;
    status_word[2] = sealed_q;
    status_word[3] = check_busy_q;
    status_word[4] = check_passed_q;
    status_word[5] = check_failed_q;
    status_word[6] = pending_q;
    status_word[7] = locked;
    status_word[16+:TAG_W] = target_q;
  end

  // SHADOW BANK WRITES
  // A taken write lands one cycle later from registers, which keeps the bank decode off the bus
  // inputs. Nothing can read or swap the shadow in that cycle because the bus is still busy.
  logic [   NUM_BANKS-1:0] write_bank_q;
  logic                    write_node_q;
  logic                    write_wp_q;
  logic                    write_leaf_q;
  logic [ BANK_ADDR_W-1:0] write_addr_q;
  logic [WRITE_DATA_W-1:0] write_data_q;
  logic [ BANK_ADDR_W-1:0] leaf_index;
  logic [  WP_INDEX_W-1:0] wp_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_bank_q <= '0;
      write_node_q <= 1'b0;
      write_wp_q   <= 1'b0;
      write_leaf_q <= 1'b0;
    end else begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        write_bank_q[b] <= bank_write && (32'(shadow) == b);
      end
      write_node_q <= is_node;
      write_wp_q   <= is_wp;
      write_leaf_q <= is_leaf;
    end
  end

  always_ff @(posedge clk) begin
    write_addr_q <= bank_addr;
    write_data_q <= rbus_req_i.wdata[WRITE_DATA_W-1:0];
  end

  assign leaf_index = write_addr_q - BANK_ADDR_W'(LEAF_BASE);
  assign wp_index   = write_addr_q[WP_INDEX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        for (int unsigned n = 0; n < NUM_NODES; n++) begin
          node_feature_q[b][n]   <= '0;
          node_threshold_q[b][n] <= '0;
        end
        for (int unsigned l = 0; l < NUM_LEAVES; l++) begin
          leaf_q[b][l] <= '0;
        end
        for (int unsigned k = 0; k < NUM_WP; k++) begin
          wp_q[b][k] <= '0;
          wp_select_q[b][k] <= 1'b0;
        end
        for (int unsigned t = 0; t < NUM_TREES; t++) begin
          tree_class_q[b][t] <= 1'b0;
        end
      end
    end else begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (write_bank_q[b]) begin
          for (int unsigned n = 0; n < NUM_NODES; n++) begin
            if (write_node_q && (32'(write_addr_q) == n)) begin
              node_threshold_q[b][n] <= write_data_q[THRESH_W-1:0];
              node_feature_q[b][n]   <= write_data_q[THRESH_W+:FEAT_IDX_W];
            end
          end
          for (int unsigned t = 0; t < NUM_TREES; t++) begin
            if (write_node_q && (32'(write_addr_q) == t * TREE_NODES)) begin
              tree_class_q[b][t] <= write_data_q[CLASS_BIT];
            end
          end
          for (int unsigned k = 0; k < NUM_WP; k++) begin
            if (write_wp_q && (32'(wp_index) == k)) begin
              wp_q[b][k] <= write_data_q[SCORE_W-1:0];
              wp_select_q[b][k] <= write_data_q[SELECT_BIT];
            end
          end
          for (int unsigned l = 0; l < NUM_LEAVES; l++) begin
            if (write_leaf_q && (32'(leaf_index) == l)) begin
              leaf_q[b][l] <= write_data_q[LEAF_W-1:0];
            end
          end
        end
      end
    end
  end

  // BANK VIEW
  // Every mapped word of both banks as its zero-extended register value, unmapped words read zero.
  logic [WORD_W-1:0] bank_word[NUM_BANKS][BANK_WORDS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_view
    for (genvar a = 0; a < BANK_WORDS; a++) begin : g_word
      if ((a < NUM_NODES) && (a % TREE_NODES == 0)) begin : g_root
        assign bank_word[b][a] = WORD_W'({
          tree_class_q[b][a/TREE_NODES], node_feature_q[b][a], node_threshold_q[b][a]
        });
      end else if (a < NUM_NODES) begin : g_node
        assign bank_word[b][a] = WORD_W'({node_feature_q[b][a], node_threshold_q[b][a]});
      end else if ((a >= WP_BASE) && (a < WP_BASE + NUM_WP)) begin : g_wp
        assign bank_word[b][a] = WORD_W'({wp_select_q[b][a-WP_BASE], wp_q[b][a-WP_BASE]});
      end else if ((a >= LEAF_BASE) && (a < LEAF_BASE + NUM_LEAVES)) begin : g_leaf
        assign bank_word[b][a] = WORD_W'(leaf_q[b][a-LEAF_BASE]);
      end else begin : g_unmapped
        assign bank_word[b][a] = '0;
      end
    end
  end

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
  // The address and the bank reach every word as a registered one-hot select, so no step after
  // the select carries a decode across the die. The bank is the shadow of the cycle after the
  // read was accepted. It comes from a register of its own, which keeps the load of the select
  // decode off the active bank register and bank_sel_o.
  logic                                 read_bank_q;
  logic [NUM_BANKS-1:0][BANK_WORDS-1:0] word_sel;
  logic [NUM_BANKS-1:0][BANK_WORDS-1:0] word_sel_q;
  logic [   WORD_W-1:0]                 group_word    [  NUM_GROUPS];
  logic [   WORD_W-1:0]                 group_word_q  [  NUM_GROUPS];
  logic [   WORD_W-1:0]                 section_word  [NUM_SECTIONS];
  logic [   WORD_W-1:0]                 section_word_q[NUM_SECTIONS];
  logic [   WORD_W-1:0]                 read_word;
  logic [   WORD_W-1:0]                 read_word_q;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_select
    for (genvar a = 0; a < BANK_WORDS; a++) begin : g_word
      assign word_sel[b][a] = (read_bank_q == 1'(b)) && (port_addr_q == BANK_ADDR_W'(a));
    end
  end

  // Every step after the select is an OR, because at most one word carries a select
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    always_comb begin
      group_word[g] = '0;
      for (int unsigned w = 0; w < GROUP_WORDS; w++) begin
        for (int unsigned b = 0; b < NUM_BANKS; b++) begin
          group_word[g] = group_word[g] | (bank_word[b][g*GROUP_WORDS+w] &
              {WORD_W{word_sel_q[b][g*GROUP_WORDS+w]}});
        end
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_SECTIONS; s++) begin
      section_word[s] = '0;
      for (int unsigned i = 0; i < SECTION_GROUPS; i++) begin
        section_word[s] = section_word[s] | group_word_q[s*SECTION_GROUPS+i];
      end
    end
    read_word = '0;
    for (int unsigned s = 0; s < NUM_SECTIONS; s++) begin
      read_word = read_word | section_word_q[s];
    end
  end

  always_ff @(posedge clk) begin
    read_bank_q    <= fire ? active_q : shadow;
    port_addr_q    <= port_addr;
    word_sel_q     <= word_sel;
    group_word_q   <= group_word;
    section_word_q <= section_word;
    read_word_q    <= read_word;
  end

  // SEAL CHECK
  // A rewrite of the expected CRC during a scan counts if it lands before the last word.
  logic             scan_word;
  logic             check_done;
  logic [CRC_W-1:0] crc_next;
  logic [CRC_W-1:0] crc_final;
  logic             check_pass;

  assign scan_word  = read_valid && read_scan;
  assign check_done = scan_word && read_last;
  assign crc_next   = crc32_word(crc_q, read_word_q);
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

  // SEAL, SWAP AND DRAIN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      active_valid_q <= 1'b0;
      sealed_q <= 1'b0;
      pending_q <= 1'b0;
      target_q <= '0;
      drain_q <= '0;
      swap_fired_o <= 1'b0;
    end else begin
      swap_fired_o <= fire;
      if (drain_q != '0) begin
        drain_q <= drain_q - 1'b1;
      end
      if (bank_write || check_start) begin
        sealed_q <= 1'b0;
      end
      if (check_done) begin
        sealed_q <= check_pass;
      end
      if (swap_arm_i) begin
        pending_q <= 1'b1;
        target_q  <= swap_target_i;
      end
      if (swap_cancel_i) begin
        pending_q <= 1'b0;
      end
      if (fire) begin
        active_q <= shadow;
        active_valid_q <= 1'b1;
        sealed_q <= 1'b0;
        pending_q <= 1'b0;
        drain_q <= DRAIN_W'(DRAIN);
      end
    end
  end

  // BUS RESPONSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_state_q <= BUS_IDLE;
      rsp_ready_q <= 1'b0;
      rsp_err_q   <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      rsp_ready_q <= 1'b0;
      rsp_err_q   <= 1'b0;
      unique case (bus_state_q)
        BUS_IDLE: begin
          if (bank_read) begin
            bus_state_q <= BUS_READ;
          end else if (accept) begin
            bus_state_q <= BUS_DONE;
            rsp_ready_q <= 1'b1;
            rsp_rdata_q <= '0;
            if (rbus_req_i.write) begin
              rsp_err_q <= reg_write_err;
            end else begin
              rsp_err_q <= 1'b0;
              case (addr)
                REG_STATUS:   rsp_rdata_q <= status_word;
                REG_EXPECTED: rsp_rdata_q <= expected_q;
                REG_COMPUTED: rsp_rdata_q <= computed_q;
                REG_CHECK:    rsp_rdata_q <= '0;
                default:      rsp_err_q <= 1'b1;
              endcase
            end
          end
        end
        BUS_READ: begin
          if (read_valid && !read_scan) begin
            bus_state_q <= BUS_DONE;
            rsp_ready_q <= 1'b1;
            rsp_err_q   <= 1'b0;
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
  if (BANK_WORDS != NUM_SECTIONS * SECTION_GROUPS * GROUP_WORDS) begin : g_read_mux_size
    $error("mzg_model_store: read mux steps do not cover %0d words", BANK_WORDS);
  end
  if (WRITE_DATA_W > WORD_W) begin : g_field_width
    $error("mzg_model_store: a field at bit %0d lies outside a register", WRITE_DATA_W - 1);
  end
  if (LEAF_W > WORD_W) begin : g_leaf_width
    $error("mzg_model_store: leaf width %0d exceeds a register", LEAF_W);
  end

  // ASSERTIONS
  a_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rbus_rsp_o.ready |=> !rbus_rsp_o.ready);

  a_ready_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) rbus_rsp_o.ready |-> rbus_req_i.valid);

  a_err_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rbus_rsp_o.err |-> rbus_rsp_o.ready);

  a_no_write_while_locked :
  assert property (@(posedge clk) disable iff (!rst_n) bank_write |-> !locked);

  a_no_check_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q |-> !check_busy_q);

  a_active_stays_valid :
  assert property (@(posedge clk) disable iff (!rst_n) active_valid_q |=> active_valid_q);

  a_bank_flips_only_on_fire :
  assert property (@(posedge clk) disable iff (!rst_n) !fire |=> $stable(active_q));

  a_fired_bank_selected :
  assert property (@(posedge clk) disable iff (!rst_n) fire |=> bank_sel_o == $past(shadow) && bank_valid_o);

  a_drain_after_fire :
  assert property (@(posedge clk) disable iff (!rst_n) fire |=> (drain_q == DRAIN_W'(DRAIN)));

  a_read_bank_is_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 read_bank_q == shadow);

  a_one_word_selected :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(word_sel_q));

  a_arm_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) swap_arm_i |-> swap_ready_o);

  a_cancel_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) swap_cancel_i |-> cancel_ready_o);

  // The window serves one access at a time, so no request of this store is open while the swap
  // unit answers a swap or a cancel. A bank write taken beside an arm would land in a pending bank.
  a_arm_outside_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap_arm_i || swap_cancel_i |-> !rbus_req_i.valid);

  a_fire_needs_swap :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> pending_q || swap_arm_i);

  a_cancel_stops_fire :
  assert property (@(posedge clk) disable iff (!rst_n) swap_cancel_i |-> !fire);

  a_scan_port_single_use :
  assert property (@(posedge clk) disable iff (!rst_n) !(bank_read && scan_issue));

endmodule
