// Link receiver for all input lanes with the crossing keys and resync epoch they share.
module mzg_link_rx
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter type lane_t = mzg_lane_t,
    parameter type verdict_t = mzg_verdict_t
) (
    input logic clk,
    input logic rst_n,
    input mzg_timing_t timing_i,
    input lane_t lane_i[NUM_LANES],
    input logic mask_i[NUM_LANES],  // lane mask of the crossing current one cycle earlier
    output logic word_write_o[NUM_LANES],
    output logic [WORD_IDX_W-1:0] word_index_o[NUM_LANES],
    output logic [LANE_W-1:0] word_data_o[NUM_LANES],
    output verdict_t verdict_o[NUM_LANES],
    output logic frame_good_o[NUM_LANES],
    output logic frame_locked_o[NUM_LANES],
    output logic [NUM_CLASSES-1:0] class_pulse_o[NUM_LANES],
    output logic lock_o[NUM_LANES],
    output logic [PHASE_W-1:0] skew_o[NUM_LANES],
    output logic skew_err_o[NUM_LANES],
    output logic lock_lost_o[NUM_LANES]
);

  // CRC of the crossing number followed by an all-zero frame. The CRC is linear, so a lane
  // checks its frame against crossing N by comparing (CRC field) ^ (CRC of the frame from a
  // zero state) with this key. The key is affine in the crossing number and is built as one
  // parity per bit over a mask found at elaboration.
  typedef logic [CRC16_W-1:0][TAG_W-1:0] key_masks_t;

  function automatic logic [CRC16_W-1:0] zero_frame_crc(logic [TAG_W-1:0] crossing);
    logic [CRC16_W-1:0] crc;
    crc = crc16_seed(crossing);
    for (int unsigned w = 0; w < TOWER_WORDS; w++) begin
      crc = crc16_word(crc, '0);
    end
    return crc16_half(crc, '0);
  endfunction

  function automatic key_masks_t key_masks();
    key_masks_t masks;
    logic [CRC16_W-1:0] column;
    for (int unsigned b = 0; b < TAG_W; b++) begin
      column = zero_frame_crc(TAG_W'(1'b1) << b) ^ zero_frame_crc('0);
      for (int unsigned o = 0; o < CRC16_W; o++) begin
        masks[o][b] = column[o];
      end
    end
    return masks;
  endfunction

  localparam logic [CRC16_W-1:0] KEY_BASE = zero_frame_crc('0);
  localparam key_masks_t KEY_MASKS = key_masks();

  function automatic logic [CRC16_W-1:0] crossing_key(logic [TAG_W-1:0] crossing);
    logic [CRC16_W-1:0] key;
    for (int unsigned o = 0; o < CRC16_W; o++) begin
      key[o] = KEY_BASE[o] ^ (^(KEY_MASKS[o] & crossing));
    end
    return key;
  endfunction

  // RESYNC EPOCH
  // A resync seen in crossing N steps the epoch at the start of N+1. The pulse arrives one
  // cycle after the command, so a pulse on phase 0 still belongs to the crossing before. Two
  // bits tell apart the frames in flight, which span at most three epochs.
  localparam int unsigned EPOCH_W = 2;

  logic               resync_pending_q;
  logic [EPOCH_W-1:0] epoch_q;
  logic               epoch_flip;
  logic [EPOCH_W-1:0] epoch_now;

  assign epoch_flip = timing_i.crossing_start & (resync_pending_q | timing_i.resync);
  assign epoch_now  = epoch_q + EPOCH_W'(epoch_flip);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resync_pending_q <= 1'b0;
      epoch_q          <= '0;
    end else begin
      epoch_q <= epoch_now;
      if (timing_i.flush | timing_i.crossing_start) begin
        resync_pending_q <= 1'b0;
      end else if (timing_i.resync) begin
        resync_pending_q <= 1'b1;
      end
    end
  end

  // SHARED CONTEXT
  logic [TAG_W-1:0] crossing_prev;
  logic [TAG_W-1:0] crossing_next;

  assign crossing_prev = (timing_i.crossing == '0) ? timing_i.orbit_len - 1'b1 :
      timing_i.crossing - 1'b1;
  assign crossing_next = (timing_i.crossing == timing_i.orbit_len - 1'b1) ? '0 :
      timing_i.crossing + 1'b1;

  // The lanes judge lock against a registered ALIGN_DEPTH, so their frame verdicts leave the unit
  // from flops. The depth only changes at timing establishment, and the one verdict that still sees
  // the old value comes in the flush cycle, which the aligner drops.
  logic               ctx_running_q;
  logic [PHASE_W-1:0] ctx_phase_q;
  logic [  TAG_W-1:0] ctx_crossing_q;
  logic [EPOCH_W-1:0] ctx_epoch_q;
  logic               ctx_epoch_step_q;
  logic [WORD_IDX_W-1:0] ctx_align_depth_q;
  logic [CRC16_W-1:0] ctx_key_q;
  logic [CRC16_W-1:0] ctx_key_prev_q;
  logic [CRC16_W-1:0] ctx_key_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_running_q  <= 1'b0;
      ctx_phase_q    <= '0;
      ctx_crossing_q <= '0;
      ctx_epoch_q    <= '0;
      ctx_epoch_step_q <= 1'b0;
      ctx_align_depth_q <= WORD_IDX_W'(MAX_SKEW);
      ctx_key_q      <= '0;
      ctx_key_prev_q <= '0;
      ctx_key_next_q <= '0;
    end else begin
      ctx_running_q  <= timing_i.running;
      ctx_phase_q    <= timing_i.phase;
      ctx_crossing_q <= timing_i.crossing;
      ctx_epoch_q    <= epoch_now;
      ctx_epoch_step_q <= epoch_flip;
      ctx_align_depth_q <= timing_i.align_depth;
      ctx_key_q      <= crossing_key(timing_i.crossing);
      ctx_key_prev_q <= crossing_key(crossing_prev);
      ctx_key_next_q <= crossing_key(crossing_next);
    end
  end

  // LANES
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    mzg_link_rx_lane #(
        .CFG      (CFG),
        .EPOCH_W  (EPOCH_W),
        .lane_t   (lane_t),
        .verdict_t(verdict_t)
    ) u_lane (
        .clk           (clk),
        .rst_n         (rst_n),
        .lane_id_i     (LANE_ID_W'(l)),
        .flush_i       (timing_i.flush),
        .resync_i      (timing_i.resync),
        .align_depth_i (ctx_align_depth_q),
        .phase_i       (timing_i.phase),
        .lane_i        (lane_i[l]),
        .mask_i        (mask_i[l]),
        .ctx_running_i (ctx_running_q),
        .ctx_phase_i   (ctx_phase_q),
        .ctx_crossing_i(ctx_crossing_q),
        .ctx_epoch_i   (ctx_epoch_q),
        .ctx_epoch_step_i(ctx_epoch_step_q),
        .ctx_epoch_next_i(epoch_now),
        .ctx_key_i     (ctx_key_q),
        .ctx_key_prev_i(ctx_key_prev_q),
        .ctx_key_next_i(ctx_key_next_q),
        .word_write_o  (word_write_o[l]),
        .word_index_o  (word_index_o[l]),
        .word_data_o   (word_data_o[l]),
        .verdict_o     (verdict_o[l]),
        .frame_good_o  (frame_good_o[l]),
        .frame_locked_o(frame_locked_o[l]),
        .class_pulse_o (class_pulse_o[l]),
        .lock_o        (lock_o[l]),
        .skew_o        (skew_o[l]),
        .skew_err_o    (skew_err_o[l]),
        .lock_lost_o   (lock_lost_o[l])
    );
  end

  // ASSERTIONS
  a_epoch_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      !timing_i.crossing_start |-> epoch_now == epoch_q);

  a_context_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      timing_i.running |-> timing_i.crossing < timing_i.orbit_len);

  a_epoch_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_epoch_step_q == (ctx_epoch_q != $past(ctx_epoch_q)));

endmodule
