rtl/mzg_pkg.sv
rtl/mzg_crossing_sample.sv
rtl/mzg_sorter.sv
dv/unit/sorter/tb_sorter.sv
