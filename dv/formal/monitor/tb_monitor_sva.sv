// Random register traffic, test enables, re-timings and resets on the monitoring block with its ownership checkers bound in.
module tb_monitor_sva
  import mzg_pkg::*;
#(
    parameter int unsigned CYCLES = 200000
);

  localparam mzg_cfg_t CFG = MZG_CFG_DEFAULT;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 1000;
  localparam int unsigned BUS_TIMEOUT = 20;

  // REGISTER BUS WORD ADDRESSES
  localparam logic [13:0] REG_MODE = 14'h000;
  localparam logic [13:0] REG_ARM = 14'h001;
  localparam logic [13:0] REG_STOP = 14'h002;
  localparam logic [13:0] REG_WINDOW = 14'h003;
  localparam logic [13:0] REG_LANE = 14'h008;
  localparam logic [13:0] REG_STATUS = 14'h010;
  localparam logic [13:0] SLOT_BASE = 14'h1000;

  logic clk;
  logic rst_n;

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

  // LOCAL TIMING
  // Orbits of one to four crossings, and now and then a re-timing with a new ALIGN_DEPTH.
  logic                         running_q;
  logic                         flush_q;
  logic        [   PHASE_W-1:0] phase_q;
  logic        [     TAG_W-1:0] crossing_q;
  logic        [     TAG_W-1:0] orbit_len_q;
  logic        [WORD_IDX_W-1:0] align_depth_q;
  logic                         restart;
  mzg_timing_t                  timing;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q     <= 1'b0;
      flush_q       <= 1'b0;
      phase_q       <= '0;
      crossing_q    <= '0;
      orbit_len_q   <= TAG_W'(ORBIT_LEN_RESET);
      align_depth_q <= WORD_IDX_W'(MAX_SKEW);
    end else begin
      flush_q <= restart && running_q;
      if (restart) begin
        running_q     <= 1'b1;
        phase_q       <= '0;
        crossing_q    <= '0;
        orbit_len_q   <= TAG_W'($urandom_range(1, 4));
        align_depth_q <= WORD_IDX_W'($urandom_range(0, MAX_SKEW));
      end else if (running_q) begin
        if (phase_q != PHASE_W'(FRAME_WORDS - 1)) begin
          phase_q <= phase_q + 1'b1;
        end else begin
          phase_q    <= '0;
          crossing_q <= (crossing_q == orbit_len_q - 1'b1) ? '0 : crossing_q + 1'b1;
        end
      end
    end
  end

  always_comb begin
    timing                = '0;
    timing.running        = running_q;
    timing.flush          = flush_q;
    timing.phase          = phase_q;
    timing.crossing       = crossing_q;
    timing.crossing_start = running_q && (phase_q == '0);
    timing.orbit_len      = orbit_len_q;
    timing.align_depth    = align_depth_q;
  end

  // LANES AND COMMANDS
  logic [NUM_LANES-1:0]              link_valid;
  logic [NUM_LANES-1:0]              link_sof;
  logic [NUM_LANES-1:0][ LANE_W-1:0] link_data;
  logic [NUM_LANES-1:0][PHASE_W-1:0] lane_skew;
  logic [OUT_LANES-1:0]              out_valid;
  logic [OUT_LANES-1:0]              out_sof;
  logic [OUT_LANES-1:0][ LANE_W-1:0] out_data;
  logic                              test_enable;

  // The control block clears its test enable with the reset, like the timing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_enable <= 1'b0;
    end else begin
      test_enable <= running_q && !restart && ($urandom_range(299) == 0);
    end
  end

  always @(posedge clk) begin
    restart <= (!running_q && ($urandom_range(19) == 0)) || ($urandom_range(3999) == 0);
    for (int l = 0; l < NUM_LANES; l++) begin
      link_valid[l] <= $urandom_range(7) != 0;
      link_sof[l]   <= $urandom_range(8) == 0;
      link_data[l]  <= $urandom;
      if ($urandom_range(999) == 0) begin
        lane_skew[l] <= PHASE_W'($urandom_range(0, MAX_SKEW));
      end
    end
    for (int o = 0; o < OUT_LANES; o++) begin
      out_valid[o] <= $urandom_range(7) != 0;
      out_sof[o]   <= $urandom_range(8) == 0;
      out_data[o]  <= $urandom;
    end
  end

  // DESIGN
  mzg_rbus_req_t bus_req;
  mzg_rbus_rsp_t bus_rsp;
  mzg_play_t     play;
  logic          capture_done;
  logic          playback_done;
  logic          test_enable_ignored;

  mzg_monitor #(
      .CFG(CFG)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .timing_i             (timing),
      .test_enable_i        (test_enable),
      .link_valid_i         (link_valid),
      .link_sof_i           (link_sof),
      .link_data_i          (link_data),
      .lane_skew_i          (lane_skew),
      .out_valid_i          (out_valid),
      .out_sof_i            (out_sof),
      .out_data_i           (out_data),
      .play_o               (play),
      .rbus_req_i           (bus_req),
      .rbus_rsp_o           (bus_rsp),
      .capture_done_o       (capture_done),
      .playback_done_o      (playback_done),
      .test_enable_ignored_o(test_enable_ignored)
  );

  // REGISTER TRAFFIC
  // Slot window accesses make up about half, so that they meet slots in every state.
  function automatic mzg_rbus_req_t random_request();
    mzg_rbus_req_t req;
    int unsigned   pick;
    req       = '0;
    req.valid = 1'b1;
    req.write = $urandom_range(1);
    req.wdata = $urandom;
    pick      = $urandom_range(99);
    if (pick < 45) begin
      req.addr = SLOT_BASE + 14'($urandom_range(2 * MON_DEPTH - 1));
      if ($urandom_range(3) == 0) begin
        req.addr = SLOT_BASE + 14'($urandom_range(7));
      end
    end else if (pick < 55) begin
      req.addr  = REG_MODE;
      req.write = 1'b1;
    end else if (pick < 70) begin
      req.addr  = REG_ARM;
      req.write = 1'b1;
      req.wdata = {5'd0, MON_SLOTS'($urandom), 4'd0, 12'($urandom_range(0, 4))};
    end else if (pick < 76) begin
      req.addr  = REG_STOP;
      req.write = 1'b1;
      req.wdata = 32'($urandom_range((1 << MON_SLOTS) - 1)) & 32'($urandom);
    end else if (pick < 86) begin
      req.addr  = REG_WINDOW;
      req.wdata = 32'($urandom_range(0, MON_SLOTS));
    end else if (pick < 92) begin
      req.addr  = REG_LANE + 14'($urandom_range(MON_IN_SLOTS - 1));
      req.wdata = 32'($urandom_range(0, NUM_LANES));
    end else begin
      req.addr  = REG_STATUS + 14'($urandom_range(MON_SLOTS - 1));
      req.write = 1'b0;
    end
    return req;
  endfunction

  int unsigned bus_errors = 0;
  int unsigned bus_done = 0;

  task automatic access ();
    int unsigned waited;
    bus_req <= random_request();
    waited = 0;
    @(posedge clk);
    while (!bus_rsp.ready && rst_n) begin
      waited++;
      if (waited > BUS_TIMEOUT) begin
        $fatal(1, "register bus: no ready after %0d cycles", BUS_TIMEOUT);
      end
      @(posedge clk);
    end
    bus_done++;
    bus_errors += 32'(bus_rsp.err);
    bus_req <= '0;
    repeat ($urandom_range(1, 3)) @(posedge clk);
  endtask

  // SEQUENCE
  int unsigned passed;
  int unsigned failed;
  int unsigned host_uses;
  int unsigned capture_uses;
  int unsigned play_uses;
  int unsigned merged_writes;

  initial begin
    rst_n     = 1'b0;
    bus_req   = '0;
    lane_skew = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (cycle < CYCLES) begin
      if ($urandom_range(399) == 0) begin
        rst_n   <= 1'b0;
        bus_req <= '0;
        repeat ($urandom_range(1, 3)) @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
      end
      access ();
    end
    bus_req <= '0;
    repeat (4) @(posedge clk);

    failed = dut.u_own_sva.failures;
    host_uses = 0;
    capture_uses = 0;
    play_uses = 0;
    merged_writes = 0;
    failed += dut.g_slot[0].u_slot.u_own_sva.failures + dut.g_slot[1].u_slot.u_own_sva.failures +
        dut.g_slot[2].u_slot.u_own_sva.failures + dut.g_slot[3].u_slot.u_own_sva.failures +
        dut.g_slot[4].u_slot.u_own_sva.failures + dut.g_slot[5].u_slot.u_own_sva.failures +
        dut.g_slot[6].u_slot.u_own_sva.failures + dut.g_slot[7].u_slot.u_own_sva.failures +
        dut.g_slot[8].u_slot.u_own_sva.failures + dut.g_slot[9].u_slot.u_own_sva.failures;
    host_uses = dut.g_slot[0].u_slot.u_own_sva.host_count + dut.g_slot[9].u_slot.u_own_sva.host_count;
    capture_uses = dut.g_slot[0].u_slot.u_own_sva.capture_count +
        dut.g_slot[9].u_slot.u_own_sva.capture_count;
    play_uses = dut.g_slot[0].u_slot.u_own_sva.play_count + dut.g_slot[7].u_slot.u_own_sva.play_count;
    merged_writes = dut.g_slot[0].u_slot.u_own_sva.merge_count +
        dut.g_slot[9].u_slot.u_own_sva.merge_count;
    passed = host_uses + capture_uses + play_uses;

    $display("bus accesses %0d (%0d refused), window accesses %0d, playback starts %0d", bus_done,
             bus_errors, dut.u_own_sva.window_count, dut.u_own_sva.begin_count);
    $display("slots 0 and 9: host uses %0d, merged writes %0d, capture writes %0d", host_uses,
             merged_writes, capture_uses);
    $display("slots 0 and 7: playback reads %0d", play_uses);
    if (host_uses == 0 || merged_writes == 0 || capture_uses == 0 || play_uses == 0 ||
        dut.u_own_sva.begin_count == 0) begin
      $error("stimulus left a property without events");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "monitor ownership properties failed");
    end
    $finish;
  end

endmodule
