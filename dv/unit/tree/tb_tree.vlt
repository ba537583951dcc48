`verilator_config

no_inline -module "mzg_tree_engine"
