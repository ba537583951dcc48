+incdir+dv/top
+define+MZG_REF_TOP
rtl/mzg_pkg.sv
dv/top/mzg_ref_pkg.sv
dv/top/mzg_ref_chip_pkg.sv
dv/top/mzg_ref_monitor_pkg.sv
dv/top/mzg_tb_pkg.sv
dv/top/mzg_apb_host.sv
dv/top/ref_top.sv
dv/top/tb_top.sv
