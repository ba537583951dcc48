`verilator_config

// The common tasks of tb_top.sv and the grid helpers of the tests are compiled once
// (no_inline_task) instead of copied into every call. They use the bench's own variables, which
// a task that is not inlined may not do without this waiver. Tasks that write the ports of the
// block stay inlined.
lint_off -rule IMPURE -file "*dv/top/tb_top.sv"
lint_off -rule IMPURE -file "*dv/top/tests/*.svh"
