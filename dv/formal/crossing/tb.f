rtl/mzg_pkg.sv
rtl/mzg_model_copy.sv
rtl/mzg_model_scrub.sv
rtl/mzg_model_read.sv
rtl/mzg_model_store.sv
rtl/mzg_model_swap.sv
rtl/mzg_tree_engine.sv
rtl/mzg_crossing_sample.sv
rtl/mzg_sorter.sv
dv/formal/crossing/mzg_crossing_sva.sv
dv/formal/crossing/mzg_joint_swap_sva.sv
dv/formal/common/fv_timing.sv
dv/formal/crossing/tb_crossing_sva.sv
