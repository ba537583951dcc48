// Random table writes, re-timings and resets through the holding entry at both apply lags.
module tb_hold_entry_sva
  import mzg_pkg::*;
#(
    parameter int unsigned CYCLES    = 60000,
    parameter int unsigned ORBIT_MAX = 4
);

  localparam mzg_cfg_t CFG = MZG_CFG_DEFAULT;
  localparam int unsigned RELEASE_OFFSET = release_offset(CFG);
  localparam int unsigned LAGS = 2;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 5000;

  typedef logic [FACTOR_W-1:0] entry_t;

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

  // TIMING
  // The first marker comes a few cycles after reset. Re-timings come often enough to meet
  // entries in every state, each with a new ALIGN_DEPTH and ORBIT_LEN.
  logic                  start_marker;
  logic                  retime_marker;
  logic [WORD_IDX_W-1:0] next_depth;
  logic [     TAG_W-1:0] next_orbit;
  int unsigned           retimes = 0;
  mzg_timing_t           timing;
  logic [           7:0] release_delay;
  logic [WORD_IDX_W-1:0] release_word;
  logic [     TAG_W-1:0] release_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_marker  <= 1'b0;
      retime_marker <= 1'b0;
    end else begin
      start_marker  <= ($urandom_range(29) == 0);
      retime_marker <= ($urandom_range(119) == 0);
    end
  end

  always @(posedge clk) begin
    next_depth <= WORD_IDX_W'($urandom_range(MAX_SKEW));
    next_orbit <= TAG_W'($urandom_range(1, ORBIT_MAX));
    retimes <= retimes + 32'(rst_n && timing.flush);
  end

  fv_timing u_timing (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start_marker),
      .retime    (retime_marker),
      .next_depth(next_depth),
      .next_orbit(next_orbit),
      .timing_o  (timing)
  );

  fv_release #(
      .OFFSET(RELEASE_OFFSET)
  ) u_release (
      .timing_i(timing),
      .delay_o (release_delay),
      .word_o  (release_word),
      .tag_o   (release_tag)
  );

  // WRITES AND DESIGN
  // A write wanted in a cycle is taken only with room, as the window holds it back otherwise.
  // Writes come in bursts, so many find the entry full and are taken in its apply cycle.
  logic        want_q  [LAGS];
  entry_t      value_q [LAGS];
  int unsigned burst_q = 0;

  always @(posedge clk) begin
    if ($urandom_range(99) == 0) begin
      burst_q <= $urandom_range(1, 60);
    end else if (burst_q != 0) begin
      burst_q <= burst_q - 1;
    end
    for (int g = 0; g < LAGS; g++) begin
      want_q[g]  <= (burst_q != 0) ? ($urandom_range(3) != 0) : ($urandom_range(39) == 0);
      value_q[g] <= entry_t'($urandom);
    end
  end

  for (genvar g = 0; g < LAGS; g++) begin : g_lag
    logic             take;
    logic             room;
    logic             apply;
    entry_t           applied_entry;
    logic [TAG_W-1:0] entry_crossing;

    assign take = want_q[g] && room;

    mzg_hold_entry #(
        .CFG      (CFG),
        .entry_t  (entry_t),
        .APPLY_LAG(g)
    ) dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .timing_i  (timing),
        .take_i    (take),
        .entry_i   (value_q[g]),
        .room_o    (room),
        .apply_o   (apply),
        .entry_o   (applied_entry),
        .crossing_o(entry_crossing)
    );

    mzg_hold_rule_sva #(
        .CFG      (CFG),
        .entry_t  (entry_t),
        .APPLY_LAG(g)
    ) u_rule_sva (
        .clk           (clk),
        .rst_n         (rst_n),
        .timing_i      (timing),
        .take_i        (take),
        .entry_i       (value_q[g]),
        .room_i        (room),
        .apply_i       (apply),
        .entry_o_i     (applied_entry),
        .crossing_o_i  (entry_crossing),
        .release_word_i(release_word),
        .release_tag_i (release_tag)
    );
  end

  // RESULT
  // Events of each lag: applies at a boundary, at a flush and without timing, entries written
  // in a flush cycle applied at their boundary, and writes taken in an apply cycle
  localparam int unsigned EVENTS = 5;

  int unsigned events  [LAGS][EVENTS];
  int unsigned failures[LAGS];

  for (genvar g = 0; g < LAGS; g++) begin : g_count
    assign events[g][0] = g_lag[g].u_rule_sva.applied_at_boundary;
    assign events[g][1] = g_lag[g].u_rule_sva.applied_at_flush;
    assign events[g][2] = g_lag[g].u_rule_sva.applied_idle;
    assign events[g][3] = g_lag[g].u_rule_sva.kept_at_flush;
    assign events[g][4] = g_lag[g].u_rule_sva.takes_at_apply;
    assign failures[g]  = g_lag[g].u_rule_sva.failures;
  end

  // SEQUENCE
  int unsigned resets = 0;
  int unsigned lost[LAGS] = '{0, 0};
  int unsigned passed;
  int unsigned failed;

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (cycle < CYCLES) begin
      repeat ($urandom_range(100, 3000)) @(posedge clk);
      // An asynchronous reset between clock edges, often with an entry held
      @(negedge clk);
      rst_n = 1'b0;
      resets++;
      lost[0] += 32'(g_lag[0].dut.valid_q);
      lost[1] += 32'(g_lag[1].dut.valid_q);
      repeat ($urandom_range(1, 3)) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
    end
    repeat (40) @(posedge clk);

    passed = 0;
    failed = 0;
    for (int g = 0; g < LAGS; g++) begin
      $display("APPLY_LAG %0d: applied at a boundary %0d, at a flush %0d, without timing %0d", g,
               events[g][0], events[g][1], events[g][2]);
      $display("APPLY_LAG %0d: flush-cycle entries applied at their boundary %0d, takes at an apply %0d",
               g, events[g][3], events[g][4]);
      for (int k = 0; k < EVENTS; k++) begin
        passed += events[g][k];
        if (events[g][k] == 0) begin
          $error("stimulus left a property of APPLY_LAG %0d without events", g);
          failed++;
        end
      end
      failed += failures[g];
    end
    $display("re-timings %0d, resets %0d (%0d and %0d with an entry held)", retimes, resets,
             lost[0], lost[1]);
    if (retimes == 0 || lost[0] == 0 || lost[1] == 0) begin
      $error("stimulus left a property without events");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "holding entry properties failed");
    end
    $finish;
  end

endmodule
