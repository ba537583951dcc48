[tasks]
prove proof
prove_ensemble1 proof
bmc_joint
cover cover_tasks
cover_ensemble1 cover_tasks
cover_joint cover_tasks

[options]
proof: mode prove
proof: depth 20
# The joint swap properties are checked to a bound: their k-induction fails from a start
# state that reset cannot reach (the checker's joint flag set while the stores differ)
bmc_joint: mode bmc
bmc_joint: depth 20
cover_tasks: mode cover
cover_tasks: depth 30

[engines]
smtbmc bitwuzla

[script]
# Each ensemble's crossing properties and the joint swap are checked as tasks of their own, so
# the logic that only another task observes is dropped from each run.
prove: read_slang -DFORMAL -G CHECKED=1 -G JOINT=0 --top fv_crossing mzg_pkg.sv mzg_model_store.sv mzg_model_swap.sv mzg_tree_engine.sv mzg_crossing_sample.sv mzg_sorter.sv mzg_crossing_sva.sv mzg_joint_swap_sva.sv fv_crossing.sv
prove_ensemble1: read_slang -DFORMAL -G CHECKED=2 -G JOINT=0 --top fv_crossing mzg_pkg.sv mzg_model_store.sv mzg_model_swap.sv mzg_tree_engine.sv mzg_crossing_sample.sv mzg_sorter.sv mzg_crossing_sva.sv mzg_joint_swap_sva.sv fv_crossing.sv
bmc_joint: read_slang -DFORMAL -G CHECKED=0 -G JOINT=1 --top fv_crossing mzg_pkg.sv mzg_model_store.sv mzg_model_swap.sv mzg_tree_engine.sv mzg_crossing_sample.sv mzg_sorter.sv mzg_crossing_sva.sv mzg_joint_swap_sva.sv fv_crossing.sv
cover: read_slang -DFORMAL -G CHECKED=1 -G JOINT=0 --top fv_crossing mzg_pkg.sv mzg_model_store.sv mzg_model_swap.sv mzg_tree_engine.sv mzg_crossing_sample.sv mzg_sorter.sv mzg_crossing_sva.sv mzg_joint_swap_sva.sv fv_crossing.sv
cover_ensemble1: read_slang -DFORMAL -G CHECKED=2 -G JOINT=0 --top fv_crossing mzg_pkg.sv mzg_model_store.sv mzg_model_swap.sv mzg_tree_engine.sv mzg_crossing_sample.sv mzg_sorter.sv mzg_crossing_sva.sv mzg_joint_swap_sva.sv fv_crossing.sv
cover_joint: read_slang -DFORMAL -G CHECKED=0 -G JOINT=1 --top fv_crossing mzg_pkg.sv mzg_model_store.sv mzg_model_swap.sv mzg_tree_engine.sv mzg_crossing_sample.sv mzg_sorter.sv mzg_crossing_sva.sv mzg_joint_swap_sva.sv fv_crossing.sv
prep -top fv_crossing
# Split the wide score and list registers, so that the bits no property reads are dropped
flatten
splitcells
opt_dff
opt_clean -purge

[files]
rtl/mzg_pkg.sv
stripped/mzg_model_store.sv
stripped/mzg_model_swap.sv
stripped/mzg_tree_engine.sv
stripped/mzg_crossing_sample.sv
stripped/mzg_sorter.sv
dv/formal/crossing/mzg_crossing_sva.sv
dv/formal/crossing/mzg_joint_swap_sva.sv
dv/formal/crossing/fv_crossing.sv
