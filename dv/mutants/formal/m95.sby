# Row m95 of mutants.tsv against the unmodified jet stream, by k-induction over a miter. Both
# copies are read without their concurrent assertions, which the proof front end cannot take.
# The mutated copy is written by prove.sh, with its module renamed to mzg_jet_stream_mutant.
# The tower datapath of both copies is cut into free values, which the miter ties between the
# copies. The group buffer is read as registers, not as a memory, so that it can be cut too.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories --top m95_miter mzg_pkg.sv mzg_jet_pkg.sv mzg_jet_stream.sv mzg_jet_stream_mutant.sv m95_miter.sv
hierarchy -top m95_miter
proc
flatten
cutpoint w:u_*.snapshot_q w:u_*.front_et_q w:u_*.front_quad_q w:u_*.front_triple_q w:u_*.slot_towers_q
cutpoint w:u_*.low_q w:u_*.high_q w:u_*.extra_q w:u_*.seed_q
opt_clean

[files]
mzg_pkg.sv
mzg_jet_pkg.sv
mzg_jet_stream.sv
mzg_jet_stream_mutant.sv
m95_miter.sv
