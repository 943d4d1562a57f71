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
shipped, except bw_mem_stream, which misses its target under load and is
marked ``known`` (issue 21). The swept seeds that failed before (rand_io_mix_s1001,
rand_reset_s1001, rand_maint_s12, rand_io_mix_s1009 and rand_io_mix_s1015)
failed on faults of the reference model, which are fixed (issue 13 and
Lisburn-HN Verification Plan, seed sweep). The read data that
rand_io_mix_s1001 once returned in the second simulator came from an I/O
write fault that was fixed before the last release (Lisburn-HN Verification
Plan, seed sweep). The design passes ``make
lint``, ``make elab``, ``make formal`` and ``make mutants``, and ``make
synth`` meets the clock on the full top (issue 1). ``make pnr`` closes on each of the eleven units, each on the RTL
named in its row of the layout table (Lisburn-HN Physical Design, layout
results). The tracker's RTL has changed since its layout, by the hold of new
requests in its request stage and the entry index taken as an input, and the
SLC data array's by its space flags per bank. Neither was laid out again. The other
items are unmet targets, steps of the release flow that have not been run
or have not closed, and weaknesses found by reasoning or by the checks.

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
       estimate only, by 10.2 ps
     - Measured by ``make synth`` once on the RTL as shipped (commit
       ea8118d), estimate after buffering, 2,121,847 cells, 2,581,147 um2,
       with 10.2 ps of setup slack. The RTL of commits 1bb6c41 and 9abdfcc
       gave the same slack. Its worst path runs from
       ``fab_port_dati_ready`` to the DAT in FIFO of a port. The RTL of
       commit f48aacd gave 23.2 ps, and two runs on the RTL of commit
       2649ddb and one on that of commit 6ceead5 gave 25.3 ps, where the
       worst path ran from a flop straight to the slice's event output and
       the worst path between registers had 34.8 ps. Slack on single paths moved by 20 to 50 ps
       between runs of slightly different RTL, so the margin is small
       against that spread. The full top has not been laid out, so no
       routed timing exists. The slice's REQ ready rises one cycle after the
       pipeline's init flag, and the range walk takes one cycle more before
       its first hold.
   * - 2
     - ``.ci/run`` misses its 30-minute aim on 2 cores, and took 57 minutes
       there
     - A run of ``.ci/run`` on a clean clone of commit ba8a2e3, pinned to 2
       cores (``taskset -c 0,1``, empty home directory), took 3,389 s and
       6,599 s of CPU time, within the limit of 75 minutes set for a 2-core
       machine. Its stages took: lint 98 s, test 3,135 s (6,212 s of CPU
       time, of which the Verilator builds took about 2,300 s), coverage
       5 s, elab 3 s, formal 139 s and mutants 9 s. The other six cores
       carried test and synthesis runs of other work at a load average of 4
       to 8 on the machine, so the figure is of a machine that was not idle.
       The run failed on five tests (dr5_binv_full_sets, dr6_flush_full_sf,
       rand_same_set, err_mem_write and rand_io_mix_s1009) that the tree as
       shipped fixes or marks, and its coverage and mutant stages ran. The
       tree as shipped adds evict_general_same_cycle (about 17 s of CPU time
       in Verilator and 38 s in the second simulator) and was not timed on
       2 cores. The earlier 2-core run of commit 1e597f6 took 6,719 s beside
       heavier work. The tracker entry now takes its index as an input
       rather than a parameter, which left the top-level bench's C++
       (165.4 MB) and its build time as they were, because Verilator
       inlines the entry either way (Lisburn-HN Verification Plan, measured
       time).
   * - 3
     - The formal proofs run at small sizes, and prove the tracker's line
       chains at 3 entries and the I/O write unit with increasing bursts only
     - The I/O write job proves the same-AWID issue order, that a write
       counts as complete only when every one of its lines is answered, and
       that B responses leave in acceptance order, at 4 writes and 4 slots,
       by k-induction with invariants of the unit's state (43 s of process
       time in ``make formal``). Its harness sends increasing bursts of full
       beats only and no write grant, so wrapping and fixed bursts, partial
       strobes and the data path to the home are checked in simulation only.
       Its first induction runs, with wrapping bursts still open to the
       reference, failed on the W engine's room check, which added the slots
       held and a wrapping burst's lines (up to 8) at the slot ring's pointer
       width. At 8 slots and at 4 or fewer the sum wrapped around and let such
       a burst into a full ring, which a bounded check from reset showed in
       12 cycles at 4 slots. The shipped 32 slots left room for the sum. The
       check now adds at a width that holds the slots and the longest
       wrapping burst, which is the pointer width at 32 slots. A wrapping
       burst still needs as many slots as it has lines, so below 8 slots
       the unit takes increasing bursts only. The REQ switch job compares
       requests by stamp only, at 3 ports and 2 slices. Its wait bound behind
       older requests is proved there by k-induction, at that size only, in
       29 s of process time. The snoop multicast job runs at 3 ports and 2
       slices. The buckets' job is proved by k-induction at 4 buckets (256
       as shipped) and lines of 4 bits, with retry FIFOs of 3 and link
       queues of 2, in 39 s of process time. The arrival order of a line's
       chain and one active entry per line are proved at 3 entries (two
       requests and a claim) and lines of 1 bit, by k-induction in 9 s of
       process time. These proofs rest on invariants of their harnesses or
       checkers. The invariants of the tracker harnesses hold only under the
       harnesses' assumptions, so they are not run in simulation. The chain
       checker's rule of progress, that a linked entry is its line's head 1
       cycle after the last release ahead of it, is proved unbounded in the
       three chain jobs, by pdr at 2 entries and by k-induction of depth 2
       at 3 entries, with lines of 1 bit. It bounds the hand-over of the
       head only, and not the time a head waits for its pass and events.
       A copy that drops a claim's successor fails it at step 12 of a
       bounded check from reset. Runs of the chain job outside ``make
       formal`` proved the order at up to 6 entries (five requests and a
       claim), before the rule was added. The chain
       harness makes no grants and sends no maintenance requests, so resends,
       parked entries and maintenance links are checked in simulation only,
       by the tracker's bound checkers. One free per allocation is proved at
       3 entries. The snoop job proves the answer collection at 2 entries and
       leaves the count of data beats free. The decision job assumes that the
       SF entries read keep the ownership rules, which it proves for every
       entry written. The issue job uses the low three set bits, and the walk
       inputs of its harness are left free.
   * - 4
     - Some RAS outcomes are checked by unit benches only
     - At the top level, err_two_sf_ways counts two SF ways in error in one
       read, perr_bad_snp_state and perr_bad_snp_state_b cover
       BAD_SNP_STATE on every snoop (FWD_SHARED, FWD_UNIQUE, INV, INV_DATA,
       ONCE and CLEAN), and perr_owner_no_data and perr_owner_no_data_b
       cover OWNER_NO_DATA in rows R8, W3, A3, B2, I2 and C2 and one answer
       with both errors. Several tag ways or data words in error in one
       read are checked by the data array and configuration benches only.
       BAD_SNP_STATE is run at the top level in one row per snoop, not in
       every row that sends the snoop. The reference model takes a ONCE or
       CLEAN answer whose state was replaced by O as leaving the holder in
       O, which the specification implies but does not state for rows O3
       and C3.
   * - 5
     - The testbench checks some RAS fields for consistency only, where the
       specification leaves them free
     - The injected syndromes, the MEM_READ and POISON_WR event units and
       the capture of an illegal I/O burst are checked exactly. The
       specification says that an injected entry is first read by the next
       pass that reads its set, which can be the completion pass of the
       transaction that wrote it, but it does not say which rows make a
       completion pass besides those with snoops that leave no holder and
       the forwarded reads. The error class tests therefore accept either
       of two candidate readers for the capture's ADDR and PORT. The
       reference model does not keep the SLC's pseudo-LRU state, so the SLC
       way of a capture is checked only against other fields. rand_errors
       bounds the counts of SF and tag injections from below only, because
       a corrected entry is counted on every pass that reads its set until
       its way is written. It bounds DATA_UNCORR from below by the double-bit
       injections whose poison a read showed, and DATA_CORR not at all,
       because a corrected word reads clean and the specification lets a
       corrupted word be overwritten whole, or dropped with a clean victim,
       without a read. Both data classes are bounded from above only by the
       reads of the data array that the transactions and memory writes of
       each slice can have made, each taken as one line with as many words in
       error as the injections of the class armed in the slice since the line
       was last written into the SLC. That bound is loose (67,013 to 81,928
       against DATA_UNCORR counts of 37 to 46 on seeds 1000 to 1004 at 20,000
       cycles of ``make sweep``), because no port shows which line took an
       injection or how often the array read it. The injections made are
       taken from PENDING before the next arming, so one made in the few
       cycles between that read and the write is not counted, and one still
       pending at that read stays free for the reference model. rand_errors
       makes double-bit data injections under traffic. The reference model
       accepts poison that no value of the line holds only on a line read
       from the data array, one beat for each free injection of the line's
       slice, and only on a line written into the SLC since the arming, with
       500 cycles of slack because the model takes the write before the array
       does. The word is then returned poisoned until it is written whole.
       Where the specification leaves a choice free, every allowed outcome is
       accepted: any line of the slice written since the arming (the order of
       the array's writes is not seen at the ports), any word of the poisoned
       beat (the specification does not say which words a beat write writes),
       and the poison leaving with a clean SLC copy that a victim eviction or
       a walk may have dropped unseen. A clean private copy that read an
       injected word keeps its poison after home has dropped it, so the
       WB_CLEAN data and clean forwards of such a line are not checked for
       poison that home lacks. An injection into a beat that already holds
       other poison is not seen, and stays free until that poison is written.
       I/O reads and atomics accept no injected poison, and rand_errors makes
       neither. SF and tag double-bit injections are made by the directed
       error tests only, because under traffic they are fatal and the
       specification requires a reset after them.
   * - 6
     - The register tests check some values of an injection loosely, where
       the specification leaves them free
     - reg_inject counts at least one event for a single-bit injection and
       exactly one for a double-bit one, because a corrected entry is
       counted by every pass that reads its set, the writer's own later
       passes included. It accepts either candidate reader in the SF and tag
       captures, because the specification does not say whether the
       writer's own row makes a completion pass (issue 5), and leaves the
       SLC way of tag and data captures unchecked, because the reference
       model does not keep the pseudo-LRU state that chooses it. After a
       double-bit SF or tag injection it runs one
       read of the lost line and then resets the block, as the
       specification requires. reg_irq checks ``hn_irq`` exactly one cycle
       after each register write, but after an event only within the 16
       cycles in which the event must be logged.
   * - 7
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
   * - 8
     - An SF way found uncorrectable by the completion pass of a forwarded
       read leaves the new holder untracked
     - Rows R3, R4, R7 and R9 and a failed forward write the holders' SF
       state in their completion pass, and only into a way that still hits.
       A way lost after the lookup is invalidated, so the requester and the
       old owner hold the line with no SF entry, as for any lost entry of
       the fatal class. Found by reasoning, not run. The completion passes
       of partial writes and atomics take their row from the state their
       lookup found, which pipe_sf_lost and err_sf_lost_completion check.
   * - 9
     - lat_forward meets its 8-cycle limit with no margin
     - The registered fabric outputs added one cycle. It measured 8 cycles
       port to port.
   * - 10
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
   * - 11
     - The model runs of ``make model`` meet their 300 s limit only on a
       nearly idle machine
     - At a load average of 3 to 7 on 8 cores every run finished within
       its limit, the longest (lhn_msg_cores) in 107 s, and the target took
       536 s (protocol models document, section 4). At a load average of
       about 20, lhn_pipe_ways2 reached the limit and the target failed,
       and at 36 to 48 lhn_msg_cores took 976 s. No model was cut down.
   * - 12
     - The full seed sweep has not been run on the RTL as shipped
     - ``make sweep`` ran every random scenario on 20 seeds in Verilator and
       5 in the second simulator at 20,000 cycles per run on the RTL of
       commits 2649ddb, 6ceead5 and 6c78026, and rand_io_mix again on that
       count of seeds on the RTL of commit f48aacd (Lisburn-HN Verification
       Plan, seed sweep). The RTL as shipped adds the bank stage of the SLC
       data array, the hold of new requests in the tracker's request stage
       and data array space per bank. On the RTL of commit ec80a1c, which
       has all but the last claim fix, ``make sweep SEEDS=2 SIM=verilator``
       ran every random scenario on seeds 1000 and 1001 and passed 22 of 24
       runs. rand_same_set failed on both seeds on the request stage's
       assertion that a claim never leaves a free entry unused, the fault
       found by rand_same_set's listed seed and fixed in commit 40c053c
       (Lisburn-HN Design Review, AR-5). On the RTL as shipped both seeds
       of rand_same_set pass. The sweep of 20 and 5 seeds was not run on
       the RTL as shipped.
   * - 13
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
   * - 14
     - An I/O read is checked against a dirty copy's values only through
       the requester models' view of the copy
     - The reference keeps the spans in which a tracked copy held a line in
       M or O and that copy's values, as the requester models record them.
       An I/O read that begins under such a copy and still meets it at its
       first beat is checked against the owner's values exactly (rows O2
       and O3), which io_read_dirty_owner runs for both rows. Any other I/O
       read may return a value at home only while no dirty copy has made it
       stale, and rand_io_mix must make at least one such exclusion. A span
       begins when the copy is filled or first stored, which is after the
       home granted it, so in the cycles between the grant and the fill the
       value at home is still accepted. The home serves no READ_ONCE of the
       line in those cycles, so only a home that broke the line's order
       could return it there unflagged. Found by reasoning, not run.
   * - 15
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
   * - 16
     - Some rules of the interface specification that show at the ports
       still have no check
     - Found by matching the rules of the Lisburn-HN Interface
       Specification with the testbench's checks (Lisburn-HN Verification
       Plan, rules given a check). The I/O port's rule that WLAST is not
       checked and AWLEN sets the length (section 11.1) is never exercised,
       because the I/O master always drives WLAST on the last beat. The
       order of CRD_GRANTs (section 6.2) is checked only as far as the
       ports show it. A grant that is late with no later message of its
       slice to the same port is not failed, and the check relies on each
       slice keeping its RSP out order toward each port, which the
       microarchitecture states and the interface specification does not.
       The check's rule that a later message must find an older grant
       arrived was reached only 1 to 64 times per run in the tests that
       fill the tracker.
       The bound of 3(k + 1) cycles is measured by grant_bound for the
       general class of one slice only, on the assumptions given in the
       Lisburn-HN Verification Plan, section 2.10.2. The EVICT class and a
       grant held back by one to the other class are not measured. The
       saturation of ERR_COUNT and PROTO_COUNT at 0xFFFF_FFFF (section
       12.5) is never reached. Of the reference model only the response,
       data and I/O paths were read for the matching, so the rules of the
       requester links that it alone checks were matched from its
       description in the verification plan.
   * - 17
     - An I/O read may be taken to see an I/O write that begins during a
       requester's write of the line over the value before that write
     - The reference takes each value at home during an I/O read with every
       I/O write landed over it that was open while the value was current
       and no private cache held the line. A value ends when the reference
       commits the next transaction of the line, at its answer or last data
       beat, and not at its lookup. An I/O write whose AW is accepted
       between the lookup of a requester's write and that commit is
       therefore also taken as landed over the value before the write,
       which the line's order does not allow (Lisburn-HN Interface
       Specification, section 9). An I/O write whose AW is accepted in the
       cycle in which a value ends is taken as landed over it too. Whether
       a private cache holds the line is noted again only while an I/O read
       of it is open, so the value current when a read begins may carry the
       state of an earlier cycle for that one cycle. The check is looser
       than the specification by these spans only. Found by reasoning, not
       run.
   * - 18
     - A slice that frees entries slowly can keep the ports' shared REQ
       slots, and delay requests to the other slices
     - A held request keeps the requests behind it in the fabric and in
       their ports' REQ slots, which a port shares among the four slices. A
       class that frees an entry at least every 16 cycles, but not much
       more often, holds each new request for up to two such intervals, and
       every port's four slots can then fill with requests to that slice.
       Requests to the other slices wait for those slots to move on. Found
       in the design review (finding AR-2) and not measured. A class that
       frees entries more slowly than every 16 cycles retries its requests
       at once. A REQ slot per slice at the port would remove the case.
   * - 19
     - A class deep in retry may not leave it while its requesters keep
       every txn_id in use
     - A new request is retried at once when the 256 line buckets show a
       retried request of its class that may be for its line. With about
       180 or more retried requests of a class waiting, more than half the
       buckets are set, and the new requests retried for a bucket of
       another line can refill the FIFO as fast as the grants drain it.
       Entering that state needs a class with no entry free for 16 cycles
       under load. Found by reasoning and not run.
   * - 20
     - The eviction class's retry and grant cover points are reached by few
       tests, and c_grant_both_classes_ready by one random test only
     - A new eviction now waits in the request stage for an entry instead
       of being retried, so the eviction class rarely enters retry.
       evict_class_retry reaches c_retry_evict, c_crd_grant_evict,
       c_grant_evict and c_grant_evict_general_entry (8, 8, 4 and 4 times in
       a Verilator coverage run). c_grant_both_classes_ready was hit 3
       times by rand_reset_s1001 in the coverage runs of ``.ci/run`` on the
       RTL of commit ba8a2e3, and again 3 times on the RTL as shipped, and
       by no other test. evict_general_same_cycle releases one held write
       and one held WB_DIRTY at offsets of -8 to +8 cycles, and never
       brought the two grants closer than 2 cycles, so it does not reach
       the point. Why the two entries do not free in one cycle has not been
       traced. In evict_class_retry, an eviction whose data followed the
       writes' data by 1 to 40 cycles was granted only after the writes'
       grants. Traced on the RTL of commit 40c053c, no eviction entry was
       free in those cycles and the general entries stayed closed to the
       class while general requests waited, so the grant bound of the
       Interface Specification (retry and credit grants) was met.
   * - 21
     - A slice keeps far fewer than 36 memory reads in flight when
       requesters stream SLC misses
     - On the RTL of commit 141127c, on seeds 1 to 5 and the listed seed,
       bw_mem_stream kept 14.1 to 16.1 memory reads in flight per slice
       against 36, at 1.55 to 1.68 beats per cycle in all. Two or three
       slices of every run stayed in retry for the whole window, sending a
       RETRY and a CRD_GRANT for nearly every request, and the
       others were starved of requests by the requesters' reads held in
       retry. On the RTL of commit e1ec8a5, which holds a new request for a
       full class, bw_mem_stream left retry in its first cycles and kept
       24.6 to 24.8 reads in flight per slice at 2.67 beats per cycle in
       all, with every slice taking 0.67 REQ messages per cycle. That
       shortfall does not depend on the requesters' depth. It was traced by
       counting in a copy of the testbench (Lisburn-HN Verification Plan,
       results under load). No pass replays, and each line costs three
       passes (the read's lookup, its completion pass after the memory data
       and the EVICT's lookup), so a slice takes one line every three cycles
       and keeps 0.33 x 74 cycles, about 24.7 reads, in flight. The 36 reads
       of the target need 0.5 lines per cycle per slice, that is 1.5 passes
       per cycle, or 1.0 with no completion pass for a read from memory, so
       the target cannot be met with one pass per cycle as designed. Best
       figure: 24.8 reads in flight. bw_slc_hit_d64, which missed
       its target for a different cause, now passes (Lisburn-HN
       Verification Plan, throughput under load).
   * - 22
     - bw_slc_hit_d64 meets the throughput target with no margin, and
       missed it on seed 4
     - On the RTL as shipped (commit ea8118d) bw_slc_hit_d64 measured 3.20
       to 3.25 DAT out beats per cycle (median 3.22) on seeds 1 to 19 and
       217 in both simulators, and seed 4 measured just under 3.2 in both.
       Its listed seed passes. Space per bank and the replayed passes' wake
       on their own bank took the figure from 2.86 (Lisburn-HN Verification
       Plan, seed runs of the targets). Only one read is pushed per rise of
       a bank's space, so with N passes waiting on a bank each rise costs
       about N passes for one admitted read. A wake of one waiter per rise
       (with a wake for a bank whose space stays set while waiters remain)
       and a read queue of six lines per bank were proposed by the design
       review (Lisburn-HN Design Review, data array space review, DS-2 and
       DS-4) and are not made. The target was missed at this depth after two
       design changes, the hold of new requests and space per bank.
