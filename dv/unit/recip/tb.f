rtl/mzg_pkg.sv
rtl/mzg_recip_table.sv
rtl/mzg_recip.sv
rtl/mzg_feature_quot.sv
dv/unit/recip/tb_recip.sv
