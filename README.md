# Smithers-MBIST

Smithers-MBIST is a memory built-in self-test subsystem for one compute tile
of an inference accelerator. It tests the tile's 48 SRAM, register file and
ROM instances with four concurrent March controllers at 533 MHz, under a
programmable power budget, and is controlled through an APB4 slave. It is
written in Verilog-2005 and verified with a C++ Verilator harness.

```
            +-------------+    +-------------+    +---------+    +-----------+
 APB ------>| apb_slave   |--->| cmd_arbiter |--->|   csr   |--->| scheduler |
            +-------------+    +-------------+    +---------+    +-----------+
                                      ^                |               |
              TAP (not built) --------+                v               v
                                               +--------------------------+
                                               | controller 0..3          |
                                               | lanes A, B, C, D         |
                                               +--------------------------+
                                                        | lane buses
                                                        v
       functional side ----------------------> +------------------+ --> macros
                                               | collar 0..N-1    |
                                               | comparator       | <-- read data
                                               +------------------+
                                                  | sticky and dynamic fails
                                                  v
                                      mbist_done, mbist_fail, mbist_dyn_fail
```

## Features

| Feature | Release state |
|---|---|
| APB4 slave with two wait states, command arbiter, register lock, PSLVERR rules | built |
| Scheduler: 16 groups, banked invocation, power budget with registered headroom, abort | built |
| Four controllers with one lane per shape, built-in March C+ and ROM read, 64-word user microcode | built |
| Address orders column-fast, row-fast and address complement, up and down, per-shape topology tables | built |
| Backgrounds solid, checkerboard, row and column stripe and LFSR on physical cells, with bit scramble | built |
| Spare-row pass and spare I/O columns tested, spare-only fails reported apart | built |
| Hold within two cycles, exact retention pause, wait for release across lanes | built |
| Collars for SRAM, register file and ROM with a plain one-register functional path | built |
| IEEE 1149.1 TAP and command crossing | not built |
| Diagnostic log, stop and resume, bitmap stream | not built |
| Redundancy analysis, repair chain and fuse controller | not built |
| ROM MISR test | not built |
| Scan isolation modes | not built |

## Layout

| Folder | Contents |
|---|---|
| rtl/ | RTL and include files; `smb_tile.f` is the full tile and `smb_reduced.f` the reduced test build |
| rtl/sva/ | bound SystemVerilog checkers |
| dv/ | Verilator harness, reference model, top-level tests, unit benches and the mutant table |
| doc/ | interface specification, architecture, design review and verification plan |
| syn/ | lint waivers, elaboration script, ASAP7 synthesis set-up |
| sw/ | C register header |

## Use

`make test` builds and runs every test and ends with a line `N passed, M failed`.
`make lint` runs Verilator `-Wall` and slang on both builds, `make elab` runs
the Yosys elaboration checks and `make mutants` runs the mutant table.
`bash .ci/run` installs what is missing and runs all four. From a fresh
clone on 8 cores they took 13 s, 7 s, 83 s and 61 s. `make synth`
synthesizes the full tile for ASAP7 and times it at both corners (set
`SMB_CONFIG=reduced` for the reduced build); it needs `FLOW_HOME` and is not
part of CI.

## Measured results

The targets are the requirements' figures. Each result names the make target
that measured it.

| Target | Result | Measured by |
|---|---|---|
| One operation per clock inside an element, read-write-read on one address in consecutive cycles | met on every shape | `make test` (`cycle_count_*`, `cycle_read_write_read_pins`) |
| Built-in March C+ exactly 14 operations per word | met on every shape, alone and in mixed groups | `make test` (`cycle_count_*`) |
| No more than 4 cycles between elements | 0 idle cycles between elements, 1 across a background loop, 2 from the spare to the main pass | `make test` (`cycle_count_*`) |
| Group cycle count equal to the specification's formula | exact for every built-in run, e.g. shape A at full depth: lane cost 114,916 cycles | `make test` (`cycle_count_full_depth_a`, `tb_controller`) |
| Retention pause of exactly the programmed count | exact for 1, 2 and 100 cycles on every shape | `make test` (`retention_pause`) |
| External hold stops memory operations within 2 cycles | no operation from the second edge after the hold is sampled | `make test` (`hold_*`, checker `a_hold_pins_idle`) |
| Active power weight never above the budget | never above in any run | `make test` (checker `a_weight_in_budget`, `sched_budget_contention_seeds`) |
| Every invoked group within its bound | met in every built-in run | `make test` (checker `a_builtin_bound`, `sched_*`, `abort_*`) |
| Redundancy analysis 98% of repairable maps | not measured, unit not built | |
| Log loses and duplicates no entry | not measured, unit not built | |
| 533 MHz (1.876 ns) at the slow corner | full tile 184,857 cells, worst setup slack +634.8 ps at WC with no failing endpoint, worst hold slack +36.7 ps at BC, unplaced with ideal clocks | `make synth` |
| RTL line and branch coverage of 90% | 227 of 227 line points and 282 of 282 branch points (Verilator block coverage, two exclusions for the tied-off TAP port) | `make coverage` |
| Mutants caught | 30 of 30 one-line mutants killed by their named tests | `make mutants` |

## Known issues

| Item | Reason |
|---|---|
| TAP, diagnostic log, redundancy analysis, repair chain and fuse controller, ROM MISR, scan isolation | not built in this release; their registers answer as unmapped and their outputs are held inactive |
| `repair_ready` rises in the first cycle after reset with no repair applied | the fuse controller is not built |
| ROM instances are read but not checked | the MISR is not built, so a ROM fault is never reported |
| `scan_mode` and `scan_iso_mode` have no effect | scan isolation is not built |
| The repair register of an SRAM collar can only be loaded by the repair chain | the chain is not built, so spare-column masking is tested in the collar bench only |
| Coverage is not part of CI and no formal proof is run | both join CI once every unit runs at the top level |
| `make pnr` has not been run | layout is a release step and the release is not complete |
| Timing is from unplaced synthesis with ideal clocks | wire delays and clock skew come with `make pnr` |
| A user program whose consecutive instruction pairs last under 8 cycles can stall | the lanes share one microcode read port; the bound of the specification covers it |
