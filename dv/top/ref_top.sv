module mzg_top_ref
  import mzg_pkg::*;
  import mzg_ref_pkg::*;
  import mzg_ref_chip_pkg::*;
  import mzg_ref_monitor_pkg::*;
#(
  parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic [NUM_LANES-1:0]                link_valid_i,
  input  logic [NUM_LANES-1:0]                link_sof_i,
  input  logic [NUM_LANES-1:0][LANE_W-1:0]    link_data_i,
  input  logic                                fc_valid_i,
  input  logic [1:0]                          fc_code_i,
  output logic [REF_OUT_LANES-1:0]            out_valid_o,
  output logic [REF_OUT_LANES-1:0]            out_sof_o,
  output logic [REF_OUT_LANES-1:0][LANE_W-1:0] out_data_o,
  input  logic [15:0]                         paddr_i,
  input  logic                                psel_i,
  input  logic                                penable_i,
  input  logic                                pwrite_i,
  input  logic [31:0]                         pwdata_i,
  input  logic [3:0]                          pstrb_i,
  input  logic [2:0]                          pprot_i,
  output logic [31:0]                         prdata_o,
  output logic                                pready_o,
  output logic                                pslverr_o,
  output logic                                irq_o
);

  // Cycles a window waits before its unit is modelled to answer
  localparam int MODEL_WAIT = 1;
  localparam int SLOT_WAIT  = 1;

  mzg_ref_chip    chip;
  mzg_ref_monitor monitor;
  int             wait_count;
  bit             answered;     // a window access was made, its PREADY follows
  bit [31:0]      answer_rdata;
  bit             answer_err;

  // A slot-window access to a slot that is not idle is refused as early as a monitoring register
  function automatic int window_wait(logic [15:0] addr);
    if ((addr >= 16'h4000 && addr < 16'h8000) || (addr >= 16'hA000 && addr < 16'hC000)) return MODEL_WAIT;
    if (addr >= 16'(A_MON_DATA) && addr < 16'(A_MON_END) && !monitor.active(monitor.window)) return SLOT_WAIT;
    return 0;
  endfunction

  // WINDOW TIMING OF THE BLOCK
  // The wrapper counts a frame two cycles after its word-8 slot x, once no flush can drop it,
  // and reads the store as it stands when the access is made. The block holds a counted frame
  // from x+5 on, and both windows return the value held two cycles before the read completes,
  // so the counters are kept here with the increments delayed, and a store status read takes
  // the store of the cycle before the access.
  localparam int COUNT_DELAY = 2;
  localparam int COUNT_MAX   = 65535;

  int        block_count[REF_LANES][5];     // LANE_ERR_COUNT as the block holds it
  int        wrapper_count[REF_LANES][5];   // the wrapper's counters after the last step
  bit [4:0]  count_line[COUNT_DELAY][REF_LANES];
  bit [4:0]  count_due[REF_LANES];

  function automatic void count_reset();
    for (int l = 0; l < REF_LANES; l++) begin
      for (int c = 0; c < 5; c++) begin
        block_count[l][c] = 0;
        wrapper_count[l][c] = 0;
      end
      for (int i = 0; i < COUNT_DELAY; i++) count_line[i][l] = '0;
      count_due[l] = '0;
    end
  endfunction

  // After the step: the frames the wrapper counted now enter the delay line
  function automatic void count_step();
    for (int l = 0; l < REF_LANES; l++) begin
      count_due[l] = count_line[COUNT_DELAY-1][l];
      for (int i = COUNT_DELAY - 1; i > 0; i--) count_line[i][l] = count_line[i-1][l];
      for (int c = 0; c < 5; c++) count_line[0][l][c] = chip.class_count[l][c] != wrapper_count[l][c];
    end
  endfunction

  // At the end of the cycle, after any COUNTER_CLEAR: an increment in the cycle of a clear
  // counts after it
  function automatic void count_commit(bit clear);
    for (int l = 0; l < REF_LANES; l++)
      for (int c = 0; c < 5; c++) begin
        if (clear) block_count[l][c] = 0;
        if (count_due[l][c] && block_count[l][c] < COUNT_MAX) block_count[l][c]++;
        wrapper_count[l][c] = chip.class_count[l][c];
      end
  endfunction

  function automatic bit [31:0] window_read(logic [15:0] addr, bit [31:0] rdata);
    int index;
    if (addr >= 16'(A_LANE_ERR) && addr < 16'(A_PU_EDGE)) begin
      index = int'(addr - 16'(A_LANE_ERR)) / 4;
      return 32'(block_count[index / 8][index % 8]);
    end
    if (addr == 16'(A_MODEL_STATUS)) return chip.stores[0].status_word(chip.cycle - 1);
    if (addr == 16'(A_MODEL1_STATUS)) return chip.stores[1].status_word(chip.cycle - 1);
    return rdata;
  endfunction

  initial begin
    chip = new(1'b0);
    monitor = new(chip);
    chip.mon = monitor;
  end

  // CYCLE MODEL
  always @(posedge clk or negedge rst_n) begin
    bit [31:0] data[REF_LANES];
    bit [31:0] rdata;
    bit        err;
    bit        holding;
    bit        bin_edge;
    bit        pu_edge;
    bit        pu_last;
    int        index;
    bit        file_access;
    bit        file_err;
    bit [31:0] file_rdata;
    if (!rst_n) begin
      chip.hard_reset();
      out_valid_o <= '0;
      out_sof_o   <= '0;
      out_data_o  <= '0;
      prdata_o    <= '0;
      pready_o    <= 1'b0;
      pslverr_o   <= 1'b0;
      irq_o       <= 1'b0;
      wait_count  <= 0;
      answered = 1'b0;
      count_reset();
    end else begin
      holding = chip.reset_hold > 0;
      for (int l = 0; l < REF_LANES; l++) data[l] = link_data_i[l];

      // A register of the register file answers in the first access cycle. A read returns the
      // value held in the setup cycle, so it is made before that cycle's step, and a write
      // takes effect in the access cycle, so it is made after the step.
      file_access = !holding && psel_i && !pready_o && !answered && paddr_i < 16'h1000;
      if (file_access && !pwrite_i) file_err = chip.access(1'b0, 32'(paddr_i), pwdata_i, pstrb_i, file_rdata);
      chip.step(rst_n, link_valid_i, link_sof_i, data, fc_valid_i, fc_code_i);
      count_step();
      if (file_access && pwrite_i) begin
        file_err = chip.access(1'b1, 32'(paddr_i), pwdata_i, pstrb_i, file_rdata);
        file_rdata = '0;
      end

      // A window access is made after the step of the cycle its unit answers in, so it takes
      // effect in the next cycle, and PREADY follows one cycle later because the register file
      // registers the answer.
      if (holding) begin
        pready_o <= 1'b0;
      end else if (file_access) begin
        prdata_o  <= file_rdata;
        pslverr_o <= file_err;
        pready_o  <= 1'b1;
      end else if (answered) begin
        prdata_o  <= answer_rdata;
        pslverr_o <= answer_err;
        pready_o  <= 1'b1;
        answered = 1'b0;
      end else if (psel_i && penable_i && !pready_o) begin
        if (wait_count < window_wait(paddr_i)) begin
          wait_count <= wait_count + 1;
        end else if (pwrite_i && pstrb_i == 4'hF && paddr_i >= 16'h1000 && paddr_i < 16'h2000 &&
                     chip.calib_holding() && chip.calib_decode(32'(paddr_i), bin_edge, index)) begin
          // wait until the model applies the held entry
        end else if (pwrite_i && pstrb_i == 4'hF && paddr_i[1:0] == 2'b00 && paddr_i >= 16'(A_PU_EDGE) &&
                     paddr_i < 16'(A_PU_END) && chip.pu_holding_full() &&
                     chip.pileup_decode(32'(paddr_i), pu_edge, index, pu_last) && !pu_last) begin
          // the same for the pileup holding entry
        end else begin
          err = chip.access(pwrite_i, 32'(paddr_i), pwdata_i, pstrb_i, rdata);
          wait_count <= 0;
          answered = 1'b1;
          answer_rdata = (pwrite_i || err) ? 32'h0 : window_read(paddr_i, rdata);
          answer_err = err;
        end
      end else begin
        pready_o  <= 1'b0;
        pslverr_o <= 1'b0;
      end
      count_commit(file_access && pwrite_i && !file_err && paddr_i == 16'(A_COUNTER_CLEAR) && pwdata_i[0]);

      for (int i = 0; i < REF_OUT_LANES; i++) begin
        out_valid_o[i] <= chip.out_valid[i];
        out_sof_o[i]   <= chip.out_sof[i];
        out_data_o[i]  <= chip.out_data[i];
      end
      irq_o <= chip.irq();
    end
  end

  // pprot is ignored by the block
  logic unused_prot;
  assign unused_prot = ^pprot_i;

endmodule
