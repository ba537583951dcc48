// Testbench of the RAM wrapper in flops, in one macro and in a two-by-two macro array.
module tb_ram_sp;

  localparam longint WATCHDOG_CYCLES = 100000;

  logic clk;
  logic [2:0] done;
  int passed[3];
  int failed[3];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  ram_sp_checker #(
      .DEPTH(64),
      .WIDTH(16)
  ) u_flops (
      .clk   (clk),
      .done  (done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

  ram_sp_checker #(
      .DEPTH(1152),
      .WIDTH(34)
  ) u_macro (
      .clk   (clk),
      .done  (done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );

  ram_sp_checker #(
      .DEPTH(3000),
      .WIDTH(50)
  ) u_array (
      .clk   (clk),
      .done  (done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles without finishing", WATCHDOG_CYCLES);
  end

  initial begin
    int total_passed;
    int total_failed;
    wait (done == '1);
    total_passed = passed[0] + passed[1] + passed[2];
    total_failed = failed[0] + failed[1] + failed[2];
    if (total_passed == 0) total_failed++;
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "RAM wrapper bench failed");
    $finish;
  end

endmodule
