# Row m35 of mutants.tsv against the unmodified aligner, by k-induction over a miter. Both
# copies are read without their concurrent assertions, which the proof front end cannot take.
# The mutated copy is written by prove.sh, with its module renamed to mzg_aligner_mutant.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top m35_miter mzg_pkg.sv mzg_aligner.sv mzg_aligner_mutant.sv m35_miter.sv
prep -top m35_miter

[files]
mzg_pkg.sv
mzg_aligner.sv
mzg_aligner_mutant.sv
m35_miter.sv
