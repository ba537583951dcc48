rtl/mzg_pkg.sv
dv/unit/mzg_unit_random_pkg.sv
rtl/mzg_model_copy.sv
rtl/mzg_model_scrub.sv
rtl/mzg_model_read.sv
rtl/mzg_model_store.sv
rtl/mzg_model_swap.sv
rtl/mzg_tree_engine.sv
dv/unit/tree/tb_tree.sv
