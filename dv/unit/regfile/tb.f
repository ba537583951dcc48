rtl/mzg_pkg.sv
rtl/mzg_regfile.sv
rtl/mzg_counters.sv
dv/unit/regfile/tb_regfile.sv
