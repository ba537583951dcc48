`verilator_config

// The checking helpers of tb_cluster.sv, the crossing word builder of the driver, the queueing
// task and the stimulus functions are compiled once (no_inline_task) instead of copied into
// every call. They update the bench's tallies, queues and stimulus, which Verilator reports as
// an error in a task that is not inlined.
lint_off -rule IMPURE -file "*dv/unit/cluster/tb_cluster.sv"
