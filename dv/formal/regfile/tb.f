rtl/mzg_pkg.sv
rtl/mzg_regfile.sv
dv/formal/regfile/mzg_regfile_sva.sv
dv/formal/regfile/tb_regfile_sva.sv
