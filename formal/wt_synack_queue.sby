[tasks]
order

[options]
timeout 600
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang --ignore-assertions rtl/wt_synp_pkg.sv rtl/common/wt_ram_1r1w.sv rtl/tx/wt_synack_queue.sv wt_synack_queue_formal_dut.sv --top wt_synack_queue_formal_dut -G FRAMES=2
read_slang -D FORMAL rtl/wt_synp_pkg.sv wt_synack_queue_formal.sv --top wt_synack_queue_formal -G FRAMES=2
prep -top wt_synack_queue_formal

[files]
rtl ../rtl
wt_synack_queue_formal_dut.sv
wt_synack_queue_formal.sv
