rtl/filter/wt_cuckoo_alt.sv
rtl/filter/wt_cuckoo_bucket.sv
rtl/filter/wt_cuckoo_banks.sv
rtl/filter/wt_cuckoo_lookup.sv
rtl/filter/wt_cuckoo_stash.sv
rtl/filter/wt_cuckoo_scoreboard.sv
rtl/filter/wt_cuckoo_command.sv
rtl/filter/wt_cuckoo_chain.sv
rtl/filter/wt_cuckoo_sweep.sv
rtl/filter/wt_cuckoo_filter.sv
