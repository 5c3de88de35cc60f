`verilator_config
// Lint waivers for the parser unit testbench only. Every waiver names its reason.

// The frame class sits in the testbench package, so its name differs from the file.
lint_off -rule DECLFILENAME -file "*dv/parser/*"

// The record checker counts errors with blocking assignments, read by the final report.
lint_off -rule BLKSEQ -file "*dv/parser/*"

// Only the header record is checked, so the beat, option and status outputs stay unread, and
// class fields are set and read through handles, which the lint does not follow.
lint_off -rule UNUSEDSIGNAL -file "*dv/parser/*"
lint_off -rule UNDRIVEN -file "*dv/parser/*"
