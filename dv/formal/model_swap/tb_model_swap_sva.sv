// Random window traffic on the model swap unit, with two store stand-ins and its property checker.
module tb_model_swap_sva
  import mzg_pkg::*;
#(
    parameter int unsigned CYCLES = 20000,
    parameter int unsigned ORBIT  = 9
);

  localparam int unsigned WATCHDOG_CYCLES = CYCLES * 4;
  localparam logic [13:0] REG_SWAP = 14'h1804;
  localparam logic [13:0] REG_CANCEL = 14'h1805;
  localparam int unsigned MAX_STORE_WAIT = 6;

  logic                              clk;
  logic                              rst_n;
  mzg_timing_t                       timing;
  mzg_rbus_req_t                     rbus_req;
  mzg_rbus_rsp_t                     rbus_rsp;
  mzg_rbus_req_t                     store_req     [NUM_ENSEMBLES];
  mzg_rbus_rsp_t                     store_rsp     [NUM_ENSEMBLES];
  logic          [NUM_ENSEMBLES-1:0] swap_ready;
  logic          [NUM_ENSEMBLES-1:0] cancel_ready;
  logic          [        TAG_W-1:0] pending_target[NUM_ENSEMBLES];
  logic                              xing_enter;
  logic          [        TAG_W-1:0] xing_tag;
  logic          [NUM_ENSEMBLES-1:0] swap_arm;
  logic          [NUM_ENSEMBLES-1:0] swap_cancel;
  logic          [        TAG_W-1:0] swap_target;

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

  // CLOCK AND WATCHDOG
  int unsigned cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: stimulus still running after %0d cycles", cycle);
    end
  end

  // STORE STAND-INS
  // Each answers its own request after one to six cycles with a ready pulse and random data,
  // and offers random swap and cancel readiness and a random pending target every cycle. A
  // crossing with a random tag enters in a third of the cycles.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xing_enter <= 1'b0;
      xing_tag   <= '0;
    end else begin
      xing_enter <= ($urandom_range(2) == 0);
      xing_tag   <= TAG_W'($urandom_range(ORBIT - 1));
    end
  end

  for (genvar e = 0; e < NUM_ENSEMBLES; e++) begin : g_store
    int unsigned wait_count;
    logic        answered;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        store_rsp[e]     <= '0;
        wait_count       <= 0;
        answered         <= 1'b0;
        swap_ready[e]    <= 1'b0;
        cancel_ready[e]  <= 1'b0;
        pending_target[e] <= '0;
      end else begin
        swap_ready[e]         <= ($urandom_range(3) != 0);
        cancel_ready[e]       <= ($urandom_range(3) != 0);
        pending_target[e]     <= TAG_W'($urandom_range(ORBIT - 1));
        store_rsp[e].ready    <= 1'b0;
        store_rsp[e].rdata    <= $urandom;
        if (!store_req[e].valid || store_rsp[e].ready) begin
          answered   <= 1'b0;
          wait_count <= $urandom_range(MAX_STORE_WAIT - 1);
        end else if (!answered) begin
          if (wait_count == 0) begin
            store_rsp[e].ready <= 1'b1;
            store_rsp[e].err   <= ($urandom_range(3) == 0);
            answered           <= 1'b1;
          end else begin
            wait_count <= wait_count - 1;
          end
        end
      end
    end
  end

  // BUS MASTER
  task automatic access (input logic write, input logic [13:0] addr, input logic [31:0] wdata);
    rbus_req.valid <= 1'b1;
    rbus_req.write <= write;
    rbus_req.addr  <= addr;
    rbus_req.wdata <= wdata;
    do begin
      @(posedge clk);
    end while (!(rbus_rsp.ready || store_rsp[0].ready || store_rsp[1].ready));
    rbus_req.valid <= 1'b0;
    rbus_req.write <= $urandom_range(1) != 0;
    rbus_req.addr  <= 14'($urandom);
    rbus_req.wdata <= $urandom;
    repeat ($urandom_range(1)) @(posedge clk);
  endtask

  // Masks 0 to 3 in bits 17:16, the cancel bit now and then, and crossings up to two past the orbit
  function automatic logic [31:0] swap_word();
    logic [31:0] word;
    word = '0;
    word[TAG_W-1:0] = TAG_W'($urandom_range(ORBIT + 1));
    word[17:16] = 2'($urandom_range(3));
    word[31] = ($urandom_range(3) == 0);
    word[30:18] = 13'($urandom_range(1));
    return word;
  endfunction

  function automatic logic [13:0] random_address();
    unique case ($urandom_range(7))
      0: return 14'('h1000 + $urandom_range('h7FF));
      1: return 14'('h1800 + $urandom_range(3));
      2: return 14'('h1C00 + $urandom_range(3));
      3: return 14'('h2800 + $urandom_range('h7FF));
      4: return 14'('h1806 + $urandom_range('h3F9));
      5: return 14'('h1808 + $urandom_range(3));
      6: return 14'('h1C04 + $urandom_range('hB));
      default: return 14'($urandom);
    endcase
  endfunction

  task automatic random_operation();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 40) begin
      access(1'b1, REG_SWAP, swap_word());
    end else if (pick < 55) begin
      access(1'b1, REG_CANCEL, swap_word());
    end else if (pick < 60) begin
      access(1'b0, ($urandom_range(1) != 0) ? REG_SWAP : REG_CANCEL, '0);
    end else begin
      access($urandom_range(1) != 0, random_address(), $urandom);
    end
  endtask

  // SEQUENCE
  int unsigned passed;
  int unsigned failed;

  initial begin
    rst_n = 1'b0;
    timing = '0;
    timing.orbit_len = TAG_W'(ORBIT);
    rbus_req = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (cycle < CYCLES) begin
      random_operation();
    end
    repeat (4) @(posedge clk);

    passed = u_sva.arm_one_count + u_sva.arm_both_count + u_sva.cancel_one_count +
        u_sva.cancel_both_count + u_sva.swap_refused_count + u_sva.cancel_refused_count +
        u_sva.unmapped_count + u_sva.store_count;
    failed = u_sva.failures;
    $display("arms of one store %0d, of both %0d, swaps refused %0d", u_sva.arm_one_count,
             u_sva.arm_both_count, u_sva.swap_refused_count);
    $display("cancels of one store %0d, of both %0d, cancels refused %0d (%0d for a fire)",
             u_sva.cancel_one_count, u_sva.cancel_both_count, u_sva.cancel_refused_count,
             u_sva.cancel_fire_refused_count);
    $display("unmapped words %0d, store answers %0d (%0d of scrub registers)",
             u_sva.unmapped_count, u_sva.store_count, u_sva.scrub_count);

    // A property that never had an event to check is a failure of the bench
    if (u_sva.arm_one_count == 0 || u_sva.arm_both_count == 0 || u_sva.swap_refused_count == 0 ||
        u_sva.cancel_one_count == 0 || u_sva.cancel_both_count == 0 ||
        u_sva.cancel_refused_count == 0 || u_sva.cancel_fire_refused_count == 0 ||
        u_sva.unmapped_count == 0 || u_sva.store_count == 0 || u_sva.scrub_count == 0) begin
      $error("stimulus left a property without events");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "model swap properties failed");
    end
    $finish;
  end

endmodule
