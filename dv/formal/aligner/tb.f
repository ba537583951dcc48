rtl/mzg_pkg.sv
rtl/mzg_aligner.sv
dv/formal/aligner/mzg_aligner_sva.sv
dv/formal/aligner/tb_aligner_sva.sv
