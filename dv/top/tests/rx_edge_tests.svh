// RECEIVER LOCK AT THE EDGES OF AN ACQUISITION
// A re-timing flush at every offset around a marker frame and just after a slipped frame,
// masks for the crossing after an acquisition and for the crossing of the marker frame, and
// resyncs in every phase of the marker frame's crossing and the one after. Besides the
// comparison with the model, each test reads LANE_LOCK back to back, every second cycle, and
// checks it against the register map's set and clear cycles, and checks lane 1 word 6 bits
// 1:0 of the frames it names.
// Where a lock taken by a frame of crossing N would be set after the clear of a resync in
// crossing N, the register map gives both cycles, so the bit is not checked between the two.
// It is checked from the word-8 slot of the crossing-(N+1) frame plus two on.

localparam int EDGE_DEPTH = 8;

// SOURCE SWITCH AT A RE-TIMING
// The sources move to the new timing in cycle F-2, after the step of F-3, so that the marker
// of the new timing falls in F-1 and the old frames are cut only where the flush drops them.
// The slip trials move them in F instead and send the marker themselves, so that every old
// word up to F-1 is sent.
longint edge_restart_at = -1;
int     edge_restart_len = 1;
int     edge_restart_lead = 2;

always @(predictor_stepped) begin
  if (edge_restart_at >= 0 && predictor.cycle == edge_restart_at - edge_restart_lead) begin
    sources.restart(edge_restart_at, edge_restart_len);
    edge_restart_at = -1;
  end
end

// LANE_LOCK PLAN
// Per lane, the cycles from which the bit takes a value, in time order, and windows in which
// it is not checked. Before the first planned change a lane is not checked.
longint edge_change_at[REF_LANES][$];
bit     edge_change_to[REF_LANES][$];
longint edge_skip_from[REF_LANES][$];
longint edge_skip_to[REF_LANES][$];   // first cycle checked again
int     edge_lock_checks;
longint edge_read_setups[$];           // setup cycles of the LANE_LOCK reads checked

function automatic void edge_plan_clear();
  for (int l = 0; l < REF_LANES; l++) begin
    edge_change_at[l].delete();
    edge_change_to[l].delete();
    edge_skip_from[l].delete();
    edge_skip_to[l].delete();
  end
endfunction

function automatic void edge_plan(int lane, longint at, bit value);
  int i;
  i = edge_change_at[lane].size();
  while (i > 0 && edge_change_at[lane][i-1] > at) i--;
  edge_change_at[lane].insert(i, at);
  edge_change_to[lane].insert(i, value);
endfunction

function automatic void edge_plan_skip(int lane, longint from, longint to);
  edge_skip_from[lane].push_back(from);
  edge_skip_to[lane].push_back(to);
endfunction

// 1 or 0, or -1 where the plan does not decide
function automatic int edge_lock_at(int lane, longint c);
  int value;
  foreach (edge_skip_from[lane][i])
    if (c >= edge_skip_from[lane][i] && c < edge_skip_to[lane][i]) return -1;
  value = -1;
  foreach (edge_change_at[lane][i]) if (edge_change_at[lane][i] <= c) value = int'(edge_change_to[lane][i]);
  return value;
endfunction

// BACK-TO-BACK TRANSFERS
// Register-file transfers in one chain, the first with setup cycle first. The setup cycles are
// taken from the completions the bench records, so a late start shifts the expectations with
// it and is reported.
task automatic edge_chain(longint first, bit write[$], int unsigned addr[$], bit [31:0] wdata[$],
                          output longint setup[$], output bit [31:0] rdata[$], input string what);
  int  access[$];
  bit  err[$];
  int  start;
  setup.delete();
  rx_wait_until(first);
  start = transfer_done.size();
  track_transfers = 1;
  host.chain(write, addr, wdata, access, rdata, err);
  track_transfers = 0;
  if (transfer_done.size() - start != addr.size()) begin
    fail($sformatf("%s: %0d of %0d transfers seen", what, transfer_done.size() - start, addr.size()), 1);
    return;
  end
  for (int i = 0; i < addr.size(); i++) begin
    setup.push_back(transfer_done[start + i] - longint'(access[i]));
    check(!err[i], $sformatf("%s: transfer %04h in cycle %0d without PSLVERR", what, addr[i], setup[i]));
  end
  transfer_done.delete();
  check(setup[0] == first, $sformatf("%s: first setup in cycle %0d, planned %0d", what, setup[0], first));
endtask

// Reads of LANE_LOCK0 (or LANE_LOCK1 when upper) with setup cycles first, first+2, ... up to last
task automatic edge_lock_reads(longint first, longint last, bit upper, string what);
  bit          write[$];
  int unsigned addr[$];
  bit [31:0]   wdata[$];
  longint      setup[$];
  bit [31:0]   rdata[$];
  for (longint c = first; c <= last; c += 2) begin
    write.push_back(1'b0);
    addr.push_back(upper ? A_LANE_LOCK1 : A_LANE_LOCK0);
    wdata.push_back(32'h0);
  end
  edge_chain(first, write, addr, wdata, setup, rdata, what);
  edge_check_locks(setup, rdata, write, addr, what);
endtask

// Each LANE_LOCK read of a chain against the plan, in its setup cycle
function automatic void edge_check_locks(longint setup[$], bit [31:0] rdata[$], bit write[$], int unsigned addr[$],
                                         string what);
  for (int i = 0; i < setup.size(); i++) begin
    int base;
    if (write[i] || (addr[i] != A_LANE_LOCK0 && addr[i] != A_LANE_LOCK1)) continue;
    base = (addr[i] == A_LANE_LOCK1) ? 32 : 0;
    edge_read_setups.push_back(setup[i]);
    for (int b = 0; b < 32 && base + b < REF_LANES; b++) begin
      int expected;
      expected = edge_lock_at(base + b, setup[i]);
      if (expected < 0) continue;
      edge_lock_checks++;
      check(rdata[i][b] == 1'(expected),
            $sformatf("%s: LANE_LOCK of lane %0d (skew %0d) read in cycle %0d is %0b, expected %0b", what, base + b,
                      sources.skew[base + b], setup[i], rdata[i][b], expected));
    end
    if (base == 32) check(rdata[i][31:16] == 16'h0, $sformatf("%s: LANE_LOCK1 bits 31:16 clear", what));
  end
endfunction

// LANE 1 WORD 6 PLAN
// Bits 1:0 expected in the frame whose word 0 leaves in a given cycle, and cycles in which no
// frame may start, all checked once the frames have left.
bit [1:0] edge_flags_due[longint];
string    edge_flags_what[longint];
string    edge_absent[longint];

function automatic void edge_expect_flags(longint start, bit [1:0] flags, string what);
  edge_flags_due[start] = flags;
  edge_flags_what[start] = what;
endfunction

function automatic void edge_check_flags();
  foreach (edge_flags_due[start]) begin
    if (!rx_flags_seen.exists(start)) begin
      fail($sformatf("%s: no output frame at cycle %0d", edge_flags_what[start], start), 1);
      continue;
    end
    check(rx_flags_seen[start][1:0] == edge_flags_due[start],
          $sformatf("%s: frame at cycle %0d has lane 1 word 6 bits 1:0 %02b, expected %02b", edge_flags_what[start],
                    start, rx_flags_seen[start][1:0], edge_flags_due[start]));
  end
  foreach (edge_absent[start])
    check(!rx_flags_seen.exists(start), $sformatf("%s: no frame at cycle %0d", edge_absent[start], start));
  edge_flags_due.delete();
  edge_flags_what.delete();
  edge_absent.delete();
endfunction

function automatic longint edge_anchor();
  return longint'(predictor.align_in_force + SPEC_D_OFFSET);
endfunction

// Slipped frames counted per lane, by the slip trials only
int edge_slipped[REF_LANES];

task automatic edge_end_checks(string what);
  edge_check_flags();
  apb_expect(A_STATUS, 32'h0, 32'h0000_004E, {what, ": no marker, frame, lock or skew error"});
  for (int l = 0; l < REF_LANES; l++) rx_expect_lane_locked(l, 1, what);
  expect_lanes_locked({48{1'b1}}, {what, ": every lane locked at the end"});
  for (int l = 0; l < REF_LANES; l++)
    rx_expect_counts(l, 0, edge_slipped[l], {what, ": nothing counted but the slips kept by a flush"});
  check(edge_lock_checks > 0, $sformatf("%s: %0d LANE_LOCK bits checked", what, edge_lock_checks));
  $display("%s: %0d LANE_LOCK bits checked", what, edge_lock_checks);
  common_end_checks();
  drain_outputs();
endtask

// RE-TIMING AROUND AN ACQUISITION
// ORBIT_LEN 12, lane l at skew l%9. Each trial resyncs in crossing 2, drops the marker that
// would end the orbit, and re-times with a marker in F-1, so every lane acquires on its
// crossing-0 marker frame (word-8 slot x) unless the flush drops that frame. F is placed at
// x-2 to x+12 of a probe lane whose skew changes from trial to trial, so each trial also puts
// the other skews at the eight offsets either side. The reads alternate between LANE_LOCK0
// and LANE_LOCK1 and between the parities of F.
localparam int EDGE_FLUSH_LEN = 12;
localparam int EDGE_FLUSH_RESYNC = 2;

task automatic edge_flush_trial(int offset, int trial);
  longint p0;
  longint resync;
  longint flush;
  longint first;
  int     probe;
  int     probe_skew;
  string  what;
  probe_skew = (4 * trial) % 9;
  probe = probe_skew + 9 * (trial % 3);
  what = $sformatf("flush at x%s%0d of lane %0d (skew %0d)", (offset < 0) ? "-" : "+", (offset < 0) ? -offset : offset,
                   probe, probe_skew);
  wait_for_step();
  p0 = next_crossing_cycle(0, 9 * EDGE_FLUSH_LEN);
  resync = p0 - 9 * (EDGE_FLUSH_LEN - EDGE_FLUSH_RESYNC) + (trial % 9);
  flush = p0 + probe_skew + 8 + offset;
  $display("%s: crossing 0 at cycle %0d, resync in %0d, flush in %0d", what, p0, resync, flush);
  schedule_fc(resync, 2);
  schedule_fc(p0 - 1, 0);
  edge_restart_at = flush;
  edge_restart_len = EDGE_FLUSH_LEN;
  edge_restart_lead = 2;

  // LANE_LOCK: cleared by the resync, set from x+4 if the flush keeps the marker frame,
  // cleared from F+1, set again from x'+4 by the marker frame of the new timing
  edge_plan_clear();
  for (int l = 0; l < REF_LANES; l++) begin
    longint x;
    x = p0 + longint'(sources.skew[l]) + 8;
    edge_plan(l, p0 - 9 * (EDGE_FLUSH_LEN - EDGE_FLUSH_RESYNC - 1) + 1, 1'b0);
    if (x <= flush - 4) edge_plan(l, x + 4, 1'b1);
    // A lane at skew 7 gets the first sof of the new timing in F-2. Where that is the word-8
    // slot of a frame after the marker frame, the frame is slipped and loses lock, so the lane
    // reads cleared from F although the flush drops the frame.
    if (sources.skew[l] == 7 && flush - 2 > x && (flush - 2 - x) % 9 == 0) edge_plan(l, flush, 1'b0);
    edge_plan(l, flush + 1, 1'b0);
    edge_plan(l, flush + longint'(sources.skew[l]) + 8 + 4, 1'b1);
  end

  // frames of the old orbit: those of crossings after the resync are unlocked, and those whose
  // word 0 would leave after F are dropped
  for (int k = 0; k <= EDGE_FLUSH_LEN; k++) begin
    longint start;
    start = p0 - 9 * longint'(EDGE_FLUSH_LEN - k) + edge_anchor();
    if (start <= flush)
      edge_expect_flags(start, (k > EDGE_FLUSH_RESYNC && k < EDGE_FLUSH_LEN) ? 2'b01 : 2'b00,
                        $sformatf("%s, old crossing %0d", what, k % EDGE_FLUSH_LEN));
    else
      edge_absent[start] = $sformatf("%s, old crossing %0d dropped", what, k % EDGE_FLUSH_LEN);
  end
  for (int k = 0; k < 3; k++)
    edge_expect_flags(flush + 9 * k + edge_anchor(), 2'b00, $sformatf("%s, re-timed crossing %0d", what, k));

  // STATUS and the probe lane's counters while the trial is still ahead
  apb_expect(A_STATUS, 32'h0, 32'h0000_000C, {what, ": no bad frame or lock loss before the trial"});
  rx_expect_counts(probe, 0, 0, {what, ": probe lane before the trial"});

  // reads every second cycle from P(0)+8, through F or F+1, past the relock of skew 8
  first = p0 + 8;
  if ((flush + longint'((trial / 2) % 2) - first) % 2 != 0) first++;
  edge_lock_reads(first, flush + 22, trial % 2, what);
  check(predictor.flush_time == flush, $sformatf("%s: model flushed in cycle %0d", what, predictor.flush_time));

  apb_expect(A_STATUS, 32'h0, 32'h0000_000C, {what, ": no bad frame or lock loss from the flush"});
  rx_expect_counts(probe, 0, 0, {what, ": probe lane after the flush"});
  for (int l = 0; l < REF_LANES; l++) rx_expect_lane_locked(l, 1, {what, ": relocked on the new marker frame"});
  expect_lanes_locked({48{1'b1}}, {what, ": every lane relocked on the marker frame of the new timing"});
endtask

// SLIPPED FRAME BEFORE A FLUSH
// Same orbit and skews. A lane at skew 4 has its crossing-N frame slipped by the next frame
// coming one word early, whose sof falls in the word-8 slot x = P(N)+12. A resync in phase 0
// to 2 of crossing N+1, before x, makes the marker in F-1 a re-timing, with F from x+1 to x+5.
// Each F is run at both parities of the reads, so every cycle from F-7 to F+21 is read. The
// slipping lane reads cleared from x+2 and the others from F+1. The slipped frame is dropped
// without a count or a STATUS bit when x is F-3 or later, and counted with a lock loss when x
// is F-4 or F-5.
localparam int EDGE_SLIP_CROSSING = 4;
bit [5:0] edge_slip_reads[int];   // per offset, LANE_LOCK read in F-3 to F+2


task automatic edge_slip_trial(int offset, int trial);
  longint pn;
  longint x;
  longint resync;
  longint flush;
  longint first;
  int     lane;
  string  what;
  lane = 4 + 9 * (trial % 4);
  what = $sformatf("lane %0d slipped in x, flush in x+%0d, reads in F%s", lane, offset,
                   (trial % 2 == 0) ? "-3, F-1 and F+1" : "-2, F and F+2");
  wait_for_step();
  pn = next_crossing_cycle(EDGE_SLIP_CROSSING, 9 * EDGE_FLUSH_LEN);
  x = pn + longint'(sources.skew[lane]) + 8;
  resync = pn + 9 + longint'(trial % 3);
  flush = x + longint'(offset);
  $display("%s: crossing N at cycle %0d, slip in %0d, resync in %0d, flush in %0d", what, pn, x, resync, flush);
  sources.set_fault(lane, sources.abs_of(pn) + 1, FAULT_EARLY_SLIP);
  schedule_fc(resync, 2);
  schedule_fc(flush - 1, 1);
  edge_restart_at = flush;
  edge_restart_len = EDGE_FLUSH_LEN;
  edge_restart_lead = 0;

  // LANE_LOCK: every lane locked, the slipping lane cleared from x+2 and every lane from F+1,
  // set again from x'+4 by the marker frame of the new timing
  edge_plan_clear();
  first = flush - 7 + longint'(trial % 2);
  for (int l = 0; l < REF_LANES; l++) begin
    edge_plan(l, first, 1'b1);
    edge_plan(l, flush + 1, 1'b0);
    edge_plan(l, flush + longint'(sources.skew[l]) + 8 + 4, 1'b1);
  end
  edge_plan(lane, x + 2, 1'b0);

  // frames whose word 0 would leave after F are dropped, the slipped frame's crossing with them
  for (int k = -8; k <= 1; k++) begin
    longint start;
    string  name;
    start = pn + 9 * longint'(k) + edge_anchor();
    name = (k == 0) ? "N" : $sformatf("N%s%0d", (k > 0) ? "+" : "", k);
    if (start <= flush) edge_expect_flags(start, 2'b00, $sformatf("%s, crossing %s", what, name));
    else edge_absent[start] = $sformatf("%s, crossing %s dropped", what, name);
  end
  for (int k = 0; k < 3; k++)
    edge_expect_flags(flush + 9 * k + edge_anchor(), 2'b00, $sformatf("%s, re-timed crossing %0d", what, k));

  edge_read_setups.delete();
  edge_lock_reads(first, flush + 21, 1'b0, what);
  check(predictor.flush_time == flush, $sformatf("%s: model flushed in cycle %0d", what, predictor.flush_time));
  if (!edge_slip_reads.exists(offset)) edge_slip_reads[offset] = '0;
  foreach (edge_read_setups[i])
    if (edge_read_setups[i] >= flush - 3 && edge_read_setups[i] <= flush + 2)
      edge_slip_reads[offset][int'(edge_read_setups[i] - flush + 3)] = 1'b1;
  if (trial % 2 == 1)
    check(edge_slip_reads[offset] == 6'h3F,
          $sformatf("flush in x+%0d: LANE_LOCK read in F-3 to F+2 %06b, every cycle expected", offset,
                    edge_slip_reads[offset]));

  // Bit 2 of a counted slip waits for T(N)+49, after the flush has dropped crossing N, while
  // the model sets it with the count. It is not read, and both bits are cleared for the next
  // trial.
  if (offset >= 4) begin
    edge_slipped[lane]++;
    apb_expect(A_STATUS, 32'h0000_0008, 32'h0000_0008, {what, ": the counted slip loses lock"});
    apb_write(A_STATUS, 32'h0000_000C);
  end else begin
    apb_expect(A_STATUS, 32'h0, 32'h0000_000C, {what, ": no bad frame or lock loss from the dropped frame"});
  end
  rx_expect_counts(lane, 0, edge_slipped[lane], {what, ": slipping lane"});
  for (int l = 0; l < REF_LANES; l++) rx_expect_lane_locked(l, 1, {what, ": relocked on the new marker frame"});
endtask

task automatic test_rx_acquire_flush();
  string what;
  what = "rx_acquire_flush";
  for (int l = 0; l < REF_LANES; l++) sources.skew[l] = l % 9;
  for (int l = 0; l < REF_LANES; l++) edge_slipped[l] = 0;
  rx_plan_grids(EDGE_FLUSH_LEN);
  rx_start(EDGE_FLUSH_LEN, EDGE_DEPTH);
  for (int trial = 0; trial < 15; trial++) edge_flush_trial(trial - 2, trial);
  for (int trial = 0; trial < 10; trial++) edge_slip_trial(1 + trial / 2, trial);
  rx_wait_until(predictor.flush_time + 9 * 3 + edge_anchor() + 10);
  edge_end_checks(what);
endtask

// MASKS AROUND AN ACQUISITION
// ORBIT_LEN 6, lane l at skew l%9, lanes 32 to 47 masked from the start. Unmasks taking effect
// in P(N)-1 and in P(N) show which crossing a mask is used by, and masks of lanes 0 to 31 for
// the crossing straight after their acquisition show the unlock of a masked frame, at both
// parities of the reads.
localparam int EDGE_MASK_LEN = 6;

function automatic void edge_mask_flags(int from, int to, bit [1:0] flags, string what);
  for (int k = from; k <= to; k++) edge_expect_flags(rx_start_of(k), flags, $sformatf("%s, crossing %0d", what, k));
endfunction

// Lanes of a LANE_LOCK word locked from their crossing-k marker frame, with the frame of
// crossing k+1 masked
function automatic void edge_plan_masked_after(int base, int k, longint unlocked_from);
  for (int l = base; l < base + 32 && l < REF_LANES; l++) begin
    longint x;
    x = rx_p(k) + longint'(sources.skew[l]) + 8;
    edge_plan(l, unlocked_from, 1'b0);
    edge_plan(l, x + 4, 1'b1);
    edge_plan(l, x + 9 + 2, 1'b0);
  end
endfunction

// One or two register-file writes, then reads of LANE_LOCK0 (or LANE_LOCK1 when upper), all
// back to back from setup cycle first. Returns the cycles the writes took effect in.
task automatic edge_writes_reads(longint first, int writes, int unsigned addr0, bit [31:0] value0,
                                 int unsigned addr1, bit [31:0] value1, int reads, bit upper, string what,
                                 output longint effect[$]);
  bit          write[$];
  int unsigned addr[$];
  bit [31:0]   wdata[$];
  longint      setup[$];
  bit [31:0]   rdata[$];
  effect.delete();
  for (int i = 0; i < writes; i++) begin
    write.push_back(1'b1);
    addr.push_back((i == 0) ? addr0 : addr1);
    wdata.push_back((i == 0) ? value0 : value1);
  end
  for (int i = 0; i < reads; i++) begin
    write.push_back(1'b0);
    addr.push_back(upper ? A_LANE_LOCK1 : A_LANE_LOCK0);
    wdata.push_back(32'h0);
  end
  edge_chain(first, write, addr, wdata, setup, rdata, what);
  if (setup.size() != addr.size()) return;
  for (int i = 0; i < writes; i++) effect.push_back(setup[i] + 1);
  edge_check_locks(setup, rdata, write, addr, what);
endtask

task automatic test_rx_acquire_mask();
  longint effect[$];
  string  what;
  what = "rx_acquire_mask";
  for (int l = 0; l < REF_LANES; l++) sources.skew[l] = l % 9;
  rx_plan_grids(EDGE_MASK_LEN);
  apb_write(A_LANE_MASK1, 32'h0000_FFFF);
  rx_start(EDGE_MASK_LEN, EDGE_DEPTH);

  // Lanes 32 to 47 unmasked by a write taking effect in P(6), so crossing 6 still masks them
  edge_plan_clear();
  for (int l = 32; l < REF_LANES; l++) edge_plan(l, 0, 1'b0);
  edge_writes_reads(rx_p(6) - 1, 1, A_LANE_MASK1, 32'h0, 0, 32'h0, 10, 1'b1, "lanes 32 to 47 unmasked in P(6)", effect);
  check(effect.size() == 1 && effect[0] == rx_p(6), "unmask write takes effect in P(6)");
  edge_mask_flags(0, 0, 2'b00, "lanes 0 to 31 acquire");
  edge_mask_flags(1, 5, 2'b00, "lanes 32 to 47 masked");
  edge_mask_flags(6, 6, 2'b00, "lanes 32 to 47 masked for the marker frame");
  edge_mask_flags(7, 11, 2'b01, "lanes 32 to 47 unmasked and unlocked");
  edge_mask_flags(12, 14, 2'b00, "lanes 32 to 47 locked on the next marker frame");

  // lanes 32 to 47 locked, then masked from crossing 15: cleared from x+2 of that frame
  edge_plan_clear();
  for (int l = 32; l < REF_LANES; l++) begin
    edge_plan(l, 0, 1'b1);
    edge_plan(l, rx_p(15) + longint'(sources.skew[l]) + 8 + 2, 1'b0);
  end
  edge_writes_reads(rx_p(14) + 4, 1, A_LANE_MASK1, 32'h0000_FFFF, 0, 32'h0, 0, 1'b1, "mask from crossing 15", effect);
  edge_lock_reads(rx_p(15) + 8, rx_p(16) + 12, 1'b1, "lanes 32 to 47 masked while locked");
  edge_mask_flags(15, 17, 2'b00, "lanes 32 to 47 masked");

  // Lanes 32 to 39 unmasked in P(18)-1 and lanes 40 to 47 in P(18)+1: only the first group
  // acquires on the crossing-18 marker frame
  edge_plan_clear();
  for (int l = 32; l < REF_LANES; l++) begin
    edge_plan(l, 0, 1'b0);
    if (l < 40) edge_plan(l, rx_p(18) + longint'(sources.skew[l]) + 8 + 4, 1'b1);
  end
  edge_writes_reads(rx_p(18) - 2, 2, A_LANE_MASK1, 32'h0000_FF00, A_LANE_MASK1, 32'h0, 11, 1'b1,
                    "lanes 32 to 39 acquire, 40 to 47 wait", effect);
  check(effect.size() == 2 && effect[0] == rx_p(18) - 1 && effect[1] == rx_p(18) + 1,
        "unmask writes take effect in P(18)-1 and P(18)+1");
  apb_expect(A_STATUS, 32'h0, 32'h0000_000C, {what, ": masking locked lanes loses no lock"});
  edge_mask_flags(18, 18, 2'b00, "lanes 32 to 39 acquire, 40 to 47 masked");
  edge_mask_flags(19, 23, 2'b01, "lanes 40 to 47 unmasked and unlocked");
  edge_mask_flags(24, 28, 2'b00, "every lane locked");

  // Resync in phase 0 of crossing 29: every lane acquires on its crossing-30 marker frame.
  // Lanes 0 to 31 are masked for crossing 31 by a write taking effect in P(30)+3 and unmasked
  // from crossing 32 by one taking effect in P(31)+3.
  schedule_fc(rx_p(29), 2);
  edge_plan_clear();
  edge_plan_masked_after(0, 30, rx_p(30) + 1);
  edge_writes_reads(rx_p(30) + 2, 1, A_LANE_MASK0, 32'hFFFF_FFFF, 0, 32'h0, 3, 1'b0, "before the crossing-30 locks",
                    effect);
  check(effect.size() == 1 && effect[0] == rx_p(30) + 3, "mask write takes effect in P(30)+3");
  edge_writes_reads(rx_p(31) + 2, 1, A_LANE_MASK0, 32'h0, 0, 32'h0, 11, 1'b0,
                    "masked straight after the acquisition, even reads", effect);
  check(effect.size() == 1 && effect[0] == rx_p(31) + 3, "unmask write takes effect in P(31)+3");
  edge_mask_flags(29, 29, 2'b00, "crossing of the resync");
  edge_mask_flags(30, 30, 2'b00, "every lane acquires");
  edge_mask_flags(31, 31, 2'b00, "lanes 0 to 31 masked after their acquisition");
  edge_mask_flags(32, 35, 2'b01, "lanes 0 to 31 unmasked and unlocked");

  // The same at the other parity: lanes 0 to 31 acquire on the crossing-36 marker frame,
  // masked for crossing 37 from P(36)+3, unmasked from crossing 38 by a write in P(37)+2
  edge_plan_clear();
  edge_plan_masked_after(0, 36, 0);
  edge_writes_reads(rx_p(36) + 2, 1, A_LANE_MASK0, 32'hFFFF_FFFF, 0, 32'h0, 2, 1'b0, "before the crossing-36 locks",
                    effect);
  check(effect.size() == 1 && effect[0] == rx_p(36) + 3, "mask write takes effect in P(36)+3");
  edge_writes_reads(rx_p(37) + 1, 1, A_LANE_MASK0, 32'h0, 0, 32'h0, 11, 1'b0,
                    "masked straight after the acquisition, odd reads", effect);
  check(effect.size() == 1 && effect[0] == rx_p(37) + 2, "unmask write takes effect in P(37)+2");
  edge_mask_flags(36, 37, 2'b00, "lanes 0 to 31 acquire, then masked");
  edge_mask_flags(38, 41, 2'b01, "lanes 0 to 31 unmasked and unlocked");
  edge_mask_flags(42, 43, 2'b00, "every lane locked again");

  rx_wait_until(rx_start_of(43) + 10);
  edge_end_checks(what);
endtask

// RESYNCS AROUND AN ACQUISITION
// ORBIT_LEN 8, lanes at skews 0, 4 and 8. A resync in crossing 3 of the first orbit unlocks
// every lane, so each later orbit starts with an acquisition. Trial i resyncs in phase i%9 of
// crossing i/9 of its orbit, which again leaves the lanes unlocked for the next orbit.
localparam int EDGE_RESYNC_LEN = 8;
localparam int EDGE_DARK_LANE = 7;

task automatic edge_resync_trial(int trial);
  int     crossing;
  int     phase;
  int     base;
  longint resync;
  longint clear;
  string  what;
  crossing = trial / 9;
  phase = trial % 9;
  base = EDGE_RESYNC_LEN * (trial + 1);
  resync = rx_p(base + crossing) + phase;
  clear = rx_p(base + crossing + 1) + 1;
  what = $sformatf("resync in phase %0d of crossing %0d", phase, crossing);
  schedule_fc(resync, 2);

  // the lock of the crossing-0 marker frame, cleared from P(N+1)+1
  edge_plan_clear();
  for (int l = 0; l < REF_LANES; l++) begin
    longint x;
    x = rx_p(base) + longint'(sources.skew[l]) + 8;
    edge_plan(l, rx_p(base), 1'b0);
    if (x + 4 < clear) begin
      edge_plan(l, x + 4, 1'b1);
      edge_plan(l, clear, 1'b0);
    end else begin
      edge_plan(l, x + 4, 1'b0);
      edge_plan_skip(l, x + 4, rx_p(base + crossing + 1) + longint'(sources.skew[l]) + 8 + 2);
    end
  end
  edge_lock_reads(rx_p(base) + 10 + longint'(trial % 2), rx_p(base) + 42, (trial / 2) % 2, what);

  edge_expect_flags(rx_start_of(base), 2'b00, {what, ": the marker frame acquires"});
  edge_expect_flags(rx_start_of(base + 1), (crossing == 0) ? 2'b01 : 2'b00, {what, ": crossing 1"});
  for (int k = 2; k < EDGE_RESYNC_LEN; k++)
    edge_expect_flags(rx_start_of(base + k), 2'b01, $sformatf("%s: crossing %0d unlocked", what, k));
endtask

// Resyncs in count consecutive crossings from crossing 1 of the orbit at base, while the dark
// lane sends nothing in crossings 2 to 7. Its lock of crossing 0 is never current again, so
// none of its missing frames is counted, and it locks on its next marker frame.
task automatic edge_resync_series(int count, int base);
  string what;
  what = $sformatf("%0d resyncs in a row around a dark lane", count);
  for (int i = 0; i < count; i++) schedule_fc(rx_p(base + 1 + i) + (2 * i + count) % 9, 2);
  for (int k = 2; k < EDGE_RESYNC_LEN; k++) sources.set_fault(EDGE_DARK_LANE, base + k, FAULT_LOSS);

  edge_plan_clear();
  for (int l = 0; l < REF_LANES; l++) begin
    edge_plan(l, rx_p(base + 2) + 1, 1'b0);
    edge_plan(l, rx_p(base + EDGE_RESYNC_LEN) + longint'(sources.skew[l]) + 12, 1'b1);
  end
  edge_lock_reads(rx_p(base + 2) + 1, rx_p(base + EDGE_RESYNC_LEN) + 22, count % 2, what);
  rx_expect_counts(EDGE_DARK_LANE, 0, 0, {what, ": the dark lane's missing frames"});
  apb_expect(A_STATUS, 32'h0, 32'h0000_000C, {what, ": no bad frame or lock loss"});

  edge_expect_flags(rx_start_of(base), 2'b00, {what, ": crossing 0"});
  edge_expect_flags(rx_start_of(base + 1), 2'b00, {what, ": crossing of the first resync"});
  for (int k = 2; k < EDGE_RESYNC_LEN; k++)
    edge_expect_flags(rx_start_of(base + k), 2'b01, $sformatf("%s: crossing %0d unlocked", what, k));
  edge_expect_flags(rx_start_of(base + EDGE_RESYNC_LEN), 2'b00, {what, ": every lane locked again"});
endtask

task automatic test_rx_acquire_resync();
  string what;
  int    base;
  what = "rx_acquire_resync";
  for (int l = 0; l < REF_LANES; l++) sources.skew[l] = 4 * (l % 3);
  rx_plan_grids(EDGE_RESYNC_LEN);
  rx_start(EDGE_RESYNC_LEN, EDGE_DEPTH);
  schedule_fc(rx_p(3) + 3, 2);
  for (int trial = 0; trial < 18; trial++) edge_resync_trial(trial);

  // the last trial leaves every lane unlocked until the marker frame of the next orbit, which
  // locks them again before the series
  base = EDGE_RESYNC_LEN * 20;
  for (int count = 3; count <= 5; count++) begin
    edge_resync_series(count, base);
    base += 2 * EDGE_RESYNC_LEN;
  end
  rx_wait_until(rx_start_of(base - EDGE_RESYNC_LEN) + 10);
  edge_end_checks(what);
endtask

`MZG_TOP_TEST("rx_acquire_flush", test_rx_acquire_flush())
`MZG_TOP_TEST("rx_acquire_mask", test_rx_acquire_mask())
`MZG_TOP_TEST("rx_acquire_resync", test_rx_acquire_resync())
