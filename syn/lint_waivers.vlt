`verilator_config
// The package holds constants for every build and unit, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*/saw_pkg.sv"
