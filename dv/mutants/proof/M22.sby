[options]
mode prove
depth 6
timeout 600

# k-induction on the miter's invariants. abc pdr on the bit-level model of the
# full-width RAM words and smtbmc yices both ran past 600 seconds undecided.
[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions gold/wt_synp_pkg.sv gold/common/wt_ram_1r1w.sv gold/host/wt_host_fifo.sv M22_fifo.sv --top wt_m22_fifo
hierarchy -top wt_m22_fifo
proc
flatten
rename wt_m22_fifo wt_m22_gold
design -stash gold
read_slang --ignore-assertions gate/wt_synp_pkg.sv gate/common/wt_ram_1r1w.sv gate/host/wt_host_fifo.sv M22_fifo.sv --top wt_m22_fifo
hierarchy -top wt_m22_fifo
proc
flatten
rename wt_m22_fifo wt_m22_gate
design -stash gate
design -copy-from gold -as wt_m22_gold wt_m22_gold
design -copy-from gate -as wt_m22_gate wt_m22_gate
read_slang -D FORMAL gold/wt_synp_pkg.sv M22_miter.sv --top wt_m22_miter
prep -top wt_m22_miter

[files]
gold
gate
M22_fifo.sv
M22_miter.sv
