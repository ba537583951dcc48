# Row m132 of mutants.tsv: the holding entry as the calibration and pileup units instantiate it
# (apply lags 0 and 1), at the default configuration and without the closing assertions, which
# drive no port. Both units stay top modules, so no hierarchy pass runs to pick one. The units'
# grid loops run past the front end's default unroll limit.
read_slang --ignore-assertions --unroll-limit=100000 --top mzg_calib --top mzg_pileup mzg_pkg.sv mzg_crossing_sample.sv mzg_delay_line.sv mzg_hold_entry.sv mzg_calib.sv mzg_pileup.sv
proc
write_rtlil netlist.il
