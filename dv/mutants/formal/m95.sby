# Row m95 of mutants.tsv against the unmodified jet stream, by k-induction over a miter. Both
# copies are read without their concurrent assertions, which the proof front end cannot take.
# The mutated copy is written by prove.sh, with its module renamed to mzg_jet_stream_mutant.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top m95_miter mzg_pkg.sv mzg_jet_pkg.sv mzg_jet_stream.sv mzg_jet_stream_mutant.sv m95_miter.sv
hierarchy -top m95_miter
proc
flatten
opt_clean

[files]
mzg_pkg.sv
mzg_jet_pkg.sv
mzg_jet_stream.sv
mzg_jet_stream_mutant.sv
m95_miter.sv
