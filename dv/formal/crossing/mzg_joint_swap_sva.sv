// Joint swap properties of the two model stores and their sorted lists.
module mzg_joint_swap_sva
  import mzg_pkg::*;
#(
    parameter bit ASSERT_ON = 1'b1,  // swap properties asserted in a proof
    parameter bit LISTS_ON = 1'b1,  // list property asserted in a proof
    localparam int unsigned READ_STEPS = 5  // the store's read mux steps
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
    input logic        [NUM_ENSEMBLES-1:0] check_busy_i,   // store internal
    input logic        [NUM_ENSEMBLES-1:0] sealed_i,       // store internal
    input logic        [NUM_ENSEMBLES-1:0] scan_issue_i,   // store internal
    input logic        [ READ_STEPS-1:0]   step_last_i[NUM_ENSEMBLES],  // store internal
    input logic        [ READ_STEPS-1:0]   step_scan_i[NUM_ENSEMBLES],  // store internal, scan words
    input logic        [              1:0] bus_state_i[NUM_ENSEMBLES],  // store internal
    input logic        [              1:0] window_state_i, // swap unit internal
    input logic        [NUM_ENSEMBLES-1:0] forward_i,      // swap unit internal, store requests
    input mzg_sorted_t                     sorted_i[NUM_ENSEMBLES]
);

  // State codes of the store's bus and the swap unit's window, in the order of their enumerations
  localparam logic [1:0] BUS_IDLE = 2'd0;
  localparam logic [1:0] BUS_DONE = 2'd2;
  localparam logic [1:0] WINDOW_STORE = 2'd1;
  localparam logic [1:0] WINDOW_DONE = 2'd3;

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
  logic joint_pending_ok;
  logic lists_ok;

  assign arm_ok = (swap_arm_i & ~swap_ready_i) == '0;
  assign cancel_ok = (swap_cancel_i & ~cancel_ready_i) == '0;
  assign joint_fire_ok = !joint_q || (swap_fired_i[0] == swap_fired_i[1]);

  // A joint swap can wait an orbit, longer than any proof depth, so the stores' own swap
  // state is held equal while it waits. Both fire from that state on the same crossing input.
  assign joint_state_ok = !joint_q ||
      ((pending_i[0] == pending_i[1]) && (target_i[0] == target_i[1]));
  // While a joint swap waits, both stores hold it pending. The only exception is the cycle after
  // an arm that fired at once, in which both stores report the fire. Without this rule a start
  // state with the joint flag set and nothing pending lets a later single arm fire one store.
  assign joint_pending_ok = !joint_q || (&pending_i) || (&swap_fired_i);
  // SWAP STATE INVARIANTS
  // Reset reaches none of the states these exclude, and each of them breaks the proof of the
  // joint properties if it is allowed at the start of an induction. A sealed shadow under a
  // running check would unseal between the swap unit's decision and its pulse, and so would a
  // scan ending without a check or a store access taken while the swap unit decides.
  logic store_state_ok;
  logic window_state_ok;

  always_comb begin
    store_state_ok = 1'b1;
    for (int e = 0; e < NUM_ENSEMBLES; e++) begin
      if (check_busy_i[e] && (sealed_i[e] || pending_i[e])) begin
        store_state_ok = 1'b0;
      end
      // The last word of a scan is in the read steps exactly once, and only after it was issued
      if ((step_last_i[e] & ~step_scan_i[e]) != '0) begin
        store_state_ok = 1'b0;
      end
      if (check_busy_i[e] && !scan_issue_i[e]) begin
        if ((step_last_i[e] == '0) || ((step_last_i[e] & (step_last_i[e] - 1'b1)) != '0)) begin
          store_state_ok = 1'b0;
        end
      end else if (step_last_i[e] != '0) begin
        store_state_ok = 1'b0;
      end
      if (scan_issue_i[e] && !check_busy_i[e]) begin
        store_state_ok = 1'b0;
      end
      if ((bus_state_i[e] > BUS_DONE) || ((bus_state_i[e] != BUS_IDLE) && !forward_i[e])) begin
        store_state_ok = 1'b0;
      end
    end
  end

  assign window_state_ok = ((window_state_i == WINDOW_STORE) == (forward_i != '0)) &&
      ((forward_i & (forward_i - 1'b1)) == '0) &&
      (((swap_arm_i == '0) && (swap_cancel_i == '0)) || (window_state_i == WINDOW_DONE));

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
      assert (joint_pending_ok);
      assert (store_state_ok);
      assert (window_state_ok);
    end
    if (rst_n && LISTS_ON) begin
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

  a_joint_pending :
  assert property (@(posedge clk) disable iff (!rst_n) joint_q |-> (&pending_i) || (&swap_fired_i))
  else begin
    failures++;
    $error("a_joint_pending: pending %b, fired %b", pending_i, swap_fired_i);
  end

  a_store_state :
  assert property (@(posedge clk) disable iff (!rst_n) store_state_ok)
  else begin
    failures++;
    $error("a_store_state: check busy %b, sealed %b, pending %b, scan issue %b, forward %b",
           check_busy_i, sealed_i, pending_i, scan_issue_i, forward_i);
  end

  a_window_state :
  assert property (@(posedge clk) disable iff (!rst_n) window_state_ok)
  else begin
    failures++;
    $error("a_window_state: state %0d, forward %b, arm %b, cancel %b", window_state_i, forward_i,
           swap_arm_i, swap_cancel_i);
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
