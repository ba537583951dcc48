rtl/mzg_pkg.sv
rtl/mzg_hold_entry.sv
rtl/mzg_calib.sv
dv/unit/calib/tb_calib.sv
