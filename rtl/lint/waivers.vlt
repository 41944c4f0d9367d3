`verilator_config

// Package constants serve both builds and the testbench, so some are unused in one build
lint_off -rule UNUSEDPARAM -file "*etq_pkg.sv"
