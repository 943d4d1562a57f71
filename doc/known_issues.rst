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
``make formal`` and ``make mutants``. The request hold of commit e2767db was
checked only by the runs listed in the verification plan (seed runs of the
targets), not by a whole run of these targets. The other items are unmet targets,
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
       logic the RTL as shipped keeps except for the request hold of commit
       e2767db, which was not synthesized (estimate after buffering,
       2,014,665 cells, 2,564,533 um2).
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
     - The tracker does not route
     - ``make pnr TOP=lhn_tracker`` ended with 1,988 router DRC violations
       with the macro placer's placement of 29 register files, and with 871
       with a 6 um halo. With the retry queues folded into 17 register
       files in two columns at the core edges, global routing left 70.5 ps
       of setup slack at WC and detailed routing 1,528 violations before
       its fifth pass, when it was stopped. Of the 2,383 after its fourth
       pass, 1,257 are fixed-shape spacing on M4 at the pin edge of the
       right column (R0), where the pins sit at another offset to the
       tracks than in the left column (MY), which has 3. Measured on the
       RTL of commit f2ad77b.
   * - 3
     - Three units have no routed layout, the I/O port no proof, and the
       SLC data array misses the clock after layout
     - ``lhn_pipe`` and ``lhn_fabric`` have not been laid out, beside the
       tracker (issue 2). ``lhn_slc_data`` routes with no violation and is
       proved, but misses 480 MHz by 2,925 ps at WC and 713 ps at BC, worst
       on the recovery of ``rst_n`` at its FIFO pointers, after one run.
       The routed I/O port meets timing with no router violation, but its
       proof ends without an answer, because synthesis drops an unread
       64x64 macro of the splitter's descriptor queue that the RTL
       reference keeps. Every unit was laid out from the RTL of commit
       f2ad77b, before the RAS, range walk and link queue changes.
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
     - A slice whose tracker enters retry can stay in retry at about 0.4
       DAT out beats per cycle
     - In retry every request of the class costs a RETRY, a CRD_GRANT and
       a resend, so the slice's RSP out carries about five messages and its
       REQ in four per line read and evicted, and the class leaves retry
       only when its new requests leave a gap long enough for the retry
       FIFO to drain. bw_slc_hit entered retry at its start, and on seeds 7
       and 203 one slice stayed in it for the whole window (3.26 and 3.38
       beats per cycle). Seeds 5 and 11 measured 2.79 and 2.76 and were not
       traced. The request stage now holds new requests while 16
       heads wait for their lookup, which keeps bw_slc_hit out of retry on
       every seed run, but traffic that fills the tracker with memory reads
       or snoops can still enter retry and stay there. Found by counting in
       a copy of the testbench, and measured in bw_slc_hit only.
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
