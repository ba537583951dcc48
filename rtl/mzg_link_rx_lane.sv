// Framing, frame CRC, fault class and lock state of one input lane.
module mzg_link_rx_lane
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter int unsigned EPOCH_W = 2,
    parameter type lane_t = mzg_lane_t,
    parameter type verdict_t = mzg_verdict_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic     [  LANE_ID_W-1:0] lane_id_i,       // tied to the lane number
    input  logic                       flush_i,
    input  logic                       resync_i,
    input  logic     [ WORD_IDX_W-1:0] align_depth_i,
    input  logic     [    PHASE_W-1:0] phase_i,         // phase of the word on lane_i
    input  lane_t                      lane_i,
    input  logic                       mask_i,          // mask of the word in the input register
    input  logic                       ctx_running_i,   // timing of the word in the input register
    input  logic     [    PHASE_W-1:0] ctx_phase_i,
    input  logic     [      TAG_W-1:0] ctx_crossing_i,
    input  logic     [    EPOCH_W-1:0] ctx_epoch_i,
    input  logic                       ctx_epoch_step_i,  // the epoch moved on in this cycle
    input  logic     [    EPOCH_W-1:0] ctx_epoch_next_i,  // epoch of the next cycle
    input  logic     [    CRC16_W-1:0] ctx_key_i,       // CRC of an all-zero frame for N, N-1, N+1
    input  logic     [    CRC16_W-1:0] ctx_key_prev_i,
    input  logic     [    CRC16_W-1:0] ctx_key_next_i,
    output logic                       word_write_o,
    output logic     [ WORD_IDX_W-1:0] word_index_o,
    output logic     [     LANE_W-1:0] word_data_o,
    output verdict_t                   verdict_o,
    output logic                       frame_good_o,
    output logic                       frame_locked_o,
    output logic     [NUM_CLASSES-1:0] class_pulse_o,
    output logic                       lock_o,
    output logic     [    PHASE_W-1:0] skew_o,
    output logic                       skew_err_o,
    output logic                       lock_lost_o
);

  localparam int unsigned RX_PAD = CFG.rx_stages - 2;
  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(FRAME_WORDS - 1);
  localparam int unsigned BAD_RUN_W = 2;
  localparam logic [BAD_RUN_W-1:0] BAD_RUN_LAST = 2'd3;  // the fourth bad frame in a row drops lock

  if (CFG.rx_stages < 2) begin : g_stage_check
    $error("mzg_link_rx_lane: the receiver needs at least two stages");
  end

  // A frame's verdict must come less than a crossing after its last word, so that no frame in
  // flight is more than two resync epochs old.
  if (CFG.rx_stages > FRAME_WORDS + 1 || EPOCH_W < 2) begin : g_epoch_check
    $error("mzg_link_rx_lane: the resync epoch cannot tell the frames in flight apart");
  end

  // CRC XOR NETWORKS
  // Output bit o of one step is the parity of its mask over {state, data}, with the masks
  // taken from the CRC of each unit vector at elaboration.
  localparam int unsigned WORD_STEP_W = CRC16_W + LANE_W;
  localparam int unsigned HALF_STEP_W = CRC16_W + CRC16_W;

  typedef logic [CRC16_W-1:0][WORD_STEP_W-1:0] word_masks_t;
  typedef logic [CRC16_W-1:0][HALF_STEP_W-1:0] half_masks_t;

  function automatic word_masks_t word_masks();
    word_masks_t masks;
    logic [CRC16_W-1:0] column;
    masks = '0;
    for (int unsigned b = 0; b < WORD_STEP_W; b++) begin
      if (b < LANE_W) begin
        column = crc16_word('0, LANE_W'(1'b1) << b);
      end else begin
        column = crc16_word(CRC16_W'(1'b1) << (b - LANE_W), '0);
      end
      for (int unsigned o = 0; o < CRC16_W; o++) begin
        masks[o][b] = column[o];
      end
    end
    return masks;
  endfunction

  function automatic half_masks_t half_masks();
    half_masks_t masks;
    logic [CRC16_W-1:0] column;
    masks = '0;
    for (int unsigned b = 0; b < HALF_STEP_W; b++) begin
      if (b < CRC16_W) begin
        column = crc16_half('0, CRC16_W'(1'b1) << b);
      end else begin
        column = crc16_half(CRC16_W'(1'b1) << (b - CRC16_W), '0);
      end
      for (int unsigned o = 0; o < CRC16_W; o++) begin
        masks[o][b] = column[o];
      end
    end
    return masks;
  endfunction

  localparam word_masks_t WORD_MASKS = word_masks();
  localparam half_masks_t HALF_MASKS = half_masks();

  function automatic logic [CRC16_W-1:0] crc_word_step(logic [CRC16_W-1:0] crc,
                                                       logic [LANE_W-1:0] data);
    logic [CRC16_W-1:0] next;
    for (int unsigned o = 0; o < CRC16_W; o++) begin
      next[o] = ^({crc, data} & WORD_MASKS[o]);
    end
    return next;
  endfunction

  function automatic logic [CRC16_W-1:0] crc_half_step(logic [CRC16_W-1:0] crc,
                                                       logic [CRC16_W-1:0] data);
    logic [CRC16_W-1:0] next;
    for (int unsigned o = 0; o < CRC16_W; o++) begin
      next[o] = ^({crc, data} & HALF_MASKS[o]);
    end
    return next;
  endfunction

  typedef struct packed {
    logic                   valid;
    logic                   good;
    logic [NUM_CLASSES-1:0] bad_class;
    logic                   orbit_marker;
    logic [PHASE_W-1:0]     sof_phase;
    logic [TAG_W-1:0]       crossing;
    logic [EPOCH_W-1:0]     epoch;
    logic                   masked;
    logic                   stray_sof;
    logic                   within_depth;  // sof phase at or below ALIGN_DEPTH
    logic                   window;        // opened at the locked phase
  } result_t;

  typedef struct packed {
    logic                  write;
    logic [WORD_IDX_W-1:0] index;
    logic [LANE_W-1:0]     data;
  } word_t;

  // INPUT REGISTER
  lane_t in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_q <= '0;
    end else begin
      in_q <= lane_i;
    end
  end

  // FRAMING
  // A locked lane opens a nine-word window at its skew phase whether or not sof is there. An
  // unlocked lane follows sof, and a sof before the ninth word drops the unfinished frame
  // without a verdict. A sof on the ninth word ends that frame as slipped and starts the next,
  // however the frame was opened. A frame that will cost the lane its lock keeps the following
  // window from opening, so a lane that slipped is framed by sof again from its next frame on.
  // A frame that acquires lock opens the following window at its own sof phase, unless a resync
  // puts the following frame in a new epoch.
  logic                  locked_q;
  logic                  lock_current_q;  // lock epoch is the epoch of the input word
  logic                  loss_pending_q;
  logic                  acquire_window_q;
  logic [   PHASE_W-1:0] skew_q;
  logic [   EPOCH_W-1:0] lane_epoch_q;

  logic                  active_q;
  logic                  window_q;
  logic [WORD_IDX_W-1:0] index_q;
  logic                  lost_q;
  logic                  stray_q;
  logic [   CRC16_W-1:0] crc_q;

  logic [     TAG_W-1:0] crossing_q;
  logic [   PHASE_W-1:0] sof_phase_q;
  logic [   EPOCH_W-1:0] epoch_q;
  logic                  masked_q;
  logic [   CRC16_W-1:0] key_q;
  logic [   CRC16_W-1:0] key_prev_q;
  logic [   CRC16_W-1:0] key_next_q;

  logic                  framing_locked;
  logic                  acquired_window;
  logic                  start_window;
  logic                  start_sof;
  logic                  start;
  logic                  continuing;
  logic                  word_en;
  logic [WORD_IDX_W-1:0] word_index;
  logic                  at_last;
  logic                  last_word;
  logic                  frame_lost;
  logic                  frame_stray;
  logic                  lost_next;
  logic                  stray_next;
  logic [   CRC16_W-1:0] crc_word;

  // The skew compare is registered beside the input word, so the window start sees one flop
  logic                  skew_hit_q;

  assign framing_locked = locked_q & lock_current_q & ~loss_pending_q;
  assign at_last = active_q & (index_q == LAST_WORD - 1'b1);
  assign acquired_window = acquire_window_q & ~ctx_epoch_step_i;
  assign start_window = ctx_running_i & ((framing_locked & skew_hit_q) | acquired_window);
  assign start_sof = ctx_running_i & ~start_window & in_q.valid & in_q.sof &
      (~(active_q & window_q) | at_last);
  assign start = start_window | start_sof;
  assign continuing = active_q & (~start | at_last);
  assign last_word = continuing & at_last;
  assign word_en = start | continuing;
  assign word_index = start ? '0 : index_q + 1'b1;

  // flags of the frame that takes this word, and of the frame that starts with it
  assign frame_lost = lost_q | ~in_q.valid;
  assign frame_stray = stray_q | (in_q.valid & in_q.sof & (window_q | at_last));
  assign lost_next = start ? ~in_q.valid | (start_window & ~in_q.sof) : frame_lost;
  assign stray_next = ~start & frame_stray;

  // CRC over the frame from a zero state, the crossing number enters through the keys
  assign crc_word = crc_word_step(start ? '0 : crc_q, in_q.data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      window_q <= 1'b0;
      index_q  <= '0;
      lost_q   <= 1'b0;
      stray_q  <= 1'b0;
    end else if (flush_i) begin
      active_q <= 1'b0;
      window_q <= 1'b0;
      index_q  <= '0;
      lost_q   <= 1'b0;
      stray_q  <= 1'b0;
    end else if (word_en) begin
      active_q <= start | ~last_word;
      window_q <= start ? start_window : window_q;
      index_q  <= word_index;
      lost_q   <= lost_next;
      stray_q  <= stray_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q       <= '0;
      crossing_q  <= '0;
      sof_phase_q <= '0;
      epoch_q     <= '0;
      masked_q    <= 1'b0;
      key_q       <= '0;
      key_prev_q  <= '0;
      key_next_q  <= '0;
    end else begin
      if (word_en) begin
        crc_q <= crc_word;
      end
      if (start) begin
        crossing_q  <= ctx_crossing_i;
        sof_phase_q <= ctx_phase_i;
        epoch_q     <= ctx_epoch_i;
        masked_q    <= mask_i;
        key_q       <= ctx_key_i;
        key_prev_q  <= ctx_key_prev_i;
        key_next_q  <= ctx_key_next_i;
      end
    end
  end

  // CLASSIFICATION
  logic       [CRC16_W-1:0] prev_field_q;
  logic                     prev_failed_q;

  logic       [CRC16_W-1:0] field;
  logic       [CRC16_W-1:0] syndrome;
  logic                     match_now;
  logic                     match_prev;
  logic                     match_next;
  logic                     same_field;
  logic                     id_ok;
  logic                     marker;
  logic                     marker_bad;
  logic                     good;
  mzg_class_e               bad_class;
  result_t                  result_d;

  assign field      = in_q.data[31:16];
  assign syndrome   = field ^ crc_half_step(crc_q, in_q.data[15:0]);
  assign match_now  = syndrome == key_q;
  assign match_prev = syndrome == key_prev_q;
  assign match_next = syndrome == key_next_q;
  assign same_field = field == prev_field_q;
  assign id_ok      = in_q.data[15:10] == lane_id_i;
  assign marker     = in_q.data[9];
  assign marker_bad = match_now & (marker != (crossing_q == '0));

  // Good is tested apart from the class rows, because with ORBIT_LEN 1 the keys of N-1, N and
  // N+1 are equal and a good frame also matches the slipped and stale rows.
  assign good = ~frame_lost & ~frame_stray & match_now & id_ok & ~marker_bad &
      ~(same_field & prev_failed_q);

  always_comb begin
    bad_class = CLASS_CORRUPTED;
    if (frame_lost) begin
      bad_class = CLASS_LOST;
    end else if (frame_stray | marker_bad) begin
      bad_class = CLASS_SLIPPED;
    end else if (same_field & match_prev) begin
      bad_class = CLASS_STALE;
    end else if (same_field & (~match_now | prev_failed_q)) begin
      bad_class = CLASS_REPEATED;
    end else if (match_prev | match_next) begin
      bad_class = CLASS_SLIPPED;
    end
  end

  always_comb begin
    result_d              = '0;
    result_d.valid        = last_word & ~flush_i;
    result_d.good         = good;
    result_d.bad_class    = good ? '0 : NUM_CLASSES'(1) << bad_class;
    result_d.orbit_marker = marker;
    result_d.sof_phase    = sof_phase_q;
    result_d.crossing     = crossing_q;
    result_d.epoch        = epoch_q;
    result_d.masked       = masked_q;
    result_d.stray_sof    = frame_stray;
    result_d.within_depth = (sof_phase_q <= align_depth_i);
    result_d.window       = window_q;
  end

  // Reset alone clears the history, so a lane frozen on an old frame stays caught across
  // resync and loss of lock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_field_q  <= '0;
      prev_failed_q <= 1'b0;
    end else if (last_word) begin
      prev_field_q  <= field;
      prev_failed_q <= ~match_now;
    end
  end

  // VERDICT PIPELINE
  result_t result_q [RX_PAD+1];
  word_t   word_d;
  word_t   word_out;
  result_t result;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k <= RX_PAD; k++) begin
        result_q[k] <= '0;
      end
    end else begin
      result_q[0] <= result_d;
      for (int unsigned k = 1; k <= RX_PAD; k++) begin
        result_q[k]       <= result_q[k-1];
        result_q[k].valid <= result_q[k-1].valid & ~flush_i;
      end
    end
  end

  always_comb begin
    word_d       = '0;
    word_d.write = word_en & (word_index != LAST_WORD) & ~flush_i;
    word_d.index = word_index;
    word_d.data  = in_q.data;
  end

  if (RX_PAD == 0) begin : g_word_direct
    assign word_out = word_d;
  end else begin : g_word_delay
    word_t word_q[RX_PAD];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int unsigned k = 0; k < RX_PAD; k++) begin
          word_q[k] <= '0;
        end
      end else begin
        word_q[0] <= word_d;
        for (int unsigned k = 1; k < RX_PAD; k++) begin
          word_q[k]       <= word_q[k-1];
          word_q[k].write <= word_q[k-1].write & ~flush_i;
        end
      end
    end

    assign word_out = word_q[RX_PAD-1];
  end

  assign result       = result_q[RX_PAD];
  assign word_write_o = word_out.write;
  assign word_index_o = word_out.index;
  assign word_data_o  = word_out.data;

  always_comb begin
    verdict_o              = '0;
    verdict_o.valid        = result.valid;
    verdict_o.good         = result.good;
    verdict_o.bad_class    = result.bad_class;
    verdict_o.orbit_marker = result.orbit_marker;
    verdict_o.sof_phase    = result.sof_phase;
    verdict_o.crossing     = result.crossing;
  end

  // LOCK STATE
  // Lock belongs to the frame. A frame from before a resync is judged with the lock of its own
  // epoch, and the first frame of a new epoch finds the lane unlocked. The epoch wraps, so a
  // lock is dropped once it is older than any frame in flight can be, and an old lock never
  // matches a new epoch however many resyncs come while the lane sends nothing.
  logic [  BAD_RUN_W-1:0] bad_run_q;
  logic                   skew_err_q;
  logic                   lock_lost_q;
  logic [NUM_CLASSES-1:0] class_pulse_q;

  logic                   was_locked;
  logic                   marker_frame;
  logic                   acquire;
  logic                   skew_bad;
  logic                   hold;
  logic                   lose;
  logic                   locked_for_frame;
  logic                   locked_d;
  logic                   lock_expired;
  logic [    EPOCH_W-1:0] lane_epoch_d;

  assign was_locked = locked_q & (lane_epoch_q == result.epoch);
  assign marker_frame = result.good & result.orbit_marker & ~result.masked;
  // The depth compare rides in the verdict pipeline. A depth change comes with a flush, which
  // clears every verdict compared with the old value.
  assign acquire = ~was_locked & marker_frame & result.within_depth;
  assign skew_bad = ~was_locked & marker_frame & ~result.within_depth;
  assign hold = was_locked & ~result.masked;
  assign lose = hold & (result.stray_sof | (~result.good & (bad_run_q == BAD_RUN_LAST)));
  assign locked_for_frame = hold | acquire;
  assign lock_expired = lane_epoch_q == ctx_epoch_i + 1'b1;

  // Compare with the skew of the next cycle, because a lock can land one cycle before the
  // skew phase comes round.
  logic [PHASE_W-1:0] skew_d;

  assign skew_d = (result.valid & acquire & ~flush_i) ? result.sof_phase : skew_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_hit_q <= 1'b0;
    end else begin
      skew_hit_q <= phase_i == skew_d;
    end
  end

  // A loss or an acquisition of lock is known when the last word of a frame is classified, one
  // cycle before the next window would open and rx_stages - 1 cycles before the verdict. The
  // epoch compare of the acquisition is registered with it, and the window start only checks
  // that the epoch does not move on in its own cycle.
  logic predicted_loss;
  logic predicted_acquire;

  assign predicted_loss = last_word &
      (frame_stray | (window_q & (masked_q | (~good & (bad_run_q == BAD_RUN_LAST)))));
  assign predicted_acquire = last_word & good & marker & ~masked_q &
      (sof_phase_q <= align_depth_i) & ~(locked_q & (lane_epoch_q == epoch_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_pending_q <= 1'b0;
    end else if (flush_i) begin
      loss_pending_q <= 1'b0;
    end else if (predicted_loss) begin
      loss_pending_q <= 1'b1;
    end else if (result.valid) begin
      loss_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acquire_window_q <= 1'b0;
    end else begin
      acquire_window_q <= predicted_acquire & ~flush_i & (epoch_q == ctx_epoch_i);
    end
  end

  always_comb begin
    locked_d     = locked_q;
    lane_epoch_d = lane_epoch_q;
    if (flush_i) begin
      locked_d = 1'b0;
    end else if (result.valid) begin
      locked_d     = acquire | (hold & ~lose);
      lane_epoch_d = result.epoch;
    end else if (lock_expired) begin
      locked_d = 1'b0;
    end
  end

  // The epoch compare of the shown lock is registered, so lock_o leaves through one gate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q     <= 1'b0;
      lane_epoch_q <= '0;
      lock_current_q <= 1'b1;
    end else begin
      locked_q     <= locked_d;
      lane_epoch_q <= lane_epoch_d;
      lock_current_q <= lane_epoch_d == ctx_epoch_next_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_q    <= '0;
      bad_run_q <= '0;
    end else if (flush_i) begin
      bad_run_q <= '0;
    end else if (result.valid) begin
      skew_q <= skew_d;
      if (hold & ~lose & ~result.good) begin
        bad_run_q <= bad_run_q + 1'b1;
      end else begin
        bad_run_q <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_err_q    <= 1'b0;
      lock_lost_q   <= 1'b0;
      class_pulse_q <= '0;
    end else begin
      if (result.valid & skew_bad & ~flush_i) begin
        skew_err_q <= 1'b1;
      end else if (resync_i) begin
        skew_err_q <= 1'b0;
      end
      lock_lost_q   <= result.valid & lose & ~flush_i;
      class_pulse_q <= (result.valid & locked_for_frame & ~flush_i) ? result.bad_class : '0;
    end
  end

  // FRAME OUTPUTS
  // The lock that the next cycle's verdict gets is judged one cycle early, from the stage in
  // front of the verdict and the next lock state, so frame_good_o and frame_locked_o leave
  // from flops.
  result_t result_ahead;
  logic    was_locked_ahead;
  logic    locked_ahead;
  logic    frame_good_q;
  logic    frame_locked_q;

  if (RX_PAD == 0) begin : g_ahead_direct
    assign result_ahead = result_d;
  end else begin : g_ahead_pad
    assign result_ahead = result_q[RX_PAD-1];
  end

  logic unused_ahead;
  assign unused_ahead = ^{result_ahead.valid, result_ahead.bad_class, result_ahead.sof_phase,
                          result_ahead.crossing, result_ahead.stray_sof, result_ahead.window};

  assign was_locked_ahead = locked_d & (lane_epoch_d == result_ahead.epoch);
  assign locked_ahead = ~result_ahead.masked & (was_locked_ahead |
      (result_ahead.good & result_ahead.orbit_marker & result_ahead.within_depth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_good_q   <= 1'b0;
      frame_locked_q <= 1'b0;
    end else begin
      frame_good_q   <= locked_ahead & result_ahead.good;
      frame_locked_q <= locked_ahead;
    end
  end

  assign frame_good_o   = frame_good_q;
  assign frame_locked_o = frame_locked_q;
  assign class_pulse_o  = class_pulse_q;
  // A lane that sends nothing after a resync gets no verdict to drop its lock, so the lock
  // shown outside is qualified by the epoch.
  assign lock_o         = framing_locked;
  assign skew_o         = skew_q;
  assign skew_err_o     = skew_err_q;
  assign lock_lost_o    = lock_lost_q;

  // ASSERTIONS
  a_class_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) result.valid && !result.good |-> $onehot(
      result.bad_class
  ));

  a_good_no_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      result.valid && result.good |-> result.bad_class == '0);

  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n) active_q |-> index_q < LAST_WORD);

  a_skew_in_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      locked_q && !flush_i |-> skew_q <= align_depth_i);

  a_window_periodic :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_window && !flush_i |-> !(active_q && window_q));

  a_loss_predicted :
  assert property (@(posedge clk) disable iff (!rst_n)
      result.valid && hold && lose && !flush_i |-> loss_pending_q);

  a_word8_sof_slipped :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_word && in_q.valid && in_q.sof && !flush_i |=>
      result_q[0].valid && !result_q[0].good && result_q[0].stray_sof &&
      (result_q[0].bad_class[CLASS_SLIPPED] || result_q[0].bad_class[CLASS_LOST]));

  a_frame_outputs :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_locked_o == locked_for_frame && frame_good_o == (locked_for_frame && result.good));

  a_good_is_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      result.valid && frame_good_o |-> !result.masked && result.good);

  a_acquire_predicted :
  assert property (@(posedge clk) disable iff (!rst_n)
      result.valid && acquire && !flush_i |-> $past(predicted_acquire, RX_PAD + 1));

  a_window_after_acquire :
  assert property (@(posedge clk) disable iff (!rst_n)
      predicted_acquire && !flush_i ##1 ctx_epoch_i == epoch_q && !flush_i |->
      start_window && ctx_phase_i == sof_phase_q);

  a_window_at_skew :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_window && !flush_i |-> ctx_phase_i == (acquired_window ? sof_phase_q : skew_q));

  a_window_frame_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      result.valid && result.window && !flush_i |-> was_locked);

  a_lock_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_current_q == (lane_epoch_q == ctx_epoch_i));

  a_old_lock_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      locked_q && lock_expired |-> ctx_epoch_i != $past(ctx_epoch_i));

endmodule
