rtl/mzg_pkg.sv
rtl/mzg_hold_entry.sv
dv/formal/hold_entry/mzg_hold_rule_sva.sv
dv/formal/common/fv_timing.sv
dv/formal/common/fv_release.sv
dv/formal/hold_entry/tb_hold_entry_sva.sv
