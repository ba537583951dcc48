// Self-checking testbench of the link receiver against a frame-level model of the class rules.
module tb_link_rx;
  import mzg_pkg::*;

  localparam int unsigned ORBIT = 16;
  localparam int unsigned RUN_CROSSINGS = 300;
  localparam int unsigned RANDOM_FROM = 100;  // faults drawn per lane and crossing from here on
  localparam int unsigned WATCHDOG = 3000;
  localparam int unsigned RX_DELAY = MZG_CFG_DEFAULT.rx_stages;
  localparam int unsigned HIST = 64;
  localparam int unsigned SHORT_CROSSINGS = 40;  // second run, ORBIT_LEN 1

  // The second run starts from reset with ORBIT_LEN 1, so every crossing is crossing 0
  int orbit;
  int segment;
  int run_crossings;

  // SOURCE FAULTS
  typedef enum int {
    SEND_GOOD,
    SEND_STALE,        // previous frame sent again
    SEND_FROZEN,       // the frozen frame sent again
    SEND_FREEZE,       // good frame, remembered as the frozen one
    SEND_NEXT,         // built for N+1
    SEND_PREV,         // built for N-1 with fresh towers
    SEND_EARLY,        // lane moves one word earlier from here on
    SEND_LATE,         // lane moves one word later from here on
    SEND_DROP_WORD,    // word 4 with valid low
    SEND_NONE,         // no frame at all
    SEND_BAD_ID,       // wrong lane ID with a matching CRC
    SEND_BIT_FLIP,     // one tower bit flipped after the CRC
    SEND_MARKER_FLIP,  // orbit marker inverted with a matching CRC
    SEND_SAME_FIELD,   // fresh frame whose CRC field equals the previous one
    SEND_STALE_DROP,   // previous frame again with word 2 invalid
    SEND_DROP_BAD_ID,  // word 4 invalid and wrong lane ID
    SEND_EARLY_ONCE,   // this frame alone one word early, word 0 equal to the word 8 before it
    SEND_MID_SOF,      // on time with a second sof on word 3
    SEND_LATE2_ONCE    // this frame alone two words late
  } send_e;

  logic                           clk;
  logic                           rst_n;

  mzg_timing_t                    timing;
  mzg_lane_t                      lane        [NUM_LANES];
  logic                           mask        [NUM_LANES];
  logic                           mask_late   [NUM_LANES];  // as the aligner registers it
  logic                           word_write  [NUM_LANES];
  logic         [ WORD_IDX_W-1:0] word_index  [NUM_LANES];
  logic         [     LANE_W-1:0] word_data   [NUM_LANES];
  mzg_verdict_t                   verdict     [NUM_LANES];
  logic                           frame_good  [NUM_LANES];
  logic                           frame_locked[NUM_LANES];
  logic         [NUM_CLASSES-1:0] class_pulse [NUM_LANES];
  logic                           lock        [NUM_LANES];
  logic         [    PHASE_W-1:0] skew        [NUM_LANES];
  logic                           skew_err    [NUM_LANES];
  logic                           lock_lost   [NUM_LANES];

  mzg_link_rx #(
      .CFG(MZG_CFG_DEFAULT)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .timing_i      (timing),
      .lane_i        (lane),
      .mask_i        (mask_late),
      .word_write_o  (word_write),
      .word_index_o  (word_index),
      .word_data_o   (word_data),
      .verdict_o     (verdict),
      .frame_good_o  (frame_good),
      .frame_locked_o(frame_locked),
      .class_pulse_o (class_pulse),
      .lock_o        (lock),
      .skew_o        (skew),
      .skew_err_o    (skew_err),
      .lock_lost_o   (lock_lost)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk or negedge rst_n) begin
    for (int l = 0; l < NUM_LANES; l++) mask_late[l] <= rst_n ? mask[l] : 1'b0;
  end

  int unsigned passed;
  int unsigned failed;

  // Lane loops run to a variable bound, so the C++ model does not unroll them per lane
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
  // Bit-serial CRC-16, independent of the package functions. The loop bounds are variables so the
  // C++ model keeps one loop instead of unrolling every call site.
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

  function automatic logic [15:0] frame_crc(int unsigned crossing, logic [31:0] words[FRAME_WORDS]);
    logic [15:0] crc;
    crc = crc_bits(16'hFFFF, {20'h0, 12'(crossing)}, crc_bits_half);
    for (int j = 0; j < crc_words; j++) crc = crc_bits(crc, words[j], crc_bits_word);
    return crc_bits(crc, {16'h0, words[8][15:0]}, crc_bits_half);
  endfunction

  function automatic logic [31:0] towers(int lane_id, int abs_crossing, int j, int variant);
    logic [31:0] x;
    x = 32'h9E37_79B9 * (lane_id + 1) ^ 32'h85EB_CA6B * (abs_crossing + 7) ^ 32'hC2B2_AE35 * (j + 3);
    x = x ^ (x >> 15) ^ (32'h27D4_EB2F * variant);
    return x;
  endfunction

  // A frame as a lane builds it for its own crossing number
  function automatic void build_frame(output logic [31:0] words[FRAME_WORDS], input int lane_id,
                                      input int abs_crossing, input int crossing, input int variant,
                                      input int id, input bit marker);
    for (int j = 0; j < TOWER_WORDS; j++) words[j] = towers(lane_id, abs_crossing, j, variant);
    words[8] = {16'h0, 6'(id), marker, 1'b0, 8'(abs_crossing * 3 + lane_id)};
    words[8][31:16] = frame_crc(crossing, words);
  endfunction

  // SCENARIO
  int lane_skew0[NUM_LANES];

  function automatic send_e plan(int l, int x);
    if (segment == 2) begin
      case (l)
        2: if (x == 5) return SEND_STALE;
        3: begin
          if (x == 5) return SEND_BIT_FLIP;
          if (x == 6) return SEND_STALE;
        end
        4: if (x == 5) return SEND_MARKER_FLIP;
        5: if (x == 22) return SEND_MID_SOF;
        6: if (x == 10) return SEND_LATE2_ONCE;
        12: if (x == 22) return SEND_MID_SOF;
        default: ;
      endcase
      return SEND_GOOD;
    end
    case (l)
      2: if (x == 20) return SEND_STALE;
      3: begin
        if (x == 35) return SEND_FREEZE;
        if (x >= 36 && x <= 38) return SEND_FROZEN;
      end
      4: begin
        if (x == 20) return SEND_NEXT;
        if (x == 24) return SEND_PREV;
      end
      5: if (x == 22) return SEND_EARLY;
      6: if (x == 22) return SEND_LATE;
      7: if (x == 20) return SEND_DROP_WORD;
      8: if (x >= 20 && x <= 27) return SEND_NONE;
      9: if (x == 20) return SEND_BAD_ID;
      10: if (x == 20) return SEND_BIT_FLIP;
      11: if (x == 20 || x == 32) return SEND_MARKER_FLIP;
      12: begin
        if (x == 48) return SEND_FREEZE;
        if (x >= 49 && x <= 67) return SEND_FROZEN;
      end
      13: if (x == 21) return SEND_SAME_FIELD;
      14: begin
        if (x == 31) return SEND_NEXT;
        if (x == 33) return SEND_PREV;
        if (x == 48) return SEND_STALE;
      end
      16: if (x == 45) return SEND_BIT_FLIP;
      18: if (x == 20) return SEND_DROP_BAD_ID;
      19: if (x == 20) return SEND_STALE_DROP;
      20: if (x == 3) return SEND_NONE;
      21: if (x == 31) return SEND_LATE;
      22: if (x == 32) return SEND_EARLY;
      15: if (x == 1 || x == 6) return SEND_EARLY_ONCE;
      23: if (x == 1) return SEND_MID_SOF;
      24: if (x == 1) return SEND_LATE2_ONCE;
      25: if (x >= 1 && x <= 9) return SEND_NONE;
      26: begin
        if (x == 32) return SEND_EARLY;
        if (x == 33) return SEND_LATE;
      end
      27: if (x == 2) return SEND_MID_SOF;
      28: if (x == 96) return SEND_LATE;
      30: if (x >= 95 && x <= 99) return SEND_NONE;
      default: ;
    endcase
    return SEND_GOOD;
  endfunction

  function automatic bit plan_mask(int l, int x);
    if (segment == 2) return 1'b0;
    return ((l == 16) && (x >= 40) && (x <= 50)) || ((l == 27) && (x == 1));
  endfunction

  localparam int RESYNC_CROSSING = 70;
  localparam int RESYNC_PHASE = 3;
  // A command in the last cycle of a crossing shows as a pulse on phase 0 of the next one
  localparam int RESYNC_LATE_CROSSING = 200;
  // Resyncs in four crossings in a row while the lanes are locked, and two in a row in the
  // second run
  localparam int RESYNC_RUN_CROSSING = 94;
  localparam int RESYNC_RUN_PHASE[4] = '{7, 3, 5, 2};
  localparam int SHORT_RESYNC_CROSSING = 20;

  // LANE SOURCES
  // Each frame is scheduled into a per-lane timeline when its crossing starts, so a lane that
  // moves earlier overwrites the tail of its previous frame.
  logic        line_valid   [NUM_LANES] [       HIST];
  logic        line_sof     [NUM_LANES] [       HIST];
  logic [31:0] line_data    [NUM_LANES] [       HIST];
  logic [31:0] last_sent    [NUM_LANES] [FRAME_WORDS];
  logic [31:0] frozen       [NUM_LANES] [FRAME_WORDS];
  int          cur_skew     [NUM_LANES];

  int          cycle;
  int          abs_crossing;
  int          phase;
  bit          started;
  bit          resync_now;

  // One frame in eight gets a fault, chosen by a hash so every simulator sees the same run
  function automatic send_e random_fault(int l, int x);
    logic [31:0] h;
    h = towers(l, x, 11, 5);
    if (h[2:0] != 3'd0) return SEND_GOOD;
    case (h[7:4])
      4'd0, 4'd1: return SEND_STALE;
      4'd2: return SEND_NEXT;
      4'd3: return SEND_PREV;
      4'd4: return (cur_skew[l] > 0) ? SEND_EARLY : SEND_GOOD;
      4'd5: return (cur_skew[l] < MAX_SKEW) ? SEND_LATE : SEND_GOOD;
      4'd6, 4'd7: return SEND_DROP_WORD;
      4'd8, 4'd9: return SEND_NONE;
      4'd10: return SEND_BAD_ID;
      4'd11, 4'd12: return SEND_BIT_FLIP;
      4'd13: return SEND_MARKER_FLIP;
      4'd14: return SEND_STALE_DROP;
      default: return SEND_DROP_BAD_ID;
    endcase
  endfunction

  // Frames go out when their crossing starts. A frame that comes one word early on a skew-0 lane
  // is due in the last cycle of the crossing before, so it is placed with that crossing's frame.
  bit ahead[NUM_LANES];

  function automatic void schedule_frame(int l, int x, int offset);
    logic [31:0] words[FRAME_WORDS];
    logic [31:0] prev_words[FRAME_WORDS];
    int crossing;
    int start;
    int invalid_word;
    bit marker;
    send_e kind;
    kind = (x >= RANDOM_FROM) ? random_fault(l, x) : plan(l, x);
    crossing = x % orbit;
    marker = crossing == 0;
    invalid_word = -1;
    for (int j = 0; j < FRAME_WORDS; j++) prev_words[j] = last_sent[l][j];
    build_frame(words, l, x, crossing, 0, l, marker);
    case (kind)
      SEND_STALE: for (int j = 0; j < FRAME_WORDS; j++) words[j] = prev_words[j];
      SEND_STALE_DROP: begin
        for (int j = 0; j < FRAME_WORDS; j++) words[j] = prev_words[j];
        invalid_word = 2;
      end
      SEND_FROZEN: for (int j = 0; j < FRAME_WORDS; j++) words[j] = frozen[l][j];
      SEND_NEXT: begin
        int c;
        c = (crossing + 1) % orbit;
        build_frame(words, l, x, c, 1, l, c == 0);
      end
      SEND_PREV: begin
        int c;
        c = (crossing + orbit - 1) % orbit;
        build_frame(words, l, x, c, 1, l, c == 0);
      end
      SEND_EARLY: cur_skew[l] = cur_skew[l] - 1;
      SEND_LATE: cur_skew[l] = cur_skew[l] + 1;
      SEND_EARLY_ONCE: begin
        // The word that lands in the previous frame's word-8 slot carries that frame's word 8,
        // so the previous frame still passes its CRC.
        words[0] = prev_words[8];
        words[8][31:16] = frame_crc(crossing, words);
      end
      SEND_DROP_WORD: invalid_word = 4;
      SEND_BAD_ID: build_frame(words, l, x, crossing, 0, l ^ 1, marker);
      SEND_DROP_BAD_ID: begin
        build_frame(words, l, x, crossing, 0, l ^ 1, marker);
        invalid_word = 4;
      end
      SEND_BIT_FLIP: words[3][5] = ~words[3][5];
      SEND_MARKER_FLIP: build_frame(words, l, x, crossing, 0, l, ~marker);
      SEND_SAME_FIELD: begin
        // Search tower word 7 for a value that gives the previous frame's CRC field
        logic [15:0] crc;
        logic [15:0] state;
        state = crc_bits(16'hFFFF, {20'h0, 12'(crossing)}, crc_bits_half);
        for (int j = 0; j < crc_words - 1; j++) state = crc_bits(state, words[j], crc_bits_word);
        for (int v = 0; v < 65536; v++) begin
          crc = crc_bits(
              crc_bits(
                  state, {16'h0, 16'(v)}, crc_bits_word
              ),
              {
                16'h0, words[8][15:0]
              },
              crc_bits_half
          );
          if (crc == prev_words[8][31:16]) begin
            words[7] = {16'h0, 16'(v)};
            words[8][31:16] = crc;
            break;
          end
        end
        if (words[8][31:16] != prev_words[8][31:16])
          $fatal(1, "no word found for an equal CRC field");
      end
      default: ;
    endcase
    if (kind == SEND_FREEZE) for (int j = 0; j < FRAME_WORDS; j++) frozen[l][j] = words[j];
    for (int j = 0; j < FRAME_WORDS; j++) last_sent[l][j] = words[j];
    if (kind == SEND_NONE) return;
    start = cycle + offset + cur_skew[l] - ((kind == SEND_EARLY_ONCE) ? 1 : 0) +
        ((kind == SEND_LATE2_ONCE) ? 2 : 0);
    for (int j = 0; j < FRAME_WORDS; j++) begin
      line_valid[l][(start+j)%HIST] = (j != invalid_word);
      line_sof[l][(start+j)%HIST]   = (j == 0) || (kind == SEND_MID_SOF && j == 3);
      line_data[l][(start+j)%HIST]  = words[j];
    end
    if (x + 1 < RANDOM_FROM && plan(l, x + 1) == SEND_EARLY_ONCE) begin
      schedule_frame(l, x + 1, offset + FRAME_WORDS);
      ahead[l] = 1'b1;
    end
  endfunction

  // RECEIVER MODEL
  // A locked lane is framed at its skew phase and an unlocked lane by sof. The class is the
  // first match, and lock belongs to the epoch of the frame.
  typedef struct {
    int due;
    bit good;
    int cls;
    bit marker;
    int sof_phase;
    int crossing;
    int abs;
    bit locked_for;
    bit lane_good;
  } expect_t;

  typedef struct {
    bit          active;
    bit          window;
    int          idx;
    bit          lost;
    bit          stray;
    logic [31:0] words[FRAME_WORDS];
    int          crossing;
    int          abs;
    int          sof_phase;
    int          epoch;
    bit          masked;
  } frame_t;

  typedef struct {
    int due;
    bit good;
    bit marker;
    int sof_phase;
    int epoch;
    bit masked;
    bit stray;
  } pending_t;

  frame_t          mf               [NUM_LANES];
  bit              m_locked         [NUM_LANES];
  int              m_skew           [NUM_LANES];
  int              m_epoch_lane     [NUM_LANES];
  int              m_bad_run        [NUM_LANES];
  logic     [15:0] m_prev_field     [NUM_LANES];
  bit              m_prev_failed    [NUM_LANES];
  bit              m_skew_err       [NUM_LANES];
  expect_t         exp_q            [NUM_LANES] [                $];
  pending_t        pend_q           [NUM_LANES] [                $];
  int              exp_pulse        [NUM_LANES] [                $];
  int              lost_due         [NUM_LANES] [                $];
  int              lock_losses;
  int              directed_losses;
  bit              m_loss_pending   [NUM_LANES];
  bit              m_acquire_window [NUM_LANES];  // the frame that ends now acquires lock
  int              m_acquire_epoch  [NUM_LANES];
  int              segment_losses;
  int              m_epoch;
  bit              m_resync_pending;
  int              align_depth;

  // Class log for the directed checks by absolute crossing: class 5 means good
  int              seen_class       [NUM_LANES] [RUN_CROSSINGS + 8];
  bit              seen_locked      [NUM_LANES] [RUN_CROSSINGS + 8];

  function automatic int classify(int l, frame_t f, output bit good);
    logic [15:0] field;
    logic [15:0] prev_field;
    bit match_n, match_m1, match_p1, same, marker_bad, id_ok;
    int n, nm1, np1;
    n = f.crossing;
    nm1 = (n + orbit - 1) % orbit;
    np1 = (n + 1) % orbit;
    field = f.words[8][31:16];
    match_n = frame_crc(n, f.words) == field;
    match_m1 = frame_crc(nm1, f.words) == field;
    match_p1 = frame_crc(np1, f.words) == field;
    same = field == m_prev_field[l];
    id_ok = f.words[8][15:10] == 6'(l);
    marker_bad = match_n && (f.words[8][9] != (n == 0));
    // good as defined, ahead of the class rows, which all match a good frame at ORBIT_LEN 1
    good = !f.lost && !f.stray && match_n && id_ok && !marker_bad && !(same && m_prev_failed[l]);
    if (good) return 5;
    if (f.lost) return 0;
    if (f.stray || marker_bad) return 1;
    if (same && match_m1) return 2;
    if (same && (!match_n || m_prev_failed[l])) return 3;
    if (match_m1 || match_p1) return 1;
    return 4;
  endfunction

  function automatic void model_finish(int l);
    bit good;
    int cls;
    frame_t f;
    pending_t p;
    f = mf[l];
    cls = classify(l, f, good);
    m_prev_field[l] = f.words[8][31:16];
    m_prev_failed[l] = frame_crc(f.crossing, f.words) != f.words[8][31:16];
    p.due = cycle + RX_DELAY;
    // a window that will drop the lock keeps the next window from opening
    if (f.stray || (f.window && (f.masked || (!good && m_bad_run[l] == 3)))) m_loss_pending[l] = 1'b1;
    // a frame that will acquire lock opens the next window at its own phase
    if (good && f.words[8][9] && !f.masked && f.sof_phase <= align_depth &&
        !(m_locked[l] && m_epoch_lane[l] == f.epoch)) begin
      m_acquire_window[l] = 1'b1;
      m_acquire_epoch[l]  = f.epoch;
    end
    p.good = good;
    p.marker = f.words[8][9];
    p.sof_phase = f.sof_phase;
    p.epoch = f.epoch;
    p.masked = f.masked;
    p.stray = f.stray;
    pend_q[l].push_back(p);
    begin
      expect_t e;
      e.due = cycle + RX_DELAY;
      e.good = good;
      e.cls = cls;
      e.marker = f.words[8][9];
      e.sof_phase = f.sof_phase;
      e.crossing = f.crossing;
      e.abs = f.abs;
      exp_q[l].push_back(e);
    end
  endfunction

  // Lock update at the verdict, in the cycle the verdict is due
  function automatic void model_verdict(int l);
    pending_t p;
    bit was_locked, marker_frame, acquire, hold, lose;
    int cls;
    p = pend_q[l].pop_front();
    m_loss_pending[l] = 1'b0;
    was_locked = m_locked[l] && (m_epoch_lane[l] == p.epoch);
    marker_frame = p.good && p.marker && !p.masked;
    acquire = !was_locked && marker_frame && (p.sof_phase <= align_depth);
    if (!was_locked && marker_frame && (p.sof_phase > align_depth)) m_skew_err[l] = 1'b1;
    hold = was_locked && !p.masked;
    lose = hold && (p.stray || (!p.good && m_bad_run[l] == 3));
    m_locked[l] = acquire || (hold && !lose);
    if (lose) lost_due[l].push_back(p.due + 1);
    if (lose && abs_crossing < RANDOM_FROM && segment == 1) directed_losses++;
    if (lose && segment == 2) segment_losses++;
    m_epoch_lane[l] = p.epoch;
    if (acquire) m_skew[l] = p.sof_phase;
    m_bad_run[l] = (hold && !lose && !p.good) ? m_bad_run[l] + 1 : 0;
    // complete the expectation made at the frame end
    for (int i = 0; i < exp_q[l].size(); i++) begin
      if (exp_q[l][i].due == p.due) begin
        exp_q[l][i].locked_for = hold || acquire;
        exp_q[l][i].lane_good = (hold || acquire) && p.good;
        cls = exp_q[l][i].cls;
        if ((hold || acquire) && cls != 5) exp_pulse[l].push_back(cls);
        else exp_pulse[l].push_back(-1);
      end
    end
  endfunction

  // Feed the model the word a lane drove in this cycle, with the timing of this cycle
  function automatic void model_word(int l, bit running, int ph, int crossing, bit valid, bit sof,
                                     logic [31:0] data, bit msk);
    bit framing_locked, at_last, start_window, start_sof, start, continuing, acquired;
    framing_locked = m_locked[l] && (m_epoch_lane[l] == m_epoch) && !m_loss_pending[l];
    acquired = m_acquire_window[l] && (m_acquire_epoch[l] == m_epoch);
    m_acquire_window[l] = 1'b0;
    at_last = mf[l].active && (mf[l].idx == FRAME_WORDS - 2);
    start_window = running && ((framing_locked && (ph == m_skew[l])) || acquired);
    start_sof = running && !start_window && valid && sof && (!(mf[l].active && mf[l].window) || at_last);
    start = start_window || start_sof;
    continuing = mf[l].active && (!start || at_last);
    // a frame always takes its ninth word, even when that word starts the next frame
    if (continuing) begin
      mf[l].idx++;
      mf[l].lost |= !valid;
      mf[l].stray |= valid && sof && (mf[l].window || mf[l].idx == FRAME_WORDS - 1);
      mf[l].words[mf[l].idx] = data;
      if (mf[l].idx == FRAME_WORDS - 1) begin
        mf[l].active = 1'b0;
        model_finish(l);
      end
    end
    if (start) begin
      mf[l].active = 1'b1;
      mf[l].window = start_window;
      mf[l].idx = 0;
      mf[l].lost = !valid || (start_window && !sof);
      mf[l].stray = 1'b0;
      mf[l].crossing = crossing;
      mf[l].abs = abs_crossing;
      mf[l].sof_phase = ph;
      mf[l].epoch = m_epoch;
      mf[l].masked = msk;
      mf[l].words[0] = data;
    end
  endfunction

  // CLOCKED DRIVE AND CHECK
  int cycles_run;

  task automatic drive_cycle();
    // timing of the new cycle
    if (started) begin
      phase++;
      if (phase == FRAME_WORDS) begin
        phase = 0;
        abs_crossing++;
      end
    end
    if (segment == 1) begin
      resync_now = started && (((abs_crossing == RESYNC_CROSSING) && (phase == RESYNC_PHASE)) ||
                               ((abs_crossing == RESYNC_LATE_CROSSING + 1) && (phase == 0)));
      for (int k = 0; k < 4; k++) begin
        if (abs_crossing == RESYNC_RUN_CROSSING + k && phase == RESYNC_RUN_PHASE[k])
          resync_now = started;
      end
    end else begin
      resync_now = started && (abs_crossing == SHORT_RESYNC_CROSSING ||
                               abs_crossing == SHORT_RESYNC_CROSSING + 1) && (phase == 3);
    end
    timing.running = started;
    timing.flush = 1'b0;
    timing.phase = PHASE_W'(phase);
    timing.crossing = TAG_W'(abs_crossing % orbit);
    timing.crossing_start = started && (phase == 0);
    timing.orbit_len = TAG_W'(orbit);
    timing.align_depth = WORD_IDX_W'(align_depth);
    timing.resync = resync_now;
    // model epoch as the receiver defines it
    if (timing.crossing_start && (m_resync_pending || resync_now)) begin
      m_epoch++;
      m_resync_pending = 1'b0;
    end else if (resync_now) begin
      m_resync_pending = 1'b1;
    end
    if (started && phase == 0) begin
      for (int l = 0; l < lanes; l++) begin
        if (ahead[l]) ahead[l] = 1'b0;
        else schedule_frame(l, abs_crossing, 0);
      end
    end
    for (int l = 0; l < lanes; l++) begin
      lane[l].valid = line_valid[l][cycle%HIST];
      lane[l].sof = line_sof[l][cycle%HIST];
      lane[l].data = line_data[l][cycle%HIST];
      line_valid[l][cycle%HIST] = 1'b0;
      line_sof[l][cycle%HIST] = 1'b0;
      mask[l] = started && plan_mask(l, abs_crossing);
    end
  endtask

  task automatic model_cycle();
    for (int l = 0; l < lanes; l++) begin
      while (pend_q[l].size() > 0 && pend_q[l][0].due <= cycle) model_verdict(l);
      model_word(l, started, phase, abs_crossing % orbit, lane[l].valid, lane[l].sof, lane[l].data,
                 mask[l]);
    end
  endtask

  // Compare the outputs seen in this cycle
  task automatic compare_cycle();
    for (int l = 0; l < lanes; l++) begin
      // lock updates of verdicts due in this cycle happen now, so the model runs first
      while (pend_q[l].size() > 0 && pend_q[l][0].due <= cycle) model_verdict(l);
      if (exp_q[l].size() > 0 && exp_q[l][0].due == cycle) begin
        expect_t e;
        int cls;
        e   = exp_q[l].pop_front();
        cls = verdict[l].good ? 5 : -1;
        for (int c = 0; c < NUM_CLASSES; c++) if (verdict[l].bad_class[c]) cls = c;
        check(verdict[l].valid === 1'b1, $sformatf("lane %0d cycle %0d: verdict missing", l, cycle
              ));
        check(verdict[l].good === e.good && cls == e.cls && (e.good || $onehot(verdict[l].bad_class
              )), $sformatf(
              "lane %0d crossing %0d: class %0d good %0b, expected class %0d",
              l,
              e.crossing,
              cls,
              verdict[l].good,
              e.cls
              ));
        check(
            verdict[l].crossing == TAG_W'(e.crossing) && verdict[l].sof_phase == PHASE_W'(e.sof_phase),
            $sformatf(
            "lane %0d: verdict crossing %0d phase %0d, expected %0d %0d",
            l,
            verdict[l].crossing,
            verdict[l].sof_phase,
            e.crossing,
            e.sof_phase
            ));
        check(frame_locked[l] === e.locked_for && frame_good[l] === e.lane_good, $sformatf(
              "lane %0d crossing %0d: locked %0b good %0b, expected %0b %0b",
              l,
              e.crossing,
              frame_locked[l],
              frame_good[l],
              e.locked_for,
              e.lane_good
              ));
        // the first verdict of a crossing is kept, ahead of a frame one word early
        if (e.abs < RUN_CROSSINGS + 8 && seen_class[l][e.abs] < 0) begin
          seen_class[l][e.abs]  = cls;
          seen_locked[l][e.abs] = e.locked_for;
        end
      end else begin
        check(verdict[l].valid === 1'b0, $sformatf(
              "lane %0d cycle %0d: unexpected verdict", l, cycle));
      end
    end
  endtask

  // Class pulses come one cycle after the verdict
  int pulse_due[NUM_LANES][$];
  task automatic compare_pulses();
    for (int l = 0; l < lanes; l++) begin
      logic [NUM_CLASSES-1:0] expected;
      expected = '0;
      if (pulse_due[l].size() > 0) begin
        int c;
        c = pulse_due[l].pop_front();
        if (c >= 0) expected[c] = 1'b1;
      end
      check(class_pulse[l] === expected, $sformatf(
            "lane %0d cycle %0d: class pulse %b, expected %b", l, cycle, class_pulse[l], expected));
      while (exp_pulse[l].size() > 0) pulse_due[l].push_back(exp_pulse[l].pop_front());
      if (lost_due[l].size() > 0 && lost_due[l][0] == cycle) begin
        void'(lost_due[l].pop_front());
        lock_losses++;
        check(lock_lost[l] === 1'b1, $sformatf(
              "lane %0d cycle %0d: lock-lost pulse missing", l, cycle));
      end else begin
        check(lock_lost[l] === 1'b0, $sformatf(
              "lane %0d cycle %0d: unexpected lock-lost pulse", l, cycle));
      end
    end
  endtask

  // Class of the frame of absolute crossing x, -1 when it got no verdict
  function automatic int verdict_of(int l, int x, output bit locked_for);
    locked_for = 1'b0;
    if (x >= RUN_CROSSINGS + 8 || seen_class[l][x] < 0) return -1;
    locked_for = seen_locked[l][x];
    return seen_class[l][x];
  endfunction

  task automatic expect_class(int l, int x, int cls, bit locked_for);
    int got;
    bit got_locked;
    got = verdict_of(l, x, got_locked);
    check(got == cls && got_locked == locked_for, $sformatf(
          "directed: lane %0d crossing %0d class %0d locked %0b, expected %0d %0b",
          l,
          x,
          got,
          got_locked,
          cls,
          locked_for
          ));
  endtask

  // DIRECTED EXPECTATIONS
  // Lane, absolute crossing, class (5 is good, -1 no verdict) and whether the frame counts as
  // locked.
  localparam int NUM_DIRECTED = 108;
  localparam int DIRECTED[NUM_DIRECTED][4] = '{
      '{0, 0, 5, 1},  // locks on the first marker frame after reset
      '{1, 0, 5, 1},
      '{0, 19, 5, 1},
      '{1, 19, 5, 1},
      '{2, 20, 2, 1},  // stale
      '{2, 21, 5, 1},
      '{3, 36, 2, 1},  // frozen: stale, then repeated
      '{3, 37, 3, 1},
      '{3, 38, 3, 1},
      '{3, 39, 5, 1},
      '{4, 20, 1, 1},  // built for N+1
      '{4, 21, 5, 1},
      '{4, 24, 1, 1},  // built for N-1
      '{4, 25, 5, 1},
      '{5, 21, 1, 1},  // next frame starts one word early: slipped, lock lost
      '{5, 22, 5, 0},  // the early sof starts a frame of its own, unlocked
      '{5, 32, 5, 1},  // relock at the marker
      '{6, 22, 0, 1},  // one word late: no sof at the locked phase
      '{6, 24, 5, 0},
      '{6, 32, 5, 1},
      '{7, 20, 0, 1},  // word with valid low
      '{7, 21, 5, 1},
      '{8, 20, 0, 1},  // lane loss: four lost frames drop lock
      '{8, 23, 0, 1},
      '{8, 28, 5, 0},
      '{8, 32, 5, 1},
      '{9, 20, 4, 1},  // lane ID mismatch with a matching CRC
      '{9, 21, 5, 1},
      '{10, 20, 4, 1},  // bit error
      '{10, 21, 5, 1},
      '{11, 20, 1, 1},  // marker at crossing 4
      '{11, 32, 1, 1},  // no marker at crossing 0
      '{11, 33, 5, 1},
      '{12, 48, 5, 1},  // frozen on the marker frame over a whole orbit
      '{12, 49, 2, 1},
      '{12, 52, 3, 1},
      '{12, 53, 3, 0},
      '{12, 64, 3, 0},  // crossing 0 again: repeated, no relock
      '{12, 65, 2, 0},  // crossing 1 again: the frozen frame matches N-1
      '{12, 68, 5, 0},
      '{12, 80, 5, 1},
      '{13, 21, 5, 1},  // equal CRC field of a good predecessor stays good
      '{14, 31, 1, 1},  // wrap: crossing 15 built for 0
      '{14, 33, 1, 1},  // crossing 1 built for 0
      '{14, 48, 2, 1},  // crossing 0 carries the frame of crossing 15
      '{14, 49, 5, 1},
      '{16, 40, 5, 0},  // masked lane is not locked and not counted
      '{16, 45, 4, 0},
      '{16, 51, 5, 0},
      '{16, 64, 5, 1},
      '{18, 20, 0, 1},  // lost wins over corrupted
      '{19, 20, 0, 1},  // lost wins over stale
      '{19, 21, 5, 1},
      '{20, 4, 5, 1},  // frame after a missing one
      '{21, 31, 0, 1},  // one word late in the last crossing of the orbit
      '{21, 32, 5, 1},  // the marker frame that follows locks the lane
      '{22, 31, 1, 1},  // the marker frame starts on the last word of the window
      '{22, 32, 5, 1},
      '{22, 33, 5, 1},
      '{15, 0, 1, 0},  // unlocked, sof in the word-8 slot of the marker frame: slipped, no lock
      '{15, 5, 1, 0},  // the same on an ordinary frame, not counted
      '{15, 7, 5, 0},
      '{15, 16, 5, 1},  // locks at the next marker frame
      '{0, 70, 5, 1},  // resync in crossing 70: frames up to 70 keep their lock
      '{1, 70, 5, 1},
      '{0, 71, 5, 0},
      '{1, 71, 5, 0},
      '{1, 79, 5, 0},
      '{0, 80, 5, 1},
      '{1, 80, 5, 1},
      '{1, 81, 5, 1},
      '{23, 0, 5, 1},  // second sof on word 3 of the frame after the acquisition: slipped
      '{23, 1, 1, 1},
      '{23, 2, 5, 0},
      '{23, 16, 5, 1},
      '{24, 0, 5, 1},  // frame after the acquisition two words late: lost
      '{24, 1, 0, 1},
      '{24, 2, 5, 0},
      '{24, 16, 5, 1},
      '{25, 0, 5, 1},  // dark from the frame after the acquisition: lock lost on the fourth
      '{25, 1, 0, 1},
      '{25, 4, 0, 1},
      '{25, 5, -1, 0},
      '{25, 10, 5, 0},
      '{25, 16, 5, 1},
      '{26, 31, 1, 1},  // marker frame one word early relocks at skew 3
      '{26, 32, 5, 1},
      '{26, 33, 0, 1},  // the next frame at skew 4 is one word late against the new lock
      '{26, 34, 5, 0},
      '{26, 48, 5, 1},
      '{27, 0, 5, 1},  // masked frame after the acquisition unlocks the lane
      '{27, 1, 5, 0},
      '{27, 2, -1, 0},  // sof on word 3 of an unlocked lane: no verdict
      '{27, 3, 5, 0},
      '{27, 16, 5, 1},
      '{28, 94, 5, 1},  // resyncs in crossings 94 to 97, marker frame one word late
      '{28, 95, 5, 0},
      '{28, 96, 5, 1},
      '{28, 97, 5, 0},
      '{0, 94, 5, 1},
      '{0, 95, 5, 0},
      '{0, 96, 5, 1},
      '{0, 97, 5, 0},
      '{30, 94, 5, 1},  // dark over four resyncs: the old lock never frames again
      '{30, 95, -1, 0},
      '{30, 97, -1, 0},
      '{30, 98, -1, 0},
      '{30, 99, -1, 0}
  };

  // Second run at ORBIT_LEN 1, where every frame is a marker frame of crossing 0
  localparam int NUM_SHORT = 25;
  localparam int SHORT_DIRECTED[NUM_SHORT][4] = '{
      '{0, 0, 5, 1},  // locks on the first frame and stays locked
      '{0, 1, 5, 1},
      '{1, 0, 5, 1},
      '{1, 1, 5, 1},
      '{2, 5, 5, 1},  // a repeat of a good frame is good
      '{2, 6, 5, 1},
      '{3, 5, 4, 1},  // bit error, then a repeat of the failed frame
      '{3, 6, 3, 1},
      '{3, 7, 5, 1},
      '{4, 5, 1, 1},  // marker flipped with a matching CRC
      '{4, 6, 5, 1},
      '{6, 10, 0, 1},  // two words late: lost, lock lost
      '{6, 11, 5, 1},
      '{6, 12, 5, 1},
      '{5, 20, 5, 1},  // resyncs in crossings 20 and 21
      '{5, 21, 5, 1},  // acquires in the epoch of crossing 21
      '{5, 22, -1, 0},  // new epoch: unlocked, so the sof on word 3 drops the frame
      '{5, 23, 5, 1},
      '{5, 24, 5, 1},
      '{12, 22, -1, 0},  // skew 0: the epoch moves on in the cycle the window would open
      '{12, 23, 5, 1},
      '{0, 21, 5, 1},
      '{0, 22, 5, 1},
      '{0, 23, 5, 1},
      '{0, 38, 5, 1}
  };

  // Lock state before the resyncs in a row, and at the end of the directed part
  task automatic check_directed_skews();
    check(lock[5] === 1'b1 && skew[5] == 4'd3, "lane 5 relocked at skew 3");
    check(lock[6] === 1'b1 && skew[6] == 4'd2, "lane 6 relocked at skew 2");
    check(lock[1] === 1'b1 && skew[1] == 4'd8, "lane 1 locked at skew 8");
    check(lock[26] === 1'b1 && skew[26] == 4'd4, "lane 26 relocked at skew 4");
  endtask

  task automatic check_directed_state();
    for (int l = 0; l < lanes; l++) begin
      check(
          lock[l] === (m_locked[l] && m_epoch_lane[l] == m_epoch) && skew_err[l] === m_skew_err[l],
          $sformatf("lane %0d lock state at the end", l));
    end

  endtask

  // CLOCKED LOOP
  // One always block holds the per-cycle work so the C++ model keeps a single copy of it.
  bit bench_active;
  bit bench_done;

  always @(posedge clk) begin
    if (bench_active && !bench_done) begin
      cycles_run++;
      model_cycle();
      cycle++;
      #1;
      compare_cycle();
      compare_pulses();
      if (cycles_run > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycles_run);
      if (segment == 1 && abs_crossing == RESYNC_RUN_CROSSING && phase == 0) check_directed_skews();
      if (segment == 1 && abs_crossing == RANDOM_FROM && phase == 0) check_directed_state();
      if (abs_crossing >= run_crossings) bench_done = 1'b1;
      else drive_cycle();
    end
  end

  // Model, sources and logs as after reset
  task automatic init_run();
    abs_crossing = 0;
    phase = 0;
    started = 1'b0;
    m_epoch = 0;
    m_resync_pending = 1'b0;
    for (int l = 0; l < lanes; l++) begin
      lane_skew0[l] = (l * 5) % FRAME_WORDS;
      m_locked[l] = 1'b0;
      m_skew[l] = 0;
      m_epoch_lane[l] = 0;
      m_bad_run[l] = 0;
      m_prev_field[l] = '0;
      m_prev_failed[l] = 1'b0;
      m_skew_err[l] = 1'b0;
      m_loss_pending[l] = 1'b0;
      m_acquire_window[l] = 1'b0;
      m_acquire_epoch[l] = 0;
      ahead[l] = 1'b0;
      mf[l].active = 1'b0;
      mf[l].window = 1'b0;
      mf[l].idx = 0;
      exp_q[l].delete();
      pend_q[l].delete();
      exp_pulse[l].delete();
      lost_due[l].delete();
      pulse_due[l].delete();
      for (int i = 0; i < RUN_CROSSINGS + 8; i++) begin
        seen_class[l][i] = -1;
        seen_locked[l][i] = 1'b0;
      end
      for (int k = 0; k < HIST; k++) begin
        line_valid[l][k] = 1'b0;
        line_sof[l][k]   = 1'b0;
        line_data[l][k]  = '0;
      end
      for (int j = 0; j < FRAME_WORDS; j++) begin
        last_sent[l][j] = '0;
        frozen[l][j] = '0;
      end
    end
    lane_skew0[0]  = 0;
    lane_skew0[1]  = 8;
    lane_skew0[2]  = 3;
    lane_skew0[3]  = 5;
    lane_skew0[4]  = 2;
    lane_skew0[5]  = 4;
    lane_skew0[6]  = 1;
    lane_skew0[7]  = 6;
    lane_skew0[12] = 0;
    lane_skew0[13] = 8;
    lane_skew0[14] = 4;
    lane_skew0[21] = 4;
    lane_skew0[22] = 4;
    lane_skew0[15] = 0;
    for (int l = 23; l <= 28; l++) lane_skew0[l] = 4;
    for (int l = 0; l < lanes; l++) cur_skew[l] = lane_skew0[l];
  endtask

  // MAIN
  initial begin
    bench_active = 1'b0;
    bench_done = 1'b0;
    passed = 0;
    failed = 0;
    lanes = NUM_LANES;
    lock_losses = 0;
    directed_losses = 0;
    segment_losses = 0;
    crc_bits_word = LANE_W;
    crc_bits_half = CRC16_W;
    crc_words = TOWER_WORDS;
    cycle = 0;
    align_depth = MAX_SKEW;
    segment = 1;
    orbit = ORBIT;
    run_crossings = RUN_CROSSINGS;
    init_run();

    // CRC worked examples
    begin
      logic [31:0] words[FRAME_WORDS];
      for (int j = 0; j < FRAME_WORDS; j++) words[j] = '0;
      words[0] = 32'h0000_0005;
      words[8] = 32'h0000_0C00;
      $display("CRC example: crossing 0x123, word 0 = 0x5, word 8 low = 0x0C00: CRC 0x%04h",
               frame_crc(12'h123, words));
      check(frame_crc(12'h123, words) == 16'hF5A5, "CRC worked example, crossing 0x123");
      words[8] = 32'h0000_0E00;
      $display("CRC example: crossing 0, marker set, word 8 low = 0x0E00: CRC 0x%04h", frame_crc(
               0, words));
      check(frame_crc(0, words) == 16'h34F5, "CRC worked example, crossing 0");
    end

    // RESET WITH TRAFFIC
    // Words and sof are driven while reset is held; nothing may come out.
    rst_n  = 1'b0;
    timing = '0;
    for (int l = 0; l < lanes; l++) begin
      lane[l].valid = 1'b1;
      lane[l].sof = 1'b1;
      lane[l].data = 32'hFFFF_FFFF;
      mask[l] = 1'b0;
    end
    repeat (12) @(posedge clk);
    for (int l = 0; l < lanes; l++) begin
      check(verdict[l].valid === 1'b0 && lock[l] === 1'b0 && word_write[l] === 1'b0, $sformatf(
            "lane %0d active during reset", l));
    end
    #1;
    rst_n = 1'b1;

    // Timing runs from the first cycle after reset, so skew-0 lanes send word 0 in that cycle.
    started = 1'b1;
    phase = -1;
    abs_crossing = 0;
    cycles_run = 0;
    drive_cycle();
    bench_active <= 1'b1;
    wait (bench_done);

    for (int i = 0; i < NUM_DIRECTED; i++) begin
      expect_class(DIRECTED[i][0], DIRECTED[i][1], DIRECTED[i][2], DIRECTED[i][3] != 0);
    end
    // lanes 5, 6, 8, 12, 21, 22, 23, 24 and 25 lose lock once each before the random faults,
    // and lane 26 twice
    check(directed_losses == 11, $sformatf("%0d lock losses, expected 11", directed_losses));

    // SECOND RUN
    // ORBIT_LEN 1 from reset: every frame is a marker frame and the keys of N-1, N and N+1 are
    // equal.
    bench_active = 1'b0;
    rst_n = 1'b0;
    timing = '0;
    for (int l = 0; l < lanes; l++) begin
      lane[l].valid = 1'b0;
      lane[l].sof = 1'b0;
      lane[l].data = '0;
      mask[l] = 1'b0;
    end
    segment = 2;
    orbit = 1;
    run_crossings = SHORT_CROSSINGS;
    init_run();
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    started = 1'b1;
    phase = -1;
    abs_crossing = 0;
    cycles_run = 0;
    bench_done = 1'b0;
    drive_cycle();
    bench_active <= 1'b1;
    wait (bench_done);

    for (int i = 0; i < NUM_SHORT; i++) begin
      expect_class(SHORT_DIRECTED[i][0], SHORT_DIRECTED[i][1], SHORT_DIRECTED[i][2],
                   SHORT_DIRECTED[i][3] != 0);
    end
    for (int l = 0; l < lanes; l++) begin
      check(lock[l] === 1'b1, $sformatf("lane %0d not locked at ORBIT_LEN 1", l));
    end
    // lane 6 alone loses lock in the second run
    check(segment_losses == 1, $sformatf("%0d lock losses at ORBIT_LEN 1, expected 1",
                                         segment_losses));
    $display("%0d lock losses in all", lock_losses);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "link receiver test failed");
    $finish;
  end

  // COVER POINTS
  // Lane events are folded into one bit per point, so each point is a single statement.
  // The CRC match and the stray sof are not at any port, so those two bits look into the lanes.
  logic                   cover_lock_q     [NUM_LANES];
  logic                   cover_stale_q    [NUM_LANES];
  logic                   cover_resync_drop[NUM_LANES];
  int                     cover_bad_run    [NUM_LANES];
  int                     cover_since_resync;
  logic [NUM_CLASSES-1:0] cover_class;
  logic [   MAX_SKEW:0] cover_lock_at;
  logic                   cover_stale_repeated;
  logic                   cover_loss_phase;
  logic                   cover_loss_bad;
  logic                   cover_relock;
  logic [  NUM_LANES-1:0] cover_lost_slipped;
  logic [  NUM_LANES-1:0] cover_repeated_match;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_cover_lane
    assign cover_lost_slipped[l] = dut.g_lane[l].u_lane.last_word &&
        dut.g_lane[l].u_lane.frame_lost && dut.g_lane[l].u_lane.frame_stray;
    assign cover_repeated_match[l] = dut.g_lane[l].u_lane.last_word &&
        !dut.g_lane[l].u_lane.frame_lost && dut.g_lane[l].u_lane.result_d.bad_class[CLASS_REPEATED] &&
        dut.g_lane[l].u_lane.match_now && dut.g_lane[l].u_lane.prev_failed_q;
  end

  always_comb begin
    cover_class          = '0;
    cover_lock_at        = '0;
    cover_stale_repeated = 1'b0;
    cover_loss_phase     = 1'b0;
    cover_loss_bad       = 1'b0;
    cover_relock         = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      cover_class |= class_pulse[l];
      if (lock[l] && !cover_lock_q[l] && skew[l] <= MAX_SKEW) cover_lock_at[skew[l]] = 1'b1;
      if (verdict[l].valid && verdict[l].bad_class[CLASS_REPEATED] && cover_stale_q[l])
        cover_stale_repeated = 1'b1;
      if (lock_lost[l] && cover_bad_run[l] < 4) cover_loss_phase = 1'b1;
      if (lock_lost[l] && cover_bad_run[l] >= 4) cover_loss_bad = 1'b1;
      if (lock[l] && !cover_lock_q[l] && cover_resync_drop[l]) cover_relock = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (timing.resync) cover_since_resync = 0;
    else if (cover_since_resync < 2 * FRAME_WORDS) cover_since_resync++;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (verdict[l].valid) begin
        cover_stale_q[l] = verdict[l].bad_class[CLASS_STALE];
        cover_bad_run[l] = (frame_locked[l] && !frame_good[l]) ? cover_bad_run[l] + 1 : 0;
      end
      if (!lock[l] && cover_lock_q[l]) cover_resync_drop[l] = cover_since_resync < 2 * FRAME_WORDS;
      if (lock[l]) cover_resync_drop[l] = 1'b0;
      cover_lock_q[l] = lock[l];
    end
  end

  initial begin
    cover_since_resync = 2 * FRAME_WORDS;
    for (int l = 0; l < NUM_LANES; l++) begin
      cover_lock_q[l]      = 1'b0;
      cover_stale_q[l]     = 1'b0;
      cover_resync_drop[l] = 1'b0;
      cover_bad_run[l]     = 0;
    end
  end

  cp_rx_lost_locked: cover property (@(posedge clk) cover_class[CLASS_LOST]);
  cp_rx_slipped_locked: cover property (@(posedge clk) cover_class[CLASS_SLIPPED]);
  cp_rx_stale_locked: cover property (@(posedge clk) cover_class[CLASS_STALE]);
  cp_rx_repeated_locked: cover property (@(posedge clk) cover_class[CLASS_REPEATED]);
  cp_rx_corrupted_locked: cover property (@(posedge clk) cover_class[CLASS_CORRUPTED]);
  cp_rx_lost_slipped: cover property (@(posedge clk) |cover_lost_slipped);
  cp_rx_stale_then_repeated: cover property (@(posedge clk) cover_stale_repeated);
  cp_rx_repeated_crc_match: cover property (@(posedge clk) |cover_repeated_match);

  cp_lock_skew_0: cover property (@(posedge clk) cover_lock_at[0]);
  cp_lock_skew_1: cover property (@(posedge clk) cover_lock_at[1]);
  cp_lock_skew_2: cover property (@(posedge clk) cover_lock_at[2]);
  cp_lock_skew_3: cover property (@(posedge clk) cover_lock_at[3]);
  cp_lock_skew_4: cover property (@(posedge clk) cover_lock_at[4]);
  cp_lock_skew_5: cover property (@(posedge clk) cover_lock_at[5]);
  cp_lock_skew_6: cover property (@(posedge clk) cover_lock_at[6]);
  cp_lock_skew_7: cover property (@(posedge clk) cover_lock_at[7]);
  cp_lock_skew_8: cover property (@(posedge clk) cover_lock_at[8]);
  cp_lock_loss_phase: cover property (@(posedge clk) cover_loss_phase);
  cp_lock_loss_bad_frames: cover property (@(posedge clk) cover_loss_bad);
  cp_lock_relock_resync: cover property (@(posedge clk) cover_relock);

endmodule
