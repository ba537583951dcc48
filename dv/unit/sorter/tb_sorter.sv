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
  localparam int ARRIVAL_OFFSET = FRAME_WORDS - 1 + int'(cluster_event_delay(CFG))
      + int'(CFG.feature_stages) + int'(CFG.tree_stages);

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
  logic [NUM_WP-1:0] wp_mask;
  logic [SPLIT_W-1:0] slots;
  mzg_sorted_t sorted;

  mzg_sorter #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .timing_i(timing),
      .score_i(score),
      .wp_mask_i(wp_mask),
      .slots_i(slots),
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
      .wp_mask_i(wp_mask),
      .slots_i(slots),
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

  function automatic mzg_sorted_t reference(int tag, bit bank, bit bank_invalid,
                                            bit [NUM_WP-1:0] mask, int list_slots);
    mzg_sorted_t result;
    cand_t passing[$];
    cand_t tmp;
    result = '0;
    result.valid = 1'b1;
    result.tag = TAG_W'(tag);
    result.bank = bank;
    result.bank_invalid = bank_invalid;
    result.slots = SPLIT_W'(list_slots);
    for (int q = 0; q < NUM_QUADS; q++) begin
      for (int n = 0; n < SLOTS; n++) begin
        if (cands[q][n].valid && !bank_invalid && (cands[q][n].wp_pass & mask) != '0) begin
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
    result.overflow   = passing.size() > list_slots;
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

  // A candidate passes with pass_rate in percent and then carries a random nonzero part of
  // mask, otherwise none of it
  task automatic make_crossing(fill_e fill, int valid_rate, int pass_rate, bit [NUM_WP-1:0] mask);
    bit [NUM_WP-1:0] part;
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
        cands[q][n].wp_pass = NUM_WP'($urandom) & ~mask;
        if (mask != '0 && $urandom_range(99) < pass_rate) begin
          do part = NUM_WP'($urandom) & mask; while (part == '0);
          cands[q][n].wp_pass |= part;
        end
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

  // TIMING
  // Crossing counters like the control block's. A marker requested in cycle m makes cycle m+1
  // phase 0 of crossing 0, with a flush when timing already runs. Reset stops them.
  bit marker_request = 1'b0;
  int marker_depth = MAX_SKEW;

  always @(posedge clk) begin
    timing.flush <= marker_request && timing.running && rst_n;
    timing.resync <= 1'b0;
    timing.orbit_len <= TAG_W'(ORBIT_LEN_RESET);
    if (!rst_n) begin
      timing.running <= 1'b0;
      timing.phase <= '0;
      timing.crossing <= '0;
      timing.crossing_start <= 1'b0;
    end else if (marker_request) begin
      timing.running <= 1'b1;
      timing.phase <= '0;
      timing.crossing <= '0;
      timing.crossing_start <= 1'b1;
      timing.align_depth <= WORD_IDX_W'(marker_depth);
    end else if (timing.running) begin
      timing.phase <= (timing.phase == PHASE_W'(FRAME_WORDS - 1)) ? '0 : timing.phase + 1'b1;
      timing.crossing_start <= timing.phase == PHASE_W'(FRAME_WORDS - 1);
      if (timing.phase == PHASE_W'(FRAME_WORDS - 1)) begin
        timing.crossing <= (timing.crossing == TAG_W'(ORBIT_LEN_RESET - 1)) ? '0 :
            timing.crossing + 1'b1;
      end
    end
    marker_request <= 1'b0;
  end

  // DRIVER
  // At phase 0 of each crossing the next queued crossing is taken. The mask and slots take their
  // values in the cycle named by sel_at and are noise in other cycles unless select_noise is
  // clear. Slot n arrives in cycle P(N) + ALIGN_DEPTH + ARRIVAL_OFFSET + n, as behind the tree
  // engines.
  typedef struct packed {
    bit [NUM_WP-1:0]  mask;
    bit [SPLIT_W-1:0] slots;
  } select_t;

  typedef struct {
    cand_t   cands[NUM_QUADS][SLOTS];
    string   name;
    bit      bank;
    bit      bank_invalid;
    select_t sel;
    int      sel_at;      // cycle after phase 0 in which the mask and slots take sel
    int    flush_slot;  // a re-timing flush in this cycle counted from slot 0, or -1
    int    reset_slot;  // a reset in this cycle counted from slot 0, or -1
  } crossing_t;

  typedef mzg_score_t [NUM_QUADS-1:0] slot_scores_t;

  crossing_t pending[$];
  slot_scores_t slot_at[int];
  select_t sel_change[int];
  bit marker_at[int];
  bit reset_at[int];
  int reset_release = -1;
  int reset_noise = 0;  // cycles of slots offered while reset is held
  bit select_noise = 1'b1;
  bit reset_next_edge = 1'b0;

  // The reset comes with a rising edge, so every check at the falling edges sees it settled.
  // It drops what the unit holds, and slots still offered are ignored.
  always @(posedge clk) begin
    if (reset_next_edge) begin
      rst_n = 1'b0;
      expected.delete();
      slot_at.delete();
      reset_release = cycle + 3 + reset_noise;
      reset_next_edge = 1'b0;
    end
  end

  initial begin : driver
    crossing_t x;
    expect_t item;
    int slot0;
    forever begin
      @(negedge clk);
      if (reset_release == cycle) begin
        rst_n = 1'b1;
        marker_depth = $urandom_range(0, MAX_SKEW);
        marker_request = 1'b1;
        reset_release = -1;
      end
      if (select_noise) begin
        wp_mask = NUM_WP'($urandom);
        slots = SPLIT_W'($urandom_range(NUM_OBJECTS));
      end
      if (sel_change.exists(cycle)) begin
        wp_mask = sel_change[cycle].mask;
        slots = sel_change[cycle].slots;
      end
      if (timing.flush) begin
        foreach (slot_at[c]) if (c >= cycle) slot_at.delete(c);
        for (int i = expected.size() - 1; i >= 0; i--) begin
          if (expected[i].cycle > cycle) expected.delete(i);
        end
      end
      if (rst_n && timing.running && timing.crossing_start && pending.size() != 0) begin
        x = pending.pop_front();
        slot0 = cycle + int'(timing.align_depth) + ARRIVAL_OFFSET;
        if (x.sel_at == 0) begin
          wp_mask = x.sel.mask;
          slots = x.sel.slots;
        end else begin
          sel_change[cycle+x.sel_at] = x.sel;
        end
        cands = x.cands;
        for (int n = 0; n < SLOTS; n++) begin
          for (int q = 0; q < NUM_QUADS; q++) begin
            slot_at[slot0+n][q] = '0;
            slot_at[slot0+n][q].active = 1'b1;
            slot_at[slot0+n][q].valid = cands[q][n].valid;
            slot_at[slot0+n][q].slot = SLOT_W'(n);
            slot_at[slot0+n][q].tag = timing.crossing;
            slot_at[slot0+n][q].eta = ETA_W'(cands[q][n].eta);
            slot_at[slot0+n][q].phi = PHI_W'(cands[q][n].phi);
            slot_at[slot0+n][q].et3 = OBJ_ET_W'(cands[q][n].et3);
            slot_at[slot0+n][q].quality = cands[q][n].quality;
            slot_at[slot0+n][q].score = SCORE_W'($urandom);
            slot_at[slot0+n][q].wp_pass = cands[q][n].wp_pass;
            slot_at[slot0+n][q].bank = x.bank;
            slot_at[slot0+n][q].bank_invalid = x.bank_invalid;
          end
        end
        if (x.flush_slot >= 0) marker_at[slot0+x.flush_slot-1] = 1'b1;
        if (x.reset_slot >= 0) reset_at[slot0+x.reset_slot] = 1'b1;
        item.cycle  = slot0 + SLOTS - 1 + LATENCY;
        item.sorted = reference(int'(timing.crossing), x.bank, x.bank_invalid, wp_mask,
                                int'(slots));
        item.name   = x.name;
        expected.push_back(item);
      end
      if (marker_at.exists(cycle)) begin
        marker_depth = $urandom_range(0, MAX_SKEW);
        marker_request = 1'b1;
      end
      if (reset_at.exists(cycle)) reset_next_edge = 1'b1;
      idle_inputs();
      if (slot_at.exists(cycle)) begin
        for (int q = 0; q < NUM_QUADS; q++) score[q] = slot_at[cycle][q];
        if (slot_at[cycle][0].slot == '0) quiet = 1'b0;
        slot_at.delete(cycle);
      end else if (!rst_n && reset_noise != 0) begin
        for (int q = 0; q < NUM_QUADS; q++) begin
          score[q].active = 1'b1;
          score[q].valid = 1'b1;
          score[q].tag = TAG_W'(q);
          score[q].et3 = OBJ_ET_W'(100 + q);
          score[q].wp_pass = '1;
        end
      end
    end
  end

  // Queues the crossing in cands and returns at once
  task automatic queue_crossing(string name, bit bank, bit bank_invalid, bit [NUM_WP-1:0] mask,
                                int sel_at = 0, int flush_slot = -1, int reset_slot = -1,
                                int list_slots = NUM_OBJECTS);
    crossing_t x;
    x.cands = cands;
    x.name = name;
    x.bank = bank;
    x.bank_invalid = bank_invalid;
    x.sel = '{mask: mask, slots: SPLIT_W'(list_slots)};
    x.sel_at = sel_at;
    x.flush_slot = flush_slot;
    x.reset_slot = reset_slot;
    pending.push_back(x);
  endtask

  task automatic drain();
    wait (pending.size() == 0);
    repeat (FRAME_WORDS + MAX_SKEW + ARRIVAL_OFFSET + SLOTS + LATENCY + PAD_EXTRA + 2) begin
      @(negedge clk);
    end
    if (expected.size() != 0) begin
      failed++;
      $error("%0d sorted lists never appeared", expected.size());
      expected.delete();
    end
  endtask

  // MONITOR
  function automatic string show(mzg_sorted_t s);
    string text;
    text = $sformatf(
        "tag %0d count %0d slots %0d ovf %0d bank %0d inv %0d",
        s.tag,
        s.pass_count,
        s.slots,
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
  task automatic directed(string name, fill_e fill, int valid_rate, int pass_rate,
                          bit [NUM_WP-1:0] mask, bit bank_invalid, int list_slots = NUM_OBJECTS);
    make_crossing(fill, valid_rate, pass_rate, mask);
    queue_crossing(name, 1'($urandom), bank_invalid, mask, 0, -1, -1, list_slots);
  endtask

  // Exactly count candidates with a seed, each passing mask, at random places
  task automatic make_count(int count, bit [NUM_WP-1:0] mask);
    int q;
    int n;
    make_crossing(FILL_RANDOM, 0, 100, mask);
    for (int k = 0; k < count; k++) begin
      do begin
        q = $urandom_range(NUM_QUADS - 1);
        n = $urandom_range(SLOTS - 1);
      end while (cands[q][n].valid);
      cands[q][n].valid = 1'b1;
    end
  endtask

  // Every mask with candidates that pass on single bits, on several bits and outside the mask
  task automatic test_masks();
    bit [NUM_WP-1:0] mask;
    for (int m = 0; m < (1 << NUM_WP); m++) begin
      mask = NUM_WP'(m);
      directed($sformatf("mask %04b", mask), FILL_RANDOM, 100, 50, mask, 1'b0);
      make_crossing(FILL_RANDOM, 100, 0, mask);
      queue_crossing($sformatf("mask %04b, passes outside it", mask), 1'b1, 1'b0, mask);
      make_crossing(FILL_RANDOM, 100, 100, ~mask);
      queue_crossing($sformatf("mask %04b, complement passes", mask), 1'b0, 1'b0, mask);
    end
    for (int k = 0; k < NUM_WP; k++) begin
      make_crossing(FILL_RANDOM, 100, 0, '1);
      for (int q = 0; q < NUM_QUADS; q++) begin
        for (int n = 0; n < SLOTS; n++) begin
          cands[q][n].wp_pass = NUM_WP'(1) << ((q + n) % NUM_WP);
        end
      end
      queue_crossing($sformatf("single bits, mask bit %0d", k), 1'b0, 1'b0, NUM_WP'(1) << k);
    end
    drain();
  endtask

  // Pass counts of slots-1, slots and slots+1 for every slot count
  task automatic test_slots();
    bit [NUM_WP-1:0] mask;
    for (int list_slots = 0; list_slots <= NUM_OBJECTS; list_slots++) begin
      for (int delta = -1; delta <= 1; delta++) begin
        if (list_slots + delta >= 0) begin
          mask = NUM_WP'($urandom_range(1, (1 << NUM_WP) - 1));
          make_count(list_slots + delta, mask);
          queue_crossing($sformatf("slots %0d, %0d passing", list_slots, list_slots + delta),
                         1'($urandom), 1'b0, mask, 0, -1, -1, list_slots);
        end
      end
    end
    directed("slots 0, all 36", FILL_RANDOM, 100, 100, '1, 1'b0, 0);
    directed("slots 12, all 36", FILL_RANDOM, 100, 100, '1, 1'b0, 12);
    drain();
  endtask

  // The mask and slots seen in cycle P(N) are the ones crossing N uses. Setting them in P(N)
  // stands for a write completing in P(N)-1, setting them k cycles later for a write completing
  // in P(N)+k-1, which the next crossing sees.
  task automatic test_select_carry();
    bit [NUM_WP-1:0] mask;
    for (int depth = 0; depth <= MAX_SKEW; depth += 4) begin
      drain();
      marker_depth = depth;
      marker_request = 1'b1;
      @(negedge clk);
      select_noise = 1'b0;
      for (int k = 0; k < 3 * FRAME_WORDS; k++) begin
        mask = NUM_WP'(1 + (k * 5 + k / FRAME_WORDS) % ((1 << NUM_WP) - 1));
        make_crossing(FILL_RANDOM, 100, 50, NUM_WP'(1) << (k % NUM_WP));
        queue_crossing($sformatf("mask and slots set %0d after phase 0", k % FRAME_WORDS), 1'b1,
                       1'b0, mask, k % FRAME_WORDS, -1, -1, (k * 7) % (NUM_OBJECTS + 1));
      end
      drain();
      select_noise = 1'b1;
    end
  endtask

  initial begin
    cycle = 0;
    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    timing = '0;
    wp_mask = '0;
    slots = '0;
    idle_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    marker_request = 1'b1;
    repeat (LATENCY + PAD_EXTRA + SLOTS) @(negedge clk);

    // Ties on 3x3 ET resolve by position
    directed("all equal", FILL_ALL_EQUAL, 100, 100, 4'b0001, 1'b0);
    directed("three values", FILL_FEW_VALUES, 100, 100, 4'b0010, 1'b0);
    directed("extremes", FILL_EXTREMES, 100, 100, 4'b0100, 1'b0);

    // Pass counts
    directed("fewer than 12", FILL_RANDOM, 100, 20, 4'b1000, 1'b0);
    directed("all 36", FILL_RANDOM, 100, 100, 4'b0001, 1'b0);
    directed("none", FILL_RANDOM, 100, 0, 4'b0010, 1'b0);
    directed("no seeds", FILL_RANDOM, 0, 100, 4'b0100, 1'b0);

    // Exactly twelve: seeds only in three slots of every lane
    make_crossing(FILL_RANDOM, 100, 100, 4'b0010);
    for (int q = 0; q < NUM_QUADS; q++) begin
      for (int n = 3; n < SLOTS; n++) begin
        cands[q][n].valid = 1'b0;
      end
    end
    queue_crossing("twelve", 1'b0, 1'b0, 4'b0010);
    make_crossing(FILL_RANDOM, 100, 100, 4'b0010);
    for (int q = 0; q < NUM_QUADS; q++) begin
      cands[q][SLOTS-1].valid = q == 0;
      for (int n = 3; n < SLOTS - 1; n++) begin
        cands[q][n].valid = 1'b0;
      end
    end
    queue_crossing("thirteen", 1'b0, 1'b0, 4'b0010);

    // Invalid bank passes nothing
    directed("invalid bank", FILL_RANDOM, 100, 100, 4'b1111, 1'b1);
    directed("valid after invalid", FILL_RANDOM, 100, 100, 4'b0001, 1'b0);
    drain();

    test_masks();
    test_slots();
    test_select_carry();

    // Re-timing flush in mid-crossing and just after the last slot
    make_crossing(FILL_RANDOM, 100, 100, 4'b0001);
    queue_crossing("flushed mid", 1'b0, 1'b0, 4'b0001, 0, 4);
    directed("lost to the flush", FILL_RANDOM, 100, 60, 4'b0001, 1'b0);
    drain();
    directed("after flush", FILL_RANDOM, 100, 60, 4'b0001, 1'b0);
    make_crossing(FILL_RANDOM, 100, 100, 4'b0001);
    queue_crossing("flushed late", 1'b0, 1'b0, 4'b0001, 0, SLOTS);
    drain();

    // Reset in mid-crossing. The crossing before it is still in the pipeline and must not
    // appear either.
    make_crossing(FILL_RANDOM, 100, 100, 4'b0001);
    queue_crossing("lost to reset", 1'b0, 1'b0, 4'b0001);
    make_crossing(FILL_RANDOM, 100, 100, 4'b0001);
    queue_crossing("cut by reset", 1'b0, 1'b0, 4'b0001, 0, -1, 2);
    drain();
    if (sorted.valid) begin
      failed++;
      $error("sorted list valid after reset");
    end
    make_crossing(FILL_RANDOM, 100, 70, 4'b0100);
    queue_crossing("first after reset", 1'b1, 1'b0, 4'b0100);
    directed("second after reset", FILL_RANDOM, 100, 70, 4'b0010, 1'b0);
    drain();

    // Reset just after a last slot, with slots offered while reset is held
    reset_noise = 3;
    make_crossing(FILL_RANDOM, 100, 100, 4'b1000);
    queue_crossing("lost to held reset", 1'b1, 1'b0, 4'b1000, 0, -1, SLOTS);
    drain();
    reset_noise = 0;
    directed("first after held reset", FILL_RANDOM, 100, 80, 4'b1000, 1'b0);
    drain();

    // Back to back
    for (int k = 0; k < 300; k++) begin
      bit [NUM_WP-1:0] mask;
      mask = NUM_WP'($urandom);
      make_crossing(fill_e'($urandom_range(3)), $urandom_range(100), $urandom_range(100), mask);
      queue_crossing($sformatf("random %0d", k), 1'($urandom), 1'($urandom_range(9) == 0), mask,
                     0, -1, -1, $urandom_range(NUM_OBJECTS));
    end
    drain();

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
  cp_sorter_overflow_under_12: cover property (@(posedge clk) sorted.valid && sorted.overflow &&
      sorted.pass_count <= NUM_OBJECTS);
  cp_sorter_slots_0: cover property (@(posedge clk) sorted.valid && sorted.slots == 0 &&
      sorted.pass_count != 0);
  cp_sorter_several_wp_pass: cover property (@(posedge clk) sorted.valid &&
      $countones(sorted.objects[0].wp_pass) > 1);

endmodule
