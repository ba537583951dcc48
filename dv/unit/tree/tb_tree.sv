// Self-checking bench for the model store with four tree engines.
module tb_tree;
  import mzg_pkg::*;
  import mzg_unit_random_pkg::*;

  localparam mzg_cfg_t CFG = MZG_CFG_DEFAULT;
  localparam int NUM_ENGINES = NUM_QUADS;
  localparam int NUM_BANKS = 2;
  localparam int NUM_TREES = CFG.num_trees;
  localparam int TREE_NODES = (1 << CFG.tree_depth) - 1;
  localparam int TREE_LEAVES = 1 << CFG.tree_depth;
  localparam int NUM_NODES = num_nodes(CFG);
  localparam int NUM_LEAVES = num_leaves(CFG);
  localparam int LEAF_W = CFG.leaf_w;
  localparam int STAGES = CFG.tree_stages;
  localparam int DRAIN = drain_cycles(CFG);
  localparam int ORBIT = 8;
  localparam int WATCHDOG_CYCLES = 300000;
  localparam int BUS_TIMEOUT = 64;
  localparam int CHECK_TIMEOUT = 5000;

  // Window word addresses
  localparam int WP_BASE = 'h3E0;
  localparam int LEAF_BASE = 'h400;
  localparam int BANK_WORDS = 2048;
  localparam int IMAGE_WORDS = NUM_NODES + NUM_WP + NUM_LEAVES;
  localparam logic [13:0] REG_STATUS = 14'h800;
  localparam logic [13:0] REG_EXPECTED = 14'h801;
  localparam logic [13:0] REG_CHECK = 14'h802;
  localparam logic [13:0] REG_COMPUTED = 14'h803;
  localparam logic [13:0] REG_SWAP = 14'h804;
  localparam logic [13:0] REG_CANCEL = 14'h805;

  // MODEL_STATUS fields
  localparam int ST_ACTIVE = 0;
  localparam int ST_ACTIVE_VALID = 1;
  localparam int ST_SEALED = 2;
  localparam int ST_BUSY = 3;
  localparam int ST_PASSED = 4;
  localparam int ST_FAILED = 5;
  localparam int ST_PENDING = 6;
  localparam int ST_LOCKED = 7;

  localparam logic [31:0] ZERO_IMAGE_CRC = 32'h26AA_27F3;

  // The bench addresses its store in store words, which sit at 0x1000 in the model window
  localparam int WINDOW_BASE = 'h1000;

  // DUT
  logic                                                            clk = 1'b0;
  logic                                                            rst_n;
  mzg_timing_t                                                     timing;
  mzg_rbus_req_t                                                   bus_req;
  mzg_rbus_rsp_t                                                   bus_rsp;
  logic                                                            xing_enter;
  logic          [      TAG_W-1:0]                                 xing_tag;
  logic                                                            bank_sel;
  logic                                                            bank_valid;
  logic                                                            engine_bank_sel;
  logic                                                            engine_bank_valid;
  logic                                                            noise_bank_sel;
  logic                                                            noise_bank_valid;
  logic                                                            check_fail;
  logic                                                            swap_fired;
  logic                                                            scrub_event;
  mzg_cand_t     [NUM_ENGINES-1:0]                                 cand;
  mzg_score_t    [NUM_ENGINES-1:0]                                 score;

  logic          [  NUM_BANKS-1:0][ NUM_NODES-1:0][FEAT_IDX_W-1:0] node_feature;
  logic          [  NUM_BANKS-1:0][ NUM_NODES-1:0][  THRESH_W-1:0] node_threshold;
  logic          [  NUM_BANKS-1:0][NUM_LEAVES-1:0][    LEAF_W-1:0] leaf;
  logic          [  NUM_BANKS-1:0][    NUM_WP-1:0][   SCORE_W-1:0] wp;
  logic          [  NUM_BANKS-1:0][ NUM_TREES-1:0]                 tree_class;
  logic          [  NUM_BANKS-1:0][    NUM_WP-1:0]                 wp_select;

  // Model window with the swap unit in front of the store
  mzg_rbus_req_t                     store_req   [NUM_ENSEMBLES];
  mzg_rbus_rsp_t                     store_rsp   [NUM_ENSEMBLES];
  logic          [NUM_ENSEMBLES-1:0] swap_ready;
  logic          [NUM_ENSEMBLES-1:0] cancel_ready;
  logic          [        TAG_W-1:0] pending_target[NUM_ENSEMBLES];
  mzg_rbus_rsp_t                     swap_rsp;
  logic          [NUM_ENSEMBLES-1:0] swap_arm;
  logic          [NUM_ENSEMBLES-1:0] swap_cancel;
  logic          [        TAG_W-1:0] swap_target;

  mzg_model_swap #(
      .CFG(CFG)
  ) u_swap (
      .clk           (clk),
      .rst_n         (rst_n),
      .timing_i      (timing),
      .rbus_req_i      (bus_req),
      .rbus_rsp_o      (swap_rsp),
      .store_req_o     (store_req),
      .store_rsp_i     (store_rsp),
      .xing_enter_i    (xing_enter),
      .xing_tag_i      (xing_tag),
      .swap_ready_i    (swap_ready),
      .cancel_ready_i  (cancel_ready),
      .pending_target_i(pending_target),
      .swap_arm_o      (swap_arm),
      .swap_cancel_o   (swap_cancel),
      .swap_target_o   (swap_target)
  );

  // The window's answer as the register file merges it
  always_comb begin
    bus_rsp = swap_rsp;
    if (store_rsp[0].ready) begin
      bus_rsp = store_rsp[0];
    end
  end

  mzg_model_store #(
      .CFG(CFG)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .timing_i        (timing),
      .rbus_req_i      (store_req[0]),
      .rbus_rsp_o      (store_rsp[0]),
      .xing_enter_i    (xing_enter),
      .xing_tag_i      (xing_tag),
      .swap_arm_i      (swap_arm[0]),
      .swap_cancel_i   (swap_cancel[0]),
      .swap_target_i   (swap_target),
      .swap_ready_o    (swap_ready[0]),
      .cancel_ready_o  (cancel_ready[0]),
      .pending_target_o(pending_target[0]),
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

  // Only ensemble 0 has a store here. Ensemble 1's range is never addressed, and a swap or
  // cancel that names it is refused because it is never ready.
  assign store_rsp[1]    = '0;
  assign swap_ready[1]   = 1'b0;
  assign cancel_ready[1] = 1'b0;
  assign pending_target[1] = '0;

  for (genvar q = 0; q < NUM_ENGINES; q++) begin : g_engine
    mzg_tree_engine #(
        .CFG(CFG)
    ) u_engine (
        .clk             (clk),
        .rst_n           (rst_n),
        .timing_i        (timing),
        .cand_i          (cand[q]),
        .bank_sel_i      (engine_bank_sel),
        .bank_valid_i    (engine_bank_valid),
        .node_feature_i  (node_feature),
        .node_threshold_i(node_threshold),
        .leaf_i          (leaf),
        .wp_i            (wp),
        .tree_class_i    (tree_class),
        .wp_select_i     (wp_select),
        .score_o         (score[q])
    );
  end

  // The engines read the store's bank only in the cycle after slot 0 enters, so other cycles
  // carry noise
  logic xing_enter_q;

  always_ff @(posedge clk) begin
    xing_enter_q <= xing_enter;
  end

  assign engine_bank_sel   = xing_enter_q ? bank_sel : noise_bank_sel;
  assign engine_bank_valid = xing_enter_q ? bank_valid : noise_bank_valid;

  // CLOCK AND CYCLE COUNT
  int cycle;

  // The clock starts at 0 without an edge, so no process sees a falling edge at time 0
  initial forever #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles without finishing", cycle);
    end
  end

  // RESULTS
  // A run that has failed this often stops, because printing every failure of a broken
  // engine to the end of the run takes longer than the run itself.
  localparam int FAIL_LIMIT = 50;

  int passed;
  int failed;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL at cycle %0d: %s", cycle, what);
      if (failed >= FAIL_LIMIT) begin
        $fatal(1, "%0d checks failed by cycle %0d, run stopped", failed, cycle);
      end
    end
  endtask

  // REFERENCE BANKS
  // Each word is the zero-extended register value the host wrote.
  int unsigned image[NUM_BANKS][BANK_WORDS];
  int ref_active;
  bit ref_active_valid;
  bit ref_pending;
  int ref_target;
  int ref_accept_cycle;
  bit ref_cancelled;
  int ref_cancel_cycle;
  int fires_expected;
  int fire_cycle_q[$];
  int fires_seen;
  int last_fire_cycle;
  int check_fails_seen;

  // STIMULUS GENERATORS
  // The traffic driver and the test thread draw from generators of the bench, each seeded from
  // +SEED, so a seed gives the same traffic and read-backs in every simulator and build.
  int             seed;
  stimulus_random traffic_rng;
  stimulus_random test_rng;

  // Model contents and load orders come from a fixed generator of their own, not from the seed
  function automatic int unsigned next_random(inout int unsigned state);
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  // Root node words keep their class bit and working-point words their score select
  function automatic int unsigned stored(int a, int unsigned value);
    if (a < NUM_NODES) return value & ((a % TREE_NODES == 0) ? 32'h001F_FFFF : 32'h000F_FFFF);
    if (a < LEAF_BASE) return value & 32'h0003_FFFF;
    return value & 32'h0000_0FFF;
  endfunction

  function automatic int image_addr(int i);
    if (i < NUM_NODES) return i;
    if (i < NUM_NODES + NUM_WP) return WP_BASE + i - NUM_NODES;
    return LEAF_BASE + i - NUM_NODES - NUM_WP;
  endfunction

  // zlib CRC-32, a byte at a time, bytes of a word low first. The table is filled at the start
  // of the test, so the seal checks that call the reference hold no unrolled bit loops.
  logic [31:0] crc_table[256];

  function automatic logic [31:0] crc_table_entry(int index);
    logic [31:0] crc;
    crc = 32'(index);
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return crc;
  endfunction

  function automatic logic [31:0] ref_crc32(int b);
    logic [31:0] crc;
    logic [31:0] word;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < IMAGE_WORDS; i++) begin
      word = image[b][image_addr(i)];
      for (int byte_index = 0; byte_index < 4; byte_index++) begin
        crc = crc_table[8'(crc ^ (word >> (8 * byte_index)))] ^ (crc >> 8);
      end
    end
    return ~crc;
  endfunction

  // LOOP COUNTS
  // The reference walk and the model builders take their tree, level, node and leaf counts
  // from variables, because Verilator unrolls a loop of constant count, which would put every
  // tree and level of the walk into the traffic driver and every leaf into the test sequence.
  // The driver's engine loops keep a variable count as well, so the driver holds one copy of
  // its loop body. The test sets the counts at time 0.
  int tree_count;
  int level_count;
  int tree_node_count;
  int tree_leaf_count;
  int engine_count;

  // Ensemble evaluated by walking each tree from its root. Score 0 sums the trees of class 0
  // and score 1 those of class 1, and each working point compares the score it selects.
  function automatic void ref_eval(input int b, input logic [NUM_FEATURES-1:0][FEATURE_W-1:0] f,
                                   output int score_value[NUM_SCORES],
                                   output logic [NUM_WP-1:0] pass);
    int node;
    int leaf_index;
    int unsigned word;
    int threshold;
    int feature_index;
    int leaf_value;
    int wp_value;
    int tree_class_bit;
    int select_bit;
    bit decision;
    score_value[0] = 0;
    score_value[1] = 0;
    for (int t = 0; t < tree_count; t++) begin
      node = 0;
      leaf_index = 0;
      for (int d = 0; d < level_count; d++) begin
        word = image[b][t*TREE_NODES+node];
        threshold = int'(word & 32'hFFFF);
        feature_index = int'((word >> 16) & 32'hF);
        decision = int'(f[feature_index]) > threshold;
        leaf_index = 2 * leaf_index + int'(decision);
        node = decision ? 2 * node + 2 : 2 * node + 1;
      end
      leaf_value = int'(image[b][LEAF_BASE+t*TREE_LEAVES+leaf_index]);
      if (leaf_value >= 2048) leaf_value -= 4096;
      tree_class_bit = int'((image[b][t*TREE_NODES] >> 20) & 1);
      score_value[tree_class_bit] += leaf_value;
    end
    for (int k = 0; k < NUM_WP; k++) begin
      wp_value = int'(image[b][WP_BASE+k] & 32'h1FFFF);
      if (wp_value >= 65536) wp_value -= 131072;
      select_bit = int'((image[b][WP_BASE+k] >> 17) & 1);
      pass[k] = score_value[select_bit] >= wp_value;
    end
  endfunction

  // REGISTER BUS HOST
  int bus_addr;  // store word of the open request
  // The bench thread acts just after the falling edge, once the traffic driver has run.
  task automatic step();
    @(negedge clk);
    #1;
  endtask

  // One process drives the bus, and the test hands it each access, or the start and the finish
  // of one. The compiled bench holds a copy of a task at every call, and a handshake copied into
  // each of about a hundred accesses would be most of the bench's own code. The hand-over takes
  // no simulation time.
  typedef enum int {
    HOST_IDLE,
    HOST_ACCESS,
    HOST_START,
    HOST_FINISH
  } host_step_t;

  host_step_t        host_step;
  bit                host_write;
  int                host_addr;
  logic       [31:0] host_wdata;
  int                host_at_cycle;
  int                host_accept_cycle;
  logic       [31:0] host_rdata;
  bit                host_err;

  // Drives a request and notes the cycle in which the store takes it
  task automatic host_start();
    // The swap unit registers the request, so the store or the swap unit takes it one cycle
    // after it appears, and a planned access starts one cycle ahead of its accept
    if (host_at_cycle < 0) begin
      step();
    end else begin
      do step(); while (cycle < host_at_cycle - 1);
      if (cycle != host_at_cycle - 1) begin
        $fatal(1, "bus access planned for cycle %0d missed", host_at_cycle);
      end
    end
    bus_req.valid = 1'b1;
    bus_req.write = host_write;
    bus_req.addr = 14'(WINDOW_BASE | host_addr);
    bus_req.wdata = host_wdata;
    bus_addr = host_addr;
    host_accept_cycle = cycle + 1;
  endtask

  // Waits for ready, then holds valid through the ready cycle
  task automatic host_finish();
    int waited;
    waited = 0;
    do begin
      step();
      waited++;
      if (waited > BUS_TIMEOUT) $fatal(1, "no bus response for address 0x%0h", bus_req.addr);
    end while (!bus_rsp.ready);
    host_rdata = bus_rsp.rdata;
    host_err = bus_rsp.err;
    step();
    bus_req.valid = 1'b0;
  endtask

  task automatic host_request(input host_step_t request, input bit write, input int addr,
                              input logic [31:0] wdata, input int at_cycle);
    host_write = write;
    host_addr = addr;
    host_wdata = wdata;
    host_at_cycle = at_cycle;
    host_step = request;
    wait (host_step == HOST_IDLE);
  endtask

  task automatic bus_start(input bit write, input int addr, input logic [31:0] wdata,
                           input int at_cycle, output int accept_cycle);
    host_request(HOST_START, write, addr, wdata, at_cycle);
    accept_cycle = host_accept_cycle;
  endtask

  task automatic bus_finish(output logic [31:0] rdata, output bit err);
    host_step = HOST_FINISH;
    wait (host_step == HOST_IDLE);
    rdata = host_rdata;
    err   = host_err;
  endtask

  task automatic bus_access(input bit write, input int addr, input logic [31:0] wdata,
                            input int at_cycle, output logic [31:0] rdata, output bit err);
    host_request(HOST_ACCESS, write, addr, wdata, at_cycle);
    rdata = host_rdata;
    err   = host_err;
  endtask

  task automatic bus_write(input int addr, input logic [31:0] wdata, input bit expect_err,
                           input string what, input int at_cycle = -1);
    logic [31:0] rdata;
    bit err;
    bus_access(1'b1, addr, wdata, at_cycle, rdata, err);
    check(err == expect_err, $sformatf(
          "%s: write 0x%03h err %0d, expected %0d", what, addr, err, expect_err));
  endtask

  task automatic bus_read(input int addr, output logic [31:0] rdata, input bit expect_err,
                          input string what);
    bit err;
    bus_access(1'b0, addr, 32'b0, -1, rdata, err);
    check(err == expect_err, $sformatf(
          "%s: read 0x%03h err %0d, expected %0d", what, addr, err, expect_err));
  endtask

  task automatic read_status(output logic [31:0] status);
    bus_read(REG_STATUS, status, 1'b0, "MODEL_STATUS");
  endtask

  // Shadow write that the store is expected to take, mirrored in the reference bank
  task automatic shadow_write(input int a, input logic [31:0] value, input string what);
    bus_write(a, value, 1'b0, what);
    image[1-ref_active][a] = stored(a, value);
  endtask

  task automatic load_shadow(input int unsigned model[BANK_WORDS], input int seed);
    int order[IMAGE_WORDS];
    int swap_with;
    int tmp;
    int unsigned rng;
    rng = 32'(seed) * 32'h9E37_79B9 + 1;
    for (int i = 0; i < IMAGE_WORDS; i++) order[i] = image_addr(i);
    for (int i = IMAGE_WORDS - 1; i > 0; i--) begin
      swap_with = int'(next_random(rng) % (i + 1));
      tmp = order[i];
      order[i] = order[swap_with];
      order[swap_with] = tmp;
    end
    // Unused upper bits are set to show that only the register fields are kept
    for (int i = 0; i < IMAGE_WORDS; i++) begin
      shadow_write(order[i], model[order[i]] | 32'hF000_0000, "shadow load");
    end
  endtask

  task automatic read_back(input int count, input string what);
    logic [31:0] rdata;
    int a;
    int mismatches;
    mismatches = 0;
    for (int i = 0; i < count; i++) begin
      a = image_addr(test_rng.next() % IMAGE_WORDS);
      bus_read(a, rdata, 1'b0, what);
      if (rdata != image[1-ref_active][a]) begin
        mismatches++;
        $display("read-back 0x%03h: 0x%08h, expected 0x%08h", a, rdata, image[1-ref_active][a]);
      end
    end
    check(mismatches == 0, $sformatf("%s: %0d read-back mismatches", what, mismatches));
  endtask

  task automatic wait_check_done(output logic [31:0] status);
    int polls;
    polls = 0;
    do begin
      read_status(status);
      polls++;
      if (polls > CHECK_TIMEOUT) $fatal(1, "seal check never finished");
    end while (status[ST_BUSY]);
  endtask

  task automatic seal(input bit expect_pass, input string what);
    logic [31:0] expected;
    logic [31:0] status;
    logic [31:0] computed;
    int fails_before;
    expected = ref_crc32(1 - ref_active);
    fails_before = check_fails_seen;
    bus_write(REG_EXPECTED, expect_pass ? expected : expected ^ 32'h0000_0100, 1'b0, what);
    bus_write(REG_CHECK, 32'b0, 1'b0, what);
    wait_check_done(status);
    bus_read(REG_COMPUTED, computed, 1'b0, what);
    check(computed == expected, $sformatf(
          "%s: computed CRC 0x%08h, reference 0x%08h", what, computed, expected));
    check(
        status[ST_SEALED] == expect_pass && status[ST_PASSED] == expect_pass &&
          status[ST_FAILED] == !expect_pass,
        $sformatf("%s: status 0x%08h after check", what, status));
    repeat (2) step();
    check(check_fails_seen == fails_before + (expect_pass ? 0 : 1), $sformatf(
          "%s: %0d check-fail pulses", what, check_fails_seen - fails_before));
  endtask

  // Swap request mirrored in the reference, effective from the cycle after it is taken
  task automatic request_swap(input int target, input bit expect_ok, input string what,
                              input int at_cycle = -1);
    int accept_cycle;
    logic [31:0] rdata;
    bit err;
    bus_start(1'b1, REG_SWAP, 32'(target), at_cycle, accept_cycle);
    if (expect_ok) begin
      ref_pending = 1'b1;
      ref_target = target;
      ref_accept_cycle = accept_cycle;
      ref_cancelled = 1'b0;
    end
    bus_finish(rdata, err);
    check(err == !expect_ok, $sformatf("%s: swap to %0d err %0d", what, target, err));
  endtask

  task automatic request_cancel(input bit expect_ok, input string what, input int at_cycle = -1);
    int accept_cycle;
    logic [31:0] rdata;
    bit err;
    bus_start(1'b1, REG_CANCEL, 32'b0, at_cycle, accept_cycle);
    if (expect_ok) begin
      ref_cancelled = 1'b1;
      ref_cancel_cycle = accept_cycle;
    end
    bus_finish(rdata, err);
    check(err == !expect_ok, $sformatf("%s: cancel err %0d", what, err));
  endtask

  // TRAFFIC AND TIMING
  bit running;
  bit traffic_on;
  bit flush_request;
  int phase;
  int crossing;
  int crossing_bank;
  bit crossing_bank_valid;
  bit bias_features;
  logic [NUM_FEATURES-1:0][FEATURE_W-1:0] directed_q[NUM_ENGINES][$];

  typedef struct {
    int due;
    bit active;
    bit valid;
    int slot;
    int tag;
    int eta;
    int phi;
    int et3;
    bit quality;
    int score_value[NUM_SCORES];
    logic [NUM_WP-1:0] wp_pass;
    int bank;
    bit bank_invalid;
  } expect_t;

  expect_t expect_q[NUM_ENGINES][$];

  // Hand-computed results of the directed candidates, checked beside the reference
  typedef struct {
    int due;
    int score_value[NUM_SCORES];
    logic [NUM_WP-1:0] wp_pass;
  } hand_t;

  hand_t hand_q[$];
  int hand_checked;

  function automatic logic [NUM_FEATURES-1:0][FEATURE_W-1:0] random_features(int b);
    logic [NUM_FEATURES-1:0][FEATURE_W-1:0] f;
    int node;
    int unsigned word;
    for (int i = 0; i < NUM_FEATURES; i++) begin
      f[i] = FEATURE_W'(traffic_rng.next());
    end
    if (bias_features) begin
      for (int i = 0; i < 6; i++) begin
        node = traffic_rng.next() % NUM_NODES;
        word = image[b][node];
        f[(word>>16)&15] = FEATURE_W'(int'(word & 32'hFFFF) + int'(traffic_rng.next() % 3) - 1);
      end
    end
    return f;
  endfunction

  function automatic int score_of(mzg_score_t result, int c);
    return int'($signed(result.score[c]));
  endfunction

  int latency_probe_tag;
  int latency_in_cycle;
  int latency_out_cycle;

  always @(negedge clk) begin
    // Outputs first, against the expectations due in this cycle
    for (int q = 0; q < engine_count; q++) begin
      expect_t e;
      bit have;
      int got0;
      int got1;
      have = 1'b0;
      got0 = score_of(score[q], 0);
      got1 = score_of(score[q], 1);
      if (expect_q[q].size() > 0 && expect_q[q][0].due == cycle) begin
        e = expect_q[q].pop_front();
        have = 1'b1;
      end
      if (!have || !e.active) begin
        if (score[q].active || score[q].valid) begin
          check(1'b0, $sformatf("engine %0d active with nothing expected", q));
        end
      end else begin
        check(
            score[q].active && score[q].valid == e.valid && 32'(score[q].slot) == e.slot &&
              32'(score[q].tag) == e.tag && 32'(score[q].eta) == e.eta &&
              32'(score[q].phi) == e.phi && 32'(score[q].et3) == e.et3 &&
              score[q].quality == e.quality && 32'(score[q].bank) == e.bank &&
              score[q].bank_invalid == e.bank_invalid && score[q].wp_pass == e.wp_pass &&
              (!e.valid || (got0 == e.score_value[0] && got1 == e.score_value[1])),
            $sformatf(
            {
              "engine %0d tag %0d slot %0d: scores %0d %0d pass %b bank %0d/%0d valid %0d,",
              " expected %0d %0d %b %0d/%0d %0d"
            },
            q,
            e.tag,
            e.slot,
            got0,
            got1,
            score[q].wp_pass,
            score[q].bank,
            score[q].bank_invalid,
            score[q].valid,
            e.score_value[0],
            e.score_value[1],
            e.wp_pass,
            e.bank,
            e.bank_invalid,
            e.valid
            ));
      end
    end
    if (hand_q.size() > 0 && hand_q[0].due == cycle) begin
      hand_t h;
      int got0;
      int got1;
      h = hand_q.pop_front();
      got0 = score_of(score[0], 0);
      got1 = score_of(score[0], 1);
      check(got0 == h.score_value[0] && got1 == h.score_value[1] && score[0].wp_pass == h.wp_pass,
            $sformatf(
            "directed candidate: scores %0d %0d pass %b, worked out %0d %0d %b",
            got0,
            got1,
            score[0].wp_pass,
            h.score_value[0],
            h.score_value[1],
            h.wp_pass
            ));
      hand_checked++;
    end
    if (score[0].active && score[0].slot == '0 && 32'(score[0].tag) == latency_probe_tag &&
        latency_out_cycle < 0) begin
      latency_out_cycle = cycle;
    end

    // Pulses from the store
    if (swap_fired) begin
      fires_seen++;
      last_fire_cycle = cycle - 1;
      check(fire_cycle_q.size() > 0 && fire_cycle_q[0] == cycle - 1, $sformatf(
            "swap fired in cycle %0d, expected %0d",
            cycle - 1,
            fire_cycle_q.size() > 0 ? fire_cycle_q[0] : -1
            ));
      if (fire_cycle_q.size() > 0) void'(fire_cycle_q.pop_front());
    end
    if (check_fail) check_fails_seen++;

    // Inputs for this cycle
    timing.flush = flush_request;
    xing_enter = 1'b0;
    noise_bank_sel = 1'(traffic_rng.next());
    noise_bank_valid = 1'(traffic_rng.next());
    if (running) begin
      timing.phase = PHASE_W'(phase);
      timing.crossing = TAG_W'(crossing);
      timing.crossing_start = (phase == 0);
      if (traffic_on && phase == 0) begin
        xing_enter = 1'b1;
        xing_tag   = TAG_W'(crossing);
        if (ref_pending && cycle > ref_accept_cycle && crossing == ref_target &&
            !(ref_cancelled && cycle > ref_cancel_cycle)) begin
          ref_active = 1 - ref_active;
          ref_active_valid = 1'b1;
          ref_pending = 1'b0;
          ref_cancelled = 1'b0;
          fire_cycle_q.push_back(cycle);
          fires_expected++;
        end
        crossing_bank = ref_active;
        crossing_bank_valid = ref_active_valid;
      end
      for (int q = 0; q < engine_count; q++) begin
        expect_t e;
        logic [NUM_FEATURES-1:0][FEATURE_W-1:0] f;
        int score_value[NUM_SCORES];
        logic [NUM_WP-1:0] pass;
        cand[q].active = traffic_on;
        if (directed_q[q].size() > 0 && traffic_on) begin
          f = directed_q[q].pop_front();
          cand[q].valid = 1'b1;
        end else begin
          f = random_features(ref_active);
          cand[q].valid = 1'b0;
          if (traffic_on) cand[q].valid = traffic_rng.next() % 8 != 0;
        end
        cand[q].slot = SLOT_W'(phase);
        cand[q].tag = TAG_W'(crossing);
        cand[q].eta = ETA_W'(traffic_rng.next() % ETA_ROWS);
        cand[q].phi = PHI_W'(traffic_rng.next() % PHI_COLS);
        cand[q].features = f;
        ref_eval(crossing_bank, f, score_value, pass);
        e.due = cycle + STAGES;
        e.active = traffic_on && !flush_request;
        e.valid = cand[q].valid && !flush_request;
        e.slot = phase;
        e.tag = crossing;
        e.eta = int'(cand[q].eta);
        e.phi = int'(cand[q].phi);
        e.et3 = int'(f[1]);
        e.quality = (f[15] != 0);
        e.score_value = score_value;
        e.wp_pass = (e.valid && crossing_bank_valid) ? pass : '0;
        e.bank = crossing_bank;
        e.bank_invalid = !crossing_bank_valid;
        if (flush_request) begin
          for (int i = 0; i < expect_q[q].size(); i++) begin
            expect_q[q][i].active = 1'b0;
            expect_q[q][i].valid  = 1'b0;
          end
        end
        expect_q[q].push_back(e);
      end
      phase++;
      if (phase == FRAME_WORDS) begin
        phase = 0;
        crossing = (crossing + 1) % ORBIT;
      end
    end else begin
      for (int q = 0; q < engine_count; q++) begin
        cand[q] = '0;
      end
    end
    flush_request = 1'b0;
  end

  // No crossing leaves the engines with two banks
  for (genvar q = 0; q < NUM_ENGINES; q++) begin : g_bank_check
    a_one_bank_per_crossing :
    assert property (@(posedge clk) disable iff (!rst_n) (score[q].active && $past(
        score[q].active
    ) && (score[q].slot != '0)) |-> ((score[q].bank == $past(
        score[q].bank
    )) && (score[q].bank_invalid == $past(
        score[q].bank_invalid
    ))));
  end

  // Cycle in which crossing x next enters, seen from the bench thread after the driver
  function automatic int next_entry_cycle(int x);
    int first;
    int first_tag;
    first = cycle + 1 + (FRAME_WORDS - phase) % FRAME_WORDS;
    first_tag = (phase == 0) ? crossing : (crossing + 1) % ORBIT;
    return first + FRAME_WORDS * ((x - first_tag + ORBIT) % ORBIT);
  endfunction

  task automatic wait_cycles(input int n);
    repeat (n) step();
  endtask

  // Returns when the next cycle the driver fills is phase p
  task automatic wait_phase(input int p);
    do step(); while (phase != p);
  endtask

  // MODELS
  int unsigned model[BANK_WORDS];

  task automatic clear_model();
    for (int a = 0; a < BANK_WORDS; a++) model[a] = 0;
  endtask

  function automatic int unsigned node_word(int feature_index, int threshold);
    return (32'(feature_index) << 16) | 32'(threshold & 16'hFFFF);
  endfunction

  function automatic int unsigned wp_word(int value);
    return 32'(value) & 32'h1FFFF;
  endfunction

  function automatic int unsigned leaf_word(int value);
    return 32'(value) & 32'hFFF;
  endfunction

  localparam int unsigned CLASS_BIT = 32'h0010_0000;
  localparam int unsigned SELECT_BIT = 32'h0002_0000;

  // Three hand-built trees: a depth-2 tree padded to depth 5, a tree whose every node
  // compares feature 7 with 1234, and a tree with one feature per level.
  task automatic directed_model();
    int value;
    clear_model();
    for (int n = 0; n < NUM_NODES; n++) model[n] = node_word(0, 16'hFFFF);
    model[0*TREE_NODES+0] = node_word(3, 1000);
    model[0*TREE_NODES+1] = node_word(3, 500);
    model[0*TREE_NODES+2] = node_word(5, 16'h8000);
    for (int l = 0; l < tree_leaf_count; l++) begin
      case (l >> 3)
        0: value = 11;
        1: value = 22;
        2: value = -33;
        default: value = 44;
      endcase
      model[LEAF_BASE+0*TREE_LEAVES+l] = leaf_word(value);
    end
    for (int n = 0; n < tree_node_count; n++) model[1*TREE_NODES+n] = node_word(7, 1234);
    for (int l = 0; l < tree_leaf_count; l++) model[LEAF_BASE+1*TREE_LEAVES+l] = leaf_word(l - 16);
    for (int d = 0; d < level_count; d++) begin
      for (int n = (1 << d) - 1; n < (1 << (d + 1)) - 1; n++) begin
        model[2*TREE_NODES+n] = node_word(8 + d, 16'h4000);
      end
    end
    for (int l = 0; l < tree_leaf_count; l++) begin
      model[LEAF_BASE+2*TREE_LEAVES+l] = leaf_word(3 * l - 40);
    end
    model[WP_BASE+0] = wp_word(-34);
    model[WP_BASE+1] = wp_word(19);
    model[WP_BASE+2] = wp_word(20);
    model[WP_BASE+3] = wp_word(-65536);
  endtask

  // Every tree ends in -2048 or 2047, so the score reaches both ends of its range
  task automatic extreme_model();
    clear_model();
    for (int n = 0; n < NUM_NODES; n++) model[n] = node_word(0, 16'h7FFF);
    for (int l = 0; l < NUM_LEAVES; l++) model[LEAF_BASE+l] = leaf_word((l % 2) ? 2047 : -2048);
    model[WP_BASE+0] = wp_word(65504);
    model[WP_BASE+1] = wp_word(-65536);
    model[WP_BASE+2] = wp_word(65535);
    model[WP_BASE+3] = wp_word(-65535);
  endtask

  // Class bits and score selects are drawn after every other word, so the other words of a
  // seed are the same with or without them
  task automatic random_model(input int seed, input bit with_classes = 1'b0);
    int unsigned rng;
    int feature_index;
    int threshold;
    rng = 32'(seed) * 32'h9E37_79B9 + 1;
    clear_model();
    for (int n = 0; n < NUM_NODES; n++) begin
      feature_index = int'(next_random(rng) % NUM_FEATURES);
      threshold = int'(next_random(rng) % ((next_random(rng) % 2) ? 65536 : 4096));
      model[n] = node_word(feature_index, threshold);
    end
    for (int l = 0; l < NUM_LEAVES; l++) begin
      model[LEAF_BASE+l] = leaf_word(int'(next_random(rng) % 4096) - 2048);
    end
    for (int k = 0; k < NUM_WP; k++)
      model[WP_BASE+k] = wp_word(int'(next_random(rng) % 4001) - 2000);
    if (with_classes) begin
      for (int t = 0; t < tree_count; t++) begin
        if (next_random(rng) % 2 != 0) model[t*TREE_NODES] |= CLASS_BIT;
      end
      for (int k = 0; k < NUM_WP; k++) begin
        if (next_random(rng) % 2 != 0) model[WP_BASE+k] |= SELECT_BIT;
      end
    end
  endtask

  // Two classes of hand-built trees. Tree 0 is a depth-2 tree padded to depth 5 (class 0),
  // tree 1 compares feature 7 with 1234 at every node (class 1), tree 2 is a depth-1 tree on
  // feature 9 (class 1) and tree 3 one on feature 10 near the top of its range (class 0).
  // Every other tree is all padding with its index as every leaf, and has the class of its
  // lowest index bit. With invert set every class bit and select is turned over.
  task automatic class_model(input bit invert);
    clear_model();
    for (int n = 0; n < NUM_NODES; n++) model[n] = node_word(0, 16'hFFFF);
    model[0*TREE_NODES+0] = node_word(3, 1000);
    model[0*TREE_NODES+1] = node_word(3, 500);
    model[0*TREE_NODES+2] = node_word(5, 16'h8000);
    for (int l = 0; l < tree_leaf_count; l++) begin
      model[LEAF_BASE+0*TREE_LEAVES+l] =
          leaf_word((l < 8) ? 11 : (l < 16) ? 22 : (l < 24) ? -33 : 44);
    end
    for (int n = 0; n < tree_node_count; n++) model[1*TREE_NODES+n] = node_word(7, 1234);
    for (int l = 0; l < tree_leaf_count; l++) model[LEAF_BASE+1*TREE_LEAVES+l] = leaf_word(l - 16);
    model[2*TREE_NODES] = node_word(9, 16'h0100);
    for (int l = 0; l < tree_leaf_count; l++) begin
      model[LEAF_BASE+2*TREE_LEAVES+l] = leaf_word((l < 16) ? 100 : -200);
    end
    model[3*TREE_NODES] = node_word(10, 16'hFFFE);
    for (int l = 0; l < tree_leaf_count; l++) begin
      model[LEAF_BASE+3*TREE_LEAVES+l] = leaf_word((l < 16) ? 0 : 2047);
    end
    for (int t = 4; t < tree_count; t++) begin
      for (int l = 0; l < tree_leaf_count; l++) model[LEAF_BASE+t*TREE_LEAVES+l] = leaf_word(t);
    end
    for (int t = 0; t < tree_count; t++) begin
      if (((t >= 4) ? (t % 2 == 1) : (t == 1 || t == 2)) != invert) begin
        model[t*TREE_NODES] |= CLASS_BIT;
      end
    end
    model[WP_BASE+0] = wp_word(249);
    model[WP_BASE+1] = wp_word(367);
    model[WP_BASE+2] = wp_word(136);
    model[WP_BASE+3] = wp_word(282);
    if (invert) begin
      model[WP_BASE+0] |= SELECT_BIT;
      model[WP_BASE+3] |= SELECT_BIT;
    end else begin
      model[WP_BASE+1] |= SELECT_BIT;
      model[WP_BASE+2] |= SELECT_BIT;
    end
  endtask

  function automatic logic [NUM_FEATURES-1:0][FEATURE_W-1:0] class_features(int f3, int f5, int f7,
                                                                            int f9, int f10);
    logic [NUM_FEATURES-1:0][FEATURE_W-1:0] f;
    f = '0;
    f[3] = FEATURE_W'(f3);
    f[5] = FEATURE_W'(f5);
    f[7] = FEATURE_W'(f7);
    f[9] = FEATURE_W'(f9);
    f[10] = FEATURE_W'(f10);
    return f;
  endfunction

  function automatic logic [NUM_FEATURES-1:0][FEATURE_W-1:0] features_of(int f3, int f5, int f7,
                                                                         int upper);
    logic [NUM_FEATURES-1:0][FEATURE_W-1:0] f;
    f = '0;
    f[3] = FEATURE_W'(f3);
    f[5] = FEATURE_W'(f5);
    f[7] = FEATURE_W'(f7);
    for (int i = 8; i < 13; i++) f[i] = FEATURE_W'(upper);
    return f;
  endfunction

  // Puts one crossing of directed candidates on lane 0, slots in order from slot 0
  task automatic directed_crossing(input logic [NUM_FEATURES-1:0][FEATURE_W-1:0] f[$],
                                   input int score0[$], input int score1[$],
                                   input logic [NUM_WP-1:0] pass[$]);
    int start;
    wait_phase(0);
    start = cycle + 1;
    foreach (f[i]) begin
      hand_t h;
      directed_q[0].push_back(f[i]);
      h.due = start + i + STAGES;
      h.score_value[0] = score0[i];
      h.score_value[1] = score1[i];
      h.wp_pass = pass[i];
      hand_q.push_back(h);
    end
  endtask

  // TESTS
  logic [31:0] rdata;
  logic [31:0] status;

  initial begin
    int target;
    int fire_at;
    int plan;
    logic [NUM_FEATURES-1:0][FEATURE_W-1:0] dir_f[$];
    int dir_score[$];
    int dir_score1[$];
    logic [NUM_WP-1:0] dir_pass[$];

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    traffic_rng = new(seed, 1);
    test_rng = new(seed, 2);
    passed = 0;
    failed = 0;
    cycle = 0;
    rst_n = 1'b0;
    bus_req = '0;
    timing = '0;
    timing.orbit_len = TAG_W'(ORBIT);
    xing_enter = 1'b0;
    noise_bank_sel = 1'b0;
    noise_bank_valid = 1'b0;
    xing_tag = '0;
    running = 1'b0;
    traffic_on = 1'b0;
    flush_request = 1'b0;
    bias_features = 1'b0;
    phase = 0;
    crossing = 0;
    ref_active = 0;
    ref_active_valid = 1'b0;
    ref_pending = 1'b0;
    ref_cancelled = 1'b0;
    fires_expected = 0;
    fires_seen = 0;
    check_fails_seen = 0;
    hand_checked = 0;
    latency_probe_tag = -1;
    latency_out_cycle = -1;
    tree_count = NUM_TREES;
    level_count = CFG.tree_depth;
    tree_node_count = TREE_NODES;
    tree_leaf_count = TREE_LEAVES;
    engine_count = NUM_ENGINES;
    for (int b = 0; b < NUM_BANKS; b++) for (int a = 0; a < BANK_WORDS; a++) image[b][a] = 0;
    for (int index = 0; index < 256; index++) crc_table[index] = crc_table_entry(index);
    for (int q = 0; q < NUM_ENGINES; q++) cand[q] = '0;

    repeat (4) step();
    rst_n = 1'b1;
    repeat (2) step();
    running = 1'b1;
    timing.running = 1'b1;
    traffic_on = 1'b1;

    // RESET STATE AND INVALID BANK
    read_status(status);
    check(status == 32'b0, $sformatf("MODEL_STATUS after reset 0x%08h", status));
    wait_cycles(3 * FRAME_WORDS);

    // WINDOW DECODE
    bus_read(WP_BASE + NUM_WP, rdata, 1'b1, "unmapped gap after the working points");
    bus_write(LEAF_BASE - 1, 32'h1, 1'b1, "unmapped gap before the leaves");
    bus_read('h806, rdata, 1'b1, "unmapped register");
    bus_write('h900, 32'h1, 1'b1, "unmapped register space");
    bus_read('h3FFF, rdata, 1'b1, "top of the window");
    bus_write(REG_STATUS, 32'hFFFF_FFFF, 1'b1, "MODEL_STATUS is read-only");
    bus_write(REG_COMPUTED, 32'h1, 1'b1, "MODEL_COMPUTED_CRC is read-only");
    bus_read(REG_CHECK, rdata, 1'b0, "MODEL_CHECK read");
    check(rdata == 0, "write-only register reads zero");
    bus_read(REG_CANCEL, rdata, 1'b0, "MODEL_CANCEL read");
    bus_write(REG_CANCEL, 32'h0, 1'b1, "cancel with nothing pending");
    bus_write(REG_SWAP, 32'h1, 1'b1, "swap of a never-sealed shadow");

    // SEAL OF THE ALL-ZERO IMAGE
    $display("worked example: CRC-32 of the all-zero image of %0d words is 0x%08h", IMAGE_WORDS,
             ref_crc32(1 - ref_active));
    check(ref_crc32(1 - ref_active) == ZERO_IMAGE_CRC, "reference CRC of the all-zero image");
    seal(1'b1, "all-zero image, matching CRC");
    seal(1'b0, "all-zero image, wrong CRC");
    bus_write(REG_SWAP, 32'h1, 1'b1, "swap after a failed check");

    // DIRECTED MODEL
    directed_model();
    load_shadow(model, 11);
    read_back(IMAGE_WORDS / 4, "directed model read-back");

    // Requests during a check
    bus_write(REG_EXPECTED, ref_crc32(1 - ref_active), 1'b0, "expected CRC");
    bus_write(REG_CHECK, 32'b0, 1'b0, "check start");
    read_status(status);
    check(status[ST_BUSY] && status[ST_LOCKED] && !status[ST_SEALED], $sformatf(
          "status during a check 0x%08h", status));
    bus_write(LEAF_BASE + 5, 32'h123, 1'b1, "shadow write during a check");
    bus_write(REG_EXPECTED, ref_crc32(1 - ref_active), 1'b0,
              "expected CRC rewritten during a check");
    bus_write(REG_CHECK, 32'h0, 1'b1, "check during a check");
    bus_write(REG_SWAP, 32'h2, 1'b1, "swap during a check");
    read_back(8, "read-back during a check");
    wait_check_done(status);
    check(status[ST_SEALED] && status[ST_PASSED], $sformatf("directed model sealed 0x%08h", status
          ));

    // Refused targets, cancel, writes while pending
    request_swap(ORBIT, 1'b0, "swap target equal to ORBIT_LEN");
    bus_write(REG_SWAP, 32'h0003_0000 | 32'((crossing + 2) % ORBIT), 1'b1,
              "joint swap naming a store that is not sealed");
    read_status(status);
    check(!status[ST_PENDING], "a refused joint swap arms no store");
    request_swap(12'hFFF, 1'b0, "swap target 4095");
    target = (crossing + ORBIT - 1) % ORBIT;
    request_swap(target, 1'b1, "swap to be cancelled");
    read_status(status);
    check(status[ST_PENDING] && status[ST_LOCKED] && 32'(status[27:16]) == target, $sformatf(
          "pending swap status 0x%08h", status));
    request_swap(target, 1'b0, "second swap while one is pending");
    bus_write(REG_CANCEL, 32'h0003_0000, 1'b1, "cancel naming a store with no swap pending");
    read_status(status);
    check(status[ST_PENDING], "a refused joint cancel leaves the swap pending");
    bus_write(REG_CHECK, 32'h0, 1'b1, "check while a swap is pending");
    bus_write(5, 32'h5, 1'b1, "shadow write while a swap is pending");
    request_cancel(1'b1, "cancel before firing");
    request_cancel(1'b0, "second cancel");
    read_status(status);
    check(!status[ST_PENDING] && status[ST_SEALED], $sformatf("status after cancel 0x%08h", status
          ));
    wait_cycles(ORBIT * FRAME_WORDS);
    check(fires_seen == 0, "a cancelled swap never fires");
    shadow_write(5, model[5], "shadow write after cancel");
    read_status(status);
    check(!status[ST_SEALED], "a write after cancel unseals");
    seal(1'b1, "directed model");

    // Swap under traffic with the drain boundary: a write in the last locked cycle
    target = (crossing + 2) % ORBIT;
    request_swap(target, 1'b1, "swap to the directed model");
    wait (fires_seen == 1);
    step();
    bus_write(LEAF_BASE, 32'h0, 1'b1, "shadow write in the last drain cycle",
              last_fire_cycle + DRAIN);
    request_cancel(1'b0, "cancel after firing");
    read_status(status);
    check(
        status[ST_ACTIVE] == 1'b1 && status[ST_ACTIVE_VALID] && !status[ST_PENDING] &&
          !status[ST_SEALED],
        $sformatf("status after the first swap 0x%08h", status));

    // Directed candidates against worked-out scores
    dir_f = {
      features_of(1000, 0, 1234, 0),
      features_of(1001, 16'h8001, 1235, 0),
      features_of(999, 0, 1233, 16'hFFFF),
      features_of(1000, 16'h8000, 1234, 16'h4000),
      features_of(1001, 16'h8000, 0, 16'h4001)
    };
    dir_score = {-34, 19, 59, -34, -33 - 16 + 53};
    dir_pass = {4'b1001, 4'b1011, 4'b1111, 4'b1001, 4'b1001};
    dir_score1 = {0, 0, 0, 0, 0};
    directed_crossing(dir_f, dir_score, dir_score1, dir_pass);
    wait_cycles(3 * FRAME_WORDS);
    check(hand_checked == dir_f.size(), $sformatf("%0d directed candidates checked", hand_checked));

    // EXTREME SCORES, SWAP FOR A PASSED CROSSING, DRAIN BOUNDARY
    extreme_model();
    load_shadow(model, 12);
    seal(1'b1, "extreme model");
    wait_phase(4);
    target = (crossing + ORBIT - 1) % ORBIT;
    request_swap(target, 1'b1, "swap for a crossing already passed");
    wait (fires_seen == 2);
    step();
    bus_write(LEAF_BASE + 7, 32'h7, 1'b0, "shadow write in the first cycle after the drain",
              last_fire_cycle + DRAIN + 1);
    image[1-ref_active][LEAF_BASE+7] = 32'h7;
    bias_features = 1'b1;
    dir_f = {features_of(0, 0, 0, 0), features_of(0, 0, 0, 0), features_of(0, 0, 0, 0)};
    dir_f[1][0] = 16'h8000;
    dir_f[2][0] = 16'h7FFF;
    dir_score = {-65536, 65504, -65536};
    dir_pass = {4'b0010, 4'b1011, 4'b0010};
    dir_score1 = {0, 0, 0};
    directed_crossing(dir_f, dir_score, dir_score1, dir_pass);
    wait_cycles(2 * FRAME_WORDS);

    // CANCEL IN THE CYCLE THE SWAP FIRES
    random_model(21);
    load_shadow(model, 13);
    seal(1'b1, "random model 21");
    target = (crossing + 3) % ORBIT;
    request_swap(target, 1'b1, "swap met by a cancel");
    fire_at = next_entry_cycle(target);
    request_cancel(1'b0, "cancel in the firing cycle", fire_at);
    check(last_fire_cycle == fire_at, $sformatf(
          "swap fired in cycle %0d, cancel sent for %0d", last_fire_cycle, fire_at));

    // SWAP ACCEPTED IN THE CYCLE ITS CROSSING ENTERS
    random_model(22);
    wait_cycles(DRAIN + 2);
    load_shadow(model, 14);
    seal(1'b1, "random model 22");
    target = (crossing + 2) % ORBIT;
    plan   = next_entry_cycle(target);
    request_swap(target, 1'b1, "swap in the entry cycle of its crossing", plan);
    wait_cycles(2 * FRAME_WORDS);
    check(fires_seen == 3, "no fire in the cycle the swap was accepted");
    wait (fires_seen == 4);
    step();
    check(last_fire_cycle == plan + ORBIT * FRAME_WORDS, $sformatf(
          "fired in cycle %0d, an orbit after %0d", last_fire_cycle, plan));

    // RANDOM MODELS UNDER FULL TRAFFIC
    for (int m = 0; m < 2; m++) begin
      random_model(31 + m, 1'b1);
      wait_cycles(DRAIN + 2);
      load_shadow(model, 15 + m);
      read_back(64, "random model read-back");
      seal(1'b1, "random model");
      request_swap((crossing + 1 + m) % ORBIT, 1'b1, "swap to a random model");
      wait (fires_seen == 5 + m);
      step();
      wait_cycles(3 * ORBIT * FRAME_WORDS);
    end

    // CLASS BITS AND SCORE SELECTS
    // The same four candidates go through the class model and through its inverse, which
    // swaps the two scores and the scores each working point selects.
    bias_features = 1'b0;
    dir_f = {
      class_features(1000, 0, 1234, 256, 0),
      class_features(1001, 16'h8001, 1235, 257, 16'hFFFF),
      class_features(500, 0, 16'hFFFF, 0, 16'hFFFE),
      class_features(1001, 16'h8000, 1234, 16'h8000, 0)
    };
    dir_score = {22 + 238, 44 + 2047 + 238, 11 + 238, -33 + 238};
    dir_score1 = {-16 + 100 + 252, 15 - 200 + 252, 15 + 100 + 252, -16 - 200 + 252};
    dir_pass = {4'b0101, 4'b1001, 4'b0111, 4'b0000};
    for (int inverted = 0; inverted < 2; inverted++) begin
      class_model(inverted != 0);
      wait_cycles(DRAIN + 2);
      load_shadow(model, 17 + inverted);
      seal(1'b1, inverted ? "inverted class model" : "class model");
      target = (crossing + 2) % ORBIT;
      request_swap(target, 1'b1, "swap to a class model");
      wait (fires_seen == 7 + inverted);
      step();
      hand_checked = 0;
      if (inverted) directed_crossing(dir_f, dir_score1, dir_score, dir_pass);
      else directed_crossing(dir_f, dir_score, dir_score1, dir_pass);
      wait_cycles(2 * FRAME_WORDS);
      check(hand_checked == dir_f.size(), $sformatf(
            "%0d class-model candidates checked", hand_checked));
    end

    // Random traffic over a swap from the inverted class model to random class bits
    bias_features = 1'b1;
    random_model(41, 1'b1);
    wait_cycles(DRAIN + 2);
    load_shadow(model, 19);
    seal(1'b1, "random model 41");
    request_swap((crossing + 1) % ORBIT, 1'b1, "swap from the class model");
    wait (fires_seen == 9);
    step();
    wait_cycles(2 * ORBIT * FRAME_WORDS);

    // FLUSH
    wait_phase(3);
    flush_request = 1'b1;
    wait_cycles(2 * FRAME_WORDS);

    // LATENCY
    traffic_on = 1'b0;
    wait_cycles(2 * FRAME_WORDS);
    wait_phase(0);
    traffic_on = 1'b1;
    latency_probe_tag = crossing;
    latency_in_cycle = cycle + 1;
    wait_cycles(2 * FRAME_WORDS);
    $display("latency: candidate in cycle %0d, score out in cycle %0d (%0d cycles)",
             latency_in_cycle, latency_out_cycle, latency_out_cycle - latency_in_cycle);
    check(latency_out_cycle - latency_in_cycle == STAGES, "engine latency equals tree_stages");

    wait_cycles(2 * FRAME_WORDS);
    check(fires_seen == fires_expected && fire_cycle_q.size() == 0, $sformatf(
          "%0d swaps fired, %0d expected", fires_seen, fires_expected));
    $display("stimulus of seed %0d: traffic %0d draws, digest %08h; test %0d draws, digest %08h", seed,
             traffic_rng.draws, traffic_rng.digest, test_rng.draws, test_rng.digest);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%0d checks failed", failed);
    $finish;
  end

  // COVER POINTS
  // The reason for a refused write is the store's state at the accept, which no port shows,
  // so those points look into the store and the swap unit. The refusal itself is the error
  // response after it.
  logic cover_accept_write;
  logic cover_status_passed;
  logic cover_cancel_done;
  logic cover_invalid_bank;

  // The swap unit's decide state is compared by its encoding (the third member of the state
  // type), because Verilator stops on an enum member named through the instance.
  assign cover_accept_write = (u_store.accept || (u_swap.state_q == 2'd2)) && bus_req.write;
  assign cover_status_passed = bus_req.valid && !bus_req.write && bus_addr == REG_STATUS &&
      bus_rsp.ready && bus_rsp.rdata[ST_PASSED];
  assign cover_cancel_done = bus_req.valid && bus_req.write && bus_addr == REG_CANCEL &&
      bus_rsp.ready;

  always_comb begin
    cover_invalid_bank = 1'b0;
    for (int q = 0; q < NUM_ENGINES; q++) begin
      if (score[q].valid && score[q].bank_invalid) cover_invalid_bank = 1'b1;
    end
  end

  cp_model_check_pass: cover property (@(posedge clk) cover_status_passed);
  cp_model_check_fail: cover property (@(posedge clk) check_fail);
  cp_model_swap_fired: cover property (@(posedge clk) swap_fired);
  cp_model_cancel_accepted: cover property (@(posedge clk) cover_cancel_done && !bus_rsp.err);
  cp_model_cancel_refused: cover property (@(posedge clk) cover_cancel_done && bus_rsp.err);
  cp_model_refused_unmapped: cover property (@(posedge clk) cover_accept_write &&
      !u_store.is_bank_word && bus_addr != REG_EXPECTED && bus_addr != REG_CHECK &&
      bus_addr != REG_SWAP && bus_addr != REG_CANCEL && bus_addr != REG_STATUS &&
      bus_addr != REG_COMPUTED ##1 bus_rsp.err);
  cp_model_refused_read_only: cover property (@(posedge clk) cover_accept_write &&
      (bus_addr == REG_STATUS || bus_addr == REG_COMPUTED) ##1 bus_rsp.err);
  cp_model_refused_write_checking: cover property (@(posedge clk) cover_accept_write &&
      u_store.is_bank_word && u_store.check_busy_q ##1 bus_rsp.err);
  cp_model_refused_write_pending: cover property (@(posedge clk) cover_accept_write &&
      u_store.is_bank_word && u_store.pending ##1 bus_rsp.err);
  cp_model_refused_write_drain: cover property (@(posedge clk) cover_accept_write &&
      u_store.is_bank_word && u_store.drain_q != '0 ##1 bus_rsp.err);
  cp_model_refused_check_busy: cover property (@(posedge clk) cover_accept_write &&
      bus_addr == REG_CHECK && u_store.check_busy_q ##1 bus_rsp.err);
  cp_model_refused_check_pending: cover property (@(posedge clk) cover_accept_write &&
      bus_addr == REG_CHECK && u_store.pending ##1 bus_rsp.err);
  cp_model_refused_swap_unsealed: cover property (@(posedge clk) cover_accept_write &&
      bus_addr == REG_SWAP && !u_store.sealed ##1 bus_rsp.err);
  cp_model_refused_swap_target: cover property (@(posedge clk) cover_accept_write &&
      bus_addr == REG_SWAP && u_store.sealed && !u_store.pending &&
      bus_req.wdata[TAG_W-1:0] >= timing.orbit_len ##1 bus_rsp.err);
  cp_model_refused_swap_pending: cover property (@(posedge clk) cover_accept_write &&
      bus_addr == REG_SWAP && u_store.pending ##1 bus_rsp.err);
  cp_model_invalid_bank: cover property (@(posedge clk) cover_invalid_bank);

  // BUS HOST PROCESS
  initial begin
    host_step = HOST_IDLE;
    forever begin
      wait (host_step != HOST_IDLE);
      if (host_step != HOST_FINISH) host_start();
      if (host_step != HOST_START) host_finish();
      host_step = HOST_IDLE;
    end
  end

endmodule

// The four engines share one compiled model in Verilator instead of four inlined copies
`ifdef VERILATOR
`include "dv/unit/tree/tb_tree.vlt"
`endif
