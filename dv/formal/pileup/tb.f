rtl/mzg_pkg.sv
rtl/mzg_crossing_sample.sv
rtl/mzg_delay_line.sv
rtl/mzg_hold_entry.sv
rtl/mzg_pileup.sv
dv/formal/pileup/mzg_pileup_sva.sv
dv/formal/common/fv_timing.sv
dv/formal/common/fv_release.sv
dv/formal/pileup/tb_pileup_sva.sv
