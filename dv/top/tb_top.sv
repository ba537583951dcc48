module tb_top;
  import mzg_pkg::*;
  import mzg_ref_pkg::*;
  import mzg_ref_chip_pkg::*;
  import mzg_ref_monitor_pkg::*;
  import mzg_tb_pkg::*;
  import mzg_apb_pkg::*;

  localparam int SPEC_L        = 51;   // latency the specification states
  localparam int SPEC_D_OFFSET = 59;   // anchor D = ALIGN_DEPTH + 59
  localparam int SPEC_ENTRY    = 30;   // first candidate of crossing N into the engines in T(N)+30
  localparam int PRINT_LIMIT   = 12;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  // The reset falls before the first clock edge, so a block that starts from a random state
  // is cleared by its asynchronous reset and not by the first edge.
  initial begin
    clk = 1'b0;
    #4;
    forever #1 clk = ~clk;
  end

  initial begin
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
  end

  // DEVICE PORTS
  logic [NUM_LANES-1:0]             link_valid;
  logic [NUM_LANES-1:0]             link_sof;
  logic [NUM_LANES-1:0][LANE_W-1:0] link_data;
  logic                             fc_valid;
  logic [1:0]                       fc_code;
  logic [REF_OUT_LANES-1:0]             out_valid;
  logic [REF_OUT_LANES-1:0]             out_sof;
  logic [REF_OUT_LANES-1:0][LANE_W-1:0] out_data;
  logic                             irq;

  mzg_apb_if apb_bus (.clk(clk));

`ifdef MZG_REF_TOP
  mzg_top_ref u_dut (
`else
  mzg_top u_dut (
`endif
    .clk         (clk),
    .rst_n       (rst_n),
    .link_valid_i(link_valid),
    .link_sof_i  (link_sof),
    .link_data_i (link_data),
    .fc_valid_i  (fc_valid),
    .fc_code_i   (fc_code),
    .out_valid_o (out_valid),
    .out_sof_o   (out_sof),
    .out_data_o  (out_data),
    .paddr_i     (apb_bus.paddr),
    .psel_i      (apb_bus.psel),
    .penable_i   (apb_bus.penable),
    .pwrite_i    (apb_bus.pwrite),
    .pwdata_i    (apb_bus.pwdata),
    .pstrb_i     (apb_bus.pstrb),
    .pprot_i     (apb_bus.pprot),
    .prdata_o    (apb_bus.prdata),
    .pready_o    (apb_bus.pready),
    .pslverr_o   (apb_bus.pslverr),
    .irq_o       (irq)
  );

  // ENVIRONMENT STATE
  mzg_ref_chip     predictor;
  mzg_link_sources sources;
  mzg_rng          test_rng;
  mzg_apb_host     host;
  int unsigned     seed;
  string           test_name;
  event            predictor_stepped;    // the predictor's step for this rising edge is done
  time             predictor_step_time;

  int     pass_count_total;
  int     fail_count_total;
  int     n_frames;
  int     n_flush_frames;      // frames whose word 0 left in a flush cycle
  int     n_compared;
  int     n_printed;
  longint max_cycles;

  bit     sources_on;
  bit     auto_markers;
  longint markers_from;        // no automatic marker before this cycle
  longint fc_at[$];
  int     fc_what[$];

  // scoreboard
  mzg_ref_out expected_frames[$];
  mzg_ref_out previous_frame;
  int     source_tag[longint];  // source crossing of each expected frame
  bit     receiver_running;
  longint receiver_start;
  int     receiver_orbit_len;
  longint receiver_old_start;
  int     receiver_old_orbit_len;
  longint receiver_switch;     // cycle after the flush: frames starting earlier keep the old counter
  longint flush_cycle;         // flush cycle of the last re-timing
  longint model_start[REF_OUT_LANES];
  longint word_failed[REF_OUT_LANES];
  longint n_cycles;
  longint n_quiet;
  int     write_sensitive;     // crossings whose output a write just before them changed
  bit     irq_reported;
  int     tag_irq_cycles;      // cycles with only the tag-error interrupt enabled

  // register writes
  longint last_write_cycle;
  int     last_write_phase;
  longint write_log[$];
  bit     phase_hit[8][9];
  bit     log_writes;
  bit     aligned_check;       // device timing equals the sources' timing
  int     leak_visible;        // crossings where a leak of bad towers would change the output
  int     bank_sensitive;      // crossings where the other bank gives another output
  int     bank1_sensitive;     // the same for the ensemble-1 bank
  int     full_crossings;      // crossings with 36 candidates
  int     full_seen;
  int     mismatch_frames;
  int     jet_overflow_frames; // frames whose crossing counted more than seven jets
  bit     expect_frames;

  // completion cycle of every APB transfer while track_transfers is set
  bit        track_transfers;
  longint    transfer_done[$];

  // scrub register reads and writes against the model, and the crossings it could not predict
  int        scrub_reads;
  int        scrub_writes;
  int        unpredictable_seen;

  // calibration window reads, each against the model in the cycle it completes
  int        calib_reads;
  // the same for the pileup window
  int        pileup_reads;

  // lane 1 frames corrupted on the way into the global-trigger receiver
  int        corrupt_lane1;      // frames still to corrupt
  longint    corrupt_start;      // word 0 cycle of the frame being corrupted
  int        lane1_crc_errors;   // corrupted frames the receiver caught

  // lane 2 frames corrupted the same way, lanes 0 and 1 then decoded alone
  int        corrupt_lane2;
  longint    corrupt2_start;
  int        lane2_crc_errors;

  // observed frames
  int        seen_index[REF_OUT_LANES];
  longint    seen_start[REF_OUT_LANES];
  bit [31:0] seen_words[REF_OUT_LANES][9];

  // CHECK BOOKKEEPING
  function automatic void pass(string what);
    /*verilator no_inline_task*/
    pass_count_total++;
  endfunction

  // The first 200 failures are printed, and every loud one
  function automatic void fail(string what, bit loud = 0);
    /*verilator no_inline_task*/
    fail_count_total++;
    if (n_printed < 200 || loud) $display("[%0t] FAIL %s", $time, what);
    n_printed++;
  endfunction

  function automatic void check(bit ok, string what);
    /*verilator no_inline_task*/
    if (ok) pass(what);
    else fail(what, 1);
  endfunction

  // STIMULUS DRIVER
  // Inputs for the cycle the next rising edge samples, driven on the falling edge.
  always @(negedge clk) begin
    longint c;
    bit v;
    bit s;
    bit [31:0] d;
    c = predictor.cycle;
    for (int l = 0; l < REF_LANES; l++) begin
      if (sources_on) begin
        sources.lane_word(l, c, v, s, d);
        link_valid[l] = v;
        link_sof[l]   = s;
        link_data[l]  = d;
      end else begin
        link_valid[l] = 1'b0;
        link_sof[l]   = 1'b0;
        link_data[l]  = '0;
      end
    end
    fc_valid = 1'b0;
    fc_code  = 2'd0;
    if (auto_markers && c >= markers_from && ((c + 1 - sources.p0) % (9 * sources.orbit_len)) == 0) begin
      fc_valid = 1'b1;
      fc_code  = 2'd1;
    end
    while (fc_at.size() > 0 && fc_at[0] < c) begin
      void'(fc_at.pop_front());
      void'(fc_what.pop_front());
    end
    if (fc_at.size() > 0 && fc_at[0] == c) begin
      fc_valid = fc_what[0] != 0;
      fc_code  = 2'(fc_what[0]);
    end
  end

  // Fast command at an absolute cycle; code 0 suppresses an automatic marker there.
  function automatic void schedule_fc(longint at, int code);
    /*verilator no_inline_task*/
    int i;
    i = 0;
    while (i < fc_at.size() && fc_at[i] < at) i++;
    fc_at.insert(i, at);
    fc_what.insert(i, code);
  endfunction

  // PREDICTOR, GLOBAL-TRIGGER RECEIVER AND SCOREBOARD
  always @(posedge clk) begin
    bit [31:0] data[REF_LANES];
    bit [31:0] rdata;
    bit        in_valid[REF_OUT_LANES];
    bit        in_sof[REF_OUT_LANES];
    bit [31:0] in_data[REF_OUT_LANES];
    bit        model_valid[REF_OUT_LANES];
    bit        model_sof[REF_OUT_LANES];
    bit [31:0] model_data[REF_OUT_LANES];
    longint    c;
    int        overruns;
    int        pu_overruns;
    c = predictor.cycle;
    for (int i = 0; i < REF_OUT_LANES; i++) begin
      in_valid[i] = out_valid[i] === 1'b1;
      in_sof[i]   = out_sof[i] === 1'b1;
      in_data[i]  = out_data[i];
      if (rst_n === 1'b1 && (^out_valid) === 1'bx) fail($sformatf("out_valid unknown at cycle %0d", c));
    end
    for (int l = 0; l < REF_LANES; l++) data[l] = link_data[l];

    // The previous step left the model's outputs for this cycle. A low rst_n clears the
    // lanes at once, so a frame in flight is cut.
    for (int i = 0; i < REF_OUT_LANES; i++) begin
      model_valid[i] = rst_n && predictor.out_valid[i];
      model_sof[i]   = rst_n && predictor.out_sof[i];
      model_data[i]  = predictor.out_data[i];
    end

    // register writes the device took, seen by the predictor in the cycle they complete; a
    // window write took effect one cycle earlier
    if (rst_n && apb_bus.psel && apb_bus.penable && apb_bus.pready && apb_bus.pwrite) begin
      overruns = predictor.calib_overruns();
      pu_overruns = predictor.pu_overruns();
      void'(predictor.access(1'b1, 32'(apb_bus.paddr), apb_bus.pwdata, apb_bus.pstrb, rdata, apb_bus.pslverr, 1'b1));
      if (!apb_bus.pslverr) note_write(c, int'(apb_bus.paddr), apb_bus.pwdata);
      if (is_scrub_address(int'(apb_bus.paddr)))
        check_scrub_write(c, int'(apb_bus.paddr), apb_bus.pwdata, apb_bus.pstrb, apb_bus.pslverr === 1'b1);
      if (predictor.calib_overruns() != overruns) begin
        fail($sformatf("calibration write %04h took effect in cycle %0d while the holding register was full",
                       apb_bus.paddr, c - 1), 1);
      end
      if (predictor.pu_overruns() != pu_overruns) begin
        fail($sformatf("pileup write %04h took effect in cycle %0d while the holding register was full",
                       apb_bus.paddr, c - 1), 1);
      end
    end
    if (rst_n && track_transfers && apb_bus.psel && apb_bus.penable && apb_bus.pready) transfer_done.push_back(c);
    if (rst_n && apb_bus.psel && apb_bus.penable && apb_bus.pready && !apb_bus.pwrite &&
        apb_bus.paddr >= 16'(A_CALIB_FACTOR) && apb_bus.paddr < 16'(A_LANE_ERR))
      check_calib_read(c, int'(apb_bus.paddr), apb_bus.prdata, apb_bus.pslverr === 1'b1);
    if (rst_n && apb_bus.psel && apb_bus.penable && apb_bus.pready && !apb_bus.pwrite &&
        apb_bus.paddr >= 16'(A_PU_EDGE) && apb_bus.paddr < 16'(A_MODEL_NODE))
      check_pileup_read(c, int'(apb_bus.paddr), apb_bus.prdata, apb_bus.pslverr === 1'b1);
    if (rst_n && apb_bus.psel && apb_bus.penable && apb_bus.pready && !apb_bus.pwrite &&
        is_scrub_address(int'(apb_bus.paddr)))
      check_scrub_read(c, int'(apb_bus.paddr), apb_bus.prdata, apb_bus.pslverr === 1'b1);

    // A tag error is the one STATUS bit the model never sets. The check starts two cycles
    // after the enable, to allow for the interrupt register.
    tag_irq_cycles = (rst_n && predictor.irq_enable == STATUS_BITS'(1)) ? tag_irq_cycles + 1 : 0;
    if (tag_irq_cycles > 2 && irq !== 1'b0 && !irq_reported) begin
      fail($sformatf("irq raised at cycle %0d with only the tag-error bit enabled", c), 1);
      irq_reported = 1;
    end

    predictor.step(rst_n, link_valid, link_sof, data, fc_valid, fc_code);
    compare_cycle(c, in_valid, in_sof, in_data, model_valid, model_sof, model_data);
    check_predictable(c);

    if (!rst_n) begin
      expected_frames.delete();
      for (int i = 0; i < REF_OUT_LANES; i++) seen_index[i] = -1;
      receiver_running = 0;
      receiver_switch = -1;
      previous_frame = null;
      source_tag.delete();
    end else begin
      // the source crossing is taken now, before a test can restart the sources
      while (predictor.issued.size() > 0) begin
        mzg_ref_out issued_frame;
        issued_frame = predictor.issued.pop_front();
        source_tag[issued_frame.abs_crossing] = sources.tag_of(sources.abs_of(issued_frame.p_time));
        expected_frames.push_back(issued_frame);
      end
      if (predictor.timing_event) begin
        // frames that start in the flush cycle or before keep the old counter
        receiver_old_start = receiver_start;
        receiver_old_orbit_len = receiver_orbit_len;
        receiver_switch = c + 2;
        receiver_running = 1;
        receiver_start = predictor.p0_time + longint'(predictor.align_in_force + SPEC_D_OFFSET);
        receiver_orbit_len = predictor.orbit_len_in_force;
      end
      if (predictor.flush_event) begin
        flush_cycle = c + 1;
        for (int i = expected_frames.size() - 1; i >= 0; i--) if (expected_frames[i].start > c + 1) expected_frames.delete(i);
      end
      if (corrupt_lane1 > 0 && in_valid[1] && in_sof[1]) begin
        corrupt_start = c;
        corrupt_lane1--;
      end
      if (c == corrupt_start + 3) in_data[1] ^= 32'h0000_0100;
      if (corrupt_lane2 > 0 && in_valid[REF_JET_LANE] && in_sof[REF_JET_LANE]) begin
        corrupt2_start = c;
        corrupt_lane2--;
      end
      if (c == corrupt2_start + 3) in_data[REF_JET_LANE] ^= 32'h0000_0100;
      observe(c, in_valid, in_sof, in_data);
      expire(c);
    end
    predictor_step_time = $time;
    -> predictor_stepped;
  end

  // Completed writes, and the phase each datapath register was written in
  function automatic void note_write(longint c, int addr, bit [31:0] data);
    int kind;
    last_write_cycle = c;
    last_write_phase = predictor.phase;
    write_log.push_back(c);
    kind = register_kind(addr);
    if (kind >= 0 && predictor.running) phase_hit[kind][predictor.phase] = 1;
    note_jet_write(addr);
    if (kind >= 0 && log_writes)
      $display("write %04h <= %08h completed in cycle %0d, crossing %0d phase %0d", addr, data, c,
               predictor.crossing, predictor.phase);
  endfunction

  // A calibration read returns the table as it stood two cycles before it completes
  function automatic void check_calib_read(longint c, int addr, bit [31:0] data, bit err);
    bit [31:0] expected;
    bit        expected_err;
    bit        bin_edge;
    int        index;
    expected_err = !predictor.calib_decode(32'(addr), bin_edge, index);
    expected = expected_err ? 32'h0 : predictor.calib_read(bin_edge, index, c);
    calib_reads++;
    if (err != expected_err) begin
      fail($sformatf("calibration read %04h in cycle %0d: PSLVERR %0b, expected %0b", addr, c, err, expected_err), 1);
    end else if (!err && data !== expected) begin
      fail($sformatf("calibration read %04h in cycle %0d returned %08h, model %08h", addr, c, data, expected), 1);
    end else begin
      pass("calibration read");
    end
  endfunction

  // A pileup window read returns the edges, offsets and PU_LAST as they stood two cycles
  // before it completes
  function automatic void check_pileup_read(longint c, int addr, bit [31:0] data, bit err);
    bit [31:0] expected;
    bit        expected_err;
    bit        is_edge;
    bit        last;
    int        index;
    expected_err = addr[1:0] != 2'b00 || !predictor.pileup_decode(32'(addr), is_edge, index, last);
    expected = expected_err ? 32'h0 : predictor.pileup_read(is_edge, index, last, c);
    pileup_reads++;
    if (err != expected_err) begin
      fail($sformatf("pileup read %04h in cycle %0d: PSLVERR %0b, expected %0b", addr, c, err, expected_err), 1);
    end else if (!err && data !== expected) begin
      fail($sformatf("pileup read %04h in cycle %0d returned %08h, model %08h", addr, c, data, expected), 1);
    end else begin
      pass("pileup read");
    end
  endfunction

  // SCRUB REGISTER CHECKS
  // MODEL_SCRUB to MODEL_INJECT of either store, misaligned addresses included
  function automatic bit is_scrub_address(int addr);
    return (addr & 32'hEFF0) == 32'h6020;
  endfunction

  // A scrub register read returns the register as it stood two cycles before it completes,
  // and a MODEL_SCRUB_LAST read clears bits 31:30 in that cycle
  function automatic void check_scrub_read(longint c, int addr, bit [31:0] data, bit err);
    int        e;
    int        index;
    bit [31:0] expected;
    bit        expected_err;
    e = addr[12];
    index = (addr >> 2) & 3;
    expected_err = addr[1:0] != 2'b00;
    expected = expected_err ? 32'h0 : predictor.scrub_read_value(e, index, c);
    scrub_reads++;
    if (!err && !expected_err && index == 2) predictor.scrub_last_read(e, c);
    if (err != expected_err) begin
      fail($sformatf("scrub register read %04h in cycle %0d: PSLVERR %0b, expected %0b", addr, c, err, expected_err), 1);
    end else if (!err && data !== expected) begin
      fail($sformatf("scrub register read %04h in cycle %0d returned %08h, model %08h", addr, c, data, expected), 1);
    end else begin
      pass("scrub register read");
    end
  endfunction

  // MODEL_SCRUB_LAST is read-only, and MODEL_INJECT refuses what the model's rules refuse
  function automatic void check_scrub_write(longint c, int addr, bit [31:0] data, bit [3:0] strb, bit err);
    int index;
    bit expected_err;
    index = (addr >> 2) & 3;
    expected_err = addr[1:0] != 2'b00 || strb != 4'hF || index == 2 || (index == 3 && inject_refused(data));
    scrub_writes++;
    if (err != expected_err) begin
      fail($sformatf("scrub register write %04h <= %08h in cycle %0d: PSLVERR %0b, expected %0b", addr, data, c,
                     err, expected_err), 1);
    end else begin
      pass("scrub register write");
    end
  endfunction

  // An injection that changed a voted word read by seeded crossings already in the engines
  function automatic void check_predictable(longint c);
    while (unpredictable_seen < predictor.unpredictable) begin
      fail($sformatf("cycle %0d: a voted model word changed while crossing %0d had seeds in the engines", c,
                     predictor.unpredictable_tags[unpredictable_seen]), 1);
      unpredictable_seen++;
    end
    if (predictor.unpredictable == 0) unpredictable_seen = 0;
  endfunction

  function automatic int register_kind(int addr);
    case (addr)
      A_LANE_MASK0: return 0;
      A_LANE_MASK1: return 1;
      A_SEED_THR:   return 2;
      A_NOISE_THR:  return 3;
      A_HT_THR:     return 4;
      A_WP_SEL:     return 5;
      default: begin
        if (addr >= A_CALIB_FACTOR && addr < A_BIN_EDGE) return 6;
        if (addr >= A_BIN_EDGE && addr < A_BIN_EDGE + 4 * 15) return 7;
        return -1;
      end
    endcase
  endfunction

  // Every output cycle against the model: valid and sof always, data inside frames
  function automatic void compare_cycle(longint c, bit v[REF_OUT_LANES], bit s[REF_OUT_LANES],
                                        bit [31:0] d[REF_OUT_LANES], bit model_v[REF_OUT_LANES],
                                        bit model_s[REF_OUT_LANES], bit [31:0] model_d[REF_OUT_LANES]);
    for (int i = 0; i < REF_OUT_LANES; i++) begin
      if (model_v[i] && model_s[i]) model_start[i] = c;
      n_cycles++;
      if (v[i] != model_v[i]) begin
        fail($sformatf("lane %0d cycle %0d: valid %0b, model %0b", i, c, v[i], model_v[i]));
      end else if (!v[i]) begin
        n_quiet++;
        if (s[i]) fail($sformatf("lane %0d cycle %0d: sof with valid low", i, c));
      end else if (s[i] != model_s[i]) begin
        fail($sformatf("lane %0d cycle %0d: sof %0b, model %0b", i, c, s[i], model_s[i]));
      end else if (d[i] != model_d[i] && word_failed[i] != model_start[i]) begin
        // one report per lane and frame; the frame check prints the diagnosis
        word_failed[i] = model_start[i];
        fail($sformatf("lane %0d cycle %0d: word %0d of the frame from cycle %0d is %08h, model %08h", i, c,
                       c - model_start[i], model_start[i], d[i], model_d[i]));
      end
    end
  endfunction

  function automatic void observe(longint c, bit v[REF_OUT_LANES], bit s[REF_OUT_LANES], bit [31:0] d[REF_OUT_LANES]);
    bit all_done;
    for (int i = 0; i < REF_OUT_LANES; i++) begin
      if (v[i]) begin
        if (s[i]) begin
          if (seen_index[i] > 0 && seen_index[i] < 9)
            fail($sformatf("lane %0d: sof inside a frame at cycle %0d", i, c));
          seen_index[i] = 0;
          seen_start[i] = c;
        end else if (seen_index[i] < 0 || seen_index[i] >= 9) begin
          fail($sformatf("lane %0d: valid word outside a frame at cycle %0d", i, c));
          seen_index[i] = -1;
          continue;
        end
        seen_words[i][seen_index[i]] = d[i];
        seen_index[i]++;
      end else begin
        if (seen_index[i] > 0 && seen_index[i] < 9) begin
          fail($sformatf("lane %0d: frame from cycle %0d cut after %0d words", i, seen_start[i], seen_index[i]));
          seen_index[i] = -1;
        end
      end
    end
    all_done = 1;
    for (int i = 0; i < REF_OUT_LANES; i++) all_done &= seen_index[i] == 9;
    if (all_done) begin
      for (int i = 1; i < REF_OUT_LANES; i++)
        if (seen_start[i] != seen_start[0])
          fail($sformatf("output lanes out of step: lane 0 at %0d, lane %0d at %0d", seen_start[0], i, seen_start[i]));
      check_pair(seen_start[0]);
      for (int i = 0; i < REF_OUT_LANES; i++) seen_index[i] = -1;
      return;
    end
    // a finished frame waits at most one cycle for the other lanes
    for (int i = 0; i < REF_OUT_LANES; i++) begin
      bit alone;
      if (seen_index[i] != 9) continue;
      alone = 0;
      for (int j = 0; j < REF_OUT_LANES; j++) begin
        if (j != i && seen_index[j] != 8 && seen_index[j] != 9) begin
          fail($sformatf("lane %0d frame at cycle %0d without lane %0d", i, seen_start[i], j));
          alone = 1;
        end
      end
      if (alone) seen_index[i] = -1;
    end
  endfunction

  // Expected frames that never came
  function automatic void expire(longint c);
    while (expected_frames.size() > 0 && expected_frames[0].start + 10 < c) begin
      fail($sformatf("missing output frame of crossing %0d due at cycle %0d", expected_frames[0].tag, expected_frames[0].start));
      source_tag.delete(expected_frames[0].abs_crossing);
      void'(expected_frames.pop_front());
    end
  endfunction

  // Global-trigger checks on a complete frame pair
  function automatic void check_pair(longint t0);
    int         tag;
    longint     rel;
    longint     anchor_start;
    int         orbit_len;
    bit [15:0]  crc;
    mzg_ref_out e;
    bit         format_ok;
    bit [31:0]  flags_word;
    n_frames++;
    if (t0 == flush_cycle) n_flush_frames++;
    format_ok = 1;
    anchor_start = (t0 < receiver_switch) ? receiver_old_start : receiver_start;
    orbit_len = (t0 < receiver_switch) ? receiver_old_orbit_len : receiver_orbit_len;
    if (!receiver_running || anchor_start < 0 || t0 < anchor_start) begin
      fail($sformatf("output frame at cycle %0d before the anchor of the timing", t0));
      return;
    end
    rel = t0 - anchor_start;
    if (rel % 9 != 0) begin
      fail($sformatf("output frame at cycle %0d: word 0 at phase %0d of the anchor counter", t0, rel % 9));
      format_ok = 0;
    end
    tag = int'((rel / 9) % orbit_len);
    for (int i = 0; i < REF_OUT_LANES; i++) begin
      crc = frame_crc(tag, seen_words[i]);
      if (i == 1 && t0 == corrupt_start) begin
        check(crc != seen_words[i][8][31:16], $sformatf("corrupted lane 1 frame at cycle %0d fails its CRC", t0));
        if (crc != seen_words[i][8][31:16]) lane1_crc_errors++;
      end else if (i == REF_JET_LANE && t0 == corrupt2_start) begin
        check(crc != seen_words[i][8][31:16], $sformatf("corrupted lane 2 frame at cycle %0d fails its CRC", t0));
        if (crc != seen_words[i][8][31:16]) lane2_crc_errors++;
      end else if (crc != seen_words[i][8][31:16]) begin
        fail($sformatf("lane %0d frame at cycle %0d: CRC %04h, expected %04h for crossing %0d",
                       i, t0, seen_words[i][8][31:16], crc, tag));
        format_ok = 0;
      end
      if (seen_words[i][8][15:10] != 6'(i) || seen_words[i][8][8] != 1'b0 || seen_words[i][8][7:4] != 4'h0) begin
        fail($sformatf("lane %0d frame at cycle %0d: word 8 %08h has a bad lane ID or reserved bits",
                       i, t0, seen_words[i][8]));
        format_ok = 0;
      end
      if (seen_words[i][8][9] != (tag == 0)) begin
        fail($sformatf("lane %0d frame at cycle %0d: orbit marker %0b for crossing %0d", i, t0,
                       seen_words[i][8][9], tag));
        format_ok = 0;
      end
    end
    flags_word = seen_words[1][6];
    if (seen_words[0][8][3:0] != {flags_word[9], flags_word[8], flags_word[1], flags_word[0]} ||
        seen_words[1][8][3:0] != {flags_word[9], flags_word[8], flags_word[1], flags_word[0]}) begin
      fail($sformatf("frame at cycle %0d: status byte disagrees with lane 1 word 6 %08h", t0, flags_word));
      format_ok = 0;
    end
    if (flags_word[9]) fail($sformatf("frame at cycle %0d, crossing %0d: tag error flagged", t0, tag));
    // lane 2 carries the same status byte, its tag-error bit also set by a jet tag error
    if (seen_words[REF_JET_LANE][8][2:0] != {flags_word[8], flags_word[1], flags_word[0]} ||
        (flags_word[9] && !seen_words[REF_JET_LANE][8][3])) begin
      fail($sformatf("frame at cycle %0d: lane 2 status byte %02h disagrees with lane 1 word 6 %08h", t0,
                     seen_words[REF_JET_LANE][8][7:0], flags_word));
      format_ok = 0;
    end
    if (seen_words[REF_JET_LANE][8][3] && !flags_word[9])
      fail($sformatf("frame at cycle %0d, crossing %0d: lane 2 tag-error bit set, a jet tag error", t0, tag));

    // expected frame
    while (expected_frames.size() > 0 && expected_frames[0].start < t0) begin
      fail($sformatf("missing output frame of crossing %0d due at cycle %0d", expected_frames[0].tag, expected_frames[0].start));
      void'(expected_frames.pop_front());
    end
    if (expected_frames.size() == 0 || expected_frames[0].start != t0) begin
      fail($sformatf("unexpected output frame at cycle %0d (crossing %0d by the anchor counter)", t0, tag));
      return;
    end
    e = expected_frames.pop_front();
    if (e.tag != tag) fail($sformatf("frame at cycle %0d: model crossing %0d, anchor counter %0d", t0, e.tag, tag));
    if (e.detail.jet_count > REF_JETS_SENT) jet_overflow_frames++;
    if (t0 - e.p_time != longint'(e.anchor))
      fail($sformatf("frame of crossing %0d: word 0 %0d cycles after phase 0, expected %0d", e.tag,
                     t0 - e.p_time, e.anchor));
    if (aligned_check && source_tag[e.abs_crossing] != e.tag)
      fail($sformatf("frame of crossing %0d came from source crossing %0d", e.tag, source_tag[e.abs_crossing]));
    source_tag.delete(e.abs_crossing);
    if (format_ok) pass("frame format");
    if (e.detail.candidates() == REF_CANDS) full_crossings++;
    n_compared++;
    compare_frame(t0, e);
    previous_frame = e;
  endfunction

  // Output of crossing e computed with other registers
  function automatic mzg_ref_crossing recompute(mzg_ref_out e, mzg_ref_regs regs);
    mzg_ref_crossing x;
    x = new();
    x.copy_input_from(e.detail);
    x.compute(regs, predictor.stores[0].banks[e.detail.bank_index[0]],
              predictor.stores[1].banks[e.detail.bank_index[1]]);
    return x;
  endfunction

  // Output of crossing e with the other bank of ensemble ens
  function automatic mzg_ref_crossing other_bank(mzg_ref_out e, int ens);
    mzg_ref_crossing x;
    x = new();
    x.copy_input_from(e.detail);
    x.bank_index[ens] = 1 - e.detail.bank_index[ens];
    x.bank_valid[ens] = predictor.stores[ens].bank_valid[x.bank_index[ens]];
    x.compute(e.regs, predictor.stores[0].banks[x.bank_index[0]], predictor.stores[1].banks[x.bank_index[1]]);
    return x;
  endfunction

  function automatic bit objects_differ(mzg_ref_crossing x, mzg_ref_out e);
    for (int i = 0; i < 2; i++)
      for (int j = 0; j < 6; j++) if (x.out[i][j] != e.words[i][j]) return 1;
    return 0;
  endfunction

  // Lane 0 decoded alone, for a frame whose lane 1 failed its CRC: the split comes from lane 0
  // word 7, and each object is the entry of the list its slot belongs to.
  function automatic void check_lane0_alone(mzg_ref_out e);
    int split;
    bit ok;
    split = int'(seen_words[0][7][27:24]);
    check(split == int'(e.regs.split), $sformatf("crossing %0d: split %0d read from lane 0, %0d in force", e.tag,
                                                   split, e.regs.split));
    ok = split <= REF_OBJECTS;
    for (int o = 0; o < 6 && ok; o++) begin
      bit [31:0] expected;
      expected = (o < REF_OBJECTS - split) ? e.detail.list_word[0][o] : e.detail.list_word[1][o - (REF_OBJECTS - split)];
      if (seen_words[0][o] != expected) begin
        ok = 0;
        fail($sformatf("crossing %0d: lane 0 object %0d decoded alone is %08h, list entry %08h", e.tag, o,
                       seen_words[0][o], expected), 1);
      end
    end
    for (int j = 6; j < 9; j++) if (seen_words[0][j] != e.words[0][j]) ok = 0;
    check(ok, $sformatf("crossing %0d: lane 0 alone decodes to the model's lists and sums", e.tag));
  endfunction

  function automatic bit same_words(mzg_ref_crossing x, int last_word);
    for (int i = 0; i < REF_OUT_LANES; i++)
      for (int j = 0; j <= last_word; j++) if (seen_words[i][j] != x.out[i][j]) return 0;
    return 1;
  endfunction

  // Word by word against the model, with a diagnosis of mixed banks, leaked bad towers and
  // registers taken one crossing early or late
  function automatic void compare_frame(longint t0, mzg_ref_out e);
    bit same;
    mzg_ref_crossing other;
    mzg_ref_crossing leak;
    mzg_ref_crossing earlier;
    mzg_ref_crossing later;
    mzg_ref_crossing other1;
    bit other_same;
    bit other1_same;
    bit leak_same;
    bit any_bad;
    bit first_after_write;
    // the frame whose lane 1 was corrupted on the way in is judged from lane 0 alone
    if (t0 == corrupt_start) begin
      check_lane0_alone(e);
      check(lane_matches(REF_JET_LANE, e), $sformatf("crossing %0d: lane 2 whole beside a corrupted lane 1", e.tag));
      return;
    end
    if (t0 == corrupt2_start) begin
      check(lane_matches(0, e) && lane_matches(1, e),
            $sformatf("crossing %0d: lanes 0 and 1 decode alone to the model's frame beside a corrupted lane 2", e.tag));
      return;
    end
    same = 1;
    for (int i = 0; i < REF_OUT_LANES; i++)
      for (int j = 0; j < 9; j++) if (seen_words[i][j] != e.words[i][j]) same = 0;
    note_jet_cover(e);

    // with no split the ensemble-1 and split fields stay zero, as in release 1.0
    if (e.regs.split == 0)
      check(seen_words[1][7] == 32'h0 && seen_words[0][7][27:24] == 4'h0,
            $sformatf("crossing %0d with split 0: lane 1 word 7 %08h and lane 0 word 7 %08h carry no split fields",
                      e.tag, seen_words[1][7], seen_words[0][7]));
    note_ensemble_cover(e);

    // crossings that are the first to use a register write
    first_after_write = previous_frame != null && previous_frame.regs != e.regs;
    if (first_after_write) begin
      bit differs;
      earlier = recompute(e, previous_frame.regs);
      differs = 0;
      for (int i = 0; i < REF_OUT_LANES; i++)
        for (int j = 0; j < 9; j++) if (earlier.out[i][j] != e.words[i][j]) differs = 1;
      if (differs) write_sensitive++;
    end

    // bank sensitivity and leak sensitivity of this crossing
    other = other_bank(e, 0);
    other_same = same_words(other, 5);
    // with no valid ensemble-1 bank the other bank gives the same frame
    other1_same = 0;
    if (predictor.stores[1].bank_valid[0] || predictor.stores[1].bank_valid[1]) begin
      other1 = other_bank(e, 1);
      if (objects_differ(other1, e) || other1.out[1][7] != e.words[1][7]) begin
        bank1_sensitive++;
        other1_same = same_words(other1, 5);
      end
    end
    begin
      bit differs;
      differs = 0;
      for (int i = 0; i < 2; i++)
        for (int j = 0; j < 6; j++) if (other.out[i][j] != e.words[i][j]) differs = 1;
      if (differs) bank_sensitive++;
      else other_same = 0;
    end

    any_bad = 0;
    leak = new();
    leak.copy_input_from(e.detail);
    for (int l = 0; l < REF_LANES; l++) begin
      if (leak.lane_bad[l]) begin
        leak.lane_good[l] = 1;
        any_bad = 1;
      end
    end
    leak_same = 0;
    if (any_bad) begin
      leak.compute(e.regs, predictor.stores[0].banks[e.detail.bank_index[0]],
                   predictor.stores[1].banks[e.detail.bank_index[1]]);
      if (leak.out[0][6][15:0] != e.words[0][6][15:0]) leak_visible++;
      leak_same = same_words(leak, 7);
    end

    if (same) begin
      pass("frame content");
      return;
    end
    mismatch_frames++;
    fail($sformatf("frame of crossing %0d at cycle %0d differs from the model", e.tag, t0));
    if (other_same) fail($sformatf("crossing %0d objects match the other bank %0d", e.tag, other.bank_index[0]));
    if (other1_same)
      fail($sformatf("crossing %0d objects match the other ensemble-1 bank %0d", e.tag, other1.bank_index[1]));
    if (any_bad && leak_same) fail($sformatf("crossing %0d matches a model that lets bad-frame towers through", e.tag));
    if (first_after_write && same_words(earlier, 7))
      fail($sformatf("crossing %0d matches the registers before the last write, so it took the write one crossing late", e.tag));
    if (expected_frames.size() > 0 && expected_frames[0].regs != e.regs) begin
      later = recompute(e, expected_frames[0].regs);
      if (same_words(later, 7))
        fail($sformatf("crossing %0d matches the registers of the next crossing, so it took a write one crossing early", e.tag));
    end
    if (!lane_matches(REF_JET_LANE, e)) explain_jets(e);
    explain_pileup(e);
    if (mismatch_frames <= PRINT_LIMIT) describe_mismatch(e);
  endfunction

  // Output of crossing e with the bin and offsets forced, the estimate kept
  function automatic mzg_ref_crossing with_bin(mzg_ref_out e, int bin, bit no_offsets);
    mzg_ref_regs     regs;
    mzg_ref_crossing x;
    regs = new();
    regs.copy_from(e.regs);
    for (int i = 0; i < REF_PU_EDGES; i++) regs.pu_edge[i] = (i < bin) ? 10'd0 : 10'h3FF;
    for (int r = 0; r < REF_ETA; r++) begin
      regs.pu_offset[r][bin] = no_offsets ? 8'd0 : e.regs.pu_offset[r][bin];
    end
    x = recompute(e, regs);
    return x;
  endfunction

  // Estimate and bin in lane 1 word 6 against those of the neighbouring crossings, and the
  // towers against a grid corrected with another bin or left uncorrected
  function automatic void explain_pileup(mzg_ref_out e);
    int seen_count;
    int seen_bin;
    bit offsets_used;
    seen_count = int'(seen_words[1][6][31:22]);
    seen_bin = int'(seen_words[1][6][12:10]);
    if (seen_count != e.detail.pu_count || seen_bin != e.detail.pu_bin) begin
      fail($sformatf("crossing %0d: lane 1 word 6 carries estimate %0d bin %0d, model %0d bin %0d", e.tag,
                     seen_count, seen_bin, e.detail.pu_count, e.detail.pu_bin));
      if (previous_frame != null && seen_count == previous_frame.detail.pu_count && seen_bin == previous_frame.detail.pu_bin &&
          (seen_count != e.detail.pu_count))
        fail($sformatf("crossing %0d: lane 1 word 6 carries the estimate of the crossing before", e.tag));
      if (expected_frames.size() > 0 && seen_count == expected_frames[0].detail.pu_count &&
          seen_bin == expected_frames[0].detail.pu_bin && seen_count != e.detail.pu_count)
        fail($sformatf("crossing %0d: lane 1 word 6 carries the estimate of the crossing after", e.tag));
    end
    offsets_used = 0;
    for (int r = 0; r < REF_ETA; r++)
      for (int b = 0; b < REF_PU_BINS; b++) if (e.regs.pu_offset[r][b] != 0) offsets_used = 1;
    if (!offsets_used || !objects_differ_seen(e)) return;
    for (int b = 0; b < REF_PU_BINS; b++) begin
      if (b != e.detail.pu_bin && same_words(with_bin(e, b, 0), 5))
        fail($sformatf("crossing %0d: objects and jets match the offsets of bin %0d, model bin %0d", e.tag, b,
                       e.detail.pu_bin));
    end
    if (same_words(with_bin(e, e.detail.pu_bin, 1), 5))
      fail($sformatf("crossing %0d: objects and jets match the grid without the pileup correction", e.tag));
  endfunction

  function automatic bit objects_differ_seen(mzg_ref_out e);
    for (int i = 0; i < REF_OUT_LANES; i++)
      for (int j = 0; j < 6; j++) if (seen_words[i][j] != e.words[i][j]) return 1;
    return 0;
  endfunction

  function automatic bit lane_matches(int lane, mzg_ref_out e);
    for (int j = 0; j < 9; j++) if (seen_words[lane][j] != e.words[lane][j]) return 0;
    return 1;
  endfunction

  // Jet words 0 to 7 of a neighbouring crossing in lane 2 point at a jet delay line one
  // crossing off.
  function automatic void explain_jets(mzg_ref_out e);
    bit prior;
    bit next;
    prior = previous_frame != null;
    next = expected_frames.size() > 0;
    for (int j = 0; j < 8; j++) begin
      if (prior && seen_words[REF_JET_LANE][j] != previous_frame.words[REF_JET_LANE][j]) prior = 0;
      if (next && seen_words[REF_JET_LANE][j] != expected_frames[0].words[REF_JET_LANE][j]) next = 0;
    end
    if (prior && !same_jets(previous_frame, e))
      fail($sformatf("crossing %0d: lane 2 carries the jets of the crossing before", e.tag));
    if (next && !same_jets(expected_frames[0], e))
      fail($sformatf("crossing %0d: lane 2 carries the jets of the crossing after", e.tag));
  endfunction

  function automatic bit same_jets(mzg_ref_out a, mzg_ref_out b);
    for (int j = 0; j < 8; j++) if (a.words[REF_JET_LANE][j] != b.words[REF_JET_LANE][j]) return 0;
    return 1;
  endfunction

  function automatic void describe_mismatch(mzg_ref_out e);
    string names[REF_OUT_LANES][9];
    for (int j = 0; j < 6; j++) begin
      names[0][j] = $sformatf("object %0d", j);
      names[1][j] = $sformatf("object %0d", j + 6);
    end
    for (int j = 0; j < REF_JETS_SENT; j++) names[REF_JET_LANE][j] = $sformatf("jet %0d", j);
    names[REF_JET_LANE][7] = "jet flags | count | HT";
    names[REF_JET_LANE][8] = "CRC | ID | status";
    names[0][6] = "total ET | HT";
    names[0][7] = "MET | MET phi";
    names[1][6] = "estimate | pass count | bin | flags";
    names[1][7] = "list 1 | split";
    names[0][8] = "CRC | ID | status";
    names[1][8] = "CRC | ID | status";
    $display("  crossing %0d: banks %0d %0d valid %0b %0b, unlocked %0b, bad frame %0b, candidates %0d, pass %0d %0d, split %0d",
             e.tag, e.detail.bank_index[0], e.detail.bank_index[1], e.detail.bank_valid[0], e.detail.bank_valid[1],
             e.detail.unlocked, e.detail.bad_frame, e.detail.candidates(), e.detail.list_count[0],
             e.detail.list_count[1], e.detail.split);
    $display("  crossing %0d: jet seeds %0d, counted %0d, jet HT %0d, JET_SEED_THR %0d, JET_PU_EN %0b, JET_HT_THR %0d",
             e.tag, e.detail.jet_seeds, e.detail.jet_count, e.detail.jet_ht, e.regs.jet_seed_thr, e.regs.jet_pu_en,
             e.regs.jet_ht_thr);
    $display("  crossing %0d: pileup estimate %0d, bin %0d, PU_TOWER_THR %0d, PU_RING_MASK %06h", e.tag,
             e.detail.pu_count, e.detail.pu_bin, e.regs.pu_tower_thr, e.regs.pu_ring_mask);
    for (int i = 0; i < REF_OUT_LANES; i++)
      for (int j = 0; j < 9; j++)
        if (seen_words[i][j] != e.words[i][j])
          $display("  lane %0d word %0d (%s): expected %08h, seen %08h", i, j, names[i][j], e.words[i][j],
                   seen_words[i][j]);
    explain_total(e);
  endfunction

  // Names input lanes whose towers alone account for a total-ET difference
  function automatic void explain_total(mzg_ref_out e);
    int diff;
    int noise;
    string good;
    diff = int'(e.words[0][6][15:0]) - int'(seen_words[0][6][15:0]);
    noise = int'(e.regs.noise_thr);
    good = "";
    for (int l = 0; l < REF_LANES; l++) if (e.detail.lane_good[l]) good = {good, $sformatf(" %0d", l)};
    if (diff == 0) return;
    for (int l = 0; l < REF_LANES; l++) begin
      int sum;
      sum = 0;  /*verilator unroll_disable*/
      for (int half = 0; half < 2; half++)
        for (int j = 0; j < 8; j++) begin
          int et;
          et = e.detail.et[2 * (l % 12) + half][8 * (l / 12) + j];
          if (et >= noise) sum += et;
        end
      if (sum == diff && sum != 0) $display("  total ET short by exactly the towers of lane %0d", l);
    end
    $display("  lanes good in the model:%s", good);
  endfunction

  // APB HOST
  task automatic apb_write(input int unsigned addr, input bit [31:0] data, input bit expect_err = 0,
                           input bit [3:0] strb = 4'hF);
    /*verilator no_inline_task*/
    host.write(addr, data, expect_err, strb);
  endtask

  task automatic apb_read(input int unsigned addr, output bit [31:0] data, input bit expect_err = 0);
    /*verilator no_inline_task*/
    host.read(addr, data, expect_err);
  endtask

  task automatic apb_expect(input int unsigned addr, input bit [31:0] expected, input bit [31:0] mask,
                            input string what);
    /*verilator no_inline_task*/
    host.expect_value(addr, expected, mask, what);
  endtask

  // ENVIRONMENT TASKS
  task automatic wait_cycles(int n);
    /*verilator no_inline_task*/
    repeat (n) @(posedge clk);
  endtask

  // A test woken by a rising edge may run before the predictor steps for that edge, and the
  // simulators order the two differently. A test that reads the model there waits for the step.
  task automatic wait_for_step();  /*verilator no_inline_task*/
    if (clk === 1'b1 && predictor_step_time != $time) @(predictor_stepped);
  endtask

  task automatic reset_device(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic configure(int orbit_len, int align_depth);
    /*verilator no_inline_task*/
    apb_write(A_ORBIT_LEN, 32'(orbit_len));
    apb_write(A_ALIGN_DEPTH, 32'(align_depth));
  endtask

  // Writes a bank into the shadow of ensemble ens, checks and seals it.
  task automatic load_model(mzg_ref_bank bank, bit expect_pass = 1, int ens = 0);
    /*verilator no_inline_task*/
    bit [31:0] status;
    bit [31:0] crc;
    int unsigned base;
    int unsigned regs_base;
    int polls;
    base = (ens == 0) ? A_MODEL_NODE : A_MODEL1_NODE;
    regs_base = (ens == 0) ? A_MODEL_STATUS : A_MODEL1_STATUS;
    for (int i = 0; i < REF_NODES; i++) apb_write(base + 4 * i, 32'(bank.node[i]));
    for (int k = 0; k < REF_WPS; k++) apb_write(base + 32'hF80 + 4 * k, 32'(bank.wp[k]));
    for (int i = 0; i < REF_LEAVES; i++) apb_write(base + 32'h1000 + 4 * i, 32'(bank.leaf[i]));
    crc = bank.crc32();
    apb_write(regs_base + 4, expect_pass ? crc : ~crc);
    apb_write(regs_base + 8, 32'h1);
    polls = 0;
    do begin
      apb_read(regs_base, status);
      polls++;
    end while (status[3] && polls < 2000);
    check(!status[3], "model check finished");
    check(status[4] == expect_pass && status[5] == !expect_pass && status[2] == expect_pass,
          $sformatf("ensemble %0d model check result: status %08h, expected pass %0b", ens, status, expect_pass));
    apb_expect(regs_base + 12, crc, 32'hFFFF_FFFF, "computed model CRC");
  endtask

  // Spot readback of the shadow bank
  task automatic readback_model(mzg_ref_bank bank, int count, int ens = 0);
    /*verilator no_inline_task*/
    int unsigned base;
    base = (ens == 0) ? A_MODEL_NODE : A_MODEL1_NODE;
    for (int n = 0; n < count; n++) begin
      int i;
      i = int'(test_rng.below(REF_NODES));
      apb_expect(base + 4 * i, 32'(bank.node[i]), 32'hFFFF_FFFF, "shadow node readback");
      i = int'(test_rng.below(REF_LEAVES));
      apb_expect(base + 32'h1000 + 4 * i, 32'(bank.leaf[i]), 32'hFFFF_FFFF, "shadow leaf readback");
    end
  endtask

  // Lane skews: random up to the depth, with the extremes present
  function automatic void random_skews(int max_skew);
    /*verilator no_inline_task*/
    for (int l = 0; l < REF_LANES; l++) sources.skew[l] = int'(test_rng.below(max_skew + 1));
    sources.skew[0] = max_skew;
    sources.skew[REF_LANES-1] = 0;
    sources.skew[17] = max_skew;
  endfunction

  // Sources start with phase 0 of crossing 0 at p0; the first marker comes in the cycle before.
  task automatic start_traffic(longint lead);
    /*verilator no_inline_task*/
    sources.p0 = predictor.cycle + lead;
    markers_from = sources.p0 - 1;
    auto_markers = 1;
    sources_on = 1;
  endtask

  // Cycle of phase 0 of source crossing k after the current cycle
  function automatic longint next_crossing_cycle(int tag, int min_ahead);
    /*verilator no_inline_task*/
    longint c;
    c = predictor.cycle + min_ahead;
    while (sources.tag_of(sources.abs_of(c)) != tag || sources.phase_of(c) != 0) c++;
    return c;
  endfunction

  function automatic bit [47:0] lock_mask();
    /*verilator no_inline_task*/
    bit [47:0] value;
    for (int l = 0; l < REF_LANES; l++) value[l] = predictor.lanes[l].locked;
    return value;
  endfunction

  task automatic expect_lanes_locked(bit [47:0] expected, string what);
    /*verilator no_inline_task*/
    apb_expect(A_LANE_LOCK0, expected[31:0], 32'hFFFF_FFFF, what);
    apb_expect(A_LANE_LOCK1, {16'h0, expected[47:32]}, 32'h0000_FFFF, what);
  endtask

  // LANE_SKEW of every lane against the model's register read, locked or not
  int skew_reads_kept;           // lane reads unlocked after a lock at a nonzero skew
  int skew_reads_never_locked;   // lane reads not locked since reset, sent at a nonzero skew

  task automatic expect_lane_skews(string what);
    /*verilator no_inline_task*/
    for (int w = 0; w < 6; w++) begin
      bit [31:0] expected;
      for (int i = 0; i < 8; i++) begin
        mzg_ref_lane lane;
        lane = predictor.lanes[8 * w + i];
        if (!lane.locked && lane.locked_since_reset && lane.skew != 0) skew_reads_kept++;
        if (!lane.locked_since_reset && sources.skew[8 * w + i] != 0) skew_reads_never_locked++;
      end
      void'(predictor.access(1'b0, A_LANE_SKEW0 + 4 * w, 32'h0, 4'hF, expected));
      apb_expect(A_LANE_SKEW0 + 4 * w, expected, 32'hFFFF_FFFF, what);
    end
  endtask

  // The model's skew of a lane against what the sources sent when it locked
  function automatic void expect_model_skew(int lane, int skew, string what);
    /*verilator no_inline_task*/
    check(predictor.lanes[lane].skew == skew,
          $sformatf("%s: model holds skew %0d on lane %0d (locked %0b), expected %0d", what,
                    predictor.lanes[lane].skew, lane, predictor.lanes[lane].locked, skew));
  endfunction

  task automatic expect_counters_match_model(int lane);
    /*verilator no_inline_task*/
    for (int c = 0; c < 5; c++)
      apb_expect(A_LANE_ERR + 4 * (8 * lane + c), 32'(predictor.class_count[lane][c]), 32'h0000_FFFF,
                 $sformatf("lane %0d class %0d counter against the model", lane, c));
  endtask

  // TESTS
  // Each test runs in an initial block of its own, which waits for the start below and runs
  // only when +TEST names it. Verilator makes every such block a coroutine of its own, so the
  // tests are compiled in parallel instead of as one function.
  bit top_test_known[string];
  bit top_test_started;
  bit top_test_finished;

`define MZG_TOP_TEST(NAME, CALL) \
  initial begin \
    top_test_known[NAME] = 1'b1; \
    wait (top_test_started); \
    if (test_name == NAME) begin \
      CALL; \
      top_test_finished = 1'b1; \
    end \
  end

  `include "tests/top_tests.svh"
  `include "tests/monitor_tests.svh"
  `include "tests/sof_mid_unlocked.svh"
  `include "tests/calib_first_marker.svh"
  `include "tests/ensemble_tests.svh"
  `include "tests/jet_tests.svh"
  `include "tests/pileup_tests.svh"
  `include "tests/pileup_study.svh"
  `include "tests/cancel_tests.svh"
  `include "tests/tmr_tests.svh"
  `include "tests/drain_tests.svh"
  `include "tests/window_tests.svh"
  `include "tests/hold_tests.svh"
  `include "tests/rx_lock_tests.svh"
  `include "tests/verdict_swap_tests.svh"
  `include "tests/rx_edge_tests.svh"
  `include "tests/verdict_hold_tests.svh"
  `include "tests/retime_verdict_tests.svh"
  `include "tests/skew_step_tests.svh"

  // WATCHDOG
  initial begin
    longint limit;
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) limit = 400000;
    max_cycles = limit;
    repeat (limit) @(posedge clk);
    $error("watchdog: test %s did not finish within %0d cycles", test_name, limit);
    $display("%0d passed, %0d failed", pass_count_total + host.pass_count_total, fail_count_total + host.fail_count_total + 1);
    $fatal(1, "watchdog");
  end

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "clean_a8";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    log_writes = $test$plusargs("WRITE_LOG");
    predictor = new(1'b1);
    attach_monitor();
    sources = new(seed);
    test_rng = new(seed * 7 + 3);
    pass_count_total = 0;
    fail_count_total = 0;
    n_frames = 0;
    n_flush_frames = 0;
    n_compared = 0;
    n_printed = 0;
    sources_on = 0;
    auto_markers = 0;
    markers_from = 0;
    receiver_running = 0;
    receiver_start = -1;
    receiver_old_start = -1;
    receiver_orbit_len = 1;
    receiver_old_orbit_len = 1;
    receiver_switch = -1;
    flush_cycle = -1;
    previous_frame = null;
    n_cycles = 0;
    n_quiet = 0;
    write_sensitive = 0;
    irq_reported = 0;
    tag_irq_cycles = 0;
    last_write_cycle = -1;
    last_write_phase = 0;
    calib_reads = 0;
    pileup_reads = 0;
    scrub_reads = 0;
    scrub_writes = 0;
    unpredictable_seen = 0;
    track_transfers = 0;
    for (int i = 0; i < REF_OUT_LANES; i++) begin
      model_start[i] = -1;
      word_failed[i] = -1;
      seen_index[i] = -1;
    end
    for (int k = 0; k < 8; k++)
      for (int p = 0; p < 9; p++) phase_hit[k][p] = 0;
    aligned_check = 1;
    leak_visible = 0;
    bank_sensitive = 0;
    bank1_sensitive = 0;
    corrupt_lane1 = 0;
    corrupt_start = -100;
    lane1_crc_errors = 0;
    corrupt_lane2 = 0;
    corrupt2_start = -100;
    lane2_crc_errors = 0;
    jet_overflow_frames = 0;
    full_crossings = 0;
    full_seen = 0;
    mismatch_frames = 0;
    expect_frames = 1;
    host = new(apb_bus);
    host.idle();
    link_valid = '0;
    link_sof = '0;
    link_data = '0;
    fc_valid = 0;
    fc_code = '0;

    check(REF_L == SPEC_L, $sformatf("configured latency %0d against the specified %0d", REF_L, SPEC_L));
    check(REF_ENTRY == SPEC_ENTRY, $sformatf("configured engine entry T(N)+%0d against the specified T(N)+%0d",
                                             REF_ENTRY, SPEC_ENTRY));
    $display("test %s, seed %0d", test_name, seed);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    check(!$isunknown({out_valid, out_sof, apb_bus.pready, apb_bus.pslverr, irq}),
          $sformatf("control outputs known after reset: valid %b sof %b pready %b pslverr %b irq %b",
                    out_valid, out_sof, apb_bus.pready, apb_bus.pslverr, irq));

    // the rising edge that ended the test is scored before the counts are printed
    if (top_test_known.exists(test_name)) begin
      top_test_started = 1'b1;
      wait (top_test_finished);
      wait_for_step();
    end else begin
      fail($sformatf("unknown test %s", test_name));
    end

    $display("frames seen %0d, compared %0d, crossings with 36 candidates %0d", n_frames, n_compared,
             full_crossings);
    $display("lane cycles compared %0d, quiet %0d", n_cycles, n_quiet);
    $display("frames sent whole from a flush cycle %0d", n_flush_frames);
    $display("LANE_SKEW lane reads unlocked after a nonzero lock %0d, not locked since reset %0d",
             skew_reads_kept, skew_reads_never_locked);
    if (expect_frames && n_frames == 0) fail("no output frame was seen");
    pass_count_total += host.pass_count_total;
    fail_count_total += host.fail_count_total;
    $display("%0d passed, %0d failed", pass_count_total, fail_count_total);
    if (fail_count_total != 0) $error("test %s failed", test_name);
    $finish;
  end

endmodule
