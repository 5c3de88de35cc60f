[tasks]
control
progress
contents
reach

[options]
timeout 600
control: mode prove
progress: mode bmc
progress: depth 70
contents: mode bmc
contents: depth 17
reach: mode cover
reach: depth 17

[engines]
control: abc pdr
progress: abc bmc3
contents: abc bmc3
reach: smtbmc yices

[script]
control: read_slang --ignore-assertions rtl/wt_synp_pkg.sv rtl/common/wt_ram_sp.sv rtl/common/wt_fifo.sv -f rtl/filter/wt_cuckoo_filter.f wt_cuckoo_formal_dut.sv --top wt_cuckoo_formal_dut
progress: read_slang --ignore-assertions rtl/wt_synp_pkg.sv rtl/common/wt_ram_sp.sv rtl/common/wt_fifo.sv -f rtl/filter/wt_cuckoo_filter.f wt_cuckoo_formal_dut.sv --top wt_cuckoo_formal_dut -G STASH_ENTRIES=2 -G MAX_RELOCATIONS=2 -G DRAIN_LEVEL=1
contents: read_slang --ignore-assertions rtl/wt_synp_pkg.sv rtl/common/wt_ram_sp.sv rtl/common/wt_fifo.sv -f rtl/filter/wt_cuckoo_filter.f wt_cuckoo_formal_dut.sv --top wt_cuckoo_formal_dut -G STASH_ENTRIES=2 -G MAX_RELOCATIONS=2 -G DRAIN_LEVEL=1
reach: read_slang --ignore-assertions rtl/wt_synp_pkg.sv rtl/common/wt_ram_sp.sv rtl/common/wt_fifo.sv -f rtl/filter/wt_cuckoo_filter.f wt_cuckoo_formal_dut.sv --top wt_cuckoo_formal_dut -G STASH_ENTRIES=2 -G MAX_RELOCATIONS=2 -G DRAIN_LEVEL=1
control: read_slang -D FORMAL rtl/wt_synp_pkg.sv wt_cuckoo_formal.sv --top wt_cuckoo_formal -G CONTENTS=0
progress: read_slang -D FORMAL rtl/wt_synp_pkg.sv wt_cuckoo_formal.sv --top wt_cuckoo_formal -G STASH_ENTRIES=2 -G MAX_RELOCATIONS=2 -G CONTROL=0 -G CONTENTS=0 -G PROGRESS=1
contents: read_slang -D FORMAL rtl/wt_synp_pkg.sv wt_cuckoo_formal.sv --top wt_cuckoo_formal -G STASH_ENTRIES=2 -G MAX_RELOCATIONS=2 -G NARROW=1 -G CONTROL=0
reach: read_slang -D FORMAL rtl/wt_synp_pkg.sv wt_cuckoo_formal.sv --top wt_cuckoo_formal -G STASH_ENTRIES=2 -G MAX_RELOCATIONS=2 -G NARROW=1 -G CONTROL=0 -G CONTENTS=0 -G REACH=1
prep -top wt_cuckoo_formal
control: cutpoint wt_cuckoo_formal_dut/n:*u_banks* wt_cuckoo_formal_dut/t:$mem_v2 %i
progress: cutpoint wt_cuckoo_formal_dut/n:*u_banks* wt_cuckoo_formal_dut/t:$mem_v2 %i

[files]
rtl ../rtl
wt_cuckoo_formal_dut.sv
wt_cuckoo_formal.sv
