// Raw sum, donut strips and pileup-corrected ET of one seed column.
module mzg_jet_energy
  import mzg_pkg::*;
  import mzg_jet_pkg::*;
#(
    parameter type req_t = jet_cand_t,
    parameter type rsp_t = jet_entry_t
) (
    input  logic clk,
    input  logic rst_n,  // for the assertions, the datapath has no reset
    input  req_t cand_i,
    input  logic pu_en_i,  // JET_PU_EN of the candidate's crossing
    output rsp_t jet_o
);

  localparam int unsigned PARTS = 3;
  localparam int WIDE_BASE = JET_STRIP_FAR;  // window row r sits at index r + 7
  localparam int CORE_BASE = JET_HALF;  // strip row r sits at index r + 4

  if (ENERGY_STAGES != 4) begin : g_stage_check
    $error("mzg_jet_energy has four stages, ENERGY_STAGES is %0d", ENERGY_STAGES);
  end

  typedef struct packed {
    logic             valid;
    logic [ETA_W-1:0] eta;
    logic [PHI_W-1:0] phi;
    logic             pu_en;
  } side_t;

  // Row r of the seed's own window or strips, that is row r+k of the group's columns
  function automatic logic [ROW_SUM_W-1:0] window_at(logic [WIDE_ROWS-1:0][ROW_SUM_W-1:0] window,
                                                     logic [ROW_W-1:0] k, int row);
    logic [ROW_SUM_W-1:0] value;
    value = window[row+WIDE_BASE];
    if (k == ROW_W'(1)) begin
      value = window[row+1+WIDE_BASE];
    end else if (k == ROW_W'(2)) begin
      value = window[row+2+WIDE_BASE];
    end
    return value;
  endfunction

  function automatic logic [TRIPLE_W-1:0] strip_at(logic [CORE_ROWS-1:0][TRIPLE_W-1:0] strip,
                                                   logic [ROW_W-1:0] k, int row);
    logic [TRIPLE_W-1:0] value;
    value = strip[row+CORE_BASE];
    if (k == ROW_W'(1)) begin
      value = strip[row+1+CORE_BASE];
    end else if (k == ROW_W'(2)) begin
      value = strip[row+2+CORE_BASE];
    end
    return value;
  endfunction

  // STAGE 1: THREE-ROW PARTS
  logic [  PARTS-1:0][STRIP_W-1:0] raw_part;
  logic [  PARTS-1:0][STRIP_W-1:0] right_part;
  logic [  PARTS-1:0][STRIP_W-1:0] left_part;
  logic [STRIP_W-1:0]              upper;
  logic [STRIP_W-1:0]              lower;

  always_comb begin
    for (int p = 0; p < int'(PARTS); p++) begin
      raw_part[p]   = '0;
      right_part[p] = '0;
      left_part[p]  = '0;
      for (int r = 3 * p - int'(JET_HALF); r < 3 * p - int'(JET_HALF) + 3; r++) begin
        raw_part[p]   = raw_part[p] + STRIP_W'(window_at(cand_i.column.window, cand_i.row, r));
        right_part[p] = right_part[p] + STRIP_W'(strip_at(cand_i.column.right, cand_i.row, r));
        left_part[p]  = left_part[p] + STRIP_W'(strip_at(cand_i.column.left, cand_i.row, r));
      end
    end
    upper = '0;
    lower = '0;
    for (int r = int'(JET_STRIP_NEAR); r <= int'(JET_STRIP_FAR); r++) begin
      upper = upper + STRIP_W'(window_at(cand_i.column.window, cand_i.row, r));
      lower = lower + STRIP_W'(window_at(cand_i.column.window, cand_i.row, -r));
    end
  end

  side_t                            side_q       [ENERGY_STAGES-1];
  logic  [  PARTS-1:0][STRIP_W-1:0] raw_part_q;
  logic  [  PARTS-1:0][STRIP_W-1:0] right_part_q;
  logic  [  PARTS-1:0][STRIP_W-1:0] left_part_q;
  logic  [STRIP_W-1:0]              upper_q;
  logic  [STRIP_W-1:0]              lower_q;

  always_ff @(posedge clk) begin
    side_q[0]    <= '{valid: cand_i.valid, eta: cand_i.eta, phi: cand_i.phi, pu_en: pu_en_i};
    raw_part_q   <= raw_part;
    right_part_q <= right_part;
    left_part_q  <= left_part;
    upper_q      <= upper;
    lower_q      <= lower;
    for (int unsigned s = 1; s < ENERGY_STAGES - 1; s++) begin
      side_q[s] <= side_q[s-1];
    end
  end

  // STAGE 2: RAW SUM AND STRIPS
  logic [JET_RAW_W-1:0] raw_q2;
  logic [  STRIP_W-1:0] right_q2;
  logic [  STRIP_W-1:0] left_q2;
  logic [  STRIP_W-1:0] upper_q2;
  logic [  STRIP_W-1:0] lower_q2;

  always_ff @(posedge clk) begin
    raw_q2   <= JET_RAW_W'(raw_part_q[0]) + JET_RAW_W'(raw_part_q[1]) + JET_RAW_W'(raw_part_q[2]);
    right_q2 <= right_part_q[0] + right_part_q[1] + right_part_q[2];
    left_q2  <= left_part_q[0] + left_part_q[1] + left_part_q[2];
    upper_q2 <= upper_q;
    lower_q2 <= lower_q;
  end

  // STAGE 3: PILEUP ESTIMATE
  // Each strip's three partners are summed beside the six strip compares, and the compares
  // pick the sum that leaves out the highest strip with one AND-OR.
  logic [JET_RAW_W-1:0] raw_q3;
  logic [  TOTAL_W-1:0] pileup_q3;
  logic [  TOTAL_W-1:0] pileup;

  always_comb begin
    logic upper_wins;
    logic lower_wins;
    logic right_wins;
    logic left_wins;
    logic [TOTAL_W-1:0] without_upper;
    logic [TOTAL_W-1:0] without_lower;
    logic [TOTAL_W-1:0] without_right;
    logic [TOTAL_W-1:0] without_left;
    upper_wins = (upper_q2 >= lower_q2) && (upper_q2 >= right_q2) && (upper_q2 >= left_q2);
    lower_wins = (lower_q2 > upper_q2) && (lower_q2 >= right_q2) && (lower_q2 >= left_q2);
    right_wins = (right_q2 > upper_q2) && (right_q2 > lower_q2) && (right_q2 >= left_q2);
    left_wins = (left_q2 > upper_q2) && (left_q2 > lower_q2) && (left_q2 > right_q2);
    without_upper = TOTAL_W'(lower_q2) + TOTAL_W'(right_q2) + TOTAL_W'(left_q2);
    without_lower = TOTAL_W'(upper_q2) + TOTAL_W'(right_q2) + TOTAL_W'(left_q2);
    without_right = TOTAL_W'(upper_q2) + TOTAL_W'(lower_q2) + TOTAL_W'(left_q2);
    without_left = TOTAL_W'(upper_q2) + TOTAL_W'(lower_q2) + TOTAL_W'(right_q2);
    pileup = ({TOTAL_W{upper_wins}} & without_upper) | ({TOTAL_W{lower_wins}} & without_lower)
        | ({TOTAL_W{right_wins}} & without_right) | ({TOTAL_W{left_wins}} & without_left);
  end

  always_ff @(posedge clk) begin
    raw_q3    <= raw_q2;
    pileup_q3 <= pileup;
  end

  // STAGE 4: JET ET
  logic signed [  DIFF_W-1:0] diff;
  logic        [JET_ET_W-1:0] corrected;
  logic        [JET_ET_W-1:0] uncorrected;
  rsp_t                       jet_d;
  rsp_t                       jet_q;

  always_comb begin
    diff = signed'(DIFF_W'(raw_q3)) - signed'(DIFF_W'(pileup_q3));
    if (diff <= 0) begin
      corrected = '0;
    end else if (diff > signed'(DIFF_W'(2 ** JET_ET_W - 1))) begin
      corrected = '1;
    end else begin
      corrected = diff[JET_ET_W-1:0];
    end
    uncorrected = (raw_q3[JET_RAW_W-1:JET_ET_W] != '0) ? '1 : raw_q3[JET_ET_W-1:0];
    jet_d.et = side_q[2].pu_en ? corrected : uncorrected;
    jet_d.valid = side_q[2].valid && (side_q[2].pu_en ? (diff > 0) : (raw_q3 != '0));
    jet_d.eta_n = ~side_q[2].eta;
    jet_d.phi_n = ~side_q[2].phi;
    if (!jet_d.valid) begin
      jet_d = '0;
    end
  end

  always_ff @(posedge clk) begin
    jet_q <= jet_d;
  end

  assign jet_o = jet_q;

  // ASSERTIONS
  // verilog_format: off
  a_raw_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_q[2].valid |-> raw_q3 <= JET_RAW_W'(WINDOW_COLS * WINDOW_COLS * TOWER_MAX))
  else $error("raw sum above 81 saturated towers");

  a_pileup_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_q[2].valid |-> pileup_q3 <= TOTAL_W'(3 * STRIP_COLS * WINDOW_COLS * TOWER_MAX))
  else $error("pileup estimate above three saturated strips");

  // verilog_format: on

endmodule
