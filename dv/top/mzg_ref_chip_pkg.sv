package mzg_ref_chip_pkg;
  import mzg_ref_pkg::*;

  // CONSTANTS FROM THE CONFIGURATION
  localparam int REF_L       = int'(mzg_pkg::latency(mzg_pkg::MZG_CFG_DEFAULT));
  localparam int REF_R       = int'(mzg_pkg::release_offset(mzg_pkg::MZG_CFG_DEFAULT));
  localparam int REF_ENTRY   = int'(mzg_pkg::cluster_event_delay(mzg_pkg::MZG_CFG_DEFAULT))
                             + int'(mzg_pkg::MZG_CFG_DEFAULT.feature_stages);
  localparam int REF_DRAIN   = int'(mzg_pkg::drain_cycles(mzg_pkg::MZG_CFG_DEFAULT));
  localparam int CHECK_CYCLES = REF_IMAGE_WORDS + 6;
  localparam int REF_PU_SELECT = REF_R + 1;   // bin and offsets of crossing C selected in T(C)+R+1

  // REGISTER ADDRESSES
  localparam int unsigned A_ID            = 32'h000;
  localparam int unsigned A_VERSION       = 32'h004;
  localparam int unsigned A_LATENCY       = 32'h008;
  localparam int unsigned A_ORBIT_LEN     = 32'h010;
  localparam int unsigned A_ALIGN_DEPTH   = 32'h014;
  localparam int unsigned A_TIMING_STATUS = 32'h018;
  localparam int unsigned A_CROSSING      = 32'h01C;
  localparam int unsigned A_ORBIT_COUNT   = 32'h020;
  localparam int unsigned A_LANE_MASK0    = 32'h030;
  localparam int unsigned A_LANE_MASK1    = 32'h034;
  localparam int unsigned A_LANE_LOCK0    = 32'h038;
  localparam int unsigned A_LANE_LOCK1    = 32'h03C;
  localparam int unsigned A_SKEW_ERR0     = 32'h040;
  localparam int unsigned A_SKEW_ERR1     = 32'h044;
  localparam int unsigned A_LANE_SKEW0    = 32'h050;
  localparam int unsigned A_SEED_THR      = 32'h070;
  localparam int unsigned A_NOISE_THR     = 32'h074;
  localparam int unsigned A_HT_THR        = 32'h078;
  localparam int unsigned A_WP_SEL        = 32'h07C;
  localparam int unsigned A_STATUS        = 32'h080;
  localparam int unsigned A_IRQ_ENABLE    = 32'h084;
  localparam int unsigned A_TAG_ERR_COUNT = 32'h088;
  localparam int unsigned A_MISPLACED     = 32'h08C;
  localparam int unsigned A_COUNTER_CLEAR = 32'h090;
  localparam int unsigned A_RATE_COUNT0   = 32'h0A0;
  localparam int unsigned A_RATE_COUNT4   = 32'h0B0;
  localparam int unsigned A_WP_MASK1      = 32'h0C0;
  localparam int unsigned A_OBJ_SPLIT     = 32'h0C4;
  localparam int unsigned A_JET_SEED_THR  = 32'h0C8;
  localparam int unsigned A_JET_PU_EN     = 32'h0CC;
  localparam int unsigned A_JET_HT_THR    = 32'h0D0;
  localparam int unsigned A_PU_TOWER_THR  = 32'h0D4;
  localparam int unsigned A_PU_RING_MASK  = 32'h0D8;
  localparam int unsigned A_CALIB_FACTOR  = 32'h1000;
  localparam int unsigned A_BIN_EDGE      = 32'h1800;
  localparam int unsigned A_LANE_ERR      = 32'h2000;
  localparam int unsigned A_PU_EDGE       = 32'h3000;
  localparam int unsigned A_PU_LAST       = 32'h3020;
  localparam int unsigned A_PU_OFFSET     = 32'h3400;
  localparam int unsigned A_PU_END        = 32'h4000;
  localparam int unsigned A_MODEL_NODE    = 32'h4000;
  localparam int unsigned A_MODEL_WP      = 32'h4F80;
  localparam int unsigned A_MODEL_LEAF    = 32'h5000;
  localparam int unsigned A_MODEL_STATUS  = 32'h6000;
  localparam int unsigned A_MODEL_EXP_CRC = 32'h6004;
  localparam int unsigned A_MODEL_CHECK   = 32'h6008;
  localparam int unsigned A_MODEL_CRC     = 32'h600C;
  localparam int unsigned A_MODEL_SWAP    = 32'h6010;
  localparam int unsigned A_MODEL_CANCEL  = 32'h6014;
  localparam int unsigned A_MODEL_SCRUB       = 32'h6020;
  localparam int unsigned A_MODEL_SCRUB_COUNT = 32'h6024;
  localparam int unsigned A_MODEL_SCRUB_LAST  = 32'h6028;
  localparam int unsigned A_MODEL_INJECT      = 32'h602C;
  localparam int unsigned A_MODEL1_STATUS  = 32'h7000;
  localparam int unsigned A_MODEL1_EXP_CRC = 32'h7004;
  localparam int unsigned A_MODEL1_CHECK   = 32'h7008;
  localparam int unsigned A_MODEL1_CRC     = 32'h700C;
  localparam int unsigned A_MODEL1_SCRUB       = 32'h7020;
  localparam int unsigned A_MODEL1_SCRUB_COUNT = 32'h7024;
  localparam int unsigned A_MODEL1_SCRUB_LAST  = 32'h7028;
  localparam int unsigned A_MODEL1_INJECT      = 32'h702C;
  localparam int unsigned A_MODEL1_NODE    = 32'hA000;
  localparam int unsigned A_MODEL1_WP      = 32'hAF80;
  localparam int unsigned A_MODEL1_LEAF    = 32'hB000;

  // MODEL_SWAP fields
  localparam bit [31:0] SWAP_ENS0   = 32'h0001_0000;
  localparam bit [31:0] SWAP_ENS1   = 32'h0002_0000;
  localparam bit [31:0] SWAP_CANCEL = 32'h8000_0000;

  localparam bit [31:0] ID_VALUE      = 32'h4D5A_4742;
  localparam bit [31:0] VERSION_VALUE = 32'h0001_0004;
  localparam int        STATUS_BITS   = 18;

  // STATUS BITS
  localparam int ST_TAG_ERR   = 0;
  localparam int ST_MISPLACED = 1;
  localparam int ST_BAD_FRAME = 2;
  localparam int ST_LOCK_LOST = 3;
  localparam int ST_CLUSTER_OVF = 4;
  localparam int ST_SORT_OVF  = 5;
  localparam int ST_SKEW_ERR  = 6;
  localparam int ST_SEAL_FAIL = 7;
  localparam int ST_SWAP      = 8;
  localparam int ST_SEAL_FAIL1 = 12;
  localparam int ST_SWAP1     = 13;
  localparam int ST_LIST1_OVF = 14;
  localparam int ST_JET_OVF   = 15;
  localparam int ST_SCRUB     = 16;   // ensemble 0, bit 17 for ensemble 1
  localparam int JET_STATUS_DELAY = 49;   // STATUS bit 15 is set in cycle T(N)+49

  // SCRUBBER AND TRIPLICATED STATE
  localparam int SCRUB_HISTORY  = 16;    // cycles of scrub history kept, a power of two
  localparam int SCRUB_PASS     = 2 * REF_IMAGE_WORDS;
  localparam int SCRUB_VISIT    = 2;     // the word named in cycle t is visited in t+2
  localparam int SCRUB_RECORD   = 2;     // an event of cycle t is counted at the end of t+2
  localparam int SCRUB_STATUS   = 3;     // and sets STATUS at the end of t+3
  localparam int BANK_ADDRESSES = 2048;  // store word addresses of one bank
  localparam int WP_ADDRESS     = 32'h3E0;
  localparam int LEAF_ADDRESS   = 32'h400;
  localparam int STATE_ITEMS    = 7;
  localparam int STATE_ACTIVE   = 0;
  localparam int STATE_VALID    = 1;
  localparam int STATE_SEALED   = 2;
  localparam int STATE_PENDING  = 3;
  localparam int STATE_TARGET   = 4;
  localparam int STATE_ENABLE   = 5;
  localparam int STATE_POINTER  = 6;

  // MODEL_SCRUB_LAST fields
  localparam int LAST_STATE = 12;
  localparam int LAST_SEEN  = 30;
  localparam int LAST_MORE  = 31;

  // Image index of a store word address, -1 outside the image
  function automatic int image_index(int addr);
    if (addr < 0 || addr >= BANK_ADDRESSES) return -1;
    if (addr < REF_NODES + REF_WPS) return addr;
    if (addr < LEAF_ADDRESS) return -1;
    return addr - LEAF_ADDRESS + REF_NODES + REF_WPS;
  endfunction

  function automatic int image_address(int index);
    return (index < REF_NODES + REF_WPS) ? index : index - REF_NODES - REF_WPS + LEAF_ADDRESS;
  endfunction

  function automatic int state_width(int code);
    return (code == STATE_TARGET || code == STATE_POINTER) ? 12 : 1;
  endfunction

  // Highest bit an image word holds
  function automatic int word_top_bit(int addr);
    if (addr < REF_NODES) return (addr % 31 == 0) ? 20 : 19;
    if (addr < REF_NODES + REF_WPS) return 17;
    return 11;
  endfunction

  // MODEL_INJECT refusals
  function automatic bit inject_refused(bit [31:0] data);
    int bit_index;
    int code;
    bit_index = int'(data[20:16]);
    if (data[25:24] == 2'd3) return 1;
    if (data[31]) begin
      code = int'(data[10:0]);
      return code >= STATE_ITEMS || bit_index >= state_width(code);
    end
    if (image_index(int'(data[10:0])) < 0) return 1;
    return bit_index > word_top_bit(int'(data[10:0]));
  endfunction

  function automatic bit [31:0] inject_word(int bank, int addr, int bit_index, int copy);
    return {6'h0, 2'(copy), 3'h0, 5'(bit_index), 4'h0, 1'(bank), 11'(addr)};
  endfunction

  function automatic bit [31:0] inject_state(int code, int bit_index, int copy);
    return {1'b1, 5'h0, 2'(copy), 3'h0, 5'(bit_index), 5'h0, 11'(code)};
  endfunction

  // Place of a pointer in the pass, 0 to SCRUB_PASS-1, for an image word
  function automatic int scrub_position(bit [11:0] pointer);
    return int'(pointer[11]) * REF_IMAGE_WORDS + image_index(int'(pointer[10:0]));
  endfunction

  function automatic bit [11:0] scrub_pointer_of(int position);
    int index;
    index = position % REF_IMAGE_WORDS;
    return {1'(position / REF_IMAGE_WORDS), 11'(image_address(index))};
  endfunction

  // Next word of the pass. An address outside the image moves to the next image word of its
  // bank, which only two upsets in one pointer bit can need.
  function automatic bit [11:0] scrub_next(bit [11:0] pointer);
    if (pointer[10:0] == 11'h7FF) return {~pointer[11], 11'h0};
    if (pointer[10:0] >= 11'(REF_NODES + REF_WPS - 1) && pointer[10:0] < 11'(LEAF_ADDRESS))
      return {pointer[11], 11'(LEAF_ADDRESS)};
    return pointer + 12'h1;
  endfunction

  // Receiver class codes, -1 for a good frame
  localparam int CLS_GOOD      = -1;
  localparam int CLS_LOST      = 0;
  localparam int CLS_SLIPPED   = 1;
  localparam int CLS_STALE     = 2;
  localparam int CLS_REPEATED  = 3;
  localparam int CLS_CORRUPTED = 4;

  // Class of one captured frame, first match wins
  function automatic int frame_class(int lane, int n, int orbit_len, bit [31:0] w[9], bit v[9],
                                     bit s[9], bit [15:0] prev_crc);
    bit all_valid;
    bit other_sof;
    bit [15:0] field;
    bit match_n;
    bit match_prev;
    bit match_next;
    all_valid = 1'b1;
    other_sof = 1'b0;
    for (int j = 0; j < 9; j++) all_valid &= v[j];
    for (int j = 1; j < 9; j++) other_sof |= s[j];
    field      = w[8][31:16];
    match_n    = frame_crc(n, w) == field;
    match_prev = frame_crc((n + orbit_len - 1) % orbit_len, w) == field;
    match_next = frame_crc((n + 1) % orbit_len, w) == field;
    if (!all_valid || !s[0]) return CLS_LOST;
    if (other_sof || (match_n && (w[8][9] != (n == 0)))) return CLS_SLIPPED;
    if (field == prev_crc && match_prev && !match_n) return CLS_STALE;
    return -2;  // the rest needs the history flag
  endfunction

  // PER-LANE RECEIVER AND LOCK
  class mzg_ref_lane;
    int        id;
    bit        locked;
    bit        locked_since_reset;
    int        skew;                 // phase of the last lock, kept while unlocked
    int        bad_run;
    bit [15:0] prev_crc;
    bit        prev_failed;
    bit        skew_err;
    longint    unlock_from;
    int        last_class;
    int        early_sof_unlocked;   // frames slipped by a sof in their word-8 slot while unlocked
    int        mid_sof_unlocked;     // frames dropped by a sof in word slots 1 to 7 while unlocked
    bit [7:0]  mid_sof_slots;        // the word slots those sofs came in

    bit        capturing;
    bit        capture_locked;
    int        capture_index;
    int        capture_tag;
    longint    capture_abs;
    int        capture_phase;
    bit [31:0] capture_word[9];
    bit        capture_valid[9];
    bit        capture_sof[9];

    function new(int lane_id);
      id = lane_id;
      reset();
    endfunction

    function void reset();
      locked      = 1'b0;
      locked_since_reset = 1'b0;
      skew        = 0;
      bad_run     = 0;
      prev_crc    = '0;
      prev_failed = 1'b0;
      skew_err    = 1'b0;
      unlock_from = -1;
      capturing   = 1'b0;
      last_class  = CLS_GOOD;
      early_sof_unlocked = 0;
      mid_sof_unlocked = 0;
      mid_sof_slots = '0;
    endfunction

    function void start_capture(bit in_lock, int tag, longint abs_crossing, int phase);
      capturing  = 1'b1;
      capture_locked = in_lock;
      capture_index  = 0;
      capture_tag    = tag;
      capture_abs    = abs_crossing;
      capture_phase  = phase;
    endfunction

    // Full class with history, CLS_GOOD when good
    function int classify(int orbit_len);
      int code;
      bit [15:0] field;
      bit match_n;
      bit match_prev;
      bit match_next;
      code = frame_class(id, capture_tag, orbit_len, capture_word, capture_valid, capture_sof, prev_crc);
      if (code != -2) return code;
      field      = capture_word[8][31:16];
      match_n    = frame_crc(capture_tag, capture_word) == field;
      match_prev = frame_crc((capture_tag + orbit_len - 1) % orbit_len, capture_word) == field;
      match_next = frame_crc((capture_tag + 1) % orbit_len, capture_word) == field;
      // A good frame takes no class. With ORBIT_LEN 1, N-1 and N+1 are N, so the table alone
      // would call every good frame stale or slipped.
      if (match_n && capture_word[8][15:10] == 6'(id) && !(field == prev_crc && prev_failed)) return CLS_GOOD;
      if (field == prev_crc && match_prev) return CLS_STALE;
      if (field == prev_crc && !match_prev && (!match_n || prev_failed)) return CLS_REPEATED;
      if (match_prev || match_next) return CLS_SLIPPED;
      if (!match_n || capture_word[8][15:10] != 6'(id)) return CLS_CORRUPTED;
      return CLS_GOOD;
    endfunction
  endclass

  // Per-crossing collection of lane results
  class mzg_ref_slot;
    longint    abs_crossing;
    int        tag;
    longint    p_time;
    bit [47:0] mask;
    mzg_ref_regs regs;
    bit        has[REF_LANES];
    bit        good[REF_LANES];
    bit        locked[REF_LANES];
    bit        bad[REF_LANES];
    bit [31:0] words[REF_LANES][8];

    function new();
      for (int l = 0; l < REF_LANES; l++) begin
        has[l] = 1'b0;
        good[l] = 1'b0;
        locked[l] = 1'b0;
        bad[l] = 1'b0;
      end
    endfunction
  endclass

  // Scheduled output frame pair
  class mzg_ref_out;
    longint          start;
    longint          abs_crossing;
    longint          p_time;
    int              tag;
    int              anchor;
    bit [31:0]       words[REF_OUT_LANES][9];
    mzg_ref_crossing detail;
    mzg_ref_regs     regs;
  endclass

  // Frame of one lane that replaces the live one after the aligner
  class mzg_ref_played;
    bit [31:0] words[8];
    bit        good;
  endclass

  // Window write in a holding register, or one applied to its table
  class mzg_ref_hold_entry;
    bit        kind;           // bin edge or pileup edge, else a factor or an offset
    int        index;
    bit [11:0] value;
    bit [11:0] old_value;      // table value it replaced, once applied
    longint    done;           // cycle the write took effect in
    longint    apply;          // cycle at whose end it is applied
  endclass

  // HOLDING ENTRY OF A WINDOW
  // One entry between the host and a table that changes only between two crossings. The
  // calibration and pileup windows differ in the cycle of the crossing that applies the entry
  // and in their table.
  virtual class mzg_ref_hold;
    int                apply_offset;   // applied at the end of T(C)+apply_offset
    mzg_ref_regs       values;         // the table as applied
    mzg_ref_hold_entry holding;        // null while the entry is free
    mzg_ref_hold_entry applied[$];     // recent applies, oldest first
    int                applies;
    int                overruns;       // writes the device took while the entry was full
    int                first_marker;   // entries that took effect in the marker cycle establishing timing

    function new(int offset);
      apply_offset = offset;
      values = new();
      reset();
    endfunction

    pure virtual function bit [11:0] table_value(bit kind, int index);
    pure virtual function void table_write(bit kind, int index, bit [11:0] value);

    // Reset empties the entry and the table returns to its reset values
    function void reset();
      values.reset();
      holding = null;
      applied.delete();
      applies = 0;
      overruns = 0;
      first_marker = 0;
    endfunction

    function bit full();
      return holding != null;
    endfunction

    // A write taking effect in cycle t, made in cycle now. While timing runs it waits for the
    // end of T(C)+apply_offset of the crossing C current in t, otherwise it is applied at the
    // end of t. A write seen late can take effect in the marker cycle of a re-timing, after
    // the flush has already cut the waits short, and is then applied at the end of the flush
    // cycle.
    function void hold(bit kind, int index, bit [11:0] value, longint t, longint now, bit running, longint p0_time,
                       longint flush_time, int align);
      mzg_ref_hold_entry entry;
      if (holding != null || (applied.size() > 0 && applied[$].apply >= t)) begin
        // The block should have held this write back. A waiting entry is applied now so that
        // the run goes on.
        overruns++;
        if (holding != null) begin
          holding.apply = t - 1;
          apply_entry();
        end
      end

      entry = new();
      entry.kind = kind;
      entry.index = index;
      entry.value = value;
      entry.done = t;
      if (!running) entry.apply = t;
      else if (t >= p0_time) entry.apply = t - (t - p0_time) % 9 + align + 8 + apply_offset;
      else if (p0_time == flush_time) entry.apply = flush_time;
      else begin
        entry.apply = t;
        first_marker++;
      end
      holding = entry;

      // past its cycle already, so the step will not apply it
      if (entry.apply < now) apply_entry();
    endfunction

    // A re-timing flush in cycle f applies a waiting entry at the end of f
    function void flush(longint f);
      if (holding != null && holding.apply > f) holding.apply = f;
    endfunction

    function void step(longint now);
      while (applied.size() > 0 && applied[0].apply < now - 8) void'(applied.pop_front());
      if (holding != null && holding.apply == now) apply_entry();
    endfunction

    function void apply_entry();
      holding.old_value = table_value(holding.kind, holding.index);
      table_write(holding.kind, holding.index, holding.value);
      applied.push_back(holding);
      applies++;
      holding = null;
    endfunction

    // A read completing in cycle t returns the table as it stood in cycle t-2, so it does not
    // yet see an entry applied at the end of cycle t-2 or later.
    function bit [11:0] read(bit kind, int index, longint t);
      bit [11:0] value;
      value = table_value(kind, index);
      for (int i = applied.size() - 1; i >= 0; i--)
        if (applied[i].apply >= t - 2 && applied[i].kind == kind && applied[i].index == index)
          value = applied[i].old_value;
      return value;
    endfunction
  endclass

  // Calibration factors (kind 0, index 16r+b) and bin edges (kind 1), applied in T(C)+R, the
  // cycle word 8 of C leaves the aligner
  class mzg_ref_calib_hold extends mzg_ref_hold;
    function new();
      super.new(REF_R);
    endfunction

    virtual function bit [11:0] table_value(bit kind, int index);
      if (kind) return {2'b0, values.bin_edge[index]};
      return values.factor[index / 16][index % 16];
    endfunction

    virtual function void table_write(bit kind, int index, bit [11:0] value);
      if (kind) values.bin_edge[index] = value[9:0];
      else values.factor[index / 16][index % 16] = value;
    endfunction
  endclass

  // Pileup offsets (kind 0, index 8r+b) and edges (kind 1), applied in T(C)+R+1, the cycle C
  // selects its bin and offsets in
  class mzg_ref_pu_hold extends mzg_ref_hold;
    function new();
      super.new(REF_PU_SELECT);
    endfunction

    virtual function bit [11:0] table_value(bit kind, int index);
      if (kind) return {2'b0, values.pu_edge[index]};
      return {4'b0, values.pu_offset[index / REF_PU_BINS][index % REF_PU_BINS]};
    endfunction

    virtual function void table_write(bit kind, int index, bit [11:0] value);
      if (kind) values.pu_edge[index] = value[9:0];
      else values.pu_offset[index / REF_PU_BINS][index % REF_PU_BINS] = value[7:0];
    endfunction
  endclass

  // Estimate and bin of one crossing, as PU_LAST holds them from cycle held_from
  class mzg_ref_pu_binned;
    longint    abs_crossing;
    int        tag;
    int        count;
    int        bin;
    longint    held_from;

    function bit [31:0] last_word();
      return {4'h0, 12'(tag), 1'b0, 3'(bin), 2'b0, 10'(count)};
    endfunction
  endclass

  // Scrub register write or injection waiting for the end of the cycle it lands in
  class mzg_ref_scrub_action;
    int          ensemble;
    int unsigned addr;
    bit [31:0]   data;
    longint      at;
  endclass

  // MODEL STORE OF ONE ENSEMBLE
  class mzg_ref_store;
    mzg_ref_bank banks[2];
    bit          bank_valid[2];
    int          active;
    bit          sealed;
    longint      check_done;
    bit          check_busy;
    bit          check_pass;
    bit          check_fail;
    bit [31:0]   expected_crc;
    bit [31:0]   computed_crc;
    bit          swap_pending;
    int          swap_target;
    longint      swap_accepted;
    longint      fire_at;      // entry cycle of the crossing the pending swap fires for, -1 until known
    longint      drain_end;    // last cycle of the drain after the last fire
    int          swaps_fired;

    // copies and scrubber
    bit [95:0]   copies[int];                 // words whose copies differ, copy c in bits 32c+31:32c
    bit [2:0]    state_upset[STATE_ITEMS];    // copies of a state item that differ from the vote
    bit [11:0]   pointer_hist[SCRUB_HISTORY]; // voted pointer held in a cycle
    bit          enable_hist[SCRUB_HISTORY];
    int          select_hist[SCRUB_HISTORY];  // word named in a cycle for its visit, -1 for none
    bit [15:0]   count_hist[SCRUB_HISTORY];   // MODEL_SCRUB_COUNT held in a cycle
    bit [31:0]   last_hist[SCRUB_HISTORY];    // MODEL_SCRUB_LAST held in a cycle
    bit          count_clear[SCRUB_HISTORY];
    bit          last_clear[SCRUB_HISTORY];
    int          word_event[SCRUB_HISTORY];   // key of the word event of a cycle, -1 for none
    bit [2:0]    word_copies[SCRUB_HISTORY];
    int          state_event[SCRUB_HISTORY];  // state code of the state event of a cycle, -1 for none
    bit [2:0]    state_copies[SCRUB_HISTORY];
    longint      registers_until;             // first cycle whose registers are not yet worked out

    function new();
      banks[0] = new();
      banks[1] = new();
      reset();
    endfunction

    function void reset();
      for (int b = 0; b < 2; b++) begin
        for (int i = 0; i < REF_NODES; i++) banks[b].node[i] = '0;
        for (int k = 0; k < REF_WPS; k++) banks[b].wp[k] = '0;
        for (int i = 0; i < REF_LEAVES; i++) banks[b].leaf[i] = '0;
        bank_valid[b] = 0;
      end
      active = 0;
      sealed = 0;
      check_busy = 0;
      check_pass = 0;
      check_fail = 0;
      check_done = 0;
      expected_crc = '0;
      computed_crc = '0;
      swap_pending = 0;
      swap_target = 0;
      swap_accepted = 0;
      fire_at = -1;
      drain_end = -1;
      swaps_fired = 0;
      copies.delete();
      for (int code = 0; code < STATE_ITEMS; code++) state_upset[code] = '0;
      for (int i = 0; i < SCRUB_HISTORY; i++) begin
        pointer_hist[i] = '0;
        enable_hist[i] = 1;
        select_hist[i] = -1;
        count_hist[i] = '0;
        last_hist[i] = '0;
        count_clear[i] = 0;
        last_clear[i] = 0;
        word_event[i] = -1;
        word_copies[i] = '0;
        state_event[i] = -1;
        state_copies[i] = '0;
      end
      registers_until = 0;
    endfunction

    // SCRUBBER
    function int slot(longint t);
      return int'(t & longint'(SCRUB_HISTORY - 1));
    endfunction

    // Voted register value of a word of bank b
    function bit [31:0] voted_word(int b, int addr);
      int index;
      index = image_index(addr);
      if (index < REF_NODES) return 32'(banks[b].node[index]);
      if (index < REF_NODES + REF_WPS) return 32'(banks[b].wp[index - REF_NODES]);
      return 32'(banks[b].leaf[index - REF_NODES - REF_WPS]);
    endfunction

    function void set_voted(int b, int addr, bit [31:0] value);
      int index;
      index = image_index(addr);
      if (index < REF_NODES) banks[b].node[index] = value[20:0];
      else if (index < REF_NODES + REF_WPS) banks[b].wp[index - REF_NODES] = value[17:0];
      else banks[b].leaf[index - REF_NODES - REF_WPS] = value[11:0];
    endfunction

    function bit [95:0] copies_of(int b, int addr);
      int key;
      key = b * BANK_ADDRESSES + addr;
      if (copies.exists(key)) return copies[key];
      return {3{voted_word(b, addr)}};
    endfunction

    // Copies that differ from the majority in any bit
    function bit [2:0] differing(bit [95:0] word);
      bit [31:0] majority;
      bit [2:0]  mask;
      majority = (word[31:0] & word[63:32]) | (word[31:0] & word[95:64]) | (word[63:32] & word[95:64]);
      for (int c = 0; c < 3; c++) mask[c] = word[32*c +: 32] != majority;
      return mask;
    endfunction

    // One cycle: the visit and the state correction of cycle t, the pointer and enable of t+1,
    // and the registers held in t+1. Returns the scrub event of t, which reports the events of
    // cycle t-3.
    function bit scrub_step(longint t);
      int now;
      int key;
      now = slot(t);
      word_event[now] = -1;
      state_event[now] = -1;

      // visit
      key = select_hist[slot(t - SCRUB_VISIT)];
      if (key >= 0 && copies.exists(key)) begin
        word_event[now] = key;
        word_copies[now] = differing(copies[key]);
        copies.delete(key);
      end

      // state correction, the lowest code recorded
      for (int code = STATE_ITEMS - 1; code >= 0; code--) begin
        if (state_upset[code] != 0) begin
          state_event[now] = code;
          state_copies[now] = state_upset[code];
        end
        state_upset[code] = '0;
      end

      // pointer
      select_hist[now] = enable_hist[now] ? int'(pointer_hist[now]) : -1;
      pointer_hist[slot(t + 1)] = enable_hist[now] ? scrub_next(pointer_hist[now]) : pointer_hist[now];
      enable_hist[slot(t + 1)] = enable_hist[now];
      count_clear[slot(t + 1)] = 0;
      last_clear[slot(t + 1)] = 0;

      scrub_registers(t);
      registers_until = t + 1;
      return event_count(t - SCRUB_STATUS) > 0;
    endfunction

    // A cycle in which the store is held in reset after the release
    function void scrub_idle(longint t);
      int now;
      now = slot(t);
      word_event[now] = -1;
      state_event[now] = -1;
      select_hist[now] = -1;
      pointer_hist[slot(t + 1)] = pointer_hist[now];
      enable_hist[slot(t + 1)] = enable_hist[now];
      count_hist[slot(t + 1)] = count_hist[now];
      last_hist[slot(t + 1)] = last_hist[now];
      count_clear[slot(t + 1)] = 0;
      last_clear[slot(t + 1)] = 0;
      registers_until = t + 1;
    endfunction

    function int event_count(longint t);
      return int'(word_event[slot(t)] >= 0) + int'(state_event[slot(t)] >= 0);
    endfunction

    // Count and record held in t+1, from those held in t, the clears of t and the events of t-2
    function void scrub_registers(longint t);
      bit [15:0] count;
      bit [31:0] last;
      int        from;
      int        events;
      count = count_clear[slot(t)] ? 16'h0 : count_hist[slot(t)];
      last = last_hist[slot(t)];
      if (last_clear[slot(t)]) last[LAST_MORE:LAST_SEEN] = 2'b00;
      from = slot(t - SCRUB_RECORD);
      events = event_count(t - SCRUB_RECORD);
      count = (int'(count) + events > 16'hFFFF) ? 16'hFFFF : count + 16'(events);
      if (events > 0) begin
        bit more;
        more = last[LAST_SEEN] || events == 2;
        last[18:0] = '0;
        if (word_event[from] >= 0) begin
          last[11:0] = 12'(word_event[from]);
          last[18:16] = word_copies[from];
        end else begin
          last[10:0] = 11'(state_event[from]);
          last[LAST_STATE] = 1;
          last[18:16] = state_copies[from];
        end
        last[LAST_SEEN] = 1;
        if (more) last[LAST_MORE] = 1;
      end
      count_hist[slot(t + 1)] = count;
      last_hist[slot(t + 1)] = last;
    endfunction

    // Works the registers out again from cycle t on, after a late clear or a withdrawn event
    function void scrub_redo(longint t);
      for (longint u = t; u < registers_until; u++) scrub_registers(u);
    endfunction

    // A shadow write landing on word addr of bank b in cycle t loads all three copies, and
    // a visit of that word in t counts nothing
    function void scrub_write(int b, int addr, longint t);
      int key;
      key = b * BANK_ADDRESSES + addr;
      copies.delete(key);
      if (t < registers_until && word_event[slot(t)] == key) begin
        word_event[slot(t)] = -1;
        scrub_redo(t + SCRUB_RECORD);
      end
    endfunction

    // Complements one copy of a word for cycle t+1 on. Returns 1 when the voted word changed.
    function bit inject_word_copy(int b, int addr, int bit_index, int copy);
      bit [95:0] word;
      bit [31:0] old_value;
      bit [31:0] new_value;
      int        key;
      key = b * BANK_ADDRESSES + addr;
      word = copies_of(b, addr);
      old_value = voted_word(b, addr);
      word[32 * copy + bit_index] = ~word[32 * copy + bit_index];
      if (differing(word) == 0) copies.delete(key);
      else copies[key] = word;
      new_value = (word[31:0] & word[63:32]) | (word[31:0] & word[95:64]) | (word[63:32] & word[95:64]);
      if (new_value == old_value) return 0;
      set_voted(b, addr, new_value);
      return 1;
    endfunction

    function void inject_state_copy(int code, int copy);
      state_upset[code][copy] = 1;
    endfunction

    // MODEL_SCRUB write landing in cycle t
    function void scrub_enable_write(bit value, longint t);
      enable_hist[slot(t + 1)] = value;
    endfunction

    // MODEL_SCRUB_COUNT write landing in cycle t
    function void scrub_count_clear(longint t);
      count_clear[slot(t)] = 1;
      scrub_redo(t);
    endfunction

    // MODEL_SCRUB_LAST read sampling in cycle t
    function void scrub_last_read(longint t);
      last_clear[slot(t)] = 1;
      scrub_redo(t);
    endfunction

    // Register held in cycle t: 0 MODEL_SCRUB, 1 MODEL_SCRUB_COUNT, 2 MODEL_SCRUB_LAST
    function bit [31:0] scrub_register(int index, longint t);
      case (index)
        0: return {4'h0, pointer_hist[slot(t)], 15'h0, enable_hist[slot(t)]};
        1: return 32'(count_hist[slot(t)]);
        2: return last_hist[slot(t)];
        default: return '0;
      endcase
    endfunction

    function mzg_ref_bank shadow(longint t);
      return banks[1 - active_at(t)];
    endfunction

    // The store takes or refuses a shadow write in the cycle before it answers. The drain is
    // the REF_DRAIN cycles after the fire cycle.
    function bit shadow_locked(longint t);
      return check_busy || swap_pending || t <= drain_end;
    endfunction

    // Returns 1 when the check failed
    function bit finish_check(longint t);
      check_busy = 0;
      computed_crc = shadow(t).crc32();
      check_pass = computed_crc == expected_crc;
      check_fail = !check_pass;
      sealed = check_pass;
      return check_fail;
    endfunction

    // Ties a pending swap to the first crossing with its tag entering at or after
    // swap_accepted, the cycle the swap took effect. The store state changes only in the
    // cycle after that entry (commit), so a cancel taking effect up to the entry cycle can
    // still untie it.
    function void settle(int tag, longint entry_time);
      if (swap_pending && fire_at < 0 && tag == swap_target && swap_accepted <= entry_time) fire_at = entry_time;
    endfunction

    function int bank_for(longint entry_time);
      return (fire_at >= 0 && entry_time >= fire_at) ? 1 - active : active;
    endfunction

    // The store as the block holds it in cycle t, with a tied swap fired once its entry cycle passed
    function bit fired_by(longint t);
      return fire_at >= 0 && fire_at < t;
    endfunction

    function bit pending_at(longint t);
      return swap_pending && !fired_by(t);
    endfunction

    function int active_at(longint t);
      return fired_by(t) ? 1 - active : active;
    endfunction

    function bit commit(longint now);
      if (!(fire_at >= 0 && now > fire_at)) return 0;
      active = 1 - active;
      bank_valid[active] = 1;
      swap_pending = 0;
      sealed = 0;
      drain_end = fire_at + REF_DRAIN;
      fire_at = -1;
      swaps_fired++;
      return 1;
    endfunction

    function bit [31:0] status_word(longint t);
      bit fired;
      fired = fired_by(t);
      return {4'h0, 12'(swap_target), 8'h0, shadow_locked(t), pending_at(t), check_fail,
              check_pass, check_busy, sealed && !fired, bank_valid[active_at(t)] || fired, 1'(active_at(t))};
    endfunction
  endclass

  // Monitoring block, modelled in its own package
  virtual class mzg_ref_chip_monitor;
    pure virtual function void reset();
    pure virtual function bit access(bit write, int unsigned addr, bit [31:0] wdata, output bit [31:0] rdata);
    pure virtual function void cycle(bit [47:0] link_valid, bit [47:0] link_sof, bit [31:0] link_data[REF_LANES],
                                     bit fc_valid, bit [1:0] fc_code);
  endclass

  // THE BLOCK AS A CYCLE MODEL
  class mzg_ref_chip;
    bit        snoop;          // registers follow the device's PSLVERR instead of own rules
    longint    cycle;
    int        access_lag;     // cycles since the access being made took effect
    int        reset_hold;

    // timing
    bit        running;
    bit        armed;
    int        phase;
    int        crossing;
    longint    abs_crossing;
    int        orbit_len_in_force;
    int        align_in_force;
    int        orbit_len_reg;
    int        align_reg;
    longint    orbit_count;
    longint    timing_epoch;   // cycle of the last establishment or re-timing marker
    bit        timing_event;   // set in the cycle timing was established
    bit        flush_event;    // set in the cycle of a re-timing
    longint    p0_time;        // phase 0 of crossing 0 of the timing in force
    longint    flush_time;     // flush cycle of the last re-timing

    // receivers and crossings
    mzg_ref_lane lanes[REF_LANES];
    longint      resync_from[$];   // first crossing unlocked by each recent resync
    mzg_ref_slot slots[longint];
    mzg_ref_out  outputs[$];
    mzg_ref_out  issued[$];      // every scheduled frame, for a scoreboard
    mzg_ref_out  entering[$];    // crossings past the aligner that entered the engines a cycle ago or later
    mzg_ref_played played[longint][int];
    int          class_count[REF_LANES][5];
    mzg_ref_chip_monitor mon;

    // LANE_LOCK as the register shows it: per lane, the cycles from which it takes a value, in
    // time order, the cycle of the frame or command behind each change, and whether the change
    // stands when a flush drops its frame
    bit [47:0]   lock_view_base;
    longint      lock_view_at[REF_LANES][$];
    bit          lock_view_to[REF_LANES][$];
    longint      lock_view_cause[REF_LANES][$];
    bit          lock_view_kept[REF_LANES][$];

    // Counts and lock losses of judged frames wait two cycles, because a resync and a marker
    // in that time re-time and drop the frame (word-8 slot F-3 or later).
    longint      held_at[$];
    int          held_lane[$];
    int          held_code[$];     // class counted, or -1
    bit          held_lost[$];

    // registers
    mzg_ref_regs regs;           // as written
    bit [47:0]   lane_mask;
    mzg_ref_regs regs_in_use;    // as crossings starting in the next cycle see them
    bit [47:0]   mask_in_use;
    bit          regs_written;
    mzg_ref_calib_hold calib_hold;   // holding entry of the calibration window
    mzg_ref_pu_hold    pu_hold;      // and of the pileup window
    mzg_ref_regs calib_table;    // factors and edges as applied, the table of calib_hold
    mzg_ref_regs pu_table;       // edges and offsets as applied, the table of pu_hold
    mzg_ref_pu_binned pu_binned[$];  // crossings binned, oldest first, some still ahead of PU_LAST
    mzg_ref_pu_binned pu_latest[int]; // latest crossing computed with each tag
    bit [STATUS_BITS-1:0] status;
    bit [STATUS_BITS-1:0] irq_enable;
    int          tag_err_count;
    int          misplaced_count;
    longint      jet_overflow_due[$];  // cycles in which STATUS bit 15 is set
    int          rate_live[8];     // ensemble 0 working points 0 to 3, then ensemble 1
    int          rate_count[8];

    // model stores, one per ensemble
    mzg_ref_store stores[REF_ENSEMBLES];
    int          swaps_fired;      // of ensemble 0
    int          joint_fires;      // crossings at which both stores fired

    // triplication
    mzg_ref_scrub_action scrub_actions[$];  // landing in the cycle not yet stepped
    mzg_ref_out  in_engines[$];    // crossings computed, until their candidates have left the engines
    int          voted_changes;    // image words whose voted value an injection changed
    int          unpredictable;    // crossings in the engines with seeds when a voted bit they read changed
    int          unpredictable_tags[$];

    // per-cycle outputs
    bit          out_valid[REF_OUT_LANES];
    bit          out_sof[REF_OUT_LANES];
    bit [31:0]   out_data[REF_OUT_LANES];

    function new(bit snoop_mode);
      snoop = snoop_mode;
      regs  = new();
      regs_in_use = new();
      calib_hold = new();
      pu_hold = new();
      calib_table = calib_hold.values;
      pu_table = pu_hold.values;
      stores[0] = new();
      stores[1] = new();
      for (int l = 0; l < REF_LANES; l++) lanes[l] = new(l);
      cycle = 0;
      hard_reset();
    endfunction

    function void hard_reset();
      running = 0;
      armed = 0;
      phase = 0;
      crossing = 0;
      abs_crossing = 0;
      orbit_len_in_force = 3564;
      align_in_force = 8;
      orbit_len_reg = 3564;
      align_reg = 8;
      orbit_count = 0;
      timing_epoch = -1;
      timing_event = 0;
      flush_event = 0;
      p0_time = -1;
      flush_time = -1;
      reset_hold = 2;
      for (int l = 0; l < REF_LANES; l++) begin
        lanes[l].reset();
        for (int c = 0; c < 5; c++) class_count[l][c] = 0;
      end
      resync_from.delete();
      lock_view_base = '0;
      for (int l = 0; l < REF_LANES; l++) begin
        lock_view_at[l].delete();
        lock_view_to[l].delete();
        lock_view_cause[l].delete();
        lock_view_kept[l].delete();
      end
      held_at.delete();
      held_lane.delete();
      held_code.delete();
      held_lost.delete();
      slots.delete();
      outputs.delete();
      issued.delete();
      entering.delete();
      played.delete();
      if (mon != null) mon.reset();
      regs.reset();
      lane_mask = '0;
      regs_in_use = new();
      mask_in_use = '0;
      regs_written = 0;
      calib_hold.reset();
      pu_hold.reset();
      pu_binned.delete();
      pu_latest.delete();
      status = '0;
      irq_enable = '0;
      jet_overflow_due.delete();
      tag_err_count = 0;
      misplaced_count = 0;
      for (int k = 0; k < 8; k++) begin
        rate_live[k] = 0;
        rate_count[k] = 0;
      end
      stores[0].reset();
      stores[1].reset();
      swaps_fired = 0;
      joint_fires = 0;
      scrub_actions.delete();
      in_engines.delete();
      voted_changes = 0;
      unpredictable = 0;
      unpredictable_tags.delete();
      for (int i = 0; i < REF_OUT_LANES; i++) begin
        out_valid[i] = 0;
        out_sof[i] = 0;
        out_data[i] = '0;
      end
    endfunction

    function int anchor();
      return align_in_force + 8 + REF_L;
    endfunction

    // ONE CYCLE
    // Takes the inputs of cycle `cycle` and leaves the outputs of the next cycle.
    function void step(bit rst_n, bit [47:0] link_valid_in, bit [47:0] link_sof_in, bit [31:0] link_data_in[REF_LANES],
                       bit fc_valid, bit [1:0] fc_code);
      timing_event = 0;
      flush_event = 0;
      if (!rst_n) begin
        hard_reset();
        cycle++;
        return;
      end
      if (reset_hold > 0) begin
        reset_hold--;
        for (int e = 0; e < REF_ENSEMBLES; e++) stores[e].scrub_idle(cycle);
        drive_outputs();
        latch_registers();
        cycle++;
        return;
      end

      // crossing start
      if (running && phase == 0) begin
        mzg_ref_slot slot;
        slot = new();
        slot.abs_crossing = abs_crossing;
        slot.tag = crossing;
        slot.p_time = cycle;
        slot.mask = mask_in_use;
        slot.regs = regs_in_use;
        slots[abs_crossing] = slot;
      end

      // receivers
      if (running) begin
        for (int l = 0; l < REF_LANES; l++) lane_cycle(l, link_valid_in[l], link_sof_in[l], link_data_in[l]);
      end

      // crossing complete
      if (running) begin
        longint done[$];
        foreach (slots[key]) begin
          if (slots[key].p_time + align_in_force + 8 == cycle) done.push_back(key);
        end
        foreach (done[i]) begin
          finish_crossing(slots[done[i]]);
          slots.delete(done[i]);
        end
      end

      while (jet_overflow_due.size() > 0 && jet_overflow_due[0] <= cycle) begin
        void'(jet_overflow_due.pop_front());
        status[ST_JET_OVF] = 1;
      end

      // model store housekeeping
      for (int e = 0; e < REF_ENSEMBLES; e++)
        if (stores[e].check_busy && cycle >= stores[e].check_done) finish_check(e);
      commit_swaps();
      // A window write is dated one cycle back, so a swap seen now can still fire for the
      // crossing that entered in the previous cycle.
      while (entering.size() > 0 && entry_of(entering[0]) < cycle - 1) void'(entering.pop_front());
      while (in_engines.size() > 0 && entry_of(in_engines[0]) + REF_DRAIN < cycle - 1) void'(in_engines.pop_front());

      // scrubbers, then the scrub writes and injections that land in this cycle
      for (int e = 0; e < REF_ENSEMBLES; e++)
        if (stores[e].scrub_step(cycle)) status[ST_SCRUB + e] = 1;
      while (scrub_actions.size() > 0 && scrub_actions[0].at <= cycle) scrub_apply(scrub_actions.pop_front());

      // fast commands and counters
      fast_command(fc_valid, fc_code);
      commit_held_frames();
      lock_view_fold();
      calib_hold.step(cycle);
      pu_hold.step(cycle);
      drive_outputs();
      latch_registers();
      if (mon != null) mon.cycle(link_valid_in, link_sof_in, link_data_in, fc_valid, fc_code);
      cycle++;
    endfunction

    // A datapath write that completes in cycle t is used by every crossing whose phase 0 comes
    // after t, so the copy in use is taken at the end of the cycle.
    function void latch_registers();
      mzg_ref_regs fresh;
      mask_in_use = lane_mask;
      if (!regs_written) return;
      fresh = new();
      fresh.copy_from(regs);
      regs_in_use = fresh;
      regs_written = 0;
    endfunction

    // PLAYBACK
    // Replaces the towers and verdict of one lane in crossing abs_crossing everywhere after the
    // aligner. The live frame still sets the lane's class, counters and lock. Call it before the
    // crossing completes at P(N)+A+8.
    function void replace_frame(longint abs_crossing, int lane, bit [31:0] words[8], bit good);
      mzg_ref_played frame;
      frame = new();
      frame.words = words;
      frame.good = good;
      played[abs_crossing][lane] = frame;
    endfunction

    function void advance_counters();
      if (phase == 8) begin
        phase = 0;
        crossing = (crossing + 1 == orbit_len_in_force) ? 0 : crossing + 1;
        abs_crossing++;
        if (crossing == 0) orbit_count++;
      end else begin
        phase++;
      end
    endfunction

    function void fast_command(bit fc_valid, bit [1:0] fc_code);
      bit expected_marker;
      expected_marker = running && phase == 8 && crossing == orbit_len_in_force - 1;
      if (fc_valid && fc_code == 2'd2) begin
        armed = running;
        if (running) begin
          lock_view_resync(cycle - phase + 10);
          resync_from.push_back(abs_crossing + 1);
          while (resync_from[0] < abs_crossing - 3) void'(resync_from.pop_front());
          // A lane still locked from before an earlier resync keeps that resync's unlock
          for (int l = 0; l < REF_LANES; l++)
            if (!lanes[l].locked || lanes[l].unlock_from < 0) lanes[l].unlock_from = abs_crossing + 1;
          // a marker frame beyond ALIGN_DEPTH flags its lane until the next resync
          for (int l = 0; l < REF_LANES; l++) lanes[l].skew_err = 0;
        end
      end
      if (fc_valid && fc_code == 2'd1) begin
        if (!running) begin
          establish(0);
          return;
        end
        if (armed) begin
          armed = 0;
          if (!(expected_marker && orbit_len_reg == orbit_len_in_force && align_reg == align_in_force)) begin
            establish(1);
            return;
          end
        end else if (!expected_marker) begin
          misplaced_count = (misplaced_count == 65535) ? 65535 : misplaced_count + 1;
          status[ST_MISPLACED] = 1;
        end
      end
      if (running) advance_counters();
    endfunction

    // Marker in this cycle makes the next cycle phase 0 of crossing 0.
    function void establish(bit flush);
      longint stale[$];
      running = 1;
      armed = 0;
      phase = 0;
      crossing = 0;
      abs_crossing++;
      orbit_len_in_force = orbit_len_reg;
      align_in_force = align_reg;
      orbit_count = 0;
      timing_epoch = cycle;
      p0_time = cycle + 1;
      timing_event = 1;
      if (flush) begin
        flush_event = 1;
        flush_time = cycle + 1;
        // a held entry is applied at the end of the flush cycle, one cycle after this marker
        calib_hold.flush(cycle + 1);
        pu_hold.flush(cycle + 1);
        // a crossing whose bin would be selected in the flush cycle or later is never binned
        while (pu_binned.size() > 0 && pu_binned[$].held_from > cycle + 1) begin
          mzg_ref_pu_binned dropped;
          dropped = pu_binned.pop_back();
          if (pu_latest.exists(dropped.tag) && pu_latest[dropped.tag] == dropped) pu_latest.delete(dropped.tag);
        end
        slots.delete();
        resync_from.delete();
        lock_view_flush(cycle + 1);
        for (int l = 0; l < REF_LANES; l++) begin
          lanes[l].locked = 0;
          lanes[l].capturing = 0;
          lanes[l].unlock_from = -1;
          lanes[l].bad_run = 0;
        end
        // frames whose word 0 leaves by the flush cycle are sent whole, the rest are dropped
        for (int i = outputs.size() - 1; i >= 0; i--) begin
          if (outputs[i].start > cycle + 1) outputs.delete(i);
        end
        for (int i = issued.size() - 1; i >= 0; i--) begin
          if (issued[i].start > cycle + 1) issued.delete(i);
        end
        entering.delete();
        in_engines.delete();
        // a swap tied to a crossing the flush drops before it enters stays pending
        for (int e = 0; e < REF_ENSEMBLES; e++) if (stores[e].fire_at > cycle) stores[e].fire_at = -1;
        foreach (played[key]) if (key < abs_crossing) stale.push_back(key);
        foreach (stale[i]) played.delete(stale[i]);
      end
    endfunction

    function void lane_cycle(int l, bit valid, bit sof, bit [31:0] data);
      mzg_ref_lane lane;
      lane = lanes[l];

      // A sof in the word-8 slot ends the frame in progress, which is slipped, and starts the
      // next frame on a locked and an unlocked lane alike.
      if (lane.capturing && lane.capture_index == 8 && valid && sof) begin
        lane.capture_word[8]  = data;
        lane.capture_valid[8] = valid;
        lane.capture_sof[8]   = sof;
        lane.capturing = 0;
        finish_frame(lane);
        lane.start_capture(0, crossing, abs_crossing, phase);
        lane.capture_word[0]  = data;
        lane.capture_valid[0] = valid;
        lane.capture_sof[0]   = sof;
        lane.capture_index    = 1;
        return;
      end

      if (lane.locked && phase == lane.skew) begin
        if (lane.unlock_from >= 0 && abs_crossing >= lane.unlock_from) begin
          lane.locked = 0;
          lane.unlock_from = -1;
          lane.capturing = 0;
        end else begin
          lane.start_capture(1, crossing, abs_crossing, phase);
        end
      end
      // On an unlocked lane a sof in word slots 1 to 7 drops the unfinished frame without a
      // class, and the sof starts the next frame.
      if (!lane.locked && valid && sof) begin
        if (lane.capturing) begin
          lane.mid_sof_unlocked++;
          lane.mid_sof_slots[lane.capture_index] = 1'b1;
        end
        lane.start_capture(0, crossing, abs_crossing, phase);
      end
      if (lane.capturing) begin
        lane.capture_word[lane.capture_index]  = data;
        lane.capture_valid[lane.capture_index] = valid;
        lane.capture_sof[lane.capture_index]   = sof;
        lane.capture_index++;
        if (lane.capture_index == 9) begin
          lane.capturing = 0;
          finish_frame(lane);
        end
      end
    endfunction

    // LANE_LOCK VIEW
    function void lock_view_change(int l, longint at, bit value, longint cause, bit kept = 0);
      int i;
      i = lock_view_at[l].size();
      while (i > 0 && lock_view_at[l][i-1] > at) i--;
      lock_view_at[l].insert(i, at);
      lock_view_to[l].insert(i, value);
      lock_view_cause[l].insert(i, cause);
      lock_view_kept[l].insert(i, kept);
    endfunction

    function void lock_view_remove(int l, int i);
      lock_view_at[l].delete(i);
      lock_view_to[l].delete(i);
      lock_view_cause[l].delete(i);
      lock_view_kept[l].delete(i);
    endfunction

    function bit lock_view(int l, longint c);
      bit value;
      value = lock_view_base[l];
      foreach (lock_view_at[l][i]) if (lock_view_at[l][i] <= c) value = lock_view_to[l][i];
      return value;
    endfunction

    // Changes well in the past go into the base. A flush still removes those of the two
    // frames before its marker.
    function void lock_view_fold();
      for (int l = 0; l < REF_LANES; l++)
        while (lock_view_at[l].size() > 0 && lock_view_at[l][0] < cycle - 4) begin
          lock_view_base[l] = lock_view_to[l][0];
          void'(lock_view_at[l].pop_front());
          void'(lock_view_to[l].pop_front());
          void'(lock_view_cause[l].pop_front());
          void'(lock_view_kept[l].pop_front());
        end
    endfunction

    // Cleared from P(N+1)+1, and a lock that would show from then on is not shown
    function void lock_view_resync(longint clear_at);
      for (int l = 0; l < REF_LANES; l++) begin
        for (int i = lock_view_at[l].size() - 1; i >= 0; i--)
          if (lock_view_to[l][i] && lock_view_at[l][i] >= clear_at) lock_view_remove(l, i);
        lock_view_change(l, clear_at, 1'b0, cycle);
      end
    endfunction

    // Frames whose word-8 slot is F-3 or later lock nothing, and every lane is cleared from F+1.
    // The clear from x+2 of such a frame that loses lock or is masked stands all the same, as
    // the register map gives it.
    function void lock_view_flush(longint flush);
      for (int l = 0; l < REF_LANES; l++) begin
        for (int i = lock_view_at[l].size() - 1; i >= 0; i--)
          if (lock_view_cause[l][i] >= flush - 3 && !lock_view_kept[l][i]) lock_view_remove(l, i);
        lock_view_change(l, flush + 1, 1'b0, cycle);
      end
      held_at.delete();
      held_lane.delete();
      held_code.delete();
      held_lost.delete();
    endfunction

    // COUNTS AND LOCK LOSSES OF JUDGED FRAMES
    function void note_frame(int lane, int code, bit lost);
      if (code < 0 && !lost) return;
      held_at.push_back(cycle);
      held_lane.push_back(lane);
      held_code.push_back(code);
      held_lost.push_back(lost);
    endfunction

    function void apply_frame(int lane, int code, bit lost);
      if (lost) status[ST_LOCK_LOST] = 1;
      if (code < 0) return;
      if (class_count[lane][code] < 65535) class_count[lane][code]++;
      status[ST_BAD_FRAME] = 1;
    endfunction

    function void commit_held_frames();
      while (held_at.size() > 0 && held_at[0] <= cycle - 2) begin
        apply_frame(held_lane[0], held_code[0], held_lost[0]);
        void'(held_at.pop_front());
        void'(held_lane.pop_front());
        void'(held_code.pop_front());
        void'(held_lost.pop_front());
      end
    endfunction

    function void finish_frame(mzg_ref_lane lane);
      int  code;
      bit  good;
      bit  masked;
      bit  frame_locked;
      bit  other_sof;
      bit  lost;
      mzg_ref_slot slot;
      lost    = 0;
      code    = lane.classify(orbit_len_in_force);
      good   = code == CLS_GOOD;
      masked = 0;
      if (slots.exists(lane.capture_abs)) masked = slots[lane.capture_abs].mask[lane.id];
      else masked = mask_in_use[lane.id];
      frame_locked = lane.capture_locked;
      other_sof = 0;
      for (int j = 1; j < 9; j++) other_sof |= lane.capture_sof[j];

      if (!lane.capture_locked && good && lane.capture_word[8][9] && lane.capture_tag == 0 && !masked) begin
        if (lane.capture_phase <= align_in_force) begin
          lane.locked  = 1;
          lane.locked_since_reset = 1;
          lane.skew    = lane.capture_phase;
          lane.bad_run = 0;
          frame_locked = 1;
          // the first resync after the frame's crossing unlocks the lane again
          lane.unlock_from = -1;
          foreach (resync_from[i])
            if (lane.unlock_from < 0 && resync_from[i] > lane.capture_abs) lane.unlock_from = resync_from[i];
          // a lock of a crossing before a resync shows only until that resync clears it
          if (lane.unlock_from < 0 || cycle + 4 < cycle - phase + 9 * (lane.unlock_from - abs_crossing) + 1)
            lock_view_change(lane.id, cycle + 4, 1'b1, cycle);
        end else begin
          lane.skew_err = 1;
          status[ST_SKEW_ERR] = 1;
        end
      end

      if (lane.capture_locked) begin
        lane.bad_run = good ? 0 : lane.bad_run + 1;
        if (masked || other_sof || lane.bad_run >= 4) begin
          lane.locked = 0;
          lost = !masked;
          lock_view_change(lane.id, cycle + 2, 1'b0, cycle, 1'b1);
        end
      end

      lane.last_class = code;
      if (!frame_locked && code == CLS_SLIPPED && lane.capture_sof[8]) lane.early_sof_unlocked++;
      note_frame(lane.id, (frame_locked && !masked && !good) ? code : -1, lost);

      // At skew 0 the frame started by a sof in the word-8 slot latches the same crossing as
      // the frame it slipped. That crossing keeps the verdict of the locked frame.
      if (slots.exists(lane.capture_abs) &&
          !(slots[lane.capture_abs].has[lane.id] && slots[lane.capture_abs].locked[lane.id] && !frame_locked)) begin
        slot = slots[lane.capture_abs];
        slot.has[lane.id]    = 1;
        slot.locked[lane.id] = frame_locked && !masked;
        slot.good[lane.id]   = frame_locked && !masked && good;
        slot.bad[lane.id]    = frame_locked && !masked && !good;
        for (int j = 0; j < 8; j++) slot.words[lane.id][j] = lane.capture_word[j];
      end

      lane.prev_crc    = lane.capture_word[8][31:16];
      lane.prev_failed = frame_crc(lane.capture_tag, lane.capture_word) != lane.capture_word[8][31:16];
    endfunction

    // Bank of store e for a crossing entering the engines at entry_time
    function int select_bank(int e, int tag, longint entry_time);
      stores[e].settle(tag, entry_time);
      return stores[e].bank_for(entry_time);
    endfunction

    // A tied swap changes its store in the cycle after the entry, when no cancel can reach it
    function void commit_swaps();
      bit     fired[REF_ENSEMBLES];
      longint at[REF_ENSEMBLES];
      for (int e = 0; e < REF_ENSEMBLES; e++) begin
        at[e] = stores[e].fire_at;
        fired[e] = stores[e].commit(cycle);
        if (fired[e]) begin
          status[(e == 0) ? ST_SWAP : ST_SWAP1] = 1;
          if (e == 0) swaps_fired++;
        end
      end
      if (fired[0] && fired[1] && at[0] == at[1]) joint_fires++;
    endfunction

    function void classify_with(mzg_ref_crossing x, mzg_ref_regs regs, int bank_index[REF_ENSEMBLES]);
      x.bank_index = bank_index;
      // a crossing behind a tied swap takes the bank that the swap makes valid
      for (int e = 0; e < REF_ENSEMBLES; e++)
        x.bank_valid[e] = stores[e].bank_valid[bank_index[e]] || (stores[e].fire_at >= 0 && bank_index[e] != stores[e].active);
      x.compute(regs, stores[0].banks[bank_index[0]], stores[1].banks[bank_index[1]]);
    endfunction

    function void list_flags(mzg_ref_crossing x);
      if (x.list_overflow[0]) status[ST_SORT_OVF] = 1;
      if (x.list_overflow[1]) status[ST_LIST1_OVF] = 1;
    endfunction

    // Candidates passing each working point, ensemble 0 then ensemble 1
    function void rate_delta(mzg_ref_crossing x, int sign, ref int delta[8]);
      for (int c = 0; c < REF_CANDS; c++)
        for (int e = 0; e < REF_ENSEMBLES; e++)
          for (int k = 0; k < 4; k++) if (x.cand_valid[c] && x.wp_pass[e][c][k]) delta[4 * e + k] += sign;
    endfunction

    function void finish_crossing(mzg_ref_slot slot);
      mzg_ref_crossing x;
      mzg_ref_out      o;
      mzg_ref_played   lane_frames[int];
      int              bank_index[REF_ENSEMBLES];
      x = new();
      x.clear_input();
      x.tag = slot.tag;
      if (played.exists(slot.abs_crossing)) begin
        lane_frames = played[slot.abs_crossing];
        foreach (lane_frames[l]) begin
          mzg_ref_played frame;
          frame = lane_frames[l];
          slot.locked[l] = !slot.mask[l];
          slot.good[l] = !slot.mask[l] && frame.good;
          slot.bad[l] = !slot.mask[l] && !frame.good;
          for (int j = 0; j < 8; j++) slot.words[l][j] = frame.words[j];
        end
        played.delete(slot.abs_crossing);
      end
      for (int l = 0; l < REF_LANES; l++) begin
        x.lane_good[l] = slot.good[l];
        x.lane_bad[l]  = slot.bad[l];
        for (int j = 0; j < 8; j++) x.lane_words[l][j] = slot.words[l][j];
        if (!slot.mask[l] && !slot.locked[l]) x.unlocked = 1;
        if (slot.bad[l]) x.bad_frame = 1;
      end
      for (int e = 0; e < REF_ENSEMBLES; e++) bank_index[e] = select_bank(e, slot.tag, cycle + REF_ENTRY);
      classify_with(x, slot.regs, bank_index);
      pu_bin_crossing(slot, x);

      // flags and rates
      for (int q = 0; q < 4; q++) if (x.overflow[q]) status[ST_CLUSTER_OVF] = 1;
      if (x.jet_overflow) jet_overflow_due.push_back(cycle + JET_STATUS_DELAY);
      list_flags(x);
      if (slot.tag == 0) begin
        for (int k = 0; k < 8; k++) begin
          rate_count[k] = rate_live[k];
          rate_live[k] = 0;
        end
      end
      rate_delta(x, 1, rate_live);

      o = new();
      o.start = cycle + REF_L;
      o.abs_crossing = slot.abs_crossing;
      o.p_time = slot.p_time;
      o.tag = slot.tag;
      o.anchor = anchor();
      o.words = x.out;
      o.detail = x;
      o.regs = slot.regs;
      outputs.push_back(o);
      entering.push_back(o);
      in_engines.push_back(o);
      if (snoop) issued.push_back(o);
    endfunction

    function longint entry_of(mzg_ref_out o);
      return o.start - REF_L + REF_ENTRY;
    endfunction

    // The bank is picked when a crossing leaves the aligner, which is earlier than the store
    // picks it. A swap that takes effect in between still fires for that crossing if its tag
    // matches, and a cancel that takes effect by the entry cycle stops it. The crossings not
    // yet entered are then computed again with the bank the named stores give them, and the
    // other store keeps the bank each crossing already took.
    function void rebank_in_flight(bit [1:0] named);
      for (int e = 0; e < REF_ENSEMBLES; e++) begin
        if (!named[e]) continue;
        for (int i = 0; i < entering.size(); i++)
          if (entry_of(entering[i]) >= cycle - access_lag) stores[e].settle(entering[i].tag, entry_of(entering[i]));
      end
      for (int i = 0; i < entering.size(); i++) begin
        int bank_index[REF_ENSEMBLES];
        bit changed;
        if (entry_of(entering[i]) < cycle - access_lag) continue;
        bank_index = entering[i].detail.bank_index;
        changed = 0;
        for (int e = 0; e < REF_ENSEMBLES; e++) begin
          if (named[e] && stores[e].bank_for(entry_of(entering[i])) != bank_index[e]) begin
            bank_index[e] = stores[e].bank_for(entry_of(entering[i]));
            changed = 1;
          end
        end
        if (changed) recompute(i, bank_index);
      end
    endfunction

    function void recompute(int index, int bank_index[REF_ENSEMBLES]);
      mzg_ref_out      o;
      mzg_ref_crossing x;
      int              delta[8];
      int              later_zero;
      o = entering[index];
      x = o.detail;
      for (int k = 0; k < 8; k++) delta[k] = 0;
      rate_delta(x, -1, delta);
      classify_with(x, o.regs, bank_index);
      o.words = x.out;
      list_flags(x);
      rate_delta(x, 1, delta);

      // a later crossing 0 has latched the counts since, and a second one has dropped them
      later_zero = 0;
      for (int i = index + 1; i < entering.size(); i++) if (entering[i].tag == 0) later_zero++;
      for (int k = 0; k < 8; k++) begin
        if (later_zero == 0) rate_live[k] += delta[k];
        else if (later_zero == 1) rate_count[k] += delta[k];
      end
    endfunction

    function void drive_outputs();
      longint next;
      next = cycle + 1;
      for (int i = 0; i < REF_OUT_LANES; i++) begin
        out_valid[i] = 0;
        out_sof[i] = 0;
        out_data[i] = '0;
      end
      while (outputs.size() > 0 && outputs[0].start + 8 < next) void'(outputs.pop_front());
      if (outputs.size() > 0 && outputs[0].start <= next) begin
        for (int i = 0; i < REF_OUT_LANES; i++) begin
          out_valid[i] = 1;
          out_sof[i] = outputs[0].start == next;
          out_data[i] = outputs[0].words[i][next - outputs[0].start];
        end
      end
    endfunction

    // MODEL STORE
    function void finish_check(int e);
      if (stores[e].finish_check(cycle)) status[(e == 0) ? ST_SEAL_FAIL : ST_SEAL_FAIL1] = 1;
    endfunction

    function void clear_bank(mzg_ref_bank bank);
      for (int i = 0; i < REF_NODES; i++) bank.node[i] = '0;
      for (int k = 0; k < REF_WPS; k++) bank.wp[k] = '0;
      for (int i = 0; i < REF_LEAVES; i++) bank.leaf[i] = '0;
    endfunction

    function bit irq();
      return |(status & irq_enable);
    endfunction

    // REGISTER ACCESS
    // Returns the error flag. In snoop mode a write is applied only when the device took it.
    // A window access takes effect in the cycle its unit answers, one cycle before PREADY. A
    // caller that sees it only at PREADY sets seen_late, and the access is then made as of the
    // cycle before: the copy of the registers in use is taken again, and cycle stamps count
    // from that cycle.
    function bit access(bit write, int unsigned addr, bit [31:0] wdata, bit [3:0] strb,
                        output bit [31:0] rdata, input bit device_err = 0, input bit seen_late = 0);
      bit err;
      err = 0;
      rdata = '0;
      access_lag = (seen_late && addr >= 32'h1000) ? 1 : 0;
      if (snoop && device_err) return 1;
      if (write && strb != 4'hF) return 1;
      if (addr[1:0] != 2'b00) return 1;
      if (addr < 32'h1000) err = access_file(write, addr, wdata, rdata);
      else if (addr < 32'h2000) begin
        err = access_calib(write, addr, wdata, rdata);
        if (write && !err && access_lag > 0) latch_registers();
      end
      else if (addr < A_PU_EDGE) err = access_counters(write, addr, rdata);
      else if (addr < A_PU_END) begin
        err = access_pileup(write, addr, wdata, rdata);
        if (write && !err && access_lag > 0) latch_registers();
      end
      else if (addr >= 32'h4000 && addr < 32'h8000) err = access_model(write, addr, wdata, rdata);
      else if (addr >= 32'hA000 && addr < 32'hC000) err = access_model(write, addr, wdata, rdata);
      else if (addr >= 32'h8000 && mon != null) err = mon.access(write, addr, wdata, rdata);
      else err = 1;
      return err;
    endfunction

    function bit access_file(bit write, int unsigned addr, bit [31:0] wdata, output bit [31:0] rdata);
      rdata = '0;
      case (addr)
        A_ID: begin
          if (write) return 1;
          rdata = ID_VALUE;
        end
        A_VERSION: begin
          if (write) return 1;
          rdata = VERSION_VALUE;
        end
        A_LATENCY: begin
          if (write) return 1;
          rdata = {16'h0, 8'(anchor()), 8'(REF_L)};
        end
        A_ORBIT_LEN: begin
          if (write) begin
            if (!snoop && wdata[11:0] == 0) return 1;
            orbit_len_reg = int'(wdata[11:0]);
          end
          rdata = 32'(orbit_len_reg);
        end
        A_ALIGN_DEPTH: begin
          if (write) begin
            if (!snoop && wdata[3:0] > 8) return 1;
            align_reg = int'(wdata[3:0]);
          end
          rdata = 32'(align_reg);
        end
        A_TIMING_STATUS: begin
          if (write) return 1;
          rdata = {4'h0, 12'(orbit_len_in_force), 8'h0, 4'(align_in_force), 2'b0, armed, running};
        end
        A_CROSSING: begin
          if (write) return 1;
          rdata = {12'h0, 4'(phase), 4'h0, 12'(crossing)};
        end
        A_ORBIT_COUNT: begin
          if (write) return 1;
          rdata = 32'(orbit_count);
        end
        A_LANE_MASK0: begin
          if (write) lane_mask[31:0] = wdata;
          rdata = lane_mask[31:0];
        end
        A_LANE_MASK1: begin
          if (write) lane_mask[47:32] = wdata[15:0];
          rdata = {16'h0, lane_mask[47:32]};
        end
        A_LANE_LOCK0, A_LANE_LOCK1: begin
          bit [47:0] value;
          if (write) return 1;
          for (int l = 0; l < REF_LANES; l++) value[l] = lock_view(l, cycle);
          rdata = (addr == A_LANE_LOCK0) ? value[31:0] : {16'h0, value[47:32]};
        end
        A_SKEW_ERR0, A_SKEW_ERR1: begin
          bit [47:0] value;
          if (write) return 1;
          for (int l = 0; l < REF_LANES; l++) value[l] = lanes[l].skew_err;
          rdata = (addr == A_SKEW_ERR0) ? value[31:0] : {16'h0, value[47:32]};
        end
        A_SEED_THR: begin
          if (write) begin
            regs.seed_thr = wdata[11:0];
            regs_written = 1;
          end
          rdata = {20'h0, regs.seed_thr};
        end
        A_NOISE_THR: begin
          if (write) begin
            regs.noise_thr = wdata[11:0];
            regs_written = 1;
          end
          rdata = {20'h0, regs.noise_thr};
        end
        A_HT_THR: begin
          if (write) begin
            regs.ht_thr = wdata[11:0];
            regs_written = 1;
          end
          rdata = {20'h0, regs.ht_thr};
        end
        A_WP_SEL: begin
          if (write) begin
            regs.wp_sel = wdata[1:0];
            regs_written = 1;
          end
          rdata = {30'h0, regs.wp_sel};
        end
        A_STATUS: begin
          if (write) status &= ~wdata[STATUS_BITS-1:0];
          rdata = 32'(status);
        end
        A_IRQ_ENABLE: begin
          if (write) irq_enable = wdata[STATUS_BITS-1:0];
          rdata = 32'(irq_enable);
        end
        A_TAG_ERR_COUNT: begin
          if (write) return 1;
          rdata = 32'(tag_err_count);
        end
        A_MISPLACED: begin
          if (write) return 1;
          rdata = 32'(misplaced_count);
        end
        A_WP_MASK1: begin
          if (write) begin
            regs.wp_mask1 = wdata[3:0];
            regs_written = 1;
          end
          rdata = {28'h0, regs.wp_mask1};
        end
        A_OBJ_SPLIT: begin
          if (write) begin
            if (!snoop && wdata[3:0] > 4'(REF_OBJECTS)) return 1;
            regs.split = wdata[3:0];
            regs_written = 1;
          end
          rdata = {28'h0, regs.split};
        end
        A_JET_SEED_THR: begin
          if (write) begin
            if (!snoop && wdata[11:0] == 0) return 1;
            regs.jet_seed_thr = wdata[11:0];
            regs_written = 1;
          end
          rdata = {20'h0, regs.jet_seed_thr};
        end
        A_JET_PU_EN: begin
          if (write) begin
            regs.jet_pu_en = wdata[0];
            regs_written = 1;
          end
          rdata = {31'h0, regs.jet_pu_en};
        end
        A_JET_HT_THR: begin
          if (write) begin
            regs.jet_ht_thr = wdata[15:0];
            regs_written = 1;
          end
          rdata = {16'h0, regs.jet_ht_thr};
        end
        A_PU_TOWER_THR: begin
          if (write) begin
            if (!snoop && wdata[9:0] == 0) return 1;
            regs.pu_tower_thr = wdata[9:0];
            regs_written = 1;
          end
          rdata = {22'h0, regs.pu_tower_thr};
        end
        A_PU_RING_MASK: begin
          if (write) begin
            regs.pu_ring_mask = wdata[23:0];
            regs_written = 1;
          end
          rdata = {8'h0, regs.pu_ring_mask};
        end
        A_COUNTER_CLEAR: begin
          if (write) begin
            if (wdata[0]) begin
              for (int l = 0; l < REF_LANES; l++)
                for (int c = 0; c < 5; c++) class_count[l][c] = 0;
            end
            if (wdata[1]) begin
              tag_err_count = 0;
              misplaced_count = 0;
            end
            if (wdata[2]) begin
              for (int k = 0; k < 8; k++) begin
                rate_live[k] = 0;
                rate_count[k] = 0;
              end
            end
          end
        end
        default: begin
          if (addr >= A_LANE_SKEW0 && addr < A_LANE_SKEW0 + 24) begin
            int w;
            if (write) return 1;
            w = int'(addr - A_LANE_SKEW0) / 4;
            // An unlock, a mask or a flush leaves the skew alone, so unlocked lanes read it too
            for (int i = 0; i < 8; i++) rdata[4*i+:4] = 4'(lanes[8*w+i].skew);
          end else if (addr >= A_RATE_COUNT0 && addr < A_RATE_COUNT0 + 32) begin
            if (write) return 1;
            rdata = 32'(rate_count[(addr - A_RATE_COUNT0) / 4]);
          end else begin
            return 1;
          end
        end
      endcase
      return 0;
    endfunction

    // CALIBRATION WINDOW
    // Crossings take the written value through regs like every datapath register. The table
    // that reads return changes only when the holding register applies its entry.
    function bit access_calib(bit write, int unsigned addr, bit [31:0] wdata, output bit [31:0] rdata);
      int index;
      bit bin_edge;
      rdata = '0;
      if (!calib_decode(addr, bin_edge, index)) return 1;
      if (!write) begin
        rdata = calib_read(bin_edge, index, cycle - access_lag + 1);
        return 0;
      end
      if (bin_edge) regs.bin_edge[index] = wdata[9:0];
      else regs.factor[index / 16][index % 16] = wdata[11:0];
      regs_written = 1;
      hold_write(calib_hold, bin_edge, index, bin_edge ? {2'b0, wdata[9:0]} : wdata[11:0]);
      return 0;
    endfunction

    function bit calib_decode(int unsigned addr, output bit bin_edge, output int index);
      bin_edge = addr >= A_BIN_EDGE;
      if (bin_edge) begin
        index = int'(addr - A_BIN_EDGE) / 4;
        return index < 15;
      end
      index = int'(addr - A_CALIB_FACTOR) / 4;
      return index < REF_ETA * 16;
    endfunction

    function bit [11:0] table_value(bit bin_edge, int index);
      return calib_hold.table_value(bin_edge, index);
    endfunction

    // A read completing in cycle t returns the table as it stood in cycle t-2
    function bit [31:0] calib_read(bit bin_edge, int index, longint t);
      return 32'(calib_hold.read(bin_edge, index, t));
    endfunction

    // A window write goes to the holding entry as of the cycle it took effect in
    function void hold_write(mzg_ref_hold window, bit kind, int index, bit [11:0] value);
      window.hold(kind, index, value, cycle - access_lag, cycle, running, p0_time, flush_time, align_in_force);
    endfunction

    function bit calib_holding();
      return calib_hold.full();
    endfunction

    function int calib_applies();
      return calib_hold.applies;
    endfunction

    function int calib_overruns();
      return calib_hold.overruns;
    endfunction

    function int calib_first_marker();
      return calib_hold.first_marker;
    endfunction

    // PILEUP WINDOW
    // Edges and offsets follow the calibration window: crossings take a write through regs at
    // once, and reads see the applied values, which change only when the holding register
    // applies its entry. The entry waits for the end of T(C)+R+1, the cycle crossing C selects
    // its bin and offsets in.
    function bit access_pileup(bit write, int unsigned addr, bit [31:0] wdata, output bit [31:0] rdata);
      int index;
      bit is_edge;
      bit last;
      rdata = '0;
      if (!pileup_decode(addr, is_edge, index, last)) return 1;
      if (!write) begin
        rdata = pileup_read(is_edge, index, last, cycle - access_lag + 1);
        return 0;
      end
      if (last) return 1;
      if (is_edge) regs.pu_edge[index] = wdata[9:0];
      else regs.pu_offset[index / REF_PU_BINS][index % REF_PU_BINS] = wdata[7:0];
      regs_written = 1;
      hold_write(pu_hold, is_edge, index, is_edge ? {2'b0, wdata[9:0]} : {4'b0, wdata[7:0]});
      return 0;
    endfunction

    // Window word 0 to 6 an is_edge, 8 PU_LAST, 0x100 + 8r + b an offset
    function bit pileup_decode(int unsigned addr, output bit is_edge, output int index, output bit last);
      int word;
      word = int'(addr - A_PU_EDGE) / 4;
      is_edge = word < REF_PU_EDGES;
      last = addr == A_PU_LAST;
      index = is_edge ? word : word - int'(A_PU_OFFSET - A_PU_EDGE) / 4;
      if (is_edge || last) return 1;
      return addr >= A_PU_OFFSET && index < REF_ETA * REF_PU_BINS;
    endfunction

    // A read completing in cycle t returns the values as they stood in cycle t-2
    function bit [31:0] pileup_read(bit is_edge, int index, bit last, longint t);
      if (last) return pu_last_at(t - 2);
      return 32'(pu_hold.read(is_edge, index, t));
    endfunction

    // PU_LAST as the register holds it in cycle t
    function bit [31:0] pu_last_at(longint t);
      for (int i = pu_binned.size() - 1; i >= 0; i--)
        if (pu_binned[i].held_from <= t) return pu_binned[i].last_word();
      return '0;
    endfunction

    // The stage that selects the bin of crossing C loads PU_LAST at the end of T(C)+R+1. The
    // model computes C at T(C), so the record waits in pu_binned until it is due, and a flush
    // before then removes it.
    function void pu_bin_crossing(mzg_ref_slot slot, mzg_ref_crossing x);
      mzg_ref_pu_binned record;
      record = new();
      record.abs_crossing = slot.abs_crossing;
      record.tag = slot.tag;
      record.count = x.pu_count;
      record.bin = x.pu_bin;
      record.held_from = cycle + REF_PU_SELECT + 1;
      pu_binned.push_back(record);
      pu_latest[slot.tag] = record;
      while (pu_binned.size() > 1 && pu_binned[1].held_from < cycle - 16) void'(pu_binned.pop_front());
    endfunction

    // Estimate and bin the model computed last for crossing tag, 0 when it computed none
    function bit pileup_of(int tag, output int count, output int bin);
      count = 0;
      bin = 0;
      if (!pu_latest.exists(tag)) return 0;
      count = pu_latest[tag].count;
      bin = pu_latest[tag].bin;
      return 1;
    endfunction

    function bit pu_holding_full();
      return pu_hold.full();
    endfunction

    function int pu_applies();
      return pu_hold.applies;
    endfunction

    function int pu_overruns();
      return pu_hold.overruns;
    endfunction

    function int pu_first_marker();
      return pu_hold.first_marker;
    endfunction

    function bit access_counters(bit write, int unsigned addr, output bit [31:0] rdata);
      int index;
      rdata = '0;
      if (write) return 1;
      index = int'(addr - A_LANE_ERR) / 4;
      if (index >= REF_LANES * 8 || index % 8 >= 5) return 1;
      rdata = 32'(class_count[index / 8][index % 8]);
      return 0;
    endfunction

    // Model window of both stores, and the shared swap and cancel register
    function bit access_model(bit write, int unsigned addr, bit [31:0] wdata, output bit [31:0] rdata);
      int           e;
      int unsigned  offset;
      int           index;
      mzg_ref_store store;
      rdata = '0;

      // bank words: ensemble 0 at 0x4000, ensemble 1 at 0xA000
      if ((addr >= A_MODEL_NODE && addr < A_MODEL_STATUS) || (addr >= A_MODEL1_NODE && addr < 32'hC000)) begin
        e = (addr >= A_MODEL1_NODE) ? 1 : 0;
        offset = addr - ((e == 0) ? A_MODEL_NODE : A_MODEL1_NODE);
        if (offset < 4 * REF_NODES) index = int'(offset / 4);
        else if (offset >= 32'hF80 && offset < 32'hF80 + 4 * REF_WPS) index = REF_NODES + int'((offset - 32'hF80) / 4);
        else if (offset >= 32'h1000 && offset < 32'h1000 + 4 * REF_LEAVES)
          index = REF_NODES + REF_WPS + int'((offset - 32'h1000) / 4);
        else return 1;
        return access_bank_word(e, index, write, wdata, rdata);
      end

      if (addr == A_MODEL_SWAP || addr == A_MODEL_CANCEL) begin
        bit [31:0] request;
        if (!write) return 0;
        request = wdata;
        if (addr == A_MODEL_CANCEL) request[31] = 1;
        return swap_request(request);
      end

      // scrub registers: ensemble 0 at 0x6020, ensemble 1 at 0x7020
      if ((addr & 32'hFFFF_EFF0) == A_MODEL_SCRUB) return access_scrub(write, addr, wdata, rdata);

      // store registers: ensemble 0 at 0x6000, ensemble 1 at 0x7000
      if (addr >= A_MODEL_STATUS && addr < A_MODEL_STATUS + 16) e = 0;
      else if (addr >= A_MODEL1_STATUS && addr < A_MODEL1_STATUS + 16) e = 1;
      else return 1;
      store = stores[e];
      case (addr & 32'hF)
        32'h0: begin
          if (write) return 1;
          rdata = store.status_word(cycle - access_lag);
        end
        32'h4: begin
          if (write) store.expected_crc = wdata;
          rdata = store.expected_crc;
        end
        32'h8: begin
          if (write) begin
            if (!snoop && (store.check_busy || store.pending_at(cycle - access_lag))) return 1;
            store.check_busy = 1;
            store.sealed = 0;
            store.check_pass = 0;
            store.check_fail = 0;
            store.check_done = cycle - access_lag + CHECK_CYCLES;
            // a snooping copy takes the seal from the device's status instead
            if (snoop) store.check_busy = 0;
          end
        end
        default: begin
          if (write) return 1;
          rdata = store.computed_crc;
        end
      endcase
      return 0;
    endfunction

    // Word index of the bank image (nodes, working points, leaves) in the shadow of store e
    function bit access_bank_word(int e, int index, bit write, bit [31:0] wdata, output bit [31:0] rdata);
      mzg_ref_bank shadow;
      bit [31:0]   value;
      shadow = stores[e].shadow(cycle - access_lag);
      if (write) begin
        if (!snoop && stores[e].shadow_locked(cycle - access_lag - 1)) return 1;
        value = shadow.word_value(index, wdata);
        if (index < REF_NODES) shadow.node[index] = value[20:0];
        else if (index < REF_NODES + REF_WPS) shadow.wp[index - REF_NODES] = value[17:0];
        else shadow.leaf[index - REF_NODES - REF_WPS] = value[11:0];
        stores[e].sealed = 0;
        stores[e].scrub_write((shadow == stores[e].banks[0]) ? 0 : 1, image_address(index), cycle - access_lag);
      end
      if (index < REF_NODES) rdata = 32'(shadow.node[index]);
      else if (index < REF_NODES + REF_WPS) rdata = 32'(shadow.wp[index - REF_NODES]);
      else rdata = 32'(shadow.leaf[index - REF_NODES - REF_WPS]);
      return 0;
    endfunction

    // SCRUB REGISTERS
    // A read samples its register one cycle before the store answers, the cycle before the
    // access is made here. Writes and injections land in the cycle the store answers. One
    // that lands in a cycle already stepped is applied at once, and one that lands in the
    // cycle not yet stepped waits for the end of its step.
    function bit access_scrub(bit write, int unsigned addr, bit [31:0] wdata, output bit [31:0] rdata);
      int                  e;
      int                  index;
      longint              sample;
      mzg_ref_scrub_action action;
      rdata = '0;
      e = (addr >= A_MODEL1_STATUS) ? 1 : 0;
      index = int'(addr[3:2]);
      sample = cycle - access_lag - 1;
      if (!write) begin
        if (index == 3) return 0;
        rdata = stores[e].scrub_register(index, sample);
        if (index == 2) stores[e].scrub_last_read(sample);
        return 0;
      end
      if (index == 2) return 1;
      if (index == 3 && inject_refused(wdata)) return !snoop;
      action = new();
      action.ensemble = e;
      action.addr = addr;
      action.data = wdata;
      action.at = cycle - access_lag;
      if (action.at < cycle) scrub_apply(action);
      else scrub_actions.push_back(action);
      return 0;
    endfunction

    // Scrub write or injection, after the step of the cycle it lands in
    function void scrub_apply(mzg_ref_scrub_action action);
      mzg_ref_store store;
      bit [31:0]    data;
      store = stores[action.ensemble];
      data = action.data;
      case (int'(action.addr[3:2]))
        0: store.scrub_enable_write(data[0], action.at);
        1: store.scrub_count_clear(action.at);
        default: begin
          if (data[31]) begin
            store.inject_state_copy(int'(data[10:0]), int'(data[25:24]));
          end else if (store.inject_word_copy(int'(data[11]), int'(data[10:0]), int'(data[20:16]), int'(data[25:24]))) begin
            voted_changes++;
            upset_rebank(action.ensemble, int'(data[11]), action.at + 1);
          end
        end
      endcase
    endfunction

    // A voted word of bank b of store e changed for the crossings entering from cycle t on.
    // Those not yet in the engines are computed again. A crossing with seeds already in the
    // engines reads the word at stages the model does not keep, so it is counted as
    // unpredictable.
    function void upset_rebank(int e, int b, longint t);
      for (int i = 0; i < entering.size(); i++)
        if (entry_of(entering[i]) >= t && entering[i].detail.bank_index[e] == b)
          recompute(i, entering[i].detail.bank_index);
      foreach (in_engines[i]) begin
        longint entry;
        entry = entry_of(in_engines[i]);
        if (entry < t && entry + REF_DRAIN >= t && in_engines[i].detail.bank_index[e] == b &&
            in_engines[i].detail.candidates() > 0) begin
          unpredictable++;
          unpredictable_tags.push_back(in_engines[i].tag);
        end
      end
    endfunction

    // TRIPLICATION QUERIES
    // Voted pointer of store e in cycle t, {bank, word address}. Cycles up to SCRUB_HISTORY-1
    // back come from the history, later ones assume the enable held now. -1 further back.
    function int scrub_pointer_at(int e, longint t);
      mzg_ref_store store;
      longint       last;
      bit [11:0]    pointer;
      store = stores[e];
      last = store.registers_until;
      if (t <= last - SCRUB_HISTORY) return -1;
      if (t <= last) return int'(store.pointer_hist[store.slot(t)]);
      pointer = store.pointer_hist[store.slot(last)];
      if (!store.enable_hist[store.slot(last)]) return int'(pointer);
      return int'(scrub_pointer_of(int'((longint'(scrub_position(pointer)) + t - last) % SCRUB_PASS)));
    endfunction

    function bit scrub_enable_at(int e, longint t);
      mzg_ref_store store;
      store = stores[e];
      if (t > store.registers_until) t = store.registers_until;
      return store.enable_hist[store.slot(t)];
    endfunction

    // First cycle from cycle `from` on in which word addr of bank b is visited, with the enable
    // held now. -1 when the scrubber is stopped and no visit is on its way, or for an address
    // outside the image.
    function longint scrub_visit_at(int e, int b, int addr, longint from);
      mzg_ref_store store;
      longint       last;
      longint       visit;
      int           key;
      int           step_count;
      store = stores[e];
      last = store.registers_until;
      key = b * BANK_ADDRESSES + addr;
      if (image_index(addr) < 0) return -1;
      for (longint u = last; u < last + SCRUB_VISIT; u++)
        if (u >= from && store.select_hist[store.slot(u - SCRUB_VISIT)] == key) return u;
      if (!store.enable_hist[store.slot(last)]) return -1;
      step_count = (scrub_position(12'(key)) - scrub_position(store.pointer_hist[store.slot(last)]) + SCRUB_PASS) % SCRUB_PASS;
      visit = last + step_count + SCRUB_VISIT;
      while (visit < from) visit += SCRUB_PASS;
      return visit;
    endfunction

    // Register of store e held in cycle t (0 MODEL_SCRUB, 1 MODEL_SCRUB_COUNT, 2
    // MODEL_SCRUB_LAST), known up to SCRUB_HISTORY-1 cycles back and two cycles ahead, where
    // it assumes no clear. Returns 0 when t is out of that range.
    function bit scrub_register_at(int e, int index, longint t, output bit [31:0] value);
      mzg_ref_store store;
      longint       last;
      store = stores[e];
      last = store.registers_until;
      value = '0;
      if (t <= last - SCRUB_HISTORY || t > last + SCRUB_RECORD) return 0;
      if (index == 0) begin
        value = {4'h0, 12'(scrub_pointer_at(e, t)), 15'h0, scrub_enable_at(e, t)};
        return 1;
      end
      value = store.scrub_register(index, (t < last) ? t : last);
      for (longint u = last; u < t; u++) begin
        int events;
        events = store.event_count(u - SCRUB_RECORD);
        if (index == 1) begin
          value = (value + 32'(events) > 32'hFFFF) ? 32'hFFFF : value + 32'(events);
        end else if (events > 0) begin
          int  from;
          bit  more;
          from = store.slot(u - SCRUB_RECORD);
          more = value[LAST_SEEN] || events == 2;
          value[18:0] = '0;
          if (store.word_event[from] >= 0) value[18:0] = {store.word_copies[from], 4'h0, 12'(store.word_event[from])};
          else value[18:0] = {store.state_copies[from], 3'h0, 1'b1, 1'b0, 11'(store.state_event[from])};
          value[LAST_SEEN] = 1;
          if (more) value[LAST_MORE] = 1;
        end
      end
      return 1;
    endfunction

    // What a read of a scrub register completing in cycle t returns
    function bit [31:0] scrub_read_value(int e, int index, longint t);
      bit [31:0] value;
      if (index == 3) return '0;
      void'(scrub_register_at(e, index, t - 2, value));
      return value;
    endfunction

    // A MODEL_SCRUB_LAST read of store e completing in cycle t clears bits 31:30 where it sampled
    function void scrub_last_read(int e, longint t);
      stores[e].scrub_last_read(t - 2);
    endfunction

    // Correction events of store e in cycle t, counted at the end of t+2
    function int scrub_events_at(int e, longint t);
      return stores[e].event_count(t);
    endfunction

    function bit [95:0] scrub_copies(int e, int b, int addr);
      return stores[e].copies_of(b, addr);
    endfunction

    function bit [31:0] voted_word(int e, int b, int addr);
      return stores[e].voted_word(b, addr);
    endfunction

    // Candidates of both ensembles enter the engines together. Crossing N's are there from
    // its entry cycle to the end of the drain that follows it.
    function bit seeded_in_engines(longint t0, longint t1);
      foreach (in_engines[i]) begin
        longint entry;
        entry = entry_of(in_engines[i]);
        if (in_engines[i].detail.candidates() > 0 && entry <= t1 && entry + REF_DRAIN >= t0) return 1;
      end
      return 0;
    endfunction

    // Last cycle up to which every crossing that can be in the engines is known
    function longint engines_known_until();
      return cycle + REF_ENTRY - 1;
    endfunction

    // First cycle from `from` on that begins `length` cycles with no seeded candidate in the
    // engines, within the known cycles, or -1
    function longint engines_quiet_from(longint from, int length);
      for (longint u = from; u + length - 1 <= engines_known_until(); u++)
        if (!seeded_in_engines(u, u + length - 1)) return u;
      return -1;
    endfunction

    // Swap or cancel of the named stores, all of them or none. The request is accepted in the
    // cycle before it takes effect, so a cancel is refused by a store that fires in that cycle
    // and stops one that fires in the cycle it takes effect.
    function bit swap_request(bit [31:0] request);
      bit [1:0] named;
      bit       refuse;
      longint   effect;
      named = request[17:16];
      if (named == 2'b00) named = 2'b01;
      effect = cycle - access_lag;
      refuse = 0;
      for (int e = 0; e < REF_ENSEMBLES; e++) begin
        if (!named[e]) continue;
        if (request[31]) refuse |= !stores[e].pending_at(effect);
        else refuse |= !stores[e].sealed || stores[e].swap_pending;
      end
      if (!request[31] && int'(request[11:0]) >= orbit_len_in_force) refuse = 1;
      if (!snoop && refuse) return 1;
      for (int e = 0; e < REF_ENSEMBLES; e++) begin
        if (!named[e]) continue;
        if (request[31]) begin
          // a swap the block fired already is past a cancel the device took anyway
          if (!stores[e].fired_by(effect)) begin
            stores[e].swap_pending = 0;
            stores[e].fire_at = -1;
          end
        end else begin
          stores[e].swap_pending = 1;
          stores[e].swap_target = int'(request[11:0]);
          stores[e].swap_accepted = effect;
          stores[e].fire_at = -1;
        end
      end
      rebank_in_flight(named);
      return 0;
    endfunction
  endclass

endpackage
