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
top-level test of ``make test`` passes in both simulators on the RTL as
shipped, and no test is marked ``known``. The three swept seeds that failed
before (rand_io_mix_s1001, rand_reset_s1001 and rand_maint_s12) failed on two
faults of the reference model, which are fixed (issue 16). The read data that
rand_io_mix_s1001 once returned in the second simulator came from an I/O
write fault that was fixed before the last release (Lisburn-HN Verification
Plan, seed sweep). The design passes ``make lint``, ``make elab``, ``make
formal`` and ``make mutants``, and ``make synth`` meets the clock on the full
top. The other items are unmet targets, steps of the release flow that have
not been run or have not closed, and weaknesses found by reasoning or by the
checks.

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
     - The full top meets 480 MHz at the slow corner in the synthesis
       estimate only, by 25.3 ps
     - Measured by ``make synth`` twice on the RTL as shipped (commit
       2649ddb, estimate after buffering, 2,067,835 cells, 2,572,894 um2),
       with 25.3 ps of setup slack in both runs. The worst path runs from a
       flop straight to the slice's event output, so its slack is set by the
       budget at the slice border and by placement. The worst path between
       registers had 34.8 ps. Slack on single paths moved by 20 to 50 ps
       between runs of slightly different RTL, so the margin is small
       against that spread. The full top has not been laid out, so no
       routed timing exists. The slice's REQ ready rises one cycle after the
       pipeline's init flag, and the range walk takes one cycle more before
       its first hold.
   * - 2
     - The tracker's closing layout comes from a run resumed by hand at
       detailed routing, not from one run of ``make pnr``
     - ``make pnr TOP="lhn_pipe lhn_tracker"`` on the RTL as shipped (commit
       2649ddb), with the port budgets counted from a register's clock pin,
       left the tracker with 244 router violations near one crowded spot, and
       extraction refused its shorts. The same flow, resumed by hand from its
       global routing in the same work folder with ``route_again.tcl`` added,
       repeated the 244 violations and cleared them in a second detailed
       routing. That layout has every net routed, no router violation, 41.0 ps
       of setup and 62.3 ps of hold slack at WC, and 381.8 ps and 7.9 ps at BC
       (Lisburn-HN Physical Design, layout results). Its routed netlist was
       proved equal to its RTL in 1,411 s. A fresh ``make pnr
       TOP=lhn_tracker``, which now runs ``route_again.tcl`` by itself, was
       not run.
   * - 3
     - The fabric has no routed layout, the I/O port no proof, and the SLC
       data array misses the clock after layout
     - ``lhn_pipe`` closes on the RTL as shipped (commit 2649ddb) with its
       port budgets counted from a register's clock pin (issue 18). ``make
       pnr TOP="lhn_pipe lhn_tracker"`` routed it with no router violation
       and no unrouted net, with 113.8 ps of setup and 43.0 ps of hold slack
       at WC and 456.7 ps and 17.1 ps at BC, and its routed netlist was
       proved equal to its RTL in 506 s. ``lhn_fabric`` stopped at pin placement in its first run, and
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
     - ``.ci/run`` misses its 30-minute limit on 2 cores, and is estimated
       at about two hours there, at CI's limit of 120 minutes
     - A run of ``.ci/run`` on a clean clone of the RTL as shipped, on 8
       cores with other runs beside it, took 3,062 s and 13,874 s of CPU
       time. Of that CPU time the Verilator builds took about 4,500 s (the
       top-level bench with coverage 2,067 s) and the second simulator's
       runs about 7,200 s. On 2 cores that is about two hours. A 2-core run
       of an earlier tree, pinned with ``taskset``, was stopped after 56
       minutes of its test stage, because other work loaded the machine so
       that its builds got about a fifth of a core. The time has not been
       cut in this release.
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
       rand_errors bounds the counts of SF and tag injections from below
       only, because a corrected entry is counted on every pass that reads
       its set until its way is written. It gives data injections no bound,
       because a corrupted word can be overwritten whole, or dropped with a
       clean victim, without a read. The injections made are taken from
       PENDING before the next arming, so one made in the few cycles
       between that read and the write is not counted. Double-bit
       injections are made by the directed error tests only. Under random
       traffic an SF or tag one is fatal and needs a reset, and a data one
       poisons a word of a line that the reference model cannot name.
   * - 8
     - The register tests check some values of an injection loosely
     - reg_inject counts at least one event for a single-bit injection and
       exactly one for a double-bit one, because a corrected entry is
       counted by every pass that reads its set, the writer's own later
       passes included. It accepts either candidate reader in the SF and tag
       captures and leaves the SLC way of tag and data captures unchecked.
       After a double-bit SF or tag injection it runs one read of the lost
       line and then resets the block, as the specification requires.
       reg_irq checks ``hn_irq`` exactly one cycle after each register
       write, but after an event only within the 16 cycles in which the
       event must be logged.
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
     - An SF way found uncorrectable by the completion pass of a forwarded
       read leaves the new holder untracked
     - Rows R3, R4, R7 and R9 and a failed forward write the holders' SF
       state in their completion pass, and only into a way that still hits.
       A way lost after the lookup is invalidated, so the requester and the
       old owner hold the line with no SF entry, as for any lost entry of
       the fatal class. Found by reasoning, not run. The completion passes
       of partial writes and atomics take their row from the state their
       lookup found, which pipe_sf_lost and err_sf_lost_completion check.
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
     - Some design review cases are seen at the ports only in part, and
       c_clean_not_held needs a requester that breaks obligation 7
     - dr9_wb_reorder sees repeated writes of its line and out-of-order B
       responses on them, but a write held inside the home for the B
       response of an earlier write of its line cannot be told at the ports
       from one issued late. dr10_atomic_fill_order sees both orders of the
       operand and the memory fill on an SLC miss. On a dirty owner WR_GO
       waits for the owner's answer, and the operand followed the owner's
       data in every case, so the other order is not reached at the top
       level. The fill of an SLC hit is not seen at the ports.
       clean_not_held drops a line silently in the requester model so that
       the CLEAN of row C3 is answered I without data, and resets the block
       after the row, because the SF still records the port and later
       snoops of the line would be answered without data.
       request_all_slices reaches c_request_all_slices under one timing of
       its sweep, which is found anew for each seed.
   * - 14
     - The message model runs of ``make model`` miss their 300 s limit on
       a loaded machine
     - At a load average of 36 to 48 on 8 cores, lhn_msg_cores took 976 s
       and the other message runs 155 to 686 s (protocol models document,
       section 4). Before the table rows were changed they took 26 to 151 s
       at a load average of 2 to 5. Not measured again at a low load.
   * - 15
     - The seed sweep has been run on 2 seeds per random scenario in
       Verilator and 1 in the second simulator, on older RTL
     - ``make sweep`` asks for 20 and 5. A 20,000-cycle run took 70 to 400
       s on the loaded machine, so the rest did not fit in the time set
       for the run (Lisburn-HN Verification Plan, seed sweep). The sweep
       ran on the RTL of commit df00fcb, before the RAS, range walk, write
       table and link queue changes. A sweep of the RTL as shipped was
       started in Verilator and stopped before any run ended, to free the
       machine for the CI run, so none has been made on this RTL.
   * - 16
     - The reference model keeps one order of a line's waiting evictions
       where the outcomes seen cannot tell them apart
     - An eviction with no answer yet can be taken as served before a
       transaction whose snoops and answer fit either way. The model then
       follows the stamp order, a resent eviction taking the stamp of its
       resend, and does not go back on the choice, except that a later
       RETRY for the eviction puts its holder back. That repair restores the
       holder's SF state without replaying the transactions committed in
       between, which is exact only while none of them depended on the
       holder. Found by reasoning while fixing the two model faults behind
       the failures of rand_io_mix_s1001, rand_reset_s1001 and
       rand_maint_s12 in Verilator, where a RETRY for an eviction taken as
       served was accepted with its holder left out, and a resent eviction
       was ranked as if it had no place in the order.
   * - 17
     - An I/O read is not checked against the owner's data while a core
       holds the line dirty
     - The reference accepts the bytes of an I/O read when they match any
       value that the line held at home from the read's acceptance on. While
       an owner holds the line dirty that value is stale, so a READ_ONCE
       that returned it instead of the owner's data (rows O2 and O3) would
       not be flagged. Found by reasoning, not run. maint_held_io_read and
       binv_held_io_read check their own reads' data exactly.
   * - 18
     - A unit's port budgets count from one of its own registers' clock
       pins, not from the full top's clock tree
     - ``port_reference.tcl`` counts every port delay of a unit from the
       register clock pin whose arrival at WC lies nearest the mean over the
       unit's registers, which stands for the clock of the other side of the
       port in the full top. The full top has not been laid out, so the
       arrival of its clock at each unit is not known. A register whose clock
       comes earlier than the reference loses the difference on setup at
       inputs and on hold at outputs, and a later one gains it. In the
       pipeline the sinks span 305.7 ps (a tag macro) to 914.5 ps at WC, with
       the reference at 869.5 ps, and in the tracker 187.7 ps to 346.0 ps,
       with the reference at 340.2 ps. Counted from the clock port instead,
       the tracker took 14,592 hold buffers after its clock tree and the
       pipeline missed WC setup by 1.2 ps at an output.
   * - 19
     - The I/O port's proof ends without an answer on a loaded machine
     - The proof of the synthesized I/O port reached the 1,800 s wall budget
       of ``EQ_BUDGET_S`` at a load average near 30 on 8 cores, and was not
       run again with a longer one. With ``EQ_BUDGET_S=3600`` the routed
       pipeline was proved in 506 s at a load average near 35.
