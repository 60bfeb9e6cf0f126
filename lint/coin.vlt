`verilator_config
// Package constants are shared by every unit, and each unit uses only a subset of them
lint_off -rule UNUSEDPARAM -file "*/thy_coin_pkg.sv"
