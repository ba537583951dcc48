// Slot window and shared playback address of the monitoring block.
module mzg_monitor_sva
  import mzg_pkg::*;
#(
    localparam int unsigned ADDR_W     = $clog2(MON_DEPTH),
    localparam int unsigned SLOT_SEL_W = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  merge_i,       // monitor internal, second cycle of a window access
    input logic                  host_read_i,   // monitor internal
    input logic [SLOT_SEL_W-1:0] window_i,      // monitor internal
    input logic [ MON_SLOTS-1:0] host_req_i,    // monitor internal
    input logic [ MON_SLOTS-1:0] begin_read_i,  // monitor internal
    input logic [ MON_SLOTS-1:0] play_read_i,   // monitor internal
    input logic [    ADDR_W-1:0] play_addr_i    // monitor internal
);

  logic one_slot;
  logic one_session;
  logic address_range;

  assign one_slot = (host_req_i & (host_req_i - 1'b1)) == '0;
  assign one_session = (begin_read_i == '0) || ((play_read_i & ~begin_read_i) == '0);
  assign address_range = (play_read_i == '0) || (play_addr_i < ADDR_W'(MON_DEPTH));

  // PREVIOUS CYCLE
  logic                  past_ok_q;
  logic                  host_read_q;
  logic [SLOT_SEL_W-1:0] window_q;
  logic                  merge_paired;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_ok_q   <= 1'b0;
      host_read_q <= 1'b0;
      window_q    <= '0;
    end else begin
      past_ok_q   <= 1'b1;
      host_read_q <= host_read_i;
      window_q    <= window_i;
    end
  end

  // Every window read is followed by exactly one merge cycle on the same slot
  assign merge_paired = !past_ok_q || ((merge_i == host_read_q) &&
      (!merge_i || (window_i == window_q)));

  // ASSERTIONS
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (one_slot);
      assert (one_session);
      assert (address_range);
      assert (merge_paired);
    end
  end
`else
  int unsigned failures = 0;
  int unsigned begin_count = 0;
  int unsigned window_count = 0;

  a_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(host_req_i))
  else begin
    failures++;
    $error("a_one_slot");
  end

  a_one_session :
  assert property (@(posedge clk) disable iff (!rst_n)
      (begin_read_i != '0) |-> (play_read_i & ~begin_read_i) == '0)
  else begin
    failures++;
    $error("a_one_session");
  end

  a_address_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (play_read_i != '0) |-> play_addr_i < ADDR_W'(MON_DEPTH))
  else begin
    failures++;
    $error("a_address_range");
  end

  a_merge_paired :
  assert property (@(posedge clk) disable iff (!rst_n) host_read_i |=> merge_i && $stable(window_i))
  else begin
    failures++;
    $error("a_merge_paired");
  end

  a_merge_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) merge_i |-> past_ok_q && host_read_q)
  else begin
    failures++;
    $error("a_merge_after_read");
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      begin_count  <= begin_count + 32'(begin_read_i != '0);
      window_count <= window_count + 32'(host_read_i);
    end
  end
`endif

endmodule
