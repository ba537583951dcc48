// Monitoring slot beside a copy with mutation row m45 applied, as an input and as an output slot.
module m45_miter
  import mzg_pkg::*;
#(
    localparam int unsigned ADDR_W = $clog2(MON_DEPTH)
) (
    input logic                         clk,
    input logic                         rst_n,
    input mzg_timing_t                  timing,
    input logic                         play_mode,
    input mzg_lane_t                    sample,
    input logic        [   PHASE_W-1:0] skew,
    input logic                         arm,
    input logic        [     TAG_W-1:0] arm_crossing,
    input logic                         stop,
    input logic                         play_arm,
    input logic                         play_start,
    input logic                         sched_valid,
    input logic        [WORD_IDX_W-1:0] sched_word,
    input logic                         sched_start,
    input logic        [    ADDR_W-1:0] play_addr,
    input logic                         host_req,
    input logic                         host_write,
    input logic        [    ADDR_W-1:0] host_addr,
    input mzg_lane_t                    host_wdata,
    input logic        [MON_WORD_W-1:0] read_word
);

  localparam mzg_cfg_t CFG = MZG_CFG_DEFAULT;
  localparam int unsigned COUNT_W = $clog2(MON_DEPTH + 1);
  localparam logic [1:0] SLOT_IDLE = 2'd0;

  // RESET IN THE FIRST CYCLE
  // Later resets are left free, so a reset in mid-traffic is part of the proof.
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // BOTH COPIES, ONCE AS AN INPUT SLOT AND ONCE AS AN OUTPUT SLOT
  for (genvar p = 0; p < 2; p++) begin : g_pair
    localparam bit INPUT_SLOT = p == 0;

    mzg_lane_t               rdata_gold;
    mzg_lane_t               rdata_mutant;
    logic      [        8:0] flags_gold;
    logic      [        8:0] flags_mutant;
    logic      [        1:0] state_gold;
    logic      [        1:0] state_mutant;
    logic      [COUNT_W-1:0] count_gold;
    logic      [COUNT_W-1:0] count_mutant;

    mzg_monitor_slot #(
        .CFG       (CFG),
        .INPUT_SLOT(INPUT_SLOT),
        .word_t    (mzg_lane_t)
    ) u_gold (
        .clk           (clk),
        .rst_n         (rst_n),
        .timing_i      (timing),
        .play_mode_i   (play_mode),
        .sample_i      (sample),
        .skew_i        (skew),
        .arm_i         (arm),
        .arm_crossing_i(arm_crossing),
        .stop_i        (stop),
        .play_arm_i    (play_arm),
        .play_start_i  (play_start),
        .sched_valid_i (sched_valid),
        .sched_word_i  (sched_word),
        .sched_start_i (sched_start),
        .play_addr_i   (play_addr),
        .host_req_i    (host_req),
        .host_write_i  (host_write),
        .host_addr_i   (host_addr),
        .host_wdata_i  (host_wdata),
        .rdata_o       (rdata_gold),
        .begin_read_o  (flags_gold[0]),
        .play_read_o   (flags_gold[1]),
        .play_valid_o  (flags_gold[2]),
        .play_good_o   (flags_gold[3]),
        .state_o       (state_gold),
        .done_o        (flags_gold[4]),
        .count_o       (count_gold),
        .capture_end_o (flags_gold[5]),
        .play_end_o    (flags_gold[6])
    );

    mzg_monitor_slot_mutant #(
        .CFG       (CFG),
        .INPUT_SLOT(INPUT_SLOT),
        .word_t    (mzg_lane_t)
    ) u_mutant (
        .clk           (clk),
        .rst_n         (rst_n),
        .timing_i      (timing),
        .play_mode_i   (play_mode),
        .sample_i      (sample),
        .skew_i        (skew),
        .arm_i         (arm),
        .arm_crossing_i(arm_crossing),
        .stop_i        (stop),
        .play_arm_i    (play_arm),
        .play_start_i  (play_start),
        .sched_valid_i (sched_valid),
        .sched_word_i  (sched_word),
        .sched_start_i (sched_start),
        .play_addr_i   (play_addr),
        .host_req_i    (host_req),
        .host_write_i  (host_write),
        .host_addr_i   (host_addr),
        .host_wdata_i  (host_wdata),
        .rdata_o       (rdata_mutant),
        .begin_read_o  (flags_mutant[0]),
        .play_read_o   (flags_mutant[1]),
        .play_valid_o  (flags_mutant[2]),
        .play_good_o   (flags_mutant[3]),
        .state_o       (state_mutant),
        .done_o        (flags_mutant[4]),
        .count_o       (count_mutant),
        .capture_end_o (flags_mutant[5]),
        .play_end_o    (flags_mutant[6])
    );

    assign flags_gold[8:7]   = '0;
    assign flags_mutant[8:7] = '0;

    // PORTS, THE MEMORY PORT INCLUDED
    always_comb begin
      if (!init_q) begin
        assert (rdata_gold == rdata_mutant);
        assert (flags_gold == flags_mutant);
        assert (state_gold == state_mutant);
        assert (count_gold == count_mutant);
        assert (u_gold.ram_en == u_mutant.ram_en);
        assert (u_gold.ram_we == u_mutant.ram_we);
        assert (u_gold.ram_addr == u_mutant.ram_addr);
        assert (u_gold.ram_wdata == u_mutant.ram_wdata);
      end
    end

    // INVARIANTS
    // Every register is the same in both copies, except the release stages after a reset,
    // which may differ only while the slot is idle.
    always_comb begin
      if (!init_q) begin
        assert (u_gold.state_q == u_mutant.state_q);
        assert (u_gold.step_q == u_mutant.step_q);
        assert (u_gold.done_q == u_mutant.done_q);
        assert (u_gold.count_q == u_mutant.count_q);
        assert (u_gold.arm_crossing_q == u_mutant.arm_crossing_q);
        assert (u_gold.fresh_q == u_mutant.fresh_q);
        assert (u_gold.wait_q == u_mutant.wait_q);
        assert (u_gold.begin_at_q == u_mutant.begin_at_q);
        assert (u_gold.stop_req_q == u_mutant.stop_req_q);
        assert (u_gold.write_word_q == u_mutant.write_word_q);
        assert (u_gold.read_q == u_mutant.read_q);
        assert (u_gold.played_q == u_mutant.played_q);
        assert (u_gold.verdict_q == u_mutant.verdict_q);
        for (int k = 0; k < int'(CFG.align_stages); k++) begin
          if (u_gold.release_q[k] != u_mutant.release_q[k]) begin
            assert (u_gold.state_q == SLOT_IDLE);
          end
        end
      end
    end

    if (INPUT_SLOT) begin : g_delay_equal
      always_comb begin
        if (!init_q) begin
          for (int k = 0; k < MAX_SKEW; k++) begin
            assert (u_gold.g_delay.delay_q[k] == u_mutant.g_delay.delay_q[k]);
          end
        end
      end
    end
  end

endmodule
