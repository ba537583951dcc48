// Timing counters as the control block keeps them, for the proof harnesses and their benches.
module fv_timing
  import mzg_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start,       // first orbit marker
    input  logic                  retime,      // marker while running
    input  logic [WORD_IDX_W-1:0] next_depth,  // ALIGN_DEPTH at (re-)timing
    input  logic [     TAG_W-1:0] next_orbit,  // ORBIT_LEN at (re-)timing
    output mzg_timing_t           timing_o
);

  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(FRAME_WORDS - 1);

  // COUNTERS
  // A marker while running re-times, so the flush pulse comes with phase 0 of the new crossing
  // 0, and the orbit length and depth in force change only then.
  logic                  running_q;
  logic [   PHASE_W-1:0] phase_q;
  logic [     TAG_W-1:0] crossing_q;
  logic [WORD_IDX_W-1:0] align_depth_q;
  logic [     TAG_W-1:0] orbit_len_q;
  logic                  flush_q;
  logic                  restart;

  assign restart = running_q ? retime : start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q     <= 1'b0;
      phase_q       <= '0;
      crossing_q    <= '0;
      align_depth_q <= WORD_IDX_W'(MAX_SKEW);
      orbit_len_q   <= TAG_W'(1);
      flush_q       <= 1'b0;
    end else begin
      flush_q <= running_q && retime;
      if (restart) begin
        running_q     <= 1'b1;
        phase_q       <= '0;
        crossing_q    <= '0;
        align_depth_q <= next_depth;
        orbit_len_q   <= next_orbit;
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
    timing_o                = '0;
    timing_o.running        = running_q;
    timing_o.flush          = flush_q;
    timing_o.phase          = phase_q;
    timing_o.crossing       = crossing_q;
    timing_o.crossing_start = running_q && (phase_q == '0);
    timing_o.orbit_len      = orbit_len_q;
    timing_o.align_depth    = align_depth_q;
  end

endmodule
