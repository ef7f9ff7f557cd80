# Smithers-MBIST

Smithers-MBIST is a memory built-in self-test and repair subsystem for one
compute tile of an inference accelerator. It tests 48 SRAM, register file and
ROM instances with four concurrent March controllers at 533 MHz, under a
power budget, through an APB4 slave. It is written in Verilog-2005 and
verified with a C++ Verilator harness.

```
 APB --> apb_slave --> cmd_arbiter --> csr --> scheduler --> controller[0..3]
                           ^                                    | lane buses
          TAP (not built) -+                                    v
                                 functional side --> collar[0..N-1] --> macros
                                                         | comparator
                                              sticky and dynamic fails
```

## Features

| Feature | State in this release |
|---|---|
| APB4 slave, command arbiter, register file with lock and PSLVERR rules | built |
| Scheduler: 16 groups, banked invocation, power budget, abort | built |
| Four controllers, one lane per shape, built-in March C+ and ROM read, 64-word user microcode | built |
| Address orders up and down, column-fast, row-fast, address complement; topology tables | built |
| Backgrounds solid, checkerboard, row and column stripe, LFSR, with bit scramble | built |
| Hold, timed retention pause, wait for release | built |
| Collars for SRAM, register file and ROM, two-stage comparator, sticky and dynamic fail | built |
| IEEE 1149.1 TAP and command crossing | not built |
| Diagnostic log, stop and resume, bitmap stream | not built |
| Redundancy analysis, repair chain, fuse controller | not built |
| ROM MISR test | not built |
| Scan isolation modes | not built |

## Layout

| Folder | Contents |
|---|---|
| rtl/ | RTL, include files, file lists (smb_tile.f full tile, smb_reduced.f reduced test build) |
| rtl/sva/ | bound SystemVerilog checkers |
| dv/ | Verilator harness, reference model, tests, unit benches, mutation table |
| doc/ | interface specification, architecture, design review, verification plan |
| syn/ | lint waivers and elaboration script |
| sw/ | C register header |

## Use

`make test` builds and runs every test and ends with a line `N passed, M failed`.
`make lint` and `make elab` run Verilator and slang lint and the Yosys
elaboration checks. `.ci/run` installs what it needs and runs all three.

## Measured results

Measured results are filled in from the make targets named beside them.

## Known issues

| Item | Reason |
|---|---|
| TAP, diagnostic log, redundancy analysis, repair and fuse controller, ROM MISR, scan isolation | not built in this release |
| repair_ready rises right after reset with no repair applied | the fuse controller is not built |
