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
    output bus_req_t                        store_req_o     [NUM_ENSEMBLES],
    input  bus_rsp_t                        store_rsp_i     [NUM_ENSEMBLES],
    input  logic                            xing_enter_i,
    input  logic        [        TAG_W-1:0] xing_tag_i,
    input  logic        [NUM_ENSEMBLES-1:0] swap_ready_i,
    input  logic        [NUM_ENSEMBLES-1:0] cancel_ready_i,
    input  logic        [        TAG_W-1:0] pending_target_i[NUM_ENSEMBLES],
    output logic        [NUM_ENSEMBLES-1:0] swap_arm_o,
    output logic        [NUM_ENSEMBLES-1:0] swap_cancel_o,
    output logic        [        TAG_W-1:0] swap_target_o
);

  // WINDOW LAYOUT
  localparam int unsigned ADDR_W = 14;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned BANK_ADDR_W = 11;
  localparam int unsigned REG_ADDR_W = 4;
  localparam int unsigned LOCAL_OFFSET_BIT = 2;  // register page offsets 4 to 7 and 12 to 15
  localparam int unsigned MASK_LSB = 16;
  localparam int unsigned CANCEL_BIT = 31;

  localparam logic [ADDR_W-1:0] STORE_REG_BASE = 14'h800;
  localparam logic [ADDR_W-1:0] REG_SWAP = 14'h1804;
  localparam logic [ADDR_W-1:0] REG_CANCEL = 14'h1805;

  // Upper address bits of each store's bank and register page, per ensemble
  localparam logic [ADDR_W-BANK_ADDR_W-1:0] BANK_PAGE[NUM_ENSEMBLES] = '{3'b010, 3'b101};
  localparam logic [ADDR_W-REG_ADDR_W-1:0] REG_PAGE[NUM_ENSEMBLES] = '{10'h180, 10'h1C0};

  typedef enum logic [1:0] {
    WINDOW_IDLE,
    WINDOW_STORE,
    WINDOW_DECIDE,
    WINDOW_DONE
  } window_state_e;

  // ADDRESS DECODE
  logic [       ADDR_W-1:0] addr;
  logic [NUM_ENSEMBLES-1:0] to_bank;
  logic [NUM_ENSEMBLES-1:0] to_regs;
  logic [NUM_ENSEMBLES-1:0] to_store;
  logic                     is_swap;
  logic                     is_cancel;
  logic [NUM_ENSEMBLES-1:0] mask;
  logic [       ADDR_W-1:0] store_addr;

  assign addr = rbus_req_i.addr;

  // A register page offset keeps its value in the store, so offsets 0 to 3 reach the check
  // registers at 0x800 and offsets 8 to 11 the scrub registers at 0x808. Offsets with bit 2 set
  // are MODEL_SWAP, MODEL_CANCEL or unmapped, and stay here.
  for (genvar e = 0; e < NUM_ENSEMBLES; e++) begin : g_decode
    assign to_bank[e]  = (addr[ADDR_W-1:BANK_ADDR_W] == BANK_PAGE[e]);
    assign to_regs[e]  = (addr[ADDR_W-1:REG_ADDR_W] == REG_PAGE[e]) && !addr[LOCAL_OFFSET_BIT];
    assign to_store[e] = to_bank[e] || to_regs[e];
  end

  assign is_swap = (addr == REG_SWAP);
  assign is_cancel = (addr == REG_CANCEL);

  assign mask = rbus_req_i.wdata[MASK_LSB+:NUM_ENSEMBLES];
  assign store_addr = (|to_regs) ? (STORE_REG_BASE | ADDR_W'(addr[REG_ADDR_W-1:0])) :
      ADDR_W'(addr[BANK_ADDR_W-1:0]);

  // REQUEST REGISTER
  // Every request is registered before it is forwarded or decided, so no path runs from the
  // register file through this unit into a store. This costs the model window one wait state.
  window_state_e                     state_q;
  logic          [NUM_ENSEMBLES-1:0] store_valid_q;
  logic                              store_write_q;
  logic          [       ADDR_W-1:0] store_addr_q;
  logic          [       WORD_W-1:0] store_wdata_q;
  logic                              local_write_q;
  logic                              local_reg_q;  // MODEL_SWAP or MODEL_CANCEL
  logic                              local_cancel_q;
  logic          [NUM_ENSEMBLES-1:0] named_q;
  logic          [        TAG_W-1:0] target_q;
  logic          [NUM_ENSEMBLES-1:0] store_ready;
  logic                              store_answered;

  for (genvar e = 0; e < NUM_ENSEMBLES; e++) begin : g_store_ready
    assign store_ready[e] = store_rsp_i[e].ready;
  end

  assign store_answered = |(store_valid_q & store_ready);

  // SWAP AND CANCEL DECISION
  // A store that fires in the deciding cycle has dropped its pending flag by the time the
  // cancel pulse arrives, so the fire is found here from the entering tag and the store's target.
  logic [NUM_ENSEMBLES-1:0] fires;
  logic                     swap_allowed;
  logic                     cancel_allowed;
  logic                     swap_accept;
  logic                     cancel_accept;
  logic                     local_err;

  for (genvar e = 0; e < NUM_ENSEMBLES; e++) begin : g_fires
    assign fires[e] = cancel_ready_i[e] && xing_enter_i && (xing_tag_i == pending_target_i[e]);
  end

  assign swap_allowed = ((swap_ready_i & named_q) == named_q) && (target_q < timing_i.orbit_len);
  assign cancel_allowed = ((cancel_ready_i & ~fires & named_q) == named_q);
  assign swap_accept = local_write_q && local_reg_q && !local_cancel_q && swap_allowed;
  assign cancel_accept = local_write_q && local_reg_q && local_cancel_q && cancel_allowed;
  assign local_err = local_reg_q ? (local_write_q && !swap_accept && !cancel_accept) : 1'b1;

  // WINDOW STATE
  logic [NUM_ENSEMBLES-1:0] arm_q;
  logic [NUM_ENSEMBLES-1:0] cancel_q;
  logic                     local_ready_q;
  logic                     local_err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= WINDOW_IDLE;
      store_valid_q  <= '0;
      local_write_q  <= 1'b0;
      local_reg_q    <= 1'b0;
      local_cancel_q <= 1'b0;
      named_q        <= '0;
      target_q       <= '0;
      arm_q          <= '0;
      cancel_q       <= '0;
      local_ready_q  <= 1'b0;
      local_err_q    <= 1'b0;
    end else begin
      arm_q         <= '0;
      cancel_q      <= '0;
      local_ready_q <= 1'b0;
      local_err_q   <= 1'b0;
      unique case (state_q)
        WINDOW_IDLE: begin
          if (rbus_req_i.valid) begin
            if (|to_store) begin
              state_q       <= WINDOW_STORE;
              store_valid_q <= to_store;
            end else begin
              state_q        <= WINDOW_DECIDE;
              local_write_q  <= rbus_req_i.write;
              local_reg_q    <= is_swap || is_cancel;
              local_cancel_q <= is_cancel || rbus_req_i.wdata[CANCEL_BIT];
              named_q        <= (mask == '0) ? NUM_ENSEMBLES'(1) : mask;
              target_q       <= rbus_req_i.wdata[TAG_W-1:0];
            end
          end
        end
        // The register file drops its request in the cycle after the store's ready, which is
        // the cycle this unit is idle again.
        WINDOW_STORE: begin
          if (store_answered) begin
            state_q       <= WINDOW_IDLE;
            store_valid_q <= '0;
          end
        end
        // The pulses reach the stores in the cycle this unit answers, and act in that cycle
        WINDOW_DECIDE: begin
          state_q       <= WINDOW_DONE;
          arm_q         <= swap_accept ? named_q : '0;
          cancel_q      <= cancel_accept ? named_q : '0;
          local_ready_q <= 1'b1;
          local_err_q   <= local_err;
        end
        WINDOW_DONE: begin
          state_q <= WINDOW_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == WINDOW_IDLE) && rbus_req_i.valid) begin
      store_write_q <= rbus_req_i.write;
      store_addr_q  <= store_addr;
      store_wdata_q <= rbus_req_i.wdata;
    end
  end

  // OUTPUTS
  for (genvar e = 0; e < NUM_ENSEMBLES; e++) begin : g_store_req
    always_comb begin
      store_req_o[e] = '0;
      store_req_o[e].valid = store_valid_q[e];
      store_req_o[e].write = store_write_q;
      store_req_o[e].addr = store_addr_q;
      store_req_o[e].wdata = store_wdata_q;
    end
  end

  assign swap_arm_o    = arm_q;
  assign swap_cancel_o = cancel_q;
  assign swap_target_o = target_q;

  always_comb begin
    rbus_rsp_o = '0;
    rbus_rsp_o.ready = local_ready_q;
    rbus_rsp_o.err = local_err_q;
  end

  // Only orbit_len of the timing bundle and the ready of each store answer matter here
  logic unused_inputs;
  assign unused_inputs = ^{timing_i.running, timing_i.flush, timing_i.phase, timing_i.crossing,
                           timing_i.crossing_start, timing_i.align_depth, timing_i.resync, CFG,
                           store_rsp_i[0].err, store_rsp_i[0].rdata, store_rsp_i[1].err,
                           store_rsp_i[1].rdata};

  // ELABORATION CHECKS
  if (NUM_ENSEMBLES != 2) begin : g_two_ensembles
    $error("mzg_model_swap: the window maps two stores, not %0d", NUM_ENSEMBLES);
  end

  // ASSERTIONS
  // That a pulse finds its store still ready is asserted in the store, because it rests on the
  // store keeping its readiness until the pulse arrives.
  a_arm_all_named :
  assert property (@(posedge clk) disable iff (!rst_n)
      (swap_arm_o != '0) |-> (swap_arm_o == named_q) && $past(
      swap_accept
  ));

  a_cancel_all_named :
  assert property (@(posedge clk) disable iff (!rst_n)
      (swap_cancel_o != '0) |-> (swap_cancel_o == named_q) && $past(
      cancel_accept
  ));

  a_arm_in_orbit :
  assert property (@(posedge clk) disable iff (!rst_n) (swap_arm_o != '0) |-> $past(
      swap_target_o < timing_i.orbit_len
  ));

  a_never_arm_and_cancel :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((swap_arm_o != '0) && (swap_cancel_o != '0)));

  a_pulse_with_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (swap_arm_o != '0) || (swap_cancel_o != '0) |-> rbus_rsp_o.ready && !rbus_rsp_o.err);

  a_pulse_outside_store_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      (swap_arm_o != '0) || (swap_cancel_o != '0) |-> store_valid_q == '0);

  a_store_register_in_map :
  assert property (@(posedge clk) disable iff (!rst_n)
      (store_valid_q != '0) && store_addr_q[BANK_ADDR_W] |->
      (store_addr_q[ADDR_W-1:REG_ADDR_W] == STORE_REG_BASE[ADDR_W-1:REG_ADDR_W])
      && !store_addr_q[LOCAL_OFFSET_BIT]);

  a_register_page_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == WINDOW_IDLE) && rbus_req_i.valid && (|to_regs) |=>
      (store_valid_q == $past(
      to_regs
  )) && (store_addr_q == (STORE_REG_BASE | ADDR_W'($past(
      addr[REG_ADDR_W-1:0]
  )))));

  a_one_store_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(store_valid_q));

  a_store_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (store_valid_q != '0) && !store_answered |=> $stable(
      store_valid_q
  ) && $stable(
      store_write_q
  ) && $stable(
      store_addr_q
  ) && $stable(
      store_wdata_q
  ));

  a_one_responder :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({store_ready, local_ready_q}));

  a_store_answers_own_request :
  assert property (@(posedge clk) disable iff (!rst_n) (store_ready & ~store_valid_q) == '0);

  a_unmapped_refused :
  assert property (@(posedge clk) disable iff (!rst_n) rbus_rsp_o.ready && !local_reg_q |->
      rbus_rsp_o.err);

  a_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rbus_rsp_o.ready |=> !rbus_rsp_o.ready);

  a_ready_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) rbus_rsp_o.ready |-> rbus_req_i.valid);

  a_err_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rbus_rsp_o.err |-> rbus_rsp_o.ready);

endmodule
