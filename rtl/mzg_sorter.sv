// Keeps the twelve highest passing candidates of each crossing in 3x3 ET order.
module mzg_sorter
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter type req_t = mzg_score_t,
    parameter type rsp_t = mzg_sorted_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  mzg_timing_t               timing_i,
    input  req_t                      score_i  [NUM_QUADS],
    input  logic        [ NUM_WP-1:0] wp_mask_i,
    input  logic        [SPLIT_W-1:0] slots_i,
    output rsp_t                      sorted_o
);

  localparam int unsigned CORE_STAGES = 3;
  localparam int unsigned PAD_STAGES = (CFG.sorter_stages > CORE_STAGES) ?
      CFG.sorter_stages - CORE_STAGES : 0;
  localparam int unsigned POS_W = ETA_W + PHI_W;
  localparam int unsigned KEY_W = 1 + OBJ_ET_W + POS_W;
  localparam int unsigned ARRIVALS = NUM_QUADS;
  localparam int unsigned LIST_LEN = NUM_OBJECTS;
  localparam int unsigned ARRIVAL_RANK_W = $clog2(ARRIVALS);
  localparam int unsigned SHIFT_NEW_W = $clog2(LIST_LEN + 1);
  localparam int unsigned SHIFT_HELD_W = $clog2(ARRIVALS + 1);
  localparam int unsigned ARRIVAL_CNT_W = $clog2(ARRIVALS + 1);
  localparam int unsigned MAX_PASS = NUM_QUADS * CFG.seeds_per_quad;
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(CFG.seeds_per_quad - 1);
  localparam int unsigned ARRIVAL_OFFSET = FRAME_WORDS - 1 + cluster_event_delay(CFG)
      + CFG.feature_stages + CFG.tree_stages;

  if (CFG.sorter_stages < CORE_STAGES) begin : g_stage_check
    $error(
        "mzg_sorter needs at least %0d stages, CFG.sorter_stages is %0d",
        CORE_STAGES,
        CFG.sorter_stages
    );
  end

  if (MAX_PASS >= (1 << PASS_CNT_W)) begin : g_count_check
    $error("pass count of %0d candidates does not fit PASS_CNT_W", MAX_PASS);
  end

  // Larger key sorts first, ties in 3x3 ET go to the lower eta*32+phi
  function automatic logic [KEY_W-1:0] sort_key(logic valid, logic [OBJ_ET_W-1:0] et3,
                                                logic [ETA_W-1:0] eta, logic [PHI_W-1:0] phi);
    return valid ? {1'b1, et3, ~{eta, phi}} : '0;
  endfunction

  // SELECTION OF THE CROSSING
  // Slot 0 of crossing N arrives ARRIVAL_OFFSET cycles after P(N) + ALIGN_DEPTH.
  typedef struct packed {
    logic [NUM_WP-1:0]  wp_mask;
    logic [SPLIT_W-1:0] slots;
  } select_t;

  select_t             select_in;
  select_t             crossing_select;
  logic    [TAG_W-1:0] select_crossing;

  assign select_in = '{wp_mask: wp_mask_i, slots: slots_i};

  mzg_crossing_sample #(
      .value_t(select_t),
      .OFFSET (ARRIVAL_OFFSET)
  ) u_select (
      .clk       (clk),
      .rst_n     (rst_n),
      .timing_i  (timing_i),
      .value_i   (select_in),
      .value_o   (crossing_select),
      .crossing_o(select_crossing)
  );

  // INPUT SAMPLING
  logic                 first_slot;
  logic    [SLOT_W-1:0] arrival_slot;
  logic                 last_slot;
  logic                 arrival_active;
  logic                 in_crossing_q;
  select_t              select_q;
  select_t              select_now;

  assign arrival_active = score_i[0].active;
  assign arrival_slot = score_i[0].slot;
  assign first_slot = arrival_active && (score_i[0].slot == '0);
  assign last_slot = arrival_active && (score_i[0].slot == LAST_SLOT);
  assign select_now = first_slot ? crossing_select : select_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= '0;
    end else if (first_slot) begin
      select_q <= crossing_select;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_crossing_q <= 1'b0;
    end else if (timing_i.flush || last_slot) begin
      in_crossing_q <= 1'b0;
    end else if (first_slot) begin
      in_crossing_q <= 1'b1;
    end
  end

  // PRESORT OF THE FOUR ARRIVALS
  mzg_object_t [     ARRIVALS-1:0]                     arrival;
  logic        [     ARRIVALS-1:0][         KEY_W-1:0] arrival_key;
  logic        [     ARRIVALS-1:0][ARRIVAL_RANK_W-1:0] arrival_rank;
  logic        [     ARRIVALS-1:0]                     arrival_pass;
  mzg_object_t [     ARRIVALS-1:0]                     presorted;
  logic        [ARRIVAL_CNT_W-1:0]                     arrival_count;
  logic                                                arrival_take;

  assign arrival_take = first_slot || (arrival_active && in_crossing_q);

  always_comb begin
    for (int unsigned j = 0; j < ARRIVALS; j++) begin
      arrival_pass[j] = arrival_take && score_i[j].valid && !score_i[j].bank_invalid
          && ((score_i[j].wp_pass & select_now.wp_mask) != '0);
      arrival[j].valid = arrival_pass[j];
      arrival[j].quality = arrival_pass[j] && score_i[j].quality;
      arrival[j].wp_pass = arrival_pass[j] ? score_i[j].wp_pass : '0;
      arrival[j].phi = arrival_pass[j] ? score_i[j].phi : '0;
      arrival[j].eta = arrival_pass[j] ? score_i[j].eta : '0;
      arrival[j].et3 = arrival_pass[j] ? score_i[j].et3 : '0;
      arrival_key[j] = sort_key(arrival[j].valid, arrival[j].et3, arrival[j].eta, arrival[j].phi);
    end
  end

  // Rank by counting the arrivals that sort ahead, equal keys keep engine order
  always_comb begin
    for (int unsigned j = 0; j < ARRIVALS; j++) begin
      arrival_rank[j] = '0;
      for (int unsigned k = 0; k < ARRIVALS; k++) begin
        if (k != j) begin
          if ((arrival_key[k] > arrival_key[j]) || ((k < j) && (arrival_key[k] == arrival_key[j])))
          begin
            arrival_rank[j] = arrival_rank[j] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    presorted = '0;
    arrival_count = '0;
    for (int unsigned r = 0; r < ARRIVALS; r++) begin
      for (int unsigned j = 0; j < ARRIVALS; j++) begin
        if (arrival_rank[j] == ARRIVAL_RANK_W'(r)) begin
          presorted[r] = presorted[r] | arrival[j];
        end
      end
    end
    for (int unsigned j = 0; j < ARRIVALS; j++) begin
      arrival_count = arrival_count + ARRIVAL_CNT_W'(arrival_pass[j]);
    end
  end

  mzg_object_t [     ARRIVALS-1:0] pre_q;
  logic                            pre_valid_q;
  logic                            pre_first_q;
  logic                            pre_last_q;
  logic        [ARRIVAL_CNT_W-1:0] pre_count_q;
  logic        [        TAG_W-1:0] pre_tag_q;
  logic                            pre_bank_q;
  logic                            pre_bank_invalid_q;
  logic        [      SPLIT_W-1:0] pre_slots_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_valid_q <= 1'b0;
      pre_first_q <= 1'b0;
      pre_last_q  <= 1'b0;
    end else if (timing_i.flush) begin
      pre_valid_q <= 1'b0;
      pre_first_q <= 1'b0;
      pre_last_q  <= 1'b0;
    end else begin
      pre_valid_q <= arrival_take;
      pre_first_q <= first_slot;
      pre_last_q  <= arrival_take && last_slot;
    end
  end

  always_ff @(posedge clk) begin
    pre_q <= presorted;
    pre_count_q <= arrival_count;
    pre_tag_q <= score_i[0].tag;
    pre_bank_q <= score_i[0].bank;
    pre_bank_invalid_q <= score_i[0].bank_invalid;
    pre_slots_q <= select_now.slots;
  end

  // MERGE INTO THE HELD LIST
  // This is the one loop of the datapath. Every entry finds its new place by counting the
  // entries that beat it, so the path is one compare, a small count and a one-hot select.
  mzg_object_t [  LIST_LEN-1:0]                   list_q;
  mzg_object_t [  LIST_LEN-1:0]                   held;
  mzg_object_t [  LIST_LEN-1:0]                   merged;
  logic        [  ARRIVALS-1:0][    LIST_LEN-1:0] beats;
  logic        [  LIST_LEN-1:0][SHIFT_HELD_W-1:0] held_shift;
  logic        [  ARRIVALS-1:0][ SHIFT_NEW_W-1:0] new_shift;
  logic                                           list_last_q;
  logic        [PASS_CNT_W-1:0]                   count_q;
  logic        [     TAG_W-1:0]                   list_tag_q;
  logic                                           list_bank_q;
  logic                                           list_bank_invalid_q;
  logic        [   SPLIT_W-1:0]                   list_slots_q;

  always_comb begin
    held = list_q;
    if (pre_first_q) begin
      held = '0;
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < ARRIVALS; j++) begin
      for (int unsigned i = 0; i < LIST_LEN; i++) begin
        beats[j][i] = sort_key(pre_q[j].valid, pre_q[j].et3, pre_q[j].eta, pre_q[j].phi) >
            sort_key(held[i].valid, held[i].et3, held[i].eta, held[i].phi);
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < LIST_LEN; i++) begin
      held_shift[i] = '0;
      for (int unsigned j = 0; j < ARRIVALS; j++) begin
        held_shift[i] = held_shift[i] + SHIFT_HELD_W'(beats[j][i]);
      end
    end
    for (int unsigned j = 0; j < ARRIVALS; j++) begin
      new_shift[j] = '0;
      for (int unsigned i = 0; i < LIST_LEN; i++) begin
        new_shift[j] = new_shift[j] + SHIFT_NEW_W'(!beats[j][i]);
      end
    end
  end

  // Held entry i can only move down to i+4, arrival j only to j+12
  always_comb begin
    merged = '0;
    for (int unsigned p = 0; p < LIST_LEN; p++) begin
      for (int unsigned i = 0; i <= p; i++) begin
        if ((p - i <= ARRIVALS) && (held_shift[i] == SHIFT_HELD_W'(p - i))) begin
          merged[p] = merged[p] | held[i];
        end
      end
      for (int unsigned j = 0; j < ARRIVALS; j++) begin
        if ((j <= p) && (new_shift[j] == SHIFT_NEW_W'(p - j))) begin
          merged[p] = merged[p] | pre_q[j];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_last_q <= 1'b0;
    end else if (timing_i.flush) begin
      list_last_q <= 1'b0;
    end else begin
      list_last_q <= pre_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pre_valid_q) begin
      list_q  <= merged;
      count_q <= pre_first_q ? PASS_CNT_W'(pre_count_q) : count_q + PASS_CNT_W'(pre_count_q);
    end
    if (pre_first_q) begin
      list_tag_q <= pre_tag_q;
      list_bank_q <= pre_bank_q;
      list_bank_invalid_q <= pre_bank_invalid_q;
      list_slots_q <= pre_slots_q;
    end
  end

  // OUTPUT REGISTER
  logic out_valid_q  [PAD_STAGES+1];
  rsp_t out_payload_q[PAD_STAGES+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q[0] <= 1'b0;
    end else begin
      out_valid_q[0] <= list_last_q && !timing_i.flush;
    end
  end

  always_ff @(posedge clk) begin
    if (list_last_q) begin
      out_payload_q[0].valid <= 1'b1;
      out_payload_q[0].tag <= list_tag_q;
      out_payload_q[0].objects <= list_q;
      out_payload_q[0].pass_count <= count_q;
      out_payload_q[0].overflow <= count_q > PASS_CNT_W'(list_slots_q);
      out_payload_q[0].slots <= list_slots_q;
      out_payload_q[0].bank <= list_bank_q;
      out_payload_q[0].bank_invalid <= list_bank_invalid_q;
    end
  end

  // PADDING STAGES
  for (genvar s = 0; s < PAD_STAGES; s++) begin : g_pad
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid_q[s+1] <= 1'b0;
      end else begin
        out_valid_q[s+1] <= out_valid_q[s] && !timing_i.flush;
      end
    end

    always_ff @(posedge clk) begin
      out_payload_q[s+1] <= out_payload_q[s];
    end
  end

  always_comb begin
    sorted_o = out_payload_q[PAD_STAGES];
    sorted_o.valid = out_valid_q[PAD_STAGES];
  end

  // Slot that must follow the one now arriving, for the ordering check
  logic [SLOT_W-1:0] slot_after_q;

  always_ff @(posedge clk) begin
    slot_after_q <= arrival_slot + 1'b1;
  end

  logic [LIST_LEN-1:0][KEY_W-1:0] list_key;

  always_comb begin
    for (int unsigned i = 0; i < LIST_LEN; i++) begin
      list_key[i] = sort_key(list_q[i].valid, list_q[i].et3, list_q[i].eta, list_q[i].phi);
    end
  end

  logic unused_timing;
  assign unused_timing = ^{timing_i.phase, timing_i.crossing, timing_i.crossing_start,
                           timing_i.orbit_len, timing_i.align_depth, timing_i.resync};

  // ASSERTIONS
  for (genvar q = 1; q < NUM_QUADS; q++) begin : g_lockstep
    a_engines_lockstep :
    assert property (@(posedge clk) disable iff (!rst_n)
        score_i[q].active == score_i[0].active
        && (!score_i[0].active || (score_i[q].slot == score_i[0].slot
                                   && score_i[q].tag == score_i[0].tag
                                   && score_i[q].bank == score_i[0].bank)));
  end

  a_select_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_slot && !timing_i.flush |-> select_crossing == score_i[0].tag)
  else $error("working point mask and slots taken for another crossing than the arriving one");

  a_slots_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      arrival_active && !first_slot |-> in_crossing_q);

  a_slot_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      arrival_active && !last_slot && !timing_i.flush
      |=> timing_i.flush || (arrival_active && arrival_slot == slot_after_q));

  a_arrivals_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) arrival_active |-> timing_i.running);

  a_sorted_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sorted_o.valid |=> !sorted_o.valid);

  a_pass_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      sorted_o.valid |-> sorted_o.pass_count <= PASS_CNT_W'(MAX_PASS));

  for (genvar i = 0; i < LIST_LEN - 1; i++) begin : g_list_order
    a_list_ordered :
    assert property (@(posedge clk) disable iff (!rst_n)
        list_last_q |-> (list_key[i] > list_key[i+1]) || (list_q[i+1] == '0));
  end

  for (genvar i = 0; i < LIST_LEN; i++) begin : g_list_fill
    a_list_fill :
    assert property (@(posedge clk) disable iff (!rst_n)
        list_last_q |-> list_q[i].valid == (int'(count_q) > i));
  end

endmodule
