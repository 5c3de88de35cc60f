`verilator_config
// Every waiver names its reason.

// rst_n is the asynchronous reset of every flop and the disable condition of
// the concurrent assertions, which Verilator reports as mixed use
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"
