`verilator_config

// Reset in checker properties
// A bound checker samples rst_n in "disable iff", which Verilator counts as a
// synchronous use of the asynchronous reset. The same builds are linted
// without checkers, where this warning stays on.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"

// Whole structs into checkers
// A checker takes a unit's port structs whole and looks only at the fields its
// properties need.
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/*"

// Arming flag of the RAM checker
// A RAM wrapper has no reset, so its checker starts its arming flag from a
// declared value instead.
lint_off -rule PROCASSINIT -file "*dv/checkers/ats_common_ram_chk.sv"
