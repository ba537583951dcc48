// Random APB transfers, window answers and resets on the register file with its checker attached.
module tb_regfile_sva
  import mzg_pkg::*;
#(
    parameter int unsigned TRANSFERS = 3000
);

  localparam int unsigned WP_SEL_W = $clog2(NUM_WP);
  localparam int unsigned WATCHDOG_CYCLES = TRANSFERS * 20 + 1000;
  localparam int unsigned NUM_WINDOWS = 5;
  localparam int unsigned NUM_EVENTS = 18;

  logic                            clk;
  logic                            rst_n;
  logic          [           15:0] paddr;
  logic                            psel;
  logic                            penable;
  logic                            pwrite;
  logic          [           31:0] pwdata;
  logic          [            3:0] pstrb;
  logic          [           31:0] prdata;
  logic                            pready;
  logic                            pslverr;
  logic                            irq;
  logic          [      TAG_W-1:0] orbit_len;
  logic          [ WORD_IDX_W-1:0] align_depth;
  logic          [  NUM_LANES-1:0] lane_mask;
  logic          [   CAL_ET_W-1:0] seed_thr;
  logic          [   CAL_ET_W-1:0] noise_thr;
  logic          [   CAL_ET_W-1:0] ht_thr;
  logic          [   WP_SEL_W-1:0] wp_sel;
  logic          [     NUM_WP-1:0] wp_mask1;
  logic          [    SPLIT_W-1:0] obj_split;
  logic          [   CAL_ET_W-1:0] jet_seed_thr;
  logic                            jet_pu_en;
  logic          [      SUM_W-1:0] jet_ht_thr;
  logic          [   RAW_ET_W-1:0] pu_tower_thr;
  logic          [   ETA_ROWS-1:0] pu_ring_mask;
  logic                            lane_counter_clear;
  mzg_timing_t                     timing;
  logic          [ NUM_EVENTS-1:0] events;
  mzg_score_t                      score              [NUM_ENSEMBLES][NUM_QUADS];
  mzg_rbus_req_t [NUM_WINDOWS-1:0] window_req;
  mzg_rbus_rsp_t [NUM_WINDOWS-1:0] window_rsp;
  mzg_rbus_rsp_t                   model_answers[MODEL_RESPONDERS];
  int unsigned                     model_responder;
  logic          [            31:0] model_noise;

  // The model window's answer comes from one of its three responders, picked for each request,
  // and the others show random data without a ready
  always_comb begin
    for (int unsigned r = 0; r < MODEL_RESPONDERS; r++) begin
      model_answers[r] = '0;
      model_answers[r].rdata = model_noise;
      if (r == model_responder) begin
        model_answers[r] = window_rsp[2];
      end
    end
  end

  always @(posedge clk) begin
    model_noise <= $urandom;
    if (!window_req[2].valid) begin
      model_responder <= $urandom_range(MODEL_RESPONDERS - 1);
    end
  end

  mzg_regfile dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .paddr_i              (paddr),
      .psel_i               (psel),
      .penable_i            (penable),
      .pwrite_i             (pwrite),
      .pwdata_i             (pwdata),
      .pstrb_i              (pstrb),
      .pprot_i              (3'b000),
      .prdata_o             (prdata),
      .pready_o             (pready),
      .pslverr_o            (pslverr),
      .irq_o                (irq),
      .orbit_len_o          (orbit_len),
      .align_depth_o        (align_depth),
      .lane_mask_o          (lane_mask),
      .seed_thr_o           (seed_thr),
      .noise_thr_o          (noise_thr),
      .ht_thr_o             (ht_thr),
      .wp_sel_o             (wp_sel),
      .wp_mask1_o           (wp_mask1),
      .obj_split_o          (obj_split),
      .jet_seed_thr_o       (jet_seed_thr),
      .jet_pu_en_o          (jet_pu_en),
      .jet_ht_thr_o         (jet_ht_thr),
      .pu_tower_thr_o       (pu_tower_thr),
      .pu_ring_mask_o       (pu_ring_mask),
      .lane_counter_clear_o (lane_counter_clear),
      .timing_i             (timing),
      .armed_i              (1'b0),
      .orbit_count_i        ('0),
      .lane_lock_i          ('0),
      .lane_skew_i          ('0),
      .lane_skew_err_i      ('0),
      .tag_err_i            (events[0]),
      .misplaced_marker_i   (events[1]),
      .bad_frame_i          (events[2]),
      .lock_lost_i          (events[3]),
      .cluster_overflow_i   (events[4]),
      .sorter_overflow_i    ({events[14], events[5]}),
      .skew_err_i           (events[6]),
      .seal_fail_i          ({events[12], events[7]}),
      .swap_fired_i         ({events[13], events[8]}),
      .capture_done_i       (events[9]),
      .playback_done_i      (events[10]),
      .test_enable_ignored_i(events[11]),
      .jet_overflow_i       (events[15]),
      .model_corrected_i    (events[17:16]),
      .score_i              (score),
      .calib_req_o          (window_req[0]),
      .calib_rsp_i          (window_rsp[0]),
      .counters_req_o       (window_req[1]),
      .counters_rsp_i       (window_rsp[1]),
      .model_req_o          (window_req[2]),
      .model_rsp_i          (model_answers),
      .monitor_req_o        (window_req[3]),
      .monitor_rsp_i        (window_rsp[3]),
      .pileup_req_o         (window_req[4]),
      .pileup_rsp_i         (window_rsp[4])
  );

  mzg_regfile_sva u_sva (
      .clk           (clk),
      .rst_n         (rst_n),
      .paddr_i       (paddr),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .pwdata_i      (pwdata),
      .pstrb_i       (pstrb),
      .pready_i      (pready),
      .pslverr_i     (pslverr),
      .orbit_len_i   (orbit_len),
      .align_depth_i (align_depth),
      .lane_mask_i   (lane_mask),
      .seed_thr_i    (seed_thr),
      .noise_thr_i   (noise_thr),
      .ht_thr_i      (ht_thr),
      .wp_sel_i      (wp_sel),
      .wp_mask1_i    (wp_mask1),
      .obj_split_i   (obj_split),
      .jet_seed_thr_i(jet_seed_thr),
      .jet_pu_en_i   (jet_pu_en),
      .jet_ht_thr_i  (jet_ht_thr),
      .status_i      (dut.status_q),
      .status_event_i(dut.status_event),
      .irq_enable_i  (dut.irq_enable_q)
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

  // WINDOW UNITS
  // Each answers its request after one to four cycles, sometimes with an error.
  int unsigned wait_count[NUM_WINDOWS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_rsp <= '0;
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        wait_count[w] <= $urandom_range(1, 4);
      end
    end else begin
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        window_rsp[w] <= '0;
        if (window_req[w].valid && !window_rsp[w].ready) begin
          if (wait_count[w] <= 1) begin
            window_rsp[w].ready <= 1'b1;
            window_rsp[w].err <= $urandom_range(7) == 0;
            window_rsp[w].rdata <= $urandom;
            wait_count[w] <= $urandom_range(1, 4);
          end else begin
            wait_count[w] <= wait_count[w] - 1;
          end
        end
      end
    end
  end

  // EVENTS
  always @(posedge clk) begin
    events <= ($urandom_range(3) == 0) ? NUM_EVENTS'($urandom) : '0;
    for (int e = 0; e < NUM_ENSEMBLES; e++) begin
      for (int q = 0; q < NUM_QUADS; q++) begin
        score[e][q] <= '0;
      end
    end
  end

  // APB MASTER
  localparam logic [15:0] OWN_ADDRESSES[21] = '{
      16'h0000,
      16'h0008,
      16'h0010,
      16'h0014,
      16'h0018,
      16'h0030,
      16'h0034,
      16'h0070,
      16'h0074,
      16'h0078,
      16'h007C,
      16'h0080,
      16'h0084,
      16'h0088,
      16'h0090,
      16'h00A0,
      16'h00C0,
      16'h00C4,
      16'h00C8,
      16'h00CC,
      16'h00D0
  };

  function automatic logic [15:0] random_address();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 60) return OWN_ADDRESSES[$urandom_range(20)];
    if (pick < 70) return 16'h1000 + 16'(4 * $urandom_range(383));
    if (pick < 75) return 16'h2000 + 16'(4 * $urandom_range(383));
    if (pick < 82) return 16'h4000 + 16'(4 * $urandom_range(6000));
    if (pick < 85) return 16'h8000 + 16'(4 * $urandom_range(16'h1FFF));
    if (pick < 88) return 16'hA000 + 16'(4 * $urandom_range(16'h7FF));
    if (pick < 90) return 16'h0010 + 16'($urandom_range(1, 3));
    return 16'($urandom);
  endfunction

  function automatic logic [31:0] random_data(logic [15:0] addr);
    if ((addr == 16'h0010) && ($urandom_range(3) == 0)) return 32'h0000_F000;
    if ((addr == 16'h0014) && ($urandom_range(1) == 0)) return 32'($urandom_range(15));
    if ((addr == 16'h00C4) && ($urandom_range(1) == 0)) return 32'($urandom_range(15));
    if ((addr == 16'h00C8) && ($urandom_range(2) == 0)) return 32'h0000_F000;
    return $urandom;
  endfunction

  // Reset now and then, sometimes with a transfer held in its access phase
  task automatic maybe_reset();
    if ($urandom_range(49) == 0) begin
      rst_n <= 1'b0;
      repeat ($urandom_range(1, 3)) @(posedge clk);
      rst_n <= 1'b1;
    end
  endtask

  task automatic transfer();
    logic [15:0] addr;
    addr = random_address();
    paddr <= addr;
    pwdata <= random_data(addr);
    pwrite <= $urandom_range(1);
    pstrb <= ($urandom_range(9) == 0) ? 4'($urandom) : 4'hF;
    psel <= 1'b1;
    penable <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    maybe_reset();
    while (!(pready && rst_n)) begin
      @(posedge clk);
    end
    if ($urandom_range(1)) begin
      psel <= 1'b0;
      penable <= 1'b0;
      repeat ($urandom_range(1, 3)) @(posedge clk);
    end
  endtask

  // SEQUENCE
  int unsigned passed;
  int unsigned failed;

  initial begin
    rst_n = 1'b0;
    timing = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int n = 0; n < TRANSFERS; n++) begin
      transfer();
    end
    psel <= 1'b0;
    penable <= 1'b0;
    repeat (4) @(posedge clk);

    passed = u_sva.refused_count + u_sva.taken_count;
    failed = u_sva.failures;
    $display("writes and reads refused %0d, taken %0d, cycles in reset %0d", u_sva.refused_count,
             u_sva.taken_count, u_sva.reset_ready_checks);
    if (u_sva.refused_count == 0 || u_sva.taken_count == 0 || u_sva.reset_ready_checks < 10) begin
      $error("stimulus left a property without events");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "register file properties failed");
    end
    $finish;
  end

endmodule
