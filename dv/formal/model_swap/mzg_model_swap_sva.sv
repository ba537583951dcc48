// Window split, joint swap and joint cancel properties of the model swap unit, from its ports.
module mzg_model_swap_sva
  import mzg_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic          [        TAG_W-1:0] orbit_len_i,
    input mzg_rbus_req_t                     rbus_req_i,
    input mzg_rbus_rsp_t                     rbus_rsp_i,
    input mzg_rbus_req_t                     store_req_i     [NUM_ENSEMBLES],
    input mzg_rbus_rsp_t                     store_rsp_i     [NUM_ENSEMBLES],
    input logic                              xing_enter_i,
    input logic          [        TAG_W-1:0] xing_tag_i,
    input logic          [NUM_ENSEMBLES-1:0] swap_ready_i,
    input logic          [NUM_ENSEMBLES-1:0] cancel_ready_i,
    input logic          [        TAG_W-1:0] pending_target_i[NUM_ENSEMBLES],
    input logic          [NUM_ENSEMBLES-1:0] swap_arm_i,
    input logic          [NUM_ENSEMBLES-1:0] swap_cancel_i,
    input logic          [        TAG_W-1:0] swap_target_i
);

  localparam logic [13:0] REG_SWAP = 14'h1804;
  localparam logic [13:0] REG_CANCEL = 14'h1805;
  localparam logic [13:0] STORE_REG_BASE = 14'h800;
  localparam logic [13:0] BANK_BASE[NUM_ENSEMBLES] = '{14'h1000, 14'h2800};
  localparam logic [13:0] REG_BASE[NUM_ENSEMBLES] = '{14'h1800, 14'h1C00};
  localparam int unsigned BANK_WORDS = 'h800;
  localparam int unsigned STORE_REGS = 4;  // each of the check and the scrub groups
  localparam int unsigned SCRUB_REGS = 8;  // offset of the scrub group

  // WINDOW DECODE
  logic [         13:0] addr;
  logic [NUM_ENSEMBLES-1:0] in_bank;
  logic [NUM_ENSEMBLES-1:0] in_regs;
  logic [NUM_ENSEMBLES-1:0] in_store;
  logic [         13:0] store_addr[NUM_ENSEMBLES];
  logic                 local_word;
  logic                 swap_word;
  logic                 cancel_word;

  assign addr = rbus_req_i.addr;

  always_comb begin
    for (int e = 0; e < NUM_ENSEMBLES; e++) begin
      in_bank[e] = (addr >= BANK_BASE[e]) && (32'(addr) < 32'(BANK_BASE[e]) + BANK_WORDS);
      in_regs[e] = ((addr >= REG_BASE[e]) && (32'(addr) < 32'(REG_BASE[e]) + STORE_REGS)) ||
          ((32'(addr) >= 32'(REG_BASE[e]) + SCRUB_REGS) &&
           (32'(addr) < 32'(REG_BASE[e]) + SCRUB_REGS + STORE_REGS));
      in_store[e] = in_bank[e] || in_regs[e];
      store_addr[e] = in_regs[e] ? STORE_REG_BASE + (addr - REG_BASE[e]) : addr - BANK_BASE[e];
    end
  end

  assign local_word  = !(|in_store);
  assign swap_word   = (addr == REG_SWAP);
  assign cancel_word = (addr == REG_CANCEL);

  // SWAP AND CANCEL RULES
  // Judged in the deciding cycle, the cycle after the request was first seen. A store whose
  // pending swap fires in that cycle is not ready for a cancel.
  logic [NUM_ENSEMBLES-1:0] named;
  logic [NUM_ENSEMBLES-1:0] fires;
  logic                     cancel_form;
  logic                     swap_rule;
  logic                     cancel_rule;

  always_comb begin
    for (int e = 0; e < NUM_ENSEMBLES; e++) begin
      fires[e] = cancel_ready_i[e] && xing_enter_i && (xing_tag_i == pending_target_i[e]);
    end
  end

  assign named = (rbus_req_i.wdata[16+:NUM_ENSEMBLES] == '0) ? NUM_ENSEMBLES'(1) :
      rbus_req_i.wdata[16+:NUM_ENSEMBLES];
  assign cancel_form = cancel_word || rbus_req_i.wdata[31];
  assign swap_rule = rbus_req_i.write && swap_word && !cancel_form &&
      ((swap_ready_i & named) == named) && (rbus_req_i.wdata[TAG_W-1:0] < orbit_len_i);
  assign cancel_rule = rbus_req_i.write && (swap_word || cancel_word) && cancel_form &&
      ((cancel_ready_i & ~fires & named) == named);

  // REQUEST TRACKING
  // A request is new in the cycle its valid rises or follows an answer. A local request is
  // decided one cycle later and answered the cycle after that. A store request is forwarded from
  // the cycle after it is seen until the store's ready.
  logic [NUM_ENSEMBLES-1:0] store_ready;
  logic                     answered;
  logic                     new_request;
  logic                     valid_q;
  logic                     answered_q;
  logic                     decide_q;
  logic                     answer_q;
  logic                     err_q;
  logic [NUM_ENSEMBLES-1:0] arm_q;
  logic [NUM_ENSEMBLES-1:0] cancel_q;
  logic [        TAG_W-1:0] target_q;
  logic [NUM_ENSEMBLES-1:0] forward_q;

  always_comb begin
    for (int e = 0; e < NUM_ENSEMBLES; e++) begin
      store_ready[e] = store_rsp_i[e].ready;
    end
  end

  assign answered = rbus_rsp_i.ready || (|store_ready);
  assign new_request = rbus_req_i.valid && (!valid_q || answered_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= 1'b0;
      answered_q <= 1'b0;
      decide_q   <= 1'b0;
      answer_q   <= 1'b0;
      err_q      <= 1'b0;
      arm_q      <= '0;
      cancel_q   <= '0;
      target_q   <= '0;
      forward_q  <= '0;
    end else begin
      valid_q    <= rbus_req_i.valid;
      answered_q <= answered;
      decide_q   <= new_request && local_word;
      answer_q   <= decide_q;
      err_q      <= (swap_word || cancel_word) ? (rbus_req_i.write && !swap_rule && !cancel_rule) :
          1'b1;
      arm_q      <= (decide_q && swap_rule) ? named : '0;
      cancel_q   <= (decide_q && cancel_rule) ? named : '0;
      target_q   <= rbus_req_i.wdata[TAG_W-1:0];
      forward_q  <= (forward_q & ~store_ready) | (new_request ? in_store : '0);
    end
  end

  logic forward_ok;
  logic answer_ok;

  always_comb begin
    forward_ok = 1'b1;
    for (int e = 0; e < NUM_ENSEMBLES; e++) begin
      if (store_req_i[e].valid != forward_q[e]) begin
        forward_ok = 1'b0;
      end
      if (store_req_i[e].valid && ((store_req_i[e].addr != store_addr[e]) ||
                                   (store_req_i[e].write != rbus_req_i.write) ||
                                   (store_req_i[e].wdata != rbus_req_i.wdata))) begin
        forward_ok = 1'b0;
      end
    end
  end

  // A local answer comes two cycles after the request was first seen, with read data 0
  assign answer_ok = (rbus_rsp_i.ready == answer_q) &&
      (!rbus_rsp_i.ready || ((rbus_rsp_i.err == err_q) && (rbus_rsp_i.rdata == '0)));

  // ASSERTIONS
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (swap_arm_i == arm_q);
      assert (swap_cancel_i == cancel_q);
      assert ((swap_arm_i == '0) || (swap_target_i == target_q));
      assert (forward_ok);
      assert (answer_ok);
    end
  end
`else
  int unsigned failures = 0;

  a_arm_rule :
  assert property (@(posedge clk) disable iff (!rst_n) swap_arm_i == arm_q)
  else begin
    failures++;
    $error("a_arm_rule");
  end

  a_cancel_rule :
  assert property (@(posedge clk) disable iff (!rst_n) swap_cancel_i == cancel_q)
  else begin
    failures++;
    $error("a_cancel_rule");
  end

  a_arm_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      (swap_arm_i != '0) |-> swap_target_i == target_q)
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

  a_local_answer :
  assert property (@(posedge clk) disable iff (!rst_n) answer_ok)
  else begin
    failures++;
    $error("a_local_answer");
  end

  // EVENT COUNTS
  int unsigned arm_one_count = 0;
  int unsigned arm_both_count = 0;
  int unsigned swap_refused_count = 0;
  int unsigned cancel_one_count = 0;
  int unsigned cancel_both_count = 0;
  int unsigned cancel_refused_count = 0;
  int unsigned cancel_fire_refused_count = 0;
  int unsigned unmapped_count = 0;
  int unsigned store_count = 0;
  int unsigned scrub_count = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      arm_one_count <= arm_one_count + 32'($onehot(swap_arm_i));
      arm_both_count <= arm_both_count + 32'(&swap_arm_i);
      cancel_one_count <= cancel_one_count + 32'($onehot(swap_cancel_i));
      cancel_both_count <= cancel_both_count + 32'(&swap_cancel_i);
      swap_refused_count <= swap_refused_count +
          32'(rbus_rsp_i.ready && rbus_req_i.write && swap_word && !cancel_form && rbus_rsp_i.err);
      cancel_refused_count <= cancel_refused_count +
          32'(rbus_rsp_i.ready && rbus_req_i.write && (swap_word || cancel_word) && cancel_form &&
              rbus_rsp_i.err);
      cancel_fire_refused_count <= cancel_fire_refused_count +
          32'(decide_q && rbus_req_i.write && (swap_word || cancel_word) && cancel_form &&
              ((cancel_ready_i & named) == named) && ((fires & named) != '0));
      unmapped_count <= unmapped_count + 32'(rbus_rsp_i.ready && !swap_word && !cancel_word);
      store_count <= store_count + 32'(|store_ready);
      scrub_count <= scrub_count + 32'((|store_ready) && (|in_regs) && addr[3]);
    end
  end
`endif

endmodule
