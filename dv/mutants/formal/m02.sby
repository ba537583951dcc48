# Row m02 of mutants.tsv against the unmodified sorter, by k-induction over a miter. Both
# copies are read without their closing assertions, which the proof front end cannot take.
# The mutated copy is written by prove.sh, with its module renamed to mzg_sorter_mutant.

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top m02_miter mzg_pkg.sv mzg_crossing_sample.sv mzg_sorter.sv mzg_sorter_mutant.sv m02_miter.sv
prep -top m02_miter

[files]
mzg_pkg.sv
mzg_crossing_sample.sv
mzg_sorter.sv
mzg_sorter_mutant.sv
m02_miter.sv
