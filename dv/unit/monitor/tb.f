rtl/mzg_pkg.sv
rtl/mzg_ram_sp.sv
dv/models/fakeram7_2048x39.sv
rtl/mzg_monitor_slot.sv
rtl/mzg_monitor.sv
dv/unit/monitor/tb_monitor.sv
