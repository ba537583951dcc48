// Random crossings, re-timings, resets and window traffic on the pileup unit with its property checkers.
module tb_pileup_sva
  import mzg_pkg::*;
#(
    parameter int unsigned CYCLES  = 60000,
    parameter int unsigned WATCHES = 4,
    parameter int unsigned ORBIT_MAX = 5
);

  localparam mzg_cfg_t CFG = MZG_CFG_DEFAULT;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES * 2 + 1000;
  localparam int unsigned RELEASE_OFFSET = release_offset(CFG);
  localparam int unsigned LAST_ADDR = 8;
  localparam int unsigned OFFSET_BASE = 'h100;
  localparam int unsigned MAX_RAW = (1 << RAW_ET_W) - 1;

  logic          clk;
  logic          rst_n;
  mzg_rbus_req_t rbus_req;
  mzg_rbus_rsp_t rbus_rsp;
  mzg_pileup_t   pileup;
  mzg_pu_est_t   estimate;
  logic [RAW_ET_W-1:0] tower_thr;
  logic [ETA_ROWS-1:0] ring_mask;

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
  // The first marker comes a few cycles after reset, and a re-timing with a new ALIGN_DEPTH
  // and ORBIT_LEN now and then.
  logic                  start_marker;
  logic                  retime_marker;
  logic [WORD_IDX_W-1:0] next_depth;
  logic [     TAG_W-1:0] next_orbit;
  int unsigned           retimes = 0;
  mzg_timing_t           timing;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_marker  <= 1'b0;
      retime_marker <= 1'b0;
    end else begin
      start_marker  <= ($urandom_range(59) == 0);
      retime_marker <= ($urandom_range(399) == 0);
    end
  end

  always @(posedge clk) begin
    next_depth <= WORD_IDX_W'($urandom_range(MAX_SKEW));
    next_orbit <= TAG_W'($urandom_range(1, ORBIT_MAX));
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

  always @(posedge clk) begin
    retimes <= retimes + 32'(rst_n && timing.flush);
  end

  // RELEASE STREAM
  // A random word shows in the flush cycle. Each crossing has a tower density of its own, from
  // empty to every tower over the threshold.
  logic [           7:0] release_delay;
  logic [     TAG_W-1:0] release_tag;
  logic [WORD_IDX_W-1:0] release_word;
  mzg_release_t          release_stream;
  mzg_release_t          flush_word_q;
  logic [NUM_LANES-1:0][LANE_W-1:0] data_q;
  logic [NUM_LANES-1:0]  lane_good_q;
  int unsigned           density_q;

  fv_release #(
      .OFFSET(RELEASE_OFFSET)
  ) u_release (
      .timing_i(timing),
      .delay_o (release_delay),
      .word_o  (release_word),
      .tag_o   (release_tag)
  );

  always_comb begin
    release_stream = '0;
    release_stream.data = data_q;
    release_stream.lane_good = lane_good_q;
    if (timing.flush) begin
      release_stream.valid = flush_word_q.valid;
      release_stream.word  = flush_word_q.word;
      release_stream.tag   = flush_word_q.tag;
    end else begin
      release_stream.valid = timing.running &&
          (32'(g_watch[0].u_sva.since_now) >= 32'(release_delay));
      release_stream.word  = release_word;
      release_stream.tag   = release_tag;
    end
  end

  function automatic logic [LANE_W-1:0] random_word(int unsigned density);
    logic [LANE_W-1:0] word;
    word = $urandom;
    for (int h = 0; h < 2; h++) begin
      if ($urandom_range(15) < density) begin
        word[16*h+:RAW_ET_W] = RAW_ET_W'(MAX_RAW);
      end else begin
        word[16*h+:RAW_ET_W] = RAW_ET_W'($urandom_range(tower_thr - 1));
      end
    end
    return word;
  endfunction

  always @(posedge clk) begin
    if (release_stream.valid && (release_stream.word == WORD_IDX_W'(TOWER_WORDS))) begin
      density_q <= ($urandom_range(7) == 0) ? 0 : (($urandom_range(7) == 0) ? 16 : $urandom_range(16));
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      data_q[l] <= random_word(density_q);
    end
    lane_good_q <= ($urandom_range(3) == 0) ? NUM_LANES'({$urandom, $urandom}) : '1;
    flush_word_q.valid <= ($urandom_range(1) == 0);
    flush_word_q.word <= WORD_IDX_W'($urandom_range(FRAME_WORDS - 1));
    flush_word_q.tag <= TAG_W'($urandom_range(ORBIT_MAX - 1));
  end

  // Settings change rarely, so crossings meet both the sampled and the held copy
  always @(posedge clk) begin
    if ($urandom_range(499) == 0) begin
      tower_thr <= ($urandom_range(3) == 0) ? RAW_ET_W'(1) : RAW_ET_W'($urandom_range(1, MAX_RAW));
      ring_mask <= ($urandom_range(1) == 0) ? '1 : ETA_ROWS'($urandom);
    end
  end

  // DESIGN
  mzg_pileup #(
      .CFG(CFG)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .timing_i   (timing),
      .release_i  (release_stream),
      .tower_thr_i(tower_thr),
      .ring_mask_i(ring_mask),
      .pileup_o   (pileup),
      .estimate_o (estimate),
      .rbus_req_i (rbus_req),
      .rbus_rsp_o (rbus_rsp)
  );

  // CHECKERS
  // One checker for each watched offset entry, each tracking every edge as well
  logic [ETA_W-1:0]    watch_ring[WATCHES];
  logic [PU_BIN_W-1:0] watch_bin [WATCHES];

  initial begin
    for (int w = 0; w < WATCHES; w++) begin
      watch_ring[w] = ETA_W'($urandom_range(ETA_ROWS - 1));
      watch_bin[w]  = PU_BIN_W'($urandom_range(PU_BINS - 1));
    end
  end

  int unsigned failures_of    [WATCHES];
  int unsigned new_offsets_of [WATCHES];
  int unsigned watched_bins_of[WATCHES];

  for (genvar w = 0; w < WATCHES; w++) begin : g_watch
    mzg_pileup_sva #(
        .CFG(CFG)
    ) u_sva (
        .clk         (clk),
        .rst_n       (rst_n),
        .timing_i    (timing),
        .rbus_req_i  (rbus_req),
        .rbus_rsp_i  (rbus_rsp),
        .pileup_i    (pileup),
        .select_i    (dut.stage2_load),
        .edges_i     (dut.edge_q),
        .offsets_i   (dut.offset_q),
        .watch_ring_i(watch_ring[w]),
        .watch_bin_i (watch_bin[w])
    );

    assign failures_of[w]     = u_sva.failures;
    assign new_offsets_of[w]  = u_sva.selects_new_offset;
    assign watched_bins_of[w] = u_sva.selects_watched_bin;
  end

  // BUS MASTER
  // The request holds until the answer, as the register file keeps it, and the next may
  // follow in the cycle after.
  task automatic access(input logic write, input logic [13:0] addr, input logic [31:0] wdata);
    rbus_req.valid <= 1'b1;
    rbus_req.write <= write;
    rbus_req.addr  <= addr;
    rbus_req.wdata <= wdata;
    do begin
      @(posedge clk);
    end while (!rbus_rsp.ready);
    rbus_req.valid <= 1'b0;
    rbus_req.write <= $urandom_range(1) != 0;
    rbus_req.addr  <= 14'($urandom);
    rbus_req.wdata <= $urandom;
  endtask

  // Offsets go mostly to the watched entries, and edges stay low enough for every bin
  function automatic logic [13:0] offset_address();
    int unsigned w;
    if ($urandom_range(3) != 0) begin
      w = $urandom_range(WATCHES - 1);
      return 14'(OFFSET_BASE + 8 * int'(watch_ring[w]) + int'(watch_bin[w]));
    end
    return 14'(OFFSET_BASE + $urandom_range(ETA_ROWS * PU_BINS - 1));
  endfunction

  function automatic logic [31:0] edge_value();
    if ($urandom_range(7) == 0) begin
      return $urandom;
    end
    return 32'($urandom_range(MAX_RAW / 4));
  endfunction

  task automatic random_access();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 25) begin
      access(1'b1, 14'($urandom_range(PU_EDGES - 1)), edge_value());
    end else if (pick < 50) begin
      access(1'b1, offset_address(), $urandom);
    end else if (pick < 60) begin
      access(1'b0, 14'($urandom_range(PU_EDGES - 1)), $urandom);
    end else if (pick < 72) begin
      access(1'b0, offset_address(), $urandom);
    end else if (pick < 80) begin
      access(1'b0, 14'(LAST_ADDR), $urandom);
    end else if (pick < 85) begin
      access(1'b1, 14'(LAST_ADDR), $urandom);
    end else if (pick < 90) begin
      access($urandom_range(1) != 0, 14'($urandom_range(PU_EDGES, LAST_ADDR + 100)), $urandom);
    end else begin
      access($urandom_range(1) != 0, 14'($urandom), $urandom);
    end
    // Back to back most of the time, so that writes meet a full entry
    if ($urandom_range(2) == 0) begin
      repeat ($urandom_range(1, 12)) @(posedge clk);
    end
  endtask

  // SEQUENCE
  int unsigned passed;
  int unsigned failed;
  int unsigned resets = 0;

  int unsigned new_offsets;
  int unsigned watched_bins;

  initial begin
    rst_n = 1'b0;
    rbus_req = '0;
    tower_thr = RAW_ET_W'(1);
    ring_mask = '1;
    density_q = 8;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (cycle < CYCLES) begin
      random_access();
      // An asynchronous reset between accesses now and then, with the entry often full
      if ($urandom_range(299) == 0) begin
        @(negedge clk);
        rst_n = 1'b0;
        resets++;
        repeat ($urandom_range(1, 3)) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    repeat (40) @(posedge clk);

    passed = 0;
    failed = 0;
    new_offsets = 0;
    watched_bins = 0;
    for (int w = 0; w < WATCHES; w++) begin
      failed += failures_of[w];
      new_offsets += new_offsets_of[w];
      watched_bins += watched_bins_of[w];
    end
    passed = g_watch[0].u_sva.selects + g_watch[0].u_sva.answers;
    $display("selections %0d (%0d with new edges, %0d with a new watched offset, %0d in a watched bin)",
             g_watch[0].u_sva.selects, g_watch[0].u_sva.selects_new_edges, new_offsets, watched_bins);
    $display("answers %0d, table writes %0d (%0d waited for the entry, %0d at phase 0, %0d at phase 8)",
             g_watch[0].u_sva.answers, g_watch[0].u_sva.table_writes, g_watch[0].u_sva.waited_writes,
             g_watch[0].u_sva.effects_at_phase0, g_watch[0].u_sva.effects_at_phase8);
    $display("reads checked %0d, refusals %0d, entries applied at a flush %0d and without timing %0d",
             g_watch[0].u_sva.reads, g_watch[0].u_sva.refusals, g_watch[0].u_sva.applied_at_flush,
             g_watch[0].u_sva.applied_idle);
    $display("re-timings %0d, resets %0d", retimes, resets);

    // A property that never had an event to check is a failure of the bench
    if (g_watch[0].u_sva.selects == 0 || g_watch[0].u_sva.selects_new_edges == 0 ||
        new_offsets == 0 || watched_bins == 0 || g_watch[0].u_sva.answers == 0 ||
        g_watch[0].u_sva.table_writes == 0 || g_watch[0].u_sva.waited_writes == 0 ||
        g_watch[0].u_sva.effects_at_phase0 == 0 || g_watch[0].u_sva.effects_at_phase8 == 0 ||
        g_watch[0].u_sva.reads == 0 || g_watch[0].u_sva.refusals == 0 ||
        g_watch[0].u_sva.applied_at_flush == 0 || g_watch[0].u_sva.applied_idle == 0 ||
        retimes == 0 || resets == 0) begin
      $error("stimulus left a property without events");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "pileup properties failed");
    end
    $finish;
  end

endmodule
