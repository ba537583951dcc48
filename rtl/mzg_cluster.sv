// Grid assembly, lane gate, pileup subtraction and ranked seeds per quadrant.
module mzg_cluster
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter type req_t = mzg_cal_word_t,
    parameter type rsp_t = mzg_cluster_t,
    parameter type pu_t = mzg_pileup_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  mzg_timing_t                timing_i,
    input  req_t                       cal_i,
    input  pu_t                        pileup_i,    // ring offsets of the crossing
    input  logic        [CAL_ET_W-1:0] seed_thr_i,
    output rsp_t                       cluster_o
);

  // PARAMETERS
  localparam int unsigned SUBTRACT = CFG.subtract_stages;
  localparam int unsigned CORRECTED = SUBTRACT + 1;  // corrected snapshot
  localparam int unsigned SELECT = CORRECTED + 4;  // one-hot select
  localparam int unsigned STAGES = SUBTRACT + CFG.cluster_stages;  // cluster event
  localparam int unsigned KEEP = CFG.seeds_per_quad;
  localparam int unsigned ETA_PAIRS = ETA_ROWS / 2;
  localparam int unsigned PHI_PAIRS = QUAD_COLS / 2;
  localparam int unsigned BLOCKS = ETA_PAIRS * PHI_PAIRS;
  localparam int unsigned PAIRS = BLOCKS * (BLOCKS - 1) / 2;
  localparam int unsigned RANK_W = $clog2(BLOCKS);
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = (BLOCKS + GROUP - 1) / GROUP;
  localparam int unsigned GROUP_CNT_W = $clog2(GROUP + 1);
  localparam int unsigned FORWARD = 4;  // (eta+1, phi-1), (eta+1, phi), (eta+1, phi+1), (eta, phi+1)
  localparam logic [WORD_IDX_W-1:0] STATUS_WORD = WORD_IDX_W'(TOWER_WORDS);
  localparam logic [CAL_ET_W-1:0] MIN_THR = CAL_ET_W'(1);
  localparam int unsigned EVENT_OFFSET = release_offset(CFG) + CFG.calib_stages + FRAME_WORDS - 1;

  // The corrected snapshot is read in the cycle of the event, so the event may come at most
  // nine cycles after the snapshot loads, before the next crossing's replaces it.
  if (STAGES < SELECT || STAGES > SUBTRACT + FRAME_WORDS) begin : g_stage_check
    $error(
        "mzg_cluster needs %0d to %0d cluster stages, cluster_stages is %0d",
        SELECT - SUBTRACT,
        FRAME_WORDS,
        CFG.cluster_stages
    );
  end
  // The gated snapshot and the seed threshold hold for one crossing period and are still read
  // in the cycle after the subtraction, by the seed search and the assertions.
  if (SUBTRACT < 1 || SUBTRACT > FRAME_WORDS - 1) begin : g_subtract_check
    $error(
        "mzg_cluster needs 1 to %0d subtraction stages, subtract_stages is %0d",
        FRAME_WORDS - 1,
        SUBTRACT
    );
  end
  // The offsets of a crossing are held from pileup_stages after its released word 8 until the
  // next crossing's replace them, and the subtraction reads them calib_stages + SUBTRACT after.
  if (CFG.pileup_stages > CFG.calib_stages + SUBTRACT
      || CFG.calib_stages + SUBTRACT >= CFG.pileup_stages + FRAME_WORDS) begin : g_pileup_check
    $error(
        "offsets of pileup_stages %0d are not held when the subtraction reads them at %0d",
        CFG.pileup_stages,
        CFG.calib_stages + SUBTRACT
    );
  end
  if (KEEP < 1 || KEEP > MAX_SEEDS) begin : g_keep_check
    $error("seeds_per_quad is %0d, the event holds at most %0d", KEEP, MAX_SEEDS);
  end

  typedef mzg_ctower_t [ETA_ROWS-1:0] column_t;
  typedef mzg_ctower_t [ETA_ROWS-1:0][PHI_COLS-1:0] grid_t;
  typedef mzg_seed_t [NUM_QUADS-1:0][BLOCKS-1:0] block_set_t;
  typedef mzg_seed_t [NUM_QUADS-1:0][MAX_SEEDS-1:0] seed_set_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             unlocked;
    logic             bad_frame;
  } side_t;

  // Pair (i, j) with i < j, row by row
  function automatic int unsigned pair_index(int unsigned i, int unsigned j);
    return i * BLOCKS - (i * (i + 1)) / 2 + (j - i - 1);
  endfunction

  // Stage registers, numbered by the cycle after the status word
  logic      [       STAGES:1]                stage_valid_q;
  side_t     [       STAGES:1]                stage_side_q;
  seed_set_t [  STAGES:SELECT]                stage_seed_q;
  logic      [  STAGES:SELECT][NUM_QUADS-1:0] stage_overflow_q;

  // STAGE 0: ASSEMBLY BUFFER
  logic      [TOWER_WORDS-1:0]                words_seen_q;
  column_t   [   PHI_COLS-1:0]                assembly_q;
  logic                                       take_event;

  assign take_event = cal_i.valid && (cal_i.word == STATUS_WORD) && !timing_i.flush
      && (&words_seen_q);

  // A flush leaves a partial crossing behind, whose status word then makes no event.
  logic flushed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_q <= 1'b0;
    end else if (timing_i.flush) begin
      flushed_q <= 1'b1;
    end else if (cal_i.valid && cal_i.word == STATUS_WORD) begin
      flushed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_seen_q <= '0;
    end else if (timing_i.flush || (cal_i.valid && cal_i.word == STATUS_WORD)) begin
      words_seen_q <= '0;
    end else if (cal_i.valid) begin
      for (int unsigned j = 0; j < TOWER_WORDS; j++) begin
        if (cal_i.word == WORD_IDX_W'(j)) begin
          words_seen_q[j] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < TOWER_WORDS; j++) begin
      if (cal_i.valid && cal_i.word == WORD_IDX_W'(j)) begin
        for (int unsigned q = 0; q < NUM_QUADS; q++) begin
          assembly_q[QUAD_COLS*q+j] <= cal_i.towers[q];
        end
      end
    end
  end

  // SEED THRESHOLD OF THE CROSSING
  // The status word of crossing N arrives EVENT_OFFSET cycles after P(N) + ALIGN_DEPTH.
  logic [CAL_ET_W-1:0] crossing_thr;
  logic [   TAG_W-1:0] thr_crossing;

  mzg_crossing_sample #(
      .value_t(logic [CAL_ET_W-1:0]),
      .OFFSET (EVENT_OFFSET)
  ) u_seed_thr (
      .clk       (clk),
      .rst_n     (rst_n),
      .timing_i  (timing_i),
      .value_i   (seed_thr_i),
      .value_o   (crossing_thr),
      .crossing_o(thr_crossing)
  );

  // STAGE 1: GATED SNAPSHOT
  // The snapshot is held until the next crossing's status word.
  grid_t grid_q;
  logic [CAL_ET_W-1:0] seed_thr_q;

  always_ff @(posedge clk) begin
    if (take_event) begin
      for (int unsigned eta = 0; eta < ETA_ROWS; eta++) begin
        for (int unsigned phi = 0; phi < PHI_COLS; phi++) begin
          if (cal_i.lane_good[LANES_PER_QUAD*(phi/QUAD_COLS)+eta/2]) begin
            grid_q[eta][phi] <= assembly_q[phi][eta];
          end else begin
            grid_q[eta][phi]         <= '0;
            grid_q[eta][phi].quality <= QUAL_ZEROED;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_thr_q <= MIN_THR;
    end else if (take_event) begin
      seed_thr_q <= (crossing_thr == '0) ? MIN_THR : crossing_thr;
    end
  end

  // STAGE SUBTRACT + 1: PILEUP SUBTRACTION
  // The gated snapshot holds for a crossing period, so extra subtraction stages only delay
  // the load and need no copy of the towers. A saturated tower is kept at full scale.
  logic  subtract_load;
  grid_t corrected;
  grid_t corrected_q;

  assign subtract_load = stage_valid_q[SUBTRACT] && !timing_i.flush;

  always_comb begin
    for (int unsigned eta = 0; eta < ETA_ROWS; eta++) begin
      for (int unsigned phi = 0; phi < PHI_COLS; phi++) begin
        corrected[eta][phi] = grid_q[eta][phi];
        if (grid_q[eta][phi].et != '1) begin
          if (grid_q[eta][phi].et > CAL_ET_W'(pileup_i.offsets[eta])) begin
            corrected[eta][phi].et = grid_q[eta][phi].et - CAL_ET_W'(pileup_i.offsets[eta]);
          end else begin
            corrected[eta][phi].et = '0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (subtract_load) begin
      corrected_q <= corrected;
    end
  end

  // STAGE SUBTRACT + 2: LOCAL MAXIMA AND BLOCK WINNERS
  // Each neighbour pair is compared once. A tower needs strictly more than its forward
  // neighbours, and at least as much as the towers that have it as a forward neighbour.
  logic [ETA_ROWS-1:0][PHI_COLS-1:0][FORWARD-1:0] above;
  logic [ETA_ROWS-1:0][PHI_COLS-1:0] seed;

  for (genvar eta = 0; eta < ETA_ROWS; eta++) begin : g_eta
    for (genvar phi = 0; phi < PHI_COLS; phi++) begin : g_phi
      localparam int unsigned PHI_DOWN = (unsigned'(phi) + PHI_COLS - 1) % PHI_COLS;
      localparam int unsigned PHI_UP = (unsigned'(phi) + 1) % PHI_COLS;

      if (eta == ETA_ROWS - 1) begin : g_top
        assign above[eta][phi][0] = corrected_q[eta][phi].et != '0;
        assign above[eta][phi][1] = corrected_q[eta][phi].et != '0;
        assign above[eta][phi][2] = corrected_q[eta][phi].et != '0;
      end else begin : g_inner
        assign above[eta][phi][0] = corrected_q[eta][phi].et > corrected_q[eta+1][PHI_DOWN].et;
        assign above[eta][phi][1] = corrected_q[eta][phi].et > corrected_q[eta+1][phi].et;
        assign above[eta][phi][2] = corrected_q[eta][phi].et > corrected_q[eta+1][PHI_UP].et;
      end
      assign above[eta][phi][3] = corrected_q[eta][phi].et > corrected_q[eta][PHI_UP].et;

      if (eta == 0) begin : g_bottom
        assign seed[eta][phi] = (corrected_q[eta][phi].et >= seed_thr_q) && (&above[eta][phi])
            && !above[eta][PHI_DOWN][3];
      end else begin : g_middle
        assign seed[eta][phi] = (corrected_q[eta][phi].et >= seed_thr_q) && (&above[eta][phi])
            && !above[eta][PHI_DOWN][3] && !above[eta-1][PHI_UP][0]
            && !above[eta-1][phi][1] && !above[eta-1][PHI_DOWN][2];
      end
    end
  end

  // Adjacent towers are never both seeds, so an aligned 2x2 block holds at most one and an
  // AND-OR picks it. The blocks stay until the next crossing, because the select stage
  // reads them three cycles later.
  block_set_t block_winner;
  block_set_t block_q;

  always_comb begin
    block_winner = '0;
    for (int unsigned q = 0; q < NUM_QUADS; q++) begin
      for (int unsigned b = 0; b < BLOCKS; b++) begin
        for (int unsigned k = 0; k < 4; k++) begin
          if (seed[2*(b/PHI_PAIRS)+k/2][QUAD_COLS*q+2*(b%PHI_PAIRS)+k%2]) begin
            block_winner[q][b].valid = 1'b1;
            block_winner[q][b].eta = block_winner[q][b].eta | ETA_W'(2 * (b / PHI_PAIRS) + k / 2);
            block_winner[q][b].phi = block_winner[q][b].phi
                | PHI_W'(QUAD_COLS * q + 2 * (b % PHI_PAIRS) + k % 2);
            block_winner[q][b].et = block_winner[q][b].et
                | corrected_q[2*(b/PHI_PAIRS)+k/2][QUAD_COLS*q+2*(b%PHI_PAIRS)+k%2].et;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[CORRECTED]) begin
      block_q <= block_winner;
    end
  end

  // STAGE SUBTRACT + 3: ALL-PAIRS ORDER
  // order_q bit (i, j) says block i ranks ahead of block j, ties to the lower position.
  logic [NUM_QUADS-1:0][PAIRS-1:0] order_q;

  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < NUM_QUADS; q++) begin
      for (int unsigned i = 0; i < BLOCKS; i++) begin
        for (int unsigned j = i + 1; j < BLOCKS; j++) begin
          order_q[q][pair_index(i, j)] <= (block_q[q][i].et > block_q[q][j].et) ||
              ((block_q[q][i].et == block_q[q][j].et) &&
               ({block_q[q][i].eta, block_q[q][i].phi} < {block_q[q][j].eta, block_q[q][j].phi}));
        end
      end
    end
  end

  // STAGE SUBTRACT + 4: RANK BY POPCOUNT
  function automatic logic [RANK_W-1:0] popcount(logic [BLOCKS-1:0] bits);
    logic [GROUPS-1:0][GROUP_CNT_W-1:0] group_count;
    logic [RANK_W-1:0] total;
    group_count = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      for (int unsigned k = 0; k < GROUP; k++) begin
        if (GROUP * g + k < BLOCKS) begin
          group_count[g] = group_count[g] + GROUP_CNT_W'(bits[GROUP*g+k]);
        end
      end
    end
    total = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      total = total + RANK_W'(group_count[g]);
    end
    return total;
  endfunction

  logic [NUM_QUADS-1:0][BLOCKS-1:0][BLOCKS-1:0] ahead;
  logic [NUM_QUADS-1:0][BLOCKS-1:0][RANK_W-1:0] rank_q;

  always_comb begin
    for (int unsigned q = 0; q < NUM_QUADS; q++) begin
      for (int unsigned i = 0; i < BLOCKS; i++) begin
        for (int unsigned j = 0; j < BLOCKS; j++) begin
          if (j < i) begin
            ahead[q][i][j] = block_q[q][j].valid && order_q[q][pair_index(j, i)];
          end else if (j > i) begin
            ahead[q][i][j] = block_q[q][j].valid && !order_q[q][pair_index(i, j)];
          end else begin
            ahead[q][i][j] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < NUM_QUADS; q++) begin
      for (int unsigned i = 0; i < BLOCKS; i++) begin
        rank_q[q][i] <= popcount(ahead[q][i]);
      end
    end
  end

  // STAGE SUBTRACT + 5: ONE-HOT SELECT
  // A seed ranked at KEEP or beyond exists exactly when the quadrant has more than KEEP.
  seed_set_t select_seed;
  logic [NUM_QUADS-1:0] select_overflow;

  always_comb begin
    select_seed     = '0;
    select_overflow = '0;
    for (int unsigned q = 0; q < NUM_QUADS; q++) begin
      for (int unsigned i = 0; i < BLOCKS; i++) begin
        for (int unsigned n = 0; n < KEEP; n++) begin
          if (block_q[q][i].valid && rank_q[q][i] == RANK_W'(n)) begin
            select_seed[q][n] = select_seed[q][n] | block_q[q][i];
          end
        end
        if (block_q[q][i].valid && rank_q[q][i] >= RANK_W'(KEEP)) begin
          select_overflow[q] = 1'b1;
        end
      end
    end
  end

  // STAGE PIPELINE
  // Seeds and overflow enter the chain at the select stage, side data at the gated snapshot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q[1] <= take_event;
      for (int unsigned s = 2; s <= STAGES; s++) begin
        stage_valid_q[s] <= stage_valid_q[s-1] && !timing_i.flush;
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_side_q[1].tag       <= cal_i.tag;
    stage_side_q[1].unlocked  <= cal_i.unlocked;
    stage_side_q[1].bad_frame <= cal_i.bad_frame;
    for (int unsigned s = 2; s <= STAGES; s++) begin
      stage_side_q[s] <= stage_side_q[s-1];
    end
    stage_seed_q[SELECT]     <= select_seed;
    stage_overflow_q[SELECT] <= select_overflow;
    for (int unsigned s = SELECT + 1; s <= STAGES; s++) begin
      stage_seed_q[s]     <= stage_seed_q[s-1];
      stage_overflow_q[s] <= stage_overflow_q[s-1];
    end
  end

  // OUTPUT
  // The valid leaves from its register. An event that meets the flush belongs to the old
  // timing and is dropped by the consumers, which see the same flush at their input registers.
  always_comb begin
    cluster_o.valid     = stage_valid_q[STAGES];
    cluster_o.tag       = stage_side_q[STAGES].tag;
    cluster_o.grid      = corrected_q;
    cluster_o.seeds     = stage_seed_q[STAGES];
    cluster_o.overflow  = stage_overflow_q[STAGES];
    cluster_o.unlocked  = stage_side_q[STAGES].unlocked;
    cluster_o.bad_frame = stage_side_q[STAGES].bad_frame;
  end

  logic unused_timing;
  assign unused_timing = ^{timing_i.running, timing_i.phase, timing_i.crossing,
                           timing_i.crossing_start, timing_i.orbit_len, timing_i.resync};

  logic unused_pileup;
  assign unused_pileup = ^{pileup_i.valid, pileup_i.count, pileup_i.bin};

  // ASSERTION STATE
  // Offsets delivered and not yet read by a subtraction, read only by the assertions below
  logic offsets_waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offsets_waiting_q <= 1'b0;
    end else if (timing_i.flush || subtract_load) begin
      offsets_waiting_q <= 1'b0;
    end else if (pileup_i.valid) begin
      offsets_waiting_q <= 1'b1;
    end
  end

  // ASSERTIONS
  // verilog_format: off
  default disable iff (!rst_n);

  a_word_order :
  assert property (@(posedge clk)
      cal_i.valid && cal_i.word < STATUS_WORD && !timing_i.flush ##1 !timing_i.flush
      |-> cal_i.valid && cal_i.word == $past(cal_i.word) + 1'b1)
  else $error("calibrated words of a crossing are not consecutive");

  a_complete_crossing :
  assert property (@(posedge clk)
      cal_i.valid && cal_i.word == STATUS_WORD && !timing_i.flush && !flushed_q
      |-> &words_seen_q)
  else $error("status word arrived before every tower word of its crossing");

  a_threshold_crossing :
  assert property (@(posedge clk) take_event |-> thr_crossing == cal_i.tag)
  else $error("seed threshold taken for another crossing than the status word's");

  a_offsets_crossing :
  assert property (@(posedge clk) subtract_load |-> pileup_i.tag == stage_side_q[SUBTRACT].tag)
  else $error("pileup offsets of another crossing at the subtraction");

  // The tag repeats every crossing at ORBIT_LEN 1, so each subtraction must also find exactly
  // one pileup result delivered since the last one.
  a_offsets_delivered :
  assert property (@(posedge clk) subtract_load |-> pileup_i.valid || offsets_waiting_q)
  else $error("subtraction without a pileup result since the last subtraction");

  a_offsets_read_once :
  assert property (@(posedge clk) pileup_i.valid |-> !offsets_waiting_q)
  else $error("pileup offsets replaced before the subtraction read them");

  a_event_spacing :
  assert property (@(posedge clk) stage_valid_q[1] |=> !stage_valid_q[1] [* FRAME_WORDS - 1])
  else $error("two crossings closer than one crossing period");

  // Only the event already in the last register can leave in the flush cycle.
  a_flush_clears_stages :
  assert property (@(posedge clk) timing_i.flush |=> stage_valid_q == '0)
  else $error("crossing left in the stages after the flush");

  // The gated snapshot still holds the crossing in the cycle after the subtraction.
  for (genvar eta = 0; eta < ETA_ROWS; eta++) begin : g_assert_eta
    for (genvar phi = 0; phi < PHI_COLS; phi++) begin : g_assert_phi
      a_saturation_kept :
      assert property (@(posedge clk)
          stage_valid_q[CORRECTED] && grid_q[eta][phi].et == '1 |-> corrected_q[eta][phi].et == '1)
      else $error("saturated tower changed by the pileup subtraction");

      a_corrected_not_above :
      assert property (@(posedge clk)
          stage_valid_q[CORRECTED] |-> corrected_q[eta][phi].et <= grid_q[eta][phi].et)
      else $error("corrected tower above its gated value");

      a_flags_kept :
      assert property (@(posedge clk)
          stage_valid_q[CORRECTED] |->
          {corrected_q[eta][phi].quality, corrected_q[eta][phi].fine_grain,
           corrected_q[eta][phi].had}
          == {grid_q[eta][phi].quality, grid_q[eta][phi].fine_grain, grid_q[eta][phi].had})
      else $error("pileup subtraction changed a tower's quality, fine-grain or hadronic code");
    end
  end

  for (genvar q = 0; q < NUM_QUADS; q++) begin : g_assert_quad
    for (genvar n = 0; n < MAX_SEEDS; n++) begin : g_assert_slot
      a_seed_in_quadrant :
      assert property (@(posedge clk)
          cluster_o.valid && cluster_o.seeds[q][n].valid |->
          cluster_o.seeds[q][n].phi / PHI_W'(QUAD_COLS) == PHI_W'(unsigned'(q)))
      else $error("seed outside its quadrant");

      a_seed_matches_grid :
      assert property (@(posedge clk)
          cluster_o.valid && cluster_o.seeds[q][n].valid |->
          cluster_o.seeds[q][n].et
          == cluster_o.grid[cluster_o.seeds[q][n].eta][cluster_o.seeds[q][n].phi].et)
      else $error("seed energy differs from its grid tower");

      if (n > 0) begin : g_order
        a_rank_order :
        assert property (@(posedge clk)
            cluster_o.valid && cluster_o.seeds[q][n].valid |->
            cluster_o.seeds[q][n-1].valid
            && ((cluster_o.seeds[q][n-1].et > cluster_o.seeds[q][n].et)
            || ((cluster_o.seeds[q][n-1].et == cluster_o.seeds[q][n].et)
            && ({cluster_o.seeds[q][n-1].eta, cluster_o.seeds[q][n-1].phi}
            < {cluster_o.seeds[q][n].eta, cluster_o.seeds[q][n].phi}))))
        else $error("seeds out of rank order");
      end
    end
  end

  // Cover points
  // A tower above zero clamped to zero by its ring's offset, and a saturated tower kept under a
  // nonzero offset
  function automatic logic towers_clamped(grid_t grid,
                                          logic [ETA_ROWS-1:0][PU_OFFSET_W-1:0] offsets);
    logic clamped;
    clamped = 1'b0;
    for (int unsigned eta = 0; eta < ETA_ROWS; eta++) begin
      for (int unsigned phi = 0; phi < PHI_COLS; phi++) begin
        clamped |= (grid[eta][phi].et != '0) && (grid[eta][phi].et != '1)
            && (grid[eta][phi].et <= CAL_ET_W'(offsets[eta]));
      end
    end
    return clamped;
  endfunction

  function automatic logic saturated_kept(grid_t grid,
                                          logic [ETA_ROWS-1:0][PU_OFFSET_W-1:0] offsets);
    logic kept;
    kept = 1'b0;
    for (int unsigned eta = 0; eta < ETA_ROWS; eta++) begin
      for (int unsigned phi = 0; phi < PHI_COLS; phi++) begin
        kept |= (grid[eta][phi].et == '1) && (offsets[eta] != '0);
      end
    end
    return kept;
  endfunction

  c_subtract_clamp : cover property (@(posedge clk)
      subtract_load && towers_clamped(grid_q, pileup_i.offsets));
  c_subtract_saturated : cover property (@(posedge clk)
      subtract_load && saturated_kept(grid_q, pileup_i.offsets));

endmodule
