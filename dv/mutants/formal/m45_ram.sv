// Slot memory for the m45 miter: every copy reads the one word the miter offers in that cycle.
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

  // Both copies drive their ports alike (the miter asserts it), so a real memory would answer
  // both alike. Any word in every cycle covers whatever it holds.
  assign rdata = WIDTH'(m45_miter.read_word);

  logic unused_port;
  assign unused_port = ^{clk, en, we, addr, wdata};

endmodule
