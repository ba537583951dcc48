rtl/mzg_pkg.sv
rtl/mzg_ram_sp.sv
dv/models/fakeram7_2048x39.sv
dv/unit/ram_sp/ram_sp_checker.sv
dv/unit/ram_sp/tb_ram_sp.sv
