# Row m134 of mutants.tsv against the unmodified holding entry, by k-induction over a miter. Both
# copies are read without their closing assertions, which the proof front end cannot take.
# The mutated copy is written by prove.sh, with its module renamed to mzg_hold_entry_mutant.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top m134_miter mzg_pkg.sv mzg_hold_entry.sv mzg_hold_entry_mutant.sv m134_miter.sv
prep -top m134_miter

[files]
mzg_pkg.sv
mzg_hold_entry.sv
mzg_hold_entry_mutant.sv
m134_miter.sv
