`verilator_config
// the checks take every value zero-extended to 64 bits
lint_off -rule WIDTHEXPAND -file "*dv/ctrl/wt_ctrl_tb.sv"
// cookie and transmit settings are checked by the top-level tests, and some
// accesses check only their response
lint_off -rule UNUSEDSIGNAL -file "*dv/ctrl/wt_ctrl_tb.sv"
// the counter tests preset several counter halves with force and release,
// which Verilator takes for a second driver
lint_off -rule MULTIDRIVEN -file "*rtl/ctrl/wt_counters.sv"
