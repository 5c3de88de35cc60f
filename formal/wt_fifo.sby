[tasks]
depth3
depth4

[options]
timeout 600
mode prove

[engines]
abc pdr

[script]
depth3: read_slang --ignore-assertions wt_fifo.sv wt_fifo_formal_dut.sv --top wt_fifo_formal_dut -G DEPTH=3
depth4: read_slang --ignore-assertions wt_fifo.sv wt_fifo_formal_dut.sv --top wt_fifo_formal_dut -G DEPTH=4
depth3: read_slang -D FORMAL wt_fifo_formal.sv --top wt_fifo_formal -G DEPTH=3
depth4: read_slang -D FORMAL wt_fifo_formal.sv --top wt_fifo_formal -G DEPTH=4
prep -top wt_fifo_formal

[files]
../rtl/common/wt_fifo.sv
wt_fifo_formal_dut.sv
wt_fifo_formal.sv
