// One monitoring slot: capture and playback sequencing around its one-port memory.
module mzg_monitor_slot
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter bit INPUT_SLOT = 1'b1,
    parameter type word_t = mzg_lane_t,
    localparam int unsigned ADDR_W = $clog2(MON_DEPTH),
    localparam int unsigned COUNT_W = $clog2(MON_DEPTH + 1),
    localparam int unsigned STATE_W = 2
) (
    input logic clk,
    input logic rst_n,
    input mzg_timing_t timing_i,
    input logic play_mode_i,  // held while the slot is not idle
    input word_t sample_i,  // lane word of the previous cycle
    input logic [PHASE_W-1:0] skew_i,  // LANE_SKEW of the lane, one cycle old
    input logic arm_i,  // MON_ARM accepted for this slot
    input logic [TAG_W-1:0] arm_crossing_i,
    input logic stop_i,  // MON_STOP names this slot
    input logic play_arm_i,  // test enable arms this slot
    input logic play_start_i,  // phase 0 of crossing 0, no flush
    input logic sched_valid_i,  // read stream, two cycles before the read slot
    input logic [WORD_IDX_W-1:0] sched_word_i,
    input logic sched_start_i,
    input logic [ADDR_W-1:0] play_addr_i,
    input logic host_req_i,
    input logic host_write_i,
    input logic [ADDR_W-1:0] host_addr_i,
    input word_t host_wdata_i,
    output word_t rdata_o,
    output logic begin_read_o,  // first playback read, address 0
    output logic play_read_o,  // playback read this cycle
    output logic play_valid_o,  // rdata_o holds a played word
    output logic play_good_o,  // played verdict, with word 8
    output logic [STATE_W-1:0] state_o,
    output logic done_o,
    output logic [COUNT_W-1:0] count_o,
    output logic capture_end_o,
    output logic play_end_o
);

  localparam int unsigned SKEW_MAX = (1 << PHASE_W) - 1;
  localparam int unsigned INPUT_BEGIN_MAX = SKEW_MAX + MAX_SKEW + 2;
  localparam int unsigned OUTPUT_BEGIN_MAX = anchor(CFG, MAX_SKEW) + 2;
  localparam int unsigned BEGIN_MAX = (INPUT_BEGIN_MAX > OUTPUT_BEGIN_MAX) ? INPUT_BEGIN_MAX :
      OUTPUT_BEGIN_MAX;
  localparam int unsigned WAIT_W = $clog2(BEGIN_MAX + 1);
  localparam int unsigned RELEASE_STAGES = CFG.align_stages;
  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(FRAME_WORDS - 1);
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(MON_DEPTH - 1);
  localparam logic [WAIT_W-1:0] OUTPUT_BEGIN_BASE = WAIT_W'(anchor(CFG, 0) + 2);

  if ($bits(word_t) != MON_WORD_W) begin : g_word_check
    $error("mzg_monitor_slot: the slot word must be %0d bits", MON_WORD_W);
  end

  if (RELEASE_STAGES < 1) begin : g_release_check
    $error("mzg_monitor_slot: the aligner release needs at least one register");
  end

  // STATES
  // The state values are the MON_SLOT_STATUS encoding.
  typedef enum logic [STATE_W-1:0] {
    SLOT_IDLE      = 2'd0,
    SLOT_ARMED     = 2'd1,
    SLOT_CAPTURING = 2'd2,
    SLOT_PLAYING   = 2'd3
  } slot_state_e;

  typedef enum logic [2:0] {
    STEP_SEARCH  = 3'd0,  // input capture looks for sof in its window
    STEP_DELAY   = 3'd1,  // capture waits for its first word
    STEP_WRITE   = 3'd2,
    STEP_PENDING = 3'd3,  // playback waits for its first read
    STEP_READ    = 3'd4,
    STEP_DRAIN   = 3'd5   // last word 8 on its way out of the aligner
  } step_e;

  typedef enum logic [1:0] {
    USER_NONE    = 2'd0,
    USER_HOST    = 2'd1,
    USER_CAPTURE = 2'd2,
    USER_PLAY    = 2'd3
  } port_user_e;

  typedef struct packed {
    logic valid;
    logic first;  // word 0
    logic last;  // word 8
    logic final_word;  // word 8 of the slot's last crossing
  } stage_t;

  slot_state_e                  state_q;
  step_e                        step_q;
  logic                         done_q;
  logic        [   COUNT_W-1:0] count_q;
  logic        [     TAG_W-1:0] arm_crossing_q;
  logic                         fresh_q;
  logic        [    WAIT_W-1:0] wait_q;
  logic        [    WAIT_W-1:0] begin_at_q;
  logic                         stop_req_q;

  logic        [WORD_IDX_W-1:0] depth;
  logic                         stop;

  assign depth = timing_i.align_depth;
  assign stop  = stop_i && (state_q != SLOT_IDLE);

  // CAPTURE DATA
  // The word written in cycle y is the lane's word of cycle y-2-A_d, so a start found in the
  // window from P(A) to P(A)+A_d is still in the delay line when it is known.
  word_t write_word_q;

  if (INPUT_SLOT) begin : g_delay
    word_t delay_q[MAX_SKEW];
    word_t tap;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int unsigned k = 0; k < MAX_SKEW; k++) begin
          delay_q[k] <= '0;
        end
      end else begin
        delay_q[0] <= sample_i;
        for (int unsigned k = 1; k < MAX_SKEW; k++) begin
          delay_q[k] <= delay_q[k-1];
        end
      end
    end

    always_comb begin
      tap = sample_i;
      for (int unsigned k = 1; k <= MAX_SKEW; k++) begin
        if (depth == WORD_IDX_W'(k)) begin
          tap = delay_q[k-1];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_word_q <= '0;
      end else begin
        write_word_q <= tap;
      end
    end

  end else begin : g_direct
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_word_q <= '0;
      end else begin
        write_word_q <= sample_i;
      end
    end

    // An output slot starts at the anchor and has no lane skew
    logic unused_skew;
    assign unused_skew = ^skew_i;

    a_output_slot_spies :
    assert property (@(posedge clk) disable iff (!rst_n)
        !play_mode_i && !play_arm_i && (state_q != SLOT_PLAYING));
  end

  // CAPTURE START
  logic              capture_start;
  logic              sof_seen;
  logic              search_last;
  logic              search_done;
  logic [WAIT_W-1:0] begin_at;
  logic [WAIT_W-1:0] wait_next;

  assign capture_start = (state_q == SLOT_ARMED) && !play_mode_i && !fresh_q &&
      timing_i.crossing_start && (timing_i.crossing == arm_crossing_q);

  assign wait_next = wait_q + 1'b1;
  assign sof_seen = sample_i.valid && sample_i.sof;
  assign search_last = wait_q == WAIT_W'(depth) + 1'b1;
  assign search_done = (step_q == STEP_SEARCH) && (sof_seen || search_last);
  assign begin_at = sof_seen ? wait_q + WAIT_W'(depth) + 1'b1 :
      WAIT_W'(skew_i) + WAIT_W'(depth) + WAIT_W'(2);

  // PLAYBACK SEQUENCE
  // A stop lets the crossing being read finish, so that no crossing mixes played and live
  // words. A slot whose first read has not come yet ends at once.
  logic starting;
  logic begin_read;
  logic play_use;
  logic last_word;

  assign starting = play_start_i && play_mode_i &&
      ((state_q == SLOT_ARMED) || ((state_q == SLOT_IDLE) && play_arm_i));
  assign begin_read = sched_valid_i && sched_start_i && !timing_i.flush &&
      (((state_q == SLOT_PLAYING) && (step_q == STEP_PENDING)) || starting);
  assign play_use = sched_valid_i && !timing_i.flush &&
      (((state_q == SLOT_PLAYING) && (step_q == STEP_READ)) || begin_read);
  assign last_word = play_use && (sched_word_i == LAST_WORD) &&
      ((play_addr_i == LAST_ADDR) || stop_req_q || stop);

  // Read pipeline: memory output, then the play_o register, then the aligner's release
  // registers. Each stage is cleared by a flush like the aligner's own slots.
  stage_t read_q;
  stage_t played_q;
  stage_t release_q[RELEASE_STAGES];
  stage_t release_out;
  logic verdict_q;
  word_t rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q   <= '0;
      played_q <= '0;
      for (int unsigned k = 0; k < RELEASE_STAGES; k++) begin
        release_q[k] <= '0;
      end
    end else begin
      read_q.valid      <= play_use;
      read_q.first      <= play_use && (sched_word_i == '0);
      read_q.last       <= play_use && (sched_word_i == LAST_WORD);
      read_q.final_word <= last_word;
      played_q          <= timing_i.flush ? '0 : read_q;
      release_q[0]      <= timing_i.flush ? '0 : played_q;
      for (int unsigned k = 1; k < RELEASE_STAGES; k++) begin
        release_q[k] <= timing_i.flush ? '0 : release_q[k-1];
      end
    end
  end

  assign release_out = release_q[RELEASE_STAGES-1];

  // The first-word flag is needed only by the verdict
  logic unused_release_first;
  assign unused_release_first = release_out.first;

  // A frame is good when words 9k to 9k+8 are all valid and word 9k has sof
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q <= 1'b0;
    end else if (read_q.valid) begin
      verdict_q <= read_q.first ? (rdata.valid && rdata.sof) : (verdict_q && rdata.valid);
    end
  end

  assign play_valid_o = read_q.valid;
  assign play_good_o  = read_q.valid && read_q.last && verdict_q && rdata.valid;
  assign play_read_o  = play_use;
  assign begin_read_o = begin_read;

  // SLOT STATE
  logic capture_end;
  logic play_end;
  logic capture_use;
  logic write_last;

  assign capture_use = (state_q == SLOT_CAPTURING) && (step_q == STEP_WRITE);
  assign write_last = capture_use && (count_q == COUNT_W'(MON_DEPTH - 1));

  assign capture_end = ((state_q == SLOT_ARMED) && !play_mode_i && (timing_i.flush || stop)) ||
      ((state_q == SLOT_CAPTURING) && (timing_i.flush || stop || write_last));

  assign play_end = ((state_q == SLOT_ARMED) && play_mode_i &&
      (timing_i.flush || (stop && !begin_read))) ||
      ((state_q == SLOT_PLAYING) && (timing_i.flush ||
      ((step_q == STEP_PENDING) && stop && !begin_read) ||
      ((step_q == STEP_DRAIN) && release_out.valid && release_out.final_word)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= SLOT_IDLE;
      step_q         <= STEP_SEARCH;
      done_q         <= 1'b0;
      count_q        <= '0;
      arm_crossing_q <= '0;
      fresh_q        <= 1'b0;
      wait_q         <= '0;
      begin_at_q     <= '0;
      stop_req_q     <= 1'b0;
    end else begin
      fresh_q <= 1'b0;
      unique case (state_q)
        SLOT_IDLE: begin
          if (arm_i) begin
            state_q        <= SLOT_ARMED;
            done_q         <= 1'b0;
            count_q        <= '0;
            arm_crossing_q <= arm_crossing_i;
            fresh_q        <= 1'b1;
          end else if (play_arm_i) begin
            done_q     <= 1'b0;
            count_q    <= '0;
            stop_req_q <= 1'b0;
            if (starting) begin
              state_q <= SLOT_PLAYING;
              step_q  <= begin_read ? STEP_READ : STEP_PENDING;
            end else begin
              state_q <= SLOT_ARMED;
            end
          end
        end

        SLOT_ARMED: begin
          if (capture_end || play_end) begin
            state_q <= SLOT_IDLE;
            done_q  <= 1'b1;
          end else if (capture_start) begin
            state_q    <= SLOT_CAPTURING;
            step_q     <= INPUT_SLOT ? STEP_SEARCH : STEP_DELAY;
            wait_q     <= WAIT_W'(1);
            begin_at_q <= OUTPUT_BEGIN_BASE + WAIT_W'(depth);
          end else if (starting) begin
            state_q    <= SLOT_PLAYING;
            step_q     <= begin_read ? STEP_READ : STEP_PENDING;
            stop_req_q <= stop;
          end
        end

        SLOT_CAPTURING: begin
          if (capture_use) begin
            count_q <= count_q + 1'b1;
          end
          if (capture_end) begin
            state_q <= SLOT_IDLE;
            done_q  <= 1'b1;
          end else if (step_q == STEP_SEARCH) begin
            wait_q <= wait_next;
            if (search_done) begin
              begin_at_q <= begin_at;
              step_q     <= (begin_at == wait_next) ? STEP_WRITE : STEP_DELAY;
            end
          end else if (step_q == STEP_DELAY) begin
            wait_q <= wait_next;
            if (begin_at_q == wait_next) begin
              step_q <= STEP_WRITE;
            end
          end
        end

        SLOT_PLAYING: begin
          count_q <= count_q + COUNT_W'(release_out.valid && release_out.last);
          if (stop) begin
            stop_req_q <= 1'b1;
          end
          if (play_end) begin
            state_q <= SLOT_IDLE;
            done_q  <= 1'b1;
          end else if ((step_q == STEP_PENDING) && begin_read) begin
            step_q <= STEP_READ;
          end else if ((step_q == STEP_READ) && last_word) begin
            step_q <= STEP_DRAIN;
          end
        end
      endcase
    end
  end

  assign state_o       = state_q;
  assign done_o        = done_q;
  assign count_o       = count_q;
  assign capture_end_o = capture_end;
  assign play_end_o    = play_end;

  // MEMORY PORT
  // One user a cycle: the host only while the slot is idle and not armed in this cycle, the
  // capture only while writing, the playback only while reading.
  port_user_e                  port_user;
  logic                        host_use;
  logic                        ram_en;
  logic                        ram_we;
  logic       [    ADDR_W-1:0] ram_addr;
  word_t                       ram_wdata;
  logic       [MON_WORD_W-1:0] ram_rdata;

  assign host_use = host_req_i && (state_q == SLOT_IDLE) && !play_arm_i;

  always_comb begin
    port_user = USER_NONE;
    if (host_use) begin
      port_user = USER_HOST;
    end else if (capture_use) begin
      port_user = USER_CAPTURE;
    end else if (play_use) begin
      port_user = USER_PLAY;
    end
  end

  assign ram_en    = port_user != USER_NONE;
  assign ram_we    = (port_user == USER_CAPTURE) || ((port_user == USER_HOST) && host_write_i);
  assign ram_wdata = (port_user == USER_HOST) ? host_wdata_i : write_word_q;

  always_comb begin
    ram_addr = '0;
    if (port_user == USER_HOST) begin
      ram_addr = host_addr_i;
    end else if (port_user == USER_CAPTURE) begin
      ram_addr = count_q[ADDR_W-1:0];
    end else if (port_user == USER_PLAY) begin
      ram_addr = play_addr_i;
    end
  end

  mzg_ram_sp #(
      .DEPTH(MON_DEPTH),
      .WIDTH(MON_WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign rdata   = word_t'(ram_rdata);
  assign rdata_o = rdata;

  logic unused_timing;
  assign unused_timing = ^{timing_i.running, timing_i.phase, timing_i.orbit_len, timing_i.resync};

  // ASSERTIONS
  a_depth_range :
  assert property (@(posedge clk) disable iff (!rst_n) timing_i.align_depth <= WORD_IDX_W'(MAX_SKEW));

  a_one_port_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({host_use, capture_use, play_use}))
  else $error("slot memory port wanted by more than one user");

  a_host_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_use |-> (state_q == SLOT_IDLE) && !play_arm_i && !arm_i);

  a_capture_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_use |-> (state_q == SLOT_CAPTURING) && !play_mode_i &&
      (count_q < COUNT_W'(MON_DEPTH)));

  a_play_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      play_use |-> play_mode_i && ((state_q == SLOT_PLAYING) || starting));

  a_port_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_en == (host_use || capture_use || play_use));

  a_read_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == SLOT_PLAYING) && (step_q == STEP_READ) |-> sched_valid_i);

  a_read_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      begin_read |-> (sched_word_i == '0) && (play_addr_i == '0));

  a_capture_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == SLOT_CAPTURING) |-> (step_q inside {STEP_SEARCH, STEP_DELAY, STEP_WRITE}));

  a_play_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == SLOT_PLAYING) |-> (step_q inside {STEP_PENDING, STEP_READ, STEP_DRAIN}));

  a_mode_held :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q != SLOT_IDLE) |=> $stable(
      play_mode_i
  ));

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= COUNT_W'(MON_DEPTH));

  a_play_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == SLOT_PLAYING) |-> count_q <= COUNT_W'(MON_CROSSINGS));

  a_one_end :
  assert property (@(posedge clk) disable iff (!rst_n) !(capture_end && play_end));

endmodule
