# Row m45 of mutants.tsv against the unmodified monitoring slot, by k-induction over a miter.
# Both copies are read without their concurrent assertions, which the proof front end cannot
# take. The mutated copy is written by prove.sh, with its module renamed to
# mzg_monitor_slot_mutant, and both copies read their memory through m45_ram.sv.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top m45_miter mzg_pkg.sv m45_ram.sv mzg_monitor_slot.sv mzg_monitor_slot_mutant.sv m45_miter.sv
prep -top m45_miter

[files]
mzg_pkg.sv
m45_ram.sv
mzg_monitor_slot.sv
mzg_monitor_slot_mutant.sv
m45_miter.sv
