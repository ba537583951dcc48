-f rtl/mzg.f
syn/pnr/mzg_tree_engine_reduced.sv
syn/pnr/mzg_model_store_reduced.sv
