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
read_slang -DFORMAL --top fv_jet_merge mzg_pkg.sv mzg_jet_pkg.sv mzg_jet_merge.sv mzg_jet_merge_sva.sv fv_jet_merge.sv
prep -top fv_jet_merge

[files]
rtl/mzg_pkg.sv
rtl/mzg_jet_pkg.sv
stripped/mzg_jet_merge.sv
dv/formal/jet_merge/mzg_jet_merge_sva.sv
dv/formal/jet_merge/fv_jet_merge.sv
