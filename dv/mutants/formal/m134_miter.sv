// Holding entry beside a copy with mutation row m134 applied, at the apply lags of both table windows.
module m134_miter
  import mzg_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input mzg_timing_t                timing,
    input logic                       take,
    input logic        [FACTOR_W-1:0] entry
);

  localparam mzg_cfg_t CFG = MZG_CFG_DEFAULT;
  localparam int unsigned LAGS = 2;  // 0 in the calibration unit, 1 in the pileup unit

  // RESET IN THE FIRST CYCLE
  // Later resets are left free, so a reset with an entry held is part of the proof
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // BOTH COPIES AT EACH LAG
  for (genvar lag = 0; lag < LAGS; lag++) begin : g_lag
    logic                room_gold;
    logic                room_mutant;
    logic                apply_gold;
    logic                apply_mutant;
    logic [FACTOR_W-1:0] entry_gold;
    logic [FACTOR_W-1:0] entry_mutant;
    logic [   TAG_W-1:0] crossing_gold;
    logic [   TAG_W-1:0] crossing_mutant;

    mzg_hold_entry #(
        .CFG      (CFG),
        .APPLY_LAG(lag)
    ) u_gold (
        .clk       (clk),
        .rst_n     (rst_n),
        .timing_i  (timing),
        .take_i    (take),
        .entry_i   (entry),
        .room_o    (room_gold),
        .apply_o   (apply_gold),
        .entry_o   (entry_gold),
        .crossing_o(crossing_gold)
    );

    mzg_hold_entry_mutant #(
        .CFG      (CFG),
        .APPLY_LAG(lag)
    ) u_mutant (
        .clk       (clk),
        .rst_n     (rst_n),
        .timing_i  (timing),
        .take_i    (take),
        .entry_i   (entry),
        .room_o    (room_mutant),
        .apply_o   (apply_mutant),
        .entry_o   (entry_mutant),
        .crossing_o(crossing_mutant)
    );

    // PORTS
    always_comb begin
      if (!init_q) begin
        assert (room_gold == room_mutant);
        assert (apply_gold == apply_mutant);
        assert (entry_gold == entry_mutant);
        assert (crossing_gold == crossing_mutant);
      end
    end

    // INVARIANTS
    // The wait count is read only while the entry is armed, and arming loads it, so the copies
    // may differ in it only while disarmed. Every other register is the same in both.
    always_comb begin
      if (!init_q) begin
        assert (u_gold.valid_q == u_mutant.valid_q);
        assert (u_gold.new_q == u_mutant.new_q);
        assert (u_gold.armed_q == u_mutant.armed_q);
        assert (u_gold.entry_q == u_mutant.entry_q);
        assert (!u_gold.armed_q || (u_gold.wait_q == u_mutant.wait_q));
        assert (u_gold.crossing_q == u_mutant.crossing_q);
        assert (u_gold.due_valid_q == u_mutant.due_valid_q);
        assert (u_gold.due_q == u_mutant.due_q);
      end
    end
  end

endmodule
