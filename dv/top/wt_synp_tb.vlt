`verilator_config
// Lint waivers for the top-level testbench only. Every waiver names its reason.

// Scoreboard state in the clocked monitors is updated with blocking assignments on purpose,
// because class calls in the same process must see the new value.
lint_off -rule BLKSEQ -file "*dv/top/*"

// Testbench variables start from declared values and are then driven from processes.
lint_off -rule PROCASSINIT -file "*dv/top/*"

// Every monitor records the last cycle with traffic for the idle check.
lint_off -rule MULTIDRIVENPROC -file "*dv/top/*"

// The testbench drives rst_n into the DUT's asynchronous reset and samples it in its monitors.
lint_off -rule SYNCASYNCNET -file "*dv/top/*"

// Class fields are set through handles, which the lint does not follow.
lint_off -rule UNDRIVEN -file "*dv/common/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/common/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/top/*"
lint_off -rule UNUSEDPARAM -file "*dv/top/*"

// Frame bytes, cycle counts and register values mix widths freely in the testbench.
lint_off -rule WIDTHEXPAND -file "*dv/*"
lint_off -rule WIDTHTRUNC -file "*dv/*"

// The clock interface and the register client class sit in the testbench files that use them.
lint_off -rule DECLFILENAME -file "*dv/top/*"

// Class headers are included into the testbench package, so their names differ from the file.
lint_off -rule DECLFILENAME -file "*dv/common/*"

// Constructor arguments share the names of the fields they set.
lint_off -rule VARHIDDEN -file "*dv/common/*"
