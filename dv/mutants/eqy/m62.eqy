# Row m62 of mutants.tsv against the unmodified framer at the default configuration. The closing
# assertions are not read, because they do not drive the ports. The gate copy of the framer is
# written by prove.sh, which applies the row.

[gold]
read_slang --ignore-assertions --top mzg_out_framer mzg_pkg.sv mzg_out_framer.sv
prep -top mzg_out_framer
async2sync

[gate]
read_slang --ignore-assertions --top mzg_out_framer mzg_pkg.sv mutant/mzg_out_framer.sv
prep -top mzg_out_framer
async2sync

[strategy sat]
use sat
depth 5
