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
shipped, except bw_mem_stream and bw_mem_stream_d64, which miss their limits
when requesters stream SLC misses and are marked ``known`` (items 21 and 23).
The design passes ``make lint``, ``make elab``, ``make formal`` and ``make
mutants``, and ``make synth`` meets the clock on the full top in its estimate
(item 1). Every unit was laid out again by ``make pnr`` under port budgets
that compose between units (Lisburn-HN Physical Design, constraints). Ten
of the eleven units close, and ``lhn_tracker`` misses WC setup (item 24).
The other items are unmet targets, steps of the release flow
that have not been run or have not closed, and weaknesses found by reasoning
or by the checks.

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
       estimate only, by 2.3 ps at high effort
     - Measured by ``make synth`` on the RTL as shipped (commit a38bb6c):
       estimate after buffering, 2,087,735 cells, 430,451 registers and
       2,582,001 um2, with 2.3 ps of setup slack, in 898 s on two threads on
       a machine shared with layouts and simulation runs. Its worst path
       runs in the I/O port's descriptor queue from its ready input to its
       output stage register (5 levels). The same RTL at the synthesis
       tool's default effort meets by 28.1 ps on a path of 45 levels from
       the tracker's request buffer through the request stage's acceptance
       to the phase register of an entry, where commit e697c4c, whose RTL
       differs in error injection alone, missed by 50.1 ps on that path.
       Slack on that path moves by tens of ps with any change of the text,
       so the margin is small against that spread. The full top has not
       been laid out, so no routed timing exists.
   * - 2
     - ``.ci/run`` took over the 75 minutes set for a 2-core machine, and
       misses its 30-minute aim
     - A run of ``.ci/run`` on a clean clone of commit 67167a8, whose RTL
       and tests are those shipped, pinned to 2 cores (``taskset -c 0,1``,
       empty home directory, every compile from an empty cache), passed in
       6,436 s and about 12,620 s of CPU time, with the other six cores
       idle. Its stages took: lint 126 s, test 6,008 s (11,929 s of CPU
       time, 420 passed and the four ``known`` runs failed), coverage 6 s,
       elab 6 s, formal 263 s and mutants 27 s. The same kind of run of
       commit d6dec9b, with ten fewer runs, took 3,446 s and 6,707 s of CPU
       time. The builds alone took 4,030 s of job time in this run, the
       top-level bench 1,835 s of CPU time against 981 s of wall time in
       that one. The cause of the doubled CPU time was not found, and the
       run was not repeated.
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
       commits 2649ddb, 6ceead5 and 6c78026 (Lisburn-HN Verification Plan,
       seed sweep). On the RTL as shipped (commit a38bb6c), ``make sweep
       SEEDS=2 SIM=verilator`` ran every random scenario on seeds 1000 and
       1001, and all 24 runs passed. The sweep of 20 and 5 seeds was not run
       on the RTL as shipped.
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
       port in the full top. The port shares compose only if the full top's
       clock tree brings these reference pins of all units to the same
       arrival. The full top has not been laid out, so the arrival of its
       clock at each unit is not known. A register whose clock comes earlier
       than its unit's reference loses the difference on setup at inputs and
       on hold at outputs, and a later one gains it. In the pipeline, whose
       macros and flops are clocked over a wide span, that difference is
       several hundred ps at WC.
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
     - A class can stay in retry while new requests are retried for a
       retried request of another line as fast as its grants link
     - A new request is retried at once when both line bucket tables show a
       retried request of its class that may be for its line. Each table
       has 256 buckets folded from the line bits above the slice bits, and a
       class has at most 16 grants waiting for their resends (Lisburn-HN
       Microarchitecture, retry and credit grants). The false hits then
       refill the retry FIFO more slowly than the grants drain it at the
       loads measured, and bw_mem_stream_d16, _d32 and _d64 left retry in
       every span of 500 cycles (longest run with requests waiting 0, 0 and
       258 to 300 cycles on their listed seeds). The drain rate is 16 grants
       per resend delay, which the requesters set and the specification
       does not bound, so a class whose requesters hold their resends
       longer, or keep more requests retried, can stay in retry. Found by
       reasoning and measured at these depths only.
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
     - Each streamed line costs three pipeline passes (the read's lookup,
       its completion pass after the memory data and the EVICT's lookup),
       so at one pass per cycle a slice takes one line every three cycles
       and keeps 0.33 x 74 cycles, about 24.7 reads, in flight. The 36 reads
       of the target need 1.5 passes per cycle, or 1.0 with no completion
       pass for a read from memory, so the target cannot be met as
       designed. On the RTL as shipped (commit a38bb6c) the slices run at
       that ceiling at every depth the interface allows: bw_mem_stream_d16
       kept 25.1 to 25.4 reads in flight per slice at 2.67 DAT out beats per
       cycle, bw_mem_stream_d32 25.1 to 25.7 at 2.68, and
       bw_mem_stream_d64_settled 25.1 to 25.8 reads at 2.68, on their
       listed seeds in both simulators. A trace of the depth 32 and depth 64
       runs counted exactly one pass per cycle at every slice, with no
       replay. bw_mem_stream (sequential lines, depth 16) kept 24.7 reads
       per slice on the same RTL and stays marked
       ``known`` against the target of 36. Best figure: 25.7 reads in
       flight.
   * - 22
     - bw_slc_hit_d64 meets the throughput target with no margin, and
       misses it on seed 4
     - On the RTL as shipped (commit a38bb6c) bw_slc_hit_d64 measured 3.20
       to 3.25 DAT out beats per cycle (median 3.22 to 3.23) on seeds 1 to 19
       and 217 in both simulators, and seed 4 measured just under 3.2 in
       both. Its listed seed passes. Only one read is pushed per rise of a bank's
       space, so with N passes waiting on a bank each rise costs about N
       passes for one admitted read. A wake of one waiter per rise (with a
       wake for a bank whose space stays set while waiters remain) and a
       read queue of six lines per bank were proposed by the design review
       (Lisburn-HN Design Review, data array space review, DS-2 and DS-4)
       and are not made. The target was missed at this depth after two
       design changes, the hold of new requests and space per bank.
   * - 23
     - bw_mem_stream_d64 misses its limits of 24.6 reads in flight and
       2.66 beats per cycle in the window that starts 800 cycles after the
       first request
     - On the RTL as shipped (commit a38bb6c) it measured 24.1 to 25.1 reads
       in flight per slice and 2.50 DAT out beats per cycle on its listed
       seed in both simulators, with every class leaving retry. The RTL of
       commit f4f11c4 gave 2.48 to 2.49 beats on seeds 1 and 2 in
       Verilator. At depth 64 every requester
       sends 64 of its 80 lines as reads at once, and the numbers of reads
       and EVICTs outstanding then swing with a period of about 1,000 cycles
       (928 to 404 reads) for about 4,000 cycles. The window of the stated
       test conditions falls in that swing, so EVICT lookups outnumber read
       lookups in it and some pass slots are empty. Traced with counters in
       a copy of the testbench. No pass is replayed and the retry path takes
       no entry from work. With the window started 5,000 cycles after the
       first request, bw_mem_stream_d64_settled meets both limits (item 21).
       The test stays marked ``known`` with its stated window.
   * - 24
     - ``lhn_tracker`` misses WC setup after layout by 301.5 ps, and needs a
       register on the maintenance walk's stall
     - Laid out once by ``make pnr`` on the tree of commit f4f11c4, whose
       tracker RTL is that shipped, routed with no violation and proved
       equal to its RTL, it misses WC setup by 301.5 ps at 952 ends (total
       -121,192.1 ps) and meets hold and BC setup (Lisburn-HN Physical Design, layout results). Its worst ends
       are the issue and entry registers reached from ``maint_trk_stall``,
       whose path takes 1,094.7 ps in the tracker against the 793.2 ps that
       its share of 0.60 leaves. The walk's feedthrough from the pipeline's
       busy vector (376.3 ps in synthesis) and the pipeline's path from its
       register to that vector (478.8 ps) take the rest, so the three exceed
       the period less the uncertainty of each end before any wire, and no
       choice of shares meets the path. A register on it is an RTL change of
       the walk's stall timing and was not made. The other ends that miss
       are register-to-register paths, from the entries' phase registers to
       the drain's job register (-246.4 ps), and inputs at -228.8 ps and
       less. A second layout under other shares could not meet the stall
       path and was not run. Best figure: -301.5 ps.
   * - 25
     - The unit port budgets are checked unit by unit, and no path between
       units is timed on the joined layouts
     - Each signal between two units has one arrival share of the period,
       so the sender's output budget and the receiver's input budget add up
       to one period, and a unit's combinational path from input to output
       gets the difference of its two shares (Lisburn-HN Physical Design,
       constraints). The shares rest on item 15, and the 40 ps of setup
       uncertainty charged at each end is the only margin for the wire
       between two units. The slice's own logic between its units (the data
       out merge, the event registers and the steering of inbound messages)
       is in no unit, so it is timed by ``make synth`` of the full top only.
       The ports of ``lhn_top`` take 0.30 of the period outside the block at
       each end, which the chiplet must meet. Timing every port between
       units on the joined routed netlists has not been run.
   * - 26
     - Free entries of a class at its grant limit can stay unused while a
       back-invalidation or maintenance entry holds the link CAM
     - While 16 grants of a class wait for their resends, only a held new
       request takes a freed entry, and it claims it only in a cycle in which
       the request stage owns the link CAM. Back-invalidations, deferred
       resends and maintenance entries take the CAM first, so a run of them
       can keep the class's free entries unused for up to the 64 cycles of
       the hold, after which the held request is accepted or retried. Found
       in the retry grant review (Lisburn-HN Design Review), not run.
