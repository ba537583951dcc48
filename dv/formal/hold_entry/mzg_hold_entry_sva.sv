// The holding entry's own assertions and cover points in the immediate form the proof reads.
module mzg_hold_entry_sva
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter type entry_t = logic [FACTOR_W-1:0],
    parameter int unsigned APPLY_LAG = 0,
    localparam int unsigned WAIT_BASE = release_offset(CFG) + APPLY_LAG,
    localparam int unsigned DUE_W = $clog2(MAX_SKEW + WAIT_BASE + FRAME_WORDS)
) (
    input logic                     clk,
    input logic                     rst_n,
    input mzg_timing_t              timing_i,
    input logic                     take_i,
    input logic                     room_i,
    input logic                     apply_i,
    input logic                     valid_i,      // module internal
    input logic                     new_i,        // module internal
    input logic                     armed_i,      // module internal
    input entry_t                   entry_i,      // module internal
    input logic                     due_valid_i,  // module assertion state
    input logic         [DUE_W-1:0] due_i         // module assertion state
);

  // Each concurrent assertion of the module is restated here under its own label. Its disable
  // by reset becomes a check only in cycles out of reset, and a check one cycle later only
  // when the cycle before was out of reset too.
  localparam int unsigned LONGEST = FRAME_WORDS + MAX_SKEW + WAIT_BASE;
  localparam int unsigned OPEN_W = $clog2(LONGEST + 1);

  // PREVIOUS CYCLE
  logic   apply_alone_q;
  logic   kept_q;
  entry_t entry_q;

  always_ff @(posedge clk) begin
    apply_alone_q <= rst_n && apply_i && !take_i;
    kept_q        <= rst_n && !take_i;
    entry_q       <= entry_i;
  end

  // APPLY WITHIN LONGEST
  // Every cycle with the entry held while timing runs asks for an apply within LONGEST cycles.
  // An apply answers every request open so far, so only the oldest open one is counted.
  logic              open_q;
  logic [OPEN_W-1:0] open_age_q;
  logic              open_now;
  logic [OPEN_W-1:0] open_age;

  assign open_now = open_q || (valid_i && timing_i.running);
  assign open_age = open_q ? open_age_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q     <= 1'b0;
      open_age_q <= '0;
    end else if (apply_i || !open_now) begin
      open_q     <= 1'b0;
      open_age_q <= '0;
    end else begin
      open_q     <= 1'b1;
      open_age_q <= open_age + 1'b1;
    end
  end

  // ASSERTIONS
  always_comb begin
    if (rst_n) begin
      a_take_with_room : assert (!take_i || room_i);
      a_arm_after_completion : assert (!new_i || !armed_i);
      a_armed_held : assert (!armed_i || valid_i);
      a_apply_once : assert (!apply_alone_q || !valid_i);
      a_apply_on_due : assert (!(due_valid_i && timing_i.running && !timing_i.flush) ||
                               (apply_i == (due_i == '0)));
      a_applied_in_time : assert (!open_now || (32'(open_age) < LONGEST) || apply_i);
      a_entry_stable : assert (!kept_q || (entry_i == entry_q));
    end
  end

  // Cover points
  always_comb begin
    if (rst_n) begin
      c_apply_boundary : cover (apply_i && timing_i.running && !timing_i.flush);
      c_apply_flush : cover (apply_i && timing_i.running && timing_i.flush);
      c_keep_flush : cover (valid_i && new_i && timing_i.flush);
      c_apply_idle : cover (apply_i && !timing_i.running);
      c_take_at_apply : cover (apply_i && take_i);
    end
  end

endmodule
