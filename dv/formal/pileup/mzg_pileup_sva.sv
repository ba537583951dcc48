// Table versions and window handshake of the pileup unit, from its ports and its table.
module mzg_pileup_sva
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT
) (
    input logic                                                      clk,
    input logic                                                      rst_n,
    input mzg_timing_t                                               timing_i,
    input mzg_rbus_req_t                                             rbus_req_i,
    input mzg_rbus_rsp_t                                             rbus_rsp_i,
    input mzg_pileup_t                                               pileup_i,
    input logic                                                      select_i,     // unit internal
    input logic          [PU_EDGES-1:0][   RAW_ET_W-1:0]             edges_i,      // unit internal
    input logic          [ETA_ROWS-1:0][    PU_BINS-1:0][PU_OFFSET_W-1:0] offsets_i,  // unit internal
    input logic          [   ETA_W-1:0]                              watch_ring_i,
    input logic          [PU_BIN_W-1:0]                              watch_bin_i
);

  // The watched ring and bin are any legal pair, held from reset on. Every edge is tracked and
  // one offset entry, so the proof covers each entry by the free choice of the watch.

  localparam int unsigned ADDR_W = $bits(rbus_req_i.addr);
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(8);
  localparam logic [ADDR_W-1:0] OFFSET_BASE = ADDR_W'('h100);
  localparam int unsigned LAST_BIN_LSB = 12;
  localparam int unsigned LAST_TAG_LSB = 16;
  localparam int unsigned EDGE_STEP = 96;

  // Stage 2 of crossing C comes SELECT_BASE + ALIGN_DEPTH cycles after P(C), in T(C)+R+1
  localparam int unsigned SELECT_BASE = TOWER_WORDS + release_offset(CFG) + CFG.pileup_stages - 1;
  localparam int unsigned SELECT_LONGEST = MAX_SKEW + SELECT_BASE;
  localparam int unsigned SNAPSHOTS = (SELECT_LONGEST - 1) / FRAME_WORDS + 1;
  localparam int unsigned SINCE_W = $clog2(SELECT_LONGEST + FRAME_WORDS + 1);
  localparam logic [SINCE_W-1:0] SINCE_MAX = '1;

  typedef logic [PU_EDGES-1:0][RAW_ET_W-1:0] edges_t;

  typedef struct packed {
    logic                   offset;  // offset entry, else an edge
    logic [ETA_W-1:0]       ring;
    logic [PU_BIN_W-1:0]    index;   // bin or edge number
    logic [RAW_ET_W-1:0]    value;
  } write_t;

  typedef struct packed {
    logic [TAG_W-1:0]       crossing;
    edges_t                 edges;
    logic [PU_OFFSET_W-1:0] offset;
  } table_t;

  function automatic edges_t reset_edges();
    edges_t edges;
    for (int unsigned i = 0; i < PU_EDGES; i++) begin
      edges[i] = RAW_ET_W'(EDGE_STEP * (i + 1));
    end
    return edges;
  endfunction

  function automatic logic [PU_BIN_W-1:0] bin_of(edges_t edges, logic [PU_COUNT_W-1:0] count);
    logic [PU_BIN_W-1:0] bin;
    bin = '0;
    for (int unsigned i = 0; i < PU_EDGES; i++) begin
      bin = bin + PU_BIN_W'(edges[i] <= count);
    end
    return bin;
  endfunction

  // WINDOW DECODE
  logic        [ADDR_W-1:0] addr;
  logic                     edge_hit;
  logic                     offset_hit;
  logic                     last_hit;
  logic                     table_write;
  logic                     refused;
  logic                     watched_hit;
  write_t                   request_write;

  assign addr = rbus_req_i.addr;
  assign edge_hit = addr < ADDR_W'(PU_EDGES);
  assign offset_hit = (addr >= OFFSET_BASE) && (addr < OFFSET_BASE + ADDR_W'(ETA_ROWS * PU_BINS));
  assign last_hit = addr == LAST_ADDR;
  assign table_write = rbus_req_i.write && (edge_hit || offset_hit);
  assign refused = !(edge_hit || offset_hit || last_hit) || (last_hit && rbus_req_i.write);
  assign watched_hit = addr == OFFSET_BASE + {watch_ring_i, watch_bin_i};
  assign request_write = '{
          offset: offset_hit,
          ring: addr[PU_BIN_W+:ETA_W],
          index: addr[PU_BIN_W-1:0],
          value: rbus_req_i.wdata[RAW_ET_W-1:0]
      };

  // CROSSING TIMING
  // Cycles since phase 0 of crossing 0 of the timing in force, saturating
  logic [WORD_IDX_W-1:0] depth;
  logic [   SINCE_W-1:0] select_delay;
  logic                  running_q;
  logic                  timing_start;
  logic [   SINCE_W-1:0] since_q;
  logic [   SINCE_W-1:0] since_now;
  logic                  select_due;

  assign depth = (timing_i.align_depth > WORD_IDX_W'(MAX_SKEW)) ? WORD_IDX_W'(MAX_SKEW) :
      timing_i.align_depth;
  assign select_delay = SINCE_W'(depth) + SINCE_W'(SELECT_BASE);
  assign timing_start = timing_i.running && (timing_i.flush || !running_q);
  assign since_now = timing_start ? '0 : since_q;
  assign select_due = timing_i.running && !timing_i.flush && (since_now >= select_delay)
      && (32'(timing_i.phase) == 32'(select_delay) % FRAME_WORDS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      since_q   <= '0;
    end else begin
      running_q <= timing_i.running;
      if (!timing_i.running) begin
        since_q <= '0;
      end else if (since_now != SINCE_MAX) begin
        since_q <= since_now + 1'b1;
      end else begin
        since_q <= since_now;
      end
    end
  end

  // TABLE AS WRITTEN AND AS APPLIED
  // A table write takes effect in the cycle the window answers it. The holding entry applies it
  // at the end of that cycle while timing is not running, at the end of a flush that comes
  // later, or else at the end of T(C)+R+1 of the crossing C current when it took effect.
  logic                   effect;
  logic                   entry_q;
  write_t                 entry_write_q;
  logic [  SINCE_W-1:0]   entry_wait_q;  // cycles to its apply cycle
  logic                   apply;
  write_t                 apply_write;
  logic                   room;
  edges_t                 written_edges_q;
  logic [PU_OFFSET_W-1:0] written_offset_q;
  edges_t                 applied_edges_q;
  logic [PU_OFFSET_W-1:0] applied_offset_q;

  assign effect = rbus_rsp_i.ready && rbus_req_i.valid && table_write;
  assign apply = entry_q ? (!timing_i.running || timing_i.flush || (entry_wait_q == '0)) :
      (effect && !timing_i.running);
  assign apply_write = entry_q ? entry_write_q : request_write;
  assign room = !entry_q || apply;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q          <= 1'b0;
      entry_write_q    <= '0;
      entry_wait_q     <= '0;
      written_edges_q  <= reset_edges();
      written_offset_q <= '0;
      applied_edges_q  <= reset_edges();
      applied_offset_q <= '0;
    end else begin
      entry_q <= (entry_q || effect) && !apply;
      if (effect) begin
        entry_write_q <= request_write;
        entry_wait_q  <= select_delay - SINCE_W'(timing_i.phase) - 1'b1;
      end else if (entry_q) begin
        entry_wait_q <= entry_wait_q - 1'b1;
      end

      if (effect && !request_write.offset) begin
        written_edges_q[request_write.index] <= request_write.value;
      end
      if (effect && request_write.offset && (request_write.ring == watch_ring_i)
          && (request_write.index == watch_bin_i)) begin
        written_offset_q <= request_write.value[PU_OFFSET_W-1:0];
      end

      if (apply && !apply_write.offset) begin
        applied_edges_q[apply_write.index] <= apply_write.value;
      end
      if (apply && apply_write.offset && (apply_write.ring == watch_ring_i)
          && (apply_write.index == watch_bin_i)) begin
        applied_offset_q <= apply_write.value[PU_OFFSET_W-1:0];
      end
    end
  end

  // CROSSING SNAPSHOTS
  // The table as written before P(C) is taken at phase 0 of every crossing. Entry k holds the
  // crossing k + 1 phase 0 cycles back, and stage 2 of C reads the entry its delay reaches.
  table_t snapshot_q[SNAPSHOTS];
  table_t select_snapshot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < SNAPSHOTS; k++) begin
        snapshot_q[k] <= '0;
      end
    end else if (timing_i.running && (timing_i.phase == '0)) begin
      snapshot_q[0] <= '{
          crossing: timing_i.crossing,
          edges: written_edges_q,
          offset: written_offset_q
      };
      for (int unsigned k = 1; k < SNAPSHOTS; k++) begin
        snapshot_q[k] <= snapshot_q[k-1];
      end
    end
  end

  always_comb begin
    select_snapshot = snapshot_q[0];
    for (int unsigned k = 1; k < SNAPSHOTS; k++) begin
      if (32'(select_delay) - 1 >= FRAME_WORDS * k) begin
        select_snapshot = snapshot_q[k];
      end
    end
  end

  // The crossing selected in the previous cycle, as the result registers show it
  logic   selected_q;
  table_t selected_snapshot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      selected_q <= 1'b0;
      selected_snapshot_q <= '0;
    end else begin
      selected_q <= select_due;
      if (select_due) begin
        selected_snapshot_q <= select_snapshot;
      end
    end
  end

  // WINDOW ANSWERS
  // An access is answered in the cycle after the window first sees it. A table write that finds
  // the entry full waits, is taken in the cycle the entry is applied and answered in the next.
  logic                  answer_q;
  logic [LANE_W-1:0]     read_value;
  logic [LANE_W-1:0]     read_value_q;
  logic                  read_checked;
  logic                  read_checked_q;

  always_comb begin
    read_value = '0;
    read_checked = !rbus_req_i.write && (edge_hit || watched_hit || last_hit);
    if (edge_hit) begin
      read_value[RAW_ET_W-1:0] = applied_edges_q[addr[PU_BIN_W-1:0]];
    end
    if (watched_hit) begin
      read_value[PU_OFFSET_W-1:0] = applied_offset_q;
    end
    if (last_hit) begin
      read_value[PU_COUNT_W-1:0] = pileup_i.count;
      read_value[LAST_BIN_LSB+:PU_BIN_W] = pileup_i.bin;
      read_value[LAST_TAG_LSB+:TAG_W] = pileup_i.tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_q       <= 1'b0;
      read_value_q   <= '0;
      read_checked_q <= 1'b0;
    end else begin
      answer_q       <= rbus_req_i.valid && !rbus_rsp_i.ready && (!table_write || room);
      read_value_q   <= read_value;
      read_checked_q <= read_checked;
    end
  end

  // CHECKED RELATIONS
  logic select_ok;
  logic edges_ok;
  logic offset_ok;
  logic result_ok;
  logic answer_ok;
  logic waits_ok;
  logic refusal_ok;
  logic read_ok;

  assign select_ok = select_i == select_due;
  assign edges_ok = !select_due || (edges_i == select_snapshot.edges);
  assign offset_ok = !select_due ||
      (offsets_i[watch_ring_i][watch_bin_i] == select_snapshot.offset);
  assign result_ok = (pileup_i.valid == selected_q) && (!selected_q ||
      ((pileup_i.tag == selected_snapshot_q.crossing)
       && (pileup_i.bin == bin_of(selected_snapshot_q.edges, pileup_i.count))
       && ((pileup_i.bin != watch_bin_i)
           || (pileup_i.offsets[watch_ring_i] == selected_snapshot_q.offset))));
  assign answer_ok = rbus_rsp_i.ready == answer_q;
  assign waits_ok = !effect || !entry_q;
  assign refusal_ok = !rbus_rsp_i.ready || (rbus_rsp_i.err == refused);
  assign read_ok = !(rbus_rsp_i.ready && read_checked_q) || (rbus_rsp_i.rdata == read_value_q);

  // ASSERTIONS
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (select_ok);
      assert (edges_ok);
      assert (offset_ok);
      assert (result_ok);
      assert (answer_ok);
      assert (waits_ok);
      assert (refusal_ok);
      assert (read_ok);
    end
  end
`else
  int unsigned failures = 0;

  a_select_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) select_ok)
  else begin
    failures++;
    $error("a_select_cycle: stage 2 %0d, due %0d", select_i, select_due);
  end

  a_select_edges :
  assert property (@(posedge clk) disable iff (!rst_n) edges_ok)
  else begin
    failures++;
    $error("a_select_edges: crossing %0d reads edges %h, table before its phase 0 %h",
           select_snapshot.crossing, edges_i, select_snapshot.edges);
  end

  a_select_offset :
  assert property (@(posedge clk) disable iff (!rst_n) offset_ok)
  else begin
    failures++;
    $error("a_select_offset: crossing %0d reads offset %0d of ring %0d bin %0d, table before its phase 0 %0d",
           select_snapshot.crossing, offsets_i[watch_ring_i][watch_bin_i], watch_ring_i, watch_bin_i,
           select_snapshot.offset);
  end

  a_result :
  assert property (@(posedge clk) disable iff (!rst_n) result_ok)
  else begin
    failures++;
    $error("a_result: valid %0d tag %0d bin %0d, expected valid %0d tag %0d bin %0d",
           pileup_i.valid, pileup_i.tag, pileup_i.bin, selected_q, selected_snapshot_q.crossing,
           bin_of(selected_snapshot_q.edges, pileup_i.count));
  end

  a_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n) answer_ok)
  else begin
    failures++;
    $error("a_answer_once: ready %0d, expected %0d", rbus_rsp_i.ready, answer_q);
  end

  a_write_waits :
  assert property (@(posedge clk) disable iff (!rst_n) waits_ok)
  else begin
    failures++;
    $error("a_write_waits: a table write took effect while the entry still held another");
  end

  a_refusal :
  assert property (@(posedge clk) disable iff (!rst_n) refusal_ok)
  else begin
    failures++;
    $error("a_refusal: address %h write %0d err %0d", addr, rbus_req_i.write, rbus_rsp_i.err);
  end

  a_read_value :
  assert property (@(posedge clk) disable iff (!rst_n) read_ok)
  else begin
    failures++;
    $error("a_read_value: address %h read %h, expected %h", addr, rbus_rsp_i.rdata, read_value_q);
  end

  // EVENT COUNTS
  // Selections after the table changed, and the write cases around a crossing boundary
  int unsigned selects = 0;
  int unsigned selects_new_edges = 0;
  int unsigned selects_new_offset = 0;
  int unsigned selects_watched_bin = 0;
  int unsigned answers = 0;
  int unsigned waited_writes = 0;
  int unsigned table_writes = 0;
  int unsigned refusals = 0;
  int unsigned reads = 0;
  int unsigned applied_at_flush = 0;
  int unsigned applied_idle = 0;
  int unsigned effects_at_phase0 = 0;
  int unsigned effects_at_phase8 = 0;

  logic             waiting_q;
  table_t           last_selected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      last_selected_q <= '0;
    end else begin
      if (rbus_rsp_i.ready) begin
        waiting_q <= 1'b0;
      end else if (rbus_req_i.valid && table_write && !room) begin
        waiting_q <= 1'b1;
      end
      if (select_due) begin
        last_selected_q <= select_snapshot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      selects <= selects + 32'(select_due);
      selects_new_edges <= selects_new_edges +
          32'(select_due && (select_snapshot.edges != last_selected_q.edges));
      selects_new_offset <= selects_new_offset +
          32'(select_due && (select_snapshot.offset != last_selected_q.offset));
      selects_watched_bin <= selects_watched_bin +
          32'(selected_q && (pileup_i.bin == watch_bin_i));
      answers <= answers + 32'(rbus_rsp_i.ready);
      waited_writes <= waited_writes + 32'(effect && waiting_q);
      table_writes <= table_writes + 32'(effect);
      refusals <= refusals + 32'(rbus_rsp_i.ready && refused);
      reads <= reads + 32'(rbus_rsp_i.ready && read_checked_q);
      applied_at_flush <= applied_at_flush + 32'(apply && entry_q && timing_i.flush);
      applied_idle <= applied_idle + 32'(apply && !timing_i.running);
      effects_at_phase0 <= effects_at_phase0 +
          32'(effect && timing_i.running && (timing_i.phase == '0));
      effects_at_phase8 <= effects_at_phase8 +
          32'(effect && timing_i.running && (32'(timing_i.phase) == FRAME_WORDS - 1));
    end
  end
`endif

endmodule
