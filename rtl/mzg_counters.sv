// Saturating error counters per input lane and receiver class, read through the register bus.
module mzg_counters
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter type bus_req_t = mzg_rbus_req_t,
    parameter type bus_rsp_t = mzg_rbus_rsp_t
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic     [NUM_LANES-1:0][NUM_CLASSES-1:0] class_pulse_i,
    input  logic                                      clear_i,
    input  bus_req_t                                  rbus_req_i,
    output bus_rsp_t                                  rbus_rsp_o
);

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned CLASS_SLOTS = 8;  // word address 8*lane + class
  localparam int unsigned CLASS_SEL_W = $clog2(CLASS_SLOTS);
  localparam int unsigned LANE_SEL_W = $clog2(NUM_LANES);
  localparam int unsigned ADDR_W = $bits(rbus_req_i.addr);
  localparam int unsigned DATA_W = $bits(rbus_rsp_o.rdata);

  if (NUM_CLASSES > CLASS_SLOTS) begin : g_class_check
    $error("NUM_CLASSES does not fit the counter window stride");
  end

  // COUNTERS
  logic [NUM_LANES-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] count_q;

  // An increment in the cycle of a clear lands on the cleared value
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[lane][c] <= '0;
        end else if (clear_i) begin
          count_q[lane][c] <= COUNT_W'(class_pulse_i[lane][c]);
        end else if (class_pulse_i[lane][c] && (count_q[lane][c] != '1)) begin
          count_q[lane][c] <= count_q[lane][c] + 1'b1;
        end
      end
    end
  end

  // BUS ACCESS
  logic     [ LANE_SEL_W-1:0] read_lane;
  logic     [CLASS_SEL_W-1:0] read_class;
  logic                       mapped;
  logic                       accept;
  logic     [     DATA_W-1:0] read_value;
  bus_rsp_t                   rsp_q;

  assign read_class = rbus_req_i.addr[CLASS_SEL_W-1:0];
  assign read_lane = rbus_req_i.addr[CLASS_SEL_W+:LANE_SEL_W];
  assign mapped = (rbus_req_i.addr[ADDR_W-1:CLASS_SEL_W+LANE_SEL_W] == '0)
      && (read_lane < LANE_SEL_W'(NUM_LANES)) && (read_class < CLASS_SEL_W'(NUM_CLASSES));

  // The request stays valid in the cycle of its ready pulse, so that cycle is not a new access
  assign accept = rbus_req_i.valid && !rsp_q.ready;

  always_comb begin
    read_value = '0;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        if ((read_lane == LANE_SEL_W'(lane)) && (read_class == CLASS_SEL_W'(c))) begin
          read_value = DATA_W'(count_q[lane][c]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else begin
      rsp_q.ready <= accept;
      rsp_q.err   <= accept && (rbus_req_i.write || !mapped);
      rsp_q.rdata <= (accept && !rbus_req_i.write && mapped) ? read_value : '0;
    end
  end

  assign rbus_rsp_o = rsp_q;

  // The configuration does not change the counter window
  logic unused_cfg;
  assign unused_cfg = ^CFG;

  // ASSERTIONS
  a_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rbus_rsp_o.ready |=> !rbus_rsp_o.ready);

  a_ready_answers_request :
  assert property (@(posedge clk) disable iff (!rst_n) rbus_rsp_o.ready |-> rbus_req_i.valid);

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbus_req_i.valid && !rbus_rsp_o.ready |=> rbus_req_i.valid && $stable(
      rbus_req_i.addr
  ) && $stable(
      rbus_req_i.write
  ) && $stable(
      rbus_req_i.wdata
  ));

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_onehot
    a_one_class_per_frame :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(class_pulse_i[lane]));
  end

endmodule
