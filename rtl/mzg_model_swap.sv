// Model window split over the ensembles' stores, with the joint swap and cancel registers.
module mzg_model_swap
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter type bus_req_t = mzg_rbus_req_t,
    parameter type bus_rsp_t = mzg_rbus_rsp_t
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  mzg_timing_t                     timing_i,
    input  bus_req_t                        rbus_req_i,
    output bus_rsp_t                        rbus_rsp_o,
    output bus_req_t                        store_req_o   [NUM_ENSEMBLES],
    input  bus_rsp_t                        store_rsp_i   [NUM_ENSEMBLES],
    input  logic        [NUM_ENSEMBLES-1:0] swap_ready_i,
    input  logic        [NUM_ENSEMBLES-1:0] cancel_ready_i,
    output logic        [NUM_ENSEMBLES-1:0] swap_arm_o,
    output logic        [NUM_ENSEMBLES-1:0] swap_cancel_o,
    output logic        [        TAG_W-1:0] swap_target_o
);

  // WINDOW LAYOUT
  localparam int unsigned ADDR_W = 14;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned BANK_ADDR_W = 11;
  localparam int unsigned REG_ADDR_W = 2;
  localparam int unsigned MASK_LSB = 16;
  localparam int unsigned CANCEL_BIT = 31;

  localparam logic [ADDR_W-1:0] STORE_REG_BASE = 14'h800;
  localparam logic [ADDR_W-1:0] REG_SWAP = 14'h1804;
  localparam logic [ADDR_W-1:0] REG_CANCEL = 14'h1805;

  // Upper address bits of each store's bank and register range, per ensemble
  localparam logic [ADDR_W-BANK_ADDR_W-1:0] BANK_PAGE[NUM_ENSEMBLES] = '{3'b010, 3'b101};
  localparam logic [ADDR_W-REG_ADDR_W-1:0] REG_PAGE[NUM_ENSEMBLES] = '{12'h600, 12'h700};

  typedef enum logic {
    LOCAL_IDLE,
    LOCAL_DONE
  } local_state_e;

  // ADDRESS DECODE
  logic [       ADDR_W-1:0] addr;
  logic [NUM_ENSEMBLES-1:0] to_bank;
  logic [NUM_ENSEMBLES-1:0] to_regs;
  logic [NUM_ENSEMBLES-1:0] to_store;
  logic                     is_swap;
  logic                     is_cancel;

  assign addr = rbus_req_i.addr;

  for (genvar e = 0; e < NUM_ENSEMBLES; e++) begin : g_decode
    assign to_bank[e]  = (addr[ADDR_W-1:BANK_ADDR_W] == BANK_PAGE[e]);
    assign to_regs[e]  = (addr[ADDR_W-1:REG_ADDR_W] == REG_PAGE[e]);
    assign to_store[e] = to_bank[e] || to_regs[e];
  end

  assign is_swap   = (addr == REG_SWAP);
  assign is_cancel = (addr == REG_CANCEL);

  // STORE REQUESTS
  // Forwarded through the decode alone, so every store access keeps the wait states it had
  // with one store. The register file drives the request from flops.
  for (genvar e = 0; e < NUM_ENSEMBLES; e++) begin : g_forward
    always_comb begin
      store_req_o[e] = rbus_req_i;
      store_req_o[e].valid = rbus_req_i.valid && to_store[e];
      store_req_o[e].addr = to_regs[e] ? (STORE_REG_BASE | ADDR_W'(addr[REG_ADDR_W-1:0])) :
          ADDR_W'(addr[BANK_ADDR_W-1:0]);
    end
  end

  // SWAP AND CANCEL
  // MODEL_CANCEL is a MODEL_SWAP write with the cancel bit forced. An empty mask names
  // ensemble 0, the form of a single-ensemble host.
  local_state_e                     state_q;
  logic                             local_accept;
  logic                             cancel_request;
  logic         [NUM_ENSEMBLES-1:0] mask;
  logic         [NUM_ENSEMBLES-1:0] named;
  logic         [        TAG_W-1:0] target;
  logic                             swap_allowed;
  logic                             cancel_allowed;
  logic                             swap_accept;
  logic                             cancel_accept;
  logic                             local_err;

  assign local_accept = (state_q == LOCAL_IDLE) && rbus_req_i.valid && !(|to_store);
  assign cancel_request = is_cancel || rbus_req_i.wdata[CANCEL_BIT];
  assign mask = rbus_req_i.wdata[MASK_LSB+:NUM_ENSEMBLES];
  assign named = (mask == '0) ? NUM_ENSEMBLES'(1) : mask;
  assign target = rbus_req_i.wdata[TAG_W-1:0];

  assign swap_allowed = ((swap_ready_i & named) == named) && (target < timing_i.orbit_len);
  assign cancel_allowed = ((cancel_ready_i & named) == named);
  assign swap_accept = local_accept && rbus_req_i.write && is_swap && !cancel_request &&
      swap_allowed;
  assign cancel_accept = local_accept && rbus_req_i.write && (is_swap || is_cancel) &&
      cancel_request && cancel_allowed;

  // The stores take the arm and the cancel at the edge that ends this cycle, as they took a
  // swap write of their own window.
  assign swap_arm_o = swap_accept ? named : '0;
  assign swap_cancel_o = cancel_accept ? named : '0;
  assign swap_target_o = target;

  always_comb begin
    local_err = 1'b1;
    if (is_swap || is_cancel) begin
      local_err = rbus_req_i.write && !swap_accept && !cancel_accept;
    end
  end

  // LOCAL RESPONSE
  logic local_ready_q;
  logic local_err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= LOCAL_IDLE;
      local_ready_q <= 1'b0;
      local_err_q   <= 1'b0;
    end else begin
      local_ready_q <= 1'b0;
      local_err_q   <= 1'b0;
      unique case (state_q)
        LOCAL_IDLE: begin
          if (local_accept) begin
            state_q       <= LOCAL_DONE;
            local_ready_q <= 1'b1;
            local_err_q   <= local_err;
          end
        end
        LOCAL_DONE: begin
          state_q <= LOCAL_IDLE;
        end
      endcase
    end
  end

  // RESPONSE MERGE
  // Only the addressed store answers, and a store holds its read data after the ready pulse,
  // so each store's data is gated by its own ready.
  always_comb begin
    rbus_rsp_o = '0;
    rbus_rsp_o.ready = local_ready_q;
    rbus_rsp_o.err = local_err_q;
    for (int unsigned e = 0; e < NUM_ENSEMBLES; e++) begin
      rbus_rsp_o.ready = rbus_rsp_o.ready | store_rsp_i[e].ready;
      rbus_rsp_o.err = rbus_rsp_o.err | (store_rsp_i[e].ready & store_rsp_i[e].err);
      rbus_rsp_o.rdata = rbus_rsp_o.rdata | (store_rsp_i[e].rdata & {WORD_W{store_rsp_i[e].ready}});
    end
  end

  // Only orbit_len of the timing bundle matters here, and no field of the configuration
  logic unused_inputs;
  assign unused_inputs = ^{timing_i.running, timing_i.flush, timing_i.phase, timing_i.crossing,
                           timing_i.crossing_start, timing_i.align_depth, timing_i.resync, CFG};

  // ELABORATION CHECKS
  if (NUM_ENSEMBLES != 2) begin : g_two_ensembles
    $error("mzg_model_swap: the window maps two stores, not %0d", NUM_ENSEMBLES);
  end

  // ASSERTIONS
  a_arm_only_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (swap_arm_o & ~swap_ready_i) == '0);

  a_cancel_only_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (swap_cancel_o & ~cancel_ready_i) == '0);

  a_arm_all_named :
  assert property (@(posedge clk) disable iff (!rst_n)
      (swap_arm_o != '0) |-> (swap_arm_o == named) && swap_accept);

  a_cancel_all_named :
  assert property (@(posedge clk) disable iff (!rst_n)
      (swap_cancel_o != '0) |-> (swap_cancel_o == named) && cancel_accept);

  a_arm_in_orbit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (swap_arm_o != '0) |-> swap_target_o < timing_i.orbit_len);

  a_never_arm_and_cancel :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((swap_arm_o != '0) && (swap_cancel_o != '0)));

  a_one_store_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {store_req_o[1].valid, store_req_o[0].valid}
  ));

  a_one_responder :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {store_rsp_i[1].ready, store_rsp_i[0].ready, local_ready_q}
  ));

  a_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rbus_rsp_o.ready |=> !rbus_rsp_o.ready);

  a_ready_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) rbus_rsp_o.ready |-> rbus_req_i.valid);

  a_err_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rbus_rsp_o.err |-> rbus_rsp_o.ready);

endmodule
