// Proof wrapper of the register file's APB side.
module fv_regfile
  import mzg_pkg::*;
#(
    localparam int unsigned WP_SEL_W = $clog2(NUM_WP)
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic          [           15:0]              paddr,
    input logic                                         psel,
    input logic                                         penable,
    input logic                                         pwrite,
    input logic          [           31:0]              pwdata,
    input logic          [            3:0]              pstrb,
    input logic          [            2:0]              pprot,
    input mzg_timing_t                                  timing,
    input logic                                         armed,
    input logic          [ORBIT_CNT_W-1:0]              orbit_count,
    input logic          [  NUM_LANES-1:0]              lane_lock,
    input logic          [  NUM_LANES-1:0][PHASE_W-1:0] lane_skew,
    input logic          [  NUM_LANES-1:0]              lane_skew_err,
    input logic          [           17:0]              events,
    input mzg_score_t    [  NUM_QUADS-1:0]              score,
    input mzg_score_t    [  NUM_QUADS-1:0]              score1,
    input mzg_rbus_rsp_t                                calib_rsp,
    input mzg_rbus_rsp_t                                counters_rsp,
    input mzg_rbus_rsp_t                                model_rsp_0,
    input mzg_rbus_rsp_t                                model_rsp_1,
    input mzg_rbus_rsp_t                                model_rsp_2,
    input mzg_rbus_rsp_t                                monitor_rsp,
    input mzg_rbus_rsp_t                                pileup_rsp
);

  logic          [          31:0] prdata;
  logic                           pready;
  logic                           pslverr;
  logic                           irq;
  logic          [     TAG_W-1:0] orbit_len;
  logic          [WORD_IDX_W-1:0] align_depth;
  logic          [ NUM_LANES-1:0] lane_mask;
  logic          [  CAL_ET_W-1:0] seed_thr;
  logic          [  CAL_ET_W-1:0] noise_thr;
  logic          [  CAL_ET_W-1:0] ht_thr;
  logic          [  WP_SEL_W-1:0] wp_sel;
  logic          [    NUM_WP-1:0] wp_mask1;
  logic          [   SPLIT_W-1:0] obj_split;
  logic          [  CAL_ET_W-1:0] jet_seed_thr;
  logic                           jet_pu_en;
  logic          [     SUM_W-1:0] jet_ht_thr;
  logic          [  RAW_ET_W-1:0] pu_tower_thr;
  logic          [  ETA_ROWS-1:0] pu_ring_mask;
  logic                           lane_counter_clear;
  mzg_rbus_req_t                  calib_req;
  mzg_rbus_req_t                  counters_req;
  mzg_rbus_req_t                  model_req;
  mzg_rbus_rsp_t                  model_rsp       [MODEL_RESPONDERS];

  assign model_rsp[0] = model_rsp_0;
  assign model_rsp[1] = model_rsp_1;
  assign model_rsp[2] = model_rsp_2;
  mzg_rbus_req_t                  monitor_req;
  mzg_rbus_req_t                  pileup_req;
  mzg_score_t                     score_in           [NUM_ENSEMBLES][NUM_QUADS];

  always_comb begin
    for (int q = 0; q < NUM_QUADS; q++) begin
      score_in[0][q] = score[q];
      score_in[1][q] = score1[q];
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
      .pprot_i              (pprot),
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
      .armed_i              (armed),
      .orbit_count_i        (orbit_count),
      .lane_lock_i          (lane_lock),
      .lane_skew_i          (lane_skew),
      .lane_skew_err_i      (lane_skew_err),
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
      .score_i              (score_in),
      .calib_req_o          (calib_req),
      .calib_rsp_i          (calib_rsp),
      .counters_req_o       (counters_req),
      .counters_rsp_i       (counters_rsp),
      .model_req_o          (model_req),
      .model_rsp_i          (model_rsp),
      .monitor_req_o        (monitor_req),
      .monitor_rsp_i        (monitor_rsp),
      .pileup_req_o         (pileup_req),
      .pileup_rsp_i         (pileup_rsp)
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

  // RESET
  // Reset starts low and may return at any later cycle.
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // APB MASTER
  // Setup is followed by access, and the transfer holds still until PREADY. The master knows
  // nothing of reset, so these hold through it.
  logic        setup_q;
  logic        waiting_q;
  logic [15:0] paddr_q;
  logic        pwrite_q;
  logic [31:0] pwdata_q;
  logic [ 3:0] pstrb_q;

  always_ff @(posedge clk) begin
    setup_q   <= !init_q && psel && !penable;
    waiting_q <= !init_q && psel && penable && !pready;
    paddr_q   <= paddr;
    pwrite_q  <= pwrite;
    pwdata_q  <= pwdata;
    pstrb_q   <= pstrb;
  end

  always_comb begin
    assume (!penable || psel);
    if (setup_q || waiting_q) begin
      assume (psel && penable);
      assume (paddr == paddr_q && pwrite == pwrite_q && pwdata == pwdata_q && pstrb == pstrb_q);
    end else begin
      assume (!penable);
    end

    // Windows answer only a request on their own bus
    assume (!calib_rsp.ready || calib_req.valid);
    assume (!counters_rsp.ready || counters_req.valid);
    assume (!(model_rsp_0.ready && model_rsp_1.ready) && !(model_rsp_0.ready && model_rsp_2.ready)
            && !(model_rsp_1.ready && model_rsp_2.ready));
    assume (!model_rsp_0.ready || model_req.valid);
    assume (!model_rsp_1.ready || model_req.valid);
    assume (!model_rsp_2.ready || model_req.valid);
    assume (!monitor_rsp.ready || monitor_req.valid);
    assume (!pileup_rsp.ready || pileup_req.valid);
  end

  // INDUCTION HELPERS
  // A transfer taken by the register file is the one the master still holds. The state and
  // window codes follow the order of the register file's enumerations.
  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_OWN = 2'd1;
  localparam logic [1:0] STATE_WINDOW = 2'd2;
  localparam logic [1:0] STATE_ANSWER = 2'd3;
  localparam logic [1:0] WINDOW_MODEL = 2'd2;
  localparam logic [1:0] WINDOW_MONITOR = 2'd3;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (dut.state_q != STATE_IDLE) begin
        assert (setup_q || waiting_q);
      end
      if (dut.state_q == STATE_OWN) begin
        assert (!dut.window_hit);
        assert (dut.err_q == !(dut.own_hit && dut.own_ok));
      end
      if (dut.state_q == STATE_WINDOW) begin
        assert ((dut.rdata_q == '0) && !dut.err_q);
        assert (dut.window_hit && (dut.window_q == dut.window_sel));
        assert (dut.req_valid_q);
        assert ((paddr[1:0] == '0) && (!pwrite || (pstrb == '1)));
      end
      if (dut.state_q == STATE_ANSWER) begin
        assert (dut.window_hit && (dut.window_q == dut.window_sel));
        assert (!dut.req_valid_q);
      end
      assert (dut.ready_q == ((dut.state_q == STATE_OWN) || (dut.state_q == STATE_ANSWER)));
      if (!dut.ready_q) begin
        assert (!dut.err_q && (dut.clear_arm_q == '0));
      end
      // Both model regions reach the model window with the whole word address, and nothing
      // else does
      if (dut.req_valid_q) begin
        assert ((dut.window_q == WINDOW_MODEL) == ((paddr[15:14] == 2'b01)
                                                   || (paddr[15:13] == 3'b101)));
        assert ((dut.window_q != WINDOW_MODEL) || (dut.req_addr_q == paddr[15:2]));
        assert ((dut.window_q != WINDOW_MONITOR) || (paddr[15] && (paddr[15:13] != 3'b101)));
      end
      if (dut.state_q != STATE_IDLE) begin
        assert (dut.offset_q == paddr[11:0]);
        assert (dut.write_q == pwrite);
        assert (dut.wdata_q == pwdata);
      end else begin
        assert (!dut.req_valid_q);
      end
    end
  end

  // MODEL WINDOW ANSWER
  // The answer of the one model responder that is ready reaches the APB side in the next cycle
  logic        model_answered_q;
  logic        model_err_q;
  logic [31:0] model_rdata_q;

  always_ff @(posedge clk) begin
    model_answered_q <= rst_n && (dut.state_q == STATE_WINDOW) && (dut.window_q == WINDOW_MODEL) &&
        (model_rsp_0.ready || model_rsp_1.ready || model_rsp_2.ready);
    model_err_q <= model_rsp_0.ready ? model_rsp_0.err :
        model_rsp_1.ready ? model_rsp_1.err : model_rsp_2.err;
    model_rdata_q <= model_rsp_0.ready ? model_rsp_0.rdata :
        model_rsp_1.ready ? model_rsp_1.rdata : model_rsp_2.rdata;
    if (rst_n && model_answered_q) begin
      assert (pready && (pslverr == model_err_q) && (prdata == model_rdata_q));
    end
  end

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (pready && pslverr && pwrite);
      cover (pready && !pslverr && pwrite && (paddr == 16'h0010));
      cover (pready && $past(model_rsp_0.ready));
      cover (pready && $past(model_rsp_2.ready) && $past(model_rsp_0.rdata != '0));
      cover (pready && $past(model_rsp_1.ready) && (paddr[15:13] == 3'b101));
      cover (pready && !pslverr && pwrite && (paddr == 16'h00C4) && (pwdata[3:0] == 4'd12));
      cover (pready && pslverr && pwrite && (paddr == 16'h00C8) && (pstrb == '1));
      cover (pready && $past(monitor_rsp.ready));
      cover (pready && u_sva.past_ok_q && !$past(rst_n, 2));
    end
  end

endmodule
