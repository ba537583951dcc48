# Row m17 of mutants.tsv against the unmodified tree engine, with one tree. The closing
# assertions are not read, because they do not drive the ports. The gate copy of
# the engine is written by prove.sh, which applies the row.

[gold]
read_slang --ignore-assertions -DENGINE_TREES=1 --top engine_reduced mzg_pkg.sv mzg_tree_engine.sv engine_reduced.sv
prep -top engine_reduced
async2sync

[gate]
read_slang --ignore-assertions -DENGINE_TREES=1 --top engine_reduced mzg_pkg.sv mutant/mzg_tree_engine.sv engine_reduced.sv
prep -top engine_reduced
async2sync

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
