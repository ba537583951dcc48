// Self-checking testbench of the monitoring block against a cycle model of spy and playback.
module tb_monitor;
  import mzg_pkg::*;

  localparam mzg_cfg_t CFG = MZG_CFG_DEFAULT;
  localparam int ORBIT = 16;
  localparam int HIST = 128;
  localparam int DEPTH = MON_DEPTH;
  localparam int CROSSINGS = MON_CROSSINGS;
  localparam int IN_SLOTS = MON_IN_SLOTS;
  localparam int SLOTS = MON_SLOTS;
  localparam int L = int'(latency(CFG));
  // The aligner reads word j of crossing N at P(N)+A+j+READ_SLOT and releases it at
  // P(N)+A+j+RELEASE.
  localparam int READ_SLOT = int'(CFG.rx_stages);
  localparam int RELEASE = int'(release_offset(CFG));
  localparam int BUS_TIMEOUT = 50;
  localparam int WATCHDOG_CYCLES = 400000;

  // REGISTER MAP
  localparam int MON_MODE = 'h8000;
  localparam int MON_ARM = 'h8004;
  localparam int MON_STOP = 'h8008;
  localparam int MON_WINDOW = 'h800C;
  localparam int MON_LANE = 'h8020;
  localparam int MON_SLOT_STATUS = 'h8040;
  localparam int MON_DATA = 'hC000;
  localparam int MON_FLAGS = 'hC004;

  logic clk;
  logic rst_n;
  int   cyc;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned passed;
  int unsigned failed;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cyc, what);
    end
  endfunction

  // TIMING
  // The bench plays the control block: a restart request in cycle t makes t+1 phase 0 of
  // crossing 0, with a flush when timing was already running.
  logic        t_running;
  logic        t_flush;
  logic [ 3:0] t_phase;
  logic [11:0] t_crossing;
  logic [11:0] t_orbit;
  logic [ 3:0] t_depth;
  int          t_tick;
  int          epoch;
  bit          restart_req;
  int          restart_orbit;
  int          restart_depth;
  mzg_timing_t timing;
  logic        test_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_running  <= 1'b0;
      t_flush    <= 1'b0;
      t_phase    <= '0;
      t_crossing <= '0;
      t_orbit    <= 12'(ORBIT_LEN_RESET);
      t_depth    <= 4'(MAX_SKEW);
      t_tick     <= 0;
    end else begin
      t_flush <= 1'b0;
      if (restart_req) begin
        t_running  <= 1'b1;
        t_flush    <= t_running;
        t_phase    <= '0;
        t_crossing <= '0;
        t_orbit    <= 12'(restart_orbit);
        t_depth    <= 4'(restart_depth);
        t_tick     <= 0;
        epoch      <= epoch + 1;
      end else if (t_running) begin
        t_tick <= t_tick + 1;
        if (t_phase == 4'd8) begin
          t_phase    <= '0;
          t_crossing <= (t_crossing == t_orbit - 1'b1) ? '0 : t_crossing + 1'b1;
        end else begin
          t_phase <= t_phase + 1'b1;
        end
      end
    end
  end

  always_comb begin
    timing                = '0;
    timing.running        = t_running;
    timing.flush          = t_flush;
    timing.phase          = t_phase;
    timing.crossing       = t_crossing;
    timing.crossing_start = t_running && (t_phase == '0);
    timing.orbit_len      = t_orbit;
    timing.align_depth    = t_depth;
  end

  // LINK AND OUTPUT LANES
  // Lane l sends word j of crossing n (counted from the last timing start) in cycle
  // P(n)+skew+j. A lane can be dead, or drop the sof of one crossing.
  int   src_skew[NUM_LANES];
  bit   dead[NUM_LANES];
  int   nosof[NUM_LANES];
  logic [PHASE_W-1:0] reg_skew[NUM_LANES];

  logic [NUM_LANES-1:0] link_valid;
  logic [NUM_LANES-1:0] link_sof;
  logic [NUM_LANES-1:0][LANE_W-1:0] link_data;
  logic [NUM_LANES-1:0][PHASE_W-1:0] lane_skew;
  logic [OUT_LANES-1:0] out_valid;
  logic [OUT_LANES-1:0] out_sof;
  logic [OUT_LANES-1:0][LANE_W-1:0] out_data;

  function automatic logic [31:0] word_hash(int source, int n, int j, int ep);
    logic [31:0] x;
    x = 32'h9E37_79B9 * 32'(source + 1) ^ 32'h85EB_CA6B * 32'(n + 7) ^
        32'hC2B2_AE35 * 32'(j + 3) ^ 32'h27D4_EB2F * 32'(ep + 1);
    return x ^ (x >> 15);
  endfunction

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      int t;
      t = t_tick - src_skew[l];
      link_valid[l] = 1'b0;
      link_sof[l]   = 1'b0;
      link_data[l]  = '0;
      if (t_running && !dead[l] && t >= 0) begin
        link_valid[l] = 1'b1;
        link_sof[l]   = (t % 9 == 0) && (t / 9 != nosof[l]);
        link_data[l]  = word_hash(l, t / 9, t % 9, epoch);
      end
      lane_skew[l] = reg_skew[l];
    end
    for (int o = 0; o < OUT_LANES; o++) begin
      int t;
      t = t_tick - (int'(t_depth) + 8 + L);
      out_valid[o] = 1'b0;
      out_sof[o]   = 1'b0;
      out_data[o]  = '0;
      if (t_running && t >= 0) begin
        out_valid[o] = 1'b1;
        out_sof[o]   = t % 9 == 0;
        out_data[o]  = word_hash(100 + o, t / 9, t % 9, epoch);
      end
    end
  end

  // DESIGN
  mzg_rbus_req_t bus_req;
  mzg_rbus_rsp_t bus_rsp;
  mzg_play_t     play;
  logic          capture_done;
  logic          playback_done;
  logic          test_enable_ignored;

  mzg_monitor #(
      .CFG(CFG)
  ) u_monitor (
      .clk                  (clk),
      .rst_n                (rst_n),
      .timing_i             (timing),
      .test_enable_i        (test_enable),
      .link_valid_i         (link_valid),
      .link_sof_i           (link_sof),
      .link_data_i          (link_data),
      .lane_skew_i          (lane_skew),
      .out_valid_i          (out_valid),
      .out_sof_i            (out_sof),
      .out_data_i           (out_data),
      .play_o               (play),
      .rbus_req_i           (bus_req),
      .rbus_rsp_o           (bus_rsp),
      .capture_done_o       (capture_done),
      .playback_done_o      (playback_done),
      .test_enable_ignored_o(test_enable_ignored)
  );

  // MODEL STATE
  // Slot states as MON_SLOT_STATUS shows them: 0 idle, 1 armed, 2 capturing, 3 playing.
  int          m_state    [SLOTS];
  bit          m_play     [SLOTS];
  bit          m_done     [SLOTS];
  int          m_count    [SLOTS];
  bit          m_mode     [IN_SLOTS];
  int          m_lane     [IN_SLOTS];
  int          m_window;
  logic [33:0] mem_model  [SLOTS][DEPTH];

  // Capture
  int          cm_A       [SLOTS];
  int          cm_w       [SLOTS];
  int          cm_c0      [SLOTS];
  int          cm_depth   [SLOTS];
  int          cm_S       [SLOTS];
  bit          cm_S_known [SLOTS];
  logic [33:0] cm_sample  [SLOTS][DEPTH];

  // Playback
  int          pm_e;
  int          pm_P0      [IN_SLOTS];
  int          pm_depth   [IN_SLOTS];
  int          pm_klast   [IN_SLOTS];
  int          pm_last    [IN_SLOTS];  // last cycle with a played word on play_o
  bit          pm_window  [IN_SLOTS];

  // MON_STOP slots, applied in the cycle its write completes after the starts of that cycle
  logic [SLOTS-1:0] stop_set;

  // Event pulses expected in a cycle
  bit          cap_pulse  [int];
  bit          play_pulse [int];
  bit          ign_pulse  [int];

  // History of the ports the slots read
  logic [33:0] h_lane     [NUM_LANES][HIST];
  int          h_skew     [NUM_LANES][HIST];
  logic [33:0] h_out      [OUT_LANES][HIST];

  // Cover events of the verification plan
  bit          cov_sof_skew[MAX_SKEW+1];
  bit          cov_fallback;
  bit          cov_fallback_over_depth;
  bit          cov_never_locked;
  bit          cov_flush_capture;
  bit          cov_flush_playback;
  bit          cov_stop_playback;
  bit          cov_shared_lane;
  bit          cov_start_same_cycle;
  bit          cov_ignored;

  function automatic int write_lag(int s);
    return 2 + ((s < IN_SLOTS) ? cm_depth[s] : 0);
  endfunction

  function automatic logic [33:0] source_at(int s, int c);
    if (s < IN_SLOTS) return h_lane[m_lane[s]][c%HIST];
    return h_out[s-IN_SLOTS][c%HIST];
  endfunction

  function automatic int capture_count_at(int s, int c);
    int n;
    if (!cm_S_known[s]) return 0;
    n = c - (cm_S[s] + write_lag(s)) + 1;
    if (n < 0) n = 0;
    if (n > DEPTH) n = DEPTH;
    return n;
  endfunction

  // Crossings whose word 8 has left the aligner by cycle c
  function automatic int play_count_at(int s, int c);
    int n;
    n = c - (pm_P0[s] + pm_depth[s] + 8 + RELEASE);
    if (n < 0) return 0;
    n = n / 9 + 1;
    if (n > pm_klast[s] + 1) n = pm_klast[s] + 1;
    return n;
  endfunction

  function automatic bit verdict(int s, int k);
    bit good;
    good = mem_model[s][9*k][32] === 1'b1;
    for (int j = 0; j < FRAME_WORDS; j++) begin
      if (mem_model[s][9*k+j][33] !== 1'b1) good = 1'b0;
    end
    return good;
  endfunction

  function automatic void end_slot(int s, int count, int c, bit play_slot);
    if (!play_slot) begin
      for (int i = 0; i < count; i++) mem_model[s][i] = cm_sample[s][i];
      cap_pulse[c+1] = 1'b1;
    end else begin
      play_pulse[c+1] = 1'b1;
    end
    m_state[s] = 0;
    m_done[s]  = 1'b1;
    m_count[s] = count;
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < SLOTS; s++) begin
      m_state[s]    = 0;
      m_play[s]     = 1'b0;
      m_done[s]     = 1'b0;
      m_count[s]    = 0;
      cm_S_known[s] = 1'b0;
      for (int a = 0; a < DEPTH; a++) mem_model[s][a] = 'x;
    end
    for (int s = 0; s < IN_SLOTS; s++) begin
      m_mode[s]    = 1'b0;
      m_lane[s]    = s;
      pm_window[s] = 1'b0;
    end
    m_window = 0;
    stop_set = '0;
    cap_pulse.delete();
    play_pulse.delete();
    ign_pulse.delete();
  endfunction

  // Register effects seen by the model when the write completes in cycle w
  function automatic void model_arm(int A, logic [SLOTS-1:0] set, int w);
    for (int s = 0; s < SLOTS; s++) begin
      if (set[s]) begin
        m_state[s]    = 1;
        m_play[s]     = 1'b0;
        m_done[s]     = 1'b0;
        m_count[s]    = 0;
        cm_A[s]       = A;
        cm_w[s]       = w;
        cm_S_known[s] = 1'b0;
      end
    end
  endfunction

  // A stop acts in the cycle in which its write completes
  function automatic void model_stop(logic [SLOTS-1:0] set, int a);
    for (int s = 0; s < SLOTS; s++) begin
      if (!set[s]) continue;
      case (m_state[s])
        1: end_slot(s, 0, a, m_play[s]);
        2: end_slot(s, capture_count_at(s, a), a, 1'b0);
        3: begin
          int rel;
          rel = a - (pm_P0[s] + pm_depth[s]);
          if (rel < 0) begin
            pm_window[s] = 1'b0;
            end_slot(s, 0, a, 1'b1);
          end else if (rel / 9 < pm_klast[s]) begin
            pm_klast[s] = rel / 9;
            pm_last[s]  = pm_P0[s] + 9 * pm_klast[s] + pm_depth[s] + READ_SLOT + 8;
            cov_stop_playback = 1'b1;
          end
        end
        default: ;
      endcase
    end
  endfunction

  // MODEL CYCLE
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      model_cycle(cyc);
    end
    cyc = cyc + 1;
    if (cyc > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  function automatic void model_cycle(int c);
    // History
    for (int l = 0; l < NUM_LANES; l++) begin
      h_lane[l][c%HIST] = {link_valid[l], link_sof[l], link_data[l]};
      h_skew[l][c%HIST] = int'(reg_skew[l]);
    end
    for (int o = 0; o < OUT_LANES; o++) h_out[o][c%HIST] = {out_valid[o], out_sof[o], out_data[o]};

    // Test enable
    if (test_enable) begin
      bit busy;
      bit any_idle;
      busy = 1'b0;
      any_idle = 1'b0;
      for (int s = 0; s < IN_SLOTS; s++) begin
        if (m_mode[s] && m_state[s] != 0) busy = 1'b1;
        if (m_mode[s] && m_state[s] == 0) any_idle = 1'b1;
      end
      if (busy) begin
        ign_pulse[c+1] = 1'b1;
        cov_ignored = 1'b1;
      end else if (any_idle) begin
        pm_e = c;
        for (int s = 0; s < IN_SLOTS; s++) begin
          if (m_mode[s] && m_state[s] == 0) begin
            m_state[s]   = 1;
            m_play[s]    = 1'b1;
            m_done[s]    = 1'b0;
            m_count[s]   = 0;
            pm_window[s] = 1'b0;
          end
        end
      end
    end

    // Flush
    if (t_flush) begin
      for (int s = 0; s < SLOTS; s++) begin
        case (m_state[s])
          1: end_slot(s, 0, c, m_play[s]);
          2: begin
            if (capture_count_at(s, c) > 0 && capture_count_at(s, c) < DEPTH)
              cov_flush_capture = 1'b1;
            end_slot(s, capture_count_at(s, c), c, 1'b0);
          end
          3: begin
            if (pm_last[s] > c) pm_last[s] = c;
            if (play_count_at(s, c) > 0) cov_flush_playback = 1'b1;
            end_slot(s, play_count_at(s, c), c, 1'b1);
          end
          default: ;
        endcase
      end
    end

    // Starts
    for (int s = 0; s < SLOTS; s++) begin
      if (m_state[s] == 1 && !m_play[s] && t_running && t_phase == 0 &&
          int'(t_crossing) == cm_A[s] && c > cm_w[s] && !t_flush) begin
        m_state[s]  = 2;
        cm_c0[s]    = c;
        cm_depth[s] = int'(t_depth);
        if (s >= IN_SLOTS) begin
          cm_S[s]       = c + int'(t_depth) + 8 + L;
          cm_S_known[s] = 1'b1;
        end
      end
      if (s < IN_SLOTS && m_state[s] == 1 && m_play[s] && t_running && t_phase == 0 &&
          t_crossing == 0 && !t_flush && c >= pm_e) begin
        m_state[s]   = 3;
        pm_P0[s]     = c;
        pm_depth[s]  = int'(t_depth);
        pm_klast[s]  = CROSSINGS - 1;
        pm_last[s]   = c + 9 * (CROSSINGS - 1) + int'(t_depth) + READ_SLOT + 8;
        pm_window[s] = 1'b1;
        if (c == pm_e) cov_start_same_cycle = 1'b1;
      end
    end

    if (stop_set != '0) begin
      model_stop(stop_set, c);
      stop_set = '0;
    end

    // Capture start and samples
    for (int s = 0; s < SLOTS; s++) begin
      if (m_state[s] != 2) continue;
      if (!cm_S_known[s] && c == cm_c0[s] + cm_depth[s]) begin
        bit found;
        found = 1'b0;
        for (int x = cm_c0[s]; x <= c; x++) begin
          if (!found && h_lane[m_lane[s]][x%HIST][33] && h_lane[m_lane[s]][x%HIST][32]) begin
            found   = 1'b1;
            cm_S[s] = x;
          end
        end
        if (found) begin
          cov_sof_skew[cm_S[s]-cm_c0[s]] = 1'b1;
        end else begin
          cm_S[s] = cm_c0[s] + h_skew[m_lane[s]][c%HIST];
          cov_fallback = 1'b1;
          if (h_skew[m_lane[s]][c%HIST] > cm_depth[s]) cov_fallback_over_depth = 1'b1;
          if (h_skew[m_lane[s]][c%HIST] == 0) cov_never_locked = 1'b1;
        end
        cm_S_known[s] = 1'b1;
        for (int x = cm_S[s]; x <= c; x++) cm_sample[s][x-cm_S[s]] = source_at(s, x);
      end else if (cm_S_known[s] && c >= cm_S[s] && c - cm_S[s] < DEPTH) begin
        cm_sample[s][c-cm_S[s]] = source_at(s, c);
      end
      if (cm_S_known[s] && c == cm_S[s] + DEPTH - 1 + write_lag(s)) end_slot(s, DEPTH, c, 1'b0);
    end

    // Playback ends when the last played word 8 leaves the aligner
    for (int s = 0; s < IN_SLOTS; s++) begin
      if (m_state[s] == 3 && c == pm_P0[s] + 9 * pm_klast[s] + pm_depth[s] + 8 + RELEASE)
        end_slot(s, pm_klast[s] + 1, c, 1'b1);
    end

    check_outputs(c);
  endfunction

  function automatic void check_outputs(int c);
    bit want;
    want = cap_pulse.exists(c);
    if (capture_done !== want)
      check(1'b0, $sformatf("capture_done_o %b, expected %b", capture_done, want));
    want = play_pulse.exists(c);
    if (playback_done !== want)
      check(1'b0, $sformatf("playback_done_o %b, expected %b", playback_done, want));
    want = ign_pulse.exists(c);
    if (test_enable_ignored !== want)
      check(1'b0, $sformatf("test_enable_ignored_o %b, expected %b", test_enable_ignored, want));
    cap_pulse.delete(c);
    play_pulse.delete(c);
    ign_pulse.delete(c);

    for (int l = 0; l < NUM_LANES; l++) begin
      int slot;
      int users;
      slot  = -1;
      users = 0;
      for (int s = IN_SLOTS - 1; s >= 0; s--) begin
        if (pm_window[s] && m_lane[s] == l && c >= pm_P0[s] + pm_depth[s] + READ_SLOT &&
            c <= pm_last[s]) begin
          slot = s;
          users++;
        end
      end
      if (users > 1) cov_shared_lane = 1'b1;
      if (slot < 0) begin
        if (play.active[l] !== 1'b0) check(1'b0, $sformatf("lane %0d played out of its window", l));
      end else begin
        int rel;
        int k;
        int j;
        logic good;
        rel  = c - (pm_P0[slot] + pm_depth[slot] + READ_SLOT);
        k    = rel / 9;
        j    = rel % 9;
        good = (j == FRAME_WORDS - 1) ? verdict(slot, k) : 1'b0;
        if (play.active[l] !== 1'b1) begin
          check(1'b0, $sformatf("lane %0d: crossing %0d word %0d of slot %0d not played", l, k, j,
                                slot));
        end else if (j < TOWER_WORDS && play.data[l] !== mem_model[slot][9*k+j][31:0]) begin
          check(1'b0, $sformatf("lane %0d: crossing %0d word %0d data 0x%h, expected 0x%h", l, k, j,
                                play.data[l], mem_model[slot][9*k+j][31:0]));
        end else if (play.good[l] !== good) begin
          check(1'b0, $sformatf("lane %0d: crossing %0d word %0d verdict %b, expected %b", l, k, j,
                                play.good[l], good));
        end else begin
          passed++;
        end
      end
    end
  endfunction

  // REGISTER BUS
  int bus_done;

  // Called at a negedge. The request stays valid through the cycle of its ready pulse.
  task automatic bus_access(input bit write, input int byte_addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int waited;
    bus_req.valid = 1'b1;
    bus_req.write = write;
    bus_req.addr  = 14'((byte_addr - 'h8000) >> 2);
    bus_req.wdata = wdata;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > BUS_TIMEOUT) $fatal(1, "register bus: no answer at 0x%0h", byte_addr);
    end while (!bus_rsp.ready);
    rdata    = bus_rsp.rdata;
    err      = bus_rsp.err;
    bus_done = cyc;
    if (write && !err) model_write(byte_addr, wdata, cyc);
    @(negedge clk);
    bus_req = '0;
  endtask

  function automatic void model_write(int byte_addr, logic [31:0] data, int w);
    int a;
    if (byte_addr == MON_MODE) begin
      for (int s = 0; s < IN_SLOTS; s++) m_mode[s] = data[s];
    end else if (byte_addr == MON_ARM) begin
      model_arm(int'(data[11:0]), data[16+:SLOTS], w);
    end else if (byte_addr == MON_STOP) begin
      stop_set = data[SLOTS-1:0];
    end else if (byte_addr == MON_WINDOW) begin
      m_window = int'(data[3:0]);
    end else if (byte_addr >= MON_LANE && byte_addr < MON_LANE + 4 * IN_SLOTS) begin
      m_lane[(byte_addr-MON_LANE)/4] = int'(data[5:0]);
    end else if (byte_addr >= MON_DATA) begin
      a = (byte_addr - MON_DATA) / 8;
      if (byte_addr % 8 == 0) mem_model[m_window][a][31:0] = data;
      else mem_model[m_window][a][33:32] = {data[0], data[1]};
    end
  endfunction

  task automatic reg_write(int byte_addr, logic [31:0] data, bit expect_err = 1'b0);
    logic [31:0] rdata;
    bit err;
    bus_access(1'b1, byte_addr, data, rdata, err);
    check(err == expect_err, $sformatf("write 0x%0h = 0x%0h: err %0b, expected %0b", byte_addr,
                                       data, err, expect_err));
  endtask

  task automatic reg_read(int byte_addr, output logic [31:0] data, input bit expect_err = 1'b0);
    bit err;
    bus_access(1'b0, byte_addr, '0, data, err);
    check(err == expect_err,
          $sformatf("read 0x%0h: err %0b, expected %0b", byte_addr, err, expect_err));
  endtask

  task automatic reg_expect(int byte_addr, logic [31:0] want);
    logic [31:0] data;
    reg_read(byte_addr, data);
    check(data === want, $sformatf("read 0x%0h: 0x%0h, expected 0x%0h", byte_addr, data, want));
  endtask

  task automatic select_window(int s);
    if (m_window != s) reg_write(MON_WINDOW, 32'(s));
  endtask

  // The status is read in the accept cycle a, so a running count shows the words written or
  // crossings released up to a-1.
  task automatic check_status(int s);
    logic [31:0] data;
    logic [31:0] want;
    int a;
    int count;
    reg_read(MON_SLOT_STATUS + 4 * s, data);
    a = bus_done - 1;
    count = m_count[s];
    if (m_state[s] == 2) count = capture_count_at(s, a - 1);
    if (m_state[s] == 3) count = play_count_at(s, a - 1);
    want = {5'b0, 11'(count), 13'b0, m_done[s], 2'(m_state[s])};
    check(data === want, $sformatf("slot %0d status 0x%0h, expected 0x%0h", s, data, want));
  endtask

  // Reads words lo to hi-1 of a slot, every step-th one, and compares both halves with the model
  task automatic check_slot(int s, int lo, int hi, int step = 1);
    logic [31:0] data;
    logic [31:0] flags;
    select_window(s);
    for (int a = lo; a < hi; a += step) begin
      if ($isunknown(mem_model[s][a])) continue;
      reg_read(MON_DATA + 8 * a, data);
      reg_read(MON_FLAGS + 8 * a, flags);
      check(data === mem_model[s][a][31:0] &&
            flags === {30'b0, mem_model[s][a][32], mem_model[s][a][33]},
            $sformatf("slot %0d word %0d: data 0x%h flags %0h, expected 0x%h flags %0h", s, a, data,
                      flags, mem_model[s][a][31:0], {mem_model[s][a][32], mem_model[s][a][33]}));
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_idle(logic [SLOTS-1:0] set);
    bit busy;
    do begin
      @(negedge clk);
      busy = 1'b0;
      for (int s = 0; s < SLOTS; s++) if (set[s] && m_state[s] != 0) busy = 1'b1;
    end while (busy);
    wait_cycles(2);
  endtask

  task automatic restart(int orbit, int depth);
    restart_orbit = orbit;
    restart_depth = depth;
    restart_req   = 1'b1;
    @(negedge clk);
    restart_req = 1'b0;
  endtask

  task automatic pulse_test_enable();
    test_enable = 1'b1;
    @(negedge clk);
    test_enable = 1'b0;
  endtask

  task automatic wait_crossing(int crossing, int phase);
    while (!(t_running && int'(t_crossing) == crossing && int'(t_phase) == phase)) @(negedge clk);
  endtask

  // Absolute crossing index of the first crossing A that starts in this cycle or later
  function automatic int next_abs(int A);
    int n;
    n = (t_tick + 8) / 9;
    while (n % ORBIT != A) n++;
    return n;
  endfunction

  task automatic set_lane(int l, int skew, int lane_skew_reg, bit is_dead = 1'b0, int drop = -1);
    src_skew[l] = skew;
    reg_skew[l] = PHASE_W'(lane_skew_reg);
    dead[l]     = is_dead;
    nosof[l]    = drop;
  endtask

  // TESTS
  task automatic test_first_access_after_reset();
    logic [31:0] data;
    rst_n = 1'b0;
    wait_cycles(3);
    // The request is already waiting in the first cycle after reset
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    bus_req = '{valid: 1'b1, write: 1'b0, addr: 14'((MON_LANE + 4 * 5 - 'h8000) >> 2), wdata: '0};
    do @(negedge clk); while (!bus_rsp.ready);
    check(!bus_rsp.err && bus_rsp.rdata == 32'd5, "first access after reset: MON_LANE5 reads 5");
    @(negedge clk);
    bus_req = '0;
    for (int s = 0; s < SLOTS; s++) check_status(s);
    reg_expect(MON_MODE, 0);
    reg_expect(MON_ARM, 0);
    reg_expect(MON_WINDOW, 0);
    reg_expect(MON_STOP, 0);
  endtask

  task automatic test_window_round_trips();
    int round_slots[3] = '{0, MON_IN_SLOTS + 1, SLOTS - 1};
    foreach (round_slots[i]) begin
      int s;
      s = round_slots[i];
      select_window(s);
      reg_write(MON_DATA + 8 * 5, 32'hDEAD_BEEF);
      reg_write(MON_FLAGS + 8 * 5, 32'h3);
      check_slot(s, 5, 6);
      reg_write(MON_DATA + 8 * 5, 32'h1234_5678);
      check_slot(s, 5, 6);
      reg_write(MON_FLAGS + 8 * 5, 32'h1);
      check_slot(s, 5, 6);
      reg_write(MON_FLAGS + 8 * 5, 32'hFFFF_FFFC);
      check_slot(s, 5, 6);
      reg_write(MON_DATA + 8 * 0, 32'h0000_0001);
      reg_write(MON_FLAGS + 8 * 0, 32'h2);
      reg_write(MON_FLAGS + 8 * (DEPTH - 1), 32'h1);
      reg_write(MON_DATA + 8 * (DEPTH - 1), 32'hFFFF_FFFF);
      check_slot(s, 0, 1);
      check_slot(s, DEPTH - 1, DEPTH);
    end
  endtask

  task automatic test_refusals();
    logic [31:0] data;
    reg_write(MON_WINDOW, 32'd11, 1'b1);
    reg_write(MON_WINDOW, 32'd15, 1'b1);
    reg_expect(MON_WINDOW, 32'(m_window));
    reg_write(MON_WINDOW, 32'd10);
    reg_expect(MON_WINDOW, 32'd10);
    reg_write(MON_WINDOW, 32'h0000_0019);  // bits outside the field are ignored
    reg_expect(MON_WINDOW, 32'd9);
    reg_write(MON_LANE + 4 * 2, 32'd48, 1'b1);
    reg_write(MON_LANE + 4 * 2, 32'd63, 1'b1);
    reg_expect(MON_LANE + 4 * 2, 32'd2);
    reg_write(MON_ARM, 32'd0, 1'b1);  // no slot named
    reg_write(MON_ARM, {6'b0, 10'b1, 4'b0, 12'(ORBIT_LEN_RESET)}, 1'b1);  // A at ORBIT_LEN
    reg_expect(MON_ARM, 0);
    reg_write(MON_SLOT_STATUS, 32'd1, 1'b1);
    reg_read('h8010, data, 1'b1);
    reg_read(MON_SLOT_STATUS + 4 * SLOTS, data, 1'b1);
    reg_read(MON_DATA + 8 * DEPTH, data, 1'b1);
    reg_read('h9000, data, 1'b1);
    reg_write('hFFFC, 32'd0, 1'b1);

    // An input slot in playback mode cannot be armed for a capture
    reg_write(MON_MODE, 32'h0000_0108);  // bit 8 is outside the field
    reg_expect(MON_MODE, 32'h08);
    reg_write(MON_ARM, {6'b0, 10'b0000001000, 4'b0, 12'd3}, 1'b1);
    reg_write(MON_MODE, 32'h0);

    // A slot armed before timing runs is busy for the window, lane and mode
    reg_write(MON_ARM, {6'b0, 10'b0010000000, 4'b0, 12'(ORBIT_LEN_RESET - 1)});
    reg_expect(MON_ARM, {6'b0, 10'b0010000000, 4'b0, 12'(ORBIT_LEN_RESET - 1)});
    check_status(7);
    select_window(7);
    reg_read(MON_DATA, data, 1'b1);
    reg_write(MON_FLAGS, 32'h3, 1'b1);
    reg_write(MON_LANE + 4 * 7, 32'd9, 1'b1);
    reg_write(MON_MODE, 32'h80, 1'b1);
    reg_write(MON_ARM, {6'b0, 10'b0010000001, 4'b0, 12'd1}, 1'b1);
    check_status(0);
    reg_write(MON_STOP, 32'h0000_0081);  // slot 0 is idle and stays so
    wait_cycles(2);
    check_status(7);
    check_status(0);
    reg_write(MON_LANE + 4 * 7, 32'd7);
  endtask

  // Input slots at skews 0, 5 and 8 with sof in the window, a lane whose frame at A lost its
  // sof (LANE_SKEW fallback), a lane never locked, and the three output slots.
  task automatic test_capture_skews();
    int A;
    int n_A;
    A = 5;
    restart(ORBIT, MAX_SKEW);
    wait_cycles(30);
    set_lane(3, 0, 0);
    set_lane(10, 5, 5);
    set_lane(20, 8, 8);
    set_lane(30, 4, 3);  // LANE_SKEW kept from an earlier lock at skew 3
    set_lane(40, 6, 0);
    reg_write(MON_LANE + 4 * 0, 32'd3);
    reg_write(MON_LANE + 4 * 1, 32'd10);
    reg_write(MON_LANE + 4 * 2, 32'd20);
    reg_write(MON_LANE + 4 * 3, 32'd30);
    reg_write(MON_LANE + 4 * 4, 32'd40);
    reg_write(MON_ARM, {5'b0, 11'b11100011111, 4'b0, 12'(A)});
    // Both lanes lose the sof of the captured crossing A, so no sof falls in the window
    n_A = next_abs(A);
    nosof[30] = n_A;
    nosof[40] = n_A;
    check_status(0);
    wait_idle(11'b11100011111);
    for (int s = 0; s < SLOTS; s++) check_status(s);
    check(cm_S[0] == cm_c0[0] && cm_S[1] == cm_c0[1] + 5 && cm_S[2] == cm_c0[2] + 8,
          "skews 0, 5 and 8 start at their sof");
    check(cm_S[3] == cm_c0[3] + 3 && cm_S[4] == cm_c0[4],
          $sformatf("fallback starts at P(A) plus LANE_SKEW: %0d %0d, n_A %0d, c0 tick %0d",
                    cm_S[3] - cm_c0[3], cm_S[4] - cm_c0[4], n_A, cm_c0[3]));
    check(cm_S[8] == cm_c0[8] + MAX_SKEW + 8 + L && cm_S[10] == cm_S[8],
          "output slots start at the anchor");
    check_slot(0, 0, DEPTH);
    check_slot(1, 0, DEPTH);
    check_slot(2, 0, DEPTH);
    check_slot(3, 0, DEPTH, 7);
    check_slot(4, 0, DEPTH, 11);
    check_slot(8, 0, DEPTH, 5);
    check_slot(9, 0, DEPTH, 13);
    check_slot(10, 0, DEPTH, 7);
    check_slot(10, DEPTH - 3, DEPTH);
  endtask

  // After a re-timing to ALIGN_DEPTH 2 a lane keeps LANE_SKEW 6, beyond the window
  task automatic test_skew_over_depth();
    restart(ORBIT, 2);
    set_lane(12, 6, 6);
    set_lane(13, 1, 1);
    reg_write(MON_LANE + 4 * 5, 32'd12);
    reg_write(MON_LANE + 4 * 6, 32'd13);
    wait_cycles(20);
    reg_write(MON_ARM, {5'b0, 11'b10101100000, 4'b0, 12'd2});
    wait_idle(11'b10101100000);
    check(cm_S[5] == cm_c0[5] + 6 && cm_S[6] == cm_c0[6] + 1, "LANE_SKEW above ALIGN_DEPTH");
    check(cm_S[8] == cm_c0[8] + 2 + 8 + L && cm_S[10] == cm_c0[10] + 2 + 8 + L,
          "output slots at the anchor of ALIGN_DEPTH 2");
    check_status(5);
    check_status(6);
    check_status(8);
    check_status(10);
    check_slot(5, 0, DEPTH, 3);
    check_slot(6, 0, DEPTH, 17);
    check_slot(8, 0, DEPTH, 19);
    check_slot(10, 0, DEPTH, 23);
  endtask

  // Flush and MON_STOP in mid-capture and while armed
  task automatic test_capture_ends();
    restart(ORBIT, MAX_SKEW);
    wait_cycles(12);
    reg_write(MON_ARM, {5'b0, 11'b01000000001, 4'b0, 12'd0});
    wait_cycles(9 * ORBIT + 300);
    reg_write(MON_ARM, {5'b0, 11'b10000000100, 4'b0, 12'((int'(t_crossing) + 8) % ORBIT)});
    check(m_state[0] == 2 && m_state[9] == 2 && m_state[2] == 1 && m_state[10] == 1,
          "slots running and armed before the flush");
    restart(ORBIT, MAX_SKEW);
    wait_cycles(3);
    check_status(0);
    check_status(9);
    check_status(2);
    check_status(10);
    check(m_count[0] > 200 && m_count[0] < DEPTH, "flush count in mid-capture");
    check_slot(0, 0, m_count[0] + 40, 3);
    check_slot(9, m_count[9] - 20, m_count[9] + 20);

    reg_write(MON_ARM, {5'b0, 11'b10000010010, 4'b0, 12'd3});
    reg_write(MON_STOP, 32'h10);  // slot 4 while armed
    check_status(4);
    wait_cycles(9 * ORBIT + 500);
    reg_write(MON_STOP, 32'h402);
    wait_cycles(2);
    check_status(1);
    check_status(10);
    check(m_count[1] > 300 && m_count[1] < DEPTH, "MON_STOP count in mid-capture");
    check(m_count[10] > 100 && m_count[10] < DEPTH, "MON_STOP count of an output slot");
    check_slot(1, 0, m_count[1] + 30, 5);
    check_slot(1, m_count[1] - 3, m_count[1] + 3);
    check_slot(10, m_count[10] - 3, m_count[10] + 3);
  endtask

  // Playback of the captures at ORBIT_LEN 16 with frames made bad through the window
  task automatic test_playback();
    logic [31:0] data;
    wait_cycles(5);
    reg_write(MON_LANE + 4 * 3, 32'd3);  // slot 3 shares lane 3 with slot 0
    reg_write(MON_LANE + 4 * 5, 32'd3);  // slot 5 spies on the played lane
    reg_write(MON_MODE, 32'h0F);
    select_window(1);
    reg_write(MON_FLAGS + 8 * (9 * 5 + 3), 32'h0);
    reg_write(MON_FLAGS + 8 * (9 * 7), 32'h1);
    select_window(2);
    reg_write(MON_FLAGS + 8 * (9 * 9 + 8), 32'h2);
    select_window(0);
    reg_write(MON_FLAGS + 8 * (9 * 127 + 8), 32'h0);
    check(!verdict(1, 5) && !verdict(1, 7) && !verdict(2, 9) && !verdict(0, 127) && verdict(0, 4),
          "bad frames set up");
    wait_crossing(10, 3);
    pulse_test_enable();
    for (int s = 0; s < 4; s++) check_status(s);
    wait_cycles(9 * 20);
    check_status(0);
    pulse_test_enable();  // ignored, flagged
    select_window(1);
    reg_read(MON_DATA, data, 1'b1);
    reg_write(MON_DATA, 32'h5555_5555, 1'b1);
    reg_write(MON_MODE, 32'h0D, 1'b1);
    reg_write(MON_LANE + 4 * 1, 32'd11, 1'b1);
    reg_write(MON_ARM, {6'b0, 10'b0000000001, 4'b0, 12'd1}, 1'b1);
    check_status(1);
    reg_write(MON_ARM, {6'b0, 10'b0000100000, 4'b0, 12'((int'(t_crossing) + 3) % ORBIT)});
    wait_idle(10'b0000101111);
    for (int s = 0; s < 6; s++) check_status(s);
    check(m_count[0] == CROSSINGS && m_count[3] == CROSSINGS, "playback of 128 crossings");
    check_slot(1, 0, 9);
    check_slot(5, 0, DEPTH, 29);
  endtask

  // Flush in mid-playback, MON_STOP in mid-playback and before the first crossing
  task automatic test_playback_ends();
    wait_cycles(7);
    reg_write(MON_MODE, 32'h05);
    wait_crossing(10, 0);
    pulse_test_enable();
    wait_cycles(9 * 40 + 4);
    restart(ORBIT, MAX_SKEW);
    wait_cycles(20);
    check_status(0);
    check_status(2);
    check(m_count[0] > 20 && m_count[0] < CROSSINGS, "flush count in mid-playback");

    reg_write(MON_MODE, 32'h03);
    wait_crossing(0, 0);
    pulse_test_enable();  // in P(0), so playback starts at this crossing
    wait_cycles(9 * 22 + 3);
    reg_write(MON_STOP, 32'h02);
    wait_idle(10'b0000000011);
    check_status(0);
    check_status(1);
    check(m_count[1] > 5 && m_count[1] < 30 && m_count[0] == CROSSINGS, "MON_STOP in mid-playback");

    wait_crossing(3, 0);
    pulse_test_enable();
    reg_write(MON_STOP, 32'h03);
    wait_cycles(2);
    check_status(0);
    check_status(1);
    check(m_count[0] == 0 && m_count[1] == 0, "MON_STOP before the first played crossing");
    reg_write(MON_MODE, 32'h00);
    pulse_test_enable();  // no slot in playback mode: nothing happens
    wait_cycles(3);
  endtask

  // ALIGN_DEPTH 0 reads a slot in the cycle of its test enable. The enable comes in P(0),
  // during a window write to a slot that it arms.
  task automatic test_playback_depth0();
    logic [31:0] rdata;
    bit err;
    restart(ORBIT, 0);
    reg_write(MON_MODE, 32'h03);
    select_window(0);
    wait_cycles(9 * 3);
    wait_crossing(ORBIT - 1, 8);
    fork
      bus_access(1'b1, MON_DATA + 8 * 20, 32'hA5A5_A5A5, rdata, err);
      begin
        @(negedge clk);
        check(t_crossing == 0 && t_phase == 0, "test enable in P(0)");
        pulse_test_enable();
      end
    join
    check(err, "window write ends with err when a test enable arms its slot");
    wait_idle(10'b0000000011);
    check_status(0);
    check(m_count[0] == CROSSINGS, "playback at ALIGN_DEPTH 0");
    check_slot(0, 20, 21);

    // A stop completing in the cycle of the first read still plays that crossing
    wait_crossing(5, 0);
    pulse_test_enable();
    wait_crossing(ORBIT - 1, 8);
    wait_cycles(READ_SLOT - 2);
    reg_write(MON_STOP, 32'h01);
    check(bus_done == pm_P0[0] + READ_SLOT - 2, "stop completes in the cycle of the first read");
    wait_idle(10'b0000000011);
    check_status(0);
    check_status(1);
    check(m_count[0] == 1 && m_count[1] == CROSSINGS, "stop in the cycle of the first read");
    reg_write(MON_MODE, 32'h00);
  endtask

  // COVER POINTS
  cp_sof_skew0 : cover property (@(posedge clk) cov_sof_skew[0]);
  cp_sof_skew5 : cover property (@(posedge clk) cov_sof_skew[5]);
  cp_sof_skew8 : cover property (@(posedge clk) cov_sof_skew[8]);
  cp_fallback : cover property (@(posedge clk) cov_fallback);
  cp_fallback_over_depth : cover property (@(posedge clk) cov_fallback_over_depth);
  cp_never_locked : cover property (@(posedge clk) cov_never_locked);
  cp_flush_capture : cover property (@(posedge clk) cov_flush_capture);
  cp_flush_playback : cover property (@(posedge clk) cov_flush_playback);
  cp_stop_playback : cover property (@(posedge clk) cov_stop_playback);
  cp_shared_lane : cover property (@(posedge clk) cov_shared_lane);
  cp_start_same_cycle : cover property (@(posedge clk) cov_start_same_cycle);
  cp_ignored : cover property (@(posedge clk) cov_ignored);

  initial begin
    cyc = 0;
    epoch = 0;
    restart_req = 1'b0;
    test_enable = 1'b0;
    bus_req = '0;
    for (int l = 0; l < NUM_LANES; l++) set_lane(l, l % 9, l % 9);
    model_reset();
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    @(negedge clk);

    test_first_access_after_reset();
    test_window_round_trips();
    test_refusals();
    test_capture_skews();
    test_skew_over_depth();
    test_capture_ends();
    test_playback();
    test_playback_ends();
    test_playback_depth0();

    wait_cycles(4);
    check(cov_sof_skew[0] && cov_sof_skew[5] && cov_sof_skew[8] && cov_fallback &&
          cov_fallback_over_depth && cov_never_locked && cov_flush_capture && cov_flush_playback &&
          cov_stop_playback && cov_shared_lane && cov_start_same_cycle && cov_ignored,
          "every cover event of the bench was reached");
    $write("covers: sof %b%b%b fallback %b over depth %b never locked %b", cov_sof_skew[0],
           cov_sof_skew[5], cov_sof_skew[8], cov_fallback, cov_fallback_over_depth,
           cov_never_locked);
    $display(" flush %b%b stop %b shared %b same cycle %b ignored %b", cov_flush_capture,
             cov_flush_playback, cov_stop_playback, cov_shared_lane, cov_start_same_cycle,
             cov_ignored);
    $display("%0d cycles", cyc);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "monitor bench failed");
    $finish;
  end

endmodule
