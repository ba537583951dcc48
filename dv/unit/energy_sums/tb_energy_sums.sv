// Self-checking testbench of the energy sums against a reference written from the specification.
module tb_energy_sums
  import mzg_pkg::*;
  import sums_ref_pkg::*;
#(
    // Stage counts that move the sums' delay line, for runs outside the default configuration
    parameter int unsigned FEATURE_STAGES = MZG_CFG_DEFAULT.feature_stages,
    parameter int unsigned SUMS_STAGES    = MZG_CFG_DEFAULT.sums_stages
);

  localparam mzg_cfg_t CFG = '{
      num_trees: MZG_CFG_DEFAULT.num_trees,
      tree_depth: MZG_CFG_DEFAULT.tree_depth,
      leaf_w: MZG_CFG_DEFAULT.leaf_w,
      seeds_per_quad: MZG_CFG_DEFAULT.seeds_per_quad,
      rx_stages: MZG_CFG_DEFAULT.rx_stages,
      align_stages: MZG_CFG_DEFAULT.align_stages,
      calib_stages: MZG_CFG_DEFAULT.calib_stages,
      cluster_stages: MZG_CFG_DEFAULT.cluster_stages,
      feature_stages: FEATURE_STAGES,
      tree_stages: MZG_CFG_DEFAULT.tree_stages,
      sorter_stages: MZG_CFG_DEFAULT.sorter_stages,
      sums_stages: SUMS_STAGES,
      framer_stages: MZG_CFG_DEFAULT.framer_stages,
      jet_stages: MZG_CFG_DEFAULT.jet_stages,
      pileup_stages: MZG_CFG_DEFAULT.pileup_stages,
      subtract_stages: MZG_CFG_DEFAULT.subtract_stages
  };
  localparam int unsigned LATENCY = (CFG.seeds_per_quad - 1) + CFG.feature_stages
                                  + CFG.tree_stages + CFG.sorter_stages;
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam int EVENT_OFFSET = FRAME_WORDS - 1 + int'(cluster_event_delay(CFG));

  typedef struct {
    longint    due;
    mzg_sums_t sums;
    logic      dropped;
    string     columns;  // column sums for the missing-ET accuracy file
  } expect_t;

  typedef struct {
    mzg_cluster_t         event_data;
    expect_t              x;
    logic [CAL_ET_W-1:0]  noise_thr;
    logic [CAL_ET_W-1:0]  ht_thr;
    int                   thr_at;     // cycle after phase 0 in which the thresholds change
  } pending_t;

  // CLOCK, RESET AND DUT
  logic                        clk;
  logic                        rst_n;
  mzg_timing_t                 timing;
  mzg_cluster_t                cluster;
  logic         [CAL_ET_W-1:0] noise_thr;
  logic         [CAL_ET_W-1:0] ht_thr;
  mzg_sums_t                   sums;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  mzg_energy_sums #(
      .CFG  (CFG),
      .req_t(mzg_cluster_t),
      .rsp_t(mzg_sums_t)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .timing_i   (timing),
      .cluster_i  (cluster),
      .noise_thr_i(noise_thr),
      .ht_thr_i   (ht_thr),
      .sums_o     (sums)
  );

  // DRIVER AND MONITOR
  sums_crossing             ev;
  longint                   cycle;
  expect_t                  expected [$];
  int                       passed;
  int                       failed;
  int                       dump_fd;
  logic         [TAG_W-1:0] next_tag;
  int                       met_flush_events = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic idle_inputs();
    cluster.valid = 1'b0;
    // Everything but the event cycle is noise that the unit must ignore
    cluster.tag = TAG_W'($urandom);
    cluster.grid = sums_crossing::noise_grid();
  endtask

  // TIMING
  // Crossing counters like the control block's. A marker requested in cycle m makes cycle m+1
  // phase 0 of crossing 0, with a flush when timing already runs. Reset stops them.
  bit marker_request = 1'b0;
  int marker_depth = MAX_SKEW;

  always @(posedge clk) begin
    timing.flush <= marker_request && timing.running && rst_n;
    timing.resync <= 1'b0;
    timing.orbit_len <= TAG_W'(ORBIT_LEN_RESET);
    if (!rst_n) begin
      timing.running <= 1'b0;
      timing.phase <= '0;
      timing.crossing <= '0;
      timing.crossing_start <= 1'b0;
    end else if (marker_request) begin
      timing.running <= 1'b1;
      timing.phase <= '0;
      timing.crossing <= '0;
      timing.crossing_start <= 1'b1;
      timing.align_depth <= WORD_IDX_W'(marker_depth);
    end else if (timing.running) begin
      timing.phase <= (timing.phase == PHASE_W'(FRAME_WORDS - 1)) ? '0 : timing.phase + 1'b1;
      timing.crossing_start <= timing.phase == PHASE_W'(FRAME_WORDS - 1);
      if (timing.phase == PHASE_W'(FRAME_WORDS - 1)) begin
        timing.crossing <= (timing.crossing == TAG_W'(ORBIT_LEN_RESET - 1)) ? '0 :
            timing.crossing + 1'b1;
      end
    end
    marker_request <= 1'b0;
  end

  task automatic marker(int depth);
    marker_depth = depth;
    marker_request = 1'b1;
    @(negedge clk);
  endtask

  // EVENT SCHEDULE
  // At phase 0 of a crossing the next queued event takes the crossing's number, the thresholds
  // take its values in the cycle it names, and the event is sent where the cluster finder
  // sends it. In every other cycle the thresholds are noise unless an event holds them.
  pending_t pending[$];
  mzg_cluster_t event_at[longint];
  longint thr_change_cycle = -1;
  logic [CAL_ET_W-1:0] thr_change_noise;
  logic [CAL_ET_W-1:0] thr_change_ht;
  int thr_noise_window = 1;

  always @(negedge clk) begin
    pending_t item;
    longint event_cycle;
    idle_inputs();
    if (thr_noise_window != 0) begin
      noise_thr = CAL_ET_W'($urandom);
      ht_thr    = CAL_ET_W'($urandom);
    end
    if (cycle == thr_change_cycle) begin
      noise_thr = thr_change_noise;
      ht_thr    = thr_change_ht;
    end
    // The cluster finder still sends an event that meets the flush, and the unit drops it.
    if (timing.flush) begin
      if (event_at.exists(cycle)) met_flush_events++;
      foreach (event_at[c]) if (c > cycle) event_at.delete(c);
      foreach (expected[i]) if (expected[i].due > cycle) expected[i].dropped = 1'b1;
    end
    if (rst_n && timing.running && timing.crossing_start && pending.size() != 0) begin
      item = pending.pop_front();
      item.event_data.tag = timing.crossing;
      item.x.sums.tag = timing.crossing;
      event_cycle = cycle + longint'(timing.align_depth) + EVENT_OFFSET;
      item.x.due = event_cycle + LATENCY;
      if (item.thr_at == 0) begin
        noise_thr = item.noise_thr;
        ht_thr    = item.ht_thr;
      end else begin
        // The crossing takes what the thresholds hold now and the change lands later. The
        // test is still waiting in send_event, so ev is this event.
        ev.noise_thr = int'(noise_thr);
        ev.ht_thr = int'(ht_thr);
        item.x.sums = ev.reference(timing.crossing);
        ev.noise_thr = int'(item.noise_thr);
        ev.ht_thr = int'(item.ht_thr);
        thr_change_cycle = cycle + item.thr_at;
        thr_change_noise = item.noise_thr;
        thr_change_ht = item.ht_thr;
      end
      expected.push_back(item.x);
      event_at[event_cycle] = item.event_data;
    end
    if (event_at.exists(cycle)) begin
      cluster = event_at[cycle];
      event_at.delete(cycle);
    end
  end

  // Queues one cluster event of ev and returns once a crossing has taken it
  task automatic send_event(int thr_at = 0);
    pending_t item;
    item.event_data           = '0;
    item.event_data.valid     = 1'b1;
    item.event_data.grid      = ev.packed_grid();
    item.event_data.seeds     = '1;
    item.event_data.overflow  = ev.overflow;
    item.event_data.unlocked  = ev.unlocked;
    item.event_data.bad_frame = ev.bad_frame;
    item.noise_thr            = CAL_ET_W'(ev.noise_thr);
    item.ht_thr               = CAL_ET_W'(ev.ht_thr);
    item.thr_at               = thr_at;
    item.x.sums               = ev.reference(next_tag);
    item.x.dropped            = 1'b0;
    item.x.columns            = "";
    if (dump_fd != 0) begin
      for (int c = 0; c < PHI_COLS; c++) begin
        item.x.columns = {item.x.columns, $sformatf(" %0d", ev.column[c])};
      end
    end
    pending.push_back(item);
    wait (pending.size() == 0);
    @(negedge clk);
  endtask

  task automatic check_field(string name, longint seen, longint want, logic [TAG_W-1:0] tag);
    if (seen != want) begin
      failed++;
      $error("tag %0d %s: expected %0d, seen %0d", tag, name, want, seen);
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      while (expected.size() > 0 && expected[0].dropped) void'(expected.pop_front());
      if (sums.valid) begin
        if (expected.size() == 0) begin
          failed++;
          $error("cycle %0d: sums valid with nothing expected", cycle);
        end else begin
          expect_t x;
          x = expected.pop_front();
          check_field("latency", cycle - (x.due - LATENCY), LATENCY, x.sums.tag);
          check_field("tag", sums.tag, x.sums.tag, x.sums.tag);
          check_field("total ET", sums.total_et, x.sums.total_et, x.sums.tag);
          check_field("HT", sums.ht, x.sums.ht, x.sums.tag);
          check_field("MET", sums.met, x.sums.met, x.sums.tag);
          check_field("MET phi", sums.met_phi, x.sums.met_phi, x.sums.tag);
          check_field("overflow", sums.cluster_overflow, x.sums.cluster_overflow, x.sums.tag);
          check_field("unlocked", sums.unlocked, x.sums.unlocked, x.sums.tag);
          check_field("bad frame", sums.bad_frame, x.sums.bad_frame, x.sums.tag);
          if (sums == x.sums) passed++;
          // The accuracy file takes the missing ET as the unit computed it
          if (dump_fd != 0) begin
            $fwrite(dump_fd, "%0d%s %0d %0d\n", sums.tag, x.columns, sums.met, sums.met_phi);
          end
        end
      end else if (expected.size() > 0 && expected[0].due < cycle) begin
        failed++;
        $error("cycle %0d: sums of tag %0d missing", cycle, expected[0].sums.tag);
        void'(expected.pop_front());
      end
    end
  end

  // A re-timing marker in the current cycle, whose flush drops every event in the unit
  task automatic flush_now(int depth);
    marker(depth);
  endtask

  // A marker timed so that its flush meets the cluster event of the crossing just queued
  task automatic flush_on_event(int depth);
    longint event_cycle;
    ev.make_random();
    send_event();
    void'(event_at.last(event_cycle));
    while (cycle < event_cycle - 1) @(negedge clk);
    marker(depth);
  endtask

  task automatic drain();
    wait (pending.size() == 0);
    repeat (MAX_SKEW + EVENT_OFFSET + LATENCY + 2) @(negedge clk);
    if (expected.size() != 0) begin
      failed++;
      $error("%0d sums still expected after draining", expected.size());
      expected.delete();
    end
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles without finishing", WATCHDOG_CYCLES);
  end

  // TESTS
  task automatic test_constants();
    for (int c = 0; c < PHI_COLS; c++) begin
      check_field($sformatf("cos %0d", c), longint'(mzg_sums_pkg::TRIG_COS[c]),
                  sums_crossing::cos_ref[c], 0);
      check_field($sformatf("sin %0d", c), longint'(mzg_sums_pkg::TRIG_SIN[c]),
                  sums_crossing::sin_ref[c], 0);
    end
    for (int i = 0; i < 16; i++) begin
      check_field($sformatf("atan %0d", i), longint'(mzg_sums_pkg::CORDIC_ATAN[i]),
                  sums_crossing::atan_ref[i], 0);
    end
    check_field("gain", longint'(mzg_sums_pkg::CORDIC_GAIN), sums_crossing::gain_ref, 0);
    passed++;
  endtask

  // Spreads a column sum over towers of at most 4095 from eta 0 up
  task automatic fill_column(int column, int unsigned total);
    for (int e = 0; e < ETA_ROWS && total > 0; e++) begin
      ev.et[e][column] = (total > MAX_ET) ? MAX_ET : total;
      total -= ev.et[e][column];
    end
  endtask

  task automatic test_directed();

    // Empty grid
    ev.clear();
    send_event();

    // One tower in each column, each eta
    for (int c = 0; c < PHI_COLS; c++) begin
      ev.clear();
      ev.et[(c*5)%ETA_ROWS][c] = 100 + 97 * c;
      ev.random_flags();
      send_event();
    end

    // Towers below, at and above the thresholds
    ev.clear();
    ev.noise_thr = 300;
    ev.ht_thr    = 1000;
    ev.et[0][0]  = 299;
    ev.et[1][0]  = 300;
    ev.et[2][0]  = 301;
    ev.et[3][9]  = 999;
    ev.et[4][9]  = 1000;
    ev.et[5][9]  = 1001;
    ev.et[23][31] = 1;
    send_event();
    ev.noise_thr = 4095;
    ev.ht_thr    = 4095;
    ev.et[7][17] = 4095;
    ev.et[8][17] = 4094;
    send_event();
    ev.noise_thr = 0;
    ev.ht_thr    = 0;
    send_event();

    // Total ET at 65535 and one count above
    ev.clear();
    for (int e = 0; e < 16; e++) ev.et[e][3] = 4095;
    ev.et[20][3] = 15;
    send_event();
    ev.et[20][3] = 16;
    send_event();

    // Whole grid saturated, and the largest vector
    ev.clear();
    for (int e = 0; e < ETA_ROWS; e++) begin
      for (int c = 0; c < PHI_COLS; c++) ev.et[e][c] = MAX_ET;
    end
    send_event();
    for (int first = 0; first < PHI_COLS; first += 5) begin
      ev.clear();
      for (int e = 0; e < ETA_ROWS; e++) begin
        for (int c = 0; c < PHI_COLS / 2; c++) ev.et[e][(first+c)%PHI_COLS] = MAX_ET;
      end
      send_event();
    end

    // 21.731 GeV: 40 counts in column 0 and 17 in column 8
    ev.clear();
    ev.et[11][0] = 40;
    ev.et[12][8] = 17;
    send_event();

    // Ties when Ex or Ey is scaled to 1/64 GeV
    for (int c = 0; c < PHI_COLS; c++) begin
      for (int e = 256; e <= 1536; e += 256) begin
        ev.clear();
        ev.et[c%ETA_ROWS][c] = e;
        send_event();
      end
    end

    // Ties in the final rounding of the magnitude, X = 2^18 rounding down and 3 * 2^18 up
    ev.clear();
    fill_column(6, 980);
    fill_column(21, 5932);
    send_event();
    ev.clear();
    fill_column(28, 17203);
    fill_column(15, 2842);
    send_event();

    // Vectors on each axis and diagonal, where the CORDIC starts on a boundary
    for (int c = 0; c < PHI_COLS; c += 4) begin
      ev.clear();
      ev.et[6][c]                       = 500;
      ev.et[6][(c+PHI_COLS-1)%PHI_COLS] = 500;
      send_event();
    end
    drain();
  endtask

  task automatic test_random(int count);
    repeat (count) begin
      ev.make_random();
      send_event();
    end
    drain();
  endtask

  task automatic test_flush();
    for (int k = 0; k < 12; k++) begin
      repeat (4 + k % 5) begin
        ev.make_random();
        send_event();
      end
      repeat (k) @(negedge clk);
      flush_now((k * 5) % (MAX_SKEW + 1));
      repeat (3) begin
        ev.make_random();
        send_event();
      end
    end
    for (int k = 0; k < 4; k++) begin
      flush_on_event((k * 7) % (MAX_SKEW + 1));
      repeat (2) begin
        ev.make_random();
        send_event();
      end
    end
    drain();
    $display("events that met the flush: %0d", met_flush_events);
    if (met_flush_events == 0) begin
      failed++;
      $error("no cluster event met a flush");
    end
    passed++;
  endtask

  // The thresholds seen in cycle P(N) are the ones crossing N uses. Changing them in P(N)
  // stands for a write completing in P(N)-1, changing them later for one completing in P(N)
  // or after, which the next crossing sees.
  task automatic test_threshold_carry();
    for (int depth = 0; depth <= MAX_SKEW; depth += 4) begin
      drain();
      marker(depth);
      thr_noise_window = 0;
      for (int k = 0; k < 60; k++) begin
        ev.make_random();
        send_event((k < FRAME_WORDS) ? k : $urandom_range(0, FRAME_WORDS - 1));
      end
      drain();
      thr_noise_window = 1;
    end
    passed++;
  endtask

  task automatic test_reset();
    repeat (5) begin
      ev.make_random();
      send_event();
    end
    #3;
    rst_n = 1'b0;
    expected.delete();
    event_at.delete();
    #1;
    if (sums.valid !== 1'b0 || sums !== '0) begin
      failed++;
      $error("sums not cleared by reset: %p", sums);
    end
    // An event during reset must leave no trace
    @(negedge clk);
    event_at[cycle+1] = '0;
    event_at[cycle+1].valid = 1'b1;
    @(negedge clk);
    @(negedge clk);
    if (sums !== '0) begin
      failed++;
      $error("sums not held clear in reset");
    end
    // Timing is established again after the reset
    rst_n = 1'b1;
    marker($urandom_range(0, MAX_SKEW));
    repeat (5) begin
      ev.make_random();
      send_event();
    end
    drain();
    passed++;
  endtask

  task automatic test_accuracy(int count);
    ev.clear();
    ev.et[11][0] = 40;
    ev.et[12][8] = 17;
    send_event();
    // Largest relative error of the CORDIC found near 20 GeV, 0.84 %
    ev.clear();
    ev.et[3][0]  = 16;
    ev.et[9][22] = 44;
    send_event();
    for (int c = 0; c < PHI_COLS; c++) begin
      for (int e = 40; e <= 50; e++) begin
        ev.clear();
        ev.et[(c+e)%ETA_ROWS][c] = e;
        send_event();
      end
      for (int e = 60; e <= 4095; e = e * 3 / 2) begin
        ev.clear();
        ev.et[c%ETA_ROWS][c] = e;
        send_event();
      end
    end
    repeat (count) begin
      ev.make_accuracy();
      send_event();
    end
    drain();
  endtask

  initial begin
    string dump_name;
    int    random_count;
    sums_crossing::init_constants();
    ev           = new();
    cycle        = 0;
    passed       = 0;
    failed       = 0;
    dump_fd      = 0;
    next_tag     = '0;
    timing       = '0;
    random_count = 400;
    void'($value$plusargs("random=%d", random_count));
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    marker(MAX_SKEW);

    if ($value$plusargs("met_dump=%s", dump_name)) begin
      int accuracy_count;
      accuracy_count = 4000;
      void'($value$plusargs("met_events=%d", accuracy_count));
      dump_fd = $fopen(dump_name, "w");
      if (dump_fd == 0) $fatal(1, "cannot open %s", dump_name);
      test_accuracy(accuracy_count);
      $fclose(dump_fd);
      dump_fd = 0;
    end else begin
      test_constants();
      test_directed();
      test_random(random_count);
      test_flush();
      test_threshold_carry();
      test_reset();
    end

    $display("latency %0d cycles from the cluster event", LATENCY);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "energy sums bench failed");
    $finish;
  end

endmodule
