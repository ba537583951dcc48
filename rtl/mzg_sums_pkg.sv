// Widths, constants and payload types of the energy sums and the missing-ET CORDIC.
package mzg_sums_pkg;

  import mzg_pkg::*;

  // WIDTHS
  localparam int unsigned GROUP_ROWS = 8;  // rows per first-stage partial sum
  localparam int unsigned ROW_GROUPS = ETA_ROWS / GROUP_ROWS;
  localparam int unsigned PART_SUM_W = CAL_ET_W + 3;  // 8 x 4095
  localparam int unsigned COL_SUM_W = CAL_ET_W + 5;  // 24 x 4095
  localparam int unsigned GRID_SUM_W = CAL_ET_W + 10;  // 768 x 4095
  localparam int unsigned FOLD_TERMS = PHI_COLS / 4;
  localparam int unsigned FOLD_W = COL_SUM_W + 2;  // signed, two columns less two
  localparam int unsigned TRIG_W = 16;  // Q1.15
  localparam int unsigned PROD_W = FOLD_W + TRIG_W - 1;  // signed
  localparam int unsigned VEC_W = 36;  // signed Ex, Ey, |Ex| < 3.3e10
  localparam int unsigned VEC_SHIFT = 10;  // to 1/64 GeV
  localparam int unsigned MAG_W = VEC_W - 1 - VEC_SHIFT;  // |X0|, |Y0|
  localparam int unsigned CORDIC_W = 28;  // signed X, Y with two guard bits
  localparam int unsigned CORDIC_ITER = 16;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned GAIN_SHIFT = 19;  // 1/64 GeV and Q0.16 gain to 0.125 GeV
  localparam int unsigned GAIN_PROD_W = CORDIC_W + GAIN_W;

  // Cycles of logic from the cluster event to the sums, CORDIC included
  localparam int unsigned SUMS_FRONT_STAGES = 7;
  localparam int unsigned CORDIC_STAGES = CORDIC_ITER + 3;  // iterations, two gain steps, rounding
  localparam int unsigned SUMS_LOGIC_STAGES = SUMS_FRONT_STAGES + CORDIC_STAGES;

  // CONSTANTS
  // rne(32768 * cos((c + 0.5) * 2 pi / 32)) and the same for sine
  localparam logic signed [TRIG_W-1:0] TRIG_COS[PHI_COLS] = '{
      16'sd32610,
      16'sd31357,
      16'sd28899,
      16'sd25330,
      16'sd20788,
      16'sd15447,
      16'sd9512,
      16'sd3212,
      -16'sd3212,
      -16'sd9512,
      -16'sd15447,
      -16'sd20788,
      -16'sd25330,
      -16'sd28899,
      -16'sd31357,
      -16'sd32610,
      -16'sd32610,
      -16'sd31357,
      -16'sd28899,
      -16'sd25330,
      -16'sd20788,
      -16'sd15447,
      -16'sd9512,
      -16'sd3212,
      16'sd3212,
      16'sd9512,
      16'sd15447,
      16'sd20788,
      16'sd25330,
      16'sd28899,
      16'sd31357,
      16'sd32610
  };

  localparam logic signed [TRIG_W-1:0] TRIG_SIN[PHI_COLS] = '{
      16'sd3212,
      16'sd9512,
      16'sd15447,
      16'sd20788,
      16'sd25330,
      16'sd28899,
      16'sd31357,
      16'sd32610,
      16'sd32610,
      16'sd31357,
      16'sd28899,
      16'sd25330,
      16'sd20788,
      16'sd15447,
      16'sd9512,
      16'sd3212,
      -16'sd3212,
      -16'sd9512,
      -16'sd15447,
      -16'sd20788,
      -16'sd25330,
      -16'sd28899,
      -16'sd31357,
      -16'sd32610,
      -16'sd32610,
      -16'sd31357,
      -16'sd28899,
      -16'sd25330,
      -16'sd20788,
      -16'sd15447,
      -16'sd9512,
      -16'sd3212
  };

  // rne(atan(2^-i) * 65536 / (2 pi)); the last step rounds to zero
  localparam logic [ANGLE_W-1:0] CORDIC_ATAN[CORDIC_ITER] = '{
      16'd8192,
      16'd4836,
      16'd2555,
      16'd1297,
      16'd651,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10,
      16'd5,
      16'd3,
      16'd1,
      16'd1,
      16'd0
  };

  localparam logic [GAIN_W-1:0] CORDIC_GAIN = 16'd39797;  // rne(2^16 / prod sqrt(1 + 2^-2i))
  localparam logic [ANGLE_W-1:0] ANGLE_HALF_TURN = 16'd32768;

  // PAYLOADS
  // Missing-ET vector (X0, Y0) in sign and magnitude, 1/64 GeV
  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
    logic             x_neg;
    logic [MAG_W-1:0] x_mag;
    logic             y_neg;
    logic [MAG_W-1:0] y_mag;
  } mzg_vector_t;

  typedef struct packed {
    logic                 valid;
    logic [TAG_W-1:0]     tag;
    logic [SUM_W-1:0]     met;      // 0.125 GeV
    logic [MET_PHI_W-1:0] met_phi;
  } mzg_polar_t;

  // Column c pairs with 15-c, 16+c and 31-c, whose constants equal the first quarter up to sign
  function automatic logic trig_table_folds();
    logic ok;
    ok = 1'b1;
    for (int unsigned k = 0; k < FOLD_TERMS; k++) begin
      ok &= TRIG_COS[PHI_COLS/2-1-k] == -TRIG_COS[k];
      ok &= TRIG_COS[PHI_COLS/2+k] == -TRIG_COS[k];
      ok &= TRIG_COS[PHI_COLS-1-k] == TRIG_COS[k];
      ok &= TRIG_SIN[PHI_COLS/2-1-k] == TRIG_SIN[k];
      ok &= TRIG_SIN[PHI_COLS/2+k] == -TRIG_SIN[k];
      ok &= TRIG_SIN[PHI_COLS-1-k] == -TRIG_SIN[k];
    end
    return ok;
  endfunction

endpackage
