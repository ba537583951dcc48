// Proof wrapper of the aligner with two locked lanes and the others masked and silent.
module fv_aligner
  import mzg_pkg::*;
#(
    localparam int unsigned WATCHED = 2,
    localparam int unsigned ORBIT_MAX = 3
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  start,                  // first orbit marker
    input logic                  retime,                 // marker that re-times
    input logic [WORD_IDX_W-1:0] next_depth,             // ALIGN_DEPTH taken at (re-)timing
    input logic [     TAG_W-1:0] orbit_len,
    input logic [   PHASE_W-1:0] skew        [WATCHED],
    input logic [    LANE_W-1:0] data        [WATCHED],
    input logic                  good        [WATCHED],
    input logic [WORD_IDX_W-1:0] watch_word  [WATCHED]
);

  localparam mzg_cfg_t CFG = MZG_CFG_DEFAULT;
  localparam int unsigned LANES[WATCHED] = '{0, NUM_LANES - 1};
  localparam int unsigned HIST = MAX_SKEW + CFG.rx_stages;
  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(FRAME_WORDS - 1);
  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(FRAME_WORDS - 1);

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init_q);
  end

  // TIMING
  mzg_timing_t timing;

  fv_timing u_timing (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .retime    (retime),
      .next_depth(next_depth),
      .next_orbit(orbit_len),
      .timing_o  (timing)
  );

  logic [WORD_IDX_W-1:0] depth;

  assign depth = (timing.align_depth > WORD_IDX_W'(MAX_SKEW)) ? WORD_IDX_W'(MAX_SKEW) :
      timing.align_depth;

  // LOCKED LANES
  // Each watched lane writes word j of its frame rx_stages - 1 cycles after link word j, and
  // gives its verdict rx_stages cycles after word 8. Frames of the timing before a flush are
  // dropped, as the receiver drops them. Entry k of the history holds the timing of k + 1 cycles back.
  typedef struct packed {
    logic               live;
    logic [PHASE_W-1:0] phase;
  } step_t;

  step_t hist_q[HIST];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < HIST; k++) begin
        hist_q[k] <= '0;
      end
    end else begin
      hist_q[0].live  <= timing.running;
      hist_q[0].phase <= timing.phase;
      for (int k = 1; k < HIST; k++) begin
        hist_q[k].live  <= hist_q[k-1].live && !timing.flush;
        hist_q[k].phase <= hist_q[k-1].phase;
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
      step_t word_step;
      step_t last_step;
      word_step = '0;
      last_step = '0;
      for (int k = 0; k < HIST; k++) begin
        if (32'(skew[w]) + CFG.rx_stages - 2 == k) begin
          word_step = hist_q[k];
        end
        if (32'(skew[w]) + CFG.rx_stages - 1 == k) begin
          last_step = hist_q[k];
        end
      end
      lane_mask[LANES[w]] = 1'b0;
      word_write[LANES[w]] = word_step.live && (word_step.phase != PHASE_LAST) &&
          !timing.flush;
      word_index[LANES[w]] = word_step.phase;
      word_data[LANES[w]] = data[w];
      verdict[LANES[w]].valid = last_step.live && (last_step.phase == PHASE_LAST) &&
          !timing.flush;
      verdict[LANES[w]].good = good[w];
      frame_good[LANES[w]] = good[w];
      frame_locked[LANES[w]] = 1'b1;
    end
  end

  // DESIGN
  mzg_release_t release_out;
  logic         mask_out     [NUM_LANES];
  logic         lock_lost_out;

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
  logic word8_due   [WATCHED];
  logic word8_locked[WATCHED];
  logic word8_good  [WATCHED];

  for (genvar w = 0; w < WATCHED; w++) begin : g_check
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
        .watch_word_i   (watch_word[w]),
        .word8_due_o    (word8_due[w]),
        .word8_locked_o (word8_locked[w]),
        .word8_good_o   (word8_good[w])
    );
  end

  // ENVIRONMENT
  logic [     TAG_W-1:0] orbit_len_q;
  logic [   PHASE_W-1:0] skew_q     [WATCHED];
  logic [WORD_IDX_W-1:0] watch_q    [WATCHED];

  always_ff @(posedge clk) begin
    orbit_len_q <= orbit_len;
    for (int w = 0; w < WATCHED; w++) begin
      skew_q[w]  <= skew[w];
      watch_q[w] <= watch_word[w];
    end
  end

  always_comb begin
    // A small orbit, so that tags come round often
    assume (orbit_len != '0);
    assume (32'(orbit_len) <= ORBIT_MAX);
    if (!init_q) begin
      assume (orbit_len == orbit_len_q);
    end
    for (int w = 0; w < WATCHED; w++) begin
      assume (watch_word[w] < LAST_WORD);
      if (!init_q) begin
        assume (watch_word[w] == watch_q[w]);
      end
      // A lane locks only at a skew within the depth in force, and keeps its skew until the
      // timing restarts and it locks again
      assume (skew[w] <= depth);
      if (!init_q && timing.running && !timing.flush) begin
        assume (skew[w] == skew_q[w]);
      end
    end
  end

  // CROSSING FLAGS OF WORD 8
  // The masked lanes count for neither flag, so both come from the two locked lanes.
  logic flags_ok;

  assign flags_ok = !word8_due[0] ||
      ((release_out.unlocked == !(word8_locked[0] && word8_locked[1])) &&
       (release_out.bad_frame == ((word8_locked[0] && !word8_good[0]) ||
                                  (word8_locked[1] && !word8_good[1]))));

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (flags_ok);
    end
  end

  // INVARIANTS
  // These are checked to the bound like the properties. They were written for a k-induction
  // that does not close yet, and are kept for it.
  // The masked lanes never give a verdict, so none is ever held for them.
  logic [NUM_LANES-1:0] silent;

  always_comb begin
    silent = '1;
    for (int w = 0; w < WATCHED; w++) begin
      silent[LANES[w]] = 1'b0;
    end
  end

  // The release schedule and the lane model hold the checkers' history, the buffer word a
  // checker watches holds its owner's data, and a held verdict is the one the checker recorded
  // last.
  localparam int unsigned SCHED_DEPTH = MAX_SKEW + CFG.rx_stages;

  for (genvar w = 0; w < WATCHED; w++) begin : g_helper
    always_ff @(posedge clk) begin
      if (rst_n) begin
        assert (g_check[w].u_sva.hist_q[0].serial == g_check[w].u_sva.serial_q);
        for (int k = 0; k < SCHED_DEPTH + 1; k++) begin
          assert (!g_check[w].u_sva.hist_q[k].start || (g_check[w].u_sva.hist_q[k].phase == '0));
          assert (!g_check[w].u_sva.hist_q[k].live ||
                  (g_check[w].u_sva.hist_q[k].start == (g_check[w].u_sva.hist_q[k].phase == '0)));
        end
        for (int k = 1; k < SCHED_DEPTH + 1; k++) begin
          assert (g_check[w].u_sva.hist_q[k-1].serial ==
                  g_check[w].u_sva.hist_q[k].serial + 4'(g_check[w].u_sva.hist_q[k-1].start));
        end
        assert (!g_check[w].u_sva.owner_q.live ||
                (dut.buffer_q[LANES[w]][watch_word[w][2:0]] == g_check[w].u_sva.owner_data_q));
        assert (!dut.held_q[LANES[w]] ||
                ((dut.held_good_q[LANES[w]] == g_check[w].u_sva.verdict_good_q) &&
                 dut.held_locked_q[LANES[w]]));
        for (int k = 0; k < HIST; k++) begin
          assert (hist_q[k].live == g_check[w].u_sva.hist_q[k].live);
          assert (hist_q[k].phase == g_check[w].u_sva.hist_q[k].phase);
        end
        for (int k = 0; k < SCHED_DEPTH; k++) begin
          assert (dut.sched_q[k].valid == g_check[w].u_sva.hist_q[k].live);
          if (dut.sched_q[k].valid) begin
            assert (dut.sched_q[k].word == g_check[w].u_sva.hist_q[k].phase);
            assert (dut.sched_q[k].crossing == g_check[w].u_sva.hist_q[k].crossing);
          end
        end
      end
    end
  end

  // A live history entry past phase 0 follows a live entry of the phase before
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (timing.running && (timing.phase != '0)) begin
        assert (hist_q[0].live && (hist_q[0].phase == timing.phase - 1'b1));
      end
      for (int k = 0; k < HIST; k++) begin
        assert (!hist_q[k].live || (hist_q[k].phase <= PHASE_LAST));
      end
      for (int k = 1; k < HIST; k++) begin
        if (hist_q[k-1].live && (hist_q[k-1].phase != '0)) begin
          assert (hist_q[k].live && (hist_q[k].phase == hist_q[k-1].phase - 1'b1));
        end
      end
    end
  end

  // Lane masks never change, so every mask the aligner keeps is the reset value until enough
  // crossings have started, and the one it is given after
  localparam int unsigned MASK_DEPTH = (MAX_SKEW + FRAME_WORDS - 2 + CFG.rx_stages) / FRAME_WORDS + 1;

  // A word 8 taken k + 1 cycles back lies at least 9 + k cycles after the first phase 0, and
  // the count only takes starts before this cycle.
  function automatic int unsigned starts_before(int unsigned k);
    int unsigned starts;
    starts = (FRAME_WORDS - 1 + k) / FRAME_WORDS + 1;
    return (starts < MASK_DEPTH) ? starts : MASK_DEPTH;
  endfunction

  logic [1:0] starts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starts_q <= '0;
    end else if (timing.crossing_start && (32'(starts_q) < MASK_DEPTH)) begin
      starts_q <= starts_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (32'(starts_q) <= MASK_DEPTH);
      for (int k = 0; k < HIST; k++) begin
        assert (!hist_q[k].live || (starts_q != '0));
        if (hist_q[k].live && (hist_q[k].phase == PHASE_LAST)) begin
          assert (32'(starts_q) >= starts_before(k));
        end
      end
      for (int k = 0; k < MASK_DEPTH; k++) begin
        assert (dut.mask_q[k] == ((32'(starts_q) > k) ? silent : '0));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert ((dut.held_q & silent) == '0);
      assert (timing.phase <= PHASE_LAST);
      assert (timing.crossing < orbit_len);
      assert (!timing.flush || (timing.running && (timing.phase == '0)));
    end
  end

  // REACHABILITY
  logic retimed_q;

  always_ff @(posedge clk) begin
    if (init_q) begin
      retimed_q <= 1'b0;
    end else if (timing.flush) begin
      retimed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (word8_due[0] && word8_good[0] && word8_good[1] && (skew[0] != skew[1]));
      cover (word8_due[0] && word8_good[0] && (depth == WORD_IDX_W'(MAX_SKEW)) && (skew[0] == '0));
      cover (word8_due[0] && word8_locked[1] && !word8_good[1] && release_out.bad_frame);
      cover (g_check[0].u_sva.watched_release && g_check[0].u_sva.owner_match &&
             (release_out.tag != '0));
      cover (word8_due[0] && word8_good[0] && word8_good[1] && retimed_q);
    end
  end

`ifdef REACH_STEP
  // BOUND
  // A bounded check passes without checking anything past the step where its assumptions stop
  // being met. The reach task keeps this assertion alone and must see it fail at its last step.
  logic [4:0] steps_q = '0;

  always_ff @(posedge clk) begin
    if (steps_q != '1) begin
      steps_q <= steps_q + 1'b1;
    end
  end

  always_comb begin
    bound_reached : assert (steps_q != 5'(`REACH_STEP));
  end
`endif

endmodule
