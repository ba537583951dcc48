[tasks]
prove proof
prove_ensemble1 proof
prove_joint
bmc_lists
cover cover_tasks
cover_ensemble1 cover_tasks
cover_joint cover_tasks

[options]
proof: mode prove
proof: depth 20
# The joint swap properties close at depth 6 with the swap state invariants of their checker
prove_joint: mode prove
prove_joint: depth 6
# Both lists leaving together is checked to a bound: it rests on the two sorters and sixteen
# engines staying in step, for which no invariant is written. The first lists leave at step 21
# from reset, so a bound of 20 saw only invalid lists, and 40 takes in the lists after them.
bmc_lists: mode bmc
bmc_lists: depth 40
cover_tasks: mode cover
cover_tasks: depth 30

[engines]
# Yices ran the 40 steps of the list bound in 158 s of CPU, where bitwuzla took 204 s for 20
# steps. A copy of the checker that also asserted that no list is valid failed at step 21.
bmc_lists: smtbmc yices
~bmc_lists: smtbmc bitwuzla

[script]
# Each ensemble's crossing properties, the joint swap and the lists are checked as tasks of
# their own, so the logic that only another task observes is dropped from each run.
prove: read_slang -DFORMAL --unroll-limit 100000 -G CHECKED=1 -G JOINT=0 --top fv_crossing mzg_pkg.sv mzg_model_copy.sv mzg_model_scrub.sv mzg_model_read.sv mzg_model_store.sv mzg_model_swap.sv mzg_tree_engine.sv mzg_crossing_sample.sv mzg_sorter.sv mzg_crossing_sva.sv mzg_joint_swap_sva.sv fv_timing.sv fv_release.sv fv_crossing.sv
prove_ensemble1: read_slang -DFORMAL --unroll-limit 100000 -G CHECKED=2 -G JOINT=0 --top fv_crossing mzg_pkg.sv mzg_model_copy.sv mzg_model_scrub.sv mzg_model_read.sv mzg_model_store.sv mzg_model_swap.sv mzg_tree_engine.sv mzg_crossing_sample.sv mzg_sorter.sv mzg_crossing_sva.sv mzg_joint_swap_sva.sv fv_timing.sv fv_release.sv fv_crossing.sv
prove_joint: read_slang -DFORMAL --unroll-limit 100000 -G CHECKED=0 -G JOINT=1 --top fv_crossing mzg_pkg.sv mzg_model_copy.sv mzg_model_scrub.sv mzg_model_read.sv mzg_model_store.sv mzg_model_swap.sv mzg_tree_engine.sv mzg_crossing_sample.sv mzg_sorter.sv mzg_crossing_sva.sv mzg_joint_swap_sva.sv fv_timing.sv fv_release.sv fv_crossing.sv
bmc_lists: read_slang -DFORMAL --unroll-limit 100000 -G CHECKED=0 -G JOINT=0 -G LISTS=1 --top fv_crossing mzg_pkg.sv mzg_model_copy.sv mzg_model_scrub.sv mzg_model_read.sv mzg_model_store.sv mzg_model_swap.sv mzg_tree_engine.sv mzg_crossing_sample.sv mzg_sorter.sv mzg_crossing_sva.sv mzg_joint_swap_sva.sv fv_timing.sv fv_release.sv fv_crossing.sv
cover: read_slang -DFORMAL --unroll-limit 100000 -G CHECKED=1 -G JOINT=0 --top fv_crossing mzg_pkg.sv mzg_model_copy.sv mzg_model_scrub.sv mzg_model_read.sv mzg_model_store.sv mzg_model_swap.sv mzg_tree_engine.sv mzg_crossing_sample.sv mzg_sorter.sv mzg_crossing_sva.sv mzg_joint_swap_sva.sv fv_timing.sv fv_release.sv fv_crossing.sv
cover_ensemble1: read_slang -DFORMAL --unroll-limit 100000 -G CHECKED=2 -G JOINT=0 --top fv_crossing mzg_pkg.sv mzg_model_copy.sv mzg_model_scrub.sv mzg_model_read.sv mzg_model_store.sv mzg_model_swap.sv mzg_tree_engine.sv mzg_crossing_sample.sv mzg_sorter.sv mzg_crossing_sva.sv mzg_joint_swap_sva.sv fv_timing.sv fv_release.sv fv_crossing.sv
cover_joint: read_slang -DFORMAL --unroll-limit 100000 -G CHECKED=0 -G JOINT=1 --top fv_crossing mzg_pkg.sv mzg_model_copy.sv mzg_model_scrub.sv mzg_model_read.sv mzg_model_store.sv mzg_model_swap.sv mzg_tree_engine.sv mzg_crossing_sample.sv mzg_sorter.sv mzg_crossing_sva.sv mzg_joint_swap_sva.sv fv_timing.sv fv_release.sv fv_crossing.sv
prep -top fv_crossing
# Split the wide score and list registers, so that the bits no property reads are dropped
flatten
splitcells
opt_dff
opt_clean -purge

[files]
rtl/mzg_pkg.sv
stripped/mzg_model_copy.sv
stripped/mzg_model_scrub.sv
stripped/mzg_model_read.sv
stripped/mzg_model_store.sv
stripped/mzg_model_swap.sv
stripped/mzg_tree_engine.sv
stripped/mzg_crossing_sample.sv
stripped/mzg_sorter.sv
dv/formal/crossing/mzg_crossing_sva.sv
dv/formal/crossing/mzg_joint_swap_sva.sv
dv/formal/common/fv_timing.sv
dv/formal/common/fv_release.sv
dv/formal/crossing/fv_crossing.sv
