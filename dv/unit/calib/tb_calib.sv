// Self-checking testbench of the calibration unit and its register window.
module tb_calib;
  import mzg_pkg::*;

  localparam mzg_cfg_t CFG = MZG_CFG_DEFAULT;
  localparam int STAGES = int'(CFG.calib_stages);
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int BUS_TIMEOUT = 32;
  localparam int RELEASE_OFFSET = int'(release_offset(CFG));
  localparam int ENTRY_FREE = FRAME_WORDS + MAX_SKEW + RELEASE_OFFSET + 2;  // entry applied by then
  localparam int EDGE_BASE = 'h200;
  localparam int WINDOW_WORDS = 'h400;

  // DUT
  logic          clk;
  logic          rst_n;
  mzg_timing_t   timing;
  mzg_release_t  release_word;
  mzg_cal_word_t cal;
  mzg_rbus_req_t bus_req;
  mzg_rbus_rsp_t bus_rsp;

  mzg_calib #(
      .CFG(CFG)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .timing_i  (timing),
      .release_i (release_word),
      .cal_o     (cal),
      .rbus_req_i(bus_req),
      .rbus_rsp_o(bus_rsp)
  );

  // Second instance with extra padding stages, which must show the same words later
  localparam int PAD_EXTRA = 2;

  function automatic mzg_cfg_t padded_cfg();
    mzg_cfg_t cfg;
    cfg = CFG;
    cfg.calib_stages = CFG.calib_stages + PAD_EXTRA;
    return cfg;
  endfunction

  localparam mzg_cfg_t CFG_PADDED = padded_cfg();

  mzg_cal_word_t cal_padded;
  mzg_rbus_rsp_t bus_rsp_padded;

  mzg_calib #(
      .CFG(CFG_PADDED)
  ) dut_padded (
      .clk       (clk),
      .rst_n     (rst_n),
      .timing_i  (timing),
      .release_i (release_word),
      .cal_o     (cal_padded),
      .rbus_req_i(bus_req),
      .rbus_rsp_o(bus_rsp_padded)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // REFERENCE MODEL
  int factor_ref[ ETA_ROWS] [NUM_BINS];
  int edge_ref  [NUM_EDGES];

  function automatic int ref_bin(int et);
    int count = 0;
    for (int i = 0; i < NUM_EDGES; i++) if (edge_ref[i] <= et) count++;
    return count;
  endfunction

  function automatic int ref_cal(int et, int factor);
    int product, quotient, remainder;
    if (et == 1023) return 4095;
    product   = et * factor;
    quotient  = product / 512;
    remainder = product % 512;
    if (remainder > 256 || (remainder == 256 && quotient % 2 == 1)) quotient++;
    return (quotient > 4095) ? 4095 : quotient;
  endfunction

  // Tower eta 2p of lane 12q+p sits in bits 15:0, eta 2p+1 in bits 31:16.
  function automatic mzg_cal_word_t ref_word(mzg_release_t in);
    mzg_cal_word_t out;
    out = '0;
    out.valid = 1'b1;
    out.word = in.word;
    out.tag = in.tag;
    out.lane_good = in.lane_good;
    out.unlocked = in.unlocked;
    out.bad_frame = in.bad_frame;
    if (in.word < TOWER_WORDS) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int half = 0; half < 2; half++) begin
          int q = lane / 12;
          int eta = 2 * (lane % 12) + half;
          logic [15:0] raw = in.data[lane][16*half+:16];
          int et = int'(raw[9:0]);
          out.towers[q][eta].et = 12'(ref_cal(et, factor_ref[eta][ref_bin(et)]));
          out.towers[q][eta].had = raw[12:10];
          out.towers[q][eta].fine_grain = raw[13];
          out.towers[q][eta].quality = raw[15:14];
        end
      end
    end
    return out;
  endfunction

  // SCOREBOARD
  typedef struct {
    int            cycle;
    mzg_cal_word_t word;
  } expect_t;

  expect_t expected[$];
  int passed = 0;
  int failed = 0;

  task automatic fail(string message);
    failed++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic bit towers_match(mzg_cal_word_t seen, expect_t exp);
    for (int q = 0; q < NUM_QUADS; q++) begin
      for (int eta = 0; eta < ETA_ROWS; eta++) begin
        if (seen.towers[q][eta] != exp.word.towers[q][eta]) begin
          $display(
              "  tower q%0d eta%0d seen et %0d h %0d fg %0d qual %0d, expected et %0d h %0d fg %0d qual %0d",
              q, eta, seen.towers[q][eta].et, seen.towers[q][eta].had,
              seen.towers[q][eta].fine_grain, seen.towers[q][eta].quality,
              exp.word.towers[q][eta].et, exp.word.towers[q][eta].had,
              exp.word.towers[q][eta].fine_grain, exp.word.towers[q][eta].quality);
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  always @(negedge clk) begin
    expect_t exp;
    if (rst_n) begin
      if (expected.size() > 0 && expected[0].cycle < cycle) begin
        fail($sformatf(
             "expected word %0d tag %0d did not leave at cycle %0d",
             expected[0].word.word,
             expected[0].word.tag,
             expected[0].cycle
             ));
        void'(expected.pop_front());
      end
      if (cal.valid) begin
        if (expected.size() == 0 || expected[0].cycle != cycle) begin
          fail($sformatf("unexpected calibrated word %0d tag %0d", cal.word, cal.tag));
        end else begin
          exp = expected.pop_front();
          if (cal.word != exp.word.word || cal.tag != exp.word.tag
              || cal.lane_good != exp.word.lane_good || cal.unlocked != exp.word.unlocked
              || cal.bad_frame != exp.word.bad_frame) begin
            fail($sformatf(
                 "side fields: word %0d tag %0d, expected word %0d tag %0d",
                 cal.word,
                 cal.tag,
                 exp.word.word,
                 exp.word.tag
                 ));
          end else if (!towers_match(cal, exp)) begin
            fail($sformatf("towers of word %0d tag %0d", cal.word, cal.tag));
          end else begin
            passed++;
          end
        end
      end
    end
  end

  // PADDED INSTANCE
  // Both instances take the same register writes, so their tables stay equal. The padded
  // output equals the first one's from PAD_EXTRA cycles before, unless a flush was sampled in
  // one of those cycles, and its register answers equal the first one's in the same cycle.
  mzg_cal_word_t history[PAD_EXTRA];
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
    if (rst_n !== 1'b1) begin
      // the reset may land in this same time step, after the outputs were read
    end else if (!history[PAD_EXTRA-1].valid || flushed) begin
      if (cal_padded.valid !== 1'b0) begin
        padded_failed++;
        $error("padded instance: word %0d tag %0d at cycle %0d with none %0d cycles before",
               cal_padded.word, cal_padded.tag, cycle, PAD_EXTRA);
      end
    end else if (cal_padded !== history[PAD_EXTRA-1]) begin
      padded_failed++;
      $error("padded instance: word %0d tag %0d at cycle %0d, expected word %0d tag %0d%s",
             cal_padded.word, cal_padded.tag, cycle, history[PAD_EXTRA-1].word,
             history[PAD_EXTRA-1].tag, (cal_padded.towers !== history[PAD_EXTRA-1].towers) ?
             " (towers differ)" : "");
    end
    if (rst_n === 1'b1 && bus_rsp_padded !== bus_rsp) begin
      padded_failed++;
      $error("padded instance: register answer differs at cycle %0d", cycle);
    end
    if (rst_n === 1'b1) padded_checked++;
    for (int i = PAD_EXTRA - 1; i > 0; i--) begin
      history[i] = history[i-1];
    end
    history[0] = cal.valid ? cal : '0;
  end

  // TIMING
  // Crossing counters like the control block's. A marker requested in cycle m makes cycle m+1
  // phase 0 of crossing 0, with a flush when timing already runs.
  bit marker_request = 1'b0;
  bit flush_request = 1'b0;
  bit stop_request = 1'b0;
  int marker_depth = MAX_SKEW;

  always @(posedge clk) begin
    timing.flush <= flush_request || (marker_request && timing.running);
    timing.resync <= 1'b0;
    timing.orbit_len <= TAG_W'(ORBIT_LEN_RESET);
    if (stop_request) begin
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
    flush_request <= 1'b0;
    stop_request <= 1'b0;
  end

  initial begin
    timing = '0;
    timing.align_depth = WORD_IDX_W'(MAX_SKEW);
  end

  // ALIGNER STREAM
  // While the stream is on, word j of crossing N is released in cycle P(N) + A + R + j, as the
  // aligner does, and its expectation uses the table version of crossing N.
  bit stream_on = 1'b0;
  int word_cycle[$];
  int word_phase0[$];
  mzg_release_t word_queue[$];
  int last_phase0 = -1;

  always @(negedge clk) begin
    mzg_release_t w;
    if (timing.flush || !rst_n) begin
      word_cycle.delete();
      word_phase0.delete();
      word_queue.delete();
      for (int i = expected.size() - 1; i >= 0; i--) begin
        if (expected[i].cycle > cycle) expected.delete(i);
      end
    end
    if (stream_on && timing.running && timing.crossing_start) begin
      last_phase0 = cycle;
      for (int word = 0; word < FRAME_WORDS; word++) begin
        w = random_word(word);
        w.tag = timing.crossing;
        word_cycle.push_back(cycle + int'(timing.align_depth) + RELEASE_OFFSET + word);
        word_phase0.push_back(cycle);
        word_queue.push_back(w);
      end
    end
    if (stream_on) begin
      release_word = '0;
      if (word_cycle.size() != 0 && word_cycle[0] == cycle) begin
        sync_table(word_phase0[0]);
        release_word = word_queue[0];
        release_word.valid = 1'b1;
        push_expect(ref_word(release_word));
        void'(word_cycle.pop_front());
        void'(word_phase0.pop_front());
        void'(word_queue.pop_front());
      end
    end
  end

  // STIMULUS
  int next_tag = 0;

  task automatic idle_inputs();
    release_word = '0;
  endtask

  task automatic push_expect(mzg_cal_word_t exp);
    expect_t item;
    item.cycle = cycle + STAGES;
    item.word = exp;
    expected.push_back(item);
  endtask

  // Drives one word in the current cycle and steps to the next.
  task automatic drive_word(mzg_release_t word);
    release_word = word;
    release_word.valid = 1'b1;
    push_expect(ref_word(release_word));
    @(negedge clk);
    release_word.valid = 1'b0;
  endtask

  function automatic logic [15:0] random_tower();
    logic [15:0] tower = 16'($urandom());
    int pick = $urandom_range(0, 7);
    case (pick)
      0: tower[9:0] = 10'd1023;
      1: tower[9:0] = 10'd0;
      2: tower[9:0] = 10'(edge_ref[$urandom_range(0, NUM_EDGES-1)]);
      3: tower[9:0] = 10'(edge_ref[$urandom_range(0, NUM_EDGES-1)] - 1);
      default: ;
    endcase
    return tower;
  endfunction

  function automatic mzg_release_t random_word(int word);
    mzg_release_t out = '0;
    out.word = WORD_IDX_W'(word);
    out.tag  = TAG_W'(next_tag);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      out.data[lane] = {random_tower(), random_tower()};
    end
    if (word == FRAME_WORDS - 1) begin
      out.lane_good = {16'($urandom()), 32'($urandom())};
      out.unlocked  = 1'($urandom());
      out.bad_frame = 1'($urandom());
    end
    return out;
  endfunction

  // Word 8 carries random lane data too, which calibration must drop.
  task automatic drive_crossing();
    for (int word = 0; word < FRAME_WORDS; word++) drive_word(random_word(word));
    next_tag = (next_tag + 1) % ORBIT_LEN_RESET;
  endtask

  task automatic drain();
    repeat (STAGES + 2) @(negedge clk);
    if (expected.size() != 0) fail("words left in the scoreboard after drain");
  endtask

  // REGISTER WINDOW
  typedef struct {
    int cycle;
    int addr;
    int data;
  } table_write_t;

  table_write_t write_log[$];
  bit log_writes = 1'b0;
  int last_done = 0;  // completion cycle of the last access

  function automatic void ref_table_write(int addr, int data);
    if (addr < ETA_ROWS * NUM_BINS) factor_ref[addr/16][addr%16] = data % 4096;
    else if (addr >= EDGE_BASE && addr < EDGE_BASE + NUM_EDGES)
      edge_ref[addr-EDGE_BASE] = data % 1024;
  endfunction

  // Brings the reference table to the version of a crossing with phase 0 in cycle p.
  function automatic void sync_table(int p);
    while (write_log.size() != 0 && write_log[0].cycle < p) begin
      ref_table_write(write_log[0].addr, write_log[0].data);
      void'(write_log.pop_front());
    end
  endfunction

  task automatic bus_access(input bit write, input int addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int wait_cycles = 0;
    bus_req.valid = 1'b1;
    bus_req.write = write;
    bus_req.addr  = 14'(addr);
    bus_req.wdata = wdata;
    do begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > BUS_TIMEOUT)
        $fatal(1, "register bus: no answer at word address 0x%0h", addr);
    end while (!bus_rsp.ready);
    rdata = bus_rsp.rdata;
    err = bus_rsp.err;
    last_done = cycle;
    bus_req = '0;
  endtask

  task automatic bus_write(int addr, logic [31:0] data, bit expect_err = 1'b0);
    logic [31:0] rdata;
    bit err;
    bus_access(1'b1, addr, data, rdata, err);
    if (err != expect_err)
      fail($sformatf("write 0x%0h: err %0b, expected %0b", addr, err, expect_err));
    else passed++;
    if (!err && log_writes) begin
      write_log.push_back('{cycle: last_done, addr: addr, data: int'(data[30:0])});
    end else if (!err) begin
      ref_table_write(addr, int'(data[30:0]));
      // Without running timing the entry is applied at the end of the completion cycle.
      @(negedge clk);
    end
  endtask

  task automatic bus_check(int addr, bit expect_err = 1'b0);
    logic [31:0] rdata;
    logic [31:0] want;
    bit err;
    bus_access(1'b0, addr, '0, rdata, err);
    want = 0;
    if (addr < ETA_ROWS * NUM_BINS) want = 32'(factor_ref[addr/16][addr%16]);
    else if (addr >= EDGE_BASE && addr < EDGE_BASE + NUM_EDGES)
      want = 32'(edge_ref[addr-EDGE_BASE]);
    if (err != expect_err)
      fail($sformatf("read 0x%0h: err %0b, expected %0b", addr, err, expect_err));
    else if (!err && rdata != want)
      fail($sformatf("read 0x%0h: 0x%0h, expected 0x%0h", addr, rdata, want));
    else passed++;
  endtask

  function automatic bit is_mapped(int addr);
    return addr < ETA_ROWS * NUM_BINS || (addr >= EDGE_BASE && addr < EDGE_BASE + NUM_EDGES);
  endfunction

  // TESTS
  task automatic test_reference_points();
    int cases[16][3] = '{
        '{1, 256, 0},
        '{3, 256, 2},
        '{5, 256, 2},
        '{7, 256, 4},
        '{1, 768, 2},
        '{3, 768, 4},
        '{1, 257, 1},
        '{1, 255, 0},
        '{600, 4095, 4095},
        '{1000, 2096, 4094},
        '{1022, 512, 1022},
        '{1023, 0, 4095},
        '{1023, 1, 4095},
        '{0, 4095, 0},
        '{1022, 4095, 4095},
        '{513, 4095, 4095}
    };
    foreach (cases[i]) begin
      if (ref_cal(cases[i][0], cases[i][1]) != cases[i][2]) begin
        fail($sformatf(
             "reference: ET %0d factor %0d gives %0d, expected %0d",
             cases[i][0],
             cases[i][1],
             ref_cal(
                 cases[i][0], cases[i][1]
             ),
             cases[i][2]
             ));
      end
    end
  endtask

  task automatic test_reset_values();
    int unmapped[6] = '{ETA_ROWS * NUM_BINS, 'h1FF, EDGE_BASE + NUM_EDGES, 'h3FF, 'h2000, 'h3FFF};
    for (int addr = 0; addr < ETA_ROWS * NUM_BINS; addr++) bus_check(addr);
    for (int i = 0; i < NUM_EDGES; i++) bus_check(EDGE_BASE + i);
    foreach (unmapped[i]) begin
      bus_check(unmapped[i], 1'b1);
      bus_write(unmapped[i], 32'hFFFF_FFFF, 1'b1);
    end
    for (int i = 0; i < NUM_EDGES; i++) bus_check(EDGE_BASE + i);
    bus_check(ETA_ROWS * NUM_BINS - 1);
  endtask

  task automatic test_unit_factor();
    repeat (6) drive_crossing();
    drain();
  endtask

  // Ring 0 gets factors that make ties of both parities, ring 1 the saturation cases.
  task automatic test_rounding_and_saturation();
    int ring0[NUM_BINS] = '{
        256,
        768,
        257,
        255,
        1,
        2,
        511,
        513,
        1536,
        2560,
        4095,
        0,
        100,
        300,
        700,
        900
    };
    mzg_release_t w;
    for (int b = 0; b < NUM_BINS; b++) bus_write(b, ring0[b]);
    for (int b = 0; b < NUM_BINS; b++) bus_write(16 + b, (b % 2) ? 4095 : 2096);
    for (int k = 0; k < 40; k++) begin
      w = random_word(k % TOWER_WORDS);
      for (int lane = 0; lane < NUM_LANES; lane += 12) begin
        // ring 0 is the low half of lane 12q, ring 1 the high half
        w.data[lane][9:0]   = 10'(2 * (k % 32) + 1);
        w.data[lane][25:16] = 10'($urandom_range(400, 1023));
      end
      w.data[0][9:0] = 10'($urandom_range(0, 1023));
      drive_word(w);
    end
    drain();
  endtask

  // Edges set to the tower ETs, so equality decides the bin.
  task automatic test_bin_edges();
    int edges[NUM_EDGES] = '{5, 10, 10, 200, 201, 500, 0, 1023, 7, 64, 63, 1000, 999, 300, 301};
    mzg_release_t w;
    for (int i = 0; i < NUM_EDGES; i++) bus_write(EDGE_BASE + i, edges[i]);
    for (int r = 0; r < ETA_ROWS; r++) begin
      for (int b = 0; b < NUM_BINS; b++) bus_write(16 * r + b, 300 + 211 * b + r);
    end
    for (int k = 0; k < 60; k++) begin
      w = random_word(k % FRAME_WORDS);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int half = 0; half < 2; half++) begin
          int e = edges[$urandom_range(0, NUM_EDGES-1)] + $urandom_range(0, 2) - 1;
          if (e < 0) e = 0;
          if (e > 1023) e = 1023;
          w.data[lane][16*half+:10] = 10'(e);
        end
      end
      drive_word(w);
    end
    drain();
  endtask

  task automatic test_random_tables();
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < NUM_EDGES; i++) bus_write(EDGE_BASE + i, $urandom());
      for (int addr = 0; addr < ETA_ROWS * NUM_BINS; addr++) bus_write(addr, $urandom());
      for (int k = 0; k < 40; k++) bus_check($urandom_range(0, ETA_ROWS * NUM_BINS - 1));
      for (int i = 0; i < NUM_EDGES; i++) bus_check(EDGE_BASE + i);
      repeat (12) drive_crossing();
      drain();
    end
  endtask

  // Words sampled in the flush cycle or still inside the pipeline are dropped.
  task automatic test_flush();
    for (int gap = 0; gap <= STAGES + 1; gap++) begin
      for (int word = 0; word < FRAME_WORDS; word++) begin
        drive_word(random_word(word));
        if (word == 4) begin
          repeat (gap) @(negedge clk);
          timing.flush = 1'b1;
          for (int i = expected.size() - 1; i >= 0; i--) begin
            if (expected[i].cycle >= cycle + 1 && expected[i].cycle <= cycle + STAGES) begin
              expected.delete(i);
            end
          end
          release_word = random_word(5);
          release_word.valid = 1'b1;
          @(negedge clk);
          timing.flush = 1'b0;
          release_word.valid = 1'b0;
        end
      end
      drain();
    end
  endtask

  // TABLE WRITES IN TRAFFIC
  // Every crossing N must use exactly the writes that complete before P(N).
  task automatic wait_cycle(int target);
    while (cycle < target) @(negedge clk);
  endtask

  task automatic marker(int depth);
    marker_depth = depth;
    marker_request = 1'b1;
    @(negedge clk);
  endtask

  task automatic start_traffic(int depth);
    write_log.delete();
    log_writes = 1'b1;
    stream_on = 1'b1;
    marker(depth);
    @(negedge clk);
  endtask

  task automatic stop_traffic();
    repeat (FRAME_WORDS + MAX_SKEW + RELEASE_OFFSET) @(negedge clk);
    stop_request = 1'b1;
    @(negedge clk);
    repeat (FRAME_WORDS + MAX_SKEW + RELEASE_OFFSET + STAGES) @(negedge clk);
    stream_on = 1'b0;
    release_word = '0;
    sync_table(cycle + 1);
    log_writes = 1'b0;
    drain();
  endtask

  function automatic int edge_address(int i);
    return EDGE_BASE + i;
  endfunction

  // Starts a write so that it completes in cycle done when the entry is free.
  task automatic write_done_at(int done, int addr, int data);
    wait_cycle(done - 1);
    bus_write(addr, data);
    if (last_done != done) fail($sformatf("write 0x%0h completed in %0d, planned %0d", addr,
                                          last_done, done));
  endtask

  task automatic read_expect(int addr, int value);
    logic [31:0] rdata;
    bit err;
    bus_access(1'b0, addr, '0, rdata, err);
    if (err || rdata != 32'(value))
      fail($sformatf("read 0x%0h: 0x%0h err %0b, expected 0x%0h", addr, rdata, err, value));
    else passed++;
  endtask

  // Edge 0 swings between 1 and 1000, so most towers change bin with it.
  task automatic test_boundary_writes();
    for (int depth = 0; depth <= MAX_SKEW; depth += 4) begin
      start_traffic(depth);
      for (int k = 0; k < 18; k++) begin
        int p;
        repeat (ENTRY_FREE) @(negedge clk);
        p = last_phase0 + FRAME_WORDS;
        if (p - 1 - cycle < 2) p += FRAME_WORDS;
        // alternately the cycle before the next phase 0 and phase 0 itself
        write_done_at(p - 1 + (k % 2), edge_address(0), (k % 4 < 2) ? 1 : 1000);
        repeat (ENTRY_FREE) @(negedge clk);
        bus_write((k % ETA_ROWS) * NUM_BINS + k % NUM_BINS, $urandom_range(0, 4095));
      end
      stop_traffic();
    end
  endtask

  // A second write waits with ready low until the first entry is applied, in the cycle of
  // word 8 of the crossing the first write completed in, and completes in the cycle after.
  task automatic test_second_write_waits();
    for (int depth = 0; depth <= MAX_SKEW; depth += 2) begin
      start_traffic(depth);
      for (int k = 0; k < FRAME_WORDS; k++) begin
        int p;
        int first_done;
        wait_cycle(last_phase0 + 1);
        p = last_phase0 + FRAME_WORDS;
        write_done_at(p + k, edge_address(k % NUM_EDGES), $urandom_range(0, 1023));
        first_done = last_done;
        bus_write(16 * (k % ETA_ROWS) + k, $urandom_range(0, 4095));
        if (last_done != p + (FRAME_WORDS - 1) + depth + RELEASE_OFFSET + 1) begin
          fail($sformatf("second write completed in %0d, expected %0d (first in %0d)", last_done,
                         p + (FRAME_WORDS - 1) + depth + RELEASE_OFFSET + 1, first_done));
        end else passed++;
        repeat (ENTRY_FREE) @(negedge clk);
      end
      stop_traffic();
    end
  endtask

  // Reads return the applied table, so the old value until the entry reaches the table.
  task automatic test_read_while_waiting();
    int addr = 16 * 7 + 3;
    int old_value;
    start_traffic(MAX_SKEW);
    repeat (3 * FRAME_WORDS) @(negedge clk);
    sync_table(cycle + 1);
    old_value = factor_ref[7][3];
    wait_cycle(last_phase0 + 1);
    bus_write(addr, old_value ^ 12'hA5A);
    read_expect(addr, old_value);
    wait_cycle(last_phase0 + FRAME_WORDS + MAX_SKEW + RELEASE_OFFSET + 2);
    read_expect(addr, old_value ^ 12'hA5A);
    stop_traffic();
  endtask

  // Writes around the first marker: one completing in the marker cycle is used by crossing 0,
  // one completing in P(0) is not.
  task automatic test_writes_at_start();
    for (int late = 0; late < 2; late++) begin
      int marker_cycle;
      write_log.delete();
      log_writes = 1'b1;
      stream_on = 1'b1;
      wait_cycle(cycle + 2);
      marker_cycle = cycle + 2;
      fork
        write_done_at(marker_cycle + late, edge_address(0), late ? 900 : 2);
        begin
          wait_cycle(marker_cycle);
          marker_depth = 3;
          marker_request = 1'b1;
        end
      join
      stop_traffic();
    end
  endtask

  // An entry waiting at a flush is applied in the flush cycle. One completing in the flush
  // cycle belongs to re-timed crossing 0 and is first used by crossing 1.
  task automatic test_flush_with_entry();
    for (int offset = -6; offset <= 0; offset++) begin
      int flush_cycle;
      start_traffic(5);
      repeat (2 * FRAME_WORDS + 3) @(negedge clk);
      flush_cycle = cycle + 10;
      fork
        write_done_at(flush_cycle + offset, edge_address(0), (offset % 2 == 0) ? 3 : 950);
        begin
          wait_cycle(flush_cycle - 1);
          marker_depth = (offset < -3) ? 1 : 7;
          marker_request = 1'b1;
        end
      join
      stop_traffic();
    end
  endtask

  // Random table writes at random times while crossings stream through.
  task automatic test_random_writes();
    start_traffic(6);
    for (int k = 0; k < 120; k++) begin
      repeat ($urandom_range(0, 12)) @(negedge clk);
      if ($urandom_range(0, 1)) bus_write(edge_address($urandom_range(0, NUM_EDGES - 1)),
                                          $urandom_range(0, 1023));
      else bus_write($urandom_range(0, ETA_ROWS * NUM_BINS - 1), $urandom_range(0, 4095));
    end
    stop_traffic();
  endtask

  // A reset in mid-traffic returns the table to its reset values. A register access and a
  // word both arrive in the first cycle after the reset ends.
  task automatic test_reset();
    bus_write(5, 1000);
    bus_write(EDGE_BASE + 3, 7);
    for (int word = 0; word < 5; word++) drive_word(random_word(word));
    rst_n = 1'b0;
    expected.delete();
    foreach (factor_ref[r, b]) factor_ref[r][b] = 512;
    foreach (edge_ref[i]) edge_ref[i] = 64 * (i + 1);
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    fork
      bus_check(5);
      for (int word = 0; word < FRAME_WORDS; word++) drive_word(random_word(word));
    join
    drain();
    bus_check(EDGE_BASE + 3);
  endtask

  initial begin
    bus_req = '0;
    idle_inputs();
    timing = '0;
    foreach (factor_ref[r, b]) factor_ref[r][b] = 512;
    foreach (edge_ref[i]) edge_ref[i] = 64 * (i + 1);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    test_reference_points();
    test_reset_values();
    test_unit_factor();
    test_rounding_and_saturation();
    test_bin_edges();
    test_random_tables();
    test_flush();
    test_boundary_writes();
    test_second_write_waits();
    test_read_while_waiting();
    test_writes_at_start();
    test_flush_with_entry();
    test_random_writes();
    test_reset();

    repeat (4) @(negedge clk);
    $display("padded instance (%0d stages): %0d cycles compared, %0d mismatches",
             CFG_PADDED.calib_stages, padded_checked, padded_failed);
    if (padded_failed != 0) fail("padded instance differs from the delayed calibrated words");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "calibration bench failed");
    $finish;
  end

endmodule
