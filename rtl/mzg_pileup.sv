// Pileup density estimate of each crossing, its bin and ring offsets, with its register window.
module mzg_pileup
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter type req_t = mzg_release_t,
    parameter type rsp_t = mzg_pileup_t,
    parameter type est_t = mzg_pu_est_t,
    parameter type bus_req_t = mzg_rbus_req_t,
    parameter type bus_rsp_t = mzg_rbus_rsp_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  mzg_timing_t                timing_i,
    input  req_t                       release_i,
    input  logic        [RAW_ET_W-1:0] tower_thr_i,
    input  logic        [ETA_ROWS-1:0] ring_mask_i,
    output rsp_t                       pileup_o,
    output est_t                       estimate_o,
    input  bus_req_t                   rbus_req_i,
    output bus_rsp_t                   rbus_rsp_o
);

  // PARAMETERS
  localparam int unsigned LOGIC_STAGES = 2;
  localparam int unsigned RELEASE_OFFSET = release_offset(CFG);
  localparam int unsigned EVENT_DELAY = CFG.calib_stages + CFG.subtract_stages + CFG.cluster_stages;
  localparam int unsigned READY_DELAY = EVENT_DELAY + sort_ready_delay(CFG);
  localparam int unsigned BALANCE_STAGES = pileup_balance(CFG);
  localparam int unsigned HALF_W = LANE_W / 2;
  localparam int unsigned HITS_W = 2;  // towers over threshold in one word
  localparam int unsigned MAX_COUNT = NUM_LANES * TOWER_WORDS * 2;
  localparam int unsigned PAIRS = NUM_LANES / 2;
  localparam int unsigned PAIR_SUM_W = PU_LANE_COUNT_W + 1;
  localparam int unsigned EDGE_IDX_W = $clog2(PU_EDGES);
  localparam int unsigned EDGE_STEP = 96;
  localparam int unsigned LAST_BIN_LSB = 12;
  localparam int unsigned LAST_TAG_LSB = 16;
  localparam int unsigned BUS_ADDR_W = $bits(rbus_req_i.addr);
  localparam int unsigned BUS_DATA_W = $bits(rbus_req_i.wdata);
  localparam logic [BUS_ADDR_W-1:0] EDGE_END = BUS_ADDR_W'(PU_EDGES);
  localparam logic [BUS_ADDR_W-1:0] LAST_ADDR = BUS_ADDR_W'(8);
  localparam logic [BUS_ADDR_W-1:0] OFFSET_BASE = BUS_ADDR_W'('h100);
  localparam logic [BUS_ADDR_W-1:0] OFFSET_END = OFFSET_BASE + BUS_ADDR_W'(ETA_ROWS * PU_BINS);
  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(FRAME_WORDS - 1);

  // CONFIGURATION CHECKS
  if (CFG.pileup_stages != LOGIC_STAGES) begin : g_stages_mismatch
    $error(
        "pileup_stages %0d differs from the %0d stages of pileup logic",
        CFG.pileup_stages,
        LOGIC_STAGES
    );
  end
  if (CFG.pileup_stages >= READY_DELAY) begin : g_balance_negative
    $error(
        "pileup_stages %0d leaves no balancing delay before the sorted list at %0d",
        CFG.pileup_stages,
        READY_DELAY
    );
  end

  // SETTINGS OF THE CROSSING
  // The sampled value holds for nine cycles only, so it is latched with word 0, and the
  // remaining words of the crossing read the latch.
  typedef struct packed {
    logic [RAW_ET_W-1:0] tower_thr;
    logic [ETA_ROWS-1:0] ring_mask;
  } settings_t;

  settings_t             settings_now;
  settings_t             settings_sampled;
  settings_t             settings_held_q;
  settings_t             settings;
  logic      [TAG_W-1:0] sampled_crossing;
  logic      [TAG_W-1:0] held_crossing_q;
  logic                  first_word;
  logic                  tower_word;
  logic                  last_word;

  assign settings_now = '{tower_thr: tower_thr_i, ring_mask: ring_mask_i};
  assign first_word = release_i.valid && (release_i.word == '0);
  assign tower_word = release_i.valid && (release_i.word < WORD_IDX_W'(TOWER_WORDS));
  assign last_word = release_i.valid && (release_i.word == LAST_WORD);

  mzg_crossing_sample #(
      .value_t(settings_t),
      .OFFSET (RELEASE_OFFSET)
  ) u_settings (
      .clk       (clk),
      .rst_n     (rst_n),
      .timing_i  (timing_i),
      .value_i   (settings_now),
      .value_o   (settings_sampled),
      .crossing_o(sampled_crossing)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_held_q <= '0;
      held_crossing_q <= '0;
    end else if (first_word) begin
      settings_held_q <= settings_sampled;
      held_crossing_q <= sampled_crossing;
    end
  end

  assign settings = (release_i.word == '0) ? settings_sampled : settings_held_q;

  // LANE COUNTS
  // Half 0 of lane 12q+p carries ring 2p and half 1 ring 2p+1.
  logic [NUM_LANES-1:0][         HITS_W-1:0] lane_hits;
  logic [NUM_LANES-1:0][PU_LANE_COUNT_W-1:0] lane_count_q;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      lane_hits[l] = '0;
      for (int unsigned h = 0; h < 2; h++) begin
        if (settings.ring_mask[2*(l%LANES_PER_QUAD)+h]
            && (release_i.data[l][HALF_W*h+:RAW_ET_W] >= settings.tower_thr)) begin
          lane_hits[l] = lane_hits[l] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (tower_word) begin
        lane_count_q[l] <= ((release_i.word == '0) ? '0 : lane_count_q[l])
            + PU_LANE_COUNT_W'(lane_hits[l]);
      end
    end
  end

  // STAGE 1: KEPT LANES SUMMED
  // The keep bits arrive with word 8, after the lane counts are complete. Each pair of lanes
  // adds its two counts ahead of them, so the keep bits only select one of four pair sums
  // before the tree and skip its first adder level.
  logic [     PAIRS-1:0][PAIR_SUM_W-1:0] pair_both;
  logic [     PAIRS-1:0][PAIR_SUM_W-1:0] pair_kept;
  logic [PU_COUNT_W-1:0]                 kept_count;
  logic                                  s1_valid_q;
  logic [     TAG_W-1:0]                 s1_tag_q;
  logic [PU_COUNT_W-1:0]                 s1_count_q;

  always_comb begin
    kept_count = '0;
    for (int unsigned k = 0; k < PAIRS; k++) begin
      pair_both[k] = PAIR_SUM_W'(lane_count_q[2*k]) + PAIR_SUM_W'(lane_count_q[2*k+1]);
      case (release_i.lane_good[2*k+:2])
        2'b01:   pair_kept[k] = PAIR_SUM_W'(lane_count_q[2*k]);
        2'b10:   pair_kept[k] = PAIR_SUM_W'(lane_count_q[2*k+1]);
        2'b11:   pair_kept[k] = pair_both[k];
        default: pair_kept[k] = '0;
      endcase
      kept_count = kept_count + PU_COUNT_W'(pair_kept[k]);
    end
  end

  always_ff @(posedge clk) begin
    if (last_word) begin
      s1_tag_q   <= release_i.tag;
      s1_count_q <= kept_count;
    end
  end

  // TABLE STATE
  logic [  PU_EDGES-1:0][   RAW_ET_W-1:0]                  edge_q;
  logic [  ETA_ROWS-1:0][    PU_BINS-1:0][PU_OFFSET_W-1:0] offset_q;

  // STAGE 2: BIN AND OFFSETS
  // The last read of the edges and offsets by a crossing, so the holding entry is applied at
  // the end of this cycle.
  logic                                                    stage2_load;
  logic [  PU_BIN_W-1:0]                                   bin;
  logic [  ETA_ROWS-1:0][PU_OFFSET_W-1:0]                  ring_offset;
  logic                                                    pu_valid_q;
  logic [     TAG_W-1:0]                                   pu_tag_q;
  logic [PU_COUNT_W-1:0]                                   pu_count_q;
  logic [  PU_BIN_W-1:0]                                   pu_bin_q;
  logic [  ETA_ROWS-1:0][PU_OFFSET_W-1:0]                  pu_offset_q;

  assign stage2_load = s1_valid_q && !timing_i.flush;

  always_comb begin
    bin = '0;
    for (int unsigned i = 0; i < PU_EDGES; i++) begin
      bin = bin + PU_BIN_W'(edge_q[i] <= s1_count_q);
    end
    for (int unsigned r = 0; r < ETA_ROWS; r++) begin
      ring_offset[r] = offset_q[r][bin];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pu_tag_q    <= '0;
      pu_count_q  <= '0;
      pu_bin_q    <= '0;
      pu_offset_q <= '0;
    end else if (stage2_load) begin
      pu_tag_q    <= s1_tag_q;
      pu_count_q  <= s1_count_q;
      pu_bin_q    <= bin;
      pu_offset_q <= ring_offset;
    end
  end

  // VALID PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      pu_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= last_word && !timing_i.flush;
      pu_valid_q <= stage2_load;
    end
  end

  always_comb begin
    pileup_o         = '0;
    pileup_o.valid   = pu_valid_q;
    pileup_o.tag     = pu_tag_q;
    pileup_o.count   = pu_count_q;
    pileup_o.bin     = pu_bin_q;
    pileup_o.offsets = pu_offset_q;
  end

  // BALANCING DELAY
  est_t estimate_d;
  est_t estimate_line;
  logic estimate_valid;

  always_comb begin
    estimate_d       = '0;
    estimate_d.tag   = pu_tag_q;
    estimate_d.count = pu_count_q;
    estimate_d.bin   = pu_bin_q;
  end

  mzg_delay_line #(
      .data_t(est_t),
      .DEPTH (BALANCE_STAGES)
  ) u_balance (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush_i(timing_i.flush),
      .valid_i(pu_valid_q),
      .data_i (estimate_d),
      .valid_o(estimate_valid),
      .data_o (estimate_line)
  );

  always_comb begin
    estimate_o       = estimate_line;
    estimate_o.valid = estimate_valid;
  end

  // REGISTER WINDOW
  typedef struct packed {
    logic                offset;  // offset entry, else an edge
    logic [ETA_W-1:0]    ring;
    logic [PU_BIN_W-1:0] index;   // bin or edge number
    logic [RAW_ET_W-1:0] value;
  } entry_t;

  logic                  bus_ready_q;
  logic                  bus_err_q;
  logic [BUS_DATA_W-1:0] bus_rdata_q;
  logic                  bus_access;
  logic                  bus_read;
  logic                  bus_edge_hit;
  logic                  bus_last_hit;
  logic                  bus_offset_hit;
  logic                  bus_table_hit;
  logic                  bus_refused;
  logic [     ETA_W-1:0] bus_ring;
  logic [  PU_BIN_W-1:0] bus_bin;
  logic [EDGE_IDX_W-1:0] bus_edge;
  logic [BUS_DATA_W-1:0] bus_rdata;
  logic                  hold_take;
  logic                  hold_room;
  logic                  hold_load;
  logic                  hold_apply;
  entry_t                hold_write;
  entry_t                hold_entry;
  logic [     TAG_W-1:0] hold_crossing;

  // A table write waits while the entry is full and is taken in the cycle the entry is applied.
  // PU_LAST writes and unmapped offsets are refused at once, and PU_LAST reads the stage 2
  // registers. Valid stays high in the cycle that carries ready, so nothing is taken in that
  // cycle.
  assign bus_edge_hit = rbus_req_i.addr < EDGE_END;
  assign bus_last_hit = rbus_req_i.addr == LAST_ADDR;
  assign bus_offset_hit = (rbus_req_i.addr >= OFFSET_BASE) && (rbus_req_i.addr < OFFSET_END);
  assign bus_table_hit = bus_edge_hit || bus_offset_hit;
  assign bus_refused = !(bus_table_hit || bus_last_hit) || (bus_last_hit && rbus_req_i.write);
  assign bus_ring = rbus_req_i.addr[PU_BIN_W+:ETA_W];
  assign bus_bin = rbus_req_i.addr[PU_BIN_W-1:0];
  assign bus_edge = rbus_req_i.addr[EDGE_IDX_W-1:0];
  assign hold_take = rbus_req_i.valid && !bus_ready_q && rbus_req_i.write && bus_table_hit;
  assign bus_access = rbus_req_i.valid && !bus_ready_q && (!hold_take || hold_room);
  assign bus_read = rbus_req_i.valid && !bus_ready_q && !rbus_req_i.write;

  always_comb begin
    bus_rdata = '0;
    for (int unsigned r = 0; r < ETA_ROWS; r++) begin
      if (bus_offset_hit && bus_ring == ETA_W'(r)) begin
        bus_rdata[PU_OFFSET_W-1:0] = offset_q[r][bus_bin];
      end
    end
    for (int unsigned i = 0; i < PU_EDGES; i++) begin
      if (bus_edge_hit && bus_edge == EDGE_IDX_W'(i)) begin
        bus_rdata[RAW_ET_W-1:0] = edge_q[i];
      end
    end
    if (bus_last_hit) begin
      bus_rdata[PU_COUNT_W-1:0] = pu_count_q;
      bus_rdata[LAST_BIN_LSB+:PU_BIN_W] = pu_bin_q;
      bus_rdata[LAST_TAG_LSB+:TAG_W] = pu_tag_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_ready_q <= 1'b0;
      bus_err_q   <= 1'b0;
      bus_rdata_q <= '0;
    end else begin
      bus_ready_q <= bus_access;
      bus_err_q   <= bus_access && bus_refused;
      bus_rdata_q <= bus_read ? bus_rdata : '0;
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
      offset: bus_offset_hit,
      ring: bus_ring,
      index: bus_bin,
      value: rbus_req_i.wdata[RAW_ET_W-1:0]
  };

  // The entry is applied in the cycle after the release of word 8 of the crossing current when
  // it took effect, when stage 2 selects that crossing's bin and offsets with the old table.
  mzg_hold_entry #(
      .CFG      (CFG),
      .entry_t  (entry_t),
      .APPLY_LAG(1)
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

  // Edges and offsets
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < PU_EDGES; i++) begin
        edge_q[i] <= RAW_ET_W'(EDGE_STEP * (i + 1'b1));
      end
      offset_q <= '0;
    end else if (hold_apply) begin
      for (int unsigned i = 0; i < PU_EDGES; i++) begin
        if (!hold_entry.offset && hold_entry.index == PU_BIN_W'(i)) begin
          edge_q[i] <= hold_entry.value;
        end
      end
      for (int unsigned r = 0; r < ETA_ROWS; r++) begin
        if (hold_entry.offset && hold_entry.ring == ETA_W'(r)) begin
          offset_q[r][hold_entry.index] <= hold_entry.value[PU_OFFSET_W-1:0];
        end
      end
    end
  end

  // UNUSED INPUTS
  logic unused_inputs;

  assign unused_inputs = ^{
      release_i.unlocked,
      release_i.bad_frame,
      rbus_req_i.wdata[BUS_DATA_W-1:RAW_ET_W]
  };

  // ASSERTIONS
  // verilog_format: off
  default disable iff (!rst_n);

  function automatic logic [PU_COUNT_W-1:0] kept_sum(
      logic [NUM_LANES-1:0][PU_LANE_COUNT_W-1:0] counts, logic [NUM_LANES-1:0] keep);
    logic [PU_COUNT_W-1:0] total;
    total = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      total = total + (keep[l] ? PU_COUNT_W'(counts[l]) : '0);
    end
    return total;
  endfunction

  // Settings
  a_settings_crossing :
  assert property (@(posedge clk)
      first_word && !timing_i.flush |-> sampled_crossing == release_i.tag)
  else $error("pileup settings sampled for another crossing than the released word 0");

  a_settings_held :
  assert property (@(posedge clk)
      release_i.valid && release_i.word != '0 && !timing_i.flush
      |-> held_crossing_q == release_i.tag
      && settings_held_q == ((release_i.word == 1) ? $past(settings_sampled)
                                                    : $past(settings_held_q)))
  else $error("pileup settings changed within a crossing");

  // Counts
  a_whole_crossing :
  assert property (@(posedge clk)
      last_word && !timing_i.flush
      |-> $past(first_word, TOWER_WORDS) && $past(release_i.tag, TOWER_WORDS) == release_i.tag)
  else $error("word 8 released without the crossing's word 0 eight cycles before");

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_check
    a_lane_count :
    assert property (@(posedge clk)
        last_word && !timing_i.flush |-> 32'(lane_count_q[l]) ==
        32'($past(lane_hits[l], 1)) + 32'($past(lane_hits[l], 2)) + 32'($past(lane_hits[l], 3))
        + 32'($past(lane_hits[l], 4)) + 32'($past(lane_hits[l], 5))
        + 32'($past(lane_hits[l], 6)) + 32'($past(lane_hits[l], 7))
        + 32'($past(lane_hits[l], 8)))
    else $error("lane %0d count differs from its towers over threshold", l);
  end

  a_count_range :
  assert property (@(posedge clk) s1_valid_q |-> 32'(s1_count_q) <= MAX_COUNT)
  else $error("pileup estimate above %0d towers", MAX_COUNT);

  a_count_sum :
  assert property (@(posedge clk)
      last_word && !timing_i.flush
      |=> s1_count_q == $past(kept_sum(lane_count_q, release_i.lane_good)))
  else $error("pileup estimate differs from the sum of the kept lanes' counts");

  // Stages
  a_flush_clears :
  assert property (@(posedge clk) timing_i.flush |=> !s1_valid_q && !pu_valid_q)
  else $error("pileup stage valid after a flush");

  a_output_tag :
  assert property (@(posedge clk)
      last_word && !timing_i.flush ##1 !timing_i.flush
      |=> pileup_o.valid && pileup_o.tag == $past(release_i.tag, LOGIC_STAGES))
  else $error("pileup result missing or not of the crossing whose word 8 was summed");

  a_output_source :
  assert property (@(posedge clk)
      pileup_o.valid |-> $past(last_word && !timing_i.flush, LOGIC_STAGES)
      && $past(!timing_i.flush))
  else $error("pileup result without a summed word 8");

  a_output_pulse :
  assert property (@(posedge clk) pileup_o.valid |=> !pileup_o.valid)
  else $error("pileup result valid in two cycles");

  property p_estimate_balance;
    logic [TAG_W-1:0] sent_tag;
    logic [PU_COUNT_W-1:0] sent_count;
    logic [PU_BIN_W-1:0] sent_bin;
    @(posedge clk) disable iff (!rst_n || timing_i.flush)
    (pileup_o.valid && !timing_i.flush, sent_tag = pileup_o.tag, sent_count = pileup_o.count,
     sent_bin = pileup_o.bin)
    |-> ##BALANCE_STAGES (estimate_o.valid && estimate_o.tag == sent_tag
                          && estimate_o.count == sent_count && estimate_o.bin == sent_bin);
  endproperty

  a_estimate_balance :
  assert property (p_estimate_balance)
  else $error("pileup estimate missing or out of step at the sorted list");

  a_estimate_source :
  assert property (@(posedge clk)
      !pileup_o.valid || timing_i.flush |-> ##BALANCE_STAGES !estimate_o.valid)
  else $error("pileup estimate without a binned crossing, or from one that met the flush");

  // Table versions
  a_table_changes_at_apply :
  assert property (@(posedge clk)
      !hold_apply |=> $stable(edge_q) && $stable(offset_q))
  else $error("pileup edges or offsets changed away from an apply point");

  a_apply_after_read :
  assert property (@(posedge clk)
      hold_apply && timing_i.running && !timing_i.flush
      |-> s1_valid_q && s1_tag_q == hold_crossing)
  else $error("pileup entry applied away from stage 2 of its crossing");

  // Window
  a_bus_ready_pulse :
  assert property (@(posedge clk) bus_ready_q |=> !bus_ready_q)
  else $error("pileup window answered two cycles in a row");

  a_bus_answer_asked :
  assert property (@(posedge clk) bus_ready_q |-> rbus_req_i.valid)
  else $error("pileup window answered without a request");

  a_bus_answer_next :
  assert property (@(posedge clk)
      rbus_req_i.valid && !bus_ready_q && (!hold_take || hold_room) |=> bus_ready_q)
  else $error("pileup window did not answer in the cycle after the request");

  a_write_waits_for_entry :
  assert property (@(posedge clk)
      hold_take && !hold_room && !bus_ready_q |=> !bus_ready_q && rbus_req_i.valid)
  else $error("a pileup table write was answered while the holding entry was full");

  // Cover points
  c_bin_0 : cover property (@(posedge clk) stage2_load && bin == PU_BIN_W'(0));
  c_bin_1 : cover property (@(posedge clk) stage2_load && bin == PU_BIN_W'(1));
  c_bin_2 : cover property (@(posedge clk) stage2_load && bin == PU_BIN_W'(2));
  c_bin_3 : cover property (@(posedge clk) stage2_load && bin == PU_BIN_W'(3));
  c_bin_4 : cover property (@(posedge clk) stage2_load && bin == PU_BIN_W'(4));
  c_bin_5 : cover property (@(posedge clk) stage2_load && bin == PU_BIN_W'(5));
  c_bin_6 : cover property (@(posedge clk) stage2_load && bin == PU_BIN_W'(6));
  c_bin_7 : cover property (@(posedge clk) stage2_load && bin == PU_BIN_W'(7));
  c_count_zero : cover property (@(posedge clk) stage2_load && s1_count_q == '0);
  c_count_full : cover property (@(posedge clk) stage2_load && 32'(s1_count_q) == MAX_COUNT);
  c_write_waits : cover property (@(posedge clk) hold_take && !hold_room && !bus_ready_q);

  // verilog_format: on

endmodule
