# Row m106 of mutants.tsv against the unmodified pileup unit, by k-induction over a miter. Both
# copies are read without their closing assertions, which the proof front end cannot take.
# The mutated copy is written by prove.sh, with its module renamed to mzg_pileup_mutant.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top m106_miter mzg_pkg.sv mzg_crossing_sample.sv mzg_delay_line.sv mzg_hold_entry.sv mzg_pileup.sv mzg_pileup_mutant.sv m106_miter.sv
prep -top m106_miter

[files]
mzg_pkg.sv
mzg_crossing_sample.sv
mzg_delay_line.sv
mzg_hold_entry.sv
mzg_pileup.sv
mzg_pileup_mutant.sv
m106_miter.sv
