# Row m112 of mutants.tsv: the cluster finder at the default configuration, without its closing
# assertions, which drive no port. The finder's grid loops run past the front end's default
# unroll limit.
read_slang --ignore-assertions --unroll-limit=100000 --top mzg_cluster mzg_pkg.sv mzg_crossing_sample.sv mzg_cluster.sv
hierarchy -top mzg_cluster
proc
write_rtlil netlist.il
