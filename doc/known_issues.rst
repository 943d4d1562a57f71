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
top-level test of ``make test`` passes in both simulators except the two
swept seeds rand_io_mix_s1001 and rand_reset_s1001 and rand_maint_s12
(issues 16 and 17), which are marked ``known``. The design passes ``make lint``, ``make elab``,
``make formal`` and ``make mutants``. The other items are unmet targets,
steps of the release flow that have not been run or have not closed, and
weaknesses found by reasoning or by the checks.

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
     - The full top misses 480 MHz at the slow corner by 18.9 ps
     - Measured once by ``make synth`` on the RTL of commit a4909a0, whose
       logic the RTL as shipped keeps (estimate after buffering, 2,014,665 cells, 2,564,533 um2).
       The worst path runs from the pipeline's init flag to the slice's REQ
       ready (-18.9 ps, 2 logic levels, set by the budget at the slice
       border), and the next from the maintenance walk's first line to its
       target register in the range walk (-12.6 ps, 40 levels). Two runs on
       the RTL of commit cf551d6, before the range walk and the other
       changes were merged, met the clock by 3.5 ps. The tracker's link
       queue, the worst path of those runs, now moves only a pointer on a
       pop and is no longer among the failing paths. A REQ ready taken
       straight from a flop was not tried, because it moves the tracker's
       skid logic.
   * - 2
     - The tracker misses WC setup by 3.2 ps after layout, and has no
       proof yet
     - Earlier runs on the RTL of commit f2ad77b ended with 1,988 router
       violations with the macro placer's placement of 29 register files, and
       with 1,528 with 17 register files in two columns at the core edges, when
       detailed routing was stopped before its fifth pass. With the right
       column's pin edge moved off the M3 and M5 tracks, ``make pnr
       TOP=lhn_tracker`` on the RTL of commit 10c7470 routed with no violation
       after eight passes. The flow's final report gave -3.24 ps of setup
       slack at WC, on the input ``da_trk_buf_wr_valid``, whose path holds 30
       hold buffers (issue 19). Sign-off timing gave the same -3.2 ps, with
       hold met at both corners, setup met at BC and no unrouted net. Its
       proof had not finished when this list was written.
   * - 3
     - The pipeline misses WC setup by 1.2 ps after layout, the fabric has no
       routed layout, the I/O port no proof, and the SLC data array misses
       the clock after layout
     - ``lhn_pipe`` (RTL of commit 10c7470) routes with no router violation,
       but its output ``pipe_trk_cam_line[33]`` misses by 1.2 ps at WC (issue
       19), and its proof ran out of its 1,800 s budget (issue 20). It was laid
       out once. ``lhn_fabric`` stopped at pin placement in its first run, and
       a second run with its ports on four layers placed every port but had not
       finished when this list was written. The splitter's descriptor queue of
       the I/O port now holds only the fields it reads (commit 673c243), and
       its synthesized netlist has the same macros as the reference, but that
       proof also ran out of its budget, and the routed I/O port was not run
       again. ``lhn_slc_data`` misses 480 MHz by 2,925 ps at WC and 713 ps at
       BC, worst on the recovery of ``rst_n`` at its FIFO pointers, after one
       run on the RTL of commit f2ad77b. A fanout limit for its nets is set but
       was not run. The other six units were not laid out on the present RTL,
       and their figures are of commit f2ad77b.
   * - 4
     - ``.ci/run`` misses its 30-minute limit on 2 cores
     - The last complete run before this release's changes, on 8 cores,
       took 1,212 s and 5,751 s of CPU time, which gives about 48 minutes
       on 2 cores. The suite has grown since (section 3 of the
       verification plan gives the present run). Two rounds of build and
       run changes were made, and the miss stands.
   * - 5
     - The formal jobs leave out the REQ switch, the snoop multicast and the
       I/O write unit's same-ID order, and prove the tracker's line chains
       at 2 entries only
     - The REQ switch and the snoop multicast take their port count from
       the package and have no job. The buckets' job was not decided by the
       pdr engine within 30 minutes and runs outside CI as a bounded check
       of 7 cycles from reset. The arrival order of a line's chain and one
       active entry per line are proved at 2 entries (two requests, or a
       request and a claim). At 3 entries the pdr engine did not decide
       them within 6 minutes, and they run outside CI as a bounded check of
       12 cycles from reset. The chain harness makes no grants and sends no
       maintenance requests, so resends, parked entries and maintenance
       links are checked in simulation only, by the tracker's bound
       checkers. One free per allocation is proved at 3 entries. The I/O
       write unit has no parameter for its size, and its same-ID write
       order is checked in simulation only, by its bound checker. The snoop
       job proves the answer collection at 2 entries and leaves the count
       of data beats free. The decision job assumes that the SF entries
       read keep the ownership rules, which it proves for every entry
       written. The issue job uses the low three set bits, and the walk
       inputs of its harness are left free.
   * - 6
     - Some RAS outcomes are checked by unit benches only
     - At the top level, err_two_sf_ways counts two SF ways in error in one
       read, perr_bad_snp_state covers BAD_SNP_STATE on FWD_SHARED and INV,
       and perr_owner_no_data covers OWNER_NO_DATA in rows R8, W3, A3 and
       I2. Several tag ways or data words in error in one read,
       BAD_SNP_STATE on FWD_UNIQUE, INV_DATA, ONCE and CLEAN, an answer with
       both errors, and OWNER_NO_DATA in rows B2 and C2 are checked by the
       snoop, data array and configuration benches only. In row C2 the
       owner keeps an S copy whose data differs from the poisoned line at
       home, which the requester model does not yet allow for.
   * - 7
     - The testbench checks some RAS fields for consistency only
     - The injected syndromes, the MEM_READ and POISON_WR event units and
       the capture of an illegal I/O burst are checked exactly, but the
       pass that first reads an injected entry is not. The error class tests
       accept either of two candidate readers for the capture's ADDR and
       PORT. The specification leaves free which SLC way a line takes, so
       the SLC way of a capture is checked only against other fields.
       rand_errors bounds the counts of SF and tag injections but not of
       data injections, whose words can be overwritten whole without a
       read. Random double-bit injections are not modelled.
   * - 8
     - Two register tests of the plan are not written (reg_inject and
       reg_irq)
     - The error class tests inject through the same registers and read
       the captures, counters and interrupt, but the plan's sweeps over
       every array and slice mask, the ARM self-clear and every interrupt
       enable are not run.
   * - 9
     - sf_free_claim_rows does not tell a way freed at lookup from one
       freed in the completion pass
     - A lookup never takes a way held by a transaction that has looked up,
       so a seventeenth read beside rows W2 to W4, W6, A2 to A4, I1 and I2
       waits for the row's completion pass and takes the freed way without
       a claim. The test contends the seventeenth line and the row's line
       too, so that the read that does not get the freed way must claim. It
       passes in both simulators, but it also passes with these rows
       writing their way invalid at lookup, because the row's own way lock
       keeps the way from being taken until the row retires. Found by
       running it on that table.
   * - 10
     - An SF way found uncorrectable between the lookup and the completion
       pass of rows W2, W3 and A2 can give a second SLC fill
     - The completion pass of these rows picks its work from the SF state
       it reads, so an entry that became uncorrectable in between makes it
       do the work of rows W4 and A3, with a second SLC way and possibly a
       second base read. Found by reasoning, not run.
   * - 11
     - lat_forward meets its 8-cycle limit with no margin
     - The registered fabric outputs added one cycle. It measured 8 cycles
       port to port.
   * - 12
     - bw_slc_hit has little margin on its 3.2 beats per cycle for some
       seeds
     - It measured 3.38 with its listed seed and 3.26 with seed 7, run once
       in the second simulator. Delaying the init flag by one cycle moved
       the listed seed from 3.95 to 3.38 and left seed 7 unchanged, which
       points to the phase of the traffic against the pipeline's
       free-running victim LFSR. That cause was not confirmed.
   * - 13
     - Three cover points of the test plan are not reached
     - c_request_all_slices (the requester port checker's cover) is aimed
       at by request_all_slices but was not reached in its Verilator
       coverage run. c_mem_reads_general_pool, a slice with all 50 general
       entries reading memory, was reached before this release's changes
       and not in the last CI run, and the test that reached it has not
       been found again. c_clean_not_held needs a requester that drops a
       line silently, for which the specification defines no check. All
       three are listed as known in ``dv/coverage/exclusions.txt``. Lines
       (99.8%) and branches (99.9%) meet the target in the last CI run.
   * - 14
     - The message model runs of ``make model`` miss their 300 s limit on
       a loaded machine
     - At a load average of 36 to 48 on 8 cores, lhn_msg_cores took 976 s
       and the other message runs 155 to 686 s (protocol models document,
       section 4). Before the table rows were changed they took 26 to 151 s
       at a load average of 2 to 5. Not measured again at a low load.
   * - 15
     - The seed sweep has been run on 2 seeds per random scenario in
       Verilator and 1 in the second simulator
     - ``make sweep`` asks for 20 and 5. A 20,000-cycle run took 70 to 400
       s on the loaded machine, so the rest did not fit in the time set
       for the run (Lisburn-HN Verification Plan, seed sweep). The sweep
       ran on the RTL of commit df00fcb, before the RAS, range walk, write
       table and link queue changes.
   * - 16
     - rand_io_mix_s1001 and rand_reset_s1001 fail in Verilator on a
       SNP_INV to requester 0 that the reference model does not expect
     - In both runs requester 0 took the line S, sent an eviction (WB_CLEAN
       at cycle 17764 on line 0xa1640, EVICT at cycle 5130 on line
       0xb3f00) that was retried and resent, and was snooped with SNP_INV
       by an earlier request to the line (WR_UNIQUE_FULL, row W6 at cycle
       17885, and UPGRADE, row U2 at cycle 5488) before the eviction was
       ordered. The model's presence vector left requester 0 out. The
       reference model takes a RETRY for an eviction that it has already
       counted as served without a complaint or a repair, and keeps the
       holder removed, which gives exactly this symptom, so a model fault
       is suspected. A repair was tried in a copy but not on a run that
       reaches the path, and it is not in the model. rand_reset_s1001
       passes in the second simulator, whose run takes another course.
       rand_maint_s12 (rand_maint on seed 12, 2,000 cycles) fails in
       Verilator in the same way, where a RD_UNIQUE in row R6 at cycle
       10,012 snoops requester 15 and not requester 3, against the model's
       presence vector. It passes in the second simulator.
   * - 17
     - rand_io_mix_s1001 fails in the second simulator on read data
     - In the drain after the 20,000 cycles, RD_SHARED (row R1) returned
       data that is no legal value for line 0xfb180 at cycle 21365 and for
       line 0xfb1c0 at cycle 21436, and a WB_CLEAN of 0xfb1c0 carried the
       same data. The bytes differ from the expected line in scattered
       groups. Whether the DUT or the reference model is at fault was not
       found, so this is an open case of possible data corruption.
   * - 18
     - The reference model updates a line's value only when a held-open
       back-invalidation or maintenance transaction closes
     - A back-invalidation or CLEAN_INV is kept open while a copy of its
       snoop may still arrive. An I/O read of the line in that window
       could be flagged falsely. Found by reasoning, not seen in a run.
   * - 19
     - The port budgets of a unit's layout are counted from the clock port,
       not from the clock at the unit's flops
     - Laid out alone, a unit charges its own clock tree to its port paths.
       In the pipeline the clock reaches the flops up to 729 ps after the
       port at WC, so a register-to-output path keeps 0.70 of the period
       less that delay, and an input, whose minimum delay is 0.05 of the
       period, needs hold buffers to reach a flop whose clock comes later
       (a chain on ``rst_n`` in the pipeline). The tracker took 14,592 hold
       buffers at 9,495 endpoints, which were not sorted by path. In the
       full top, the sending and receiving flops of a port path share one
       balanced tree, so the layout of a unit is pessimistic on setup at
       outputs and on hold at inputs. A latency for the port budgets was
       not set, because its value is not known before the clock tree is
       built.
   * - 20
     - Proofs of the larger units end without an answer on a loaded machine
     - The proofs of the routed pipeline and of the synthesized I/O port
       reached the 1,800 s wall budget of ``EQ_BUDGET_S`` at a load average
       near 30 on 8 cores. Earlier runs of the I/O port ended at once on
       the unmatched macro. A longer budget or a quieter machine was not
       tried.
