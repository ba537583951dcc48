rtl/mzg_pkg.sv
rtl/mzg_ram_sp.sv
dv/models/fakeram7_2048x39.sv
rtl/mzg_monitor_slot.sv
rtl/mzg_monitor.sv
dv/formal/monitor/mzg_monitor_slot_sva.sv
dv/formal/monitor/mzg_monitor_sva.sv
dv/formal/monitor/bind_monitor_sva.sv
dv/formal/monitor/tb_monitor_sva.sv
