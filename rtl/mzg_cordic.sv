// Pipelined vectoring CORDIC giving the missing-ET magnitude and phi.
module mzg_cordic
  import mzg_pkg::*;
  import mzg_sums_pkg::*;
#(
    parameter type req_t = mzg_vector_t,
    parameter type rsp_t = mzg_polar_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic flush_i,
    input  req_t req_i,
    output rsp_t rsp_o
);

  typedef struct packed {
    logic [TAG_W-1:0]           tag;
    logic signed [CORDIC_W-1:0] x;
    logic signed [CORDIC_W-1:0] y;
    logic [ANGLE_W-1:0]         z;
  } rotation_t;

  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    logic [GAIN_PROD_W-2:0] magnitude;  // X times the gain correction
    logic [ANGLE_W-1:0]     z;
  } scaled_t;

  localparam int unsigned QUOT_W = GAIN_PROD_W - 1 - GAIN_SHIFT;
  localparam int unsigned GAIN_HALF_W = GAIN_W / 2;
  localparam int unsigned HALF_PROD_W = CORDIC_W - 1 + GAIN_HALF_W;

  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    logic [HALF_PROD_W-1:0] high;  // X times the upper byte of the gain correction
    logic [HALF_PROD_W-1:0] low;   // X times the lower byte
    logic [ANGLE_W-1:0]     z;
  } partial_t;

  logic        [CORDIC_ITER-1:0] rot_valid_q;
  rotation_t                     rot_q          [CORDIC_ITER];
  logic                          partial_valid_q;
  partial_t                      partial_q;
  logic                          scaled_valid_q;
  scaled_t                       scaled_q;

  // PRE-ROTATION AND FIRST ITERATION
  // X0 < 0 turns the vector by a half turn first. The first step then needs only |X0| + |Y0|
  // and a difference of the two magnitudes, so no negation sits in front of it.
  logic                          start_flip;
  logic                          start_y_neg;
  logic        [    ANGLE_W-1:0] start_z;
  logic signed [   CORDIC_W-1:0] start_x_mag;
  logic signed [   CORDIC_W-1:0] start_y_mag;
  rotation_t                     first_rot;

  always_comb begin
    start_flip    = req_i.x_neg && (req_i.x_mag != '0);
    start_y_neg   = (req_i.y_mag != '0) && (req_i.y_neg ^ start_flip);
    start_z       = start_flip ? ANGLE_HALF_TURN : '0;
    start_x_mag   = signed'(CORDIC_W'(req_i.x_mag));
    start_y_mag   = signed'(CORDIC_W'(req_i.y_mag));

    first_rot.tag = req_i.tag;
    first_rot.x   = start_x_mag + start_y_mag;
    if (start_y_neg) begin
      first_rot.y = start_x_mag - start_y_mag;
      first_rot.z = start_z - CORDIC_ATAN[0];
    end else begin
      first_rot.y = start_y_mag - start_x_mag;
      first_rot.z = start_z + CORDIC_ATAN[0];
    end
  end

  // ITERATIONS
  rotation_t rot_d[CORDIC_ITER];

  always_comb begin
    rot_d[0] = first_rot;
    for (int unsigned i = 1; i < CORDIC_ITER; i++) begin
      rot_d[i].tag = rot_q[i-1].tag;
      if (!rot_q[i-1].y[CORDIC_W-1]) begin
        rot_d[i].x = rot_q[i-1].x + (rot_q[i-1].y >>> i);
        rot_d[i].y = rot_q[i-1].y - (rot_q[i-1].x >>> i);
        rot_d[i].z = rot_q[i-1].z + CORDIC_ATAN[i];
      end else begin
        rot_d[i].x = rot_q[i-1].x - (rot_q[i-1].y >>> i);
        rot_d[i].y = rot_q[i-1].y + (rot_q[i-1].x >>> i);
        rot_d[i].z = rot_q[i-1].z - CORDIC_ATAN[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < CORDIC_ITER; i++) begin
      rot_q[i] <= rot_d[i];
    end
  end

  // GAIN CORRECTION
  // X never goes negative after the pre-rotation, so its sign bit is dropped. The product is
  // formed from two byte products in one stage and their sum in the next, because the whole
  // constant multiply missed the clock in synthesis of the block.
  rotation_t last_rot;
  logic      unused_last_y;

  assign last_rot      = rot_q[CORDIC_ITER-1];
  assign unused_last_y = ^last_rot.y;

  always_ff @(posedge clk) begin
    partial_q.tag  <= last_rot.tag;
    partial_q.high <= last_rot.x[CORDIC_W-2:0] * CORDIC_GAIN[GAIN_W-1:GAIN_HALF_W];
    partial_q.low  <= last_rot.x[CORDIC_W-2:0] * CORDIC_GAIN[GAIN_HALF_W-1:0];
    partial_q.z    <= last_rot.z;
  end

  always_ff @(posedge clk) begin
    scaled_q.tag       <= partial_q.tag;
    scaled_q.magnitude <= ((GAIN_PROD_W - 1)'(partial_q.high) << GAIN_HALF_W) +
        (GAIN_PROD_W - 1)'(partial_q.low);
    scaled_q.z         <= partial_q.z;
  end

  // ROUNDING AND SATURATION
  logic [    QUOT_W-1:0] quotient;
  logic [GAIN_SHIFT-1:0] remainder;
  logic                  round_up;
  logic [      QUOT_W:0] rounded;
  rsp_t                  result;
  rsp_t                  result_q;
  logic                  result_valid_q;

  always_comb begin
    quotient = scaled_q.magnitude[GAIN_PROD_W-2:GAIN_SHIFT];
    remainder = scaled_q.magnitude[GAIN_SHIFT-1:0];
    round_up = remainder[GAIN_SHIFT-1] && ((remainder[GAIN_SHIFT-2:0] != '0) || quotient[0]);
    rounded = {1'b0, quotient} + (QUOT_W + 1)'(round_up);

    result = '0;
    result.tag = scaled_q.tag;
    result.met = (rounded[QUOT_W:SUM_W] != '0) ? '1 : rounded[SUM_W-1:0];
    // (z + 128) >> 8 is the top byte of z plus the bit below it
    result.met_phi = scaled_q.z[ANGLE_W-1-:MET_PHI_W] + MET_PHI_W'(scaled_q.z[ANGLE_W-MET_PHI_W-1]);
  end

  always_ff @(posedge clk) begin
    result_q <= result;
  end

  // VALID CHAIN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_valid_q     <= '0;
      partial_valid_q <= 1'b0;
      scaled_valid_q  <= 1'b0;
      result_valid_q  <= 1'b0;
    end else if (flush_i) begin
      rot_valid_q     <= '0;
      partial_valid_q <= 1'b0;
      scaled_valid_q  <= 1'b0;
      result_valid_q  <= 1'b0;
    end else begin
      rot_valid_q     <= {rot_valid_q[CORDIC_ITER-2:0], req_i.valid};
      partial_valid_q <= rot_valid_q[CORDIC_ITER-1];
      scaled_valid_q  <= partial_valid_q;
      result_valid_q  <= scaled_valid_q;
    end
  end

  always_comb begin
    rsp_o       = result_q;
    rsp_o.valid = result_valid_q;
  end

  // ASSERTIONS
  // The input magnitudes stay below 2^25, so X and Y keep two spare bits through every step.
  for (genvar i = 0; i < CORDIC_ITER; i++) begin : g_range_check
    a_x_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      rot_valid_q[i] |-> (rot_q[i].x[CORDIC_W-1:CORDIC_W-2] == 2'b00))
    else $error("CORDIC X out of range at step %0d", i);

    a_y_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      rot_valid_q[i] |-> (rot_q[i].y[CORDIC_W-1] == rot_q[i].y[CORDIC_W-2]))
    else $error("CORDIC Y out of range at step %0d", i);
  end

  // A request in the flush cycle is dropped, and the flush is no longer high when that cycle's
  // attempt could be disabled, so the antecedent leaves it out.
  property p_latency;
    logic [TAG_W-1:0] tag;
    @(posedge clk) disable iff (!rst_n || flush_i) (req_i.valid && !flush_i,
    tag = req_i.tag
    ) |-> ##CORDIC_STAGES(rsp_o.valid && rsp_o.tag == tag);
  endproperty

  a_latency :
  assert property (p_latency)
  else $error("CORDIC result missing or out of step");

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n)
    !req_i.valid |-> ##CORDIC_STAGES !rsp_o.valid)
  else $error("CORDIC result without a request");

endmodule
