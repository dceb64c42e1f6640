`verilator_config

// Package constants are shared with software and the testbench, not all are used in RTL
lint_off -rule UNUSEDPARAM -file "*olt_pkg.sv"
