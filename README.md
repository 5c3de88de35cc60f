# Wateree-SYNP

Wateree-SYNP is a 100 Gb/s TCP SYN-flood proxy engine for the receive path
of a SmartNIC. It answers SYNs of proxied services with SipHash SYN
cookies, tags returning ACKs whose cookie checks out for the host agent,
and remembers verified connections as 12-bit fingerprints in a
262,144-slot cuckoo filter in on-chip SRAM, which the host agent fills and
empties with commands. It runs on one clock at 425 MHz (ASAP7) with
512-bit AXI4-Stream data paths.

```
 MAC RX ─┬─> parser/realigner ─> flow hasher ─┬─> cuckoo lookup ───┐
         │        │    (4-tuple)     (digest) └─> cookie engine ───┤
         │        └─> policy match + rate meter ───────────────────┤
         │                                                         v
         └─> delay line (D = 64 cycles, RAM) ─────────────────> verdict/steer
                                                      ┌────────────┼───────────┐
                                                      v            v           v
                                         host output FIFO      SYN-ACK       drop
                                        + tag/metadata        builder queue  (counted)
                                                │                  │
                                             Host RX        TX arbiter <── Host TX
                                                                   │
 Command ──> host command unit ──> cuckoo maintenance engine     MAC TX
 Completion <──────────────────────────┘
 AXI4-Lite ──> registers, epoch, keys, MSS table, policy table, counters
```

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, one module per file, file list `rtl/wt_synp.f` |
| `sw/` | C register header `wt_synp_regs.h` |
| `dv/` | Testbenches (top level and filter unit), reference model, stimulus in `dv/tests/cases/` |
| `doc/` | Specification (`interface.rst`), design notes and the design review table |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |
| `scripts/` | Test runner, elaboration and mutant scripts |

## Running

The test command, as CI runs it on a clean clone:

```
make lint elab test
```

`bash .ci/run` installs the Debian and Python packages the tests use
(libssl-dev, tshark, Scapy in a virtual environment under `build/`) and
then runs the same targets. Verilator 5.052, slang, Verible and Yosys with
read_slang must be on PATH.

## Features

The feature list and measured results are filled in as the units land.

## Known issues

| Item | Reason |
|---|---|
