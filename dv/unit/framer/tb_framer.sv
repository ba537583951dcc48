// Unit testbench of the output framer against frames built from the output layout.
module tb_framer
  import mzg_pkg::*;
#(
    parameter int unsigned EXTRA_STAGES = 0  // padding stages on top of the default
);

  function automatic mzg_cfg_t bench_cfg();
    mzg_cfg_t cfg;
    cfg = MZG_CFG_DEFAULT;
    cfg.framer_stages = cfg.framer_stages + EXTRA_STAGES;
    return cfg;
  endfunction

  localparam mzg_cfg_t CFG = bench_cfg();
  localparam int LATENCY = CFG.framer_stages;
  localparam int OBJECT_LANES = 2;
  localparam int WATCHDOG_CYCLES = 100000;

  typedef bit [31:0] frame_t[OUT_LANES][FRAME_WORDS];

  typedef struct {
    int     start;
    int     cut;      // start + FRAME_WORDS, or start for a frame dropped by a flush or reset
    int     tag;
    int     jet_tag;
    bit     tag_err;
    bit     jet_tag_err;
    frame_t words;
    string  name;
  } expect_t;

  logic clk;
  logic rst_n;
  mzg_timing_t timing;
  mzg_sorted_t sorted;  // list 0
  mzg_sorted_t second;  // list 1
  mzg_sorted_t lists[NUM_ENSEMBLES];
  mzg_sums_t sums;
  mzg_jets_t jets;
  mzg_pu_est_t pileup;
  logic tag_err;
  logic jet_tag_err;
  logic [OUT_LANES-1:0] out_valid;
  logic [OUT_LANES-1:0] out_sof;
  logic [OUT_LANES-1:0][31:0] out_data;
  logic [TAG_W-1:0] out_tag;
  logic [TAG_W-1:0] out_jet_tag;

  mzg_out_framer #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .timing_i(timing),
      .sorted_i(lists),
      .sums_i(sums),
      .jets_i(jets),
      .pileup_i(pileup),
      .tag_err_i(tag_err),
      .jet_tag_err_i(jet_tag_err),
      .out_valid_o(out_valid),
      .out_sof_o(out_sof),
      .out_data_o(out_data),
      .out_tag_o(out_tag),
      .out_jet_tag_o(out_jet_tag)
  );

  assign lists[0] = sorted;
  assign lists[1] = second;

  int cycle;
  int passed;
  int failed;
  expect_t expected[$];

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

  // REFERENCE
  // CRC-16 0x1021, preset 0xFFFF, most significant bit first, over a byte string
  function automatic bit [15:0] crc16_bytes(byte unsigned message[]);
    bit [15:0] crc;
    crc = 16'hFFFF;
    foreach (message[i]) begin
      crc ^= {message[i], 8'h00};
      for (int b = 0; b < 8; b++) begin
        crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
      end
    end
    return crc;
  endfunction

  function automatic bit [15:0] frame_crc(int tag, bit [31:0] words[FRAME_WORDS]);
    byte unsigned message[];
    message = new[2 + 4 * (FRAME_WORDS - 1) + 2];
    message[0] = byte'((tag >> 8) & 8'h0F);
    message[1] = byte'(tag & 8'hFF);
    for (int w = 0; w < FRAME_WORDS - 1; w++) begin
      for (int b = 0; b < 4; b++) begin
        message[2+4*w+b] = words[w][31-8*b-:8];
      end
    end
    message[2+4*(FRAME_WORDS-1)] = words[FRAME_WORDS-1][15:8];
    message[3+4*(FRAME_WORDS-1)] = words[FRAME_WORDS-1][7:0];
    return crc16_bytes(message);
  endfunction

  // Release 1.0 layout, one list and no split, with the pileup estimate in lane 1 word 6
  function automatic frame_t reference_single(mzg_sorted_t s, mzg_sums_t m, mzg_pu_est_t p,
                                              bit tag_error);
    frame_t f;
    bit [31:0] words[FRAME_WORDS];
    bit [7:0] status;
    status = {4'b0, tag_error, s.bank_invalid, m.bad_frame, m.unlocked};
    for (int lane = 0; lane < OUT_LANES; lane++) begin
      for (int w = 0; w < FRAME_WORDS; w++) f[lane][w] = '0;
    end
    for (int lane = 0; lane < OBJECT_LANES; lane++) begin
      for (int n = 0; n < 6; n++) begin
        f[lane][n] = {
          s.objects[6*lane+n].valid,
          s.objects[6*lane+n].quality,
          s.objects[6*lane+n].wp_pass,
          s.objects[6*lane+n].phi,
          s.objects[6*lane+n].eta,
          s.objects[6*lane+n].et3
        };
      end
    end
    f[0][6] = {m.ht, m.total_et};
    f[0][7] = {8'h00, m.met_phi, m.met};
    f[1][6][0] = m.unlocked;
    f[1][6][1] = m.bad_frame;
    f[1][6][5:2] = m.cluster_overflow;
    f[1][6][6] = s.overflow;
    f[1][6][7] = s.bank;
    f[1][6][8] = s.bank_invalid;
    f[1][6][9] = tag_error;
    f[1][6][21:16] = s.pass_count;
    f[1][6][12:10] = p.bin;
    f[1][6][31:22] = p.count;
    for (int lane = 0; lane < OBJECT_LANES; lane++) begin
      f[lane][8][15:10] = 6'(lane);
      f[lane][8][9] = s.tag == 0;
      f[lane][8][7:0] = status;
      for (int w = 0; w < FRAME_WORDS; w++) words[w] = f[lane][w];
      f[lane][8][31:16] = frame_crc(int'(s.tag), words);
    end
    return f;
  endfunction

  function automatic bit [31:0] object_word(mzg_object_t o);
    return {o.valid, o.quality, o.wp_pass, o.phi, o.eta, o.et3};
  endfunction

  // Release 1.1 layout: list 0 in objects 0 to 11-S, list 1 in objects 12-S to 11
  function automatic frame_t reference(mzg_sorted_t s, mzg_sorted_t t, mzg_sums_t m,
                                       mzg_jets_t j, mzg_pu_est_t p, bit tag_error,
                                       bit jet_tag_error);
    frame_t f;
    bit [31:0] words[FRAME_WORDS];
    bit [7:0] status;
    int split;
    int index;
    split  = int'(t.slots);
    status = {4'b0, tag_error, s.bank_invalid, m.bad_frame, m.unlocked};
    for (int lane = 0; lane < OUT_LANES; lane++) begin
      for (int w = 0; w < FRAME_WORDS; w++) f[lane][w] = '0;
    end
    for (int lane = 0; lane < OBJECT_LANES; lane++) begin
      for (int n = 0; n < 6; n++) begin
        index = 6 * lane + n;
        if (index < NUM_OBJECTS - split) f[lane][n] = object_word(s.objects[index]);
        else f[lane][n] = object_word(t.objects[index-(NUM_OBJECTS-split)]);
      end
    end
    f[0][6] = {m.ht, m.total_et};
    f[0][7] = {8'h00, m.met_phi, m.met};
    f[0][7][27:24] = 4'(split);
    f[1][6][0] = m.unlocked;
    f[1][6][1] = m.bad_frame;
    f[1][6][5:2] = m.cluster_overflow;
    f[1][6][6] = s.overflow;
    f[1][6][7] = s.bank;
    f[1][6][8] = s.bank_invalid;
    f[1][6][9] = tag_error;
    f[1][6][21:16] = s.pass_count;
    f[1][6][12:10] = p.bin;
    f[1][6][31:22] = p.count;
    if (split != 0) begin
      f[1][7][5:0] = t.pass_count;
      f[1][7][6] = t.overflow;
      f[1][7][7] = t.bank;
      f[1][7][8] = t.bank_invalid;
      f[1][7][19:16] = 4'(split);
    end
    // Lane 2: jets, their summary, and a status byte that a jet tag error also marks
    for (int n = 0; n < NUM_JETS; n++) begin
      if (j.jets[n].valid) begin
        f[2][n][31] = 1'b1;
        f[2][n][25:21] = j.jets[n].phi;
        f[2][n][20:16] = j.jets[n].eta;
        f[2][n][15:0] = j.jets[n].et;
      end
    end
    f[2][7][15:0] = j.ht;
    f[2][7][20:16] = j.count;
    f[2][7][21] = j.overflow;
    f[2][7][22] = j.pu_en;
    for (int lane = 0; lane < OUT_LANES; lane++) begin
      f[lane][8][15:10] = 6'(lane);
      f[lane][8][9] = s.tag == 0;
      f[lane][8][7:0] = status;
      if (lane == 2) f[lane][8][3] = tag_error || jet_tag_error;
      for (int w = 0; w < FRAME_WORDS; w++) words[w] = f[lane][w];
      f[lane][8][31:16] = frame_crc(int'(s.tag), words);
    end
    return f;
  endfunction

  // STIMULUS
  // Both lists carry twelve random entries, so the entries past each list's slots must be
  // dropped
  task automatic random_inputs(int tag, int split, int jet_tag, int count, int bin);
    sorted = '0;
    second = '0;
    sums = '0;
    jets = '0;
    pileup = '0;
    sorted.valid = 1'b1;
    sorted.tag = TAG_W'(tag);
    for (int i = 0; i < NUM_OBJECTS; i++) begin
      sorted.objects[i] = 32'($urandom);
      second.objects[i] = 32'($urandom);
    end
    sorted.pass_count = PASS_CNT_W'($urandom_range(36));
    sorted.overflow = 1'($urandom);
    sorted.bank = 1'($urandom);
    sorted.bank_invalid = 1'($urandom);
    sorted.slots = SPLIT_W'(NUM_OBJECTS - split);
    second.valid = 1'b1;
    second.tag = TAG_W'(tag);
    second.pass_count = PASS_CNT_W'($urandom_range(36));
    second.overflow = 1'($urandom);
    second.bank = 1'($urandom);
    second.bank_invalid = 1'($urandom);
    second.slots = SPLIT_W'(split);
    sums.valid = 1'b1;
    sums.tag = TAG_W'(tag);
    sums.total_et = SUM_W'($urandom);
    sums.ht = SUM_W'($urandom);
    sums.met = SUM_W'($urandom);
    sums.met_phi = MET_PHI_W'($urandom);
    sums.cluster_overflow = NUM_QUADS'($urandom);
    sums.unlocked = 1'($urandom);
    sums.bad_frame = 1'($urandom);
    jets.valid = 1'b1;
    jets.tag = TAG_W'(jet_tag);
    for (int n = 0; n < NUM_JETS; n++) begin
      jets.jets[n] = $bits(mzg_jet_t)'({$urandom, $urandom});
    end
    jets.count = JET_COUNT_W'($urandom);
    jets.overflow = 1'($urandom);
    jets.ht = SUM_W'($urandom);
    jets.pu_en = 1'($urandom);
    // A count or bin below zero is drawn at random, and one estimate in eight stays zero
    pileup.valid = 1'b1;
    pileup.tag = TAG_W'(tag);
    if ($urandom_range(7) != 0) begin
      pileup.count = PU_COUNT_W'($urandom_range(768));
      pileup.bin = PU_BIN_W'($urandom);
    end
    if (count >= 0) pileup.count = PU_COUNT_W'(count);
    if (bin >= 0) pileup.bin = PU_BIN_W'(bin);
  endtask

  // Presents one crossing for a cycle and records the frame it must produce. Without a split
  // the frame must be the release 1.0 frame of list 0, whatever list 1 holds.
  int single_checked = 0;
  int pileup_frames = 0;

  // A jet tag error comes with a jet tag that differs from the frame's, as a mistagged jet list
  // would bring it. Lanes 0 and 1 must not change with it.
  task automatic send(string name, int tag, bit tag_error, int split = 0,
                      bit jet_tag_error = 1'b0, int count = -1, int bin = -1);
    expect_t item;
    frame_t single;
    frame_t without_jet_error;
    frame_t without_pileup;
    @(negedge clk);
    rst_n = 1'b1;
    item.jet_tag = jet_tag_error ? (tag + 1 + $urandom_range(4094)) % 4096 : tag;
    random_inputs(tag, split, item.jet_tag, count, bin);
    item.start = cycle + LATENCY;
    item.cut = item.start + FRAME_WORDS;
    item.tag = tag;
    item.tag_err = tag_error;
    item.jet_tag_err = jet_tag_error;
    item.words = reference(sorted, second, sums, jets, pileup, tag_error, jet_tag_error);
    item.name = name;
    without_jet_error = reference(sorted, second, sums, jets, pileup, tag_error, 1'b0);
    for (int lane = 0; lane < OBJECT_LANES; lane++) begin
      if (item.words[lane] != without_jet_error[lane]) begin
        failed++;
        $error("%s: the jet tag error changes lane %0d of the reference", name, lane);
      end
    end
    if (split == 0) begin
      single_checked++;
      single = reference_single(sorted, sums, pileup, tag_error);
      for (int lane = 0; lane < OBJECT_LANES; lane++) begin
        if (item.words[lane] != single[lane]) begin
          failed++;
          $error("%s: lane %0d without a split differs from the release 1.0 frame", name, lane);
        end
      end
    end
    // The estimate reaches lane 1 word 6 bits 12:10 and 31:22 and the CRC over them only
    without_pileup = reference(sorted, second, sums, jets, '0, tag_error, jet_tag_error);
    if (!pileup_fields_only(item.words, without_pileup)) begin
      failed++;
      $error("%s: the pileup estimate changes the reference outside its fields", name);
    end
    pileup_frames += int'(pileup.count != '0 || pileup.bin != '0);
    expected.push_back(item);
    @(negedge clk);
    sorted = '0;
    second = '0;
    sums   = '0;
    jets   = '0;
    pileup = '0;
  endtask

  function automatic bit pileup_fields_only(frame_t with_estimate, frame_t without_estimate);
    bit [31:0] field_mask;
    field_mask = 32'hFFC0_1C00;
    for (int lane = 0; lane < OUT_LANES; lane++) begin
      for (int w = 0; w < FRAME_WORDS; w++) begin
        if (lane == 1 && w == 6) begin
          if ((with_estimate[lane][w] & ~field_mask) != without_estimate[lane][w]) return 1'b0;
        end else if (lane == 1 && w == FRAME_WORDS - 1) begin
          if (with_estimate[lane][w][15:0] != without_estimate[lane][w][15:0]) return 1'b0;
        end else if (with_estimate[lane][w] != without_estimate[lane][w]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Flush in the cycle that is now. A frame whose word 0 leaves in this cycle or earlier is
  // sent whole, and every later frame is dropped.
  task automatic flush_now();
    timing.flush = 1'b1;
    foreach (expected[i]) begin
      if (expected[i].start > cycle) expected[i].cut = expected[i].start;
    end
    @(negedge clk);
    timing.flush = 1'b0;
  endtask

  // MONITOR AND TAG CHECKER MODEL
  always @(negedge clk) begin
    bit busy;
    int word;
    expect_t item;
    busy = 1'b0;
    tag_err = 1'b0;
    jet_tag_err = 1'b0;
    while (expected.size() != 0 && expected[0].cut <= cycle) begin
      if (expected[0].cut == expected[0].start + FRAME_WORDS) passed++;
      void'(expected.pop_front());
    end
    if (expected.size() != 0 && expected[0].start <= cycle && rst_n) begin
      busy = 1'b1;
      item = expected[0];
      word = cycle - item.start;
      if (word == 1) begin
        tag_err = item.tag_err;
        jet_tag_err = item.jet_tag_err;
      end
      if (out_valid != '1 || out_sof != {OUT_LANES{word == 0}}) begin
        failed++;
        $error("%s: word %0d valid %b sof %b at cycle %0d", item.name, word, out_valid, out_sof,
               cycle);
      end
      if (word == 0 && out_tag != TAG_W'(item.tag)) begin
        failed++;
        $error("%s: out_tag %0d, expected %0d", item.name, out_tag, item.tag);
      end
      if (word == 0 && out_jet_tag != TAG_W'(item.jet_tag)) begin
        failed++;
        $error("%s: out_jet_tag %0d, expected %0d", item.name, out_jet_tag, item.jet_tag);
      end
      for (int lane = 0; lane < OUT_LANES; lane++) begin
        if (out_data[lane] !== item.words[lane][word]) begin
          failed++;
          $error("%s: lane %0d word %0d is %08h, expected %08h", item.name, lane, word,
                 out_data[lane], item.words[lane][word]);
        end
      end
    end
    // Before the first clock edge a random start state has not seen the reset yet
    if (!busy && out_valid != '0 && cycle > 0) begin
      failed++;
      $error("output valid at cycle %0d with no frame due", cycle);
    end
  end

  // COVER POINTS
  cp_split_full :
  cover property (@(posedge clk) lists[0].valid && lists[1].slots == SPLIT_W'(NUM_OBJECTS));

  cp_split_partial :
  cover property (@(posedge clk) lists[0].valid && lists[1].slots != '0
      && lists[1].slots != SPLIT_W'(NUM_OBJECTS));

  cp_jet_tag_err_alone :
  cover property (@(posedge clk) disable iff (!rst_n) jet_tag_err && !tag_err);

  cp_both_tag_errors :
  cover property (@(posedge clk) disable iff (!rst_n) jet_tag_err && tag_err);

  cp_jet_invalid_entry :
  cover property (@(posedge clk) jets.valid && !jets.jets[NUM_JETS-1].valid && jets.jets[0].valid);

  cp_pileup_high_bin :
  cover property (@(posedge clk) pileup.valid && pileup.bin == 3'd7 && pileup.count[9]);

  cp_sof_at_flush :
  cover property (@(posedge clk) disable iff (!rst_n)
      timing.flush && out_sof[0] ##1 (out_valid[0] && !out_sof[0]) [* FRAME_WORDS - 1]);

  // TESTS
  initial begin
    bit [31:0] check_words[FRAME_WORDS];
    int tag;
    cycle = 0;
    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    timing = '0;
    sorted = '0;
    second = '0;
    sorted.slots = SPLIT_W'(NUM_OBJECTS);
    sums = '0;
    jets = '0;
    pileup = '0;
    tag_err = 1'b0;
    jet_tag_err = 1'b0;

    // Worked examples of the CRC definition
    foreach (check_words[w]) check_words[w] = '0;
    check_words[0] = 32'h0000_0005;
    check_words[8] = 32'h0000_0C00;
    if (frame_crc(12'h123, check_words) != 16'hF5A5) begin
      failed++;
      $error("reference CRC of the worked example is %04h", frame_crc(12'h123, check_words));
    end
    check_words[8] = 32'h0000_0E00;
    if (frame_crc(0, check_words) != 16'h34F5) begin
      failed++;
      $error("reference CRC of the marker example is %04h", frame_crc(0, check_words));
    end

    wait_cycles(3);
    rst_n = 1'b1;
    timing.running = 1'b1;
    wait_cycles(5);
    if (out_valid != '0) begin
      failed++;
      $error("output valid before any crossing");
    end

    // Back-to-back crossings around the orbit marker
    tag = 3560;
    for (int k = 0; k < 12; k++) begin
      send($sformatf("orbit wrap %0d", tag), tag, k % 3 == 1);
      wait_cycles(FRAME_WORDS - 2);
      tag = (tag + 1) % 3564;
    end
    wait_cycles(12);

    // Jet tag errors alone, with the object tag error, and on the marker crossing
    send("jet tag error alone", 500, 1'b0, 0, 1'b1);
    wait_cycles(FRAME_WORDS - 2);
    send("both tag errors", 501, 1'b1, 4, 1'b1);
    wait_cycles(FRAME_WORDS - 2);
    send("jet tag error at tag 0", 0, 1'b0, 12, 1'b1);
    wait_cycles(FRAME_WORDS - 2);
    send("no tag error after a jet tag error", 1, 1'b0, 0, 1'b0);
    wait_cycles(FRAME_WORDS + 4);

    // Marker at tag 0 and largest tag
    send("tag 0", 0, 1'b0);
    wait_cycles(FRAME_WORDS - 2);
    send("tag 4095", 4095, 1'b1);
    wait_cycles(FRAME_WORDS + 4);

    // Pileup fields empty, full and one bit each, beside a split and a tag error
    send("estimate zero", 40, 1'b0, 0, 1'b0, 0, 0);
    wait_cycles(FRAME_WORDS - 2);
    send("estimate 768 in bin 7", 41, 1'b1, 0, 1'b0, 768, 7);
    wait_cycles(FRAME_WORDS - 2);
    send("estimate all ones", 42, 1'b0, 6, 1'b1, 1023, 7);
    wait_cycles(FRAME_WORDS - 2);
    for (int b = 0; b < PU_COUNT_W; b++) begin
      send($sformatf("estimate bit %0d", b), 43 + b, 1'b0, 0, 1'b0, 1 << b, b % PU_BINS);
      wait_cycles(FRAME_WORDS - 2);
    end
    wait_cycles(FRAME_WORDS + 4);

    // Flush while a frame is on the lanes and while one waits in the frame register
    send("whole across a flush at word 4", 77, 1'b0);
    wait_cycles(LATENCY + 3);
    flush_now();
    wait_cycles(10);
    send("flushed before word 0", 78, 1'b0);
    flush_now();
    wait_cycles(10);
    send("after flush", 79, 1'b1);
    wait_cycles(FRAME_WORDS + 4);

    // Word 0 at every cycle from F-9 to F+1 around a flush in cycle F, with tag errors on the
    // frames that complete, and frames back to back before it. Lead 0 puts word 0 in F.
    for (int lead = -1; lead <= int'(FRAME_WORDS); lead++) begin
      send($sformatf("ahead of word 0 %0d cycles before F", lead), 200 + lead, 1'b1);
      wait_cycles(FRAME_WORDS - 2);
      send($sformatf("word 0 %0d cycles before F", lead), 300 + lead, 1'b1);
      wait_cycles(LATENCY - 1 + lead);
      flush_now();
      wait_cycles(FRAME_WORDS + LATENCY + 2);
    end

    // Reset in mid-frame cuts the lanes at once, and a crossing in the first cycle after
    // reset ends gives a whole frame
    send("cut by reset", 80, 1'b1);
    wait_cycles(LATENCY + 4);
    @(posedge clk);
    rst_n = 1'b0;
    foreach (expected[i]) begin
      if (expected[i].cut > cycle + 1) expected[i].cut = cycle + 1;
    end
    repeat (4) begin
      @(negedge clk);
      if (out_valid != '0) begin
        failed++;
        $error("output valid during reset at cycle %0d", cycle);
      end
    end
    send("first after reset", 81, 1'b0);
    wait_cycles(FRAME_WORDS - 2);
    send("second after reset", 82, 1'b1);
    wait_cycles(FRAME_WORDS + 4);

    // Every split, back to back and with list 1 flags set and clear
    tag = 1000;
    for (int split = 0; split <= NUM_OBJECTS; split++) begin
      for (int k = 0; k < 4; k++) begin
        send($sformatf("split %0d, %0d", split, k), tag, 1'($urandom_range(3) == 0), split);
        wait_cycles(FRAME_WORDS - 2);
        tag = (tag + 1) % 3564;
      end
    end
    wait_cycles(FRAME_WORDS + 4);

    // Split across a flush
    send("split 5 whole across a flush", 90, 1'b0, 5);
    wait_cycles(LATENCY + 3);
    flush_now();
    wait_cycles(10);
    send("split 7 flushed before word 0", 91, 1'b0, 7);
    flush_now();
    wait_cycles(10);

    // Random traffic, mostly back-to-back, a third of it without a split
    tag = 100;
    for (int k = 0; k < 400; k++) begin
      send($sformatf("random %0d", k), tag, 1'($urandom_range(4) == 0),
           ($urandom_range(2) == 0) ? 0 : $urandom_range(NUM_OBJECTS),
           1'($urandom_range(4) == 0));
      wait_cycles(FRAME_WORDS - 2 + (($urandom_range(5) == 0) ? $urandom_range(6) : 0));
      tag = (tag + 1) % 3564;
    end

    wait_cycles(FRAME_WORDS + LATENCY + 4);
    if (expected.size() != 0) begin
      failed++;
      $error("%0d frames never completed", expected.size());
    end
    $display("%0d frames without a split matched the release 1.0 layout with the estimate",
             single_checked);
    $display("%0d frames carried a nonzero pileup estimate", pileup_frames);
    if (pileup_frames == 0) begin
      failed++;
      $error("no frame carried a pileup estimate");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "framer test failed");
    $finish;
  end

endmodule
