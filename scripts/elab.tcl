# Elaboration check: no latch, no combinational loop, no undriven or multiply driven net
yosys read_slang --ignore-assertions -f rtl/wt_synp.f --top wt_synp_top
yosys hierarchy -check -top wt_synp_top
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
yosys stat -top wt_synp_top
