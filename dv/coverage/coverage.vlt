`verilator_config
// Lint waivers of the coverage build. Every waiver names its reason.

// The covergroup expansion of Verilator declares members and locals that nothing reads, and a
// cover module watches only some fields of the records it is bound to.
lint_off -rule UNUSEDSIGNAL -file "*dv/coverage/*"

// Sampled values are set with blocking assignments on purpose, because the sample call in the
// same process must see the new value.
lint_off -rule BLKSEQ -file "*dv/coverage/*"

// Only the code coverage of the RTL is reported, so the testbench gets no line or branch points.
// Its covergroups stay.
coverage_off -file "*dv/*"
