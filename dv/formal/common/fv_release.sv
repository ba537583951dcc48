// Word and crossing tag of the aligner's release stream in each cycle of the timing in force.
module fv_release
  import mzg_pkg::*;
#(
    parameter int unsigned OFFSET = 4  // R, or the offset of a later stage of the stream
) (
    input  mzg_timing_t           timing_i,
    output logic [           7:0] delay_o,  // ALIGN_DEPTH + OFFSET
    output logic [WORD_IDX_W-1:0] word_o,
    output logic [     TAG_W-1:0] tag_o
);

  localparam int unsigned MAX_BEHIND = (MAX_SKEW + OFFSET + FRAME_WORDS - 1) / FRAME_WORDS;

  // Word j of crossing C leaves in P(C) + ALIGN_DEPTH + j + OFFSET. Where the delay reaches past
  // the current phase, the word belongs to a crossing one or more frames behind.
  int unsigned depth;
  int unsigned delay;
  int unsigned behind;

  always_comb begin
    depth = (timing_i.align_depth > WORD_IDX_W'(MAX_SKEW)) ? MAX_SKEW : 32'(timing_i.align_depth);
    delay = depth + OFFSET;
    behind = 0;
    word_o = WORD_IDX_W'(timing_i.phase);
    if (32'(timing_i.phase) >= delay) begin
      word_o = WORD_IDX_W'(32'(timing_i.phase) - delay);
    end else begin
      behind = (delay - 32'(timing_i.phase) + FRAME_WORDS - 1) / FRAME_WORDS;
      word_o = WORD_IDX_W'(FRAME_WORDS * behind + 32'(timing_i.phase) - delay);
    end
    tag_o = timing_i.crossing;
    for (int n = 0; n < MAX_BEHIND; n++) begin
      if (n < behind) begin
        tag_o = (tag_o == '0) ? timing_i.orbit_len - 1'b1 : tag_o - 1'b1;
      end
    end
  end

  assign delay_o = 8'(delay);

endmodule
