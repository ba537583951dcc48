// Self-checking testbench of the jet finder against a reference written from the specification.
module tb_jet;
  import mzg_pkg::*;
  import jet_ref_pkg::*;

  localparam mzg_cfg_t CFG = MZG_CFG_DEFAULT;
  localparam int LATENCY = int'(sort_ready_delay(CFG));
  localparam int EVENT_OFFSET = FRAME_WORDS - 1 + int'(cluster_event_delay(CFG));
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam int EVENT_BITS = $bits(mzg_cluster_t);
  localparam int NOISE_WORDS = (EVENT_BITS + 31) / 32;

  typedef struct {
    int seed_thr;
    bit pu_en;
    int ht_thr;
  } registers_t;

  // Position and own ET of a generated jet for the pileup measurement
  typedef struct {
    bit    active;
    string kind;
    int    mean;
    int    eta;
    int    phi;
    int    own;
  } probe_t;

  typedef struct {
    jet_crossing x;
    registers_t  values;
    int          reg_at;  // cycle after phase 0 in which the registers take values
    string       name;
    probe_t      probe;
  } pending_t;

  typedef struct {
    longint      due;
    mzg_jets_t   jets;
    bit          dropped;
    jet_crossing x;
    registers_t  used;
    string       name;
    probe_t      probe;
  } expect_t;

  // CLOCK, RESET AND DUT
  logic                        clk;
  logic                        rst_n;
  mzg_timing_t                 timing;
  mzg_cluster_t                cluster;
  logic         [CAL_ET_W-1:0] seed_thr;
  logic                        pu_en;
  logic         [   SUM_W-1:0] ht_thr;
  mzg_jets_t                   jets;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  mzg_jet_finder #(
      .CFG  (CFG),
      .req_t(mzg_cluster_t),
      .rsp_t(mzg_jets_t)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .timing_i  (timing),
      .cluster_i (cluster),
      .seed_thr_i(seed_thr),
      .pu_en_i   (pu_en),
      .ht_thr_i  (ht_thr),
      .jets_o    (jets)
  );

  longint cycle;
  int     passed;
  int     failed;
  int     dump_fd;
  int     test_seed;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles without finishing", WATCHDOG_CYCLES);
  end

  task automatic fail(string message);
    failed++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // PORT NOISE
  // Only valid, tag and the towers' ET of an event reach the jets, so every other bit of the
  // port is random, in events and between them.
  function automatic mzg_cluster_t noise_event();
    logic [32*NOISE_WORDS-1:0] bits;
    for (int k = 0; k < NOISE_WORDS; k++) bits[32*k+:32] = $urandom();
    return mzg_cluster_t'(bits[EVENT_BITS-1:0]);
  endfunction

  function automatic registers_t noise_registers();
    registers_t r;
    r.seed_thr = $urandom_range(1, MAX_ET);
    r.pu_en    = 1'($urandom());
    r.ht_thr   = $urandom_range(0, MAX_SUM);
    return r;
  endfunction

  task automatic drive_registers(registers_t r);
    seed_thr = CAL_ET_W'(r.seed_thr);
    pu_en    = r.pu_en;
    ht_thr   = SUM_W'(r.ht_thr);
  endtask

  // TIMING
  // Crossing counters like the control block's. A marker requested in cycle m makes cycle m+1
  // phase 0 of crossing 0, with a flush when timing already runs. Reset stops them.
  bit marker_request = 1'b0;
  int marker_depth = MAX_SKEW;
  int orbit_length = ORBIT_LEN_RESET;

  always @(posedge clk) begin
    timing.flush <= marker_request && timing.running && rst_n;
    timing.resync <= 1'b0;
    timing.orbit_len <= TAG_W'(orbit_length);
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
        timing.crossing <= (timing.crossing == TAG_W'(orbit_length - 1)) ? '0 :
            timing.crossing + 1'b1;
      end
    end
    marker_request <= 1'b0;
  end

  task automatic marker(int depth);
    marker_depth   = depth;
    marker_request = 1'b1;
    @(negedge clk);
  endtask

  // EVENT SCHEDULE
  // At phase 0 of a crossing the next queued crossing takes its number. The registers take
  // its values in that cycle or in the later cycle it names, and the reference uses what the
  // register ports hold in phase 0. The event is sent where the cluster finder sends it.
  pending_t     pending               [$];
  expect_t      expected              [$];
  mzg_cluster_t event_at              [longint];
  registers_t   register_at           [longint];
  bit           register_noise = 1'b1;
  int           met_flush = 0;
  int           flush_outputs = 0;
  int           flush_kept = 0;
  int           taken = 0;

  always @(negedge clk) begin
    pending_t item;
    expect_t  x;
    longint   event_cycle;
    cluster = noise_event();
    cluster.valid = 1'b0;
    if (register_noise) drive_registers(noise_registers());
    if (register_at.exists(cycle)) begin
      drive_registers(register_at[cycle]);
      register_at.delete(cycle);
    end
    // The cluster finder still sends an event that meets the flush, and the unit drops it.
    if (timing.flush) begin
      if (event_at.exists(cycle)) met_flush++;
      foreach (event_at[c]) if (c > cycle) event_at.delete(c);
      foreach (expected[i]) if (expected[i].due > cycle) expected[i].dropped = 1'b1;
    end
    if (rst_n && timing.running && timing.crossing_start && pending.size() != 0) begin
      item = pending.pop_front();
      if (item.reg_at == 0) drive_registers(item.values);
      else register_at[cycle+item.reg_at] = item.values;
      x.used.seed_thr = int'(seed_thr);
      x.used.pu_en = pu_en;
      x.used.ht_thr = int'(ht_thr);
      x.jets = item.x.reference(timing.crossing, x.used.seed_thr, x.used.pu_en, x.used.ht_thr);
      event_cycle = cycle + longint'(timing.align_depth) + EVENT_OFFSET;
      x.due = event_cycle + LATENCY;
      x.dropped = 1'b0;
      x.x = item.x;
      x.name = item.name;
      x.probe = item.probe;
      expected.push_back(x);
      event_at[event_cycle] = noise_event();
      event_at[event_cycle].valid = 1'b1;
      event_at[event_cycle].tag = timing.crossing;
      event_at[event_cycle].grid = item.x.packed_grid();
      taken++;
    end
    if (event_at.exists(cycle)) begin
      cluster = event_at[cycle];
      event_at.delete(cycle);
    end
  end

  // Queues a copy of x and returns at once
  task automatic queue(
      jet_crossing x, registers_t values, string name, int reg_at = 0,
      probe_t probe = '{active: 1'b0, kind: "", mean: 0, eta: 0, phi: 0, own: 0});
    pending_t item;
    item.x      = x.copy();
    item.values = values;
    item.reg_at = reg_at;
    item.name   = name;
    item.probe  = probe;
    pending.push_back(item);
  endtask

  // Queues a copy of x and returns once a crossing has taken it, so calls run back to back
  task automatic send(jet_crossing x, int seed_thr_value, bit pu_en_value, int ht_thr_value,
                      string name);
    registers_t values;
    values.seed_thr = seed_thr_value;
    values.pu_en    = pu_en_value;
    values.ht_thr   = ht_thr_value;
    queue(x, values, name);
    wait (pending.size() == 0);
    @(negedge clk);
  endtask

  task automatic drain();
    wait (pending.size() == 0);
    repeat (MAX_SKEW + EVENT_OFFSET + LATENCY + FRAME_WORDS + 2) @(negedge clk);
    if (expected.size() != 0) begin
      fail(
          $sformatf(
          "%0d jet lists still expected after draining, first %s", expected.size(), expected[0].name
          ));
      expected.delete();
    end
  endtask

  // SCOREBOARD
  // Every output must come in the cycle its crossing is due. The one due in a flush cycle may
  // be left out, because its frame would leave after the flush and is dropped by the framer.
  typedef enum int {
    CP_COUNT_0,
    CP_COUNT_1_TO_7,
    CP_COUNT_8_TO_29,
    CP_COUNT_30,
    CP_OVERFLOW,
    CP_SEED_ETA_0,
    CP_SEED_ETA_23,
    CP_SEED_PHI_WRAP,
    CP_CLAMPED,
    CP_SATURATED,
    CP_HT_SATURATED,
    CP_HT_EXCLUDED,
    CP_PU_EN_0,
    CP_PU_EN_1,
    CP_POINTS
  } cover_point_e;

  int cover_count[CP_POINTS];
  logic [CP_POINTS-1:0] cover_now;

  covergroup jet_cover with function sample (
      int count,
      bit overflow,
      bit eta_first,
      bit eta_last,
      bit phi_wrap,
      bit clamped,
      bit saturated,
      bit ht_saturated,
      bit ht_excluded,
      bit pu_en
  );
    cp_count: coverpoint count {
      bins none = {0}; bins sent = {[1 : 7]}; bins over = {[8 : 29]}; bins full = {30};
    }
    cp_overflow: coverpoint overflow {bins set = {1};}
    cp_seed_eta_0: coverpoint eta_first {bins hit = {1};}
    cp_seed_eta_23: coverpoint eta_last {bins hit = {1};}
    cp_seed_phi_wrap: coverpoint phi_wrap {bins hit = {1};}
    cp_clamped: coverpoint clamped {bins hit = {1};}
    cp_saturated: coverpoint saturated {bins hit = {1};}
    cp_ht_saturated: coverpoint ht_saturated {bins hit = {1};}
    cp_ht_excluded: coverpoint ht_excluded {bins hit = {1};}
    cp_pu_en: coverpoint pu_en {bins off = {0}; bins on = {1};}
  endgroup

  jet_cover cover_jets = new();

  // Cover cases of a crossing whose list came out right. Seed positions are those of the jets
  // sent; the phi wrap counts a window that reaches over it.
  function automatic void sample_cover(expect_t x);
    logic [CP_POINTS-1:0] hit = '0;
    int count = int'(x.jets.count);
    hit[CP_COUNT_0]       = count == 0;
    hit[CP_COUNT_1_TO_7]  = count >= 1 && count <= SENT;
    hit[CP_COUNT_8_TO_29] = count > SENT && count < 30;
    hit[CP_COUNT_30]      = count == 30;
    hit[CP_OVERFLOW]      = x.jets.overflow;
    for (int k = 0; k < SENT; k++) begin
      if (x.jets.jets[k].valid) begin
        if (x.jets.jets[k].eta == 0) hit[CP_SEED_ETA_0] = 1'b1;
        if (x.jets.jets[k].eta == ETA_W'(ROWS - 1)) hit[CP_SEED_ETA_23] = 1'b1;
        if (x.jets.jets[k].phi < PHI_W'(HALF) || x.jets.jets[k].phi >= PHI_W'(COLS - HALF)) begin
          hit[CP_SEED_PHI_WRAP] = 1'b1;
        end
      end
    end
    hit[CP_CLAMPED]      = x.x.clamped;
    hit[CP_SATURATED]    = x.x.saturated;
    hit[CP_HT_SATURATED] = x.x.ht_saturated;
    hit[CP_HT_EXCLUDED]  = x.x.ht_excluded;
    hit[CP_PU_EN_0]      = !x.used.pu_en;
    hit[CP_PU_EN_1]      = x.used.pu_en;
    for (int p = 0; p < CP_POINTS; p++) cover_count[p] += int'(hit[p]);
    cover_now = hit;
    cover_jets.sample(count, x.jets.overflow, hit[CP_SEED_ETA_0], hit[CP_SEED_ETA_23],
                      hit[CP_SEED_PHI_WRAP], hit[CP_CLAMPED], hit[CP_SATURATED],
                      hit[CP_HT_SATURATED], hit[CP_HT_EXCLUDED], x.used.pu_en);
  endfunction

  function automatic int compare(expect_t x);
    int errors = 0;
    if (jets.tag !== x.jets.tag) errors++;
    if (jets.count !== x.jets.count) errors++;
    if (jets.overflow !== x.jets.overflow) errors++;
    if (jets.ht !== x.jets.ht) errors++;
    if (jets.pu_en !== x.jets.pu_en) errors++;
    for (int k = 0; k < SENT; k++) begin
      if (jets.jets[k].valid !== x.jets.jets[k].valid) errors++;
      if (jets.jets[k].eta !== x.jets.jets[k].eta) errors++;
      if (jets.jets[k].phi !== x.jets.jets[k].phi) errors++;
      if (jets.jets[k].et !== x.jets.jets[k].et) errors++;
    end
    return errors;
  endfunction

  // Records the sent ET of a generated jet: the highest sent jet seeded within one tower of
  // its centre
  task automatic dump_probe(expect_t x);
    int sent = 0;
    int found = 0;
    for (int k = 0; k < SENT; k++) begin
      int de = int'(jets.jets[k].eta) - x.probe.eta;
      int dp = wrap_phi(int'(jets.jets[k].phi) - x.probe.phi + 1) - 1;
      if (jets.jets[k].valid && de >= -1 && de <= 1 && dp >= -1 && dp <= 1) begin
        if (found == 0 || int'(jets.jets[k].et) > sent) sent = int'(jets.jets[k].et);
        found = 1;
      end
    end
    $fwrite(dump_fd, "%s %0d %0d %0d %0d %0d %0d %0d\n", x.probe.kind, x.probe.mean, x.used.pu_en,
            x.probe.eta, x.probe.phi, x.probe.own, sent, found);
  endtask

  always @(negedge clk) begin
    cover_now = '0;
    if (!rst_n) begin
      if (cycle > 0 && jets.valid !== 1'b0) fail("jet list valid during reset");
    end else begin
      while (expected.size() > 0 && expected[0].dropped) void'(expected.pop_front());
      if (jets.valid !== 1'b0 && jets.valid !== 1'b1) fail("jet list valid unknown");
      while (expected.size() > 0 && expected[0].due < cycle) begin
        fail($sformatf(
             "jet list of tag %0d (%s) missing at cycle %0d",
             expected[0].jets.tag,
             expected[0].name,
             expected[0].due
             ));
        void'(expected.pop_front());
      end
      if (expected.size() > 0 && expected[0].due == cycle) begin
        expect_t x;
        x = expected.pop_front();
        if (jets.valid === 1'b1) begin
          if (compare(x) == 0) begin
            passed++;
            flush_kept += int'(timing.flush);
            sample_cover(x);
            if (dump_fd != 0 && x.probe.active) dump_probe(x);
          end else begin
            fail($sformatf(
                 "jet list of tag %0d (%s) differs, registers seed %0d pu %0b ht %0d",
                 x.jets.tag,
                 x.name,
                 x.used.seed_thr,
                 x.used.pu_en,
                 x.used.ht_thr
                 ));
            $display("  expected %s", jets_text(x.jets));
            $display("  seen     %s", jets_text(jets));
            $display("  seeds   %s", x.x.seed_text());
          end
        end else if (timing.flush) begin
          flush_outputs++;
        end else begin
          fail($sformatf("jet list of tag %0d (%s) missing", x.jets.tag, x.name));
        end
      end else if (jets.valid === 1'b1) begin
        fail($sformatf("jet list of tag %0d with nothing due", jets.tag));
      end
    end
  end

  cp_jet_count_0 :
  cover property (@(posedge clk) cover_now[CP_COUNT_0]);
  cp_jet_count_1_to_7 :
  cover property (@(posedge clk) cover_now[CP_COUNT_1_TO_7]);
  cp_jet_count_8_to_29 :
  cover property (@(posedge clk) cover_now[CP_COUNT_8_TO_29]);
  cp_jet_count_30 :
  cover property (@(posedge clk) cover_now[CP_COUNT_30]);
  cp_jet_overflow :
  cover property (@(posedge clk) cover_now[CP_OVERFLOW]);
  cp_jet_seed_eta_0 :
  cover property (@(posedge clk) cover_now[CP_SEED_ETA_0]);
  cp_jet_seed_eta_23 :
  cover property (@(posedge clk) cover_now[CP_SEED_ETA_23]);
  cp_jet_seed_phi_wrap :
  cover property (@(posedge clk) cover_now[CP_SEED_PHI_WRAP]);
  cp_jet_clamped :
  cover property (@(posedge clk) cover_now[CP_CLAMPED]);
  cp_jet_saturated :
  cover property (@(posedge clk) cover_now[CP_SATURATED]);
  cp_jet_ht_saturated :
  cover property (@(posedge clk) cover_now[CP_HT_SATURATED]);
  cp_jet_ht_excluded :
  cover property (@(posedge clk) cover_now[CP_HT_EXCLUDED]);
  cp_jet_pu_en_0 :
  cover property (@(posedge clk) cover_now[CP_PU_EN_0]);
  cp_jet_pu_en_1 :
  cover property (@(posedge clk) cover_now[CP_PU_EN_1]);

  task automatic check_cover();
    for (int p = 0; p < CP_POINTS; p++) begin
      cover_point_e point = cover_point_e'(p);
      $display("cover %s %0d", point.name(), cover_count[p]);
      if (cover_count[p] == 0) fail($sformatf("cover point %s never hit", point.name()));
    end
    if (cover_jets.get_inst_coverage() < 100.0) begin
      fail($sformatf("jet covergroup at %0.1f%%", cover_jets.get_inst_coverage()));
    end else begin
      passed++;
    end
  endtask

  // TESTS
  jet_crossing xing;

  function automatic int random_seed_thr();
    case ($urandom_range(
        3
    ))
      0: return 1;
      1: return $urandom_range(1, 20);
      2: return $urandom_range(1, 300);
      default: return $urandom_range(1, MAX_ET);
    endcase
  endfunction

  function automatic int random_ht_thr();
    case ($urandom_range(
        4
    ))
      0: return 0;
      1: return $urandom_range(1, 500);
      2: return $urandom_range(1, 5000);
      3: return $urandom_range(1, 30000);
      default: return $urandom_range(0, MAX_SUM);
    endcase
  endfunction

  task automatic test_reference();
    if (worked_cases::run() != 0) fail("reference differs from the worked cases");
    else passed++;
  endtask

  // The worked cases and the seed rules through the unit, each with subtraction off and on
  task automatic test_directed();
    int none[6] = '{0, 0, 0, 0, 0, 0};
    int stagger[6] = '{0, 1, 2, 0, 1, 2};

    xing.clear();
    for (int pu = 0; pu < 2; pu++) send(xing, 1, 1'(pu), 0, "empty grid");

    for (int k = 1; k <= MAX_ET; k = k * 4 + 3) begin
      xing.flat(k);
      for (int pu = 0; pu < 2; pu++) begin
        send(xing, k, 1'(pu), 0, $sformatf("flat %0d at the threshold", k));
        send(xing, k + 1, 1'(pu), 0, $sformatf("flat %0d below the threshold", k));
      end
    end
    xing.flat(MAX_ET);
    for (int pu = 0; pu < 2; pu++) send(xing, MAX_ET, 1'(pu), 0, "saturated grid");

    for (int shift = 0; shift < COLS; shift += 3) begin
      int eta = (shift * 7) % ROWS;
      xing.clear();
      xing.put(eta, shift + 5, 700);
      xing.put(eta, shift + 10, 700);
      xing.put(eta, shift + 15, 700);
      send(xing, 1, 1'b1, 0, "three towers in a row");
      xing.clear();
      xing.add_compact(eta, shift + 5, 100, 20);
      xing.add_compact(eta, shift + 10, 100, 20);
      xing.add_compact(eta, shift + 15, 100, 20);
      for (int pu = 0; pu < 2; pu++) send(xing, 1, 1'(pu), 0, "three compact jets");
    end

    for (int first = 0; first < 5; first++) begin
      for (int v = 0; v < 2; v++) begin
        xing.clear();
        if (v == 0) xing.lattice(900 + first, first, none, 1'b0);
        else xing.lattice(900 + first, first, stagger, 1'b0);
        for (int pu = 0; pu < 2; pu++) send(xing, 1, 1'(pu), 0, "lattice of 30 seeds");
      end
    end

    // Flat pileup below and above JET_SEED_THR under an isolated jet on every row
    for (int eta = 0; eta < ROWS; eta++) begin
      xing.flat(9);
      xing.add_compact(eta, eta + 3, 250, 15);
      send(xing, 10, 1'b1, 0, $sformatf("jet at row %0d over pileup below the threshold", eta));
      send(xing, 9, 1'b1, 0, $sformatf("jet at row %0d over pileup at the threshold", eta));
      if (eta % 3 == 0)
        send(xing, 10, 1'b0, 0, $sformatf("jet at row %0d without subtraction", eta));
    end

    // Equal towers four and five apart in eta and in phi, inside, at the edges and over the wrap
    for (int gap = 4; gap <= 5; gap++) begin
      for (int place = 0; place < 4; place++) begin
        int eta = (place == 1) ? ROWS - 1 - gap : (place == 2) ? 0 : 6;
        int phi = (place == 3) ? COLS - 2 : 10 + place;
        xing.clear();
        xing.put(eta, phi, 50);
        xing.put(eta + gap, phi, 50);
        send(xing, 50, 1'b0, 0, $sformatf("equal towers %0d rows apart", gap));
        xing.clear();
        xing.put(eta, phi, 50);
        xing.put(eta, phi + gap, 50);
        send(xing, 50, 1'b0, 0, $sformatf("equal towers %0d columns apart", gap));
      end
    end

    // Pairs of equal towers at every offset inside the window, one pair over the phi wrap
    for (int de = -HALF; de <= HALF; de++) begin
      for (int dp = -HALF; dp <= HALF; dp++) begin
        if (de != 0 || dp != 0) begin
          xing.clear();
          xing.put(5, (dp > 0) ? COLS - 1 : 0, 60);
          xing.put(5 + de, ((dp > 0) ? COLS - 1 : 0) + dp, 60);
          xing.put(17, 14, 45);
          xing.put(17 + de, 14 + dp, 45);
          send(xing, 1, 1'($urandom()), 0, $sformatf(
               "equal towers %0d rows and %0d columns apart", de, dp));
        end
      end
    end

    // Every tower a seed once, in lattices stepped over the grid
    for (int row = 0; row < 5; row++) begin
      int offset[6] = '{row, row, row, row, row, row};
      for (int first = 0; first < 5; first++) begin
        xing.clear();
        xing.lattice(row * 5 + first, first, offset, 1'b1);
        send(xing, 1, 1'(first % 2), 0, "lattice stepped over the grid");
      end
    end

    // Saturated windows, alone and several, for the jet ET and HT at 65535
    xing.clear();
    for (int de = -4; de <= 4; de++)
      for (int dp = -4; dp <= 4; dp++) xing.put(12 + de, 20 + dp, MAX_ET - 1);
    xing.put(12, 20, MAX_ET);
    for (int pu = 0; pu < 2; pu++) send(xing, MAX_ET, 1'(pu), 0, "saturated window");
    xing.put(12, 20, MAX_ET - 1);
    for (int pu = 0; pu < 2; pu++) send(xing, 1, 1'(pu), 0, "saturated block");
    xing.clear();
    for (int j = 0; j < 3; j++) begin
      for (int de = -4; de <= 4; de++) begin
        for (int dp = -4; dp <= 4; dp++) xing.put(11 + de, 10 * j + 4 + dp, 2000);
      end
      xing.put(11, 10 * j + 4, 2001);
    end
    for (int pu = 0; pu < 2; pu++) send(xing, 2001, 1'(pu), 0, "three saturated windows");
    send(xing, 2001, 1'b1, MAX_SUM, "three saturated windows, HT threshold 65535");
    // A raw sum of 65534 against JET_HT_THR of 65534 and 65535
    xing.clear();
    xing.put(8, 10, MAX_ET);
    for (int k = 0; k < 15; k++) xing.put(9 + k / 5, 8 + k % 5, MAX_ET);
    xing.put(12, 14, 14);
    send(xing, MAX_ET, 1'b0, MAX_SUM - 1, "raw sum 65534, HT threshold 65534");
    send(xing, MAX_ET, 1'b0, MAX_SUM, "raw sum 65534, HT threshold 65535");

    // Ranking ties, the eighth jet and HT at JET_HT_THR
    xing.clear();
    for (int k = 0; k < 9; k++) xing.put(3 + 5 * (k / 3), 7 + 6 * (k % 3), (k == 4) ? 40 : 30);
    send(xing, 1, 1'b0, 30, "nine towers, HT threshold 30");
    send(xing, 1, 1'b0, 31, "nine towers, HT threshold 31");
    send(xing, 1, 1'b0, 40, "nine towers, HT threshold 40");
    send(xing, 1, 1'b0, 41, "nine towers, HT threshold 41");
    send(xing, 1, 1'b0, MAX_SUM, "nine towers, HT threshold 65535");
    xing.clear();
    for (int k = 0; k < 8; k++) xing.put(2 + 5 * (k / 4), 1 + 8 * (k % 4), 100 + k % 2);
    send(xing, 1, 1'b0, 0, "eight towers, two ET values");
    drain();
  endtask

  task automatic test_random(int count);
    for (int k = 0; k < count; k++) begin
      xing.make_random(k % 7);
      send(xing, random_seed_thr(), 1'($urandom()), random_ht_thr(), $sformatf(
           "random style %0d", k % 7));
    end
    drain();
  endtask

  // Jets in the first and last rows of crossings back to back, with the rows of the other end
  // full in the crossing before and after
  task automatic test_edge_rows(int count);
    for (int k = 0; k < count; k++) begin
      int low = (k % 2 == 0);
      xing.clear();
      foreach (xing.et[e, c]) xing.et[e][c] = $urandom_range(0, 3);
      for (int e = 0; e < 4; e++) begin
        for (int c = 0; c < COLS; c++)
        xing.put(low ? ROWS - 1 - e : e, c, $urandom_range(100, MAX_ET));
      end
      repeat ($urandom_range(
          1, 4
      )) begin
        int eta = low ? $urandom_range(0, 2) : $urandom_range(ROWS - 3, ROWS - 1);
        xing.add_compact(eta, $urandom_range(COLS - 1), $urandom_range(200, MAX_ET), $urandom_range(
                         0, 100));
      end
      send(xing, $urandom_range(1, 150), 1'($urandom()), random_ht_thr(),
           low ? "jets in the first rows" : "jets in the last rows");
    end
    drain();
  endtask

  task automatic test_lattices(int count);
    int offset[6];
    for (int k = 0; k < count; k++) begin
      foreach (offset[i]) offset[i] = (k % 3 == 0) ? 0 : $urandom_range(0, 3);
      xing.clear();
      xing.lattice($urandom_range(1, MAX_ET), $urandom_range(0, COLS - 1), offset, 1'(k % 2));
      if (k % 4 == 3) foreach (xing.et[e, c]) xing.add(e, c, $urandom_range(0, 2));
      send(xing, 1, 1'(k / 2 % 2), random_ht_thr(), "lattices back to back");
    end
    drain();
  endtask

  // The registers seen in cycle P(N) are the ones crossing N uses. Changing them in P(N) stands
  // for a write taking effect in P(N)-1, changing them later for one taking effect in P(N) or
  // after, which the next crossing sees.
  task automatic test_register_carry();
    registers_t values;
    for (int depth = 0; depth <= MAX_SKEW; depth += 4) begin
      drain();
      marker(depth);
      register_noise = 1'b0;
      for (int k = 0; k < 45; k++) begin
        xing.make_random(k % 7);
        values.seed_thr = random_seed_thr();
        values.pu_en = 1'($urandom());
        values.ht_thr = random_ht_thr();
        queue(xing, values, $sformatf("registers changed %0d cycles after phase 0", k % FRAME_WORDS
              ), k % FRAME_WORDS);
        wait (pending.size() == 0);
        @(negedge clk);
      end
      // One crossing with jets of known ET against each change of JET_PU_EN and JET_HT_THR
      xing.clear();
      xing.add_compact(12, 16, 300, 40);
      xing.add_compact(12, 6, 90, 10);
      foreach (xing.et[e, c]) xing.add(e, c, 5);
      for (int k = 0; k < 2 * FRAME_WORDS; k++) begin
        values.seed_thr = (k % 3 == 0) ? 6 : 100;
        values.pu_en = 1'(k % 2);
        values.ht_thr = (k % 4 < 2) ? 0 : 500;
        queue(xing, values, $sformatf("register toggle %0d cycles after phase 0", k / 2), k / 2);
        wait (pending.size() == 0);
        @(negedge clk);
      end
      drain();
      register_noise = 1'b1;
    end
    passed++;
  endtask

  // Orbits shorter than the crossings in flight, so that several crossings with the same
  // number but their own register values are in the unit at once
  task automatic test_short_orbits();
    int lengths[4] = '{1, 2, 3, 7};
    foreach (lengths[i]) begin
      drain();
      orbit_length = lengths[i];
      marker((3 * i) % (MAX_SKEW + 1));
      repeat (20) random_crossing($sformatf("orbit of %0d crossings", lengths[i]));
    end
    drain();
    orbit_length = ORBIT_LEN_RESET;
    marker(MAX_SKEW);
    passed++;
  endtask

  task automatic random_crossing(string name);
    xing.make_random($urandom_range(0, 6));
    send(xing, random_seed_thr(), 1'($urandom()), random_ht_thr(), name);
  endtask

  // Flushes at any cycle of the traffic, and flushes timed to meet a cluster event
  task automatic test_flush();
    for (int k = 0; k < 12; k++) begin
      repeat (3 + k % 5) random_crossing("before a flush");
      repeat (k) @(negedge clk);
      marker((k * 5) % (MAX_SKEW + 1));
      repeat (3) random_crossing("after a flush");
    end
    for (int k = 0; k < 4; k++) begin
      longint event_cycle;
      random_crossing("meets a flush");
      void'(event_at.last(event_cycle));
      while (cycle < event_cycle - 1) @(negedge clk);
      marker((k * 7) % (MAX_SKEW + 1));
      repeat (2) random_crossing("after a flush");
    end
    for (int k = 0; k < 4; k++) begin
      random_crossing("due in a flush cycle");
      while (cycle < expected[expected.size()-1].due - 1) @(negedge clk);
      marker((k * 3) % (MAX_SKEW + 1));
      repeat (2) random_crossing("after a flush");
    end
    drain();
    $display("events that met a flush: %0d, lists due in a flush cycle sent: %0d, left out: %0d",
             met_flush, flush_kept, flush_outputs);
    if (met_flush == 0 || flush_kept + flush_outputs == 0) fail("no event or list met a flush");
    else passed++;
  endtask

  // Resets at several points of the traffic, the first with an event during reset. Timing is
  // established in the first cycle after each release, with crossing 0 queued at once.
  task automatic test_reset();
    for (int k = 0; k < 6; k++) begin
      repeat (2 + k) random_crossing("before a reset");
      repeat ((7 * k) % 11) @(negedge clk);
      #3;
      rst_n = 1'b0;
      expected.delete();
      event_at.delete();
      register_at.delete();
      #1;
      if (jets.valid !== 1'b0) fail("jet list valid not cleared by reset");
      @(negedge clk);
      if (k == 0) begin
        event_at[cycle+1] = noise_event();
        event_at[cycle+1].valid = 1'b1;
      end
      @(negedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      xing.clear();
      xing.add_compact(0, 31, 800, 50);
      xing.add_compact(23, 15 + k, 700, 60);
      queue(xing, '{seed_thr: 5, pu_en: 1'(k % 2), ht_thr: 0}, "first crossing after reset");
      marker($urandom_range(0, MAX_SKEW));
      wait (pending.size() == 0);
      @(negedge clk);
      repeat (3) random_crossing("after a reset");
    end
    drain();
    passed++;
  endtask

  // MEASUREMENT
  // Jets of 20 to 200 GeV inside and at the edges under flat and random pileup, each crossing
  // sent with subtraction off and on. The dump holds the ET the unit sent.
  task automatic test_pileup(int count);
    int means[5] = '{0, 1, 2, 4, 8};
    string kinds[2] = '{"flat", "random"};
    probe_t probe;
    registers_t values;
    values.seed_thr = 20;
    values.ht_thr   = 0;
    foreach (kinds[kind]) begin
      foreach (means[m]) begin
        if (kind == 1 && means[m] == 0) continue;
        for (int k = 0; k < count; k++) begin
          xing.clear();
          if (kind == 0) xing.flat(means[m]);
          else xing.poisson_pileup(real'(means[m]));
          probe.active = 1'b1;
          probe.kind = kinds[kind];
          probe.mean = means[m];
          probe.eta = (k % 2 == 0) ? $urandom_range(FAR, ROWS - 1 - FAR) :
              ($urandom_range(1) ? $urandom_range(0, FAR - 1) :
               $urandom_range(ROWS - FAR, ROWS - 1));
          probe.phi = $urandom_range(0, COLS - 1);
          probe.own = xing.add_jet(probe.eta, probe.phi, $urandom_range(40, 400));
          for (int pu = 0; pu < 2; pu++) begin
            values.pu_en = 1'(pu);
            queue(xing, values, "pileup measurement", 0, probe);
            wait (pending.size() == 0);
            @(negedge clk);
          end
        end
      end
    end
    drain();
  endtask

  initial begin
    string dump_name;
    int random_count;
    xing = new();
    cycle = 0;
    passed = 0;
    failed = 0;
    dump_fd = 0;
    timing = '0;
    cover_now = '0;
    foreach (cover_count[p]) cover_count[p] = 0;
    random_count = 160;
    void'($value$plusargs("random=%d", random_count));
    rst_n   = 1'b0;
    cluster = '0;
    drive_registers(noise_registers());
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    marker(MAX_SKEW);

    if ($value$plusargs("pileup_dump=%s", dump_name)) begin
      int pileup_count;
      pileup_count = 200;
      void'($value$plusargs("pileup_events=%d", pileup_count));
      dump_fd = $fopen(dump_name, "w");
      if (dump_fd == 0) $fatal(1, "cannot open %s", dump_name);
      $fwrite(dump_fd, "kind mean pu_en eta phi own sent found\n");
      test_pileup(pileup_count);
      $fclose(dump_fd);
      dump_fd = 0;
    end else begin
      test_reference();
      test_directed();
      test_random(random_count);
      test_edge_rows(24);
      test_lattices(12);
      test_register_carry();
      test_short_orbits();
      test_flush();
      test_reset();
      check_cover();
    end

    $display("latency %0d cycles from the cluster event, %0d crossings sent", LATENCY, taken);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "jet finder bench failed");
    $finish;
  end

endmodule
