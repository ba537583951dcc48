// Running list of the highest jets of a crossing, one batch of seed lanes merged a cycle.
module mzg_jet_merge
  import mzg_pkg::*;
  import mzg_jet_pkg::*;
#(
    parameter int unsigned LANE_COUNT = LANES,
    parameter int unsigned ARRIVAL_COUNT = ARRIVALS,  // nonzero lanes a batch at most
    parameter int unsigned LIST_LEN = NUM_JETS,
    parameter type entry_t = jet_entry_t  // ranked as an unsigned number, zero is no jet
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   flush_i,
    input  logic   batch_valid_i,
    input  logic   batch_first_i,
    input  logic   batch_last_i,
    input  entry_t lane_i       [LANE_COUNT],
    output logic   done_o,                     // the list holds every batch of a crossing
    output entry_t list_o       [  LIST_LEN]
);

  localparam int unsigned ENTRY_W = $bits(entry_t);
  localparam int unsigned RANK_W = $clog2(LANE_COUNT);

  if (ARRIVAL_COUNT > LANE_COUNT || ARRIVAL_COUNT < 1) begin : g_arrival_check
    $error("mzg_jet_merge takes 1 to %0d arrivals, got %0d", LANE_COUNT, ARRIVAL_COUNT);
  end

  // PRESORT, PAIR ORDER
  // Each pair of lanes is compared once and registered. A lane is ahead of another when it is
  // larger, and equal lanes keep lane order. Lanes are not gated by the batch valid, because
  // the presorted batch is only merged with it.
  localparam int unsigned PAIRS = LANE_COUNT * (LANE_COUNT - 1) / 2;

  function automatic int unsigned pair_index(int unsigned j, int unsigned k);
    return j * LANE_COUNT - (j * (j + 1)) / 2 + (k - j - 1);
  endfunction

  logic [LANE_COUNT-1:0][ENTRY_W-1:0] lane;
  logic [     PAIRS-1:0]              order;

  always_comb begin
    for (int unsigned j = 0; j < LANE_COUNT; j++) begin
      lane[j] = ENTRY_W'(lane_i[j]);
    end
    for (int unsigned j = 0; j < LANE_COUNT; j++) begin
      for (int unsigned k = j + 1; k < LANE_COUNT; k++) begin
        order[pair_index(j, k)] = lane[j] >= lane[k];
      end
    end
  end

  logic [LANE_COUNT-1:0][ENTRY_W-1:0] lane_q;
  logic [     PAIRS-1:0]              order_q;
  logic                               lane_valid_q;
  logic                               lane_first_q;
  logic                               lane_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= 1'b0;
      lane_first_q <= 1'b0;
      lane_last_q  <= 1'b0;
    end else begin
      lane_valid_q <= batch_valid_i && !flush_i;
      lane_first_q <= batch_valid_i && batch_first_i && !flush_i;
      lane_last_q  <= batch_valid_i && batch_last_i && !flush_i;
    end
  end

  always_ff @(posedge clk) begin
    lane_q  <= lane;
    order_q <= order;
  end

  // PRESORT, RANK AND SELECT
  // Only the first ARRIVAL_COUNT ranks can hold a jet.
  logic [   LANE_COUNT-1:0][ RANK_W-1:0] lane_rank;
  logic [ARRIVAL_COUNT-1:0][ENTRY_W-1:0] presorted;

  always_comb begin
    for (int unsigned j = 0; j < LANE_COUNT; j++) begin
      lane_rank[j] = '0;
      for (int unsigned k = 0; k < LANE_COUNT; k++) begin
        if (k < j) begin
          lane_rank[j] = lane_rank[j] + RANK_W'(order_q[pair_index(k, j)]);
        end else if (k > j) begin
          lane_rank[j] = lane_rank[j] + RANK_W'(!order_q[pair_index(j, k)]);
        end
      end
    end
    presorted = '0;
    for (int unsigned r = 0; r < ARRIVAL_COUNT; r++) begin
      for (int unsigned j = 0; j < LANE_COUNT; j++) begin
        if (lane_rank[j] == RANK_W'(r)) begin
          presorted[r] = presorted[r] | lane_q[j];
        end
      end
    end
  end

  logic [ARRIVAL_COUNT-1:0][ENTRY_W-1:0] pre_q;
  logic                                  pre_valid_q;
  logic                                  pre_first_q;
  logic                                  pre_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_valid_q <= 1'b0;
      pre_first_q <= 1'b0;
      pre_last_q  <= 1'b0;
    end else begin
      pre_valid_q <= lane_valid_q && !flush_i;
      pre_first_q <= lane_first_q && !flush_i;
      pre_last_q  <= lane_last_q && !flush_i;
    end
  end

  always_ff @(posedge clk) begin
    pre_q <= presorted;
  end

  // MERGE INTO THE HELD LIST
  // The one loop of the unit. Both lists are ordered, so the arrivals that beat a held entry
  // and the held entries that an arrival does not beat are each a run from the top. An
  // entry's shift is where its run ends, read from two neighbouring compares without a count.
  // The first batch of a crossing replaces the list after the merge, which keeps that select
  // out of the loop.
  logic [     LIST_LEN-1:0][ ENTRY_W-1:0] list_q;
  logic [     LIST_LEN-1:0][ ENTRY_W-1:0] merged;
  logic [     LIST_LEN-1:0][ ENTRY_W-1:0] fresh;
  logic [ARRIVAL_COUNT-1:0][LIST_LEN-1:0] beats;
  logic                                   done_q;

  always_comb begin
    for (int unsigned j = 0; j < ARRIVAL_COUNT; j++) begin
      for (int unsigned i = 0; i < LIST_LEN; i++) begin
        beats[j][i] = pre_q[j] > list_q[i];
      end
    end
  end

  // held_moves[i][d]: held entry i moves down by d; arrival_moves[j][d]: arrival j lands d
  // places below its own rank
  logic [     LIST_LEN-1:0][ARRIVAL_COUNT:0] held_moves;
  logic [ARRIVAL_COUNT-1:0][   LIST_LEN-1:0] arrival_moves;

  always_comb begin
    for (int unsigned i = 0; i < LIST_LEN; i++) begin
      held_moves[i][0] = !beats[0][i];
      for (int unsigned d = 1; d < ARRIVAL_COUNT; d++) begin
        held_moves[i][d] = beats[d-1][i] && !beats[d][i];
      end
      held_moves[i][ARRIVAL_COUNT] = beats[ARRIVAL_COUNT-1][i];
    end
    for (int unsigned j = 0; j < ARRIVAL_COUNT; j++) begin
      arrival_moves[j][0] = beats[j][0];
      for (int unsigned d = 1; d < LIST_LEN; d++) begin
        arrival_moves[j][d] = !beats[j][d-1] && beats[j][d];
      end
    end
  end

  // Held entry i can only move down to i+ARRIVAL_COUNT. Zero entries may land on a taken
  // place, where the OR leaves the jet as it is.
  always_comb begin
    merged = '0;
    fresh  = '0;
    for (int unsigned p = 0; p < LIST_LEN; p++) begin
      for (int unsigned i = 0; i <= p; i++) begin
        if ((p - i <= ARRIVAL_COUNT) && held_moves[i][p-i]) begin
          merged[p] = merged[p] | list_q[i];
        end
      end
      for (int unsigned j = 0; j < ARRIVAL_COUNT; j++) begin
        if ((j <= p) && arrival_moves[j][p-j]) begin
          merged[p] = merged[p] | pre_q[j];
        end
      end
      if (p < ARRIVAL_COUNT) begin
        fresh[p] = pre_q[p];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pre_valid_q) begin
      list_q <= pre_first_q ? fresh : merged;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= pre_last_q && !flush_i;
    end
  end

  assign done_o = done_q;

  always_comb begin
    for (int unsigned i = 0; i < LIST_LEN; i++) begin
      list_o[i] = entry_t'(list_q[i]);
    end
  end

  logic [LANE_COUNT-1:0] lane_nonzero;

  always_comb begin
    for (int unsigned j = 0; j < LANE_COUNT; j++) begin
      lane_nonzero[j] = lane_q[j] != '0;
    end
  end

  // ASSERTIONS
  // verilog_format: off
  a_arrivals_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid_q |-> $countones(lane_nonzero) <= ARRIVAL_COUNT)
  else $error("more nonzero lanes than arrivals in one batch");

  for (genvar i = 0; i + 1 < LIST_LEN; i++) begin : g_list_order
    a_list_ordered :
    assert property (@(posedge clk) disable iff (!rst_n)
        done_q |-> list_q[i] >= list_q[i+1])
    else $error("jet list out of order at entry %0d", i);
  end

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done_q |=> !done_q)
  else $error("list done on two consecutive cycles");

  // verilog_format: on

endmodule
