[tasks]
cover
prove

[options]
cover: mode cover
# The reset clears the mask history, so the first list with a passing candidate leaves after
# about 14 steps
cover: depth 16
# The cover traces are written by simulating each witness, because the solver's own VCD dump
# took much of the task. Measured side by side, the task fell from 39 s to 23 s of CPU.
cover: vcd_sim on
prove: mode prove
prove: depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL --top fv_sorter mzg_pkg.sv mzg_crossing_sample.sv mzg_sorter.sv mzg_sorter_sva.sv fv_sorter.sv
prep -top fv_sorter

[files]
rtl/mzg_pkg.sv
stripped/mzg_crossing_sample.sv
stripped/mzg_sorter.sv
dv/formal/sorter/mzg_sorter_sva.sv
dv/formal/sorter/fv_sorter.sv
