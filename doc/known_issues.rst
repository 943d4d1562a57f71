.. ============================================================================
.. known_issues.rst
.. Lisburn-HN known issues
.. ============================================================================

#######################
Lisburn-HN Known Issues
#######################

.. sectnum::

=============
Present state
=============

Every unit of the architecture is built and runs at the top level, the
maintenance walk engine and far atomics included. Every unit test and every
top-level test but dt_read_once_reuse (issue 10) and the two swept seeds of
issues 18 and 19 passes in both simulators, and the whole design passes ``make lint``, ``make elab``, ``make formal``
and ``make mutants``. ``make coverage`` meets its line and branch targets,
and the cover points that no test reaches yet are listed below. The other
items are weaknesses found by reasoning or by the checks, unmet targets, and
steps of the release flow that have not been run.

==========
Known list
==========

The known issues are given in the following table, one line and a reason
each.

.. list-table::
   :header-rows: 1
   :widths: 5 40 55

   * - No.
     - Issue
     - Reason
   * - 1
     - The full top meets 480 MHz at the slow corner by 3.5 ps only
     - Measured by ``make synth`` twice on the RTL of commit cf551d6
       (estimate after buffering, 1,938,857 cells, 2,567,388 um2, the same
       netlist both times). The worst path is the tracker's link pop into
       its link FIFO's count (3.5 ps), which arrives late from the linking
       stage. Reading the FIFO's head from its output register took the
       read mux off the entry-view index path but did not shorten this
       path, which failed by 23 ps in an earlier run. A link FIFO whose pop
       moves only a pointer, with no count, was not tried. The pipeline's
       init flag reaches the slice's REQ ready from a flop of its own
       through two gates and passes by 4.5 ps, a slack set by the budget at
       the slice border. The atomics unit's result stage, which failed by
       up to 49.7 ps, now adds and compares in 16-bit chunks and is no
       longer among the worst paths.
   * - 2
     - The tracker alone does not route
     - ``make pnr TOP=lhn_tracker`` ended with 1,988 router DRC violations
       in the channels between its 28 register-file macros. Not run again,
       and ``make pnr`` has not been run on any other unit since the RTL
       changes of the last timing fixes.
   * - 3
     - Six cover points of the test plan are not reached by any test
     - c_write_table_full, c_wbb_full and c_pool_binv_full are aimed at by
       rand_slow_writes and dt_binv_pool but were not hit in their Verilator
       runs, c_sf_claim needs a directed test, c_clean_not_held needs a
       requester that breaks the ordering of CLEAN, and
       c_request_all_slices was not reached. They are listed as known in
       ``dv/coverage/exclusions.txt``, so that ``make coverage`` reports
       them on every run without failing. Lines (99.8%) and branches
       (99.9%) meet the target. The functions of the packages carry no
       coverage points.
   * - 4
     - ``.ci/run`` misses its 30-minute limit on 2 cores
     - A complete run pinned to 2 cores before the last build changes took
       3,300 s. A run pinned to 2 cores with coverage and the present build
       options took 1,904 s (3,562 s of CPU time), but 106 of its tests
       ended in their first cycles on a checker fault since fixed, so it
       understates the time. The last complete run, on 8 cores, took
       1,212 s and 5,751 s of CPU time, which gives about 48 minutes on 2
       cores. Two rounds of build and run changes were made, and the miss
       stands.
   * - 5
     - The formal jobs leave out the REQ switch, the snoop multicast, the
       retried-line buckets and the snoop engine's answer collection
     - The REQ switch and the snoop multicast take their port count from
       the package, and the snoop engine holds 64 entries in RAMs, so none
       of them has a size small enough for a proof. They are checked in
       simulation only. The issue job uses the low three set bits, and the
       walk inputs of its harness are left free.
   * - 6
     - Several ways or words in error in one read count as one event
     - The pipeline reports one SF and one tag record per pass, and the data
       array one record per beat. Found by reading the RTL.
   * - 7
     - lat_forward meets its 8-cycle limit with no margin
     - The registered fabric outputs added one cycle. It measured 8 cycles
       port to port.
   * - 8
     - A maintenance walk visits every set index even for a small range,
       and a held group waits without a time limit for the requests that
       already looked up in it
     - A requester that never sends a COMP_ACK it owes stalls the walk and
       the lookups of that group until reset. A walk that visits only the
       groups of its range was built and passed its own tests, but with the
       back-invalidation change of row B1 it failed rand_maint (seed 111)
       in the second simulator, where a walk snooped a holder that the
       reference model no longer tracked. It was taken back and not
       debugged.
   * - 9
     - Rows W3, R8, B2 and I2 assume that an O owner answers INV_DATA with
       data
     - An owner that breaks the protocol and answers without data is not
       detected, and the bytes not written are stored undefined rather than
       poisoned. Found by reasoning.
   * - 10
     - A READ_ONCE entry is freed before its data array beats leave, so a
       data error capture of those beats can name the request that reused
       the entry
     - dt_read_once_reuse fails on it and is marked ``known``. A change that
       held the entry until its beats left the data array passed the
       tracker's own tests, but once merged with the line buffer's read
       change for poison it returned I/O read data that the line never held
       (io_bursts in the second simulator), so it was taken back and not
       debugged. The I/O port never reads the HTID of a DAT out beat.
   * - 11
     - The testbench checks some RAS fields for consistency only
     - The specification does not say which bits an injection inverts or
       which SLC way a line takes, so the syndrome of an injection and the
       SLC way of a capture are checked only against the code and against
       each other. rand_errors bounds the counts of SF and tag injections
       but not of data injections, whose words can be overwritten whole
       without a read. Random double-bit injections are not modelled.
   * - 12
     - The reference model accepts an early partial write over an owner
       only for I/O writes
     - An I/O read may see a W4 write land before its B response. A
       requester-port partial write seen the same way by an I/O read would
       be flagged falsely. Not seen in any run.
   * - 13
     - No port checks that a snoop answer's new state is a legal value
     - An illegal value reaches the default arm of the pipeline's decision
       on the holder's reported state. Found by coverage.
   * - 14
     - The footprint generator FP_SAME_SLC_SET of the testbench gives 8
       distinct lines where 24 are asked for
     - The slice fix-up of the line address overwrites the bits that it
       varies. No test uses it. dr4_wb_victim_same_set computes its own
       addresses.
   * - 15
     - Three register tests of the plan are not written (reg_inject,
       reg_capture_hold and reg_irq)
     - The error class tests inject through the same registers and read
       the captures, counters and interrupt, but the plan's sweeps over
       every array and slice mask, the ARM self-clear and every interrupt
       enable are not run.
   * - 16
     - The message model runs of ``make model`` miss their 300 s limit on
       a loaded machine
     - At a load average of 36 to 48 on 8 cores, lhn_msg_cores took 976 s
       and the other message runs 155 to 686 s (protocol models document,
       section 4). Before the table rows were changed they took 26 to 151 s
       at a load average of 2 to 5. Not measured again at a low load.
   * - 17
     - bw_slc_hit has little margin on its 3.2 beats per cycle for some
       seeds
     - It measured 3.38 with its listed seed and 3.26 with seed 7, run once
       in the second simulator. Delaying the init flag by one cycle moved
       the listed seed from 3.95 to 3.38 and left seed 7 unchanged, which
       points to the phase of the traffic against the pipeline's
       free-running victim LFSR. That cause was not confirmed.
   * - 18
     - rand_io_mix_s1001 and rand_reset_s1001 fail in Verilator on a
       SNP_INV to requester 0 that the reference model does not expect
     - In both runs requester 0 took the line S, sent an eviction (WB_CLEAN
       at cycle 17764 on line 0xa1640, EVICT at cycle 5130 on line
       0xb3f00) that was retried and resent, and was snooped with SNP_INV
       by an earlier request to the line (WR_UNIQUE_FULL, row W6 at cycle
       17885, and UPGRADE, row U2 at cycle 5488) before the eviction was
       ordered. The model's presence vector left requester 0 out. The
       snoop looks legal for a holder whose eviction is not yet ordered, so
       a reference model fault is suspected, but it was not confirmed or
       fixed. rand_reset_s1001 passes in the second simulator, whose run
       takes another course.
   * - 19
     - rand_io_mix_s1001 fails in the second simulator on read data
     - In the drain after the 20,000 cycles, RD_SHARED (row R1) returned
       data that is no legal value for line 0xfb180 at cycle 21365 and for
       line 0xfb1c0 at cycle 21436, and a WB_CLEAN of 0xfb1c0 carried the
       same data. The bytes differ from the expected line in scattered
       groups. Whether the DUT or the reference model is at fault was not
       found.
   * - 20
     - The seed sweep has been run on 2 seeds per random scenario in
       Verilator and 1 in the second simulator
     - ``make sweep`` asks for 20 and 5. A 20,000-cycle run took 70 to 400
       s on the loaded machine, so the rest did not fit in the time set
       for the run (Lisburn-HN Verification Plan, section 3).
