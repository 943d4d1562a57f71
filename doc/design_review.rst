.. ============================================================================
.. design_review.rst
.. Lisburn-HN design review findings and their cover
.. ============================================================================

########################
Lisburn-HN Design Review
########################

.. sectnum::

===================
Architecture review
===================

The architecture was reviewed before any design work by reviewers who had
only the requirements and the architecture. They worked concrete cases
through it step by step, recomputed its budgets, and reported only faults
that they could show with a failing case. Each finding, its severity, the
fix made in the architecture and the test or run that covers it are given in
the following table. The tests named are in the test plan (Lisburn-HN
Verification Plan) and in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 7 35 9 29 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - UPGRADE from the owner in O was a protocol error. Core A holds X in
       M, core B reads X so A goes to O, A stores and sends UPGRADE, gets
       ERROR, and can never write X again without a writeback.
     - critical
     - Only RD_SHARED and RD_UNIQUE from the recorded owner are errors.
       UPGRADE from O invalidates the other sharers and is answered COMP(M)
       (interface rows U2 and U3).
     - dr1_upgrade_from_owner (top level): passes in both simulators.
       Unit: pipe_table covers row U2.
   * - DR-2
     - Resends were chained in resend order. A and B were retried in that
       order, B resent first and was chained ahead of A. A new request that
       arrived after the retry FIFO emptied but before A resent was also
       accepted ahead of A.
     - major
     - Unfilled reservations count as waiting retries, so new requests are
       retried. Resends are linked in grant order.
     - tracker_retry (unit) and dr2_fair_background (top level, with the
       tracker full of background traffic): pass in both simulators.
       dr2_fair_background fails unless the background traffic has been
       retried before the one-line requests start. The retry rule now holds
       back a new request only where a waiting retry or an unfilled
       reservation can be for its own line.
   * - DR-3
     - The fabric's round-robin REQ arbiter reordered requests accepted one
       cycle apart at different ports, so requests to one line did not
       complete in first-arrival order even on an idle block.
     - major
     - Requests are stamped at port acceptance, each port keeps one REQ
       queue per slice, and each slice allocates oldest stamp first.
     - fabric_order and fabric_order_burst (unit): pass. fair_one_line
       and fair_one_line_atomic (top level): in order with no retry in
       both simulators.
   * - DR-4
     - An SLC victim way was claimed at lookup but its line stayed hittable
       until the fill. A WB_DIRTY of the victim line hit the claimed way,
       both fills wrote it, and dirty data was lost.
     - critical
     - The pass that chooses a victim invalidates its tag, reserves the way
       and registers a dirty victim in the write-back buffer at once.
     - pipe_slc_victim (unit): passes. dr4_wb_victim_same_set (top
       level): passes in both simulators. In each of 12 rounds the 16
       dirty lines held by one SLC set are written back together with 16
       new lines of the set, so fills evict lines whose own write-backs
       are arriving, and memory is checked after a flush. rand_same_set
       passes.
   * - DR-5
     - A back-invalidation could wait on the lookups it served. Its victim
       line had queued entries that later needed an SF way, and its dirty
       data needed an SLC way locked by the waiting lookups.
     - major
     - A victim is chosen only if no live entry is on its line, and
       back-invalidation data goes to memory when the SLC set has no
       unlocked way.
     - dr5_binv_full_sets (top level): random traffic on 24 lines of one
       SF set, which must reach a row of B1 to B3. Its footprint held only
       6 distinct lines before, so no SF set filled. Passes in both simulators.
   * - DR-6
     - Maintenance and back-invalidation shared four internal entries. A
       flush took all four, its entries waited behind reads that needed a
       back-invalidation entry, and the slice hung.
     - major
     - Separate pools of 4 back-invalidation, 2 maintenance and 50 general
       entries.
     - dr6_flush_full_sf (top level): a full flush under random traffic
       on 24 lines of one SF set, which must count a back-invalidation and
       a row of I1 to I3 while the walk runs. Passes in both simulators.
   * - DR-7
     - The maintenance walk read all SF sets and then all SLC sets. A dirty
       line that moved from the SLC to a core between the two walks was
       never cleaned, and done was raised with memory stale.
     - major
     - The walk reads SLC set t and SF sets t and t + 1,024 under one hold
       and includes lines held by live entries.
     - dr7_clean_migratory (top level): a clean of the whole space under
       migratory traffic, which must take an owner's data (row C2 or C3)
       while the walk runs, then memory is checked. Passes in both simulators.
   * - DR-8
     - A memory read error on the base data of a partial write left dirty,
       well-encoded wrong data in the SLC and an OKAY response.
     - major
     - Memory errors poison the line buffer, a merge clears poison only on
       words written whole, and the write or atomic is answered ERROR (SLVERR
       at the I/O port).
     - mem_random (unit, read errors poison the line): passes.
       dr8_mem_err_write (top level): passes in both simulators.
   * - DR-9
     - Two writebacks of one line could reach memory out of order, because
       they used different AXI IDs and only reads were checked against the
       write table.
     - major
     - A write of a line still in the write table waits for its B response.
     - mem_random (unit, out-of-order B on repeated writes): passes.
       dr9_wb_reorder (top level) requires at least two writes of the line
       at the memory port and a B response of one of them out of order
       against another write's. A write that waited inside the home for the
       B response of an earlier write of its line cannot be told at the
       ports from one issued late, and is not counted. Passes in both
       simulators.
   * - DR-10
     - An atomic's operand had no storage of its own. It landed in the line
       buffer, and the memory fill either skipped those bytes or overwrote
       the operand, giving a wrong old value and result.
     - critical
     - A per-entry operand register, and a written-byte mask so that base
       data never overwrites written bytes.
     - tracker_buffer (unit, both fill orders): passes.
       dr10_atomic_fill_order and atomic_over_silent_owner (top level).
       dr10_atomic_fill_order requires, on an SLC miss, the operand beat at
       the requester port both before and after the last R beat of the
       line at the memory port. On a dirty owner WR_GO follows the owner's
       answer, and the operand came after the owner's data in every case,
       even with the data held 150 cycles behind the SNP_RESP. The fill of
       an SLC hit is not seen at the ports. Both pass in both simulators.
   * - DR-11
     - Field widths did not add up. The SF entry counted a separate valid
       bit (54 bits), the SLC tags were sized at 0.75 Mbit, and the masks
       were not counted.
     - minor
     - The SF state I marks an invalid way, and the storage figures were
       recomputed (Lisburn-HN Microarchitecture, section 9).
     - None needed

The review also worked these cases without finding a fault: racing
upgrades, a dirty writeback crossing each snoop type, a back-invalidation of
a line that another port is reading, COMP_ACK keeping later snoops behind
the data, the SLC-hit latency budget, the forward bounds, the tracker size
against the memory round trip, the AXI outstanding limits, and the logic
depth of the CAM, SECDED, arbiters and atomic ALU at 480 MHz. It rated the
DAT out fabric's margin for the throughput target as thin (about 0.88 beats
per slice per cycle against 0.8 needed), so that target must be measured
early.

=============
Second review
=============

A second review of the architecture found four cases that it did not settle. The
rules that now settle them are part of the specification. They are given in
the following table, with the state of the RTL.

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 31 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - SR-1
     - CLEAN and CLEAN_INV had no decision-table rows. A CLEAN of a line
       whose owner holds newer data than a stale SLC copy could leave that
       copy in the SLC, or write it to memory after the owner's data.
     - major
     - Interface rows C1 to C3 and I1 to I3. Owner data goes to memory only
       and the SLC copy is invalidated in the same transaction. Without
       owner data a dirty SLC copy is written and marked clean.
     - dt_maint (top level): passes in both simulators.
   * - SR-2
     - A lookup that needed an SF way in a set where every unlocked way's
       line had a live entry replayed for as long as new requests kept those
       lines busy, so it could starve.
     - major
     - The oldest blocked lookup of the set claims a way, and the
       back-invalidation of that way's line is linked directly behind the
       line's active entry.
     - tracker_claim and pipe_sf_victim (unit): pass. sr2_sf_claim (top
       level) reads a seventeenth line while all 16 lines of the set stay
       contended, counts the claim and bounds the read at 660 cycles.
       Passes in both simulators.
   * - SR-3
     - A maintenance operation could report done while dirty lines it had
       cleaned still sat in the write-back buffer, so memory read by another
       path was stale.
     - major
     - A slice reports done only after its walk and after every write then
       in its write-back buffer or write table has its B response.
     - sr3_maint_drain (top level): fails unless memory writes are
       waiting for their held B responses when DONE is read. Passes in both simulators.
   * - SR-4
     - A read whose memory read failed had no defined outcome. The
       requester could install poisoned data in a valid state while the SF
       recorded it, or the error could be lost.
     - major
     - Both beats carry resp_err and poison with state I, the requester
       keeps no copy and still acknowledges, and the completion pass removes
       it from the SF. Writes and atomics on failed base data are answered
       ERROR.
     - sr4_mem_err_read (top level): passes in both simulators.

=================
Data array review
=================

The change that gives each bank of the SLC data array its own stage and read
data registers, with the direct start of a read in an idle bank, was reviewed
in the architecture before the RTL. The review worked a masked write behind a
read of the same way, a victim read and the fill of the same way in one bank,
one bank stalled while the others run, the write slot at the new stage, a
reset in mid-read and a double-bit error on a read in the stages. Those cases
were found sound. The faults it showed are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 31 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DA-1
     - The read of a masked write took its entry from the bank's read queue
       head, which still held the last line read there. A double error
       injected into a line and then read by a partial write of that line
       raised DATA_UNCORR with the address, port and opcode of the earlier
       read's entry. The merged word itself was poisoned correctly. The RTL
       before the change had the same fault.
     - major
     - The merge read carries the entry of its write, with the write's set,
       way and beat (Lisburn-HN Microarchitecture, Data path).
     - The unit bench now checks the address, port and opcode of every
       record against the entry that caused the read. data_random and
       data_merge_heavy failed with it on the RTL before the fix, and pass
       after it in both simulators.
   * - DA-2
     - The SLC-hit budget reaches the specification's 18 cycles with no
       margin, and only when the read takes the direct start. A queued read
       takes 19. The documents did not say so, and still gave the measured
       figure of the RTL before the change.
     - minor
     - Budgets states the dependence. The measured figures were updated
       from lat_slc_hit on the new RTL.
     - lat_slc_hit (top level). The unit bench's unloaded read must take
       exactly 4 cycles from the request to the first beat, which only the
       direct start gives.
   * - DA-3
     - The sentence on the direct start stood before the rule on the write
       cycle reserved at P4, so that rule read as if it guarded the data
       array's banks. It guards the SF and tag banks only.
     - minor
     - The rule names the SF and tag bank, and the direct start follows it.
     - None needed
   * - DA-4
     - The text put the merged write four cycles after its read, where the
       cycle table puts the stage register load there and the macro write
       one cycle later.
     - minor
     - The text gives the stage register load at S+4 and the macro write at
       S+5.
     - None needed

================
Admission review
================

The admission rule that holds a new request for a full class, rather than
retrying it at once, was reviewed before its RTL, apart from the tracker's
design. The review worked cases through the specification and the
architecture and reported each fault with a failing case. AR-5
was found later by a random test on the RTL. The findings, the fixes and
the checks that cover them are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 31 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - AR-1
     - A newcomer held for the lookup backlog claimed its class and stopped
       the grants while entries were free. With the general FIFO holding
       A, B and C, five general entries free and 16 heads waiting for
       lookup, A lost every cycle of the backlog against a bound of three,
       and a backlog lasting 64 cycles let the class grant about once per
       65 cycles. A back-invalidation, a deferred resend or a maintenance
       link taking the link CAM blocked the grant in the same way.
     - major
     - A newcomer claims its class only when it is held for lack of an
       entry and the request stage owns the link CAM in that cycle, so a
       claim never leaves a free entry unused. A newcomer held for the
       backlog makes no claim, and at the bound it is accepted if it can
       be.
     - The request stage's checker asserts that a claim with a free entry
       of its class takes it in that cycle (a_claim_taken), and the grant
       checker bounds the grantable cycles held back at three between
       grants and 3(k + 1) per retried request. Both held in every tracker
       unit test, fair_one_line, fair_one_line_atomic,
       dr2_fair_background, rand_tracker_full, bw_slc_hit, smoke_read,
       rst_mid_traffic and mem_reads_general_pool, in both simulators. No
       directed case sets 16 waiting heads with retried requests waiting
       and entries free.
   * - AR-2
     - A slow slice took every port's shared REQ slots and throttled the
       other three. With the general class freeing one entry every 30
       cycles, every held newcomer was accepted within 60 cycles, so no
       hold timed out. All four REQ slots of all 16 ports then held
       requests to that slice, and a request to an idle slice waited for
       about 16 of its admissions.
     - major
     - A newcomer is retried once no entry of its class's pool has been
       free for 16 cycles, so a slice that frees entries more slowly than
       that retries its newcomers at once, as before the hold. A slice that
       frees an entry at least every 16 cycles can still fill the shared
       slots. That remainder is listed in the known issues. A REQ slot per
       slice at the port would remove it and is not made here.
     - tracker_hold (unit): a newcomer for a full class with no entry free
       for 16 cycles is retried without a hold, and one that arrives after
       a free is held until the window closes. Passes in both simulators.
       The remaining shared-slot case (Lisburn-HN Known Issues, issue 18)
       has no test.
   * - AR-3
     - The port-level bound of 80 cycles for the RETRY of a held request
       did not hold with only the requester's own RSP out ready. A RETRY
       shares the slice's RSP out queue with responses to every port, so
       another port holding ready low with responses of that slice queued
       delayed it without bound. The same block stopped CRD_GRANT.
     - major
     - The specification gives the 80-cycle bound with RSP out ready at
       every port, and says that a RETRY leaves through the slice's RSP
       out queue like any response. The hold itself still ends after 64
       cycles in the request stage.
     - tracker_hold (unit): with lookups stopped, the requests behind a
       backlog hold are taken 65 cycles apart, the 64 held cycles and the
       deciding one. Passes in both simulators. The request stage's checker
       asserts the bound (a_hold_bound) in every run, and it fails on a
       copy of the RTL whose hold counter never expires. hold_bound (top
       level) checks at the ports, with RSP out ready at every port, that
       the RETRY of a read finding its class full comes within 80 cycles of
       acceptance. Its holds end before 64 cycles.
   * - AR-4
     - The specification contradicted itself. It accepted a new request
       only when no retried request of its class waited, and also gave
       freed entries in turn to a held request. It rested condition 2 on a
       line hash that it did not define, cleared the stall flag on a
       different event from the architecture, and described the eviction
       class's pool in two ways.
     - minor
     - The specification defines each class's pool once, accepts a held
       request in its turn, and states that a request for another line may
       also be retried for a hash match, either outcome being correct. The
       stall flag is replaced by the 16-cycle idle condition, stated the
       same way in both documents.
     - None needed
   * - AR-5
     - A newcomer held for the lookup backlog while a retried request of
       its class could be for its line claimed its class in the cycle the
       backlog cleared. The line check retried it in that cycle, so the
       claim kept a free entry from the grant and left it unused
       (rand_same_set, seed 105, slice 2).
     - major
     - A newcomer claims its class only while the line buckets show no
       retried request of its class that can be for its line.
     - rand_same_set fails a_claim_taken on the RTL before the fix and
       passes with it in both simulators.

=======================
Data array space review
=======================

The change that has the SLC data array advertise space per bank, so that
only a read to a bank without space is replayed, was reviewed in the
architecture before its RTL. The review worked queue overflow, a wake lost
between the P4 test and the result, the bank index used by the pipeline,
the data array and the tracker, a victim read, reset, the direct start, a
masked write holding a bank and the SLC-hit latency budget, and found those
cases sound. The faults it showed are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 31 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DS-1
     - The plan kept two lines of margin per bank for a read presented in
       the cycle after its bank's space was seen. The pipeline tests the
       bit in the cycle in which it pushes the read, so at a count of two a
       read is pushed and the next cycle's bit is already clear. The fourth
       line of every bank was never used, and the checker, which also
       accepted the bit of the cycle before, would have passed a pipeline
       acting on a stale bit.
     - major
     - A bank advertises space up to three lines. The data array's checker
       asserts the bit of the request's bank in the request's cycle, as the
       pipeline's checker does, and the architecture states that the bit
       reaches P4 without a register.
     - The data array unit tests pass in both simulators with a bench that
       sees space one cycle late and skips a bank it read in the cycle
       before. a_request_had_space and a_read_queue_room held in every
       unit and top-level run of the change.
   * - DS-2
     - Every rise of a bank's space wakes every pass waiting on that bank,
       and only one read is pushed per rise. With four waiters on a bank
       that frees a line every four cycles, at least two replay again for
       each rise, and nothing makes a waiter's next try succeed. The cost
       per rise grows with the number of waiters.
     - major
     - Not fixed. A wake of one waiter per rise must also wake a waiter of
       a bank whose space stays set, or that waiter sleeps for good. The
       weakness is listed in the known issues.
     - None. bw_slc_hit_d64 meets its target with almost no margin.
   * - DS-3
     - A pass short of data array space went straight back when its bank's
       freed event came while it was in the pipeline. The pass had tested
       its bank at P4 and found no space, so that rise had already been
       taken, and the pass only polled. With a bank rising every four
       cycles a waiter went straight back about three times in four.
     - major
     - A pass replayed for data array space wakes only on a rise of its
       bank after its P4 cycle. No rise is missed, because a rise in the
       P4 cycle would have set the bit that the pass tested.
     - The tracker unit bench fails a pass that comes back before its own
       bank's freed event. It fails on a copy of the RTL that wakes on
       another bank's event and passes on the RTL in both simulators. No
       test isolates the rule against going straight back.
   * - DS-4
     - Per-bank space alone was not shown to reach 3.2 beats per cycle at
       64 reads outstanding. The target allows at most 0.5 replayed passes
       per read, and a bank over its limit in a third of the cycles already
       costs that much with four-line queues.
     - major
     - Not changed beyond DS-1 and DS-3. A read queue of six lines per bank
       was proposed and is listed in the known issues.
     - bw_slc_hit_d64 on its listed seed and seeds 1 to 3 in both
       simulators (Lisburn-HN Verification Plan, results under load).

========================
Injection arming review
========================

The change that sends the slices a load signal on each arming of INJ_CTRL
and drops the dones of an earlier arming was reviewed from its description
and the RTL of the units it touches before its RTL was written. The review
worked a second write of INJ_CTRL in every cycle around an injection, with
the same and another ARRAY, DOUBLE and SLICE_MASK, writes with ARM = 0,
refused writes, two writes as close as APB allows, a pass that replays and
reset. It also ran a cycle model of the old and the new logic against the
specification's rule over 3,000 random runs of 400 cycles, in which the new
logic gave no mismatch and the old one failed 2,640 runs. That model is not
the RTL. The findings, the fixes and the checks that cover them are given
in the following table.

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 31 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - IR-1
     - No bench reached the failing window. The unit benches lowered ARM
       before arming again, the configuration bench sent no done while it
       wrote INJ_CTRL, and the top-level tests armed again only with no
       code word written between the two writes.
     - high
     - Tests that write INJ_CTRL in each cycle around an injection, at the
       top and in the benches of the configuration block, the pipeline and
       the data array.
     - inj_rearm_sf, inj_rearm_tag and inj_rearm_data at the top,
       cfg_ras_inj_window, pipe_inj_rearm and the data bench's load round
       (in every data test). Each fails on the RTL before the change and
       passes after it.
   * - IR-2
     - The configuration bench's stand-in slices could answer a done one
       cycle after ARM, earlier than a slice can, and its check of the
       controls sent to the slices ignored the load signal.
     - low
     - The bench models PENDING cycle by cycle, checks every control sent
       to each slice in every cycle, load signal included, and places its
       directed dones at chosen offsets from each write.
     - cfg_ras, cfg_ras_seed2 and cfg_ras_inj_window pass in both
       simulators.
   * - IR-3
     - No checker covered the new rule.
     - low
     - The configuration block's checker asserts that the load signal is a
       single cycle with PENDING as written (``a_load_pending``,
       ``a_load_pulse``), the data array's that at most one bank injects
       in a cycle (``a_inject_one_word``), and a cover point counts a done
       dropped after an arming (``c_inj_done_after_arming``).
     - Held in every run of the tests above. The cover point is hit in
       ``make test``.
   * - IR-4
     - The pipeline had 20.1 ps of WC setup slack in its layout and the
       full top met by 0.5 ps, so one gate more on the injection's ready
       term needed new timing figures.
     - low
     - None in the design. The four units whose RTL or ports changed were
       laid out again and the full top synthesized again.
     - ``make pnr`` of ``lhn_cfg_ras``, ``lhn_pipe``, ``lhn_slc_data`` and
       ``lhn_maint_walk`` close at both corners and are proved equal
       (Lisburn-HN Physical Design, layout results). ``make synth`` meets
       by 2.3 ps.
   * - IR-5
     - The reset of the two new registers was not stated, and mutant M026
       found its line by text that the aligned reset block changes.
     - low
     - Both registers reset to 0 asynchronously, and M026's row follows the
       new text.
     - ``make mutants``.
   * - IR-6
     - A simpler change in the configuration block alone, holding ARM low
       for one cycle after a second arming, lets a code word written in
       that cycle escape while PENDING reads 1.
     - note
     - Not taken, as it departs from the rule that the next code word takes
       the injection.
     - None needed

===================
Retry grant review
===================

The change that folds the retried-line buckets above the slice bits and
limits the grants that wait for their resends was reviewed from its
proposal and its first RTL, apart from its design. The review worked a
limit at the formal jobs' queue depth, resends arriving out of grant order,
the release of the limit after a link, the grant checker's grantable cycle,
the false-hit budget at 64 reads outstanding, the request stage's timing,
the sentences on leaving retry, the resend delay and the eviction pool. It
found the line order, the claim rules of AR-1 and AR-5, the hold bound and
the reset of the new state sound. The findings, the fixes and the checks
that cover them are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 31 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RR-1
     - The limit of 8 was compared in a count as wide as the link queue's
       index. At the formal jobs' queue depth of 2 the constant truncated
       to 0, so every state was limited, no grant was made, and the grant
       order, progress and wait-bound proofs held vacuously. The bucket job
       never linked a reservation.
     - high
     - The limit is the depth of the reservation queue (16 per class in
       the RTL, 2 in the formal jobs), so the queue's full test is the
       limit and the jobs reach it at their size. The 48 unused slots of
       each queue are removed. No cover job was added.
     - lhn_trk_grant, lhn_trk_bucket and lhn_trk_link proved with queues
       of 2. Faults G01 (flag never set) and G02 (flag never cleared) fail
       ``a_reserve_room`` in the bucket job at steps 6 and 7.
   * - RR-2
     - The text counted the grants that wait for their resends at the
       ports, but the slice counts each grant until its resend is linked.
       With eight grants sent and the oldest resend late, a checker written
       from the text saw one grant waiting while the slice granted nothing.
     - high
     - The interface specification counts a CRD_GRANT until the slice
       links its resend, says that an early resend is counted until every
       older one has arrived, and that the ports cannot see the count
       exactly.
     - None at the ports. The grant checker counts each grant from the
       grant to the link (``a_reserve_room``).
   * - RR-3
     - The registered limit that was proposed cleared one cycle after the
       link that freed a place, which added a fourth held-back cycle per
       grant against the bound of 3(k + 1) and let a held newcomer claim
       with seven grants waiting.
     - medium
     - The full flag is a register whose next value the late link pop
       selects directly, so it is exact in every cycle. No cycle is added.
     - ``a_reserve_room`` compares the flag with the checker's count in
       every cycle. ``a_grant_progress`` and ``a_retry_wait_bound`` are
       proved in lhn_trk_grant.
   * - RR-4
     - The grant checker took the unit's ``link_in_ready`` as part of a
       grantable cycle, so a limit stuck on, too low or released late
       passed the progress and wait-bound checks.
     - medium
     - The checker counts its own grants not yet linked, uses that count
       in the grantable cycle and asserts that the unit's room equals it
       (``a_reserve_room``).
     - G01 and G02 in the mutant table (Lisburn-HN Verification Plan).
   * - RR-5
     - At 64 reads outstanding the proposal's 512 buckets still let
       false bucket hits retry newcomers faster than eight waiting grants
       drain, so the class would not leave retry.
     - medium
     - Two tables of 256 buckets with independent folds, a line pending
       only while both of its buckets are set, and a limit of 16. Nine
       variants were measured at depths 32 and 64 on two seeds, in a copy
       of the RTL whose bucket count, tables and limit were set at run
       time.
     - bw_mem_stream_d32 and bw_mem_stream_d64 in both simulators: the
       longest run with a general request waiting for its grant is 0 and
       258 to 300 cycles, against 500. In the measurement of the variants,
       512 buckets with a limit of 16 gave up to 661 cycles at depth 64.
   * - RR-6
     - The request stage's timing and the area of 512 or 1,024 buckets
       were not sized. The bucket select heads a one-cycle path through
       the claim, the grant choice and the entry pick.
     - medium
     - The two tables add no select level. The 16-slot reservation queues
       remove 576 flops of link storage, against 768 counter flops added.
     - Synthesis of lhn_tracker alone at 480 MHz: setup slack 39 ps
       against 58 ps before the change, both on a path from an entry's
       phase to the drain's job register that the change does not touch.
       141,088 cells against 134,926. The tracker has not been laid out
       since the change.
   * - RR-7
     - The new sentences on leaving retry named only the newcomers retried
       for another line's bucket and gave no number. Newcomers retried
       when no entry frees for 16 cycles also keep a class in retry.
     - medium
     - The interface specification says that a class leaves retry when no
       retried request waits for its grant, and that it stays in retry
       while newcomers are retried under any condition as fast as its
       grants are linked. The architecture says the same.
     - bw_mem_stream_d16, bw_mem_stream_d32 and bw_mem_stream_d64 in both
       simulators check that every class leaves retry within 500 cycles,
       and do so at every depth. bw_mem_stream_d64 still misses its
       throughput targets (2.50 DAT out beats per cycle, 24.1 to 25.1
       reads in flight) with 6 RETRY in its window.
   * - RR-8
     - The proposal bounded a retried request's wait by obligation 6,
       which gives the resend order and no time.
     - low
     - The interface specification says that the wait also depends on the
       requesters' resend delay, which it does not bound, and the
       architecture no longer says that obligation 6 bounds a parked
       resend's wait.
     - None needed
   * - RR-9
     - An eviction newcomer with no eviction entry free took a free general
       entry while general requests waited for their grants, against the
       pool that both documents define. The limit makes free general
       entries with general requests waiting common.
     - low
     - An eviction borrows a general entry only while the general retry
       FIFO is empty. The request stage's checker asserts it
       (``a_evict_borrow``).
     - ``a_evict_borrow`` held in every top-level and tracker unit run of
       the change in both simulators. No directed case leaves an eviction
       newcomer without an eviction entry while general requests wait.

The review did not work the maintenance walk's share of the link CAM under
the limit. A class whose queue is full neither grants nor claims while the
walk owns the CAM, so a free entry can stay unused for up to the 64 cycles
of a hold. No test measures it.
