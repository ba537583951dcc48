// Reset synchronizer with asynchronous assertion and release on the second clock edge.
module mzg_reset_sync (
    input  logic clk,
    input  logic rst_n_i,
    output logic rst_n_o
);

  localparam int unsigned SYNC_STAGES = 2;

  logic [SYNC_STAGES-1:0] sync_q;

  always_ff @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[SYNC_STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_o = sync_q[SYNC_STAGES-1];

  // ASSERTIONS
  a_assert_async :
  assert property (@(posedge clk) !rst_n_i |-> !rst_n_o)
  else $error("synchronized reset high while the reset input is low");

  a_release_late :
  assert property (@(posedge clk) $rose(rst_n_o) |-> $past(rst_n_i, SYNC_STAGES))
  else $error("synchronized reset released early");

endmodule
