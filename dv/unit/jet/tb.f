rtl/mzg_pkg.sv
rtl/mzg_crossing_sample.sv
rtl/mzg_jet_pkg.sv
rtl/mzg_jet_stream.sv
rtl/mzg_jet_energy.sv
rtl/mzg_jet_merge.sv
rtl/mzg_delay_line.sv
rtl/mzg_jet_finder.sv
dv/unit/jet/jet_ref_pkg.sv
dv/unit/jet/tb_jet.sv
