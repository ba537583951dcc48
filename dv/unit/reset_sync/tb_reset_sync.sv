// Testbench of the reset synchronizer: immediate assertion, release on the second edge.
module tb_reset_sync;

  localparam int unsigned RELEASE_EDGES = 2;

  logic clk;
  logic rst_n_i;
  logic rst_n_o;
  int   passed;
  int   failed;

  mzg_reset_sync dut (
      .clk    (clk),
      .rst_n_i(rst_n_i),
      .rst_n_o(rst_n_o)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (10000) @(posedge clk);
    $fatal(1, "watchdog: 10000 cycles without finishing");
  end

  task automatic expect_level(logic want, string what);
    if (rst_n_o !== want) begin
      failed++;
      $error("%s: rst_n_o is %b, expected %b", what, rst_n_o, want);
    end else begin
      passed++;
    end
  endtask

  // Reset asserted and released at points of the period away from the clock edge
  task automatic pulse(int unsigned assert_offset, int unsigned release_offset,
                       int unsigned low_cycles);
    @(posedge clk);
    #(assert_offset);
    rst_n_i = 1'b0;
    #1;
    expect_level(1'b0, "assertion without a clock edge");
    repeat (low_cycles) @(posedge clk);
    #(release_offset);
    rst_n_i = 1'b1;
    for (int edge_count = 1; edge_count <= RELEASE_EDGES + 2; edge_count++) begin
      @(posedge clk);
      #1;
      expect_level(edge_count >= RELEASE_EDGES, $sformatf("edge %0d after release", edge_count));
    end
  endtask

  initial begin
    passed  = 0;
    failed  = 0;
    // The reset falls after time zero so that its edge reaches flops started in any state
    rst_n_i = 1'b1;
    #1 rst_n_i = 1'b0;
    #1;
    expect_level(1'b0, "power-up");
    repeat (3) @(posedge clk);
    #2 rst_n_i = 1'b1;
    for (int edge_count = 1; edge_count <= RELEASE_EDGES + 1; edge_count++) begin
      @(posedge clk);
      #1;
      expect_level(edge_count >= RELEASE_EDGES, $sformatf("first release, edge %0d", edge_count));
    end
    for (int i = 0; i < 50; i++) begin
      pulse($urandom_range(1, 3), $urandom_range(1, 5), $urandom_range(0, 4));
    end

    // A glitch shorter than a period still resets and is released late
    @(negedge clk);
    rst_n_i = 1'b0;
    #2 rst_n_i = 1'b1;
    #1 expect_level(1'b0, "after a short glitch");
    @(posedge clk);
    #1 expect_level(1'b0, "edge 1 after a short glitch");
    @(posedge clk);
    #1 expect_level(1'b1, "edge 2 after a short glitch");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "reset synchronizer bench failed");
    $finish;
  end

endmodule
