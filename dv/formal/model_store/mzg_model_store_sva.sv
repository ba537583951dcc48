// Bank select, swap and write-lock properties of the model store, checked from its bus and ports.
module mzg_model_store_sva
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    localparam int unsigned NUM_TREES = CFG.num_trees,
    localparam int unsigned NUM_NODES = num_nodes(CFG),
    localparam int unsigned NUM_LEAVES = num_leaves(CFG),
    localparam int unsigned LEAF_W = CFG.leaf_w,
    localparam int unsigned BANK_BITS = NUM_NODES * (FEAT_IDX_W + THRESH_W) + NUM_LEAVES * LEAF_W +
        NUM_WP * (SCORE_W + 1) + NUM_TREES,
    localparam int unsigned BIT_INDEX_W = $clog2(BANK_BITS),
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
    input logic fire_i,  // store internal
    input logic active_i,  // store internal
    input logic pending_i,  // store internal
    input logic [TAG_W-1:0] target_i,  // store internal
    input logic check_busy_i,  // store internal
    input logic sealed_i,  // store internal
    input logic [DRAIN_W-1:0] drain_i,  // store internal
    input logic read_accept_i,  // store internal
    input logic [BIT_INDEX_W-1:0] watch_bit_i  // formal only
);

  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned DRAIN = drain_cycles(CFG);
  localparam int unsigned SINCE_W = 8;
  localparam logic [SINCE_W-1:0] SINCE_MAX = '1;
  localparam int unsigned WP_BASE = 'h3E0;
  localparam int unsigned LEAF_BASE = 'h400;
  localparam int unsigned TREE_NODES = (1 << CFG.tree_depth) - 1;
  localparam int unsigned CLASS_BIT = THRESH_W + FEAT_IDX_W;

  // BANK IMAGES
  logic [NUM_BANKS-1:0][BANK_BITS-1:0] bank_bits;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_bits[b] = {tree_class_i[b], wp_select_i[b], node_feature_i[b], node_threshold_i[b],
                      leaf_i[b], wp_i[b]};
    end
  end

  // RESPONSE EVENTS
  // A response is read together with its request, which the bus rule keeps valid until ready.
  logic [10:0] word_addr;
  logic        bank_word;
  logic        write_rsp;
  logic        write_ok;
  logic        read_rsp;

  assign word_addr = rbus_req_i.addr[10:0];
  assign bank_word = (rbus_req_i.addr[13:11] == '0) &&
      ((32'(word_addr) < NUM_NODES) ||
       ((32'(word_addr) >= WP_BASE) && (32'(word_addr) < WP_BASE + NUM_WP)) ||
       ((32'(word_addr) >= LEAF_BASE) && (32'(word_addr) < LEAF_BASE + NUM_LEAVES)));
  assign write_rsp = rbus_rsp_i.ready && rbus_req_i.write && bank_word;
  assign write_ok = write_rsp && !rbus_rsp_i.err;
  assign read_rsp = rbus_rsp_i.ready && !rbus_req_i.write && bank_word;

  // SWAP REQUESTS
  // An arm or a cancel acts in its own cycle: an arm can fire for the crossing entering beside
  // it, and a cancel stops a fire of that cycle. The state changes at the edge that ends it.
  logic             swap_ok;
  logic             cancel_ok;
  logic [TAG_W-1:0] arm_target_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_ok      <= 1'b0;
      cancel_ok    <= 1'b0;
      arm_target_q <= '0;
    end else begin
      swap_ok      <= swap_arm_i;
      cancel_ok    <= swap_cancel_i;
      arm_target_q <= swap_target_i;
    end
  end

  // READ VIEW
  // A host read answers with the register value of its word in the bank that was the shadow in
  // the cycle after the read was accepted. Nothing can write either bank while the read is open.
  logic             read_accept_q;
  logic             read_bank_q;
  logic [31:0]      view_word;

  always_comb begin
    view_word = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (32'(read_bank_q) == b) begin
        for (int n = 0; n < NUM_NODES; n++) begin
          if (32'(word_addr) == n) begin
            view_word = 32'({node_feature_i[b][n], node_threshold_i[b][n]});
            if (n % TREE_NODES == 0) begin
              view_word[CLASS_BIT] = tree_class_i[b][n/TREE_NODES];
            end
          end
        end
        for (int k = 0; k < NUM_WP; k++) begin
          if (32'(word_addr) == WP_BASE + k) begin
            view_word = 32'({wp_select_i[b][k], wp_i[b][k]});
          end
        end
        for (int l = 0; l < NUM_LEAVES; l++) begin
          if (32'(word_addr) == LEAF_BASE + l) begin
            view_word = 32'(leaf_i[b][l]);
          end
        end
      end
    end
  end

  // REFERENCE SWAP STATE
  // Every response and swap_fired_i report an event of the cycle before, so the values below
  // are the store's state of the current cycle.
  logic               pending_q;
  logic [  TAG_W-1:0] target_q;
  logic               active_q;
  logic               valid_q;
  logic [DRAIN_W-1:0] drain_q;
  logic               pending_now;
  logic [  TAG_W-1:0] target_now;
  logic               active_now;
  logic               valid_now;
  logic [DRAIN_W-1:0] drain_now;
  logic               locked_now;

  assign pending_now = ((pending_q && !cancel_ok) || swap_ok) && !swap_fired_i;
  assign target_now  = swap_ok ? arm_target_q : target_q;
  assign active_now  = active_q ^ swap_fired_i;
  assign valid_now   = valid_q || swap_fired_i;
  assign drain_now   = swap_fired_i ? DRAIN_W'(DRAIN) : drain_q;
  assign locked_now  = check_busy_i || pending_now || (drain_now != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      target_q  <= '0;
      active_q  <= 1'b0;
      valid_q   <= 1'b0;
      drain_q   <= '0;
    end else begin
      pending_q <= pending_now;
      target_q  <= target_now;
      active_q  <= active_now;
      valid_q   <= valid_now;
      drain_q   <= (drain_now != '0) ? drain_now - 1'b1 : '0;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
      locked_q     <= 1'b0;
      enter_q      <= 1'b0;
      tag_q        <= '0;
      write_ok_q   <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
      locked_q     <= locked_now;
      enter_q      <= xing_enter_i;
      tag_q        <= xing_tag_i;
      write_ok_q   <= write_ok;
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

  // BANK CHANGES
  logic [NUM_BANKS-1:0] bank_changed;
  logic [NUM_BANKS-1:0] change_allowed;

`ifdef FORMAL
  logic [NUM_BANKS-1:0] watched_q;

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      watched_q[b] <= bank_bits[b][watch_bit_i];
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_changed[b] = past_valid_q && (bank_bits[b][watch_bit_i] != watched_q[b]);
    end
  end
`else
  logic [NUM_BANKS-1:0][BANK_BITS-1:0] bank_q;

  always_ff @(posedge clk) begin
    bank_q <= bank_bits;
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_changed[b] = past_valid_q && (bank_bits[b] != bank_q[b]);
    end
  end

  logic unused_watch;
  assign unused_watch = ^watch_bit_i;
`endif

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      change_allowed[b] = write_ok_q && (32'(active_now) != b) && (since_now[b] > SINCE_W'(DRAIN));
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

  // ASSERTIONS
`ifdef FORMAL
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
      assert (!read_rsp || (!rbus_rsp_i.err && (rbus_rsp_i.rdata == view_word)));
      for (int b = 0; b < NUM_BANKS; b++) begin
        assert (!bank_changed[b] || change_allowed[b]);
      end
      assert (since_now[!active_now] >= SINCE_W'(DRAIN + 2) - SINCE_W'(drain_now));
      assert (!fire_due_q || swap_fired_i);
      assert (!pending_now || (misses_q < orbit_len_i));

      // Reference state against the store's own
      assert (pending_now == pending_i);
      assert (!pending_i || (target_now == target_i));
      assert (active_now == active_i);
      assert (drain_now == drain_i);
    end
  end
`else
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

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cycle_count <= cycle_count + 1;
      fired_count <= fired_count + 32'(swap_fired_i);
      cancel_ok_count <= cancel_ok_count + 32'(swap_cancel_i);
      cancel_stop_count <= cancel_stop_count +
          32'(swap_cancel_i && xing_enter_i && (xing_tag_i == target_now));
      swap_ok_count <= swap_ok_count + 32'(swap_arm_i);
      read_count <= read_count + 32'(read_rsp);
      write_count <= write_count + 32'(write_rsp);
      write_refused_count <= write_refused_count + 32'(write_rsp && rbus_rsp_i.err);
      change_count <= change_count + 32'(|bank_changed);
      due_count <= due_count + 32'(fire_due);
    end
  end

  logic unused_due;
  assign unused_due = fire_due_q;
`endif

endmodule
