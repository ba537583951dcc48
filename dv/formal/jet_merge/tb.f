rtl/mzg_pkg.sv
rtl/mzg_jet_pkg.sv
rtl/mzg_jet_merge.sv
dv/formal/jet_merge/mzg_jet_merge_sva.sv
dv/formal/jet_merge/tb_jet_merge_sva.sv
