`verilator_config

// A package holds constants for several modules, and no single top uses all of them
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// The last level of the ALU carry tree produces only carries, and its group
// propagate is left for synthesis to remove
lint_off -rule UNUSEDSIGNAL -file "*/mns_stage_alu.sv" -match "*group_propagate*"
