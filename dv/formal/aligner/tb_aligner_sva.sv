// Locked lanes at random skews and re-timings through the aligner with its property checkers attached.
module tb_aligner_sva
  import mzg_pkg::*;
#(
    parameter int unsigned CYCLES = 40000,
    parameter int unsigned ORBIT  = 3
);

  localparam mzg_cfg_t CFG = MZG_CFG_DEFAULT;
  localparam int unsigned WATCHED = 4;
  localparam int unsigned LANES[WATCHED] = '{0, 5, 23, NUM_LANES - 1};
  localparam int unsigned HIST = MAX_SKEW + CFG.rx_stages;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 1000;
  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(FRAME_WORDS - 1);

  logic clk;
  logic rst_n;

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
  // A re-timing now and then
  logic                  start;
  logic                  retime;
  logic [WORD_IDX_W-1:0] next_depth;
  mzg_timing_t           timing;
  logic [WORD_IDX_W-1:0] depth;

  fv_timing u_timing (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .retime    (retime),
      .next_depth(next_depth),
      .next_orbit(TAG_W'(ORBIT)),
      .timing_o  (timing)
  );

  assign depth = (timing.align_depth > WORD_IDX_W'(MAX_SKEW)) ? WORD_IDX_W'(MAX_SKEW) :
      timing.align_depth;

  // LOCKED LANES
  // As in the proof, word j is written rx_stages - 1 cycles after link word j and the verdict
  // comes rx_stages cycles after word 8. Every frame of the timing before a flush is dropped.
  // Entry k of the history holds the timing of k + 1 cycles back.
  logic                  hist_live_q [HIST];
  logic [   PHASE_W-1:0] hist_phase_q[HIST];
  logic [   PHASE_W-1:0] skew        [WATCHED];
  logic [    LANE_W-1:0] data        [WATCHED];
  logic                  good        [WATCHED];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < HIST; k++) begin
        hist_live_q[k]  <= 1'b0;
        hist_phase_q[k] <= '0;
      end
    end else begin
      hist_live_q[0]  <= timing.running;
      hist_phase_q[0] <= timing.phase;
      for (int k = 1; k < HIST; k++) begin
        hist_live_q[k]  <= hist_live_q[k-1] && !timing.flush;
        hist_phase_q[k] <= hist_phase_q[k-1];
      end
    end
  end

  logic                  lane_mask    [NUM_LANES];
  logic                  word_write   [NUM_LANES];
  logic [WORD_IDX_W-1:0] word_index   [NUM_LANES];
  logic [    LANE_W-1:0] word_data    [NUM_LANES];
  mzg_verdict_t          verdict      [NUM_LANES];
  logic                  frame_good   [NUM_LANES];
  logic                  frame_locked [NUM_LANES];
  logic                  lane_lost    [NUM_LANES];

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_mask[l]     = 1'b1;
      word_write[l]    = 1'b0;
      word_index[l]    = '0;
      word_data[l]     = '0;
      verdict[l]       = '0;
      frame_good[l]    = 1'b0;
      frame_locked[l]  = 1'b0;
      lane_lost[l]     = 1'b0;
    end
    for (int w = 0; w < WATCHED; w++) begin
      int unsigned word_back;
      int unsigned last_back;
      word_back = 32'(skew[w]) + CFG.rx_stages - 2;
      last_back = 32'(skew[w]) + CFG.rx_stages - 1;
      lane_mask[LANES[w]] = 1'b0;
      word_write[LANES[w]] = hist_live_q[word_back] && (hist_phase_q[word_back] != PHASE_LAST)
          && !timing.flush;
      word_index[LANES[w]] = hist_phase_q[word_back];
      word_data[LANES[w]] = data[w];
      verdict[LANES[w]].valid = hist_live_q[last_back] && (hist_phase_q[last_back] == PHASE_LAST)
          && !timing.flush;
      verdict[LANES[w]].good = good[w];
      frame_good[LANES[w]] = good[w];
      frame_locked[LANES[w]] = 1'b1;
    end
  end

  // DESIGN
  mzg_release_t       release_out;
  logic               mask_out     [NUM_LANES];
  logic               lock_lost_out;

  mzg_aligner #(
      .CFG(CFG)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .timing_i        (timing),
      .lane_mask_i     (lane_mask),
      .word_write_i    (word_write),
      .word_index_i    (word_index),
      .word_data_i     (word_data),
      .verdict_i       (verdict),
      .frame_good_i    (frame_good),
      .frame_locked_i  (frame_locked),
      .lane_lock_lost_i(lane_lost),
      .play_i          ('0),
      .mask_o          (mask_out),
      .release_o       (release_out),
      .lock_lost_o     (lock_lost_out)
  );

  // CHECKERS
  // One checker per watched lane and word index
  logic word8_due   [WATCHED][TOWER_WORDS];
  logic word8_locked[WATCHED][TOWER_WORDS];
  logic word8_good  [WATCHED][TOWER_WORDS];

  for (genvar w = 0; w < WATCHED; w++) begin : g_lane
    for (genvar j = 0; j < TOWER_WORDS; j++) begin : g_word
      mzg_aligner_sva #(
          .CFG (CFG),
          .LANE(LANES[w])
      ) u_sva (
          .clk            (clk),
          .rst_n          (rst_n),
          .timing_i       (timing),
          .word_write_i   (word_write[LANES[w]]),
          .word_index_i   (word_index[LANES[w]]),
          .word_data_i    (word_data[LANES[w]]),
          .verdict_valid_i(verdict[LANES[w]].valid),
          .frame_good_i   (frame_good[LANES[w]]),
          .frame_locked_i (frame_locked[LANES[w]]),
          .release_i      (release_out),
          .watch_word_i   (WORD_IDX_W'(j)),
          .word8_due_o    (word8_due[w][j]),
          .word8_locked_o (word8_locked[w][j]),
          .word8_good_o   (word8_good[w][j])
      );
    end
  end

  // CROSSING FLAGS OF WORD 8
  logic        all_locked;
  logic        any_bad;
  int unsigned flag_failures = 0;

  always_comb begin
    all_locked = 1'b1;
    any_bad = 1'b0;
    for (int w = 0; w < WATCHED; w++) begin
      all_locked = all_locked && word8_locked[w][0];
      any_bad = any_bad || (word8_locked[w][0] && !word8_good[w][0]);
    end
  end

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      word8_due[0][0] |-> release_out.unlocked == !all_locked && release_out.bad_frame == any_bad)
  else begin
    flag_failures++;
    $error("a_flags: unlocked %0b bad_frame %0b", release_out.unlocked, release_out.bad_frame);
  end

  // STIMULUS
  // Skews stay put while the timing runs and are drawn again when it starts or re-times, as
  // every lane locks again after a re-timing.
  int unsigned           retimes = 0;
  logic [WORD_IDX_W-1:0] start_depth;

  assign start_depth = (next_depth > WORD_IDX_W'(MAX_SKEW)) ? WORD_IDX_W'(MAX_SKEW) : next_depth;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < WATCHED; w++) begin
        skew[w] <= '0;
      end
    end else if (timing.flush) begin
      for (int w = 0; w < WATCHED; w++) begin
        skew[w] <= PHASE_W'($urandom_range(depth));
      end
    end else if (start && !timing.running) begin
      for (int w = 0; w < WATCHED; w++) begin
        skew[w] <= PHASE_W'($urandom_range(start_depth));
      end
    end
    for (int w = 0; w < WATCHED; w++) begin
      data[w] <= $urandom;
      good[w] <= $urandom_range(7) != 0;
    end
  end

  initial begin
    start = 1'b0;
    retime = 1'b0;
    next_depth = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    start <= 1'b1;
    next_depth <= WORD_IDX_W'($urandom_range(15));
    @(posedge clk);
    start <= 1'b0;
    while (cycle < CYCLES) begin
      repeat ($urandom_range(20, 600)) @(posedge clk);
      retime <= 1'b1;
      next_depth <= WORD_IDX_W'($urandom_range(15));
      retimes++;
      @(posedge clk);
      retime <= 1'b0;
    end
  end

  // RESULT
  int unsigned checked [WATCHED][TOWER_WORDS];
  int unsigned failures[WATCHED][TOWER_WORDS];
  int unsigned passed;
  int unsigned failed;

  for (genvar w = 0; w < WATCHED; w++) begin : g_count
    for (genvar j = 0; j < TOWER_WORDS; j++) begin : g_word
      assign checked[w][j] = g_lane[w].g_word[j].u_sva.words_released +
          g_lane[w].g_word[j].u_sva.good_frames;
      assign failures[w][j] = g_lane[w].g_word[j].u_sva.failures;
    end
  end

  initial begin
    wait (cycle >= CYCLES);
    repeat (20) @(posedge clk);
    passed = 0;
    failed = flag_failures;
    for (int w = 0; w < WATCHED; w++) begin
      for (int j = 0; j < TOWER_WORDS; j++) begin
        passed += checked[w][j];
        failed += failures[w][j];
      end
    end
    $display("re-timings %0d, releases %0d, good frames on lane %0d %0d", retimes,
             g_lane[0].g_word[0].u_sva.releases, LANES[0], g_lane[0].g_word[0].u_sva.good_frames);
    if (retimes == 0 || g_lane[0].g_word[0].u_sva.good_frames == 0 ||
        g_lane[WATCHED-1].g_word[TOWER_WORDS-1].u_sva.words_released == 0) begin
      $error("stimulus left a property without events");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "aligner properties failed");
    end
    $finish;
  end

endmodule
