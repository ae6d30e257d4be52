`verilator_config

// Shared constants that a given build does not use
lint_off -rule UNUSEDPARAM -file "*/sol_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/sol_itc_pkg.sv"

// The assertions read rst_n in their disable condition, which is no synchronous use of the reset
lint_off -rule SYNCASYNCNET -file "*/sol_*.sv" -match "*rst_n*"
