[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
# x copies, power-up state at x
read_slang --ignore-assertions --no-implicit-memories gold/wt_synp_pkg.sv gold/hash/wt_siphash_pkg.sv gold/hash/wt_siphash_round.sv gold/hash/wt_siphash_stage.sv gold/hash/wt_siphash_chain.sv gold/hash/wt_cookie.sv --top wt_cookie
prep -flatten -top wt_cookie
async2sync
rename wt_cookie wt_cookie_gold_x
xprop -split-outputs -assume-def-inputs -required -formal wt_cookie_gold_x
design -stash gold_x

read_slang --ignore-assertions --no-implicit-memories gate/wt_synp_pkg.sv gate/hash/wt_siphash_pkg.sv gate/hash/wt_siphash_round.sv gate/hash/wt_siphash_stage.sv gate/hash/wt_siphash_chain.sv gate/hash/wt_cookie.sv --top wt_cookie
prep -flatten -top wt_cookie
async2sync
rename wt_cookie wt_cookie_gate_x
xprop -split-outputs -assume-def-inputs -required -formal wt_cookie_gate_x
design -stash gate_x

# zero copies, MSS tree result cut out to ports
# The buffers go in before any opt_clean so that best_index and best_value
# keep their own drivers. The cut would otherwise act on whichever alias
# opt_clean kept and could join the two ports, which the select check
# after prep rejects.
read_slang --ignore-assertions --no-implicit-memories gold/wt_synp_pkg.sv gold/hash/wt_siphash_pkg.sv gold/hash/wt_siphash_round.sv gold/hash/wt_siphash_stage.sv gold/hash/wt_siphash_chain.sv gold/hash/wt_cookie.sv --top wt_cookie
insbuf wt_cookie
expose -cut -sep _ wt_cookie/w:best_index wt_cookie/w:best_value
prep -flatten -top wt_cookie
async2sync
setundef -zero -init wt_cookie
select -assert-none wt_cookie/w:best_index_i wt_cookie/w:best_value_i %u %co* wt_cookie/w:best_index wt_cookie/w:best_value %u %i
rename wt_cookie wt_cookie_gold
design -stash gold

read_slang --ignore-assertions --no-implicit-memories gate/wt_synp_pkg.sv gate/hash/wt_siphash_pkg.sv gate/hash/wt_siphash_round.sv gate/hash/wt_siphash_stage.sv gate/hash/wt_siphash_chain.sv gate/hash/wt_cookie.sv --top wt_cookie
insbuf wt_cookie
expose -cut -sep _ wt_cookie/w:best_index wt_cookie/w:best_value
prep -flatten -top wt_cookie
async2sync
setundef -zero -init wt_cookie
select -assert-none wt_cookie/w:best_index_i wt_cookie/w:best_value_i %u %co* wt_cookie/w:best_index wt_cookie/w:best_value %u %i
rename wt_cookie wt_cookie_gate
design -stash gate

# miter
design -copy-from gold_x -as wt_cookie_gold_x wt_cookie_gold_x
design -copy-from gate_x -as wt_cookie_gate_x wt_cookie_gate_x
design -copy-from gold -as wt_cookie_gold wt_cookie_gold
design -copy-from gate -as wt_cookie_gate wt_cookie_gate
read_slang -D FORMAL gold/wt_synp_pkg.sv M09_miter.sv --top wt_cookie_miter
prep -flatten -top wt_cookie_miter
# The x copies keep their undefined flop init, which -keepdc leaves unmerged.
opt -full -keepdc
stat

[files]
gold
gate
M09_miter.sv
