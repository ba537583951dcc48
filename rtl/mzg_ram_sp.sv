// One-port RAM wrapper, flops up to 4096 bits and ASAP7 2048x39 macros above.
module mzg_ram_sp #(
    parameter int unsigned DEPTH  = 1152,
    parameter int unsigned WIDTH  = 34,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACRO_DEPTH = 2048;
  localparam int unsigned MACRO_WIDTH = 39;
  localparam int unsigned MACRO_ADDR_W = 11;

  // rdata is defined only in the cycle after a read (en with we low).
  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem_q[addr] <= wdata;
        end else begin
          rdata_q <= mem_q[addr];
        end
      end
    end

    assign rdata = rdata_q;

  end else begin : g_macros
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [       ROW_W-1:0] row;
    logic [       ROW_W-1:0] read_row_q;
    logic [    PADDED_W-1:0] padded_wdata;
    logic [    PADDED_W-1:0] row_rdata    [ROWS];

    // ADDRESS SPLIT
    if (ROWS > 1) begin : g_rows
      assign row        = ROW_W'(addr >> MACRO_ADDR_W);
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
    end else begin : g_one_row
      logic unused_row;
      assign row = '0;

      always_comb begin
        macro_addr             = '0;
        macro_addr[ADDR_W-1:0] = addr;
      end

      assign unused_row = ^read_row_q;
    end

    assign padded_wdata = PADDED_W'(wdata);

    // MACRO ARRAY
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeram7_2048x39 u_macro (
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .addr_in(macro_addr),
            .we_in  (we),
            .wd_in  (padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .clk    (clk),
            .ce_in  (en && (row == ROW_W'(unsigned'(r))))
        );
      end
    end

    // READ SELECT
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row_q <= row;
      end
    end

    if (PADDED_W > WIDTH) begin : g_pad
      logic unused_pad;
      always_comb begin
        unused_pad = 1'b0;
        for (int unsigned r = 0; r < ROWS; r++) begin
          unused_pad ^= ^row_rdata[r][PADDED_W-1:WIDTH];
        end
      end
    end

    always_comb begin
      rdata = '0;
      for (int unsigned r = 0; r < ROWS; r++) begin
        if (read_row_q == ROW_W'(r)) begin
          rdata = row_rdata[r][WIDTH-1:0];
        end
      end
    end
  end

  // ASSERTIONS
  a_known_enable :
  assert property (@(posedge clk) !$isunknown(en))
  else $error("RAM enable unknown");

  a_known_access :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}))
  else $error("RAM write enable or address unknown");

  a_address_range :
  assert property (@(posedge clk) en |-> ({1'b0, addr} < (ADDR_W + 1)'(DEPTH)))
  else $error("RAM address %0d beyond depth %0d", addr, DEPTH);

endmodule
