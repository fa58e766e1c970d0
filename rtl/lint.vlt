`verilator_config
// A build takes one of the two configurations
lint_off -rule UNUSEDPARAM -file "*/apf_pkg.sv" -match "Parameter is not used: '*Cfg'"
// The helper functions read only some bits of their arguments
lint_off -rule UNUSEDSIGNAL -file "*/apf_pkg.sv" -match "Bits of function variable are not used: *"
// The L2 takes only the address, lane, feedback, APB, age and counter parameters of the
// engine's package, so most of them are unused when the L2 is linted alone
lint_off -rule UNUSEDPARAM -file "*/apf_pkg.sv"
// The bank finds its install's empty slot from its stage registers, and the constant only names
// that distance
lint_off -rule UNUSEDPARAM -file "*/apf_l2_pkg.sv" -match "Parameter is not used: 'InstallGap'"
