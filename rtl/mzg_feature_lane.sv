// Feature lane of one quadrant, one seed slot a cycle through window select, sums and ratios.
module mzg_feature_lane
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter int unsigned QUAD = 0,
    parameter type cand_t = mzg_cand_t,
    localparam int unsigned HALO = 2,
    localparam int unsigned WINDOW_COLS = QUAD_COLS + 2 * HALO
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         flush_i,
    input  logic                                         event_i,
    input  logic        [    TAG_W-1:0]                  tag_i,
    input  mzg_ctower_t [ ETA_ROWS-1:0][WINDOW_COLS-1:0] window_i,  // column 8q-2+w
    input  mzg_seed_t   [MAX_SEEDS-1:0]                  seeds_i,
    output cand_t                                        cand_o
);

  // STAGES AND WIDTHS
  localparam int unsigned CORE_STAGES = 16;
  localparam int PAD_STAGES = int'(CFG.feature_stages) - int'(CORE_STAGES);
  localparam int unsigned ST_SUMS = 4;
  localparam int unsigned ST_NUM = 6;
  localparam int unsigned ST_RECIP = 10;
  localparam int unsigned ST_QUO = 14;
  localparam int unsigned ST_LAST = CORE_STAGES - 1;
  localparam int unsigned SPAN = 2 * HALO + 1;
  localparam int unsigned CENTER = HALO;

  localparam int unsigned E3_W = 16;  // 9 * 4095
  localparam int unsigned E5_W = 17;  // 25 * 4095
  localparam int unsigned LINE_W = 15;  // five towers
  localparam int unsigned BLOCK_W = 14;  // four towers
  localparam int unsigned HT_W = CAL_ET_W + HAD_W;  // E * h of one tower
  localparam int unsigned H3_W = 18;
  localparam int unsigned H5_W = 20;
  localparam int unsigned MOM1_W = 18;  // |S1| <= 2 * E5
  localparam int unsigned MOM2_W = 19;  // S2 <= 4 * E5
  localparam int unsigned FINE_W = 4;
  localparam int unsigned QUAL_CNT_W = 5;
  localparam int unsigned RECIP_W = 21;
  localparam int unsigned EXP_W = 5;
  localparam int unsigned M1_W = 15;  // m1 <= 2^14
  localparam int unsigned M2_W = 16;  // m2 <= 2^15
  localparam int unsigned SQ_W = 2 * M1_W;
  localparam int unsigned MOMENT_FRAC = 13;
  localparam logic [FEATURE_W-1:0] ONE_Q15 = FEATURE_W'(1) << 15;
  localparam logic [FEATURE_W-1:0] FEATURE_MAX = '1;

  // Shift k + 20 - f of each ratio, with 8*E folded into k + 3
  localparam logic [EXP_W-1:0] SHIFT_ISO = EXP_W'(12);
  localparam logic [EXP_W-1:0] SHIFT_HAD = EXP_W'(8);
  localparam logic [EXP_W-1:0] SHIFT_Q15 = EXP_W'(5);
  localparam logic [EXP_W-1:0] SHIFT_Q13 = EXP_W'(7);

  typedef struct packed {
    logic              active;
    logic              valid;
    logic [SLOT_W-1:0] slot;
    logic [TAG_W-1:0]  tag;
    logic [ETA_W-1:0]  eta;
    logic [PHI_W-1:0]  phi;
  } slot_t;

  typedef struct packed {
    logic [E5_W-1:0]     iso;
    logic [H3_W-1:0]     had3;
    logic [H5_W-1:0]     had5;
    logic [E3_W-1:0]     et3;
    logic [CAL_ET_W-1:0] seed_et;
    logic [MOM1_W-1:0]   eta_first;
    logic [MOM2_W-1:0]   eta_second;
    logic [MOM1_W-1:0]   phi_first;
    logic [MOM2_W-1:0]   phi_second;
  } numer_t;

  // Features 0 to 4 and 12 to 15, which need no ratio
  typedef struct packed {
    logic [FEATURE_W-1:0] seed_et;
    logic [FEATURE_W-1:0] et3;
    logic [FEATURE_W-1:0] et5;
    logic [FEATURE_W-1:0] had3;
    logic [FEATURE_W-1:0] had5;
    logic [FEATURE_W-1:0] block;
    logic [FEATURE_W-1:0] ring;
    logic [FEATURE_W-1:0] fine;
    logic [FEATURE_W-1:0] quality;
  } direct_t;

  typedef struct packed {
    logic [FEATURE_W-1:0] iso;
    logic [FEATURE_W-1:0] had3;
    logic [FEATURE_W-1:0] had5;
    logic [FEATURE_W-1:0] core;
    logic [FEATURE_W-1:0] seed;
  } ratio_t;

  function automatic logic [FEATURE_W-1:0] sat16(logic [31:0] value);
    return (value > 32'(FEATURE_MAX)) ? FEATURE_MAX : value[FEATURE_W-1:0];
  endfunction

  function automatic logic signed [MOM1_W:0] widen(logic [LINE_W-1:0] line);
    return $signed({{(MOM1_W + 1 - LINE_W) {1'b0}}, line});
  endfunction

  // SLOT SEQUENCER AND 5x5 WINDOW
  slot_t window_slot;
  mzg_ctower_t win_q[SPAN][SPAN];

  mzg_feature_window #(
      .QUAD(QUAD)
  ) u_window (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush_i (flush_i),
      .event_i (event_i),
      .tag_i   (tag_i),
      .window_i(window_i),
      .seeds_i (seeds_i),
      .active_o(window_slot.active),
      .valid_o (window_slot.valid),
      .slot_o  (window_slot.slot),
      .tag_o   (window_slot.tag),
      .eta_o   (window_slot.eta),
      .phi_o   (window_slot.phi),
      .win_o   (win_q)
  );

  // CONTROL PIPELINE
  slot_t slot_q[ST_SUMS:ST_LAST];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = ST_SUMS; s <= ST_LAST; s++) begin
        slot_q[s] <= '0;
      end
    end else begin
      slot_q[ST_SUMS] <= window_slot;
      for (int s = ST_SUMS + 1; s <= ST_LAST; s++) begin
        slot_q[s] <= slot_q[s-1];
      end
      if (flush_i) begin
        for (int s = ST_SUMS; s <= ST_LAST; s++) begin
          slot_q[s].active <= 1'b0;
          slot_q[s].valid  <= 1'b0;
        end
      end
    end
  end

  // TOWER SUMS
  logic [E3_W-1:0] et3_d;
  logic [E5_W-1:0] et5_d;
  logic [SPAN-1:0][LINE_W-1:0] eta_line_d;  // row sums, one per eta offset
  logic [SPAN-1:0][LINE_W-1:0] phi_line_d;  // column sums, one per phi offset
  logic [HT_W-1:0] had_et_d[SPAN][SPAN];
  logic [3:0][BLOCK_W-1:0] block_d;
  logic [FINE_W-1:0] fine_d;
  logic [QUAL_CNT_W-1:0] qual_d;

  always_comb begin
    et3_d = '0;
    et5_d = '0;
    fine_d = '0;
    qual_d = '0;
    eta_line_d = '0;
    phi_line_d = '0;
    for (int d = 0; d < SPAN; d++) begin
      for (int c = 0; c < SPAN; c++) begin
        et5_d = et5_d + E5_W'(win_q[d][c].et);
        eta_line_d[d] = eta_line_d[d] + LINE_W'(win_q[d][c].et);
        phi_line_d[c] = phi_line_d[c] + LINE_W'(win_q[d][c].et);
        had_et_d[d][c] = HT_W'(win_q[d][c].et) * HT_W'(win_q[d][c].had);
        qual_d = qual_d + QUAL_CNT_W'(win_q[d][c].quality != '0);
        if (d >= CENTER - 1 && d <= CENTER + 1 && c >= CENTER - 1 && c <= CENTER + 1) begin
          et3_d  = et3_d + E3_W'(win_q[d][c].et);
          fine_d = fine_d + FINE_W'(win_q[d][c].fine_grain);
        end
      end
    end
    for (int b = 0; b < 4; b++) begin
      block_d[b] = '0;
      for (int d = 0; d < 2; d++) begin
        for (int c = 0; c < 2; c++) begin
          block_d[b] = block_d[b] + BLOCK_W'(win_q[CENTER-1+(b/2)+d][CENTER-1+(b%2)+c].et);
        end
      end
    end
  end

  logic [E3_W-1:0] et3_q;
  logic [E5_W-1:0] et5_q;
  logic [CAL_ET_W-1:0] seed_et_q;
  logic [SPAN-1:0][LINE_W-1:0] eta_line_q;
  logic [SPAN-1:0][LINE_W-1:0] phi_line_q;
  logic [HT_W-1:0] had_et_q[SPAN][SPAN];
  logic [3:0][BLOCK_W-1:0] block_q;
  logic [FINE_W-1:0] fine_q;
  logic [QUAL_CNT_W-1:0] qual_q;

  always_ff @(posedge clk) begin
    et3_q      <= et3_d;
    et5_q      <= et5_d;
    seed_et_q  <= win_q[CENTER][CENTER].et;
    eta_line_q <= eta_line_d;
    phi_line_q <= phi_line_d;
    had_et_q   <= had_et_d;
    block_q    <= block_d;
    fine_q     <= fine_d;
    qual_q     <= qual_d;
  end

  // The centre line has offset zero and adds nothing to S1 or S2
  logic unused_center_lines;

  assign unused_center_lines = ^{eta_line_q[CENTER], phi_line_q[CENTER]};

  // HADRONIC SUMS AND MOMENT NUMERATORS
  logic [H3_W-1:0] had3_d;
  logic [H5_W-1:0] had5_d;
  logic signed [MOM1_W:0] eta_first_d;
  logic signed [MOM1_W:0] phi_first_d;
  logic [MOM2_W-1:0] eta_second_d;
  logic [MOM2_W-1:0] phi_second_d;
  logic [BLOCK_W-1:0] block_max_d;
  logic [FEATURE_W-1:0] ring_d;

  always_comb begin
    had3_d = '0;
    had5_d = '0;
    for (int d = 0; d < SPAN; d++) begin
      for (int c = 0; c < SPAN; c++) begin
        had5_d = had5_d + H5_W'(had_et_q[d][c]);
        if (d >= CENTER - 1 && d <= CENTER + 1 && c >= CENTER - 1 && c <= CENTER + 1) begin
          had3_d = had3_d + H3_W'(had_et_q[d][c]);
        end
      end
    end

    eta_first_d = 2 * (widen(eta_line_q[4]) - widen(eta_line_q[0])) + widen(eta_line_q[3]) -
        widen(eta_line_q[1]);
    phi_first_d = 2 * (widen(phi_line_q[4]) - widen(phi_line_q[0])) + widen(phi_line_q[3]) -
        widen(phi_line_q[1]);
    eta_second_d = 4 * (MOM2_W'(eta_line_q[0]) + MOM2_W'(eta_line_q[4]))
        + MOM2_W'(eta_line_q[1]) + MOM2_W'(eta_line_q[3]);
    phi_second_d = 4 * (MOM2_W'(phi_line_q[0]) + MOM2_W'(phi_line_q[4]))
        + MOM2_W'(phi_line_q[1]) + MOM2_W'(phi_line_q[3]);

    block_max_d = block_q[0];
    for (int b = 1; b < 4; b++) begin
      if (block_q[b] > block_max_d) begin
        block_max_d = block_q[b];
      end
    end

    ring_d = (slot_q[ST_SUMS].eta < ETA_W'(ETA_ROWS / 2))
        ? FEATURE_W'(ETA_ROWS / 2 - 1) - FEATURE_W'(slot_q[ST_SUMS].eta)
        : FEATURE_W'(slot_q[ST_SUMS].eta) - FEATURE_W'(ETA_ROWS / 2);
  end

  logic [E3_W-1:0] et3_5_q;
  logic [E5_W-1:0] et5_5_q;
  logic [E5_W-1:0] iso_5_q;
  logic [CAL_ET_W-1:0] seed_et_5_q;
  logic [H3_W-1:0] had3_5_q;
  logic [H5_W-1:0] had5_5_q;
  logic signed [MOM1_W:0] eta_first_5_q;
  logic signed [MOM1_W:0] phi_first_5_q;
  logic [MOM2_W-1:0] eta_second_5_q;
  logic [MOM2_W-1:0] phi_second_5_q;
  logic [BLOCK_W-1:0] block_5_q;
  logic [FEATURE_W-1:0] ring_5_q;
  logic [FINE_W-1:0] fine_5_q;
  logic [QUAL_CNT_W-1:0] qual_5_q;

  always_ff @(posedge clk) begin
    et3_5_q        <= et3_q;
    et5_5_q        <= et5_q;
    iso_5_q        <= et5_q - E5_W'(et3_q);
    seed_et_5_q    <= seed_et_q;
    had3_5_q       <= had3_d;
    had5_5_q       <= had5_d;
    eta_first_5_q  <= eta_first_d;
    phi_first_5_q  <= phi_first_d;
    eta_second_5_q <= eta_second_d;
    phi_second_5_q <= phi_second_d;
    block_5_q      <= block_max_d;
    ring_5_q       <= ring_d;
    fine_5_q       <= fine_q;
    qual_5_q       <= qual_q;
  end

  // DIRECT FEATURES AND RATIO NUMERATORS
  numer_t  numer_d;
  direct_t direct_d;

  always_comb begin
    numer_d.iso        = iso_5_q;
    numer_d.had3       = had3_5_q;
    numer_d.had5       = had5_5_q;
    numer_d.et3        = et3_5_q;
    numer_d.seed_et    = seed_et_5_q;
    numer_d.eta_first  = eta_first_5_q[MOM1_W] ? MOM1_W'(-eta_first_5_q) : MOM1_W'(eta_first_5_q);
    numer_d.eta_second = eta_second_5_q;
    numer_d.phi_first  = phi_first_5_q[MOM1_W] ? MOM1_W'(-phi_first_5_q) : MOM1_W'(phi_first_5_q);
    numer_d.phi_second = phi_second_5_q;

    direct_d.seed_et   = FEATURE_W'(seed_et_5_q);
    direct_d.et3       = sat16(32'(et3_5_q));
    direct_d.et5       = sat16(32'(et5_5_q));
    direct_d.had3      = sat16(32'(had3_5_q));
    direct_d.had5      = sat16(32'(had5_5_q));
    direct_d.block     = FEATURE_W'(block_5_q);
    direct_d.ring      = ring_5_q;
    direct_d.fine      = FEATURE_W'(fine_5_q);
    direct_d.quality   = FEATURE_W'(qual_5_q);
  end

  numer_t  numer_q [ST_NUM:ST_RECIP];
  direct_t direct_q[ ST_NUM:ST_LAST];

  always_ff @(posedge clk) begin
    numer_q[ST_NUM]  <= numer_d;
    direct_q[ST_NUM] <= direct_d;
    for (int s = ST_NUM + 1; s <= ST_RECIP; s++) begin
      numer_q[s] <= numer_q[s-1];
    end
    for (int s = ST_NUM + 1; s <= ST_LAST; s++) begin
      direct_q[s] <= direct_q[s-1];
    end
  end

  // RECIPROCALS OF E3 AND E5
  logic recip3_valid;
  logic recip5_valid;
  logic [RECIP_W-1:0] recip3;
  logic [RECIP_W-1:0] recip5;
  logic [EXP_W-1:0] exp3;
  logic [EXP_W-1:0] exp5;

  mzg_recip #(
      .DEN_W  (E3_W),
      .RECIP_W(RECIP_W),
      .EXP_W  (EXP_W)
  ) u_recip3 (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush_i(flush_i),
      .valid_i(slot_q[ST_SUMS].valid),
      .den_i  (et3_q),
      .valid_o(recip3_valid),
      .recip_o(recip3),
      .exp_o  (exp3)
  );

  mzg_recip #(
      .DEN_W  (E5_W),
      .RECIP_W(RECIP_W),
      .EXP_W  (EXP_W)
  ) u_recip5 (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush_i(flush_i),
      .valid_i(slot_q[ST_SUMS].valid),
      .den_i  (et5_q),
      .valid_o(recip5_valid),
      .recip_o(recip5),
      .exp_o  (exp5)
  );

  // RATIOS
  numer_t numer;
  logic [4:0] ratio_valid;
  logic [3:0] moment_valid;
  ratio_t ratio_d;
  logic [M1_W-1:0] eta_m1_d;
  logic [M2_W-1:0] eta_m2_d;
  logic [M1_W-1:0] phi_m1_d;
  logic [M2_W-1:0] phi_m2_d;

  assign numer = numer_q[ST_RECIP];

  mzg_feature_quot #(
      .NUM_W  (E5_W),
      .RECIP_W(RECIP_W),
      .SHIFT_W(EXP_W),
      .QUO_W  (FEATURE_W)
  ) u_iso (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush_i(flush_i),
      .valid_i(recip3_valid),
      .num_i  (numer.iso),
      .recip_i(recip3),
      .shift_i(exp3 + SHIFT_ISO),
      .valid_o(ratio_valid[0]),
      .quo_o  (ratio_d.iso)
  );

  mzg_feature_quot #(
      .NUM_W  (H3_W),
      .RECIP_W(RECIP_W),
      .SHIFT_W(EXP_W),
      .QUO_W  (FEATURE_W)
  ) u_had3 (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush_i(flush_i),
      .valid_i(recip3_valid),
      .num_i  (numer.had3),
      .recip_i(recip3),
      .shift_i(exp3 + SHIFT_HAD),
      .valid_o(ratio_valid[1]),
      .quo_o  (ratio_d.had3)
  );

  mzg_feature_quot #(
      .NUM_W  (H5_W),
      .RECIP_W(RECIP_W),
      .SHIFT_W(EXP_W),
      .QUO_W  (FEATURE_W)
  ) u_had5 (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush_i(flush_i),
      .valid_i(recip5_valid),
      .num_i  (numer.had5),
      .recip_i(recip5),
      .shift_i(exp5 + SHIFT_HAD),
      .valid_o(ratio_valid[2]),
      .quo_o  (ratio_d.had5)
  );

  mzg_feature_quot #(
      .NUM_W  (E3_W),
      .RECIP_W(RECIP_W),
      .SHIFT_W(EXP_W),
      .QUO_W  (FEATURE_W)
  ) u_core (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush_i(flush_i),
      .valid_i(recip5_valid),
      .num_i  (numer.et3),
      .recip_i(recip5),
      .shift_i(exp5 + SHIFT_Q15),
      .valid_o(ratio_valid[3]),
      .quo_o  (ratio_d.core)
  );

  mzg_feature_quot #(
      .NUM_W  (CAL_ET_W),
      .RECIP_W(RECIP_W),
      .SHIFT_W(EXP_W),
      .QUO_W  (FEATURE_W)
  ) u_seed (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush_i(flush_i),
      .valid_i(recip3_valid),
      .num_i  (numer.seed_et),
      .recip_i(recip3),
      .shift_i(exp3 + SHIFT_Q15),
      .valid_o(ratio_valid[4]),
      .quo_o  (ratio_d.seed)
  );

  mzg_feature_quot #(
      .NUM_W  (MOM1_W),
      .RECIP_W(RECIP_W),
      .SHIFT_W(EXP_W),
      .QUO_W  (M1_W)
  ) u_eta_m1 (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush_i(flush_i),
      .valid_i(recip5_valid),
      .num_i  (numer.eta_first),
      .recip_i(recip5),
      .shift_i(exp5 + SHIFT_Q13),
      .valid_o(moment_valid[0]),
      .quo_o  (eta_m1_d)
  );

  mzg_feature_quot #(
      .NUM_W  (MOM2_W),
      .RECIP_W(RECIP_W),
      .SHIFT_W(EXP_W),
      .QUO_W  (M2_W)
  ) u_eta_m2 (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush_i(flush_i),
      .valid_i(recip5_valid),
      .num_i  (numer.eta_second),
      .recip_i(recip5),
      .shift_i(exp5 + SHIFT_Q13),
      .valid_o(moment_valid[1]),
      .quo_o  (eta_m2_d)
  );

  mzg_feature_quot #(
      .NUM_W  (MOM1_W),
      .RECIP_W(RECIP_W),
      .SHIFT_W(EXP_W),
      .QUO_W  (M1_W)
  ) u_phi_m1 (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush_i(flush_i),
      .valid_i(recip5_valid),
      .num_i  (numer.phi_first),
      .recip_i(recip5),
      .shift_i(exp5 + SHIFT_Q13),
      .valid_o(moment_valid[2]),
      .quo_o  (phi_m1_d)
  );

  mzg_feature_quot #(
      .NUM_W  (MOM2_W),
      .RECIP_W(RECIP_W),
      .SHIFT_W(EXP_W),
      .QUO_W  (M2_W)
  ) u_phi_m2 (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush_i(flush_i),
      .valid_i(recip5_valid),
      .num_i  (numer.phi_second),
      .recip_i(recip5),
      .shift_i(exp5 + SHIFT_Q13),
      .valid_o(moment_valid[3]),
      .quo_o  (phi_m2_d)
  );

  // MOMENT SQUARES
  ratio_t ratio_q;
  logic [SQ_W-1:0] eta_square_q;
  logic [SQ_W-1:0] phi_square_q;
  logic [M2_W-1:0] eta_m2_q;
  logic [M2_W-1:0] phi_m2_q;

  always_ff @(posedge clk) begin
    ratio_q      <= ratio_d;
    eta_square_q <= SQ_W'(eta_m1_d) * SQ_W'(eta_m1_d);
    phi_square_q <= SQ_W'(phi_m1_d) * SQ_W'(phi_m1_d);
    eta_m2_q     <= eta_m2_d;
    phi_m2_q     <= phi_m2_d;
  end

  // Central moment m2 - rne(m1^2 / 2^13), clamped at zero
  function automatic logic [FEATURE_W-1:0] central_moment(logic [M2_W-1:0] m2,
                                                          logic [SQ_W-1:0] square);
    logic [SQ_W-1:0] mean_square;
    logic up;
    logic signed [SQ_W:0] diff;
    up = square[MOMENT_FRAC-1] && ((|square[MOMENT_FRAC-2:0]) || square[MOMENT_FRAC]);
    mean_square = (square >> MOMENT_FRAC) + SQ_W'(up);
    diff = $signed({1'b0, SQ_W'(m2)}) - $signed({1'b0, mean_square});
    if (diff < 0) begin
      return '0;
    end
    return sat16(32'(diff));
  endfunction

  // CANDIDATE OUT
  slot_t last;
  logic  out_active_q;
  logic  out_valid_q;
  cand_t out_data_q;
  cand_t core_cand;

  assign last = slot_q[ST_LAST];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_active_q <= 1'b0;
      out_valid_q  <= 1'b0;
    end else if (flush_i) begin
      out_active_q <= 1'b0;
      out_valid_q  <= 1'b0;
    end else begin
      out_active_q <= last.active;
      out_valid_q  <= last.valid;
    end
  end

  always_ff @(posedge clk) begin
    out_data_q <= '0;
    if (last.active) begin
      out_data_q.slot <= last.slot;
      out_data_q.tag  <= last.tag;
    end
    if (last.valid) begin
      out_data_q.eta          <= last.eta;
      out_data_q.phi          <= last.phi;
      out_data_q.features[0]  <= direct_q[ST_LAST].seed_et;
      out_data_q.features[1]  <= direct_q[ST_LAST].et3;
      out_data_q.features[2]  <= direct_q[ST_LAST].et5;
      out_data_q.features[3]  <= direct_q[ST_LAST].had3;
      out_data_q.features[4]  <= direct_q[ST_LAST].had5;
      out_data_q.features[5]  <= ratio_q.iso;
      out_data_q.features[6]  <= ratio_q.had3;
      out_data_q.features[7]  <= ratio_q.had5;
      out_data_q.features[8]  <= central_moment(eta_m2_q, eta_square_q);
      out_data_q.features[9]  <= central_moment(phi_m2_q, phi_square_q);
      out_data_q.features[10] <= ratio_q.core;
      out_data_q.features[11] <= ratio_q.seed;
      out_data_q.features[12] <= direct_q[ST_LAST].block;
      out_data_q.features[13] <= direct_q[ST_LAST].ring;
      out_data_q.features[14] <= direct_q[ST_LAST].fine;
      out_data_q.features[15] <= direct_q[ST_LAST].quality;
    end
  end

  always_comb begin
    core_cand        = out_data_q;
    core_cand.active = out_active_q;
    core_cand.valid  = out_valid_q;
  end

  // PADDING TO THE CONFIGURED STAGE COUNT
  if (PAD_STAGES < 0) begin : g_too_few_stages
    $error("mzg_feature_lane needs at least %0d feature stages", CORE_STAGES);
  end else if (PAD_STAGES == 0) begin : g_no_pad
    assign cand_o = core_cand;
  end else begin : g_pad
    cand_t pad_q[PAD_STAGES];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int s = 0; s < PAD_STAGES; s++) begin
          pad_q[s] <= '0;
        end
      end else begin
        pad_q[0] <= core_cand;
        for (int s = 1; s < PAD_STAGES; s++) begin
          pad_q[s] <= pad_q[s-1];
        end
        if (flush_i) begin
          for (int s = 0; s < PAD_STAGES; s++) begin
            pad_q[s].active <= 1'b0;
            pad_q[s].valid  <= 1'b0;
          end
        end
      end
    end

    assign cand_o = pad_q[PAD_STAGES-1];
  end

  if (CFG.seeds_per_quad != MAX_SEEDS) begin : g_bad_seed_count
    $error("mzg_feature_lane takes exactly %0d seeds a quadrant", MAX_SEEDS);
  end

  // ASSERTIONS
  property p_recip_aligned;
    @(posedge clk) disable iff (!rst_n)
    recip3_valid == slot_q[ST_RECIP].valid && recip5_valid == slot_q[ST_RECIP].valid;
  endproperty
  a_recip_aligned :
  assert property (p_recip_aligned)
  else $error("reciprocal pipeline out of step with the slot");

  property p_quotients_aligned;
    @(posedge clk) disable iff (!rst_n)
    ratio_valid == {5{slot_q[ST_QUO].valid}} && moment_valid == {4{slot_q[ST_QUO].valid}};
  endproperty
  a_quotients_aligned :
  assert property (p_quotients_aligned)
  else $error("ratio pipeline out of step with the slot");

  property p_valid_in_crossing;
    @(posedge clk) disable iff (!rst_n) core_cand.valid |-> core_cand.active;
  endproperty
  a_valid_in_crossing :
  assert property (p_valid_in_crossing)
  else $error("candidate valid outside a crossing");

  property p_slot_order;
    @(posedge clk) disable iff (!rst_n) core_cand.active && core_cand.slot != '0 |-> $past(
        core_cand.active
    ) && $past(
        core_cand.slot
    ) + 1'b1 == core_cand.slot;
  endproperty
  a_slot_order :
  assert property (p_slot_order)
  else $error("candidate slots out of order");

  property p_ratios_bounded;
    @(posedge clk) disable iff (!rst_n)
    core_cand.valid |-> core_cand.features[6] <= ONE_Q15 && core_cand.features[7] <= ONE_Q15
        && core_cand.features[10] <= ONE_Q15 && core_cand.features[11] <= ONE_Q15;
  endproperty
  a_ratios_bounded :
  assert property (p_ratios_bounded)
  else $error("Q1.15 ratio above 1.0");

endmodule
