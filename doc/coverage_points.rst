.. ===========================================================================
.. coverage_points.rst : functional cover points of the test plan
.. ===========================================================================

==============================
Smithers-MBIST Cover Points
==============================

1 Cover points
==============

The cover points are ``cover property`` statements in the bound checkers and
are counted by ``make test COVERAGE=1``, which fails when one of them is never
hit. The cover points are listed in the following table.

===========================  ===================  ==============================================
Cover point                  Checker              Hit when
===========================  ===================  ==============================================
``c_kind_element``           ``smb_cover``        a lane executes an element
``c_kind_loop``              ``smb_cover``        a lane executes a LOOP
``c_kind_pause``             ``smb_cover``        a lane executes a PAUSE
``c_kind_wait``              ``smb_cover``        a lane executes a WAIT
``c_kind_end``               ``smb_cover``        a lane executes an END
``c_all_busy_budget_full``   ``smb_cover``        all four controllers run a group and
                                                  ACTIVE_WEIGHT equals BUDGET
``c_abort_in_run``           ``smb_cover``        CMD.ABORT acts while a run is busy
``c_invoke_held_for_repair`` ``smb_cover``        an invoke waits for ``repair_ready``
                                                  (INVOKE_PENDING)
``c_hold_in_run``            ``smb_cover``        ``mbist_hold`` is high for a busy controller
``c_release_from_wait``      ``smb_cover``        CMD.RELEASE acts on a paused controller
``c_log_overflow``           ``smb_cover``        a fail is counted in OVERFLOW instead of
                                                  logged
``c_log_stop``               ``smb_cover``        a controller is stopped by STOP_COUNT
``c_log_resume``             ``smb_cover``        CMD.RESUME acts on a stopped controller
``c_stream_backpressure``    ``smb_cover``        ``m_bitmap_tvalid`` is high while
                                                  ``m_bitmap_tready`` is low
``c_must_repair_row``        ``smb_ra_checker``   an RA slice commits a must-repair row
``c_must_repair_column``     ``smb_ra_checker``   an RA slice commits a must-repair column
``c_ra_final_allocation``    ``smb_cover``        an RA slice runs its final allocation
``c_ra_repaired``            ``smb_cover``        an RA slice holds the result repaired
``c_ra_unrepairable``        ``smb_cover``        an RA slice holds the result unrepairable
``c_fuse_program_retry``     ``smb_cover``        a fuse word that read back wrong is
                                                  programmed again
``c_fuse_boot_timeout``      ``smb_cover``        a fuse read of the boot load times out
``c_tap_refused``            ``smb_cover``        the TAP crossing holds a refused access
``c_scan_black_box``         ``smb_cover``        scan mode with isolation black box
``c_scan_transparent``       ``smb_cover``        scan mode with isolation transparency
``c_scan_fake_word``         ``smb_cover``        scan mode with isolation fake word
``c_apb_error``              ``smb_cover``        an APB transfer ends with PSLVERR
===========================  ===================  ==============================================

2 Line and branch coverage
==========================

``make test COVERAGE=1`` builds the instrumented binaries under
``$(BUILD)/coverage``, runs the suite once and merges the data of every
binary. A point counts as covered when any instance of its module takes it.
Only ``rtl/*.v`` is counted, and the target is 90% of the lines and 90% of
the branches. The files below 100% are given in the following table.

=======================  ===============  ===============
File                     Lines            Branches
=======================  ===============  ===============
``smb_diag_log.v``       16/16            25/26
``smb_fuse_ctrl.v``      37/38            54/54
``smb_ra_slice.v``       47/50            53/54
``smb_ra_table.v``       34/34            41/44
``smb_tap_cdc.v``        27/27            30/32
total                    581/585 (99.3%)  691/698 (99.0%)
=======================  ===============  ===============

The RA unit bench writes no coverage data, so its share is missing from these
figures and the run fails until it does.
