// Self-checking testbench of the cluster finder.
module tb_cluster;
  import mzg_pkg::*;
  import mzg_unit_random_pkg::*;

  localparam mzg_cfg_t CFG = MZG_CFG_DEFAULT;
  localparam int STAGES = int'(CFG.subtract_stages + CFG.cluster_stages);  // status word to event
  localparam int KEEP = int'(CFG.seeds_per_quad);
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int RANDOM_CROSSINGS = 300;
  localparam int WORD0_OFFSET = int'(release_offset(CFG) + CFG.calib_stages);
  // The offsets of a crossing arrive pileup_stages after its released word 8, which is
  // calib_stages before its calibrated word 8.
  localparam int PILEUP_OFFSET = TOWER_WORDS + int'(CFG.pileup_stages) - int'(CFG.calib_stages);

  typedef mzg_ctower_t [ETA_ROWS-1:0][PHI_COLS-1:0] grid_t;
  typedef logic [ETA_ROWS-1:0][PU_OFFSET_W-1:0] offsets_t;

  typedef struct {
    grid_t                grid;
    logic [NUM_LANES-1:0] lane_good;
    logic                 unlocked;
    logic                 bad_frame;
    int                   thr;
    int                   thr_at;     // cycle after phase 0 in which SEED_THR takes thr
    int                   tag;
    int                   flush_at;   // cycle of a flush counted from word 0, or -1
    int                   reset_at;   // cycle of a reset counted from word 0, or -1
    offsets_t             offsets;    // pileup offset of each eta ring
  } crossing_t;

  typedef struct packed {
    mzg_seed_t [NUM_QUADS-1:0][MAX_SEEDS-1:0] seeds;
    logic [NUM_QUADS-1:0]                     overflow;
  } result_t;

  // DUT
  logic                         clk = 1'b0;
  logic                         rst_n;
  mzg_timing_t                  timing;
  mzg_cal_word_t                cal;
  mzg_pileup_t                  pileup;
  logic          [CAL_ET_W-1:0] seed_thr;
  mzg_cluster_t                 event_out;

  mzg_cluster #(
      .CFG(CFG)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .timing_i  (timing),
      .cal_i     (cal),
      .pileup_i  (pileup),
      .seed_thr_i(seed_thr),
      .cluster_o (event_out)
  );

  // The clock starts at 0 without an edge, so no process sees a falling edge at time 0
  always #1 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // REFERENCE MODEL
  // Energies of the corrected grid, read by the seed rule; phi wraps, eta outside the grid is
  // zero.
  int gated_et[ETA_ROWS][PHI_COLS];

  // Pileup cases met by the reference, checked after the random crossings
  int pileup_zero_crossings = 0;
  int pileup_clamped = 0;
  int pileup_saturated = 0;
  int pileup_lowered = 0;

  // A gated tower loses its ring's offset down to zero, and a saturated one stays saturated.
  function automatic grid_t ref_subtract(grid_t gated, offsets_t offsets);
    grid_t corrected = gated;
    for (int eta = 0; eta < ETA_ROWS; eta++) begin
      for (int phi = 0; phi < PHI_COLS; phi++) begin
        int e = int'(gated[eta][phi].et);
        int offset = int'(offsets[eta]);
        if (e == 4095) begin
          pileup_saturated += int'(offset != 0);
        end else if (e <= offset) begin
          corrected[eta][phi].et = '0;
          pileup_clamped += int'(e != 0 && offset != 0);
        end else begin
          corrected[eta][phi].et = CAL_ET_W'(e - offset);
          pileup_lowered += int'(offset != 0);
        end
      end
    end
    return corrected;
  endfunction

  function automatic int energy(int eta, int phi);
    if (eta < 0 || eta >= ETA_ROWS) return 0;
    return gated_et[eta][(phi+PHI_COLS)%PHI_COLS];
  endfunction

  function automatic bit ref_is_seed(int eta, int phi, int thr);
    int e = energy(eta, phi);
    int threshold = (thr < 1) ? 1 : thr;
    if (e < threshold) return 0;
    if (!(e > energy(
            eta + 1, phi - 1
        ) && e > energy(
            eta + 1, phi
        ) && e > energy(
            eta + 1, phi + 1
        ) && e > energy(
            eta, phi + 1
        )))
      return 0;
    if (!(e >= energy(
            eta - 1, phi - 1
        ) && e >= energy(
            eta - 1, phi
        ) && e >= energy(
            eta - 1, phi + 1
        ) && e >= energy(
            eta, phi - 1
        )))
      return 0;
    return 1;
  endfunction

  // a ranks ahead of b
  function automatic bit ref_ahead(mzg_seed_t a, mzg_seed_t b);
    if (a.et != b.et) return a.et > b.et;
    return 32 * int'(a.eta) + int'(a.phi) < 32 * int'(b.eta) + int'(b.phi);
  endfunction

  // Lane 12q+p carries eta 2p and 2p+1 of phi columns 8q to 8q+7.
  grid_t ref_gated;

  function automatic mzg_cluster_t ref_cluster(crossing_t x);
    mzg_cluster_t out;
    mzg_seed_t found[$];
    mzg_seed_t s;
    out = '0;
    out.valid = 1'b1;
    out.tag = TAG_W'(x.tag);
    out.unlocked = x.unlocked;
    out.bad_frame = x.bad_frame;
    out.grid = x.grid;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!x.lane_good[lane]) begin
        for (int eta = 2 * (lane % 12); eta < 2 * (lane % 12) + 2; eta++) begin
          for (int phi = 8 * (lane / 12); phi < 8 * (lane / 12) + 8; phi++) begin
            out.grid[eta][phi] = '0;
            out.grid[eta][phi].quality = 2'd3;
          end
        end
      end
    end
    ref_gated = out.grid;
    pileup_zero_crossings += int'(x.offsets == '0);
    out.grid = ref_subtract(out.grid, x.offsets);
    for (int eta = 0; eta < ETA_ROWS; eta++) begin
      for (int phi = 0; phi < PHI_COLS; phi++) gated_et[eta][phi] = int'(out.grid[eta][phi].et);
    end
    for (int q = 0; q < NUM_QUADS; q++) begin
      found.delete();
      for (int pos = 0; pos < ETA_ROWS * 8; pos++) begin
        int eta = pos / 8;
        int phi = 8 * q + pos % 8;
        if (ref_is_seed(eta, phi, x.thr)) begin
          s.valid = 1'b1;
          s.eta = ETA_W'(eta);
          s.phi = PHI_W'(phi);
          s.et = CAL_ET_W'(gated_et[eta][phi]);
          found.push_back(s);
        end
      end
      // selection sort into rank order
      for (int i = 0; i < found.size(); i++) begin
        for (int j = i + 1; j < found.size(); j++) begin
          if (ref_ahead(found[j], found[i])) begin
            s = found[i];
            found[i] = found[j];
            found[j] = s;
          end
        end
      end
      for (int n = 0; n < KEEP && n < found.size(); n++) out.seeds[q][n] = found[n];
      out.overflow[q] = found.size() > KEEP;
    end
    return out;
  endfunction

  // SCOREBOARD
  typedef struct {
    int           cycle;
    mzg_cluster_t event_data;
  } expect_t;

  expect_t expected[$];
  int passed = 0;
  int failed = 0;

  task automatic fail(string message);
    /*verilator no_inline_task*/
    failed++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic string seed_text(mzg_seed_t s);
    return $sformatf("{v%0d eta %0d phi %0d et %0d}", s.valid, s.eta, s.phi, s.et);
  endfunction

  function automatic int compare_event(mzg_cluster_t seen, mzg_cluster_t exp);
    int errors = 0;
    if (seen.tag != exp.tag || seen.unlocked != exp.unlocked || seen.bad_frame != exp.bad_frame) begin
      $display("  side fields: tag %0d unlocked %0b bad %0b, expected tag %0d unlocked %0b bad %0b",
               seen.tag, seen.unlocked, seen.bad_frame, exp.tag, exp.unlocked, exp.bad_frame);
      errors++;
    end
    for (int eta = 0; eta < ETA_ROWS; eta++) begin
      for (int phi = 0; phi < PHI_COLS; phi++) begin
        if (seen.grid[eta][phi] !== exp.grid[eta][phi]) begin
          if (errors < 8) begin
            $display("  grid (%0d, %0d): 0x%0h, expected 0x%0h", eta, phi, seen.grid[eta][phi],
                     exp.grid[eta][phi]);
          end
          errors++;
        end
      end
    end
    for (int q = 0; q < NUM_QUADS; q++) begin
      if (seen.overflow[q] !== exp.overflow[q]) begin
        $display("  overflow q%0d: %0b, expected %0b", q, seen.overflow[q], exp.overflow[q]);
        errors++;
      end
      for (int n = 0; n < MAX_SEEDS; n++) begin
        if (seen.seeds[q][n] !== exp.seeds[q][n]) begin
          $display("  seed q%0d slot %0d: %s, expected %s", q, n, seed_text(seen.seeds[q][n]),
                   seed_text(exp.seeds[q][n]));
          errors++;
        end
      end
    end
    return errors;
  endfunction

  int met_flush = 0;

  always @(negedge clk) begin
    expect_t exp;
    if (rst_n) begin
      met_flush += int'(event_out.valid && timing.flush);
      if (expected.size() > 0 && expected[0].cycle < cycle) begin
        fail($sformatf(
             "expected event of tag %0d did not come at cycle %0d",
             expected[0].event_data.tag,
             expected[0].cycle
             ));
        void'(expected.pop_front());
      end
      if (event_out.valid) begin
        if (expected.size() == 0 || expected[0].cycle != cycle) begin
          fail($sformatf("unexpected event with tag %0d", event_out.tag));
        end else begin
          exp = expected.pop_front();
          if (compare_event(event_out, exp.event_data) != 0) begin
            fail($sformatf("event of tag %0d differs from the reference", exp.event_data.tag));
          end else begin
            passed++;
          end
        end
      end
    end
  end

  // STIMULUS GENERATORS
  // Every draw comes from a generator of the bench, one for the driver and one for the test
  // thread, both seeded from +SEED. A seed then gives the same stimulus in every simulator and
  // build, whatever order the processes are evaluated in.
  int             seed;
  stimulus_random driver_rng;
  stimulus_random test_rng;

  // Ends each falling edge of the driver, so the test thread acts after it
  event           driven;

  task automatic tick();
    @(driven);
  endtask

  // DRIVER
  // Tests fill stim and queue it. One process drives the queue back to back and keeps the
  // reference result of every crossing, so the wide reference code exists once.
  crossing_t stim;
  crossing_t pending[$];
  result_t result_log[$];
  grid_t last_gated;
  grid_t last_corrected;
  int queued = 0;
  int next_tag = 0;

  function automatic mzg_cal_word_t crossing_word(crossing_t x, int word);
    /*verilator no_inline_task*/
    mzg_cal_word_t w = '0;
    w.valid = 1'b1;
    w.word  = WORD_IDX_W'(word);
    w.tag   = TAG_W'(x.tag);
    if (word < TOWER_WORDS) begin
      for (int q = 0; q < NUM_QUADS; q++) begin
        for (int eta = 0; eta < ETA_ROWS; eta++) w.towers[q][eta] = x.grid[eta][8*q+word];
      end
    end else begin
      w.lane_good = x.lane_good;
      w.unlocked  = x.unlocked;
      w.bad_frame = x.bad_frame;
    end
    return w;
  endfunction

  // TIMING
  // Crossing counters like the control block's. A marker requested in cycle m makes cycle m+1
  // phase 0 of crossing 0, with a flush when timing already runs. Reset stops them.
  bit marker_request = 1'b0;
  int marker_depth = MAX_SKEW;
  int orbit_length = ORBIT_LEN_RESET;  // taken at the next marker
  int orbit_in_force = ORBIT_LEN_RESET;

  always @(posedge clk) begin
    timing.flush <= marker_request && timing.running && rst_n;
    timing.resync <= 1'b0;
    timing.orbit_len <= TAG_W'(orbit_in_force);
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
      orbit_in_force <= orbit_length;
    end else if (timing.running) begin
      timing.phase <= (timing.phase == PHASE_W'(FRAME_WORDS - 1)) ? '0 : timing.phase + 1'b1;
      timing.crossing_start <= timing.phase == PHASE_W'(FRAME_WORDS - 1);
      if (timing.phase == PHASE_W'(FRAME_WORDS - 1)) begin
        timing.crossing <= (timing.crossing == TAG_W'(orbit_in_force - 1)) ? '0 :
            timing.crossing + 1'b1;
      end
    end
    marker_request <= 1'b0;
  end

  // DRIVER
  // At phase 0 of each crossing the next queued stimulus is taken. SEED_THR is set in the
  // cycle it names, and word j reaches the unit in cycle P(N) + ALIGN_DEPTH + WORD0_OFFSET + j
  // as it does behind the aligner and calibration. The offsets come as the pileup unit sends
  // them, a valid pulse PILEUP_OFFSET cycles after word 0 and held until the next crossing's.
  mzg_cal_word_t word_at[int];
  mzg_pileup_t pileup_at[int];
  int thr_at[int];
  bit marker_at[int];
  bit reset_at[int];
  int reset_release = -1;

  initial begin : driver
    crossing_t x;
    mzg_cluster_t exp;
    expect_t item;
    int word0;
    mzg_pileup_t offsets_word;
    cal = '0;
    pileup = '0;
    forever begin
      @(negedge clk);
      if (reset_release == cycle) begin
        rst_n = 1'b1;
        marker_request = 1'b1;
        reset_release = -1;
      end
      if (thr_at.exists(cycle)) seed_thr = CAL_ET_W'(thr_at[cycle]);
      if (timing.flush) begin
        foreach (word_at[c]) if (c >= cycle) word_at.delete(c);
        foreach (pileup_at[c]) if (c >= cycle) pileup_at.delete(c);
        for (int i = expected.size() - 1; i >= 0; i--) begin
          if (expected[i].cycle > cycle) expected.delete(i);
        end
      end
      if (rst_n && timing.running && timing.crossing_start && pending.size() != 0) begin
        x = pending.pop_front();
        x.tag = int'(timing.crossing);
        word0 = cycle + int'(timing.align_depth) + WORD0_OFFSET;
        if (x.thr_at == 0) seed_thr = CAL_ET_W'(x.thr);
        else thr_at[cycle+x.thr_at] = x.thr;
        x.thr = int'(seed_thr);
        exp = ref_cluster(x);
        last_gated = ref_gated;
        last_corrected = exp.grid;
        result_log.push_back('{seeds: exp.seeds, overflow: exp.overflow});
        for (int t = 0; t < FRAME_WORDS; t++) word_at[word0+t] = crossing_word(x, t);
        offsets_word = '0;
        offsets_word.valid = 1'b1;
        offsets_word.tag = TAG_W'(x.tag);
        offsets_word.count = PU_COUNT_W'(driver_rng.next());
        offsets_word.bin = PU_BIN_W'(driver_rng.next());
        offsets_word.offsets = x.offsets;
        pileup_at[word0+PILEUP_OFFSET] = offsets_word;
        // A flush in the output cycle leaves the event at the port for the consumers to drop.
        if (x.flush_at == FRAME_WORDS - 1 + STAGES) begin
          marker_at[word0+x.flush_at-1] = 1'b1;
          item.cycle = word0 + FRAME_WORDS - 1 + STAGES;
          item.event_data = exp;
          expected.push_back(item);
        end else if (x.flush_at >= 0) begin
          marker_at[word0+x.flush_at-1] = 1'b1;
        end else if (x.reset_at >= 0) begin
          reset_at[word0+x.reset_at] = 1'b1;
        end else begin
          item.cycle = word0 + FRAME_WORDS - 1 + STAGES;
          item.event_data = exp;
          expected.push_back(item);
        end
      end
      if (marker_at.exists(cycle)) begin
        marker_depth = driver_rng.range(0, MAX_SKEW);
        marker_request = 1'b1;
      end
      // The reset drops what the unit holds, and the rest of the crossing is not sent.
      if (reset_at.exists(cycle)) begin
        rst_n = 1'b0;
        expected.delete();
        word_at.delete();
        pileup_at.delete();
        pileup = '0;
        reset_release = cycle + 2;
      end
      cal = word_at.exists(cycle) ? word_at[cycle] : '0;
      if (word_at.exists(cycle)) word_at.delete(cycle);
      pileup.valid = 1'b0;
      if (pileup_at.exists(cycle)) begin
        pileup = pileup_at[cycle];
        pileup_at.delete(cycle);
      end
      ->driven;
    end
  end

  // Queues stim and returns at once.
  task automatic queue_crossing();
    /*verilator no_inline_task*/
    pending.push_back(stim);
    queued++;
  endtask

  // Queues stim and waits for its reference result.
  task automatic send(output result_t r);
    int index = queued;
    queue_crossing();
    while (result_log.size() <= index) tick();
    r = result_log[index];
  endtask

  task automatic drain();
    while (pending.size() != 0) tick();
    repeat (FRAME_WORDS + MAX_SKEW + WORD0_OFFSET + STAGES + 2) tick();
    if (expected.size() != 0) fail("events left in the scoreboard after drain");
  endtask

  function automatic void clear_stim();
    /*verilator no_inline_task*/
    stim.grid = '0;
    stim.lane_good = '1;
    stim.unlocked = 1'b0;
    stim.bad_frame = 1'b0;
    stim.thr = 1;
    stim.thr_at = 0;
    stim.tag = 0;
    stim.flush_at = -1;
    stim.reset_at = -1;
    stim.offsets = '0;
  endfunction

  function automatic void put(int eta, int phi, int et);
    /*verilator no_inline_task*/
    stim.grid[eta][phi].et = CAL_ET_W'(et);
  endfunction

  // Compares the reference's seeds of quadrant q with a list worked out by hand.
  task automatic expect_seeds(string name, result_t r, int q, int positions[$],
                              bit overflow = 1'b0);
    /*verilator no_inline_task*/
    bit ok = (r.overflow[q] == overflow);
    for (int n = 0; n < MAX_SEEDS; n++) begin
      if (n < positions.size() / 2) begin
        ok &= r.seeds[q][n].valid && r.seeds[q][n].eta == positions[2*n]
            && r.seeds[q][n].phi == positions[2*n+1];
      end else begin
        ok &= r.seeds[q][n] == '0;
      end
    end
    if (!ok)
      fail($sformatf("%s: reference seeds of quadrant %0d differ from the worked case", name, q));
    else passed++;
  endtask

  task automatic expect_no_seeds(string name, result_t r, int q);
    /*verilator no_inline_task*/
    int none[$];
    expect_seeds(name, r, q, none);
  endtask

  // TESTS
  // A neighbour that ties the centre takes the seed when it is a forward neighbour
  // (larger eta, or equal eta and larger phi) and loses it otherwise.
  task automatic test_equal_neighbours();
    int offsets[8][2] = '{
        '{1, -1},
        '{1, 0},
        '{1, 1},
        '{0, 1},
        '{-1, -1},
        '{-1, 0},
        '{-1, 1},
        '{0, -1}
    };
    result_t r;
    for (int d = 0; d < 16; d++) begin
      int eta = 10 + offsets[d%8][0];
      int phi = 12 + offsets[d%8][1];
      clear_stim();
      put(10, 12, (d < 8) ? 100 : 101);
      put(eta, phi, 100);
      send(r);
      if (d < 4) expect_seeds($sformatf("tie toward %0d", d), r, 1, {eta, phi});
      else expect_seeds($sformatf("centre against %0d", d), r, 1, {10, 12});
    end
    drain();
  endtask

  task automatic test_plateaus();
    result_t r;
    clear_stim();
    for (int eta = 5; eta <= 7; eta++) for (int phi = 20; phi <= 23; phi++) put(eta, phi, 50);
    send(r);
    expect_seeds("plateau inside a quadrant", r, 2, {7, 23});
    clear_stim();
    for (int eta = 3; eta <= 4; eta++) for (int phi = 6; phi <= 9; phi++) put(eta, phi, 9);
    send(r);
    expect_no_seeds("plateau over a quadrant edge", r, 0);
    expect_seeds("plateau over a quadrant edge", r, 1, {4, 9});
    clear_stim();
    for (int eta = 0; eta < ETA_ROWS; eta++)
      for (int phi = 0; phi < PHI_COLS; phi++) put(eta, phi, 7);
    send(r);
    for (int q = 0; q < NUM_QUADS; q++) expect_no_seeds("flat grid", r, q);
    drain();
  endtask

  task automatic test_quadrant_edges();
    result_t r;
    clear_stim();
    put(8, 7, 80);
    put(8, 8, 80);
    send(r);
    expect_no_seeds("tie over phi 7 and 8", r, 0);
    expect_seeds("tie over phi 7 and 8", r, 1, {8, 8});
    clear_stim();
    put(8, 7, 90);
    put(8, 8, 80);
    put(9, 8, 85);
    send(r);
    expect_seeds("cluster over phi 7 and 8", r, 0, {8, 7});
    expect_no_seeds("cluster over phi 7 and 8", r, 1);
    clear_stim();
    put(12, 31, 70);
    put(12, 0, 70);
    send(r);
    expect_seeds("tie over the phi wrap", r, 0, {12, 0});
    expect_no_seeds("tie over the phi wrap", r, 3);
    clear_stim();
    put(12, 31, 71);
    put(12, 0, 70);
    put(11, 1, 75);
    send(r);
    expect_seeds("cluster over the phi wrap", r, 3, {12, 31});
    expect_seeds("cluster over the phi wrap", r, 0, {11, 1});
    clear_stim();
    put(12, 31, 70);
    put(13, 0, 70);
    send(r);
    expect_seeds("diagonal tie over the wrap", r, 0, {13, 0});
    expect_no_seeds("diagonal tie over the wrap", r, 3);
    clear_stim();
    put(12, 0, 70);
    put(13, 31, 70);
    send(r);
    expect_seeds("other diagonal over the wrap", r, 3, {13, 31});
    expect_no_seeds("other diagonal over the wrap", r, 0);
    clear_stim();
    put(20, 24, 60);
    put(20, 23, 60);
    put(21, 15, 60);
    put(20, 16, 60);
    send(r);
    expect_seeds("ties over the other edges", r, 3, {20, 24});
    expect_seeds("ties over the other edges", r, 1, {21, 15});
    expect_no_seeds("ties over the other edges", r, 2);
    drain();
  endtask

  // Twelve isolated seeds in quadrant 2 listed by position index, with ties at the cut.
  task automatic test_overflow();
    int positions[12][2] = '{
        '{0, 16},
        '{0, 18},
        '{0, 20},
        '{0, 22},
        '{2, 16},
        '{2, 18},
        '{2, 20},
        '{2, 22},
        '{4, 16},
        '{4, 18},
        '{4, 20},
        '{4, 22}
    };
    int energies[12] = '{30, 30, 40, 30, 50, 30, 40, 30, 30, 40, 20, 30};
    int kept[9] = '{4, 2, 6, 9, 0, 1, 3, 5, 7};
    int order[$];
    result_t r;
    clear_stim();
    for (int i = 0; i < 12; i++) put(positions[i][0], positions[i][1], energies[i]);
    send(r);
    foreach (kept[n]) begin
      order.push_back(positions[kept[n]][0]);
      order.push_back(positions[kept[n]][1]);
    end
    expect_seeds("twelve seeds", r, 2, order, 1'b1);
    // exactly nine, then ten
    clear_stim();
    for (int i = 0; i < 9; i++) put(positions[i][0], positions[i][1], 5);
    send(r);
    order.delete();
    for (int i = 0; i < 9; i++) begin
      order.push_back(positions[i][0]);
      order.push_back(positions[i][1]);
    end
    expect_seeds("nine seeds", r, 2, order, 1'b0);
    put(positions[9][0], positions[9][1], 5);
    send(r);
    expect_seeds("ten seeds", r, 2, order, 1'b1);
    // a seed in every block of every quadrant
    clear_stim();
    for (int eta = 0; eta < ETA_ROWS; eta += 2) begin
      for (int phi = 0; phi < PHI_COLS; phi += 2)
      put(eta + 1, phi + 1, 1 + (eta * 7 + phi * 3) % 5);
    end
    send(r);
    if (r.overflow != '1) fail("full grid: reference shows no overflow");
    drain();
  endtask

  task automatic test_eta_edges();
    result_t r;
    clear_stim();
    put(0, 5, 40);
    put(1, 5, 39);
    put(23, 2, 33);
    put(22, 2, 33);
    put(23, 30, 1);
    put(0, 31, 2);
    put(1, 30, 2);
    send(r);
    expect_seeds("eta 0 and 23", r, 0, {0, 5, 23, 2});
    expect_seeds("eta 0 and 23", r, 3, {1, 30, 23, 30});
    drain();
  endtask

  // A masked or bad lane with the largest tower loses it at the gate.
  task automatic test_gate();
    result_t r;
    clear_stim();
    put(3, 10, 500);
    put(4, 10, 100);
    put(2, 13, 900);
    stim.lane_good[13] = 1'b0;
    stim.bad_frame = 1'b1;
    send(r);
    expect_seeds("bad lane 13", r, 1, {4, 10});
    for (int phi = 8; phi < 16; phi++) begin
      if (last_gated[2][phi] != 18'h30000 || last_gated[3][phi] != 18'h30000) begin
        fail("reference gate does not zero lane 13");
      end
    end
    clear_stim();
    for (int eta = 0; eta < ETA_ROWS; eta++) begin
      for (int phi = 0; phi < PHI_COLS; phi++) stim.grid[eta][phi] = 18'(test_rng.next());
    end
    stim.lane_good = '0;
    stim.unlocked  = 1'b1;
    send(r);
    for (int q = 0; q < NUM_QUADS; q++) expect_no_seeds("every lane unlocked", r, q);
    stim.lane_good = 48'h0F0F_F0F0_5A5A;
    stim.bad_frame = 1'b1;
    send(r);
    drain();
  endtask

  task automatic test_threshold();
    result_t r;
    clear_stim();
    put(6, 3, 1);
    put(6, 12, 2);
    put(16, 20, 3);
    for (int thr = 0; thr <= 4; thr++) begin
      stim.thr = thr;
      send(r);
      if (thr <= 1) expect_seeds($sformatf("threshold %0d", thr), r, 0, {6, 3});
      else expect_no_seeds($sformatf("threshold %0d", thr), r, 0);
      if (thr <= 2) expect_seeds($sformatf("threshold %0d", thr), r, 1, {6, 12});
      else expect_no_seeds($sformatf("threshold %0d", thr), r, 1);
      if (thr <= 3) expect_seeds($sformatf("threshold %0d", thr), r, 2, {16, 20});
      else expect_no_seeds($sformatf("threshold %0d", thr), r, 2);
    end
    stim.thr = 4095;
    put(9, 9, 4095);
    send(r);
    expect_seeds("threshold 4095", r, 1, {9, 9});
    drain();
  endtask

  function automatic void random_offsets(int largest);
    /*verilator no_inline_task*/
    for (int eta = 0; eta < ETA_ROWS; eta++) begin
      stim.offsets[eta] = PU_OFFSET_W'(test_rng.range(0, largest));
    end
  endfunction

  function automatic logic [NUM_LANES-1:0] random_lanes();
    /*verilator no_inline_task*/
    logic [NUM_LANES-1:0] lanes;
    lanes[31:0] = test_rng.next();
    lanes[NUM_LANES-1:32] = (NUM_LANES - 32)'(test_rng.next());
    return lanes;
  endfunction

  // Styles: sparse clusters, dense 0 to 3, full range, dense 0 and 1.
  function automatic void random_stim(int style);
    /*verilator no_inline_task*/
    clear_stim();
    for (int eta = 0; eta < ETA_ROWS; eta++) begin
      for (int phi = 0; phi < PHI_COLS; phi++) begin
        stim.grid[eta][phi] = 18'(test_rng.next());
        case (style)
          0: begin
            if (test_rng.range(0, 9) == 0) stim.grid[eta][phi].et = 12'(test_rng.range(0, 40));
            else stim.grid[eta][phi].et = 12'd0;
          end
          1: stim.grid[eta][phi].et = 12'(test_rng.range(0, 3));
          2: stim.grid[eta][phi].et = 12'(test_rng.next());
          default: stim.grid[eta][phi].et = 12'(test_rng.range(0, 1));
        endcase
      end
    end
    if (style == 0) begin
      repeat (test_rng.range(5, 40)) begin
        int eta;
        int phi;
        int peak;
        eta = test_rng.range(0, ETA_ROWS - 1);
        phi = test_rng.range(0, PHI_COLS - 1);
        peak = test_rng.range(1, 4095);
        for (int de = -2; de <= 2; de++) begin
          for (int dp = -2; dp <= 2; dp++) begin
            if (eta + de >= 0 && eta + de < ETA_ROWS) begin
              put(eta + de, (phi + dp + PHI_COLS) % PHI_COLS,
                  peak >> (2 * ((de < 0 ? -de : de) + (dp < 0 ? -dp : dp))));
            end
          end
        end
      end
    end
    if (test_rng.range(0, 3) == 0) begin
      stim.lane_good = random_lanes();
      stim.lane_good |= random_lanes();
    end
    stim.unlocked  = 1'(test_rng.next());
    stim.bad_frame = 1'(test_rng.next());
    case (test_rng.range(0, 3))
      0: stim.thr = 0;
      1: stim.thr = 1;
      2: stim.thr = test_rng.range(0, 3);
      default: stim.thr = test_rng.range(0, 300);
    endcase
    if (style == 2) begin
      repeat (test_rng.range(0, 4)) begin
        int eta;
        eta = test_rng.range(0, ETA_ROWS - 1);
        put(eta, test_rng.range(0, PHI_COLS - 1), 4095);
      end
    end
    // zero offsets, offsets of the dense styles' size, of cluster tails, and the full range
    case (test_rng.range(0, 3))
      0: stim.offsets = '0;
      1: random_offsets(3);
      2: random_offsets(40);
      default: random_offsets(255);
    endcase
  endfunction

  task automatic test_random();
    int first = queued;
    int overflows = 0;
    int zero_crossings = pileup_zero_crossings;
    int clamped = pileup_clamped;
    int saturated = pileup_saturated;
    int lowered = pileup_lowered;
    for (int k = 0; k < RANDOM_CROSSINGS; k++) begin
      random_stim(k % 4);
      queue_crossing();
    end
    drain();
    for (int k = first; k < queued; k++) overflows += (result_log[k].overflow != '0);
    $display("random: %0d crossings back to back, %0d with an overflowing quadrant",
             RANDOM_CROSSINGS, overflows);
    zero_crossings = pileup_zero_crossings - zero_crossings;
    clamped = pileup_clamped - clamped;
    saturated = pileup_saturated - saturated;
    lowered = pileup_lowered - lowered;
    $display("random: %0d crossings with zero offsets, towers lowered %0d, clamped to zero %0d,",
             zero_crossings, lowered, clamped, " saturated under an offset %0d", saturated);
    if (zero_crossings == 0 || zero_crossings == RANDOM_CROSSINGS) begin
      fail("random crossings do not mix zero and other offsets");
    end else if (lowered == 0 || clamped == 0 || saturated == 0) begin
      fail("random crossings miss a case of the pileup subtraction");
    end else begin
      passed++;
    end
  endtask

  // Worked cases of the subtraction on ring 9 with offset 40, and offsets that move a seed.
  task automatic test_pileup();
    int energies[7] = '{0, 39, 40, 41, 200, 4094, 4095};
    int corrected[7] = '{0, 0, 0, 1, 160, 4054, 4095};
    bit ok;
    result_t r;
    clear_stim();
    for (int eta = 0; eta < ETA_ROWS; eta++) stim.offsets[eta] = PU_OFFSET_W'(eta);
    stim.offsets[9] = 8'd40;
    stim.offsets[4] = 8'd255;
    for (int k = 0; k < 7; k++) begin
      stim.grid[9][2*k] = 18'(test_rng.next());
      put(9, 2 * k, energies[k]);
    end
    put(4, 20, 255);
    put(4, 22, 256);
    put(4, 24, 4095);
    stim.grid[4][24].had = 3'd5;
    stim.grid[4][24].fine_grain = 1'b1;
    stim.grid[2][12] = 18'(test_rng.next());
    stim.lane_good[13] = 1'b0;
    send(r);
    ok = 1'b1;
    for (int k = 0; k < 7; k++) begin
      ok &= int'(last_corrected[9][2*k].et) == corrected[k];
      ok &= last_corrected[9][2*k][CAL_ET_W+:6] == last_gated[9][2*k][CAL_ET_W+:6];
    end
    ok &= last_corrected[4][20].et == 12'd0 && last_corrected[4][22].et == 12'd1;
    ok &= last_corrected[4][24] == last_gated[4][24] && last_corrected[4][24].et == 12'd4095;
    ok &= last_corrected[2][12] == 18'h30000 && last_corrected[3][15] == 18'h30000;
    if (!ok) fail("reference subtraction differs from the worked towers");
    else passed++;
    expect_seeds("ring 9 under offset 40", r, 0, {9, 6});
    expect_seeds("ring 9 under offset 40", r, 1, {9, 12, 9, 10, 9, 8});
    expect_seeds("ring 4 under offset 255", r, 2, {4, 22});
    expect_seeds("saturated tower under offset 255", r, 3, {4, 24});
    // An offset on the lower ring hands the seed to its forward neighbour, and one that
    // takes a tower below the threshold removes its seed.
    clear_stim();
    put(10, 12, 100);
    put(11, 12, 90);
    put(6, 3, 5);
    send(r);
    expect_seeds("equal offsets", r, 1, {10, 12});
    expect_seeds("equal offsets", r, 0, {6, 3});
    stim.offsets[10] = 8'd20;
    stim.offsets[6]  = 8'd5;
    send(r);
    expect_seeds("offset on the lower ring", r, 1, {11, 12});
    expect_no_seeds("tower brought to zero", r, 0);
    stim.offsets[6] = 8'd4;
    stim.thr = 2;
    send(r);
    expect_no_seeds("tower brought below the threshold", r, 0);
    // back to back with the offsets changing every crossing
    for (int k = 0; k < 40; k++) begin
      random_stim(k % 4);
      queue_crossing();
    end
    drain();
  endtask

  // A re-timing flush drops the crossing in the assembly buffer or in the stages, with any
  // crossing behind it, and the crossings of the new timing come through whole. A flush in the
  // cycle the event leaves does not withdraw it.
  task automatic test_flush();
    for (int at = 0; at <= FRAME_WORDS - 1 + STAGES; at++) begin
      random_stim(0);
      stim.flush_at = at;
      queue_crossing();
      repeat (3) begin
        random_stim(0);
        queue_crossing();
      end
      drain();
    end
    if (met_flush == 0) fail("no event left the port in a flush cycle");
  endtask

  // A reset in the assembly buffer or in the stages, then crossings of the timing that is
  // established after it.
  task automatic test_reset();
    for (int at = 0; at < FRAME_WORDS - 1 + STAGES; at += 3) begin
      random_stim(0);
      stim.reset_at = at;
      queue_crossing();
      repeat (3) begin
        random_stim(2);
        queue_crossing();
      end
      drain();
    end
  endtask

  // ORBIT_LEN 1
  // Every crossing carries tag 0, so the tag cannot tell one crossing's offsets from the last
  // one's. Random crossings back to back, then the flush and reset cases, at the new length.
  task automatic test_short_orbit();
    drain();
    orbit_length = 1;
    marker_request = 1'b1;
    tick();
    for (int k = 0; k < 60; k++) begin
      random_stim(k % 4);
      queue_crossing();
    end
    drain();
    test_flush();
    test_reset();
    $display("short orbit: ORBIT_LEN %0d in force", timing.orbit_len);
    if (timing.orbit_len != TAG_W'(1)) fail("ORBIT_LEN 1 not in force at the end of the short orbit");
    else passed++;
    orbit_length = ORBIT_LEN_RESET;
    marker_request = 1'b1;
    tick();
  endtask

  // SEED_THR seen in cycle P(N) is the one crossing N uses. Setting it in P(N) stands for a
  // write completing in P(N)-1, setting it in P(N)+1 for a write completing in P(N).
  task automatic test_threshold_carry();
    result_t r;
    for (int depth = 0; depth <= MAX_SKEW; depth += 4) begin
      drain();
      marker_depth = depth;
      marker_request = 1'b1;
      tick();
      clear_stim();
      put(6, 3, 5);
      put(6, 12, 9);
      stim.thr = 1;
      send(r);
      expect_seeds("threshold 1 at phase 0", r, 0, {6, 3});
      stim.thr = 8;
      stim.thr_at = 1;
      send(r);
      expect_seeds("threshold 8 one cycle after phase 0", r, 0, {6, 3});
      stim.thr = 3;
      stim.thr_at = 0;
      send(r);
      expect_seeds("threshold 3 at phase 0", r, 0, {6, 3});
      for (int at = 1; at < FRAME_WORDS; at++) begin
        stim.thr = (at % 2) ? 6 : 1;
        stim.thr_at = at;
        send(r);
        if (at % 2) expect_seeds($sformatf("threshold 6 set %0d after phase 0", at), r, 0, {6, 3});
        else expect_no_seeds($sformatf("threshold 1 set %0d after phase 0", at), r, 0);
      end
      // back to back with changes in every crossing
      for (int k = 0; k < 40; k++) begin
        random_stim(0);
        stim.thr_at = test_rng.range(0, FRAME_WORDS - 1);
        queue_crossing();
      end
      drain();
    end
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    driver_rng = new(seed, 1);
    test_rng = new(seed, 2);
    timing = '0;
    seed_thr = 12'd1;
    rst_n = 1'b0;
    repeat (4) tick();
    rst_n = 1'b1;
    marker_request = 1'b1;
    tick();

    test_equal_neighbours();
    test_plateaus();
    test_quadrant_edges();
    test_overflow();
    test_eta_edges();
    test_gate();
    test_threshold();
    test_threshold_carry();
    test_pileup();
    test_random();
    test_flush();
    test_reset();
    test_short_orbit();

    repeat (4) tick();
    $display("stimulus of seed %0d: driver %0d draws, digest %08h; test %0d draws, digest %08h", seed,
             driver_rng.draws, driver_rng.digest, test_rng.draws, test_rng.digest);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "cluster finder bench failed");
    $finish;
  end

  // COVER POINTS
  // The output carries the gated grid, so a tie shows as a seed with an equal backward
  // neighbour. A forward neighbour that ties takes the seed and shows the same way from its side.
  function automatic int cover_et(mzg_cluster_t c, int eta, int phi);
    if (eta < 0 || eta >= ETA_ROWS) return -1;
    return int'(c.grid[eta][(phi+PHI_COLS)%PHI_COLS].et);
  endfunction

  logic [3:0] cover_tie;
  logic       cover_eta_first;
  logic       cover_eta_last;
  logic       cover_phi_wrap;

  always_comb begin
    cover_tie       = '0;
    cover_eta_first = 1'b0;
    cover_eta_last  = 1'b0;
    cover_phi_wrap  = 1'b0;
    if (event_out.valid) begin
      for (int q = 0; q < NUM_QUADS; q++) begin
        for (int k = 0; k < MAX_SEEDS; k++) begin
          mzg_seed_t s;
          s = event_out.seeds[q][k];
          if (s.valid) begin
            if (cover_et(event_out, int'(s.eta) - 1, int'(s.phi) - 1) == int'(s.et)) cover_tie[0] = 1'b1;
            if (cover_et(event_out, int'(s.eta) - 1, int'(s.phi)) == int'(s.et)) cover_tie[1] = 1'b1;
            if (cover_et(event_out, int'(s.eta) - 1, int'(s.phi) + 1) == int'(s.et)) cover_tie[2] = 1'b1;
            if (cover_et(event_out, int'(s.eta), int'(s.phi) - 1) == int'(s.et)) cover_tie[3] = 1'b1;
            if (s.eta == 0) cover_eta_first = 1'b1;
            if (s.eta == ETA_W'(ETA_ROWS - 1)) cover_eta_last = 1'b1;
            if (s.phi == 0 || s.phi == PHI_W'(PHI_COLS - 1)) cover_phi_wrap = 1'b1;
          end
        end
      end
    end
  end

  cp_seeds_tie_lower_eta_lower_phi: cover property (@(posedge clk) cover_tie[0]);
  cp_seeds_tie_lower_eta: cover property (@(posedge clk) cover_tie[1]);
  cp_seeds_tie_lower_eta_higher_phi: cover property (@(posedge clk) cover_tie[2]);
  cp_seeds_tie_lower_phi: cover property (@(posedge clk) cover_tie[3]);
  cp_seeds_overflow_q0: cover property (@(posedge clk) event_out.valid && event_out.overflow[0]);
  cp_seeds_overflow_q1: cover property (@(posedge clk) event_out.valid && event_out.overflow[1]);
  cp_seeds_overflow_q2: cover property (@(posedge clk) event_out.valid && event_out.overflow[2]);
  cp_seeds_overflow_q3: cover property (@(posedge clk) event_out.valid && event_out.overflow[3]);
  cp_seeds_eta_0: cover property (@(posedge clk) cover_eta_first);
  cp_seeds_eta_23: cover property (@(posedge clk) cover_eta_last);
  cp_seeds_phi_wrap: cover property (@(posedge clk) cover_phi_wrap);

endmodule
