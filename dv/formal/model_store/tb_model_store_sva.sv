// Random legal bus traffic, crossings, upsets and stray arms on the model store with its property checker attached.
module tb_model_store_sva
  import mzg_pkg::*;
#(
    parameter int unsigned CYCLES = 40000,
    parameter int unsigned ORBIT  = 7
);

  function automatic mzg_cfg_t bench_cfg();
    mzg_cfg_t cfg;
    cfg = MZG_CFG_DEFAULT;
    cfg.num_trees = 1;
    return cfg;
  endfunction

  localparam mzg_cfg_t CFG = bench_cfg();
  localparam int unsigned NUM_TREES = CFG.num_trees;
  localparam int unsigned NUM_NODES = num_nodes(CFG);
  localparam int unsigned TREE_NODES = (1 << CFG.tree_depth) - 1;
  localparam int unsigned NUM_LEAVES = num_leaves(CFG);
  localparam int unsigned LEAF_W = CFG.leaf_w;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES * 4;
  localparam int unsigned CROSSING_CYCLES = FRAME_WORDS;
  localparam logic [13:0] REG_STATUS = 14'h800;
  localparam logic [13:0] REG_EXPECTED = 14'h801;
  localparam logic [13:0] REG_CHECK = 14'h802;
  localparam logic [13:0] REG_COMPUTED = 14'h803;
  localparam logic [13:0] REG_SCRUB = 14'h808;
  localparam logic [13:0] REG_SCRUB_COUNT = 14'h809;
  localparam logic [13:0] REG_SCRUB_LAST = 14'h80A;
  localparam logic [13:0] REG_INJECT = 14'h80B;
  localparam int unsigned STATE_WIDTH[7] = '{1, 1, 1, 1, TAG_W, 1, 12};
  localparam int unsigned STATUS_BUSY = 3;
  localparam int unsigned WP_BASE = 'h3E0;
  localparam int unsigned LEAF_BASE = 'h400;
  localparam int unsigned BANK_WORDS = 'h800;

  logic                                                      clk;
  logic                                                      rst_n;
  mzg_timing_t                                               timing;
  mzg_rbus_req_t                                             rbus_req;
  mzg_rbus_rsp_t                                             rbus_rsp;
  logic                                                      xing_enter;
  logic          [TAG_W-1:0]                                 xing_tag;
  logic                                                      bank_sel;
  logic                                                      bank_valid;
  logic          [      1:0][ NUM_NODES-1:0][FEAT_IDX_W-1:0] node_feature;
  logic          [      1:0][ NUM_NODES-1:0][  THRESH_W-1:0] node_threshold;
  logic          [      1:0][NUM_LEAVES-1:0][    LEAF_W-1:0] leaf;
  logic          [      1:0][    NUM_WP-1:0][   SCORE_W-1:0] wp;
  logic          [      1:0][ NUM_TREES-1:0]                 tree_class;
  logic          [      1:0][    NUM_WP-1:0]                 wp_select;
  logic                                                      swap_arm;
  logic                                                      swap_cancel;
  logic          [TAG_W-1:0]                                 swap_target;
  logic                                                      swap_ready;
  logic                                                      cancel_ready;
  logic          [TAG_W-1:0]                                 pending_target;
  logic                                                      check_fail;
  logic                                                      swap_fired;
  logic                                                      scrub_event;

  mzg_model_store #(
      .CFG(CFG)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .timing_i        (timing),
      .rbus_req_i      (rbus_req),
      .rbus_rsp_o      (rbus_rsp),
      .xing_enter_i    (xing_enter),
      .xing_tag_i      (xing_tag),
      .swap_arm_i      (swap_arm),
      .swap_cancel_i   (swap_cancel),
      .swap_target_i   (swap_target),
      .swap_ready_o    (swap_ready),
      .cancel_ready_o  (cancel_ready),
      .pending_target_o(pending_target),
      .bank_sel_o      (bank_sel),
      .bank_valid_o    (bank_valid),
      .node_feature_o  (node_feature),
      .node_threshold_o(node_threshold),
      .leaf_o          (leaf),
      .wp_o            (wp),
      .tree_class_o    (tree_class),
      .wp_select_o     (wp_select),
      .check_fail_o    (check_fail),
      .swap_fired_o    (swap_fired),
      .scrub_event_o   (scrub_event)
  );

  mzg_model_store_sva #(
      .CFG(CFG)
  ) u_sva (
      .clk             (clk),
      .rst_n           (rst_n),
      .orbit_len_i     (timing.orbit_len),
      .rbus_req_i      (rbus_req),
      .rbus_rsp_i      (rbus_rsp),
      .xing_enter_i    (xing_enter),
      .xing_tag_i      (xing_tag),
      .bank_sel_i      (bank_sel),
      .bank_valid_i    (bank_valid),
      .node_feature_i  (node_feature),
      .node_threshold_i(node_threshold),
      .leaf_i          (leaf),
      .wp_i            (wp),
      .tree_class_i    (tree_class),
      .wp_select_i     (wp_select),
      .swap_arm_i      (swap_arm),
      .swap_cancel_i   (swap_cancel),
      .swap_target_i   (swap_target),
      .swap_ready_i    (swap_ready),
      .cancel_ready_i  (cancel_ready),
      .pending_target_i(pending_target),
      .swap_fired_i    (swap_fired),
      .scrub_event_i   (scrub_event),
      .fire_i          (dut.fire),
      .active_i        (dut.active),
      .pending_i       (dut.pending),
      .target_i        (dut.target),
      .sealed_i        (dut.sealed),
      .scrub_enable_i  (dut.scrub_enable),
      .scrub_pointer_i (dut.scrub_pointer),
      .check_busy_i    (dut.check_busy_q),
      .check_done_i    (dut.check_done),
      .check_pass_i    (dut.check_pass),
      .drain_i         (dut.drain_q),
      .read_accept_i   (dut.bank_read),
      .copy_feature_i  (dut.copy_feature),
      .copy_threshold_i(dut.copy_threshold),
      .copy_leaf_i     (dut.copy_leaf),
      .copy_wp_i       (dut.copy_wp),
      .copy_class_i    (dut.copy_class),
      .copy_select_i   (dut.copy_select),
      .copy_state_i    (dut.copy_state),
      .visit_group_i   (dut.visit_group),
      .visit_word_i    (dut.visit_word),
      .watch_addr_i    ('0),
      .watch_pos_i     ('0)
  );

  // CLOCK AND WATCHDOG
  int unsigned cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: stimulus still running after %0d cycles", cycle);
    end
  end

  // CROSSINGS
  // One crossing enters every nine cycles, with tags in orbit order.
  int unsigned phase_count = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_count <= 0;
      xing_enter  <= 1'b0;
      xing_tag    <= '0;
    end else begin
      phase_count <= (phase_count + 1) % CROSSING_CYCLES;
      xing_enter  <= (phase_count == 0);
      if (xing_enter) begin
        xing_tag <= (32'(xing_tag) + 1 == ORBIT) ? '0 : xing_tag + 1'b1;
      end
    end
  end

  // BANK MIRROR
  // Register values of every word of both banks, kept from the writes the store took
  logic [31:0] mirror[2][BANK_WORDS];
  int unsigned crc_checks = 0;
  int unsigned crc_errors = 0;

  function automatic logic [31:0] field_mask(logic [13:0] addr);
    if (32'(addr) < NUM_NODES) begin
      return (32'(addr) % TREE_NODES == 0) ? 32'h1F_FFFF : 32'h0F_FFFF;
    end else if ((32'(addr) >= WP_BASE) && (32'(addr) < WP_BASE + NUM_WP)) begin
      return 32'h3_FFFF;
    end else if ((32'(addr) >= LEAF_BASE) && (32'(addr) < LEAF_BASE + NUM_LEAVES)) begin
      return 32'(1 << LEAF_W) - 1;
    end
    return '0;
  endfunction

  function automatic logic [31:0] mirror_crc(int unsigned bank);
    logic [31:0] crc;
    crc = '1;
    for (int unsigned a = 0; a < BANK_WORDS; a++) begin
      if (field_mask(14'(a)) != '0) begin
        for (int unsigned i = 0; i < 32; i++) begin
          crc = (crc[0] ^ mirror[bank][a][i]) ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
        end
      end
    end
    return ~crc;
  endfunction

  // BUS MASTER
  task automatic access (input logic write, input logic [13:0] addr, input logic [31:0] wdata,
                         output logic [31:0] rdata, output logic err);
    rbus_req.valid <= 1'b1;
    rbus_req.write <= write;
    rbus_req.addr  <= addr;
    rbus_req.wdata <= wdata;
    do begin
      @(posedge clk);
    end while (!rbus_rsp.ready);
    rdata = rbus_rsp.rdata;
    err   = rbus_rsp.err;
    if (write && !err && (field_mask(addr) != '0)) begin
      mirror[!dut.active][addr[10:0]] = wdata & field_mask(addr);
    end
    rbus_req.valid <= 1'b0;
    rbus_req.write <= $urandom_range(1);
    rbus_req.addr  <= 14'($urandom);
    rbus_req.wdata <= $urandom;
    @(posedge clk);
  endtask

  function automatic logic [13:0] random_bank_word();
    unique case ($urandom_range(
        2
    ))
      0: return 14'($urandom_range(NUM_NODES - 1));
      1: return 14'('h3E0 + $urandom_range(NUM_WP - 1));
      default: return 14'('h400 + $urandom_range(NUM_LEAVES - 1));
    endcase
  endfunction

  task automatic wait_check_done();
    logic [31:0] rdata;
    logic        err;
    do begin
      access (1'b0, REG_STATUS, '0, rdata, err);
    end while (rdata[STATUS_BUSY]);
  endtask

  // Check once to learn the image CRC, then check against it so that the shadow is sealed. The
  // learned CRC must be the CRC of the mirror, class and select bits included.
  task automatic seal();
    logic [31:0] rdata;
    logic        err;
    logic        started;
    access (1'b1, REG_CHECK, '0, rdata, err);
    started = !err;
    wait_check_done();
    access (1'b0, REG_COMPUTED, '0, rdata, err);
    if (started) begin
      crc_checks++;
      if (rdata != mirror_crc(32'(!dut.active))) begin
        crc_errors++;
        $error("computed CRC %08h, mirror of bank %0d gives %08h", rdata, !dut.active,
               mirror_crc(32'(!dut.active)));
      end
    end
    access (1'b1, REG_EXPECTED, rdata, rdata, err);
    access (1'b1, REG_CHECK, '0, rdata, err);
    if ($urandom_range(3) == 0) begin
      access (1'b1, random_bank_word(), $urandom, rdata, err);
    end
    wait_check_done();
  endtask

  // SWAP REQUESTS
  // The bench stands in for the swap unit, which arms or cancels only a ready store.
  int unsigned arm_refused = 0;
  int unsigned cancel_refused = 0;
  int unsigned cancel_in_fire = 0;

  // Requests are set at the falling edge, when the ready outputs of the cycle have settled
  task automatic arm(input logic [TAG_W-1:0] target, output logic taken);
    @(negedge clk);
    taken = swap_ready && (target < timing.orbit_len);
    arm_refused += 32'(!taken);
    swap_arm = taken;
    swap_target = target;
    @(posedge clk);
    swap_arm <= 1'b0;
    swap_target <= TAG_W'($urandom);
  endtask

  task automatic cancel_now();
    logic taken;
    taken = cancel_ready;
    cancel_in_fire += 32'(taken && dut.fire);
    cancel_refused += 32'(!taken);
    swap_cancel = taken;
    @(posedge clk);
    swap_cancel <= 1'b0;
  endtask

  task automatic cancel();
    @(negedge clk);
    cancel_now();
  endtask

  // Time a cancel for the cycle the pending swap would fire, which it stops
  task automatic cancel_at_fire();
    int unsigned waited;
    waited = 0;
    @(negedge clk);
    while (dut.pending && !dut.fire && (waited < (ORBIT + 1) * CROSSING_CYCLES)) begin
      @(negedge clk);
      waited++;
    end
    if (dut.pending) begin
      cancel_now();
    end
  endtask

  // UPSETS
  // Word injections keep to one upset per bit between visits of its word, as the checker
  // tracks them. State injections need no such rule, because the state is corrected every cycle.
  function automatic logic [4:0] random_word_bit(logic [13:0] addr);
    logic [31:0] mask;
    int unsigned bit_index;
    mask = field_mask(addr);
    do begin
      bit_index = $urandom_range(20);
    end while (!mask[bit_index]);
    return 5'(bit_index);
  endfunction

  task automatic inject_word(input logic bank, input logic [13:0] addr);
    logic [31:0] rdata;
    logic        err;
    logic [ 4:0] bit_index;
    bit_index = random_word_bit(addr);
    if (!u_sva.upset_q[bank][addr[10:0]][bit_index]) begin
      access (1'b1, REG_INJECT, {6'b0, 2'($urandom_range(2)), 3'b0, bit_index, 4'b0, bank, addr[10:0]},
              rdata, err);
    end
  endtask

  task automatic inject_state();
    logic [31:0] rdata;
    logic        err;
    int unsigned item;
    item = $urandom_range(6);
    access (1'b1, REG_INJECT, {1'b1, 5'b0, 2'($urandom_range(2)), 3'b0,
                               5'($urandom_range(STATE_WIDTH[item] - 1)), 5'b0, 11'(item)},
            rdata, err);
  endtask

  task automatic inject_refused();
    logic [31:0] rdata;
    logic        err;
    unique case ($urandom_range(3))
      0: access (1'b1, REG_INJECT, {6'b0, 2'd3, 8'b0, 16'(random_bank_word())}, rdata, err);
      1: access (1'b1, REG_INJECT, {6'b0, 2'd0, 8'b0, 16'h03F0}, rdata, err);
      2: access (1'b1, REG_INJECT, {6'b0, 2'd1, 3'b0, 5'd31, 16'h0400}, rdata, err);
      default: access (1'b1, REG_INJECT, {1'b1, 5'b0, 2'd0, 8'b0, 16'd7}, rdata, err);
    endcase
  endtask

  `include "fv_image_order.svh"

  // Aim a write or an injection at a word a few steps ahead of the pointer just read, so some
  // land in the cycle their word is visited
  task automatic hit_visit();
    logic [31:0] rdata;
    logic        err;
    logic [11:0] pointer;
    access (1'b0, REG_SCRUB, '0, rdata, err);
    pointer = rdata[27:16];
    // The next access lands four cycles after the read sampled the pointer, when the word two
    // steps on is visited
    repeat (($urandom_range(3) == 0) ? $urandom_range(1, 4) : 2) pointer = pointer_step(pointer);
    if (pointer[11] == dut.active) begin
      inject_word(pointer[11], {3'b0, pointer[10:0]});
    end else if (pointer[11] == !dut.active) begin
      access (1'b1, {3'b0, pointer[10:0]}, $urandom, rdata, err);
    end
  endtask

  // The scrubber stops for a while and goes on
  task automatic scrub_pause();
    logic [31:0] rdata;
    logic        err;
    access (1'b1, REG_SCRUB, '0, rdata, err);
    repeat ($urandom_range(1, 20)) @(posedge clk);
    access (1'b0, REG_SCRUB, '0, rdata, err);
    access (1'b1, REG_SCRUB, 32'd1, rdata, err);
  endtask

  // An arm from an upset swap unit, in any cycle without an open request
  int unsigned stray_arms = 0;

  task automatic stray_arm();
    @(negedge clk);
    stray_arms++;
    swap_arm = 1'b1;
    swap_target = TAG_W'($urandom_range(ORBIT - 1));
    @(posedge clk);
    swap_arm <= 1'b0;
  endtask

  task automatic random_operation();
    logic        [31:0] rdata;
    logic               err;
    logic               taken;
    int unsigned        pick;
    logic               whole_orbit;
    pick = $urandom_range(99);
    if (pick < 30) begin
      access (1'b1, random_bank_word(), $urandom, rdata, err);
    end else if (pick < 40) begin
      access (1'b0, random_bank_word(), '0, rdata, err);
    end else if (pick < 52) begin
      seal();
    end else if (pick < 70) begin
      // A quarter of the arms name the crossing that entered last and wait a whole orbit
      whole_orbit = ($urandom_range(3) == 0);
      arm(whole_orbit ? xing_tag : TAG_W'($urandom_range(ORBIT)), taken);
      if (taken) begin
        unique case (whole_orbit ? 0 : $urandom_range(3))
          0: repeat ((ORBIT + 1) * CROSSING_CYCLES) @(posedge clk);
          1: cancel_at_fire();
          2: cancel();
          default: ;
        endcase
      end
    end else if (pick < 80) begin
      cancel();
    end else if (pick < 85) begin
      access (1'b1, REG_CHECK, '0, rdata, err);
    end else if (pick < 88) begin
      access ($urandom_range(1), 14'($urandom), $urandom, rdata, err);
    end else if (pick < 91) begin
      repeat ($urandom_range(1, 12)) @(posedge clk);
    end else if (pick < 94) begin
      inject_word($urandom_range(1), random_bank_word());
    end else if (pick < 95) begin
      inject_state();
    end else if (pick < 96) begin
      inject_refused();
    end else if (pick < 98) begin
      hit_visit();
    end else if (pick < 99) begin
      if ($urandom_range(1) == 0) begin
        scrub_pause();
      end else begin
        access (1'b0, 14'($urandom_range(REG_SCRUB, REG_SCRUB_LAST)), '0, rdata, err);
      end
    end else begin
      stray_arm();
    end
  endtask

  // SEQUENCE
  int unsigned passed;
  int unsigned failed;

  initial begin
    rst_n = 1'b0;
    timing = '0;
    timing.orbit_len = TAG_W'(ORBIT);
    rbus_req = '0;
    swap_arm = 1'b0;
    swap_cancel = 1'b0;
    swap_target = '0;
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned a = 0; a < BANK_WORDS; a++) begin
        mirror[b][a] = '0;
      end
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (cycle < CYCLES) begin
      random_operation();
    end
    repeat (4) @(posedge clk);

    passed = u_sva.fired_count + u_sva.cancel_ok_count + u_sva.swap_ok_count +
        u_sva.write_count + u_sva.change_count + u_sva.due_count + u_sva.read_count + crc_checks +
        u_sva.arm_ignored_count + u_sva.visit_count + u_sva.word_inject_count +
        u_sva.state_upset_count + u_sva.inject_refused_count + u_sva.event_count +
        u_sva.scrub_read_count + u_sva.scrub_write_count + u_sva.seal_count;
    failed = u_sva.failures + crc_errors;
    $display("swaps fired %0d, arms %0d (%0d refused), cancels %0d (%0d refused)",
             u_sva.fired_count, u_sva.swap_ok_count, arm_refused, u_sva.cancel_ok_count,
             cancel_refused);
    $display("bank writes %0d (%0d refused), bank changes %0d, orbit-bound swaps %0d",
             u_sva.write_count, u_sva.write_refused_count, u_sva.change_count, u_sva.due_count);
    $display("cancels that stopped a fire %0d, bank reads %0d, CRC checks %0d", cancel_in_fire,
             u_sva.read_count, crc_checks);
    $display("arms ignored by the guard %0d (%0d stray), seals %0d", u_sva.arm_ignored_count,
             stray_arms, u_sva.seal_count);
    $display("visits %0d (%0d repaired, %0d a full pass apart), injections %0d (%0d refused)",
             u_sva.visit_count, u_sva.repair_count, u_sva.full_gap_count, u_sva.word_inject_count,
             u_sva.inject_refused_count);
    $display("visits meeting an injection %0d, a write %0d, state cycles apart %0d, events %0d",
             u_sva.visit_injected_count, u_sva.visit_written_count, u_sva.state_upset_count,
             u_sva.event_count);
    $display("MODEL_SCRUB reads %0d, writes %0d", u_sva.scrub_read_count, u_sva.scrub_write_count);

    // A property that never had an event to check is a failure of the bench
    if (u_sva.fired_count == 0 || u_sva.cancel_ok_count == 0 || u_sva.write_refused_count == 0 ||
        u_sva.change_count == 0 || u_sva.due_count == 0 || u_sva.swap_ok_count == 0 ||
        cancel_in_fire == 0 || u_sva.read_count == 0 || crc_checks == 0 ||
        u_sva.arm_ignored_count == 0 || u_sva.seal_count == 0 || u_sva.visit_count == 0 ||
        u_sva.repair_count == 0 || u_sva.full_gap_count == 0 || u_sva.word_inject_count == 0 ||
        u_sva.inject_refused_count == 0 || u_sva.visit_injected_count == 0 ||
        u_sva.visit_written_count == 0 || u_sva.state_upset_count == 0 || u_sva.event_count == 0 ||
        u_sva.scrub_read_count == 0 || u_sva.scrub_write_count == 0) begin
      $error("stimulus left a property without events");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "model store properties failed");
    end
    $finish;
  end

endmodule
