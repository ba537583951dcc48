package mzg_ref_monitor_pkg;
  import mzg_ref_pkg::*;
  import mzg_ref_chip_pkg::*;

  // SLOTS
  localparam int REF_MON_SLOTS     = 11;
  localparam int MON_INPUTS    = 8;
  localparam int MON_FRAMES    = 128;
  localparam int MON_WORDS     = 9 * MON_FRAMES;
  localparam int MON_R         = 4;    // release offset of the aligner schedule
  localparam int MON_D_OFFSET  = 59;   // anchor D = ALIGN_DEPTH + 59

  // REGISTER ADDRESSES
  localparam int unsigned A_MON_MODE     = 32'h8000;
  localparam int unsigned A_MON_ARM      = 32'h8004;
  localparam int unsigned A_MON_STOP     = 32'h8008;
  localparam int unsigned A_MON_WINDOW   = 32'h800C;
  localparam int unsigned A_MON_LANE     = 32'h8020;
  localparam int unsigned A_MON_STATUS   = 32'h8040;
  localparam int unsigned A_MON_DATA     = 32'hC000;
  localparam int unsigned A_MON_FLAGS    = 32'hC004;
  localparam int unsigned A_MON_END      = A_MON_DATA + 8 * MON_WORDS;

  // STATUS BITS
  localparam int ST_CAPTURE_END  = 9;
  localparam int ST_PLAYBACK_END = 10;
  localparam int ST_TEST_IGNORED = 11;

  // SLOT STATES
  localparam int MON_IDLE      = 0;
  localparam int MON_ARMED     = 1;
  localparam int MON_CAPTURING = 2;
  localparam int MON_PLAYING   = 3;

  // One frame of a slot, as playback reads it
  function automatic bit frame_verdict(bit [1:0] flags[9]);
    bit good;
    good = flags[0][1];
    for (int j = 0; j < 9; j++) good &= flags[j][0];
    return good;
  endfunction

  // THE MONITORING BLOCK
  class mzg_ref_monitor extends mzg_ref_chip_monitor;
    mzg_ref_chip chip;

    // slot memory; known is clear where the contents are undefined after reset
    bit [31:0] data[REF_MON_SLOTS][MON_WORDS];
    bit [1:0]  flags[REF_MON_SLOTS][MON_WORDS];
    bit        known_data[REF_MON_SLOTS][MON_WORDS];
    bit        known_flags[REF_MON_SLOTS][MON_WORDS];
    bit [31:0] before_data[REF_MON_SLOTS][MON_WORDS];    // contents when the last capture was armed
    bit [1:0]  before_flags[REF_MON_SLOTS][MON_WORDS];
    bit        before_known[REF_MON_SLOTS][MON_WORDS];

    // registers
    bit [7:0]  mode;
    int        lane[MON_INPUTS];
    bit [31:0] arm_value;
    int        window;

    // slot state
    int        state[REF_MON_SLOTS];
    bit        done[REF_MON_SLOTS];
    int        count[REF_MON_SLOTS];
    bit        playback[REF_MON_SLOTS];    // armed or running as a playback
    longint    armed_at[REF_MON_SLOTS];    // cycle of the arming write or test enable
    int        target[REF_MON_SLOTS];      // crossing A of a capture
    longint    p_a[REF_MON_SLOTS];         // phase 0 of crossing A
    int        depth_at_a[REF_MON_SLOTS];  // ALIGN_DEPTH in force at P(A)
    bit        deciding[REF_MON_SLOTS];    // input capture still looking for its sof
    longint    start[REF_MON_SLOTS];       // cycle of address 0, -1 until known
    int        sent[REF_MON_SLOTS];        // words taken from the port
    int        delay[REF_MON_SLOTS];       // cycles from the port to the memory
    bit [33:0] pending_word[REF_MON_SLOTS][$];
    longint    pending_due[REF_MON_SLOTS][$];
    bit        stopping[REF_MON_SLOTS];    // stopped playback finishing its crossing in flight
    longint    stop_abs[REF_MON_SLOTS];
    longint    first_abs[REF_MON_SLOTS];   // absolute crossing of played crossing 0
    longint    release_end[REF_MON_SLOTS][$];  // cycles word 8 of each played crossing leaves
    longint    played_p0[REF_MON_SLOTS][$];
    longint    played_abs[REF_MON_SLOTS][$];
    bit        played_seen[REF_MON_SLOTS][$];  // this slot's frame replaced the lane's

    // history of the link ports, for captures that start before their sof is seen
    bit [33:0] history[REF_LANES][16];

    // timing as seen in the cycle being stepped
    bit        now_running;
    int        now_phase;
    int        now_crossing;
    longint    now_abs;
    int        now_depth;
    bit        port_valid[REF_OUT_LANES];
    bit        port_sof[REF_OUT_LANES];
    bit [31:0] port_data[REF_OUT_LANES];

    // pending end of cycle
    bit [REF_MON_SLOTS-1:0] stop_request;
    bit        flush_pending;

    // results for the testbench
    int        unknown_played;     // played words whose contents were never defined
    int        captures_ended;
    int        playbacks_ended;
    int        test_ignored;
    int        handed_over;        // played crossings passed to another slot by a stop

    function new(mzg_ref_chip owner);
      chip = owner;
      reset();
    endfunction

    virtual function void reset();
      for (int s = 0; s < REF_MON_SLOTS; s++) begin
        for (int a = 0; a < MON_WORDS; a++) begin
          known_data[s][a] = 0;
          known_flags[s][a] = 0;
          before_known[s][a] = 0;
        end
        state[s] = MON_IDLE;
        done[s] = 0;
        count[s] = 0;
        playback[s] = 0;
        armed_at[s] = -1;
        deciding[s] = 0;
        start[s] = -1;
        clear_queues(s);
      end
      mode = '0;
      for (int s = 0; s < MON_INPUTS; s++) lane[s] = s;
      arm_value = '0;
      window = 0;
      for (int l = 0; l < REF_LANES; l++)
        for (int i = 0; i < 16; i++) history[l][i] = '0;
      now_running = 0;
      now_phase = 0;
      now_crossing = 0;
      now_abs = 0;
      now_depth = 8;
      for (int i = 0; i < REF_OUT_LANES; i++) begin
        port_valid[i] = 0;
        port_sof[i] = 0;
        port_data[i] = '0;
      end
      stop_request = '0;
      flush_pending = 0;
    endfunction

    function void clear_queues(int s);
      release_end[s].delete();
      played_p0[s].delete();
      played_abs[s].delete();
      played_seen[s].delete();
      pending_word[s].delete();
      pending_due[s].delete();
      stopping[s] = 0;
    endfunction

    function bit active(int s);
      return state[s] != MON_IDLE;
    endfunction

    function int lane_of(int s);
      return s < MON_INPUTS ? lane[s] : -1;
    endfunction

    // REGISTER ACCESS
    // In snoop mode the owner passes only accesses the device took, so no refusal applies.
    virtual function bit access(bit write, int unsigned addr, bit [31:0] wdata, output bit [31:0] rdata);
      bit rules;
      rules = !chip.snoop;
      rdata = '0;
      if (addr >= A_MON_DATA && addr < A_MON_END) return access_window(write, addr, wdata, rdata);
      if (addr >= A_MON_LANE && addr < A_MON_LANE + 4 * MON_INPUTS) begin
        int s;
        s = int'(addr - A_MON_LANE) / 4;
        if (write) begin
          if (rules && (wdata[5:0] > 47 || active(s))) return 1;
          lane[s] = int'(wdata[5:0]);
        end
        rdata = 32'(lane[s]);
        return 0;
      end
      if (addr >= A_MON_STATUS && addr < A_MON_STATUS + 4 * REF_MON_SLOTS) begin
        int s;
        if (write) return 1;
        s = int'(addr - A_MON_STATUS) / 4;
        rdata = status_word(s);
        return 0;
      end
      case (addr)
        A_MON_MODE: begin
          if (write) begin
            bit [7:0] changed;
            changed = mode ^ wdata[7:0];
            if (rules)
              for (int s = 0; s < MON_INPUTS; s++) if (changed[s] && active(s)) return 1;
            mode = wdata[7:0];
          end
          rdata = {24'h0, mode};
        end
        A_MON_ARM: begin
          if (write) return arm(wdata, rules);
          rdata = arm_value;
        end
        A_MON_STOP: begin
          if (write) stop_request |= wdata[REF_MON_SLOTS-1:0];
          // seen a cycle late, the stop acts now, after the words of the cycle it took effect in
          if (chip.access_lag > 0) begin
            for (int s = 0; s < REF_MON_SLOTS; s++) if (stop_request[s] && active(s)) stop(s, chip.cycle - 1);
            stop_request = '0;
          end
        end
        A_MON_WINDOW: begin
          if (write) begin
            if (rules && wdata[3:0] > REF_MON_SLOTS - 1) return 1;
            window = int'(wdata[3:0]);
          end
          rdata = 32'(window);
        end
        default: return 1;
      endcase
      return 0;
    endfunction

    function bit [31:0] status_word(int s);
      return {5'h0, 11'(count[s]), 13'h0, done[s], 2'(state[s])};
    endfunction

    function bit arm(bit [31:0] wdata, bit rules);
      int        crossing;
      bit [REF_MON_SLOTS-1:0] named;
      crossing = int'(wdata[11:0]);
      named = wdata[16+:REF_MON_SLOTS];
      if (rules) begin
        if (crossing >= chip.orbit_len_in_force || named == '0) return 1;
        for (int s = 0; s < REF_MON_SLOTS; s++) begin
          if (named[s] && active(s)) return 1;
          if (named[s] && s < MON_INPUTS && mode[s]) return 1;
        end
      end
      arm_value = {5'h0, named, 4'h0, wdata[11:0]};
      for (int s = 0; s < REF_MON_SLOTS; s++) begin
        if (named[s]) begin
          for (int a = 0; a < MON_WORDS; a++) begin
            before_data[s][a] = data[s][a];
            before_flags[s][a] = flags[s][a];
            before_known[s][a] = known_data[s][a] && known_flags[s][a];
          end
          state[s] = MON_ARMED;
          playback[s] = 0;
          done[s] = 0;
          count[s] = 0;
          armed_at[s] = chip.cycle - chip.access_lag;
          target[s] = crossing;
          deciding[s] = 0;
          start[s] = -1;
          sent[s] = 0;
          clear_queues(s);
        end
      end
      return 0;
    endfunction

    function bit access_window(bit write, int unsigned addr, bit [31:0] wdata, output bit [31:0] rdata);
      int a;
      int s;
      rdata = '0;
      s = window;
      a = int'(addr - A_MON_DATA) / 8;
      if (!chip.snoop && active(s)) return 1;
      if (addr[2]) begin
        if (write) begin
          flags[s][a] = wdata[1:0];
          known_flags[s][a] = 1;
        end
        rdata = {30'h0, flags[s][a]};
      end else begin
        if (write) begin
          data[s][a] = wdata;
          known_data[s][a] = 1;
        end
        rdata = data[s][a];
      end
      return 0;
    endfunction

    // ONE CYCLE
    // Called at the end of the owner's step, whose timing state already belongs to the next
    // cycle, so the values of this cycle were kept from the call before.
    virtual function void cycle(bit [47:0] link_valid, bit [47:0] link_sof, bit [31:0] link_data[REF_LANES],
                                bit fc_valid, bit [1:0] fc_code);
      longint c;
      c = chip.cycle;
      for (int l = 0; l < REF_LANES; l++) history[l][c % 16] = {link_sof[l], link_valid[l], link_data[l]};

      for (int s = 0; s < REF_MON_SLOTS; s++) begin
        if (state[s] == MON_CAPTURING || state[s] == MON_ARMED) capture_cycle(s, c);
        if (state[s] == MON_CAPTURING) drain(s, c);
      end
      for (int s = 0; s < MON_INPUTS; s++) if (state[s] == MON_PLAYING) count_played(s, c);

      // a re-timing ends every slot in the first cycle of the new timing
      if (flush_pending) begin
        for (int s = 0; s < REF_MON_SLOTS; s++) if (active(s)) finish(s);
        flush_pending = 0;
      end
      if (chip.flush_event) flush_pending = 1;

      // playback starts and the played frame of each crossing
      if (now_running && now_phase == 0) begin
        bit [47:0] taken;
        taken = '0;
        for (int s = 0; s < MON_INPUTS; s++) begin
          if (state[s] == MON_ARMED && playback[s] && now_crossing == 0 && c > armed_at[s]) begin
            state[s] = MON_PLAYING;
            first_abs[s] = now_abs;
          end
          if (state[s] == MON_PLAYING && !stopping[s] && now_abs - first_abs[s] < MON_FRAMES) begin
            release_end[s].push_back(c + now_depth + 8 + MON_R);
            played_p0[s].push_back(c);
            played_abs[s].push_back(now_abs);
            played_seen[s].push_back(!taken[lane[s]]);
            if (!taken[lane[s]]) play_frame(s, now_abs);
            taken[lane[s]] = 1;
          end
        end
      end

      if (fc_valid && fc_code == 2'd3) test_enable(c);
      // a MON_STOP acts in the cycle its write completes, after this cycle's words and counts
      for (int s = 0; s < REF_MON_SLOTS; s++) if (stop_request[s] && active(s)) stop(s, c);
      stop_request = '0;

      // timing of the next cycle
      now_running  = chip.running;
      now_phase    = chip.phase;
      now_crossing = chip.crossing;
      now_abs      = chip.abs_crossing;
      now_depth    = chip.align_in_force;
      for (int i = 0; i < REF_OUT_LANES; i++) begin
        port_valid[i] = chip.out_valid[i];
        port_sof[i]   = chip.out_sof[i];
        port_data[i]  = chip.out_data[i];
      end
    endfunction

    // CAPTURE
    function void capture_cycle(int s, longint c);
      if (state[s] == MON_ARMED) begin
        if (playback[s] || !now_running || now_phase != 0 || now_crossing != target[s] || c <= armed_at[s]) return;
        state[s] = MON_CAPTURING;
        p_a[s] = c;
        depth_at_a[s] = now_depth;
        if (s < MON_INPUTS) begin
          deciding[s] = 1;
          delay[s] = 2 + now_depth;
        end else begin
          start[s] = c + now_depth + MON_D_OFFSET;
          delay[s] = 2;
        end
      end
      if (s >= MON_INPUTS) begin
        if (c >= start[s]) begin
          int o;
          o = s - MON_INPUTS;
          send_word(s, c, {port_sof[o], port_valid[o], port_data[o]});
        end
        return;
      end
      if (deciding[s]) begin
        bit [33:0] word;
        word = history[lane[s]][c % 16];
        if (word[33] && word[32]) begin
          start[s] = c;
        end else if (c == p_a[s] + depth_at_a[s]) begin
          start[s] = p_a[s] + chip.lanes[lane[s]].skew;
          // words already passed come from the history
          for (longint t = start[s]; t < c; t++) send_word(s, t, history[lane[s]][t % 16]);
        end
        if (start[s] < 0) return;
        deciding[s] = 0;
      end
      if (c >= start[s]) send_word(s, c, history[lane[s]][c % 16]);
    endfunction

    // A word the port carried in cycle t reaches the memory delay cycles later.
    function void send_word(int s, longint t, bit [33:0] word);
      if (t - start[s] != sent[s] || sent[s] == MON_WORDS) return;
      pending_word[s].push_back(word);
      pending_due[s].push_back(t + delay[s]);
      sent[s]++;
    endfunction

    function void drain(int s, longint c);
      while (pending_due[s].size() > 0 && pending_due[s][0] <= c) begin
        bit [33:0] word;
        int a;
        word = pending_word[s].pop_front();
        void'(pending_due[s].pop_front());
        a = count[s];
        data[s][a] = word[31:0];
        flags[s][a] = word[33:32];
        known_data[s][a] = 1;
        known_flags[s][a] = 1;
        count[s]++;
        if (count[s] == MON_WORDS) begin
          finish(s);
          return;
        end
      end
    endfunction

    // PLAYBACK
    function void play_frame(int s, longint abs_crossing);
      bit [31:0] words[8];
      bit [1:0]  frame_flags[9];
      int        k;
      k = int'(abs_crossing - first_abs[s]);
      for (int j = 0; j < 9; j++) begin
        if (!known_flags[s][9*k+j] || (j < 8 && !known_data[s][9*k+j])) unknown_played++;
        frame_flags[j] = flags[s][9*k+j];
        if (j < 8) words[j] = data[s][9*k+j];
      end
      chip.replace_frame(abs_crossing, lane[s], words, frame_verdict(frame_flags));
    endfunction

    function void count_played(int s, longint c);
      while (release_end[s].size() > 0 && release_end[s][0] <= c) begin
        longint last;
        void'(release_end[s].pop_front());
        void'(played_p0[s].pop_front());
        last = played_abs[s].pop_front();
        void'(played_seen[s].pop_front());
        count[s]++;
        if (count[s] == MON_FRAMES || (stopping[s] && last == stop_abs[s])) begin
          finish(s);
          return;
        end
      end
    endfunction

    function void test_enable(longint c);
      bit busy;
      bit any_idle;
      busy = 0;
      any_idle = 0;
      for (int s = 0; s < MON_INPUTS; s++) begin
        if (mode[s] && active(s)) busy = 1;
        if (mode[s] && !active(s)) any_idle = 1;
      end
      if (busy) begin
        chip.status[ST_TEST_IGNORED] = 1;
        test_ignored++;
        return;
      end
      if (!now_running || !any_idle) return;
      for (int s = 0; s < MON_INPUTS; s++) begin
        if (mode[s]) begin
          state[s] = MON_ARMED;
          playback[s] = 1;
          done[s] = 0;
          count[s] = 0;
          armed_at[s] = c;
          clear_queues(s);
        end
      end
    endfunction

    // A stopped playback finishes the crossing with a word leaving the aligner three cycles
    // after the write, and the crossings behind it go back to the next slot on the lane or to
    // the live link.
    function void stop(int s, longint c);
      if (state[s] == MON_PLAYING) begin
        int keep;
        keep = -1;
        for (int i = 0; i < played_p0[s].size(); i++)
          if (played_p0[s][i] + now_depth + MON_R <= c + 3 && release_end[s][i] >= c + 3) keep = i;
        for (int i = played_p0[s].size() - 1; i > keep; i--) begin
          longint k;
          bit seen;
          k = played_abs[s][i];
          seen = played_seen[s][i];
          release_end[s].delete(i);
          played_p0[s].delete(i);
          played_abs[s].delete(i);
          played_seen[s].delete(i);
          if (seen) hand_over(s, k);
        end
        if (keep >= 0) begin
          stopping[s] = 1;
          stop_abs[s] = played_abs[s][keep];
          return;
        end
      end
      finish(s);
    endfunction

    // The played frame of crossing k on a stopped slot's lane passes to the lowest slot still
    // playing that lane, or the live frame comes back.
    function void hand_over(int s, longint k);
      if (chip.played.exists(k) && chip.played[k].exists(lane[s])) begin
        mzg_ref_played frames[int];
        frames = chip.played[k];
        frames.delete(lane[s]);
        chip.played[k] = frames;
      end
      for (int other = 0; other < MON_INPUTS; other++) begin
        if (other != s && state[other] == MON_PLAYING && !stopping[other] && lane[other] == lane[s]) begin
          for (int i = 0; i < played_abs[other].size(); i++) begin
            if (played_abs[other][i] == k) begin
              played_seen[other][i] = 1;
              play_frame(other, k);
              handed_over++;
              return;
            end
          end
        end
      end
    endfunction

    function void finish(int s);
      if (playback[s]) begin
        chip.status[ST_PLAYBACK_END] = 1;
        playbacks_ended++;
      end else begin
        chip.status[ST_CAPTURE_END] = 1;
        captures_ended++;
      end
      state[s] = MON_IDLE;
      done[s] = 1;
      deciding[s] = 0;
      clear_queues(s);
    endfunction
  endclass

endpackage
