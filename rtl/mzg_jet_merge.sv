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
    output logic   done_o,                    // the list holds every batch of a crossing
    output entry_t list_o       [  LIST_LEN]
);

  localparam int unsigned ENTRY_W = $bits(entry_t);
  localparam int unsigned RANK_W = $clog2(LANE_COUNT);
  localparam int unsigned SHIFT_NEW_W = $clog2(LIST_LEN + 1);
  localparam int unsigned SHIFT_HELD_W = $clog2(ARRIVAL_COUNT + 1);

  if (ARRIVAL_COUNT > LANE_COUNT || ARRIVAL_COUNT < 1) begin : g_arrival_check
    $error("mzg_jet_merge takes 1 to %0d arrivals, got %0d", LANE_COUNT, ARRIVAL_COUNT);
  end

  // PRESORT
  // Rank by counting the lanes ahead, equal entries keep lane order. Only the first
  // ARRIVAL_COUNT ranks can hold a jet.
  logic [LANE_COUNT-1:0][ENTRY_W-1:0] lane;
  logic [LANE_COUNT-1:0][ RANK_W-1:0] lane_rank;
  logic [ARRIVAL_COUNT-1:0][ENTRY_W-1:0] presorted;

  always_comb begin
    for (int unsigned j = 0; j < LANE_COUNT; j++) begin
      lane[j] = batch_valid_i ? ENTRY_W'(lane_i[j]) : '0;
    end
    for (int unsigned j = 0; j < LANE_COUNT; j++) begin
      lane_rank[j] = '0;
      for (int unsigned k = 0; k < LANE_COUNT; k++) begin
        if ((k != j) && ((lane[k] > lane[j]) || ((k < j) && (lane[k] == lane[j])))) begin
          lane_rank[j] = lane_rank[j] + 1'b1;
        end
      end
    end
    presorted = '0;
    for (int unsigned r = 0; r < ARRIVAL_COUNT; r++) begin
      for (int unsigned j = 0; j < LANE_COUNT; j++) begin
        if (lane_rank[j] == RANK_W'(r)) begin
          presorted[r] = presorted[r] | lane[j];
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
      pre_valid_q <= batch_valid_i && !flush_i;
      pre_first_q <= batch_valid_i && batch_first_i && !flush_i;
      pre_last_q  <= batch_valid_i && batch_last_i && !flush_i;
    end
  end

  always_ff @(posedge clk) begin
    pre_q <= presorted;
  end

  // MERGE INTO THE HELD LIST
  // The one loop of the unit. Each entry finds its place by counting the entries that beat
  // it, so the path is one compare, a small count and a one-hot select.
  logic [LIST_LEN-1:0][ENTRY_W-1:0]           list_q;
  logic [LIST_LEN-1:0][ENTRY_W-1:0]           held;
  logic [LIST_LEN-1:0][ENTRY_W-1:0]           merged;
  logic [ARRIVAL_COUNT-1:0][LIST_LEN-1:0]     beats;
  logic [LIST_LEN-1:0][SHIFT_HELD_W-1:0]      held_shift;
  logic [ARRIVAL_COUNT-1:0][SHIFT_NEW_W-1:0]  new_shift;
  logic                                       done_q;

  always_comb begin
    held = list_q;
    if (pre_first_q) begin
      held = '0;
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < ARRIVAL_COUNT; j++) begin
      for (int unsigned i = 0; i < LIST_LEN; i++) begin
        beats[j][i] = pre_q[j] > held[i];
      end
    end
    for (int unsigned i = 0; i < LIST_LEN; i++) begin
      held_shift[i] = '0;
      for (int unsigned j = 0; j < ARRIVAL_COUNT; j++) begin
        held_shift[i] = held_shift[i] + SHIFT_HELD_W'(beats[j][i]);
      end
    end
    for (int unsigned j = 0; j < ARRIVAL_COUNT; j++) begin
      new_shift[j] = '0;
      for (int unsigned i = 0; i < LIST_LEN; i++) begin
        new_shift[j] = new_shift[j] + SHIFT_NEW_W'(!beats[j][i]);
      end
    end
  end

  // Held entry i can only move down to i+ARRIVAL_COUNT, arrival j to j+LIST_LEN. Zero
  // entries may land on a taken place, where the OR leaves the jet as it is.
  always_comb begin
    merged = '0;
    for (int unsigned p = 0; p < LIST_LEN; p++) begin
      for (int unsigned i = 0; i <= p; i++) begin
        if ((p - i <= ARRIVAL_COUNT) && (held_shift[i] == SHIFT_HELD_W'(p - i))) begin
          merged[p] = merged[p] | held[i];
        end
      end
      for (int unsigned j = 0; j < ARRIVAL_COUNT; j++) begin
        if ((j <= p) && (new_shift[j] == SHIFT_NEW_W'(p - j))) begin
          merged[p] = merged[p] | pre_q[j];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pre_valid_q) begin
      list_q <= merged;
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
      lane_nonzero[j] = lane[j] != '0;
    end
  end

  // ASSERTIONS
  a_arrivals_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
      batch_valid_i |-> $countones(lane_nonzero) <= ARRIVAL_COUNT)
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

endmodule
