.. ===========================================================================
.. design_review.rst : failing cases found in the plan and their cover
.. ===========================================================================

==============================
Smithers-MBIST Design Review
==============================

1 Result
========

The plan was read against the requirements by working concrete cases
through it step by step. Each case below failed in the plan, and the fix is
now part of the specification. A covering test is named as it appears in
``make test``, and a covering run by its make target.

The review result is given in the following table.

====  ===========================================  ========  ==============================================  ============================================
No.   Failing case                                 Severity  Fix                                             Test or run
====  ===========================================  ========  ==============================================  ============================================
1     Per-collar fail FIFOs and a merge lose or    Serious   One pipelined priority fail tree, one record    ``log_count_same_cycle``,
      mislabel entries when many instances fail              per cycle, every other fail counted. Stop and   ``log_stop_every_cycle*``,
      in one cycle, and cost about 58,000 flops.             stream modes log one diagnosis instance with    ``stream_every_cycle_*``, log checker
                                                             log credits.                                    ``a_fail_accounted``
2     Budget lowered while a group is queued       Serious   Every register a run reads is locked from       ``lock_refusals``,
      hangs the queue or overshoots the budget.              invoke to done. Registered headroom, one        ``sched_budget_contention_seeds``, scheduler
                                                             admission every two cycles.                     checker ``a_active_in_budget``
3     Admission loop of about 3.4 ns, and naive    Serious   Registered headroom and one admission every     ``sched_budget_contention_seeds``, scheduler
      pipelining starts two groups on a stale                two cycles.                                     unit bench, ``make synth``
      weight.
4     Done before RA allocation and MISR compare   Serious   Done waits for every consumer of the run. Fail  ``cycle_count_*`` and top checker (fail
      lets software burn an incomplete image or              final before done. Chain capture refused while  final at done), ``repair_program_at_done``,
      read done with fail not yet set.                       a slice allocates.                              ``misr_good_rom_passes``
5     TAP status bits synchronized one by one:     Serious   MBIST_STATUS reads STATUS through the           ``tap_status_coherent``
      done seen with fail clear.                             handshake as one word.
6     A short rst_n pulse re-executes a TAP        Serious   Unreset request fields loaded only when idle,   ``tap_trst_mid_access``,
      request, and trst_n corrupts a capture.                request seen low after reset, reset flag ends   ``tap_rst_n_slow_tck``,
                                                             the access as refused.                          ``tap_access_at_reset_exit``
7     Writes to shared configuration during a run  Serious   The lock of row 2.                              ``lock_refusals``
      change expected data or break the stream.
8     Functional writes land in unrepaired rows    Serious   Functional requests dropped until               ``reset_mid_traffic_and_run``,
      during the fuse load.                                  ``repair_ready``.                               ``repair_func_write_before_ready``, collar
                                                                                                             checker ``a_idle_before_ready``
9     Abort does not cancel an invoke held for     Serious   Abort cancels a held invoke and reports         ``sched_invoke_at_reset_release``,
      the fuse load.                                         aborted.                                        ``repair_abort_pending_invoke``
10    A zero-count pause had no bound, and a       Serious   Separate WAIT instruction. Timed pause of at    ``retention_pause``,
      short pause after a fetch was not exact.               least one cycle, exact at the pins. Lane        ``retention_pause_fail_edge``,
                                                             prefetch.                                       ``retention_pause_with_hold``
11    One-cycle RA table update of about 2.6 ns.   Serious   Two-stage RA pipeline with forwarding.          RA unit bench (``ra_fails_every_cycle``,
                                                                                                             ``ra_cascade``, ``ra_target_*``), ``make synth``
12    RA repairs the physical row while the macro  Serious   RA takes the logical row from the collar        ``repair_twisted_row``
      repairs the logical one.                               pipeline.
13    The 1,000-seed RA measurement and full-size  Serious   RA target in its own bench, fault cases on the  ``ra_target_a``, ``ra_target_b``, time of ``bash .ci/run``
      fault runs exceed the CI time.                         reduced build, full tile for cycle counts.
14    A 32-bit bitmap stream cannot keep up with   Minor     64-bit stream, backpressure holds issue.        ``stream_column_fault_backpressure``
      one column fault.
15    A hold shifts the tag line against its       Serious   Tag line split at the macro input register.     ``hold_boundary_and_mid_element``,
      operations.                                                                                            ``hold_random_windows``, controller checker
                                                                                                             (tag alignment)
16    At 100 MHz TCK a new request overwrites an   Serious   Valid bit, response held until captured, Run-   ``tap_back_to_back_rti8``,
      unreturned response.                                   Test/Idle count stated.                         ``tap_back_to_back_no_rti``,
                                                                                                             ``tap_overrun``, ``tap_openocd_march``
17    After a fuse repair, RA counts used spares   Serious   Spares used by the repair register are          ``repair_infield_both_rows_used``
      as free.                                               unavailable.
18    Loop back and the main-pass restart wait     Minor     Program and loop-start instructions kept in     ``cycle_count_mixed``,
      for the shared port, so the element gap                registers per lane.                             ``cycle_user_program_orders``
      grows.
19    The ROM signature fail has no valid tag.     Minor     The MISR slice presents its own fixed tag.      ``misr_rom_fault_types``
20    Abort waits for operations frozen before     Minor     Abort discards operations before the macro      ``abort_while_held``
      the macro, so a held controller never                  input register.
      finishes.
21    A clk reset that TCK does not see leaves     Serious   The clk side keeps its reset flag asserted      ``tap_rst_n_tck_stopped``,
      both sides of the TAP crossing waiting.                until it samples the request low.               ``tap_rst_n_slow_tck``
22    One release meets lanes at different         Serious   Paused only when every unfinished lane waits    ``wait_release_lanes``
      points, so a lane hangs or skips its                   and no operation is left in flight. An early
      retention wait.                                        release is refused.
23    A faulty unused spare fails a good or        Serious   Spare-only fails set SPARE_FAIL, outside the    ``fault_spare_no_fail``,
      repaired instance at every test.                       instance, group and global fail.                ``fault_catalog_shape_a``
24    One stuck I/O marks every spare row bad, so  Serious   Failing I/Os of each spare row recorded. The    ``repair_stuck_io_with_row``, RA unit bench
      row-plus-column repairs are refused.                   row is usable when good spare columns replace   (faulty spare row cases)
                                                             them.
25    Four lanes running user instructions that    Serious   Each lane requests in the cycle its read        ``user_four_lanes_pause_pairs``,
      meet the 8-cycle pair rule saturate the                returns and queues up to three words, so round  ``user_four_lanes_lockstep_pairs``,
      shared microcode port, and one lane stalls             robin keeps every lane ahead.                   ``user_four_lanes_tight_random`` (controller
      a cycle, so the count is no longer exact.                                                              bench)
26    The log is not drained when DONE rises, so   Serious   DONE waits until no fail is on its way to the   ``log_invoke_as_done_rises``, log checker
      an invoke in that cycle empties a record of            log. Record latency of at most 3 cycles keeps   ``a_busy_exact``
      the finished run.                                      the count.
27    A fail in a line that the repair register    Serious   Such a fail makes the instance unrepairable.    ``ra_fail_in_used_row_a``,
      already replaces gets a second entry, which                                                            ``ra_fail_in_used_row_b``,
      the macro ignores, and is reported                                                                     ``ra_fail_in_used_io`` (RA unit bench)
      repaired.
28    APPLY and PROGRAM accept an aborted slice    Serious   An incomplete result carries the repair         ``repair_apply_after_abort``,
      whose result fields are undefined.                     register entries taken at the last clear.       ``repair_program_after_abort``, RA unit
                                                                                                             bench (``ra_abort_*``)
29    An invoke, CLEAR or mode change cuts a       Serious   One-record stream buffer that only rst_n        ``stream_buffer_kept_over_clear``,
      stream record whose first beats are sent.              empties.                                        ``stream_buffer_kept_over_invoke``,
                                                                                                             ``stream_buffer_kept_over_mode_write``
30    Disabled repair entries are undefined, so    Serious   The image carries zero in every disabled        ``repair_fuse_program_boot``
      the image cannot be predicted.                         entry.
31    A microcode write in the clear after reset   Minor     The write merges into zero and the clear skips  ``apb_ucode_write_during_clear``
      has no stated outcome.                                 the word. The specification now says so.
32    A stop is reported before the reads in       Minor     STOPPED and ``mbist_paused`` wait until every   ``log_resume_first_accepted``, log checker
      flight are logged, so RESUME restarts the              diagnosis read of the stopped stretch is        ``a_stopped_after_flight``
      count on old fails.                                    logged or passed.
33    A log stop sets ``mbist_paused``, so         Minor     RELEASE is accepted only when every lane waits  ``release_refused_during_log_stop``
      RELEASE is accepted while lanes are apart.             (controller STATUS.PAUSED).
34    Frozen cycles during a wait for release are  Minor     A group with a wait has no exact count, and     specification only, ``wait_release_lanes``
      counted though they delay nothing.                     its frozen cycles during the wait fall within   checks the bound
                                                             W of the bound.
35    A short DR scan leaves response bits in the  Minor     Update-DR launches only after a scan of         ``tap_update_without_shift``
      request fields and launches them.                      exactly 50 bits.
36    An APB transfer sees four wait states when   Minor     The specification states four for that case.    ``apb_waits_behind_tap_ucode_write``
      a TAP microcode write is granted first.
37    The programming read-back has no time-out,   Minor     A read-back with no ``m_fuse_rvalid`` within    ``repair_program_readback_lost_once``,
      so the fuse controller can hang.                       64 cycles counts as a wrong word.               ``repair_program_readback_never_returns``
38    A TAP request is never launched when TCK     Serious   The request is launched at the falling edge in  ``tap_launch_tck_stopped``,
      stops right after Update-DR.                           Update-DR.                                      ``tap_rst_n_tck_stopped``
39    The RA result took its existing entries      Minor     The result keeps the register taken at the      ``ra_clear_takes_register`` (RA unit bench)
      from the live repair pins, not from the                clear.
      register of the last clear.
40    An abort never reached the RA slices,        Serious   The slices take the selection of the cycle      ``repair_apply_after_abort``,
      because the scheduler drops the selection              before ``ctl_abort``.                           ``repair_program_after_abort``,
                                                                                                             ``ra_abort_reads_incomplete``
      in the cycle that raises ``ctl_abort``, so
      aborted members kept their last result.
41    The TOPO reset values were fixed numbers of  Serious   TOPO reset values and the COL_BITS check        ``make gatesim GATE_CONFIG=layout`` (TOPO
      the tile's macros, so a build with smaller             follow the shape geometry defines.              reset read), ``make lint``
      shapes refused every read-modify-write of
      TOPO and tested too few words.
42    Geometry defines set in a file list did not  Serious   Guarded defines, file-list defines passed to    ``make lint``, ``make elab``, ``make gatesim
      reach every tool: the include file won in              synthesis and to Icarus, and an elaboration     GATE_CONFIG=layout`` (port width check),
      Icarus, and synthesis took only sources and            check of the limits in ``smb_top``.             ``make pnr``
      parameters.
43    The layout macros have no repair inputs, so  Serious   None in the RTL. The layout build exists for    ``repair_*`` on the reduced build
      a repair applied on the layout build does              layout and timing, its repair outputs are
      not reach the memory and a retest reports              wrapper ports for a macro that has repair, and
      unrepairable.                                          repair is tested on the reduced and full
                                                             builds.
44    The layout macros have no bit write mask,    Serious   None in the RTL. The mask is a wrapper port,    not tested
      so a functional partial write on the layout            and BIST writes never use a partial data mask.
      build overwrites the whole word.
45    A register file macro gives no defined read  Serious   The ASAP7 body of the RAM wrapper holds the     ``make gatesim GATE_CONFIG=layout`` on the
      data after an edge with its read enable                word of the last enabled read.                  RTL (run 4)
      low, so a microcode fetch held across a
      freeze reads a wrong instruction.
46    The final GDS merge stops on the register    Serious   ``GDS_ALLOW_EMPTY`` matches every fake macro.   ``make pnr`` (its final merge writes the GDS)
      file macros, which have no layout view.
47    The platform's macro models do not parse or  Serious   The project writes its own models of the        ``make gatesim GATE_CONFIG=layout``
      ignore the write mask, so no layout netlist            macros it uses.
      can be simulated.
48    With one controller, INVOKE together with    Minor     None. The bits of a controller that is not      not tested, interface specification section 7.2
      RESUME of controller 1 is accepted, where a            built name no controller and are ignored, as
      four-controller build refuses it.                      its HOLD bit is.
49    A fuse record whose row or I/O field         Minor     None. Records come from this block's own chain  ``repair_boot_bad_check_word``
      exceeds the shape's range passes the check             capture, whose fields are always in range, and
      and repairs a truncated address.                       the check word rejects a corrupted image.
50    Software cannot tell the builds apart by     Minor     None. Only the full tile is a product build;    --
      the ID register.                                       the others exist for simulation and layout.
51    A transparent signature folded to 64 bits    Serious   The MISR compacts the whole read word,          ``transparent_fault_stuck_word``,
      cancels the two halves of every shape C                stepping ceil(W/64) times per read in one       ``transparent_fault_dead_write``,
      pattern, so a stuck word or a dead write               cycle (interface 22.5).                         ``model_transparent_faults``
      port passes, and shapes A and B lose folded
      bit pairs.
52    A concurrent read has no expected word of    Serious   Lane C carries a second data code from the      ``two_port_backgrounds``,
      its own: taken from the write pins, every              next word's own parity and CPOL, and the        ``two_port_fault_variants``,
      good register file fails every concurrent              register file collar keeps a read-side          ``two_port_user_orders``, collar bench
      read, and the neighbour's checkerboard                 expected word (interface 8.3, 13.2, 14.2).      ``c.pair_*``
      parity differs from the written word's.
53    Log credits count only plain reads, so a     Serious   Credits and the stop drain count a slot that    ``two_port_stop_every_cycle``,
      fail on every cycle under the two-port                 carries a plain or a concurrent read            ``two_port_stream_every_cycle``,
      program overflows the log, and an element              (interface 18.4).                               ``two_port_stop_concurrent_only``,
      whose reads are all concurrent never stops.                                                            ``two_port_credit_concurrent_only``
54    A transparent March C+ loops back to         Serious   Its own constant-table entry without the        ``transparent_clean_builtin`` (BG_COUNT 2
      instruction 0, the initializing write, at              initializing element and with the loop mark on  and 8)
      its second background.                                 the first read element (interface 8.2).
55    A clk-domain reset in mid test pass leaves   Serious   A per-instance restored pulse as test-active    ``transparent_reset_test_pass``,
      words inverted, and the functional side                falls after a completed pass, an abort or a     ``transparent_restored_pulse``
      resumes on them unaware.                               rule error; a reset drops test-active with no
                                                             pulse (interface 22.8).
56    A deferred transparent abort waits behind a  Minor     An abort in the test pass ends WAIT and PAUSE   ``transparent_abort_prediction``,
      WAIT or a long PAUSE, and dropping                     and takes effect at the next LOOP or END,       ``transparent_abort_mid_element``,
      operations before the macro can leave the              where every word holds its content; its bound   ``transparent_abort_wait``,
      last word inverted.                                    is stated (interface 22.7).                     ``transparent_abort_pause``,
                                                                                                             ``transparent_abort_held``
57    Under checkerboard or stripes a two-port     Minor     The built-in two-port program always runs one   ``two_port_backgrounds``,
      element cannot see a disturbance, because              solid pass, whatever BG_COUNT and BG_LIST hold  ``two_port_fault_variants``, controller
      the neighbour already holds the written                (interface 8.2).                                bench ``two_port_forced_solid``
      value.
58    With TWIST set on shape C, row-fast logical  Minor     None. Taking the physical neighbour would make  README known issues
      neighbours are not all physical bit-line               its expected data depend on whether the
      neighbours.                                            element has visited it. TWIST resets to 0 on
                                                             shape C, and interface 8.3 states the limit.
59    Transparent masks other than solid           Minor     None to the mask rule, which keeps intra-word   ``transparent_clean_builtin``,
      complement only some bits, and a weak LFSR             patterns. Interface 22.2 states that only a     ``transparent_fault_untested_cells``
      seed almost none.                                      list with the solid background tests every
                                                             cell in both states.
60    TRANSPARENT with the two-port program        Minor     GROUP_CFG refuses the combination (interface    ``transparent_group_cfg_rules``
      always ends in error, because that program             7.4).
      starts with a write element.
61    Tolerance decided per read passes a part     Serious   A table of four tolerated cells per collar      ``ecc_two_cells_never_together``,
      with two faulty cells in one code word that            decides per code word over the whole test.      ``ecc_model_tolerate_one_per_word``
      the backgrounds always drive to one value              Only the first failing cell of a code word is
      (shape A bits 3 and 35 share parity and                tolerated, and every other cell fails and goes
      LFSR bit): each read fails one bit and                 to RA (interface 23.5).
      looks correctable.
62    The transparent solid pattern is all ones    Serious   Every transparent pattern of an ECC group is    ``ecc_tp_clean_backgrounds``,
      over the check bits, which is not a code               encoded like a written word. The check bits     ``ecc_model_background_check_bits``
      word, so every good word of a transparent              each background sets are stated (interface
      ECC group reads back with a nonzero                    23.3).
      syndrome and fails.
63    With ECC_CORRECT set, a correctable hard     Serious   With ECC_CORRECT set the signature compacts     ``ecc_tp_hard_cell``,
      cell in live data fails every transparent              the corrected word, and the held word stays     ``ecc_model_transparent_correctable``
      group: the read passes, but the test pass              raw (interface 23.6).
      compacts the content XOR the error while
      the prediction pass compacted the content.
64    A faulty unused spare column beside a        Serious   Tolerated bits are removed from the failing     ``ecc_spare_column_beside_tolerated``,
      correctable data cell makes the read a                 vector before the rules of interface 13.3, so   ``ecc_cell_per_code_word``
      fail, so INST_FAIL is set and RA spends a              only the spare bit remains and it is a spare
      spare on the data cell. On shape B an                  fail.
      uncorrectable code word carries the other
      code word's correctable bit into RA.
65    The LFSR word restarts at every pass start,  Minor     The lane forms the encoding whenever the LFSR   ``ecc_fault_free_backgrounds``, controller
      so a check-bit encoding formed only at                 word changes, one per code word (interface      checker, ``tb_controller`` ECC cases
      taken LOOPs is stale in the next pass.                 23.3).
      Shape B's second code word sees the LFSR
      word rotated by eight bits.
66    Words that are not code words, left by a     Minor     The specification requires the memory to hold   ``ecc_tp_after_standard``
      standard group or never written, fail a                code words before a transparent ECC group
      transparent ECC group.                                 (interface 23.6).
67    A syndrome fail in a transparent group       Minor     A syndrome fail is a read fail with a log       ``ecc_tp_stop_diag``
      makes no log record, so in stop and stream             record whose failing bits hold the syndromes,
      mode a diagnosis fail is lost.                         and it counts as a read for the credits
                                                             (interface 23.6).
68    A spare row with a correctable cell passes   Minor     Tolerance applies to main-pass reads only       ``ecc_faulty_spare_row``,
      under tolerance and can be allocated,                  (interface 23.5).                               ``ecc_model_tolerate_spares``
      though a spare must pass its own test.
69    RA must cover every failing bit of an        Minor     The first failing cell of a code word is        ``ecc_four_rows_two_by_two``,
      uncorrectable word, asking for more spares             tolerated even in a multi-bit first read, so    ``ecc_five_words_table_of_four``
      than the ECC needs.                                    RA gets only the rest. The table size still
                                                             limits tolerance, as the specification states
                                                             (interface 23.8).
70    A secondary whose reset is shorter than      Serious   A sender leaving reset keeps its request low    ``ring_reset_secondary_during_boot_frame``,
      one cycle of its slower neighbour takes a              until it has seen the acknowledge low, and a    ``ring_reset_secondary_during_reload``,
      stale acknowledge for its request word, so             receiver leaving reset with the request high    ``ring_reset_secondary_during_poll``, link
      the request is lost and the tile never                 takes the word. A waiting secondary repeats     bench, ``fuse_link`` proof
      becomes ready.                                         its request after the no-progress limit.
71    A secondary reset while the collect word     Serious   Every unsuccessful programming sends a          ``ring_reset_secondary_during_collection``,
      sits in its output register, or a reset of             release word, and a locked secondary also       ``ring_reset_primary_during_poll``,
      the primary during the poll, leaves other              unlocks at every frame start.                   ``ring_reset_primary_during_collection``,
      secondaries locked for good.                                                                           lock checker
72    A programming that fails at the poll blocks  Serious   The array holds an image from the first fuse    ``ring_program_not_ready``
      every retry until the primary is reset.                word programmed, not from the acceptance of
                                                             PROGRAM.
73    A tile held in reset stalls the ring.        Serious   A secondary in reset wires its link through,    ``ring_boot_secondary_held``,
                                                             selected by the raw reset pin. FUSE_TILES       ``ring_reset_secondary_held_through_programming``
                                                             names the tiles a programming expects.
74    A stuck link data bit makes a secondary      Minor     After four failed attempts the secondary        ``ring_boot_stuck_data_bit``
      request without end.                                   applies no repair, sets ``repair_error`` and
                                                             raises ``repair_ready``.
75    FUSE_STATUS.WORDS cannot count an image of   Minor     WORDS_HI in bits 15:13 extends the count to     ``ring_program_words_over_255``
      more than 255 words.                                   11 bits.
76    The link data skew is a 533 MHz constraint   Minor     The sender loads the data one cycle before the  ``ring_boot_data_skew``, ``constraint.sdc``
      that no block SDC can bound.                           request, and the specification gives the
                                                             integrator the skew rule (interface 24.2).
77    Every chip boot sends two frames, because    Minor     A request that reaches the primary before a     ``ring_boot_one_broadcast``
      the requests of the secondaries arrive                 broadcast's first word is served by it.
      during the primary's boot load.
78    An abort inside a step gap, counted from     Serious   Each collar counts idle cycles at its pins      ``margin_abort_in_gap``,
      the lane's last operation, hands the                   since its own last change. On an abort the      ``margin_abort_at_last_op``, margin
      instance back one or two cycles after the              functional value is driven on the next idle     checker ``a_gap_idle``
      pins changed again, so the first                       cycle and requests are taken MARGIN_GAP idle
      functional access follows a change with                cycles after that change (interface 25.4).
      no gap.
79    A group without a sweep that holds the       Serious   A group with MARGIN zero never owns the         ``margin_zero_functional_pipeline``, margin
      entry value of the margin pins sends the               margin pins, so they stay on the functional     checker ``a_pins_functional``, harness
      functional value to the pins with the                  path in test and out of it.                     functional path check
      first functional chip enable at
      hand-back.
80    A hold that stops the gap count never lets   Serious   Gap cycles are idle cycles at the pins,         ``margin_abort_held_in_gap``,
      a held, aborted controller finish its exit             held or not, so the collars of a held           ``margin_hold_in_gap``
      gap, so done never rises.                              controller count the exit gap and the group
                                                             aborts.
81    Done is not tied to hand-back, so with a     Serious   Group done and the aborted done wait for        ``margin_rf_write_at_done``,
      long gap a functional write issued on done             every member collar's exit gap. MARGIN_GAP      ``margin_cycle_counts``
      is dropped by a collar still in its exit               is limited to 1 to 4, so the exit gap ends
      gap.                                                   inside the done delay.
82    Pin checkers that fire on legal traffic,     Minor     The checker applies while the collar owns       ``margin_register_rules``,
      a MARGIN_GAP above the element gap target,             the pins. MARGIN_GAP values outside 1 to 4      ``margin_user_leading_pause``, margin
      and two conflicting exact counts for a                 are refused. A step gap and a boundary          checker in every sweep test
      PAUSE at a program boundary.                           PAUSE add (interface 25.4).
====  ===========================================  ========  ==============================================  ============================================

Row 25 was found by reading the RTL against the specification after the plan
was fixed. It changes the depth of the controller's fetch queue, not the
units or their interfaces.

Rows 26 to 37 come from a second review of the same kind, of the
specification of the log, ROM signature, redundancy analysis, repair chain,
fuse, TAP and scan isolation units, made after those units were first
written. Its budget checks (8 Run-Test/Idle TCK
cycles for a TAP response, at most 14 log entries reserved by credits, about
65 of the 96 cycles of the RA final allocation, and the boot load bound for
the full tile) all held. Rows 38 and 39 were found by the unit's own tests,
and row 40 by the top-level tests of row 28 and of coverage. Every fix in rows 26 to 40
has a test of its own.

Rows 41 to 50 come from a review of the same kind of the plan for a
configurable controller count and the layout build, made before that work
was merged. Its budget checks (macro words and widths of the layout shapes,
the repair segment widths, a boot load of 600 cycles, the RA table sizes and
the March C+ cycle count of 2,020 cycles on shape A and 1,852 on shape B)
all held. Rows 43, 44, 48, 49 and 50 have no fix, for the reasons given.

Rows 51 to 60 come from a review of the same kind of the plan for the two
features after the release, simultaneous two-port access and the
transparent in-field March, made before either was built. Rows 52, 53, 57
and 58 belong to the two-port access and the others to the transparent
test.

Rows 61 to 69 come from a review of the same kind of the plan for the
ECC-aware test, made before it was built.

Rows 70 to 77 come from a review of the same kind of the plan for the fuse
image broadcast, made before it was built. Its budget checks (the
no-progress limit against the primary's boot load, a broadcast under way
and the chain walks of the poll, and the 11-bit word count of a 1,024-word
image) are worked in section 24.8 of the interface specification.

Rows 78 to 82 come from a review of the same kind of the plan for the
timing-margin stress modes, made before they were built. Its budget check
(a gap of at most 4 cycles between the last element of one step and the
first of the next, inside the element gap target, and an exit gap inside the
done delay of 8 cycles) is worked in section 25.5 of the interface
specification.
