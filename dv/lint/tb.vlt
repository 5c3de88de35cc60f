`verilator_config
// A unit-level testbench build leaves constants of the shared package unused
lint_off -rule UNUSEDPARAM -file "*/wt_synp_pkg.sv"
// the digest helpers take the whole digest and use one field of it
lint_off -rule UNUSEDSIGNAL -file "*/wt_synp_pkg.sv" -match "*function variable*digest*"
