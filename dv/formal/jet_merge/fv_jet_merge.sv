// Proof wrapper of the jet merge with three lanes, two arrivals and a list of three.
module fv_jet_merge #(
    localparam int unsigned LANE_COUNT = 3,
    localparam int unsigned ARRIVAL_COUNT = 2,
    localparam int unsigned LIST_LEN = 3,
    localparam int unsigned ENTRY_W = 4
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               flush,
    input logic                               batch_valid,
    input logic                               batch_first,
    input logic                               batch_last,
    input logic [LANE_COUNT-1:0][ENTRY_W-1:0] lane,
    input logic [   ENTRY_W-1:0]              watch
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned MAX_BATCHES = 4;  // a crossing in the proof
  localparam int unsigned MAX_JETS = ARRIVAL_COUNT * MAX_BATCHES;

  typedef logic [ENTRY_W-1:0] entry_t;

  entry_t lane_in[LANE_COUNT];
  entry_t list   [  LIST_LEN];
  logic   done;

  logic [LIST_LEN-1:0][ENTRY_W-1:0] list_packed;

  always_comb begin
    for (int j = 0; j < int'(LANE_COUNT); j++) begin
      lane_in[j] = lane[j];
    end
    for (int i = 0; i < int'(LIST_LEN); i++) begin
      list_packed[i] = list[i];
    end
  end

  mzg_jet_merge #(
      .LANE_COUNT   (LANE_COUNT),
      .ARRIVAL_COUNT(ARRIVAL_COUNT),
      .LIST_LEN     (LIST_LEN),
      .entry_t      (entry_t)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush_i      (flush),
      .batch_valid_i(batch_valid),
      .batch_first_i(batch_first),
      .batch_last_i (batch_last),
      .lane_i       (lane_in),
      .done_o       (done),
      .list_o       (list)
  );

  mzg_jet_merge_sva #(
      .LANE_COUNT(LANE_COUNT),
      .LIST_LEN  (LIST_LEN),
      .ENTRY_W   (ENTRY_W)
  ) u_sva (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush_i      (flush),
      .batch_valid_i(batch_valid),
      .batch_first_i(batch_first),
      .batch_last_i (batch_last),
      .lane_i       (lane),
      .watch_i      (watch),
      .done_i       (done),
      .list_i       (list_packed)
  );

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init_q);
  end

  // ENVIRONMENT
  // One watch for the whole trace, which the solver may choose freely. Batches of a crossing
  // begin with a first batch and end with a last one, and hold no more jets than arrivals.
  logic [ENTRY_W-1:0] watch_q;
  logic               in_crossing_q;
  logic [COUNT_W-1:0] batches_q;
  logic [COUNT_W-1:0] lane_jets;

  always_ff @(posedge clk) begin
    watch_q <= watch;
    if (init_q) begin
      in_crossing_q <= 1'b0;
      batches_q     <= '0;
    end else if (batch_valid) begin
      in_crossing_q <= !batch_last;
      batches_q     <= batch_last ? '0 : (batch_first ? 8'd1 : batches_q + 1'b1);
    end
  end

  always_comb begin
    lane_jets = '0;
    for (int j = 0; j < int'(LANE_COUNT); j++) begin
      lane_jets = lane_jets + COUNT_W'(lane[j] != '0);
    end
  end

  always_comb begin
    assume (!flush);
    if (!init_q) begin
      assume (watch == watch_q);
    end
    if (!rst_n) begin
      assume (!batch_valid);
    end
    if (batch_valid) begin
      assume (lane_jets <= COUNT_W'(ARRIVAL_COUNT));
      assume (batch_first == !in_crossing_q);
      assume (batch_last || (batches_q < COUNT_W'(MAX_BATCHES - 1)));
    end
  end

  // INDUCTION HELPERS
  // Each stage of the merge is checked against the observer counts of the batch it holds, and
  // the held list against the counts of the crossing after every merge.
  logic               started_q;
  logic               merged_q;
  logic [        2:0] settled_q;
  logic               pre_last_d;
  logic [COUNT_W-1:0] lane_jets_q;
  logic [COUNT_W-1:0] lane_above_q;
  logic [COUNT_W-1:0] lane_reach_q;
  logic [COUNT_W-1:0] batch_jets_q;
  logic [COUNT_W-1:0] batch_above_q;
  logic [COUNT_W-1:0] batch_reach_q;
  logic [COUNT_W-1:0] pre_total_jets_q;
  logic [COUNT_W-1:0] pre_total_above_q;
  logic [COUNT_W-1:0] pre_total_reach_q;
  logic [COUNT_W-1:0] held_jets_q;
  logic [COUNT_W-1:0] held_above_q;
  logic [COUNT_W-1:0] held_reach_q;
  logic               started_d1;
  logic               started_d2;

  always_ff @(posedge clk) begin
    pre_last_d <= dut.pre_last_q;
    settled_q  <= {settled_q[1:0], rst_n};
    started_d1 <= init_q ? 1'b0 : started_q;
    started_d2 <= init_q ? 1'b0 : started_d1;
    if (init_q) begin
      started_q <= 1'b0;
      merged_q  <= 1'b0;
    end else begin
      if (batch_valid && batch_first) begin
        started_q <= 1'b1;
      end
      if (dut.pre_valid_q && dut.pre_first_q) begin
        merged_q <= 1'b1;
      end
    end
    lane_jets_q       <= u_sva.jets_now;
    lane_above_q      <= u_sva.above_now;
    lane_reach_q      <= u_sva.reach_now;
    batch_jets_q      <= lane_jets_q;
    batch_above_q     <= lane_above_q;
    batch_reach_q     <= lane_reach_q;
    pre_total_jets_q  <= u_sva.jets_q;
    pre_total_above_q <= u_sva.above_q;
    pre_total_reach_q <= u_sva.reach_q;
    if (dut.pre_valid_q) begin
      held_jets_q  <= pre_total_jets_q;
      held_above_q <= pre_total_above_q;
      held_reach_q <= pre_total_reach_q;
    end
  end

  function automatic logic [COUNT_W-1:0] at_least(logic [COUNT_W-1:0] count);
    return (count > COUNT_W'(LIST_LEN)) ? COUNT_W'(LIST_LEN) : count;
  endfunction

  logic [COUNT_W-1:0] lane_q_jets;
  logic [COUNT_W-1:0] lane_q_above;
  logic [COUNT_W-1:0] lane_q_reach;
  logic               order_ok;
  logic [COUNT_W-1:0] pre_jets;
  logic [COUNT_W-1:0] pre_above;
  logic [COUNT_W-1:0] pre_reach;
  logic [COUNT_W-1:0] held_jets;
  logic [COUNT_W-1:0] held_above;
  logic [COUNT_W-1:0] held_reach;
  logic               pre_ordered;
  logic               held_ordered;

  always_comb begin
    lane_q_jets  = '0;
    lane_q_above = '0;
    lane_q_reach = '0;
    order_ok     = 1'b1;
    for (int j = 0; j < int'(LANE_COUNT); j++) begin
      if (dut.lane_q[j] != '0) begin
        lane_q_jets  = lane_q_jets + 1'b1;
        lane_q_above = lane_q_above + COUNT_W'(dut.lane_q[j] > watch);
        lane_q_reach = lane_q_reach + COUNT_W'(dut.lane_q[j] >= watch);
      end
      for (int k = j + 1; k < int'(LANE_COUNT); k++) begin
        if (dut.order_q[dut.pair_index(j, k)] != (dut.lane_q[j] >= dut.lane_q[k])) begin
          order_ok = 1'b0;
        end
      end
    end
    pre_jets    = '0;
    pre_above   = '0;
    pre_reach   = '0;
    pre_ordered = 1'b1;
    for (int j = 0; j < int'(ARRIVAL_COUNT); j++) begin
      if (dut.pre_q[j] != '0) begin
        pre_jets  = pre_jets + 1'b1;
        pre_above = pre_above + COUNT_W'(dut.pre_q[j] > watch);
        pre_reach = pre_reach + COUNT_W'(dut.pre_q[j] >= watch);
      end
      if (j + 1 < int'(ARRIVAL_COUNT) && dut.pre_q[j] < dut.pre_q[j+1]) begin
        pre_ordered = 1'b0;
      end
    end
    held_jets    = '0;
    held_above   = '0;
    held_reach   = '0;
    held_ordered = 1'b1;
    for (int i = 0; i < int'(LIST_LEN); i++) begin
      if (dut.list_q[i] != '0) begin
        held_jets  = held_jets + 1'b1;
        held_above = held_above + COUNT_W'(dut.list_q[i] > watch);
        held_reach = held_reach + COUNT_W'(dut.list_q[i] >= watch);
      end
      if (i + 1 < int'(LIST_LEN) && dut.list_q[i] < dut.list_q[i+1]) begin
        held_ordered = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!dut.lane_first_q || dut.lane_valid_q);
      assert (!dut.lane_last_q || dut.lane_valid_q);
      assert (!dut.pre_first_q || dut.pre_valid_q);
      assert (!dut.pre_last_q || dut.pre_valid_q);
      assert (!dut.lane_valid_q || started_q);
      assert (!dut.pre_valid_q || started_q);
      assert (!merged_q || started_q);
      assert (merged_q || !started_q || (dut.pre_valid_q && dut.pre_first_q)
              || (dut.lane_valid_q && dut.lane_first_q));
      assert (!(dut.lane_valid_q && dut.lane_first_q) || !dut.pre_valid_q || dut.pre_last_q);
      assert (u_sva.aborted_q == !started_q);
      assert (in_crossing_q || (batches_q == '0));
      assert (batches_q < COUNT_W'(MAX_BATCHES));
      assert (!in_crossing_q || started_q);
      assert (u_sva.jets_q <= COUNT_W'(ARRIVAL_COUNT) * batches_q || !in_crossing_q);
      assert (u_sva.jets_q <= COUNT_W'(MAX_JETS));
      assert (u_sva.above_q <= u_sva.reach_q);
      assert (u_sva.reach_q <= u_sva.jets_q);
      if (started_q) begin
        if (dut.lane_valid_q) begin
          assert (order_ok);
          assert (lane_q_jets == lane_jets_q);
          assert (lane_q_above == lane_above_q);
          assert (lane_q_reach == lane_reach_q);
          assert (lane_jets_q <= COUNT_W'(ARRIVAL_COUNT));
          assert (u_sva.jets_q == (dut.lane_first_q ? '0 : pre_total_jets_q) + lane_jets_q);
          assert (u_sva.above_q == (dut.lane_first_q ? '0 : pre_total_above_q) + lane_above_q);
          assert (u_sva.reach_q == (dut.lane_first_q ? '0 : pre_total_reach_q) + lane_reach_q);
        end else if (started_d1) begin
          assert (u_sva.jets_q == pre_total_jets_q);
          assert (u_sva.above_q == pre_total_above_q);
          assert (u_sva.reach_q == pre_total_reach_q);
        end
      end
      if (merged_q) begin
        assert (held_jets_q <= COUNT_W'(MAX_JETS));
        assert (held_above_q <= held_reach_q);
        assert (held_reach_q <= held_jets_q);
      end
      if (dut.pre_valid_q) begin
        assert (batch_jets_q <= COUNT_W'(ARRIVAL_COUNT));
        assert (batch_above_q <= batch_reach_q);
        assert (batch_reach_q <= batch_jets_q);
        assert (pre_ordered);
        assert (pre_jets == batch_jets_q);
        assert (pre_above == batch_above_q);
        assert (pre_reach == batch_reach_q);
        assert (!dut.pre_first_q || (pre_total_jets_q == batch_jets_q));
        assert (!dut.pre_first_q || (pre_total_above_q == batch_above_q));
        assert (!dut.pre_first_q || (pre_total_reach_q == batch_reach_q));
        assert (dut.pre_first_q || !merged_q || (pre_total_jets_q == held_jets_q + batch_jets_q));
        assert (dut.pre_first_q || !merged_q
                || (pre_total_above_q == held_above_q + batch_above_q));
        assert (dut.pre_first_q || !merged_q
                || (pre_total_reach_q == held_reach_q + batch_reach_q));
        assert (dut.pre_first_q || merged_q);
      end else if (merged_q) begin
        assert (pre_total_jets_q == held_jets_q);
        assert (pre_total_above_q == held_above_q);
        assert (pre_total_reach_q == held_reach_q);
      end
      if (merged_q) begin
        assert (held_ordered);
        assert (held_jets == at_least(held_jets_q));
        assert (held_above == at_least(held_above_q));
        assert (held_reach == at_least(held_reach_q));
      end
      if (done) begin
        assert (merged_q);
        assert (held_jets_q == u_sva.jets_d);
        assert (held_above_q == u_sva.above_d);
        assert (held_reach_q == u_sva.reach_d);
        assert (started_d2);
      end
      assert (u_sva.due_q == {done, dut.pre_last_q, dut.lane_last_q});
      if (settled_q[0]) begin
        assert (done == pre_last_d);
      end
      if (&settled_q) begin
        assert (u_sva.aborted_d == !started_d2);
      end
    end
  end

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (done && (u_sva.jets_d > COUNT_W'(LIST_LEN)));
      cover (done && (u_sva.above_d == COUNT_W'(1)) && (u_sva.reach_d == COUNT_W'(2)));
      cover (done && (list[LIST_LEN-1] != '0) && (list[0] == list[1]));
    end
  end

endmodule
