rtl/mzg_pkg.sv
dv/unit/mzg_unit_random_pkg.sv
rtl/mzg_crossing_sample.sv
rtl/mzg_cluster.sv
dv/unit/cluster/tb_cluster.sv
