.. ===========================================================================
.. design_review.rst : failing cases found in the plan and their cover
.. ===========================================================================

==============================
Smithers-MBIST Design Review
==============================

1 Result
========

The plan was read against the requirements by reviewers who had no part in
it, working concrete cases through it step by step. Each case below failed
in the plan, and the fix is now part of the specification. The covering test
is named as it appears in ``make test``. A case whose unit is not built in
this release keeps its rule in the specification and its test in the plan
of section 2.

The review result is given in the following table.

====  ===========================================  ========  ==============================================  ==========================================
No.   Failing case                                 Severity  Fix                                             Test or run
====  ===========================================  ========  ==============================================  ==========================================
1     Per-collar fail FIFOs and a merge lose or    Serious   One pipelined priority fail tree, one record    Log tests (unit not built)
      mislabel entries when many instances fail              per cycle, every other fail counted. Stop and
      in one cycle, and cost about 58,000 flops.             stream modes log one diagnosis instance with
                                                             log credits.
2     Budget lowered while a group is queued       Serious   Every register a run reads is locked from       ``lock_refusals``,
      hangs the queue or overshoots the budget.              invoke to done. Registered headroom, one        ``sched_budget_contention_seeds``,
                                                             admission every two cycles.                     scheduler checker ``a_active_in_budget``
3     Admission loop of about 3.4 ns, and naive    Serious   Registered headroom and one admission every     ``sched_budget_contention_seeds``,
      pipelining starts two groups on a stale                two cycles.                                     scheduler unit bench, ``make synth``
      weight.
4     Done before RA allocation and MISR compare   Serious   Done waits for every consumer of the run. Fail  ``cycle_count_*`` (fail final at done);
      lets software burn an incomplete image or              final before done. Chain capture refused        RA and MISR parts not built
      read done with fail not yet set.                       while a slice allocates.
5     TAP status bits synchronized one by one:     Serious   MBIST_STATUS reads STATUS through the           TAP test (unit not built)
      done seen with fail clear.                             handshake as one word.
6     A short rst_n pulse re-executes a TAP        Serious   Unreset request fields loaded only when idle,   TAP reset tests (unit not built)
      request, and trst_n corrupts a capture.                request seen low after reset, reset flag ends
                                                             the access as refused.
7     Writes to shared configuration during a run  Serious   The lock of row 2.                              ``lock_refusals``
      change expected data or break the stream.
8     Functional writes land in unrepaired rows    Serious   Functional requests dropped until               ``reset_mid_traffic_and_run``,
      during the fuse load.                                  ``repair_ready``.                               collar checker ``a_idle_before_ready``
9     Abort does not cancel an invoke held for     Serious   Abort cancels a held invoke and reports         ``sched_invoke_at_reset_release``
      the fuse load.                                         aborted.                                        (scheduler unit bench for the held case)
10    A zero-count pause had no bound, and a       Serious   Separate WAIT instruction. Timed pause of at    ``retention_pause``,
      short pause after a fetch was not exact.               least one cycle, exact at the pins.             ``retention_pause_fail_edge``,
                                                             Lane prefetch.                                  ``retention_pause_with_hold``
11    One-cycle RA table update of about 2.6 ns.   Serious   Two-stage RA pipeline with forwarding.          RA unit bench (unit not built)
12    RA repairs the physical row while the        Serious   RA takes the logical row from the collar        Repair test under a row twist (not built)
      macro repairs the logical one.                         pipeline.
13    The 1,000-seed RA measurement and full-size  Serious   RA target in its own bench, fault cases on the  CI time of ``make test``, README
      fault runs exceed the CI time.                         reduced build, full tile for cycle counts.
14    A 32-bit bitmap stream cannot keep up with   Minor     64-bit stream, backpressure holds issue.        Stream test (unit not built)
      one column fault.
15    A hold shifts the tag line against its       Serious   Tag line split at the macro input register.     ``hold_boundary_and_mid_element``,
      operations.                                                                                            ``hold_random_windows``,
                                                                                                             controller checker (tag alignment)
16    At 100 MHz TCK a new request overwrites an   Serious   Valid bit, response held until captured,        TAP test (unit not built)
      unreturned response.                                   Run-Test/Idle count stated.
17    After a fuse repair, RA counts used spares   Serious   Spares used by the repair register are          RA test (unit not built)
      as free.                                               unavailable.
18    Loop back and the main-pass restart wait     Minor     Program and loop-start instructions kept in     ``cycle_count_mixed``,
      for the shared port, so the element gap                registers per lane.                             ``cycle_user_program_orders``
      grows.
19    The ROM signature fail has no valid tag.     Minor     The MISR slice presents its own fixed tag.      ROM MISR test (unit not built)
20    Abort waits for operations frozen before     Minor     Abort discards operations before the macro      ``abort_while_held``
      the macro, so a held controller never                  input register.
      finishes.
21    A clk reset that TCK does not see leaves     Serious   The clk side keeps its reset flag asserted      TAP test with a short rst_n pulse and TCK
      both sides of the TAP crossing waiting.                until it samples the request low.               stopped (unit not built)
22    One release meets lanes at different         Serious   Paused only when every unfinished lane waits    ``wait_release_lanes``
      points, so a lane hangs or skips its                   and no operation is left in flight. An early
      retention wait.                                        release is refused.
23    A faulty unused spare fails a good or        Serious   Spare-only fails set SPARE_FAIL, outside the    ``fault_spare_no_fail``,
      repaired instance at every test.                       instance, group and global fail.                ``fault_catalog_shape_a``
24    One stuck I/O marks every spare row bad,     Serious   Failing I/Os of each spare row recorded. The    RA test (unit not built)
      so row-plus-column repairs are refused.                row is usable when good spare columns replace
                                                             them.
25    Four lanes running user instructions that    Serious   Each lane requests in the cycle its read        ``user_four_lanes_pause_pairs``,
      meet the 8-cycle pair rule saturate the                returns and queues up to three words, so round  ``user_four_lanes_lockstep_pairs``,
      shared microcode port, and one lane stalls             robin keeps every lane ahead.                   ``user_four_lanes_tight_random``
      a cycle, so the count is no longer exact.                                                              (controller bench)
====  ===========================================  ========  ==============================================  ==========================================

Row 25 was found by reading the RTL against the specification after the plan
was fixed. It changes the depth of the controller's fetch queue, not the
units or their interfaces.

2 Tests of units not built
==========================

The rows above whose unit is not built in this release keep these cases in
the test plan, to be run when the unit lands: the log with a fail on every
cycle in stop mode and in count mode (row 1), the TAP status poll during a
failing ROM group (row 5), rst_n and trst_n alone in mid-access with an
access in the first cycle after each reset (row 6), rst_n pulsed for 20
cycles with TCK stopped and a request outstanding (row 21), the RA bench with
a fail on every cycle and cascading must-repairs (row 11), a repair under a
row twist (row 12), the stream with TREADY toggling under a column fault (row
14), an OpenOCD log read at 100 MHz TCK with and without idle cycles (row
16), a boot-loaded repair using both spare rows and a new row fault (row
17), the ROM fault record (row 19), and a stuck I/O with one bad row (row
24).
