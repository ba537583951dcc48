// Register value taken at phase 0 of each crossing and presented where a unit uses it.
module mzg_crossing_sample
  import mzg_pkg::*;
#(
    parameter type value_t = logic [CAL_ET_W-1:0],
    parameter type timing_t = mzg_timing_t,
    parameter int unsigned OFFSET = 2  // use cycle of crossing N is P(N) + ALIGN_DEPTH + OFFSET
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  timing_t              timing_i,
    input  value_t               value_i,
    output value_t               value_o,
    output logic     [TAG_W-1:0] crossing_o
);

  localparam int unsigned LONGEST = MAX_SKEW + OFFSET;
  localparam int unsigned DEPTH = (LONGEST - 2) / FRAME_WORDS + 1;

  // The output register selects one cycle ahead, so the use comes at least two cycles after
  // phase 0.
  if (OFFSET < 2) begin : g_offset_check
    $error("mzg_crossing_sample needs an offset of at least 2, got %0d", OFFSET);
  end

  typedef struct packed {
    value_t           value;
    logic [TAG_W-1:0] crossing;
  } entry_t;

  // HISTORY
  entry_t history_q[DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < DEPTH; k++) begin
        history_q[k] <= '0;
      end
    end else if (timing_i.crossing_start) begin
      history_q[0] <= '{value: value_i, crossing: timing_i.crossing};
      for (int unsigned k = 1; k < DEPTH; k++) begin
        history_q[k] <= history_q[k-1];
      end
    end
  end

  // ENTRY SELECT
  // Entry k holds crossing N from P(N)+9k+1 to P(N)+9k+9, and the register below loads in
  // the cycle before the use.
  logic [WORD_IDX_W-1:0] depth;
  entry_t                selected;

  assign depth = (timing_i.align_depth > WORD_IDX_W'(MAX_SKEW)) ? WORD_IDX_W'(MAX_SKEW) :
      timing_i.align_depth;

  always_comb begin
    selected = history_q[0];
    for (int unsigned k = 1; k < DEPTH; k++) begin
      if (32'(depth) + OFFSET >= FRAME_WORDS * k + 2) begin
        selected = history_q[k];
      end
    end
  end

  entry_t out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= '0;
    end else begin
      out_q <= selected;
    end
  end

  assign value_o    = out_q.value;
  assign crossing_o = out_q.crossing;

  logic unused_timing;
  assign unused_timing = ^{timing_i.running, timing_i.flush, timing_i.phase, timing_i.orbit_len,
                           timing_i.resync};

  // ASSERTIONS
  a_taken_at_phase0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      timing_i.crossing_start |=> history_q[0].value == $past(value_i)
      && history_q[0].crossing == $past(timing_i.crossing))
  else $error("register value not taken at phase 0");

endmodule
