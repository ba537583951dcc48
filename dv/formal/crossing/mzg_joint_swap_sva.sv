// Joint swap properties of the two model stores and their sorted lists.
module mzg_joint_swap_sva
  import mzg_pkg::*;
#(
    parameter bit ASSERT_ON = 1'b1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic        [NUM_ENSEMBLES-1:0] swap_ready_i,   // store output
    input logic        [NUM_ENSEMBLES-1:0] cancel_ready_i, // store output
    input logic        [NUM_ENSEMBLES-1:0] swap_arm_i,     // swap unit output
    input logic        [NUM_ENSEMBLES-1:0] swap_cancel_i,  // swap unit output
    input logic        [NUM_ENSEMBLES-1:0] swap_fired_i,   // store output
    input logic        [NUM_ENSEMBLES-1:0] bank_sel_i,     // store output
    input logic        [NUM_ENSEMBLES-1:0] pending_i,      // store internal
    input logic        [        TAG_W-1:0] target_i[NUM_ENSEMBLES],  // store internal
    input mzg_sorted_t                     sorted_i[NUM_ENSEMBLES]
);

  // A swap that armed both stores in one cycle stays joint until it fires or a store is cancelled
  logic joint_q;
  logic armed_both;

  assign armed_both = &swap_arm_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      joint_q <= 1'b0;
    end else if (armed_both) begin
      joint_q <= 1'b1;
    end else if ((|swap_cancel_i) || (|swap_fired_i)) begin
      joint_q <= 1'b0;
    end
  end

  logic arm_ok;
  logic cancel_ok;
  logic joint_fire_ok;
  logic joint_state_ok;
  logic lists_ok;

  assign arm_ok = (swap_arm_i & ~swap_ready_i) == '0;
  assign cancel_ok = (swap_cancel_i & ~cancel_ready_i) == '0;
  assign joint_fire_ok = !joint_q || (swap_fired_i[0] == swap_fired_i[1]);

  // A joint swap can wait an orbit, longer than any proof depth, so the stores' own swap
  // state is held equal while it waits. Both fire from that state on the same crossing input.
  assign joint_state_ok = !joint_q ||
      ((pending_i[0] == pending_i[1]) && (target_i[0] == target_i[1]));
  assign lists_ok = (sorted_i[0].valid == sorted_i[1].valid) &&
      (!sorted_i[0].valid || (sorted_i[0].tag == sorted_i[1].tag));

  // ASSERTIONS
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n && ASSERT_ON) begin
      assert (arm_ok);
      assert (cancel_ok);
      assert (joint_fire_ok);
      assert (joint_state_ok);
      assert (lists_ok);
    end
  end
`else
  int unsigned failures = 0;
  int unsigned joint_fires = 0;

  a_arm_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (swap_arm_i & ~swap_ready_i) == '0)
  else begin
    failures++;
    $error("a_arm_when_ready: arm %b, ready %b", swap_arm_i, swap_ready_i);
  end

  a_cancel_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (swap_cancel_i & ~cancel_ready_i) == '0)
  else begin
    failures++;
    $error("a_cancel_when_ready: cancel %b, ready %b", swap_cancel_i, cancel_ready_i);
  end

  a_joint_fire :
  assert property (@(posedge clk) disable iff (!rst_n)
      joint_q |-> swap_fired_i[0] == swap_fired_i[1])
  else begin
    failures++;
    $error("a_joint_fire: fired %b, bank select %b", swap_fired_i, bank_sel_i);
  end

  a_joint_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      joint_q |-> pending_i[0] == pending_i[1] && target_i[0] == target_i[1])
  else begin
    failures++;
    $error("a_joint_state: pending %b, targets %0d and %0d", pending_i, target_i[0], target_i[1]);
  end

  a_lists_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      sorted_i[0].valid == sorted_i[1].valid &&
      (sorted_i[0].valid -> sorted_i[0].tag == sorted_i[1].tag))
  else begin
    failures++;
    $error("a_lists_together: crossings %0d and %0d", sorted_i[0].tag, sorted_i[1].tag);
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      joint_fires <= joint_fires + 32'(joint_q && (&swap_fired_i));
    end
  end
`endif

endmodule
