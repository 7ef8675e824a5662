`verilator_config
// package constants are shared by all units, not every build uses every one
lint_off -rule UNUSEDPARAM -file "*/olm_pkg.sv"
