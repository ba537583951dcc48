[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 10

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top fv_regfile mzg_pkg.sv mzg_regfile.sv mzg_regfile_sva.sv fv_regfile.sv
prep -top fv_regfile

[files]
rtl/mzg_pkg.sv
stripped/mzg_regfile.sv
dv/formal/regfile/mzg_regfile_sva.sv
dv/formal/regfile/fv_regfile.sv
