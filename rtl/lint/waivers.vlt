`verilator_config
// Every waiver names its reason.

// rst_n is the asynchronous reset of every flop and the disable condition of
// the concurrent assertions, which Verilator reports as mixed use
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"

// the digest helpers take the whole digest and use one field of it
lint_off -rule UNUSEDSIGNAL -file "*/wt_synp_pkg.sv" -match "*function variable*digest*"

// the reduced configuration is for the filter unit testbench and formal runs
lint_off -rule UNUSEDPARAM -file "*/wt_synp_pkg.sv" -match "*WT_CFG_SMALL*"
