// Proof wrapper of the monitoring block with a short orbit and lane data tied to zero.
module fv_monitor
  import mzg_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        restart,
    input logic          [     TAG_W-1:0]              new_orbit_len,
    input logic          [WORD_IDX_W-1:0]              new_align_depth,
    input logic                                        test_enable,
    input logic          [ NUM_LANES-1:0]              link_valid,
    input logic          [ NUM_LANES-1:0]              link_sof,
    input logic          [ NUM_LANES-1:0][PHASE_W-1:0] lane_skew,
    input logic          [ OUT_LANES-1:0]              out_valid,
    input logic          [ OUT_LANES-1:0]              out_sof,
    input mzg_rbus_req_t                               rbus_req
);

  localparam mzg_cfg_t CFG = MZG_CFG_DEFAULT;
  localparam int unsigned ADDR_W = $clog2(MON_DEPTH);
  localparam int unsigned SCHED_DEPTH = MAX_SKEW + CFG.rx_stages - 2;
  localparam int unsigned ORBIT_MAX = 3;
  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(FRAME_WORDS - 1);
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(MON_DEPTH - 1);

  // LOCAL TIMING
  // A copy of the control block's timing rules. A restart may come in any cycle and loads a
  // new ORBIT_LEN of one to three crossings and any ALIGN_DEPTH the register takes (0 to 8).
  // It flushes when timing was already running.
  logic                         running_q;
  logic                         flush_q;
  logic        [   PHASE_W-1:0] phase_q;
  logic        [     TAG_W-1:0] crossing_q;
  logic        [     TAG_W-1:0] orbit_len_q;
  logic        [WORD_IDX_W-1:0] align_depth_q;
  mzg_timing_t                  timing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q     <= 1'b0;
      flush_q       <= 1'b0;
      phase_q       <= '0;
      crossing_q    <= '0;
      orbit_len_q   <= TAG_W'(ORBIT_MAX);
      align_depth_q <= WORD_IDX_W'(MAX_SKEW);
    end else begin
      flush_q <= restart && running_q;
      if (restart) begin
        running_q     <= 1'b1;
        phase_q       <= '0;
        crossing_q    <= '0;
        orbit_len_q   <= new_orbit_len;
        align_depth_q <= new_align_depth;
      end else if (running_q) begin
        if (phase_q != PHASE_LAST) begin
          phase_q <= phase_q + 1'b1;
        end else begin
          phase_q    <= '0;
          crossing_q <= (crossing_q == orbit_len_q - 1'b1) ? '0 : crossing_q + 1'b1;
        end
      end
    end
  end

  always_comb begin
    timing                = '0;
    timing.running        = running_q;
    timing.flush          = flush_q;
    timing.phase          = phase_q;
    timing.crossing       = crossing_q;
    timing.crossing_start = running_q && (phase_q == '0);
    timing.orbit_len      = orbit_len_q;
    timing.align_depth    = align_depth_q;
  end

  // BLOCK
  mzg_play_t                                 play;
  mzg_rbus_rsp_t                             rbus_rsp;
  logic                                      capture_done;
  logic                                      playback_done;
  logic                                      test_enable_ignored;
  logic          [NUM_LANES-1:0][LANE_W-1:0] link_data;
  logic          [OUT_LANES-1:0][LANE_W-1:0] out_data;

  // Lane data only passes through the slots, so it is tied off to keep the proof small
  assign link_data = '0;
  assign out_data  = '0;

  mzg_monitor #(
      .CFG(CFG)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .timing_i             (timing),
      .test_enable_i        (test_enable),
      .link_valid_i         (link_valid),
      .link_sof_i           (link_sof),
      .link_data_i          (link_data),
      .lane_skew_i          (lane_skew),
      .out_valid_i          (out_valid),
      .out_sof_i            (out_sof),
      .out_data_i           (out_data),
      .play_o               (play),
      .rbus_req_i           (rbus_req),
      .rbus_rsp_o           (rbus_rsp),
      .capture_done_o       (capture_done),
      .playback_done_o      (playback_done),
      .test_enable_ignored_o(test_enable_ignored)
  );

  logic unused_outputs;
  assign unused_outputs = ^{play, capture_done, playback_done, test_enable_ignored};

  // RESET
  // Reset starts low and may return at any later cycle.
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  // ENVIRONMENT
  // The register file holds a request until its ready pulse, and the control block sends a
  // test enable only while timing runs.
  logic          hold_q;
  mzg_rbus_req_t rbus_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q     <= 1'b0;
      rbus_req_q <= '0;
    end else begin
      hold_q     <= rbus_req.valid && !rbus_rsp.ready;
      rbus_req_q <= rbus_req;
    end
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
    if (!rst_n) begin
      assume (!rbus_req.valid);
    end
    if (hold_q) begin
      assume (rbus_req == rbus_req_q);
    end
    assume (!test_enable || running_q);
    assume ((new_orbit_len != '0) && (new_orbit_len <= TAG_W'(ORBIT_MAX)));
    assume (new_align_depth <= WORD_IDX_W'(MAX_SKEW));
  end

  // INDUCTION HELPERS
  // Slot states, and the read stream as a delayed copy of the phase. The state and step codes
  // follow the order of the slot's enumerations.
  localparam logic [1:0] SLOT_ARMED = 2'd1;
  localparam logic [1:0] SLOT_PLAYING = 2'd3;
  localparam logic [2:0] STEP_PENDING = 3'd3;
  localparam logic [2:0] STEP_READ = 3'd4;

  function automatic logic [PHASE_W-1:0] next_word(logic [PHASE_W-1:0] word);
    return (word == PHASE_LAST) ? '0 : word + 1'b1;
  endfunction

  logic [MON_IN_SLOTS-1:0] armed_play;
  logic [MON_IN_SLOTS-1:0] pending;
  logic [MON_IN_SLOTS-1:0] reading;
  logic [MON_IN_SLOTS-1:0] streaming;

  for (genvar s = 0; s < MON_SLOTS; s++) begin : g_armed
    always_ff @(posedge clk) begin
      if (rst_n && (dut.g_slot[s].u_slot.state_q == SLOT_ARMED)) begin
        assert (dut.g_slot[s].u_slot.count_q == '0);
      end
    end
  end

  for (genvar s = 0; s < MON_IN_SLOTS; s++) begin : g_slot_state
    logic [1:0] state;
    logic [2:0] step;

    assign state = dut.g_slot[s].u_slot.state_q;
    assign step = dut.g_slot[s].u_slot.step_q;
    assign armed_play[s] = (state == SLOT_ARMED) && dut.mode_q[s];
    assign pending[s] = (state == SLOT_PLAYING) && (step == STEP_PENDING);
    assign reading[s] = (state == SLOT_PLAYING) && (step != STEP_PENDING);
    assign streaming[s] = (state == SLOT_PLAYING) && (step == STEP_READ);
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (phase_q <= PHASE_LAST);
      assert ((orbit_len_q != '0) && (orbit_len_q <= TAG_W'(ORBIT_MAX)));
      assert (crossing_q < orbit_len_q);
      assert (!flush_q || (running_q && (phase_q == '0)));
      assert (align_depth_q <= WORD_IDX_W'(MAX_SKEW));

      for (int unsigned k = 0; k < SCHED_DEPTH; k++) begin
        if (dut.sched_q[k].valid) begin
          assert (running_q);
          assert (dut.sched_q[k].word <= PHASE_LAST);
        end
        if (dut.sched_q[k].start) begin
          assert (dut.sched_q[k].valid && (dut.sched_q[k].word == '0));
        end
      end
      for (int unsigned k = 1; k < SCHED_DEPTH; k++) begin
        if (dut.sched_q[k].valid) begin
          assert (dut.sched_q[k-1].valid);
          assert (dut.sched_q[k-1].word == next_word(dut.sched_q[k].word));
        end
      end
      if (dut.sched_q[0].valid && !flush_q) begin
        assert (phase_q == next_word(dut.sched_q[0].word));
      end

      // One playback session at a time, and its reads follow the stream
      assert (!((armed_play != '0) && ((pending != '0) || (reading != '0))));
      assert (!((pending != '0) && (reading != '0)));
      if ((streaming != '0) && !flush_q) begin
        assert (dut.sched.valid);
        assert (dut.play_addr_q <= LAST_ADDR);
        assert (PHASE_W'(dut.play_addr_q % FRAME_WORDS) == dut.sched.word);
      end
    end
  end

  // REACHABILITY
  localparam logic [1:0] SLOT_CAPTURING = 2'd2;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (dut.g_slot[0].u_slot.capture_use);
      cover (dut.g_slot[1].u_slot.play_use && dut.g_slot[1].u_slot.begin_read);
      cover (dut.g_slot[1].u_slot.play_use && (dut.g_slot[1].u_slot.step_q == STEP_READ));
      cover (dut.g_slot[2].u_slot.play_use && (dut.g_slot[2].u_slot.state_q != SLOT_PLAYING));
      cover (dut.g_slot[3].u_slot.host_use && dut.g_slot[3].u_slot.host_write_i);
      cover (dut.g_slot[9].u_slot.host_use && !dut.g_slot[9].u_slot.host_write_i);
      cover ((dut.bus_state_q == 1'b1) && !dut.window_idle);
      cover ((dut.g_slot[4].u_slot.state_q == SLOT_CAPTURING) &&
             (dut.g_slot[5].u_slot.state_q == SLOT_PLAYING));
    end
  end

endmodule
