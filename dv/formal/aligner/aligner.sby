[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 23
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top fv_aligner mzg_pkg.sv mzg_aligner.sv mzg_aligner_sva.sv fv_aligner.sv
prep -top fv_aligner
# Split the wide release registers, so that the bits no property reads are dropped
flatten
splitcells
opt_dff
opt_clean -purge

[files]
rtl/mzg_pkg.sv
stripped/mzg_aligner.sv
dv/formal/aligner/mzg_aligner_sva.sv
dv/formal/aligner/fv_aligner.sv
