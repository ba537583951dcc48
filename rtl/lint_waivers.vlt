`verilator_config
// Package functions take the whole configuration struct and read only some fields of it.
lint_off -rule UNUSEDSIGNAL -file "*/mzg_pkg.sv" -match "*'cfg'*"
