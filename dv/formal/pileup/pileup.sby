[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 40
# The cover traces are written by simulating each witness, because the solver's own VCD dump
# took most of the task. Measured side by side, the task fell from 108 s to 44 s of CPU.
cover: vcd_sim on

[engines]
smtbmc bitwuzla

[script]
# The cover task ties the tower data to zero, which leaves every bin reachable through the
# edges and drops the lane counts from its model, so its deepest covers come in time.
prove: read_slang -DFORMAL --top fv_pileup mzg_pkg.sv mzg_crossing_sample.sv mzg_delay_line.sv mzg_hold_entry.sv mzg_pileup.sv mzg_pileup_sva.sv fv_timing.sv fv_release.sv fv_pileup.sv
cover: read_slang -DFORMAL -G QUIET_TOWERS=1 --top fv_pileup mzg_pkg.sv mzg_crossing_sample.sv mzg_delay_line.sv mzg_hold_entry.sv mzg_pileup.sv mzg_pileup_sva.sv fv_timing.sv fv_release.sv fv_pileup.sv
prep -top fv_pileup
# Split the wide release and table registers, so that the bits no property reads are dropped
flatten
splitcells
opt_dff
opt_clean -purge

[files]
rtl/mzg_pkg.sv
stripped/mzg_crossing_sample.sv
stripped/mzg_delay_line.sv
stripped/mzg_hold_entry.sv
stripped/mzg_pileup.sv
dv/formal/pileup/mzg_pileup_sva.sv
dv/formal/common/fv_timing.sv
dv/formal/common/fv_release.sv
dv/formal/pileup/fv_pileup.sv
