rtl/mzg_pkg.sv
dv/models/fakeram7_2048x39.sv
+incdir+dv/top
dv/top/mzg_ref_pkg.sv
dv/top/mzg_ref_chip_pkg.sv
dv/top/mzg_ref_monitor_pkg.sv
dv/top/mzg_tb_pkg.sv
dv/top/mzg_apb_host.sv
dv/top/tb_top.sv
