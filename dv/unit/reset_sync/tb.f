rtl/mzg_pkg.sv
rtl/mzg_reset_sync.sv
dv/unit/reset_sync/tb_reset_sync.sv
