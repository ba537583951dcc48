// Proof wrapper of the pileup unit behind a timing copy and an aligner stand-in, with free host writes.
module fv_pileup
  import mzg_pkg::*;
#(
    parameter bit QUIET_TOWERS = 1'b0,  // tower data tied to zero, for the cover task
    localparam int unsigned ORBIT_MAX = 3
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      start,        // first orbit marker
    input logic                                      retime,       // marker that re-times
    input logic          [WORD_IDX_W-1:0]            next_depth,   // ALIGN_DEPTH at (re-)timing
    input logic          [     TAG_W-1:0]            next_orbit,   // ORBIT_LEN at (re-)timing
    input logic          [ NUM_LANES-1:0][LANE_W-1:0] data,
    input logic          [ NUM_LANES-1:0]            lane_good,
    input logic                                      flush_valid,  // word shown in the flush cycle
    input logic          [WORD_IDX_W-1:0]            flush_word,
    input logic          [     TAG_W-1:0]            flush_tag,
    input logic          [  RAW_ET_W-1:0]            tower_thr,
    input logic          [  ETA_ROWS-1:0]            ring_mask,
    input mzg_rbus_req_t                             rbus_req,
    input logic          [     ETA_W-1:0]            watch_ring,
    input logic          [  PU_BIN_W-1:0]            watch_bin
);

  localparam mzg_cfg_t CFG = MZG_CFG_DEFAULT;
  localparam int unsigned RELEASE_OFFSET = release_offset(CFG);
  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(FRAME_WORDS - 1);
  // As the checker derives them
  localparam int unsigned SELECT_LONGEST = MAX_SKEW + TOWER_WORDS + RELEASE_OFFSET
      + CFG.pileup_stages - 1;
  localparam int unsigned SNAPSHOTS = (SELECT_LONGEST - 1) / FRAME_WORDS + 1;
  localparam int unsigned SINCE_W = $clog2(SELECT_LONGEST + FRAME_WORDS + 1);

  typedef logic [PU_EDGES-1:0][RAW_ET_W-1:0] edges_t;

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

  // TIMING
  mzg_timing_t timing;

  fv_timing u_timing (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .retime    (retime),
      .next_depth(next_depth),
      .next_orbit(next_orbit),
      .timing_o  (timing)
  );

  // RELEASE STREAM
  // In the flush cycle the aligner may still show a word of the old timing, so that word is
  // free.
  logic [           7:0] release_delay;
  logic [     TAG_W-1:0] release_tag;
  logic [WORD_IDX_W-1:0] release_word;
  mzg_release_t          release_stream;

  fv_release #(
      .OFFSET(RELEASE_OFFSET)
  ) u_release (
      .timing_i(timing),
      .delay_o (release_delay),
      .word_o  (release_word),
      .tag_o   (release_tag)
  );

  always_comb begin
    release_stream = '0;
    release_stream.data = QUIET_TOWERS ? '0 : data;
    release_stream.lane_good = lane_good;
    if (timing.flush) begin
      release_stream.valid = flush_valid;
      release_stream.word  = flush_word;
      release_stream.tag   = flush_tag;
    end else begin
      release_stream.valid = timing.running && (32'(u_sva.since_now) >= 32'(release_delay));
      release_stream.word  = release_word;
      release_stream.tag   = release_tag;
    end
  end

  // DESIGN
  mzg_pileup_t   pileup;
  mzg_pu_est_t   estimate;
  mzg_rbus_rsp_t rbus_rsp;

  mzg_pileup #(
      .CFG(CFG)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .timing_i   (timing),
      .release_i  (release_stream),
      .tower_thr_i(tower_thr),
      .ring_mask_i(ring_mask),
      .pileup_o   (pileup),
      .estimate_o (estimate),
      .rbus_req_i (rbus_req),
      .rbus_rsp_o (rbus_rsp)
  );

  mzg_pileup_sva #(
      .CFG(CFG)
  ) u_sva (
      .clk         (clk),
      .rst_n       (rst_n),
      .timing_i    (timing),
      .rbus_req_i  (rbus_req),
      .rbus_rsp_i  (rbus_rsp),
      .pileup_i    (pileup),
      .select_i    (dut.stage2_load),
      .edges_i     (dut.edge_q),
      .offsets_i   (dut.offset_q),
      .watch_ring_i(watch_ring),
      .watch_bin_i (watch_bin)
  );

  // ENVIRONMENT
  // The register file holds a window request still until its answer and drops it in reset.
  // The watch and the settings of a (re-)timing are any legal values.
  logic                held_q;
  mzg_rbus_req_t       rbus_req_q;
  logic [   ETA_W-1:0] watch_ring_q;
  logic [PU_BIN_W-1:0] watch_bin_q;

  always_ff @(posedge clk) begin
    held_q       <= rst_n && rbus_req.valid && !rbus_rsp.ready;
    rbus_req_q   <= rbus_req;
    watch_ring_q <= watch_ring;
    watch_bin_q  <= watch_bin;
  end

  always_comb begin
    if (!rst_n) begin
      assume (!rbus_req.valid);
    end
    if (!init_q && held_q && rst_n) begin
      assume (rbus_req == rbus_req_q);
    end
    assume (32'(watch_ring) < ETA_ROWS);
    if (!init_q) begin
      assume ((watch_ring == watch_ring_q) && (watch_bin == watch_bin_q));
    end
    assume (next_depth <= WORD_IDX_W'(MAX_SKEW));
    assume ((next_orbit != '0) && (32'(next_orbit) <= ORBIT_MAX));
    assume (flush_word <= WORD_IDX_W'(FRAME_WORDS - 1));
  end

  // INDUCTION HELPERS
  // Timing in the ranges the control block keeps
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (timing.phase <= PHASE_LAST);
      assert ((timing.orbit_len != '0) && (32'(timing.orbit_len) <= ORBIT_MAX));
      assert (timing.crossing < timing.orbit_len);
      assert (timing.align_depth <= WORD_IDX_W'(MAX_SKEW));
      assert (!timing.flush ||
              (timing.running && (timing.phase == '0) && (timing.crossing == '0)));
      assert (timing.running || ((timing.phase == '0) && (timing.crossing == '0)));
      assert (!u_sva.running_q || timing.running);
      assert (timing.running || (u_sva.since_q == '0));
      if (timing.running && u_sva.running_q && !timing.flush && (u_sva.since_q != '1)) begin
        assert (32'(timing.phase) == 32'(u_sva.since_q) % FRAME_WORDS);
      end
    end
  end

  // A request the window answers is the one the register file still holds
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!rbus_rsp.ready || held_q);
    end
  end

  // The holding entry against the checker's entry
  logic                  entry_now;
  logic [SINCE_W-1:0] entry_wait;
  logic [SINCE_W-1:0] boundary_wait;

  assign entry_now = u_sva.entry_q || u_sva.effect;
  assign boundary_wait = u_sva.select_delay - SINCE_W'(timing.phase);
  assign entry_wait = u_sva.entry_q ? u_sva.entry_wait_q : boundary_wait;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (dut.u_hold.new_q == u_sva.effect);
      assert (dut.u_hold.valid_q == entry_now);
      assert (!dut.u_hold.armed_q || dut.u_hold.valid_q);
      assert (!dut.u_hold.armed_q || timing.running);
      assert (!u_sva.entry_q || timing.running);
      if (dut.u_hold.valid_q) begin
        assert (dut.u_hold.entry_q.offset == u_sva.apply_write.offset);
        assert (dut.u_hold.entry_q.index == u_sva.apply_write.index);
        assert (dut.u_hold.entry_q.value == u_sva.apply_write.value);
        assert (!dut.u_hold.entry_q.offset || (dut.u_hold.entry_q.ring == u_sva.apply_write.ring));
        assert (!u_sva.apply_write.offset || (32'(u_sva.apply_write.ring) < ETA_ROWS));
        assert (u_sva.apply_write.offset || (32'(u_sva.apply_write.index) < PU_EDGES));
      end
      if (dut.u_hold.valid_q && timing.running && (!timing.flush || dut.u_hold.new_q)) begin
        if (dut.u_hold.armed_q) begin
          assert (dut.u_hold.wait_q == entry_wait);
          assert (32'(entry_wait) <= 32'(timing.align_depth) + RELEASE_OFFSET);
        end else begin
          assert (entry_wait == boundary_wait);
        end
      end
    end
  end

  // The table in force against the table as the checker applies it, and the table as written
  // against the one applied with the entry
  edges_t pending_edges;
  logic [PU_OFFSET_W-1:0] pending_offset;
  logic entry_watched;

  assign entry_watched = u_sva.entry_write_q.offset && (u_sva.entry_write_q.ring == watch_ring)
      && (u_sva.entry_write_q.index == watch_bin);

  always_comb begin
    pending_edges = u_sva.applied_edges_q;
    pending_offset = u_sva.applied_offset_q;
    if (u_sva.entry_q && !u_sva.entry_write_q.offset) begin
      pending_edges[u_sva.entry_write_q.index] = u_sva.entry_write_q.value;
    end
    if (u_sva.entry_q && entry_watched) begin
      pending_offset = u_sva.entry_write_q.value[PU_OFFSET_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (dut.edge_q == u_sva.applied_edges_q);
      assert (dut.offset_q[watch_ring][watch_bin] == u_sva.applied_offset_q);
      assert (u_sva.written_edges_q == pending_edges);
      assert (u_sva.written_offset_q == pending_offset);
    end
  end

  // Each crossing in flight took the table as written before its phase 0. That is the table
  // in force, with the entry added when the entry is applied before the crossing's stage 2.
  for (genvar k = 0; k < SNAPSHOTS; k++) begin : g_snapshot
    int unsigned           age;  // cycles since the crossing's phase 0
    logic                  live;
    int unsigned           left;
    logic                  entry_before;
    logic [     TAG_W-1:0] crossing;
    edges_t          edges;
    logic [PU_OFFSET_W-1:0] offset;

    always_comb begin
      age = (timing.phase == '0) ? FRAME_WORDS * (k + 1) : 32'(timing.phase) + FRAME_WORDS * k;
      live = timing.running && !timing.flush && (32'(u_sva.since_now) >= age)
          && (age <= 32'(u_sva.select_delay));
      left = 32'(u_sva.select_delay) - age;
      entry_before = u_sva.entry_q && (32'(u_sva.entry_wait_q) < left);
      crossing = timing.crossing;
      for (int n = 0; n <= k + 1; n++) begin
        if ((n < k) || ((n == k) && (timing.phase == '0))) begin
          crossing = (crossing == '0) ? timing.orbit_len - 1'b1 : crossing - 1'b1;
        end
      end
      edges = u_sva.applied_edges_q;
      offset = u_sva.applied_offset_q;
      if (entry_before) begin
        edges = pending_edges;
        offset = pending_offset;
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n && live) begin
        assert (u_sva.snapshot_q[k].crossing == crossing);
        assert (u_sva.snapshot_q[k].edges == edges);
        assert (u_sva.snapshot_q[k].offset == offset);
      end
    end
  end

  // The summing and selecting stages against the release stream
  logic                  word8_q;
  logic [     TAG_W-1:0] word8_tag_q;

  always_ff @(posedge clk) begin
    word8_q     <= rst_n && release_stream.valid && (release_stream.word == WORD_IDX_W'(TOWER_WORDS))
        && !timing.flush;
    word8_tag_q <= release_stream.tag;
  end

  always_ff @(posedge clk) begin
    if (rst_n && !init_q) begin
      assert (dut.s1_valid_q == word8_q);
      if (dut.s1_valid_q) begin
        assert (dut.s1_tag_q == word8_tag_q);
      end
      if (dut.s1_valid_q && !timing.flush) begin
        assert (dut.s1_tag_q == u_sva.select_snapshot.crossing);
      end
      assert (dut.pu_valid_q == u_sva.selected_q);
      if (u_sva.selected_q) begin
        assert (dut.pu_tag_q == u_sva.selected_snapshot_q.crossing);
      end
    end
  end

  // REACHABILITY
  // A write that waited for the entry, until its answer
  logic waiting_q;

  always_ff @(posedge clk) begin
    if (!rst_n || rbus_rsp.ready) begin
      waiting_q <= 1'b0;
    end else if (rbus_req.valid && u_sva.table_write && !u_sva.room) begin
      waiting_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // A write taken in the apply cycle of a waiting entry
      cover (u_sva.effect && waiting_q && timing.running);
      // Entries applied at a flush and while timing is not running
      cover (u_sva.apply && u_sva.entry_q && timing.flush);
      cover (u_sva.apply && !timing.running);
      // A write in the flush cycle, kept for re-timed crossing 1
      cover (u_sva.effect && timing.flush);
      // A crossing selected while a later write waits, and one whose watched bin carries a
      // written offset
      cover (u_sva.select_due && (u_sva.select_snapshot.edges != u_sva.written_edges_q));
      cover (u_sva.selected_q && (pileup.bin == watch_bin) && (pileup.offsets[watch_ring] != '0));
      // A crossing selected at the deepest ALIGN_DEPTH, three phase 0 cycles after its own
      cover (u_sva.select_due && (timing.align_depth == WORD_IDX_W'(MAX_SKEW)) && u_sva.entry_q);
      // A read of an entry while its write waits
      cover (rbus_rsp.ready && !rbus_req.write && u_sva.watched_hit && u_sva.entry_q
             && entry_watched && (u_sva.entry_write_q.value[PU_OFFSET_W-1:0] != u_sva.applied_offset_q));
    end
  end

endmodule
