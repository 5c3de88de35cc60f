[tasks]
order

[options]
timeout 600
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions rtl/wt_synp_pkg.sv rtl/common/wt_fifo.sv rtl/host/wt_host_cmd.sv wt_host_cmd_formal_dut.sv --top wt_host_cmd_formal_dut -G CMD_DEPTH=2 -G CPL_DEPTH=2
read_slang -D FORMAL rtl/wt_synp_pkg.sv wt_host_cmd_formal.sv --top wt_host_cmd_formal -G CMD_DEPTH=2 -G CPL_DEPTH=2
prep -top wt_host_cmd_formal

[files]
rtl ../rtl
wt_host_cmd_formal_dut.sv
wt_host_cmd_formal.sv
