// Proof wrapper of the model swap unit with both stores left free behind their ports.
module fv_model_swap
  import mzg_pkg::*;
(
    input logic                              clk,
    input mzg_timing_t                       timing,
    input mzg_rbus_req_t                     rbus_req,
    input mzg_rbus_rsp_t                     store_rsp_0,
    input mzg_rbus_rsp_t                     store_rsp_1,
    input logic                              xing_enter,
    input logic          [        TAG_W-1:0] xing_tag,
    input logic          [NUM_ENSEMBLES-1:0] swap_ready,
    input logic          [NUM_ENSEMBLES-1:0] cancel_ready,
    input logic          [        TAG_W-1:0] pending_target_0,
    input logic          [        TAG_W-1:0] pending_target_1
);

  logic                              rst_n;
  mzg_rbus_rsp_t                     rbus_rsp;
  mzg_rbus_req_t                     store_req     [NUM_ENSEMBLES];
  mzg_rbus_rsp_t                     store_rsp     [NUM_ENSEMBLES];
  logic          [        TAG_W-1:0] pending_target[NUM_ENSEMBLES];
  logic          [NUM_ENSEMBLES-1:0] swap_arm;
  logic          [NUM_ENSEMBLES-1:0] swap_cancel;
  logic          [        TAG_W-1:0] swap_target;

  assign store_rsp[0] = store_rsp_0;
  assign store_rsp[1] = store_rsp_1;
  assign pending_target[0] = pending_target_0;
  assign pending_target[1] = pending_target_1;

  mzg_model_swap dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .timing_i        (timing),
      .rbus_req_i      (rbus_req),
      .rbus_rsp_o      (rbus_rsp),
      .store_req_o     (store_req),
      .store_rsp_i     (store_rsp),
      .xing_enter_i    (xing_enter),
      .xing_tag_i      (xing_tag),
      .swap_ready_i    (swap_ready),
      .cancel_ready_i  (cancel_ready),
      .pending_target_i(pending_target),
      .swap_arm_o      (swap_arm),
      .swap_cancel_o   (swap_cancel),
      .swap_target_o   (swap_target)
  );

  mzg_model_swap_sva u_sva (
      .clk             (clk),
      .rst_n           (rst_n),
      .orbit_len_i     (timing.orbit_len),
      .rbus_req_i      (rbus_req),
      .rbus_rsp_i      (rbus_rsp),
      .store_req_i     (store_req),
      .store_rsp_i     (store_rsp),
      .xing_enter_i    (xing_enter),
      .xing_tag_i      (xing_tag),
      .swap_ready_i    (swap_ready),
      .cancel_ready_i  (cancel_ready),
      .pending_target_i(pending_target),
      .swap_arm_i      (swap_arm),
      .swap_cancel_i   (swap_cancel),
      .swap_target_i   (swap_target)
  );

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // ENVIRONMENT
  // The host holds a request stable until an answer, from this unit or a store. A store answers
  // only its own request, with a single ready pulse. The readiness, the pending targets, the
  // entering crossing and the orbit length are free in every cycle.
  logic                              past_valid_q;
  mzg_rbus_req_t                     req_q;
  logic                              held_q;
  logic          [NUM_ENSEMBLES-1:0] store_ready_q;

  always_ff @(posedge clk) begin
    past_valid_q  <= !init_q;
    req_q         <= rbus_req;
    held_q        <= rbus_req.valid && !u_sva.answered;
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
  // The unit's state against the checker's view of the request in flight
  localparam logic [1:0] IDLE = 2'd0;
  localparam logic [1:0] STORE = 2'd1;
  localparam logic [1:0] DECIDE = 2'd2;
  localparam logic [1:0] DONE = 2'd3;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (dut.local_ready_q == (dut.state_q == DONE));
      assert (u_sva.decide_q == (dut.state_q == DECIDE));
      assert (u_sva.answer_q == (dut.state_q == DONE));
      assert (u_sva.forward_q == dut.store_valid_q);
      assert ((dut.state_q == STORE) == (dut.store_valid_q != '0));
      assert ((dut.state_q == IDLE) || (u_sva.valid_q && !u_sva.answered_q && held_q &&
                                         past_valid_q));
      assert ((dut.state_q != IDLE) || !u_sva.valid_q || u_sva.answered_q);
      assert ((dut.arm_q == '0) || (dut.state_q == DONE));
      assert ((dut.cancel_q == '0) || (dut.state_q == DONE));
      if ((dut.state_q == DECIDE) || (dut.state_q == DONE)) begin
        assert (rbus_req.valid && u_sva.local_word);
        assert (dut.local_write_q == rbus_req.write);
        assert (dut.local_reg_q == (u_sva.swap_word || u_sva.cancel_word));
        assert (dut.local_cancel_q == u_sva.cancel_form);
        assert (dut.named_q == u_sva.named);
        assert (dut.target_q == rbus_req.wdata[TAG_W-1:0]);
      end
      if (dut.state_q == DONE) begin
        assert (dut.arm_q == u_sva.arm_q);
        assert (dut.cancel_q == u_sva.cancel_q);
        assert (dut.local_err_q == u_sva.err_q);
      end
      if (dut.state_q == STORE) begin
        assert (rbus_req.valid && (dut.store_valid_q == u_sva.in_store));
        assert (dut.store_write_q == rbus_req.write);
        assert (dut.store_wdata_q == rbus_req.wdata);
      end
    end
  end

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (swap_arm == 2'b11);
      cover (swap_arm == 2'b10);
      cover (swap_cancel == 2'b11);
      cover (swap_cancel == 2'b01);
      cover (u_sva.answer_q && rbus_rsp.err && rbus_req.write && u_sva.swap_word &&
             (swap_ready != '0));
      cover (u_sva.answer_q && rbus_rsp.err && u_sva.cancel_form && (cancel_ready == 2'b01) &&
             (rbus_req.wdata[17:16] == 2'b11));
      cover (u_sva.decide_q && u_sva.cancel_form && (cancel_ready == 2'b11) && (u_sva.fires == 2'b10)
             && (rbus_req.wdata[17:16] == 2'b11));
      cover (store_rsp_1.ready && (store_req[1].addr == 14'h803));
      cover (store_rsp_0.ready && (store_req[0].addr == 14'h808));
      cover (store_rsp_1.ready && (store_req[1].addr == 14'h80B));
    end
  end

endmodule
