+incdir+dv/formal/common
rtl/mzg_pkg.sv
rtl/mzg_model_copy.sv
rtl/mzg_model_scrub.sv
rtl/mzg_model_read.sv
rtl/mzg_model_store.sv
dv/formal/model_store/mzg_model_store_sva.sv
dv/formal/model_store/tb_model_store_sva.sv
