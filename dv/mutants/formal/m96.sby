# Row m96 of mutants.tsv against the unmodified jet finder, by k-induction over a miter. Both
# copies are read without their concurrent assertions, which the proof front end cannot take.
# The mutated copy is written by prove.sh, with its module renamed to mzg_jet_finder_mutant.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top m96_miter mzg_pkg.sv mzg_jet_pkg.sv mzg_crossing_sample.sv m96_stubs.sv mzg_jet_finder.sv mzg_jet_finder_mutant.sv m96_miter.sv
hierarchy -top m96_miter
proc
setundef -undriven -anyseq
prep -top m96_miter

[files]
mzg_pkg.sv
mzg_jet_pkg.sv
mzg_crossing_sample.sv
m96_stubs.sv
mzg_jet_finder.sv
mzg_jet_finder_mutant.sv
m96_miter.sv
