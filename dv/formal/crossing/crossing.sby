[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL --top fv_crossing mzg_pkg.sv mzg_model_store.sv mzg_tree_engine.sv mzg_crossing_sample.sv mzg_sorter.sv mzg_crossing_sva.sv fv_crossing.sv
prep -top fv_crossing
# Split the wide score and list registers, so that the bits no property reads are dropped
flatten
splitcells
opt_dff
opt_clean -purge

[files]
rtl/mzg_pkg.sv
stripped/mzg_model_store.sv
stripped/mzg_tree_engine.sv
stripped/mzg_crossing_sample.sv
stripped/mzg_sorter.sv
dv/formal/crossing/mzg_crossing_sva.sv
dv/formal/crossing/fv_crossing.sv
