[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DFORMAL --top fv_monitor mzg_pkg.sv ram_sp_model.sv mzg_monitor_slot.sv mzg_monitor.sv mzg_monitor_slot_sva.sv mzg_monitor_sva.sv bind_monitor_sva.sv fv_monitor.sv
prep -top fv_monitor

[files]
rtl/mzg_pkg.sv
dv/formal/monitor/ram_sp_model.sv
stripped/mzg_monitor_slot.sv
stripped/mzg_monitor.sv
dv/formal/monitor/mzg_monitor_slot_sva.sv
dv/formal/monitor/mzg_monitor_sva.sv
dv/formal/monitor/bind_monitor_sva.sv
dv/formal/monitor/fv_monitor.sv
