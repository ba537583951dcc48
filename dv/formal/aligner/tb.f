rtl/mzg_pkg.sv
rtl/mzg_aligner.sv
dv/formal/aligner/mzg_aligner_sva.sv
dv/formal/common/fv_timing.sv
dv/formal/aligner/tb_aligner_sva.sv
