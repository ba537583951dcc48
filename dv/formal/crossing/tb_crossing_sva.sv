// Crossings with swaps, cancels and flushes through the model store, tree engines and sorter.
module tb_crossing_sva
  import mzg_pkg::*;
#(
    parameter int unsigned CYCLES = 50000,
    parameter int unsigned ORBIT  = 7
);

  localparam mzg_cfg_t CFG = MZG_CFG_DEFAULT;
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned NUM_TREES = CFG.num_trees;
  localparam int unsigned NUM_NODES = num_nodes(CFG);
  localparam int unsigned NUM_LEAVES = num_leaves(CFG);
  localparam int unsigned LEAF_W = CFG.leaf_w;
  localparam int unsigned SLOTS = CFG.seeds_per_quad;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES * 4;
  localparam logic [13:0] REG_STATUS = 14'h800;
  localparam logic [13:0] REG_EXPECTED = 14'h801;
  localparam logic [13:0] REG_CHECK = 14'h802;
  localparam logic [13:0] REG_COMPUTED = 14'h803;
  localparam logic [13:0] REG_SWAP = 14'h804;
  localparam logic [13:0] REG_CANCEL = 14'h805;
  localparam int unsigned STATUS_BUSY = 3;

  logic                                                 clk;
  logic                                                 rst_n;
  mzg_timing_t                                          timing;
  mzg_rbus_req_t                                        rbus_req;
  mzg_rbus_rsp_t                                        rbus_rsp;
  mzg_cand_t                                            cand          [NUM_QUADS];
  logic                                                 crossing_enter;
  logic                                                 bank_sel;
  logic                                                 bank_valid;
  logic [NUM_BANKS-1:0][ NUM_NODES-1:0][FEAT_IDX_W-1:0] node_feature;
  logic [NUM_BANKS-1:0][ NUM_NODES-1:0][  THRESH_W-1:0] node_threshold;
  logic [NUM_BANKS-1:0][NUM_LEAVES-1:0][    LEAF_W-1:0] leaf_value;
  logic [NUM_BANKS-1:0][    NUM_WP-1:0][   SCORE_W-1:0] working_point;
  logic                                                 seal_fail;
  logic                                                 swap_fired;
  mzg_score_t                                           score         [NUM_QUADS];
  logic [                       1:0]                    wp_sel;
  mzg_sorted_t                                          sorted;

  assign crossing_enter = cand[0].active && (cand[0].slot == '0);

  mzg_model_store #(
      .CFG(CFG)
  ) u_model_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .timing_i        (timing),
      .rbus_req_i      (rbus_req),
      .rbus_rsp_o      (rbus_rsp),
      .xing_enter_i    (crossing_enter),
      .xing_tag_i      (cand[0].tag),
      .bank_sel_o      (bank_sel),
      .bank_valid_o    (bank_valid),
      .node_feature_o  (node_feature),
      .node_threshold_o(node_threshold),
      .leaf_o          (leaf_value),
      .wp_o            (working_point),
      .check_fail_o    (seal_fail),
      .swap_fired_o    (swap_fired)
  );

  for (genvar engine = 0; engine < NUM_QUADS; engine++) begin : g_engine
    mzg_tree_engine #(
        .CFG(CFG)
    ) u_tree_engine (
        .clk             (clk),
        .rst_n           (rst_n),
        .timing_i        (timing),
        .cand_i          (cand[engine]),
        .bank_sel_i      (bank_sel),
        .bank_valid_i    (bank_valid),
        .node_feature_i  (node_feature),
        .node_threshold_i(node_threshold),
        .leaf_i          (leaf_value),
        .wp_i            (working_point),
        .score_o         (score[engine])
    );
  end

  mzg_sorter #(
      .CFG(CFG)
  ) u_sorter (
      .clk     (clk),
      .rst_n   (rst_n),
      .timing_i(timing),
      .score_i (score),
      .wp_sel_i(wp_sel),
      .sorted_o(sorted)
  );

  // CHECKER
  logic [NUM_TREES-1:0] node_bank[NUM_QUADS];
  logic [NUM_TREES-1:0] leaf_bank[NUM_QUADS];

  for (genvar engine = 0; engine < NUM_QUADS; engine++) begin : g_bank
    assign node_bank[engine] = g_engine[engine].u_tree_engine.node_bank_q;
    assign leaf_bank[engine] = g_engine[engine].u_tree_engine.leaf_bank_q;
  end

  mzg_crossing_sva #(
      .CFG(CFG)
  ) u_sva (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush_i     (timing.flush),
      .bank_sel_i  (bank_sel),
      .bank_valid_i(bank_valid),
      .node_feature_i(node_feature),
      .node_threshold_i(node_threshold),
      .leaf_i(leaf_value),
      .wp_i(working_point),
      .cand_i      (cand),
      .node_bank_i (node_bank),
      .leaf_bank_i (leaf_bank),
      .score_i     (score),
      .sorted_i    (sorted)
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

  // TIMING
  // Counters as the control block keeps them. Now and then a flush re-times with a new
  // ALIGN_DEPTH, and it comes with phase 0 of the new crossing 0.
  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(FRAME_WORDS - 1);

  int unsigned flushes = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing.flush          <= 1'b0;
      timing.phase          <= '0;
      timing.crossing       <= '0;
      timing.crossing_start <= 1'b1;
      timing.align_depth    <= WORD_IDX_W'(MAX_SKEW);
    end else if ($urandom_range(599) == 0) begin
      flushes++;
      timing.flush          <= 1'b1;
      timing.phase          <= '0;
      timing.crossing       <= '0;
      timing.crossing_start <= 1'b1;
      timing.align_depth    <= WORD_IDX_W'($urandom_range(15));
    end else begin
      timing.flush          <= 1'b0;
      timing.phase          <= (timing.phase == PHASE_LAST) ? '0 : timing.phase + 1'b1;
      timing.crossing_start <= timing.phase == PHASE_LAST;
      if (timing.phase == PHASE_LAST) begin
        timing.crossing <= (32'(timing.crossing) + 1 == ORBIT) ? '0 : timing.crossing + 1'b1;
      end
    end
  end

  // CROSSINGS
  // Slot n of crossing N enters the engines in cycle P(N) + ALIGN_DEPTH + ENTRY_OFFSET + n, as
  // behind the feature stage of the full block, so the sorter sees it ARRIVAL_OFFSET cycles
  // after P(N) + ALIGN_DEPTH. A flush drops every crossing not yet entered.
  localparam int unsigned ARRIVAL_OFFSET = FRAME_WORDS - 1 + cluster_event_delay(CFG)
      + CFG.feature_stages + CFG.tree_stages;
  localparam int unsigned ENTRY_OFFSET = ARRIVAL_OFFSET - CFG.tree_stages;
  localparam int unsigned PLAN_LEN = MAX_SKEW + ENTRY_OFFSET + SLOTS;

  typedef struct packed {
    logic              active;
    logic [SLOT_W-1:0] slot;
    logic [ TAG_W-1:0] tag;
  } plan_t;

  plan_t       plan[PLAN_LEN];  // entry k is due k + 1 cycles from now
  int unsigned depth;

  assign depth = (32'(timing.align_depth) > MAX_SKEW) ? MAX_SKEW : 32'(timing.align_depth);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < PLAN_LEN; k++) begin
        plan[k] = '0;
      end
      for (int q = 0; q < NUM_QUADS; q++) begin
        cand[q] <= '0;
      end
      wp_sel <= '0;
    end else begin
      if (timing.flush) begin
        for (int k = 0; k < PLAN_LEN; k++) begin
          plan[k] = '0;
        end
      end
      if (timing.crossing_start) begin
        for (int n = 0; n < SLOTS; n++) begin
          plan[depth+ENTRY_OFFSET+n-1] = '{active: 1'b1, slot: SLOT_W'(n), tag: timing.crossing};
        end
      end

      for (int q = 0; q < NUM_QUADS; q++) begin
        cand[q] <= '0;
        cand[q].eta <= ETA_W'($urandom);
        cand[q].phi <= PHI_W'($urandom);
        for (int f = 0; f < NUM_FEATURES; f++) begin
          cand[q].features[f] <= FEATURE_W'($urandom);
        end
        if (plan[0].active) begin
          cand[q].valid  <= $urandom_range(3) != 0;
          cand[q].active <= 1'b1;
          cand[q].slot   <= plan[0].slot;
          cand[q].tag    <= plan[0].tag;
        end
      end

      for (int k = 0; k < PLAN_LEN - 1; k++) begin
        plan[k] = plan[k+1];
      end
      plan[PLAN_LEN-1] = '0;
      wp_sel <= 2'($urandom);
    end
  end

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
    rbus_req.valid <= 1'b0;
    @(posedge clk);
  endtask

  function automatic logic [13:0] random_bank_word();
    unique case ($urandom_range(2))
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

  // Check once to learn the image CRC, then check against it so that the shadow is sealed
  task automatic seal();
    logic [31:0] rdata;
    logic        err;
    access (1'b1, REG_CHECK, '0, rdata, err);
    wait_check_done();
    access (1'b0, REG_COMPUTED, '0, rdata, err);
    access (1'b1, REG_EXPECTED, rdata, rdata, err);
    access (1'b1, REG_CHECK, '0, rdata, err);
    wait_check_done();
  endtask

  // Random contents in every word of the shadow, so that the two banks give different scores
  task automatic fill_shadow();
    logic [31:0] rdata;
    logic        err;
    for (int n = 0; n < NUM_NODES; n++) begin
      access (1'b1, 14'(n), $urandom, rdata, err);
    end
    for (int k = 0; k < NUM_WP; k++) begin
      access (1'b1, 14'('h3E0 + k), $urandom, rdata, err);
    end
    for (int l = 0; l < NUM_LEAVES; l++) begin
      access (1'b1, 14'('h400 + l), $urandom, rdata, err);
    end
  endtask

  task automatic swap_and_wait();
    logic [31:0] rdata;
    logic        err;
    access (1'b1, REG_SWAP, 32'($urandom_range(ORBIT - 1)), rdata, err);
    if (err) begin
      $fatal(1, "swap of a sealed shadow refused");
    end
    @(posedge clk iff swap_fired);
  endtask

  task automatic random_operation();
    logic        [31:0] rdata;
    logic               err;
    int unsigned        pick;
    pick = $urandom_range(99);
    if (pick < 25) begin
      access (1'b1, random_bank_word(), $urandom, rdata, err);
    end else if (pick < 45) begin
      seal();
    end else if (pick < 80) begin
      access (1'b1, REG_SWAP, 32'($urandom_range(ORBIT - 1)), rdata, err);
      if (!err) begin
        repeat ($urandom_range(1, (ORBIT + 1) * FRAME_WORDS)) @(posedge clk);
      end
    end else if (pick < 90) begin
      access (1'b1, REG_CANCEL, $urandom, rdata, err);
    end else begin
      repeat ($urandom_range(1, 40)) @(posedge clk);
    end
  endtask

  // SEQUENCE
  int unsigned passed;
  int unsigned failed;

  initial begin
    rst_n = 1'b0;
    timing = '0;
    timing.running = 1'b1;
    timing.orbit_len = TAG_W'(ORBIT);
    rbus_req = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    fill_shadow();
    seal();
    swap_and_wait();
    fill_shadow();
    while (cycle < CYCLES) begin
      random_operation();
    end
    repeat (40) @(posedge clk);

    passed = u_sva.candidates + u_sva.lists;
    failed = u_sva.failures;
    $display("candidates %0d, lists %0d (%0d of bank 1, %0d of an invalid bank), flushes %0d",
             u_sva.candidates, u_sva.lists, u_sva.lists_bank1, u_sva.lists_invalid, flushes);
    if (u_sva.lists_bank1 == 0 || u_sva.lists_invalid == 0 || u_sva.lists == u_sva.lists_bank1 ||
        flushes == 0) begin
      $error("stimulus left a property without events");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "crossing properties failed");
    end
    $finish;
  end

endmodule
