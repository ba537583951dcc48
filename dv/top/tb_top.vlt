`verilator_config

// The common tasks of tb_top.sv are compiled once (no_inline_task) instead of copied into every
// call. They use the bench's own variables, which Verilator reports as an error in a task that
// is not inlined. Tasks that write the ports of the block stay inlined.
lint_off -rule IMPURE -file "*dv/top/tb_top.sv"
