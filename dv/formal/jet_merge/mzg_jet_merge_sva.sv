// Top-list property of the jet merge: the finished list is the highest entries of the crossing.
module mzg_jet_merge_sva #(
    parameter int unsigned LANE_COUNT = 8,
    parameter int unsigned LIST_LEN = 7,
    parameter int unsigned ENTRY_W = 27,
    parameter int unsigned DONE_DELAY = 3  // last batch in to the list done
) (
    input logic clk,
    input logic rst_n,
    input logic flush_i,
    input logic batch_valid_i,
    input logic batch_first_i,
    input logic batch_last_i,
    input logic [LANE_COUNT-1:0][ENTRY_W-1:0] lane_i,
    input logic [ENTRY_W-1:0] watch_i,
    input logic done_i,
    input logic [LIST_LEN-1:0][ENTRY_W-1:0] list_i
);

  localparam int unsigned COUNT_W = 8;

  // The watch is any value, held from the first batch of a crossing until its list is done.

  // A list entry or lane counts when it holds a jet, and is then measured against the watch.
  // Knowing, for every watch, how many jets lie above it and at or above it fixes the list.
  function automatic logic [COUNT_W-1:0] at_least(logic [COUNT_W-1:0] count);
    return (count > COUNT_W'(LIST_LEN)) ? COUNT_W'(LIST_LEN) : count;
  endfunction

  // CROSSING OBSERVER
  // Counts of the batch now arriving, and of the crossing up to the batch before
  logic [COUNT_W-1:0] jets_now;
  logic [COUNT_W-1:0] above_now;
  logic [COUNT_W-1:0] reach_now;
  logic [COUNT_W-1:0] jets_q;
  logic [COUNT_W-1:0] above_q;
  logic [COUNT_W-1:0] reach_q;
  logic               aborted_q;

  always_comb begin
    jets_now  = '0;
    above_now = '0;
    reach_now = '0;
    for (int j = 0; j < int'(LANE_COUNT); j++) begin
      if (lane_i[j] != '0) begin
        jets_now  = jets_now + 1'b1;
        above_now = above_now + COUNT_W'(lane_i[j] > watch_i);
        reach_now = reach_now + COUNT_W'(lane_i[j] >= watch_i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jets_q    <= '0;
      above_q   <= '0;
      reach_q   <= '0;
      aborted_q <= 1'b1;
    end else begin
      if (batch_valid_i) begin
        jets_q  <= (batch_first_i ? '0 : jets_q) + jets_now;
        above_q <= (batch_first_i ? '0 : above_q) + above_now;
        reach_q <= (batch_first_i ? '0 : reach_q) + reach_now;
      end
      if (flush_i) begin
        aborted_q <= 1'b1;
      end else if (batch_valid_i && batch_first_i) begin
        aborted_q <= 1'b0;
      end
    end
  end

  // A list is due DONE_DELAY cycles after a last batch that meets no flush on the way
  logic [DONE_DELAY-1:0] due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= '0;
    end else if (flush_i) begin
      due_q <= '0;
    end else begin
      due_q <= {due_q[DONE_DELAY-2:0], batch_valid_i && batch_last_i};
    end
  end

  // The counts are delayed to meet the list of their crossing
  typedef struct packed {
    logic [COUNT_W-1:0] jets;
    logic [COUNT_W-1:0] above;
    logic [COUNT_W-1:0] reach;
    logic               aborted;
  } tally_t;

  tally_t               tally_q   [DONE_DELAY-1];
  logic   [COUNT_W-1:0] jets_d;
  logic   [COUNT_W-1:0] above_d;
  logic   [COUNT_W-1:0] reach_d;
  logic                 aborted_d;

  always_ff @(posedge clk) begin
    tally_q[0] <= '{jets: jets_q, above: above_q, reach: reach_q, aborted: aborted_q};
    for (int k = 1; k < int'(DONE_DELAY) - 1; k++) begin
      tally_q[k] <= tally_q[k-1];
    end
  end

  assign jets_d    = tally_q[DONE_DELAY-2].jets;
  assign above_d   = tally_q[DONE_DELAY-2].above;
  assign reach_d   = tally_q[DONE_DELAY-2].reach;
  assign aborted_d = tally_q[DONE_DELAY-2].aborted;

  // OUTPUT CHECKS
  logic [COUNT_W-1:0] list_jets;
  logic [COUNT_W-1:0] list_above;
  logic [COUNT_W-1:0] list_reach;
  logic               ordered;
  logic               counts_ok;

  always_comb begin
    list_jets  = '0;
    list_above = '0;
    list_reach = '0;
    ordered    = 1'b1;
    for (int i = 0; i < int'(LIST_LEN); i++) begin
      if (list_i[i] != '0) begin
        list_jets  = list_jets + 1'b1;
        list_above = list_above + COUNT_W'(list_i[i] > watch_i);
        list_reach = list_reach + COUNT_W'(list_i[i] >= watch_i);
      end
      if (i + 1 < int'(LIST_LEN) && list_i[i] < list_i[i+1]) begin
        ordered = 1'b0;
      end
    end
    counts_ok = (list_jets == at_least(jets_d)) && (list_above == at_least(above_d)) &&
        (list_reach == at_least(reach_d));
  end

  // ASSERTIONS
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (done_i == due_q[DONE_DELAY-1]);
    end
    if (rst_n && done_i && !aborted_d) begin
      assert (ordered);
      assert (counts_ok);
    end
  end
`else
  int unsigned failures = 0;
  int unsigned lists = 0;
  int unsigned full_lists = 0;

  a_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) done_i == due_q[DONE_DELAY-1])
  else begin
    failures++;
    $error("a_on_time");
  end

  a_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) done_i && !aborted_d |-> ordered)
  else begin
    failures++;
    $error("a_ordered");
  end

  a_top_entries :
  assert property (@(posedge clk) disable iff (!rst_n) done_i && !aborted_d |-> counts_ok)
  else begin
    failures++;
    $error("a_top_entries: list %0d %0d %0d, crossing %0d %0d %0d", list_jets, list_above,
           list_reach, jets_d, above_d, reach_d);
  end

  always_ff @(posedge clk) begin
    if (rst_n && done_i && !aborted_d) begin
      lists <= lists + 1;
      full_lists <= full_lists + 32'(jets_d > COUNT_W'(LIST_LEN));
    end
  end
`endif

endmodule
