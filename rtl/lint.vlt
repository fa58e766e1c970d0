`verilator_config
// The package serves every unit, and each unit uses only part of it
lint_off -rule UNUSEDPARAM -file "*/apf_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/apf_pkg.sv"
