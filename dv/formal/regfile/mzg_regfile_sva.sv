// APB handshake and refusal properties of the register file.
module mzg_regfile_sva
  import mzg_pkg::*;
#(
    localparam int unsigned WP_SEL_W = $clog2(NUM_WP),
    localparam int unsigned STATUS_W = 18
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [          15:0] paddr_i,
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [          31:0] pwdata_i,
    input logic [           3:0] pstrb_i,
    input logic                  pready_i,
    input logic                  pslverr_i,
    input logic [     TAG_W-1:0] orbit_len_i,
    input logic [WORD_IDX_W-1:0] align_depth_i,
    input logic [ NUM_LANES-1:0] lane_mask_i,
    input logic [  CAL_ET_W-1:0] seed_thr_i,
    input logic [  CAL_ET_W-1:0] noise_thr_i,
    input logic [  CAL_ET_W-1:0] ht_thr_i,
    input logic [  WP_SEL_W-1:0] wp_sel_i,
    input logic [    NUM_WP-1:0] wp_mask1_i,
    input logic [   SPLIT_W-1:0] obj_split_i,
    input logic [  CAL_ET_W-1:0] jet_seed_thr_i,
    input logic                  jet_pu_en_i,
    input logic [     SUM_W-1:0] jet_ht_thr_i,
    input logic [  STATUS_W-1:0] status_i,        // register file internal
    input logic [  STATUS_W-1:0] status_event_i,  // register file internal
    input logic [  STATUS_W-1:0] irq_enable_i     // register file internal
);

  localparam logic [15:0] ADDR_ORBIT_LEN = 16'h0010;
  localparam logic [15:0] ADDR_ALIGN_DEPTH = 16'h0014;
  localparam logic [15:0] ADDR_SEED_THR = 16'h0070;
  localparam logic [15:0] ADDR_WP_SEL = 16'h007C;
  localparam logic [15:0] ADDR_WP_MASK1 = 16'h00C0;
  localparam logic [15:0] ADDR_OBJ_SPLIT = 16'h00C4;
  localparam logic [15:0] ADDR_JET_SEED_THR = 16'h00C8;
  localparam logic [15:0] ADDR_JET_PU_EN = 16'h00CC;
  localparam logic [15:0] ADDR_JET_HT_THR = 16'h00D0;

  typedef struct packed {
    logic [TAG_W-1:0]      orbit_len;
    logic [WORD_IDX_W-1:0] align_depth;
    logic [NUM_LANES-1:0]  lane_mask;
    logic [CAL_ET_W-1:0]   seed_thr;
    logic [CAL_ET_W-1:0]   noise_thr;
    logic [CAL_ET_W-1:0]   ht_thr;
    logic [WP_SEL_W-1:0]   wp_sel;
    logic [NUM_WP-1:0]     wp_mask1;
    logic [SPLIT_W-1:0]    obj_split;
    logic [CAL_ET_W-1:0]   jet_seed_thr;
    logic                  jet_pu_en;
    logic [SUM_W-1:0]      jet_ht_thr;
    logic [STATUS_W-1:0]   irq_enable;
  } controls_t;

  controls_t controls;

  assign controls = '{
          orbit_len: orbit_len_i,
          align_depth: align_depth_i,
          lane_mask: lane_mask_i,
          seed_thr: seed_thr_i,
          noise_thr: noise_thr_i,
          ht_thr: ht_thr_i,
          wp_sel: wp_sel_i,
          wp_mask1: wp_mask1_i,
          obj_split: obj_split_i,
          jet_seed_thr: jet_seed_thr_i,
          jet_pu_en: jet_pu_en_i,
          jet_ht_thr: jet_ht_thr_i,
          irq_enable: irq_enable_i
      };

  // COMPLETED TRANSFERS
  logic refused_write;
  logic taken_write;

  assign refused_write = pready_i && pslverr_i && pwrite_i;
  assign taken_write   = pready_i && !pslverr_i && pwrite_i;

  // PREVIOUS CYCLE
  logic                     past_ok_q;
  logic                     refused_q;
  logic                     taken_q;
  logic      [        15:0] addr_q;
  logic      [        31:0] wdata_q;
  controls_t                controls_q;
  logic      [STATUS_W-1:0] status_q;
  logic      [STATUS_W-1:0] event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_ok_q <= 1'b0;
      refused_q <= 1'b0;
      taken_q   <= 1'b0;
    end else begin
      past_ok_q <= 1'b1;
      refused_q <= refused_write;
      taken_q   <= taken_write;
    end
  end

  always_ff @(posedge clk) begin
    addr_q     <= paddr_i;
    wdata_q    <= pwdata_i;
    controls_q <= controls;
    status_q   <= status_i;
    event_q    <= status_event_i;
  end

  logic keeps_all;
  logic write_landed;
  logic zero_orbit;
  logic deep_align;
  logic big_split;
  logic zero_jet_seed;

  assign keeps_all = (controls == controls_q) && (status_i == (status_q | event_q));
  assign write_landed = (addr_q == ADDR_ORBIT_LEN) ? orbit_len_i == wdata_q[TAG_W-1:0] :
      (addr_q == ADDR_ALIGN_DEPTH) ? align_depth_i == wdata_q[WORD_IDX_W-1:0] :
      (addr_q == ADDR_SEED_THR) ? seed_thr_i == wdata_q[CAL_ET_W-1:0] :
      (addr_q == ADDR_WP_SEL) ? wp_sel_i == wdata_q[WP_SEL_W-1:0] :
      (addr_q == ADDR_WP_MASK1) ? wp_mask1_i == wdata_q[NUM_WP-1:0] :
      (addr_q == ADDR_OBJ_SPLIT) ? obj_split_i == wdata_q[SPLIT_W-1:0] :
      (addr_q == ADDR_JET_SEED_THR) ? jet_seed_thr_i == wdata_q[CAL_ET_W-1:0] :
      (addr_q == ADDR_JET_PU_EN) ? jet_pu_en_i == wdata_q[0] :
      (addr_q == ADDR_JET_HT_THR) ? jet_ht_thr_i == wdata_q[SUM_W-1:0] : 1'b1;
  assign zero_orbit = (paddr_i == ADDR_ORBIT_LEN) && (pwdata_i[TAG_W-1:0] == '0);
  assign deep_align = (paddr_i == ADDR_ALIGN_DEPTH) &&
      (pwdata_i[WORD_IDX_W-1:0] > WORD_IDX_W'(MAX_SKEW));
  assign big_split = (paddr_i == ADDR_OBJ_SPLIT) &&
      (pwdata_i[SPLIT_W-1:0] > SPLIT_W'(NUM_OBJECTS));
  assign zero_jet_seed = (paddr_i == ADDR_JET_SEED_THR) && (pwdata_i[CAL_ET_W-1:0] == '0);

  // ASSERTIONS
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      assert (!pready_i);
    end else begin
      assert (!pready_i || (psel_i && penable_i));
      assert (!pslverr_i || pready_i);
      assert (!(pready_i && pwrite_i && (pstrb_i != '1)) || pslverr_i);
      assert (!(pready_i && (paddr_i[1:0] != '0)) || pslverr_i);
      assert (!(pready_i && pwrite_i && (zero_orbit || deep_align || big_split || zero_jet_seed))
              || pslverr_i);
      assert (obj_split_i <= SPLIT_W'(NUM_OBJECTS));
      assert (jet_seed_thr_i != '0);
      if (past_ok_q && refused_q) begin
        assert (keeps_all);
      end
      if (past_ok_q && taken_q) begin
        assert (write_landed);
      end
    end
  end
`else
  int unsigned failures = 0;
  int unsigned refused_count = 0;
  int unsigned taken_count = 0;
  int unsigned reset_ready_checks = 0;

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready_i)
  else begin
    failures++;
    $error("a_ready_low_in_reset");
  end

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready_i |-> psel_i && penable_i)
  else begin
    failures++;
    $error("a_ready_in_access");
  end

  a_err_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr_i |-> pready_i)
  else begin
    failures++;
    $error("a_err_with_ready");
  end

  a_partial_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready_i && pwrite_i && (pstrb_i != '1) |-> pslverr_i)
  else begin
    failures++;
    $error("a_partial_write_refused");
  end

  a_unaligned_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready_i && (paddr_i[1:0] != '0) |-> pslverr_i)
  else begin
    failures++;
    $error("a_unaligned_refused");
  end

  a_bad_value_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready_i && pwrite_i && (zero_orbit || deep_align || big_split || zero_jet_seed)
      |-> pslverr_i)
  else begin
    failures++;
    $error("a_bad_value_refused");
  end

  a_refused_write_keeps :
  assert property (@(posedge clk) disable iff (!rst_n) refused_write |=> keeps_all)
  else begin
    failures++;
    $error("a_refused_write_keeps");
  end

  a_taken_write_lands :
  assert property (@(posedge clk) disable iff (!rst_n) taken_write |=> write_landed)
  else begin
    failures++;
    $error("a_taken_write_lands");
  end

  always_ff @(posedge clk) begin
    reset_ready_checks <= reset_ready_checks + 32'(!rst_n);
    if (rst_n) begin
      refused_count <= refused_count + 32'(refused_write);
      taken_count   <= taken_count + 32'(taken_write);
    end
  end
`endif

endmodule
