// Tower energy calibration by eta ring and ET bin, with its register window.
module mzg_calib
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter type req_t = mzg_release_t,
    parameter type rsp_t = mzg_cal_word_t,
    parameter type bus_req_t = mzg_rbus_req_t,
    parameter type bus_rsp_t = mzg_rbus_rsp_t
) (
    input  logic        clk,
    input  logic        rst_n,
    input  mzg_timing_t timing_i,
    input  req_t        release_i,
    output rsp_t        cal_o,
    input  bus_req_t    rbus_req_i,
    output bus_rsp_t    rbus_rsp_o
);

  // PARAMETERS
  localparam int unsigned LOGIC_STAGES = 3;
  localparam int unsigned STAGES = CFG.calib_stages;
  localparam int unsigned BIN_W = $clog2(NUM_BINS);
  localparam int unsigned TOWER_W = $bits(mzg_tower_t);
  localparam int unsigned PRODUCT_W = RAW_ET_W + FACTOR_W;
  localparam int unsigned QUOTIENT_W = PRODUCT_W - FACTOR_FRAC;
  localparam int unsigned BUS_ADDR_W = $bits(rbus_req_i.addr);
  localparam int unsigned BUS_DATA_W = $bits(rbus_req_i.wdata);
  localparam int unsigned EDGE_STEP = 64;
  localparam logic [FACTOR_W-1:0] FACTOR_ONE = FACTOR_W'(1 << FACTOR_FRAC);
  localparam logic [PRODUCT_W-1:0] HALF_BELOW = PRODUCT_W'((1 << (FACTOR_FRAC - 1)) - 1);
  localparam logic [RAW_ET_W-1:0] RAW_ET_MAX = '1;
  localparam logic [CAL_ET_W-1:0] CAL_ET_MAX = '1;
  localparam logic [BUS_ADDR_W-1:0] FACTOR_WORDS = BUS_ADDR_W'(ETA_ROWS * NUM_BINS);
  localparam logic [BUS_ADDR_W-1:0] EDGE_BASE = BUS_ADDR_W'('h200);
  localparam logic [BUS_ADDR_W-1:0] EDGE_END = EDGE_BASE + BUS_ADDR_W'(NUM_EDGES);
  localparam int unsigned RELEASE_OFFSET = release_offset(CFG);
  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(FRAME_WORDS - 1);

  if (STAGES < LOGIC_STAGES) begin : g_stage_check
    $error("mzg_calib needs at least %0d stages, calib_stages is %0d", LOGIC_STAGES, STAGES);
  end
  if (RELEASE_OFFSET < 1) begin : g_release_check
    $error("mzg_calib counts to the release of word 8 and needs a release offset of at least 1");
  end

  typedef struct packed {
    logic [WORD_IDX_W-1:0] word;
    logic [TAG_W-1:0]      tag;
    logic [NUM_LANES-1:0]  lane_good;
    logic                  unlocked;
    logic                  bad_frame;
  } side_t;

  typedef struct packed {
    logic                factor;  // factor entry, else an edge
    logic [ETA_W-1:0]    ring;
    logic [BIN_W-1:0]    index;   // bin or edge number
    logic [FACTOR_W-1:0] value;
  } entry_t;

  typedef mzg_tower_t [NUM_QUADS-1:0][ETA_ROWS-1:0] raw_grid_t;
  typedef mzg_ctower_t [NUM_QUADS-1:0][ETA_ROWS-1:0] cal_grid_t;

  // TABLE STATE
  logic [  ETA_ROWS-1:0][NUM_BINS-1:0][FACTOR_W-1:0] factor_q;
  logic [ NUM_EDGES-1:0][RAW_ET_W-1:0]               edge_q;

  // REGISTER WINDOW
  logic                                              bus_ready_q;
  logic                                              bus_err_q;
  logic [BUS_DATA_W-1:0]                             bus_rdata_q;
  logic                                              bus_access;
  logic                                              bus_mapped;
  logic                                              bus_factor_hit;
  logic                                              bus_edge_hit;
  logic [     ETA_W-1:0]                             bus_ring;
  logic [     BIN_W-1:0]                             bus_bin;
  logic [     BIN_W-1:0]                             bus_edge;
  logic [BUS_DATA_W-1:0]                             bus_rdata;
  logic                                              hold_take;
  logic                                              hold_room;
  logic                                              hold_load;
  logic                                              hold_apply;
  entry_t                                            hold_write;
  entry_t                                            hold_entry;
  logic [     TAG_W-1:0]                             hold_crossing;

  // A mapped write waits while the entry is full. It is taken in the cycle the entry is applied,
  // so its answer comes one cycle after the table changes. Valid stays high in the cycle that
  // carries ready, so nothing is taken in that cycle.
  assign bus_factor_hit = rbus_req_i.addr < FACTOR_WORDS;
  assign bus_edge_hit = (rbus_req_i.addr >= EDGE_BASE) && (rbus_req_i.addr < EDGE_END);
  assign bus_mapped = bus_factor_hit || bus_edge_hit;
  assign bus_ring = rbus_req_i.addr[BIN_W+:ETA_W];
  assign bus_bin = rbus_req_i.addr[BIN_W-1:0];
  assign bus_edge = rbus_req_i.addr[BIN_W-1:0];
  assign hold_take = rbus_req_i.valid && !bus_ready_q && rbus_req_i.write && bus_mapped;
  assign bus_access = rbus_req_i.valid && !bus_ready_q && (!hold_take || hold_room);

  always_comb begin
    bus_rdata = '0;
    for (int unsigned r = 0; r < ETA_ROWS; r++) begin
      if (bus_factor_hit && bus_ring == ETA_W'(r)) begin
        bus_rdata[FACTOR_W-1:0] = factor_q[r][bus_bin];
      end
    end
    for (int unsigned i = 0; i < NUM_EDGES; i++) begin
      if (bus_edge_hit && bus_edge == BIN_W'(i)) begin
        bus_rdata[RAW_ET_W-1:0] = edge_q[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_ready_q <= 1'b0;
      bus_err_q   <= 1'b0;
      bus_rdata_q <= '0;
    end else begin
      bus_ready_q <= bus_access;
      bus_err_q   <= bus_access && !bus_mapped;
      bus_rdata_q <= (bus_access && !rbus_req_i.write) ? bus_rdata : '0;
    end
  end

  always_comb begin
    rbus_rsp_o       = '0;
    rbus_rsp_o.ready = bus_ready_q;
    rbus_rsp_o.err   = bus_err_q;
    rbus_rsp_o.rdata = bus_rdata_q;
  end

  // HOLDING ENTRY
  assign hold_load = hold_take && bus_access;
  assign hold_write = '{
      factor: bus_factor_hit,
      ring: bus_ring,
      index: bus_bin,
      value: rbus_req_i.wdata[FACTOR_W-1:0]
  };

  // The entry is applied in the cycle that releases word 8 of the crossing current when it
  // took effect, so the last factor read of that crossing still sees the old table.
  mzg_hold_entry #(
      .CFG      (CFG),
      .entry_t  (entry_t),
      .APPLY_LAG(0)
  ) u_hold (
      .clk       (clk),
      .rst_n     (rst_n),
      .timing_i  (timing_i),
      .take_i    (hold_load),
      .entry_i   (hold_write),
      .room_o    (hold_room),
      .apply_o   (hold_apply),
      .entry_o   (hold_entry),
      .crossing_o(hold_crossing)
  );

  // Factor table and edges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned r = 0; r < ETA_ROWS; r++) begin
        for (int unsigned b = 0; b < NUM_BINS; b++) begin
          factor_q[r][b] <= FACTOR_ONE;
        end
      end
      for (int unsigned i = 0; i < NUM_EDGES; i++) begin
        edge_q[i] <= RAW_ET_W'(EDGE_STEP * (i + 1'b1));
      end
    end else if (hold_apply) begin
      for (int unsigned r = 0; r < ETA_ROWS; r++) begin
        if (hold_entry.factor && hold_entry.ring == ETA_W'(r)) begin
          factor_q[r][hold_entry.index] <= hold_entry.value;
        end
      end
      for (int unsigned i = 0; i < NUM_EDGES; i++) begin
        if (!hold_entry.factor && hold_entry.index == BIN_W'(i)) begin
          edge_q[i] <= hold_entry.value[RAW_ET_W-1:0];
        end
      end
    end
  end

  // STAGE 1: UNPACK AND BIN
  // The edges are read here, the factors one stage later.
  function automatic logic [BIN_W-1:0] et_bin(logic [RAW_ET_W-1:0] et,
                                              logic [NUM_EDGES-1:0][RAW_ET_W-1:0] edges);
    logic [BIN_W-1:0] count;
    count = '0;
    for (int unsigned i = 0; i < NUM_EDGES; i++) begin
      count = count + BIN_W'(edges[i] <= et);
    end
    return count;
  endfunction

  raw_grid_t in_tower;
  raw_grid_t s1_tower_q;
  logic [NUM_QUADS-1:0][ETA_ROWS-1:0][BIN_W-1:0] s1_bin_q;
  logic s1_valid_q;
  side_t s1_side_q;

  always_comb begin
    for (int unsigned q = 0; q < NUM_QUADS; q++) begin
      for (int unsigned eta = 0; eta < ETA_ROWS; eta++) begin
        in_tower[q][eta] = release_i.data[LANES_PER_QUAD*q+eta/2][TOWER_W*(eta%2)+:TOWER_W];
        if (release_i.word >= WORD_IDX_W'(TOWER_WORDS)) begin
          in_tower[q][eta] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < NUM_QUADS; q++) begin
      for (int unsigned eta = 0; eta < ETA_ROWS; eta++) begin
        s1_bin_q[q][eta] <= et_bin(in_tower[q][eta].et, edge_q);
      end
    end
    s1_tower_q          <= in_tower;
    s1_side_q.word      <= release_i.word;
    s1_side_q.tag       <= release_i.tag;
    s1_side_q.lane_good <= release_i.lane_good;
    s1_side_q.unlocked  <= release_i.unlocked;
    s1_side_q.bad_frame <= release_i.bad_frame;
  end

  // STAGE 2: FACTOR SELECT AND PRODUCT
  typedef struct packed {
    logic [QUAL_W-1:0]    quality;
    logic                 fine_grain;
    logic [HAD_W-1:0]     had;
    logic                 raw_max;      // raw ET at full scale
    logic [PRODUCT_W-1:0] raw_product;
  } product_t;

  typedef product_t [NUM_QUADS-1:0][ETA_ROWS-1:0] product_grid_t;

  product_grid_t s2_product_q;
  logic s2_valid_q;
  side_t s2_side_q;

  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < NUM_QUADS; q++) begin
      for (int unsigned eta = 0; eta < ETA_ROWS; eta++) begin
        s2_product_q[q][eta].quality <= s1_tower_q[q][eta].quality;
        s2_product_q[q][eta].fine_grain <= s1_tower_q[q][eta].fine_grain;
        s2_product_q[q][eta].had <= s1_tower_q[q][eta].had;
        s2_product_q[q][eta].raw_max <= (s1_tower_q[q][eta].et == RAW_ET_MAX);
        s2_product_q[q][eta].raw_product <= PRODUCT_W'(s1_tower_q[q][eta].et)
            * PRODUCT_W'(factor_q[eta][s1_bin_q[q][eta]]);
      end
    end
    s2_side_q <= s1_side_q;
  end

  // STAGE 3: ROUNDING AND SATURATION
  // A raw ET at full scale saturates whatever its factor.
  function automatic logic [CAL_ET_W-1:0] round_saturate(logic [PRODUCT_W-1:0] product,
                                                         logic raw_max);
    logic [QUOTIENT_W-1:0] quotient;
    // Adding half minus one plus the quotient LSB rounds ties to even in one carry chain.
    quotient = QUOTIENT_W'((product + HALF_BELOW + PRODUCT_W'(product[FACTOR_FRAC])) >> FACTOR_FRAC);
    if (raw_max || quotient > QUOTIENT_W'(CAL_ET_MAX)) begin
      return CAL_ET_MAX;
    end
    return quotient[CAL_ET_W-1:0];
  endfunction

  cal_grid_t s3_tower_q;
  logic      s3_valid_q;
  side_t     s3_side_q;

  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < NUM_QUADS; q++) begin
      for (int unsigned eta = 0; eta < ETA_ROWS; eta++) begin
        s3_tower_q[q][eta].quality <= s2_product_q[q][eta].quality;
        s3_tower_q[q][eta].fine_grain <= s2_product_q[q][eta].fine_grain;
        s3_tower_q[q][eta].had <= s2_product_q[q][eta].had;
        s3_tower_q[q][eta].et <= round_saturate(
            s2_product_q[q][eta].raw_product, s2_product_q[q][eta].raw_max
        );
      end
    end
    s3_side_q <= s2_side_q;
  end

  // VALID PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= release_i.valid && !timing_i.flush;
      s2_valid_q <= s1_valid_q && !timing_i.flush;
      s3_valid_q <= s2_valid_q && !timing_i.flush;
    end
  end

  // PADDING STAGES
  logic      [STAGES:LOGIC_STAGES] pad_valid_q;
  cal_grid_t [STAGES:LOGIC_STAGES] pad_tower_q;
  side_t     [STAGES:LOGIC_STAGES] pad_side_q;

  assign pad_valid_q[LOGIC_STAGES] = s3_valid_q;
  assign pad_tower_q[LOGIC_STAGES] = s3_tower_q;
  assign pad_side_q[LOGIC_STAGES]  = s3_side_q;

  for (genvar s = LOGIC_STAGES + 1; s <= STAGES; s++) begin : g_pad
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pad_valid_q[s] <= 1'b0;
      end else begin
        pad_valid_q[s] <= pad_valid_q[s-1] && !timing_i.flush;
      end
    end

    always_ff @(posedge clk) begin
      pad_tower_q[s] <= pad_tower_q[s-1];
      pad_side_q[s]  <= pad_side_q[s-1];
    end
  end

  // OUTPUT
  always_comb begin
    cal_o           = '0;
    cal_o.valid     = pad_valid_q[STAGES];
    cal_o.word      = pad_side_q[STAGES].word;
    cal_o.tag       = pad_side_q[STAGES].tag;
    cal_o.towers    = pad_tower_q[STAGES];
    cal_o.lane_good = pad_side_q[STAGES].lane_good;
    cal_o.unlocked  = pad_side_q[STAGES].unlocked;
    cal_o.bad_frame = pad_side_q[STAGES].bad_frame;
  end

  // ASSERTIONS
  // verilog_format: off
  default disable iff (!rst_n);

  a_bus_ready_pulse :
  assert property (@(posedge clk) bus_ready_q |=> !bus_ready_q)
  else $error("calibration window answered two cycles in a row");

  a_bus_answer_next :
  assert property (@(posedge clk)
      rbus_req_i.valid && !bus_ready_q && (!hold_take || hold_room) |=> bus_ready_q)
  else $error("calibration window did not answer in the cycle after the request");

  a_write_waits_for_entry :
  assert property (@(posedge clk)
      hold_take && !hold_room && !bus_ready_q |=> !bus_ready_q && rbus_req_i.valid)
  else $error("a table write was answered while the holding entry was full");

  a_apply_at_word8 :
  assert property (@(posedge clk)
      hold_apply && timing_i.running && !timing_i.flush
      |-> release_i.valid && release_i.word == LAST_WORD && release_i.tag == hold_crossing)
  else $error("holding entry applied away from the last word of its crossing");

  a_word_range :
  assert property (@(posedge clk)
      cal_o.valid |-> cal_o.word < WORD_IDX_W'(FRAME_WORDS))
  else $error("calibrated word index out of range");

  a_stage_count :
  assert property (@(posedge clk)
      release_i.valid && !timing_i.flush ##1 !timing_i.flush [* STAGES - 1]
      |=> cal_o.valid && cal_o.tag == $past(release_i.tag, STAGES)
      && cal_o.word == $past(release_i.word, STAGES))
  else $error("calibrated word did not leave after the configured stage count");

  a_word8_towers_zero :
  assert property (@(posedge clk)
      cal_o.valid && cal_o.word >= WORD_IDX_W'(TOWER_WORDS) |-> cal_o.towers == '0)
  else $error("status word carries towers");

endmodule
