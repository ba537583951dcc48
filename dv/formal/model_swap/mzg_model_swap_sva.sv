// Window split, joint swap and joint cancel properties of the model swap unit, from its ports.
module mzg_model_swap_sva
  import mzg_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic          [     TAG_W-1:0] orbit_len_i,
    input mzg_rbus_req_t                  rbus_req_i,
    input mzg_rbus_rsp_t                  rbus_rsp_i,
    input mzg_rbus_req_t                  store_req_i    [NUM_ENSEMBLES],
    input mzg_rbus_rsp_t                  store_rsp_i    [NUM_ENSEMBLES],
    input logic          [NUM_ENSEMBLES-1:0] swap_ready_i,
    input logic          [NUM_ENSEMBLES-1:0] cancel_ready_i,
    input logic          [NUM_ENSEMBLES-1:0] swap_arm_i,
    input logic          [NUM_ENSEMBLES-1:0] swap_cancel_i,
    input logic          [     TAG_W-1:0] swap_target_i
);

  localparam logic [13:0] REG_SWAP = 14'h1804;
  localparam logic [13:0] REG_CANCEL = 14'h1805;
  localparam logic [13:0] STORE_REG_BASE = 14'h800;
  localparam logic [13:0] BANK_BASE[NUM_ENSEMBLES] = '{14'h1000, 14'h2800};
  localparam logic [13:0] REG_BASE[NUM_ENSEMBLES] = '{14'h1800, 14'h1C00};
  localparam int unsigned BANK_WORDS = 'h800;
  localparam int unsigned STORE_REGS = 4;

  // WINDOW DECODE
  logic [              13:0] addr;
  logic [NUM_ENSEMBLES-1:0]  in_bank;
  logic [NUM_ENSEMBLES-1:0]  in_regs;
  logic [              13:0] store_addr      [NUM_ENSEMBLES];
  logic                      local_word;
  logic                      swap_word;
  logic                      cancel_word;

  assign addr = rbus_req_i.addr;

  always_comb begin
    for (int e = 0; e < NUM_ENSEMBLES; e++) begin
      in_bank[e] = (addr >= BANK_BASE[e]) && (32'(addr) < 32'(BANK_BASE[e]) + BANK_WORDS);
      in_regs[e] = (addr >= REG_BASE[e]) && (32'(addr) < 32'(REG_BASE[e]) + STORE_REGS);
      store_addr[e] = in_regs[e] ? STORE_REG_BASE + (addr - REG_BASE[e]) : addr - BANK_BASE[e];
    end
  end

  assign local_word  = !(|in_bank) && !(|in_regs);
  assign swap_word   = (addr == REG_SWAP);
  assign cancel_word = (addr == REG_CANCEL);

  // SWAP AND CANCEL RULES
  logic [NUM_ENSEMBLES-1:0] named;
  logic                     cancel_form;
  logic                     swap_rule;
  logic                     cancel_rule;

  assign named = (rbus_req_i.wdata[16+:NUM_ENSEMBLES] == '0) ? NUM_ENSEMBLES'(1) :
      rbus_req_i.wdata[16+:NUM_ENSEMBLES];
  assign cancel_form = cancel_word || rbus_req_i.wdata[31];
  assign swap_rule = rbus_req_i.write && swap_word && !cancel_form &&
      ((swap_ready_i & named) == named) && (rbus_req_i.wdata[TAG_W-1:0] < orbit_len_i);
  assign cancel_rule = rbus_req_i.write && (swap_word || cancel_word) && cancel_form &&
      ((cancel_ready_i & named) == named);

  // REQUEST START
  // A request is seen for the first time in the cycle its valid rises or follows a ready.
  logic valid_q;
  logic ready_q;
  logic new_request;
  logic local_start_q;
  logic local_err_q;
  logic local_rsp;

  assign new_request = rbus_req_i.valid && (!valid_q || ready_q);
  assign local_rsp = rbus_rsp_i.ready && local_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q       <= 1'b0;
      ready_q       <= 1'b0;
      local_start_q <= 1'b0;
      local_err_q   <= 1'b0;
    end else begin
      valid_q       <= rbus_req_i.valid;
      ready_q       <= rbus_rsp_i.ready;
      local_start_q <= new_request && local_word;
      local_err_q   <= (swap_word || cancel_word) ?
          (rbus_req_i.write && !swap_rule && !cancel_rule) : 1'b1;
    end
  end

  logic [NUM_ENSEMBLES-1:0] arm_expected;
  logic [NUM_ENSEMBLES-1:0] cancel_expected;
  logic                     forward_ok;
  logic                     merge_ok;
  logic                     answer_ok;

  assign arm_expected = (new_request && swap_rule) ? named : '0;
  assign cancel_expected = (new_request && cancel_rule) ? named : '0;

  always_comb begin
    forward_ok = 1'b1;
    merge_ok = 1'b1;
    for (int e = 0; e < NUM_ENSEMBLES; e++) begin
      if (store_req_i[e].valid != (rbus_req_i.valid && (in_bank[e] || in_regs[e]))) begin
        forward_ok = 1'b0;
      end
      if (store_req_i[e].valid && ((store_req_i[e].addr != store_addr[e]) ||
                                   (store_req_i[e].write != rbus_req_i.write) ||
                                   (store_req_i[e].wdata != rbus_req_i.wdata))) begin
        forward_ok = 1'b0;
      end
      if (store_rsp_i[e].ready && (rbus_rsp_i != store_rsp_i[e])) begin
        merge_ok = 1'b0;
      end
    end
  end

  // A local answer comes exactly one cycle after the request was first seen, with read data 0
  assign answer_ok = (local_rsp == local_start_q) &&
      (!local_rsp || ((rbus_rsp_i.err == local_err_q) && (rbus_rsp_i.rdata == '0)));

  // ASSERTIONS
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (swap_arm_i == arm_expected);
      assert (swap_cancel_i == cancel_expected);
      assert ((swap_arm_i == '0) || (swap_target_i == rbus_req_i.wdata[TAG_W-1:0]));
      assert (forward_ok);
      assert (merge_ok);
      assert (answer_ok);
      assert (!rbus_rsp_i.ready || local_rsp || (|{store_rsp_i[1].ready, store_rsp_i[0].ready}));
    end
  end
`else
  int unsigned failures = 0;

  a_arm_rule :
  assert property (@(posedge clk) disable iff (!rst_n) swap_arm_i == arm_expected)
  else begin
    failures++;
    $error("a_arm_rule");
  end

  a_cancel_rule :
  assert property (@(posedge clk) disable iff (!rst_n) swap_cancel_i == cancel_expected)
  else begin
    failures++;
    $error("a_cancel_rule");
  end

  a_arm_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      (swap_arm_i != '0) |-> swap_target_i == rbus_req_i.wdata[TAG_W-1:0])
  else begin
    failures++;
    $error("a_arm_target");
  end

  a_forward :
  assert property (@(posedge clk) disable iff (!rst_n) forward_ok)
  else begin
    failures++;
    $error("a_forward");
  end

  a_merge :
  assert property (@(posedge clk) disable iff (!rst_n) merge_ok)
  else begin
    failures++;
    $error("a_merge");
  end

  a_local_answer :
  assert property (@(posedge clk) disable iff (!rst_n) answer_ok)
  else begin
    failures++;
    $error("a_local_answer");
  end

  a_answer_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbus_rsp_i.ready |-> local_rsp || store_rsp_i[0].ready || store_rsp_i[1].ready)
  else begin
    failures++;
    $error("a_answer_source");
  end

  // EVENT COUNTS
  int unsigned arm_one_count = 0;
  int unsigned arm_both_count = 0;
  int unsigned swap_refused_count = 0;
  int unsigned cancel_one_count = 0;
  int unsigned cancel_both_count = 0;
  int unsigned cancel_refused_count = 0;
  int unsigned unmapped_count = 0;
  int unsigned store_count = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      arm_one_count <= arm_one_count + 32'($onehot(swap_arm_i));
      arm_both_count <= arm_both_count + 32'(&swap_arm_i);
      cancel_one_count <= cancel_one_count + 32'($onehot(swap_cancel_i));
      cancel_both_count <= cancel_both_count + 32'(&swap_cancel_i);
      swap_refused_count <= swap_refused_count +
          32'(local_rsp && rbus_req_i.write && swap_word && !cancel_form && rbus_rsp_i.err);
      cancel_refused_count <= cancel_refused_count +
          32'(local_rsp && rbus_req_i.write && (swap_word || cancel_word) && cancel_form &&
              rbus_rsp_i.err);
      unmapped_count <= unmapped_count + 32'(local_rsp && !swap_word && !cancel_word);
      store_count <= store_count + 32'(store_rsp_i[0].ready || store_rsp_i[1].ready);
    end
  end
`endif

endmodule
