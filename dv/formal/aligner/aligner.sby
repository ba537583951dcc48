[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 23
cover: mode cover
cover: depth 20

[engines]
# abc bmc3 checks the same 23 steps in 59 s of CPU for the whole task, where smtbmc with yices
# took 204 s, measured side by side. It does not check that the assumptions can be met. The
# cover task, still on smtbmc, makes that check to its depth of 20.
bmc: abc bmc3
cover: smtbmc yices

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
