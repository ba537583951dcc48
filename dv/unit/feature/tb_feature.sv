// Feature builder against a reference of the feature rules, cycle by cycle on all four lanes.
module tb_feature;
  import mzg_pkg::*;

  localparam mzg_cfg_t CFG = MZG_CFG_DEFAULT;
  localparam int unsigned STAGES = CFG.feature_stages;
  localparam int unsigned TABLE_SIZE = 1025;
  localparam int unsigned RANDOM_CROSSINGS = 300;
  localparam int unsigned FLUSH_DELAY = 6;
  localparam longint unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned ET_MAX = 4095;
  localparam longint FEATURE_MAX = 65535;

  typedef logic [NUM_FEATURES-1:0][FEATURE_W-1:0] features_t;

  logic clk;
  logic rst_n;
  mzg_timing_t timing;
  mzg_cluster_t cluster;
  mzg_cand_t cand[NUM_QUADS];
  mzg_cand_t cand_padded[NUM_QUADS];

  // DUT
  mzg_feature #(
      .CFG  (CFG),
      .req_t(mzg_cluster_t),
      .rsp_t(mzg_cand_t)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .timing_i (timing),
      .cluster_i(cluster),
      .cand_o   (cand)
  );

  // Second instance with extra stages, which must show the same candidates later
  localparam int unsigned PAD_EXTRA = 2;

  function automatic mzg_cfg_t padded_cfg();
    mzg_cfg_t cfg;
    cfg = CFG;
    cfg.feature_stages = CFG.feature_stages + PAD_EXTRA;
    return cfg;
  endfunction

  localparam mzg_cfg_t CFG_PADDED = padded_cfg();

  mzg_feature #(
      .CFG  (CFG_PADDED),
      .req_t(mzg_cluster_t),
      .rsp_t(mzg_cand_t)
  ) u_dut_padded (
      .clk      (clk),
      .rst_n    (rst_n),
      .timing_i (timing),
      .cluster_i(cluster),
      .cand_o   (cand_padded)
  );

  // REFERENCE
  longint seed_table[TABLE_SIZE];

  function automatic longint rne_div(longint n, longint d);
    longint q;
    longint r;
    q = n / d;
    r = n % d;
    if (2 * r > d || (2 * r == d && q[0])) begin
      q++;
    end
    return q;
  endfunction

  function automatic longint sat16(longint value);
    return (value > FEATURE_MAX) ? FEATURE_MAX : value;
  endfunction

  function automatic int floor_log2(longint d);
    int k;
    k = 0;
    while ((d >> (k + 1)) != 0) begin
      k++;
    end
    return k;
  endfunction

  // RQ(N, D, f) of the ratio rule, step by step as written
  function automatic longint rq(longint n, longint d, int f);
    int k;
    longint m;
    longint a;
    longint r;
    longint y0;
    longint p;
    longint c;
    longint y1;
    k = floor_log2(d);
    m = d << (23 - k);
    a = m >> 13;
    r = m % (1 << 13);
    if (r > (1 << 12) || (r == (1 << 12) && a[0])) begin
      a++;
    end
    y0 = seed_table[a-1024];
    p  = (m * y0) >> 23;
    c  = (1 << 21) - p;
    y1 = (y0 * c) >> 20;
    return rne_div(n * y1, longint'(1) << (k + 20 - f));
  endfunction

  // Loop bounds held in variables keep the grid loops rolled in the compiled model, which
  // shortens its build several times over.
  int rows = ETA_ROWS;
  int cols = PHI_COLS;
  int half = 2;

  // Grid and seeds of the crossing being built
  mzg_ctower_t grid_model[ETA_ROWS][PHI_COLS];
  mzg_seed_t seed_model[NUM_QUADS][MAX_SEEDS];
  int seed_count[NUM_QUADS];
  logic [TAG_W-1:0] tag_model;

  function automatic mzg_ctower_t tower_at(int eta, int phi);
    if (eta < 0 || eta >= ETA_ROWS) begin
      return '0;
    end
    return grid_model[eta][(phi+PHI_COLS)%PHI_COLS];
  endfunction

  function automatic features_t ref_features(int eta, int phi);
    features_t f;
    longint e3, e5, h3, h5, s1_eta, s2_eta, s1_phi, s2_phi, fine, quality, seed_et;
    longint m1, m2, block, block_max, e, h;
    mzg_ctower_t t;
    e3 = 0;
    e5 = 0;
    h3 = 0;
    h5 = 0;
    s1_eta = 0;
    s2_eta = 0;
    s1_phi = 0;
    s2_phi = 0;
    fine = 0;
    quality = 0;
    for (int de = -half; de <= half; de++) begin
      for (int dp = -half; dp <= half; dp++) begin
        t = tower_at(eta + de, phi + dp);
        e = t.et;
        h = t.had;
        e5 += e;
        h5 += e * h;
        s1_eta += e * de;
        s2_eta += e * de * de;
        s1_phi += e * dp;
        s2_phi += e * dp * dp;
        quality += (t.quality != 0);
        if (de >= -1 && de <= 1 && dp >= -1 && dp <= 1) begin
          e3 += e;
          h3 += e * h;
          fine += t.fine_grain;
        end
      end
    end
    seed_et   = tower_at(eta, phi).et;
    block_max = 0;
    for (int be = -1; be <= 0; be++) begin
      for (int bp = -1; bp <= 0; bp++) begin
        block = 0;
        for (int de = 0; de < 2; de++) begin
          for (int dp = 0; dp < 2; dp++) begin
            block += tower_at(eta + be + de, phi + bp + dp).et;
          end
        end
        if (block > block_max) begin
          block_max = block;
        end
      end
    end
    f[0] = FEATURE_W'(seed_et);
    f[1] = FEATURE_W'(sat16(e3));
    f[2] = FEATURE_W'(sat16(e5));
    f[3] = FEATURE_W'(sat16(h3));
    f[4] = FEATURE_W'(sat16(h5));
    f[5] = FEATURE_W'(sat16(rq(e5 - e3, e3, 8)));
    f[6] = FEATURE_W'(rq(h3, 8 * e3, 15));
    f[7] = FEATURE_W'(rq(h5, 8 * e5, 15));
    m1 = rq((s1_eta < 0) ? -s1_eta : s1_eta, e5, 13);
    m2 = rq(s2_eta, e5, 13);
    f[8] = FEATURE_W'(sat16((m2 - rne_div(m1 * m1, 8192) < 0) ? 0 : m2 - rne_div(m1 * m1, 8192)));
    m1 = rq((s1_phi < 0) ? -s1_phi : s1_phi, e5, 13);
    m2 = rq(s2_phi, e5, 13);
    f[9] = FEATURE_W'(sat16((m2 - rne_div(m1 * m1, 8192) < 0) ? 0 : m2 - rne_div(m1 * m1, 8192)));
    f[10] = FEATURE_W'(rq(e3, e5, 15));
    f[11] = FEATURE_W'(rq(seed_et, e3, 15));
    f[12] = FEATURE_W'(block_max);
    f[13] = FEATURE_W'((eta < 12) ? 11 - eta : eta - 12);
    f[14] = FEATURE_W'(fine);
    f[15] = FEATURE_W'(quality);
    return f;
  endfunction

  // CLOCK, RESET AND WATCHDOG
  longint unsigned cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: bench still running after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // PADDED INSTANCE
  // Its output equals the first instance's from PAD_EXTRA cycles before, except that a flush
  // also clears what sits in the extra stages.
  mzg_cand_t history[NUM_QUADS][PAD_EXTRA];
  longint unsigned last_flush_cycle = 0;
  int padded_checked = 0;
  int padded_failed = 0;

  always @(negedge clk) begin
    if (rst_n && cycle > PAD_EXTRA) begin
      for (int q = 0; q < NUM_QUADS; q++) begin
        if (last_flush_cycle != 0 && cycle <= last_flush_cycle + PAD_EXTRA) begin
          if (cand_padded[q].active !== 1'b0 || cand_padded[q].valid !== 1'b0) begin
            padded_failed++;
          end
        end else if (cand_padded[q] !== history[q][PAD_EXTRA-1]) begin
          padded_failed++;
        end
        padded_checked++;
      end
    end
    for (int q = 0; q < NUM_QUADS; q++) begin
      for (int i = PAD_EXTRA - 1; i > 0; i--) begin
        history[q][i] = history[q][i-1];
      end
      history[q][0] = cand[q];
    end
  end

  // SCOREBOARD
  mzg_cand_t expected[NUM_QUADS][longint unsigned];
  int passed;
  int failed;
  int seen_valid;
  int seen_empty;
  int seen_sat[NUM_FEATURES];
  int seen_one;
  int seen_eighths;
  int flushed_slots;
  int met_flush_events;

  function automatic void fail(string what);
    failed++;
    if (failed <= MAX_REPORTS) begin
      $error("%s", what);
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      for (int q = 0; q < NUM_QUADS; q++) begin
        if (expected[q].exists(cycle)) begin
          if (cand[q] !== expected[q][cycle]) begin
            fail($sformatf(
                 "lane %0d cycle %0d slot %0d: got %p, expected %p",
                 q,
                 cycle,
                 expected[q][cycle].slot,
                 cand[q],
                 expected[q][cycle]
                 ));
            for (int i = 0; i < NUM_FEATURES; i++) begin
              if (cand[q].features[i] !== expected[q][cycle].features[i] && failed <= MAX_REPORTS) begin
                $display("  feature %0d: got %0d, expected %0d", i, cand[q].features[i],
                         expected[q][cycle].features[i]);
              end
            end
          end else begin
            passed++;
            if (cand[q].valid) begin
              seen_valid++;
              for (int i = 0; i < NUM_FEATURES; i++) begin
                seen_sat[i] += (cand[q].features[i] == FEATURE_W'(FEATURE_MAX));
              end
              seen_one += (cand[q].features[11] == FEATURE_W'(1 << 15));
              seen_eighths += (cand[q].features[4][2:0] != '0);
            end else begin
              seen_empty++;
            end
          end
          expected[q].delete(cycle);
        end else if (cand[q].active !== 1'b0 || cand[q].valid !== 1'b0) begin
          fail($sformatf("lane %0d cycle %0d: candidate outside a crossing", q, cycle));
        end
      end
    end
  end

  // CROSSING BUILDERS
  function automatic void new_crossing();
    for (int e = 0; e < rows; e++) begin
      for (int p = 0; p < cols; p++) begin
        grid_model[e][p] = '0;
      end
    end
    for (int q = 0; q < NUM_QUADS; q++) begin
      seed_count[q] = 0;
      for (int n = 0; n < MAX_SEEDS; n++) begin
        seed_model[q][n] = '0;
      end
    end
  endfunction

  function automatic void set_tower(int eta, int phi, int et, int had = 0, int fine = 0,
                                    int quality = 0);
    mzg_ctower_t t;
    t.et = CAL_ET_W'(et);
    t.had = HAD_W'(had);
    t.fine_grain = 1'(fine);
    t.quality = QUAL_W'(quality);
    grid_model[eta][(phi+PHI_COLS)%PHI_COLS] = t;
  endfunction

  // One tower value over the 5x5 around (eta, phi), inside the grid
  function automatic void fill_window(int eta, int phi, int et, int had = 0, int fine = 0,
                                      int quality = 0);
    for (int de = -half; de <= half; de++) begin
      for (int dp = -half; dp <= half; dp++) begin
        if (eta + de >= 0 && eta + de < ETA_ROWS) begin
          set_tower(eta + de, phi + dp, et, had, fine, quality);
        end
      end
    end
  endfunction

  // Zero the 3x3 around (eta, phi)
  function automatic void clear_core(int eta, int phi);
    for (int de = -1; de <= 1; de++) begin
      for (int dp = -1; dp <= 1; dp++) begin
        set_tower(eta + de, phi + dp, 0);
      end
    end
  endfunction

  function automatic mzg_ctower_t random_tower();
    mzg_ctower_t t;
    int pick;
    pick = $urandom_range(99);
    t = '0;
    if (pick < 35) begin
      t.et = '0;
    end else if (pick < 65) begin
      t.et = CAL_ET_W'($urandom_range(1, 40));
    end else if (pick < 90) begin
      t.et = CAL_ET_W'($urandom_range(1, ET_MAX));
    end else begin
      t.et = CAL_ET_W'(ET_MAX);
    end
    t.had = HAD_W'($urandom_range(7));
    t.fine_grain = 1'($urandom_range(1));
    t.quality = ($urandom_range(9) == 0) ? QUAL_W'($urandom_range(1, 3)) : '0;
    return t;
  endfunction

  function automatic void random_grid();
    for (int e = 0; e < rows; e++) begin
      for (int p = 0; p < cols; p++) begin
        grid_model[e][p] = random_tower();
      end
    end
  endfunction

  // The seed takes its ET from the grid, which must be at least 1
  function automatic void add_seed(int eta, int phi);
    int q;
    q = phi / QUAD_COLS;
    if (grid_model[eta][phi].et == '0) begin
      grid_model[eta][phi].et = CAL_ET_W'($urandom_range(1, ET_MAX));
    end
    seed_model[q][seed_count[q]].valid = 1'b1;
    seed_model[q][seed_count[q]].eta = ETA_W'(eta);
    seed_model[q][seed_count[q]].phi = PHI_W'(phi);
    seed_model[q][seed_count[q]].et = grid_model[eta][phi].et;
    seed_count[q]++;
  endfunction

  // DIRECTED CROSSINGS
  function automatic void crossing_isolated();
    set_tower(10, 3, 100);
    add_seed(10, 3);
    set_tower(5, 12, 1, 7, 1, 1);
    add_seed(5, 12);
    set_tower(20, 20, ET_MAX, 3);
    add_seed(20, 20);
  endfunction

  function automatic void crossing_isolation();
    // soft seed in a saturated ring, isolation far above 255
    fill_window(6, 4, ET_MAX, 2);
    clear_core(6, 4);
    set_tower(6, 4, 2);
    add_seed(6, 4);
    // 3x3 sums of 257 and 300 under a full ring, just under and well under the limit
    fill_window(12, 12, ET_MAX, 1);
    clear_core(12, 12);
    set_tower(12, 12, 257);
    add_seed(12, 12);
    fill_window(12, 20, ET_MAX, 5);
    clear_core(12, 20);
    set_tower(12, 20, 100);
    set_tower(11, 20, 100);
    set_tower(12, 21, 100);
    add_seed(12, 20);
  endfunction

  function automatic void crossing_saturated();
    fill_window(12, 4, ET_MAX, 7, 1, 3);
    add_seed(12, 4);
    fill_window(1, 12, ET_MAX, 7, 1, 3);
    add_seed(1, 12);
    fill_window(22, 20, ET_MAX, 7, 0, 2);
    add_seed(22, 20);
    // a few saturated towers inside otherwise ordinary sums
    fill_window(10, 28, 37, 4);
    set_tower(9, 27, ET_MAX, 6);
    set_tower(12, 30, ET_MAX, 1);
    set_tower(10, 28, ET_MAX, 7);
    add_seed(10, 28);
  endfunction

  // Seeds at eta 0 and 23, at the phi wrap and on both edges of each quadrant
  localparam int EDGE_SEEDS = 14;
  localparam int EDGE_ETA[EDGE_SEEDS] = '{0, 23, 0, 23, 5, 7, 9, 14, 18, 2, 8, 20, 1, 22};
  localparam int EDGE_PHI[EDGE_SEEDS] = '{2, 9, 16, 30, 0, 31, 8, 23, 7, 15, 16, 24, 1, 30};

  function automatic void crossing_edges();
    random_grid();
    for (int i = 0; i < EDGE_SEEDS; i++) begin
      add_seed(EDGE_ETA[i], EDGE_PHI[i]);
    end
  endfunction

  function automatic void crossing_equal();
    fill_window(8, 3, 100, 2, 1);
    add_seed(8, 3);
    fill_window(15, 11, ET_MAX, 0);
    add_seed(15, 11);
    fill_window(0, 19, 50, 4);
    add_seed(0, 19);
    fill_window(23, 24, 7, 1);
    add_seed(23, 24);
  endfunction

  // Fixed seed positions a quadrant, covering eta 0 and 23 and both quadrant edges
  localparam int SEED_ETA[MAX_SEEDS] = '{0, 23, 12, 1, 22, 6, 17, 11, 3};
  localparam int SEED_PHI[MAX_SEEDS] = '{0, 7, 3, 5, 1, 6, 2, 4, 0};

  function automatic void crossing_random(int seeds_a_quadrant[NUM_QUADS]);
    random_grid();
    for (int q = 0; q < NUM_QUADS; q++) begin
      for (int n = 0; n < seeds_a_quadrant[q]; n++) begin
        add_seed(SEED_ETA[n], QUAD_COLS * q + SEED_PHI[n]);
      end
    end
  endfunction

  // CROSSING SEQUENCE
  // Directed crossings first, then random ones. A flush lands inside one near the end, and a
  // later event meets a flush of its own while the crossing ahead of it is still in its slots.
  localparam int NUM_DIRECTED = 7;
  localparam int FIRST_RANDOM = NUM_DIRECTED;
  localparam int FLUSHED = FIRST_RANDOM + RANDOM_CROSSINGS + 1;
  localparam int MET_FLUSH = FLUSHED + 3;
  localparam int NUM_CROSSINGS = MET_FLUSH + 2;

  function automatic void build_crossing(int index);
    int counts[NUM_QUADS];
    new_crossing();
    for (int q = 0; q < NUM_QUADS; q++) begin
      counts[q] = ($urandom_range(3) == 0) ? $urandom_range(MAX_SEEDS) : MAX_SEEDS;
    end
    case (index)
      0: crossing_isolated();
      1: crossing_isolation();
      2: crossing_saturated();
      3: crossing_edges();
      4: crossing_equal();
      5: crossing_random('{MAX_SEEDS, MAX_SEEDS, MAX_SEEDS, MAX_SEEDS});
      6: crossing_random('{0, 1, 5, MAX_SEEDS});
      default: crossing_random(counts);
    endcase
  endfunction

  // Idle cycles after the event of a crossing; nine cycles apart is back to back
  function automatic int gap_after(int index);
    if (index == FIRST_RANDOM - 1 || index == FLUSHED - 2) begin
      return MAX_SEEDS + 20;
    end
    return MAX_SEEDS;
  endfunction

  // DRIVER
  // The cluster event of the crossing held in the model
  function automatic void drive_event();
    cluster = '0;
    cluster.valid = 1'b1;
    cluster.tag = tag_model;
    for (int e = 0; e < rows; e++) begin
      for (int p = 0; p < cols; p++) begin
        cluster.grid[e][p] = grid_model[e][p];
      end
    end
    for (int q = 0; q < NUM_QUADS; q++) begin
      for (int n = 0; n < MAX_SEEDS; n++) begin
        cluster.seeds[q][n] = seed_model[q][n];
      end
    end
  endfunction

  // Drive the crossing for one cycle and book its 36 slots at event + slot + STAGES.
  task automatic send_crossing();
    mzg_cand_t c;
    @(negedge clk);
    drive_event();
    for (int q = 0; q < NUM_QUADS; q++) begin
      for (int n = 0; n < MAX_SEEDS; n++) begin
        c = '0;
        c.active = 1'b1;
        c.slot = SLOT_W'(n);
        c.tag = tag_model;
        if (seed_model[q][n].valid) begin
          c.valid = 1'b1;
          c.eta = seed_model[q][n].eta;
          c.phi = seed_model[q][n].phi;
          c.features = ref_features(int'(seed_model[q][n].eta), int'(seed_model[q][n].phi));
        end
        expected[q][cycle+STAGES+n] = c;
      end
    end
    tag_model = (tag_model == TAG_W'(ORBIT_LEN_RESET - 1)) ? '0 : tag_model + 1'b1;
  endtask

  // The event meets the flush, so no slot of it is booked and every later slot is dropped
  task automatic send_in_flush();
    @(negedge clk);
    drive_event();
    timing.flush = 1'b1;
    drop_booked();
    met_flush_events++;
    @(negedge clk);
    cluster.valid = 1'b0;
    timing.flush = 1'b0;
    last_flush_cycle = cycle;
  endtask

  function automatic void drop_booked();
    longint unsigned key;
    longint unsigned dropped[$];
    for (int q = 0; q < NUM_QUADS; q++) begin
      dropped = {};
      if (expected[q].first(key)) begin
        do begin
          if (key > cycle) begin
            dropped.push_back(key);
          end
        end while (expected[q].next(
            key
        ));
      end
      foreach (dropped[i]) begin
        expected[q].delete(dropped[i]);
      end
      flushed_slots += dropped.size();
    end
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      cluster.valid = 1'b0;
    end
  endtask

  // A flush pulse clears every slot that has not left the lanes
  task automatic flush_pulse();
    @(negedge clk);
    cluster.valid = 1'b0;
    timing.flush  = 1'b1;
    drop_booked();
    @(negedge clk);
    timing.flush = 1'b0;
    last_flush_cycle = cycle;
  endtask

  // STIMULUS
  initial begin
    for (int i = 0; i < TABLE_SIZE; i++) begin
      seed_table[i] = rne_div(longint'(1) << 30, 1024 + i);
    end
    passed = 0;
    failed = 0;
    seen_valid = 0;
    seen_empty = 0;
    seen_one = 0;
    seen_eighths = 0;
    flushed_slots = 0;
    met_flush_events = 0;
    for (int i = 0; i < NUM_FEATURES; i++) begin
      seen_sat[i] = 0;
    end
    tag_model = '0;
    rst_n = 1'b0;
    timing = '0;
    cluster = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    timing.running = 1'b1;
    timing.orbit_len = TAG_W'(ORBIT_LEN_RESET);
    timing.align_depth = WORD_IDX_W'(MAX_SKEW);
    idle(4);

    for (int i = 0; i < NUM_CROSSINGS; i++) begin
      build_crossing(i);
      if (i == MET_FLUSH) begin
        send_in_flush();
      end else begin
        send_crossing();
      end
      if (i == FLUSHED) begin
        idle(FLUSH_DELAY);
        flush_pulse();
        idle(3);
      end else begin
        idle(gap_after(i) - 1);
      end
    end
    idle(STAGES + MAX_SEEDS + 4);

    for (int q = 0; q < NUM_QUADS; q++) begin
      if (expected[q].size() != 0) begin
        fail($sformatf("lane %0d: %0d candidates never seen", q, expected[q].size()));
      end
    end
    $display("every slot checked at cluster event + slot + %0d", STAGES);
    $display("candidates with a seed: %0d, empty slots: %0d, seed over 3x3 at 1.0: %0d",
             seen_valid, seen_empty, seen_one);
    $display("saturated features 2, 3, 4, 5: %0d, %0d, %0d, %0d", seen_sat[2], seen_sat[3],
             seen_sat[4], seen_sat[5]);
    $display("5x5 hadronic sums off a whole count: %0d", seen_eighths);
    $display("slots dropped by the flush: %0d, events that met the flush: %0d", flushed_slots,
             met_flush_events);
    $display("padded instance (%0d stages): %0d lane cycles compared, %0d mismatches",
             CFG_PADDED.feature_stages, padded_checked, padded_failed);
    if (padded_failed != 0) begin
      fail("padded instance differs from the delayed candidates");
    end
    if (seen_sat[2] == 0 || seen_sat[3] == 0 || seen_sat[4] == 0 || seen_sat[5] == 0
        || seen_one == 0 || seen_eighths == 0
        || flushed_slots == 0 || met_flush_events == 0) begin
      fail("a directed limit case was not reached");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "feature builder test failed");
    end
    $finish;
  end

  // COVER POINTS
  // Only the 5x5 sum, both hadronic sums and the isolation ratio can reach 0xFFFF. The other
  // features are bounded below it, and a part over its whole is at most 32768.
  logic [NUM_FEATURES-1:0] cover_saturated;
  logic [NUM_FEATURES-1:0] cover_unity;

  always_comb begin
    cover_saturated = '0;
    cover_unity     = '0;
    for (int q = 0; q < NUM_QUADS; q++) begin
      if (cand[q].valid) begin
        for (int i = 0; i < NUM_FEATURES; i++) begin
          if (cand[q].features[i] == 16'hFFFF) cover_saturated[i] = 1'b1;
          if (cand[q].features[i] == 16'd32768) cover_unity[i] = 1'b1;
        end
      end
    end
  end

  cp_features_e5_saturated: cover property (@(posedge clk) cover_saturated[2]);
  cp_features_h3_saturated: cover property (@(posedge clk) cover_saturated[3]);
  cp_features_h5_saturated: cover property (@(posedge clk) cover_saturated[4]);
  cp_features_isolation_saturated: cover property (@(posedge clk) cover_saturated[5]);
  cp_features_e3_over_e5_unity: cover property (@(posedge clk) cover_unity[10]);
  cp_features_seed_over_e3_unity: cover property (@(posedge clk) cover_unity[11]);

endmodule
