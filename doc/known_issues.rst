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
top-level test but sf_free_claim_rows (issue 10)
and mem_write_full (issue 15) passes in both simulators,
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
     - Six cover points of the test plan are not shown reached in a
       Verilator coverage run
     - Directed tests now aim at five of them. sr2_sf_claim, mem_write_full
       and binv_pool_full count c_sf_claim, c_wbb_full and c_pool_binv_full
       through the cover modules and reach them in both simulators, and
       request_all_slices aims at c_request_all_slices. The coverage run
       of these tests did not finish on the shared machine, so their
       exclusions stay in ``dv/coverage/exclusions.txt``. c_write_table_full
       is not reached (issue 15). c_clean_not_held needs a requester that
       drops a line silently, for which the specification defines no check.
       Lines (99.8%) and branches (99.9%) met the target in the last full
       run. The functions of the packages carry no coverage points.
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
       retried-line buckets, the tracker's line chains and entry lifetimes,
       and the I/O write unit's same-ID order
     - The REQ switch and the snoop multicast take their port count from
       the package and have no job. The buckets' job was not decided by the
       pdr engine within 30 minutes and runs outside CI as a bounded check
       of 7 cycles from reset. The tracker and the I/O write unit have
       no parameter for their sizes, so the arrival order of a line's chain,
       one active entry per line, one free per allocation and the same-ID
       write order are checked in simulation only, by the tracker's and the
       I/O write unit's bound checkers. The snoop job proves the answer
       collection at 2 entries and leaves the count of data beats free. The
       decision job assumes that the SF entries read keep the ownership
       rules, which it proves for every entry written. The issue job uses
       the low three set bits, and the walk inputs of its harness are left
       free.
   * - 6
     - Several ways or words in error in one read count as one event
     - The pipeline reports one SF and one tag record per pass, and the data
       array one record per beat. Found by reading the RTL.
   * - 7
     - lat_forward meets its 8-cycle limit with no margin
     - The registered fabric outputs added one cycle. It measured 8 cycles
       port to port.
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
       claim on those ways. sf_free_claim_rows is marked ``known``: in each
       of these rows a seventeenth line read while the row is in flight and
       the other 15 lines are contended takes no claim. Its presence checks
       pass.
   * - 11
     - The testbench checks some RAS fields for consistency only
     - The specification does not say which bits an injection inverts or
       which SLC way a line takes, so the syndrome of an injection and the
       SLC way of a capture are checked only against the code and against
       each other. rand_errors bounds the counts of SF and tag injections
       but not of data injections, whose words can be overwritten whole
       without a read. Random double-bit injections are not modelled.
   * - 13
     - No port checks that a snoop answer's new state is a legal value
     - An illegal value reaches the default arm of the pipeline's decision
       on the holder's reported state. Found by coverage.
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
   * - 15
     - The memory master issues at most 31 writes, one short of its
       32-entry write table
     - mem_write_full is marked ``known``. With B held back, 31 AW
       handshakes were made while the write-back buffer stayed full for
       3,982 cycles, so c_write_table_full is not reached. The
       specification allows 32 writes outstanding.
   * - 18
     - The reference model takes a RETRY for an eviction that it has
       already counted as served without a complaint or a repair
     - When a transaction's outcomes differ only in whether a pending
       eviction was served first, the model picks the stamp order and
       removes the holder. A RETRY of that eviction reaching the port later
       shows that the holder stays in the SF, but the model keeps it
       removed, so a later snoop to that port would be flagged as one snoop
       too many. Found by reading the model. Not seen to fail in a run.
