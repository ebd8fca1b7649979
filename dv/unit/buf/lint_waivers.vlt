`verilator_config
// The shared package holds constants for every unit, and each unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/bpsw_pkg.sv"
