// Memory port ownership of one monitoring slot.
module mzg_monitor_slot_sva
  import mzg_pkg::*;
#(
    localparam int unsigned ADDR_W  = $clog2(MON_DEPTH),
    localparam int unsigned COUNT_W = $clog2(MON_DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        1:0] state_i,        // slot internal
    input logic [        2:0] step_i,         // slot internal
    input logic [COUNT_W-1:0] count_i,        // slot internal
    input logic               play_mode_i,
    input logic               arm_i,
    input logic               play_arm_i,
    input logic               host_req_i,
    input logic               host_write_i,
    input logic [ ADDR_W-1:0] host_addr_i,
    input logic [ ADDR_W-1:0] play_addr_i,
    input logic               host_use_i,     // slot internal
    input logic               capture_use_i,  // slot internal
    input logic               play_use_i,     // slot internal
    input logic               starting_i,     // slot internal
    input logic               ram_en_i,
    input logic               ram_we_i,
    input logic [ ADDR_W-1:0] ram_addr_i
);

  // MON_SLOT_STATUS states and the slot's sequencing steps
  localparam logic [1:0] IDLE = 2'd0;
  localparam logic [1:0] CAPTURING = 2'd2;
  localparam logic [1:0] PLAYING = 2'd3;
  localparam logic [2:0] STEP_WRITE = 3'd2;
  localparam logic [2:0] STEP_PENDING = 3'd3;
  localparam logic [2:0] STEP_READ = 3'd4;
  localparam logic [2:0] STEP_DRAIN = 3'd5;

  // WHAT EACH STATE ALLOWS
  logic host_allowed;
  logic capture_allowed;
  logic play_allowed;
  logic one_user;
  logic port_owned;
  logic host_served;
  logic host_port;
  logic capture_port;
  logic play_port;
  logic capture_steps;
  logic play_steps;

  assign host_allowed = (state_i == IDLE) && !arm_i && !play_arm_i;
  assign capture_allowed = (state_i == CAPTURING) && (step_i == STEP_WRITE) && !play_mode_i &&
      (count_i < COUNT_W'(MON_DEPTH));
  assign play_allowed = play_mode_i && (play_addr_i < ADDR_W'(MON_DEPTH)) &&
      (((state_i == PLAYING) && ((step_i == STEP_PENDING) || (step_i == STEP_READ))) || starting_i);

  assign one_user = !(host_use_i && capture_use_i) && !(host_use_i && play_use_i) &&
      !(capture_use_i && play_use_i);
  assign port_owned = ram_en_i == (host_use_i || capture_use_i || play_use_i);
  assign host_served = !host_req_i || (host_allowed && host_use_i);
  assign host_port = !host_use_i || (host_allowed && (ram_we_i == host_write_i) &&
      (ram_addr_i == host_addr_i));
  assign capture_port = !capture_use_i || (capture_allowed && ram_we_i &&
      (ram_addr_i == count_i[ADDR_W-1:0]));
  assign play_port = !play_use_i || (play_allowed && !ram_we_i && (ram_addr_i == play_addr_i));
  assign capture_steps = (state_i != CAPTURING) || (!play_mode_i && (step_i <= STEP_WRITE) &&
      (count_i < COUNT_W'(MON_DEPTH)));
  assign play_steps = (state_i != PLAYING) || (play_mode_i && (step_i >= STEP_PENDING) &&
      (step_i <= STEP_DRAIN));

  // PREVIOUS CYCLE
  logic              past_ok_q;
  logic              play_use_q;
  logic              host_read_q;
  logic [ADDR_W-1:0] host_addr_q;
  logic              write_merged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_ok_q   <= 1'b0;
      play_use_q  <= 1'b0;
      host_read_q <= 1'b0;
      host_addr_q <= '0;
    end else begin
      past_ok_q   <= 1'b1;
      play_use_q  <= play_use_i;
      host_read_q <= host_req_i && !host_write_i;
      host_addr_q <= host_addr_i;
    end
  end

  // A window write is the second cycle of a read of the same word of the same slot
  assign write_merged = !(host_req_i && host_write_i) ||
      (past_ok_q && host_read_q && (host_addr_q == host_addr_i));

  // ASSERTIONS
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (one_user);
      assert (port_owned);
      assert (host_served);
      assert (host_port);
      assert (capture_port);
      assert (play_port);
      assert (write_merged);
      assert (capture_steps);
      assert (play_steps);
      if (past_ok_q && play_use_q) begin
        assert (state_i == PLAYING);
      end
    end
  end
`else
  int unsigned failures = 0;
  int unsigned host_count = 0;
  int unsigned capture_count = 0;
  int unsigned play_count = 0;
  int unsigned merge_count = 0;

  a_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) one_user)
  else begin
    failures++;
    $error("a_one_user");
  end

  a_port_owned :
  assert property (@(posedge clk) disable iff (!rst_n) port_owned)
  else begin
    failures++;
    $error("a_port_owned");
  end

  a_host_served :
  assert property (@(posedge clk) disable iff (!rst_n) host_req_i |-> host_allowed && host_use_i)
  else begin
    failures++;
    $error("a_host_served");
  end

  a_host_port :
  assert property (@(posedge clk) disable iff (!rst_n) host_use_i |-> host_port)
  else begin
    failures++;
    $error("a_host_port");
  end

  a_capture_port :
  assert property (@(posedge clk) disable iff (!rst_n) capture_use_i |-> capture_port)
  else begin
    failures++;
    $error("a_capture_port");
  end

  a_play_port :
  assert property (@(posedge clk) disable iff (!rst_n) play_use_i |-> play_port)
  else begin
    failures++;
    $error("a_play_port");
  end

  a_write_merged :
  assert property (@(posedge clk) disable iff (!rst_n) host_req_i && host_write_i |-> $past(
      host_req_i && !host_write_i
  ) && $stable(
      host_addr_i
  ))
  else begin
    failures++;
    $error("a_write_merged");
  end

  a_capture_steps :
  assert property (@(posedge clk) disable iff (!rst_n) (state_i == CAPTURING) |-> capture_steps)
  else begin
    failures++;
    $error("a_capture_steps");
  end

  a_play_steps :
  assert property (@(posedge clk) disable iff (!rst_n) (state_i == PLAYING) |-> play_steps)
  else begin
    failures++;
    $error("a_play_steps");
  end

  a_play_then_playing :
  assert property (@(posedge clk) disable iff (!rst_n) play_use_i |=> (state_i == PLAYING))
  else begin
    failures++;
    $error("a_play_then_playing");
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      host_count    <= host_count + 32'(host_use_i);
      capture_count <= capture_count + 32'(capture_use_i);
      play_count    <= play_count + 32'(play_use_i);
      merge_count   <= merge_count + 32'(host_req_i && host_write_i);
    end
  end
`endif

endmodule
