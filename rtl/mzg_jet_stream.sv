// Row-group stream of the jet grid: phi pass, group buffer, window maxima and seed columns.
module mzg_jet_stream
  import mzg_pkg::*;
  import mzg_jet_pkg::*;
#(
    parameter type req_t = mzg_cluster_t,
    parameter type rsp_t = jet_batch_t
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          flush_i,
    input  req_t          cluster_i,
    input  jet_crossing_t crossing_i,  // registers of the event's crossing
    output rsp_t          batch_o
);

  // Buffer slot that holds the finishing group F in each vertical stage
  localparam int unsigned MAX_SLOT = 2;
  localparam int unsigned SEED_SLOT = 3;
  localparam int unsigned SELECT_SLOT = 4;
  localparam int unsigned SPAN_ROWS = CORE_ROWS;  // window rows of the three rows of F
  localparam int unsigned COMMON_LOW = GROUP_ROWS - 1;  // span rows in every window of F
  localparam int unsigned COMMON_HIGH = 2 * JET_HALF;
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(GROUPS - 1);

  // The slot arithmetic below is written for groups of three rows and the 9 by 9 window
  if (GROUP_ROWS != 3 || JET_HALF != 4 || JET_STRIP_FAR != 7 || PHI_COLS % BLOCK_COLS != 0)
  begin : g_geometry_check
    $error("mzg_jet_stream is laid out for three-row groups, a 9 by 9 window and 4-column blocks");
  end

  function automatic logic [ROW_KEY_W-1:0] row_max(logic [ROW_KEY_W-1:0] a,
                                                   logic [ROW_KEY_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [SPAN_KEY_W-1:0] span_max(logic [SPAN_KEY_W-1:0] a,
                                                     logic [SPAN_KEY_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // Buffer slot and row of span row j when F sits in slot `finish`, for a span starting
  // `below` rows under F
  function automatic int slot_of(int finish, int below, int j);
    return (int'(GROUP_ROWS) * finish + below + int'(GROUP_ROWS) - 1 - j) / int'(GROUP_ROWS);
  endfunction

  function automatic int row_of(int finish, int below, int j);
    return j - below - int'(GROUP_ROWS) * (finish - slot_of(finish, below, j));
  endfunction

  // STREAM CONTROL
  logic                        take;
  logic                        stream_q;
  logic          [GROUP_W-1:0] group_q;
  logic          [  SEQ_W-1:0] seq_q;
  jet_crossing_t               crossing_q;

  assign take = cluster_i.valid && !flush_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_q   <= 1'b0;
      group_q    <= '0;
      seq_q      <= '0;
      crossing_q <= '0;
    end else if (flush_i) begin
      stream_q <= 1'b0;
      group_q  <= '0;
    end else if (take) begin
      stream_q   <= 1'b1;
      group_q    <= '0;
      seq_q      <= seq_q + 1'b1;
      crossing_q <= crossing_i;
    end else if (stream_q) begin
      stream_q <= group_q != LAST_GROUP;
      group_q  <= group_q + 1'b1;
    end
  end

  // SNAPSHOT
  // The cluster finder replaces its grid four cycles after the event, so the ET is copied
  // and then shifted down one group a cycle.
  logic [ETA_ROWS-1:0][PHI_COLS-1:0][CAL_ET_W-1:0] snapshot_q;

  always_ff @(posedge clk) begin
    if (take) begin
      for (int unsigned r = 0; r < ETA_ROWS; r++) begin
        for (int unsigned c = 0; c < PHI_COLS; c++) begin
          snapshot_q[r][c] <= cluster_i.grid[r][c].et;
        end
      end
    end else if (stream_q) begin
      for (int unsigned r = 0; r < ETA_ROWS - GROUP_ROWS; r++) begin
        snapshot_q[r] <= snapshot_q[r+GROUP_ROWS];
      end
    end
  end

  // PHI PASS, FIRST HALF
  logic [GROUP_ROWS-1:0][PHI_COLS-1:0][ROW_KEY_W-1:0] tower_key;
  logic [GROUP_ROWS-1:0][PHI_COLS-1:0][ROW_KEY_W-1:0] pair_max;
  logic [GROUP_ROWS-1:0][PHI_COLS-1:0][ROW_KEY_W-1:0] quad_max;
  logic [GROUP_ROWS-1:0][PHI_COLS-1:0][ TRIPLE_W-1:0] triple;

  always_comb begin
    for (int unsigned i = 0; i < GROUP_ROWS; i++) begin
      for (int unsigned c = 0; c < PHI_COLS; c++) begin
        tower_key[i][c] = {snapshot_q[i][c], ~PHI_W'(c)};
      end
      for (int unsigned c = 0; c < PHI_COLS; c++) begin
        pair_max[i][c] = row_max(tower_key[i][c], tower_key[i][(c+1)%PHI_COLS]);
        triple[i][c] = TRIPLE_W'(snapshot_q[i][c]) + TRIPLE_W'(snapshot_q[i][(c+1)%PHI_COLS])
            + TRIPLE_W'(snapshot_q[i][(c+2)%PHI_COLS]);
      end
      for (int unsigned c = 0; c < PHI_COLS; c++) begin
        quad_max[i][c] = row_max(pair_max[i][c], pair_max[i][(c+2)%PHI_COLS]);
      end
    end
  end

  jet_group_t                                               front_group_q;
  logic       [GROUP_ROWS-1:0][PHI_COLS-1:0][ CAL_ET_W-1:0] front_et_q;
  logic       [GROUP_ROWS-1:0][PHI_COLS-1:0][ROW_KEY_W-1:0] front_quad_q;
  logic       [GROUP_ROWS-1:0][PHI_COLS-1:0][ TRIPLE_W-1:0] front_triple_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_group_q <= '0;
    end else begin
      front_group_q.valid    <= stream_q && !flush_i;
      front_group_q.seq      <= seq_q;
      front_group_q.group    <= group_q;
      front_group_q.crossing <= crossing_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < GROUP_ROWS; i++) begin
      front_et_q[i] <= snapshot_q[i];
    end
    front_quad_q   <= quad_max;
    front_triple_q <= triple;
  end

  // PHI PASS, SECOND HALF
  jet_towers_t                                               towers;
  logic        [GROUP_ROWS-1:0][PHI_COLS-1:0][ROW_KEY_W-1:0] front_key;
  logic        [GROUP_ROWS-1:0][PHI_COLS-1:0][ROW_KEY_W-1:0] oct_max;

  always_comb begin
    for (int unsigned i = 0; i < GROUP_ROWS; i++) begin
      for (int unsigned c = 0; c < PHI_COLS; c++) begin
        front_key[i][c] = {front_et_q[i][c], ~PHI_W'(c)};
        oct_max[i][c]   = row_max(front_quad_q[i][c], front_quad_q[i][(c+4)%PHI_COLS]);
      end
      for (int unsigned c = 0; c < PHI_COLS; c++) begin
        towers[i][c].row_max = row_max(oct_max[i][(c+PHI_COLS-JET_HALF)%PHI_COLS],
                                       front_key[i][(c+JET_HALF)%PHI_COLS]);
        towers[i][c].window = ROW_SUM_W'(front_triple_q[i][(c+PHI_COLS-JET_HALF)%PHI_COLS])
            + ROW_SUM_W'(front_triple_q[i][(c+PHI_COLS-1)%PHI_COLS])
            + ROW_SUM_W'(front_triple_q[i][(c+2)%PHI_COLS]);
        towers[i][c].triple = front_triple_q[i][c];
      end
    end
  end

  // GROUP BUFFER
  // Every slot shifts every cycle, idle cycles included, so group F always sits in slot s
  // exactly s cycles after it entered. A slot is read only for its own crossing, which is
  // what makes rows beyond the grid edges read as zero.
  jet_group_t  [SLOTS-1:0] slot_group_q;
  jet_towers_t             slot_towers_q[SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_group_q <= '0;
    end else if (flush_i) begin
      slot_group_q <= '0;
    end else begin
      slot_group_q[0] <= front_group_q;
      for (int unsigned s = 1; s < SLOTS; s++) begin
        slot_group_q[s] <= slot_group_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    slot_towers_q[0] <= towers;
    for (int unsigned s = 1; s < SLOTS; s++) begin
      slot_towers_q[s] <= slot_towers_q[s-1];
    end
  end

  // SLOT USE
  // Whether each slot belongs to the crossing of F is decided one cycle ahead, from the slots
  // before they shift, so the masks leave flops. The maximum keeps one copy of its masks for
  // each column, which holds the load of a copy to three rows of keys, and the copies carry
  // keep because synthesis would join them otherwise.
  jet_group_t [   SLOTS-1:0]            next_group;
  logic       [   SLOTS-1:0]            max_use;
  (* keep *)logic       [PHI_COLS-1:0][SLOTS-1:0] max_use_q;
  logic       [   SLOTS-1:0]            select_use_q;

  always_comb begin
    next_group[0] = front_group_q;
    for (int unsigned s = 1; s < SLOTS; s++) begin
      next_group[s] = slot_group_q[s-1];
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      max_use[s] = !flush_i && next_group[s].valid && next_group[MAX_SLOT].valid
          && (next_group[s].seq == next_group[MAX_SLOT].seq);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_use_q    <= '0;
      select_use_q <= '0;
    end else begin
      for (int unsigned c = 0; c < PHI_COLS; c++) begin
        max_use_q[c] <= max_use;
      end
      for (int unsigned s = 0; s < SLOTS; s++) begin
        select_use_q[s] <= !flush_i && next_group[s].valid && next_group[SELECT_SLOT].valid
            && (next_group[s].seq == next_group[SELECT_SLOT].seq);
      end
    end
  end

  // ETA PASS OF THE MAXIMUM, FIRST HALF
  // Span row j is row 3F-4+j. Its key carries ~j in place of ~eta, which orders the rows of
  // the span as eta does. A slot of another crossing reads as key zero. F's own slot needs no
  // mask, because its result is dropped when F is not valid, and the rows of one slot are
  // compared before their mask is applied, which takes the mask's load off the compare path.
  localparam int LOW_SLOT = slot_of(MAX_SLOT, JET_HALF, COMMON_LOW);
  localparam int HIGH_SLOT = slot_of(MAX_SLOT, JET_HALF, COMMON_HIGH);
  localparam int BOTTOM_SLOT = slot_of(MAX_SLOT, JET_HALF, 0);
  localparam int TOP_SLOT = slot_of(MAX_SLOT, JET_HALF, SPAN_ROWS - 1);

  localparam int NEXT_LOW_SLOT = slot_of(MAX_SLOT, JET_HALF, 1);
  localparam int INNER_LOW_SLOT = slot_of(MAX_SLOT, JET_HALF, COMMON_LOW + 1);
  localparam int FIRST_OWN_SLOT = slot_of(MAX_SLOT, JET_HALF, COMMON_LOW + 2);
  localparam int LAST_OWN_SLOT = slot_of(MAX_SLOT, JET_HALF, COMMON_LOW + 4);
  localparam int INNER_HIGH_SLOT = slot_of(MAX_SLOT, JET_HALF, COMMON_HIGH - 1);
  localparam int NEXT_HIGH_SLOT = slot_of(MAX_SLOT, JET_HALF, COMMON_HIGH + 1);

  if (NEXT_LOW_SLOT != LOW_SLOT || INNER_LOW_SLOT != LOW_SLOT || FIRST_OWN_SLOT != MAX_SLOT
      || LAST_OWN_SLOT != MAX_SLOT || INNER_HIGH_SLOT != HIGH_SLOT || NEXT_HIGH_SLOT != HIGH_SLOT)
  begin : g_span_check
    $error("span rows of the maximum do not fall on the slots the masks assume");
  end

  logic [SPAN_ROWS-1:0][PHI_COLS-1:0][SPAN_KEY_W-1:0] span_key;

  for (genvar j = 0; j < SPAN_ROWS; j++) begin : g_span
    localparam int SLOT = slot_of(MAX_SLOT, JET_HALF, j);
    localparam int ROW = row_of(MAX_SLOT, JET_HALF, j);
    for (genvar c = 0; c < PHI_COLS; c++) begin : g_col
      logic [ROW_KEY_W-1:0] key;
      assign key = slot_towers_q[SLOT][ROW][c].row_max;
      assign span_key[j][c] = {key[ROW_KEY_W-1:PHI_W], ~REL_W'(j), key[PHI_W-1:0]};
    end
  end

  logic [  PHI_COLS-1:0][SPAN_KEY_W-1:0]                 low_max;
  logic [  PHI_COLS-1:0][SPAN_KEY_W-1:0]                 high_max;
  logic [GROUP_ROWS-1:0][  PHI_COLS-1:0][SPAN_KEY_W-1:0] extra_max;

  always_comb begin
    logic [SPAN_KEY_W-1:0] below;
    logic [SPAN_KEY_W-1:0] middle;
    logic [SPAN_KEY_W-1:0] above;
    logic [SPAN_KEY_W-1:0] bottom;
    logic [SPAN_KEY_W-1:0] next_below;
    logic [SPAN_KEY_W-1:0] next_above;
    logic [SPAN_KEY_W-1:0] top;
    for (int unsigned c = 0; c < PHI_COLS; c++) begin
      below = span_max(span_key[COMMON_LOW][c], span_key[COMMON_LOW+1][c]);
      above = span_max(span_key[COMMON_HIGH-1][c], span_key[COMMON_HIGH][c]);
      middle = span_max(span_key[COMMON_LOW+2][c], span_key[COMMON_LOW+3][c]);
      low_max[c] = span_max(max_use_q[c][LOW_SLOT] ? below : '0, middle);
      high_max[c] = span_max(span_key[COMMON_LOW+4][c], max_use_q[c][HIGH_SLOT] ? above : '0);
      bottom = max_use_q[c][BOTTOM_SLOT] ? span_key[0][c] : '0;
      next_below = max_use_q[c][LOW_SLOT] ? span_key[1][c] : '0;
      next_above = max_use_q[c][HIGH_SLOT] ? span_key[COMMON_HIGH+1][c] : '0;
      top = max_use_q[c][TOP_SLOT] ? span_key[COMMON_HIGH+2][c] : '0;
      extra_max[0][c] = span_max(bottom, next_below);
      extra_max[1][c] = span_max(next_below, next_above);
      extra_max[2][c] = span_max(next_above, top);
    end
  end

  jet_group_t                                                  max_group_q;
  logic       [  PHI_COLS-1:0][SPAN_KEY_W-1:0]                 low_q;
  logic       [  PHI_COLS-1:0][SPAN_KEY_W-1:0]                 high_q;
  logic       [GROUP_ROWS-1:0][  PHI_COLS-1:0][SPAN_KEY_W-1:0] extra_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_group_q <= '0;
    end else begin
      max_group_q       <= slot_group_q[MAX_SLOT];
      max_group_q.valid <= slot_group_q[MAX_SLOT].valid && !flush_i;
    end
  end

  always_ff @(posedge clk) begin
    low_q   <= low_max;
    high_q  <= high_max;
    extra_q <= extra_max;
  end

  // SEEDS
  // A tower is a seed when the window maximum sits at its own place and passes the threshold.
  // Its own span row lies in the low half for rows 0 and 1 of the group and in the high half
  // for row 2, so that half must hold the tower and beat the other half and both extra rows.
  // Keys of real rows differ, so no compare result is selected by another.
  logic [GROUP_ROWS-1:0][PHI_COLS-1:0] seed;

  always_comb begin
    logic low_wins;
    logic high_wins;
    logic low_passes;
    logic high_passes;
    for (int unsigned c = 0; c < PHI_COLS; c++) begin
      low_wins    = low_q[c] > high_q[c];
      high_wins   = high_q[c] > low_q[c];
      low_passes  = low_q[c][SPAN_KEY_W-1-:CAL_ET_W] >= max_group_q.crossing.seed_thr;
      high_passes = high_q[c][SPAN_KEY_W-1-:CAL_ET_W] >= max_group_q.crossing.seed_thr;
      for (int unsigned k = 0; k < GROUP_ROWS; k++) begin
        if (k + JET_HALF < COMMON_LOW + 4) begin
          seed[k][c] = low_wins && low_passes && (low_q[c] > extra_q[k][c])
              && (low_q[c][PHI_W+:REL_W] == ~REL_W'(k + JET_HALF))
              && (low_q[c][PHI_W-1:0] == ~PHI_W'(c));
        end else begin
          seed[k][c] = high_wins && high_passes && (high_q[c] > extra_q[k][c])
              && (high_q[c][PHI_W+:REL_W] == ~REL_W'(k + JET_HALF))
              && (high_q[c][PHI_W-1:0] == ~PHI_W'(c));
        end
      end
    end
  end

  jet_group_t                                seed_group_q;
  logic       [GROUP_ROWS-1:0][PHI_COLS-1:0] seed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_group_q <= '0;
    end else begin
      seed_group_q       <= max_group_q;
      seed_group_q.valid <= max_group_q.valid && !flush_i;
    end
  end

  always_ff @(posedge clk) begin
    seed_q <= seed;
  end

  // SEED COLUMNS
  // Window rows -7 to 9 and strip rows -4 to 6 of every column, masked to the crossing of F.
  jet_column_t [PHI_COLS-1:0] column;

  for (genvar w = 0; w < WIDE_ROWS; w++) begin : g_wide
    localparam int SLOT = slot_of(SELECT_SLOT, JET_STRIP_FAR, w);
    localparam int ROW = row_of(SELECT_SLOT, JET_STRIP_FAR, w);
    for (genvar c = 0; c < PHI_COLS; c++) begin : g_col
      assign column[c].window[w] = select_use_q[SLOT] ? slot_towers_q[SLOT][ROW][c].window : '0;
    end
  end

  for (genvar q = 0; q < CORE_ROWS; q++) begin : g_core
    localparam int SLOT = slot_of(SELECT_SLOT, JET_HALF, q);
    localparam int ROW = row_of(SELECT_SLOT, JET_HALF, q);
    for (genvar c = 0; c < PHI_COLS; c++) begin : g_col
      localparam int unsigned RIGHT = (c + JET_STRIP_NEAR) % PHI_COLS;
      localparam int unsigned LEFT = (c + PHI_COLS - JET_STRIP_FAR) % PHI_COLS;
      assign column[c].right[q] = select_use_q[SLOT] ? slot_towers_q[SLOT][ROW][RIGHT].triple : '0;
      assign column[c].left[q]  = select_use_q[SLOT] ? slot_towers_q[SLOT][ROW][LEFT].triple : '0;
    end
  end

  // One seed at most per block of 3 rows by 4 columns, picked by an AND-OR
  jet_cand_t [LANES-1:0] cand;

  always_comb begin
    logic [BLOCK_COLS-1:0] column_hit;
    for (int unsigned b = 0; b < LANES; b++) begin
      cand[b] = '0;
      column_hit = '0;
      for (int unsigned j = 0; j < BLOCK_COLS; j++) begin
        for (int unsigned k = 0; k < GROUP_ROWS; k++) begin
          if (seed_q[k][BLOCK_COLS*b+j]) begin
            column_hit[j] = 1'b1;
            cand[b].row   = cand[b].row | ROW_W'(k);
          end
        end
      end
      for (int unsigned j = 0; j < BLOCK_COLS; j++) begin
        if (column_hit[j]) begin
          cand[b].phi    = cand[b].phi | PHI_W'(BLOCK_COLS * b + j);
          cand[b].column = cand[b].column | column[BLOCK_COLS*b+j];
        end
      end
      cand[b].valid = column_hit != '0;
      cand[b].eta   = ETA_W'(GROUP_ROWS) * ETA_W'(seed_group_q.group) + ETA_W'(cand[b].row);
    end
  end

  logic                      batch_valid_q;
  logic                      batch_first_q;
  logic                      batch_last_q;
  jet_crossing_t             batch_crossing_q;
  jet_cand_t     [LANES-1:0] batch_cands_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      batch_valid_q <= 1'b0;
      batch_first_q <= 1'b0;
      batch_last_q  <= 1'b0;
    end else begin
      batch_valid_q <= seed_group_q.valid && !flush_i;
      batch_first_q <= seed_group_q.valid && !flush_i && (seed_group_q.group == '0);
      batch_last_q  <= seed_group_q.valid && !flush_i && (seed_group_q.group == LAST_GROUP);
    end
  end

  always_ff @(posedge clk) begin
    batch_crossing_q <= seed_group_q.crossing;
    batch_cands_q    <= cand;
  end

  always_comb begin
    batch_o          = '0;
    batch_o.valid    = batch_valid_q;
    batch_o.first    = batch_first_q;
    batch_o.last     = batch_last_q;
    batch_o.crossing = batch_crossing_q;
    batch_o.cands    = batch_cands_q;
  end

  logic [LANES-1:0] cand_valid_q;

  always_comb begin
    for (int unsigned b = 0; b < LANES; b++) begin
      cand_valid_q[b] = batch_cands_q[b].valid;
    end
  end

  // UNUSED INPUTS
  logic unused_inputs;

  assign unused_inputs = ^{
      cluster_i.tag,
      cluster_i.grid,
      cluster_i.seeds,
      cluster_i.overflow,
      cluster_i.unlocked,
      cluster_i.bad_frame
  };

  // ASSERTIONS
  // verilog_format: off
  default disable iff (!rst_n);

  a_event_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || flush_i)
      take |=> !cluster_i.valid [* FRAME_WORDS - 1])
  else $error("cluster events closer than one crossing");

  a_stream_done :
  assert property (@(posedge clk) take |-> !stream_q)
  else $error("cluster event while the previous crossing still streams");

  a_seed_in_step :
  assert property (@(posedge clk)
      max_group_q.valid |-> slot_group_q[SEED_SLOT].valid
      && slot_group_q[SEED_SLOT].seq == max_group_q.seq
      && slot_group_q[SEED_SLOT].group == max_group_q.group)
  else $error("window maxima and the slot behind them belong to different groups");

  a_select_in_step :
  assert property (@(posedge clk)
      seed_group_q.valid |-> slot_group_q[SELECT_SLOT].valid
      && slot_group_q[SELECT_SLOT].seq == seed_group_q.seq
      && slot_group_q[SELECT_SLOT].group == seed_group_q.group)
  else $error("seed bits and the selected slot belong to different groups");

  for (genvar s = 0; s < SLOTS; s++) begin : g_assert_slot
    a_max_use :
    assert property (@(posedge clk)
        max_use_q[0][s] == (slot_group_q[s].valid && slot_group_q[MAX_SLOT].valid
        && slot_group_q[s].seq == slot_group_q[MAX_SLOT].seq))
    else $error("registered use of slot %0d for the maximum is stale", s);

    a_select_use :
    assert property (@(posedge clk)
        select_use_q[s] == (slot_group_q[s].valid && slot_group_q[SELECT_SLOT].valid
        && slot_group_q[s].seq == slot_group_q[SELECT_SLOT].seq))
    else $error("registered use of slot %0d for the seed columns is stale", s);

    a_max_own_crossing :
    assert property (@(posedge clk)
        max_use_q[0][s] |-> slot_group_q[s].crossing.tag == slot_group_q[MAX_SLOT].crossing.tag
        && int'(slot_group_q[s].group) == int'(slot_group_q[MAX_SLOT].group) + MAX_SLOT - s)
    else $error("slot %0d read for the maximum of another crossing or group", s);

    a_select_own_crossing :
    assert property (@(posedge clk)
        select_use_q[s] |-> slot_group_q[s].crossing.tag == slot_group_q[SELECT_SLOT].crossing.tag
        && int'(slot_group_q[s].group) == int'(slot_group_q[SELECT_SLOT].group) + SELECT_SLOT - s)
    else $error("slot %0d read for the seed columns of another crossing or group", s);
  end

  // No two seeds of a group within five columns of each other, so one a block
  for (genvar k = 0; k < GROUP_ROWS; k++) begin : g_assert_row
    for (genvar c = 0; c < PHI_COLS; c++) begin : g_assert_col
      logic crowded;
      always_comb begin
        crowded = 1'b0;
        for (int unsigned other = 0; other < GROUP_ROWS; other++) begin
          for (int unsigned d = 0; d <= JET_HALF; d++) begin
            if ((d != 0 || other != k) && seed_q[other][(c+d)%PHI_COLS]) begin
              crowded = 1'b1;
            end
          end
        end
      end

      a_seeds_apart :
      assert property (@(posedge clk) seed_group_q.valid && seed_q[k][c] |-> !crowded)
      else $error("two seeds in one window near eta %0d phi %0d", 3 * seed_group_q.group + k, c);
    end
  end

  // Seeds of the two groups before, within four rows and four columns of a seed of this group
  function automatic logic crowded_by(logic [GROUP_ROWS-1:0][PHI_COLS-1:0] seeds,
                                      logic [GROUP_ROWS-1:0][PHI_COLS-1:0] earlier,
                                      int unsigned gap);
    logic crowded;
    crowded = 1'b0;
    for (int unsigned k = 0; k < GROUP_ROWS; k++) begin
      for (int unsigned other = 0; other < GROUP_ROWS; other++) begin
        if (gap + k <= JET_HALF + other) begin
          for (int unsigned c = 0; c < PHI_COLS; c++) begin
            for (int unsigned d = 0; d <= 2 * JET_HALF; d++) begin
              if (seeds[k][c] && earlier[other][(c+PHI_COLS+d-JET_HALF)%PHI_COLS]) begin
                crowded = 1'b1;
              end
            end
          end
        end
      end
    end
    return crowded;
  endfunction

  a_seeds_apart_across :
  assert property (@(posedge clk) disable iff (!rst_n || flush_i)
      seed_group_q.valid && seed_group_q.group != '0 |->
      !crowded_by(seed_q, $past(seed_q), GROUP_ROWS)
      && (seed_group_q.group == GROUP_W'(1) || !crowded_by(seed_q, $past(seed_q, 2), 2 * GROUP_ROWS)))
  else $error("seed of group %0d within a window of a seed of the groups before", seed_group_q.group);

  a_arrivals_bound :
  assert property (@(posedge clk)
      batch_valid_q |-> $countones(cand_valid_q) <= ARRIVALS)
  else $error("more seeds in three rows than the window rule allows");

  // verilog_format: on

endmodule
