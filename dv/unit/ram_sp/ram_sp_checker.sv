// Random traffic on one RAM wrapper instance against an array model.
module ram_sp_checker #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 16,
    parameter int unsigned OPS   = 4000
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  mzg_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model  [DEPTH];
  logic             written[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int b = 0; b < WIDTH; b += 32) word = (word << 32) | WIDTH'($urandom);
    return word;
  endfunction

  task automatic write_word(int unsigned a, logic [WIDTH-1:0] d);
    @(negedge clk);
    en         = 1'b1;
    we         = 1'b1;
    addr       = ADDR_W'(a);
    wdata      = d;
    model[a]   = d;
    written[a] = 1'b1;
  endtask

  // A read is checked at the negedge after the edge that returns it
  task automatic read_word(int unsigned a);
    @(negedge clk);
    en    = 1'b1;
    we    = 1'b0;
    addr  = ADDR_W'(a);
    wdata = random_word();
    fork
      begin
        logic [WIDTH-1:0] want;
        want = model[a];
        @(negedge clk);
        if (rdata !== want) begin
          failed++;
          $error("RAM %0dx%0d address %0d: expected %h, seen %h", DEPTH, WIDTH, a, want, rdata);
        end else begin
          passed++;
        end
      end
    join_none
  endtask

  task automatic idle();
    @(negedge clk);
    en    = 1'b0;
    we    = 1'($urandom);
    addr  = ADDR_W'($urandom_range(DEPTH - 1));
    wdata = random_word();
  endtask

  initial begin
    done   = 1'b0;
    passed = 0;
    failed = 0;
    en     = 1'b0;
    we     = 1'b0;
    addr   = '0;
    wdata  = '0;
    foreach (written[a]) written[a] = 1'b0;

    // Every address written, then read back in order
    for (int unsigned a = 0; a < DEPTH; a++) write_word(a, random_word());
    for (int unsigned a = 0; a < DEPTH; a++) read_word(a);

    // Write then read of the same address, back to back
    for (int i = 0; i < 64; i++) begin
      int unsigned a;
      a = $urandom_range(DEPTH - 1);
      write_word(a, random_word());
      read_word(a);
    end

    // Random traffic with idle cycles
    for (int i = 0; i < OPS; i++) begin
      int unsigned a;
      a = $urandom_range(DEPTH - 1);
      case ($urandom_range(
          2
      ))
        0: write_word(a, random_word());
        1: read_word(a);
        default: idle();
      endcase
    end
    idle();
    idle();
    done = 1'b1;
  end

endmodule
