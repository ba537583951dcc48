// Spy and playback slots of the monitoring block with their register window.
module mzg_monitor
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter type req_t = mzg_rbus_req_t,
    parameter type rsp_t = mzg_rbus_rsp_t,
    parameter type play_t = mzg_play_t
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  mzg_timing_t                              timing_i,
    input  logic                                     test_enable_i,
    input  logic        [NUM_LANES-1:0]              link_valid_i,
    input  logic        [NUM_LANES-1:0]              link_sof_i,
    input  logic        [NUM_LANES-1:0][ LANE_W-1:0] link_data_i,
    input  logic        [NUM_LANES-1:0][PHASE_W-1:0] lane_skew_i,
    input  logic        [OUT_LANES-1:0]              out_valid_i,
    input  logic        [OUT_LANES-1:0]              out_sof_i,
    input  logic        [OUT_LANES-1:0][ LANE_W-1:0] out_data_i,
    output play_t                                    play_o,
    input  req_t                                     rbus_req_i,
    output rsp_t                                     rbus_rsp_o,
    output logic                                     capture_done_o,
    output logic                                     playback_done_o,
    output logic                                     test_enable_ignored_o
);

  localparam int unsigned ADDR_W = $clog2(MON_DEPTH);
  localparam int unsigned COUNT_W = $clog2(MON_DEPTH + 1);
  localparam int unsigned STATE_W = 2;
  localparam int unsigned LANE_SEL_W = $clog2(NUM_LANES);
  localparam int unsigned SLOT_SEL_W = 4;
  localparam int unsigned BUS_ADDR_W = $bits(rbus_req_i.addr);
  localparam int unsigned BUS_DATA_W = $bits(rbus_req_i.wdata);
  localparam int unsigned SLOT_SET_LSB = 16;
  localparam int unsigned COUNT_LSB = 16;
  localparam int unsigned DONE_BIT = 2;

  // The slot memory is read two cycles before the aligner's read slot: one cycle for the
  // memory and one for the play_o register.
  localparam int unsigned PLAY_LEAD = 2;
  localparam int unsigned SCHED_DEPTH = MAX_SKEW + CFG.rx_stages - PLAY_LEAD;

  localparam logic [BUS_ADDR_W-1:0] REG_MODE = BUS_ADDR_W'('h000);
  localparam logic [BUS_ADDR_W-1:0] REG_ARM = BUS_ADDR_W'('h001);
  localparam logic [BUS_ADDR_W-1:0] REG_STOP = BUS_ADDR_W'('h002);
  localparam logic [BUS_ADDR_W-1:0] REG_WINDOW = BUS_ADDR_W'('h003);
  localparam logic [BUS_ADDR_W-1:0] REG_LANE = BUS_ADDR_W'('h008);
  localparam logic [BUS_ADDR_W-1:0] REG_STATUS = BUS_ADDR_W'('h010);
  localparam logic [BUS_ADDR_W-1:0] SLOT_BASE = BUS_ADDR_W'('h1000);
  localparam logic [BUS_ADDR_W-1:0] SLOT_END = SLOT_BASE + BUS_ADDR_W'(2 * MON_DEPTH);

  if (CFG.rx_stages < PLAY_LEAD) begin : g_lead_check
    $error("mzg_monitor: the slot read needs %0d cycles before the aligner's read slot", PLAY_LEAD);
  end

  // A start is read from the stream at most one crossing after it enters, and the next start
  // comes a crossing later at the earliest, so only one start waits in the stream at a time.
  if (SCHED_DEPTH > FRAME_WORDS) begin : g_sched_check
    $error("mzg_monitor: the read stream is longer than a crossing");
  end

  if ((OUT_LANES != MON_OUT_SLOTS) || (MON_SLOTS > (1 << SLOT_SEL_W))) begin : g_slot_check
    $error("mzg_monitor: slot counts do not match the register map");
  end

  if (SLOT_END > BUS_ADDR_W'(1 << (BUS_ADDR_W - 1))) begin : g_window_check
    $error("mzg_monitor: the slot window does not fit the register bus");
  end

  typedef struct packed {
    logic                  valid;
    logic [WORD_IDX_W-1:0] word;
    logic                  start;
  } sched_t;

  typedef enum logic {
    BUS_IDLE  = 1'b0,
    BUS_MERGE = 1'b1   // second cycle of a slot window access
  } bus_state_e;

  // SLOT STATUS
  logic      [  STATE_W-1:0] slot_state  [MON_SLOTS];
  logic                      slot_done   [MON_SLOTS];
  logic      [  COUNT_W-1:0] slot_count  [MON_SLOTS];
  logic      [MON_SLOTS-1:0] slot_idle;
  logic      [MON_SLOTS-1:0] idle_now;
  logic      [MON_SLOTS-1:0] capture_end;
  logic      [MON_SLOTS-1:0] play_end;
  logic      [MON_SLOTS-1:0] begin_read;
  logic      [MON_SLOTS-1:0] play_read;
  logic      [MON_SLOTS-1:0] play_valid;
  logic      [MON_SLOTS-1:0] play_good;
  mzg_lane_t                 slot_rdata  [MON_SLOTS];

  for (genvar s = 0; s < MON_SLOTS; s++) begin : g_idle
    assign slot_idle[s] = slot_state[s] == STATE_W'(0);
  end

  // CONTROL REGISTERS
  logic [MON_IN_SLOTS-1:0]                 mode_q;
  logic [       TAG_W-1:0]                 arm_crossing_q;
  logic [   MON_SLOTS-1:0]                 arm_set_q;
  logic [  SLOT_SEL_W-1:0]                 window_q;
  logic [MON_IN_SLOTS-1:0][LANE_SEL_W-1:0] lane_q;

  // TEST ENABLE
  // A test enable arms every idle slot in playback mode, unless one is already armed or
  // playing, in which case it is ignored and flagged.
  logic [MON_IN_SLOTS-1:0]                 play_idle;
  logic [MON_IN_SLOTS-1:0]                 play_busy;
  logic [MON_IN_SLOTS-1:0]                 play_arm;
  logic                                    test_enable_accept;
  logic                                    test_enable_ignored;
  logic                                    play_start;

  for (genvar s = 0; s < MON_IN_SLOTS; s++) begin : g_play_mode
    assign play_idle[s] = mode_q[s] && slot_idle[s];
    assign play_busy[s] = mode_q[s] && !slot_idle[s];
  end

  assign test_enable_accept = test_enable_i && (play_busy == '0) && (play_idle != '0);
  assign test_enable_ignored = test_enable_i && (play_busy != '0);
  assign play_arm = test_enable_accept ? play_idle : '0;
  assign play_start = timing_i.crossing_start && (timing_i.crossing == '0) && !timing_i.flush;

  // A slot that a test enable arms in this cycle has left idle for the register window
  always_comb begin
    idle_now = slot_idle;
    idle_now[MON_IN_SLOTS-1:0] = slot_idle[MON_IN_SLOTS-1:0] & ~play_arm;
  end

  // READ STREAM
  // A copy of the timing delayed so that word j of crossing N comes two cycles before the
  // aligner reads it, at P(N)+A+j+rx_stages. A flush clears it like the aligner's schedule.
  logic   [WORD_IDX_W-1:0] depth;
  sched_t                  sched_in;
  sched_t                  sched_q  [SCHED_DEPTH];
  sched_t                  sched;

  assign depth = timing_i.align_depth;

  assign sched_in.valid = timing_i.running;
  assign sched_in.word = timing_i.phase;
  assign sched_in.start = play_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < SCHED_DEPTH; k++) begin
        sched_q[k] <= '0;
      end
    end else begin
      sched_q[0] <= sched_in;
      for (int unsigned k = 1; k < SCHED_DEPTH; k++) begin
        sched_q[k]       <= sched_q[k-1];
        sched_q[k].valid <= sched_q[k-1].valid && !timing_i.flush;
        sched_q[k].start <= sched_q[k-1].start && !timing_i.flush;
      end
    end
  end

  always_comb begin
    sched = sched_in;
    for (int unsigned k = 1; k <= SCHED_DEPTH; k++) begin
      if (32'(depth) + CFG.rx_stages - PLAY_LEAD == k) begin
        sched = sched_q[k-1];
      end
    end
  end

  // Every playing slot began with the same crossing, so they share one read address
  logic [ADDR_W-1:0] play_addr_q;
  logic [ADDR_W-1:0] play_addr;

  assign play_addr = (begin_read != '0) ? '0 : play_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      play_addr_q <= '0;
    end else if (play_read != '0) begin
      play_addr_q <= play_addr + 1'b1;
    end
  end

  // LANE SAMPLES
  // The 48-to-1 lane selects and the output lanes are registered before the slots.
  mzg_lane_t               sample_q [   MON_SLOTS];
  logic      [PHASE_W-1:0] skew_q   [   MON_SLOTS];
  mzg_lane_t               lane_pick[MON_IN_SLOTS];
  logic      [PHASE_W-1:0] skew_pick[MON_IN_SLOTS];

  always_comb begin
    for (int unsigned s = 0; s < MON_IN_SLOTS; s++) begin
      lane_pick[s] = '0;
      skew_pick[s] = '0;
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (lane_q[s] == LANE_SEL_W'(l)) begin
          lane_pick[s].valid = link_valid_i[l];
          lane_pick[s].sof   = link_sof_i[l];
          lane_pick[s].data  = link_data_i[l];
          skew_pick[s]       = lane_skew_i[l];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < MON_SLOTS; s++) begin
        sample_q[s] <= '0;
        skew_q[s]   <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < MON_IN_SLOTS; s++) begin
        sample_q[s] <= lane_pick[s];
        skew_q[s]   <= skew_pick[s];
      end
      for (int unsigned o = 0; o < MON_OUT_SLOTS; o++) begin
        sample_q[MON_IN_SLOTS+o].valid <= out_valid_i[o];
        sample_q[MON_IN_SLOTS+o].sof   <= out_sof_i[o];
        sample_q[MON_IN_SLOTS+o].data  <= out_data_i[o];
      end
    end
  end

  // REGISTER BUS
  bus_state_e                  bus_state_q;
  logic                        rsp_ready_q;
  logic                        rsp_err_q;
  logic       [BUS_DATA_W-1:0] rsp_rdata_q;
  logic                        accept;
  logic                        slot_hit;
  logic       [BUS_ADDR_W-1:0] slot_offset;
  logic       [    ADDR_W-1:0] host_addr;
  logic                        flags_half;
  logic                        window_idle;
  mzg_lane_t                   window_rdata;
  mzg_lane_t                   host_wdata;
  logic                        host_read;
  logic                        host_write;
  logic       [ MON_SLOTS-1:0] host_req;

  // The request stays valid in the cycle of its ready pulse, so that cycle is not a new access
  assign accept = rbus_req_i.valid && !rsp_ready_q && (bus_state_q == BUS_IDLE);
  assign slot_hit = (rbus_req_i.addr >= SLOT_BASE) && (rbus_req_i.addr < SLOT_END);
  assign slot_offset = rbus_req_i.addr - SLOT_BASE;
  assign host_addr = slot_offset[ADDR_W:1];
  assign flags_half = rbus_req_i.addr[0];

  // Bit 0 of the offset picks the half of the word
  logic unused_offset;
  assign unused_offset = ^{slot_offset[BUS_ADDR_W-1:ADDR_W+1], slot_offset[0]};

  always_comb begin
    window_idle  = 1'b0;
    window_rdata = '0;
    for (int unsigned s = 0; s < MON_SLOTS; s++) begin
      if (window_q == SLOT_SEL_W'(s)) begin
        window_idle  = idle_now[s];
        window_rdata = slot_rdata[s];
      end
    end
  end

  // A window write reads the word first and writes it back with one half replaced
  always_comb begin
    host_wdata = window_rdata;
    if (flags_half) begin
      host_wdata.valid = rbus_req_i.wdata[0];
      host_wdata.sof   = rbus_req_i.wdata[1];
    end else begin
      host_wdata.data = rbus_req_i.wdata;
    end
  end

  assign host_read  = accept && slot_hit && window_idle;
  assign host_write = (bus_state_q == BUS_MERGE) && rbus_req_i.write && window_idle;

  for (genvar s = 0; s < MON_SLOTS; s++) begin : g_host_req
    assign host_req[s] = (host_read || host_write) && (window_q == SLOT_SEL_W'(s));
  end

  // Register decode
  logic                    reg_err;
  logic [  BUS_DATA_W-1:0] reg_rdata;
  logic                    mode_write;
  logic                    arm_write;
  logic                    window_write;
  logic [MON_IN_SLOTS-1:0] lane_write;
  logic [   MON_SLOTS-1:0] stop_set;
  logic [   MON_SLOTS-1:0] arm_set;
  logic [       TAG_W-1:0] arm_crossing;
  logic [MON_IN_SLOTS-1:0] mode_value;
  logic [  SLOT_SEL_W-1:0] window_value;
  logic [  LANE_SEL_W-1:0] lane_value;
  logic [  BUS_ADDR_W-1:0] lane_offset;
  logic [  BUS_ADDR_W-1:0] status_offset;

  assign arm_crossing  = rbus_req_i.wdata[TAG_W-1:0];
  assign arm_set       = rbus_req_i.wdata[SLOT_SET_LSB+:MON_SLOTS];
  assign mode_value    = rbus_req_i.wdata[MON_IN_SLOTS-1:0];
  assign window_value  = rbus_req_i.wdata[SLOT_SEL_W-1:0];
  assign lane_value    = rbus_req_i.wdata[LANE_SEL_W-1:0];
  assign lane_offset   = rbus_req_i.addr - REG_LANE;
  assign status_offset = rbus_req_i.addr - REG_STATUS;

  always_comb begin
    reg_err      = 1'b1;
    reg_rdata    = '0;
    mode_write   = 1'b0;
    arm_write    = 1'b0;
    window_write = 1'b0;
    lane_write   = '0;
    stop_set     = '0;
    if (rbus_req_i.addr == REG_MODE) begin
      reg_err = rbus_req_i.write && (((mode_value ^ mode_q) & ~idle_now[MON_IN_SLOTS-1:0]) != '0);
      reg_rdata = BUS_DATA_W'(mode_q);
      mode_write = rbus_req_i.write && !reg_err;
    end else if (rbus_req_i.addr == REG_ARM) begin
      reg_err = rbus_req_i.write && ((arm_crossing >= timing_i.orbit_len) || (arm_set == '0) ||
          ((arm_set & ~idle_now) != '0) || ((arm_set[MON_IN_SLOTS-1:0] & mode_q) != '0));
      reg_rdata[TAG_W-1:0] = arm_crossing_q;
      reg_rdata[SLOT_SET_LSB+:MON_SLOTS] = arm_set_q;
      arm_write = rbus_req_i.write && !reg_err;
    end else if (rbus_req_i.addr == REG_STOP) begin
      reg_err = 1'b0;
      if (rbus_req_i.write) begin
        stop_set = rbus_req_i.wdata[MON_SLOTS-1:0];
      end
    end else if (rbus_req_i.addr == REG_WINDOW) begin
      reg_err      = rbus_req_i.write && (window_value >= SLOT_SEL_W'(MON_SLOTS));
      reg_rdata    = BUS_DATA_W'(window_q);
      window_write = rbus_req_i.write && !reg_err;
    end else if ((rbus_req_i.addr >= REG_LANE) &&
                 (rbus_req_i.addr < REG_LANE + BUS_ADDR_W'(MON_IN_SLOTS))) begin
      for (int unsigned s = 0; s < MON_IN_SLOTS; s++) begin
        if (lane_offset == BUS_ADDR_W'(s)) begin
          reg_err = rbus_req_i.write && ((lane_value >= LANE_SEL_W'(NUM_LANES)) || !idle_now[s]);
          reg_rdata = BUS_DATA_W'(lane_q[s]);
          lane_write[s] = rbus_req_i.write && !reg_err;
        end
      end
    end else if ((rbus_req_i.addr >= REG_STATUS) &&
                 (rbus_req_i.addr < REG_STATUS + BUS_ADDR_W'(MON_SLOTS))) begin
      for (int unsigned s = 0; s < MON_SLOTS; s++) begin
        if (status_offset == BUS_ADDR_W'(s)) begin
          reg_err = rbus_req_i.write;
          reg_rdata[STATE_W-1:0] = slot_state[s];
          reg_rdata[DONE_BIT] = slot_done[s];
          reg_rdata[COUNT_LSB+:COUNT_W] = slot_count[s];
        end
      end
    end
  end

  // Register effects land at the end of the accept cycle, one cycle before the ready pulse.
  // MON_STOP instead acts in the cycle of the ready pulse, so a stop whose write completes in
  // the cycle of a capture's last word ends it once with the full count.
  logic                 reg_access;
  logic [MON_SLOTS-1:0] slot_arm;
  logic [MON_SLOTS-1:0] slot_stop_q;

  assign reg_access = accept && !slot_hit;
  assign slot_arm   = (reg_access && arm_write) ? arm_set : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_stop_q <= '0;
    end else begin
      slot_stop_q <= reg_access ? stop_set : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q         <= '0;
      arm_crossing_q <= '0;
      arm_set_q      <= '0;
      window_q       <= '0;
      for (int unsigned s = 0; s < MON_IN_SLOTS; s++) begin
        lane_q[s] <= LANE_SEL_W'(s);
      end
    end else if (reg_access) begin
      if (mode_write) begin
        mode_q <= mode_value;
      end
      if (arm_write) begin
        arm_crossing_q <= arm_crossing;
        arm_set_q      <= arm_set;
      end
      if (window_write) begin
        window_q <= window_value;
      end
      for (int unsigned s = 0; s < MON_IN_SLOTS; s++) begin
        if (lane_write[s]) begin
          lane_q[s] <= lane_value;
        end
      end
    end
  end

  // Response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_state_q <= BUS_IDLE;
      rsp_ready_q <= 1'b0;
      rsp_err_q   <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      rsp_ready_q <= 1'b0;
      rsp_err_q   <= 1'b0;
      rsp_rdata_q <= '0;
      if (bus_state_q == BUS_MERGE) begin
        bus_state_q <= BUS_IDLE;
        rsp_ready_q <= 1'b1;
        rsp_err_q   <= !window_idle;
        if (window_idle && !rbus_req_i.write) begin
          rsp_rdata_q <= flags_half ? BUS_DATA_W'({window_rdata.sof, window_rdata.valid}) :
              window_rdata.data;
        end
      end else if (accept) begin
        if (host_read) begin
          bus_state_q <= BUS_MERGE;
        end else begin
          rsp_ready_q <= 1'b1;
          rsp_err_q   <= slot_hit || reg_err;
          rsp_rdata_q <= (slot_hit || rbus_req_i.write) ? '0 : reg_rdata;
        end
      end
    end
  end

  always_comb begin
    rbus_rsp_o       = '0;
    rbus_rsp_o.ready = rsp_ready_q;
    rbus_rsp_o.err   = rsp_err_q;
    rbus_rsp_o.rdata = rsp_rdata_q;
  end

  // SLOTS
  for (genvar s = 0; s < MON_SLOTS; s++) begin : g_slot
    localparam bit INPUT_SLOT = s < MON_IN_SLOTS;

    logic play_mode;
    logic slot_play_arm;

    if (INPUT_SLOT) begin : g_input
      assign play_mode     = mode_q[s];
      assign slot_play_arm = play_arm[s];
    end else begin : g_output
      assign play_mode     = 1'b0;
      assign slot_play_arm = 1'b0;
    end

    mzg_monitor_slot #(
        .CFG       (CFG),
        .INPUT_SLOT(INPUT_SLOT),
        .word_t    (mzg_lane_t)
    ) u_slot (
        .clk           (clk),
        .rst_n         (rst_n),
        .timing_i      (timing_i),
        .play_mode_i   (play_mode),
        .sample_i      (sample_q[s]),
        .skew_i        (skew_q[s]),
        .arm_i         (slot_arm[s]),
        .arm_crossing_i(arm_crossing),
        .stop_i        (slot_stop_q[s]),
        .play_arm_i    (slot_play_arm),
        .play_start_i  (play_start),
        .sched_valid_i (sched.valid),
        .sched_word_i  (sched.word),
        .sched_start_i (sched.start),
        .play_addr_i   (play_addr),
        .host_req_i    (host_req[s]),
        .host_write_i  (host_write),
        .host_addr_i   (host_addr),
        .host_wdata_i  (host_wdata),
        .rdata_o       (slot_rdata[s]),
        .begin_read_o  (begin_read[s]),
        .play_read_o   (play_read[s]),
        .play_valid_o  (play_valid[s]),
        .play_good_o   (play_good[s]),
        .state_o       (slot_state[s]),
        .done_o        (slot_done[s]),
        .count_o       (slot_count[s]),
        .capture_end_o (capture_end[s]),
        .play_end_o    (play_end[s])
    );
  end

  // PLAYED LANES
  // Each lane takes the lowest-numbered input slot that plays it.
  play_t play_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      play_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        play_q.active[l] <= 1'b0;
        play_q.good[l]   <= 1'b0;
        play_q.data[l]   <= '0;
        for (int s = MON_IN_SLOTS - 1; s >= 0; s--) begin
          if (play_valid[s] && (lane_q[s] == LANE_SEL_W'(l)) && !timing_i.flush) begin
            play_q.active[l] <= 1'b1;
            play_q.good[l]   <= play_good[s];
            play_q.data[l]   <= slot_rdata[s].data;
          end
        end
      end
    end
  end

  assign play_o = play_q;

  // EVENTS
  logic capture_done_q;
  logic playback_done_q;
  logic test_enable_ignored_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_done_q        <= 1'b0;
      playback_done_q       <= 1'b0;
      test_enable_ignored_q <= 1'b0;
    end else begin
      capture_done_q        <= capture_end != '0;
      playback_done_q       <= play_end != '0;
      test_enable_ignored_q <= test_enable_ignored;
    end
  end

  assign capture_done_o        = capture_done_q;
  assign playback_done_o       = playback_done_q;
  assign test_enable_ignored_o = test_enable_ignored_q;

  // ASSERTIONS
  a_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rbus_rsp_o.ready |=> !rbus_rsp_o.ready);

  a_ready_answers_request :
  assert property (@(posedge clk) disable iff (!rst_n) rbus_rsp_o.ready |-> rbus_req_i.valid);

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbus_req_i.valid && !rbus_rsp_o.ready |=> rbus_req_i.valid && $stable(
      rbus_req_i.addr
  ) && $stable(
      rbus_req_i.write
  ) && $stable(
      rbus_req_i.wdata
  ));

  a_stop_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_stop_q != '0) |-> rsp_ready_q);

  a_window_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) window_q < SLOT_SEL_W'(MON_SLOTS));

  a_host_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(host_req));

  a_one_session :
  assert property (@(posedge clk) disable iff (!rst_n)
      (begin_read != '0) |-> (play_read & ~begin_read) == '0);

  a_play_address_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (play_read != '0) |-> play_addr < ADDR_W'(MON_DEPTH));

  a_test_enable_running :
  assert property (@(posedge clk) disable iff (!rst_n) test_enable_i |-> timing_i.running);

  for (genvar s = 0; s < MON_IN_SLOTS; s++) begin : g_lane_assert
    a_lane_range :
    assert property (@(posedge clk) disable iff (!rst_n) lane_q[s] < LANE_SEL_W'(NUM_LANES));

    a_lane_held :
    assert property (@(posedge clk) disable iff (!rst_n) !slot_idle[s] |=> $stable(
        lane_q[s]
    ) && $stable(
        mode_q[s]
    ));
  end

endmodule
