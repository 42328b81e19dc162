`verilator_config

// Package constants
// ats_pkg holds the widths and sizes of every unit, and one build uses only
// some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/ats_pkg.sv"

// The CRC package serves the cell CRC of the FI and the checks of both
// variants, and a build or a lone unit uses only some of its constants.
lint_off -rule UNUSEDPARAM -file "*rtl/common/ats_crc32_pkg.sv"
