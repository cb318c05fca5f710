`verilator_config

// A package holds constants for several modules, and no single top uses all of them
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
