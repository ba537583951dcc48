// Unit testbench of the APB register file with the lane error counters and stand-in windows.
module tb_regfile;
  import mzg_pkg::*;

  localparam mzg_cfg_t CFG = MZG_CFG_DEFAULT;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int MAX_TRANSFER_CYCLES = 64;
  localparam int L = latency(CFG);

  // Own register addresses
  localparam int ID = 'h000;
  localparam int VERSION = 'h004;
  localparam int LATENCY = 'h008;
  localparam int ORBIT_LEN = 'h010;
  localparam int ALIGN_DEPTH = 'h014;
  localparam int TIMING_STATUS = 'h018;
  localparam int CROSSING = 'h01C;
  localparam int ORBIT_COUNT = 'h020;
  localparam int LANE_MASK0 = 'h030;
  localparam int LANE_MASK1 = 'h034;
  localparam int LANE_LOCK0 = 'h038;
  localparam int LANE_LOCK1 = 'h03C;
  localparam int LANE_SKEW_ERR0 = 'h040;
  localparam int LANE_SKEW_ERR1 = 'h044;
  localparam int LANE_SKEW0 = 'h050;
  localparam int SEED_THR = 'h070;
  localparam int NOISE_THR = 'h074;
  localparam int HT_THR = 'h078;
  localparam int WP_SEL = 'h07C;
  localparam int STATUS = 'h080;
  localparam int IRQ_ENABLE = 'h084;
  localparam int TAG_ERR_COUNT = 'h088;
  localparam int MISPLACED_MARKER_COUNT = 'h08C;
  localparam int COUNTER_CLEAR = 'h090;
  localparam int RATE_COUNT0 = 'h0A0;
  localparam int WP_MASK1 = 'h0C0;
  localparam int OBJ_SPLIT = 'h0C4;
  localparam int JET_SEED_THR = 'h0C8;
  localparam int JET_PU_EN = 'h0CC;
  localparam int JET_HT_THR = 'h0D0;
  localparam int PU_TOWER_THR = 'h0D4;
  localparam int PU_RING_MASK = 'h0D8;
  localparam int CALIB_BASE = 'h1000;
  localparam int COUNTER_BASE = 'h2000;
  localparam int PILEUP_BASE = 'h3000;
  localparam int MODEL_BASE = 'h4000;
  localparam int MODEL1_BASE = 'hA000;
  localparam int MONITOR_BASE = 'h8000;
  localparam int NUM_EVENTS = 18;
  localparam bit [31:0] STATUS_ALL = 32'h0003_FFFF;
  localparam int NUM_RATES = NUM_ENSEMBLES * NUM_WP;

  logic clk;
  logic rst_n;

  // APB
  logic [15:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // Register outputs
  logic [TAG_W-1:0] orbit_len;
  logic [WORD_IDX_W-1:0] align_depth;
  logic [NUM_LANES-1:0] lane_mask;
  logic [CAL_ET_W-1:0] seed_thr;
  logic [CAL_ET_W-1:0] noise_thr;
  logic [CAL_ET_W-1:0] ht_thr;
  logic [1:0] wp_sel;
  logic [NUM_WP-1:0] wp_mask1;
  logic [SPLIT_W-1:0] obj_split;
  logic [CAL_ET_W-1:0] jet_seed_thr;
  logic jet_pu_en;
  logic [SUM_W-1:0] jet_ht_thr;
  logic [RAW_ET_W-1:0] pu_tower_thr;
  logic [ETA_ROWS-1:0] pu_ring_mask;
  logic lane_counter_clear;

  // Status and events
  mzg_timing_t timing;
  logic armed;
  logic [ORBIT_CNT_W-1:0] orbit_count;
  logic [NUM_LANES-1:0] lane_lock;
  logic [NUM_LANES-1:0][PHASE_W-1:0] lane_skew;
  logic [NUM_LANES-1:0] lane_skew_err;
  logic [NUM_EVENTS-1:0] events;
  mzg_score_t score[NUM_ENSEMBLES][NUM_QUADS];
  logic [NUM_LANES-1:0][NUM_CLASSES-1:0] class_pulse;

  // Windows
  mzg_rbus_req_t calib_req;
  mzg_rbus_rsp_t calib_rsp;
  mzg_rbus_req_t counters_req;
  mzg_rbus_rsp_t counters_rsp;
  mzg_rbus_req_t model_req;
  mzg_rbus_rsp_t model_rsp;
  mzg_rbus_rsp_t model_answers[MODEL_RESPONDERS];
  logic [31:0] model_noise;
  mzg_rbus_req_t monitor_req;
  mzg_rbus_rsp_t monitor_rsp;
  mzg_rbus_req_t pileup_req;
  mzg_rbus_rsp_t pileup_rsp;

  mzg_regfile #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr_i(paddr),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .irq_o(irq),
      .orbit_len_o(orbit_len),
      .align_depth_o(align_depth),
      .lane_mask_o(lane_mask),
      .seed_thr_o(seed_thr),
      .noise_thr_o(noise_thr),
      .ht_thr_o(ht_thr),
      .wp_sel_o(wp_sel),
      .wp_mask1_o(wp_mask1),
      .obj_split_o(obj_split),
      .jet_seed_thr_o(jet_seed_thr),
      .jet_pu_en_o(jet_pu_en),
      .jet_ht_thr_o(jet_ht_thr),
      .pu_tower_thr_o(pu_tower_thr),
      .pu_ring_mask_o(pu_ring_mask),
      .lane_counter_clear_o(lane_counter_clear),
      .timing_i(timing),
      .armed_i(armed),
      .orbit_count_i(orbit_count),
      .lane_lock_i(lane_lock),
      .lane_skew_i(lane_skew),
      .lane_skew_err_i(lane_skew_err),
      .tag_err_i(events[0]),
      .misplaced_marker_i(events[1]),
      .bad_frame_i(events[2]),
      .lock_lost_i(events[3]),
      .cluster_overflow_i(events[4]),
      .sorter_overflow_i({events[14], events[5]}),
      .skew_err_i(events[6]),
      .seal_fail_i({events[12], events[7]}),
      .swap_fired_i({events[13], events[8]}),
      .capture_done_i(events[9]),
      .playback_done_i(events[10]),
      .test_enable_ignored_i(events[11]),
      .jet_overflow_i(events[15]),
      .model_corrected_i(events[17:16]),
      .score_i(score),
      .calib_req_o(calib_req),
      .calib_rsp_i(calib_rsp),
      .counters_req_o(counters_req),
      .counters_rsp_i(counters_rsp),
      .model_req_o(model_req),
      .model_rsp_i(model_answers),
      .monitor_req_o(monitor_req),
      .monitor_rsp_i(monitor_rsp),
      .pileup_req_o(pileup_req),
      .pileup_rsp_i(pileup_rsp)
  );

  mzg_counters #(
      .CFG(CFG)
  ) counters (
      .clk(clk),
      .rst_n(rst_n),
      .class_pulse_i(class_pulse),
      .clear_i(lane_counter_clear),
      .rbus_req_i(counters_req),
      .rbus_rsp_o(counters_rsp)
  );

  int cycle;
  int passed;
  int failed;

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

  // PREADY must stay low while reset is asserted
  always @(posedge clk) begin
    if (!rst_n && pready) begin
      failed++;
      $error("pready high during reset at cycle %0d", cycle);
    end
  end

  // A window answer reaches the port exactly one cycle after its unit gives it
  bit window_answered;
  bit [31:0] window_rdata;
  bit window_err;
  int window_answers;

  always @(posedge clk) begin
    if (rst_n && window_answered) begin
      window_answers++;
      if (!(pready && prdata == window_rdata && pslverr == window_err)) begin
        failed++;
        $error("window answer not at the port one cycle later at cycle %0d", cycle);
      end
    end
    window_answered = 1'b0;
    if (rst_n) begin
      window_answered = 1'b1;
      if (calib_rsp.ready) {window_rdata, window_err} = {calib_rsp.rdata, calib_rsp.err};
      else if (counters_rsp.ready) {window_rdata, window_err} = {counters_rsp.rdata, counters_rsp.err};
      else if (model_rsp.ready) {window_rdata, window_err} = {model_rsp.rdata, model_rsp.err};
      else if (monitor_rsp.ready) {window_rdata, window_err} = {monitor_rsp.rdata, monitor_rsp.err};
      else if (pileup_rsp.ready) {window_rdata, window_err} = {pileup_rsp.rdata, pileup_rsp.err};
      else window_answered = 1'b0;
    end
  end

  // WINDOW RESPONDERS
  // The model window answers from one of its three responders (store 0, store 1, the swap unit),
  // picked by the address. The other two show random data without a ready, which the register
  // file must not take.
  always @(posedge clk) begin
    model_noise <= $urandom;
  end

  always_comb begin
    int unsigned responder;
    responder = 2;
    if ((model_req.addr >= 14'h1000 && model_req.addr < 14'h1804) ||
        (model_req.addr >= 14'h1C00 && model_req.addr < 14'h1C04)) begin
      responder = (model_req.addr >= 14'h1C00) ? 1 : 0;
    end else if (model_req.addr >= 14'h2800 && model_req.addr < 14'h3000) begin
      responder = 1;
    end
    for (int unsigned r = 0; r < MODEL_RESPONDERS; r++) begin
      model_answers[r] = '0;
      model_answers[r].err = 1'b1;
      model_answers[r].rdata = model_noise;
      if (r == responder) begin
        model_answers[r] = model_rsp;
      end
    end
  end

  // Behavioural stand-ins with random wait states. Calibration: factors at words 16r+b
  // (r < 24), bin edges at 0x200+i (i < 15). Model: words below 0x800 read and write,
  // 0x800 is read-only, everything else is refused.
  int calib_max_wait;
  int model_max_wait;
  int calib_requests;
  int model_requests;
  int calib_wait;
  int model_wait;
  bit calib_busy;
  bit model_busy;
  bit [31:0] calib_mem[int];
  bit [31:0] model_mem[int];

  function automatic bit calib_mapped(int addr);
    return (addr < 16 * ETA_ROWS && (addr % 16) < 16) || (addr >= 'h200 && addr < 'h200 + 15);
  endfunction

  function automatic bit [31:0] calib_reset_value(int addr);
    return (addr >= 'h200) ? 32'(64 * (addr - 'h200 + 1)) : 32'd512;
  endfunction

  function automatic bit [31:0] calib_mask(int addr);
    return (addr >= 'h200) ? 32'h3FF : 32'hFFF;
  endfunction

  function automatic bit [31:0] calib_model_value(int addr);
    return calib_mem.exists(addr) ? calib_mem[addr] : calib_reset_value(addr);
  endfunction

  // The model window sees the APB word address. Ensemble 0's words 0x1000 to 0x17FF and
  // ensemble 1's 0x2800 to 0x2FFF read and write, 0x1800 is read-only.
  int model_last_addr;

  function automatic bit model_mapped(int addr, bit write);
    return (addr >= 'h1000 && addr < 'h1800) || (addr == 'h1800 && !write) ||
        (addr >= 'h2800 && addr < 'h3000);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    int addr;
    if (!rst_n) begin
      calib_rsp <= '0;
      calib_busy = 1'b0;
      calib_mem.delete();
    end else begin
      calib_rsp <= '0;
      if (calib_busy) begin
        if (calib_wait == 0) begin
          addr = int'(calib_req.addr);
          calib_busy = 1'b0;
          calib_rsp.ready <= 1'b1;
          if (!calib_mapped(addr)) begin
            calib_rsp.err <= 1'b1;
          end else if (calib_req.write) begin
            calib_mem[addr] = calib_req.wdata & calib_mask(addr);
          end else begin
            calib_rsp.rdata <= calib_mem.exists(addr) ? calib_mem[addr] : calib_reset_value(addr);
          end
        end else begin
          calib_wait--;
        end
      end else if (calib_req.valid && !calib_rsp.ready) begin
        calib_busy = 1'b1;
        calib_wait = $urandom_range(calib_max_wait);
        calib_requests++;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    int addr;
    if (!rst_n) begin
      model_rsp <= '0;
      model_busy = 1'b0;
      model_mem.delete();
    end else begin
      model_rsp <= '0;
      if (model_busy) begin
        if (model_wait == 0) begin
          addr = int'(model_req.addr);
          model_last_addr = addr;
          model_busy = 1'b0;
          model_rsp.ready <= 1'b1;
          if (!model_mapped(addr, model_req.write)) begin
            model_rsp.err <= 1'b1;
          end else if (model_req.write) begin
            model_mem[addr] = model_req.wdata;
          end else begin
            model_rsp.rdata <= model_mem.exists(addr) ?
                model_mem[addr] : (addr == 'h1800 ? 32'h0000_0ABC : 32'h0);
          end
        end else begin
          model_wait--;
        end
      end else if (model_req.valid && !model_rsp.ready) begin
        model_busy = 1'b1;
        model_wait = $urandom_range(model_max_wait);
        model_requests++;
      end
    end
  end

  // Monitor: word addresses 0x0 to 0x3, 0x8 to 0x19 and the slot window 0x1000 to 0x18FF read
  // and write, 0x2 (MON_STOP) is write-only and reads as zero, everything else is refused.
  int monitor_max_wait;
  int monitor_requests;
  int monitor_wait;
  int monitor_last_addr;
  bit monitor_busy;
  bit [31:0] monitor_mem[int];

  function automatic bit monitor_mapped(int addr);
    return addr < 'h4 || (addr >= 'h8 && addr < 'h1A) ||
        (addr >= 'h1000 && addr < 'h1000 + 2 * 1152);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    int addr;
    if (!rst_n) begin
      monitor_rsp <= '0;
      monitor_busy = 1'b0;
      monitor_mem.delete();
    end else begin
      monitor_rsp <= '0;
      if (monitor_busy) begin
        if (monitor_wait == 0) begin
          addr = int'(monitor_req.addr);
          monitor_busy = 1'b0;
          monitor_last_addr = addr;
          monitor_rsp.ready <= 1'b1;
          if (!monitor_mapped(addr)) begin
            monitor_rsp.err <= 1'b1;
          end else if (monitor_req.write) begin
            monitor_mem[addr] = monitor_req.wdata;
          end else if (addr != 'h2 && monitor_mem.exists(addr)) begin
            monitor_rsp.rdata <= monitor_mem[addr];
          end
        end else begin
          monitor_wait--;
        end
      end else if (monitor_req.valid && !monitor_rsp.ready) begin
        monitor_busy = 1'b1;
        monitor_wait = $urandom_range(monitor_max_wait);
        monitor_requests++;
      end
    end
  end

  // Pileup: edges at words 0 to 6, PU_LAST at word 8 (read-only, shows pileup_last), offsets at
  // 0x100 + 8r + b (r < 24). Everything else is refused.
  int pileup_max_wait;
  int pileup_requests;
  int pileup_wait;
  int pileup_last_addr;
  bit pileup_busy;
  bit [31:0] pileup_last;
  bit [31:0] pileup_mem[int];

  function automatic bit pileup_mapped(int addr, bit write);
    return addr < PU_EDGES || (addr == 8 && !write) ||
        (addr >= 'h100 && addr < 'h100 + PU_BINS * ETA_ROWS);
  endfunction

  function automatic bit [31:0] pileup_reset_value(int addr);
    return (addr < PU_EDGES) ? 32'(96 * (addr + 1)) : 32'h0;
  endfunction

  function automatic bit [31:0] pileup_mask(int addr);
    return (addr < PU_EDGES) ? 32'h3FF : 32'hFF;
  endfunction

  function automatic bit [31:0] pileup_model_value(int addr);
    if (addr == 8) return pileup_last;
    return pileup_mem.exists(addr) ? pileup_mem[addr] : pileup_reset_value(addr);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    int addr;
    if (!rst_n) begin
      pileup_rsp <= '0;
      pileup_busy = 1'b0;
      pileup_mem.delete();
    end else begin
      pileup_rsp <= '0;
      if (pileup_busy) begin
        if (pileup_wait == 0) begin
          addr = int'(pileup_req.addr);
          pileup_busy = 1'b0;
          pileup_last_addr = addr;
          pileup_rsp.ready <= 1'b1;
          if (!pileup_mapped(addr, pileup_req.write)) begin
            pileup_rsp.err <= 1'b1;
          end else if (pileup_req.write) begin
            pileup_mem[addr] = pileup_req.wdata & pileup_mask(addr);
          end else begin
            pileup_rsp.rdata <= pileup_model_value(addr);
          end
        end else begin
          pileup_wait--;
        end
      end else if (pileup_req.valid && !pileup_rsp.ready) begin
        pileup_busy = 1'b1;
        pileup_wait = $urandom_range(pileup_max_wait);
        pileup_requests++;
      end
    end
  end

  // APB MASTER
  bit [31:0] last_rdata;
  bit last_err;
  int last_waits;
  bit [NUM_EVENTS-1:0] access_events;  // pulsed in the first ACCESS cycle of the next transfer

  task automatic apb_start(int addr, bit write, bit [31:0] data, bit [3:0] strb);
    psel = 1'b1;
    penable = 1'b0;
    paddr = 16'(addr);
    pwrite = write;
    pwdata = write ? data : 32'($urandom);
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom);
  endtask

  // Returns with the bus idle in the cycle after completion
  task automatic apb_transfer(int addr, bit write, bit [31:0] data, bit [3:0] strb);
    @(negedge clk);
    apb_start(addr, write, data, strb);
    @(negedge clk);
    penable = 1'b1;
    events = access_events;
    access_events = '0;
    last_waits = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      last_waits++;
      if (last_waits > MAX_TRANSFER_CYCLES) $fatal(1, "watchdog: APB transfer to %h hangs", addr);
      @(negedge clk);
      events = '0;
    end
    last_rdata = prdata;
    last_err   = pslverr;
    @(negedge clk);
    events = '0;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s (cycle %0d)", what, cycle);
    end
  endtask

  task automatic write_ok(int addr, bit [31:0] data);
    apb_transfer(addr, 1'b1, data, 4'hF);
    check(!last_err, $sformatf("write %h = %h refused", addr, data));
  endtask

  task automatic write_refused(int addr, bit [31:0] data, bit [3:0] strb, string why);
    apb_transfer(addr, 1'b1, data, strb);
    check(last_err, $sformatf("write %h = %h not refused: %s", addr, data, why));
  endtask

  task automatic read_expect(int addr, bit [31:0] value);
    apb_transfer(addr, 1'b0, '0, 4'h0);
    check(!last_err && last_rdata == value, $sformatf(
          "read %h = %h err %0d, expected %h", addr, last_rdata, last_err, value));
  endtask

  task automatic read_refused(int addr, string why);
    apb_transfer(addr, 1'b0, '0, 4'h0);
    check(last_err, $sformatf("read %h not refused: %s", addr, why));
  endtask

  task automatic read_value(int addr, output bit [31:0] value);
    apb_transfer(addr, 1'b0, '0, 4'h0);
    check(!last_err, $sformatf("read %h refused", addr));
    value = last_rdata;
  endtask

  // STIMULUS HELPERS
  task automatic reset_inputs();
    psel = 1'b0;
    penable = 1'b0;
    paddr = '0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    events = '0;
    access_events = '0;
    class_pulse = '0;
    score = '{default: '0};
  endtask

  task automatic randomize_status();
    timing = '0;
    timing.running = 1'($urandom);
    timing.phase = PHASE_W'($urandom_range(8));
    timing.crossing = TAG_W'($urandom);
    timing.orbit_len = TAG_W'($urandom);
    timing.align_depth = WORD_IDX_W'($urandom_range(8));
    armed = 1'($urandom);
    orbit_count = $urandom;
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_lock[l] = 1'($urandom);
      lane_skew[l] = PHASE_W'($urandom_range(8));
      lane_skew_err[l] = 1'($urandom);
    end
  endtask

  task automatic check_reset_values(string when);
    read_expect(ID, 32'h4D5A4742);
    read_expect(VERSION, 32'h00010004);
    read_expect(ORBIT_LEN, 3564);
    read_expect(ALIGN_DEPTH, 8);
    read_expect(LANE_MASK0, 0);
    read_expect(LANE_MASK1, 0);
    read_expect(SEED_THR, 1);
    read_expect(NOISE_THR, 0);
    read_expect(HT_THR, 0);
    read_expect(WP_SEL, 0);
    read_expect(WP_MASK1, 0);
    read_expect(OBJ_SPLIT, 0);
    read_expect(JET_SEED_THR, 1);
    read_expect(JET_PU_EN, 0);
    read_expect(JET_HT_THR, 0);
    read_expect(PU_TOWER_THR, 1);
    read_expect(PU_RING_MASK, 32'h00FF_FFFF);
    read_expect(STATUS, 0);
    read_expect(IRQ_ENABLE, 0);
    read_expect(TAG_ERR_COUNT, 0);
    read_expect(MISPLACED_MARKER_COUNT, 0);
    read_expect(COUNTER_CLEAR, 0);
    for (int k = 0; k < NUM_RATES; k++) read_expect(RATE_COUNT0 + 4 * k, 0);
    check(
        orbit_len == 3564 && align_depth == 8 && lane_mask == 0 && seed_thr == 1
          && noise_thr == 0 && ht_thr == 0 && wp_sel == 0 && wp_mask1 == 0 && obj_split == 0
          && jet_seed_thr == 1 && !jet_pu_en && jet_ht_thr == 0 && pu_tower_thr == 1
          && pu_ring_mask == 24'hFF_FFFF && !irq,
        {"register outputs not at reset values ", when});
  endtask

  // Drives one crossing of candidates of both ensembles into the rate counters and returns the
  // passes per counter, ensemble 1's in counters 4 to 7. Now and then a bank is invalid.
  task automatic rate_crossing(int tag, output int passes[NUM_RATES]);
    bit bank_invalid[NUM_ENSEMBLES];
    for (int k = 0; k < NUM_RATES; k++) passes[k] = 0;
    for (int e = 0; e < NUM_ENSEMBLES; e++) bank_invalid[e] = $urandom_range(7) == 0;
    for (int n = 0; n < CFG.seeds_per_quad; n++) begin
      @(negedge clk);
      for (int e = 0; e < NUM_ENSEMBLES; e++) begin
        for (int q = 0; q < NUM_QUADS; q++) begin
          score[e][q] = '0;
          score[e][q].active = 1'b1;
          score[e][q].slot = SLOT_W'(n);
          score[e][q].tag = TAG_W'(tag);
          score[e][q].valid = $urandom_range(3) != 0;
          score[e][q].wp_pass = NUM_WP'($urandom);
          score[e][q].bank_invalid = bank_invalid[e];
          for (int k = 0; k < NUM_WP; k++) begin
            if (score[e][q].valid && !bank_invalid[e] && score[e][q].wp_pass[k]) begin
              passes[NUM_WP*e+k]++;
            end
          end
        end
      end
    end
    @(negedge clk);
    score = '{default: '0};
  endtask

  // TESTS
  initial begin
    bit [31:0] value;
    bit [31:0] expect_value;
    int passes[NUM_RATES];
    int orbit_passes[NUM_RATES];
    int count_expect[NUM_LANES][NUM_CLASSES];
    int lane;
    int klass;
    int monitor_before;
    int pileup_before;

    cycle = 0;
    passed = 0;
    failed = 0;
    calib_max_wait = 4;
    model_max_wait = 10;
    monitor_max_wait = 6;
    pileup_max_wait = 3;
    pileup_last = 32'h0ABC_5155;
    calib_requests = 0;
    pileup_requests = 0;
    pileup_last_addr = -1;
    model_requests = 0;
    monitor_requests = 0;
    monitor_last_addr = -1;
    reset_inputs();
    randomize_status();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Reset values
    check_reset_values("after reset");
    timing.align_depth = 0;
    read_expect(LATENCY, {16'h0, 8'(L + 8), 8'(L)});
    timing.align_depth = 4;
    read_expect(LATENCY, {16'h0, 8'(L + 12), 8'(L)});
    timing.align_depth = 8;
    read_expect(LATENCY, {16'h0, 8'(L + 16), 8'(L)});

    // Read and write registers
    write_ok(ORBIT_LEN, 32'hFFFF_F123);
    read_expect(ORBIT_LEN, 32'h123);
    check(orbit_len == 12'h123, "orbit_len output");
    write_ok(ALIGN_DEPTH, 8);
    write_ok(ALIGN_DEPTH, 32'h0000_0030);
    read_expect(ALIGN_DEPTH, 0);
    write_ok(ALIGN_DEPTH, 5);
    read_expect(ALIGN_DEPTH, 5);
    check(align_depth == 5, "align_depth output");
    write_ok(LANE_MASK0, 32'hDEAD_BEEF);
    write_ok(LANE_MASK1, 32'hFFFF_1234);
    read_expect(LANE_MASK0, 32'hDEAD_BEEF);
    read_expect(LANE_MASK1, 32'h0000_1234);
    check(lane_mask == 48'h1234_DEAD_BEEF, "lane_mask output");
    write_ok(SEED_THR, 32'hFFFF_F000);
    read_expect(SEED_THR, 0);
    write_ok(SEED_THR, 32'h0ABC);
    write_ok(NOISE_THR, 32'h0123);
    write_ok(HT_THR, 32'h1FFF);
    write_ok(WP_SEL, 32'h7);
    read_expect(SEED_THR, 32'hABC);
    read_expect(NOISE_THR, 32'h123);
    read_expect(HT_THR, 32'hFFF);
    read_expect(WP_SEL, 32'h3);
    check(seed_thr == 12'hABC && noise_thr == 12'h123 && ht_thr == 12'hFFF && wp_sel == 3,
          "threshold outputs");
    write_ok(WP_MASK1, 32'hFFFF_FFF5);
    read_expect(WP_MASK1, 32'h5);
    check(wp_mask1 == 4'h5, "wp_mask1 output");
    for (int split = 0; split <= NUM_OBJECTS; split++) begin
      write_ok(OBJ_SPLIT, 32'(split));
      read_expect(OBJ_SPLIT, 32'(split));
      check(obj_split == SPLIT_W'(split), $sformatf("obj_split output %0d", split));
    end
    write_ok(OBJ_SPLIT, 32'hFFFF_FFF0);
    read_expect(OBJ_SPLIT, 0);
    write_ok(OBJ_SPLIT, 32'h0000_0007);
    write_ok(JET_SEED_THR, 32'hFFFF_FABC);
    read_expect(JET_SEED_THR, 32'hABC);
    write_ok(JET_SEED_THR, 32'h0000_0FFF);
    read_expect(JET_SEED_THR, 32'hFFF);
    write_ok(JET_SEED_THR, 32'h0000_0123);
    write_ok(JET_PU_EN, 32'hFFFF_FFFF);
    read_expect(JET_PU_EN, 1);
    check(jet_pu_en, "jet_pu_en output set");
    write_ok(JET_PU_EN, 32'hFFFF_FFFE);
    read_expect(JET_PU_EN, 0);
    check(!jet_pu_en, "jet_pu_en output clear");
    write_ok(JET_PU_EN, 1);
    write_ok(JET_HT_THR, 32'hFFFF_FFFF);
    read_expect(JET_HT_THR, 32'hFFFF);
    write_ok(JET_HT_THR, 32'hABCD_1234);
    read_expect(JET_HT_THR, 32'h1234);
    check(jet_seed_thr == 12'h123 && jet_pu_en && jet_ht_thr == 16'h1234, "jet register outputs");
    write_ok(PU_TOWER_THR, 32'hFFFF_FFFF);
    read_expect(PU_TOWER_THR, 32'h3FF);
    check(pu_tower_thr == 10'h3FF, "pu_tower_thr output at the field maximum");
    write_ok(PU_TOWER_THR, 32'hFFFF_FC01);
    read_expect(PU_TOWER_THR, 32'h1);
    write_ok(PU_TOWER_THR, 32'h0000_0155);
    read_expect(PU_TOWER_THR, 32'h155);
    write_ok(PU_RING_MASK, 32'hFFFF_FFFF);
    read_expect(PU_RING_MASK, 32'h00FF_FFFF);
    write_ok(PU_RING_MASK, 0);
    read_expect(PU_RING_MASK, 0);
    check(pu_ring_mask == 0, "pu_ring_mask output clear");
    write_ok(PU_RING_MASK, 32'h5AA5_5A5A);
    read_expect(PU_RING_MASK, 32'h00A5_5A5A);
    check(pu_tower_thr == 10'h155 && pu_ring_mask == 24'hA5_5A5A, "pileup register outputs");

    // Status inputs
    for (int k = 0; k < 4; k++) begin
      randomize_status();
      read_expect(TIMING_STATUS, {
                  4'h0, timing.orbit_len, 8'h0, timing.align_depth, 2'b0, armed, timing.running});
      read_expect(CROSSING, {12'h0, timing.phase, 4'h0, timing.crossing});
      read_expect(ORBIT_COUNT, orbit_count);
      read_expect(LANE_LOCK0, lane_lock[31:0]);
      read_expect(LANE_LOCK1, {16'h0, lane_lock[47:32]});
      read_expect(LANE_SKEW_ERR0, lane_skew_err[31:0]);
      read_expect(LANE_SKEW_ERR1, {16'h0, lane_skew_err[47:32]});
      for (int w = 0; w < 6; w++) begin
        for (int i = 0; i < 8; i++) expect_value[4*i+:4] = lane_skew[8*w+i];
        read_expect(LANE_SKEW0 + 4 * w, expect_value);
      end
      read_expect(LATENCY, {16'h0, 8'(L + 8 + timing.align_depth), 8'(L)});
    end

    // Refused accesses change nothing
    write_refused(ORBIT_LEN, 0, 4'hF, "ORBIT_LEN 0");
    write_refused(ORBIT_LEN, 32'h0000_1000, 4'hF, "ORBIT_LEN field 0");
    read_expect(ORBIT_LEN, 32'h123);
    write_refused(ALIGN_DEPTH, 9, 4'hF, "ALIGN_DEPTH 9");
    write_refused(ALIGN_DEPTH, 15, 4'hF, "ALIGN_DEPTH 15");
    read_expect(ALIGN_DEPTH, 5);
    write_refused(SEED_THR, 32'h0555, 4'h7, "partial strobe");
    write_refused(SEED_THR, 32'h0555, 4'h0, "no strobe");
    read_expect(SEED_THR, 32'hABC);
    for (int split = NUM_OBJECTS + 1; split < 16; split++) begin
      write_refused(OBJ_SPLIT, 32'(split), 4'hF, $sformatf("OBJ_SPLIT %0d", split));
    end
    write_refused(OBJ_SPLIT, 32'h0000_0003, 4'h3, "partial strobe");
    read_expect(OBJ_SPLIT, 7);
    check(obj_split == 7, "obj_split changed by a refused write");
    write_refused(JET_SEED_THR, 0, 4'hF, "JET_SEED_THR 0");
    write_refused(JET_SEED_THR, 32'hFFFF_F000, 4'hF, "JET_SEED_THR field 0");
    write_refused(JET_SEED_THR, 32'h0000_0555, 4'h1, "partial strobe");
    write_refused(JET_PU_EN, 0, 4'h1, "partial strobe");
    write_refused(JET_HT_THR, 0, 4'h3, "partial strobe");
    read_expect(JET_SEED_THR, 32'h123);
    read_expect(JET_PU_EN, 1);
    read_expect(JET_HT_THR, 32'h1234);
    check(jet_seed_thr == 12'h123 && jet_pu_en && jet_ht_thr == 16'h1234,
          "jet registers changed by a refused write");
    write_refused(PU_TOWER_THR, 0, 4'hF, "PU_TOWER_THR 0");
    write_refused(PU_TOWER_THR, 32'hFFFF_FC00, 4'hF, "PU_TOWER_THR field 0");
    write_refused(PU_TOWER_THR, 32'h0000_0022, 4'h1, "partial strobe");
    write_refused(PU_RING_MASK, 32'h00FF_FFFF, 4'h7, "partial strobe");
    read_expect(PU_TOWER_THR, 32'h155);
    read_expect(PU_RING_MASK, 32'h00A5_5A5A);
    check(pu_tower_thr == 10'h155 && pu_ring_mask == 24'hA5_5A5A,
          "pileup registers changed by a refused write");
    write_refused(ID, 0, 4'hF, "read-only ID");
    write_refused(LATENCY, 0, 4'hF, "read-only LATENCY");
    write_refused(TAG_ERR_COUNT, 0, 4'hF, "read-only count");
    write_refused(LANE_LOCK0, 0, 4'hF, "read-only lock");
    write_refused(RATE_COUNT0 + 12, 0, 4'hF, "read-only rate");
    write_refused(RATE_COUNT0 + 28, 0, 4'hF, "read-only rate");
    write_refused(LANE_SKEW0 + 20, 0, 4'hF, "read-only skew");
    for (int i = 0; i < 8; i++) begin
      int addresses[8];
      addresses = '{'h00C, 'h024, 'h02C, 'h048, 'h068, 'h094, 'h0DC, 'hFFC};
      read_refused(addresses[i], "unmapped own address");
      write_refused(addresses[i], 32'h1, 4'hF, "unmapped own address");
    end
    read_refused(SEED_THR + 2, "unaligned address");
    write_refused(SEED_THR + 1, 32'h5, 4'hF, "unaligned address");
    read_expect(SEED_THR, 32'hABC);
    value = calib_requests;
    expect_value = model_requests;
    monitor_before = monitor_requests;
    pileup_before = pileup_requests;
    write_refused(CALIB_BASE + 4, 32'h200, 4'h3, "window write with partial strobe");
    write_refused(PILEUP_BASE + 4, 32'h60, 4'h3, "window write with partial strobe");
    write_refused(MODEL_BASE + 8, 32'h200, 4'hE, "window write with partial strobe");
    write_refused(MONITOR_BASE + 4, 32'h200, 4'h7, "window write with partial strobe");
    read_refused(CALIB_BASE + 6, "unaligned window address");
    write_refused(PILEUP_BASE + 1, 32'h60, 4'hF, "unaligned window address");
    read_refused('hC001, "unaligned window address");
    write_refused('hFFFE, 1, 4'hF, "unaligned window address");
    check(calib_requests == int'(value) && model_requests == int'(expect_value) &&
          monitor_requests == monitor_before && pileup_requests == pileup_before,
          "refused window access reached a window");
    check(orbit_len == 12'h123 && align_depth == 5 && seed_thr == 12'hABC, "outputs changed");

    // Window errors become PSLVERR
    read_refused(CALIB_BASE + 4 * 'h180, "calibration hole");
    write_refused(CALIB_BASE + 4 * 'h20F, 1, 4'hF, "calibration past the last edge");
    write_refused(MODEL_BASE + 4 * 'h800, 1, 4'hF, "model read-only word");
    read_refused(MODEL_BASE + 4 * 'h900, "model unmapped word");
    check(model_last_addr == 'h1900, $sformatf(
          "model word address %h for 0x6400, expected 1900", model_last_addr));
    monitor_before = monitor_requests;
    read_refused('h7FFC, "model region end");
    check(model_last_addr == 'h1FFF, $sformatf(
          "model word address %h for 0x7FFC, expected 1FFF", model_last_addr));
    read_refused('h9FFC, "monitor hole below the ensemble-1 model window");
    check(monitor_last_addr == 'h7FF, $sformatf(
          "monitor word address %h for 0x9FFC, expected 7FF", monitor_last_addr));
    monitor_before = monitor_requests;
    write_ok('hC000 - 4, 1);
    check(model_last_addr == 'h2FFF, $sformatf(
          "model word address %h for 0xBFFC, expected 2FFF", model_last_addr));
    check(monitor_requests == monitor_before, "0xA000 to 0xBFFF reached the monitor");
    write_refused(COUNTER_BASE, 1, 4'hF, "counter write");
    read_refused(MONITOR_BASE + 4 * 'h4, "monitor register hole");
    read_refused(MONITOR_BASE + 4 * 'h1A, "monitor register hole");
    write_refused('hE400, 1, 4'hF, "monitor past the slot window");
    read_refused('hFFFC, "monitor window end");
    check(monitor_last_addr == 'h1FFF, $sformatf(
          "monitor word address %h for 0xFFFC, expected 1FFF", monitor_last_addr));
    read_refused(COUNTER_BASE + 4 * 5, "counter class 5");
    read_refused(COUNTER_BASE + 4 * (8 * 48), "counter lane 48");
    read_refused(COUNTER_BASE + 4 * 'h3FF, "counter window end");
    read_refused(PILEUP_BASE + 4 * 7, "pileup hole after the edges");
    check(pileup_last_addr == 7, $sformatf(
          "pileup word address %h for 0x301C, expected 7", pileup_last_addr));
    write_refused(PILEUP_BASE + 4 * 8, 1, 4'hF, "read-only PU_LAST");
    read_expect(PILEUP_BASE + 4 * 8, pileup_last);
    read_refused(PILEUP_BASE + 4 * 'hFF, "pileup hole below the offsets");
    write_refused(PILEUP_BASE + 4 * ('h100 + PU_BINS * ETA_ROWS), 1, 4'hF,
                  "pileup past the last offset");
    read_refused('h3FFC, "pileup window end");
    check(pileup_last_addr == 'h3FF, $sformatf(
          "pileup word address %h for 0x3FFC, expected 3FF", pileup_last_addr));

    // Window wait states and data
    begin
      int max_waits;
      max_waits = 0;
      for (int k = 0; k < 60; k++) begin
        int addr;
        bit [31:0] data;
        addr = $urandom_range(16 * ETA_ROWS - 1);
        if (k % 4 == 0) addr = 'h200 + $urandom_range(14);
        data = $urandom;
        write_ok(CALIB_BASE + 4 * addr, data);
        check(last_waits >= 1, "calibration write without wait state");
        read_expect(CALIB_BASE + 4 * addr, data & calib_mask(addr));
        if (last_waits > max_waits) max_waits = last_waits;
      end
      check(max_waits >= calib_max_wait, "calibration wait states not exercised");
      max_waits = 0;
      for (int k = 0; k < 60; k++) begin
        int addr;
        bit [31:0] data;
        addr = 'h100 + $urandom_range(PU_BINS * ETA_ROWS - 1);
        if (k % 4 == 0) addr = $urandom_range(PU_EDGES - 1);
        if (k == 1) addr = 'h100 + PU_BINS * ETA_ROWS - 1;
        data = $urandom;
        write_ok(PILEUP_BASE + 4 * addr, data);
        check(last_waits >= 1, "pileup write without wait state");
        check(pileup_last_addr == addr, $sformatf(
              "pileup word address %h, expected %h", pileup_last_addr, addr));
        read_expect(PILEUP_BASE + 4 * addr, data & pileup_mask(addr));
        if (last_waits > max_waits) max_waits = last_waits;
      end
      read_expect(PILEUP_BASE + 4 * 6, pileup_model_value(6));
      read_expect(PILEUP_BASE + 'h400, pileup_model_value('h100));
      check(max_waits >= pileup_max_wait, "pileup wait states not exercised");
      max_waits = 0;
      for (int k = 0; k < 60; k++) begin
        int addr;
        bit [31:0] data;
        addr = $urandom_range('h7FF);
        data = $urandom;
        write_ok(MODEL_BASE + 4 * addr, data);
        read_expect(MODEL_BASE + 4 * addr, data);
        if (last_waits > max_waits) max_waits = last_waits;
      end
      read_expect(MODEL_BASE + 4 * 'h800, 32'h0ABC);
      for (int k = 0; k < 40; k++) begin
        int addr;
        bit [31:0] data;
        addr = $urandom_range('h7FF);
        if (k == 0) addr = 0;
        if (k == 1) addr = 'h7FF;
        data = $urandom;
        write_ok(MODEL1_BASE + 4 * addr, data);
        check(model_last_addr == 'h2800 + addr, $sformatf(
              "ensemble-1 model word address %h, expected %h", model_last_addr, 'h2800 + addr));
        read_expect(MODEL1_BASE + 4 * addr, data);
        if (last_waits > max_waits) max_waits = last_waits;
      end
      check(max_waits >= model_max_wait, "model wait states not exercised");
      max_waits = 0;
      for (int k = 0; k < 60; k++) begin
        int addr;
        bit [31:0] data;
        addr = (k % 3 == 0) ? $urandom_range('h8, 'h19) : 'h1000 + $urandom_range(2 * 1152 - 1);
        if (k % 6 == 0) addr = 'h3;
        data = $urandom;
        write_ok(MONITOR_BASE + 4 * addr, data);
        check(monitor_last_addr == addr, $sformatf(
              "monitor word address %h, expected %h", monitor_last_addr, addr));
        read_expect(MONITOR_BASE + 4 * addr, data);
        if (last_waits > max_waits) max_waits = last_waits;
      end
      write_ok('h8008, 32'h3FF);
      read_expect('h8008, 0);
      write_ok('hC000, 32'h1234_5678);
      check(monitor_last_addr == 'h1000, "slot window base word address");
      write_ok('hE3FC, 32'h3);
      check(monitor_last_addr == 'h18FF, "slot window last word address");
      read_expect('hC000, 32'h1234_5678);
      check(max_waits >= monitor_max_wait, "monitor wait states not exercised");
    end

    // Back-to-back transfers with no idle cycle between them
    begin
      @(negedge clk);
      apb_start(SEED_THR, 1'b1, 32'h0042, 4'hF);
      @(negedge clk);
      penable = 1'b1;
      @(posedge clk);
      check(pready && !pslverr, "back-to-back first write not answered in ACCESS");
      @(negedge clk);
      apb_start(SEED_THR, 1'b0, 0, 0);
      @(negedge clk);
      penable = 1'b1;
      @(posedge clk);
      check(pready && !pslverr && prdata == 32'h42, "back-to-back read");
      @(negedge clk);
      apb_start(CALIB_BASE + 4 * 'h201, 1'b0, 0, 0);
      @(negedge clk);
      penable = 1'b1;
      do @(posedge clk); while (!pready);
      check(!pslverr && prdata == calib_model_value('h201), "back-to-back window read");
      @(negedge clk);
      apb_start(PILEUP_BASE + 4 * 3, 1'b0, 0, 0);
      @(negedge clk);
      penable = 1'b1;
      do @(posedge clk); while (!pready);
      check(!pslverr && prdata == pileup_model_value(3), "back-to-back pileup window read");
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
    end

    // Sticky status, write one to clear, interrupt
    write_ok(IRQ_ENABLE, 32'hFFFF_FFFF);
    read_expect(IRQ_ENABLE, STATUS_ALL);
    write_ok(IRQ_ENABLE, 0);
    for (int b = 0; b < NUM_EVENTS; b++) begin
      @(negedge clk);
      events = NUM_EVENTS'(1 << b);
      @(negedge clk);
      events = '0;
      read_expect(STATUS, 32'(1 << b));
      check(!irq, $sformatf("irq without enable, status bit %0d", b));
      write_ok(IRQ_ENABLE, 32'(1 << b));
      check(irq, $sformatf("irq missing for status bit %0d", b));
      write_ok(IRQ_ENABLE, 32'(~(1 << b)));
      check(!irq, $sformatf("irq with bit %0d disabled", b));
      write_ok(STATUS, 32'(~(1 << b)));
      read_expect(STATUS, 32'(1 << b));
      write_ok(STATUS, 32'(1 << b));
      read_expect(STATUS, 0);
      write_ok(IRQ_ENABLE, 0);
    end
    write_ok(IRQ_ENABLE, STATUS_ALL);
    @(negedge clk);
    events = '1;
    @(negedge clk);
    events = '0;
    check(irq, "irq with all bits");
    read_expect(STATUS, STATUS_ALL);
    // Clear all while bits 2, 7, 10, 13, 15 and 17 fire in the ACCESS cycle of the clear
    access_events = 18'h2_A484;
    write_ok(STATUS, STATUS_ALL);
    read_expect(STATUS, 32'h2_A484);
    check(irq, "irq after clear with new events");
    write_ok(STATUS, 32'h2_A484);
    // Store 0 corrects in the ACCESS cycle of the clear of its bit, store 1 in the cycle after
    access_events = 18'h1_0000;
    write_ok(STATUS, 32'h1_0000);
    @(negedge clk);
    events = 18'h2_0000;
    @(negedge clk);
    events = '0;
    read_expect(STATUS, 32'h3_0000);
    write_ok(STATUS, 32'h3_0000);
    read_expect(STATUS, 0);
    check(!irq, "irq after full clear");
    write_ok(IRQ_ENABLE, 0);

    // Tag error and misplaced marker counts
    write_ok(COUNTER_CLEAR, 32'h2);
    read_expect(TAG_ERR_COUNT, 0);
    read_expect(MISPLACED_MARKER_COUNT, 0);
    for (int k = 0; k < 7; k++) begin
      @(negedge clk);
      events = 12'b11;
      @(negedge clk);
      events = 12'b00;
      @(negedge clk);
      events = 12'b10;
      @(negedge clk);
      events = '0;
    end
    read_expect(TAG_ERR_COUNT, 7);
    read_expect(MISPLACED_MARKER_COUNT, 14);
    access_events = 12'b11;
    write_ok(COUNTER_CLEAR, 32'h2);
    read_expect(TAG_ERR_COUNT, 1);
    read_expect(MISPLACED_MARKER_COUNT, 1);
    write_ok(COUNTER_CLEAR, 32'h2);
    read_expect(TAG_ERR_COUNT, 0);
    @(negedge clk);
    events = 12'b11;
    repeat (65540) @(negedge clk);
    events = '0;
    read_expect(TAG_ERR_COUNT, 16'hFFFF);
    read_expect(MISPLACED_MARKER_COUNT, 16'hFFFF);
    write_ok(COUNTER_CLEAR, 32'h2);
    write_ok(STATUS, STATUS_ALL);

    // Lane error counters
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int c = 0; c < NUM_CLASSES; c++) count_expect[l][c] = 0;
    end
    for (int k = 0; k < 400; k++) begin
      @(negedge clk);
      class_pulse = '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        if ($urandom_range(3) == 0) begin
          klass = $urandom_range(NUM_CLASSES - 1);
          class_pulse[l][klass] = 1'b1;
          count_expect[l][klass]++;
        end
      end
    end
    @(negedge clk);
    class_pulse = '0;
    for (int k = 0; k < 40; k++) begin
      lane  = $urandom_range(NUM_LANES - 1);
      klass = $urandom_range(NUM_CLASSES - 1);
      read_expect(COUNTER_BASE + 4 * (8 * lane + klass), count_expect[lane][klass]);
    end
    read_expect(COUNTER_BASE + 4 * (8 * 47 + 4), count_expect[47][4]);
    read_expect(COUNTER_BASE, count_expect[0][0]);

    // Saturation of one counter
    @(negedge clk);
    class_pulse[13][2] = 1'b1;
    repeat (65540) @(negedge clk);
    class_pulse = '0;
    read_expect(COUNTER_BASE + 4 * (8 * 13 + 2), 16'hFFFF);

    // Increment in the cycle of the clear counts after it
    access_events = 12'b11;
    fork
      write_ok(COUNTER_CLEAR, 32'h7);
      begin
        @(negedge clk);
        @(negedge clk);
        class_pulse[13][2] = 1'b1;
        class_pulse[40][0] = 1'b1;
        for (int e = 0; e < NUM_ENSEMBLES; e++) begin
          for (int q = 0; q < NUM_QUADS; q++) begin
            score[e][q] = '0;
            score[e][q].active = 1'b1;
            score[e][q].slot = 4;
            score[e][q].tag = 7;
            score[e][q].valid = 1'b1;
            score[e][q].wp_pass = (e == 0) ? 4'b0101 : 4'b1010;
          end
        end
        @(posedge clk);
        check(lane_counter_clear, "lane counter clear not in the ACCESS cycle of its write");
        @(negedge clk);
        class_pulse = '0;
        score = '{default: '0};
      end
    join
    read_expect(COUNTER_BASE + 4 * (8 * 13 + 2), 1);
    read_expect(COUNTER_BASE + 4 * (8 * 40 + 0), 1);
    read_expect(COUNTER_BASE + 4 * (8 * 40 + 1), 0);
    read_expect(TAG_ERR_COUNT, 1);
    read_expect(MISPLACED_MARKER_COUNT, 1);
    write_ok(STATUS, STATUS_ALL);

    // Rate counters latch at crossing 0 and restart there, both ensembles alike
    rate_crossing(0, passes);
    for (int k = 0; k < NUM_RATES; k++) begin
      read_expect(RATE_COUNT0 + 4 * k, ((k < NUM_WP) == (k % 2 == 0)) ? NUM_QUADS : 0);
      orbit_passes[k] = passes[k];
    end
    for (int t = 1; t < 20; t++) begin
      rate_crossing(t, passes);
      for (int k = 0; k < NUM_RATES; k++) orbit_passes[k] += passes[k];
    end
    rate_crossing(0, passes);
    for (int k = 0; k < NUM_RATES; k++) read_expect(RATE_COUNT0 + 4 * k, orbit_passes[k]);
    for (int k = 0; k < NUM_RATES; k++) orbit_passes[k] = passes[k];
    rate_crossing(1, passes);
    for (int k = 0; k < NUM_RATES; k++) orbit_passes[k] += passes[k];
    rate_crossing(0, passes);
    for (int k = 0; k < NUM_RATES; k++) read_expect(RATE_COUNT0 + 4 * k, orbit_passes[k]);
    write_ok(COUNTER_CLEAR, 32'h4);
    for (int k = 0; k < NUM_RATES; k++) read_expect(RATE_COUNT0 + 4 * k, 0);
    rate_crossing(0, passes);
    for (int k = 0; k < NUM_RATES; k++) read_expect(RATE_COUNT0 + 4 * k, 0);

    // Reset in mid-traffic: a slow window read is cut by reset and completes after it
    model_max_wait = 12;
    write_ok(SEED_THR, 32'h77);
    write_ok(IRQ_ENABLE, 32'h1);
    @(negedge clk);
    events = 12'h1;
    @(negedge clk);
    events = '0;
    check(irq, "irq before reset");
    @(negedge clk);
    apb_start(MODEL_BASE + 4 * 'h10, 1'b0, 0, 0);
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) begin
      @(posedge clk);
      check(!pready, "pready during reset");
    end
    check(!irq && seed_thr == 1 && orbit_len == 3564 && obj_split == 0 && wp_mask1 == 0
          && jet_seed_thr == 1 && !jet_pu_en && jet_ht_thr == 0 && pu_tower_thr == 1
          && pu_ring_mask == 24'hFF_FFFF, "outputs during reset");
    check(!calib_req.valid && !counters_req.valid && !model_req.valid && !monitor_req.valid
          && !pileup_req.valid, "window request in reset");
    @(negedge clk);
    rst_n = 1'b1;
    last_waits = 0;
    do begin
      @(posedge clk);
      last_waits++;
    end while (!pready && last_waits < MAX_TRANSFER_CYCLES);
    check(pready && !pslverr && prdata == 0, "held read after reset");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    check_reset_values("after reset in mid-traffic");

    // Access in the first cycle after reset ends
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    apb_start(SEED_THR, 1'b1, 32'h0321, 4'hF);
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(pready && !pslverr, "write in the first cycle after reset not answered in ACCESS");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    read_expect(SEED_THR, 32'h321);
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    apb_start(CALIB_BASE + 4 * 'h20E, 1'b0, 0, 0);
    @(negedge clk);
    penable = 1'b1;
    do @(posedge clk); while (!pready);
    check(!pslverr && prdata == 32'(64 * 15), "window read in the first cycle after reset");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    repeat (4) @(negedge clk);
    check(window_answers > 100, $sformatf("%0d window answers timed at the port", window_answers));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "register file test failed");
    $finish;
  end

  // COVER POINTS
  // A refusal is classified from the transfer it ends, which APB holds stable through ACCESS
  function automatic bit cover_read_only(int addr);
    if (addr >= LANE_SKEW0 && addr < LANE_SKEW0 + 4 * (NUM_LANES * PHASE_W / 32)) return 1'b1;
    if (addr >= RATE_COUNT0 && addr < RATE_COUNT0 + 4 * NUM_RATES) return 1'b1;
    return addr inside {ID, VERSION, LATENCY, TIMING_STATUS, CROSSING, ORBIT_COUNT, LANE_LOCK0,
        LANE_LOCK1, LANE_SKEW_ERR0, LANE_SKEW_ERR1, TAG_ERR_COUNT, MISPLACED_MARKER_COUNT};
  endfunction

  logic cover_refused;
  logic cover_aligned;
  logic cover_full_strobe;
  logic cover_own;
  logic cover_calib;
  logic cover_counters;
  logic cover_model;
  logic cover_monitor;
  logic cover_pileup;
  logic cover_waiting;

  assign cover_refused = psel && penable && pready && pslverr;
  assign cover_waiting = psel && penable && !pready;
  assign cover_aligned = paddr[1:0] == 2'b00;
  assign cover_full_strobe = !pwrite || pstrb == 4'hF;
  assign cover_own = paddr < CALIB_BASE;
  assign cover_calib = paddr >= CALIB_BASE && paddr < COUNTER_BASE;
  assign cover_counters = paddr >= COUNTER_BASE && paddr < COUNTER_BASE + 'h1000;
  assign cover_model = (paddr >= MODEL_BASE && paddr < 2 * MODEL_BASE) ||
      (paddr >= MODEL1_BASE && paddr < 'hC000);
  assign cover_monitor = paddr >= MONITOR_BASE && !cover_model;
  assign cover_pileup = paddr >= PILEUP_BASE && paddr < MODEL_BASE;

  cp_registers_err_unaligned: cover property (@(posedge clk) cover_refused && !cover_aligned);
  cp_registers_err_own_strobe: cover property (@(posedge clk) cover_refused && cover_aligned &&
      cover_own && !cover_full_strobe);
  cp_registers_err_window_strobe: cover property (@(posedge clk) cover_refused && cover_aligned &&
      (cover_calib || cover_model || cover_pileup) && !cover_full_strobe);
  cp_registers_err_read_only: cover property (@(posedge clk) cover_refused && cover_aligned &&
      cover_own && pwrite && pstrb == 4'hF && cover_read_only(int'(paddr)));
  cp_registers_err_value: cover property (@(posedge clk) cover_refused && cover_aligned &&
      pwrite && pstrb == 4'hF && (paddr == ORBIT_LEN || paddr == ALIGN_DEPTH));
  cp_registers_err_jet_seed: cover property (@(posedge clk) cover_refused && cover_aligned &&
      pwrite && pstrb == 4'hF && paddr == JET_SEED_THR);
  cp_registers_err_pu_tower_thr: cover property (@(posedge clk) cover_refused &&
      cover_aligned && pwrite && pstrb == 4'hF && paddr == PU_TOWER_THR);
  cp_registers_err_split: cover property (@(posedge clk) cover_refused && cover_aligned &&
      pwrite && pstrb == 4'hF && paddr == OBJ_SPLIT);
  cp_registers_ensemble1_model: cover property (@(posedge clk) psel && penable && pready &&
      !pslverr && paddr >= MODEL1_BASE && paddr < 'hC000);
  cp_registers_err_own_unmapped: cover property (@(posedge clk) cover_refused && cover_aligned &&
      cover_own && !pwrite);
  cp_registers_err_calib_window: cover property (@(posedge clk) cover_refused && cover_aligned &&
      cover_full_strobe && cover_calib);
  cp_registers_err_counters_window: cover property (@(posedge clk) cover_refused &&
      cover_aligned && cover_full_strobe && cover_counters);
  cp_registers_err_model_window: cover property (@(posedge clk) cover_refused && cover_aligned &&
      cover_full_strobe && cover_model);
  cp_registers_wait_calib: cover property (@(posedge clk) cover_waiting && cover_calib);
  cp_registers_wait_counters: cover property (@(posedge clk) cover_waiting && cover_counters);
  cp_registers_wait_model: cover property (@(posedge clk) cover_waiting && cover_model);
  cp_registers_err_monitor_window: cover property (@(posedge clk) cover_refused &&
      cover_aligned && cover_full_strobe && cover_monitor);
  cp_registers_wait_monitor: cover property (@(posedge clk) cover_waiting && cover_monitor);
  cp_registers_err_pileup_window: cover property (@(posedge clk) cover_refused && cover_aligned &&
      cover_full_strobe && cover_pileup);
  cp_registers_wait_pileup: cover property (@(posedge clk) cover_waiting && cover_pileup);
  cp_registers_clear_lane_increment: cover property (@(posedge clk) lane_counter_clear &&
      class_pulse != '0);
  cp_registers_clear_event_increment: cover property (@(posedge clk) psel && penable && pready &&
      !pslverr && pwrite && paddr == COUNTER_CLEAR && pwdata[1] && events[1:0] != '0);

endmodule
