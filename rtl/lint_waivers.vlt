`verilator_config
// Package functions take the whole configuration struct and read only some fields of it.
lint_off -rule UNUSEDSIGNAL -file "*/mzg_pkg.sv" -match "*'cfg'*"
// The reset is read synchronously only by the disable clauses of assertions.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_sync_n'*"
// Geometry constants of the package are shared, and each build uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/mzg_pkg.sv"
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n_i'*"
lint_off -rule UNUSEDPARAM -file "*/mzg_sums_pkg.sv"
// The synchronizer's last flop is the block's reset, so assertions read it synchronously too.
lint_off -rule SYNCASYNCNET -file "*" -match "*'mzg_top.u_reset_sync.sync_q'*"
