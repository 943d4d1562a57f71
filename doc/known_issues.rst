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

Every unit has been built except the maintenance walk engine, and every
unit's own tests pass in both simulators (``make test``). The whole design
passes ``make lint`` and ``make elab`` as lhn_top. At the top level the
block serves single reads, writebacks and forwards, but the top-level tests
in ``dv/top/tests.txt`` do not pass yet and are listed there with the
``known`` prefix. A release has every feature built and no known data
corruption or hang, so the tree is not releasable.

==========
Known list
==========

The known issues are given in the following table, one line and a reason
each. Issues 1 and 3 can corrupt data.

.. list-table::
   :header-rows: 1
   :widths: 5 40 55

   * - No.
     - Issue
     - Reason
   * - 1
     - Under parallel traffic a slice issues a pass to a set or bank that
       the pipeline reports busy, and the SF read collides with a write
     - Seen at the top level (bw_slc_hit, rst_idle, dt_reads readback) as
       the pipeline checker's pass-hazard and bank-collision assertions,
       then wrong snoops and two M holders of one line. The tracker's issue
       selection does not yet honour every busy report of the pipeline.
   * - 2
     - A protocol error event from the tracker is dropped when the event
       holding register of its source is still full
     - Found by reasoning. Two slice-detected protocol errors in
       consecutive cycles from one source count once.
   * - 3
     - A single-bit error in a word stored with the poison check pattern can
       decode as a corrected error, and the poison is then lost
     - With 8 check bits over 64 data bits no pattern can stay detectable
       under every single-bit error. The unit test data_poison_flip shows it.
   * - 4
     - ATOMIC is not executed at home
     - The atomics ALU (lhn_atomic) is built and passes its own tests, but
       the tracker does not use it yet. The old-value beat returns with
       resp_err set (fair_one_line_atomic, dt_atomics, cc_cas_15_sharers).
   * - 5
     - The maintenance walk engine is not built
     - The registers exist, but a clean, invalidate or flush reports done
       without any transaction (dt_maint, reg_maint, sr3_maint_drain,
       dr6_flush_full_sf, dr7_clean_migratory).
   * - 6
     - The first APB access after reset returns zero
     - The configuration block sits behind the reset synchronizer, so an
       access in the first cycle after rst_n rises meets logic still in
       reset, and PREADY is high during reset (rst_first_cycle).
   * - 7
     - Beat order on a slice's DAT out breaks under I/O reads, and I/O reads
       then return halves of lines that the line never held
     - Seen in io_bursts. The slice DAT out merge asserts "beat 1 before
       its beat 0".
   * - 8
     - FWD_NO_DATA is counted on the requester's port instead of the
       snooped port
     - Seen in perr_slice.
   * - 9
     - The throughput target is not met, and the atomic order target is not
       measured
     - bw_slc_hit measured 0.32 beats per cycle against 3.2, because issue
       1 keeps the lines out of the SLC. fair_one_line_atomic waits on
       issue 4. lat_slc_hit (15 cycles) and fair_one_line (in order, no
       retry) met their limits in the second simulator.
   * - 10
     - The fabric misses 480 MHz by 534 ps, and a whole slice by 31 ps
     - Measured by ``make synth``. The REQ oldest-stamp arbitration drives
       ready through a tree of stamp compares, and the DAT out queues pop
       on the same cycle's ready. The slice path runs from the pipeline's P2
       to its victim choice.
   * - 11
     - lhn_top does not synthesize
     - A 7,616-bit table in the I/O write path is held in flops outside a
       RAM wrapper, over the synthesis array limit.
   * - 12
     - The tracker alone does not route
     - ``make pnr TOP=lhn_tracker`` ends with 1,988 router DRC violations in
       the channels between its 28 register-file macros.
   * - 13
     - Formal proofs and line, branch and functional coverage are not run
     - They join CI once every unit runs at the top level.
   * - 14
     - In Verilator only, the first reset edge leaves PREADY, the interrupt
       and some checkers wrong, and sr4_mem_err_read ends with a C++ heap
       fault
     - Seen in the top-level tests that pass in the second simulator
       (smoke_writeback, lat_slc_hit, fair_one_line and others stay known
       for this). Not yet traced.
   * - 15
     - The protocol models are not finished
     - ``make model`` runs the message-level and pipeline models, but their
       report (the protocol models document) is not written yet.
