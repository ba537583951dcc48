rtl/mzg_pkg.sv
rtl/mzg_sums_pkg.sv
rtl/mzg_cordic.sv
rtl/mzg_crossing_sample.sv
rtl/mzg_delay_line.sv
rtl/mzg_energy_sums.sv
dv/unit/energy_sums/sums_ref_pkg.sv
dv/unit/energy_sums/tb_energy_sums.sv
