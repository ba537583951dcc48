[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 7
cover: mode cover
cover: depth 12
# The cover traces are written by simulating each witness, because the solver's own VCD dump
# took much of the task. Measured side by side, the task fell from 70 s to 42 s of CPU.
cover: vcd_sim on

[engines]
# With the copies, yices had not closed the induction step at depth 7 after 10 minutes, where
# bitwuzla closed it in under 3 minutes on the same model.
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DFORMAL --unroll-limit 100000 --top fv_model_store mzg_pkg.sv mzg_model_copy.sv mzg_model_scrub.sv mzg_model_read.sv mzg_model_store.sv mzg_model_store_sva.sv fv_model_store.sv
prep -top fv_model_store

[files]
rtl/mzg_pkg.sv
stripped/mzg_model_copy.sv
stripped/mzg_model_scrub.sv
stripped/mzg_model_read.sv
stripped/mzg_model_store.sv
dv/formal/model_store/mzg_model_store_sva.sv
dv/formal/common/fv_image_order.svh
dv/formal/model_store/fv_model_store.sv
