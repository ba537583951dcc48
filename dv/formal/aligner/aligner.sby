[tasks]
bmc
reach
cover

[options]
bmc: mode bmc
bmc: depth 23
# The reach task runs the same bound with every assertion removed but one that fails in the last
# step. It fails as expected only if the assumptions can all be met through step 22, so a bmc
# pass cannot come from assumptions that no trace meets.
reach: mode bmc
reach: depth 23
reach: expect fail
cover: mode cover
cover: depth 20

[engines]
# abc bmc3 checks the same 23 steps in 59 s of CPU for the whole task, where smtbmc with yices
# took 204 s, measured side by side. It does not check that the assumptions can be met, which
# the reach task does to the full bound on the same engine.
bmc: abc bmc3
reach: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -DFORMAL --top fv_aligner mzg_pkg.sv mzg_aligner.sv mzg_aligner_sva.sv fv_timing.sv fv_aligner.sv
reach: read_slang -DFORMAL -DREACH_STEP=22 --top fv_aligner mzg_pkg.sv mzg_aligner.sv mzg_aligner_sva.sv fv_timing.sv fv_aligner.sv
cover: read_slang -DFORMAL --top fv_aligner mzg_pkg.sv mzg_aligner.sv mzg_aligner_sva.sv fv_timing.sv fv_aligner.sv
prep -top fv_aligner
# Split the wide release registers, so that the bits no property reads are dropped
flatten
reach: chformal -assert -remove * n:bound_reached %d
splitcells
opt_dff
opt_clean -purge

[files]
rtl/mzg_pkg.sv
stripped/mzg_aligner.sv
dv/formal/aligner/mzg_aligner_sva.sv
dv/formal/common/fv_timing.sv
dv/formal/aligner/fv_aligner.sv
