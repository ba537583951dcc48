rtl/mzg_pkg.sv
dv/unit/mzg_unit_random_pkg.sv
rtl/mzg_crossing_sample.sv
rtl/mzg_delay_line.sv
rtl/mzg_hold_entry.sv
rtl/mzg_pileup.sv
dv/unit/pileup/pileup_ref_pkg.sv
dv/unit/pileup/tb_pileup.sv
