// Lockstep release properties of the aligner for one lane and one word index.
module mzg_aligner_sva
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter int unsigned LANE = 0,
    parameter int unsigned SERIAL_W = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input mzg_timing_t           timing_i,
    input logic                  word_write_i,
    input logic [WORD_IDX_W-1:0] word_index_i,
    input logic [    LANE_W-1:0] word_data_i,
    input logic                  verdict_valid_i,
    input logic                  frame_good_i,
    input logic                  frame_locked_i,
    input mzg_release_t          release_i,
    input logic [WORD_IDX_W-1:0] watch_word_i,     // held constant, below 8
    output logic                 word8_due_o,      // word 8 of a crossing leaves now
    output logic                 word8_locked_o,   // this lane was locked for that crossing
    output logic                 word8_good_o      // and its frame was good
);

  // Word j of crossing N leaves in cycle P(N) + A + j + R. History entry k holds the timing of
  // k + 1 cycles back, and a re-timing kills every entry older than its flush.
  localparam int unsigned R = release_offset(CFG);
  localparam int unsigned HIST = MAX_SKEW + R;
  localparam int unsigned VERDICT_BACK = FRAME_WORDS - 2 + CFG.rx_stages;
  localparam int unsigned WRITE_BACK = CFG.rx_stages - 2;
  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(FRAME_WORDS - 1);

  typedef struct packed {
    logic                  live;
    logic                  start;
    logic [PHASE_W-1:0]    phase;
    logic [TAG_W-1:0]      crossing;
    logic [SERIAL_W-1:0]   serial;
  } stamp_t;

  // CROSSING SERIALS AND HISTORY
  logic [SERIAL_W-1:0] serial_q;
  logic [SERIAL_W-1:0] serial_now;
  stamp_t              stamp_now;
  stamp_t              hist_q [HIST];

  assign serial_now = serial_q + SERIAL_W'(timing_i.crossing_start);

  always_comb begin
    stamp_now.live     = timing_i.running;
    stamp_now.start    = timing_i.crossing_start;
    stamp_now.phase    = timing_i.phase;
    stamp_now.crossing = timing_i.crossing;
    stamp_now.serial   = serial_now;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serial_q <= '0;
      for (int k = 0; k < HIST; k++) begin
        hist_q[k] <= '0;
      end
    end else begin
      serial_q  <= serial_now;
      hist_q[0] <= stamp_now;
      for (int k = 1; k < HIST; k++) begin
        hist_q[k]      <= hist_q[k-1];
        hist_q[k].live <= hist_q[k-1].live && !timing_i.flush;
      end
    end
  end

  // EXPECTED RELEASE
  // The depth is taken from the cycle before, when the release register was loaded.
  logic [WORD_IDX_W-1:0] depth;
  logic [WORD_IDX_W-1:0] depth_q;
  stamp_t                expected;

  assign depth = (timing_i.align_depth > WORD_IDX_W'(MAX_SKEW)) ? WORD_IDX_W'(MAX_SKEW) :
      timing_i.align_depth;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth_q <= '0;
    end else begin
      depth_q <= depth;
    end
  end

  always_comb begin
    expected = '0;
    for (int k = 0; k < HIST; k++) begin
      if (32'(depth_q) + R - 1 == k) begin
        expected = hist_q[k];
      end
    end
  end

  // OWNER OF THE WATCHED BUFFER WORD
  // The receiver writes word j one cycle per extra receiver stage after the link word, so the
  // frame started j + rx_stages - 1 cycles before the write.
  stamp_t              write_stamp;
  logic                watched_write;
  stamp_t              owner_q;
  logic [LANE_W-1:0]   owner_data_q;
  logic                owner_released_q;
  stamp_t              seen_q;
  logic [LANE_W-1:0]   seen_data_q;
  logic                seen_released_q;

  assign watched_write = word_write_i && (word_index_i == watch_word_i);

  always_comb begin
    write_stamp = '0;
    for (int k = 0; k < HIST; k++) begin
      if (32'(watch_word_i) + WRITE_BACK == k) begin
        write_stamp = hist_q[k];
      end
    end
  end

  // RELEASE EVENTS
  logic release_valid;
  logic watched_release;
  logic last_release;
  logic owner_match;
  logic owner_intact;

  assign release_valid = release_i.valid;
  assign watched_release = release_valid && (release_i.word == watch_word_i);
  assign last_release = release_valid && (release_i.word == LAST_WORD);
  assign owner_match = seen_q.live && (seen_q.serial == expected.serial) &&
      (seen_q.crossing == expected.crossing);
  assign owner_intact = (owner_q == seen_q) && (owner_data_q == seen_data_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q          <= '0;
      owner_data_q     <= '0;
      owner_released_q <= 1'b0;
      seen_q           <= '0;
      seen_data_q      <= '0;
      seen_released_q  <= 1'b0;
    end else begin
      seen_q          <= owner_q;
      seen_data_q     <= owner_data_q;
      seen_released_q <= owner_released_q;
      if (watched_write) begin
        owner_q          <= write_stamp;
        owner_data_q     <= word_data_i;
        owner_released_q <= 1'b0;
      end else if (watched_release && owner_match && owner_intact) begin
        owner_released_q <= 1'b1;
      end
      if (timing_i.flush) begin
        owner_q.live <= 1'b0;
      end
    end
  end

  // WATCHED WORD OF THE CROSSING NOW LEAVING
  stamp_t word_stamp_q;
  logic   word_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_stamp_q <= '0;
      word_hit_q   <= 1'b0;
    end else if (watched_release) begin
      word_stamp_q <= expected;
      word_hit_q   <= owner_match;
    end
  end

  // VERDICT OF THE LANE
  stamp_t verdict_q;
  logic   verdict_good_q;
  logic   verdict_locked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q        <= '0;
      verdict_good_q   <= 1'b0;
      verdict_locked_q <= 1'b0;
    end else begin
      if (verdict_valid_i) begin
        verdict_q        <= hist_q[VERDICT_BACK];
        verdict_good_q   <= frame_good_i && frame_locked_i;
        verdict_locked_q <= frame_locked_i;
      end
      if (timing_i.flush) begin
        verdict_q.live <= 1'b0;
      end
    end
  end

  logic verdict_match;
  logic expected_good;
  logic word_match;

  assign verdict_match = verdict_q.live && (verdict_q.serial == expected.serial) &&
      (verdict_q.crossing == expected.crossing);
  assign expected_good = verdict_match && verdict_good_q;
  assign word_match = word_hit_q && (word_stamp_q.serial == expected.serial) &&
      (word_stamp_q.crossing == expected.crossing);
  assign word8_due_o = last_release;
  assign word8_locked_o = verdict_match && verdict_locked_q;
  assign word8_good_o = expected_good;

  // PROPERTIES
  logic slot_ok;
  logic data_ok;
  logic once_ok;
  logic verdict_ok;
  logic words_ok;

  assign slot_ok = (release_valid == expected.live) &&
      (!release_valid || ((release_i.word == expected.phase) &&
                          (release_i.tag == expected.crossing)));
  assign data_ok = !(watched_release && owner_match) || (release_i.data[LANE] == seen_data_q);
  assign once_ok = !(watched_release && owner_match) || !seen_released_q;
  assign verdict_ok = !last_release || (release_i.lane_good[LANE] == expected_good);
  assign words_ok = !(last_release && release_i.lane_good[LANE]) || word_match;

  // ASSERTIONS
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (slot_ok);
      assert (data_ok);
      assert (once_ok);
      assert (verdict_ok);
      assert (words_ok);
    end
  end
`else
  int unsigned failures = 0;
  int unsigned releases = 0;
  int unsigned words_released = 0;
  int unsigned good_frames = 0;

  a_slot :
  assert property (@(posedge clk) disable iff (!rst_n) slot_ok)
  else begin
    failures++;
    $error("a_slot: lane %0d word %0d", LANE, watch_word_i);
  end

  a_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      watched_release && owner_match |-> release_i.data[LANE] == seen_data_q)
  else begin
    failures++;
    $error("a_data: lane %0d word %0d crossing %0d", LANE, watch_word_i, release_i.tag);
  end

  a_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      watched_release && owner_match |-> !seen_released_q)
  else begin
    failures++;
    $error("a_once: lane %0d word %0d crossing %0d", LANE, watch_word_i, release_i.tag);
  end

  a_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_release |-> release_i.lane_good[LANE] == expected_good)
  else begin
    failures++;
    $error("a_verdict: lane %0d crossing %0d", LANE, release_i.tag);
  end

  a_good_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_release && release_i.lane_good[LANE] |-> word_match)
  else begin
    failures++;
    $error("a_good_words: lane %0d word %0d crossing %0d", LANE, watch_word_i, release_i.tag);
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      releases <= releases + 32'(release_valid);
      words_released <= words_released + 32'(watched_release && owner_match);
      good_frames <= good_frames + 32'(last_release && expected_good);
    end
  end
`endif

endmodule
