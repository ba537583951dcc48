[tasks]
prove_lag0 prove lag0
prove_lag1 prove lag1
cover_lag0 cover lag0
cover_lag1 cover lag1

[options]
prove: mode prove
prove: depth 18
cover: mode cover
cover: depth 28

[engines]
smtbmc bitwuzla

[script]
lag0: read_slang -DFORMAL -G APPLY_LAG=0 --top fv_hold_entry mzg_pkg.sv mzg_hold_entry.sv mzg_hold_entry_sva.sv mzg_hold_rule_sva.sv fv_timing.sv fv_release.sv fv_hold_entry.sv
lag1: read_slang -DFORMAL -G APPLY_LAG=1 --top fv_hold_entry mzg_pkg.sv mzg_hold_entry.sv mzg_hold_entry_sva.sv mzg_hold_rule_sva.sv fv_timing.sv fv_release.sv fv_hold_entry.sv
prep -top fv_hold_entry

[files]
rtl/mzg_pkg.sv
stripped/mzg_hold_entry.sv
dv/formal/hold_entry/mzg_hold_entry_sva.sv
dv/formal/hold_entry/mzg_hold_rule_sva.sv
dv/formal/common/fv_timing.sv
dv/formal/common/fv_release.sv
dv/formal/hold_entry/fv_hold_entry.sv
