// Lane deskew buffers and the lockstep release of every crossing.
module mzg_aligner
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter type rel_t = mzg_release_t,
    parameter type verdict_t = mzg_verdict_t,
    parameter type play_t = mzg_play_t
) (
    input logic clk,
    input logic rst_n,
    input mzg_timing_t timing_i,
    input logic lane_mask_i[NUM_LANES],
    input logic word_write_i[NUM_LANES],
    input logic [WORD_IDX_W-1:0] word_index_i[NUM_LANES],
    input logic [LANE_W-1:0] word_data_i[NUM_LANES],
    input verdict_t verdict_i[NUM_LANES],
    input logic frame_good_i[NUM_LANES],
    input logic frame_locked_i[NUM_LANES],
    input logic lane_lock_lost_i[NUM_LANES],
    input play_t play_i,  // played frames, aligned with the read slot
    output logic mask_o[NUM_LANES],  // mask of the crossing current in the previous cycle
    output rel_t release_o,
    output logic lock_lost_o
);

  // The release reads word j of crossing N at P(N) + ALIGN_DEPTH + j + rx_stages from a copy of
  // the timing delayed by ALIGN_DEPTH + rx_stages cycles.
  localparam int unsigned SCHED_DEPTH = MAX_SKEW + CFG.rx_stages;
  localparam int unsigned MASK_DEPTH = (MAX_SKEW + FRAME_WORDS - 2 + CFG.rx_stages) / FRAME_WORDS + 1;
  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(FRAME_WORDS - 1);
  localparam int unsigned BUF_IDX_W = unsigned'($clog2(TOWER_WORDS));

  if (CFG.align_stages < 1) begin : g_stage_check
    $error("mzg_aligner: the release needs at least one register");
  end

  typedef struct packed {
    logic                  valid;
    logic [WORD_IDX_W-1:0] word;
    logic [TAG_W-1:0]      crossing;
  } slot_t;

  // LANE MASKS
  // Masks are taken at phase 0 and kept for as many crossings as a frame stays in flight. The
  // receiver gets the mask of the current crossing one cycle late from mask_out_q and uses it
  // beside its registered input word. A restart makes its phase 0 in the cycle after the
  // marker, so the mask cannot be registered one cycle ahead instead.
  logic [NUM_LANES-1:0] mask_q[MASK_DEPTH];
  logic [NUM_LANES-1:0] mask_now;
  logic [NUM_LANES-1:0] mask_out_q;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_mask_now
    assign mask_now[l] = timing_i.crossing_start ? lane_mask_i[l] : mask_q[0][l];
    assign mask_o[l]   = mask_out_q[l];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < MASK_DEPTH; k++) begin
        mask_q[k] <= '0;
      end
    end else if (timing_i.crossing_start) begin
      mask_q[0] <= mask_now;
      for (int unsigned k = 1; k < MASK_DEPTH; k++) begin
        mask_q[k] <= mask_q[k-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_out_q <= '0;
    end else begin
      mask_out_q <= mask_now;
    end
  end

  // DESKEW BUFFERS
  // The receiver writes each word at its index in the frame, so the lane skew needs no tap
  // select here. A locked lane at skew s <= ALIGN_DEPTH is read 2 to 10 cycles after the write.
  logic [LANE_W-1:0] buffer_q[NUM_LANES][TOWER_WORDS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        for (int unsigned j = 0; j < TOWER_WORDS; j++) begin
          buffer_q[l][j] <= '0;
        end
      end
    end else begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        for (int unsigned j = 0; j < TOWER_WORDS; j++) begin
          if (word_write_i[l] && (word_index_i[l] == WORD_IDX_W'(j))) begin
            buffer_q[l][j] <= word_data_i[l];
          end
        end
      end
    end
  end

  // RELEASE SCHEDULE
  slot_t sched_q[SCHED_DEPTH];
  slot_t read_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < SCHED_DEPTH; k++) begin
        sched_q[k] <= '0;
      end
    end else begin
      sched_q[0].valid    <= timing_i.running;
      sched_q[0].word     <= timing_i.phase;
      sched_q[0].crossing <= timing_i.crossing;
      for (int unsigned k = 1; k < SCHED_DEPTH; k++) begin
        sched_q[k]       <= sched_q[k-1];
        sched_q[k].valid <= sched_q[k-1].valid & ~timing_i.flush;
      end
    end
  end

  logic [WORD_IDX_W-1:0] depth;

  assign depth = (timing_i.align_depth > WORD_IDX_W'(MAX_SKEW)) ? WORD_IDX_W'(MAX_SKEW) :
      timing_i.align_depth;

  always_comb begin
    read_slot = sched_q[0];
    for (int unsigned k = 0; k < SCHED_DEPTH; k++) begin
      if (32'(depth) + CFG.rx_stages - 32'd1 == k) begin
        read_slot = sched_q[k];
      end
    end
  end

  // Mask of the crossing being read. History entry k holds it when the read comes 9k+1 to
  // 9k+9 cycles after phase 0. The select runs over the MASK_DEPTH entries alone, because an
  // index of $clog2(MASK_DEPTH) bits could name an entry past the end of the history.
  logic [NUM_LANES-1:0] read_mask;

  always_comb begin
    read_mask = mask_q[0];
    for (int unsigned k = 1; k < MASK_DEPTH; k++) begin
      if (32'(depth) + FRAME_WORDS - 32'd2 + CFG.rx_stages >= FRAME_WORDS * k) begin
        read_mask = mask_q[k];
      end
    end
  end

  // VERDICT HOLD
  // A locked lane's verdict for crossing N arrives between two reads of word 8, so each lane
  // holds one verdict and drops it once word 8 has been read.
  // A locked verdict replaces the held verdict of its crossing and an unlocked one never does,
  // so the frame that acquires lock is used. In the read cycle a locked verdict is read in place
  // of the held one. Outside the flush cycle, a verdict that comes while the read is below
  // word 8 - A belongs to the previous crossing of a lane beyond ALIGN_DEPTH, which is never
  // locked, so it is dropped. In the flush cycle the read slot already follows the new depth,
  // and the flush empties the hold.
  logic [NUM_LANES-1:0] held_q;
  logic [NUM_LANES-1:0] held_good_q;
  logic [NUM_LANES-1:0] held_locked_q;
  logic [NUM_LANES-1:0] read_good;
  logic [NUM_LANES-1:0] read_locked;
  logic [NUM_LANES-1:0] use_held;  // no locked verdict comes to replace the held one
  logic                 read_last;
  logic                 verdict_current;  // a verdict now belongs to the crossing being read

  assign read_last = read_slot.valid & (read_slot.word == LAST_WORD);
  assign verdict_current = read_slot.valid & (read_slot.word >= LAST_WORD - depth);

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_hold
    assign use_held[l] = held_q[l] & ~(verdict_i[l].valid & frame_locked_i[l]);
    assign read_good[l] = use_held[l] ? held_good_q[l] : verdict_i[l].valid & frame_good_i[l];
    assign read_locked[l] = use_held[l] ? held_locked_q[l] : verdict_i[l].valid & frame_locked_i[l];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[l]        <= 1'b0;
        held_good_q[l]   <= 1'b0;
        held_locked_q[l] <= 1'b0;
      end else if (timing_i.flush | read_last) begin
        held_q[l] <= 1'b0;
      end else if (verdict_i[l].valid & verdict_current & ~use_held[l]) begin
        held_q[l]        <= 1'b1;
        held_good_q[l]   <= frame_good_i[l];
        held_locked_q[l] <= frame_locked_i[l];
      end
    end

    a_one_verdict :
    assert property (@(posedge clk) disable iff (!rst_n)
        verdict_i[l].valid && frame_locked_i[l] && !timing_i.flush |-> !held_q[l] || read_last);

    a_held_verdict_stays :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_q[l] && !timing_i.flush && !read_last && !(verdict_i[l].valid && frame_locked_i[l])
        |=> held_q[l] && $stable(
        held_good_q[l]
    ) && $stable(
        held_locked_q[l]
    ));

    a_dropped_verdict_unlocked :
    assert property (@(posedge clk) disable iff (!rst_n)
        verdict_i[l].valid && read_slot.valid && !verdict_current && !timing_i.flush |->
        !frame_locked_i[l]);
  end

  // PLAYED LANES
  // A played lane takes its words and verdict from the monitor and counts as locked for the
  // crossing flags. The live verdict hold above still drops at word 8 as usual.
  logic [NUM_LANES-1:0] played;
  logic [NUM_LANES-1:0] final_good;
  logic [NUM_LANES-1:0] final_unlocked;
  logic [NUM_LANES-1:0] final_bad;

  assign played = play_i.active;
  assign final_good = (read_good & ~played) | (play_i.good & played & ~read_mask);
  assign final_unlocked = ~read_mask & ~read_locked & ~played;
  assign final_bad = (read_locked & ~read_good & ~played) | (played & ~play_i.good & ~read_mask);

  // RELEASE REGISTERS
  rel_t release_d;
  rel_t release_q [CFG.align_stages];

  always_comb begin
    release_d       = '0;
    release_d.valid = read_slot.valid & ~timing_i.flush;
    release_d.word  = read_slot.word;
    release_d.tag   = read_slot.crossing;
    if (read_slot.word != LAST_WORD) begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        release_d.data[l] = played[l] ? play_i.data[l] : buffer_q[l][read_slot.word[BUF_IDX_W-1:0]];
      end
    end else begin
      release_d.lane_good = final_good;
      release_d.unlocked  = |final_unlocked;
      release_d.bad_frame = |final_bad;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < CFG.align_stages; k++) begin
        release_q[k] <= '0;
      end
    end else begin
      release_q[0] <= release_d;
      for (int unsigned k = 1; k < CFG.align_stages; k++) begin
        release_q[k]       <= release_q[k-1];
        release_q[k].valid <= release_q[k-1].valid & ~timing_i.flush;
      end
    end
  end

  assign release_o = release_q[CFG.align_stages-1];

  // LOCK STATE
  logic lock_lost_any;
  logic lock_lost_q;

  always_comb begin
    lock_lost_any = 1'b0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      lock_lost_any = lock_lost_any | lane_lock_lost_i[l];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_lost_q <= 1'b0;
    end else begin
      lock_lost_q <= lock_lost_any;
    end
  end

  assign lock_lost_o = lock_lost_q;

  // ASSERTIONS
  a_timing_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      timing_i.running |-> timing_i.crossing < timing_i.orbit_len);

  a_resync_running :
  assert property (@(posedge clk) disable iff (!rst_n) timing_i.resync |-> timing_i.running);

  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_d.valid && release_d.word != LAST_WORD |=>
      timing_i.flush || !release_d.valid ||
      (release_d.word == $past(
      release_d.word
  ) + 1'b1 && release_d.tag == $past(
      release_d.tag
  )));

  a_release_word_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_d.valid |-> release_d.word <= LAST_WORD);

  a_good_unmasked :
  assert property (@(posedge clk) disable iff (!rst_n) read_last |-> (read_good & read_mask) == '0);

  a_play_known :
  assert property (@(posedge clk) disable iff (!rst_n) read_slot.valid |-> !$isunknown(played));

  // The monitor plays whole crossings, so the played set holds over the nine words
  a_play_whole_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_slot.valid && read_slot.word != LAST_WORD && !timing_i.flush |=>
      timing_i.flush || !read_slot.valid || played == $past(
      played
  ));

  a_played_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_last |-> ((final_good ^ play_i.good) & played & ~read_mask) == '0);

  a_released_good_unmasked :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_last |-> (final_good & read_mask) == '0);

  a_played_counts_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_last && ((~read_mask & ~read_locked & ~played) == '0) |-> !release_d.unlocked);

  a_played_bad_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_last && ((played & ~play_i.good & ~read_mask) != '0) |-> release_d.bad_frame);

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_play_check
    a_played_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_slot.valid && read_slot.word != LAST_WORD && played[l] |->
        release_d.data[l] == play_i.data[l]);
  end

endmodule
