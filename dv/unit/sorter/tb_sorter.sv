// Unit testbench of the sorter against a per-crossing reference sort.
module tb_sorter
  import mzg_pkg::*;
#(
    parameter int unsigned EXTRA_STAGES = 0  // padding stages on top of the default
);

  function automatic mzg_cfg_t bench_cfg();
    mzg_cfg_t cfg;
    cfg = MZG_CFG_DEFAULT;
    cfg.sorter_stages = cfg.sorter_stages + EXTRA_STAGES;
    return cfg;
  endfunction

  localparam mzg_cfg_t CFG = bench_cfg();
  localparam int SLOTS = CFG.seeds_per_quad;
  localparam int LATENCY = CFG.sorter_stages;
  localparam int CANDS = NUM_QUADS * SLOTS;
  localparam int WATCHDOG_CYCLES = 200000;

  // CANDIDATES AND REFERENCE
  typedef struct {
    bit       valid;
    int       et3;
    int       eta;
    int       phi;
    bit [3:0] wp_pass;
    bit       quality;
  } cand_t;

  typedef struct {
    int          cycle;
    mzg_sorted_t sorted;
    string       name;
  } expect_t;

  logic clk;
  logic rst_n;
  mzg_timing_t timing;
  mzg_score_t score[NUM_QUADS];
  logic [1:0] wp_sel;
  mzg_sorted_t sorted;

  mzg_sorter #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .timing_i(timing),
      .score_i(score),
      .wp_sel_i(wp_sel),
      .sorted_o(sorted)
  );

  // Second instance with extra padding stages, which must show the same lists later
  localparam int PAD_EXTRA = 2;

  function automatic mzg_cfg_t padded_cfg();
    mzg_cfg_t cfg;
    cfg = CFG;
    cfg.sorter_stages = CFG.sorter_stages + PAD_EXTRA;
    return cfg;
  endfunction

  localparam mzg_cfg_t CFG_PADDED = padded_cfg();

  mzg_sorted_t sorted_padded;

  mzg_sorter #(
      .CFG(CFG_PADDED)
  ) dut_padded (
      .clk(clk),
      .rst_n(rst_n),
      .timing_i(timing),
      .score_i(score),
      .wp_sel_i(wp_sel),
      .sorted_o(sorted_padded)
  );

  int cycle;
  int passed;
  int failed;
  expect_t expected[$];
  cand_t cands[NUM_QUADS][SLOTS];
  bit quiet;  // reset seen, no crossing since

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress after %0d cycles", cycle);
    end
  end

  // Candidate a sorts ahead of b
  function automatic bit ahead(cand_t a, cand_t b);
    if (a.et3 != b.et3) return a.et3 > b.et3;
    return (a.eta * 32 + a.phi) < (b.eta * 32 + b.phi);
  endfunction

  function automatic mzg_sorted_t reference(int tag, bit bank, bit bank_invalid, int sel);
    mzg_sorted_t result;
    cand_t passing[$];
    cand_t tmp;
    result = '0;
    result.valid = 1'b1;
    result.tag = TAG_W'(tag);
    result.bank = bank;
    result.bank_invalid = bank_invalid;
    for (int q = 0; q < NUM_QUADS; q++) begin
      for (int n = 0; n < SLOTS; n++) begin
        if (cands[q][n].valid && !bank_invalid && cands[q][n].wp_pass[sel]) begin
          passing.push_back(cands[q][n]);
        end
      end
    end
    for (int i = 0; i < passing.size(); i++) begin
      for (int j = 0; j + 1 < passing.size() - i; j++) begin
        if (ahead(passing[j+1], passing[j])) begin
          tmp = passing[j];
          passing[j] = passing[j+1];
          passing[j+1] = tmp;
        end
      end
    end
    result.pass_count = PASS_CNT_W'(passing.size());
    result.overflow   = passing.size() > NUM_OBJECTS;
    for (int i = 0; i < NUM_OBJECTS && i < passing.size(); i++) begin
      result.objects[i].valid = 1'b1;
      result.objects[i].quality = passing[i].quality;
      result.objects[i].wp_pass = passing[i].wp_pass;
      result.objects[i].phi = PHI_W'(passing[i].phi);
      result.objects[i].eta = ETA_W'(passing[i].eta);
      result.objects[i].et3 = OBJ_ET_W'(passing[i].et3);
    end
    return result;
  endfunction

  // STIMULUS
  typedef enum {
    FILL_RANDOM,
    FILL_ALL_EQUAL,
    FILL_FEW_VALUES,
    FILL_EXTREMES
  } fill_e;

  // pass_rate in percent applies to the bit of working point sel
  task automatic make_crossing(fill_e fill, int valid_rate, int pass_rate, int sel);
    bit used[ETA_ROWS][PHI_COLS];
    int eta;
    int phi;
    used = '{default: 1'b0};
    for (int q = 0; q < NUM_QUADS; q++) begin
      for (int n = 0; n < SLOTS; n++) begin
        do begin
          eta = $urandom_range(ETA_ROWS - 1);
          phi = QUAD_COLS * q + $urandom_range(QUAD_COLS - 1);
        end while (used[eta][phi]);
        used[eta][phi] = 1'b1;
        cands[q][n].eta = eta;
        cands[q][n].phi = phi;
        cands[q][n].valid = $urandom_range(99) < valid_rate;
        cands[q][n].wp_pass = 4'($urandom);
        cands[q][n].wp_pass[sel] = $urandom_range(99) < pass_rate;
        cands[q][n].quality = 1'($urandom);
        unique case (fill)
          FILL_ALL_EQUAL: cands[q][n].et3 = 777;
          FILL_FEW_VALUES: cands[q][n].et3 = 40 + $urandom_range(2);
          FILL_EXTREMES: cands[q][n].et3 = $urandom_range(1) ? 16'hFFFF : 0;
          default: cands[q][n].et3 = $urandom_range(16'hFFFF);
        endcase
      end
    end
  endtask

  task automatic idle_inputs();
    for (int q = 0; q < NUM_QUADS; q++) begin
      score[q] = '0;
    end
  endtask

  // Drives one crossing in SLOTS consecutive cycles. A new WP_SEL can be offered at slot 0
  // and a different one in the middle; only the first counts.
  task automatic drive_crossing(string name, int tag, bit bank, bit bank_invalid, int sel,
                                int mid_sel, int flush_slot);
    expect_t item;
    for (int n = 0; n < SLOTS; n++) begin
      @(negedge clk);
      rst_n = 1'b1;
      if (n == 0) quiet = 1'b0;
      wp_sel = (n == 0) ? 2'(sel) : (n == SLOTS / 2) ? 2'(mid_sel) : wp_sel;
      timing.flush = (n == flush_slot);
      for (int q = 0; q < NUM_QUADS; q++) begin
        score[q] = '0;
        score[q].active = 1'b1;
        score[q].valid = cands[q][n].valid;
        score[q].slot = SLOT_W'(n);
        score[q].tag = TAG_W'(tag);
        score[q].eta = ETA_W'(cands[q][n].eta);
        score[q].phi = PHI_W'(cands[q][n].phi);
        score[q].et3 = OBJ_ET_W'(cands[q][n].et3);
        score[q].quality = cands[q][n].quality;
        score[q].score = SCORE_W'($urandom);
        score[q].wp_pass = cands[q][n].wp_pass;
        score[q].bank = bank;
        score[q].bank_invalid = bank_invalid;
      end
      if (n == flush_slot) begin
        @(negedge clk);
        timing.flush = 1'b0;
        idle_inputs();
        return;
      end
    end
    item.cycle  = cycle + LATENCY;
    item.sorted = reference(tag, bank, bank_invalid, sel);
    item.name   = name;
    expected.push_back(item);
  endtask

  task automatic gap(int cycles);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      idle_inputs();
    end
  endtask

  // MONITOR
  function automatic string show(mzg_sorted_t s);
    string text;
    text = $sformatf(
        "tag %0d count %0d ovf %0d bank %0d inv %0d",
        s.tag,
        s.pass_count,
        s.overflow,
        s.bank,
        s.bank_invalid
    );
    for (int i = 0; i < NUM_OBJECTS; i++) begin
      text = {text, $sformatf(" [%0d:%08h]", i, s.objects[i])};
    end
    return text;
  endfunction

  always @(negedge clk) begin
    expect_t item;
    if (rst_n && sorted.valid) begin
      if (expected.size() == 0) begin
        failed++;
        $error("unexpected sorted list at cycle %0d: %s", cycle, show(sorted));
      end else begin
        item = expected.pop_front();
        if (item.cycle != cycle) begin
          failed++;
          $error("%s: sorted list at cycle %0d, expected at %0d", item.name, cycle, item.cycle);
        end else if (sorted != item.sorted) begin
          failed++;
          $error("%s: mismatch\n  seen     %s\n  expected %s", item.name, show(sorted), show(
                 item.sorted));
        end else begin
          passed++;
        end
      end
    end
    if (expected.size() != 0 && cycle > expected[0].cycle) begin
      failed++;
      $error("%s: no sorted list at cycle %0d", expected[0].name, expected[0].cycle);
      void'(expected.pop_front());
    end
  end

  // PADDED INSTANCE
  // Its output equals the first instance's from PAD_EXTRA cycles before, unless a flush was
  // sampled in one of those cycles. A reset empties the padding stages too.
  mzg_sorted_t history[PAD_EXTRA];
  bit flush_history[PAD_EXTRA];
  int padded_checked = 0;
  int padded_failed = 0;

  initial begin
    foreach (history[i]) history[i] = '0;
    foreach (flush_history[i]) flush_history[i] = 1'b0;
  end

  always @(posedge clk) begin
    for (int i = PAD_EXTRA - 1; i > 0; i--) begin
      flush_history[i] <= flush_history[i-1];
    end
    flush_history[0] <= timing.flush;
  end

  always @(negedge clk) begin
    bit flushed;
    if (!rst_n) begin
      foreach (history[i]) history[i] = '0;
    end
    flushed = 1'b0;
    foreach (flush_history[i]) flushed |= flush_history[i];
    if (cycle == 0) begin
      // clock edge at time zero, before reset is driven
    end else if (!history[PAD_EXTRA-1].valid || flushed) begin
      if (sorted_padded.valid !== 1'b0) begin
        padded_failed++;
        $error("padded instance: sorted list at cycle %0d with none %0d cycles before: %s",
               cycle, PAD_EXTRA, show(sorted_padded));
      end
    end else if (sorted_padded !== history[PAD_EXTRA-1]) begin
      padded_failed++;
      $error("padded instance: mismatch at cycle %0d\n  seen     %s\n  expected %s", cycle,
             show(sorted_padded), show(history[PAD_EXTRA-1]));
    end
    if (cycle != 0) padded_checked++;
    for (int i = PAD_EXTRA - 1; i > 0; i--) begin
      history[i] = history[i-1];
    end
    history[0] = sorted.valid ? sorted : '0;
  end

  // QUIET AFTER RESET
  // From reset until the first slot of the next crossing neither instance may show a list.
  int quiet_cycles = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      quiet = 1'b1;
    end
    if (quiet && cycle != 0) begin
      quiet_cycles++;
      if (sorted.valid !== 1'b0 || sorted_padded.valid !== 1'b0) begin
        failed++;
        $error("sorted list valid at cycle %0d, after reset and before any crossing", cycle);
      end
    end
  end

  // TESTS
  int tag;

  task automatic directed(string name, fill_e fill, int valid_rate, int pass_rate, int sel,
                          bit bank_invalid);
    make_crossing(fill, valid_rate, pass_rate, sel);
    drive_crossing(name, tag, 1'($urandom), bank_invalid, sel, sel, -1);
    tag++;
  endtask

  initial begin
    cycle = 0;
    passed = 0;
    failed = 0;
    tag = 5;
    rst_n = 1'b0;
    timing = '0;
    wp_sel = '0;
    idle_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    timing.running = 1'b1;
    gap(LATENCY + PAD_EXTRA + SLOTS);

    // Ties on 3x3 ET resolve by position
    directed("all equal", FILL_ALL_EQUAL, 100, 100, 0, 1'b0);
    directed("three values", FILL_FEW_VALUES, 100, 100, 1, 1'b0);
    directed("extremes", FILL_EXTREMES, 100, 100, 2, 1'b0);
    gap(4);

    // Pass counts
    directed("fewer than 12", FILL_RANDOM, 100, 20, 3, 1'b0);
    directed("all 36", FILL_RANDOM, 100, 100, 0, 1'b0);
    directed("none", FILL_RANDOM, 100, 0, 1, 1'b0);
    directed("no seeds", FILL_RANDOM, 0, 100, 2, 1'b0);
    gap(1);

    // Exactly twelve: seeds only in three slots of every lane
    make_crossing(FILL_RANDOM, 100, 100, 1);
    for (int q = 0; q < NUM_QUADS; q++) begin
      for (int n = 3; n < SLOTS; n++) begin
        cands[q][n].valid = 1'b0;
      end
    end
    drive_crossing("twelve", tag++, 1'b0, 1'b0, 1, 1, -1);
    make_crossing(FILL_RANDOM, 100, 100, 1);
    for (int q = 0; q < NUM_QUADS; q++) begin
      cands[q][SLOTS-1].valid = q == 0;
      for (int n = 3; n < SLOTS - 1; n++) begin
        cands[q][n].valid = 1'b0;
      end
    end
    drive_crossing("thirteen", tag++, 1'b0, 1'b0, 1, 1, -1);

    // Invalid bank passes nothing
    directed("invalid bank", FILL_RANDOM, 100, 100, 0, 1'b1);
    directed("valid after invalid", FILL_RANDOM, 100, 100, 0, 1'b0);

    // WP_SEL changes at the crossing boundary and in mid-crossing
    for (int k = 0; k < 8; k++) begin
      make_crossing(FILL_RANDOM, 90, 50, k % NUM_WP);
      drive_crossing($sformatf("wp_sel change %0d", k), tag++, 1'b1, 1'b0, k % NUM_WP,
                     (k + 1) % NUM_WP, -1);
    end

    // Flush in mid-crossing and just after the last slot
    make_crossing(FILL_RANDOM, 100, 100, 0);
    drive_crossing("flushed mid", tag++, 1'b0, 1'b0, 0, 0, 4);
    gap(3);
    directed("after flush", FILL_RANDOM, 100, 60, 0, 1'b0);
    make_crossing(FILL_RANDOM, 100, 100, 0);
    drive_crossing("flushed late", tag, 1'b0, 1'b0, 0, 0, -1);
    @(negedge clk);
    timing.flush = 1'b1;
    idle_inputs();
    void'(expected.pop_back());
    @(negedge clk);
    timing.flush = 1'b0;
    tag++;
    gap(6);

    // Reset in mid-crossing, with the next crossing in the first cycle after reset ends.
    // The crossing before it is still in the pipeline and must not appear either.
    make_crossing(FILL_RANDOM, 100, 100, 0);
    drive_crossing("lost to reset", tag++, 1'b0, 1'b0, 0, 0, -1);
    make_crossing(FILL_RANDOM, 100, 100, 0);
    for (int n = 0; n < 2; n++) begin
      @(negedge clk);
      for (int q = 0; q < NUM_QUADS; q++) begin
        score[q] = '0;
        score[q].active = 1'b1;
        score[q].valid = 1'b1;
        score[q].slot = SLOT_W'(n);
        score[q].tag = TAG_W'(tag);
        score[q].et3 = OBJ_ET_W'(n);
        score[q].wp_pass = '1;
      end
    end
    @(posedge clk);
    rst_n = 1'b0;
    idle_inputs();
    void'(expected.pop_back());
    tag++;
    repeat (3) @(negedge clk);
    if (sorted.valid) begin
      failed++;
      $error("sorted list valid during reset");
    end
    make_crossing(FILL_RANDOM, 100, 70, 2);
    drive_crossing("first after reset", tag++, 1'b1, 1'b0, 2, 1, -1);
    directed("second after reset", FILL_RANDOM, 100, 70, 1, 1'b0);
    gap(5);

    // Reset just after a last slot, with slot 0 of a crossing offered while reset is held,
    // then a quiet stretch longer than the pipeline before the next crossing
    make_crossing(FILL_RANDOM, 100, 100, 3);
    drive_crossing("lost to held reset", tag++, 1'b1, 1'b0, 3, 3, -1);
    @(posedge clk);
    rst_n = 1'b0;
    void'(expected.pop_back());
    for (int n = 0; n < 3; n++) begin
      @(negedge clk);
      for (int q = 0; q < NUM_QUADS; q++) begin
        score[q] = '0;
        score[q].active = 1'b1;
        score[q].valid = 1'b1;
        score[q].tag = TAG_W'(tag);
        score[q].et3 = OBJ_ET_W'(100 + q);
        score[q].eta = ETA_W'(q);
        score[q].wp_pass = '1;
      end
    end
    @(negedge clk);
    rst_n = 1'b1;
    idle_inputs();
    tag++;
    gap(LATENCY + PAD_EXTRA + SLOTS);
    directed("first after held reset", FILL_RANDOM, 100, 80, 3, 1'b0);
    gap(5);

    // Back-to-back and random gaps
    for (int k = 0; k < 300; k++) begin
      int sel;
      sel = $urandom_range(NUM_WP - 1);
      make_crossing(fill_e'($urandom_range(3)), $urandom_range(100), $urandom_range(100), sel);
      drive_crossing($sformatf("random %0d", k), tag, 1'($urandom), 1'($urandom_range(9) == 0), sel,
                     $urandom_range(NUM_WP - 1), -1);
      tag = (tag + 1) % 3564;
      if ($urandom_range(3) == 0) gap($urandom_range(4));
    end

    gap(LATENCY + 4);
    if (expected.size() != 0) begin
      failed++;
      $error("%0d sorted lists never appeared", expected.size());
    end
    $display("padded instance (%0d stages): %0d cycles compared, %0d mismatches",
             CFG_PADDED.sorter_stages, padded_checked, padded_failed);
    $display("%0d cycles checked quiet after reset", quiet_cycles);
    if (padded_failed != 0) begin
      failed++;
      $error("padded instance differs from the delayed sorted lists");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "sorter test failed");
    $finish;
  end

  // COVER POINTS
  logic cover_equal_et3;

  always_comb begin
    cover_equal_et3 = 1'b0;
    for (int i = 0; i + 1 < NUM_OBJECTS; i++) begin
      if (sorted.objects[i].valid && sorted.objects[i+1].valid &&
          sorted.objects[i].et3 == sorted.objects[i+1].et3)
        cover_equal_et3 = 1'b1;
    end
  end

  cp_sorter_pass_none: cover property (@(posedge clk) sorted.valid && sorted.pass_count == 0);
  cp_sorter_pass_under_12: cover property (@(posedge clk) sorted.valid && sorted.pass_count >= 1 &&
      sorted.pass_count < NUM_OBJECTS);
  cp_sorter_pass_12: cover property (@(posedge clk) sorted.valid && sorted.pass_count == NUM_OBJECTS);
  cp_sorter_pass_over_12: cover property (@(posedge clk) sorted.valid &&
      sorted.pass_count > NUM_OBJECTS);
  cp_sorter_equal_et3: cover property (@(posedge clk) sorted.valid && cover_equal_et3);

endmodule
