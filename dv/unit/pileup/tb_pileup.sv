// Self-checking testbench of the pileup estimate, its register window and its holding entry.
module tb_pileup;
  import mzg_pkg::*;
  import mzg_unit_random_pkg::*;
  import pileup_ref_pkg::*;

  localparam mzg_cfg_t CFG = MZG_CFG_DEFAULT;
  localparam int RELEASE = int'(release_offset(CFG));
  localparam int BALANCE = int'(pileup_balance(CFG));

  // Cycles after P(C)+A: word 8 released, bin selected and the entry applied, bin and offsets out
  localparam int WORD8_DELAY = FRAME_WORDS - 1 + RELEASE;
  localparam int SELECT_DELAY = WORD8_DELAY + int'(CFG.pileup_stages) - 1;
  localparam int OUTPUT_DELAY = WORD8_DELAY + int'(CFG.pileup_stages);
  localparam int ESTIMATE_DELAY = OUTPUT_DELAY + BALANCE;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int BUS_TIMEOUT = 64;
  // The register file answers the host one cycle after the window, and the next APB transfer
  // needs a setup cycle, so a new window access starts three cycles after an answer at the
  // earliest.
  localparam int BUS_GAP = 3;
  localparam int SHORT_ORBIT = 37;
  localparam int RESET_SKIP = 2;  // cycles at the start before the reset values are checked

  typedef struct packed {
    logic                                              from_register;  // port keeps its values
    logic [RAW_ET_W-1:0]                               threshold;
    logic [ETA_ROWS-1:0]                               ring_mask;
    logic [NUM_LANES-1:0]                              keep;
    logic [TOWER_WORDS-1:0][NUM_LANES-1:0][LANE_W-1:0] words;
  } stimulus_t;

  typedef struct packed {
    logic [RAW_ET_W-1:0] threshold;
    logic [ETA_ROWS-1:0] ring_mask;
  } port_values_t;

  // CLOCK, RESET AND DUT
  logic                         clk = 1'b0;
  logic                         rst_n;
  mzg_timing_t                  timing;
  mzg_release_t                 release_word;
  logic          [RAW_ET_W-1:0] tower_thr;
  logic          [ETA_ROWS-1:0] ring_mask;
  mzg_pileup_t                  pileup;
  mzg_pu_est_t                  estimate;
  mzg_rbus_req_t                bus_req;
  mzg_rbus_rsp_t                bus_rsp;

  mzg_pileup #(
      .CFG      (CFG),
      .req_t    (mzg_release_t),
      .rsp_t    (mzg_pileup_t),
      .est_t    (mzg_pu_est_t),
      .bus_req_t(mzg_rbus_req_t),
      .bus_rsp_t(mzg_rbus_rsp_t)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .timing_i   (timing),
      .release_i  (release_word),
      .tower_thr_i(tower_thr),
      .ring_mask_i(ring_mask),
      .pileup_o   (pileup),
      .estimate_o (estimate),
      .rbus_req_i (bus_req),
      .rbus_rsp_o (bus_rsp)
  );

  // The clock starts at 0 without an edge, so no process sees a falling edge at time 0
  initial forever #5 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // TALLIES AND COVER POINTS
  int passed = 0;
  int failed = 0;
  int pulses_checked = 0;
  int estimates_checked = 0;
  int answers_checked = 0;
  int holds_checked = 0;

  int cover_bin[PU_BINS];
  int cover_count_zero = 0;
  int cover_count_full = 0;
  int cover_waiting_write = 0;
  int cover_apply_flush = 0;
  int cover_apply_idle = 0;
  int cover_write_in_flush = 0;
  int cover_read_waiting = 0;
  int cover_dropped = 0;
  int cover_refused = 0;
  int cover_refused_waiting = 0;
  int cover_write_in_resync = 0;
  int cover_last_read = 0;
  int cover_at_threshold = 0;
  int cover_single_ring = 0;
  int cover_no_ring = 0;
  int cover_single_lane = 0;
  int cover_no_lane = 0;
  int cover_unordered_edges = 0;
  int cover_equal_edges = 0;
  int cover_edge_above = 0;
  int cover_threshold_min = 0;
  int cover_threshold_max = 0;
  int cover_in_flight[MAX_SKEW+1];

  function automatic void fail(string message);
    failed++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // TIMING
  // Crossing counters like the control block's. A marker requested in cycle m makes cycle m+1
  // phase 0 of crossing 0, with a flush when timing already runs. Reset stops them.
  bit marker_request = 1'b0;
  bit resync_request = 1'b0;
  int marker_depth = MAX_SKEW;
  int orbit_length = ORBIT_LEN_RESET;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing.running <= 1'b0;
      timing.flush <= 1'b0;
      timing.phase <= '0;
      timing.crossing <= '0;
      timing.crossing_start <= 1'b0;
      timing.orbit_len <= TAG_W'(ORBIT_LEN_RESET);
      timing.align_depth <= WORD_IDX_W'(MAX_SKEW);
      timing.resync <= 1'b0;
    end else begin
      timing.flush  <= marker_request && timing.running;
      timing.resync <= resync_request;
      if (marker_request) begin
        timing.running <= 1'b1;
        timing.phase <= '0;
        timing.crossing <= '0;
        timing.crossing_start <= 1'b1;
        timing.align_depth <= WORD_IDX_W'(marker_depth);
        timing.orbit_len <= TAG_W'(orbit_length);
      end else if (timing.running) begin
        timing.phase <= (timing.phase == PHASE_W'(FRAME_WORDS - 1)) ? '0 : timing.phase + 1'b1;
        timing.crossing_start <= timing.phase == PHASE_W'(FRAME_WORDS - 1);
        if (timing.phase == PHASE_W'(FRAME_WORDS - 1)) begin
          timing.crossing <= (timing.crossing == timing.orbit_len - 1'b1) ? '0 :
              timing.crossing + 1'b1;
        end
      end
    end
    marker_request <= 1'b0;
    resync_request <= 1'b0;
  end

  // STIMULUS GENERATORS
  // Every draw comes from a generator of the bench, one for the stream process and one for
  // the test thread, both seeded from +SEED. A seed then gives the same stimulus in every
  // simulator and build, whatever order the processes are evaluated in.
  int             seed;
  stimulus_random stream_rng;
  stimulus_random test_rng;

  // Ends each falling edge of the stream process, so the test thread acts after it
  event           driven;

  task automatic tick();
    @(driven);
  endtask

  // STIMULUS
  function automatic logic [RAW_ET_W-1:0] random_threshold(stimulus_random rng);
    case (rng.range(0, 5))
      0: return RAW_ET_W'(1);
      1: return RAW_ET_W'(MAX_RAW);
      default: return RAW_ET_W'(rng.range(1, MAX_RAW));
    endcase
  endfunction

  function automatic logic [ETA_ROWS-1:0] random_ring_mask(stimulus_random rng);
    logic [ETA_ROWS-1:0] mask;
    case (rng.range(0, 5))
      0: mask = '1;
      1: mask = '0;
      2: begin
        mask = '0;
        mask[rng.range(0, ETA_ROWS-1)] = 1'b1;
      end
      3: begin
        mask = '1;
        mask[rng.range(0, ETA_ROWS-1)] = 1'b0;
      end
      default: mask = ETA_ROWS'(rng.next());
    endcase
    return mask;
  endfunction

  function automatic logic [NUM_LANES-1:0] random_lanes(stimulus_random rng);
    logic [NUM_LANES-1:0] lanes;
    lanes[31:0] = rng.next();
    lanes[NUM_LANES-1:32] = (NUM_LANES - 32)'(rng.next());
    return lanes;
  endfunction

  function automatic logic [NUM_LANES-1:0] random_keep(stimulus_random rng);
    logic [NUM_LANES-1:0] keep;
    case (rng.range(0, 5))
      0: keep = '1;
      1: keep = '0;
      2: begin
        keep = '0;
        keep[rng.range(0, NUM_LANES-1)] = 1'b1;
      end
      3: begin
        keep = '1;
        keep[rng.range(0, NUM_LANES-1)] = 1'b0;
      end
      default: keep = random_lanes(rng);
    endcase
    return keep;
  endfunction

  // Raw ETs cluster at the threshold, one below and one above it
  function automatic int raw_near(stimulus_random rng, int threshold);
    case (rng.range(0, 7))
      0: return threshold;
      1: return (threshold > 0) ? threshold - 1 : 0;
      2: return (threshold < MAX_RAW) ? threshold + 1 : MAX_RAW;
      3: return 0;
      4: return MAX_RAW;
      default: return rng.range(0, MAX_RAW);
    endcase
  endfunction

  // The bits above the ET are random, so a unit that reads them into the count fails.
  function automatic logic [15:0] tower(stimulus_random rng, int et);
    logic [15:0] bits;
    bits = 16'(rng.next());
    bits[RAW_ET_W-1:0] = RAW_ET_W'(et);
    return bits;
  endfunction

  // A lane word of two towers, each drawn near the threshold, the lower half first
  function automatic logic [LANE_W-1:0] word_near(stimulus_random rng, int threshold);
    logic [LANE_W-1:0] word;
    for (int half = 0; half < 2; half++) begin
      int et;
      et = raw_near(rng, threshold);
      word[16*half+:16] = tower(rng, et);
    end
    return word;
  endfunction

  function automatic stimulus_t random_stimulus(stimulus_random rng);
    stimulus_t s;
    int threshold;
    s.from_register = 1'b0;
    s.threshold = random_threshold(rng);
    s.ring_mask = random_ring_mask(rng);
    s.keep = random_keep(rng);
    threshold = int'(s.threshold);
    for (int j = 0; j < TOWER_WORDS; j++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) s.words[j][lane] = word_near(rng, threshold);
    end
    return s;
  endfunction

  // Exactly count towers at or above the threshold on kept lanes and counted rings, and any
  // ET elsewhere.
  function automatic stimulus_t exact_stimulus(stimulus_random rng, int count, int threshold,
                                               bit wide_open);
    stimulus_t s;
    int eligible[$];
    s = random_stimulus(rng);
    s.threshold = RAW_ET_W'(threshold);
    if (wide_open) begin
      s.keep = '1;
      s.ring_mask = '1;
    end
    for (int pass = 0; pass < 2; pass++) begin
      eligible.delete();
      for (int j = 0; j < TOWER_WORDS; j++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          for (int half = 0; half < 2; half++) begin
            if (s.keep[lane] && s.ring_mask[ring_of(lane, half)]) begin
              eligible.push_back((j * NUM_LANES + lane) * 2 + half);
            end
          end
        end
      end
      if (eligible.size() >= count) break;
      s.keep = '1;
      s.ring_mask = '1;
    end
    for (int i = eligible.size() - 1; i > 0; i--) begin
      int k;
      int swap;
      k = rng.range(0, i);
      swap = eligible[i];
      eligible[i] = eligible[k];
      eligible[k] = swap;
    end
    for (int j = 0; j < TOWER_WORDS; j++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int half = 0; half < 2; half++) begin
          int et;
          et = rng.range(0, MAX_RAW);
          s.words[j][lane][16*half+:16] = tower(rng, et);
        end
      end
    end
    foreach (eligible[i]) begin
      int half = eligible[i] % 2;
      int lane = (eligible[i] / 2) % NUM_LANES;
      int j = eligible[i] / (2 * NUM_LANES);
      int et;
      if (i < count) begin
        et = rng.range(threshold, MAX_RAW);
        if (rng.range(0, 3) == 0) et = threshold;
      end else begin
        et = rng.range(0, threshold - 1);
        if (threshold > 1 && rng.range(0, 3) == 0) et = threshold - 1;
      end
      s.words[j][lane][16*half+:16] = tower(rng, et);
    end
    return s;
  endfunction

  function automatic mzg_release_t noise_release(stimulus_random rng);
    mzg_release_t w;
    w.valid = 1'b0;
    w.word = WORD_IDX_W'(rng.next());
    w.tag = TAG_W'(rng.next());
    for (int lane = 0; lane < NUM_LANES; lane++) w.data[lane] = rng.next();
    w.lane_good = random_lanes(rng);
    w.unlocked = 1'(rng.next());
    w.bad_frame = 1'(rng.next());
    return w;
  endfunction

  // Words 0 to 7 carry random keep bits and word 8 random lane data; neither may count.
  function automatic mzg_release_t release_of(stimulus_random rng, stimulus_t s, int j,
                                              logic [TAG_W-1:0] tag);
    mzg_release_t w;
    w = noise_release(rng);
    w.valid = 1'b1;
    w.word = WORD_IDX_W'(j);
    w.tag = tag;
    if (j < TOWER_WORDS) w.data = s.words[j];
    else w.lane_good = s.keep;
    return w;
  endfunction

  // ALIGNER STREAM AND REGISTER PORTS
  // At phase 0 the next planned crossing (or a random one) takes the crossing number, and its
  // words are released where the aligner releases them. The threshold and ring mask ports
  // carry noise in every other cycle, or hold the register values.
  stimulus_t    plan             [$];
  mzg_release_t scheduled        [int];
  port_values_t port_change      [int];
  bit           port_noise = 1'b1;
  bit           port_changed = 1'b0;
  bit           word_in_flush = 1'b1;  // the word released in the flush cycle stays on the port
  logic         [RAW_ET_W-1:0] register_thr = RAW_ET_W'(1);
  logic         [ETA_ROWS-1:0] register_mask = '1;
  int           crossings_started = 0;

  always @(negedge clk) begin
    stimulus_t s;
    int dropped_words[$];
    int base;
    if (port_change.exists(cycle)) begin
      register_thr  = port_change[cycle].threshold;
      register_mask = port_change[cycle].ring_mask;
      port_change.delete(cycle);
    end
    // Register writes complete two cycles apart at the closest, and none lands in the cycle
    // before phase 0, where the crossing's own values take the ports.
    if (port_noise) begin
      if (port_changed || (timing.running && timing.phase == PHASE_W'(FRAME_WORDS - 1))) begin
        port_changed = 1'b0;
      end else if (stream_rng.range(0, 1) != 0) begin
        tower_thr = random_threshold(stream_rng);
        ring_mask = ETA_ROWS'(stream_rng.next());
        port_changed = 1'b1;
      end else begin
        port_changed = 1'b0;
      end
    end else begin
      tower_thr = register_thr;
      ring_mask = register_mask;
    end
    if (rst_n !== 1'b1) begin
      scheduled.delete();
      release_word = noise_release(stream_rng);
    end else begin
      if (timing.flush) begin
        foreach (scheduled[c]) if (c > cycle || (c == cycle && !word_in_flush)) dropped_words.push_back(c);
        foreach (dropped_words[i]) scheduled.delete(dropped_words[i]);
      end
      if (timing.running && timing.crossing_start) begin
        s = (plan.size() != 0) ? plan.pop_front() : random_stimulus(stream_rng);
        if (!s.from_register) begin
          tower_thr = s.threshold;
          ring_mask = s.ring_mask;
          port_changed = 1'b1;
        end
        crossings_started++;
        base = cycle + int'(timing.align_depth) + RELEASE;
        for (int j = 0; j < FRAME_WORDS; j++) scheduled[base+j] = release_of(stream_rng, s, j, timing.crossing);
      end
      if (scheduled.exists(cycle)) begin
        release_word = scheduled[cycle];
        scheduled.delete(cycle);
      end else begin
        release_word = noise_release(stream_rng);
      end
    end
    ->driven;
  end

  // REFERENCE MODEL
  // Runs at each rising edge on the values the unit samples there, so the cycle it handles is
  // the cycle that edge ends.
  class crossing_rec;
    int p;
    int depth;
    int tag;
    int threshold;
    logic [ETA_ROWS-1:0] ring_mask;
    int lane_count[NUM_LANES];
    int words_seen;
    bit counted;
    int count;
    bit dropped;
    pu_table table_used;
  endclass

  crossing_rec  flight         [$];
  pu_table      first_use;  // every write from the cycle it takes effect
  pu_table      applied;  // the table as the holding entry fills it
  logic  [31:0] last_value;
  int           current_p;
  int           current_depth;

  bit           entry_full;
  int           entry_effect;
  int           entry_apply;
  int           entry_addr;
  logic  [31:0] entry_data;

  bit           request_active;
  int           request_first;
  bit           request_write;
  int           request_addr;
  logic  [31:0] request_wdata;
  bit           request_taken;
  int           request_ready;
  logic  [31:0] request_rdata;

  mzg_pileup_t  expect_pileup  [int];
  mzg_pu_est_t  expect_estimate[int];
  mzg_pileup_t  held;
  bit           hold_valid;

  function automatic void model_reset();
    flight.delete();
    first_use.reset();
    applied.reset();
    last_value = '0;
    entry_full = 1'b0;
    request_active = 1'b0;
    expect_pileup.delete();
    expect_estimate.delete();
    hold_valid = 1'b0;
  endfunction

  function automatic bit ascending(pu_table t);
    for (int i = 1; i < PU_EDGES; i++) if (t.edges[i] < t.edges[i-1]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void sample_table_cover(pu_table t);
    bit equal = 1'b0;
    bit above = 1'b0;
    for (int i = 0; i < PU_EDGES; i++) begin
      if (t.edges[i] > MAX_COUNT) above = 1'b1;
      for (int k = i + 1; k < PU_EDGES; k++) if (t.edges[i] == t.edges[k]) equal = 1'b1;
    end
    if (!ascending(t)) cover_unordered_edges++;
    if (equal) cover_equal_edges++;
    if (above) cover_edge_above++;
  endfunction

  function automatic void model_flush(int k);
    int late[$];
    foreach (flight[i]) begin
      if (flight[i].p < k && flight[i].p + flight[i].depth + SELECT_DELAY >= k && !flight[i].dropped) begin
        flight[i].dropped = 1'b1;
        cover_dropped++;
      end
    end
    foreach (expect_pileup[c]) if (c > k) late.push_back(c);
    foreach (late[i]) expect_pileup.delete(late[i]);
    late.delete();
    foreach (expect_estimate[c]) if (c > k) late.push_back(c);
    foreach (late[i]) expect_estimate.delete(late[i]);
    hold_valid = 1'b0;
  endfunction

  function automatic void model_crossing(int k);
    crossing_rec rec = new();
    int in_flight = 0;
    rec.p = k;
    rec.depth = int'(timing.align_depth);
    rec.tag = int'(timing.crossing);
    rec.threshold = int'(tower_thr);
    rec.ring_mask = ring_mask;
    rec.words_seen = 0;
    rec.counted = 1'b0;
    rec.count = 0;
    rec.dropped = 1'b0;
    foreach (rec.lane_count[l]) rec.lane_count[l] = 0;
    rec.table_used = first_use.copy();
    foreach (flight[i]) if (!flight[i].dropped && !flight[i].counted) in_flight++;
    if (in_flight <= MAX_SKEW) cover_in_flight[in_flight]++;
    if ($countones(rec.ring_mask) == 1) cover_single_ring++;
    if (rec.ring_mask == '0) cover_no_ring++;
    if (rec.threshold == 1) cover_threshold_min++;
    if (rec.threshold == MAX_RAW) cover_threshold_max++;
    flight.push_back(rec);
    current_p = k;
    current_depth = rec.depth;
  endfunction

  function automatic void model_word(int k);
    crossing_rec rec;
    int j;
    rec = null;
    for (int pass = 0; pass < 2 && rec == null; pass++) begin
      foreach (flight[i]) begin
        int base = flight[i].p + flight[i].depth + RELEASE;
        if (k >= base && k <= base + WORD8_DELAY - RELEASE && (pass == 1 || !flight[i].dropped)) rec = flight[i];
      end
    end
    if (rec == null) begin
      fail("bench: a word was released outside every crossing");
      return;
    end
    if (rec.dropped) return;
    j = k - (rec.p + rec.depth + RELEASE);
    if (int'(release_word.word) != j || int'(release_word.tag) != rec.tag) begin
      fail($sformatf("bench: word %0d tag %0d released in the slot of word %0d tag %0d",
                     release_word.word, release_word.tag, j, rec.tag));
    end
    if (j < TOWER_WORDS) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        rec.lane_count[lane] += word_count(lane, release_word.data[lane], rec.threshold, rec.ring_mask);
        for (int half = 0; half < 2; half++) begin
          if (rec.ring_mask[ring_of(lane, half)]
              && int'(release_word.data[lane][16*half+:RAW_ET_W]) == rec.threshold) begin
            cover_at_threshold++;
          end
        end
      end
      rec.words_seen++;
    end else begin
      rec.count = 0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (release_word.lane_good[lane]) rec.count += rec.lane_count[lane];
      end
      if ($countones(release_word.lane_good) == 1) cover_single_lane++;
      if (release_word.lane_good == '0) cover_no_lane++;
      rec.counted = 1'b1;
    end
  endfunction

  function automatic void model_select(int k);
    crossing_rec done[$];
    crossing_rec keep[$];
    foreach (flight[i]) begin
      if (flight[i].p + flight[i].depth + SELECT_DELAY <= k) done.push_back(flight[i]);
      else keep.push_back(flight[i]);
    end
    flight = keep;
    foreach (done[i]) begin
      crossing_rec rec = done[i];
      mzg_pileup_t out;
      mzg_pu_est_t est;
      int bin;
      if (rec.dropped) continue;
      if (rec.p + rec.depth + SELECT_DELAY != k || !rec.counted || rec.words_seen != TOWER_WORDS) begin
        fail($sformatf("bench: crossing %0d missed words (%0d of 8, word 8 %0b)", rec.tag,
                       rec.words_seen, rec.counted));
        continue;
      end
      bin = rec.table_used.bin_of(rec.count);
      sample_table_cover(rec.table_used);
      out.valid = 1'b1;
      out.tag = TAG_W'(rec.tag);
      out.count = PU_COUNT_W'(rec.count);
      out.bin = PU_BIN_W'(bin);
      for (int r = 0; r < ETA_ROWS; r++) out.offsets[r] = PU_OFFSET_W'(rec.table_used.offsets[r][bin]);
      expect_pileup[k+1] = out;
      est.valid = 1'b1;
      est.tag = out.tag;
      est.count = out.count;
      est.bin = out.bin;
      expect_estimate[k+1+BALANCE] = est;
      last_value = last_word(rec.count, bin, rec.tag);
    end
  endfunction

  // The window samples a new access; a read returns the values held in this cycle.
  function automatic void model_request(int k);
    request_active = 1'b1;
    request_first = k;
    request_write = bus_req.write;
    request_addr = int'(bus_req.addr);
    request_wdata = bus_req.wdata;
    request_taken = 1'b0;
    request_rdata = '0;
    if (!request_write) begin
      request_rdata = (request_addr == LAST_ADDR) ? last_value : applied.read(request_addr);
      if (request_addr == LAST_ADDR) cover_last_read++;
      if (entry_full && request_addr == entry_addr) cover_read_waiting++;
    end
    if (!is_mapped(request_addr, request_write)) begin
      cover_refused++;
      if (entry_full) cover_refused_waiting++;
    end
  endfunction

  function automatic void model_answer(int k);
    bit refused = !is_mapped(request_addr, request_write);
    if (!request_active) begin
      fail("window answered with no access");
      return;
    end
    if (!request_taken) begin
      fail($sformatf("%s 0x%0h answered in %0d, before the holding entry was free",
                     request_write ? "write" : "read", request_addr, k));
    end else if (request_ready != k) begin
      fail($sformatf("%s 0x%0h sampled in %0d answered in %0d, expected %0d",
                     request_write ? "write" : "read", request_addr, request_first, k, request_ready));
    end else begin
      passed++;
    end
    answers_checked++;
    if (bus_rsp.err !== refused) begin
      fail($sformatf("%s 0x%0h: err %0b, expected %0b", request_write ? "write" : "read",
                     request_addr, bus_rsp.err, refused));
    end else if (!request_write && !refused && bus_rsp.rdata !== request_rdata) begin
      fail($sformatf("read 0x%0h sampled in %0d: 0x%0h, expected 0x%0h", request_addr,
                     request_first, bus_rsp.rdata, request_rdata));
    end else begin
      passed++;
    end
    if (request_write && !refused) begin
      if (entry_full) begin
        fail($sformatf("write 0x%0h took effect with the holding entry full", request_addr));
        applied.write(entry_addr, entry_data);
      end
      first_use.write(request_addr, request_wdata);
      entry_full = 1'b1;
      entry_effect = k;
      entry_addr = request_addr;
      entry_data = request_wdata;
      entry_apply = timing.running ? current_p + current_depth + SELECT_DELAY : k;
      if (timing.flush) cover_write_in_flush++;
      if (timing.resync) cover_write_in_resync++;
    end
    request_active = 1'b0;
  endfunction

  function automatic bit entry_applies(int k);
    return entry_full && (entry_apply <= k || (timing.flush && entry_effect < k));
  endfunction

  function automatic void model_apply(int k);
    if (!entry_applies(k)) return;
    applied.write(entry_addr, entry_data);
    entry_full = 1'b0;
    if (entry_apply == entry_effect && !timing.running) cover_apply_idle++;
    else if (entry_apply > k) cover_apply_flush++;
  endfunction

  function automatic void model_step();
    int k = cycle;
    if (timing.flush) model_flush(k);
    if (timing.running && timing.crossing_start) model_crossing(k);
    if (!request_active && bus_req.valid === 1'b1) model_request(k);
    if (request_active && !request_taken) begin
      if (!(request_write && is_table_addr(request_addr)) || !entry_full || entry_applies(k)) begin
        request_taken = 1'b1;
        request_ready = k + 1;
        if (k > request_first) cover_waiting_write++;
      end
    end
    if (release_word.valid === 1'b1) model_word(k);
    model_select(k);
    model_apply(k);
    if (bus_rsp.ready === 1'b1) model_answer(k);
    // a write taking effect while timing is not running is applied at the end of that cycle
    model_apply(k);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_reset();
    else model_step();
  end

  // OUTPUT CHECKS
  function automatic string offsets_text(logic [ETA_ROWS-1:0][PU_OFFSET_W-1:0] offsets);
    string text = "";
    for (int r = 0; r < ETA_ROWS; r++) text = {text, $sformatf(" %0d", offsets[r])};
    return text;
  endfunction

  function automatic void check_pileup();
    mzg_pileup_t want;
    if (expect_pileup.exists(cycle)) begin
      want = expect_pileup[cycle];
      expect_pileup.delete(cycle);
      pulses_checked++;
      if (pileup.valid !== 1'b1) begin
        fail($sformatf("no pileup output for crossing %0d (N %0d, bin %0d)", want.tag, want.count,
                       want.bin));
      end else if (pileup.tag !== want.tag || pileup.count !== want.count || pileup.bin !== want.bin) begin
        fail($sformatf("pileup output tag %0d N %0d bin %0d, expected tag %0d N %0d bin %0d",
                       pileup.tag, pileup.count, pileup.bin, want.tag, want.count, want.bin));
      end else if (pileup.offsets !== want.offsets) begin
        fail($sformatf("pileup offsets of crossing %0d bin %0d:%s, expected%s", want.tag, want.bin,
                       offsets_text(pileup.offsets), offsets_text(want.offsets)));
      end else begin
        passed++;
      end
      cover_bin[want.bin]++;
      if (want.count == 0) cover_count_zero++;
      if (int'(want.count) == MAX_COUNT) cover_count_full++;
      held = want;
      hold_valid = 1'b1;
    end else if (pileup.valid !== 1'b0) begin
      fail($sformatf("unexpected pileup output tag %0d N %0d", pileup.tag, pileup.count));
    end else if (hold_valid) begin
      holds_checked++;
      if (pileup.tag !== held.tag || pileup.count !== held.count || pileup.bin !== held.bin
          || pileup.offsets !== held.offsets) begin
        fail($sformatf("pileup output of crossing %0d not held (tag %0d N %0d bin %0d)", held.tag,
                       pileup.tag, pileup.count, pileup.bin));
        hold_valid = 1'b0;
      end
    end
  endfunction

  function automatic void check_estimate();
    mzg_pu_est_t want;
    if (expect_estimate.exists(cycle)) begin
      want = expect_estimate[cycle];
      expect_estimate.delete(cycle);
      estimates_checked++;
      if (estimate.valid !== 1'b1) begin
        fail($sformatf("no estimate for crossing %0d", want.tag));
      end else if (estimate.tag !== want.tag || estimate.count !== want.count || estimate.bin !== want.bin) begin
        fail($sformatf("estimate tag %0d N %0d bin %0d, expected tag %0d N %0d bin %0d", estimate.tag,
                       estimate.count, estimate.bin, want.tag, want.count, want.bin));
      end else begin
        passed++;
      end
    end else if (estimate.valid !== 1'b0) begin
      fail($sformatf("unexpected estimate tag %0d N %0d", estimate.tag, estimate.count));
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n !== 1'b1) begin
      if (cycle >= RESET_SKIP && (pileup.valid !== 1'b0 || estimate.valid !== 1'b0 || bus_rsp.ready !== 1'b0)) begin
        fail("output valid or window answer in reset");
      end
    end else begin
      check_pileup();
      check_estimate();
    end
  end

  // HOST
  int          last_answer = -100;
  int          bus_first;
  int          bus_answer;
  bit          bus_aborted;

  // The request stays valid through the answer cycle, as the register file holds it.
  task automatic bus_access(bit write, int addr, logic [31:0] wdata);
    int waited = 0;
    bus_aborted = 1'b0;
    while (cycle < last_answer + BUS_GAP || rst_n !== 1'b1) tick();
    bus_req.valid = 1'b1;
    bus_req.write = write;
    bus_req.addr  = 14'(addr);
    bus_req.wdata = wdata;
    bus_first = cycle;
    forever begin
      tick();
      if (rst_n !== 1'b1) begin
        bus_req = '0;
        bus_aborted = 1'b1;
        last_answer = -100;
        return;
      end
      if (bus_rsp.ready === 1'b1) break;
      waited++;
      if (waited > BUS_TIMEOUT) $fatal(1, "register window: no answer at word address 0x%0h", addr);
    end
    bus_answer  = cycle;
    last_answer = cycle;
    tick();
    bus_req = '0;
  endtask

  task automatic write_reg(int addr, logic [31:0] data);
    bus_access(1'b1, addr, data);
  endtask

  task automatic read_reg(int addr);
    bus_access(1'b0, addr, '0);
  endtask

  // Starts a write that takes effect in cycle effect when the holding entry is free.
  task automatic write_at(int effect, int addr, logic [31:0] data);
    if (effect - 1 < cycle || effect - 1 < last_answer + BUS_GAP) begin
      fail($sformatf("bench: write for cycle %0d planned too late", effect));
    end
    while (cycle < effect - 1) tick();
    write_reg(addr, data);
  endtask

  task automatic wait_cycle(int target);
    while (cycle < target) tick();
  endtask

  task automatic wait_entry_free();
    while (entry_full || request_active) tick();
  endtask

  // Phase 0 of the current crossing, read from the timing at a falling edge
  function automatic int last_p();
    return cycle - int'(timing.phase);
  endfunction

  // First phase 0 from which cycle P+offset-1 can still start a window access
  function automatic int next_phase0(int offset);
    int p = last_p();
    int start = (cycle > last_answer + BUS_GAP) ? cycle : last_answer + BUS_GAP;
    while (p + offset - 1 < start + 1) p += FRAME_WORDS;
    return p;
  endfunction

  function automatic logic [31:0] random_word32();
    return test_rng.next();
  endfunction

  function automatic int random_offset_addr();
    int ring;
    ring = test_rng.range(0, ETA_ROWS - 1);
    return offset_addr(ring, test_rng.range(0, PU_BINS - 1));
  endfunction

  // TIMING CONTROL
  task automatic marker(int depth);
    marker_depth   = depth;
    marker_request = 1'b1;
    tick();
  endtask

  task automatic retime(int depth);
    resync_request = 1'b1;
    repeat (test_rng.range(2, 12)) tick();
    marker(depth);
  endtask

  // Reset edges sit just after a rising edge, as the block's reset synchronizer releases it.
  int reset_release = 0;

  task automatic reset_block(int cycles);
    @(posedge clk);
    #1 rst_n = 1'b0;
    last_answer = -100;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
    reset_release = cycle;
  endtask

  task automatic run_plan();
    while (plan.size() != 0) tick();
  endtask

  task automatic settle();
    repeat (ESTIMATE_DELAY + MAX_SKEW + FRAME_WORDS) tick();
  endtask

  task automatic write_edges(int edges[PU_EDGES]);
    for (int i = 0; i < PU_EDGES; i++) write_reg(EDGE_ADDR + i, 32'(edges[i]) | (random_word32() & 32'hFFFF_FC00));
  endtask

  // TESTS
  task automatic test_reference();
    pu_table t = new();
    int descending[PU_EDGES] = '{700, 600, 500, 400, 300, 200, 100};
    if (word_count(13, 32'h03FF_0005, 5, '1) != 2 || word_count(13, 32'h03FF_0005, 6, '1) != 1
        || word_count(13, 32'hFC05_03FF, 6, 24'h000008) != 0
        || word_count(13, 32'hFC05_03FF, 6, 24'h000004) != 1
        || word_count(47, 32'h0001_0001, 1, 24'h400000) != 1) begin
      fail("reference: tower count of a lane word");
    end
    if (t.bin_of(95) != 0 || t.bin_of(96) != 1 || t.bin_of(672) != 7 || t.bin_of(0) != 0) begin
      fail("reference: bin with the reset edges");
    end
    foreach (descending[i]) t.edges[i] = descending[i];
    if (t.bin_of(450) != 4 || t.bin_of(99) != 0 || t.bin_of(100) != 1 || t.bin_of(MAX_COUNT) != 7) begin
      fail("reference: bin with descending edges");
    end
    if (last_word(768, 7, 'hABC) != 32'h0ABC_7300) fail("reference: PU_LAST fields");
  endtask

  // Reset values, every unmapped word of the window and the read-only PU_LAST
  task automatic test_window_map();
    for (int i = 0; i < PU_EDGES; i++) read_reg(EDGE_ADDR + i);
    read_reg(LAST_ADDR);
    for (int r = 0; r < ETA_ROWS; r++) for (int b = 0; b < PU_BINS; b++) read_reg(offset_addr(r, b));
    for (int addr = 0; addr < WINDOW_WORDS; addr++) begin
      if (is_mapped(addr, 1'b0)) continue;
      read_reg(addr);
      write_reg(addr, random_word32());
    end
    write_reg(LAST_ADDR, random_word32());
    read_reg(LAST_ADDR);
    for (int i = 0; i < PU_EDGES; i++) read_reg(EDGE_ADDR + i);
    for (int r = 0; r < ETA_ROWS; r++) for (int b = 0; b < PU_BINS; b++) read_reg(offset_addr(r, b));
  endtask

  // Without timing every write is applied at once, so a host never waits.
  task automatic test_idle_writes();
    for (int i = 0; i < PU_EDGES; i++) begin
      write_reg(EDGE_ADDR + i, random_word32());
      read_reg(EDGE_ADDR + i);
    end
    for (int k = 0; k < 64; k++) begin
      int addr;
      addr = random_offset_addr();
      write_reg(addr, random_word32());
      read_reg(addr);
    end
    for (int r = 0; r < ETA_ROWS; r++) begin
      for (int b = 0; b < PU_BINS; b++) write_reg(offset_addr(r, b), test_rng.range(0, 255));
    end
    write_edges('{96, 192, 288, 384, 480, 576, 672});
  endtask

  // Random crossings with host traffic of every kind between them
  task automatic test_random(int count);
    int target = crossings_started + count;
    port_noise = 1'b1;
    while (crossings_started < target) begin
      int addr;
      repeat (test_rng.range(0, 14)) tick();
      case (test_rng.range(0, 9))
        0, 1, 2: begin
          addr = random_offset_addr();
          write_reg(addr, random_word32());
        end
        3: begin
          addr = EDGE_ADDR + test_rng.range(0, PU_EDGES - 1);
          write_reg(addr, test_rng.range(0, MAX_COUNT + 40));
        end
        4, 5: read_reg(LAST_ADDR);
        6: read_reg(random_offset_addr());
        7: read_reg(EDGE_ADDR + test_rng.range(0, PU_EDGES - 1));
        8: begin
          addr = test_rng.range(0, WINDOW_WORDS - 1);
          if (test_rng.range(0, 1)) write_reg(addr, random_word32());
          else read_reg(addr);
        end
        default: write_reg(LAST_ADDR, random_word32());
      endcase
    end
  endtask

  task automatic test_ring_masks();
    stimulus_t s;
    logic [ETA_ROWS-1:0] masks[$];
    masks.push_back('1);
    masks.push_back('0);
    for (int r = 0; r < ETA_ROWS; r++) masks.push_back(ETA_ROWS'(1) << r);
    for (int r = 0; r < ETA_ROWS; r += 5) masks.push_back(~(ETA_ROWS'(1) << r));
    masks.push_back(24'h555555);
    masks.push_back(24'hAAAAAA);
    repeat (8) masks.push_back(ETA_ROWS'(test_rng.next()));
    foreach (masks[i]) begin
      s = random_stimulus(test_rng);
      s.ring_mask = masks[i];
      if (i % 2 == 0) s.keep = '1;
      plan.push_back(s);
    end
    run_plan();
  endtask

  // Every threshold, first with towers spread around it, then with towers only at it and one
  // below it
  task automatic test_thresholds();
    stimulus_t s;
    for (int pass = 0; pass < 2; pass++) begin
      for (int threshold = 1; threshold <= MAX_RAW; threshold++) begin
        s = random_stimulus(test_rng);
        s.threshold = RAW_ET_W'(threshold);
        for (int j = 0; j < TOWER_WORDS; j++) begin
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            for (int half = 0; half < 2; half++) begin
              int et = (pass == 0) ? raw_near(test_rng, threshold) : threshold - test_rng.range(0, 1);
              s.words[j][lane][16*half+:16] = tower(test_rng, et);
            end
          end
        end
        plan.push_back(s);
        if (plan.size() > 4) run_plan();
      end
    end
    run_plan();
    read_reg(LAST_ADDR);
  endtask

  task automatic test_keep_patterns();
    stimulus_t s;
    logic [NUM_LANES-1:0] patterns[$];
    patterns.push_back('1);
    patterns.push_back('0);
    for (int lane = 0; lane < NUM_LANES; lane++) patterns.push_back(NUM_LANES'(1) << lane);
    for (int lane = 0; lane < NUM_LANES; lane += 7) patterns.push_back(~(NUM_LANES'(1) << lane));
    repeat (8) patterns.push_back(random_lanes(test_rng));
    foreach (patterns[i]) begin
      s = random_stimulus(test_rng);
      s.keep = patterns[i];
      if (i % 2 == 0) s.ring_mask = '1;
      plan.push_back(s);
    end
    run_plan();
  endtask

  // N at 0 three ways and at 768 three ways
  task automatic test_extremes();
    stimulus_t s;
    s = exact_stimulus(test_rng, 0, MAX_RAW, 1'b1);
    plan.push_back(s);
    s = random_stimulus(test_rng);
    s.keep = '0;
    s.threshold = RAW_ET_W'(1);
    plan.push_back(s);
    s = random_stimulus(test_rng);
    s.keep = '1;
    s.ring_mask = '0;
    s.threshold = RAW_ET_W'(1);
    plan.push_back(s);
    plan.push_back(exact_stimulus(test_rng, MAX_COUNT, 1, 1'b1));
    plan.push_back(exact_stimulus(test_rng, MAX_COUNT, MAX_RAW, 1'b1));
    plan.push_back(exact_stimulus(test_rng, MAX_COUNT, test_rng.range(2, MAX_RAW - 1), 1'b1));
    run_plan();
  endtask

  // Each edge set is written in traffic, and the counts sit on every edge and one either side.
  localparam int EDGE_SETS = 11;
  localparam int FIXED_SETS = 7;

  task automatic test_edge_orders();
    int sets[EDGE_SETS][PU_EDGES];
    sets[0] = '{96, 192, 288, 384, 480, 576, 672};
    sets[1] = '{700, 600, 500, 400, 300, 200, 100};
    sets[2] = '{384, 384, 384, 384, 384, 384, 384};
    sets[3] = '{100, 100, 300, 300, 300, 500, 500};
    sets[4] = '{769, 800, 1023, 1000, 900, 850, 768};
    sets[5] = '{0, 0, 0, 0, 0, 0, 0};
    sets[6] = '{1, 767, 768, 2, 766, 0, 769};
    for (int n = FIXED_SETS; n < EDGE_SETS; n++) begin
      for (int i = 0; i < PU_EDGES; i++) sets[n][i] = test_rng.range(0, MAX_COUNT);
    end
    for (int n = 0; n < EDGE_SETS; n++) begin
      int counts[$];
      write_edges(sets[n]);
      counts.push_back(0);
      counts.push_back(MAX_COUNT);
      for (int i = 0; i < PU_EDGES; i++) begin
        for (int d = -1; d <= 1; d++) begin
          if (sets[n][i] + d >= 0 && sets[n][i] + d <= MAX_COUNT) counts.push_back(sets[n][i] + d);
        end
      end
      repeat (3) counts.push_back(test_rng.range(0, MAX_COUNT));
      foreach (counts[i]) begin
        plan.push_back(exact_stimulus(test_rng, counts[i], test_rng.range(1, MAX_RAW), i % 3 == 0));
        if (plan.size() > 4) run_plan();
      end
      run_plan();
    end
  endtask

  // Steady crossings of every tower counted, so every crossing shows the bin-7 offsets
  // unless edge 6 is written above 768
  function automatic stimulus_t full_stimulus();
    return exact_stimulus(test_rng, MAX_COUNT, 1, 1'b1);
  endfunction

  task automatic plan_full(int count);
    repeat (count) plan.push_back(full_stimulus());
  endtask

  // Writes take effect in every cycle from P(C)-1 to P(C)+9, alternately an offset of bin 7
  // or 6 and edge 6, which moves the bin between 6 and 7.
  task automatic test_entry_boundaries(int depth);
    retime(depth);
    for (int k = -1; k <= FRAME_WORDS; k++) begin
      for (int round = 0; round < 2; round++) begin
        int p;
        plan_full(6);
        wait_entry_free();
        p = next_phase0(k);
        if (round == 0) begin
          int ring;
          ring = test_rng.range(0, ETA_ROWS - 1);
          write_at(p + k, offset_addr(ring, 6 + (k + 1) % 2), test_rng.range(1, 255));
        end else begin
          write_at(p + k, EDGE_ADDR + 6, ((k + 1) % 2) ? 1000 : 672);
        end
        if (bus_answer != p + k) fail($sformatf("write planned for %0d took effect in %0d", p + k, bus_answer));
        else passed++;
      end
    end
    run_plan();
  endtask

  // A second write finds the entry full: it waits until the entry is applied at the end of
  // T(C)+R+1 and takes effect in T(C)+R+2.
  task automatic test_second_write(int depth);
    retime(depth);
    for (int k = 0; k < FRAME_WORDS; k++) begin
      int p;
      int expected;
      plan_full(4);
      wait_entry_free();
      p = next_phase0(k);
      write_at(p + k, offset_addr(k, 7), test_rng.range(1, 255));
      write_reg(offset_addr(ETA_ROWS - 1 - k, 7), test_rng.range(1, 255));
      expected = p + depth + SELECT_DELAY + 1;
      if (bus_answer != expected) begin
        fail($sformatf("second write (first in %0d, sampled from %0d) took effect in %0d, expected %0d",
                       p + k, bus_first, bus_answer, expected));
      end else begin
        passed++;
      end
      $display("second write: first took effect in P+%0d, second sampled in P+%0d, waited %0d cycles",
               k, bus_first - p, bus_answer - bus_first - 1);
    end
    run_plan();
  endtask

  // A read of an entry whose write waits returns the value from before the write, and a read
  // after the apply returns the new one.
  task automatic test_read_while_waiting(int depth);
    retime(depth);
    for (int k = 0; k < 3; k++) begin
      int p;
      int addr = (k == 1) ? EDGE_ADDR + 6 : offset_addr(5 + k, 7);
      plan_full(4);
      wait_entry_free();
      p = next_phase0(0);
      write_at(p, addr, (k == 1) ? 700 : test_rng.range(1, 255));
      read_reg(addr);
      read_reg(LAST_ADDR);
      write_reg(LAST_ADDR, random_word32());
      read_reg(7);
      wait_cycle(p + depth + SELECT_DELAY);
      read_reg(addr);
      read_reg(addr);
    end
    run_plan();
  endtask

  // Writes around the first marker: up to the marker cycle they are applied at once and used
  // by crossing 0; from P(0) they wait for crossing 0's select.
  task automatic test_first_marker();
    for (int late = -3; late <= 3; late++) begin
      int marker_cycle;
      reset_block(3);
      write_reg(EDGE_ADDR + 0, 96);
      plan.delete();
      repeat (3) plan.push_back(exact_stimulus(test_rng, 300, test_rng.range(1, MAX_RAW), 1'b0));
      marker_cycle = cycle + 8;
      fork
        write_at(marker_cycle + late, EDGE_ADDR + 0, 400);
        begin
          wait_cycle(marker_cycle);
          marker(late % 2 == 0 ? 0 : MAX_SKEW);
        end
      join
      run_plan();
      settle();
    end
  endtask

  // An entry that took effect before the flush is applied in the flush cycle; a write taking
  // effect in the flush cycle belongs to re-timed crossing 0. A second write waiting across the
  // flush is taken in the flush cycle.
  task automatic test_flush_entry();
    for (int offset = -10; offset <= 0; offset++) begin
      int flush_cycle;
      retime(MAX_SKEW);
      plan_full(8);
      repeat (3 * FRAME_WORDS) tick();
      wait_entry_free();
      flush_cycle = cycle + 14;
      fork
        write_at(flush_cycle + offset, EDGE_ADDR + 6, (offset % 2 == 0) ? 1000 : 672);
        begin
          wait_cycle(flush_cycle - 1);
          marker((offset < -5) ? 2 : 6);
        end
      join
      run_plan();
    end
    for (int gap = 0; gap < 4; gap++) begin
      int flush_cycle;
      retime(MAX_SKEW);
      plan_full(8);
      repeat (3 * FRAME_WORDS) tick();
      wait_entry_free();
      flush_cycle = cycle + 12;
      fork
        begin
          write_at(flush_cycle - 6 - gap, offset_addr(3, 7), test_rng.range(1, 255));
          write_reg(offset_addr(4, 7), test_rng.range(1, 255));
          if (bus_answer != flush_cycle + 1) begin
            fail($sformatf("write waiting at the flush in %0d took effect in %0d, expected %0d",
                           flush_cycle, bus_answer, flush_cycle + 1));
          end else begin
            passed++;
          end
        end
        begin
          wait_cycle(flush_cycle - 1);
          marker(4);
        end
      join
      run_plan();
    end
  endtask

  // A resync leaves the holding entry alone: a write taking effect in the resync cycle is
  // applied at its crossing's select when the next marker agrees and nothing is flushed.
  task automatic test_resync_write();
    for (int k = 0; k < FRAME_WORDS; k += 2) begin
      int p;
      plan_full(4);
      wait_entry_free();
      p = next_phase0(k);
      fork
        write_at(p + k, EDGE_ADDR + 6, (k % 4 == 0) ? 1000 : 672);
        begin
          wait_cycle(p + k - 1);
          resync_request = 1'b1;
        end
      join
      read_reg(EDGE_ADDR + 6);
    end
    run_plan();
  endtask

  // Re-timing flushes at every phase of a crossing, with the word of the flush cycle on the
  // port or not, and PU_LAST read just after, so a dropped crossing is never binned.
  task automatic test_flush_traffic();
    int depths[3] = '{0, 4, 8};
    for (int phase = 0; phase < FRAME_WORDS; phase++) begin
      for (int d = 0; d < 3; d++) begin
        int flush_cycle;
        repeat (test_rng.range(2 * FRAME_WORDS, 4 * FRAME_WORDS)) tick();
        flush_cycle = last_p() + 2 * FRAME_WORDS + phase;
        word_in_flush = (phase + d) % 2 == 0;
        wait_cycle(flush_cycle - 1);
        marker(depths[(d + phase) % 3]);
        read_reg(LAST_ADDR);
        read_reg(LAST_ADDR);
        repeat (FRAME_WORDS) tick();
        read_reg(LAST_ADDR);
      end
    end
    word_in_flush = 1'b1;
  endtask

  // The ports hold register values that change in the cycles around phase 0.
  task automatic test_port_changes();
    stimulus_t s;
    port_noise = 1'b0;
    for (int offset = -2; offset <= 2; offset++) begin
      for (int round = 0; round < 4; round++) begin
        port_values_t change;
        int p;
        s = random_stimulus(test_rng);
        s.from_register = 1'b1;
        s.keep = '1;
        plan.push_back(s);
        plan.push_back(s);
        p = last_p() + 2 * FRAME_WORDS;
        change.threshold = (round % 2) ? RAW_ET_W'(test_rng.range(1, MAX_RAW)) : register_thr;
        change.ring_mask = (round % 2) ? register_mask : ETA_ROWS'(test_rng.next());
        port_change[p+offset] = change;
        run_plan();
        wait_cycle(p + FRAME_WORDS);
      end
    end
    port_noise = 1'b1;
  endtask

  // Reset in traffic: crossings in flight and an entry that waits are lost, and the window
  // takes an access in the first cycle after the reset.
  task automatic test_reset_traffic();
    for (int variant = 0; variant < 3; variant++) begin
      int p;
      retime(MAX_SKEW);
      repeat (4 * FRAME_WORDS) tick();
      wait_entry_free();
      p = next_phase0(2);
      write_at(p + 2, offset_addr(9, 7), 200 + variant);
      if (variant == 2) begin
        fork
          write_reg(EDGE_ADDR + 3, 5);
          begin
            wait_cycle(p + 8);
            reset_block(2);
          end
        join
        if (!bus_aborted) fail("write waiting across a reset was answered");
      end else begin
        wait_cycle(p + 6);
        reset_block(2 + variant);
      end
      case (variant)
        0: read_reg(offset_addr(9, 7));
        1: write_reg(offset_addr(9, 6), 17);
        default: read_reg(LAST_ADDR);
      endcase
      if (bus_first != reset_release || bus_answer != bus_first + 1) begin
        fail($sformatf("access after the reset released in %0d: sampled in %0d, answered in %0d",
                       reset_release, bus_first, bus_answer));
      end else begin
        passed++;
      end
      read_reg(offset_addr(9, 7));
      read_reg(EDGE_ADDR + 3);
      read_reg(LAST_ADDR);
      marker(variant * 4);
      plan_full(2);
      repeat (6 * FRAME_WORDS) tick();
    end
  endtask

  // Short orbits wrap the crossing number while A = 8 keeps three crossings counting.
  task automatic test_short_orbit();
    orbit_length = SHORT_ORBIT;
    retime(MAX_SKEW);
    test_random(2 * SHORT_ORBIT + 5);
    orbit_length = ORBIT_LEN_RESET;
  endtask

  task automatic check_cover();
    string line = "";
    for (int b = 0; b < PU_BINS; b++) begin
      line = {line, $sformatf(" %0d", cover_bin[b])};
      if (cover_bin[b] == 0) fail($sformatf("cover: bin %0d never checked", b));
    end
    $display("cover bins:%s", line);
    line = "";
    for (int n = 0; n <= MAX_SKEW; n++) line = {line, $sformatf(" %0d", cover_in_flight[n])};
    $display("cover crossings counting at a phase 0:%s", line);
    $display("cover N=0 %0d, N=768 %0d, waiting write %0d, apply at flush %0d, apply without timing %0d",
             cover_count_zero, cover_count_full, cover_waiting_write, cover_apply_flush, cover_apply_idle);
    $display("cover write in flush cycle %0d, write in resync cycle %0d, read while waiting %0d, refused while waiting %0d",
             cover_write_in_flush, cover_write_in_resync, cover_read_waiting, cover_refused_waiting);
    $display("cover dropped crossings %0d, refused %0d, PU_LAST reads %0d", cover_dropped, cover_refused,
             cover_last_read);
    $display("cover towers at threshold %0d, single ring %0d, no ring %0d, single lane %0d, no lane %0d",
             cover_at_threshold, cover_single_ring, cover_no_ring, cover_single_lane, cover_no_lane);
    $display("cover unordered edges %0d, equal edges %0d, edge above 768 %0d, threshold 1 %0d, threshold 1023 %0d",
             cover_unordered_edges, cover_equal_edges, cover_edge_above, cover_threshold_min,
             cover_threshold_max);
    if (cover_count_zero == 0) fail("cover: N = 0 never checked");
    if (cover_count_full == 0) fail("cover: N = 768 never checked");
    if (cover_waiting_write == 0) fail("cover: no write waited for the holding entry");
    if (cover_apply_flush == 0) fail("cover: no entry applied at a flush");
    if (cover_apply_idle == 0) fail("cover: no entry applied without timing");
    if (cover_write_in_flush == 0) fail("cover: no write took effect in a flush cycle");
    if (cover_read_waiting == 0) fail("cover: no read of a waiting entry");
    if (cover_refused_waiting == 0) fail("cover: no refused access while the entry waits");
    if (cover_write_in_resync == 0) fail("cover: no write took effect in a resync cycle");
    if (cover_dropped == 0) fail("cover: no crossing dropped by a flush");
    if (cover_refused == 0) fail("cover: no refused access");
    if (cover_at_threshold == 0) fail("cover: no tower at the threshold");
    if (cover_single_ring == 0 || cover_no_ring == 0) fail("cover: ring masks");
    if (cover_single_lane == 0 || cover_no_lane == 0) fail("cover: keep patterns");
    if (cover_unordered_edges == 0 || cover_equal_edges == 0 || cover_edge_above == 0) fail("cover: edge orders");
    if (cover_threshold_min == 0 || cover_threshold_max == 0) fail("cover: threshold range");
    if (cover_in_flight[2] == 0) fail("cover: three crossings in flight");
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    stream_rng = new(seed, 1);
    test_rng = new(seed, 2);
    first_use = new();
    applied = new();
    foreach (cover_bin[b]) cover_bin[b] = 0;
    foreach (cover_in_flight[n]) cover_in_flight[n] = 0;
    bus_req = '0;
    release_word = noise_release(test_rng);
    tower_thr = RAW_ET_W'(1);
    ring_mask = '1;
    rst_n = 1'b0;
    model_reset();
    repeat (4) tick();
    reset_block(1);

    test_reference();
    test_window_map();
    test_idle_writes();
    marker(0);
    test_random(60);
    test_ring_masks();
    test_keep_patterns();
    test_extremes();
    test_edge_orders();
    retime(4);
    test_random(60);
    test_thresholds();
    retime(MAX_SKEW);
    test_random(60);
    test_port_changes();
    for (int depth = 0; depth <= MAX_SKEW; depth += 4) begin
      test_entry_boundaries(depth);
      test_second_write(depth);
      test_read_while_waiting(depth);
    end
    test_resync_write();
    test_flush_entry();
    test_flush_traffic();
    test_short_orbit();
    test_first_marker();
    test_reset_traffic();
    settle();
    reset_block(2);
    repeat (4) tick();

    check_cover();
    $display("checks: %0d pileup outputs, %0d estimates, %0d window answers, %0d held cycles, %0d crossings",
             pulses_checked, estimates_checked, answers_checked, holds_checked, crossings_started);
    $display("stimulus of seed %0d: stream %0d draws, digest %08h; test %0d draws, digest %08h", seed,
             stream_rng.draws, stream_rng.digest, test_rng.draws, test_rng.digest);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "pileup bench failed");
    $finish;
  end

endmodule
