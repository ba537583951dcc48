rtl/mzg_pkg.sv
rtl/mzg_out_framer.sv
dv/unit/framer/tb_framer.sv
