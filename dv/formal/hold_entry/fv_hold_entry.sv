// Proof wrapper of the holding entry alone, with free table writes taken only with room.
module fv_hold_entry
  import mzg_pkg::*;
#(
    parameter int unsigned APPLY_LAG = 0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  start,       // first orbit marker
    input logic                  retime,      // marker that re-times
    input logic [WORD_IDX_W-1:0] next_depth,  // ALIGN_DEPTH at (re-)timing
    input logic [     TAG_W-1:0] next_orbit,  // ORBIT_LEN at (re-)timing
    input logic                  take,
    input logic [  FACTOR_W-1:0] entry
);

  localparam mzg_cfg_t CFG = MZG_CFG_DEFAULT;
  localparam int unsigned RELEASE_OFFSET = release_offset(CFG);
  localparam int unsigned WAIT_BASE = RELEASE_OFFSET + APPLY_LAG;
  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(FRAME_WORDS - 1);

  typedef logic [FACTOR_W-1:0] entry_t;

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
  mzg_timing_t           timing;
  logic [           7:0] release_delay;
  logic [WORD_IDX_W-1:0] release_word;
  logic [     TAG_W-1:0] release_tag;

  fv_timing u_timing (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .retime    (retime),
      .next_depth(next_depth),
      .next_orbit(next_orbit),
      .timing_o  (timing)
  );

  fv_release #(
      .OFFSET(RELEASE_OFFSET)
  ) u_release (
      .timing_i(timing),
      .delay_o (release_delay),
      .word_o  (release_word),
      .tag_o   (release_tag)
  );

  // DESIGN
  logic             room;
  logic             apply;
  entry_t           applied_entry;
  logic [TAG_W-1:0] entry_crossing;

  mzg_hold_entry #(
      .CFG      (CFG),
      .entry_t  (entry_t),
      .APPLY_LAG(APPLY_LAG)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .timing_i  (timing),
      .take_i    (take),
      .entry_i   (entry),
      .room_o    (room),
      .apply_o   (apply),
      .entry_o   (applied_entry),
      .crossing_o(entry_crossing)
  );

  // CHECKERS
  mzg_hold_entry_sva #(
      .CFG      (CFG),
      .entry_t  (entry_t),
      .APPLY_LAG(APPLY_LAG)
  ) u_own_sva (
      .clk        (clk),
      .rst_n      (rst_n),
      .timing_i   (timing),
      .take_i     (take),
      .room_i     (room),
      .apply_i    (apply),
      .valid_i    (dut.valid_q),
      .new_i      (dut.new_q),
      .armed_i    (dut.armed_q),
      .entry_i    (dut.entry_q),
      .due_valid_i(dut.due_valid_q),
      .due_i      (dut.due_q)
  );

  mzg_hold_rule_sva #(
      .CFG      (CFG),
      .entry_t  (entry_t),
      .APPLY_LAG(APPLY_LAG)
  ) u_rule_sva (
      .clk           (clk),
      .rst_n         (rst_n),
      .timing_i      (timing),
      .take_i        (take),
      .entry_i       (entry),
      .room_i        (room),
      .apply_i       (apply),
      .entry_o_i     (applied_entry),
      .crossing_o_i  (entry_crossing),
      .release_word_i(release_word),
      .release_tag_i (release_tag)
  );

  // ENVIRONMENT
  // A write is taken only with room, as the window holds it back otherwise. ALIGN_DEPTH above
  // MAX_SKEW and ORBIT_LEN 0 are refused by the register file.
  always_comb begin
    assume (!take || room);
    assume (next_depth <= WORD_IDX_W'(MAX_SKEW));
    assume (next_orbit != '0);
  end

  // INDUCTION HELPERS
  // Timing in the ranges the control block keeps
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (timing.phase <= PHASE_LAST);
      assert (timing.orbit_len != '0);
      assert (timing.crossing < timing.orbit_len);
      assert (timing.align_depth <= WORD_IDX_W'(MAX_SKEW));
      assert (!timing.flush ||
              (timing.running && (timing.phase == '0) && (timing.crossing == '0)));
      assert (timing.running || ((timing.phase == '0) && (timing.crossing == '0)));
    end
  end

  // The module's entry against the rule's entry, and its counts against the cycles since
  // phase 0 of the entry's crossing
  localparam int unsigned MAX_AHEAD = (MAX_SKEW + FRAME_WORDS - 1 + WAIT_BASE) / FRAME_WORDS;

  logic             held;
  logic [      7:0] left;
  logic [TAG_W-1:0] crossing_now;  // the entry's crossing stepped on by its age

  always_comb begin
    crossing_now = u_rule_sva.crossing_q;
    for (int n = 1; n <= MAX_AHEAD; n++) begin
      if (32'(u_rule_sva.age_q) >= FRAME_WORDS * n) begin
        crossing_now = (crossing_now == timing.orbit_len - 1'b1) ? '0 : crossing_now + 1'b1;
      end
    end
  end

  assign held = u_rule_sva.held_q;
  assign left = 8'(u_rule_sva.due) - 8'(u_rule_sva.age_q);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (dut.new_q == u_rule_sva.took_q);
      assert (dut.valid_q == (held || u_rule_sva.took_q));
      if (dut.valid_q) begin
        assert (dut.entry_q == u_rule_sva.expect_entry);
      end
      assert (!held || timing.running);
      assert (!u_own_sva.open_q || dut.valid_q);
      if (dut.due_valid_q) begin
        assert (held && !u_rule_sva.retimed_q);
      end
      // A flush applies the held entry and may change ALIGN_DEPTH, so the counts are compared
      // outside it
      if (held && !timing.flush) begin
        assert (u_rule_sva.age_q <= u_rule_sva.due);
        assert (32'(timing.phase) == 32'(u_rule_sva.age_q) % FRAME_WORDS);
        assert (timing.crossing == crossing_now);
        assert (u_rule_sva.crossing_q < timing.orbit_len);
        if (dut.armed_q) begin
          assert (u_rule_sva.age_q > PHASE_LAST);
          assert (32'(dut.wait_q) == 32'(left));
        end else begin
          assert (32'(u_rule_sva.age_q) == 32'(timing.phase));
        end
        assert (32'(u_own_sva.open_age) <= 32'(u_rule_sva.age_q));
        assert (dut.due_valid_q == !u_rule_sva.retimed_q);
        if (dut.due_valid_q) begin
          assert (32'(dut.due_q) == 32'(left));
        end
      end
    end
  end

  // REACHABILITY
  // A reset that meets an entry held while timing runs, which the checker then expects never
  // to be applied. Reset clears the counters at once, so the cycle before is sampled.
  logic held_before_q;

  always_ff @(posedge clk) begin
    held_before_q <= dut.valid_q && timing.running;
  end

  always_comb begin
    if (!init_q) begin
      c_lost_at_reset : cover (!rst_n && held_before_q);
    end
  end

endmodule
