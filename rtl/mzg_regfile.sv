// APB4 register file with the block's own registers and bridges to the unit windows.
module mzg_regfile
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter type bus_req_t = mzg_rbus_req_t,
    parameter type bus_rsp_t = mzg_rbus_rsp_t,
    parameter type score_t = mzg_score_t,
    localparam int unsigned APB_ADDR_W = 16,
    localparam int unsigned APB_DATA_W = 32,
    localparam int unsigned APB_STRB_W = APB_DATA_W / 8,
    localparam int unsigned APB_PROT_W = 3,
    localparam int unsigned WP_SEL_W = $clog2(NUM_WP)
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_STRB_W-1:0] pstrb_i,
    input  logic [APB_PROT_W-1:0] pprot_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    output logic                  irq_o,

    // Control registers
    output logic [     TAG_W-1:0] orbit_len_o,
    output logic [WORD_IDX_W-1:0] align_depth_o,
    output logic [ NUM_LANES-1:0] lane_mask_o,
    output logic [  CAL_ET_W-1:0] seed_thr_o,
    output logic [  CAL_ET_W-1:0] noise_thr_o,
    output logic [  CAL_ET_W-1:0] ht_thr_o,
    output logic [  WP_SEL_W-1:0] wp_sel_o,
    output logic [    NUM_WP-1:0] wp_mask1_o,
    output logic [   SPLIT_W-1:0] obj_split_o,
    output logic [  CAL_ET_W-1:0] jet_seed_thr_o,
    output logic                  jet_pu_en_o,
    output logic [     SUM_W-1:0] jet_ht_thr_o,
    output logic [  RAW_ET_W-1:0] pu_tower_thr_o,
    output logic [  ETA_ROWS-1:0] pu_ring_mask_o,
    output logic                  lane_counter_clear_o,

    // Timing and lane status
    input mzg_timing_t                                timing_i,
    input logic                                       armed_i,
    input logic        [ORBIT_CNT_W-1:0]              orbit_count_i,
    input logic        [  NUM_LANES-1:0]              lane_lock_i,
    input logic        [  NUM_LANES-1:0][PHASE_W-1:0] lane_skew_i,
    input logic        [  NUM_LANES-1:0]              lane_skew_err_i,

    // Event pulses
    input logic                     tag_err_i,
    input logic                     misplaced_marker_i,
    input logic                     bad_frame_i,
    input logic                     lock_lost_i,
    input logic                     cluster_overflow_i,
    input logic [NUM_ENSEMBLES-1:0] sorter_overflow_i,      // list 0, list 1
    input logic                     skew_err_i,
    input logic [NUM_ENSEMBLES-1:0] seal_fail_i,
    input logic [NUM_ENSEMBLES-1:0] swap_fired_i,
    input logic                     capture_done_i,
    input logic                     playback_done_i,
    input logic                     test_enable_ignored_i,
    input logic                     jet_overflow_i,
    input logic [NUM_ENSEMBLES-1:0] model_corrected_i,      // store 0, store 1

    // Engine outputs for the rate counters
    input score_t score_i[NUM_ENSEMBLES][NUM_QUADS],

    // Unit windows
    output bus_req_t calib_req_o,
    input  bus_rsp_t calib_rsp_i,
    output bus_req_t counters_req_o,
    input  bus_rsp_t counters_rsp_i,
    output bus_req_t model_req_o,
    input  bus_rsp_t model_rsp_i   [MODEL_RESPONDERS],
    output bus_req_t monitor_req_o,
    input  bus_rsp_t monitor_rsp_i,
    output bus_req_t pileup_req_o,
    input  bus_rsp_t pileup_rsp_i
);

  localparam int unsigned OWN_ADDR_W = 12;
  localparam int unsigned BUS_ADDR_W = $bits(calib_req_o.addr);
  localparam int unsigned STATUS_W = 18;
  localparam int unsigned EVENT_COUNT_W = 16;
  localparam int unsigned RATE_W = 32;
  localparam int unsigned CLEAR_W = 3;
  localparam int unsigned MASK_LOW_W = 32;
  localparam int unsigned MASK_HIGH_W = NUM_LANES - MASK_LOW_W;
  localparam int unsigned SKEW_PER_WORD = APB_DATA_W / PHASE_W;
  localparam int unsigned SKEW_WORDS = NUM_LANES / SKEW_PER_WORD;
  localparam int unsigned RATE_INC_W = $clog2(NUM_QUADS + 1);
  localparam int unsigned NUM_RATES = NUM_ENSEMBLES * NUM_WP;
  localparam int unsigned LATENCY_W = 8;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4D5A_4742;
  localparam logic [APB_DATA_W-1:0] VERSION_VALUE = 32'h0001_0004;
  localparam logic [LATENCY_W-1:0] LATENCY_VALUE = LATENCY_W'(latency(CFG));
  localparam logic [LATENCY_W-1:0] ANCHOR_BASE = LATENCY_W'(latency(CFG) + FRAME_WORDS - 1);
  localparam logic [TAG_W-1:0] ORBIT_LEN_INIT = TAG_W'(ORBIT_LEN_RESET);
  localparam logic [WORD_IDX_W-1:0] ALIGN_DEPTH_INIT = WORD_IDX_W'(MAX_SKEW);

  // Own register offsets
  localparam logic [OWN_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [OWN_ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [OWN_ADDR_W-1:0] ADDR_LATENCY = 12'h008;
  localparam logic [OWN_ADDR_W-1:0] ADDR_ORBIT_LEN = 12'h010;
  localparam logic [OWN_ADDR_W-1:0] ADDR_ALIGN_DEPTH = 12'h014;
  localparam logic [OWN_ADDR_W-1:0] ADDR_TIMING_STATUS = 12'h018;
  localparam logic [OWN_ADDR_W-1:0] ADDR_CROSSING = 12'h01C;
  localparam logic [OWN_ADDR_W-1:0] ADDR_ORBIT_COUNT = 12'h020;
  localparam logic [OWN_ADDR_W-1:0] ADDR_LANE_MASK0 = 12'h030;
  localparam logic [OWN_ADDR_W-1:0] ADDR_LANE_MASK1 = 12'h034;
  localparam logic [OWN_ADDR_W-1:0] ADDR_LANE_LOCK0 = 12'h038;
  localparam logic [OWN_ADDR_W-1:0] ADDR_LANE_LOCK1 = 12'h03C;
  localparam logic [OWN_ADDR_W-1:0] ADDR_LANE_SKEW_ERR0 = 12'h040;
  localparam logic [OWN_ADDR_W-1:0] ADDR_LANE_SKEW_ERR1 = 12'h044;
  localparam logic [OWN_ADDR_W-1:0] ADDR_LANE_SKEW0 = 12'h050;
  localparam logic [OWN_ADDR_W-1:0] ADDR_SEED_THR = 12'h070;
  localparam logic [OWN_ADDR_W-1:0] ADDR_NOISE_THR = 12'h074;
  localparam logic [OWN_ADDR_W-1:0] ADDR_HT_THR = 12'h078;
  localparam logic [OWN_ADDR_W-1:0] ADDR_WP_SEL = 12'h07C;
  localparam logic [OWN_ADDR_W-1:0] ADDR_STATUS = 12'h080;
  localparam logic [OWN_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h084;
  localparam logic [OWN_ADDR_W-1:0] ADDR_TAG_ERR_COUNT = 12'h088;
  localparam logic [OWN_ADDR_W-1:0] ADDR_MISPLACED_COUNT = 12'h08C;
  localparam logic [OWN_ADDR_W-1:0] ADDR_COUNTER_CLEAR = 12'h090;
  localparam logic [OWN_ADDR_W-1:0] ADDR_RATE_COUNT0 = 12'h0A0;
  localparam logic [OWN_ADDR_W-1:0] ADDR_WP_MASK1 = 12'h0C0;
  localparam logic [OWN_ADDR_W-1:0] ADDR_OBJ_SPLIT = 12'h0C4;
  localparam logic [OWN_ADDR_W-1:0] ADDR_JET_SEED_THR = 12'h0C8;
  localparam logic [OWN_ADDR_W-1:0] ADDR_JET_PU_EN = 12'h0CC;
  localparam logic [OWN_ADDR_W-1:0] ADDR_JET_HT_THR = 12'h0D0;
  localparam logic [OWN_ADDR_W-1:0] ADDR_PU_TOWER_THR = 12'h0D4;
  localparam logic [OWN_ADDR_W-1:0] ADDR_PU_RING_MASK = 12'h0D8;

  // Window bases, upper address bits
  localparam int unsigned REGION_W = 4;
  localparam logic [REGION_W-1:0] REGION_OWN = 4'h0;
  localparam logic [REGION_W-1:0] REGION_CALIB = 4'h1;
  localparam logic [REGION_W-1:0] REGION_COUNTERS = 4'h2;
  localparam logic [REGION_W-1:0] REGION_PILEUP = 4'h3;
  localparam int unsigned MODEL_REGION_W = 2;
  localparam logic [MODEL_REGION_W-1:0] REGION_MODEL = 2'b01;  // 0x4000 to 0x7FFF
  localparam int unsigned MODEL1_REGION_W = 3;
  localparam logic [MODEL1_REGION_W-1:0] REGION_MODEL1 = 3'b101;  // 0xA000 to 0xBFFF
  localparam int unsigned BYTE_OFFSET_W = 2;
  localparam int unsigned SMALL_WINDOW_W = 10;
  localparam int unsigned MODEL_WINDOW_W = APB_ADDR_W - BYTE_OFFSET_W;  // whole byte address
  localparam int unsigned MONITOR_WINDOW_W = APB_ADDR_W - 1 - BYTE_OFFSET_W;  // 0x8000 to 0xFFFF

  // Field positions
  localparam int unsigned DEPTH_LSB = 4;  // TIMING_STATUS
  localparam int unsigned ORBIT_LSB = 16;  // TIMING_STATUS
  localparam int unsigned PHASE_LSB = 16;  // CROSSING
  localparam int unsigned CORRECTED_LSB = 16;  // STATUS, one bit a store

  // COUNTER_CLEAR bits
  localparam int unsigned CLEAR_LANE = 0;
  localparam int unsigned CLEAR_EVENTS = 1;
  localparam int unsigned CLEAR_RATES = 2;

  if (NUM_LANES % SKEW_PER_WORD != 0) begin : g_skew_check
    $error("lane skews do not fill whole LANE_SKEW words");
  end

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_OWN,
    ST_WINDOW,
    ST_ANSWER
  } state_e;

  typedef enum logic [2:0] {
    WIN_CALIB,
    WIN_COUNTERS,
    WIN_MODEL,
    WIN_MONITOR,
    WIN_PILEUP
  } window_e;

  // REGISTERS
  logic [        TAG_W-1:0]             orbit_len_q;
  logic [   WORD_IDX_W-1:0]             align_depth_q;
  logic [    NUM_LANES-1:0]             lane_mask_q;
  logic [     CAL_ET_W-1:0]             seed_thr_q;
  logic [     CAL_ET_W-1:0]             noise_thr_q;
  logic [     CAL_ET_W-1:0]             ht_thr_q;
  logic [     WP_SEL_W-1:0]             wp_sel_q;
  logic [       NUM_WP-1:0]             wp_mask1_q;
  logic [      SPLIT_W-1:0]             obj_split_q;
  logic [     CAL_ET_W-1:0]             jet_seed_thr_q;
  logic                                 jet_pu_en_q;
  logic [        SUM_W-1:0]             jet_ht_thr_q;
  logic [     RAW_ET_W-1:0]             pu_tower_thr_q;
  logic [     ETA_ROWS-1:0]             pu_ring_mask_q;
  logic [     STATUS_W-1:0]             status_q;
  logic [     STATUS_W-1:0]             irq_enable_q;
  logic [EVENT_COUNT_W-1:0]             tag_err_count_q;
  logic [EVENT_COUNT_W-1:0]             misplaced_count_q;
  logic [    NUM_RATES-1:0][RATE_W-1:0] rate_run_q;
  logic [    NUM_RATES-1:0][RATE_W-1:0] rate_count_q;

  // READ DECODE
  logic [   APB_DATA_W-1:0]             read_value;
  logic                                 read_hit;
  logic                                 write_hit;
  logic                                 value_ok;

  always_comb begin
    read_value = '0;
    read_hit   = 1'b1;
    write_hit  = 1'b0;
    value_ok   = 1'b1;
    case (paddr_i[OWN_ADDR_W-1:0])
      ADDR_ID: read_value = ID_VALUE;
      ADDR_VERSION: read_value = VERSION_VALUE;
      ADDR_LATENCY: begin
        read_value[2*LATENCY_W-1:0] = {
          ANCHOR_BASE + LATENCY_W'(timing_i.align_depth), LATENCY_VALUE
        };
      end
      ADDR_ORBIT_LEN: begin
        read_value[TAG_W-1:0] = orbit_len_q;
        write_hit = 1'b1;
        value_ok = pwdata_i[TAG_W-1:0] != '0;
      end
      ADDR_ALIGN_DEPTH: begin
        read_value[WORD_IDX_W-1:0] = align_depth_q;
        write_hit = 1'b1;
        value_ok = pwdata_i[WORD_IDX_W-1:0] <= WORD_IDX_W'(MAX_SKEW);
      end
      ADDR_TIMING_STATUS: begin
        read_value[0] = timing_i.running;
        read_value[1] = armed_i;
        read_value[DEPTH_LSB+:WORD_IDX_W] = timing_i.align_depth;
        read_value[ORBIT_LSB+:TAG_W] = timing_i.orbit_len;
      end
      ADDR_CROSSING: begin
        read_value[TAG_W-1:0] = timing_i.crossing;
        read_value[PHASE_LSB+:PHASE_W] = timing_i.phase;
      end
      ADDR_ORBIT_COUNT: read_value = orbit_count_i;
      ADDR_LANE_MASK0: begin
        read_value = lane_mask_q[MASK_LOW_W-1:0];
        write_hit  = 1'b1;
      end
      ADDR_LANE_MASK1: begin
        read_value[MASK_HIGH_W-1:0] = lane_mask_q[NUM_LANES-1:MASK_LOW_W];
        write_hit = 1'b1;
      end
      ADDR_LANE_LOCK0: read_value = lane_lock_i[MASK_LOW_W-1:0];
      ADDR_LANE_LOCK1: read_value[MASK_HIGH_W-1:0] = lane_lock_i[NUM_LANES-1:MASK_LOW_W];
      ADDR_LANE_SKEW_ERR0: read_value = lane_skew_err_i[MASK_LOW_W-1:0];
      ADDR_LANE_SKEW_ERR1: begin
        read_value[MASK_HIGH_W-1:0] = lane_skew_err_i[NUM_LANES-1:MASK_LOW_W];
      end
      ADDR_SEED_THR: begin
        read_value[CAL_ET_W-1:0] = seed_thr_q;
        write_hit = 1'b1;
      end
      ADDR_NOISE_THR: begin
        read_value[CAL_ET_W-1:0] = noise_thr_q;
        write_hit = 1'b1;
      end
      ADDR_HT_THR: begin
        read_value[CAL_ET_W-1:0] = ht_thr_q;
        write_hit = 1'b1;
      end
      ADDR_WP_SEL: begin
        read_value[WP_SEL_W-1:0] = wp_sel_q;
        write_hit = 1'b1;
      end
      ADDR_WP_MASK1: begin
        read_value[NUM_WP-1:0] = wp_mask1_q;
        write_hit = 1'b1;
      end
      ADDR_OBJ_SPLIT: begin
        read_value[SPLIT_W-1:0] = obj_split_q;
        write_hit = 1'b1;
        value_ok = pwdata_i[SPLIT_W-1:0] <= SPLIT_W'(NUM_OBJECTS);
      end
      ADDR_JET_SEED_THR: begin
        read_value[CAL_ET_W-1:0] = jet_seed_thr_q;
        write_hit = 1'b1;
        value_ok = pwdata_i[CAL_ET_W-1:0] != '0;
      end
      ADDR_JET_PU_EN: begin
        read_value[0] = jet_pu_en_q;
        write_hit = 1'b1;
      end
      ADDR_JET_HT_THR: begin
        read_value[SUM_W-1:0] = jet_ht_thr_q;
        write_hit = 1'b1;
      end
      ADDR_PU_TOWER_THR: begin
        read_value[RAW_ET_W-1:0] = pu_tower_thr_q;
        write_hit = 1'b1;
        value_ok = pwdata_i[RAW_ET_W-1:0] != '0;
      end
      ADDR_PU_RING_MASK: begin
        read_value[ETA_ROWS-1:0] = pu_ring_mask_q;
        write_hit = 1'b1;
      end
      ADDR_STATUS: begin
        read_value[STATUS_W-1:0] = status_q;
        write_hit = 1'b1;
      end
      ADDR_IRQ_ENABLE: begin
        read_value[STATUS_W-1:0] = irq_enable_q;
        write_hit = 1'b1;
      end
      ADDR_TAG_ERR_COUNT: read_value[EVENT_COUNT_W-1:0] = tag_err_count_q;
      ADDR_MISPLACED_COUNT: read_value[EVENT_COUNT_W-1:0] = misplaced_count_q;
      ADDR_COUNTER_CLEAR: write_hit = 1'b1;
      default: begin
        read_hit = 1'b0;
        for (int unsigned w = 0; w < SKEW_WORDS; w++) begin
          if (paddr_i[OWN_ADDR_W-1:0] == ADDR_LANE_SKEW0 + OWN_ADDR_W'(4 * w)) begin
            for (int unsigned i = 0; i < SKEW_PER_WORD; i++) begin
              read_value[PHASE_W*i+:PHASE_W] = lane_skew_i[SKEW_PER_WORD*w+i];
            end
            read_hit = 1'b1;
          end
        end
        for (int unsigned k = 0; k < NUM_RATES; k++) begin
          if (paddr_i[OWN_ADDR_W-1:0] == ADDR_RATE_COUNT0 + OWN_ADDR_W'(4 * k)) begin
            read_value = rate_count_q[k];
            read_hit   = 1'b1;
          end
        end
      end
    endcase
  end

  // TRANSFER DECODE
  logic    [  REGION_W-1:0] region;
  logic                     aligned;
  logic                     strobe_ok;
  logic                     own_hit;
  logic                     own_ok;
  logic                     window_hit;
  logic                     model_hit;
  window_e                  window_sel;
  logic    [BUS_ADDR_W-1:0] window_addr;

  assign region = paddr_i[APB_ADDR_W-1-:REGION_W];
  assign aligned = paddr_i[BYTE_OFFSET_W-1:0] == '0;
  assign strobe_ok = !pwrite_i || (pstrb_i == '1);
  assign own_hit = region == REGION_OWN;
  assign own_ok = aligned && strobe_ok && (pwrite_i ? (write_hit && value_ok) : read_hit);
  assign model_hit = (paddr_i[APB_ADDR_W-1-:MODEL_REGION_W] == REGION_MODEL)
      || (paddr_i[APB_ADDR_W-1-:MODEL1_REGION_W] == REGION_MODEL1);

  // The model window gets the whole word address, because the swap decodes both ensembles
  always_comb begin
    window_hit  = aligned && strobe_ok;
    window_sel  = WIN_CALIB;
    window_addr = BUS_ADDR_W'(paddr_i[BYTE_OFFSET_W+:SMALL_WINDOW_W]);
    if (model_hit) begin
      window_sel  = WIN_MODEL;
      window_addr = BUS_ADDR_W'(paddr_i[BYTE_OFFSET_W+:MODEL_WINDOW_W]);
    end else if (paddr_i[APB_ADDR_W-1]) begin
      window_sel  = WIN_MONITOR;
      window_addr = BUS_ADDR_W'(paddr_i[BYTE_OFFSET_W+:MONITOR_WINDOW_W]);
    end else if (region == REGION_CALIB) begin
      window_sel = WIN_CALIB;
    end else if (region == REGION_COUNTERS) begin
      window_sel = WIN_COUNTERS;
    end else if (region == REGION_PILEUP) begin
      window_sel = WIN_PILEUP;
    end else begin
      window_hit = 1'b0;
    end
  end

  // TRANSFER STATE
  // The transfer is taken on PSEL alone, so an access held in its ACCESS phase through reset
  // is served once reset ends. PREADY, PSLVERR and PRDATA leave from flops: an own register is
  // decoded in SETUP and answers in the first ACCESS cycle, and a window answer is registered,
  // which adds one wait state behind the unit's own.
  state_e                   state_q;
  window_e                  window_q;
  logic                     err_q;
  logic                     write_q;
  logic    [OWN_ADDR_W-1:0] offset_q;
  logic    [APB_DATA_W-1:0] rdata_q;
  logic    [APB_DATA_W-1:0] wdata_q;
  logic                     ready_q;
  logic                     req_valid_q;
  logic    [BUS_ADDR_W-1:0] req_addr_q;
  logic                     access;
  logic                     rsp_ready;
  logic                     rsp_err;
  logic    [APB_DATA_W-1:0] rsp_rdata;
  logic                     own_commit;
  logic    [   CLEAR_W-1:0] clear_arm_q;

  assign access = psel_i && penable_i;

  // WINDOW ANSWERS
  // Every unit answers from its own flops, and only the unit holding the request answers, so
  // the answers are gated by their ready and the window select and then ORed. The model
  // stores' read data comes from across the block, so no multiplexer on a unit's ready sits
  // between it and the answer register.
  localparam int unsigned MODEL_ANSWER = 4;  // first model responder
  localparam int unsigned NUM_ANSWERS = MODEL_ANSWER + MODEL_RESPONDERS;

  bus_rsp_t                        answer_rsp    [NUM_ANSWERS];
  logic     [     NUM_ANSWERS-1:0] answer_on;
  logic     [     NUM_ANSWERS-1:0] answer_taken;
  logic     [MODEL_RESPONDERS-1:0] model_answers;

  assign answer_rsp[0] = calib_rsp_i;
  assign answer_rsp[1] = counters_rsp_i;
  assign answer_rsp[2] = monitor_rsp_i;
  assign answer_rsp[3] = pileup_rsp_i;
  assign answer_on[0]  = window_q == WIN_CALIB;
  assign answer_on[1]  = window_q == WIN_COUNTERS;
  assign answer_on[2]  = window_q == WIN_MONITOR;
  assign answer_on[3]  = window_q == WIN_PILEUP;

  for (genvar r = 0; r < MODEL_RESPONDERS; r++) begin : g_model_answers
    assign answer_rsp[MODEL_ANSWER+r] = model_rsp_i[r];
    assign answer_on[MODEL_ANSWER+r]  = window_q == WIN_MODEL;
    assign model_answers[r]           = model_rsp_i[r].ready;
  end

  always_comb begin
    rsp_ready = 1'b0;
    rsp_err   = 1'b0;
    rsp_rdata = '0;
    for (int unsigned a = 0; a < NUM_ANSWERS; a++) begin
      answer_taken[a] = answer_on[a] && answer_rsp[a].ready;
      rsp_ready = rsp_ready | answer_taken[a];
      rsp_err = rsp_err | (answer_taken[a] & answer_rsp[a].err);
      rsp_rdata = rsp_rdata | (answer_rsp[a].rdata & {APB_DATA_W{answer_taken[a]}});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      window_q <= WIN_CALIB;
      err_q <= 1'b0;
      write_q <= 1'b0;
      offset_q <= '0;
      rdata_q <= '0;
      wdata_q <= '0;
      ready_q <= 1'b0;
      req_valid_q <= 1'b0;
      req_addr_q <= '0;
      clear_arm_q <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (psel_i) begin
            write_q <= pwrite_i;
            offset_q <= paddr_i[OWN_ADDR_W-1:0];
            wdata_q <= pwdata_i;
            req_addr_q <= window_addr;
            window_q <= window_sel;
            if (window_hit) begin
              state_q <= ST_WINDOW;
              req_valid_q <= 1'b1;
              err_q <= 1'b0;
              rdata_q <= '0;
            end else begin
              state_q <= ST_OWN;
              ready_q <= 1'b1;
              err_q   <= !(own_hit && own_ok);
              rdata_q <= (own_hit && own_ok && !pwrite_i) ? read_value : '0;
              if (own_hit && own_ok && pwrite_i
                  && (paddr_i[OWN_ADDR_W-1:0] == ADDR_COUNTER_CLEAR)) begin
                clear_arm_q <= pwdata_i[CLEAR_W-1:0];
              end
            end
          end
        end
        // The answer is zero until the unit answers, so it is taken in every waiting cycle
        ST_WINDOW: begin
          err_q   <= rsp_err;
          rdata_q <= rsp_rdata;
          if (rsp_ready) begin
            state_q <= ST_ANSWER;
            ready_q <= 1'b1;
            req_valid_q <= 1'b0;
          end
        end
        ST_OWN, ST_ANSWER: begin
          state_q <= ST_IDLE;
          ready_q <= 1'b0;
          err_q <= 1'b0;
          clear_arm_q <= '0;
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign pready_o   = ready_q;
  assign pslverr_o  = err_q;
  assign prdata_o   = rdata_q;
  assign own_commit = (state_q == ST_OWN) && write_q && !err_q;

  // WINDOW REQUESTS
  always_comb begin
    calib_req_o = '0;
    calib_req_o.valid = req_valid_q && (window_q == WIN_CALIB);
    calib_req_o.write = write_q;
    calib_req_o.addr = req_addr_q;
    calib_req_o.wdata = wdata_q;
    counters_req_o = calib_req_o;
    counters_req_o.valid = req_valid_q && (window_q == WIN_COUNTERS);
    model_req_o = calib_req_o;
    model_req_o.valid = req_valid_q && (window_q == WIN_MODEL);
    monitor_req_o = calib_req_o;
    monitor_req_o.valid = req_valid_q && (window_q == WIN_MONITOR);
    pileup_req_o = calib_req_o;
    pileup_req_o.valid = req_valid_q && (window_q == WIN_PILEUP);
  end

  // CONTROL REGISTER WRITES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orbit_len_q <= ORBIT_LEN_INIT;
      align_depth_q <= ALIGN_DEPTH_INIT;
      lane_mask_q <= '0;
      seed_thr_q <= CAL_ET_W'(1);
      noise_thr_q <= '0;
      ht_thr_q <= '0;
      wp_sel_q <= '0;
      wp_mask1_q <= '0;
      obj_split_q <= '0;
      jet_seed_thr_q <= CAL_ET_W'(1);
      jet_pu_en_q <= 1'b0;
      jet_ht_thr_q <= '0;
      pu_tower_thr_q <= RAW_ET_W'(1);
      pu_ring_mask_q <= '1;
      irq_enable_q <= '0;
    end else if (own_commit) begin
      case (offset_q)
        ADDR_ORBIT_LEN: orbit_len_q <= wdata_q[TAG_W-1:0];
        ADDR_ALIGN_DEPTH: align_depth_q <= wdata_q[WORD_IDX_W-1:0];
        ADDR_LANE_MASK0: lane_mask_q[MASK_LOW_W-1:0] <= wdata_q;
        ADDR_LANE_MASK1: lane_mask_q[NUM_LANES-1:MASK_LOW_W] <= wdata_q[MASK_HIGH_W-1:0];
        ADDR_SEED_THR: seed_thr_q <= wdata_q[CAL_ET_W-1:0];
        ADDR_NOISE_THR: noise_thr_q <= wdata_q[CAL_ET_W-1:0];
        ADDR_HT_THR: ht_thr_q <= wdata_q[CAL_ET_W-1:0];
        ADDR_WP_SEL: wp_sel_q <= wdata_q[WP_SEL_W-1:0];
        ADDR_WP_MASK1: wp_mask1_q <= wdata_q[NUM_WP-1:0];
        ADDR_OBJ_SPLIT: obj_split_q <= wdata_q[SPLIT_W-1:0];
        ADDR_JET_SEED_THR: jet_seed_thr_q <= wdata_q[CAL_ET_W-1:0];
        ADDR_JET_PU_EN: jet_pu_en_q <= wdata_q[0];
        ADDR_JET_HT_THR: jet_ht_thr_q <= wdata_q[SUM_W-1:0];
        ADDR_PU_TOWER_THR: pu_tower_thr_q <= wdata_q[RAW_ET_W-1:0];
        ADDR_PU_RING_MASK: pu_ring_mask_q <= wdata_q[ETA_ROWS-1:0];
        ADDR_IRQ_ENABLE: irq_enable_q <= wdata_q[STATUS_W-1:0];
        default: ;
      endcase
    end
  end

  // COUNTER CLEAR
  // The clear acts at the end of the ACCESS cycle like any other register write, so an
  // increment in that same cycle lands on the cleared value. It is decoded into clear_arm_q
  // during SETUP and is high exactly in that ACCESS cycle, so the lane counters get it from a
  // flop.
  logic [CLEAR_W-1:0] clear;

  assign clear = clear_arm_q;

  // STICKY STATUS
  logic [STATUS_W-1:0] status_event;
  logic [STATUS_W-1:0] status_clear;

  assign status_event = {
    model_corrected_i[1],
    model_corrected_i[0],
    jet_overflow_i,
    sorter_overflow_i[1],
    swap_fired_i[1],
    seal_fail_i[1],
    test_enable_ignored_i,
    playback_done_i,
    capture_done_i,
    swap_fired_i[0],
    seal_fail_i[0],
    skew_err_i,
    sorter_overflow_i[0],
    cluster_overflow_i,
    lock_lost_i,
    bad_frame_i,
    misplaced_marker_i,
    tag_err_i
  };

  // An event in the cycle of a write-one-to-clear keeps its bit set
  assign status_clear = (own_commit && (offset_q == ADDR_STATUS)) ? wdata_q[STATUS_W-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      status_q <= (status_q & ~status_clear) | status_event;
    end
  end

  assign irq_o = |(status_q & irq_enable_q);

  // EVENT COUNTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_err_count_q   <= '0;
      misplaced_count_q <= '0;
    end else if (clear[CLEAR_EVENTS]) begin
      tag_err_count_q   <= EVENT_COUNT_W'(tag_err_i);
      misplaced_count_q <= EVENT_COUNT_W'(misplaced_marker_i);
    end else begin
      if (tag_err_i && (tag_err_count_q != '1)) begin
        tag_err_count_q <= tag_err_count_q + 1'b1;
      end
      if (misplaced_marker_i && (misplaced_count_q != '1)) begin
        misplaced_count_q <= misplaced_count_q + 1'b1;
      end
    end
  end

  // RATE COUNTERS
  // Counter k counts working point k mod 4 of ensemble k/4. Both ensembles see the same
  // crossings in the same cycles, so ensemble 0's engine 0 marks the orbit start for all.
  logic                                 orbit_start;
  logic [NUM_RATES-1:0][RATE_INC_W-1:0] rate_inc;
  logic [NUM_RATES-1:0][      RATE_W:0] rate_sum;

  assign orbit_start = score_i[0][0].active && (score_i[0][0].slot == '0)
      && (score_i[0][0].tag == '0);

  always_comb begin
    for (int unsigned e = 0; e < NUM_ENSEMBLES; e++) begin
      for (int unsigned w = 0; w < NUM_WP; w++) begin
        rate_inc[NUM_WP*e+w] = '0;
        for (int unsigned q = 0; q < NUM_QUADS; q++) begin
          rate_inc[NUM_WP*e+w] = rate_inc[NUM_WP*e+w] + RATE_INC_W'(score_i[e][q].active
              && score_i[e][q].valid && !score_i[e][q].bank_invalid && score_i[e][q].wp_pass[w]);
        end
      end
    end
    for (int unsigned k = 0; k < NUM_RATES; k++) begin
      rate_sum[k] = {1'b0, rate_run_q[k]} + (RATE_W + 1)'(rate_inc[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_run_q   <= '0;
      rate_count_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NUM_RATES; k++) begin
        if (clear[CLEAR_RATES]) begin
          rate_run_q[k]   <= RATE_W'(rate_inc[k]);
          rate_count_q[k] <= '0;
        end else if (orbit_start) begin
          rate_run_q[k]   <= RATE_W'(rate_inc[k]);
          rate_count_q[k] <= rate_run_q[k];
        end else begin
          rate_run_q[k] <= rate_sum[k][RATE_W] ? '1 : rate_sum[k][RATE_W-1:0];
        end
      end
    end
  end

  // OUTPUTS
  assign orbit_len_o = orbit_len_q;
  assign align_depth_o = align_depth_q;
  assign lane_mask_o = lane_mask_q;
  assign seed_thr_o = seed_thr_q;
  assign noise_thr_o = noise_thr_q;
  assign ht_thr_o = ht_thr_q;
  assign wp_sel_o = wp_sel_q;
  assign wp_mask1_o = wp_mask1_q;
  assign obj_split_o = obj_split_q;
  assign jet_seed_thr_o = jet_seed_thr_q;
  assign jet_pu_en_o = jet_pu_en_q;
  assign jet_ht_thr_o = jet_ht_thr_q;
  assign pu_tower_thr_o = pu_tower_thr_q;
  assign pu_ring_mask_o = pu_ring_mask_q;
  assign lane_counter_clear_o = clear[CLEAR_LANE];

  logic unused_timing;
  assign unused_timing = ^{timing_i.flush, timing_i.crossing_start, timing_i.resync};

  // ASSERTIONS
  a_apb_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable_i |-> psel_i);

  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel_i && !penable_i |=> psel_i && penable_i);

  a_apb_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel_i && !pready_o |=> psel_i && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ) && $stable(
      pstrb_i
  ) && $stable(
      pprot_i
  ));

  a_apb_access_held :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready_o |=> access);

  a_apb_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready_o |-> access);

  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready_o == ((state_q == ST_OWN) || (state_q == ST_ANSWER)));

  a_window_answer_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == ST_WINDOW) && rsp_ready |=> pready_o && (pslverr_o === $past(
      rsp_err
  )) && (prdata_o === $past(
      rsp_rdata
  )));

  a_window_wait_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == ST_WINDOW) |-> (rdata_q == '0) && !err_q);

  a_window_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        calib_req_o.valid,
        counters_req_o.valid,
        model_req_o.valid,
        monitor_req_o.valid,
        pileup_req_o.valid
      }
  ));

  a_window_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid_q && !rsp_ready |=> req_valid_q && $stable(
      req_addr_q
  ) && $stable(
      write_q
  ) && $stable(
      wdata_q
  ) && $stable(
      window_q
  ));

  a_window_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == ST_WINDOW) && rsp_ready |=> !rsp_ready);

  a_calib_no_unsolicited :
  assert property (@(posedge clk) disable iff (!rst_n) calib_rsp_i.ready |-> calib_req_o.valid);

  a_counters_no_unsolicited :
  assert property (@(posedge clk) disable iff (!rst_n)
      counters_rsp_i.ready |-> counters_req_o.valid);

  a_model_no_unsolicited :
  assert property (@(posedge clk) disable iff (!rst_n) (|model_answers) |-> model_req_o.valid);

  a_model_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(model_answers));

  a_monitor_no_unsolicited :
  assert property (@(posedge clk) disable iff (!rst_n) monitor_rsp_i.ready |-> monitor_req_o.valid);

  a_pileup_no_unsolicited :
  assert property (@(posedge clk) disable iff (!rst_n) pileup_rsp_i.ready |-> pileup_req_o.valid);

  // The sampled reset is in the antecedent, because an event in the cycle reset is released
  // is lost and the disable condition is seen after the release.
  for (genvar e = 0; e < NUM_ENSEMBLES; e++) begin : g_corrected_checks
    a_model_corrected_sets_status :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && model_corrected_i[e] |=> status_q[CORRECTED_LSB+e]);
  end

  a_model_corrected_in_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_event[CORRECTED_LSB+:NUM_ENSEMBLES] == model_corrected_i);

  a_refused_write_no_effect :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready_o && pslverr_o && (state_q == ST_OWN) |=> $stable(
      orbit_len_q
  ) && $stable(
      align_depth_q
  ) && $stable(
      lane_mask_q
  ) && $stable(
      seed_thr_q
  ) && $stable(
      noise_thr_q
  ) && $stable(
      ht_thr_q
  ) && $stable(
      wp_sel_q
  ) && $stable(
      wp_mask1_q
  ) && $stable(
      obj_split_q
  ) && $stable(
      jet_seed_thr_q
  ) && $stable(
      jet_pu_en_q
  ) && $stable(
      jet_ht_thr_q
  ) && $stable(
      pu_tower_thr_q
  ) && $stable(
      pu_ring_mask_q
  ) && $stable(
      irq_enable_q
  ));

  a_refused_write_no_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      pslverr_o |-> clear == '0 && status_clear == '0);

  a_clear_in_accepted_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear != '0 |-> pready_o && !pslverr_o && own_commit);

  a_timing_registers_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      (orbit_len_q != '0) && (align_depth_q <= WORD_IDX_W'(MAX_SKEW))
      && (obj_split_q <= SPLIT_W'(NUM_OBJECTS)) && (jet_seed_thr_q != '0)
      && (pu_tower_thr_q != '0));

endmodule
