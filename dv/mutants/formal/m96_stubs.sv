// Stand-ins for the jet finder's three submodules in the proof of row m96. Their outputs are
// left undriven and become free signals in the proof, and the miter ties the two copies' ones
// together.
module mzg_jet_stream
  import mzg_pkg::*;
  import mzg_jet_pkg::*;
#(
    parameter type req_t = mzg_cluster_t,
    parameter type rsp_t = jet_batch_t
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          flush_i,
    input  req_t          cluster_i,
    input  jet_crossing_t crossing_i,
    output rsp_t          batch_o
);
endmodule

module mzg_jet_energy
  import mzg_pkg::*;
  import mzg_jet_pkg::*;
#(
    parameter type req_t = jet_cand_t,
    parameter type rsp_t = jet_entry_t
) (
    input  logic clk,
    input  req_t cand_i,
    input  logic pu_en_i,
    output rsp_t jet_o
);
endmodule

module mzg_jet_merge
  import mzg_pkg::*;
  import mzg_jet_pkg::*;
#(
    parameter int unsigned LANE_COUNT = LANES,
    parameter int unsigned ARRIVAL_COUNT = ARRIVALS,
    parameter int unsigned LIST_LEN = NUM_JETS,
    parameter type entry_t = jet_entry_t
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   flush_i,
    input  logic   batch_valid_i,
    input  logic   batch_first_i,
    input  logic   batch_last_i,
    input  entry_t lane_i       [LANE_COUNT],
    output logic   done_o,
    output entry_t list_o       [  LIST_LEN]
);
endmodule
