// Register-map bench: every access uses the software header's offsets against the whole block.
module tb_regmap;
  import mzg_pkg::*;

  import "DPI-C" function int unsigned mzg_header_value(input string name);

  localparam int unsigned MAX_CYCLES = 30000;

  logic                             clk = 1'b0;
  logic                             rst_n = 1'b1;
  logic [NUM_LANES-1:0]             link_valid = '0;
  logic [NUM_LANES-1:0]             link_sof = '0;
  logic [NUM_LANES-1:0][LANE_W-1:0] link_data = '0;
  logic                             fc_valid = 1'b0;
  logic [1:0]                       fc_code = '0;
  logic [OUT_LANES-1:0]             out_valid;
  logic [OUT_LANES-1:0]             out_sof;
  logic [OUT_LANES-1:0][LANE_W-1:0] out_data;
  logic [15:0]                      paddr = '0;
  logic                             psel = 1'b0;
  logic                             penable = 1'b0;
  logic                             pwrite = 1'b0;
  logic [31:0]                      pwdata = '0;
  logic [3:0]                       pstrb = '0;
  logic [2:0]                       pprot = '0;
  logic [31:0]                      prdata;
  logic                             pready;
  logic                             pslverr;
  logic                             irq;

  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned cycle = 0;
  int unsigned ready_cycle = 0;  // cycle of the last transfer's pready

  mzg_top u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_valid_i(link_valid),
      .link_sof_i  (link_sof),
      .link_data_i (link_data),
      .fc_valid_i  (fc_valid),
      .fc_code_i   (fc_code),
      .out_valid_o (out_valid),
      .out_sof_o   (out_sof),
      .out_data_o  (out_data),
      .paddr_i     (paddr),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .pwdata_i    (pwdata),
      .pstrb_i     (pstrb),
      .pprot_i     (pprot),
      .prdata_o    (prdata),
      .pready_o    (pready),
      .pslverr_o   (pslverr),
      .irq_o       (irq)
  );

  always #1 clk = ~clk;

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
    end
  end

  // HEADER LOOKUP
  function automatic logic [31:0] header(string name);
    int unsigned value;
    value = mzg_header_value(name);
    if (value == 32'hFFFF_FFFF) begin
      $fatal(1, "the header has no %s", name);
    end
    return value;
  endfunction

  // APB
  task automatic apb(input logic write, input logic [15:0] address, input logic [31:0] data,
                     output logic [31:0] read_data, output logic error);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    pstrb   = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    do @(posedge clk); while (!pready);
    ready_cycle = cycle;
    read_data = prdata;
    error     = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // ACCESS QUEUE
  // The sequence queues its accesses, and the bus host process below runs and checks them in
  // order. Verilator copies a task into every call, so the handshake has one call, and the
  // queueing functions are compiled once (tb_regmap.vlt).
  typedef enum int {
    CHECK_READ,     // no error and the expected value
    CHECK_WRITE,    // the expected error response
    CHECK_REFUSAL,  // a read with the expected error response, reported by its own message
    CHECK_NONE      // read for the sequence, which checks the value itself
  } access_check_t;

  typedef struct {
    logic          write;
    logic [15:0]   address;
    logic [31:0]   data;      // write data or the expected read value
    logic          refused;
    access_check_t kind;
    string         what;      // register name, or the message of a refusal
  } access_t;

  access_t     accesses[$];
  bit          host_busy = 1'b0;
  logic [31:0] last_value;
  logic        last_error;

  function automatic void expect_read(input string name, input logic [31:0] expected);
    /*verilator no_inline_task*/
    accesses.push_back('{1'b0, 16'(header(name)), expected, 1'b0, CHECK_READ, name});
  endfunction

  function automatic void expect_write(input string name, input logic [31:0] data,
                                       input logic refused);
    /*verilator no_inline_task*/
    accesses.push_back('{1'b1, 16'(header(name)), data, refused, CHECK_WRITE, name});
  endfunction

  function automatic void expect_refusal(input logic [15:0] address, input logic refused,
                                         input string what);
    /*verilator no_inline_task*/
    accesses.push_back('{1'b0, address, '0, refused, CHECK_REFUSAL, what});
  endfunction

  function automatic void expect_write_refusal(input logic [15:0] address, input string what);
    /*verilator no_inline_task*/
    accesses.push_back('{1'b1, address, 32'd1, 1'b1, CHECK_REFUSAL, what});
  endfunction

  // Runs the queued accesses and returns when the last has ended
  task automatic run_accesses();
    host_busy = 1'b1;
    wait (!host_busy);
  endtask

  task automatic read_register(input string name, output logic [31:0] value,
                               output logic error);
    accesses.push_back('{1'b0, 16'(header(name)), '0, 1'b0, CHECK_NONE, name});
    run_accesses();
    value = last_value;
    error = last_error;
  endtask

  task automatic run_access(input access_t access);
    apb(access.write, access.address, access.data, last_value, last_error);
    case (access.kind)
      CHECK_READ: begin
        check(!last_error && last_value == access.data,
              $sformatf("%s at 0x%04h read 0x%08h (error %0b), expected 0x%08h", access.what,
                        access.address, last_value, last_error, access.data));
      end
      CHECK_WRITE: begin
        check(last_error == access.refused,
              $sformatf("%s at 0x%04h write error %0b, expected %0b", access.what,
                        access.address, last_error, access.refused));
      end
      CHECK_REFUSAL: check(last_error == access.refused, access.what);
      default: ;
    endcase
  endtask

  // SCRUB POINTER
  // The pointer of a running scrubber moves one image word a cycle, so its fields are masked in
  // the reset read and predicted in later reads from the cycles between two answers.
  function automatic logic [11:0] scrub_pointer(input logic [31:0] value);
    logic [31:0] word;
    word = (value & header("MODEL_SCRUB_WORD_MASK")) >> header("MODEL_SCRUB_WORD_SHIFT");
    return {(value & header("MODEL_SCRUB_BANK")) != 0, word[10:0]};
  endfunction

  // Node words and working points, then leaves, bank 0 then bank 1
  function automatic logic [11:0] next_scrub_word(input logic [11:0] pointer);
    if (pointer[10:0] == 11'h3E3) return {pointer[11], 11'h400};
    if (pointer[10:0] == 11'h7FF) return {!pointer[11], 11'h000};
    return {pointer[11], pointer[10:0] + 11'd1};
  endfunction

  function automatic logic [11:0] scrub_ahead(input logic [11:0] pointer, input int unsigned cycles);
    logic [11:0] ahead;
    ahead = pointer;
    for (int unsigned c = 0; c < cycles; c++) ahead = next_scrub_word(ahead);
    return ahead;
  endfunction

  task automatic check_scrub_moves(input string name);
    logic [31:0] first;
    logic [31:0] second;
    logic        error;
    int unsigned first_cycle;
    read_register(name, first, error);
    first_cycle = ready_cycle;
    read_register(name, second, error);
    check(!error && second[0] && scrub_pointer(second)
          == scrub_ahead(scrub_pointer(first), ready_cycle - first_cycle),
          $sformatf("%s read 0x%08h %0d cycles after 0x%08h", name, second,
                    ready_cycle - first_cycle, first));
  endtask

  task automatic check_scrub_holds(input string name);
    logic [31:0] first;
    logic [31:0] second;
    logic        error;
    expect_write(name, '0, 1'b0);
    read_register(name, first, error);
    repeat (5) @(posedge clk);
    read_register(name, second, error);
    check(!error && !first[0] && second == first,
          $sformatf("%s stopped read 0x%08h then 0x%08h", name, first, second));
    expect_write(name, header("MODEL_SCRUB_ENABLE"), 1'b0);
    run_accesses();
    check_scrub_moves(name);
  endtask

  // SEQUENCE
  string scrub_names[2] = '{"MODEL_SCRUB", "MODEL1_SCRUB"};

  initial begin
    logic [31:0] value;
    logic        error;
    logic [31:0] timing_reset;

    // A falling edge of the reset, so the synchronizer leaves its unknown start state
    #0.5 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // identity and reset values
    timing_reset = {4'b0, 12'(header("ORBIT_LEN_RESET")), 8'b0, 4'(header("ALIGN_DEPTH_MAX")), 4'b0};
    expect_read("ID", header("ID_VALUE"));
    expect_read("VERSION", 32'h0001_0004);
    check(header("VERSION_VALUE") == 32'h0001_0004, "header VERSION_VALUE is not release 1.4");
    check(header("STATUS_MODEL_CORRECTED") == 32'h1_0000 && header("STATUS_MODEL_CORRECTED1")
          == 32'h2_0000 && header("STATUS_ALL") == 32'h3_FFFF,
          "header STATUS bits of the model corrections are not 16 and 17");
    check(header("MODEL_SCRUB_WORD_MASK") == 32'h7FF << header("MODEL_SCRUB_WORD_SHIFT"),
          "header MODEL_SCRUB_WORD_MASK is not an 11-bit word address at its shift");
    check(header("MODEL_SCRUB_LAST_COPIES_MASK") == 32'h7 << header("MODEL_SCRUB_LAST_COPIES_SHIFT")
          && header("MODEL_COPIES") == 3, "header MODEL_SCRUB_LAST_COPIES_MASK is not one bit a copy");
    check(header("MODEL_INJECT_BIT_MASK") == 32'h1F << header("MODEL_INJECT_BIT_SHIFT")
          && header("MODEL_INJECT_COPY_MASK") == 32'h3 << header("MODEL_INJECT_COPY_SHIFT"),
          "header MODEL_INJECT bit and copy masks do not match their shifts");
    check(header("MODEL1_SCRUB") - header("MODEL_SCRUB") == header("MODEL1_STATUS")
          - header("MODEL_STATUS") && header("MODEL1_INJECT") - header("MODEL_INJECT")
          == header("MODEL1_STATUS") - header("MODEL_STATUS"),
          "header ensemble-1 scrub registers are not one register page above ensemble 0's");
    check(scrub_ahead('0, header("MODEL_SCRUB_PASS_CYCLES")) == '0
          && scrub_ahead('0, header("MODEL_SCRUB_PASS_CYCLES") / 2) == 12'h800,
          "header MODEL_SCRUB_PASS_CYCLES is not one visit of every image word of both banks");
    check(header("MON_SLOTS") == MON_SLOTS, "header MON_SLOTS is not the slot count");
    check(header("MON_ARM_SLOTS_MASK") == ((32'd1 << MON_SLOTS) - 1) << header("MON_ARM_SLOTS_SHIFT"),
          "header MON_ARM_SLOTS_MASK does not cover every slot");
    check(header("STATUS_JET_OVERFLOW") == 32'h8000, "header STATUS_JET_OVERFLOW is not bit 15");
    check(header("PU_EDGES") == PU_EDGES, "header PU_EDGES is not the edge count");
    check(header("PU_BINS") == PU_BINS, "header PU_BINS is not the bin count");
    check(header("PU_RINGS") == ETA_ROWS, "header PU_RINGS is not the ring count");
    check(header("PU_TOWER_THR_MASK") == (32'd1 << RAW_ET_W) - 1,
          "header PU_TOWER_THR_MASK is not the raw ET field");
    check(header("PU_RING_MASK_MASK") == (32'd1 << ETA_ROWS) - 1,
          "header PU_RING_MASK_MASK is not one bit a ring");
    check(header("PU_EDGE_MASK") == (32'd1 << PU_COUNT_W) - 1,
          "header PU_EDGE_MASK is not the estimate width");
    check(header("PU_OFFSET_MASK") == (32'd1 << PU_OFFSET_W) - 1,
          "header PU_OFFSET_MASK is not the offset width");
    check(header("PU_LAST_N_MASK") == ((32'd1 << PU_COUNT_W) - 1) << header("PU_LAST_N_SHIFT"),
          "header PU_LAST_N_MASK does not match its shift");
    check(header("PU_LAST_BIN_MASK") == ((32'd1 << PU_BIN_W) - 1) << header("PU_LAST_BIN_SHIFT"),
          "header PU_LAST_BIN_MASK does not match its shift");
    check(header("PU_LAST_CROSSING_MASK") == ((32'd1 << TAG_W) - 1)
          << header("PU_LAST_CROSSING_SHIFT"), "header PU_LAST_CROSSING_MASK does not match its shift");
    check(header("PU_OFFSET_0_1") - header("PU_OFFSET_0_0") == 4
          && header("PU_OFFSET_1_0") - header("PU_OFFSET_0_0") == 4 * PU_BINS,
          "header PU_OFFSET does not step 4 a bin and 32 a ring");
    expect_read("LATENCY", {16'b0, 8'(anchor(MZG_CFG_DEFAULT, header("ALIGN_DEPTH_MAX"))),
                            8'(latency(MZG_CFG_DEFAULT))});
    expect_read("ORBIT_LEN", header("ORBIT_LEN_RESET"));
    expect_read("ALIGN_DEPTH", header("ALIGN_DEPTH_MAX"));
    expect_read("TIMING_STATUS", timing_reset);
    expect_read("CROSSING", '0);
    expect_read("ORBIT_COUNT", '0);
    expect_read("SEED_THR", 32'd1);
    expect_read("NOISE_THR", '0);
    expect_read("HT_THR", '0);
    expect_read("WP_SEL", '0);
    expect_read("WP_MASK1", '0);
    expect_read("OBJ_SPLIT", '0);
    expect_read("JET_SEED_THR", header("JET_SEED_THR_RESET"));
    expect_read("JET_PU_EN", header("JET_PU_EN_RESET"));
    expect_read("JET_HT_THR", header("JET_HT_THR_RESET"));
    expect_read("PU_TOWER_THR", header("PU_TOWER_THR_RESET"));
    expect_read("PU_RING_MASK", header("PU_RING_MASK_RESET"));
    expect_read("STATUS", '0);
    expect_read("IRQ_ENABLE", '0);
    expect_read("TAG_ERR_COUNT", '0);
    expect_read("MISPLACED_MARKER_COUNT", '0);
    expect_read("RATE_COUNT0", '0);
    expect_read("RATE_COUNT3", '0);
    expect_read("RATE_COUNT4", '0);
    expect_read("RATE_COUNT7", '0);
    expect_read("LANE_LOCK0", '0);
    expect_read("LANE_LOCK1", '0);
    expect_read("LANE_SKEW_ERR0", '0);
    expect_read("LANE_SKEW_ERR1", '0);
    expect_read("LANE_SKEW0", '0);
    expect_read("LANE_SKEW5", '0);
    expect_read("CALIB_FACTOR_0_0", header("CALIB_FACTOR_ONE"));
    expect_read("CALIB_FACTOR_23_15", header("CALIB_FACTOR_ONE"));
    expect_read("BIN_EDGE0", 32'd64);
    expect_read("BIN_EDGE14", 32'd960);
    expect_read("PU_EDGE0", header("PU_EDGE_RESET0"));
    expect_read("PU_EDGE1", header("PU_EDGE_RESET1"));
    expect_read("PU_EDGE6", header("PU_EDGE_RESET6"));
    expect_read("PU_LAST", '0);
    expect_read("PU_OFFSET_0_0", header("PU_OFFSET_RESET"));
    expect_read("PU_OFFSET_23_7", header("PU_OFFSET_RESET"));
    expect_read("LANE_ERR_COUNT_0_0", '0);
    expect_read("LANE_ERR_COUNT_47_4", '0);
    expect_read("MODEL_STATUS", '0);
    expect_read("MODEL1_STATUS", '0);
    expect_read("MODEL_SCRUB_COUNT", '0);
    expect_read("MODEL_SCRUB_LAST", '0);
    expect_read("MODEL_INJECT", '0);
    expect_read("MODEL1_SCRUB_COUNT", '0);
    expect_read("MODEL1_SCRUB_LAST", '0);
    expect_read("MODEL1_INJECT", '0);
    expect_read("MON_MODE", '0);
    expect_read("MON_ARM", '0);
    expect_read("MON_STOP", '0);
    expect_read("MON_WINDOW", '0);
    expect_read("MON_LANE0", 32'd0);
    expect_read("MON_LANE2", 32'd2);
    expect_read("MON_LANE7", 32'd7);
    expect_read("MON_SLOT_STATUS0", '0);
    expect_read("MON_SLOT_STATUS8", '0);
    expect_read("MON_SLOT_STATUS9", '0);
    expect_read("MON_SLOT_STATUS10", '0);

    // scrub registers after reset, the pointer fields masked
    foreach (scrub_names[i]) begin
      read_register(scrub_names[i], value, error);
      check(!error && ((value & ~(header("MODEL_SCRUB_WORD_MASK") | header("MODEL_SCRUB_BANK")))
                       == header("MODEL_SCRUB_RESET")),
            $sformatf("%s read 0x%08h after reset (error %0b)", scrub_names[i], value, error));
    end

    // distinct values in every writable register, then read back, so no two names alias
    expect_write("ORBIT_LEN", 32'd40, 1'b0);
    expect_write("ALIGN_DEPTH", 32'd5, 1'b0);
    expect_write("LANE_MASK0", 32'hA5A5_A5A5, 1'b0);
    expect_write("LANE_MASK1", 32'h0000_5A5A, 1'b0);
    expect_write("SEED_THR", 32'h111, 1'b0);
    expect_write("NOISE_THR", 32'h222, 1'b0);
    expect_write("HT_THR", 32'h333, 1'b0);
    expect_write("WP_SEL", 32'd2, 1'b0);
    expect_write("WP_MASK1", 32'd9, 1'b0);
    expect_write("OBJ_SPLIT", header("OBJ_SPLIT_MAX"), 1'b0);
    expect_write("JET_SEED_THR", 32'h444, 1'b0);
    expect_write("JET_PU_EN", header("JET_PU_EN_ON"), 1'b0);
    expect_write("JET_HT_THR", 32'h5555, 1'b0);
    expect_write("IRQ_ENABLE", 32'h1AB, 1'b0);
    expect_write("PU_TOWER_THR", 32'h2AA, 1'b0);
    expect_write("PU_RING_MASK", 32'h00C3_3C5A, 1'b0);
    expect_write("PU_EDGE0", 32'h011, 1'b0);
    expect_write("PU_EDGE6", 32'h3E0, 1'b0);
    expect_write("PU_OFFSET_0_0", 32'h3C, 1'b0);
    expect_write("PU_OFFSET_0_1", 32'h5D, 1'b0);
    expect_write("PU_OFFSET_1_0", 32'h6E, 1'b0);
    expect_write("PU_OFFSET_23_7", 32'hA5, 1'b0);
    expect_write("CALIB_FACTOR_23_15", 32'h777, 1'b0);
    expect_write("BIN_EDGE14", 32'h3F0, 1'b0);
    expect_write("MODEL_NODE_31_30", header("NODE_WORD_5_1234"), 1'b0);
    expect_write("MODEL_NODE_0_0", 32'h0003_0042, 1'b0);
    expect_write("MODEL_LEAF_31_31", 32'h7FF, 1'b0);
    expect_write("MODEL_LEAF_0_0", 32'h801, 1'b0);
    expect_write("MODEL_WP0", 32'h0_0123, 1'b0);
    expect_write("MODEL_WP3", 32'h1_ABCD, 1'b0);
    expect_write("MODEL_EXPECTED_CRC", 32'hDEAD_BEEF, 1'b0);
    expect_write("MODEL1_NODE_31_30", header("NODE_WORD_5_1234") | header("NODE_CLASS"), 1'b0);
    expect_write("MODEL1_NODE_0_0", 32'h0006_0077 | header("NODE_CLASS"), 1'b0);
    expect_write("MODEL1_LEAF_31_31", 32'h123, 1'b0);
    expect_write("MODEL1_LEAF_0_0", 32'hFED, 1'b0);
    expect_write("MODEL1_WP0", 32'h0_0456 | header("WP_SCORE_SELECT"), 1'b0);
    expect_write("MODEL1_WP3", 32'h1_0001, 1'b0);
    expect_write("MODEL1_EXPECTED_CRC", 32'h0BAD_F00D, 1'b0);
    expect_write("MON_MODE", 32'h0000_00C3, 1'b0);
    expect_write("MON_LANE0", 32'd47, 1'b0);
    expect_write("MON_LANE7", 32'd13, 1'b0);
    expect_write("MON_WINDOW", 32'd10, 1'b0);
    expect_write("MON_DATA1151", 32'hCAFE_F00D, 1'b0);
    expect_write("MON_FLAGS1151", header("MON_FLAGS_VALID") | header("MON_FLAGS_SOF"), 1'b0);
    expect_write("MON_DATA0", 32'h1234_5678, 1'b0);
    expect_write("MON_FLAGS0", header("MON_FLAGS_SOF"), 1'b0);

    expect_read("ORBIT_LEN", 32'd40);
    expect_read("ALIGN_DEPTH", 32'd5);
    expect_read("TIMING_STATUS", timing_reset);
    expect_read("LANE_MASK0", 32'hA5A5_A5A5);
    expect_read("LANE_MASK1", 32'h0000_5A5A);
    expect_read("SEED_THR", 32'h111);
    expect_read("NOISE_THR", 32'h222);
    expect_read("HT_THR", 32'h333);
    expect_read("WP_SEL", 32'd2);
    expect_read("WP_MASK1", 32'd9);
    expect_read("OBJ_SPLIT", header("OBJ_SPLIT_MAX"));
    expect_read("JET_SEED_THR", 32'h444);
    expect_read("JET_PU_EN", header("JET_PU_EN_ON"));
    expect_read("JET_HT_THR", 32'h5555);
    expect_read("IRQ_ENABLE", 32'h1AB);
    expect_read("PU_TOWER_THR", 32'h2AA);
    expect_read("PU_RING_MASK", 32'h00C3_3C5A);
    expect_read("PU_EDGE0", 32'h011);
    expect_read("PU_EDGE1", header("PU_EDGE_RESET1"));
    expect_read("PU_EDGE6", 32'h3E0);
    expect_read("PU_OFFSET_0_0", 32'h3C);
    expect_read("PU_OFFSET_0_1", 32'h5D);
    expect_read("PU_OFFSET_1_0", 32'h6E);
    expect_read("PU_OFFSET_23_7", 32'hA5);
    expect_read("CALIB_FACTOR_23_15", 32'h777);
    expect_read("CALIB_FACTOR_0_0", header("CALIB_FACTOR_ONE"));
    expect_read("BIN_EDGE14", 32'h3F0);
    expect_read("BIN_EDGE0", 32'd64);
    expect_read("MODEL_NODE_31_30", 32'h0005_1234);
    expect_read("MODEL_NODE_0_0", 32'h0003_0042);
    expect_read("MODEL_LEAF_31_31", 32'h7FF);
    expect_read("MODEL_LEAF_0_0", 32'h801);
    expect_read("MODEL_WP0", 32'h0_0123);
    expect_read("MODEL_WP3", 32'h1_ABCD);
    expect_read("MODEL_EXPECTED_CRC", 32'hDEAD_BEEF);
    expect_read("MODEL1_NODE_31_30", 32'h0005_1234);  // class bit of a non-root node reads 0
    expect_read("MODEL1_NODE_0_0", 32'h0006_0077 | header("NODE_CLASS"));
    expect_read("MODEL1_LEAF_31_31", 32'h123);
    expect_read("MODEL1_LEAF_0_0", 32'hFED);
    expect_read("MODEL1_WP0", 32'h0_0456 | header("WP_SCORE_SELECT"));
    expect_read("MODEL1_WP3", 32'h1_0001);
    expect_read("MODEL1_EXPECTED_CRC", 32'h0BAD_F00D);
    expect_read("MODEL_EXPECTED_CRC", 32'hDEAD_BEEF);
    expect_read("MON_MODE", 32'h0000_00C3);
    expect_read("MON_LANE0", 32'd47);
    expect_read("MON_LANE2", 32'd2);
    expect_read("MON_LANE7", 32'd13);
    expect_read("MON_WINDOW", 32'd10);
    expect_read("MON_DATA1151", 32'hCAFE_F00D);
    expect_read("MON_FLAGS1151", 32'h3);
    expect_read("MON_DATA0", 32'h1234_5678);
    expect_read("MON_FLAGS0", 32'h2);
    expect_write("IRQ_ENABLE", 32'hFFFF_FFFF, 1'b0);
    expect_read("IRQ_ENABLE", header("STATUS_ALL"));
    expect_write("IRQ_ENABLE", 32'h1AB, 1'b0);

    // read-only and refused accesses
    expect_write("LANE_ERR_COUNT_0_0", 32'd1, 1'b1);
    expect_write("ID", 32'd1, 1'b1);
    expect_write("MODEL_SWAP", 32'd3, 1'b1);
    expect_write("MODEL_CANCEL", 32'd0, 1'b1);
    expect_write("MODEL_SWAP", header("MODEL_SWAP_ENSEMBLE1") | 32'd3, 1'b1);
    expect_write("MODEL_SWAP", header("MODEL_SWAP_ENSEMBLE0") | header("MODEL_SWAP_ENSEMBLE1")
                 | header("MODEL_SWAP_CANCEL"), 1'b1);
    expect_write("OBJ_SPLIT", header("OBJ_SPLIT_MAX") + 1, 1'b1);
    expect_read("OBJ_SPLIT", header("OBJ_SPLIT_MAX"));
    expect_write("JET_SEED_THR", 32'd0, 1'b1);
    expect_write("JET_SEED_THR", ~header("JET_SEED_THR_MASK"), 1'b1);
    expect_read("JET_SEED_THR", 32'h444);
    expect_write("JET_HT_THR", header("JET_HT_THR_MASK"), 1'b0);
    expect_read("JET_HT_THR", header("JET_HT_THR_MASK"));
    expect_write("RATE_COUNT7", 32'd1, 1'b1);
    expect_write("PU_TOWER_THR", 32'd0, 1'b1);
    expect_write("PU_TOWER_THR", ~header("PU_TOWER_THR_MASK"), 1'b1);
    expect_read("PU_TOWER_THR", 32'h2AA);
    expect_write("PU_TOWER_THR", ~32'd0, 1'b0);
    expect_read("PU_TOWER_THR", header("PU_TOWER_THR_MASK"));
    expect_write("PU_RING_MASK", ~32'd0, 1'b0);
    expect_read("PU_RING_MASK", header("PU_RING_MASK_MASK"));
    expect_write("PU_EDGE6", ~32'd0, 1'b0);
    expect_read("PU_EDGE6", header("PU_EDGE_MASK"));
    expect_write("PU_OFFSET_23_7", ~32'd0, 1'b0);
    expect_read("PU_OFFSET_23_7", header("PU_OFFSET_MASK"));
    expect_write("PU_LAST", 32'd1, 1'b1);
    expect_read("PU_LAST", '0);
    expect_write("PU_EDGE7", 32'd1, 1'b1);
    expect_refusal(header("PU_EDGE7"), 1'b1, "read of the pileup hole after the edges not refused");
    expect_write("PU_OFFSET_24_0", 32'd1, 1'b1);
    expect_refusal(header("PU_OFFSET_24_0"), 1'b1, "read past the last pileup offset not refused");
    expect_write("COUNTER_CLEAR", 32'h7, 1'b0);

    // model register page holes and the read-only scrub record
    expect_write("MODEL_SCRUB_LAST", 32'd1, 1'b1);
    expect_write("MODEL1_SCRUB_LAST", 32'd1, 1'b1);
    for (int unsigned offset = 'h18; offset < 'h40; offset += 4) begin
      if (offset < 'h20 || offset >= 'h30) begin
        expect_refusal(16'(header("MODEL_STATUS") + offset), 1'b1,
                       $sformatf("read of the model page hole at 0x%04h not refused",
                                 header("MODEL_STATUS") + offset));
        expect_write_refusal(16'(header("MODEL_STATUS") + offset),
                             $sformatf("write of the model page hole at 0x%04h not refused",
                                       header("MODEL_STATUS") + offset));
      end
    end
    for (int unsigned offset = 'h10; offset < 'h40; offset += 4) begin
      if (offset < 'h20 || offset >= 'h30) begin
        expect_refusal(16'(header("MODEL1_STATUS") + offset), 1'b1,
                       $sformatf("read of the model page hole at 0x%04h not refused",
                                 header("MODEL1_STATUS") + offset));
        expect_write_refusal(16'(header("MODEL1_STATUS") + offset),
                             $sformatf("write of the model page hole at 0x%04h not refused",
                                       header("MODEL1_STATUS") + offset));
      end
    end

    // injections that name no copy, word, bit or state item
    expect_write("MODEL_INJECT", header("INJECT_WORD_0_000_0_3"), 1'b1);
    expect_write("MODEL_INJECT", header("INJECT_WORD_0_3E4_0_0"), 1'b1);
    expect_write("MODEL1_INJECT", header("INJECT_WORD_1_3FF_0_1"), 1'b1);
    expect_write("MODEL_INJECT", header("INJECT_WORD_0_000_21_0"), 1'b1);
    expect_write("MODEL_INJECT", header("INJECT_WORD_0_001_20_0"), 1'b1);
    expect_write("MODEL_INJECT", header("INJECT_WORD_0_3E3_18_0"), 1'b1);
    expect_write("MODEL_INJECT", header("INJECT_WORD_0_7FF_12_0"), 1'b1);
    expect_write("MODEL_INJECT", header("INJECT_STATE_7_0_0"), 1'b1);
    expect_write("MODEL_INJECT", header("INJECT_STATE_4_12_1"), 1'b1);
    expect_write("MODEL1_INJECT", header("INJECT_STATE_0_1_0"), 1'b1);
    expect_write("MODEL1_INJECT", header("INJECT_STATE_6_12_0"), 1'b1);
    expect_read("MODEL_SCRUB_COUNT", '0);
    expect_read("MODEL1_SCRUB_COUNT", '0);

    // monitor refusals
    expect_write("MON_WINDOW", 32'd11, 1'b1);
    expect_read("MON_WINDOW", 32'd10);
    expect_write("MON_LANE0", 32'd48, 1'b1);
    expect_read("MON_LANE0", 32'd47);
    expect_write("MON_SLOT_STATUS0", 32'd0, 1'b1);
    expect_write("MON_DATA1152", 32'd1, 1'b1);
    expect_refusal(header("MON_DATA1152"), 1'b1, "read past the slot window not refused");
    expect_refusal(header("MON_BASE") + 16'h0010, 1'b1, "read of the monitor hole at 0x8010 not refused");
    expect_refusal(header("MON_SLOT_STATUS10") + 16'h0004, 1'b1, "read past MON_SLOT_STATUS10 not refused");
    expect_write("MON_ARM", 32'd5, 1'b1);  // no slot named
    expect_write("MON_ARM", 32'd5 | (32'd1 << header("MON_ARM_SLOTS_SHIFT")), 1'b1);  // playback slot
    expect_write("MON_ARM", header("ORBIT_LEN_RESET") | (32'd1 << (header("MON_ARM_SLOTS_SHIFT") + 8)),
                 1'b1);  // crossing at ORBIT_LEN in force
    expect_read("MON_ARM", '0);

    // arm slots 2, 8 and 10 before timing runs, so they stay armed, then stop them
    value = 32'd5 | (32'h504 << header("MON_ARM_SLOTS_SHIFT"));
    expect_write("MON_ARM", value, 1'b0);
    expect_read("MON_ARM", value);
    expect_read("MON_SLOT_STATUS8", header("MON_SLOT_ARMED"));
    expect_read("MON_SLOT_STATUS10", header("MON_SLOT_ARMED"));
    expect_write("MON_LANE2", 32'd3, 1'b1);
    expect_write("MON_MODE", 32'h0000_00C7, 1'b1);
    expect_write("MON_WINDOW", 32'd8, 1'b0);
    expect_refusal(header("MON_DATA0"), 1'b1, "slot window read of an armed slot not refused");
    expect_write("STATUS", header("STATUS_ALL"), 1'b0);
    expect_write("IRQ_ENABLE", header("STATUS_CAPTURE_DONE"), 1'b0);
    run_accesses();
    check(!irq, "interrupt before the capture ended");
    expect_write("MON_STOP", 32'h504, 1'b0);
    expect_read("MON_SLOT_STATUS8", header("MON_SLOT_DONE"));
    expect_read("MON_SLOT_STATUS10", header("MON_SLOT_DONE"));
    expect_read("MON_SLOT_STATUS2", header("MON_SLOT_DONE"));
    expect_read("STATUS", header("STATUS_CAPTURE_DONE"));
    run_accesses();
    check(irq, "no interrupt for the ended capture");
    expect_refusal(header("MON_DATA0"), 1'b0, "slot window read of a stopped slot refused");
    expect_write("MON_LANE2", 32'd3, 1'b0);
    expect_read("MON_LANE2", 32'd3);
    expect_write("STATUS", header("STATUS_CAPTURE_DONE"), 1'b0);
    expect_read("STATUS", '0);
    expect_write("IRQ_ENABLE", '0, 1'b0);

    // a check of the loaded shadow fails against the wrong expected CRC
    expect_write("MODEL_CHECK", 32'd1, 1'b0);
    read_register("MODEL_STATUS", value, error);
    check(!error && value[3], $sformatf("check not busy after MODEL_CHECK, status 0x%08h", value));
    repeat (2100) @(posedge clk);
    read_register("MODEL_STATUS", value, error);
    check(!error && !value[3] && value[5] && !value[2],
          $sformatf("check did not end failed, status 0x%08h", value));
    read_register("STATUS", value, error);
    check(!error && value[7], $sformatf("STATUS 0x%08h lacks the seal failure", value));

    // scrub pointer of both stores, running, stopped and restarted
    foreach (scrub_names[i]) begin
      check_scrub_moves(scrub_names[i]);
      check_scrub_holds(scrub_names[i]);
    end

    // a state upset in ensemble 0 is corrected in the next cycle
    expect_write("STATUS", header("STATUS_MODEL_CORRECTED") | header("STATUS_MODEL_CORRECTED1"),
                 1'b0);
    expect_write("MODEL_INJECT", header("INJECT_STATE_5_0_2"), 1'b0);
    value = header("MODEL_STATE_SCRUB_ENABLE") | header("MODEL_SCRUB_LAST_STATE")
        | (32'd1 << (header("MODEL_SCRUB_LAST_COPIES_SHIFT") + 2));
    expect_read("MODEL_SCRUB_COUNT", 32'd1);
    expect_read("MODEL_SCRUB_LAST", value | header("MODEL_SCRUB_LAST_EVENT"));
    expect_read("MODEL_SCRUB_LAST", value);
    read_register("STATUS", value, error);
    check(!error && (value & header("STATUS_ALL") & ~header("STATUS_SEAL_FAIL"))
          == header("STATUS_MODEL_CORRECTED"),
          $sformatf("STATUS 0x%08h after the ensemble-0 correction", value));
    read_register("MODEL_SCRUB", value, error);
    check(!error && value[0], $sformatf("MODEL_SCRUB 0x%08h after the enable upset", value));

    // a word upset in the ensemble-1 shadow waits for its visit, and never reaches a read
    expect_write("MODEL1_INJECT", header("INJECT_WORD_1_3E3_17_0"), 1'b0);
    expect_read("MODEL1_WP3", 32'h1_0001);
    expect_write("IRQ_ENABLE", header("STATUS_MODEL_CORRECTED1"), 1'b0);
    run_accesses();
    repeat (header("MODEL_SCRUB_PASS_CYCLES") + 16) @(posedge clk);
    check(irq, "no interrupt for the ensemble-1 correction");
    value = 32'h3E3 | header("MODEL_SCRUB_LAST_BANK")
        | (32'd1 << header("MODEL_SCRUB_LAST_COPIES_SHIFT"));
    expect_read("MODEL1_SCRUB_COUNT", 32'd1);
    expect_read("MODEL1_SCRUB_LAST", value | header("MODEL_SCRUB_LAST_EVENT"));
    expect_read("MODEL1_WP3", 32'h1_0001);
    expect_read("MODEL_SCRUB_COUNT", 32'd1);
    expect_write("MODEL1_SCRUB_COUNT", 32'hFFFF_FFFF, 1'b0);
    expect_read("MODEL1_SCRUB_COUNT", '0);
    expect_read("MODEL1_SCRUB_LAST", value);
    expect_write("STATUS", header("STATUS_MODEL_CORRECTED") | header("STATUS_MODEL_CORRECTED1"),
                 1'b0);
    expect_write("IRQ_ENABLE", '0, 1'b0);
    run_accesses();
    check(!irq, "interrupt after the correction bits were cleared");

    run_accesses();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "register map checks failed");
    end
    $finish;
  end

  // BUS HOST PROCESS
  initial begin
    forever begin
      wait (host_busy);
      while (accesses.size() > 0) run_access(accesses.pop_front());
      host_busy = 1'b0;
    end
  end

endmodule
