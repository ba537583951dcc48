rtl/mzg_pkg.sv
rtl/mzg_crossing_sample.sv
rtl/mzg_cluster.sv
dv/unit/cluster/tb_cluster.sv
