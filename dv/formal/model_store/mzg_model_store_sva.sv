// Bank select, swap, write-lock, triplication and scrub properties of the model store.
module mzg_model_store_sva
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    localparam int unsigned NUM_TREES = CFG.num_trees,
    localparam int unsigned NUM_NODES = num_nodes(CFG),
    localparam int unsigned NUM_LEAVES = num_leaves(CFG),
    localparam int unsigned LEAF_W = CFG.leaf_w,
    localparam int unsigned NUM_COPIES = 3,
    localparam int unsigned BANK_ADDR_W = 11,
    localparam int unsigned POINTER_W = BANK_ADDR_W + 1,
    localparam int unsigned NUM_GROUPS = (1 << BANK_ADDR_W) / 16,
    localparam int unsigned STATE_W = 5 + TAG_W + POINTER_W,
    localparam int unsigned DRAIN_W = $clog2(drain_cycles(CFG) + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [TAG_W-1:0] orbit_len_i,
    input mzg_rbus_req_t rbus_req_i,
    input mzg_rbus_rsp_t rbus_rsp_i,
    input logic xing_enter_i,
    input logic [TAG_W-1:0] xing_tag_i,
    input logic bank_sel_i,
    input logic bank_valid_i,
    input logic [1:0][NUM_NODES-1:0][FEAT_IDX_W-1:0] node_feature_i,
    input logic [1:0][NUM_NODES-1:0][THRESH_W-1:0] node_threshold_i,
    input logic [1:0][NUM_LEAVES-1:0][LEAF_W-1:0] leaf_i,
    input logic [1:0][NUM_WP-1:0][SCORE_W-1:0] wp_i,
    input logic [1:0][NUM_TREES-1:0] tree_class_i,
    input logic [1:0][NUM_WP-1:0] wp_select_i,
    input logic swap_arm_i,
    input logic swap_cancel_i,
    input logic [TAG_W-1:0] swap_target_i,
    input logic swap_ready_i,
    input logic cancel_ready_i,
    input logic [TAG_W-1:0] pending_target_i,
    input logic swap_fired_i,
    input logic scrub_event_i,
    input logic fire_i,  // store internal
    input logic active_i,  // store internal, voted
    input logic pending_i,  // store internal, voted
    input logic [TAG_W-1:0] target_i,  // store internal, voted
    input logic sealed_i,  // store internal, voted
    input logic scrub_enable_i,  // store internal, voted
    input logic [POINTER_W-1:0] scrub_pointer_i,  // store internal, voted
    input logic check_busy_i,  // store internal
    input logic check_done_i,  // store internal
    input logic check_pass_i,  // store internal
    input logic [DRAIN_W-1:0] drain_i,  // store internal
    input logic read_accept_i,  // store internal
    input logic [NUM_COPIES-1:0][1:0][NUM_NODES-1:0][FEAT_IDX_W-1:0] copy_feature_i,  // store internal
    input logic [NUM_COPIES-1:0][1:0][NUM_NODES-1:0][THRESH_W-1:0] copy_threshold_i,  // store internal
    input logic [NUM_COPIES-1:0][1:0][NUM_LEAVES-1:0][LEAF_W-1:0] copy_leaf_i,  // store internal
    input logic [NUM_COPIES-1:0][1:0][NUM_WP-1:0][SCORE_W-1:0] copy_wp_i,  // store internal
    input logic [NUM_COPIES-1:0][1:0][NUM_TREES-1:0] copy_class_i,  // store internal
    input logic [NUM_COPIES-1:0][1:0][NUM_WP-1:0] copy_select_i,  // store internal
    input logic [NUM_COPIES-1:0][STATE_W-1:0] copy_state_i,  // store internal
    input logic [1:0][NUM_GROUPS-1:0] visit_group_i,  // store internal
    input logic [15:0] visit_word_i,  // store internal
    input logic [BANK_ADDR_W-1:0] watch_addr_i,  // formal only
    input logic [4:0] watch_pos_i  // formal only
);

  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned DRAIN = drain_cycles(CFG);
  localparam int unsigned SINCE_W = 8;
  localparam logic [SINCE_W-1:0] SINCE_MAX = '1;
  localparam int unsigned WP_BASE = 'h3E0;
  localparam int unsigned LEAF_BASE = 'h400;
  localparam int unsigned BANK_WORDS = 1 << BANK_ADDR_W;
  localparam int unsigned TREE_NODES = (1 << CFG.tree_depth) - 1;
  localparam int unsigned CLASS_BIT = THRESH_W + FEAT_IDX_W;
  localparam int unsigned SELECT_BIT = SCORE_W;
  localparam int unsigned WORD_BITS = CLASS_BIT + 1;
  localparam int unsigned IMAGE_WORDS = NUM_NODES + NUM_WP + NUM_LEAVES;
  localparam int unsigned PASS = NUM_BANKS * IMAGE_WORDS;  // scrub pass in cycles
  localparam int unsigned GAP_W = $clog2(PASS + 2);
  localparam int unsigned VISIT_STEPS = 2;
  localparam int unsigned EVENT_STEPS = 3;
  localparam int unsigned NUM_ITEMS = 7;
  localparam int unsigned ITEM_WIDTH[NUM_ITEMS] = '{1, 1, 1, 1, TAG_W, 1, POINTER_W};

  localparam logic [13:0] REG_CHECK = 14'h802;
  localparam logic [13:0] REG_SCRUB = 14'h808;
  localparam logic [13:0] REG_INJECT = 14'h80B;

  // WORD VIEWS
  // Register value of word a of bank b from one set of image arrays, zero-extended
  function automatic logic [WORD_BITS-1:0] image_word(
      input logic [1:0][NUM_NODES-1:0][FEAT_IDX_W-1:0] feature,
      input logic [1:0][NUM_NODES-1:0][THRESH_W-1:0] threshold,
      input logic [1:0][NUM_LEAVES-1:0][LEAF_W-1:0] leaf,
      input logic [1:0][NUM_WP-1:0][SCORE_W-1:0] wp, input logic [1:0][NUM_TREES-1:0] tree_class,
      input logic [1:0][NUM_WP-1:0] wp_select, input logic bank, input logic [BANK_ADDR_W-1:0] addr);
    logic [WORD_BITS-1:0] word;
    word = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (32'(bank) == b) begin
        for (int n = 0; n < NUM_NODES; n++) begin
          if (32'(addr) == n) begin
            word = WORD_BITS'({feature[b][n], threshold[b][n]});
            if (n % TREE_NODES == 0) begin
              word[CLASS_BIT] = tree_class[b][n/TREE_NODES];
            end
          end
        end
        for (int k = 0; k < NUM_WP; k++) begin
          if (32'(addr) == WP_BASE + k) begin
            word = WORD_BITS'({wp_select[b][k], wp[b][k]});
          end
        end
        for (int l = 0; l < NUM_LEAVES; l++) begin
          if (32'(addr) == LEAF_BASE + l) begin
            word = WORD_BITS'(leaf[b][l]);
          end
        end
      end
    end
    return word;
  endfunction

  function automatic logic [WORD_BITS-1:0] vote_word(input logic bank,
                                                     input logic [BANK_ADDR_W-1:0] addr);
    return image_word(node_feature_i, node_threshold_i, leaf_i, wp_i, tree_class_i, wp_select_i,
                      bank, addr);
  endfunction

  function automatic logic [WORD_BITS-1:0] copy_word(input int c, input logic bank,
                                                     input logic [BANK_ADDR_W-1:0] addr);
    return image_word(copy_feature_i[c], copy_threshold_i[c], copy_leaf_i[c], copy_wp_i[c],
                      copy_class_i[c], copy_select_i[c], bank, addr);
  endfunction

  function automatic logic is_image_word(input logic [BANK_ADDR_W-1:0] addr);
    return (32'(addr) < NUM_NODES) || ((32'(addr) >= WP_BASE) && (32'(addr) < WP_BASE + NUM_WP)) ||
        ((32'(addr) >= LEAF_BASE) && (32'(addr) < LEAF_BASE + NUM_LEAVES));
  endfunction

  // Bits an image word holds
  function automatic logic [WORD_BITS-1:0] word_mask(input logic [BANK_ADDR_W-1:0] addr);
    if (32'(addr) < NUM_NODES) begin
      return (32'(addr) % TREE_NODES == 0) ? '1 : WORD_BITS'((1 << CLASS_BIT) - 1);
    end else if ((32'(addr) >= WP_BASE) && (32'(addr) < WP_BASE + NUM_WP)) begin
      return WORD_BITS'((1 << (SELECT_BIT + 1)) - 1);
    end else if ((32'(addr) >= LEAF_BASE) && (32'(addr) < LEAF_BASE + NUM_LEAVES)) begin
      return WORD_BITS'((1 << LEAF_W) - 1);
    end
    return '0;
  endfunction

  // MODEL_INJECT refusals
  function automatic logic inject_refused(input logic [31:0] data);
    logic                 refused;
    logic [WORD_BITS-1:0] mask;
    refused = 1'b1;
    if (data[31]) begin
      for (int i = 0; i < NUM_ITEMS; i++) begin
        if ((32'(data[10:0]) == i) && (32'(data[20:16]) < ITEM_WIDTH[i])) begin
          refused = 1'b0;
        end
      end
    end else if (is_image_word(data[10:0])) begin
      mask = word_mask(data[10:0]);
      refused = (32'(data[20:16]) >= WORD_BITS) || !mask[data[20:16]];
    end
    if (data[25:24] == 2'd3) begin
      refused = 1'b1;
    end
    return refused;
  endfunction

  // Next image word of the scrub pointer: address order, bank 0 then bank 1
  function automatic logic [POINTER_W-1:0] pointer_step(input logic [POINTER_W-1:0] pointer);
    logic [BANK_ADDR_W-1:0] addr;
    logic bank;
    bank = pointer[BANK_ADDR_W];
    addr = pointer[BANK_ADDR_W-1:0];
    if (32'(addr) == NUM_NODES - 1) begin
      return {bank, BANK_ADDR_W'(WP_BASE)};
    end else if (32'(addr) == WP_BASE + NUM_WP - 1) begin
      return {bank, BANK_ADDR_W'(LEAF_BASE)};
    end else if (32'(addr) == LEAF_BASE + NUM_LEAVES - 1) begin
      return {!bank, BANK_ADDR_W'(0)};
    end
    return {bank, addr + 1'b1};
  endfunction

  // RESPONSE EVENTS
  // A response is read together with its request, which the bus rule keeps valid until ready.
  // A register write takes effect in the cycle of its response.
  logic [10:0] word_addr;
  logic        bank_word;
  logic        write_rsp;
  logic        write_ok;
  logic        read_rsp;
  logic        check_ok;
  logic        scrub_write;
  logic        inject_rsp;
  logic        inject_ok;
  logic        inject_word;
  logic        inject_state;
  logic        inject_bank;
  logic [10:0] inject_addr;
  logic [ 4:0] inject_pos;

  assign word_addr = rbus_req_i.addr[10:0];
  assign bank_word = (rbus_req_i.addr[13:11] == '0) && is_image_word(word_addr);
  assign write_rsp = rbus_rsp_i.ready && rbus_req_i.write && bank_word;
  assign write_ok = write_rsp && !rbus_rsp_i.err;
  assign read_rsp = rbus_rsp_i.ready && !rbus_req_i.write && bank_word;
  assign check_ok = rbus_rsp_i.ready && rbus_req_i.write && (rbus_req_i.addr == REG_CHECK) &&
      !rbus_rsp_i.err;
  assign scrub_write = rbus_rsp_i.ready && rbus_req_i.write && (rbus_req_i.addr == REG_SCRUB);
  assign inject_rsp = rbus_rsp_i.ready && rbus_req_i.write && (rbus_req_i.addr == REG_INJECT);
  assign inject_ok = inject_rsp && !inject_refused(rbus_req_i.wdata);
  assign inject_state = inject_ok && rbus_req_i.wdata[31];
  assign inject_word = inject_ok && !rbus_req_i.wdata[31];
  assign inject_bank = rbus_req_i.wdata[11];
  assign inject_addr = rbus_req_i.wdata[10:0];
  assign inject_pos = rbus_req_i.wdata[20:16];

  // SWAP REQUESTS
  // An arm or a cancel acts in its own cycle: an arm can fire for the crossing entering beside
  // it, and a cancel stops a fire of that cycle. The state changes at the edge that ends it. An
  // arm counts only with the voted seal and no swap pending in its cycle.
  logic             arm_guard;
  logic             swap_ok;
  logic             cancel_ok;
  logic [TAG_W-1:0] arm_target_q;
  logic             pending_now;

  assign arm_guard = swap_arm_i && sealed_i && !pending_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_ok      <= 1'b0;
      cancel_ok    <= 1'b0;
      arm_target_q <= '0;
    end else begin
      swap_ok      <= arm_guard;
      cancel_ok    <= swap_cancel_i;
      arm_target_q <= swap_target_i;
    end
  end

  // READ VIEW
  // A host read answers with the register value of its word in the bank that was the shadow in
  // the cycle after the read was accepted. Nothing can write either bank while the read is open.
  logic        read_accept_q;
  logic        read_bank_q;
  logic [31:0] view_word;

`ifdef FORMAL
  assign view_word = 32'(vote_word(read_bank_q, watch_addr_i));
`else
  assign view_word = 32'(vote_word(read_bank_q, word_addr));
`endif

  // REFERENCE SWAP STATE
  // Every response and swap_fired_i report an event of the cycle before, so the values below
  // are the store's state of the current cycle.
  logic               pending_q;
  logic [  TAG_W-1:0] target_q;
  logic               active_q;
  logic               valid_q;
  logic [DRAIN_W-1:0] drain_q;
  logic               sealed_q;
  logic               check_done_q;
  logic               check_pass_q;
  logic [  TAG_W-1:0] target_now;
  logic               active_now;
  logic               valid_now;
  logic [DRAIN_W-1:0] drain_now;
  logic               sealed_now;
  logic               locked_now;

  assign pending_now = ((pending_q && !cancel_ok) || swap_ok) && !swap_fired_i;
  assign target_now  = swap_ok ? arm_target_q : target_q;
  assign active_now  = active_q ^ swap_fired_i;
  assign valid_now   = valid_q || swap_fired_i;
  assign drain_now   = swap_fired_i ? DRAIN_W'(DRAIN) : drain_q;
  assign locked_now  = check_busy_i || pending_now || (drain_now != '0);

  // A bank write or a check start unseals at acceptance, the check's end seals by its result
  // and a fire unseals
  always_comb begin
    sealed_now = sealed_q;
    if (write_ok || check_ok) begin
      sealed_now = 1'b0;
    end
    if (check_done_q) begin
      sealed_now = check_pass_q;
    end
    if (swap_fired_i) begin
      sealed_now = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q    <= 1'b0;
      target_q     <= '0;
      active_q     <= 1'b0;
      valid_q      <= 1'b0;
      drain_q      <= '0;
      sealed_q     <= 1'b0;
      check_done_q <= 1'b0;
      check_pass_q <= 1'b0;
    end else begin
      pending_q    <= pending_now;
      target_q     <= target_now;
      active_q     <= active_now;
      valid_q      <= valid_now;
      drain_q      <= (drain_now != '0) ? drain_now - 1'b1 : '0;
      sealed_q     <= sealed_now;
      check_done_q <= check_done_i;
      check_pass_q <= check_pass_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_accept_q <= 1'b0;
      read_bank_q   <= 1'b0;
    end else begin
      read_accept_q <= read_accept_i;
      if (read_accept_q) begin
        read_bank_q <= !active_now;
      end
    end
  end

  // PREVIOUS CYCLE
  logic             past_valid_q;
  logic             locked_q;
  logic             enter_q;
  logic [TAG_W-1:0] tag_q;
  logic             write_ok_q;
  logic             pending_prev_q;
  logic             guard_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q   <= 1'b0;
      locked_q       <= 1'b0;
      enter_q        <= 1'b0;
      tag_q          <= '0;
      write_ok_q     <= 1'b0;
      pending_prev_q <= 1'b0;
      guard_q        <= 1'b0;
    end else begin
      past_valid_q   <= 1'b1;
      locked_q       <= locked_now;
      enter_q        <= xing_enter_i;
      tag_q          <= xing_tag_i;
      write_ok_q     <= write_ok;
      pending_prev_q <= pending_i;
      guard_q        <= swap_arm_i && sealed_i && !pending_i;
    end
  end

  // A fire reported now comes from the swap pending in the cycle before, unless a cancel
  // arrived in that cycle, or from an arm of that cycle
  logic fire_cause;

  assign fire_cause = (pending_q && !cancel_ok && (tag_q == target_q)) ||
      (swap_ok && (tag_q == arm_target_q));

  // CROSSINGS PER BANK
  // Cycles since a crossing last entered on each bank, saturating. The store shows the bank of
  // an entry in the cycle after it, so since_now counts from the entry itself.
  logic [NUM_BANKS-1:0][SINCE_W-1:0] since_q;
  logic [NUM_BANKS-1:0][SINCE_W-1:0] since_now;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      since_now[b] = (enter_q && (32'(bank_sel_i) == b)) ? SINCE_W'(1) : since_q[b];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q <= {NUM_BANKS{SINCE_MAX}};
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        since_q[b] <= (since_now[b] != SINCE_MAX) ? since_now[b] + 1'b1 : SINCE_MAX;
      end
    end
  end

  // BOUNDED SWAP LATENCY
  // Entries that did not fire while a swap is pending. The ORBIT_LEN-th entry must fire.
  logic [TAG_W-1:0] misses_q;
  logic             fire_due;
  logic             fire_due_q;

  assign fire_due = pending_now && !swap_cancel_i && xing_enter_i &&
      (misses_q == orbit_len_i - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      misses_q   <= '0;
      fire_due_q <= 1'b0;
    end else begin
      fire_due_q <= fire_due;
      if (!pending_now) begin
        misses_q <= '0;
      end else if (xing_enter_i && !fire_i) begin
        misses_q <= misses_q + 1'b1;
      end
    end
  end

  // REFERENCE SCRUBBER
  // The pointer starts at bank 0, word 0 with the enable set, and steps one image word a cycle
  // while enabled. A MODEL_SCRUB write sets the enable from the next cycle. The word the pointer
  // names in cycle t, with the enable set in t, is visited in t+2.
  logic                 enable_q;
  logic [POINTER_W-1:0] pointer_q;
  logic [VISIT_STEPS-1:0] visit_on_q;
  logic [POINTER_W-1:0] visit_pointer_q[VISIT_STEPS];
  logic                 visit_on;
  logic [POINTER_W-1:0] visit_pointer;
  logic                 visit_bank;
  logic [BANK_ADDR_W-1:0] visit_addr;
  logic                 enable_prev_q;
  logic [POINTER_W-1:0] pointer_prev_q;

  assign visit_on = visit_on_q[VISIT_STEPS-1];
  assign visit_pointer = visit_pointer_q[VISIT_STEPS-1];
  assign visit_bank = visit_pointer[BANK_ADDR_W];
  assign visit_addr = visit_pointer[BANK_ADDR_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q        <= 1'b1;
      pointer_q       <= '0;
      visit_on_q      <= '0;
      visit_pointer_q <= '{default: '0};
      enable_prev_q   <= 1'b1;
      pointer_prev_q  <= '0;
    end else begin
      enable_q           <= scrub_write ? rbus_req_i.wdata[0] : enable_q;
      pointer_q          <= enable_q ? pointer_step(pointer_q) : pointer_q;
      visit_on_q         <= {visit_on_q[VISIT_STEPS-2:0], enable_q};
      visit_pointer_q[0] <= pointer_q;
      for (int s = 1; s < VISIT_STEPS; s++) begin
        visit_pointer_q[s] <= visit_pointer_q[s-1];
      end
      enable_prev_q  <= enable_q;
      pointer_prev_q <= pointer_q;
    end
  end

  // Visit select the store must show: the group of the visited word, and its word bit
  logic [NUM_BANKS-1:0][NUM_GROUPS-1:0] group_expected;

  always_comb begin
    group_expected = '0;
    if (visit_on) begin
      group_expected[visit_bank][visit_addr[BANK_ADDR_W-1:4]] = 1'b1;
    end
  end

  // A shadow write lands in the cycle of its response, in the shadow bank of that cycle
  logic write_on_visit;

  assign write_on_visit = write_ok && visit_on && (visit_bank == !active_now) &&
      (word_addr == visit_addr);

  // CHECKED VISITS
  // The proof checks the visits of the watched word, whose address is free, and the simulation
  // checks every visit
  logic                   checked_visit;
  logic [BANK_ADDR_W-1:0] checked_addr;

`ifdef FORMAL
  assign checked_visit = visit_on && (visit_addr == watch_addr_i);
  assign checked_addr  = watch_addr_i;
`else
  assign checked_visit = visit_on;
  assign checked_addr  = visit_addr;
`endif

  // WORD VISIT
  // In a visit the copies load their majority, so the vote stays, and the copies agree in the
  // next cycle unless an injection lands on the word in the visit cycle.
  logic                   kept_q;
  logic                   kept_injected_q;
  logic                   kept_bank_q;
  logic [BANK_ADDR_W-1:0] kept_addr_q;
  logic [  WORD_BITS-1:0] kept_vote_q;
  logic [  WORD_BITS-1:0] kept_now;
  logic                   kept_agree;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_q          <= 1'b0;
      kept_injected_q <= 1'b0;
      kept_bank_q     <= 1'b0;
      kept_addr_q     <= '0;
      kept_vote_q     <= '0;
    end else begin
      kept_q          <= checked_visit && !write_on_visit;
      kept_injected_q <= inject_word && (inject_bank == visit_bank) && (inject_addr == checked_addr);
      kept_bank_q     <= visit_bank;
      kept_addr_q     <= checked_addr;
      kept_vote_q     <= vote_word(visit_bank, checked_addr);
    end
  end

  assign kept_now = vote_word(kept_bank_q, kept_addr_q);
  assign kept_agree = (copy_word(0, kept_bank_q, kept_addr_q) == kept_now) &&
      (copy_word(1, kept_bank_q, kept_addr_q) == kept_now) &&
      (copy_word(2, kept_bank_q, kept_addr_q) == kept_now);

  // CORRECTION EVENTS
  // A visit finding its copies apart, with no write landing on the word, and a cycle with the
  // copies of the state apart, each show on scrub_event_i three cycles later. The proof knows
  // the event of a cycle without a visit or with a visit of the watched word.
  logic                   word_apart;
  logic                   state_apart;
  logic                   correction;
  logic                   known;
  logic [EVENT_STEPS-1:0] correction_q;
  logic [EVENT_STEPS-1:0] known_q;

  assign word_apart =
      (copy_word(0, visit_bank, checked_addr) != copy_word(1, visit_bank, checked_addr)) ||
      (copy_word(1, visit_bank, checked_addr) != copy_word(2, visit_bank, checked_addr));
  assign state_apart = (copy_state_i[0] != copy_state_i[1]) || (copy_state_i[1] != copy_state_i[2]);
  assign correction = (checked_visit && !write_on_visit && word_apart) || state_apart;
  assign known = !visit_on || checked_visit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      correction_q <= '0;
      known_q      <= '1;
    end else begin
      correction_q <= {correction_q[EVENT_STEPS-2:0], correction};
      known_q      <= {known_q[EVENT_STEPS-2:0], known};
    end
  end

  // MODEL_SCRUB READS
  // A read samples the register in the cycle before its response
  logic scrub_read;

  assign scrub_read = rbus_rsp_i.ready && !rbus_req_i.write && (rbus_req_i.addr == REG_SCRUB);

  // BANK CHANGES
  logic [NUM_BANKS-1:0] bank_changed;
  logic [NUM_BANKS-1:0] change_allowed;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      change_allowed[b] = write_ok_q && (32'(active_now) != b) && (since_now[b] > SINCE_W'(DRAIN));
    end
  end

`ifdef FORMAL
  // WATCHED BIT
  // One image bit of each bank: its vote, its copies, and the value last written to it
  logic [NUM_BANKS-1:0]                 watch_vote;
  logic [NUM_BANKS-1:0][NUM_COPIES-1:0] watch_copy;
  logic [NUM_BANKS-1:0]                 watch_vote_q;
  logic [NUM_BANKS-1:0]                 written_q;
  logic [NUM_BANKS-1:0]                 watch_write;
  logic [NUM_BANKS-1:0]                 watch_visit;
  logic [NUM_BANKS-1:0]                 watch_visit_ref;
  logic [NUM_BANKS-1:0]                 watch_inject;
  logic [NUM_BANKS-1:0]                 upset_q;
  logic                                 upset_rule_ok;
  logic [NUM_BANKS-1:0][GAP_W-1:0]      gap_q;

  always_comb begin
    upset_rule_ok = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      watch_vote[b] = vote_word(1'(b), watch_addr_i)[watch_pos_i];
      for (int c = 0; c < NUM_COPIES; c++) begin
        watch_copy[b][c] = copy_word(c, 1'(b), watch_addr_i)[watch_pos_i];
      end
      watch_write[b] = write_ok && (32'(!active_now) == b) && (word_addr == watch_addr_i);
      watch_visit[b] = visit_group_i[b][watch_addr_i[BANK_ADDR_W-1:4]] &&
          visit_word_i[watch_addr_i[3:0]];
      watch_visit_ref[b] = visit_on && (32'(visit_bank) == b) && (visit_addr == watch_addr_i);
      watch_inject[b] = inject_word && (32'(inject_bank) == b) && (inject_addr == watch_addr_i) &&
          (inject_pos == watch_pos_i);
      // Upset model: at most one injection into the bit between two visits or writes of its
      // word. One taking effect in the visit or write cycle counts after it.
      if (watch_inject[b] && upset_q[b] && !watch_visit_ref[b] && !watch_write[b]) begin
        upset_rule_ok = 1'b0;
      end
      bank_changed[b] = past_valid_q && (watch_vote[b] != watch_vote_q[b]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_vote_q <= '0;
      written_q    <= '0;
      upset_q      <= '0;
      gap_q        <= '0;
    end else begin
      watch_vote_q <= watch_vote;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (watch_write[b]) begin
          written_q[b] <= rbus_req_i.wdata[watch_pos_i];
        end
        upset_q[b] <= (upset_q[b] && !watch_visit_ref[b] && !watch_write[b]) || watch_inject[b];
        gap_q[b] <= watch_visit[b] ? '0 : gap_q[b] + GAP_W'(visit_on);
      end
    end
  end

  // ASSERTIONS
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Entering crossings get the active bank, which flips only at a fired swap
      assert (bank_sel_i == active_now);
      assert (bank_valid_i == valid_now);
      assert (!swap_fired_i || (enter_q && fire_cause));
      assert (swap_ready_i == (sealed_i && !pending_now));
      assert (cancel_ready_i == pending_now);
      assert (!pending_now || (pending_target_i == target_now));
      assert (!write_rsp || (rbus_rsp_i.err == locked_q));
      // Reads of the watched word, whose address is free
      assert (!read_rsp || (word_addr != watch_addr_i) ||
              (!rbus_rsp_i.err && (rbus_rsp_i.rdata == view_word)));
      for (int b = 0; b < NUM_BANKS; b++) begin
        assert (!bank_changed[b] || change_allowed[b]);
      end
      assert (since_now[!active_now] >= SINCE_W'(DRAIN + 2) - SINCE_W'(drain_now));
      assert (!fire_due_q || swap_fired_i);
      assert (!pending_now || (misses_q < orbit_len_i));

      // Voted state against the reference, which knows no copies, so no correction or
      // injection moves a voted state bit
      assert (pending_now == pending_i);
      assert (!pending_i || (target_now == target_i));
      assert (active_now == active_i);
      assert (drain_now == drain_i);
      assert (sealed_now == sealed_i);
      assert (scrub_enable_i == enable_q);
      assert (scrub_pointer_i == pointer_q);

      // No arm without the voted seal and with a swap pending
      assert (!(pending_i && !pending_prev_q) || guard_q);
      assert (!(swap_fired_i && !pending_prev_q) || guard_q);

      // Visits on the schedule, and a visit keeps the vote and joins the copies
      assert (visit_group_i == group_expected);
      assert (!visit_on || (visit_word_i == 16'(1) << visit_addr[3:0]));
      assert (!kept_q || (kept_now == kept_vote_q));
      assert (!kept_q || kept_injected_q || kept_agree);
      for (int b = 0; b < NUM_BANKS; b++) begin
        assert (gap_q[b] < GAP_W'(PASS));
      end

      // With at most one upset per bit between visits the vote is the value last written
      for (int b = 0; b < NUM_BANKS; b++) begin
        assert (watch_vote[b] == written_q[b]);
      end

      // Correction events, injection refusals and MODEL_SCRUB reads
      assert (!known_q[EVENT_STEPS-1] || (scrub_event_i == correction_q[EVENT_STEPS-1]));
      assert (!inject_rsp || (rbus_rsp_i.err == inject_refused(rbus_req_i.wdata)));
      assert (!scrub_read || (!rbus_rsp_i.err &&
                              (rbus_rsp_i.rdata == {4'b0, pointer_prev_q, 15'b0, enable_prev_q})));
    end
  end
`else
  // WHOLE IMAGE
  // The simulation form tracks every image bit: the value last written, the bits upset since
  // their word's last visit or write, and the enabled cycles since each word's last visit.
  localparam int unsigned BANK_BITS = NUM_NODES * (FEAT_IDX_W + THRESH_W) + NUM_LEAVES * LEAF_W +
      NUM_WP * (SCORE_W + 1) + NUM_TREES;

  // Address of image word i in address order
  function automatic logic [BANK_ADDR_W-1:0] image_addr(input int i);
    if (i < NUM_NODES) begin
      return BANK_ADDR_W'(i);
    end else if (i < NUM_NODES + NUM_WP) begin
      return BANK_ADDR_W'(WP_BASE + i - NUM_NODES);
    end
    return BANK_ADDR_W'(LEAF_BASE + i - NUM_NODES - NUM_WP);
  endfunction

  logic [NUM_BANKS-1:0][BANK_BITS-1:0]                 bank_bits;
  logic [NUM_BANKS-1:0][BANK_BITS-1:0]                 bank_q;
  logic [NUM_BANKS-1:0][BANK_BITS-1:0]                 written_bits;
  logic [NUM_BANKS-1:0][NUM_NODES-1:0][FEAT_IDX_W-1:0] written_feature;
  logic [NUM_BANKS-1:0][NUM_NODES-1:0][THRESH_W-1:0]   written_threshold;
  logic [NUM_BANKS-1:0][NUM_LEAVES-1:0][LEAF_W-1:0]    written_leaf;
  logic [NUM_BANKS-1:0][NUM_WP-1:0][SCORE_W-1:0]       written_wp;
  logic [NUM_BANKS-1:0][NUM_TREES-1:0]                 written_class;
  logic [NUM_BANKS-1:0][NUM_WP-1:0]                    written_select;
  logic [NUM_BANKS-1:0][BANK_WORDS-1:0][WORD_BITS-1:0] upset_q;
  int unsigned                                         gap_q          [NUM_BANKS][IMAGE_WORDS];
  logic                                                upset_rule_ok;
  logic                                                written_ok;
  logic                                                gap_ok;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_bits[b] = {tree_class_i[b], wp_select_i[b], node_feature_i[b], node_threshold_i[b],
                      leaf_i[b], wp_i[b]};
      written_bits[b] = {written_class[b], written_select[b], written_feature[b],
                         written_threshold[b], written_leaf[b], written_wp[b]};
    end
  end

  always_ff @(posedge clk) begin
    bank_q <= bank_bits;
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_changed[b] = past_valid_q && (bank_bits[b] != bank_q[b]);
    end
  end

  always_comb begin
    upset_rule_ok = 1'b1;
    if (inject_word && upset_q[inject_bank][inject_addr][inject_pos] &&
        !(visit_on && (visit_bank == inject_bank) && (visit_addr == inject_addr)) &&
        !(write_ok && (!active_now == inject_bank) && (word_addr == inject_addr))) begin
      upset_rule_ok = 1'b0;
    end
    written_ok = (bank_bits == written_bits);
    gap_ok = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < IMAGE_WORDS; i++) begin
        if (gap_q[b][i] >= PASS) begin
          gap_ok = 1'b0;
        end
      end
    end
  end

  // Register fields of a shadow write, as they land
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_feature   <= '0;
      written_threshold <= '0;
      written_leaf      <= '0;
      written_wp        <= '0;
      written_class     <= '0;
      written_select    <= '0;
    end else if (write_ok) begin
      for (int n = 0; n < NUM_NODES; n++) begin
        if (32'(word_addr) == n) begin
          written_threshold[!active_now][n] <= rbus_req_i.wdata[THRESH_W-1:0];
          written_feature[!active_now][n]   <= rbus_req_i.wdata[THRESH_W+:FEAT_IDX_W];
          if (n % TREE_NODES == 0) begin
            written_class[!active_now][n/TREE_NODES] <= rbus_req_i.wdata[CLASS_BIT];
          end
        end
      end
      for (int k = 0; k < NUM_WP; k++) begin
        if (32'(word_addr) == WP_BASE + k) begin
          written_wp[!active_now][k]     <= rbus_req_i.wdata[SCORE_W-1:0];
          written_select[!active_now][k] <= rbus_req_i.wdata[SELECT_BIT];
        end
      end
      for (int l = 0; l < NUM_LEAVES; l++) begin
        if (32'(word_addr) == LEAF_BASE + l) begin
          written_leaf[!active_now][l] <= rbus_req_i.wdata[LEAF_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upset_q <= '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int i = 0; i < IMAGE_WORDS; i++) begin
          gap_q[b][i] <= 0;
        end
      end
    end else begin
      if (write_ok) begin
        upset_q[!active_now][word_addr] <= '0;
      end
      if (visit_on) begin
        upset_q[visit_bank][visit_addr] <= '0;
      end
      if (inject_word) begin
        upset_q[inject_bank][inject_addr][inject_pos] <= 1'b1;
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int i = 0; i < IMAGE_WORDS; i++) begin
          if (visit_group_i[b][image_addr(i)/16] && visit_word_i[image_addr(i)%16]) begin
            gap_q[b][i] <= 0;
          end else if (visit_on) begin
            gap_q[b][i] <= gap_q[b][i] + 1;
          end
        end
      end
    end
  end

  logic unused_watch;
  assign unused_watch = ^{watch_addr_i, watch_pos_i};

  int unsigned failures = 0;

  a_sel_is_active :
  assert property (@(posedge clk) disable iff (!rst_n) bank_sel_i == active_now)
  else begin
    failures++;
    $error("a_sel_is_active");
  end

  a_valid_after_first_swap :
  assert property (@(posedge clk) disable iff (!rst_n) bank_valid_i == valid_now)
  else begin
    failures++;
    $error("a_valid_after_first_swap");
  end

  a_fire_on_target :
  assert property (@(posedge clk) disable iff (!rst_n) swap_fired_i |-> enter_q && fire_cause)
  else begin
    failures++;
    $error("a_fire_on_target");
  end

  a_swap_ready :
  assert property (@(posedge clk) disable iff (!rst_n) swap_ready_i == (sealed_i && !pending_now))
  else begin
    failures++;
    $error("a_swap_ready");
  end

  a_cancel_ready :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_ready_i == pending_now)
  else begin
    failures++;
    $error("a_cancel_ready");
  end

  a_pending_target :
  assert property (@(posedge clk) disable iff (!rst_n) pending_now |-> pending_target_i == target_now)
  else begin
    failures++;
    $error("a_pending_target");
  end

  a_read_view :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_rsp |-> !rbus_rsp_i.err && (rbus_rsp_i.rdata == view_word))
  else begin
    failures++;
    $error("a_read_view");
  end

  a_write_lock :
  assert property (@(posedge clk) disable iff (!rst_n) write_rsp |-> rbus_rsp_i.err == locked_q)
  else begin
    failures++;
    $error("a_write_lock");
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_bank_change :
    assert property (@(posedge clk) disable iff (!rst_n) bank_changed[b] |-> change_allowed[b])
    else begin
      failures++;
      $error("a_bank_change of bank %0d", b);
    end
  end

  a_shadow_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_now[!active_now] >= SINCE_W'(DRAIN + 2) - SINCE_W'(drain_now))
  else begin
    failures++;
    $error("a_shadow_quiet");
  end

  a_swap_within_orbit :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_due |=> swap_fired_i)
  else begin
    failures++;
    $error("a_swap_within_orbit");
  end

  a_reference_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pending_now == pending_i)
  else begin
    failures++;
    $error("a_reference_pending");
  end

  a_reference_target :
  assert property (@(posedge clk) disable iff (!rst_n) pending_i |-> target_now == target_i)
  else begin
    failures++;
    $error("a_reference_target");
  end

  a_reference_active :
  assert property (@(posedge clk) disable iff (!rst_n) active_now == active_i)
  else begin
    failures++;
    $error("a_reference_active");
  end

  a_reference_drain :
  assert property (@(posedge clk) disable iff (!rst_n) drain_now == drain_i)
  else begin
    failures++;
    $error("a_reference_drain");
  end

  a_reference_sealed :
  assert property (@(posedge clk) disable iff (!rst_n) sealed_now == sealed_i)
  else begin
    failures++;
    $error("a_reference_sealed");
  end

  a_reference_scrub :
  assert property (@(posedge clk) disable iff (!rst_n)
      (scrub_enable_i == enable_q) && (scrub_pointer_i == pointer_q))
  else begin
    failures++;
    $error("a_reference_scrub");
  end

  a_arm_needs_seal :
  assert property (@(posedge clk) disable iff (!rst_n) pending_i && !pending_prev_q |-> guard_q)
  else begin
    failures++;
    $error("a_arm_needs_seal");
  end

  a_arm_fire_needs_seal :
  assert property (@(posedge clk) disable iff (!rst_n) swap_fired_i && !pending_prev_q |-> guard_q)
  else begin
    failures++;
    $error("a_arm_fire_needs_seal");
  end

  a_visit_schedule :
  assert property (@(posedge clk) disable iff (!rst_n)
      (visit_group_i == group_expected) &&
      (!visit_on || (visit_word_i == 16'(1) << visit_addr[3:0])))
  else begin
    failures++;
    $error("a_visit_schedule");
  end

  a_visit_keeps_vote :
  assert property (@(posedge clk) disable iff (!rst_n) kept_q |-> kept_now == kept_vote_q)
  else begin
    failures++;
    $error("a_visit_keeps_vote");
  end

  a_visit_joins_copies :
  assert property (@(posedge clk) disable iff (!rst_n) kept_q && !kept_injected_q |-> kept_agree)
  else begin
    failures++;
    $error("a_visit_joins_copies");
  end

  a_visited_within_pass :
  assert property (@(posedge clk) disable iff (!rst_n) gap_ok)
  else begin
    failures++;
    $error("a_visited_within_pass");
  end

  a_vote_is_written :
  assert property (@(posedge clk) disable iff (!rst_n) written_ok)
  else begin
    failures++;
    $error("a_vote_is_written");
  end

  a_scrub_event :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_event_i == correction_q[EVENT_STEPS-1])
  else begin
    failures++;
    $error("a_scrub_event");
  end

  a_inject_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
      inject_rsp |-> rbus_rsp_i.err == inject_refused(rbus_req_i.wdata))
  else begin
    failures++;
    $error("a_inject_refusal");
  end

  a_scrub_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_read |-> !rbus_rsp_i.err &&
      (rbus_rsp_i.rdata == {4'b0, pointer_prev_q, 15'b0, enable_prev_q}))
  else begin
    failures++;
    $error("a_scrub_read");
  end

  // The bench keeps to the upset model, or the last property does not apply
  a_upset_model :
  assert property (@(posedge clk) disable iff (!rst_n) upset_rule_ok)
  else begin
    failures++;
    $error("a_upset_model: a second upset of one bit before its word was visited");
  end

  // Enabled cycles since the last visit of the word visited now
  int unsigned visit_gap;

  always_comb begin
    visit_gap = 0;
    for (int i = 0; i < IMAGE_WORDS; i++) begin
      if (image_addr(i) == visit_addr) begin
        visit_gap = gap_q[visit_bank][i];
      end
    end
  end

  // EVENT COUNTS
  // The bench reads these to show that every property had work to do.
  int unsigned fired_count = 0;
  int unsigned cancel_ok_count = 0;
  int unsigned cancel_stop_count = 0;
  int unsigned swap_ok_count = 0;
  int unsigned read_count = 0;
  int unsigned write_count = 0;
  int unsigned write_refused_count = 0;
  int unsigned change_count = 0;
  int unsigned due_count = 0;
  int unsigned cycle_count = 0;
  int unsigned arm_ignored_count = 0;
  int unsigned visit_count = 0;
  int unsigned repair_count = 0;
  int unsigned visit_injected_count = 0;
  int unsigned visit_written_count = 0;
  int unsigned state_upset_count = 0;
  int unsigned word_inject_count = 0;
  int unsigned inject_refused_count = 0;
  int unsigned event_count = 0;
  int unsigned scrub_read_count = 0;
  int unsigned scrub_write_count = 0;
  int unsigned seal_count = 0;
  int unsigned full_gap_count = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cycle_count <= cycle_count + 1;
      fired_count <= fired_count + 32'(swap_fired_i);
      cancel_ok_count <= cancel_ok_count + 32'(swap_cancel_i);
      cancel_stop_count <= cancel_stop_count +
          32'(swap_cancel_i && xing_enter_i && (xing_tag_i == target_now));
      swap_ok_count <= swap_ok_count + 32'(arm_guard);
      arm_ignored_count <= arm_ignored_count + 32'(swap_arm_i && !arm_guard);
      read_count <= read_count + 32'(read_rsp);
      write_count <= write_count + 32'(write_rsp);
      write_refused_count <= write_refused_count + 32'(write_rsp && rbus_rsp_i.err);
      change_count <= change_count + 32'(|bank_changed);
      due_count <= due_count + 32'(fire_due);
      visit_count <= visit_count + 32'(visit_on);
      repair_count <= repair_count + 32'(visit_on && !write_on_visit && word_apart);
      visit_injected_count <= visit_injected_count + 32'(kept_q && kept_injected_q);
      visit_written_count <= visit_written_count + 32'(write_on_visit);
      state_upset_count <= state_upset_count + 32'(state_apart);
      word_inject_count <= word_inject_count + 32'(inject_word);
      inject_refused_count <= inject_refused_count + 32'(inject_rsp && rbus_rsp_i.err);
      event_count <= event_count + 32'(scrub_event_i);
      scrub_read_count <= scrub_read_count + 32'(scrub_read);
      scrub_write_count <= scrub_write_count + 32'(scrub_write);
      seal_count <= seal_count + 32'(check_done_q && check_pass_q);
      full_gap_count <= full_gap_count + 32'(visit_on && (visit_gap == PASS - 1));
    end
  end

  logic unused_due;
  assign unused_due = fire_due_q;
`endif

endmodule
