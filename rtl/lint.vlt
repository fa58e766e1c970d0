`verilator_config
// A build takes one of the two configurations
lint_off -rule UNUSEDPARAM -file "*/apf_pkg.sv" -match "Parameter is not used: '*Cfg'"
// The helper functions read only some bits of their arguments
lint_off -rule UNUSEDSIGNAL -file "*/apf_pkg.sv" -match "Bits of function variable are not used: *"
