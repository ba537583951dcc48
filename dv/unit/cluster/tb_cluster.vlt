`verilator_config

// The checking helpers of tb_cluster.sv, the crossing word builder of the driver and the
// queueing task are compiled once (no_inline_task) instead of copied into every call. They
// update the bench's tallies and queues, which Verilator reports as an error in a task that is
// not inlined.
//
// The stimulus functions (clear_stim, put, random_stim, random_offsets) stay inlined. In the
// inlined copies of an unrolled loop Verilator moves some $urandom draws out of source order
// (the random tower fields of test_pileup among them). Compiled once, the calls keep the source
// order, which changes every random crossing after that test and the check count.
lint_off -rule IMPURE -file "*dv/unit/cluster/tb_cluster.sv"
