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

## Folders

| Folder | Contents |
|---|---|
| rtl/ | RTL and include files; `smb_tile.f` is the full tile, `smb_reduced.f` the reduced test build and `smb_layout.f` the layout build |
| rtl/sva/ | bound SystemVerilog checkers |
| dv/ | Verilator harness, reference models, top-level tests, unit benches and the mutant table |
| dv/tests/cases/ | test inputs written for the project (the OpenOCD script) |
| doc/ | interface specification, architecture, design review and verification plan |
| syn/ | lint waivers, elaboration script, ASAP7 synthesis and layout set-up, the layout wrapper `smb_layout.v` and `smb_layout_sram.v`, the ASAP7 body of the RAM wrapper (`asap7/`) |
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
runs lint, elab, formal, mutants, the gate-level testbenches of the reduced
and layout builds on the RTL and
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

## Area

`make synth` reports the cells and area of every unit and module of the
flat netlist. Flops and macros are placed by their names, and every other
cell is given to the unit of the first named cell that it drives, so logic
at a unit boundary counts with the unit whose registers it feeds. The full
tile maps to 593,918 cells and 81,745 um2 at dd04aeb, against 624,428 cells
before the RA table kept its pair matrices in registers. Its units are given
in the following table (`make synth`).

| Unit | Instances | Cells each | Area each (um2) | Cells in all |
|---|---|---|---|---|
| `smb_ra_slice` (shape A) | 24 | 8,084 | 1,001.7 | 194,023 |
| `smb_controller` | 4 | 21,030 | 3,027.1 | 84,121 |
| `smb_ra_slice` (shape B) | 16 | 5,189 | 631.3 | 83,028 |
| `smb_collar_sram` (shape B) | 16 | 3,610 | 629.0 | 57,765 |
| `smb_collar_sram` (shape A) | 24 | 2,219 | 368.9 | 53,252 |
| `smb_diag_log` | 1 | 46,817 | 6,382.3 | 46,817 |
| `smb_collar_rf` (shape C) | 6 | 3,071 | 532.0 | 18,428 |
| `smb_scheduler` | 1 | 14,044 | 1,611.0 | 14,044 |
| `smb_top` | 1 | 12,408 | 1,480.4 | 12,408 |
| `smb_csr` | 1 | 9,515 | 1,262.2 | 9,515 |
| `smb_repair_seg` (shape A) | 24 | 319 | 39.6 | 7,658 |
| `smb_repair_seg` (shape B) | 16 | 238 | 28.7 | 3,814 |
| `smb_repair_regs` | 1 | 2,740 | 306.1 | 2,740 |
| `smb_fuse_ctrl` | 1 | 2,078 | 282.9 | 2,078 |
| `smb_rom_misr` (shape D) | 2 | 924 | 144.6 | 1,849 |
| `smb_rom_sig_regs` | 1 | 991 | 139.9 | 991 |
| `smb_tap_cdc` | 1 | 577 | 99.7 | 577 |
| `smb_tap` | 1 | 358 | 57.4 | 358 |
| `smb_collar_rom` (shape D) | 2 | 129 | 15.1 | 258 |
| `smb_apb_slave` | 1 | 177 | 29.5 | 177 |
| `smb_cmd_arbiter` | 1 | 15 | 2.2 | 15 |
| `smb_reset_sync` | 1 | 2 | 0.7 | 2 |

A repairable instance costs its collar, its RA slice and its repair
segment: about 10,600 cells for shape A and 9,000 for shape B, of which the
RA slice is 76% and 57%. The 40 RA slices are 47% of the tile. The
controllers and the log hold their microcode stores (64 x 32 bits each) and
the 32 x 180-bit record store in flops, about 15,000 cells per store, so
those two units are much smaller in the layout build, which maps the arrays
onto register file macros. The reduced build maps to 210,190 cells and
29,550 um2 (`make synth SMB_CONFIG=reduced`).

## Layout build

`make pnr` routes the layout build (`rtl/smb_layout.f`), which is the
configuration of the requirements' layout: one controller with eight
collars around ASAP7 SRAM macros. The full tile and the reduced build are
synthesized and timed unplaced by `make synth` only. The layout build is
given in the following table.

| Item | Layout build |
|---|---|
| Controllers | 1 (`NUM_CTRL=1`), with lanes for shapes A and B only |
| Collars | 4 of shape A (instances 0 to 3) and 4 of shape B (instances 4 to 7), no register file or ROM |
| Shape A | 128 words of 32 data bits and 2 spare I/O, 16 rows by 8 columns, 2 spare rows, on one `fakeram7_256x34` |
| Shape B | 128 words of 64 data bits and 2 spare I/O, 32 rows by 4 columns, 1 spare row, on two `fakeram7_256x34` side by side |
| Register arrays | log store on four `fakeregfile_32x46`, microcode store on one `fakeregfile_64x64`, through the ASAP7 body of `smb_ram_1r1w` in `syn/asap7/` |
| Wrapper | `syn/smb_layout.v` (module `smb_layout`) with `syn/smb_layout_sram.v` for the macros of one collar |
| Die | 170 um by 170 um, core inset 2 um, 17 macros |
| Clocks | `clk` 1,876 ps (533 MHz), `tck` 10,000 ps (100 MHz), corners WC and BC |

Spare rows are macro words above the logical depth (words 128 and up). The
fakeram has no bit write mask, no spare-row select and no repair inputs, so
the collars' `m_mem_*_wmask` and repair outputs are ports of `smb_layout`
and no collar logic is trimmed. On this build a functional write always
writes the whole word and a repair does not reach the memory.

The port delays of `clk` are referred to the clock pin of a flop of the
block's own clock tree (the second stage of the reset synchronizer), so
that the neighbouring blocks, which sit on the same balanced tree, are
modelled with the same insertion delay. Without it every input of the
routed block showed a hold violation of the tree's insertion delay, about
330 ps at BC, which the flow could not repair.

The layout figures are given in the following table, measured by `make pnr`
at adc8460 with the constraint fix of 9d15c00, on 8 cores of a machine
shared with other jobs.

| Stage | Figures |
|---|---|
| Synthesis | 73,266 cells (12 `fakeram7_256x34`, 4 `fakeregfile_32x46`, 1 `fakeregfile_64x64`), 14,887 um2 of which 4,949 um2 macros, 8 minutes |
| Floorplan and placement | macros placed at the core edges, 56% utilization of the core, 33 minutes |
| Clock tree | 75,241 standard cells after 1,469 hold buffers, setup +198.5 ps at WC, hold at BC met before route, 6 minutes |
| Global route | 0 overflow on every layer, 23.6% of routing resources, 641,948 um of wire, setup +145.9 ps at WC, hold -19.9 ps at BC on 8 endpoints, 48 minutes |
| Detailed route | not finished: the first pass left 23,878 violations after 29 minutes, and the run was stopped 50 minutes in, during the second pass (18,346 violations at 40% of it), using about 23 GB of the machine's 24 GB |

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
| 533 MHz (1.876 ns) at the slow corner | full tile: 593,918 cells, 81,745 um2, worst setup slack +105.2 ps at WC (APB select to the CSR configuration registers) and worst hold slack +36.2 ps at BC, no failing endpoint; reduced build: 210,190 cells, +81.6 ps at WC, +36.2 ps at BC, no failing endpoint; both unplaced with ideal clocks, measured at dd04aeb | `make synth`, `make synth SMB_CONFIG=reduced` |
| Layout of one controller with eight collars around ASAP7 SRAM macros: every net routed, no router violation, no negative setup slack at WC or hold slack at BC | not met: after global route 0 overflow and setup +145.9 ps at WC, but hold -19.9 ps at BC on 8 macro input pins; detailed route did not finish (section Layout build) | `make pnr` |
| Formal proofs at small sizes: arbiter grants and progress, log accounting, RA search result and pair matrices, scheduler budget and spacing, TAP crossing | 12 of 12 tasks proved (k-induction to depths 3 to 16, PDR unbounded for the crossing) | `make formal` |
| Mutants caught | 45 of 46 deliberate one-line faults killed by their named tests, one waived as equivalent with its reason in the table | `make mutants` |
| Coverage: 90% of the RTL's lines and branches, every exclusion with a reason, the test plan's cover points | 593 of 594 statement blocks (99.8%), which Verilator reports as line points, 721 of 722 branches (99.9%), no exclusion, 26 of 26 cover points hit | `make test COVERAGE=1` |
| The synthesized netlist passes one top-level test and leaves reset with every control output known, from X in Icarus | reduced netlist: 27 control outputs known from the first reset edge, a fault-free and a stuck-at March C+ run and a ROM run equal to the specification, same 1,334 cycles as the RTL | `make gatesim` |
| The same for the layout build, on its RTL with the ASAP7 RAM body and the project's macro models | four runs (March C+ fault-free, main-array and spare-row stuck-at cells, a user program across 15 holds) equal to the specification cycle by cycle at the macro pins, every control output known from the first reset edge, on the RTL and on the synthesized layout netlist of adc8460 (8,668 cycles each); no routed netlist exists yet | `make gatesim GATE_CONFIG=layout` with `GATE_SOURCE=rtl` and with `GATE_NETLIST` naming the synthesized netlist |

## Known issues

| Item | Reason |
|---|---|
| `make pnr` on the layout build does not pass: after global route hold is -19.9 ps at BC on 8 endpoints, with setup +145.9 ps at WC and no routing overflow, and detailed route did not finish | every failing path ends on a macro data or address pin (a shape A and a shape B fakeram, one log register file), whose clock arrives about 140 ps after its launching register's, through a long wire from a clock leaf that the clock tree shares between macros; the flow's hold repair stopped short of it. A clock leaf per macro and a hold margin in the repair are the next step (two attempts made, the first stopped at its clock tree step, see below) |
| The layout build synthesizes to 73,266 cells, above the 60,000 aimed at so that the route fits the machine in about two hours; its detailed route needs about 23 GB and more than an hour | the eight RA slices are about 60% of its logic; the flow's area mapping gave more cells, not fewer |
| The layout figures are of the RTL at adc8460 | the RA table and comparator area changes merged after it (about 10% less logic per slice in `make gates`) were not laid out; they pass the same tests and proofs |
| The layout run was resumed from its own placement after a constraint fix | its first clock tree step stopped at the hold repair's buffer limit, because the `clk` port delays ignored the clock insertion delay; the fix in `syn/constraint.sdc` has no effect before the clock tree exists, so the placement was kept |
| On the layout build a repair and a partial functional write do not reach the memory | the platform's fakeram has no repair inputs and no bit write mask, so those collar outputs are ports of `smb_layout`; repair is tested on the reduced and full builds |
| The layout build is not run by `make test` | it is linted and elaborated, and its Icarus testbench runs on the RTL in CI |
| The full tile and the reduced build are timed unplaced with ideal clocks | only the layout build is placed and routed |
| Slack in the flat full-tile mapping moves by up to about 180 ps on unchanged logic when other RTL changes | with the same log RTL one run gave the log +128.5 ps and the next -50.8 ps, and identical RA slices differ by about 50 ps within one run |
| Synthesis with the hierarchy kept (`SYNTH_HIERARCHICAL=1`) is not timed on this RTL | one such full-tile run on an earlier RTL missed 533 MHz by 12.2 ps in one RA slice; `make synth` maps flat |
| CI has not been timed on an idle machine | the 43 minutes measured ran beside a layout and two synthesis runs, against the aim of about 30 minutes |
| `cycle_count_full_depth_a` comes near the harness's 900 s wall-clock limit on a loaded machine | it took 9.5 minutes beside other jobs and needs about 4 of CPU; the limit is wall-clock, so a heavily loaded machine can fail it |
| Two coverage points are not reached, the OVERFLOW saturation and the fuse controller's unused-state arm | listed with their reasons in section 6 of the verification plan; the target is met without them |
| The clk-side request synchronizer of the TAP crossing is not reset | a reset value would show a false request level right after a clk domain reset; the reason is written in `smb_tap_cdc.v` |
| A spare row whose failing I/Os are repaired only by a column that the repair register already uses is not counted as usable | the allocation rule of section 20.3 counts only new columns; the exhaustive solver would use it, so such a map would count as a miss (none arose in the target runs) |
| A stop raised by the last fails of a group holds the owning controller's next group until RESUME | specified behaviour of section 18.4, listed because it can surprise software that resumes only while a group runs |
| A user program whose consecutive instruction pairs last under 8 cycles can stall | the lanes share one microcode read port; the bound of the specification covers it |
| A fuse record field beyond the shape's row or I/O range is cut, not refused, at the boot load | records come from the block's own chain capture, and the check word rejects a corrupted image (design review row 49) |
| The ID register reads the same on every build | only the full tile is a product build (design review row 50) |
