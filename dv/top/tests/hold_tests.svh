// HOLDING ENTRIES OF THE CALIBRATION AND PILEUP WINDOWS
localparam int HOLD_CALIB = 0;
localparam int HOLD_PU    = 1;

bit hold_active;

// ACCEPTED TABLE WRITES
// Every calibration and pileup table write the block accepted, with the cycle it took effect
// in (the cycle before PREADY). A reset empties the list, because every entry returns to its
// reset value.
int unsigned hold_addr[$];
bit [31:0]   hold_value[$];
longint      hold_effect[$];
int          hold_id[$];
int          hold_next_id;

// Boundary frames of each write by id: 0 not seen, 1 seen and changed by the write, 2 seen
// and the same with or without it
int hold_before[int];        // last crossing with P(N) <= t
int hold_after[int];         // first crossing with P(N) > t

// Boundaries the test expects to see, checked at its end
int    hold_expect_id[$];
bit    hold_expect_before[$];
string hold_expect_what[$];

// COUNTS FOR THE SUMMARY
int hold_frames;
int hold_frames_failed;
int hold_boundaries;
int hold_reads;
int hold_waits;
int hold_waits_later[3];     // second writes that waited, by crossings from the first write's to their own

int hold_depth;              // ALIGN_DEPTH in force

function automatic bit hold_table_address(int unsigned addr);
  if (addr[1:0] != 2'b00) return 0;
  if (addr >= A_CALIB_FACTOR && addr < A_CALIB_FACTOR + 4 * REF_ETA * 16) return 1;
  if (addr >= A_BIN_EDGE && addr < A_BIN_EDGE + 4 * 15) return 1;
  if (addr >= PU_A_EDGE && addr < PU_A_EDGE + 4 * PU_NUM_EDGES) return 1;
  return addr >= PU_A_OFFSET && addr < PU_A_OFFSET + 4 * PU_OFFSETS;
endfunction

function automatic bit [31:0] hold_field(int unsigned addr, bit [31:0] data);
  if (addr >= PU_A_OFFSET) return {24'h0, data[7:0]};
  if (addr >= A_BIN_EDGE) return {22'h0, data[9:0]};
  return {20'h0, data[11:0]};
endfunction

function automatic bit [31:0] hold_reset_value(int unsigned addr);
  int index;
  if (addr >= PU_A_OFFSET) return 32'h0;
  if (addr >= PU_A_EDGE) begin
    index = int'(addr - PU_A_EDGE) / 4;
    return 32'(96 * (index + 1));
  end
  if (addr >= A_BIN_EDGE) begin
    index = int'(addr - A_BIN_EDGE) / 4;
    return 32'(64 * (index + 1));
  end
  return 32'd512;
endfunction

// Value of an entry after every write accepted so far
function automatic bit [31:0] hold_current(int unsigned addr);
  for (int i = hold_addr.size() - 1; i >= 0; i--) if (hold_addr[i] == addr) return hold_value[i];
  return hold_reset_value(addr);
endfunction

always @(posedge clk) begin
  longint c;
  c = mon_port_cycle;
  if (rst_n !== 1'b1) begin
    hold_addr.delete();
    hold_value.delete();
    hold_effect.delete();
    hold_id.delete();
  end else if (hold_active && apb_bus.psel === 1'b1 && apb_bus.penable === 1'b1 && apb_bus.pready === 1'b1 &&
               apb_bus.pwrite === 1'b1 && apb_bus.pslverr === 1'b0 && hold_table_address(int'(apb_bus.paddr))) begin
    hold_addr.push_back(int'(apb_bus.paddr));
    hold_value.push_back(hold_field(int'(apb_bus.paddr), apb_bus.pwdata));
    hold_effect.push_back(c - 1);
    hold_id.push_back(hold_next_id);
    hold_next_id++;
  end
end

// TABLE OF A CROSSING BY THE SPECIFICATION
// Crossing N uses every write taking effect in a cycle t < P(N). The other registers come
// from the model's record of the crossing.
function automatic void hold_put(mzg_ref_regs regs, int unsigned addr, bit [31:0] value);
  int index;
  if (addr >= PU_A_OFFSET) begin
    index = int'(addr - PU_A_OFFSET) / 4;
    regs.pu_offset[index / PU_NUM_BINS][index % PU_NUM_BINS] = value[7:0];
  end else if (addr >= PU_A_EDGE) begin
    regs.pu_edge[int'(addr - PU_A_EDGE) / 4] = value[9:0];
  end else if (addr >= A_BIN_EDGE) begin
    regs.bin_edge[int'(addr - A_BIN_EDGE) / 4] = value[9:0];
  end else begin
    index = int'(addr - A_CALIB_FACTOR) / 4;
    regs.factor[index / 16][index % 16] = value[11:0];
  end
endfunction

// The table of crossing e, with write number toggle (an index of the list) taken the other way
function automatic mzg_ref_regs hold_regs_for(mzg_ref_out e, int toggle);  /*verilator no_inline_task*/
  mzg_ref_regs regs;
  mzg_ref_regs fresh;
  regs = new();
  fresh = new();
  regs.copy_from(e.regs);
  regs.factor = fresh.factor;
  regs.bin_edge = fresh.bin_edge;
  regs.pu_edge = fresh.pu_edge;
  regs.pu_offset = fresh.pu_offset;
  for (int i = 0; i < hold_addr.size(); i++) begin
    bit used;
    used = hold_effect[i] < e.p_time;
    if (i == toggle) used = !used;
    if (used) hold_put(regs, hold_addr[i], hold_value[i]);
  end
  return regs;
endfunction

function automatic bit hold_same(mzg_ref_crossing x);  /*verilator no_inline_task*/
  for (int i = 0; i < REF_OUT_LANES; i++)
    for (int j = 0; j < 9; j++) if (seen_words[i][j] != x.out[i][j]) return 0;
  return 1;
endfunction

// OUTPUT FRAMES
// Every frame the scoreboard compared, against the frame worked out with the table the
// specification gives its crossing. The last crossing before a write and the first after it
// are also worked out with that write taken the other way, which must change them.
mzg_ref_out hold_last_checked;

function automatic void hold_check_frame(mzg_ref_out e);  /*verilator no_inline_task*/
  mzg_ref_crossing x;
  bit              matched;
  x = recompute(e, hold_regs_for(e, -1));
  hold_frames++;
  if (hold_same(x)) begin
    pass("frame against the table of the writes before its phase 0");
  end else begin
    hold_frames_failed++;
    fail($sformatf("crossing %0d (P %0d): frame differs from the one worked out with the writes taking effect before P(N)",
                   e.tag, e.p_time), 1);
    matched = 0;
    for (int i = 0; i < hold_addr.size(); i++) begin
      if (hold_effect[i] < e.p_time - 27 || hold_effect[i] > e.p_time + 27) continue;
      x = recompute(e, hold_regs_for(e, i));
      if (hold_same(x)) begin
        matched = 1;
        $display("  crossing %0d matches the table %s write %04h <= %0d (effect in cycle %0d, P(N)%s), so the block took it %s",
                 e.tag, (hold_effect[i] < e.p_time) ? "without" : "with", hold_addr[i], hold_value[i], hold_effect[i],
                 hold_signed(hold_effect[i] - e.p_time), (hold_effect[i] < e.p_time) ? "late" : "early");
      end
    end
    if (!matched) $display("  crossing %0d matches no table one write away", e.tag);
    return;
  end

  for (int i = 0; i < hold_addr.size(); i++) begin
    bit first_user;
    bit last_before;
    first_user = hold_effect[i] < e.p_time && hold_effect[i] >= e.p_time - 9;
    last_before = hold_effect[i] >= e.p_time && hold_effect[i] < e.p_time + 9;
    if (!first_user && !last_before) continue;
    x = recompute(e, hold_regs_for(e, i));
    if (first_user) hold_after[hold_id[i]] = hold_same(x) ? 2 : 1;
    else hold_before[hold_id[i]] = hold_same(x) ? 2 : 1;
    hold_boundaries++;
  end
endfunction

always @(predictor_stepped) begin
  if (hold_active && rst_n === 1'b1 && previous_frame != null && previous_frame != hold_last_checked) begin
    hold_last_checked = previous_frame;
    hold_check_frame(previous_frame);
  end
end

// The write just accepted must be seen to change the first crossing that uses it and, with
// need_before, the last one that does not
function automatic int hold_expect(bit need_before, string what);
  int id;
  id = hold_id.size() > 0 ? hold_id[$] : -1;
  hold_expect_id.push_back(id);
  hold_expect_before.push_back(need_before);
  hold_expect_what.push_back(what);
  return id;
endfunction

task automatic hold_expect_checks();  /*verilator no_inline_task*/
  foreach (hold_expect_id[i]) begin
    int id;
    int first_user;
    int last_before;
    id = hold_expect_id[i];
    first_user = hold_after.exists(id) ? hold_after[id] : 0;
    last_before = hold_before.exists(id) ? hold_before[id] : 0;
    check(id >= 0 && first_user == 1, $sformatf("%s: first crossing with P(N) > t compared and changed by the write (%0d)",
                                                hold_expect_what[i], first_user));
    if (hold_expect_before[i])
      check(last_before == 1, $sformatf("%s: last crossing with P(N) <= t compared and changed by the write (%0d)",
                                        hold_expect_what[i], last_before));
  end
endtask

// APPLY CYCLES BY THE SPECIFICATION
// While timing runs, the end of T(C)+R for a calibration entry and of T(C)+R+1 for a pileup
// entry, C being the crossing current in t. The source timing and the block's agree.
function automatic longint hold_apply(int window, longint t);
  return t - (t - sources.p0) % 9 + hold_depth + 8 + SPEC_R + window;
endfunction

function automatic string hold_signed(longint value);
  return (value >= 0) ? $sformatf("+%0d", value) : $sformatf("%0d", value);
endfunction

function automatic string hold_window_name(int window);
  return (window == HOLD_CALIB) ? "calibration" : "pileup";
endfunction

// A read completing in cycle done, against the value the entry holds by the specification
task automatic hold_read_at(longint done, int unsigned addr, bit [31:0] expected, string what);  /*verilator no_inline_task*/
  bit [31:0] rdata;
  bit        err;
  longint    seen_done;
  mon_access_at(done - 3, 0, addr, 32'h0, rdata, err, seen_done);
  hold_reads++;
  check(!err && seen_done == done && rdata == expected,
        $sformatf("%s: read of %04h completing in cycle %0d (planned %0d) returned %08h, expected %08h", what, addr,
                  seen_done, done, rdata, expected));
endtask

// ENTRIES AND VALUES
// The grid is the pileup tests' ramp in every crossing: raw ET 1 to 16 on every lane, N of
// 768 and bin 7 with the reset edges. Factors of bin 0 and BIN_EDGE 0 (ring 5 carries 1024
// in bin 1) change the calibrated towers, edge 6 moves N between bins 7 and 6, and the
// offsets of the bin in use change the corrected towers.
function automatic int unsigned hold_entry(int window, int kind, int step);
  if (window == HOLD_CALIB) return (kind == 0) ? A_CALIB_FACTOR + 4 * (16 * ((5 * step + hold_depth) % REF_ETA))
                                               : A_BIN_EDGE;
  if (kind == 0) return PU_A_EDGE + 4 * (PU_NUM_EDGES - 1);
  return pu_offset_addr((5 * step + hold_depth) % REF_ETA, (hold_current(PU_A_EDGE + 4 * (PU_NUM_EDGES - 1)) <= 768) ? 7 : 6);
endfunction

// A value that differs from the entry's present one in what it does to the ramp
function automatic bit [31:0] hold_new_value(int unsigned addr, int step);
  bit [31:0] now;
  bit [31:0] choice[4];
  now = hold_current(addr);
  if (addr >= PU_A_OFFSET) choice = '{0, 3, 6, 9};
  else if (addr >= PU_A_EDGE && now <= 768) choice = '{769, 800, 900, 1000};
  else if (addr >= PU_A_EDGE) choice = '{672, 700, 740, 768};
  else if (addr >= A_BIN_EDGE) choice = '{64, 9, 13, 5};
  else choice = '{512, 768, 640, 384};
  for (int i = 0; i < 4; i++) if (choice[(step + i) % 4] != now) return choice[(step + i) % 4];
  return choice[0];
endfunction

// SET-UP
task automatic hold_begin();
  pu_begin();
  pu_fill(0);
  pu_ramp();
  pu_plan_all();
  hold_active = 1;
  hold_next_id = 0;
endtask

// A reset of the block, with new lane skews set while it is held
task automatic hold_reset(int max_skew);
  auto_markers = 0;
  @(negedge clk);
  rst_n = 1'b0;
  random_skews(max_skew);
  repeat (3) @(negedge clk);
  rst_n = 1'b1;
endtask

// Timing established at ALIGN_DEPTH depth by a marker in cycle marker
task automatic hold_establish(bit first, int depth, output longint marker);
  if (first) begin
    start_traffic(40);
    marker = sources.p0 - 1;
  end else begin
    marker = next_crossing_cycle(0, 40) - 1;
    markers_from = marker;
    auto_markers = 1;
  end
  hold_depth = depth;
endtask

task automatic hold_wait_running();
  wait_for_step();
  while (!predictor.running) @(predictor_stepped);
endtask

// SWEEP STEP
// A write taking effect at phase ph of crossing C. Then either a read completing read_offset
// cycles after its apply cycle a, or a second write to the same entry set up in cycle
// a-4+wait_offset, which waits for the entry while it is full and takes effect in a+1, and
// a read around the second write's apply cycle.
task automatic hold_step(int window, int kind, int step, int ph, bit second, int wait_offset, int read_offset);  /*verilator no_inline_task*/
  longint      p;
  longint      t1;
  longint      a1;
  longint      s2;
  longint      t2;
  longint      a2;
  longint      done;
  longint      expected_done;
  longint      crossing;
  longint      crossing2;
  int unsigned addr;
  bit [31:0]   v0;
  bit [31:0]   v1;
  bit [31:0]   v2;
  bit [31:0]   rdata;
  bit          err;
  string       what;

  wait_for_step();
  p = mon_p(sources.abs_of(predictor.cycle) + 1);
  while (p + ph - 2 < predictor.cycle + 3) p += 9;
  t1 = p + ph;
  crossing = sources.abs_of(p);
  addr = hold_entry(window, kind, step);
  v0 = hold_current(addr);
  v1 = hold_new_value(addr, step);
  what = $sformatf("%s write %04h <= %0d taking effect at phase %0d of crossing %0d, ALIGN_DEPTH %0d",
                   hold_window_name(window), addr, v1, ph, crossing, hold_depth);
  pu_window_write_at(t1, addr, v1, what);
  void'(hold_expect(1, what));
  a1 = hold_apply(window, t1);
  if (!second) begin
    hold_read_at(a1 + read_offset, addr, (read_offset >= 3) ? v1 : v0,
                 $sformatf("%s, read completing in a+%0d", what, read_offset));
    return;
  end

  v2 = hold_new_value(addr, step + 1);
  s2 = a1 - 4 + wait_offset;
  if (s2 < t1 + 3) s2 = t1 + 3;
  expected_done = (s2 + 3 > a1 + 2) ? s2 + 3 : a1 + 2;
  mon_access_at(s2, 1, addr, v2, rdata, err, done);
  check(!err && done == expected_done,
        $sformatf("%s: second write set up in a%s completed in cycle a%s, expected a%s (PSLVERR %0b)", what,
                  hold_signed(s2 - a1), hold_signed(done - a1), hold_signed(expected_done - a1), err));
  if (done > s2 + 3) hold_waits++;
  t2 = done - 1;
  crossing2 = sources.abs_of(t2);
  if (done > s2 + 3 && crossing2 - crossing >= 0 && crossing2 - crossing <= 2) hold_waits_later[crossing2 - crossing]++;
  void'(hold_expect(1, $sformatf("%s, then <= %0d set up in a%s (effect in cycle %0d, crossing %0d)", what, v2,
                                 hold_signed(s2 - a1), t2, crossing2)));
  a2 = hold_apply(window, t2);
  hold_read_at(a2 + read_offset, addr, (read_offset >= 3) ? v2 : v1,
               $sformatf("%s, second value, read completing in its a+%0d", what, read_offset));
endtask

// One ALIGN_DEPTH: every phase for both kinds of entry, each step either read across its
// apply cycle or followed by a second write set up from a-4 to a+1
task automatic hold_sweep_depth(int window, int depth, bit first);
  longint marker;
  int     step;
  int     waiter;
  if (!first) hold_reset(depth);
  else random_skews(depth);
  configure(PU_ORBIT, depth);
  if (window == HOLD_CALIB) apb_write(A_CALIB_FACTOR + 4 * (16 * 5 + 1), 32'd1024);
  hold_establish(first, depth, marker);
  hold_wait_running();
  check(predictor.align_in_force == depth && predictor.p0_time == marker + 1,
        $sformatf("timing established at ALIGN_DEPTH %0d by the marker in cycle %0d", depth, marker));
  wait_cycles(9 * 3);
  step = 0;
  waiter = 0;
  for (int ph = 0; ph < 9; ph++) begin
    for (int kind = 0; kind < 2; kind++) begin
      bit second;
      second = (ph + kind) % 2 == 1;
      hold_step(window, kind, step, ph, second, waiter % 6, 2 + ph % 2);
      if (second) waiter++;
      step++;
    end
  end
  pu_wait_frame(sources.abs_of(predictor.cycle) + 3);
endtask

task automatic hold_summary(string name);
  pu_end_checks();
  hold_expect_checks();
  check(hold_frames > 0 && hold_frames_failed == 0,
        $sformatf("%0d frames against the writes before their phase 0, %0d differ", hold_frames, hold_frames_failed));
  $display("%s: %0d frames checked, %0d boundary frames worked out both ways, %0d boundaries expected, %0d reads planned",
           name, hold_frames, hold_boundaries, hold_expect_id.size(), hold_reads);
  $display("%s: %0d second writes waited, landing in the first write's crossing %0d times, one crossing later %0d, two later %0d",
           name, hold_waits, hold_waits_later[0], hold_waits_later[1], hold_waits_later[2]);
endtask

task automatic test_hold_sweep(int window);
  hold_begin();
  hold_sweep_depth(window, 0, 1);
  hold_sweep_depth(window, 4, 0);
  hold_sweep_depth(window, 8, 0);
  check(hold_waits >= 6, $sformatf("%0d second writes waited for the holding entry", hold_waits));
  hold_summary(window == HOLD_CALIB ? "hold_calib_sweep" : "hold_pu_sweep");
endtask

// WRITES WHILE TIMING IS NOT RUNNING
// Two writes to one entry of each window back to back, each without waiting and read back at
// once, then one write of each window placed around the marker M that establishes timing.
// Writes taking effect up to M are applied at once and used from crossing 0, and one taking
// effect in P(0) = M+1 or later belongs to crossing 0 and is used from crossing 1.
task automatic hold_idle_round(bit first, int calib_offset, int pu_offset);
  longint      marker;
  bit          write[$];
  int unsigned addr[$];
  bit [31:0]   data[$];
  int          access[$];
  bit [31:0]   rdata[$];
  bit          err[$];
  int unsigned calib_addr;
  int unsigned pu_addr;
  bit [31:0]   calib_value;
  bit [31:0]   pu_value;
  bit [31:0]   calib_old;
  bit [31:0]   pu_old;
  int          depth;
  depth = 4;
  if (!first) hold_reset(depth);
  else random_skews(depth);
  configure(PU_ORBIT, depth);
  hold_depth = depth;

  calib_addr = A_CALIB_FACTOR + 4 * (16 * 9);
  pu_addr = pu_offset_addr(9, 7);
  write = '{1, 1, 0, 1, 1, 0};
  addr = '{calib_addr, calib_addr, calib_addr, pu_addr, pu_addr, pu_addr};
  data = '{32'd700, 32'd300, 32'h0, 32'd4, 32'd8, 32'h0};
  host.chain(write, addr, data, access, rdata, err);
  check(access.size() == 6 && access[0] == 3 && access[1] == 3 && access[3] == 3 && access[4] == 3,
        $sformatf("writes back to back while timing does not run complete without waiting: access cycles %p", access));
  check(rdata.size() == 6 && rdata[2] == 32'd300 && rdata[5] == 32'd8,
        $sformatf("entries written while timing does not run read back at once: %p", rdata));

  // around the marker
  hold_establish(first, depth, marker);
  calib_value = (hold_current(calib_addr) == 32'd900) ? 32'd450 : 32'd900;
  pu_value = (hold_current(pu_addr) == 32'd12) ? 32'd2 : 32'd12;
  calib_old = hold_current(calib_addr);
  pu_old = hold_current(pu_addr);
  if (calib_offset < pu_offset) begin
    pu_window_write_at(marker + calib_offset, calib_addr, calib_value, "calibration write around the first marker");
    void'(hold_expect(calib_offset > 0, $sformatf("calibration write taking effect in M%s", hold_signed(calib_offset))));
    pu_window_write_at(marker + pu_offset, pu_addr, pu_value, "pileup write around the first marker");
    void'(hold_expect(pu_offset > 0, $sformatf("pileup write taking effect in M%s", hold_signed(pu_offset))));
  end else begin
    pu_window_write_at(marker + pu_offset, pu_addr, pu_value, "pileup write around the first marker");
    void'(hold_expect(pu_offset > 0, $sformatf("pileup write taking effect in M%s", hold_signed(pu_offset))));
    pu_window_write_at(marker + calib_offset, calib_addr, calib_value, "calibration write around the first marker");
    void'(hold_expect(calib_offset > 0, $sformatf("calibration write taking effect in M%s", hold_signed(calib_offset))));
  end
  hold_wait_running();
  check(predictor.p0_time == marker + 1, $sformatf("timing established by the marker in cycle %0d", marker));

  // a write of P(0) or later waits for T(0)+R or T(0)+R+1 of crossing 0
  if (calib_offset > 0)
    hold_read_at(hold_apply(HOLD_CALIB, marker + calib_offset) + 2, calib_addr, calib_old,
                 $sformatf("calibration write taking effect in M%s, read completing in a+2", hold_signed(calib_offset)));
  if (pu_offset > 0)
    hold_read_at(hold_apply(HOLD_PU, marker + pu_offset) + 3, pu_addr, pu_value,
                 $sformatf("pileup write taking effect in M%s, read completing in a+3", hold_signed(pu_offset)));
  apb_expect(calib_addr, calib_value, 32'hFFFF_FFFF, "calibration entry written around the first marker");
  apb_expect(pu_addr, pu_value, 32'hFFFF_FFFF, "pileup entry written around the first marker");
  pu_wait_frame(sources.abs_of(marker + 1) + 2);
endtask

// RE-TIMING FLUSH
// A resync in crossing 38 and a new ALIGN_DEPTH, so the marker ending the orbit re-times and
// F is phase 0 of re-timed crossing 0. Cases: a write taking effect in the marker cycle F-1
// (applied at the end of F, used from crossing 0), one taking effect in F (belongs to crossing
// 0, applied at the end of T'(0)+R, or T'(0)+R+1, used from crossing 1), and a write in F-6
// followed by a second one set up in F-3, which waits until the flush applies the first at the
// end of F and then takes effect in F+1 for crossing 1.
task automatic hold_flush_round(int window, int flush_case, int new_depth);
  longint      flush;
  longint      done;
  longint      apply;
  int unsigned addr;
  bit [31:0]   v0;
  bit [31:0]   v1;
  bit [31:0]   v2;
  bit [31:0]   rdata;
  bit          err;
  string       what;
  addr = (window == HOLD_CALIB) ? A_CALIB_FACTOR + 4 * (16 * (3 + flush_case)) : pu_offset_addr(3 + flush_case, 7);
  pu_retime(new_depth, flush);
  v0 = hold_current(addr);
  v1 = hold_new_value(addr, flush_case);
  what = $sformatf("%s write %04h <= %0d, re-timing to ALIGN_DEPTH %0d with flush in cycle %0d", hold_window_name(window),
                   addr, v1, new_depth, flush);
  case (flush_case)
    0: begin
      pu_window_write_at(flush - 1, addr, v1, {what, ", taking effect in F-1"});
      void'(hold_expect(0, {what, ", taking effect in F-1"}));
      hold_depth = new_depth;
      hold_read_at(flush + 5, addr, v1, {what, ", taking effect in F-1, first read after it"});
    end
    1: begin
      pu_window_write_at(flush, addr, v1, {what, ", taking effect in F"});
      void'(hold_expect(1, {what, ", taking effect in F"}));
      hold_depth = new_depth;
      apply = hold_apply(window, flush);
      check(apply == flush + new_depth + 8 + SPEC_R + window, $sformatf("%s: applied in T'(0)+R%s", what,
                                                                        (window == HOLD_PU) ? "+1" : ""));
      hold_read_at(apply + 2 + window, addr, (window == HOLD_PU) ? v1 : v0,
                   $sformatf("%s, taking effect in F, read completing in a+%0d", what, 2 + window));
    end
    default: begin
      pu_window_write_at(flush - 6, addr, v1, {what, ", taking effect in F-6"});
      void'(hold_expect(0, {what, ", taking effect in F-6"}));
      v2 = hold_new_value(addr, flush_case + 1);
      mon_access_at(flush - 3, 1, addr, v2, rdata, err, done);
      check(!err && done == flush + 2,
            $sformatf("%s: second write set up in F-3 completed in F%s, expected F+2 after the flush applies the first",
                      what, hold_signed(done - flush)));
      if (done > flush) hold_waits++;
      void'(hold_expect(1, $sformatf("%s, then <= %0d waiting until the flush", what, v2)));
      hold_depth = new_depth;
      apply = hold_apply(window, done - 1);
      hold_read_at(apply + 3 - window, addr, (window == HOLD_PU) ? v1 : v2,
                   $sformatf("%s, second value, read completing in its a+%0d", what, 3 - window));
    end
  endcase
  pu_wait_frame(sources.abs_of(flush) + 2);
  apb_expect(A_TIMING_STATUS, {24'h0, 4'(new_depth), 4'h1}, 32'h0000_00F3, "re-timed with the new ALIGN_DEPTH");
endtask

// ONE ENTRY OF EACH WINDOW AT ONCE
// A write of one window at phase 1 of crossing C, then one of the other window at phase 6,
// which takes effect without waiting while the first entry is held. Each entry is applied at
// its own point, T(C)+R for the calibration entry and T(C)+R+1 for the pileup entry, so a
// pileup read completing two cycles after T(C)+R+1 still returns the old value after the
// calibration entry has been applied.
task automatic hold_cross_round(int first_window);
  longint      p;
  int unsigned addr[2];
  bit [31:0]   value[2];
  bit [31:0]   old_pu;
  int          window;
  addr[HOLD_CALIB] = A_CALIB_FACTOR + 4 * (16 * 11);
  addr[HOLD_PU] = pu_offset_addr(11, 7);
  for (int w = 0; w < 2; w++) value[w] = hold_new_value(addr[w], first_window);
  old_pu = hold_current(addr[HOLD_PU]);
  wait_for_step();
  p = mon_p(sources.abs_of(predictor.cycle) + 2);
  window = first_window;
  pu_window_write_at(p + 1, addr[window], value[window],
                     $sformatf("%s write at phase 1, held", hold_window_name(window)));
  void'(hold_expect(1, $sformatf("%s write at phase 1 of crossing %0d, before a write of the other window",
                                 hold_window_name(window), sources.abs_of(p))));
  window = 1 - first_window;
  pu_window_write_at(p + 6, addr[window], value[window],
                     $sformatf("%s write at phase 6 while the %s entry is held, without waiting", hold_window_name(window),
                               hold_window_name(first_window)));
  void'(hold_expect(1, $sformatf("%s write at phase 6 of crossing %0d while the %s entry is held", hold_window_name(window),
                                 sources.abs_of(p), hold_window_name(first_window))));
  if (first_window == HOLD_CALIB)
    hold_read_at(hold_apply(HOLD_PU, p + 6) + 2, addr[HOLD_PU], old_pu,
                 "pileup entry read completing in T(C)+R+3, after the calibration entry was applied");
  else
    hold_read_at(hold_apply(HOLD_CALIB, p + 6) + 3, addr[HOLD_CALIB], value[HOLD_CALIB],
                 "calibration entry read completing in T(C)+R+3, while the pileup entry is still held");
  pu_wait_frame(sources.abs_of(p) + 2);
endtask

// RESET WITH ENTRIES HELD
// A calibration write at phase 0 and a pileup write at phase 5 of one crossing, then a reset
// before either entry is applied. Both entries are lost.
task automatic hold_reset_round();
  longint      p;
  longint      marker;
  int unsigned calib_addr;
  int unsigned pu_addr;
  bit [31:0]   calib_value;
  bit [31:0]   pu_value;
  calib_addr = A_BIN_EDGE + 4 * 2;
  pu_addr = PU_A_EDGE + 4 * 3;
  calib_value = 32'd150;
  pu_value = 32'd250;
  wait_for_step();
  p = mon_p(sources.abs_of(predictor.cycle) + 2);
  pu_window_write_at(p, calib_addr, calib_value, "calibration write held at the reset");
  pu_window_write_at(p + 5, pu_addr, pu_value, "pileup write held at the reset");
  check(hold_apply(HOLD_CALIB, p) > p + 8 && hold_apply(HOLD_PU, p + 5) > p + 8,
        "both entries still held when the reset falls before P(C)+8");
  hold_reset(4);
  hold_read_at(predictor.cycle + 8, calib_addr, hold_reset_value(calib_addr), "calibration entry held at the reset, read after it");
  hold_read_at(predictor.cycle + 8, pu_addr, hold_reset_value(pu_addr), "pileup entry held at the reset, read after it");
  configure(PU_ORBIT, 4);
  hold_establish(0, 4, marker);
  hold_wait_running();
  pu_wait_frame(sources.abs_of(marker + 1) + 3);
  hold_read_at(predictor.cycle + 8, calib_addr, hold_reset_value(calib_addr), "calibration entry lost at the reset, read in traffic");
  hold_read_at(predictor.cycle + 8, pu_addr, hold_reset_value(pu_addr), "pileup entry lost at the reset, read in traffic");
endtask

task automatic test_hold_flush_idle();
  int depths[6];
  hold_begin();
  hold_idle_round(1, 0, -5);
  hold_idle_round(0, -5, 0);
  hold_idle_round(0, 1, -4);
  hold_idle_round(0, -4, 1);
  hold_idle_round(0, -1, 4);
  hold_idle_round(0, 4, -1);

  depths = '{8, 5, 7, 4, 8, 6};
  for (int n = 0; n < 6; n++) hold_flush_round(n % 2, n / 2, depths[n]);

  hold_cross_round(HOLD_CALIB);
  hold_cross_round(HOLD_PU);

  hold_reset_round();
  hold_summary("hold_flush_idle");
endtask

`MZG_TOP_TEST("hold_calib_sweep", test_hold_sweep(HOLD_CALIB))
`MZG_TOP_TEST("hold_pu_sweep", test_hold_sweep(HOLD_PU))
`MZG_TOP_TEST("hold_flush_idle", test_hold_flush_idle())
