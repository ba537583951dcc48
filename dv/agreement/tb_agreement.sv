// Streams the agreement candidates through the model store and four tree engines.
module tb_agreement;
  import mzg_pkg::*;

  localparam mzg_cfg_t CFG = MZG_CFG_DEFAULT;
  localparam int NUM_ENGINES = NUM_QUADS;
  localparam int NUM_BANKS = 2;
  localparam int NUM_TREES = CFG.num_trees;
  localparam int NUM_NODES = num_nodes(CFG);
  localparam int NUM_LEAVES = num_leaves(CFG);
  localparam int LEAF_W = CFG.leaf_w;
  localparam int STAGES = CFG.tree_stages;
  localparam int MAX_CANDIDATES = 100_000;
  localparam int ORBIT = ORBIT_LEN_RESET;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int BUS_TIMEOUT = 64;
  localparam int CHECK_POLLS = 5000;

  // Window word addresses
  localparam int WP_BASE = 'h3E0;
  localparam int LEAF_BASE = 'h400;
  localparam int IMAGE_WORDS = NUM_NODES + NUM_WP + NUM_LEAVES;
  localparam logic [13:0] REG_STATUS = 14'h800;
  localparam logic [13:0] REG_EXPECTED = 14'h801;
  localparam logic [13:0] REG_CHECK = 14'h802;
  localparam logic [13:0] REG_COMPUTED = 14'h803;

  // MODEL_STATUS fields
  localparam int ST_ACTIVE_VALID = 1;
  localparam int ST_SEALED = 2;
  localparam int ST_BUSY = 3;
  localparam int ST_PASSED = 4;

  // DUT
  logic                                                           clk;
  logic                                                           rst_n;
  mzg_timing_t                                                    timing;
  mzg_rbus_req_t                                                  bus_req;
  mzg_rbus_rsp_t                                                  bus_rsp;
  logic                                                           xing_enter;
  logic         [      TAG_W-1:0]                                 xing_tag;
  logic                                                           bank_sel;
  logic                                                           bank_valid;
  logic                                                           check_fail;
  logic                                                           swap_fired;
  logic                                                           scrub_event;
  logic                                                           swap_arm;
  logic                                                           swap_cancel;
  logic         [      TAG_W-1:0]                                 swap_target;
  logic                                                           swap_ready;
  logic                                                           cancel_ready;
  logic [TAG_W-1:0]                                               pending_target;
  mzg_cand_t    [NUM_ENGINES-1:0]                                 cand;
  mzg_score_t   [NUM_ENGINES-1:0]                                 score;

  logic         [  NUM_BANKS-1:0][ NUM_NODES-1:0][FEAT_IDX_W-1:0] node_feature;
  logic         [  NUM_BANKS-1:0][ NUM_NODES-1:0][  THRESH_W-1:0] node_threshold;
  logic         [  NUM_BANKS-1:0][NUM_LEAVES-1:0][    LEAF_W-1:0] leaf;
  logic         [  NUM_BANKS-1:0][    NUM_WP-1:0][   SCORE_W-1:0] wp;
  logic         [  NUM_BANKS-1:0][ NUM_TREES-1:0]                 tree_class;
  logic         [  NUM_BANKS-1:0][    NUM_WP-1:0]                 wp_select;

  mzg_model_store #(
      .CFG(CFG)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .timing_i        (timing),
      .rbus_req_i      (bus_req),
      .rbus_rsp_o      (bus_rsp),
      .xing_enter_i    (xing_enter),
      .xing_tag_i      (xing_tag),
      .bank_sel_o      (bank_sel),
      .bank_valid_o    (bank_valid),
      .node_feature_o  (node_feature),
      .node_threshold_o(node_threshold),
      .leaf_o          (leaf),
      .wp_o            (wp),
      .tree_class_o    (tree_class),
      .wp_select_o     (wp_select),
      .swap_arm_i      (swap_arm),
      .swap_cancel_i   (swap_cancel),
      .swap_target_i   (swap_target),
      .swap_ready_o    (swap_ready),
      .cancel_ready_o  (cancel_ready),
      .pending_target_o(pending_target),
      .check_fail_o    (check_fail),
      .swap_fired_o    (swap_fired),
      .scrub_event_o   (scrub_event)
  );

  for (genvar q = 0; q < NUM_ENGINES; q++) begin : g_engine
    mzg_tree_engine #(
        .CFG(CFG)
    ) u_engine (
        .clk             (clk),
        .rst_n           (rst_n),
        .timing_i        (timing),
        .cand_i          (cand[q]),
        .bank_sel_i      (bank_sel),
        .bank_valid_i    (bank_valid),
        .node_feature_i  (node_feature),
        .node_threshold_i(node_threshold),
        .leaf_i          (leaf),
        .wp_i            (wp),
        .tree_class_i    (tree_class),
        .wp_select_i     (wp_select),
        .score_o         (score[q])
    );
  end

  // CLOCK, WATCHDOG AND RESULTS
  int cycle;
  int passed;
  int failed;
  int swaps_fired;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (swap_fired) swaps_fired <= swaps_fired + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles without finishing", cycle);
    end
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // INPUT FILES
  logic [NUM_FEATURES-1:0][FEATURE_W-1:0] features[MAX_CANDIDATES];
  logic [31:0] image[IMAGE_WORDS+1];
  int count;
  int scores_file;

  function automatic int image_addr(int i);
    if (i < NUM_NODES) return i;
    if (i < NUM_NODES + NUM_WP) return WP_BASE + i - NUM_NODES;
    return LEAF_BASE + i - NUM_NODES - NUM_WP;
  endfunction

  // REGISTER BUS HOST
  task automatic step();
    @(negedge clk);
    #1;
  endtask

  task automatic bus_access(input bit write, input logic [13:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int waited;
    step();
    bus_req.valid = 1'b1;
    bus_req.write = write;
    bus_req.addr  = addr;
    bus_req.wdata = wdata;
    waited = 0;
    do begin
      step();
      waited++;
      if (waited > BUS_TIMEOUT) $fatal(1, "no bus response for address 0x%0h", addr);
    end while (!bus_rsp.ready);
    rdata = bus_rsp.rdata;
    err   = bus_rsp.err;
    step();
    bus_req.valid = 1'b0;
  endtask

  // TIMING AND TRAFFIC
  bit running;
  bit traffic_on;
  int phase;
  int crossing;
  int next_index;
  int results;
  int out_of_order;
  int bad_bank;
  int first_enter_cycle;
  int first_out_cycle;

  always @(negedge clk) begin
    // Results of this cycle
    for (int q = 0; q < NUM_ENGINES; q++) begin
      int index;
      int value[NUM_SCORES];
      if (score[q].active) begin
        if (first_out_cycle < 0) first_out_cycle = cycle;
        index = (int'(score[q].tag) * FRAME_WORDS + int'(score[q].slot)) * NUM_ENGINES + q;
        if (score[q].bank_invalid || score[q].bank != bank_sel) bad_bank++;
        if (score[q].valid) begin
          if (index >= count) begin
            out_of_order++;
          end else begin
            for (int c = 0; c < NUM_SCORES; c++) value[c] = int'($signed(score[q].score[c]));
            $fwrite(scores_file, "%0d %0d %0d %1h\n", index, value[0], value[1], score[q].wp_pass);
            results++;
          end
        end else if (index < count) begin
          out_of_order++;
        end
      end
    end

    // Inputs of this cycle
    xing_enter = 1'b0;
    timing.flush = 1'b0;
    timing.resync = 1'b0;
    if (running) begin
      timing.phase = PHASE_W'(phase);
      timing.crossing = TAG_W'(crossing);
      timing.crossing_start = (phase == 0);
      if (traffic_on && phase == 0) begin
        xing_enter = 1'b1;
        xing_tag   = TAG_W'(crossing);
        if (first_enter_cycle < 0) first_enter_cycle = cycle;
      end
      for (int q = 0; q < NUM_ENGINES; q++) begin
        cand[q] = '0;
        cand[q].active = traffic_on;
        cand[q].slot = SLOT_W'(phase);
        cand[q].tag = TAG_W'(crossing);
        if (traffic_on && next_index < count) begin
          cand[q].valid = 1'b1;
          cand[q].features = features[next_index];
          next_index++;
        end
      end
      phase++;
      if (phase == FRAME_WORDS) begin
        phase = 0;
        crossing = (crossing + 1) % ORBIT;
        if (traffic_on && next_index >= count) traffic_on = 1'b0;
      end
    end
  end

  // SEQUENCE
  initial begin
    string features_path;
    string image_path;
    string scores_path;
    logic [31:0] rdata;
    logic [31:0] status;
    bit err;
    int refused;
    int polls;

    if (!$value$plusargs("features=%s", features_path) ||
        !$value$plusargs("image=%s", image_path) || !$value$plusargs("scores=%s", scores_path)) begin
      $fatal(1, "usage: +features=FILE +image=FILE +scores=FILE [+count=N]");
    end
    if (!$value$plusargs("count=%d", count)) count = MAX_CANDIDATES;
    if (count < 1 || count > MAX_CANDIDATES) $fatal(1, "count %0d out of range", count);
    for (int i = 0; i < MAX_CANDIDATES; i++) features[i] = 'x;
    for (int i = 0; i <= IMAGE_WORDS; i++) image[i] = 'x;
    $readmemh(features_path, features, 0, count - 1);
    $readmemh(image_path, image);
    for (int i = 0; i < count; i++) begin
      if ($isunknown(features[i])) $fatal(1, "%s: candidate %0d missing", features_path, i);
    end
    for (int i = 0; i <= IMAGE_WORDS; i++) begin
      if ($isunknown(image[i])) $fatal(1, "%s: word %0d missing", image_path, i);
    end
    scores_file = $fopen(scores_path, "w");
    if (scores_file == 0) $fatal(1, "cannot write %s", scores_path);

    // Reset
    running = 1'b0;
    traffic_on = 1'b0;
    phase = 0;
    crossing = 0;
    next_index = 0;
    first_enter_cycle = -1;
    first_out_cycle = -1;
    timing = '0;
    timing.orbit_len = TAG_W'(ORBIT);
    timing.align_depth = WORD_IDX_W'(MAX_SKEW);
    bus_req = '0;
    cand = '0;
    xing_enter = 1'b0;
    xing_tag = '0;
    swap_arm = 1'b0;
    swap_cancel = 1'b0;
    swap_target = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    step();
    rst_n = 1'b1;
    timing.running = 1'b1;
    running = 1'b1;

    // Load, check and seal the shadow bank
    refused = 0;
    for (int i = 0; i < IMAGE_WORDS; i++) begin
      bus_access(1'b1, 14'(image_addr(i)), image[i], rdata, err);
      if (err) refused++;
    end
    check(refused == 0, $sformatf("%0d shadow writes refused", refused));
    bus_access(1'b1, REG_EXPECTED, image[IMAGE_WORDS], rdata, err);
    check(!err, "MODEL_EXPECTED_CRC write refused");
    bus_access(1'b1, REG_CHECK, 32'b0, rdata, err);
    check(!err, "MODEL_CHECK write refused");
    polls = 0;
    do begin
      bus_access(1'b0, REG_STATUS, 32'b0, status, err);
      polls++;
      if (polls > CHECK_POLLS) $fatal(1, "seal check never finished");
    end while (status[ST_BUSY]);
    bus_access(1'b0, REG_COMPUTED, 32'b0, rdata, err);
    check(rdata == image[IMAGE_WORDS], $sformatf(
          "computed CRC 0x%08h, image CRC 0x%08h", rdata, image[IMAGE_WORDS]));
    check(status[ST_SEALED] && status[ST_PASSED], $sformatf("status 0x%08h after check", status));

    // Swap in at crossing 0, which the traffic starts with. The swap register belongs to the
    // register file, so its one-cycle arm is driven here directly.
    check(swap_ready, "store not ready for a swap after its seal");
    step();
    swap_target = '0;
    swap_arm = 1'b1;
    step();
    swap_arm = 1'b0;
    step();
    check(!swap_ready && cancel_ready, $sformatf(
          "after the arm: swap ready %0b, cancel ready %0b", swap_ready, cancel_ready));
    do step(); while (crossing == 0);
    do step(); while (!(phase == 0 && crossing == 0));
    traffic_on = 1'b1;

    // Stream and drain
    wait (next_index >= count && !traffic_on);
    repeat (STAGES + 2 * FRAME_WORDS) step();
    bus_access(1'b0, REG_STATUS, 32'b0, status, err);
    check(status[ST_ACTIVE_VALID], $sformatf("status 0x%08h after the run", status));
    check(swaps_fired == 1, $sformatf("%0d swaps fired, expected 1", swaps_fired));
    check(results == count, $sformatf("%0d results for %0d candidates", results, count));
    check(out_of_order == 0, $sformatf("%0d results with an unexpected index or valid bit",
                                       out_of_order));
    check(bad_bank == 0, $sformatf("%0d results from an invalid or other bank", bad_bank));
    check(first_out_cycle - first_enter_cycle == STAGES, $sformatf(
          "first result %0d cycles after entry, expected %0d",
          first_out_cycle - first_enter_cycle, STAGES));
    $fclose(scores_file);
    $display("%0d candidates in %0d cycles", count, cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "agreement harness failed");
    $finish;
  end

endmodule
