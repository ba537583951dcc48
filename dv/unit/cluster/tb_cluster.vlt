`verilator_config

// The checking helpers of tb_cluster.sv, the crossing word builder of the driver and the
// queueing task are compiled once (no_inline_task) instead of copied into every call. They
// update the bench's tallies and queues, which Verilator reports as an error in a task that is
// not inlined.
//
// The stimulus functions (clear_stim, put, random_stim, random_offsets) stay inlined. Verilator
// reorders the inlined statements of an unrolled call, and with them the $urandom draws, so a
// call compiled once draws the numbers in another order and the random crossings change.
lint_off -rule IMPURE -file "*dv/unit/cluster/tb_cluster.sv"
