// Random crossings through the sorter with its property checker attached.
module tb_sorter_sva
  import mzg_pkg::*;
#(
    parameter int unsigned CROSSINGS = 400
);

  localparam mzg_cfg_t CFG = MZG_CFG_DEFAULT;
  localparam int unsigned SLOTS = CFG.seeds_per_quad;
  localparam int unsigned WATCHDOG_CYCLES = CROSSINGS * 40 + 1000;
  localparam int unsigned ALIGN_DEPTH = 5;
  localparam int unsigned ARRIVAL_OFFSET = ALIGN_DEPTH + FRAME_WORDS - 1 + cluster_event_delay(CFG)
      + CFG.feature_stages + CFG.tree_stages;

  logic                       clk;
  logic                       rst_n;
  mzg_timing_t                timing;
  mzg_score_t                 score     [NUM_QUADS];
  logic        [  NUM_WP-1:0] wp_mask;
  logic        [ SPLIT_W-1:0] slots;
  mzg_sorted_t                sorted;
  logic        [   ETA_W-1:0] watch_eta;
  logic        [   PHI_W-1:0] watch_phi;
  logic        [OBJ_ET_W-1:0] watch_et3;

  mzg_sorter #(
      .CFG(CFG)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .timing_i(timing),
      .score_i (score),
      .wp_mask_i(wp_mask),
      .slots_i (slots),
      .sorted_o(sorted)
  );

  mzg_sorter_sva #(
      .CFG(CFG)
  ) u_sva (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (timing.flush),
      .score_i    (score),
      .wp_mask_i  (dut.crossing_select.wp_mask),
      .slots_i    (dut.crossing_select.slots),
      .sorted_i   (sorted),
      .watch_eta_i(watch_eta),
      .watch_phi_i(watch_phi),
      .watch_et3_i(watch_et3)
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

  // TIMING
  // Crossings of nine cycles from the first edge after reset. The sorter takes WP_SEL from phase
  // 0 of each crossing, so slot 0 of crossing N arrives ARRIVAL_OFFSET cycles after P(N) and
  // carries N as its tag. The checker reads the working point the sorter holds for it.
  int unsigned crossing_at[int unsigned];

  always @(posedge clk) begin
    if (!rst_n) begin
      timing.running <= 1'b0;
      timing.phase <= '0;
      timing.crossing <= '0;
      timing.crossing_start <= 1'b0;
    end else begin
      timing.running <= 1'b1;
      timing.align_depth <= WORD_IDX_W'(ALIGN_DEPTH);
      timing.crossing_start <= !timing.running || (timing.phase == PHASE_W'(FRAME_WORDS - 1));
      if (timing.running) begin
        timing.phase <= (timing.phase == PHASE_W'(FRAME_WORDS - 1)) ? '0 : timing.phase + 1'b1;
        if (timing.phase == PHASE_W'(FRAME_WORDS - 1)) begin
          timing.crossing <= (timing.crossing == TAG_W'(ORBIT_LEN_RESET - 1)) ? '0 :
              timing.crossing + 1'b1;
        end
      end
    end
  end

  always @(negedge clk) begin
    if (timing.crossing_start) crossing_at[cycle] = timing.crossing;
  end

  // CROSSING STIMULUS
  mzg_score_t plan[SLOTS][NUM_QUADS];

  // Distinct seed towers inside each quadrant, with 3x3 ET drawn narrow or wide
  task automatic plan_crossing(input logic [TAG_W-1:0] tag, input bit bank_invalid);
    bit          taken  [ETA_ROWS][QUAD_COLS];
    int unsigned eta;
    int unsigned col;
    bit          narrow;
    narrow = $urandom_range(3) != 0;
    for (int q = 0; q < NUM_QUADS; q++) begin
      foreach (taken[r, c]) taken[r][c] = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        do begin
          eta = $urandom_range(ETA_ROWS - 1);
          col = $urandom_range(QUAD_COLS - 1);
        end while (taken[eta][col]);
        taken[eta][col] = 1'b1;
        plan[s][q] = '0;
        plan[s][q].valid = $urandom_range(9) != 0;
        plan[s][q].active = 1'b1;
        plan[s][q].slot = SLOT_W'(s);
        plan[s][q].tag = tag;
        plan[s][q].eta = ETA_W'(eta);
        plan[s][q].phi = PHI_W'(QUAD_COLS * q + col);
        plan[s][q].et3 = narrow ? OBJ_ET_W'($urandom_range(7)) : OBJ_ET_W'($urandom);
        plan[s][q].quality = $urandom_range(1);
        plan[s][q].score = SCORE_W'($urandom);
        plan[s][q].wp_pass = NUM_WP'($urandom);
        plan[s][q].bank = tag[0];
        plan[s][q].bank_invalid = bank_invalid;
      end
    end
  endtask

  task automatic idle_slot();
    for (int q = 0; q < NUM_QUADS; q++) begin
      score[q] <= '0;
    end
    wp_mask <= NUM_WP'($urandom);
    slots <= SPLIT_W'($urandom_range(NUM_OBJECTS));
  endtask

  task automatic send_crossing();
    int unsigned watch_slot;
    int unsigned watch_quad;
    logic [TAG_W-1:0] tag;
    // The slots are driven after a rising edge and show in the cycle that it starts.
    if (!crossing_at.exists(cycle + 1 - ARRIVAL_OFFSET)) begin
      $fatal(1, "slot 0 at cycle %0d has no phase 0 %0d cycles before", cycle + 1, ARRIVAL_OFFSET);
    end
    tag = TAG_W'(crossing_at[cycle+1-ARRIVAL_OFFSET]);
    plan_crossing(tag, $urandom_range(19) == 0);
    watch_slot = $urandom_range(SLOTS - 1);
    watch_quad = $urandom_range(NUM_QUADS - 1);
    for (int s = 0; s < SLOTS; s++) begin
      for (int q = 0; q < NUM_QUADS; q++) begin
        score[q] <= plan[s][q];
      end
      wp_mask <= NUM_WP'($urandom);
    slots <= SPLIT_W'($urandom_range(NUM_OBJECTS));
      if (s == 0) begin
        // Watch a planned candidate, or now and then a tower nobody sent
        watch_eta <= plan[watch_slot][watch_quad].eta;
        watch_phi <= plan[watch_slot][watch_quad].phi;
        watch_et3 <= plan[watch_slot][watch_quad].et3;
        if ($urandom_range(7) == 0) begin
          watch_et3 <= OBJ_ET_W'($urandom);
        end
      end else begin
        watch_eta <= ETA_W'($urandom);
        watch_phi <= PHI_W'($urandom);
        watch_et3 <= OBJ_ET_W'($urandom);
      end
      @(posedge clk);
    end
  endtask

  // SEQUENCE
  int unsigned passed;
  int unsigned failed;

  initial begin
    rst_n = 1'b0;
    timing = '0;
    timing.orbit_len = TAG_W'(ORBIT_LEN_RESET);
    wp_mask = '0;
    slots = '0;
    watch_eta = '0;
    watch_phi = '0;
    watch_et3 = '0;
    for (int q = 0; q < NUM_QUADS; q++) begin
      score[q] = '0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (!crossing_at.exists(cycle + 1 - ARRIVAL_OFFSET)) @(posedge clk);
    for (int n = 0; n < CROSSINGS; n++) begin
      send_crossing();
      if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(
            1, 5
        ) * FRAME_WORDS) begin
          idle_slot();
          @(posedge clk);
        end
      end
    end
    idle_slot();
    repeat (CFG.sorter_stages + 4) @(posedge clk);

    passed = u_sva.lists;
    failed = u_sva.failures;
    $display("lists %0d, watched candidates placed %0d, overflows %0d", u_sva.lists,
             u_sva.watched_placed, u_sva.overflowed);
    if (u_sva.lists != CROSSINGS || u_sva.watched_placed == 0 || u_sva.overflowed == 0) begin
      $error("expected %0d lists with placed watches and overflows", CROSSINGS);
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "sorter properties failed");
    end
    $finish;
  end

endmodule
