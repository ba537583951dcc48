// Total ET, HT and missing ET of the gated grid, delayed to meet the sorted list.
module mzg_energy_sums
  import mzg_pkg::*;
  import mzg_sums_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter type req_t = mzg_cluster_t,
    parameter type rsp_t = mzg_sums_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  mzg_timing_t                timing_i,
    input  req_t                       cluster_i,
    input  logic        [CAL_ET_W-1:0] noise_thr_i,
    input  logic        [CAL_ET_W-1:0] ht_thr_i,
    output rsp_t                       sums_o
);

  localparam int unsigned OUTPUT_DELAY = sort_ready_delay(CFG);
  localparam int unsigned BALANCE_STAGES = OUTPUT_DELAY - SUMS_LOGIC_STAGES;  // padding and balance
  localparam int unsigned QUARTER_COLS = PHI_COLS / NUM_QUADS;
  localparam int unsigned QUARTER_SUM_W = COL_SUM_W + 3;
  localparam int unsigned EVENT_OFFSET = FRAME_WORDS - 1 + cluster_event_delay(CFG);

  // CONFIGURATION CHECKS
  if (CFG.sums_stages != SUMS_LOGIC_STAGES) begin : g_stages_mismatch
    $error(
        "sums_stages %0d differs from the %0d stages of energy-sum logic",
        CFG.sums_stages,
        SUMS_LOGIC_STAGES
    );
  end
  if (OUTPUT_DELAY < CFG.sums_stages) begin : g_balance_negative
    $error("sums_stages %0d exceeds the sorted-list delay %0d", CFG.sums_stages, OUTPUT_DELAY);
  end
  if (!trig_table_folds()) begin : g_trig_table
    $error("cosine and sine table lacks the quarter symmetry the fold relies on");
  end

  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic [NUM_QUADS-1:0] overflow;
    logic                 unlocked;
    logic                 bad_frame;
  } crossing_t;

  typedef struct packed {
    crossing_t        crossing;
    logic [SUM_W-1:0] total_et;
    logic [SUM_W-1:0] ht;
  } scalar_t;

  // Front stages 1 to 7 are indexed 0 to 6
  logic      [SUMS_FRONT_STAGES-1:0] front_valid_q;
  crossing_t                         front_q       [SUMS_FRONT_STAGES];

  // THRESHOLDS OF THE CROSSING
  // The cluster event of crossing N comes EVENT_OFFSET cycles after P(N) + ALIGN_DEPTH.
  typedef struct packed {
    logic [CAL_ET_W-1:0] noise;
    logic [CAL_ET_W-1:0] ht;
  } thresholds_t;

  thresholds_t thr_now;
  thresholds_t thr;
  logic [TAG_W-1:0] thr_crossing;

  assign thr_now = '{noise: noise_thr_i, ht: ht_thr_i};

  mzg_crossing_sample #(
      .value_t(thresholds_t),
      .OFFSET (EVENT_OFFSET)
  ) u_thresholds (
      .clk       (clk),
      .rst_n     (rst_n),
      .timing_i  (timing_i),
      .value_i   (thr_now),
      .value_o   (thr),
      .crossing_o(thr_crossing)
  );

  // STAGE 1: THRESHOLD COMPARES
  // The thresholds fan out to every tower, so their compares get a register of their own
  // ahead of the partial sums.
  logic [ETA_ROWS-1:0][PHI_COLS-1:0][CAL_ET_W-1:0] tower_et_q;
  logic [ETA_ROWS-1:0][PHI_COLS-1:0]               noise_pass_q;
  logic [ETA_ROWS-1:0][PHI_COLS-1:0]               ht_pass_q;

  always_ff @(posedge clk) begin
    for (int unsigned r = 0; r < ETA_ROWS; r++) begin
      for (int unsigned c = 0; c < PHI_COLS; c++) begin
        tower_et_q[r][c]   <= cluster_i.grid[r][c].et;
        noise_pass_q[r][c] <= (cluster_i.grid[r][c].et >= thr.noise);
        ht_pass_q[r][c]    <= (cluster_i.grid[r][c].et >= thr.ht);
      end
    end
    front_q[0] <= '{
        tag: cluster_i.tag,
        overflow: cluster_i.overflow,
        unlocked: cluster_i.unlocked,
        bad_frame: cluster_i.bad_frame
    };
  end

  // STAGE 2: PARTIAL COLUMN SUMS
  logic [PART_SUM_W-1:0] noise_part_d[PHI_COLS][ROW_GROUPS];
  logic [PART_SUM_W-1:0] ht_part_d   [PHI_COLS][ROW_GROUPS];
  logic [PART_SUM_W-1:0] noise_part_q[PHI_COLS][ROW_GROUPS];
  logic [PART_SUM_W-1:0] ht_part_q   [PHI_COLS][ROW_GROUPS];

  always_comb begin
    for (int unsigned c = 0; c < PHI_COLS; c++) begin
      for (int unsigned g = 0; g < ROW_GROUPS; g++) begin
        noise_part_d[c][g] = '0;
        ht_part_d[c][g]    = '0;
        for (int unsigned r = 0; r < GROUP_ROWS; r++) begin
          if (noise_pass_q[GROUP_ROWS*g+r][c]) begin
            noise_part_d[c][g] += PART_SUM_W'(tower_et_q[GROUP_ROWS*g+r][c]);
          end
          if (ht_pass_q[GROUP_ROWS*g+r][c]) begin
            ht_part_d[c][g] += PART_SUM_W'(tower_et_q[GROUP_ROWS*g+r][c]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    noise_part_q <= noise_part_d;
    ht_part_q    <= ht_part_d;
    front_q[1]   <= front_q[0];
  end

  // STAGE 3: COLUMN SUMS
  logic [COL_SUM_W-1:0] column_d   [PHI_COLS];
  logic [COL_SUM_W-1:0] column_ht_d[PHI_COLS];
  logic [COL_SUM_W-1:0] column_q   [PHI_COLS];
  logic [COL_SUM_W-1:0] column_ht_q[PHI_COLS];

  always_comb begin
    for (int unsigned c = 0; c < PHI_COLS; c++) begin
      column_d[c]    = '0;
      column_ht_d[c] = '0;
      for (int unsigned g = 0; g < ROW_GROUPS; g++) begin
        column_d[c] += COL_SUM_W'(noise_part_q[c][g]);
        column_ht_d[c] += COL_SUM_W'(ht_part_q[c][g]);
      end
    end
  end

  always_ff @(posedge clk) begin
    column_q    <= column_d;
    column_ht_q <= column_ht_d;
    front_q[2]  <= front_q[1];
  end

  // STAGE 4: QUADRANT FOLD AND QUARTER TOTALS
  // Columns k, 15-k, 16+k and 31-k share one cosine and one sine magnitude, so their column
  // sums are added with signs first and only eight products per axis are formed.
  logic signed [       FOLD_W-1:0] fold_x_d    [FOLD_TERMS];
  logic signed [       FOLD_W-1:0] fold_y_d    [FOLD_TERMS];
  logic signed [       FOLD_W-1:0] fold_x_q    [FOLD_TERMS];
  logic signed [       FOLD_W-1:0] fold_y_q    [FOLD_TERMS];
  logic        [QUARTER_SUM_W-1:0] quarter_et_d[ NUM_QUADS];
  logic        [QUARTER_SUM_W-1:0] quarter_ht_d[ NUM_QUADS];
  logic        [QUARTER_SUM_W-1:0] quarter_et_q[ NUM_QUADS];
  logic        [QUARTER_SUM_W-1:0] quarter_ht_q[ NUM_QUADS];

  always_comb begin
    logic signed [FOLD_W-1:0] first_quadrant;
    logic signed [FOLD_W-1:0] second_quadrant;
    logic signed [FOLD_W-1:0] third_quadrant;
    logic signed [FOLD_W-1:0] fourth_quadrant;
    for (int unsigned k = 0; k < FOLD_TERMS; k++) begin
      first_quadrant  = signed'(FOLD_W'(column_q[k]));
      second_quadrant = signed'(FOLD_W'(column_q[PHI_COLS/2-1-k]));
      third_quadrant  = signed'(FOLD_W'(column_q[PHI_COLS/2+k]));
      fourth_quadrant = signed'(FOLD_W'(column_q[PHI_COLS-1-k]));
      fold_x_d[k]     = first_quadrant - second_quadrant - third_quadrant + fourth_quadrant;
      fold_y_d[k]     = first_quadrant + second_quadrant - third_quadrant - fourth_quadrant;
    end
    for (int unsigned q = 0; q < NUM_QUADS; q++) begin
      quarter_et_d[q] = '0;
      quarter_ht_d[q] = '0;
      for (int unsigned c = 0; c < QUARTER_COLS; c++) begin
        quarter_et_d[q] += QUARTER_SUM_W'(column_q[QUARTER_COLS*q+c]);
        quarter_ht_d[q] += QUARTER_SUM_W'(column_ht_q[QUARTER_COLS*q+c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    fold_x_q     <= fold_x_d;
    fold_y_q     <= fold_y_d;
    quarter_et_q <= quarter_et_d;
    quarter_ht_q <= quarter_ht_d;
    front_q[3]   <= front_q[2];
  end

  // STAGE 5: CONSTANT PRODUCTS AND GRID TOTALS
  logic signed [PROD_W-1:0] product_x_d[FOLD_TERMS];
  logic signed [PROD_W-1:0] product_y_d[FOLD_TERMS];
  logic signed [PROD_W-1:0] product_x_q[FOLD_TERMS];
  logic signed [PROD_W-1:0] product_y_q[FOLD_TERMS];
  logic [GRID_SUM_W-1:0]    grid_et_d;
  logic [GRID_SUM_W-1:0]    grid_ht_d;
  logic [GRID_SUM_W-1:0]    grid_et_q;
  logic [GRID_SUM_W-1:0]    grid_ht_q;

  always_comb begin
    for (int unsigned k = 0; k < FOLD_TERMS; k++) begin
      product_x_d[k] = fold_x_q[k] * FOLD_W'(TRIG_COS[k]);
      product_y_d[k] = fold_y_q[k] * FOLD_W'(TRIG_SIN[k]);
    end
    grid_et_d = '0;
    grid_ht_d = '0;
    for (int unsigned q = 0; q < NUM_QUADS; q++) begin
      grid_et_d += GRID_SUM_W'(quarter_et_q[q]);
      grid_ht_d += GRID_SUM_W'(quarter_ht_q[q]);
    end
  end

  always_ff @(posedge clk) begin
    product_x_q <= product_x_d;
    product_y_q <= product_y_d;
    grid_et_q   <= grid_et_d;
    grid_ht_q   <= grid_ht_d;
    front_q[4]  <= front_q[3];
  end

  // STAGE 6: VECTOR SUM AND SATURATION
  logic signed [VEC_W-1:0] vector_x_d;
  logic signed [VEC_W-1:0] vector_y_d;
  logic signed [VEC_W-1:0] vector_x_q;
  logic signed [VEC_W-1:0] vector_y_q;
  logic        [SUM_W-1:0] total_et_q6;
  logic        [SUM_W-1:0] ht_q6;

  always_comb begin
    vector_x_d = '0;
    vector_y_d = '0;
    for (int unsigned k = 0; k < FOLD_TERMS; k++) begin
      vector_x_d += VEC_W'(product_x_q[k]);
      vector_y_d += VEC_W'(product_y_q[k]);
    end
  end

  always_ff @(posedge clk) begin
    vector_x_q  <= vector_x_d;
    vector_y_q  <= vector_y_d;
    total_et_q6 <= (grid_et_q[GRID_SUM_W-1:SUM_W] != '0) ? '1 : grid_et_q[SUM_W-1:0];
    ht_q6       <= (grid_ht_q[GRID_SUM_W-1:SUM_W] != '0) ? '1 : grid_ht_q[SUM_W-1:0];
    front_q[5]  <= front_q[4];
  end

  // STAGE 7: NEGATED VECTOR IN 1/64 GEV
  // rne(|E| / 2^10) is taken straight from the two's complement sum. For negative E the low
  // bits of |E| come from a 10-bit negation, and the carry of ~E + 1 into bit 10 and the
  // rounding increment never occur together, so one incrementer serves both.
  function automatic logic [MAG_W:0] scale_magnitude(logic signed [VEC_W-1:0] value);
    logic                 negative;
    logic [VEC_SHIFT-1:0] low;
    logic [    MAG_W-1:0] high;
    logic                 carry;
    logic                 round_up;
    negative = value[VEC_W-1];
    low      = negative ? -value[VEC_SHIFT-1:0] : value[VEC_SHIFT-1:0];
    high     = negative ? ~value[VEC_W-2:VEC_SHIFT] : value[VEC_W-2:VEC_SHIFT];
    carry    = negative && (value[VEC_SHIFT-1:0] == '0);
    round_up = low[VEC_SHIFT-1] && ((low[VEC_SHIFT-2:0] != '0) || high[0]);
    return {negative, high + MAG_W'(carry || round_up)};
  endfunction

  mzg_vector_t vector_d;
  mzg_vector_t vector_q;
  logic [SUM_W-1:0] total_et_q7;
  logic [SUM_W-1:0] ht_q7;

  // The missing-ET vector is minus (Ex, Ey), so a negative sum gives a positive component. A
  // zero magnitude may carry either sign, which the CORDIC ignores.
  always_comb begin
    logic [MAG_W:0] scaled_x;
    logic [MAG_W:0] scaled_y;
    scaled_x       = scale_magnitude(vector_x_q);
    scaled_y       = scale_magnitude(vector_y_q);
    vector_d.valid = 1'b0;
    vector_d.tag   = front_q[5].tag;
    vector_d.x_neg = !scaled_x[MAG_W];
    vector_d.x_mag = scaled_x[MAG_W-1:0];
    vector_d.y_neg = !scaled_y[MAG_W];
    vector_d.y_mag = scaled_y[MAG_W-1:0];
  end

  always_ff @(posedge clk) begin
    vector_q    <= vector_d;
    total_et_q7 <= total_et_q6;
    ht_q7       <= ht_q6;
    front_q[6]  <= front_q[5];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_valid_q <= '0;
    end else if (timing_i.flush) begin
      front_valid_q <= '0;
    end else begin
      front_valid_q <= {front_valid_q[SUMS_FRONT_STAGES-2:0], cluster_i.valid};
    end
  end

  // CORDIC AND SIDE LINE
  mzg_vector_t cordic_req;
  mzg_polar_t  cordic_rsp;

  always_comb begin
    cordic_req       = vector_q;
    cordic_req.valid = front_valid_q[SUMS_FRONT_STAGES-1];
  end

  mzg_cordic #(
      .req_t(mzg_vector_t),
      .rsp_t(mzg_polar_t)
  ) u_cordic (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush_i(timing_i.flush),
      .req_i  (cordic_req),
      .rsp_o  (cordic_rsp)
  );

  logic    [CORDIC_STAGES-1:0] side_valid_q;
  scalar_t                     side_q       [CORDIC_STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q <= '0;
    end else if (timing_i.flush) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[CORDIC_STAGES-2:0], front_valid_q[SUMS_FRONT_STAGES-1]};
    end
  end

  always_ff @(posedge clk) begin
    side_q[0] <= '{crossing: front_q[SUMS_FRONT_STAGES-1], total_et: total_et_q7, ht: ht_q7};
    for (int unsigned s = 1; s < CORDIC_STAGES; s++) begin
      side_q[s] <= side_q[s-1];
    end
  end

  // BALANCING DELAY
  // Data registers load only with a valid crossing and are reset, so the sums read zero until
  // the first crossing arrives and then hold between crossings.
  rsp_t ready_sums;

  always_comb begin
    ready_sums                  = '0;
    ready_sums.valid            = side_valid_q[CORDIC_STAGES-1];
    ready_sums.tag              = side_q[CORDIC_STAGES-1].crossing.tag;
    ready_sums.total_et         = side_q[CORDIC_STAGES-1].total_et;
    ready_sums.ht               = side_q[CORDIC_STAGES-1].ht;
    ready_sums.met              = cordic_rsp.met;
    ready_sums.met_phi          = cordic_rsp.met_phi;
    ready_sums.cluster_overflow = side_q[CORDIC_STAGES-1].crossing.overflow;
    ready_sums.unlocked         = side_q[CORDIC_STAGES-1].crossing.unlocked;
    ready_sums.bad_frame        = side_q[CORDIC_STAGES-1].crossing.bad_frame;
  end

  // Without a delay line the sums are zeroed between crossings, so they are known after reset
  // just as the reset delay line makes them.
  if (BALANCE_STAGES == 0) begin : g_no_balance
    assign sums_o = ready_sums.valid ? ready_sums : '0;
  end else begin : g_balance
    logic balance_valid;
    rsp_t balance_sums;

    mzg_delay_line #(
        .data_t(rsp_t),
        .DEPTH (BALANCE_STAGES)
    ) u_balance (
        .clk    (clk),
        .rst_n  (rst_n),
        .flush_i(timing_i.flush),
        .valid_i(ready_sums.valid),
        .data_i (ready_sums),
        .valid_o(balance_valid),
        .data_o (balance_sums)
    );

    always_comb begin
      sums_o       = balance_sums;
      sums_o.valid = balance_valid;
    end
  end

  // UNUSED INPUTS
  // Only the ET of each tower is summed. The whole grid is folded in here because the per-field
  // form costs the C++ model of the testbench far more than it is worth.
  logic unused_inputs;

  assign unused_inputs = ^{
      cluster_i.seeds,
      cluster_i.grid,
      timing_i.running,
      timing_i.phase,
      timing_i.crossing,
      timing_i.crossing_start,
      timing_i.orbit_len,
      timing_i.align_depth,
      timing_i.resync
  };

  // ASSERTIONS
  // An event that meets the flush is dropped at the input register, so the antecedent excludes
  // it. The disable does not, because the flush register has already fallen when that attempt
  // starts.
  a_threshold_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
    cluster_i.valid && !timing_i.flush |-> thr_crossing == cluster_i.tag)
  else $error("thresholds taken for another crossing than the cluster event's");

  a_event_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || timing_i.flush)
    cluster_i.valid |=> !cluster_i.valid [* FRAME_WORDS - 1])
  else $error("cluster events closer than one crossing");

  property p_latency;
    crossing_t crossing;
    @(posedge clk) disable iff (!rst_n || timing_i.flush) (cluster_i.valid && !timing_i.flush,
    crossing = '{
        tag: cluster_i.tag,
        overflow: cluster_i.overflow,
        unlocked: cluster_i.unlocked,
        bad_frame: cluster_i.bad_frame
    }
    ) |-> ##OUTPUT_DELAY(sums_o.valid && sums_o.tag == crossing.tag && sums_o.cluster_overflow ==
                         crossing.overflow && sums_o.unlocked == crossing.unlocked &&
                         sums_o.bad_frame == crossing.bad_frame);
  endproperty

  a_latency :
  assert property (p_latency)
  else $error("sums missing or out of step with their cluster event");

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cluster_i.valid || timing_i.flush |-> ##OUTPUT_DELAY !sums_o.valid)
  else $error("sums without a cluster event, or from one that met the flush");

  a_cordic_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cordic_rsp.valid == side_valid_q[CORDIC_STAGES-1])
      && (!cordic_rsp.valid || cordic_rsp.tag == side_q[CORDIC_STAGES-1].crossing.tag))
  else $error("CORDIC result and side line out of step");

endmodule
