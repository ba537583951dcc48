rtl/mzg_pkg.sv
rtl/mzg_control.sv
rtl/mzg_link_rx_lane.sv
rtl/mzg_link_rx.sv
rtl/mzg_aligner.sv
dv/unit/aligner/tb_aligner.sv
