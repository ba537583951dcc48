`verilator_config

// The queueing functions of tb_regmap.sv are compiled once (no_inline_task) instead of copied
// into each of about 250 calls. They add to the bench's access queue, which Verilator reports
// as an error in a function that is not inlined.
lint_off -rule IMPURE -file "*dv/unit/regmap/tb_regmap.sv"
