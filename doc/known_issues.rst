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
top-level test but dt_read_once_reuse (issue 11) passes in both simulators,
and the whole design passes ``make lint``, ``make elab``, ``make formal``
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
     - The full top misses 480 MHz at the slow corner by 49.7 ps
     - Measured by ``make synth`` on the design as shipped (estimate after
       buffering, 1,946,223 cells, 2,568,124 um2). The failing paths run
       through the atomics unit's result stage in one slice (P2 to P3, 33
       logic levels, down to -49.7 ps) and from the pipeline's
       initialization flag to the slice's REQ ready (-18.8 ps). The
       tracker's issue pick and the pipeline's SF victim choice, which
       failed by up to 110.8 ps before, were retimed and now pass. The
       atomics paths passed with 3.2 ps to spare before the operand poison
       was added, and a run in between failed them by 11.9 ps, so these
       paths sit at the edge and vary between runs.
   * - 2
     - The tracker alone does not route
     - ``make pnr TOP=lhn_tracker`` ended with 1,988 router DRC violations
       with the macro placer's placement of 29 register files, and with 871
       with a 6 um halo. With the retry queues folded into 17 register
       files in two columns at the core edges, global routing left 70.5 ps
       of setup slack at WC and detailed routing 1,528 violations before
       its fifth pass, when it was stopped. Of the 2,383 after its fourth
       pass, 1,257 are fixed-shape spacing on M4 at the pin edge of the
       right column (R0), where the pins sit at another offset to the
       tracks than in the left column (MY), which has 3. Measured on the
       RTL of ``f2ad77b``.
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
     - Rows W2 to W4, W6, A2 to A4, I1 and I2 write their SF way invalid at
       lookup
     - Rows B1 to B3 free a back-invalidated way in the completion pass,
       after every answer, as the protocol models require. The other rows
       still free it at lookup, which is safe only while no lookup holds a
       claim on those ways. Found by reasoning.
   * - 11
     - A READ_ONCE entry is freed before its data array beats leave, so a
       data error capture of those beats can name the request that reused
       the entry
     - dt_read_once_reuse fails on it and is marked ``known``. A change that
       held the entry until its beats left the data array passed the
       tracker's own tests, but once merged with the line buffer's read
       change for poison it returned I/O read data that the line never held
       (io_bursts in the second simulator), so it was taken back and not
       debugged. The I/O port never reads the HTID of a DAT out beat.
   * - 12
     - The testbench checks some RAS fields for consistency only
     - The specification does not say which bits an injection inverts or
       which SLC way a line takes, so the syndrome of an injection and the
       SLC way of a capture are checked only against the code and against
       each other. rand_errors bounds the counts of SF and tag injections
       but not of data injections, whose words can be overwritten whole
       without a read. Random double-bit injections are not modelled.
   * - 13
     - The reference model accepts an early partial write over an owner
       only for I/O writes
     - An I/O read may see a W4 write land before its B response. A
       requester-port partial write seen the same way by an I/O read would
       be flagged falsely. Not seen in any run.
   * - 14
     - No port checks that a snoop answer's new state is a legal value
     - An illegal value reaches the default arm of the pipeline's decision
       on the holder's reported state. Found by coverage.
   * - 15
     - The footprint generator FP_SAME_SLC_SET of the testbench gives 8
       distinct lines where 24 are asked for
     - The slice fix-up of the line address overwrites the bits that it
       varies. No test uses it. dr4_wb_victim_same_set computes its own
       addresses.
   * - 16
     - Three register tests of the plan are not written (reg_inject,
       reg_capture_hold and reg_irq)
     - The error class tests inject through the same registers and read
       the captures, counters and interrupt, but the plan's sweeps over
       every array and slice mask, the ARM self-clear and every interrupt
       enable are not run.
   * - 17
     - Three units have no routed layout, the I/O port no proof, and the
       SLC data array misses the clock
     - ``lhn_pipe`` and ``lhn_fabric`` have not been laid out yet, beside
       the tracker (item 2). ``lhn_slc_data`` routes clean and is proved
       but misses 480 MHz by 2,925 ps at WC and 713 ps at BC, worst on the
       recovery of ``rst_n`` at its FIFO pointers, after one run. The routed I/O port meets timing with no
       router violation, but its proof ends without an answer, because
       synthesis drops an unread 64x64 macro of the splitter's descriptor
       queue that the RTL reference keeps.
