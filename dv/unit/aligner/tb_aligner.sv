// Self-checking testbench of the control block, link receiver and aligner together.
module tb_aligner;
  import mzg_pkg::*;

  localparam int ORBIT = 16;
  localparam int HIST = 256;
  localparam int MAX_ABS = 400;
  localparam int WATCHDOG = 6000;
  localparam int R = int'(release_offset(MZG_CFG_DEFAULT));
  localparam int L = int'(latency(MZG_CFG_DEFAULT));

  logic                           clk;
  logic                           rst_n;

  // DESIGN
  mzg_fc_t                        fc;
  logic         [      TAG_W-1:0] orbit_len_reg;
  logic         [ WORD_IDX_W-1:0] align_depth_reg;
  mzg_timing_t                    timing;
  logic                           armed;
  logic         [ORBIT_CNT_W-1:0] orbit_count;
  logic                           misplaced;
  logic                           test_enable;
  logic                           out_sof;
  logic         [      TAG_W-1:0] out_tag;
  logic                           tag_err;

  mzg_lane_t                      lane            [NUM_LANES];
  logic                           lane_mask       [NUM_LANES];
  logic                           mask_now        [NUM_LANES];
  logic                           word_write      [NUM_LANES];
  logic         [ WORD_IDX_W-1:0] word_index      [NUM_LANES];
  logic         [     LANE_W-1:0] word_data       [NUM_LANES];
  mzg_verdict_t                   verdict         [NUM_LANES];
  logic                           frame_good      [NUM_LANES];
  logic                           frame_locked    [NUM_LANES];
  logic         [NUM_CLASSES-1:0] class_pulse     [NUM_LANES];
  logic                           rx_lock         [NUM_LANES];
  logic         [    PHASE_W-1:0] rx_skew         [NUM_LANES];
  logic                           rx_skew_err     [NUM_LANES];
  logic                           rx_lock_lost    [NUM_LANES];
  mzg_play_t                      play;
  mzg_release_t                   release_word;
  logic                           lock            [NUM_LANES];
  logic         [    PHASE_W-1:0] skew            [NUM_LANES];
  logic                           skew_err        [NUM_LANES];
  logic                           lock_lost;

  mzg_control #(
      .CFG(MZG_CFG_DEFAULT)
  ) u_control (
      .clk               (clk),
      .rst_n             (rst_n),
      .fc_i              (fc),
      .orbit_len_i       (orbit_len_reg),
      .align_depth_i     (align_depth_reg),
      .timing_o          (timing),
      .armed_o           (armed),
      .orbit_count_o     (orbit_count),
      .misplaced_marker_o(misplaced),
      .test_enable_o     (test_enable),
      .out_sof_i         (out_sof),
      .out_tag_i         (out_tag),
      .tag_err_o         (tag_err)
  );

  mzg_link_rx #(
      .CFG(MZG_CFG_DEFAULT)
  ) u_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .timing_i      (timing),
      .lane_i        (lane),
      .mask_i        (mask_now),
      .word_write_o  (word_write),
      .word_index_o  (word_index),
      .word_data_o   (word_data),
      .verdict_o     (verdict),
      .frame_good_o  (frame_good),
      .frame_locked_o(frame_locked),
      .class_pulse_o (class_pulse),
      .lock_o        (rx_lock),
      .skew_o        (rx_skew),
      .skew_err_o    (rx_skew_err),
      .lock_lost_o   (rx_lock_lost)
  );

  mzg_aligner #(
      .CFG(MZG_CFG_DEFAULT)
  ) u_aligner (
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
      .lane_lock_lost_i(rx_lock_lost),
      .play_i          (play),
      .mask_o          (mask_now),
      .release_o       (release_word),
      .lock_lost_o     (lock_lost)
  );

  // The lane status registers read the receiver directly
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_status
    assign lock[l]     = rx_lock[l];
    assign skew[l]     = rx_skew[l];
    assign skew_err[l] = rx_skew_err[l];
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned passed;
  int unsigned failed;
  int lanes;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // CRC REFERENCE
  int crc_bits_word;
  int crc_bits_half;
  int crc_words;

  function automatic logic [15:0] crc_bits(logic [15:0] crc, logic [31:0] value, int bits);
    logic [15:0] c;
    c = crc;
    for (int i = bits - 1; i >= 0; i--) begin
      if (c[15] ^ value[i]) c = {c[14:0], 1'b0} ^ 16'h1021;
      else c = {c[14:0], 1'b0};
    end
    return c;
  endfunction

  function automatic logic [31:0] towers(int lane_id, int abs_crossing, int j);
    logic [31:0] x;
    x = 32'h9E37_79B9 * (lane_id + 1) ^ 32'h85EB_CA6B * (abs_crossing + 11) ^ 32'hC2B2_AE35 * (j + 3);
    return x ^ (x >> 13);
  endfunction

  // LANE SOURCES
  // Lanes follow the true crossing schedule, which starts one cycle after the bench issues
  // its orbit marker. The design timing can differ from it when the marker is misplaced.
  logic        line_valid   [NUM_LANES] [HIST];
  logic        line_sof     [NUM_LANES] [HIST];
  logic [31:0] line_data    [NUM_LANES] [HIST];
  int          src_skew     [NUM_LANES];

  int          cycle;
  bit          true_running;
  int          true_phase;
  int          true_abs;

  // Two lanes go quiet after the resync of the second orbit, so their last verdict is older
  // than the crossing being released.
  bit          silence_on;

  // A dead lane never sends
  int          dead_lane;

  function automatic bit silent(int l, int abs_crossing);
    if (l == dead_lane) return 1'b1;
    return silence_on && (l == 45 || l == 46) && abs_crossing >= 43 && abs_crossing <= 50;
  endfunction

  // CORRUPTED FRAMES
  int          corrupt_lane;
  int          corrupt_from;

  function automatic bit corrupt(int l, int abs_crossing);
    return l == corrupt_lane && abs_crossing >= corrupt_from && abs_crossing < corrupt_from + 4;
  endfunction

  // FRAMES ONE WORD EARLY
  // An early frame starts in the word-8 slot of the frame before it, so the first of a run
  // slips the frame it follows.
  int          early_from   [NUM_LANES];
  int          early_to     [NUM_LANES];

  function automatic bit early(int l, int abs_crossing);
    return abs_crossing >= early_from[l] && abs_crossing <= early_to[l];
  endfunction

  // FRAMES ONE WORD LATE
  // Used on unlocked lanes at skew 8 only. The late frame starts in phase 0 of the next
  // crossing, and the frame of that crossing slips it.
  int          late_at      [NUM_LANES];

  function automatic void send_frame(int l, int abs_crossing, int delay = 0);
    logic [31:0] w8;
    logic [15:0] crc;
    int crossing;
    int start;
    if (silent(l, abs_crossing)) return;
    crossing = abs_crossing % ORBIT;
    crc = crc_bits(16'hFFFF, {20'h0, 12'(crossing)}, crc_bits_half);
    for (int j = 0; j < crc_words; j++)
    crc = crc_bits(crc, towers(l, abs_crossing, j), crc_bits_word);
    w8 = {16'h0, 6'(l), crossing == 0, 1'b0, 8'h5A};
    crc = crc_bits(crc, {16'h0, w8[15:0]}, crc_bits_half);
    w8[31:16] = crc;
    start = cycle + src_skew[l] + delay;
    for (int j = 0; j < FRAME_WORDS; j++) begin
      line_valid[l][(start+j)%HIST] = 1'b1;
      line_sof[l][(start+j)%HIST]   = (j == 0);
      line_data[l][(start+j)%HIST]  = (j == FRAME_WORDS - 1) ? w8 : towers(l, abs_crossing, j);
    end
    if (corrupt(l, abs_crossing)) line_data[l][start%HIST][0] = ~line_data[l][start%HIST][0];
  endfunction

  // Called at phase 0 of the true crossing. The early frame of the next crossing is written
  // last, so that its sof replaces word 8 of this one.
  function automatic void send_lane(int l, int abs_crossing);
    if (!early(l, abs_crossing)) send_frame(l, abs_crossing, int'(abs_crossing == late_at[l]));
    if (early(l, abs_crossing + 1)) send_frame(l, abs_crossing + 1, FRAME_WORDS - 1);
  endfunction

  // DESIGN TIMING HISTORY
  // Per cycle: the design crossing count since its timing started, phase and A in force.
  bit hist_running                                                [     HIST];
  int hist_abs                                                    [     HIST];
  int hist_phase                                                  [     HIST];
  int hist_depth                                                  [     HIST];
  int flush_cycle;
  int local_abs;

  // LOCK MODEL
  bit model_lock                                                  [NUM_LANES];
  int lock_skew                                                   [NUM_LANES];
  int bad_run                                                     [NUM_LANES];
  bit exp_locked                                                  [NUM_LANES] [MAX_ABS];
  bit exp_good                                                    [NUM_LANES] [MAX_ABS];
  bit exp_masked                                                  [NUM_LANES] [MAX_ABS];
  bit exp_skew_err                                                [NUM_LANES];
  int offset;  // design phase of a lane's sof minus its true skew
  int offset_after_flush;
  int resync_abs;
  int mask_from                                                   [NUM_LANES];
  int mask_to                                                     [NUM_LANES];

  // expected class pulses
  int pulse_lane[$];
  int pulse_class[$];
  bit pulse_lost[$];

  // Verdict hold of the aligner: a locked verdict replaces the one held for the crossing, and
  // an unlocked verdict never replaces one
  function automatic void take_verdict(inout bit held, inout bit held_locked, inout bit held_good,
                                       input bit locked, input bit good);
    if (held && !locked) return;
    held        = 1'b1;
    held_locked = locked;
    held_good   = locked && good;
  endfunction

  function automatic bit marker_frame(int l, int n);
    return (n % ORBIT) == 0 && !silent(l, n) && !corrupt(l, n) && !early(l, n) && !early(l, n + 1);
  endfunction

  function automatic void model_crossing(int n);
    for (int l = 0; l < lanes; l++) begin
      int s;
      bit masked;
      bit bad;
      bit slip;
      bit held;
      bit held_locked;
      bit held_good;
      s = src_skew[l] + offset;
      held = 1'b0;
      held_locked = 1'b0;
      held_good = 1'b0;
      // the late frame of the crossing before comes first, unlocked
      if (late_at[l] == n - 1) take_verdict(held, held_locked, held_good, 1'b0, 1'b0);
      masked = (n >= mask_from[l]) && (n <= mask_to[l]);
      bad = 1'b0;
      slip = early(l, n + 1) && !early(l, n);
      if (resync_abs >= 0 && n == resync_abs + 1) model_lock[l] = 1'b0;
      if (masked) begin
        model_lock[l] = 1'b0;
      end else if (model_lock[l] && s != lock_skew[l]) begin
        // no sof at the locked phase
        bad = 1'b1;
        pulse_lane.push_back(l);
        pulse_class.push_back(1 << CLASS_LOST);
        pulse_lost.push_back(1'b1);
      end else if (model_lock[l] && slip) begin
        // sof in the word-8 slot
        bad = 1'b1;
        pulse_lane.push_back(l);
        pulse_class.push_back(1 << CLASS_SLIPPED);
        pulse_lost.push_back(1'b1);
      end else if (model_lock[l] && corrupt(l, n)) begin
        bad = 1'b1;
        bad_run[l]++;
        pulse_lane.push_back(l);
        pulse_class.push_back(1 << CLASS_CORRUPTED);
        pulse_lost.push_back(bad_run[l] == 4);
      end else if (model_lock[l]) begin
        bad_run[l] = 0;
      end else if (s >= 0 && !model_lock[l] && marker_frame(l, n)) begin
        if (s <= int'(timing.align_depth)) begin
          model_lock[l] = 1'b1;
          lock_skew[l]  = s;
          bad_run[l]    = 0;
        end else begin
          exp_skew_err[l] = 1'b1;
        end
      end
      take_verdict(held, held_locked, held_good, model_lock[l] && !masked, !bad);
      // At skew 0 the early frame starts in the word-8 slot of this crossing, unlocked
      if (slip && s == 0) take_verdict(held, held_locked, held_good, 1'b0, 1'b0);
      exp_masked[l][n] = masked;
      if (bad && (s != lock_skew[l] || bad_run[l] == 4 || slip)) begin
        model_lock[l] = 1'b0;
        bad_run[l]    = 0;
        // A frame eight words behind the locked phase starts in the word-8 slot of the lost
        // window, so it is judged in this crossing and its marker can acquire lock here.
        if (s == lock_skew[l] + FRAME_WORDS - 1 && !masked && marker_frame(l, n)) begin
          if (s <= int'(timing.align_depth)) begin
            model_lock[l] = 1'b1;
            lock_skew[l]  = s;
          end else begin
            exp_skew_err[l] = 1'b1;
          end
          take_verdict(held, held_locked, held_good, model_lock[l], 1'b1);
        end
      end
      exp_locked[l][n] = held_locked;
      exp_good[l][n]   = held_good;
    end
    if (resync_abs >= 0 && n == resync_abs + 1) resync_abs = -1;
  endfunction

  // PLAYED FRAMES
  // The plan names the lanes played in each crossing of the design timing and their verdicts.
  // A flush ends every playback, so it clears the plan.
  bit plan_active[NUM_LANES][MAX_ABS];
  bit plan_good[NUM_LANES][MAX_ABS];
  bit play_linger;  // keep the played lanes active on empty read slots
  int linger_lanes[$];
  int played_words_checked;
  int played_verdicts_checked;
  int played_clean_crossings;

  function automatic logic [31:0] played_towers(int lane_id, int abs_crossing, int j);
    return ~towers(lane_id + 50, abs_crossing + 7, j);
  endfunction

  function automatic void clear_plan();
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int n = 0; n < MAX_ABS; n++) begin
        plan_active[l][n] = 1'b0;
        plan_good[l][n]   = 1'b0;
      end
    end
  endfunction

  function automatic void plan_play(int l, int first, int last, bit good);
    for (int n = first; n <= last && n < MAX_ABS; n++) begin
      plan_active[l][n] = 1'b1;
      plan_good[l][n]   = good;
    end
  endfunction

  // RELEASE CHECK
  logic [31:0] rel_data[NUM_LANES][TOWER_WORDS];
  int released_crossings;
  int good_crossings;
  int early_checked;  // slipped crossings released with the bad flag and no unlocked flag
  // locked verdicts that came in the read cycle over a held unlocked or held bad verdict
  int replaced_unlocked;
  int replaced_bad;

  // The word released in cycle x left the lane at design cycle y with y + A + R = x
  function automatic bit release_source(input int x, output int y);
    bit found;
    found = 1'b0;
    y = -1;
    for (int k = R; k <= R + MAX_SKEW; k++) begin
      int c;
      c = (x - k + HIST) % HIST;
      if (x - k >= 0 && hist_running[c] && hist_depth[c] + R == k &&
          !(x - k < flush_cycle && flush_cycle < x)) begin
        found = 1'b1;
        y = x - k;
      end
    end
    return found;
  endfunction

  // The aligner reads the slot one cycle ahead of the release, so play follows cycle + 1
  task automatic drive_play();
    int y;
    play = '0;
    if (release_source(cycle + 1, y)) begin
      int n;
      int word;
      n = hist_abs[y%HIST];
      word = hist_phase[y%HIST];
      if (n >= 0 && n < MAX_ABS) begin
        for (int l = 0; l < lanes; l++) begin
          if (plan_active[l][n]) begin
            play.active[l] = 1'b1;
            if (word < TOWER_WORDS) play.data[l] = played_towers(l, n, word);
            else play.good[l] = plan_good[l][n];
          end
        end
      end
    end else if (play_linger) begin
      foreach (linger_lanes[i]) begin
        play.active[linger_lanes[i]] = 1'b1;
        play.good[linger_lanes[i]]   = 1'b1;
        play.data[linger_lanes[i]]   = $urandom;
      end
    end
  endtask

  task automatic check_release();
    int x;
    int y;
    bit found;
    x = cycle;
    found = release_source(x, y);
    check(release_word.valid === found, $sformatf(
          "cycle %0d: release valid %0b, expected %0b", x, release_word.valid, found));
    if (!found || !release_word.valid) return;
    begin
      int c;
      int n;
      c = y % HIST;
      n = hist_abs[c];
      check(
          release_word.word == WORD_IDX_W'(hist_phase[c]) && release_word.tag == TAG_W'(n % ORBIT),
          $sformatf(
          "cycle %0d: release word %0d tag %0d, expected %0d %0d",
          x,
          release_word.word,
          release_word.tag,
          hist_phase[c],
          n % ORBIT
          ));
      if (release_word.word < WORD_IDX_W'(TOWER_WORDS)) begin
        for (int l = 0; l < lanes; l++) begin
          rel_data[l][release_word.word] = release_word.data[l];
          if (n < MAX_ABS && plan_active[l][n]) begin
            played_words_checked++;
            check(release_word.data[l] === played_towers(l, n, int'(release_word.word)),
                  $sformatf(
                  "crossing %0d lane %0d word %0d: played data %h, expected %h",
                  n,
                  l,
                  release_word.word,
                  release_word.data[l],
                  played_towers(
                      l, n, int'(release_word.word)
                  )
                  ));
          end
        end
      end else if (n < MAX_ABS) begin
        bit unlocked;
        bit bad_frame;
        bit played_any;
        unlocked   = 1'b0;
        bad_frame  = 1'b0;
        played_any = 1'b0;
        released_crossings++;
        for (int l = 0; l < lanes; l++) begin
          bit good;
          good = plan_active[l][n] ? plan_good[l][n] && !exp_masked[l][n] : exp_good[l][n];
          check(release_word.lane_good[l] === good, $sformatf(
                "crossing %0d lane %0d: lane_good %0b, expected %0b (played %0b)",
                n,
                l,
                release_word.lane_good[l],
                good,
                plan_active[l][n]
                ));
          if (plan_active[l][n]) begin
            played_any = 1'b1;
            played_verdicts_checked++;
            if (!exp_masked[l][n] && !plan_good[l][n]) bad_frame = 1'b1;
            continue;
          end
          if (exp_good[l][n]) begin
            for (int j = 0; j < TOWER_WORDS; j++) begin
              check(rel_data[l][j] === towers(l, n, j), $sformatf(
                    "crossing %0d lane %0d word %0d: data %h, expected %h",
                    n,
                    l,
                    j,
                    rel_data[l][j],
                    towers(
                        l, n, j
                    )
                    ));
            end
          end
          if (!exp_locked[l][n] && !exp_masked[l][n]) unlocked = 1'b1;
          if (exp_locked[l][n] && !exp_good[l][n]) bad_frame = 1'b1;
        end
        check(release_word.unlocked === unlocked && release_word.bad_frame === bad_frame,
              $sformatf(
              "crossing %0d: unlocked %0b bad %0b, expected %0b %0b",
              n,
              release_word.unlocked,
              release_word.bad_frame,
              unlocked,
              bad_frame
              ));
        if (!unlocked) good_crossings++;
        if (bad_frame && !unlocked && (early(0, n + 1) || early(13, n + 1))) early_checked++;
        if (played_any && !unlocked && !bad_frame) played_clean_crossings++;
      end
    end
  endtask

  // OUTPUT FRAMES FOR THE TAG CHECKER
  // Word 0 of crossing N is presented at design P(N) + D. The bench can replace the tag or
  // shift the word to test the checker.
  int sof_due[$];
  int sof_tag[$];
  int tag_errors_expected;
  int tag_errors_seen;
  int bad_tag_at;
  int bad_phase_at;
  bit expect_err_next;
  bit checker_on;

  // FAST COMMANDS
  int marker_at;
  int resync_at;
  int true_start_at;
  int exp_depth;  // ALIGN_DEPTH that the next establishment or re-timing takes
  int lock_lost_seen;
  int misplace_at;
  int misplaced_seen;
  int test_at;
  int test_enable_seen;
  int class_pulses_seen;
  bit rx_lost_before;  // receiver pulse last cycle
  int rx_lost_seen[NUM_LANES];
  int rx_lost_at[NUM_LANES];

  // CLOCKED BENCH
  // The per-cycle work runs from one always block, and the test sequence waits on its event,
  // so the C++ model holds one copy of it.
  event stepped;
  bit bench_active;

  always @(posedge clk) begin
    #1;
    if (bench_active) begin
      cycle_work();
      ->stepped;
    end
  end

  task automatic step();
    @(stepped);
  endtask

  task automatic cycle_work();
    int c;
    cycle++;

    // checks on the outputs of the new cycle
    if (expect_err_next) begin
      check(tag_err === 1'b1, $sformatf("cycle %0d: tag error not flagged", cycle));
      expect_err_next = 1'b0;
    end else begin
      check(tag_err === 1'b0, $sformatf("cycle %0d: unexpected tag error", cycle));
    end
    if (tag_err === 1'b1) tag_errors_seen++;
    if (lock_lost === 1'b1) lock_lost_seen++;
    if (misplaced === 1'b1) begin
      misplaced_seen++;
      check(cycle == misplace_at + 1, $sformatf("cycle %0d: misplaced-marker pulse", cycle));
    end
    if (test_enable === 1'b1) begin
      test_enable_seen++;
      check(cycle == test_at + 1, $sformatf("cycle %0d: test-enable pulse", cycle));
    end
    for (int l = 0; l < lanes; l++) if (class_pulse[l] != '0) class_pulses_seen++;
    // lock-lost pulses
    check(lock_lost === rx_lost_before, $sformatf(
          "cycle %0d: aligner lock_lost %0b, expected %0b", cycle, lock_lost, rx_lost_before));
    rx_lost_before = 1'b0;
    for (int l = 0; l < lanes; l++) begin
      if (rx_lock_lost[l] === 1'b1) begin
        rx_lost_before = 1'b1;
        rx_lost_seen[l]++;
        rx_lost_at[l] = cycle;
        check(lock[l] === 1'b0, $sformatf("cycle %0d: lane %0d locked at its lock-lost pulse",
                                          cycle, l));
      end
      if (class_pulse[l] != '0 || rx_lock_lost[l] !== 1'b0) begin
        if (pulse_lane.size() == 0) begin
          check(1'b0, $sformatf("cycle %0d lane %0d: class %b lock lost %b, none expected",
                                cycle, l, class_pulse[l], rx_lock_lost[l]));
        end else begin
          check(pulse_lane[0] == l && class_pulse[l] === NUM_CLASSES'(pulse_class[0]) &&
                    rx_lock_lost[l] === pulse_lost[0], $sformatf(
                "cycle %0d lane %0d: class %b lock lost %b, expected lane %0d class %b lost %b",
                cycle,
                l,
                class_pulse[l],
                rx_lock_lost[l],
                pulse_lane[0],
                NUM_CLASSES'(pulse_class[0]),
                pulse_lost[0]
                ));
          void'(pulse_lane.pop_front());
          void'(pulse_class.pop_front());
          void'(pulse_lost.pop_front());
        end
      end
    end
    if (timing.resync === 1'b1) begin
      for (int l = 0; l < lanes; l++) exp_skew_err[l] = 1'b0;
    end
    if (cycle == true_start_at) exp_depth = align_depth_reg;
    if (timing.flush === 1'b1) begin
      flush_cycle = cycle;
      offset = offset_after_flush;
      clear_plan();
      for (int l = 0; l < lanes; l++) model_lock[l] = 1'b0;
      sof_due.delete();
      sof_tag.delete();
    end

    // design timing of this cycle
    c = cycle % HIST;
    if (timing.crossing_start) begin
      if (timing.flush || local_abs < 0) local_abs = 0;
      else local_abs++;
      if (local_abs < MAX_ABS) model_crossing(local_abs);
      if (checker_on) begin
        sof_due.push_back(cycle + int'(anchor(MZG_CFG_DEFAULT, exp_depth)));
        sof_tag.push_back(local_abs % ORBIT);
      end
    end
    if (timing.running) begin
      check(
          timing.align_depth == WORD_IDX_W'(exp_depth), $sformatf(
          "cycle %0d: ALIGN_DEPTH in force %0d, expected %0d", cycle, timing.align_depth, exp_depth
          ));
    end
    hist_running[c] = timing.running;
    hist_abs[c] = local_abs;
    hist_phase[c] = timing.phase;
    hist_depth[c] = timing.align_depth;
    check_release();

    // locked verdicts that meet a held verdict in the read cycle of word 8
    if (u_aligner.read_last === 1'b1 && timing.flush === 1'b0) begin
      for (int l = 0; l < lanes; l++) begin
        if (u_aligner.held_q[l] && verdict[l].valid && frame_locked[l]) begin
          if (!u_aligner.held_locked_q[l]) replaced_unlocked++;
          else if (!u_aligner.held_good_q[l]) replaced_bad++;
        end
      end
    end

    // true timing of this cycle
    if (true_running) begin
      true_phase++;
      if (true_phase == FRAME_WORDS) begin
        true_phase = 0;
        true_abs++;
      end
    end
    if (cycle == true_start_at) begin
      true_running = 1'b1;
      true_phase = 0;
      true_abs = 0;
    end
    if (true_running && offset == 0) begin
      check(
          timing.running && timing.phase == PHASE_W'(true_phase) &&
                timing.crossing == TAG_W'(true_abs % ORBIT),
          $sformatf(
          "cycle %0d: design timing %0d/%0d, lanes at %0d/%0d",
          cycle,
          timing.crossing,
          timing.phase,
          true_abs % ORBIT,
          true_phase
          ));
    end
    if (true_running && true_phase == 0) begin
      for (int l = 0; l < lanes; l++) send_lane(l, true_abs);
    end

    // drive this cycle
    for (int l = 0; l < lanes; l++) begin
      lane[l].valid = line_valid[l][c];
      lane[l].sof = line_sof[l][c];
      lane[l].data = line_data[l][c];
      line_valid[l][c] = 1'b0;
      line_sof[l][c] = 1'b0;
      lane_mask[l] = (local_abs >= mask_from[l]) && (local_abs <= mask_to[l]);
    end
    drive_play();
    fc = '0;
    if (cycle == marker_at) begin
      fc.valid = 1'b1;
      fc.code  = FC_ORBIT;
    end else if (cycle == resync_at) begin
      fc.valid = 1'b1;
      fc.code  = FC_RESYNC;
    end else if (cycle == misplace_at) begin
      fc.valid = 1'b1;
      fc.code  = FC_ORBIT;
    end else if (cycle == test_at) begin
      fc.valid = 1'b1;
      fc.code  = FC_TEST_ENABLE;
    end
    out_sof = 1'b0;
    out_tag = '0;
    if (sof_due.size() > 0 && sof_due[0] == cycle + (cycle == bad_phase_at ? 1 : 0)) begin
      int tag;
      void'(sof_due.pop_front());
      tag = sof_tag.pop_front();
      out_sof = 1'b1;
      out_tag = TAG_W'(tag);
      if (cycle == bad_tag_at) begin
        out_tag = TAG_W'((tag + 1) % ORBIT);
        expect_err_next = 1'b1;
        tag_errors_expected++;
      end
      if (cycle == bad_phase_at) begin
        expect_err_next = 1'b1;
        tag_errors_expected++;
      end
    end
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
  endtask

  task automatic run_until_design_abs(int n);
    while (!(timing.running && local_abs >= n)) step();
  endtask

  task automatic run_cycles(int n);
    repeat (n) step();
  endtask

  // Cycle in which the design expects the orbit marker after crossing ORBIT-1 of orbit k
  function automatic int true_orbit_end(int k);
    return cycle + (k * ORBIT - true_abs) * FRAME_WORDS - true_phase - 1;
  endfunction

  // Reset, then every lane at skew l mod 9, unmasked, with no loss seen
  task automatic restart_lanes();
    reset_design();
    step();
    lock_lost_seen = 0;
    for (int l = 0; l < lanes; l++) begin
      src_skew[l]     = l % FRAME_WORDS;
      mask_from[l]    = MAX_ABS;
      mask_to[l]      = -1;
      rx_lost_seen[l] = 0;
    end
  endtask

  // Releases reset and establishes timing at the given depth with a marker four cycles later
  task automatic start_timing(int depth);
    rst_n = 1'b1;
    align_depth_reg = WORD_IDX_W'(depth);
    run_cycles(4);
    marker_at = cycle + 1;
    true_start_at = marker_at + 1;
  endtask

  task automatic reset_design();
    rst_n = 1'b0;
    #1;
    true_running = 1'b0;
    local_abs = -1;
    flush_cycle = -1;
    resync_abs = -1;
    offset = 0;
    offset_after_flush = 0;
    for (int l = 0; l < lanes; l++) begin
      model_lock[l]   = 1'b0;
      exp_skew_err[l] = 1'b0;
      bad_run[l]      = 0;
    end
    sof_due.delete();
    sof_tag.delete();
    clear_plan();
    play_linger = 1'b0;
    play = '0;
    for (int k = 0; k < HIST; k++) hist_running[k] = 1'b0;
  endtask

  // MAIN
  initial begin
    passed = 0;
    failed = 0;
    bench_active = 1'b0;
    silence_on = 1'b0;
    dead_lane = -1;
    play_linger = 1'b0;
    played_words_checked = 0;
    played_verdicts_checked = 0;
    played_clean_crossings = 0;
    lanes = NUM_LANES;
    crc_bits_word = LANE_W;
    crc_bits_half = CRC16_W;
    crc_words = TOWER_WORDS;
    cycle = 0;
    tag_errors_expected = 0;
    tag_errors_seen = 0;
    bad_tag_at = -1;
    bad_phase_at = -100;
    expect_err_next = 1'b0;
    checker_on = 1'b1;
    marker_at = -1;
    resync_at = -1;
    true_start_at = -1;
    exp_depth = 0;
    lock_lost_seen = 0;
    misplace_at = -1;
    misplaced_seen = 0;
    test_at = -1;
    test_enable_seen = 0;
    class_pulses_seen = 0;
    rx_lost_before = 1'b0;
    corrupt_lane = -1;
    corrupt_from = MAX_ABS;
    released_crossings = 0;
    good_crossings = 0;
    orbit_len_reg = TAG_W'(ORBIT);
    align_depth_reg = WORD_IDX_W'(MAX_SKEW);
    for (int l = 0; l < lanes; l++) begin
      src_skew[l]  = l % FRAME_WORDS;
      lock_skew[l] = -1;
      bad_run[l] = 0;
      rx_lost_seen[l] = 0;
      rx_lost_at[l] = -1;
      mask_from[l] = MAX_ABS;
      mask_to[l]   = -1;
      early_from[l] = MAX_ABS;
      early_to[l]   = -1;
      late_at[l]    = -1;
      for (int k = 0; k < HIST; k++) begin
        line_valid[l][k] = 1'b0;
        line_sof[l][k]   = 1'b0;
        line_data[l][k]  = '0;
      end
    end

    // RESET WITH TRAFFIC
    // Markers, resyncs and frames are presented while reset is held and must change nothing.
    reset_design();
    for (int k = 0; k < 20; k++) begin
      @(posedge clk);
      #1;
      cycle++;
      fc.valid = 1'b1;
      fc.code  = (k % 2) ? FC_ORBIT : FC_RESYNC;
      for (int l = 0; l < lanes; l++) begin
        lane[l].valid = 1'b1;
        lane[l].sof   = (k % 9) == 0;
        lane[l].data  = towers(l, k, 0);
      end
      check(timing.running === 1'b0 && release_word.valid === 1'b0 && lock[0] === 1'b0,
            "activity during reset");
      check(
          timing.orbit_len == TAG_W'(ORBIT_LEN_RESET) && timing.align_depth == WORD_IDX_W'(MAX_SKEW),
          "timing registers in force after reset");
    end
    // The orbit marker comes in the cycle that reset is released
    rst_n = 1'b1;
    fc.valid = 1'b1;
    fc.code = FC_ORBIT;
    true_start_at = cycle + 1;
    bench_active <= 1'b1;

    // SKEWS 0 TO 8 AT ALIGN_DEPTH 8, MASKS AND THE TAG CHECKER
    mask_from[7] = 20;
    mask_to[7] = 25;
    mask_from[40] = 5;
    mask_to[40] = 5;
    step();
    check(timing.running === 1'b1 && timing.phase == 0 && timing.crossing == 0,
          "timing starts in the cycle after the marker");
    bad_tag_at = -1;
    run_until_design_abs(29);
    bad_tag_at = sof_due[0];
    run_until_design_abs(31);
    bad_phase_at = sof_due[0] - 1;
    run_until_design_abs(34);
    // a marker in the middle of an orbit is counted and moves nothing
    misplace_at = cycle + 3;
    test_at = cycle + 5;
    run_until_design_abs(40);
    for (int l = 0; l < lanes; l++) begin
      check(lock[l] === 1'b1 && skew[l] == PHASE_W'(src_skew[l]) && skew_err[l] === 1'b0, $sformatf(
            "lane %0d not locked at skew %0d", l, src_skew[l]));
    end
    check(misplaced === 1'b0 && armed === 1'b0, "control state in steady traffic");
    check(orbit_count == 2, $sformatf("orbit count %0d after two orbits", orbit_count));

    // RESYNC UNDER TRAFFIC, MARKER AGREES
    while (!(local_abs == 42 && timing.phase == 4)) step();
    resync_at  = cycle + 1;
    resync_abs = 42;
    silence_on = 1'b1;
    step();
    step();
    check(armed === 1'b1, "armed after resync");
    marker_at = true_orbit_end(3);
    run_until_design_abs(50);
    check(misplaced === 1'b0 && flush_cycle < 0, "agreeing marker moved the timing");
    check(armed === 1'b0, "marker ends the armed state");
    check(flush_cycle < 0, "agreeing marker flushed the pipeline");
    check(orbit_count == 3, $sformatf("orbit count %0d after an agreeing marker", orbit_count));

    silence_on = 1'b0;
    for (int l = 45; l <= 46; l++) begin
      check(lock[l] === 1'b0, $sformatf("lane %0d locked after a silent marker crossing", l));
    end

    // ALIGN_DEPTH WRITTEN IN MID-TRAFFIC
    align_depth_reg = 4;
    run_until_design_abs(58);
    check(timing.align_depth == 4'd8, "ALIGN_DEPTH took effect before re-timing");
    while (!(local_abs == 60 && timing.phase == 7)) step();
    resync_at  = cycle + 1;
    resync_abs = 60;
    step();
    marker_at = true_orbit_end(4);
    true_start_at = marker_at + 1;
    while (cycle <= marker_at) step();
    check(timing.flush === 1'b1 && timing.align_depth == 4'd4 && timing.crossing == 0,
          "re-timing with flush and the new ALIGN_DEPTH");
    // after the flush the lanes are framed against the same true timing with A = 4
    for (int l = 0; l < lanes; l++) begin
      if (src_skew[l] > 4) begin
        mask_from[l] = 8;
        mask_to[l]   = MAX_ABS;
      end
    end
    run_until_design_abs(20);
    for (int l = 0; l < lanes; l++) begin
      check(lock[l] === (src_skew[l] <= 4) && skew_err[l] === (src_skew[l] > 4), $sformatf(
            "lane %0d at skew %0d after re-timing at depth 4", l, src_skew[l]));
    end
    bad_tag_at = sof_due[0];
    run_until_design_abs(34);
    check(orbit_count == 2, $sformatf("orbit count %0d restarted at re-timing", orbit_count));

    // RESET IN MID-TRAFFIC, MISPLACED FIRST MARKER
    // The marker comes one cycle late, so the design timing trails the lanes by a cycle.
    reset_design();
    step();
    for (int l = 0; l < lanes; l++) begin
      mask_from[l] = MAX_ABS;
      mask_to[l]   = -1;
    end
    rst_n = 1'b1;
    check(timing.running === 1'b0 && release_word.valid === 1'b0 && lock[3] === 1'b0,
          "state cleared by reset");
    align_depth_reg = 8;
    checker_on = 1'b0;
    run_cycles(4);
    true_start_at = cycle + 1;
    marker_at = cycle + 1;
    offset = -1;
    run_until_design_abs(20);
    for (int l = 0; l < lanes; l++) begin
      check(lock[l] === (src_skew[l] > 0), $sformatf("lane %0d lock under misplaced timing", l));
    end
    while (!(local_abs == 22 && timing.phase == 2)) step();
    resync_at = cycle + 1;
    resync_abs = 22;
    align_depth_reg = 0;
    step();
    // the correct marker is one cycle before the design expects it
    marker_at = true_orbit_end(2);
    true_start_at = marker_at + 1;
    while (cycle <= marker_at) step();
    check(timing.flush === 1'b1 && timing.align_depth == 4'd0, "misplaced timing corrected");
    checker_on = 1'b1;
    for (int l = 0; l < lanes; l++) begin
      if (src_skew[l] > 0) begin
        mask_from[l] = 1;
        mask_to[l]   = MAX_ABS;
      end
    end
    run_until_design_abs(36);
    for (int l = 0; l < lanes; l++) begin
      check(lock[l] === (src_skew[l] == 0), $sformatf("lane %0d lock after correction", l));
    end
    check(misplaced_seen == 1 && test_enable_seen == 1, $sformatf(
          "%0d misplaced-marker and %0d test-enable pulses, expected 1 and 1",
          misplaced_seen,
          test_enable_seen
          ));
    check(lock_lost_seen == 0 && class_pulses_seen == 0, $sformatf(
          "%0d lock-lost pulses and %0d class pulses in clean traffic",
          lock_lost_seen,
          class_pulses_seen
          ));

    check(tag_errors_seen == tag_errors_expected && tag_errors_expected == 3, $sformatf(
          "tag errors %0d, expected %0d", tag_errors_seen, tag_errors_expected));
    check(released_crossings > 100 && good_crossings > 60, $sformatf(
          "released %0d crossings, %0d with every lane locked", released_crossings, good_crossings
          ));

    // LOSS OF LOCK
    reset_design();
    step();
    for (int l = 0; l < lanes; l++) begin
      mask_from[l] = MAX_ABS;
      mask_to[l]   = -1;
    end
    start_timing(8);
    run_until_design_abs(21);
    for (int l = 0; l < lanes; l++) begin
      check(lock[l] === 1'b1 && skew[l] == PHASE_W'(src_skew[l]), $sformatf(
            "lane %0d not locked at skew %0d before loss", l, src_skew[l]));
    end
    // sof one word late
    src_skew[3] = 4;
    run_until_design_abs(22);
    check(lock[3] === 1'b1 && rx_lost_seen[3] == 0, "lane 3 locked in crossing 22");
    run_until_design_abs(24);
    check(rx_lost_seen[3] == 1 && lock[3] === 1'b0 && skew_err[3] === 1'b0,
          $sformatf("lane 3: %0d lock-lost pulses after its late sof", rx_lost_seen[3]));
    run_until_design_abs(31);
    check(lock[3] === 1'b0, "lane 3 locked before its marker frame");
    run_until_design_abs(34);
    check(lock[3] === 1'b1 && skew[3] == 4 && skew_err[3] === 1'b0, $sformatf(
          "lane 3 lock %0b skew %0d after its marker frame", lock[3], skew[3]));
    // four bad frames in a row
    corrupt_lane = 20;
    corrupt_from = 36;
    run_until_design_abs(40);
    check(lock[20] === 1'b1 && rx_lost_seen[20] == 0, "lane 20 locked after three bad frames");
    run_until_design_abs(42);
    check(rx_lost_seen[20] == 1 && lock[20] === 1'b0, $sformatf(
          "lane 20: %0d lock-lost pulses after four bad frames", rx_lost_seen[20]));
    run_until_design_abs(47);
    check(lock[20] === 1'b0, "lane 20 locked before its marker frame");
    run_until_design_abs(52);
    check(lock[20] === 1'b1 && skew[20] == 2, $sformatf(
          "lane 20 lock %0b skew %0d after its marker frame", lock[20], skew[20]));
    run_cycles(2);
    for (int l = 0; l < lanes; l++) begin
      check(rx_lost_seen[l] == int'(l == 3 || l == 20), $sformatf(
            "lane %0d: %0d receiver lock-lost pulses", l, rx_lost_seen[l]));
    end
    check(lock_lost_seen == 2 && pulse_lane.size() == 0, $sformatf(
          "%0d lock-lost pulses, %0d class pulses not seen", lock_lost_seen, pulse_lane.size()));
    check(rx_lost_at[20] > rx_lost_at[3] && rx_lost_at[3] > 0, "lock-lost pulses in order");

    // PLAYED FRAMES
    // Lane 0 plays good frames, lanes 9 and 31 some bad ones, lane 18 is masked while played,
    // lane 44 is dead and lane 30 sends four corrupted live frames under its playback.
    restart_lanes();
    corrupt_lane = -1;
    corrupt_from = MAX_ABS;
    dead_lane = 44;
    start_timing(8);
    mask_from[18] = 20;
    mask_to[18] = 23;
    plan_play(0, 20, 27, 1'b1);
    plan_play(9, 20, 21, 1'b0);
    plan_play(18, 18, 27, 1'b1);
    plan_play(44, 20, 27, 1'b1);
    plan_play(30, 20, 27, 1'b1);
    plan_play(31, 24, 24, 1'b0);
    corrupt_lane = 30;
    corrupt_from = 21;
    run_until_design_abs(30);
    check(lock[44] === 1'b0 && lock[0] === 1'b1 && lock[9] === 1'b1,
          "live lock of played lanes");
    check(rx_lost_seen[30] == 1 && lock[30] === 1'b0, $sformatf(
          "lane 30: %0d live lock-lost pulses under playback", rx_lost_seen[30]));
    check(played_clean_crossings >= 4, $sformatf(
          "%0d played crossings with a dead lane and no flag, expected 4", played_clean_crossings));

    // Re-timing flush in the middle of a played crossing. The played lanes stay active on the
    // empty slots after it, which must release nothing.
    while (!(local_abs == 36 && timing.phase == 2)) step();
    plan_play(5, 37, MAX_ABS - 1, 1'b1);
    plan_play(6, 37, MAX_ABS - 1, 1'b0);
    linger_lanes = '{5, 6};
    resync_at = cycle + 1;
    resync_abs = 36;
    align_depth_reg = 6;
    step();
    marker_at = true_orbit_end(3);
    true_start_at = marker_at + 1;
    while (cycle < marker_at) step();
    play_linger = 1'b1;
    step();
    check(timing.flush === 1'b1 && timing.align_depth == 4'd6, "re-timing during playback");
    run_cycles(2 * FRAME_WORDS);
    play_linger = 1'b0;
    run_until_design_abs(20);
    check(played_words_checked > 0 && played_verdicts_checked >= 50, $sformatf(
          "%0d played words and %0d played verdicts checked",
          played_words_checked,
          played_verdicts_checked
          ));

    // FRAME ONE WORD EARLY
    // At ALIGN_DEPTH 8 lane 0 (skew 0) sends crossings 6 to 9 one word early, so its frame of
    // crossing 5 is slipped and the early frame of crossing 6 is latched as crossing 5 too. Its
    // verdict comes in the cycle that word 8 of crossing 5 is read, and must not replace the
    // slipped frame's verdict: crossing 5 is flagged bad, not unlocked. Lane 13 (skew 4) does
    // the same in crossings 20 and 21 after lane 0 has locked again, and there the verdict of
    // the early frame comes after the read.
    restart_lanes();
    dead_lane = -1;
    corrupt_lane = -1;
    corrupt_from = MAX_ABS;
    early_from[0] = 6;
    early_to[0] = 9;
    early_from[13] = 20;
    early_to[13] = 21;
    start_timing(8);
    early_checked = 0;
    run_until_design_abs(34);
    check(early_checked == 2, $sformatf("%0d crossings with a slipped frame released, expected 2",
                                        early_checked));
    check(rx_lost_seen[0] == 1 && rx_lost_seen[13] == 1 && lock[0] === 1'b1 && lock[13] === 1'b1,
          $sformatf("lanes 0 and 13: %0d and %0d lock-lost pulses, locked %0b %0b at crossing 34",
                    rx_lost_seen[0], rx_lost_seen[13], lock[0], lock[13]));
    check(lock_lost_seen == 2 && pulse_lane.size() == 0, $sformatf(
          "%0d lock-lost pulses, %0d class pulses not seen", lock_lost_seen, pulse_lane.size()));

    // MARKER FRAME IN THE READ CYCLE
    // At ALIGN_DEPTH 8 a resync in crossing 10 unlocks every lane, and the lanes at skew 8 send
    // their frames of crossing 15 one word late. Each starts in phase 0 of crossing 16 and is
    // slipped by the marker frame, whose verdict comes in the read cycle of word 8, after the
    // unlocked verdict of the slipped frame is held. The marker frame acquires lock, so crossing
    // 16 must carry it. In crossing 32 lanes 9 and 27 (skew 0) send their marker frames eight
    // words late. The window at the locked phase is lost and its verdict held, and the marker
    // frame acquires lock at skew 8 in the read cycle, so crossing 32 carries the marker frame.
    restart_lanes();
    for (int l = 0; l < lanes; l++) begin
      early_from[l] = MAX_ABS;
      early_to[l]   = -1;
      if (src_skew[l] == FRAME_WORDS - 1) late_at[l] = 15;
    end
    start_timing(8);
    replaced_unlocked = 0;
    replaced_bad = 0;
    while (!(local_abs == 10 && timing.phase == 4)) step();
    resync_at  = cycle + 1;
    resync_abs = 10;
    step();
    marker_at = true_orbit_end(1);
    run_until_design_abs(15);
    for (int l = 0; l < lanes; l++) begin
      check(lock[l] === 1'b0, $sformatf("lane %0d locked before its marker frame", l));
    end
    run_until_design_abs(20);
    check(flush_cycle < 0 && replaced_unlocked == lanes / FRAME_WORDS && replaced_bad == 0,
          $sformatf(
          "%0d unlocked and %0d bad held verdicts replaced in the read cycle, expected %0d and 0",
          replaced_unlocked,
          replaced_bad,
          lanes / FRAME_WORDS
          ));
    for (int l = 0; l < lanes; l++) begin
      check(lock[l] === 1'b1 && skew[l] == PHASE_W'(src_skew[l]), $sformatf(
            "lane %0d lock %0b skew %0d after the late frame", l, lock[l], skew[l]));
    end
    run_until_design_abs(31);
    src_skew[9]  = FRAME_WORDS - 1;
    src_skew[27] = FRAME_WORDS - 1;
    run_until_design_abs(36);
    check(replaced_bad == 2, $sformatf(
          "%0d bad held verdicts replaced in the read cycle, expected 2", replaced_bad));
    check(
        rx_lost_seen[9] == 1 && rx_lost_seen[27] == 1 && lock[9] === 1'b1 && lock[27] === 1'b1 &&
              skew[9] == 8 && skew[27] == 8,
        $sformatf(
        "lanes 9 and 27: %0d and %0d lock-lost pulses, lock %0b %0b skew %0d %0d",
        rx_lost_seen[9],
        rx_lost_seen[27],
        lock[9],
        lock[27],
        skew[9],
        skew[27]
        ));
    check(lock_lost_seen == 1 && pulse_lane.size() == 0, $sformatf(
          "%0d lock-lost pulses, %0d class pulses not seen", lock_lost_seen, pulse_lane.size()));

    // LOCKED VERDICT IN A FLUSH THAT LOWERS ALIGN_DEPTH
    // Every lane is locked at ALIGN_DEPTH 8. A resync in crossing 20 and a marker in phase 7 of
    // crossing 21 re-time to ALIGN_DEPTH 4 with the flush in P(20) + 17, the cycle in which the
    // lanes at skew 6 give their locked verdicts of crossing 20. The read slot of the flush
    // cycle already follows depth 4 and is below word 8 - A.
    restart_lanes();
    for (int l = 0; l < lanes; l++) late_at[l] = -1;
    start_timing(8);
    while (!(local_abs == 20 && timing.phase == 0)) step();
    true_start_at = cycle + 2 * FRAME_WORDS - 1;
    while (timing.phase != 2) step();
    resync_at = cycle + 1;
    resync_abs = 20;
    align_depth_reg = 4;
    step();
    marker_at = true_start_at - 1;
    while (cycle < true_start_at) step();
    begin
      int flush_verdicts;
      flush_verdicts = 0;
      for (int l = 0; l < lanes; l++) begin
        if (src_skew[l] == 6 && verdict[l].valid === 1'b1 && frame_locked[l] === 1'b1) begin
          flush_verdicts++;
        end
      end
      check(timing.flush === 1'b1 && timing.align_depth == 4'd4, "re-timing to ALIGN_DEPTH 4");
      check(
          flush_verdicts == lanes / FRAME_WORDS && u_aligner.read_slot.valid === 1'b1 &&
                u_aligner.verdict_current === 1'b0,
          $sformatf(
          "%0d locked verdicts in the flush cycle, read slot valid %0b current %0b",
          flush_verdicts,
          u_aligner.read_slot.valid,
          u_aligner.verdict_current
          ));
    end
    run_until_design_abs(6);
    for (int l = 0; l < lanes; l++) begin
      check(lock[l] === (src_skew[l] <= 4) && skew_err[l] === (src_skew[l] > 4), $sformatf(
            "lane %0d at skew %0d after re-timing in the verdict cycle", l, src_skew[l]));
    end
    check(lock_lost_seen == 0 && pulse_lane.size() == 0, $sformatf(
          "%0d lock-lost pulses, %0d class pulses not seen", lock_lost_seen, pulse_lane.size()));

    $display("released %0d crossings, %0d with every unmasked lane locked", released_crossings,
             good_crossings);
    $display("played %0d words and %0d verdicts", played_words_checked, played_verdicts_checked);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "aligner test failed");
    $finish;
  end

  // COVER POINTS
  logic cover_skew_err;

  always_comb begin
    cover_skew_err = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (skew_err[l]) cover_skew_err = 1'b1;
    end
  end

  cp_lock_skew_over_depth: cover property (@(posedge clk) cover_skew_err);
  cp_play_bad_verdict: cover property (@(posedge clk) u_aligner.read_last &&
      ((play.active & ~play.good & ~u_aligner.read_mask) != '0));
  cp_play_masked: cover property (@(posedge clk) u_aligner.read_last &&
      ((play.active & u_aligner.read_mask) != '0));
  cp_play_flush: cover property (@(posedge clk) timing.flush && u_aligner.read_slot.valid &&
      (play.active != '0));

endmodule
