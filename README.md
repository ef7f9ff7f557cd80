# Smithers-MBIST

Smithers-MBIST is a memory built-in self-test and repair subsystem for one
compute tile of an inference accelerator. It tests the tile's 48 SRAM,
register file and ROM instances with four concurrent March controllers at
533 MHz under a programmable power budget, analyses two-dimensional
redundancy on the fly, logs fails for diagnosis, checks the ROMs by
signature and repairs through fuses. It is controlled through an APB4 slave
and an IEEE 1149.1 TAP. It is written in Verilog-2005 and verified with a
C++ Verilator harness.

```
 APB  --> apb_slave --+
                      +--> cmd_arbiter --> csr --> scheduler --> controller 0..3
 JTAG --> tap --> tap_cdc                  |                        | lane buses
                                           |                        v
 functional side ------------------------> | ------------------> collar 0..N-1 <--> macros
                                           |                     comparator
                                           |                        |
                     +---------------------+------------------------+
                     |                     |                        |
                fail tree -> diag_log   ra_slice 0..39          rom_misr 0..1
                     |        | bitmap     |
                     |        v stream     v
                     |    m_bitmap_*    repair_seg chain <--> fuse_ctrl <--> fuse array
                     v
        mbist_done, mbist_fail, mbist_dyn_fail, repair_ready
```

## Features

| Feature | Release state |
|---|---|
| APB4 slave with two wait states, command arbiter, register lock, PSLVERR rules | built |
| IEEE 1149.1 TAP with IDCODE, BYPASS, MBIST_ACCESS and MBIST_STATUS over a request and acknowledge crossing | built |
| Scheduler: 16 groups, banked invocation, power budget with registered headroom, abort | built |
| Four controllers with one lane per shape, built-in March C+ and ROM read, 64-word user microcode | built |
| Controller count (1 to 4), shapes without instances and the geometry of shapes A and B set by the file list | built |
| Layout build of one controller with eight collars on ASAP7 SRAM macros, with `make pnr` | built |
| Address orders column-fast, row-fast and address complement, up and down, per-shape topology tables | built |
| Backgrounds solid, checkerboard, row and column stripe and LFSR on physical cells, with bit scramble | built |
| Spare-row pass and spare I/O columns tested, spare-only fails reported apart | built |
| Hold within two cycles, exact retention pause, wait for release across lanes | built |
| Collars for SRAM, register file and ROM with a plain one-register functional path | built |
| Scan isolation modes black box, transparency and fake word | built |
| Fail tree, 32-record diagnostic log, overflow count, stop on the Nth fail, resume, 64-bit bitmap stream | built |
| ROM test by 64-bit MISR against an expected-signature register | built |
| Redundancy analysis per repairable instance: must-repair during the test, exhaustive final cover | built |
| Repair chain, soft repair, fuse image boot load and programming with read-back and retries | built |

## Layout

| Folder | Contents |
|---|---|
| rtl/ | RTL and include files; `smb_tile.f` is the full tile, `smb_reduced.f` the reduced test build and `smb_layout.f` the layout build |
| rtl/sva/ | bound SystemVerilog checkers |
| dv/ | Verilator harness, reference models, top-level tests, unit benches and the mutant table |
| dv/tests/cases/ | test inputs written for the project (the OpenOCD script) |
| doc/ | interface specification, architecture, design review and verification plan |
| syn/ | lint waivers, elaboration script, ASAP7 synthesis and layout set-up, the layout wrapper `smb_layout.v` and the ASAP7 body of the RAM wrapper (`asap7/`) |
| dv/gate/ | Icarus testbenches of the reduced and layout builds and the project's models of the macros they use |
| sw/ | C register header |

## Use

`make test` builds and runs every test and ends with a line `N passed, M failed`.
`tb_reduced`, `tb_full`, `tb_controller` and `tb_ra` run one process per
test, and `TEST_JOBS` processes (one per core by default) run at once.
`make test COVERAGE=1` runs the same tests once on binaries built with
Verilator's `--coverage-line` and `--coverage-user`. It prints the statement
blocks and branches of `rtl/*.v` that the tests reach and the hits of every
cover point, and fails when blocks or branches are under 90% or a cover
point is never hit. Verilator's line points are statement blocks, not
source lines (section 5 of the verification plan). The test summary still
closes the output.
`make lint` runs Verilator `-Wall` and slang on the three builds, `make elab` runs
the Yosys elaboration checks, `make formal` the SymbiYosys proofs and
`make mutants` the mutant table.
`bash .ci/run` installs what is missing (OpenOCD and ccache among it) and
runs lint, elab, formal, mutants, the gate-level testbench on the RTL and
the instrumented test run side by side in one `make -j -k`, so that every
check runs even after a failure. It then prints the coverage and test
summaries. From a fresh clone on 8 cores, at the commit that merged the
layout flow, it took 43 minutes while a layout run and two synthesis runs
loaded the same machine. A run on an otherwise idle machine has not been
timed. Its CPU time, about 140 CPU-minutes, puts a 2-core machine at about
80 minutes.
`make synth` synthesizes the full tile for ASAP7 and times it unplaced at both
corners (set `SMB_CONFIG=reduced` for the reduced build). It needs
`FLOW_HOME`, is not part of CI and takes 75 to 90 minutes for the full tile
and 17 to 21 for the reduced build, most of it in one flat ABC mapping. Its
summary gives the cells and area of every unit and module beside the worst
setup slack into each unit. `make gates` counts the generic Yosys gates of
one RA slice and one SRAM collar of each shape, with the hierarchy kept, in
a few minutes.

`make pnr` places and routes the layout build (section below) with the
stock OpenROAD flow, from the same `syn/config.mk` and `syn/constraint.sdc`
as `make synth`, and prints a summary of cells, area, utilization, unrouted
nets, router violations, setup slack at WC and hold slack at BC after route.
It fails when a section of the summary is missing or a criterion is missed.
It needs `FLOW_HOME` and is not part of CI.

`make gatesim` runs the reduced netlist that `make synth SMB_CONFIG=reduced`
left in the same `BUILD` folder in Icarus Verilog, with the ASAP7 cell models
and the testbench's own SRAM, register file, ROM and fuse models
(`dv/gate/`). Every register starts from X. The testbench applies `rst_n`
and `trst_n`, checks that the 27 control outputs of `smb_top` are known from
the first reset edge on, and runs one March C+ group and one ROM group
through APB, first on fault-free memories and then with one stuck-at cell.
DONE, STATUS, the group and instance fails, the ROM signatures and the RA
result are compared with the values of the specification. `make gatesim
GATE_SOURCE=rtl` runs the same testbench on `rtl/smb_reduced.f`. Both pass
with 1,334 cycles and the same figures; the netlist run takes about 3
minutes. The simulation has no delays, so it checks the netlist's function
and reset, not its timing.

`make gatesim GATE_CONFIG=layout` does the same for the layout build with
`dv/gate/tb_layout.v`, on the routed netlist that `make pnr` left in the
same `BUILD` folder, or on the RTL with `GATE_SOURCE=rtl`. It makes four
runs: March C+ fault-free, with stuck-at cells in the main array of one
instance of each shape, and with stuck-at cells in spare rows, and a March C-
user program across 15 holds. Each macro's operations are checked at its
pins cycle by cycle, with every fail cycle, log record and RA result.

## Measured results

The targets are the requirements' figures. Each result names the make target
that measured it.

| Target | Result | Measured by |
|---|---|---|
| One operation per clock inside an element, read-write-read on one address in consecutive cycles | met on every shape | `make test` (`cycle_count_*`, `cycle_read_write_read_pins`) |
| Built-in March C+ exactly 14 operations per word | met on every shape, alone and in mixed groups | `make test` (`cycle_count_*`) |
| No more than 4 cycles between elements | 0 idle cycles between elements, 1 across a background loop, 2 from the spare to the main pass | `make test` (`cycle_count_*`) |
| Group cycle count equal to the specification's formula | exact for every built-in run whose RA slices hold no fail cell, e.g. shape A at full depth: lane cost 114,916 cycles; with RA work done rises within the 96 extra cycles the specification allows (55 at most in the repair tests) | `make test` (`cycle_count_full_depth_a`, `tb_controller`, checker `a_builtin_exact`) |
| Retention pause of exactly the programmed count | exact for 1, 2 and 100 cycles on every shape | `make test` (`retention_pause`) |
| External hold stops memory operations within 2 cycles | no operation from the second edge after the hold is sampled | `make test` (`hold_*`, checker `a_hold_pins_idle`) |
| Redundancy analysis finds a valid repair for at least 98% of repairable random maps, 1,000 seeds per shape | shape A 574 of 574 repairable maps (100.0%), shape B 423 of 423 (100.0%), no miss, no map declared repaired that the exhaustive solver finds unrepairable | `make test` (`tb_ra`: `ra_target_a`, `ra_target_b`) |
| With a fail on every cycle the log loses and duplicates no entry, and stop and resume continue from the exact operation | 384 of 384 records equal to the model in stop mode (32 stops and resumes) and in stream mode under random backpressure (19,356 stall cycles), every operation at the pins exactly once | `make test` (`log_stop_every_cycle*`, `stream_every_cycle_*`) |
| Each detected fail reaches the log or the overflow count exactly once | 992 fails in count mode, 797 of them sharing a cycle: 32 logged and 960 counted, equal to the model | `make test` (`log_count_same_cycle`, checker `a_fail_accounted`) |
| Active power weight never above the budget | never above in any run | `make test` (checker `a_weight_in_budget`, `sched_budget_contention_seeds`) |
| Every invoked group within its bound | met in every built-in run | `make test` (checker `a_builtin_bound`, `sched_*`, `abort_*`) |
| TAP driven by OpenOCD over remote_bitbang | IDCODE, group set-up, March C+ with an injected fault and the fail read back through MBIST_STATUS | `make test` (`tap_openocd_march`) |
| 533 MHz (1.876 ns) at the slow corner | full tile with every unit: 624,428 cells, worst setup slack +87.4 ps at WC and worst hold slack +36.2 ps at BC, no failing endpoint; reduced build: 215,266 cells, +193.6 ps at WC, +36.2 ps at BC, no failing endpoint; both unplaced with ideal clocks, measured at 8b7fa8b (later commits change only comments in the RTL) | `make synth`, `make synth SMB_CONFIG=reduced` |
| Formal proofs at small sizes: arbiter grants and progress, log accounting, RA search result and pair matrices, scheduler budget and spacing, TAP crossing | 12 of 12 tasks proved (k-induction to depths 3 to 16, PDR unbounded for the crossing) | `make formal` |
| Mutants caught | 45 of 46 deliberate one-line faults killed by their named tests, one waived as equivalent with its reason in the table | `make mutants` |
| Coverage: 90% of the RTL's lines and branches, every exclusion with a reason, the test plan's cover points | 593 of 594 statement blocks (99.8%), which Verilator reports as line points, 721 of 722 branches (99.9%), no exclusion, 26 of 26 cover points hit | `make test COVERAGE=1` |
| The synthesized netlist passes one top-level test and leaves reset with every control output known, from X in Icarus | reduced netlist: 27 control outputs known from the first reset edge, a fault-free and a stuck-at March C+ run and a ROM run equal to the specification, same 1,334 cycles as the RTL | `make gatesim` |

## Known issues

| Item | Reason |
|---|---|
| There is no `make pnr` target and no layout has been run | layout of one controller with eight collars around ASAP7 SRAM macros needs its own wrapper and hours of routing, and was not built in this release |
| Slack in the flat full-tile mapping moves by up to about 180 ps on unchanged logic when other RTL changes | with the same log RTL one run gave the log +128.5 ps and the next -50.8 ps, and identical RA slices differ by about 50 ps within one run; the worst path now (+87.4 ps, APB select to the CSR configuration registers) is inside that spread, so layout must time it again |
| Synthesis with the hierarchy kept (`SYNTH_HIERARCHICAL=1`) is not timed on this RTL | one such full-tile run on the RTL before the RA done fix missed 533 MHz by 12.2 ps in one RA slice; `make synth` maps flat |
| Two coverage points are not reached, the OVERFLOW saturation and the fuse controller's unused-state arm | listed with their reasons in section 6 of the verification plan; the target is met without them |
| Timing is from unplaced synthesis with ideal clocks | wire delays and clock skew come with `make pnr` |
| The clk-side request synchronizer of the TAP crossing is not reset | a reset value would show a false request level right after a clk domain reset; the reason is written in `smb_tap_cdc.v` |
| A spare row whose failing I/Os are repaired only by a column that the repair register already uses is not counted as usable | the allocation rule of section 20.3 counts only new columns; the exhaustive solver would use it, so such a map would count as a miss (none arose in the target runs) |
| A stop raised by the last fails of a group holds the owning controller's next group until RESUME | specified behaviour of section 18.4, listed because it can surprise software that resumes only while a group runs |
| A user program whose consecutive instruction pairs last under 8 cycles can stall | the lanes share one microcode read port; the bound of the specification covers it |
