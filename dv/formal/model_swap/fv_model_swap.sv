// Proof wrapper of the model swap unit with both stores left free behind their ports.
module fv_model_swap
  import mzg_pkg::*;
(
    input logic                              clk,
    input mzg_timing_t                       timing,
    input mzg_rbus_req_t                     rbus_req,
    input mzg_rbus_rsp_t                     store_rsp_0,
    input mzg_rbus_rsp_t                     store_rsp_1,
    input logic          [NUM_ENSEMBLES-1:0] swap_ready,
    input logic          [NUM_ENSEMBLES-1:0] cancel_ready
);

  logic                              rst_n;
  mzg_rbus_rsp_t                     rbus_rsp;
  mzg_rbus_req_t                     store_req     [NUM_ENSEMBLES];
  mzg_rbus_rsp_t                     store_rsp     [NUM_ENSEMBLES];
  logic          [NUM_ENSEMBLES-1:0] swap_arm;
  logic          [NUM_ENSEMBLES-1:0] swap_cancel;
  logic          [        TAG_W-1:0] swap_target;

  assign store_rsp[0] = store_rsp_0;
  assign store_rsp[1] = store_rsp_1;

  mzg_model_swap dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .timing_i      (timing),
      .rbus_req_i    (rbus_req),
      .rbus_rsp_o    (rbus_rsp),
      .store_req_o   (store_req),
      .store_rsp_i   (store_rsp),
      .swap_ready_i  (swap_ready),
      .cancel_ready_i(cancel_ready),
      .swap_arm_o    (swap_arm),
      .swap_cancel_o (swap_cancel),
      .swap_target_o (swap_target)
  );

  mzg_model_swap_sva u_sva (
      .clk           (clk),
      .rst_n         (rst_n),
      .orbit_len_i   (timing.orbit_len),
      .rbus_req_i    (rbus_req),
      .rbus_rsp_i    (rbus_rsp),
      .store_req_i   (store_req),
      .store_rsp_i   (store_rsp),
      .swap_ready_i  (swap_ready),
      .cancel_ready_i(cancel_ready),
      .swap_arm_i    (swap_arm),
      .swap_cancel_i (swap_cancel),
      .swap_target_i (swap_target)
  );

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // ENVIRONMENT
  // The host holds a request stable until ready. A store answers only its own request, with a
  // single ready pulse. The ready inputs and the orbit length are free in every cycle.
  logic                              past_valid_q;
  mzg_rbus_req_t                     req_q;
  logic                              held_q;
  logic          [NUM_ENSEMBLES-1:0] store_ready_q;

  always_ff @(posedge clk) begin
    past_valid_q  <= !init_q;
    req_q         <= rbus_req;
    held_q        <= rbus_req.valid && !rbus_rsp.ready;
    store_ready_q <= {store_rsp_1.ready, store_rsp_0.ready};
  end

  always_comb begin
    if (!rst_n) begin
      assume (!rbus_req.valid);
    end
    if (past_valid_q && held_q) begin
      assume (rbus_req == req_q);
    end
    for (int e = 0; e < NUM_ENSEMBLES; e++) begin
      if (store_rsp[e].ready) begin
        assume (store_req[e].valid && !store_ready_q[e]);
      end
    end
  end

  // INDUCTION HELPERS
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (dut.local_ready_q == (dut.state_q != '0));
      assert (u_sva.local_start_q == dut.local_ready_q);
      assert (!dut.local_ready_q || (u_sva.valid_q && !u_sva.ready_q && held_q));
    end
  end

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (swap_arm == 2'b11);
      cover (swap_arm == 2'b10);
      cover (swap_cancel == 2'b11);
      cover (swap_cancel == 2'b01);
      cover (u_sva.local_rsp && rbus_rsp.err && rbus_req.write && u_sva.swap_word &&
             (swap_ready != '0));
      cover (u_sva.local_rsp && rbus_rsp.err && u_sva.cancel_form && (cancel_ready == 2'b01) &&
             (rbus_req.wdata[17:16] == 2'b11));
      cover (store_rsp_1.ready && rbus_rsp.ready);
    end
  end

endmodule
