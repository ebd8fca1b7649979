`verilator_config
// The package holds constants for every unit; a build of one unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*/bpsw_pkg.sv"
