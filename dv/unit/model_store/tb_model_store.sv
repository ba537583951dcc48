// Self-checking bench for the model store's triplicated banks, scrubber and swap guard.
module tb_model_store;
  import mzg_pkg::*;

  localparam mzg_cfg_t CFG = MZG_CFG_DEFAULT;
  localparam int NUM_BANKS = 2;
  localparam int NUM_COPIES = 3;
  localparam int NUM_TREES = CFG.num_trees;
  localparam int TREE_NODES = (1 << CFG.tree_depth) - 1;
  localparam int NUM_NODES = num_nodes(CFG);
  localparam int NUM_LEAVES = num_leaves(CFG);
  localparam int LEAF_W = CFG.leaf_w;
  localparam int DRAIN = drain_cycles(CFG);
  localparam int ORBIT = 16;
  localparam int WATCHDOG_CYCLES = 600000;
  localparam int RANDOM_OPERATIONS = 12000;
  localparam int BUS_TIMEOUT = 64;
  localparam int CHECK_TIMEOUT = 2200;
  localparam int CHECK_CYCLES = 2026;

  // Window word addresses
  localparam int WP_BASE = 'h3E0;
  localparam int LEAF_BASE = 'h400;
  localparam int BANK_WORDS = 2048;
  localparam int IMAGE_WORDS = NUM_NODES + NUM_WP + NUM_LEAVES;
  localparam int PASS_WORDS = NUM_BANKS * IMAGE_WORDS;
  localparam int REG_STATUS = 'h800;
  localparam int REG_EXPECTED = 'h801;
  localparam int REG_CHECK = 'h802;
  localparam int REG_COMPUTED = 'h803;
  localparam int REG_SCRUB = 'h808;
  localparam int REG_COUNT = 'h809;
  localparam int REG_LAST = 'h80A;
  localparam int REG_INJECT = 'h80B;

  // MODEL_STATUS fields
  localparam int STATUS_ACTIVE = 0;
  localparam int STATUS_VALID = 1;
  localparam int STATUS_SEALED = 2;
  localparam int STATUS_BUSY = 3;
  localparam int STATUS_PASSED = 4;
  localparam int STATUS_FAILED = 5;
  localparam int STATUS_PENDING = 6;
  localparam int STATUS_LOCKED = 7;

  // Triplicated state, one vector a copy, items in state-code order
  localparam int STATE_W = 29;
  localparam int ST_ACTIVE = 0;
  localparam int ST_VALID = 1;
  localparam int ST_SEALED = 2;
  localparam int ST_PENDING = 3;
  localparam int ST_TARGET = 4;
  localparam int ST_ENABLE = 16;
  localparam int ST_POINTER = 17;
  localparam int NUM_STATE_CODES = 7;
  localparam int POINTER_W = 12;

  // MODEL_SCRUB_LAST and MODEL_INJECT fields
  localparam int LAST_STATE = 12;
  localparam int LAST_COPIES = 16;
  localparam int LAST_SEEN = 30;
  localparam int LAST_MORE = 31;
  localparam int INJECT_BIT = 16;
  localparam int INJECT_COPY = 24;
  localparam int INJECT_STATE = 31;

  // DUT
  logic                                                          clk;
  logic                                                          rst_n;
  mzg_timing_t                                                   timing;
  mzg_rbus_req_t                                                 bus_req;
  mzg_rbus_rsp_t                                                 bus_rsp;
  logic                                                          xing_enter;
  logic          [    TAG_W-1:0]                                 xing_tag;
  logic                                                          swap_arm;
  logic                                                          swap_cancel;
  logic          [    TAG_W-1:0]                                 swap_target;
  logic                                                          swap_ready;
  logic                                                          cancel_ready;
  logic          [    TAG_W-1:0]                                 pending_target;
  logic                                                          bank_sel;
  logic                                                          bank_valid;
  logic          [NUM_BANKS-1:0][ NUM_NODES-1:0][FEAT_IDX_W-1:0] node_feature;
  logic          [NUM_BANKS-1:0][ NUM_NODES-1:0][  THRESH_W-1:0] node_threshold;
  logic          [NUM_BANKS-1:0][NUM_LEAVES-1:0][    LEAF_W-1:0] leaf;
  logic          [NUM_BANKS-1:0][    NUM_WP-1:0][   SCORE_W-1:0] wp;
  logic          [NUM_BANKS-1:0][ NUM_TREES-1:0]                 tree_class;
  logic          [NUM_BANKS-1:0][    NUM_WP-1:0]                 wp_select;
  logic                                                          check_fail;
  logic                                                          swap_fired;
  logic                                                          scrub_event;

  mzg_model_store #(
      .CFG(CFG)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .timing_i        (timing),
      .rbus_req_i      (bus_req),
      .rbus_rsp_o      (bus_rsp),
      .xing_enter_i    (xing_enter),
      .xing_tag_i      (xing_tag),
      .swap_arm_i      (swap_arm),
      .swap_cancel_i   (swap_cancel),
      .swap_target_i   (swap_target),
      .swap_ready_o    (swap_ready),
      .cancel_ready_o  (cancel_ready),
      .pending_target_o(pending_target),
      .bank_sel_o      (bank_sel),
      .bank_valid_o    (bank_valid),
      .node_feature_o  (node_feature),
      .node_threshold_o(node_threshold),
      .leaf_o          (leaf),
      .wp_o            (wp),
      .tree_class_o    (tree_class),
      .wp_select_o     (wp_select),
      .check_fail_o    (check_fail),
      .swap_fired_o    (swap_fired),
      .scrub_event_o   (scrub_event)
  );

  // CLOCK AND CYCLE COUNT
  int cycle;
  int random_operations;  // +RANDOM_OPS=N for a longer run by hand

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES + 10 * random_operations) begin
      $fatal(1, "watchdog: %0d cycles without finishing", cycle);
    end
  end

  // RESULTS
  int passed;
  int failed;
  int cycle_checks;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // The bench's own model keeps going after a failure, and a broken model stops the run
  task automatic model_fault(input string what);
    $fatal(1, "bench model fault at cycle %0d: %s", cycle, what);
  endtask

  // IMAGE WORDS
  function automatic bit is_image(int a);
    return (a < WP_BASE + NUM_WP) || (a >= LEAF_BASE && a < BANK_WORDS);
  endfunction

  function automatic bit is_root(int a);
    return a < NUM_NODES && a % TREE_NODES == 0;
  endfunction

  // Highest bit a word holds
  function automatic int top_bit(int a);
    if (a < NUM_NODES) return is_root(a) ? 20 : 19;
    if (a < LEAF_BASE) return 17;
    return LEAF_W - 1;
  endfunction

  function automatic logic [31:0] held_mask(int a);
    if (!is_image(a)) return '0;
    return 32'((64'd1 << (top_bit(a) + 1)) - 1);
  endfunction

  function automatic int image_addr(int i);
    if (i < NUM_NODES) return i;
    if (i < NUM_NODES + NUM_WP) return WP_BASE + i - NUM_NODES;
    return LEAF_BASE + i - NUM_NODES - NUM_WP;
  endfunction

  function automatic int image_index(int a);
    if (a < NUM_NODES) return a;
    if (a < LEAF_BASE) return NUM_NODES + a - WP_BASE;
    return NUM_NODES + NUM_WP + a - LEAF_BASE;
  endfunction

  // Pointer as bank and word, and its place in a pass
  function automatic int pass_index(logic [POINTER_W-1:0] pointer);
    return int'(pointer[11]) * IMAGE_WORDS + image_index(int'(pointer[10:0]));
  endfunction

  function automatic logic [POINTER_W-1:0] next_pointer(logic [POINTER_W-1:0] pointer);
    int a;
    a = int'(pointer[10:0]);
    if (a == BANK_WORDS - 1) return {~pointer[11], 11'd0};
    if (a >= WP_BASE + NUM_WP - 1 && a < LEAF_BASE) return {pointer[11], 11'(LEAF_BASE)};
    return {pointer[11], 11'(a + 1)};
  endfunction

  // State items by code
  function automatic int item_lsb(int code);
    case (code)
      0: return ST_ACTIVE;
      1: return ST_VALID;
      2: return ST_SEALED;
      3: return ST_PENDING;
      4: return ST_TARGET;
      5: return ST_ENABLE;
      default: return ST_POINTER;
    endcase
  endfunction

  function automatic int item_width(int code);
    return (code == 4 || code == 6) ? TAG_W : 1;
  endfunction

  function automatic logic [STATE_W-1:0] item_mask(int code);
    return STATE_W'(((64'd1 << item_width(code)) - 1) << item_lsb(code));
  endfunction

  function automatic logic [31:0] majority(logic [31:0] a, logic [31:0] b, logic [31:0] c);
    return (a & b) | (a & c) | (b & c);
  endfunction

  // zlib CRC-32 of a bank image, a byte at a time, bytes of a word low first
  logic [31:0] crc_table[256];

  function automatic logic [31:0] crc_table_entry(int index);
    logic [31:0] crc;
    crc = 32'(index);
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return crc;
  endfunction

  // REFERENCE STORE
  // img and ref_state are the single-copy store. copy_img and copy_state hold the three copies
  // of every bit, from which the events are found. The vote of the copies equals the
  // single-copy store except after the directed two-copy upset, which moves the single copy to
  // the vote on purpose.
  logic [31:0] img[NUM_BANKS][BANK_WORDS];
  logic [31:0] copy_img[NUM_COPIES][NUM_BANKS][BANK_WORDS];
  logic [STATE_W-1:0] ref_state;
  logic [STATE_W-1:0] copy_state[NUM_COPIES];
  int drain;
  bit checking;
  int check_start;
  int check_end;
  logic [31:0] check_crc;
  logic [31:0] expected_crc;
  logic [31:0] computed_crc;
  bit last_passed;
  bit last_failed;
  logic [15:0] scrub_count;
  logic [31:0] scrub_last;
  bit allow_double;
  bit double_set[int];  // words whose vote two upsets moved, by bank * BANK_WORDS + word
  int last_arm_cycle;
  int last_cancel_cycle;
  int last_state_inject_cycle;

  // Expected voted outputs, kept word by word
  logic [NUM_BANKS-1:0][ NUM_NODES-1:0][FEAT_IDX_W-1:0] exp_feature;
  logic [NUM_BANKS-1:0][ NUM_NODES-1:0][  THRESH_W-1:0] exp_threshold;
  logic [NUM_BANKS-1:0][NUM_LEAVES-1:0][    LEAF_W-1:0] exp_leaf;
  logic [NUM_BANKS-1:0][    NUM_WP-1:0][   SCORE_W-1:0] exp_wp;
  logic [NUM_BANKS-1:0][ NUM_TREES-1:0]                 exp_class;
  logic [NUM_BANKS-1:0][    NUM_WP-1:0]                 exp_select;

  function automatic void set_word(int b, int a, logic [31:0] value);
    img[b][a] = value;
    if (a < NUM_NODES) begin
      exp_threshold[b][a] = value[15:0];
      exp_feature[b][a] = value[19:16];
      if (is_root(a)) exp_class[b][a/TREE_NODES] = value[20];
    end else if (a < LEAF_BASE) begin
      exp_wp[b][a-WP_BASE] = value[16:0];
      exp_select[b][a-WP_BASE] = value[17];
    end else begin
      exp_leaf[b][a-LEAF_BASE] = value[11:0];
    end
  endfunction

  function automatic logic [31:0] crc_of_bank(int b);
    logic [31:0] crc;
    logic [31:0] word;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < IMAGE_WORDS; i++) begin
      word = img[b][image_addr(i)];
      for (int byte_index = 0; byte_index < 4; byte_index++) begin
        crc = crc_table[8'(crc ^ (word >> (8 * byte_index)))] ^ (crc >> 8);
      end
    end
    return ~crc;
  endfunction

  // Event pipeline: the events of cycle t count at the end of t+2 and show on scrub_event_o in t+3
  typedef struct packed {
    logic        word;
    logic        state;
    logic        bank;
    logic [10:0] addr;
    logic [2:0]  word_copies;
    logic [2:0]  code;
    logic [2:0]  state_copies;
  } event_t;

  typedef struct packed {
    logic                 valid;
    logic [POINTER_W-1:0] pointer;
  } visit_t;

  event_t event_d1;
  event_t event_d2;
  event_t event_d3;
  visit_t visit_d1;
  visit_t visit_d2;
  bit fired_d1;
  int events_total;

  function automatic void model_reset();
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int a = 0; a < BANK_WORDS; a++) begin
        if (is_image(a)) set_word(b, a, '0);
        else img[b][a] = '0;
        for (int c = 0; c < NUM_COPIES; c++) copy_img[c][b][a] = '0;
      end
    end
    ref_state = '0;
    ref_state[ST_ENABLE] = 1'b1;
    for (int c = 0; c < NUM_COPIES; c++) copy_state[c] = ref_state;
    drain = 0;
    checking = 1'b0;
    check_end = -100;
    expected_crc = '0;
    computed_crc = '0;
    last_passed = 1'b0;
    last_failed = 1'b0;
    scrub_count = '0;
    scrub_last = '0;
    event_d1 = '0;
    event_d2 = '0;
    event_d3 = '0;
    visit_d1 = '0;
    visit_d2 = '0;
    fired_d1 = 1'b0;
    double_set.delete();
    last_arm_cycle = -100;
    last_cancel_cycle = -100;
    last_state_inject_cycle = -100;
  endfunction

  // Voted state of the current cycle
  function automatic bit active_bank();
    return ref_state[ST_ACTIVE];
  endfunction

  function automatic bit pending();
    return ref_state[ST_PENDING];
  endfunction

  function automatic bit sealed();
    return ref_state[ST_SEALED];
  endfunction

  function automatic bit locked();
    return checking || pending() || drain != 0;
  endfunction

  function automatic logic [POINTER_W-1:0] pointer_now();
    return ref_state[ST_POINTER+:POINTER_W];
  endfunction

  function automatic bit enable_now();
    return ref_state[ST_ENABLE];
  endfunction

  function automatic logic [TAG_W-1:0] target_now();
    return ref_state[ST_TARGET+:TAG_W];
  endfunction

  // Cycle in which a word is next visited, seen from the current cycle with the scrubber on
  function automatic int visit_cycle(int b, int a);
    int distance;
    distance = (b * IMAGE_WORDS + image_index(a) - pass_index(pointer_now()) + PASS_WORDS) %
        PASS_WORDS;
    return cycle + distance + 2;
  endfunction

  // Injection fields and their refusal
  function automatic bit inject_refused(logic [31:0] value);
    int code;
    int bit_index;
    bit_index = int'(value[INJECT_BIT+:5]);
    if (value[INJECT_COPY+:2] == 2'd3) return 1'b1;
    if (value[INJECT_STATE]) begin
      code = int'(value[10:0]);
      return code >= NUM_STATE_CODES || bit_index >= item_width(code);
    end
    return !is_image(int'(value[10:0])) || bit_index > top_bit(int'(value[10:0]));
  endfunction

  function automatic logic [31:0] inject_word_value(int b, int a, int bit_index, int c);
    return 32'(a) | (32'(b) << 11) | (32'(bit_index) << INJECT_BIT) | (32'(c) << INJECT_COPY);
  endfunction

  function automatic logic [31:0] inject_state_value(int code, int bit_index, int c);
    return 32'(code) | (32'(bit_index) << INJECT_BIT) | (32'(c) << INJECT_COPY) |
        (32'd1 << INJECT_STATE);
  endfunction

  // COVER FLAGS
  // Set by the model for the cycle they describe and sampled by the cover statements
  logic cov_inject_threshold;
  logic cov_inject_feature;
  logic cov_inject_class;
  logic cov_inject_wp_value;
  logic cov_inject_wp_select;
  logic cov_inject_leaf;
  logic [NUM_BANKS-1:0] cov_inject_bank;
  logic [NUM_COPIES-1:0] cov_inject_copy;
  logic [NUM_STATE_CODES-1:0] cov_state_event_code;
  logic [NUM_COPIES-1:0] cov_state_event_copy;
  logic cov_word_event;
  logic cov_word_two_copies;
  logic cov_shared_cycle;
  logic cov_count_clear_event;
  logic cov_count_saturated;
  logic cov_last_read_record;
  logic cov_last_read_flags;
  logic cov_last_more;
  logic cov_write_on_visit;
  logic cov_inject_on_visit_clean;
  logic cov_inject_on_visit_differ;
  logic cov_scrub_off;
  logic cov_scrub_on_again;
  logic cov_double_kept;
  logic cov_guard_unsealed;
  logic cov_guard_pending;
  logic cov_refused_copy;
  logic cov_refused_gap;
  logic cov_refused_node_bit;
  logic cov_refused_root_bit;
  logic cov_refused_wp_bit;
  logic cov_refused_leaf_bit;
  logic cov_refused_state_code;
  logic cov_refused_state_bit;
  logic cov_reset_mid_pass;
  logic cov_access_after_reset;
  logic cov_scrub_read;
  logic cov_inject_sealed;
  logic cov_inject_checking;
  logic cov_inject_pending;
  logic cov_inject_drain;
  logic cov_state_inject_fire;
  logic cov_state_inject_arm;
  logic cov_state_inject_cancel;
  logic cov_swap_fired;
  logic cov_cancel;
  logic cov_check_pass;
  logic cov_check_fail;

  task automatic clear_cover_flags();
    cov_inject_threshold = 1'b0;
    cov_inject_feature = 1'b0;
    cov_inject_class = 1'b0;
    cov_inject_wp_value = 1'b0;
    cov_inject_wp_select = 1'b0;
    cov_inject_leaf = 1'b0;
    cov_inject_bank = '0;
    cov_inject_copy = '0;
    cov_state_event_code = '0;
    cov_state_event_copy = '0;
    cov_word_event = 1'b0;
    cov_word_two_copies = 1'b0;
    cov_shared_cycle = 1'b0;
    cov_count_clear_event = 1'b0;
    cov_count_saturated = 1'b0;
    cov_last_read_record = 1'b0;
    cov_last_read_flags = 1'b0;
    cov_last_more = 1'b0;
    cov_write_on_visit = 1'b0;
    cov_inject_on_visit_clean = 1'b0;
    cov_inject_on_visit_differ = 1'b0;
    cov_scrub_on_again = 1'b0;
    cov_double_kept = 1'b0;
    cov_guard_unsealed = 1'b0;
    cov_guard_pending = 1'b0;
    cov_refused_copy = 1'b0;
    cov_refused_gap = 1'b0;
    cov_refused_node_bit = 1'b0;
    cov_refused_root_bit = 1'b0;
    cov_refused_wp_bit = 1'b0;
    cov_refused_leaf_bit = 1'b0;
    cov_refused_state_code = 1'b0;
    cov_refused_state_bit = 1'b0;
    cov_reset_mid_pass = 1'b0;
    cov_access_after_reset = 1'b0;
    cov_scrub_read = 1'b0;
    cov_inject_sealed = 1'b0;
    cov_inject_checking = 1'b0;
    cov_inject_pending = 1'b0;
    cov_inject_drain = 1'b0;
    cov_state_inject_fire = 1'b0;
    cov_state_inject_arm = 1'b0;
    cov_state_inject_cancel = 1'b0;
    cov_swap_fired = 1'b0;
    cov_cancel = 1'b0;
    cov_check_pass = 1'b0;
    cov_check_fail = 1'b0;
  endtask

  // BUS ACCESS IN THE MODEL
  // The accept cycle is the one before the answer. A read returns its register as it stood in
  // the accept cycle, and a write acts in the answer cycle.
  bit access_open;
  int access_start;
  bit access_write;
  int access_addr;
  logic [31:0] access_wdata;
  bit expect_err;
  logic [31:0] expect_rdata;
  logic [31:0] compare_mask;
  bit bank_read;
  bit fire_in_access;
  int longest_bank_answer;
  int check_stalls;
  int most_check_stalls;
  int reads_in_check;
  int checks_passed;
  int checks_failed;
  int first_cycle_after_reset;
  int trace_from;
  int trace_to;
  int reset_count;

  // Host side of the answer, taken by the driver in the next cycle
  bit rsp_seen;
  logic [31:0] rsp_rdata;
  bit rsp_err;

  // Expected answer of a request from the state of its accept cycle
  task automatic accept_access();
    int a;
    a = access_addr;
    expect_err = 1'b0;
    expect_rdata = '0;
    compare_mask = '1;
    bank_read = 1'b0;
    if (a < BANK_WORDS) begin
      if (!is_image(a)) begin
        expect_err = 1'b1;
      end else if (access_write) begin
        expect_err = locked();
      end else begin
        expect_rdata = img[!active_bank()][a];
        bank_read = 1'b1;
      end
    end else begin
      case (a)
        REG_STATUS: begin
          if (access_write) begin
            expect_err = 1'b1;
          end else begin
            expect_rdata[STATUS_ACTIVE] = active_bank();
            expect_rdata[STATUS_VALID] = ref_state[ST_VALID];
            expect_rdata[STATUS_SEALED] = sealed();
            expect_rdata[STATUS_BUSY] = checking;
            expect_rdata[STATUS_PASSED] = last_passed;
            expect_rdata[STATUS_FAILED] = last_failed;
            expect_rdata[STATUS_PENDING] = pending();
            expect_rdata[STATUS_LOCKED] = locked();
            expect_rdata[27:16] = target_now();
            // The pending target is compared while a swap is pending. The check status bits
            // are left out for a few cycles at either end of a check, whose end the bench takes
            // from the store's outputs, and the passed and failed bits during a check.
            if (!pending()) compare_mask[27:16] = '0;
            if (checking) begin
              compare_mask[STATUS_PASSED] = 1'b0;
              compare_mask[STATUS_FAILED] = 1'b0;
              if (cycle < check_start + 2 || cycle > check_start + 2000) begin
                compare_mask[STATUS_BUSY] = 1'b0;
                compare_mask[STATUS_SEALED] = 1'b0;
                compare_mask[STATUS_LOCKED] = 1'b0;
              end
            end else if (cycle <= check_end + 3) begin
              compare_mask[STATUS_BUSY] = 1'b0;
              compare_mask[STATUS_PASSED] = 1'b0;
              compare_mask[STATUS_FAILED] = 1'b0;
              compare_mask[STATUS_SEALED] = 1'b0;
              compare_mask[STATUS_LOCKED] = 1'b0;
            end
          end
        end
        REG_EXPECTED: expect_rdata = access_write ? '0 : expected_crc;
        REG_CHECK: expect_err = access_write && (checking || pending());
        REG_COMPUTED: begin
          if (access_write) expect_err = 1'b1;
          expect_rdata = computed_crc;
          if (checking || cycle <= check_end + 3) compare_mask = '0;
        end
        REG_SCRUB: begin
          if (!access_write) begin
            expect_rdata = {4'b0, pointer_now(), 15'b0, enable_now()};
            cov_scrub_read = enable_now();
          end
        end
        REG_COUNT: expect_rdata = access_write ? '0 : 32'(scrub_count);
        REG_LAST: begin
          if (access_write) expect_err = 1'b1;
          else expect_rdata = scrub_last;
        end
        REG_INJECT: begin
          if (access_write) begin
            expect_err = inject_refused(access_wdata);
            cover_refusal(access_wdata);
          end
        end
        default: expect_err = 1'b1;
      endcase
    end
    if (expect_err) expect_rdata = '0;
  endtask

  task automatic cover_refusal(logic [31:0] value);
    int a;
    int bit_index;
    a = int'(value[10:0]);
    bit_index = int'(value[INJECT_BIT+:5]);
    if (value[INJECT_COPY+:2] == 2'd3) begin
      cov_refused_copy = 1'b1;
    end else if (value[INJECT_STATE]) begin
      if (a >= NUM_STATE_CODES) cov_refused_state_code = 1'b1;
      else if (bit_index >= item_width(a)) cov_refused_state_bit = 1'b1;
    end else if (!is_image(a)) begin
      cov_refused_gap = 1'b1;
    end else if (bit_index > top_bit(a)) begin
      if (a < NUM_NODES && is_root(a)) cov_refused_root_bit = 1'b1;
      else if (a < NUM_NODES) cov_refused_node_bit = 1'b1;
      else if (a < LEAF_BASE) cov_refused_wp_bit = 1'b1;
      else cov_refused_leaf_bit = 1'b1;
    end
  endtask

  // OUTPUT COMPARE
  task automatic compare_outputs();
    bit ok;
    string what;
    ok = 1'b1;
    what = "";
    if (bank_sel !== active_bank()) begin
      ok = 1'b0;
      what = {what, $sformatf(" bank_sel_o %b, model %b;", bank_sel, active_bank())};
    end
    if (bank_valid !== ref_state[ST_VALID]) begin
      ok = 1'b0;
      what = {what, $sformatf(" bank_valid_o %b, model %b;", bank_valid, ref_state[ST_VALID])};
    end
    if (swap_ready !== (sealed() && !pending())) begin
      ok = 1'b0;
      what = {what, $sformatf(" swap_ready_o %b, model sealed %b pending %b;", swap_ready,
                              sealed(), pending())};
    end
    if (cancel_ready !== pending()) begin
      ok = 1'b0;
      what = {what, $sformatf(" cancel_ready_o %b, model %b;", cancel_ready, pending())};
    end
    if (pending() && pending_target !== target_now()) begin
      ok = 1'b0;
      what = {what, $sformatf(" pending_target_o %0d, model %0d;", pending_target, target_now())};
    end
    if (scrub_event !== (event_d3.word || event_d3.state)) begin
      ok = 1'b0;
      what = {what, $sformatf(" scrub_event_o %b, model %b;", scrub_event,
                              event_d3.word || event_d3.state)};
    end
    if (swap_fired !== fired_d1) begin
      ok = 1'b0;
      what = {what, $sformatf(" swap_fired_o %b, model %b;", swap_fired, fired_d1)};
    end
    if (node_feature !== exp_feature || node_threshold !== exp_threshold || leaf !== exp_leaf ||
        wp !== exp_wp || tree_class !== exp_class || wp_select !== exp_select) begin
      ok = 1'b0;
      what = {what, " bank outputs differ:"};
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int a = 0; a < BANK_WORDS; a++) begin
          if (is_image(a) && word_out(b, a) !== img[b][a]) begin
            what = {what, $sformatf(" bank %0d word 0x%03h 0x%08h, model 0x%08h;", b, a,
                                    word_out(b, a), img[b][a])};
          end
        end
      end
    end
    cycle_checks++;
    check(ok, {"voted outputs:", what});
  endtask

  // A word as the output ports show it
  function automatic logic [31:0] word_out(int b, int a);
    logic [31:0] value;
    value = '0;
    if (a < NUM_NODES) begin
      value[15:0] = node_threshold[b][a];
      value[19:16] = node_feature[b][a];
      if (is_root(a)) value[20] = tree_class[b][a/TREE_NODES];
    end else if (a < LEAF_BASE) begin
      value[16:0] = wp[b][a-WP_BASE];
      value[17] = wp_select[b][a-WP_BASE];
    end else begin
      value[11:0] = leaf[b][a-LEAF_BASE];
    end
    return value;
  endfunction

  // ONE MODEL CYCLE
  // Runs at the falling edge, when the inputs of the cycle are driven and the outputs settled:
  // compares the outputs with the state of the cycle, then works out the state of the next.
  task automatic model_cycle();
    bit land_word;
    bit land_scrub;
    bit land_count_clear;
    bit land_check;
    bit land_inject;
    bit last_read_clear;
    bit accept_unseal;
    int land_bank;
    int land_addr;
    logic [31:0] land_value;
    event_t now_event;
    logic [31:0] vote;
    logic [2:0] copies;
    logic [STATE_W-1:0] state_vote;
    logic [STATE_W-1:0] next_state;
    bit arm_taken;
    bit fire;
    int inject_copy;
    int inject_bit;
    int events;
    int vb;
    int va;
    bit was_seen;
    bit was_more;

    clear_cover_flags();
    land_word = 1'b0;
    land_scrub = 1'b0;
    land_count_clear = 1'b0;
    land_check = 1'b0;
    land_inject = 1'b0;
    last_read_clear = 1'b0;
    accept_unseal = 1'b0;
    land_bank = 0;
    land_addr = 0;
    land_value = '0;

    // End of a check, seen at the store's outputs
    if (check_fail && !checking) check(1'b0, "check_fail_o with no check running");
    if (checking && (swap_ready || check_fail)) begin
      // The check runs 2,026 cycles from the answer of its write, the last of which shows the
      // result. The store pauses the scan for each host read of a bank word, as release 1.3
      // did, which the specification does not state, so each read may add a cycle.
      check_stalls = cycle - check_start - (CHECK_CYCLES - 1);
      if (check_stalls > most_check_stalls) most_check_stalls = check_stalls;
      check(check_stalls >= 0 && check_stalls <= reads_in_check, $sformatf(
            "check answered in cycle %0d showed its result in cycle %0d, %0d bank reads in it",
            check_start, cycle, reads_in_check));
      check(swap_ready == (check_crc == expected_crc) && check_fail == !swap_ready, $sformatf(
            "check of CRC 0x%08h against 0x%08h: seal %b fail %b", check_crc, expected_crc,
            swap_ready, check_fail));
      if (check_crc == expected_crc) begin
        ref_state[ST_SEALED] = 1'b1;
        for (int c = 0; c < NUM_COPIES; c++) copy_state[c][ST_SEALED] = 1'b1;
        cov_check_pass = 1'b1;
        checks_passed++;
      end else begin
        cov_check_fail = 1'b1;
        checks_failed++;
      end
      last_passed = check_crc == expected_crc;
      last_failed = !last_passed;
      computed_crc = check_crc;
      checking = 1'b0;
      check_end = cycle;
    end else if (checking && cycle > check_start + CHECK_TIMEOUT) begin
      check(1'b0, "check never ended");
      checking = 1'b0;
      check_end = cycle;
    end

    compare_outputs();
    if (cycle >= trace_from && cycle <= trace_to) begin
      $write("trace %0d: req v%b w%b a%03h d%08h rsp r%b e%b d%08h", cycle, bus_req.valid,
             bus_req.write, bus_req.addr, bus_req.wdata, bus_rsp.ready, bus_rsp.err,
             bus_rsp.rdata);
      $write(" arm %b cancel %b enter %b tag %0d", swap_arm, swap_cancel, xing_enter, xing_tag);
      $write(" | model act %b val %b seal %b pend %b tgt %0d en %b ptr %03h chk %b drain %0d",
             active_bank(), ref_state[ST_VALID], sealed(), pending(), target_now(), enable_now(),
             pointer_now(), checking, drain);
      $display(" | dut ready %b cancel_ready %b sel %b", swap_ready, cancel_ready, bank_sel);
    end

    // Answer of the open request
    if (bus_rsp.ready) begin
      if (!access_open || (access_addr >= BANK_WORDS && cycle != access_start + 1)) begin
        check(1'b0, $sformatf("ready in cycle %0d for a request first seen in cycle %0d", cycle,
                              access_open ? access_start : -1));
      end else begin
        if (cycle - access_start > longest_bank_answer) longest_bank_answer = cycle - access_start;
        if (bank_read && fire_in_access) begin
          // A swap fired while the read was open: either bank's word is taken
          expect_rdata = (bus_rsp.rdata == img[!active_bank()][access_addr]) ?
              bus_rsp.rdata : expect_rdata;
        end
        check(bus_rsp.err == expect_err && (bus_rsp.rdata & compare_mask) ==
              (expect_rdata & compare_mask), $sformatf(
              "%s 0x%03h data 0x%08h: err %b rdata 0x%08h, expected err %b rdata 0x%08h mask %08h",
              access_write ? "write" : "read", access_addr, access_wdata, bus_rsp.err,
              bus_rsp.rdata, expect_err, expect_rdata, compare_mask));
        if (access_write && !expect_err) begin
          if (access_addr < BANK_WORDS) begin
            land_word = 1'b1;
            land_bank = !active_bank();
            land_addr = access_addr;
            land_value = access_wdata & held_mask(access_addr);
          end
          land_scrub = access_addr == REG_SCRUB;
          land_count_clear = access_addr == REG_COUNT;
          land_check = access_addr == REG_CHECK;
          land_inject = access_addr == REG_INJECT;
          if (access_addr == REG_EXPECTED) expected_crc = access_wdata;
        end
      end
      access_open = 1'b0;
      rsp_seen = 1'b1;
      rsp_rdata = bus_rsp.rdata;
      rsp_err = bus_rsp.err;
    end

    // New request. A register access is taken at once and answered in the next cycle. The
    // specification gives no answer time for a bank word, so its answer is expected from the
    // state of the cycle before it comes.
    if (access_open && access_addr < BANK_WORDS) begin
      accept_access();
    end else if (bus_req.valid && !access_open && !rsp_seen) begin
      fire_in_access = 1'b0;
      if (checking && !bus_req.write && bus_req.addr < BANK_WORDS) reads_in_check++;
      access_open = 1'b1;
      access_start = cycle;
      access_write = bus_req.write;
      access_addr = int'(bus_req.addr);
      access_wdata = bus_req.wdata;
      accept_access();
      last_read_clear = !access_write && access_addr == REG_LAST;
      // An accepted shadow write or check clears the seal at the end of its accept cycle, so
      // swap_ready_o is low in the answer cycle, as in release 1.3
      accept_unseal = access_write && !expect_err &&
          (access_addr < BANK_WORDS || access_addr == REG_CHECK);
      if (cycle == first_cycle_after_reset) cov_access_after_reset = 1'b1;
    end

    // EVENTS OF THIS CYCLE
    now_event = '0;
    if (visit_d2.valid) begin
      vb = int'(visit_d2.pointer[11]);
      va = int'(visit_d2.pointer[10:0]);
      vote = majority(copy_img[0][vb][va], copy_img[1][vb][va], copy_img[2][vb][va]);
      for (int c = 0; c < NUM_COPIES; c++) copies[c] = copy_img[c][vb][va] != vote;
      if (copies != '0 && !(land_word && land_bank == vb && land_addr == va)) begin
        now_event.word = 1'b1;
        now_event.bank = visit_d2.pointer[11];
        now_event.addr = visit_d2.pointer[10:0];
        now_event.word_copies = copies;
        cov_word_event = 1'b1;
        cov_word_two_copies = $countones(copies) >= 2;
        if (vote != img[vb][va]) model_fault("visited word's vote differs from the single copy");
        if (double_set.exists(vb * BANK_WORDS + va)) cov_double_kept = 1'b1;
      end
      if (copies != '0 && land_word && land_bank == vb && land_addr == va) begin
        cov_write_on_visit = 1'b1;
      end
    end
    state_vote = STATE_W'(majority(32'(copy_state[0]), 32'(copy_state[1]), 32'(copy_state[2])));
    if (state_vote != ref_state) model_fault("state vote differs from the single copy");
    for (int code = NUM_STATE_CODES - 1; code >= 0; code--) begin
      for (int c = 0; c < NUM_COPIES; c++) begin
        copies[c] = ((copy_state[c] ^ state_vote) & item_mask(code)) != '0;
      end
      if (copies != '0) begin
        now_event.state = 1'b1;
        now_event.code = 3'(code);
        now_event.state_copies = copies;
      end
    end
    if (now_event.state) begin
      cov_state_event_code[now_event.code] = 1'b1;
      cov_state_event_copy = now_event.state_copies;
    end
    cov_shared_cycle = now_event.word && now_event.state;
    if (cycle >= trace_from && cycle <= trace_to && (now_event.word || now_event.state)) begin
      $display("trace %0d: event word %b bank %0d word %03h copies %b state %b code %0d copies %b",
               cycle, now_event.word, now_event.bank, now_event.addr, now_event.word_copies,
               now_event.state, now_event.code, now_event.state_copies);
    end

    // NEXT IMAGE
    if (land_word) begin
      set_word(land_bank, land_addr, land_value);
      if (double_set.exists(land_bank * BANK_WORDS + land_addr)) begin
        double_set.delete(land_bank * BANK_WORDS + land_addr);
      end
      for (int c = 0; c < NUM_COPIES; c++) copy_img[c][land_bank][land_addr] = land_value;
    end
    if (visit_d2.valid && !(land_word && land_bank == vb && land_addr == va)) begin
      for (int c = 0; c < NUM_COPIES; c++) copy_img[c][vb][va] = vote;
    end

    // Injection on top of the cycle's next value
    inject_copy = int'(access_wdata[INJECT_COPY+:2]);
    inject_bit = int'(access_wdata[INJECT_BIT+:5]);
    if (land_inject && !access_wdata[INJECT_STATE]) begin
      vb = int'(access_wdata[11]);
      va = int'(access_wdata[10:0]);
      if (visit_d2.valid && visit_d2.pointer == access_wdata[11:0]) begin
        if (now_event.word) cov_inject_on_visit_differ = 1'b1;
        else cov_inject_on_visit_clean = 1'b1;
      end
      copy_img[inject_copy][vb][va][inject_bit] ^= 1'b1;
      vote = majority(copy_img[0][vb][va], copy_img[1][vb][va], copy_img[2][vb][va]);
      if (vote != img[vb][va]) begin
        if (!allow_double) model_fault("a random injection made two copies differ");
        set_word(vb, va, vote);
        double_set[vb*BANK_WORDS+va] = 1'b1;
      end
      cov_inject_bank[vb] = 1'b1;
      cov_inject_copy[inject_copy] = 1'b1;
      if (va < NUM_NODES) begin
        if (inject_bit < THRESH_W) cov_inject_threshold = 1'b1;
        else if (inject_bit < THRESH_W + FEAT_IDX_W) cov_inject_feature = 1'b1;
        else cov_inject_class = 1'b1;
      end else if (va < LEAF_BASE) begin
        if (inject_bit < SCORE_W) cov_inject_wp_value = 1'b1;
        else cov_inject_wp_select = 1'b1;
      end else begin
        cov_inject_leaf = 1'b1;
      end
    end
    if (land_inject) begin
      cov_inject_sealed = sealed() && !pending();
      cov_inject_checking = checking;
      cov_inject_pending = pending();
      cov_inject_drain = drain != 0;
    end

    // NEXT STATE
    arm_taken = swap_arm && sealed() && !pending();
    cov_guard_unsealed = swap_arm && !sealed();
    cov_guard_pending = swap_arm && pending();
    fire = xing_enter && ((pending() && !swap_cancel && xing_tag == target_now()) ||
                          (arm_taken && xing_tag == swap_target));
    cov_swap_fired = fire;
    cov_cancel = swap_cancel && pending() && !fire;
    next_state = ref_state;
    next_state[ST_PENDING] = ((pending() && !swap_cancel) || arm_taken) && !fire;
    if (arm_taken) next_state[ST_TARGET+:TAG_W] = swap_target;
    next_state[ST_ACTIVE] = active_bank() ^ fire;
    next_state[ST_VALID] = ref_state[ST_VALID] || fire;
    if (fire || accept_unseal) next_state[ST_SEALED] = 1'b0;
    if (land_scrub) next_state[ST_ENABLE] = access_wdata[0];
    if (enable_now()) next_state[ST_POINTER+:POINTER_W] = next_pointer(pointer_now());
    cov_scrub_off = !enable_now();
    cov_scrub_on_again = land_scrub && access_wdata[0] && !enable_now();
    for (int c = 0; c < NUM_COPIES; c++) copy_state[c] = next_state;
    if (land_inject && access_wdata[INJECT_STATE]) begin
      copy_state[inject_copy][item_lsb(int'(access_wdata[10:0]))+inject_bit] ^= 1'b1;
      cov_state_inject_fire = fire;
      cov_state_inject_arm = cycle - last_arm_cycle <= 3;
      cov_state_inject_cancel = cycle - last_cancel_cycle <= 3;
      last_state_inject_cycle = cycle;
    end
    if (arm_taken) begin
      if (cycle - last_state_inject_cycle <= 3) cov_state_inject_arm = 1'b1;
      last_arm_cycle = cycle;
    end
    if (cov_cancel) begin
      if (cycle - last_state_inject_cycle <= 3) cov_state_inject_cancel = 1'b1;
      last_cancel_cycle = cycle;
    end

    // Check, drain and swap pulse
    if (land_check) begin
      checking = 1'b1;
      check_start = cycle;
      reads_in_check = 0;
      check_crc = crc_of_bank(!active_bank());
    end
    drain = fire ? DRAIN : (drain > 0 ? drain - 1 : 0);
    if (fire && access_open) fire_in_access = 1'b1;

    // COUNT AND LAST RECORD
    // Clears of this cycle act first, then the events of two cycles ago
    if (land_count_clear) begin
      if (event_d2.word || event_d2.state) cov_count_clear_event = 1'b1;
      scrub_count = '0;
    end
    if (last_read_clear) begin
      if (scrub_last[LAST_SEEN]) cov_last_read_flags = 1'b1;
      if (event_d2.word || event_d2.state) cov_last_read_record = 1'b1;
      scrub_last[LAST_MORE] = 1'b0;
      scrub_last[LAST_SEEN] = 1'b0;
    end
    events = int'(event_d2.word) + int'(event_d2.state);
    if (events > 0) begin
      if (scrub_count == 16'hFFFF) cov_count_saturated = 1'b1;
      scrub_count = (32'(scrub_count) + events > 32'hFFFF) ? 16'hFFFF : scrub_count + 16'(events);
      was_seen = scrub_last[LAST_SEEN];
      was_more = scrub_last[LAST_MORE];
      scrub_last = '0;
      if (event_d2.word) begin
        scrub_last[10:0] = event_d2.addr;
        scrub_last[11] = event_d2.bank;
        scrub_last[LAST_COPIES+:3] = event_d2.word_copies;
      end else begin
        scrub_last[10:0] = 11'(event_d2.code);
        scrub_last[LAST_STATE] = 1'b1;
        scrub_last[LAST_COPIES+:3] = event_d2.state_copies;
      end
      scrub_last[LAST_SEEN] = 1'b1;
      scrub_last[LAST_MORE] = was_seen || was_more || events == 2;
      cov_last_more = was_seen;
      events_total += events;
    end

    // PIPELINES
    event_d3 = event_d2;
    event_d2 = event_d1;
    event_d1 = now_event;
    visit_d2 = visit_d1;
    visit_d1.valid = enable_now();
    visit_d1.pointer = pointer_now();
    fired_d1 = fire;
    ref_state = next_state;
    tally_covers();
  endtask

  bit mid_pass;

  always @(negedge clk) begin
    if (!rst_n) begin
      mid_pass = pass_index(pointer_now()) != 0;
      model_reset();
      clear_cover_flags();
      cov_reset_mid_pass = mid_pass;
      tally_covers();
      access_open = 1'b0;
      rsp_seen = 1'b0;
    end else begin
      model_cycle();
    end
  end

  // STIMULUS DRIVER
  // Drives every input one time unit after the rising edge. The crossings enter at phase 0 of
  // a short orbit, and the host takes one operation at a time from the test: a window access,
  // or an arm or cancel decided from the store's readiness in the cycle before its pulse, as the
  // swap unit does. Between two operations the window stays idle for at least one cycle.
  typedef enum int {
    OP_READ,
    OP_WRITE,
    OP_ARM,
    OP_CANCEL
  } op_kind_e;

  typedef enum int {
    HOST_IDLE,
    HOST_BUS,
    HOST_PULSE
  } host_state_e;

  bit op_request;
  bit op_done;
  op_kind_e op_kind;
  int op_addr;
  logic [31:0] op_wdata;
  int op_at;
  bit op_force;
  logic [TAG_W-1:0] op_target;
  logic [31:0] op_rdata;
  bit op_err;
  bit op_taken;
  int op_cycle;  // accept cycle of an access, pulse cycle of an arm or cancel
  host_state_e host_state;
  int host_free_at;
  bit pulse_allowed;

  bit xing_on;
  int phase;
  int crossing;
  int reset_at;
  int release_at;

  task automatic drive_cycle();
    swap_arm = 1'b0;
    swap_cancel = 1'b0;
    if (cycle == reset_at) rst_n = 1'b0;
    if (cycle == release_at) begin
      rst_n = 1'b1;
      first_cycle_after_reset = cycle;
      host_free_at = cycle;
    end

    // Crossings
    xing_enter = 1'b0;
    if (xing_on) begin
      phase = (phase + 1) % FRAME_WORDS;
      if (phase == 0) crossing = (crossing + 1) % ORBIT;
      xing_enter = phase == 0;
    end
    xing_tag = TAG_W'(crossing);
    timing.phase = PHASE_W'(phase);
    timing.crossing = TAG_W'(crossing);
    timing.crossing_start = phase == 0;

    if (!rst_n) begin
      bus_req.valid = 1'b0;
      return;
    end

    // Host
    case (host_state)
      HOST_BUS: begin
        if (rsp_seen) begin
          rsp_seen = 1'b0;
          bus_req.valid = 1'b0;
          op_rdata = rsp_rdata;
          op_err = rsp_err;
          host_free_at = cycle + 1;
          host_state = HOST_IDLE;
          op_done = 1'b1;
        end else if (cycle > op_cycle + BUS_TIMEOUT) begin
          $fatal(1, "no answer to the request taken in cycle %0d", op_cycle);
        end
      end
      HOST_PULSE: begin
        if (pulse_allowed) begin
          swap_arm = op_kind == OP_ARM;
          swap_cancel = op_kind == OP_CANCEL;
        end
        op_taken = pulse_allowed;
        host_free_at = cycle + 2;
        host_state = HOST_IDLE;
        op_done = 1'b1;
      end
      default: ;
    endcase
    if (host_state == HOST_IDLE && op_request) begin
      int start;
      start = (op_kind == OP_ARM || op_kind == OP_CANCEL) ? op_at - 1 : op_at;
      if (op_at >= 0 && cycle > start) begin
        $fatal(1, "operation planned for cycle %0d missed", op_at);
      end
      if ((op_at < 0 || cycle == start) && cycle >= host_free_at) begin
        op_request = 1'b0;
        if (op_kind == OP_READ || op_kind == OP_WRITE) begin
          bus_req.valid = 1'b1;
          bus_req.write = op_kind == OP_WRITE;
          bus_req.addr = 14'(op_addr);
          bus_req.wdata = op_wdata;
          op_cycle = cycle;
          host_state = HOST_BUS;
        end else begin
          // Decision cycle: the swap unit's rule, from the model's state of this cycle
          swap_target = op_target;
          if (op_kind == OP_ARM) begin
            pulse_allowed = op_force || (sealed() && !pending() && op_target < ORBIT);
          end else begin
            pulse_allowed = op_force || (pending() &&
                                         !(xing_enter && xing_tag == target_now()));
          end
          op_cycle = cycle + 1;
          host_state = HOST_PULSE;
        end
      end else if (op_at >= 0 && cycle == start) begin
        $fatal(1, "operation planned for cycle %0d finds the host busy", op_at);
      end
    end
    // Idle request fields carry noise
    if (!bus_req.valid) begin
      bus_req.write = 1'($urandom);
      bus_req.addr = 14'($urandom);
      bus_req.wdata = $urandom;
    end
  endtask

  always @(posedge clk) begin
    #1;
    drive_cycle();
  end

  // TEST-SIDE OPERATIONS
  // The test acts two time units after the rising edge, when the model holds the state of the
  // current cycle.
  task automatic sync();
    @(posedge clk);
    #2;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) sync();
  endtask

  task automatic wait_until(int target_cycle);
    while (cycle < target_cycle) sync();
  endtask

  task automatic run_op(input op_kind_e kind, input int addr, input logic [31:0] wdata,
                        input int at, input bit force_pulse, output logic [31:0] rdata,
                        output bit err);
    op_kind = kind;
    op_addr = addr;
    op_wdata = wdata;
    op_at = at;
    op_force = force_pulse;
    op_target = TAG_W'(wdata);
    op_done = 1'b0;
    op_request = 1'b1;
    wait (op_done);
    #1;
    rdata = op_rdata;
    err = op_err;
  endtask

  task automatic bus_read(input int addr, output logic [31:0] rdata, input int at = -1);
    bit err;
    run_op(OP_READ, addr, '0, at, 1'b0, rdata, err);
  endtask

  task automatic bus_write(input int addr, input logic [31:0] wdata, input int at = -1);
    logic [31:0] rdata;
    bit err;
    run_op(OP_WRITE, addr, wdata, at, 1'b0, rdata, err);
  endtask

  task automatic bus_write_err(input int addr, input logic [31:0] wdata, output bit err,
                               input int at = -1);
    logic [31:0] rdata;
    run_op(OP_WRITE, addr, wdata, at, 1'b0, rdata, err);
  endtask

  task automatic inject_word(input int b, input int a, input int bit_index, input int c,
                             input int at = -1);
    bus_write(REG_INJECT, inject_word_value(b, a, bit_index, c), at);
  endtask

  task automatic inject_state(input int code, input int bit_index, input int c,
                              input int at = -1);
    bus_write(REG_INJECT, inject_state_value(code, bit_index, c), at);
  endtask

  // Arm or cancel pulse in cycle at (the next possible one when at is -1). Both return in the
  // cycle after the pulse, when the model shows its effect.
  task automatic arm(input int target, input bit force_pulse, output bit taken, input int at = -1);
    logic [31:0] rdata;
    bit err;
    run_op(OP_ARM, 0, 32'(target), at, force_pulse, rdata, err);
    taken = op_taken;
    sync();
  endtask

  task automatic cancel(output bit taken, input int at = -1);
    logic [31:0] rdata;
    bit err;
    run_op(OP_CANCEL, 0, '0, at, 1'b0, rdata, err);
    taken = op_taken;
    sync();
  endtask

  task automatic read_status(output logic [31:0] status);
    bus_read(REG_STATUS, status);
  endtask

  task automatic read_count(output int count);
    logic [31:0] rdata;
    bus_read(REG_COUNT, rdata);
    count = int'(rdata);
  endtask

  // Waits until no event is in flight, so that reads see every event counted
  task automatic settle();
    wait_cycles(4);
  endtask

  // A random word and bit of a field kind: 0 threshold, 1 feature, 2 class, 3 working point,
  // 4 score select, 5 leaf
  task automatic random_field(input int kind, output int a, output int bit_index);
    case (kind)
      0: begin
        a = $urandom % NUM_NODES;
        bit_index = $urandom % THRESH_W;
      end
      1: begin
        a = $urandom % NUM_NODES;
        bit_index = THRESH_W + $urandom % FEAT_IDX_W;
      end
      2: begin
        a = ($urandom % NUM_TREES) * TREE_NODES;
        bit_index = THRESH_W + FEAT_IDX_W;
      end
      3: begin
        a = WP_BASE + $urandom % NUM_WP;
        bit_index = $urandom % SCORE_W;
      end
      4: begin
        a = WP_BASE + $urandom % NUM_WP;
        bit_index = SCORE_W;
      end
      default: begin
        a = LEAF_BASE + $urandom % NUM_LEAVES;
        bit_index = $urandom % LEAF_W;
      end
    endcase
  endtask

  // An injection that leaves at most one copy of every bit different from the others
  function automatic bit injection_safe(int b, int a, int bit_index, int c);
    for (int other = 0; other < NUM_COPIES; other++) begin
      if (other != c && copy_img[other][b][a][bit_index] != img[b][a][bit_index]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic random_word_injection(input int at = -1);
    int kind;
    int b;
    int a;
    int bit_index;
    int c;
    do begin
      kind = $urandom % 6;
      b = $urandom % NUM_BANKS;
      c = $urandom % NUM_COPIES;
      random_field(kind, a, bit_index);
    end while (!injection_safe(b, a, bit_index, c));
    inject_word(b, a, bit_index, c, at);
  endtask

  task automatic random_state_injection();
    int code;
    // The bench learns the end of a check from the store, so the sealed bit is left alone
    // while a check runs
    do code = $urandom % NUM_STATE_CODES; while (code == 2 && checking);
    inject_state(code, $urandom % item_width(code), $urandom % NUM_COPIES);
  endtask

  // Shadow write of a random value, accepted or refused as the model decides
  task automatic random_shadow_write();
    int a;
    do a = $urandom % BANK_WORDS; while (!is_image(a));
    bus_write(a, $urandom);
  endtask

  // Expected CRC and check, then the end of the check
  task automatic run_check(input bit good, input bit wait_end = 1'b1);
    logic [31:0] crc;
    crc = crc_of_bank(!active_bank());
    bus_write(REG_EXPECTED, good ? crc : crc ^ 32'h0000_0400);
    bus_write(REG_CHECK, '0);
    if (wait_end) begin
      while (checking) sync();
      wait_cycles(4);
    end
  endtask

  // Cycle in which a crossing with tag x next enters, counted from the given cycle
  function automatic int next_entry(int x, int from);
    int c;
    int p;
    int k;
    c = crossing;
    p = phase;
    for (int t = cycle; t <= from + FRAME_WORDS * ORBIT; t++) begin
      if (t > cycle) begin
        p = (p + 1) % FRAME_WORDS;
        if (p == 0) c = (c + 1) % ORBIT;
      end
      if (t >= from && p == 0 && c == x) return t;
    end
    k = -1;
    return k;
  endfunction

  // A word visited between near and far cycles from now, in the given bank (any when -1). It
  // waits while that bank's words are all further away.
  task automatic pick_word(input int bank, input int near, input int far, output int b,
                           output int a);
    int place;
    for (;;) begin
      for (int tries = 0; tries < 64; tries++) begin
        place = (pass_index(pointer_now()) + near - 2 + $urandom % (far - near)) % PASS_WORDS;
        b = place / IMAGE_WORDS;
        a = image_addr(place % IMAGE_WORDS);
        if (bank < 0 || b == bank) return;
      end
      wait_cycles(16);
    end
  endtask

  // Waits until the copies of every word agree
  function automatic bit copies_clean();
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int a = 0; a < BANK_WORDS; a++) begin
        if (copy_img[0][b][a] != copy_img[1][b][a] || copy_img[0][b][a] != copy_img[2][b][a])
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic wait_clean();
    while (!copies_clean()) wait_cycles(64);
    settle();
  endtask

  // A random MODEL_INJECT value, kept to the bench's rule of one differing copy a bit
  task automatic random_inject_value();
    logic [31:0] value;
    int a;
    do begin
      value = $urandom;
      a = int'(value[10:0]);
    end while (!inject_refused(value) && (value[INJECT_STATE] ? (a == 2 && checking) :
                                          !injection_safe(int'(value[11]), a,
                                                          int'(value[INJECT_BIT+:5]),
                                                          int'(value[INJECT_COPY+:2]))));
    bus_write(REG_INJECT, value);
  endtask

  // DIRECTED CASES

  // Reset values, read-only and write-only registers, gap words
  task automatic case_registers();
    logic [31:0] rdata;
    bus_read(REG_SCRUB, rdata);
    check(rdata[0] && rdata[31:28] == '0 && rdata[15:1] == '0, $sformatf(
          "MODEL_SCRUB after reset 0x%08h", rdata));
    bus_read(REG_STATUS, rdata);
    check(rdata == '0, $sformatf("MODEL_STATUS after reset 0x%08h", rdata));
    bus_read(REG_COUNT, rdata);
    bus_read(REG_LAST, rdata);
    bus_read(REG_CHECK, rdata);
    bus_read(REG_INJECT, rdata);
    bus_read(REG_EXPECTED, rdata);
    bus_read(REG_COMPUTED, rdata);
    bus_write(REG_STATUS, '1);
    bus_write(REG_COMPUTED, 32'h1);
    bus_write(REG_LAST, '1);
    bus_read(WP_BASE + NUM_WP, rdata);
    bus_write('h3FF, 32'h1);
    bus_read(LEAF_BASE - 1, rdata);
    for (int i = 0; i < 8; i++) begin
      bus_read(image_addr($urandom % IMAGE_WORDS), rdata);
    end
  endtask

  // Every refusal of MODEL_INJECT, then no event and no change
  task automatic case_refused_injections();
    int count_before;
    int count_after;
    bit err;
    logic [31:0] value[$];
    read_count(count_before);
    value.push_back(inject_word_value(0, 5, 0, 3));
    value.push_back(inject_state_value(2, 0, 3));
    value.push_back(inject_word_value(0, WP_BASE + NUM_WP, 0, 0));
    value.push_back(inject_word_value(1, 'h3F0, 3, 1));
    value.push_back(inject_word_value(1, LEAF_BASE - 1, 0, 2));
    value.push_back(inject_word_value(0, 1, 20, 0));
    value.push_back(inject_word_value(1, TREE_NODES + 7, 31, 1));
    value.push_back(inject_word_value(0, 0, 21, 2));
    value.push_back(inject_word_value(1, 5 * TREE_NODES, 25, 0));
    value.push_back(inject_word_value(0, WP_BASE, 18, 1));
    value.push_back(inject_word_value(1, WP_BASE + 3, 30, 2));
    value.push_back(inject_word_value(0, LEAF_BASE, 12, 0));
    value.push_back(inject_word_value(1, BANK_WORDS - 1, 19, 1));
    value.push_back(inject_state_value(7, 0, 0));
    value.push_back(inject_state_value('h7FF, 0, 1));
    for (int code = 0; code < NUM_STATE_CODES; code++) begin
      value.push_back(inject_state_value(code, item_width(code), code % NUM_COPIES));
    end
    value.push_back(inject_state_value(6, 31, 2));
    foreach (value[i]) begin
      bus_write_err(REG_INJECT, value[i], err);
      check(err, $sformatf("MODEL_INJECT 0x%08h refused", value[i]));
    end
    settle();
    read_count(count_after);
    check(count_after == count_before, $sformatf(
          "refused injections counted: %0d before, %0d after", count_before, count_after));
  endtask

  // Each state code, bit and copy, with the record of each
  task automatic case_state_copies();
    logic [31:0] rdata;
    logic [31:0] expected;
    int count_before;
    int count_after;
    int injections;
    injections = 0;
    bus_read(REG_LAST, rdata);
    read_count(count_before);
    for (int code = 0; code < NUM_STATE_CODES; code++) begin
      for (int bit_index = 0; bit_index < item_width(code); bit_index++) begin
        for (int c = 0; c < NUM_COPIES; c++) begin
          inject_state(code, bit_index, c);
          injections++;
          settle();
          bus_read(REG_LAST, rdata);
          expected = 32'(code) | (32'd1 << LAST_STATE) | (32'd1 << (LAST_COPIES + c)) |
              (32'd1 << LAST_SEEN);
          check(rdata == expected, $sformatf(
                "state code %0d bit %0d copy %0d: MODEL_SCRUB_LAST 0x%08h, expected 0x%08h", code,
                bit_index, c, rdata, expected));
        end
      end
    end
    read_count(count_after);
    check(count_after == count_before + injections, $sformatf(
          "%0d state injections counted %0d", injections, count_after - count_before));
  endtask

  // A word injection, with the count read just before and just after it counts
  task automatic case_visit_timing();
    int b;
    int a;
    int visit;
    int count;
    logic [31:0] rdata;
    for (int round = 0; round < 4; round++) begin
      pick_word(-1, 30, 400, b, a);
      inject_word(b, a, $urandom % (top_bit(a) + 1), round % NUM_COPIES);
      visit = visit_cycle(b, a);
      read_count(count);
      // Counted at the end of visit + 2, so a read taking its value in that cycle misses it
      if (round % 2 == 0) begin
        bus_read(REG_COUNT, rdata, visit + 2);
        bus_read(REG_COUNT, rdata, visit + 5);
        check(int'(rdata) == count + 1, "word event counted after its visit");
      end else begin
        bus_read(REG_LAST, rdata, visit + 3);
        check(rdata[10:0] == 11'(a) && rdata[11] == 1'(b) && !rdata[LAST_STATE] &&
                rdata[LAST_SEEN], $sformatf("word record 0x%08h of bank %0d word 0x%03h", rdata,
                                            b, a));
      end
    end
  endtask

  // MODEL_SCRUB reads: the word six ahead of the one a read returns is visited six cycles
  // after the read completes, so an injection into it landing before then counts in that cycle
  task automatic case_pointer_reads();
    logic [31:0] rdata;
    logic [POINTER_W-1:0] ahead;
    int read_cycle;
    int count;
    for (int round = 0; round < 6; round++) begin
      wait_cycles($urandom % 50);
      settle();
      read_count(count);
      bus_read(REG_SCRUB, rdata);
      read_cycle = op_cycle;
      ahead = rdata[27:16];
      for (int i = 0; i < 6; i++) ahead = next_pointer(ahead);
      if (!injection_safe(int'(ahead[11]), int'(ahead[10:0]), 0, round % NUM_COPIES)) continue;
      inject_word(int'(ahead[11]), int'(ahead[10:0]), 0, round % NUM_COPIES, read_cycle + 3);
      bus_read(REG_COUNT, rdata, read_cycle + 10);
      check(int'(rdata) == count, "event of the word ahead not yet counted");
      bus_read(REG_COUNT, rdata, read_cycle + 13);
      check(int'(rdata) == count + 1, "event of the word ahead counted after its visit");
    end
  endtask

  // A write and an injection landing on a word in its visit cycle
  task automatic case_visit_collisions();
    int a;
    int b;
    int visit;
    int count_before;
    int count_after;
    // Write on a word with a differing copy: the write wins and nothing counts
    for (int round = 0; round < 3; round++) begin
      while (locked()) sync();
      pick_word(!active_bank(), 40, 600, b, a);
      inject_word(b, a, 0, round);
      settle();
      read_count(count_before);
      visit = visit_cycle(b, a);
      bus_write(a, $urandom, visit - 1);
      wait_cycles(6);
      read_count(count_after);
      check(count_after == count_before, $sformatf(
            "write on its visited word: count %0d, before %0d", count_after, count_before));
    end
    // Injection landing in the visit cycle of a clean word and of a word with a differing copy
    for (int round = 0; round < 4; round++) begin
      pick_word(-1, 40, 600, b, a);
      if (round % 2 == 1) inject_word(b, a, 1, 0);
      visit = visit_cycle(b, a);
      inject_word(b, a, 2, 1 + round % 2, visit - 1);
      wait_cycles(6);
    end
    wait_clean();
  endtask

  // A word event and a state event in one cycle, a count clear and a record read meeting
  // events
  task automatic case_shared_cycles();
    int a;
    int b;
    int visit;
    int count;
    int event_cycle;
    logic [31:0] rdata;
    for (int round = 0; round < 2; round++) begin
      pick_word(-1, 40, 600, b, a);
      inject_word(b, a, 3, 2);
      settle();
      bus_read(REG_LAST, rdata);
      read_count(count);
      visit = visit_cycle(b, a);
      bus_write(REG_INJECT, inject_state_value(round == 0 ? 5 : 4, 0, round), visit - 2);
      bus_read(REG_LAST, rdata, visit + 3);
      check(rdata[10:0] == 11'(a) && rdata[11] == 1'(b) && !rdata[LAST_STATE] &&
              rdata[LAST_SEEN] && rdata[LAST_MORE], $sformatf(
            "shared cycle record 0x%08h of bank %0d word 0x%03h", rdata, b, a));
      bus_read(REG_COUNT, rdata);
      check(int'(rdata) == count + 2, "shared cycle counts two");
    end

    // Clear in the cycle an event is counted: the count then reads 1
    for (int round = 0; round < 2; round++) begin
      settle();
      event_cycle = cycle + 8;
      bus_write(REG_INJECT, inject_state_value(3, 0, round), event_cycle - 2);
      bus_write(REG_COUNT, '0, event_cycle + 1);
      bus_read(REG_COUNT, rdata);
      check(rdata == 32'd1, $sformatf("count cleared as an event counts: %0d", rdata));
    end

    // Record read in the cycle an event is recorded: the read sees the old record, the event
    // is recorded after the clear of bits 31 and 30
    for (int round = 0; round < 2; round++) begin
      settle();
      if (round == 1) begin
        inject_state(5, 0, 2);
        settle();
      end
      event_cycle = cycle + 8;
      bus_write(REG_INJECT, inject_state_value(1, 0, 1), event_cycle - 2);
      bus_read(REG_LAST, rdata, event_cycle + 2);
      bus_read(REG_LAST, rdata);
      check(rdata[LAST_SEEN] && !rdata[LAST_MORE] && rdata[10:0] == 11'd1, $sformatf(
            "record after a read that met it 0x%08h", rdata));
      bus_read(REG_LAST, rdata);
      check(!rdata[LAST_SEEN] && !rdata[LAST_MORE], $sformatf(
            "record flags after a read 0x%08h", rdata));
    end

    // Two events with no read between: bit 31
    inject_state(0, 0, 0);
    settle();
    inject_state(6, 11, 1);
    settle();
    bus_read(REG_LAST, rdata);
    check(rdata[LAST_SEEN] && rdata[LAST_MORE] && rdata[10:0] == 11'd6, $sformatf(
          "record after two events 0x%08h", rdata));
  endtask

  // Scrubber off and on, and two copies of one bit flipped while it is off
  task automatic case_two_copies();
    logic [31:0] rdata;
    logic [31:0] first;
    int a_active;
    int a_shadow;
    int b_active;
    int b_shadow;
    int count_before;
    int count_after;
    logic [31:0] shadow_value;
    while (locked()) sync();
    bus_write(REG_SCRUB, '0);
    wait_cycles(5);
    bus_read(REG_SCRUB, first);
    wait_cycles(20);
    bus_read(REG_SCRUB, rdata);
    check(!rdata[0] && rdata == first, $sformatf(
          "pointer held with the scrubber off: 0x%08h, 0x%08h", first, rdata));
    b_active = active_bank();
    b_shadow = !active_bank();
    a_active = 7 * TREE_NODES + 3;
    a_shadow = LEAF_BASE + 77;
    shadow_value = img[b_shadow][a_shadow];
    allow_double = 1'b1;
    inject_word(b_active, a_active, 9, 0);
    inject_word(b_active, a_active, 9, 1);
    inject_word(b_shadow, a_shadow, 4, 1);
    inject_word(b_shadow, a_shadow, 4, 2);
    bus_read(a_shadow, rdata);
    check(rdata == (shadow_value ^ 32'h10), $sformatf(
          "read-back after two upsets 0x%08h, written 0x%08h", rdata, shadow_value));
    // Nothing is visited while the scrubber is off
    wait_cycles(PASS_WORDS / 8);
    read_count(count_before);
    bus_write(REG_SCRUB, 32'h1);
    wait_until(visit_cycle(b_active, a_active) + 4);
    wait_until(visit_cycle(b_shadow, a_shadow) + 4);
    read_count(count_after);
    check(count_after >= count_before + 2, $sformatf(
          "wrong values kept and counted: count %0d, before %0d", count_after, count_before));
    bus_read(a_shadow, rdata);
    check(rdata == (shadow_value ^ 32'h10), $sformatf(
          "read-back after the visit 0x%08h, written 0x%08h", rdata, shadow_value));

    // Back to the written values: the shadow word by a write, the active word by two more
    // upsets and a visit
    while (locked()) sync();
    bus_write(a_shadow, shadow_value);
    bus_write(REG_SCRUB, '0);
    inject_word(b_active, a_active, 9, 0);
    inject_word(b_active, a_active, 9, 1);
    bus_write(REG_SCRUB, 32'h1);
    wait_until(visit_cycle(b_active, a_active) + 4);
    allow_double = 1'b0;
    double_set.delete();
  endtask

  // Swap guard, swaps, cancels and state injections around them
  task automatic case_swaps();
    bit taken;
    bit bank_before;
    int x;
    int fire_at;
    logic [31:0] status;
    // A check against a wrong CRC, then an arm with the shadow unsealed, driven past the swap
    // unit
    while (locked()) sync();
    run_check(1'b0);
    bus_write(5, 32'h1234);
    arm((crossing + 2) % ORBIT, 1'b1, taken);
    wait_cycles(ORBIT * FRAME_WORDS + 4);
    read_status(status);
    check(!status[STATUS_PENDING], "arm of an unsealed shadow ignored");

    // Arm while pending: the second target is ignored
    run_check(1'b1);
    x = (crossing + 3) % ORBIT;
    arm(x, 1'b0, taken);
    check(taken, "arm of a sealed shadow");
    arm((x + 5) % ORBIT, 1'b1, taken);
    read_status(status);
    check(status[STATUS_PENDING] && 32'(status[27:16]) == x, $sformatf(
          "pending target after a second arm: status 0x%08h", status));
    while (pending()) sync();
    wait_cycles(DRAIN + 2);

    // Arm during a check
    bus_write(6, 32'h5678);
    run_check(1'b1, 1'b0);
    arm((crossing + 2) % ORBIT, 1'b1, taken);
    while (checking) sync();
    wait_cycles(4);

    // Arm pulse in the cycle its crossing enters: fires at once
    x = (crossing + 2) % ORBIT;
    fire_at = next_entry(x, cycle + 4);
    bank_before = active_bank();
    arm(x, 1'b0, taken, fire_at);
    check(taken && !pending() && active_bank() != bank_before,
          "arm in the entry cycle fires at once");
    wait_cycles(DRAIN + 2);

    // Arm pulse in the cycle after its crossing entered: fires an orbit later, with state
    // injections landing in the cycle before the fire and two cycles after it
    bus_write(7, 32'h9ABC);
    run_check(1'b1);
    x = (crossing + 2) % ORBIT;
    fire_at = next_entry(x, cycle + 4);
    arm(x, 1'b0, taken, fire_at + 1);
    check(taken && pending(), "arm in the cycle after the entry waits");
    fire_at = next_entry(x, fire_at + 2);
    inject_state(3, 0, 0, fire_at - 2);
    inject_state(0, 0, 2, fire_at + 1);
    while (pending()) sync();
    wait_cycles(DRAIN + 2);

    // State injection landing in the fire cycle
    bus_write(8, 32'h1111);
    run_check(1'b1);
    x = (crossing + 3) % ORBIT;
    arm(x, 1'b0, taken);
    fire_at = next_entry(x, cycle + 2);
    inject_state(3, 0, 1, fire_at - 1);
    while (pending()) sync();
    wait_cycles(DRAIN + 2);

    // Cancel taking effect in the cycle the swap would fire, then one decided in a fire cycle
    bus_write(9, 32'h2222);
    run_check(1'b1);
    x = (crossing + 3) % ORBIT;
    arm(x, 1'b0, taken);
    inject_state(4, 5, 2);
    fire_at = next_entry(x, cycle + 4);
    cancel(taken, fire_at);
    check(taken, "cancel in the cycle the swap would fire");
    check(!pending(), "cancelled");
    inject_state(3, 0, 0);
    x = (crossing + 2) % ORBIT;
    arm(x, 1'b0, taken);
    fire_at = next_entry(x, cycle + 2);
    cancel(taken, fire_at + 1);
    check(!taken, "cancel decided in the fire cycle is refused");
    wait_cycles(DRAIN + 2);

    // Injections into a sealed shadow, during a check, a pending swap and the drain
    bus_write(10, 32'h3333);
    run_check(1'b1, 1'b0);
    random_word_injection();
    random_state_injection();
    while (checking) sync();
    wait_cycles(4);
    random_word_injection();
    x = (crossing + 4) % ORBIT;
    arm(x, 1'b0, taken);
    random_word_injection();
    inject_state(2, 0, 1);
    while (pending()) sync();
    random_word_injection();
    inject_state(1, 0, 1);
    wait_cycles(DRAIN + 2);
  endtask

  // RANDOM TRAFFIC
  task automatic random_traffic(input int operations);
    logic [31:0] rdata;
    int choice;
    int scrub_off_left;
    bit writes_on;
    bit taken;
    scrub_off_left = 0;
    writes_on = 1'b1;
    for (int i = 0; i < operations; i++) begin
      if (scrub_off_left > 0) begin
        scrub_off_left--;
        if (scrub_off_left == 0) bus_write(REG_SCRUB, 32'h1);
      end
      choice = $urandom % 100;
      if (choice < 30) begin
        random_word_injection();
      end else if (choice < 40) begin
        random_state_injection();
      end else if (choice < 52) begin
        case ($urandom % 4)
          0: bus_read(REG_SCRUB, rdata);
          1: bus_read(REG_COUNT, rdata);
          2: bus_read(REG_LAST, rdata);
          default: bus_read(REG_STATUS, rdata);
        endcase
      end else if (choice < 57) begin
        bus_read(image_addr($urandom % IMAGE_WORDS), rdata);
      end else if (choice < 65) begin
        if (writes_on && cycle > check_end + 4) random_shadow_write();
      end else if (choice < 66) begin
        bus_write(REG_COUNT, $urandom);
      end else if (choice < 67) begin
        if (enable_now() && scrub_off_left == 0) begin
          bus_write(REG_SCRUB, 32'hFFFF_FFFE);
          scrub_off_left = 20 + $urandom % 60;
        end
      end else if (choice < 69) begin
        random_inject_value();
      end else if (choice < 72) begin
        wait_cycles($urandom % 12);
      end else if (choice < 75) begin
        if (!checking && !pending() && cycle > check_end + 4) begin
          run_check($urandom % 5 != 0, 1'b0);
          writes_on = $urandom % 3 == 0;
        end
      end else if (choice < 79) begin
        if (sealed() && !pending()) begin
          arm((crossing + 1 + $urandom % ORBIT) % ORBIT, 1'b0, taken);
          writes_on = 1'b1;
        end
      end else if (choice < 81) begin
        if (pending()) cancel(taken);
      end else if (choice < 83) begin
        if (!checking) bus_write(REG_EXPECTED, $urandom);
      end else begin
        case ($urandom % 4)
          0: bus_read(REG_EXPECTED, rdata);
          1: bus_read(REG_COMPUTED, rdata);
          2: bus_read(REG_CHECK, rdata);
          default: bus_read(REG_INJECT, rdata);
        endcase
      end
    end
    if (!enable_now()) bus_write(REG_SCRUB, 32'h1);
  endtask

  // RESET IN MID-PASS
  // Reset held for three cycles while the pointer is in bank 1 and some copies differ, then
  // a MODEL_SCRUB read taken in the first cycle after reset and an injection landing on word 2
  // in its first visit cycle
  task automatic case_reset_mid_pass();
    logic [31:0] rdata;
    int released;
    while (pass_index(pointer_now()) < IMAGE_WORDS + 500) sync();
    random_word_injection();
    random_word_injection();
    sync();
    released = cycle + 5;
    reset_at = cycle + 2;
    release_at = released;
    bus_read(REG_SCRUB, rdata, released);
    check(rdata == 32'h1, $sformatf("MODEL_SCRUB in the first cycle after reset 0x%08h", rdata));
    inject_word(0, 2, 0, 1, released + 3);
    bus_read(REG_STATUS, rdata);
    check(rdata == '0, $sformatf("MODEL_STATUS after reset 0x%08h", rdata));
    bus_read(REG_COUNT, rdata);
    wait_cycles(8);
    bus_read(REG_COUNT, rdata);
    check(rdata == '0, $sformatf("count after reset and an injection in the visit cycle 0x%08h",
                                 rdata));
  endtask

  // COUNT SATURATION
  // One state injection is one event, so the count is driven past 0xFFFF by that many
  // injections back to back
  task automatic case_saturation();
    logic [31:0] rdata;
    int count;
    int code;
    bus_write(REG_COUNT, '0);
    for (int i = 0; i < 65536 + 8; i++) begin
      code = i % NUM_STATE_CODES;
      if (code == 2) code = 5;
      inject_state(code, 0, i % NUM_COPIES);
      if (i == 65530) begin
        settle();
        read_count(count);
        check(count >= 65531 && count < 65535, $sformatf("count after 65,531 events %0d", count));
      end
    end
    settle();
    bus_read(REG_COUNT, rdata);
    check(rdata == 32'hFFFF, $sformatf("count saturated at 0x%08h", rdata));
    inject_state(6, 3, 0);
    settle();
    bus_read(REG_COUNT, rdata);
    check(rdata == 32'hFFFF, $sformatf("count stays at 0x%08h", rdata));
    bus_write(REG_COUNT, '0);
    settle();
    bus_read(REG_COUNT, rdata);
    check(rdata == '0, $sformatf("count cleared from saturation 0x%08h", rdata));
  endtask

  // TEST SEQUENCE
  initial begin
    int cycles_at;
    for (int i = 0; i < 256; i++) crc_table[i] = crc_table_entry(i);
    if (!$value$plusargs("RANDOM_OPS=%d", random_operations)) begin
      random_operations = RANDOM_OPERATIONS;
    end
    if (!$value$plusargs("TRACE_FROM=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("TRACE_TO=%d", trace_to)) trace_to = -1;
    rst_n = 1'b0;
    timing = '0;
    timing.running = 1'b1;
    timing.orbit_len = TAG_W'(ORBIT);
    bus_req = '0;
    swap_arm = 1'b0;
    swap_cancel = 1'b0;
    swap_target = '0;
    xing_enter = 1'b0;
    xing_tag = '0;
    xing_on = 1'b1;
    phase = 0;
    crossing = 0;
    reset_at = -1;
    release_at = 3;
    first_cycle_after_reset = -1;
    host_state = HOST_IDLE;
    host_free_at = 0;
    op_request = 1'b0;
    allow_double = 1'b0;
    model_reset();
    clear_cover_flags();
    name_covers();
    wait_until(release_at + 1);

    $display("cycle %0d: registers", cycle);
    case_registers();
    $display("cycle %0d: refused injections", cycle);
    case_refused_injections();
    $display("cycle %0d: state copies", cycle);
    case_state_copies();
    $display("cycle %0d: visit timing", cycle);
    case_visit_timing();
    $display("cycle %0d: pointer reads", cycle);
    case_pointer_reads();
    $display("cycle %0d: visit collisions", cycle);
    case_visit_collisions();
    $display("cycle %0d: shared cycles", cycle);
    case_shared_cycles();
    $display("cycle %0d: two copies", cycle);
    case_two_copies();
    $display("cycle %0d: swaps", cycle);
    case_swaps();
    cycles_at = cycle;
    random_traffic(random_operations);
    $display("random traffic: %0d cycles", cycle - cycles_at);
    $display("cycle %0d: reset mid pass", cycle);
    case_reset_mid_pass();
    $display("cycle %0d: saturation", cycle);
    case_saturation();
    settle();

    $display("events counted by the model: %0d, output compares: %0d", events_total,
             cycle_checks);
    $display("longest bank word answer: %0d cycles after the request", longest_bank_answer);
    $display("checks: %0d passed, %0d failed, at most %0d cycles longer than 2,026 for host reads",
             checks_passed, checks_failed, most_check_stalls);
    check_covers();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%0d checks failed", failed);
    $finish;
  end

  // COVER TALLY
  // The bench counts its own cover points as well, so that a run in the simulator fails on a
  // point never hit, as the coverage report does for the Verilator run
  localparam int NUM_COVERS = 59;
  int cover_hits[NUM_COVERS];
  string cover_name[NUM_COVERS];

  task automatic name_covers();
    cover_name[0] = "inject_threshold";
    cover_name[1] = "inject_feature";
    cover_name[2] = "inject_class";
    cover_name[3] = "inject_wp_value";
    cover_name[4] = "inject_wp_select";
    cover_name[5] = "inject_leaf";
    cover_name[6] = "inject_bank0";
    cover_name[7] = "inject_bank1";
    cover_name[8] = "inject_copy0";
    cover_name[9] = "inject_copy1";
    cover_name[10] = "inject_copy2";
    cover_name[11] = "state_event_active";
    cover_name[12] = "state_event_valid";
    cover_name[13] = "state_event_sealed";
    cover_name[14] = "state_event_pending";
    cover_name[15] = "state_event_target";
    cover_name[16] = "state_event_enable";
    cover_name[17] = "state_event_pointer";
    cover_name[18] = "state_event_copy0";
    cover_name[19] = "state_event_copy1";
    cover_name[20] = "state_event_copy2";
    cover_name[21] = "word_event";
    cover_name[22] = "word_event_two_copies";
    cover_name[23] = "word_and_state_event";
    cover_name[24] = "count_clear_meets_event";
    cover_name[25] = "count_saturated";
    cover_name[26] = "last_read_meets_record";
    cover_name[27] = "last_read_clears_flags";
    cover_name[28] = "last_more_events";
    cover_name[29] = "write_on_visited_word";
    cover_name[30] = "inject_on_visit_clean";
    cover_name[31] = "inject_on_visit_differing";
    cover_name[32] = "scrub_off";
    cover_name[33] = "scrub_on_again";
    cover_name[34] = "two_copies_kept";
    cover_name[35] = "guard_unsealed";
    cover_name[36] = "guard_pending";
    cover_name[37] = "refused_copy";
    cover_name[38] = "refused_gap_word";
    cover_name[39] = "refused_node_bit";
    cover_name[40] = "refused_root_bit";
    cover_name[41] = "refused_wp_bit";
    cover_name[42] = "refused_leaf_bit";
    cover_name[43] = "refused_state_code";
    cover_name[44] = "refused_state_bit";
    cover_name[45] = "reset_mid_pass";
    cover_name[46] = "access_after_reset";
    cover_name[47] = "scrub_read";
    cover_name[48] = "inject_sealed_shadow";
    cover_name[49] = "inject_during_check";
    cover_name[50] = "inject_swap_pending";
    cover_name[51] = "inject_drain";
    cover_name[52] = "state_inject_fire";
    cover_name[53] = "state_inject_arm";
    cover_name[54] = "state_inject_cancel";
    cover_name[55] = "swap_fired";
    cover_name[56] = "cancel";
    cover_name[57] = "check_pass";
    cover_name[58] = "check_fail";
  endtask

  task automatic tally_covers();
    if (cov_inject_threshold) cover_hits[0]++;
    if (cov_inject_feature) cover_hits[1]++;
    if (cov_inject_class) cover_hits[2]++;
    if (cov_inject_wp_value) cover_hits[3]++;
    if (cov_inject_wp_select) cover_hits[4]++;
    if (cov_inject_leaf) cover_hits[5]++;
    if (cov_inject_bank[0]) cover_hits[6]++;
    if (cov_inject_bank[1]) cover_hits[7]++;
    if (cov_inject_copy[0]) cover_hits[8]++;
    if (cov_inject_copy[1]) cover_hits[9]++;
    if (cov_inject_copy[2]) cover_hits[10]++;
    if (cov_state_event_code[0]) cover_hits[11]++;
    if (cov_state_event_code[1]) cover_hits[12]++;
    if (cov_state_event_code[2]) cover_hits[13]++;
    if (cov_state_event_code[3]) cover_hits[14]++;
    if (cov_state_event_code[4]) cover_hits[15]++;
    if (cov_state_event_code[5]) cover_hits[16]++;
    if (cov_state_event_code[6]) cover_hits[17]++;
    if (cov_state_event_copy[0]) cover_hits[18]++;
    if (cov_state_event_copy[1]) cover_hits[19]++;
    if (cov_state_event_copy[2]) cover_hits[20]++;
    if (cov_word_event) cover_hits[21]++;
    if (cov_word_two_copies) cover_hits[22]++;
    if (cov_shared_cycle) cover_hits[23]++;
    if (cov_count_clear_event) cover_hits[24]++;
    if (cov_count_saturated) cover_hits[25]++;
    if (cov_last_read_record) cover_hits[26]++;
    if (cov_last_read_flags) cover_hits[27]++;
    if (cov_last_more) cover_hits[28]++;
    if (cov_write_on_visit) cover_hits[29]++;
    if (cov_inject_on_visit_clean) cover_hits[30]++;
    if (cov_inject_on_visit_differ) cover_hits[31]++;
    if (cov_scrub_off) cover_hits[32]++;
    if (cov_scrub_on_again) cover_hits[33]++;
    if (cov_double_kept) cover_hits[34]++;
    if (cov_guard_unsealed) cover_hits[35]++;
    if (cov_guard_pending) cover_hits[36]++;
    if (cov_refused_copy) cover_hits[37]++;
    if (cov_refused_gap) cover_hits[38]++;
    if (cov_refused_node_bit) cover_hits[39]++;
    if (cov_refused_root_bit) cover_hits[40]++;
    if (cov_refused_wp_bit) cover_hits[41]++;
    if (cov_refused_leaf_bit) cover_hits[42]++;
    if (cov_refused_state_code) cover_hits[43]++;
    if (cov_refused_state_bit) cover_hits[44]++;
    if (cov_reset_mid_pass) cover_hits[45]++;
    if (cov_access_after_reset) cover_hits[46]++;
    if (cov_scrub_read) cover_hits[47]++;
    if (cov_inject_sealed) cover_hits[48]++;
    if (cov_inject_checking) cover_hits[49]++;
    if (cov_inject_pending) cover_hits[50]++;
    if (cov_inject_drain) cover_hits[51]++;
    if (cov_state_inject_fire) cover_hits[52]++;
    if (cov_state_inject_arm) cover_hits[53]++;
    if (cov_state_inject_cancel) cover_hits[54]++;
    if (cov_swap_fired) cover_hits[55]++;
    if (cov_cancel) cover_hits[56]++;
    if (cov_check_pass) cover_hits[57]++;
    if (cov_check_fail) cover_hits[58]++;
  endtask

  task automatic check_covers();
    int hit;
    hit = 0;
    for (int i = 0; i < NUM_COVERS; i++) begin
      if (cover_hits[i] > 0) hit++;
      check(cover_hits[i] > 0, $sformatf("cover point %s never hit", cover_name[i]));
    end
    $display("cover points hit: %0d of %0d", hit, NUM_COVERS);
  endtask

  // COVER POINTS
  cp_inject_threshold: cover property (@(posedge clk) cov_inject_threshold);
  cp_inject_feature: cover property (@(posedge clk) cov_inject_feature);
  cp_inject_class: cover property (@(posedge clk) cov_inject_class);
  cp_inject_wp_value: cover property (@(posedge clk) cov_inject_wp_value);
  cp_inject_wp_select: cover property (@(posedge clk) cov_inject_wp_select);
  cp_inject_leaf: cover property (@(posedge clk) cov_inject_leaf);
  cp_inject_bank0: cover property (@(posedge clk) cov_inject_bank[0]);
  cp_inject_bank1: cover property (@(posedge clk) cov_inject_bank[1]);
  cp_inject_copy0: cover property (@(posedge clk) cov_inject_copy[0]);
  cp_inject_copy1: cover property (@(posedge clk) cov_inject_copy[1]);
  cp_inject_copy2: cover property (@(posedge clk) cov_inject_copy[2]);
  cp_state_event_active: cover property (@(posedge clk) cov_state_event_code[0]);
  cp_state_event_valid: cover property (@(posedge clk) cov_state_event_code[1]);
  cp_state_event_sealed: cover property (@(posedge clk) cov_state_event_code[2]);
  cp_state_event_pending: cover property (@(posedge clk) cov_state_event_code[3]);
  cp_state_event_target: cover property (@(posedge clk) cov_state_event_code[4]);
  cp_state_event_enable: cover property (@(posedge clk) cov_state_event_code[5]);
  cp_state_event_pointer: cover property (@(posedge clk) cov_state_event_code[6]);
  cp_state_event_copy0: cover property (@(posedge clk) cov_state_event_copy[0]);
  cp_state_event_copy1: cover property (@(posedge clk) cov_state_event_copy[1]);
  cp_state_event_copy2: cover property (@(posedge clk) cov_state_event_copy[2]);
  cp_word_event: cover property (@(posedge clk) cov_word_event);
  cp_word_event_two_copies: cover property (@(posedge clk) cov_word_two_copies);
  cp_word_and_state_event: cover property (@(posedge clk) cov_shared_cycle);
  cp_count_clear_meets_event: cover property (@(posedge clk) cov_count_clear_event);
  cp_count_saturated: cover property (@(posedge clk) cov_count_saturated);
  cp_last_read_meets_record: cover property (@(posedge clk) cov_last_read_record);
  cp_last_read_clears_flags: cover property (@(posedge clk) cov_last_read_flags);
  cp_last_more_events: cover property (@(posedge clk) cov_last_more);
  cp_write_on_visited_word: cover property (@(posedge clk) cov_write_on_visit);
  cp_inject_on_visit_clean: cover property (@(posedge clk) cov_inject_on_visit_clean);
  cp_inject_on_visit_differing: cover property (@(posedge clk) cov_inject_on_visit_differ);
  cp_scrub_off: cover property (@(posedge clk) cov_scrub_off);
  cp_scrub_on_again: cover property (@(posedge clk) cov_scrub_on_again);
  cp_two_copies_kept: cover property (@(posedge clk) cov_double_kept);
  cp_guard_unsealed: cover property (@(posedge clk) cov_guard_unsealed);
  cp_guard_pending: cover property (@(posedge clk) cov_guard_pending);
  cp_refused_copy: cover property (@(posedge clk) cov_refused_copy);
  cp_refused_gap_word: cover property (@(posedge clk) cov_refused_gap);
  cp_refused_node_bit: cover property (@(posedge clk) cov_refused_node_bit);
  cp_refused_root_bit: cover property (@(posedge clk) cov_refused_root_bit);
  cp_refused_wp_bit: cover property (@(posedge clk) cov_refused_wp_bit);
  cp_refused_leaf_bit: cover property (@(posedge clk) cov_refused_leaf_bit);
  cp_refused_state_code: cover property (@(posedge clk) cov_refused_state_code);
  cp_refused_state_bit: cover property (@(posedge clk) cov_refused_state_bit);
  cp_reset_mid_pass: cover property (@(posedge clk) cov_reset_mid_pass);
  cp_access_after_reset: cover property (@(posedge clk) cov_access_after_reset);
  cp_scrub_read: cover property (@(posedge clk) cov_scrub_read);
  cp_inject_sealed_shadow: cover property (@(posedge clk) cov_inject_sealed);
  cp_inject_during_check: cover property (@(posedge clk) cov_inject_checking);
  cp_inject_swap_pending: cover property (@(posedge clk) cov_inject_pending);
  cp_inject_drain: cover property (@(posedge clk) cov_inject_drain);
  cp_state_inject_fire: cover property (@(posedge clk) cov_state_inject_fire);
  cp_state_inject_arm: cover property (@(posedge clk) cov_state_inject_arm);
  cp_state_inject_cancel: cover property (@(posedge clk) cov_state_inject_cancel);
  cp_swap_fired: cover property (@(posedge clk) cov_swap_fired);
  cp_cancel: cover property (@(posedge clk) cov_cancel);
  cp_check_pass: cover property (@(posedge clk) cov_check_pass);
  cp_check_fail: cover property (@(posedge clk) cov_check_fail);

  // BUS RULES
  a_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) bus_rsp.ready |=> !bus_rsp.ready);

  a_ready_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) bus_rsp.ready |-> bus_req.valid);

  a_err_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) bus_rsp.err |-> bus_rsp.ready);

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      bus_req.valid && !bus_rsp.ready |=> bus_req.valid && $stable(bus_req.write) &&
      $stable(bus_req.addr) && $stable(bus_req.wdata));

  a_scrub_event_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(scrub_event));

endmodule
