.. ===========================================================================
.. architecture.rst : units, pipelines and their timing
.. ===========================================================================

==================================
Smithers-MBIST Architecture
==================================

1 Block structure
=================

The block is a command path, a scheduler, four controllers and one collar per
memory instance. APB and TAP requests become register accesses on one
command port. The registers configure the scheduler and the controllers. The
scheduler starts groups of instances on the controllers under a power budget,
and each controller drives one lane bus per memory shape to the collars of
its running group. A collar merges the lane bus with the functional requests
in the register in front of its macro, and its comparator checks every test
read.

.. code-block:: text

    APB --> smb_apb_slave --+
                            +--> smb_cmd_arbiter --> smb_csr --> smb_scheduler
    TAP (not built) --------+                          |              |
                                                       v              v
                                          smb_controller x4 --lane buses--> collars x N --> macros
                                                                               |
                                                       sticky and dynamic fails <-+

The units of the release are listed in the following table, with the state of
each in this release.

=======================  ===================================  =======  =========
Unit                     Modules                              Count    Release
=======================  ===================================  =======  =========
Access                   smb_apb_slave, smb_cmd_arbiter       1        built
Registers                smb_csr                              1        built
Scheduler                smb_scheduler                        1        built
Controller               smb_controller, smb_sequencer,       4        built
                         smb_addr_lane, smb_data_gen,
                         smb_march_rom
Collar and comparator    smb_collar_sram, smb_collar_rf,      N        built
                         smb_collar_rom, smb_lane_select,
                         smb_data_expand, smb_comparator
Wrappers                 smb_sync, smb_reset_sync,            --       built
                         smb_ram_1r1w
TAP and crossing         smb_tap, smb_tap_cdc                 1        not built
Diagnostic log           smb_fail_tree, smb_diag_log,         1        not built
                         smb_bitmap_stream
Redundancy analysis      smb_ra_slice                         40       not built
Repair and fuse          smb_repair_seg, smb_fuse_ctrl        40, 1    not built
ROM test                 smb_rom_misr                         2        not built
=======================  ===================================  =======  =========

2 Command path
==============

The APB slave presents an access in the first cycle of the access phase. The
arbiter grants one access per cycle and alternates when the APB slave and
the TAP crossing both wait. The CSR decodes the access and applies a write at
the edge that accepts it. The read mux is registered, and the response
returns two cycles after acceptance, so an APB transfer has two wait states.
The refusal checks (unmapped address, read-only register, lock, range and
CMD rules) are made in the accepting cycle, so a refused write never changes
state.

The lock is the scheduler's busy flag. Because busy rises one cycle after the
invoke pulse, the CSR also treats the cycle after an accepted invoke as
locked.

3 Scheduler
===========

An invoke starts a scan of the instance table at one instance per cycle. The
scan accumulates each group's weight and the shapes it contains. A serial
scan is used in place of a 16-way adder tree because a run starts rarely and
the tree would cost about 750 adders for a saving of 48 cycles per run.

Admission is pipelined over two cycles. The first cycle registers, for each
controller, its lowest-numbered pending group and that group's weight. The
second cycle compares those weights with the registered headroom, picks the
lowest eligible group and starts it, updating the headroom. Because the
candidates are registered, a start blocks admission for the following cycle,
so the headroom seen by the next admission already includes the start.
Completions add their weight back to the headroom one per cycle.

4 Controller
============

Each controller holds four lanes, one per shape. A lane is a sequencer, an
address generator and a data generator, and it keeps its own program counter,
element state, background index and LFSR. The lanes execute the same
program at their own pace. The built-in programs come from a constant table.
The user microcode is a 64-word store behind ``smb_ram_1r1w``, whose single
read port the lanes share in turn. Each lane keeps up to three fetched
instructions ahead, requests the next word in the cycle a read returns, and
keeps registered copies of the program's first instruction and of the loop
start, so an element follows the previous one with no idle cycle. Round robin
serves a waiting lane within four cycles, so any user program whose
consecutive instruction pairs last at least 8 cycles gets each word at least
3 cycles before it is needed, with all four lanes active.

The issue pipeline runs in lockstep from the sequencer to the macro input
registers. The lane bus is registered at the controller and its valid bit is
gated by the freeze register, which is the OR of the hold pin and the
software hold bit. A frozen cycle holds every stage before the macro input
register and lets every later stage run, so operations are neither lost nor
repeated and each frozen cycle delays the group by exactly one cycle.

The tag line of each lane runs beside the issue pipeline to the cycle of the
dynamic fail. The part before the macro input register stage follows the
freeze and loads an idle tag when frozen, and the part after it always
shifts, so a tag never slips against its operation.

5 Collar and comparator
=======================

The collar's macro input register is the only register between the
functional inputs and the macro, so the functional path is a plain
one-register pipeline. The controller select multiplexer and the data
expansion sit in front of it. A test read drives its expected word on the
macro's write data pins, and that word moves one stage with the read to meet
the macro's read data. The comparator registers the masked difference in its
first stage and reduces it to the fail flags in its second, so the dynamic
fail follows the read at the pins by three cycles.

Fails in the spare pass and in spare I/O bits set a separate spare fail flag.
A faulty spare that is not in use therefore does not fail the instance, while
redundancy analysis and the log still see it.

6 Pipeline timing
=================

The stages of one test read are given in the following table, with cycle n
the cycle in which the read is at the macro pins.

=======  ===================================================================
Cycle    Stage
=======  ===================================================================
n-1      lane bus register at the controller (gated by the freeze)
n        macro input register, read at the macro pins
n+1      macro read data, expected word and mask registers
n+2      comparator stage 1, masked difference
n+3      comparator stage 2, ``mbist_dyn_fail`` and the sticky flags
n+4      group and global fail registers
=======  ===================================================================
