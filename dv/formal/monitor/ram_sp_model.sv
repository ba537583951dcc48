// Proof model of the one-port RAM wrapper: it keeps no contents and returns any word after a read.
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

  (* anyseq *)logic [WIDTH-1:0] any_word;
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk) begin
    if (en && !we) begin
      rdata_q <= any_word;
    end
  end

  assign rdata = rdata_q;

  logic unused_port;
  assign unused_port = ^{addr, wdata};

endmodule
