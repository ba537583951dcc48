// One-entry holding register of a table window, applied between two crossings.
module mzg_hold_entry
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter type entry_t = logic [FACTOR_W-1:0],
    parameter type timing_t = mzg_timing_t,
    parameter int unsigned APPLY_LAG = 0  // cycles after the release of the crossing's word 8
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  timing_t                timing_i,
    input  logic                   take_i,      // a table write takes effect next cycle
    input  entry_t                 entry_i,
    output logic                   room_o,
    output logic                   apply_o,     // table loads the entry at the end of this cycle
    output entry_t                 entry_o,
    output logic       [TAG_W-1:0] crossing_o   // for the units' assertions
);

  // PARAMETERS
  localparam int unsigned RELEASE_OFFSET = release_offset(CFG);
  localparam int unsigned WAIT_BASE = RELEASE_OFFSET + APPLY_LAG;
  localparam int unsigned WAIT_W = $clog2(MAX_SKEW + WAIT_BASE);
  localparam int unsigned DUE_W = $clog2(MAX_SKEW + WAIT_BASE + FRAME_WORDS);
  localparam int unsigned LONGEST = FRAME_WORDS + MAX_SKEW + WAIT_BASE;
  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(FRAME_WORDS - 1);

  if (WAIT_BASE < 1) begin : g_wait_check
    $error("mzg_hold_entry applies after word 8 is released and needs R + APPLY_LAG of at least 1");
  end

  // APPLY POINT
  // The entry belongs to the crossing current when it takes effect. That crossing's phase 8
  // arms a count of ALIGN_DEPTH + R + APPLY_LAG - 1 cycles, which ends APPLY_LAG cycles after
  // the cycle its word 8 is released.
  logic                  valid_q;
  logic                  new_q;
  logic                  armed_q;
  logic [    WAIT_W-1:0] wait_q;
  entry_t                entry_q;
  logic [WORD_IDX_W-1:0] depth;
  logic [    WAIT_W-1:0] apply_wait;
  logic                  arm;
  logic                  boundary;

  assign depth = (timing_i.align_depth > WORD_IDX_W'(MAX_SKEW)) ? WORD_IDX_W'(MAX_SKEW) :
      timing_i.align_depth;
  assign apply_wait = WAIT_W'(32'(depth) + WAIT_BASE - 1);
  assign arm = valid_q && !armed_q && timing_i.running && (timing_i.phase == PHASE_LAST);
  assign boundary = armed_q && (wait_q == '0);

  // Without running timing no crossing is in flight. A flush drops every crossing of the old
  // timing, except that an entry taking effect in the flush cycle belongs to re-timed crossing 0.
  always_comb begin
    apply_o = 1'b0;
    if (valid_q) begin
      if (!timing_i.running) begin
        apply_o = 1'b1;
      end else if (timing_i.flush) begin
        apply_o = !new_q;
      end else begin
        apply_o = boundary;
      end
    end
  end

  assign room_o = !valid_q || apply_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      new_q   <= 1'b0;
      entry_q <= '0;
      armed_q <= 1'b0;
      wait_q  <= '0;
    end else begin
      new_q <= take_i;
      if (take_i) begin
        valid_q <= 1'b1;
        entry_q <= entry_i;
        armed_q <= 1'b0;
      end else if (apply_o) begin
        valid_q <= 1'b0;
        armed_q <= 1'b0;
      end else if (arm) begin
        armed_q <= 1'b1;
        wait_q  <= apply_wait;
      end else if (armed_q) begin
        wait_q <= wait_q - 1'b1;
      end
    end
  end

  assign entry_o = entry_q;

  logic unused_timing;
  assign unused_timing = ^{timing_i.crossing_start, timing_i.orbit_len, timing_i.resync};

  // ASSERTION STATE
  // The crossing current when the entry took effect, and the cycles left to its apply point
  // counted from the phase it took effect in. The tag repeats at ORBIT_LEN 1, so the count
  // checks the apply cycle where the tag cannot.
  logic [TAG_W-1:0] crossing_q;
  logic             due_valid_q;
  logic [DUE_W-1:0] due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crossing_q <= '0;
    end else if (new_q) begin
      crossing_q <= timing_i.crossing;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_valid_q <= 1'b0;
      due_q       <= '0;
    end else if (new_q && timing_i.running && !timing_i.flush) begin
      due_valid_q <= 1'b1;
      due_q       <= DUE_W'(32'(depth) + WAIT_BASE + FRAME_WORDS - 2
          - 32'(timing_i.phase));
    end else if (apply_o || timing_i.flush || !timing_i.running) begin
      due_valid_q <= 1'b0;
    end else if (due_q != '0) begin
      due_q <= due_q - 1'b1;
    end
  end

  assign crossing_o = crossing_q;

  // ASSERTIONS
  // verilog_format: off
  default disable iff (!rst_n);

  a_take_with_room :
  assert property (@(posedge clk) take_i |-> room_o)
  else $error("holding entry took a write while full");

  a_arm_after_completion :
  assert property (@(posedge clk) new_q |-> !armed_q)
  else $error("holding entry armed before its write took effect");

  a_armed_held :
  assert property (@(posedge clk) armed_q |-> valid_q)
  else $error("holding entry armed while empty");

  a_apply_once :
  assert property (@(posedge clk) apply_o && !take_i |=> !valid_q)
  else $error("holding entry still held after it was applied");

  a_apply_on_due :
  assert property (@(posedge clk)
      due_valid_q && timing_i.running && !timing_i.flush |-> apply_o == (due_q == '0))
  else $error("holding entry not applied at the apply point of its crossing");

  a_applied_in_time :
  assert property (@(posedge clk)
      valid_q && timing_i.running |-> ##[0:LONGEST] apply_o)
  else $error("holding entry not applied within a crossing and its apply offset");

  a_entry_stable :
  assert property (@(posedge clk) !take_i |=> $stable(entry_q))
  else $error("holding entry changed without a write");

  // Cover points
  c_apply_boundary : cover property (@(posedge clk)
      apply_o && timing_i.running && !timing_i.flush);
  c_apply_flush : cover property (@(posedge clk) apply_o && timing_i.running && timing_i.flush);
  c_keep_flush : cover property (@(posedge clk) valid_q && new_q && timing_i.flush);
  c_apply_idle : cover property (@(posedge clk) apply_o && !timing_i.running);
  c_take_at_apply : cover property (@(posedge clk) apply_o && take_i);

  // verilog_format: on

endmodule
