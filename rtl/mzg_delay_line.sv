// Balancing delay line for per-crossing results waiting for the sorted lists.
module mzg_delay_line #(
    parameter type data_t = logic,
    parameter int unsigned DEPTH = 1
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  flush_i,
    input  logic  valid_i,
    input  data_t data_i,
    output logic  valid_o,
    output data_t data_o
);

  if (DEPTH < 1) begin : g_depth_check
    $error("mzg_delay_line needs a depth of at least 1, got %0d", DEPTH);
  end

  // VALID CHAIN
  logic [DEPTH-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q[0] <= valid_i;
      for (int unsigned s = 1; s < DEPTH; s++) begin
        valid_q[s] <= valid_q[s-1];
      end
    end
  end

  // DATA CHAIN
  // Data registers load only behind a valid stage and are reset, so the output reads zero
  // until the first crossing arrives and then holds between crossings.
  data_t data_q[DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < DEPTH; s++) begin
        data_q[s] <= '0;
      end
    end else begin
      if (valid_i) begin
        data_q[0] <= data_i;
      end
      for (int unsigned s = 1; s < DEPTH; s++) begin
        if (valid_q[s-1]) begin
          data_q[s] <= data_q[s-1];
        end
      end
    end
  end

  assign valid_o = valid_q[DEPTH-1];
  assign data_o  = data_q[DEPTH-1];

  // ASSERTIONS
  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) flush_i |=> valid_q == '0)
  else $error("delay line holds a crossing after the flush");

endmodule
