[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top fv_model_swap mzg_pkg.sv mzg_model_swap.sv mzg_model_swap_sva.sv fv_model_swap.sv
prep -top fv_model_swap

[files]
rtl/mzg_pkg.sv
stripped/mzg_model_swap.sv
dv/formal/model_swap/mzg_model_swap_sva.sv
dv/formal/model_swap/fv_model_swap.sv
