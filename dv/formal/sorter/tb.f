rtl/mzg_pkg.sv
rtl/mzg_crossing_sample.sv
rtl/mzg_sorter.sv
dv/formal/sorter/mzg_sorter_sva.sv
dv/formal/sorter/tb_sorter_sva.sv
