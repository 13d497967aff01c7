`verilator_config
// Package constants are shared by all units; each unit uses only some.
lint_off -rule UNUSEDPARAM -file "*/rtl/common/dld_pkg.sv"
