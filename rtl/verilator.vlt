`verilator_config

// Shared constants that a given build does not use
lint_off -rule UNUSEDPARAM -file "*/sol_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/sol_itc_pkg.sv"
