rtl/mzg_pkg.sv
rtl/mzg_model_swap.sv
dv/formal/model_swap/mzg_model_swap_sva.sv
dv/formal/model_swap/tb_model_swap_sva.sv
