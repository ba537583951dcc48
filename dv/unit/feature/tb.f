rtl/mzg_pkg.sv
rtl/mzg_recip_table.sv
rtl/mzg_recip.sv
rtl/mzg_feature_quot.sv
rtl/mzg_feature_window.sv
rtl/mzg_feature_lane.sv
rtl/mzg_feature.sv
dv/unit/feature/tb_feature.sv
