[tasks]
cover
prove

[options]
cover: mode cover
cover: depth 12
prove: mode prove
prove: depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL --top fv_sorter mzg_pkg.sv mzg_crossing_sample.sv mzg_sorter.sv mzg_sorter_sva.sv fv_sorter.sv
prep -top fv_sorter

[files]
rtl/mzg_pkg.sv
build/formal/rtl/mzg_crossing_sample.sv
build/formal/rtl/mzg_sorter.sv
dv/formal/sorter/mzg_sorter_sva.sv
dv/formal/sorter/fv_sorter.sv
