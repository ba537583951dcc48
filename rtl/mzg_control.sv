// Crossing and orbit counters, fast-command decode and the output tag checker.
module mzg_control
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter type fc_t = mzg_fc_t,
    parameter type timing_t = mzg_timing_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  fc_t                       fc_i,
    input  logic    [      TAG_W-1:0] orbit_len_i,
    input  logic    [ WORD_IDX_W-1:0] align_depth_i,
    output timing_t                   timing_o,
    output logic                      armed_o,
    output logic    [ORBIT_CNT_W-1:0] orbit_count_o,
    output logic                      misplaced_marker_o,
    output logic                      test_enable_o,
    input  logic                      out_sof_i,
    input  logic    [      TAG_W-1:0] out_tag_i,
    input  logic    [      TAG_W-1:0] out_jet_tag_i,
    output logic                      tag_err_o,
    output logic                      jet_tag_err_o,
    output logic                      frame_tag_err_o
);

  localparam int unsigned ANCHOR_W = 7;
  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(FRAME_WORDS - 1);
  localparam logic [ANCHOR_W-1:0] ANCHOR_BASE = ANCHOR_W'(anchor(CFG, 0));

  if (anchor(CFG, MAX_SKEW) >= (1 << ANCHOR_W)) begin : g_anchor_width_check
    $error("mzg_control: anchor does not fit the tag checker start counter");
  end

  // COMMAND DECODE
  logic marker;
  logic resync;
  logic test_enable;

  assign marker      = fc_i.valid & (fc_i.code == FC_ORBIT);
  assign resync      = fc_i.valid & (fc_i.code == FC_RESYNC);
  assign test_enable = fc_i.valid & (fc_i.code == FC_TEST_ENABLE);

  // LOCAL TIMING
  // The values in force start at the register reset values, so TIMING_STATUS and LATENCY read
  // them before the first marker.
  logic                   running_q;
  logic                   armed_q;
  logic [    PHASE_W-1:0] phase_q;
  logic [      TAG_W-1:0] crossing_q;
  logic [      TAG_W-1:0] orbit_len_q;
  logic [ WORD_IDX_W-1:0] align_depth_q;
  logic [ORBIT_CNT_W-1:0] orbit_count_q;
  logic                   flush_q;
  logic                   resync_q;
  logic                   test_enable_q;
  logic                   misplaced_q;

  logic                   crossing_end;
  logic                   orbit_end;
  logic                   registers_changed;
  logic                   establish;
  logic                   retime;
  logic                   restart;
  logic                   misplaced;

  assign crossing_end = phase_q == PHASE_LAST;
  assign orbit_end = crossing_end & (crossing_q == orbit_len_q - 1'b1);
  assign registers_changed = (orbit_len_i != orbit_len_q) | (align_depth_i != align_depth_q);

  assign establish = marker & ~running_q;
  assign retime = marker & running_q & armed_q & (~orbit_end | registers_changed);
  assign restart = establish | retime;
  assign misplaced = marker & running_q & ~armed_q & ~orbit_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q     <= 1'b0;
      phase_q       <= '0;
      crossing_q    <= '0;
      orbit_len_q   <= TAG_W'(ORBIT_LEN_RESET);
      align_depth_q <= WORD_IDX_W'(MAX_SKEW);
      orbit_count_q <= '0;
    end else if (restart) begin
      running_q     <= 1'b1;
      phase_q       <= '0;
      crossing_q    <= '0;
      orbit_len_q   <= orbit_len_i;
      align_depth_q <= align_depth_i;
      orbit_count_q <= '0;
    end else if (running_q) begin
      if (!crossing_end) begin
        phase_q <= phase_q + 1'b1;
      end else begin
        phase_q <= '0;
        if (orbit_end) begin
          crossing_q    <= '0;
          orbit_count_q <= orbit_count_q + 1'b1;
        end else begin
          crossing_q <= crossing_q + 1'b1;
        end
      end
    end
  end

  // Any marker seen while armed ends the armed state, whether it re-times or agrees.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (marker & running_q) begin
      armed_q <= 1'b0;
    end else if (resync & running_q) begin
      armed_q <= 1'b1;
    end
  end

  // PULSES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q       <= 1'b0;
      resync_q      <= 1'b0;
      test_enable_q <= 1'b0;
      misplaced_q   <= 1'b0;
    end else begin
      flush_q       <= retime;
      resync_q      <= resync & running_q;
      test_enable_q <= test_enable & running_q;
      misplaced_q   <= misplaced;
    end
  end

  assign timing_o.running        = running_q;
  assign timing_o.flush          = flush_q;
  assign timing_o.phase          = phase_q;
  assign timing_o.crossing       = crossing_q;
  assign timing_o.crossing_start = running_q & (phase_q == '0);
  assign timing_o.orbit_len      = orbit_len_q;
  assign timing_o.align_depth    = align_depth_q;
  assign timing_o.resync         = resync_q;

  assign armed_o                 = armed_q;
  assign orbit_count_o           = orbit_count_q;
  assign misplaced_marker_o      = misplaced_q;
  assign test_enable_o           = test_enable_q;

  // TAG CHECKER
  // The checker counter starts D cycles after phase 0 of crossing 0, so it reads the crossing
  // that the output lanes carry at their word 0.
  logic [ANCHOR_W-1:0] start_wait_q;
  logic                check_active_q;
  logic [ PHASE_W-1:0] check_phase_q;
  logic [   TAG_W-1:0] check_crossing_q;
  logic                check_orbit_end;
  logic                tag_err_q;
  logic                jet_tag_err_q;

  assign check_orbit_end = (check_phase_q == PHASE_LAST) & (check_crossing_q == orbit_len_q - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_wait_q     <= '0;
      check_active_q   <= 1'b0;
      check_phase_q    <= '0;
      check_crossing_q <= '0;
    end else if (restart) begin
      start_wait_q     <= ANCHOR_BASE + ANCHOR_W'(align_depth_i);
      check_active_q   <= 1'b0;
      check_phase_q    <= '0;
      check_crossing_q <= '0;
    end else if (start_wait_q != '0) begin
      start_wait_q   <= start_wait_q - 1'b1;
      check_active_q <= start_wait_q == ANCHOR_W'(1'b1);
    end else if (check_active_q) begin
      if (check_phase_q != PHASE_LAST) begin
        check_phase_q <= check_phase_q + 1'b1;
      end else begin
        check_phase_q    <= '0;
        check_crossing_q <= check_orbit_end ? '0 : check_crossing_q + 1'b1;
      end
    end
  end

  // A word 0 before the checker starts is not judged, because the flush cycle can still show
  // a frame of the old timing. A word 0 at the wrong phase is flagged by the object tag alone,
  // which marks all three lanes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_err_q     <= 1'b0;
      jet_tag_err_q <= 1'b0;
    end else begin
      tag_err_q <= out_sof_i & check_active_q &
          ((check_phase_q != '0) | (out_tag_i != check_crossing_q));
      jet_tag_err_q <= out_sof_i & check_active_q & (out_jet_tag_i != check_crossing_q);
    end
  end

  assign tag_err_o       = tag_err_q;
  assign jet_tag_err_o   = jet_tag_err_q;
  assign frame_tag_err_o = tag_err_q | jet_tag_err_q;

  // ASSERTIONS
  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) running_q |-> phase_q <= PHASE_LAST);

  a_crossing_range :
  assert property (@(posedge clk) disable iff (!rst_n) running_q |-> crossing_q < orbit_len_q);

  a_check_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active_q |-> (check_phase_q <= PHASE_LAST) && (check_crossing_q < orbit_len_q));

  a_flush_running :
  assert property (@(posedge clk) disable iff (!rst_n) flush_q |-> running_q && phase_q == '0);

  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) flush_q |=> !flush_q);

  a_armed_running :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> running_q);

  a_tag_err_one_count :
  assert property (@(posedge clk) disable iff (!rst_n) frame_tag_err_o |=> !frame_tag_err_o);

endmodule
