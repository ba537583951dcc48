rtl/mzg_pkg.sv
rtl/mzg_model_copy.sv
rtl/mzg_model_scrub.sv
rtl/mzg_model_read.sv
rtl/mzg_model_store.sv
rtl/mzg_tree_engine.sv
dv/agreement/tb_agreement.sv
