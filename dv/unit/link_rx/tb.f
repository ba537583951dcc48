rtl/mzg_pkg.sv
rtl/mzg_link_rx_lane.sv
rtl/mzg_link_rx.sv
dv/unit/link_rx/tb_link_rx.sv
