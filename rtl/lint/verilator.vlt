`verilator_config

// Package constants
// ats_pkg holds the widths and sizes of every unit, and one build uses only
// some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/ats_pkg.sv"
