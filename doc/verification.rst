.. ============================================================================
.. verification.rst
.. Lisburn-HN verification plan
.. ============================================================================

#############################
Lisburn-HN Verification Plan
#############################

.. sectnum::

.. contents::
   :local:
   :depth: 1

=========
Testbench
=========

The block is verified at the top level by a class-based, constrained-random
SystemVerilog testbench with a scoreboard, and its hardest units by unit
testbenches of their own. The reference model and every top-level test are
written from the Lisburn-HN Interface Specification, without reading the
RTL. Where the RTL and the specification disagree, the specification decides
which one is fixed. Expected values come from the reference model or from an
independent implementation, never from the design.

Every test is self-checking. It prints ``TEST PASSED`` and ends with
``$finish`` only when every check has passed, and any failed check calls
``$error``. Every testbench has a cycle watchdog that fails the test when no
transaction makes progress. Tests take their seed from the simulator's seed
argument and run on fixed seeds from the test lists. Every test runs in
both simulators, with assertions on. ``make test`` runs them all.

The components of the top-level testbench are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Component
     - Function
   * - Reference home
     - Transaction-level model of the home written as SystemVerilog
       classes. It keeps the SF state, SLC contents and memory image of every
       line, applies the outcome tables of the interface specification to
       each request in the line's serialization order, and predicts the
       granted state, the snoops and their targets, the data, the response
       and the register effects.
   * - Requester model
     - One per requester port. A private MOESI cache that issues
       constrained-random traffic within its credits and txn_ids, answers
       snoops by the snoop table, and checks the seven requester obligations
       on itself. It records every value it reads and writes.
   * - Memory model
     - One AXI4 slave per slice over one shared memory image. Random
       latency, out-of-order R and B responses across IDs, interleaved R
       beats, random ready, and SLVERR or DECERR on chosen lines or at a
       chosen rate. It checks the masters' fields and outstanding limits.
   * - I/O master
     - AXI4 master that issues reads and writes of every burst type, size and
       length, with random IDs, strobes and ready. It checks per-ID read
       order, B after the last line, B after every W beat of its write, the
       response codes, and at most 64 reads and 64 writes open at the port.
   * - APB driver
     - Register accesses, interrupt monitor, and a register model built from
       the register map. Every access set up after the registers have left
       reset must complete without a wait state, and one set up in the cycle
       after reset ends must take exactly one.
   * - Link checkers
     - Credit counts never exceeded, valid and ready rules, payload stable
       while stalled, beat order, field usage per opcode.
   * - Serialization checker
     - Checks that every value read at any port is legal in the per-line
       serialization order, that one writer or many readers hold each line,
       and that no transaction is lost or duplicated.
   * - Target monitors
     - Measure the latencies and throughput of section 6 at the ports.

Bound checker modules carry the RTL's concurrent assertions on handshakes,
FIFOs and invariants, and are compiled into every test.

The serialization checker also keeps the spans in which a copy in M or O
that the home still tracks held a line, and the values of such copies, from
the requester models' fills and stores. An I/O read that begins while such
a copy holds the line, and is still held so at its first beat, must have
been served by a ONCE to that owner (rows O2 and O3). Its beats are then
checked against the owner's values alone, all beats of the line against
one of them, and SLVERR is accepted only after a ONCE answered without
data or for a poisoned copy. Any other I/O read is checked against the
values of dirty copies during the read and against the values at home,
less those that a dirty copy had made stale for the whole time they were
current during the read. A value at home is stale inside a span and after
a span that began once it was current, because the copy's data reaches
home only as a new value. A copy whose dirty data never reaches home (a
snoop answered without data by the requester model's error modes, a line
dropped silently, or an SF entry lost) clears the spans of its line.

An I/O write lands at its own place in the line's order, at any time from
its AW to its B response, and sends no message when no private cache holds
the line (Lisburn-HN Interface Specification, sections 9 and 11.3). Each
value at home current during an I/O read is therefore also taken with
every I/O write landed over it that was open while the value was current,
in any order that keeps the order of each AWID. A write lands whole on a
line, so such a value holds all of the write's bytes in the line or none.
Over a value that was current only while a private cache held the line, no
open write lands, because such a write would snoop the holder and be seen.
A line of an I/O read is served by one READ_ONCE, so all its beats must
match one and the same value. An I/O write seen at the line's home by its
snoops names no write, and I/O writes with different AWIDs are not ordered
(Lisburn-HN Interface Specification, sections 9 and 11.3), so the values
after it are those of every open write that fits its snoops and the order
of its AWID, each landed over the values before it. Later reads of the line
choose among them.

A run with ``+trace_line=`` and one or more byte addresses, separated by
commas, prints every message of those lines at the requester ports, the I/O
port and the memory masters, with the reference model's values and commits
for them. The trace changes no stimulus, so a failing seed can be run again
with it.

The environment self-test (env_selftest) checks these components without
the RTL. It runs the outcome tables, drives the reference home with worked
message sequences and checks its verdicts, checks that every footprint holds
the distinct lines asked for in one slice and set where it should, and runs
the I/O master, memory model and requester model against scripted partners.
One sequence has an eviction taken as served by a later read and then
retried, after which a write must snoop the evicting holder.
Three sequences run an I/O read of a line over which an I/O write of one
byte stays open while two full writes of other ports pass. The read must
accept that byte over the first full write's value, refuse a byte that no
write and no value at home explains, and refuse two beats that show
different values of the line. The first fails on the reference model as it
was before open I/O writes were taken.

Unit testbenches
----------------

The unit testbenches are given in the following table. The library cells
have testbenches in ``dv/unit/common``.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Unit
     - Checks
     - Status
   * - Library cells
     - FIFO, skid buffer, arbiters, RAM wrappers, SECDED, reset synchronizer.
       SECDED is checked at each code width for every single-bit and
       double-bit error of clean and poisoned words, against an encoder of
       the testbench.
     - in the tree, status kept by the test lists
   * - SLC data array
     - Random reads and masked writes against a byte-level array model.
       Every single-bit error of a clean and of a poisoned stored word, and
       a double-bit error on each bit, with stored code words and syndromes
       from an encoder of the testbench. The request fields of every ECC
       record against the entry that caused the read. One bank's requester
       reads held behind long stretches of DAT out back-pressure while the
       other banks read and write (data_bank_stall), and a reset with reads
       and writes in flight. Injected errors are read back, with armings
       cancelled or cut short, and with DOUBLE changed while armed, also in
       the cycle of the write, where the stored code word must carry the
       injection of the DOUBLE then held. An arming that rises in the cycle
       of a beat write, or one cycle before it, must corrupt that beat's code
       word and no other while it stays set over further line writes. A load
       pulse raised while the arming stays set, from seven cycles before the
       first injection to eight after it and with DOUBLE kept or changed, must
       make exactly one injection into the first code word written at or after
       the pulse, which is the first injection itself where the pulse comes no
       later. Without a pulse no second word is corrupted. The unloaded read
       takes 4 cycles from request to first beat.
     - in the tree, status kept by the test lists
   * - Tracker
     - Pools, chains, retry FIFOs, grant order, reservations, claim
       placement, against a queue model
     - passes
   * - Slice pipeline
     - Every cell of the decision and completion tables against the table of
       the message-level model, set hazards, bank write slots, victim
       choice, replay wake events. Injected SF and tag errors are read back.
       With ARM held set, a second load pulse is placed in each cycle from
       three before to seven after an injection (inj_rearm). The first code
       word of the array written in or after the pulse cycle must take the
       injection of the new arming, with its done one cycle later, and no
       later write may take one. Without the pulse no second injection is
       made.
     - passes
   * - Requester port
     - Credits, every protocol check, stamps, egress buffers
     - passes
   * - I/O port
     - Burst splitting of every type, size and length, against an
       independent byte-level model
     - passes
   * - Configuration block, INJ_CTRL writes around a done
       (cfg_ras_inj_window)
     - A write of INJ_CTRL at each cycle from five before to five after a
       slice's injection done: armings with the mask already armed, with
       another mask with and without the slice, two armings back to back,
       writes with ARM = 0 and refused armings. PENDING is checked as read
       and as driven to the slices, and inj_load in every cycle, against a
       cycle model of the testbench.
     - passes

==============
Directed tests
==============

The status columns give the result of the last complete ``.ci/run``, in
which every test ran in both simulators.

Outcome tables
--------------

Each cell of the outcome tables of the interface specification is driven
from a prepared state and checked against the reference home. Each read and
write cell is run with an SLC hit (clean and dirty) and an SLC miss. The
tests are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Cells
     - Status
   * - dt_reads
     - R1 to R10
     - passes
   * - dt_upgrades
     - U1 to U5
     - passes
   * - dt_evictions
     - E1 to E6, with and without a free SLC way
     - passes
   * - dt_writes
     - W1 to W6, with partial, empty and full byte enables
     - passes
   * - dt_atomics
     - A1 to A4, every operation and size, CAS matching and failing
     - passes
   * - dt_read_once
     - O1 to O3
     - passes
   * - dt_read_once_reuse
     - A corrected data error in an SLC hit of a READ_ONCE whose beats wait
       in the data array behind a stalled DAT out, captured with the
       READ_ONCE's line, port and opcode
     - passes
   * - dt_binv
     - B1 to B3, SLC hit, SLC miss with a free way, no free way
     - passes
   * - dt_binv_pool
     - Back-invalidations of six full SF sets at once, with snoop answers
       held back 20 cycles
     - passes
   * - dt_binv_pool_slow
     - The same with snoop answers held back 100 cycles
     - passes
   * - dt_maint
     - C1 to C3 and I1 to I3, range edges, empty range, FLUSH
     - passes
   * - dt_failed
     - Every row of the failed-transaction table, with memory errors and
       injected ECC errors
     - passes
   * - dt_slc_cells
     - A1 on a clean SLC copy, O1 on clean and dirty SLC copies with and
       without sharers
     - passes

Corner cases of the requirements
--------------------------------

The corner cases named by the requirements are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Case
     - Status
   * - cc_racing_upgrades
     - Two sharers upgrade one line in the same cycle and in adjacent
       cycles. The loser's copy is invalidated first, it gets COMP_FAIL and
       its RD_UNIQUE succeeds.
     - passes
   * - cc_wb_cross_fwd
     - A dirty writeback crosses FWD_SHARED and FWD_UNIQUE, and also INV,
       INV_DATA, ONCE and CLEAN.
     - passes
   * - cc_binv_reader
     - A back-invalidation hits a line that another port is reading.
     - passes
   * - cc_io_ptl_dirty
     - An I/O partial write lands on a line that a core holds in M, and in O
       with sharers.
     - passes
   * - cc_cas_15_sharers
     - Compare-and-swap on a line shared by 15 ports.
     - passes

Design review findings
----------------------

The tests for the design review findings are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Case
     - Status
   * - dr1_upgrade_from_owner
     - Producer and consumer on one line. The producer in O upgrades and
       writes again.
     - passes
   * - dr2_fair_background
     - Fairness on one line with the tracker full of background traffic
       and random RSP out ready. The background traffic must have been
       retried before the one-line requests start.
     - passes
   * - dr4_wb_victim_same_set
     - A writeback to an SLC line while a fill in the same set evicts it.
     - passes
   * - dr5_binv_full_sets
     - Full SF sets, 16 lookups on one SLC set, dirty victims. Random
       traffic on 24 lines of one SF set must reach a row of B1 to B3.
     - passes
   * - dr6_flush_full_sf
     - Full flush under random traffic with full SF sets. A
       back-invalidation and a row of I1 to I3 must occur while the walk
       runs.
     - passes
   * - dr7_clean_migratory
     - Range clean under migratory traffic, memory checked after done. The
       clean must take an owner's data (row C2 or C3).
     - passes
   * - dr8_mem_err_write
     - Memory read errors under partial writes, atomics and reads.
     - passes
   * - dr9_wb_reorder
     - Repeated evictions of one line with the memory model completing
       writes out of order. The line must reach memory at least twice, and
       a B response of one of its writes must overtake or be overtaken by
       another write's.
     - passes
   * - dr10_atomic_fill_order
     - Atomics on SLC miss, SLC hit and dirty-owner lines, in two timings:
       slow memory with the owner's data beats held 150 cycles behind its
       SNP_RESP, and WR_GO held back by RSP out ready with fast memory. On a
       miss the operand beat on DAT in must come both before and after the
       last R beat of the line. On an owner line WR_GO must follow the
       owner's SNP_RESP, and the order of the operand and the owner's data
       is reported. An SLC hit has no fill at the ports.
     - passes
   * - sr2_sf_claim
     - A seventeenth line of a full SF set is read while each of the 16
       lines keeps two RD_UNIQUE requests in flight from three ports in
       turn, with every snoop answer held back 60 cycles. A way must be
       claimed (c_sf_claim counted), and the read must complete within
       660 cycles of its acceptance, six snoop holds and 300 cycles, while
       every line is still contended. Six holds allow for the active
       transaction of the claimed line and the back-invalidation behind
       it, each of whose snoops can queue behind the snoops of two other
       contended lines at one port.
     - passes
   * - sr3_maint_drain
     - FLUSH with the memory model holding B responses. Memory writes must
       be waiting when DONE is read, and done waits for them.
     - passes
   * - sr4_mem_err_read
     - RD_SHARED, RD_UNIQUE from I and from S, and READ_ONCE with memory
       errors. State I, COMP_ACK, and the SF without the requester.
     - passes

Model counterexamples
---------------------

Every counterexample found by the message-level or the pipeline model
becomes a directed test named after it, with the model's trace as its
stimulus. The scenarios are kept in ``dv/tests/cases/model_cex.txt``, and
their tests are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Case
     - Status
   * - partial_write_over_silent_owner
     - WR_UNIQUE_PTL from the I/O port and from a requester port over a
       line written silently in E, with memory answering at once and the
       owner's SNP_RESP held back 40 cycles. The response follows the
       owner's answer, and the line merges the owner's and the written
       bytes.
     - passes
   * - atomic_over_silent_owner
     - The same with ATOMIC ADD. The old value is the owner's.
     - passes
   * - completion_pass_then_same_set_fill
     - Two writebacks into one empty SLC set, the second arriving 0 to 8
       cycles after the first one's last data beat, then reads, and dirty
       fills of the set until both lines reach memory
     - passes

Claims and full resources
-------------------------

The tests that reach SF claims beside other transactions, full buffers and
pools, and early visibility of requester writes are given in the following
table. Each counts its case, through the cover modules or the models, and
fails when the case did not occur.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Case
     - Status
   * - sf_free_claim_rows
     - One sub-case for each of rows W2 to W4, W6, A2 to A4, I1 and I2. The
       row runs on the sixteenth line of a full SF set whose other 15
       lines are contended as in sr2_sf_claim, with snoop answers held 180
       cycles. Once the row's snoop has reached the holder, a seventeenth
       line is read and the row's line is read again behind the row, and
       both lines are then contended too. One of the two reads takes the
       way that the row frees, and the other finds every line of the set
       live, so a claim must be taken and no line may be back-invalidated
       without a claim while the contention lasts. No more than 16 lines
       of the set may be held in private caches at once, and afterwards a
       RD_UNIQUE by a port outside each line of the set must leave every
       other port in I.
     - passes
   * - mem_write_full
     - 128 full writes to one SLC set of one slice, whose dirty victims,
       and the writes that find every way locked, go to memory. With AWREADY held low the write-back buffer fills, and
       then with B held back the write table fills.
     - passes
   * - binv_pool_full
     - Seventeenth lines of eight full SF sets of one slice are read at
       once, with snoop answers held back 200 cycles, so that the four
       back-invalidation entries are all busy.
     - passes
   * - request_all_slices
     - Ports 1 to 15 queue one or two requests to each slice, with backlogs
       skewed so that the four slices can end them in one cycle, and port 0
       then queues three requests to each slice behind them, so that its
       third ones wait in all four of its slice queues. The rounds sweep the
       backlog, its skew and the delay of port 0 until a port's four slice
       queues are taken in one cycle, which must happen.
     - passes
   * - mem_reads_general_pool
     - 64 reads of lines of slice 0 while memory answers after 1,500
       cycles. At least 50 memory reads (the general entries) must be
       outstanding at once on the slice.
     - passes
   * - evict_class_retry
     - Full-line writes from ports 0 to 7, whose data the ports keep back,
       hold the 50 general entries of slice 2 and 30 more are retried in
       class GENERAL. WB_DIRTY evictions from ports 8 to 15, held the same
       way, take the eight eviction entries, and eight more are retried in
       class EVICT. One eviction entry is then freed and must bring exactly
       one CRD_GRANT of class EVICT. The writes and three more eviction
       entries are freed in one cycle, and the three grants of class EVICT
       must arrive before the last one of class GENERAL. Every retried
       eviction must have its WR_GO while the four evictions still held keep
       their eviction entries, so the last ones are granted general entries.
       Every request completes with one retry at most, and the grants per
       class must equal the retries. The test is aimed at the cover points
       c_retry_evict, c_crd_grant_evict, c_grant_evict,
       c_grant_evict_general_entry and c_grant_both_classes_ready, and
       reaches all but the last (Lisburn-HN Known Issues, item 20).
     - passes
   * - evict_general_same_cycle
     - Full-line writes from ports 0 to 7 hold the 50 general entries of
       slice 2 with their data kept back, and 30 more are retried in class
       GENERAL. WB_DIRTY evictions from ports 8 to 15, held the same way,
       take the eight eviction entries, and 24 more are retried in class
       EVICT. In each of 17 rounds one held write's data and one held
       eviction's data are sent with an offset of -8 to +8 cycles, and the
       round must bring one CRD_GRANT of each class and complete both
       requests. Then every request completes with one retry at most, the
       grants per class must equal the retries, and every line is read
       back. Each round prints the cycles between its two grants. The test
       is aimed at c_grant_both_classes_ready and does not reach it
       (Lisburn-HN Known Issues, item 20).
     - passes
   * - clean_not_held
     - A requester drops an E line silently, against obligation 7, and a
       CLEAN of the line (row C3) is answered I without data. The dirty SLC
       copy must reach memory, nothing is logged but MAINT_DONE, and the
       block is reset afterwards because the SF still records the port.
     - passes
   * - ptl_write_early_io_read
     - WR_UNIQUE_PTL over an owner in M (row W4) with RSP out ready at 5%,
       and an I/O read of the line issued at WR_GO. At least one read of
       eight must end before the write's COMP.
     - passes

Port protocol errors
--------------------

One test per protocol error cause drives the error and checks the response,
the capture registers and the counters, and checks that the offending
message changes no line. The tests are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Causes
     - Status
   * - perr_request
     - BAD_OPCODE (every code 4'hA to 4'hF), READ_ONCE_PORT, BAD_ATOMIC_OP,
       ATOMIC_ALIGN, TXN_ID_REUSE, RESEND_NO_RETRY
     - passes
   * - perr_message
     - DAT_UNEXPECTED, ACK_UNEXPECTED, SNP_RESP_UNEXP
     - passes
   * - perr_slice
     - READ_FROM_OWNER, FWD_NO_DATA (forwards and ONCE)
     - passes
   * - perr_io_burst
     - IO_BAD_BURST for each illegal burst kind
     - passes
   * - perr_fwd_unique_no_data
     - FWD_NO_DATA for a FWD_UNIQUE
     - passes
   * - perr_once_no_data
     - FWD_NO_DATA for the ONCE of an I/O read
     - passes
   * - perr_bad_snp_state
     - BAD_SNP_STATE on FWD_SHARED (answered E and 7) and on INV (answered
       S and 5), with a later request that relies on the replacement state
     - passes
   * - perr_owner_no_data
     - OWNER_NO_DATA in rows R8, W3, A3 and I2, with the poisoned stand-in
       data read back
     - passes
   * - perr_bad_snp_state_b
     - BAD_SNP_STATE on FWD_UNIQUE (answered S in row R9 and 6 in row R7),
       INV_DATA (answered M in row W4 and 7 in row R8), ONCE (answered S in
       row O3) and CLEAN (answered M in row C3). The read, write or I/O read
       must carry the holder's data, and a later request relies on the
       replacement state.
     - passes
   * - perr_owner_no_data_b
     - OWNER_NO_DATA in row B2, where the back-invalidated line reads back
       poisoned from the SLC, and in row C2, where memory takes zero data
       (POISON_WR), both holders keep S copies and a later RD_UNIQUE (row
       R6) invalidates both and reads zero without poison. One INV_DATA
       answer in row R8 with both errors adds two to PROTO_COUNT and
       ERR_COUNT and is captured as BAD_SNP_STATE.
     - passes

Registers and RAS
-----------------

The register and RAS tests are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Case
     - Status
   * - reg_reset_access
     - Reset values, access types, PSLVERR cases, zero wait states outside
       reset
     - passes
   * - reg_inject
     - INJ_CTRL read back for every array, DOUBLE and mask, armed and
       disarmed, ARRAY 3 refused with ARM only, an arming made during
       initialization still pending after it, and a disarmed injection that
       corrupts nothing. One arming per array for every slice mask with one
       flipped bit, and for each one-slice mask and all four with two. Each
       slice in turn writes one code word of the array and reads it back.
       PENDING and ARM clear slice by slice for the mask only, each slice of
       the mask counts its event (exactly one when double) and no other
       slice counts, and the first slice is captured with its set, the SF
       way 0 and syndrome 0x07 or 0x0C. A double-bit SF entry loses its line
       (a later read is row R1 without a snoop), a double-bit tag turns the
       hit into a memory read, and a double-bit data word is read poisoned.
       The block is reset after each SF or tag double-bit case.
     - passes
   * - inj_cancel_data
     - An SLC data arming with DOUBLE 0 and 1 is cancelled with ARM = 0 in
       each slice, after which a whole-line write to the slice and a read
       of it from another port must leave ERR_STATUS, every ERR_COUNT and
       the data captures at zero and return the written data without
       poison. In each slice a cancelled data arming is then followed by an
       SF arming (slices 0 and 2) or a tag arming (slices 1 and 3), which
       must be made on the next write of its array and logged as a
       corrected error of that slice with syndrome 0x07, with no data
       class logged, and a data write and read after it must stay clean.
     - passes
   * - inj_redouble_data
     - An SLC data arming is loaded again with the other DOUBLE while
       PENDING is set, in each slice and in both orders, and the next
       whole-line write must make the injection of the second arming. A read
       from another port must log exactly one DATA_CORR event captured with
       syndrome 0x07 and return the written data, or one DATA_UNCORR event
       captured with syndrome 0x0C and return beat 0 poisoned, and nothing
       else.
     - passes
   * - inj_rearm_data
     - An SLC data arming with DOUBLE 0 of all four slices is loaded again
       with DOUBLE 1, with the APB setup phase placed at every offset from
       2 cycles before to 45 cycles after the REQ valid cycle of a
       whole-line write (COMP at about 35 cycles). Each step runs four
       offsets, offset k + s in slice s, and a whole-line write of a second
       line in each slice follows. Both lines are read back slice by slice.
       Each offset must show one of the specified outcomes, with exact
       DATA_CORR and DATA_UNCORR counts, captures with syndrome 0x07 or 0x0C
       and beat poison: the second arming alone (beat 0 of the first line
       double), both on the first line (beat 0 single, beat 1 double), or
       the first arming on beat 0 of the first line with PENDING still set
       after COMP and the second on beat 0 of the next line. PENDING must
       clear after the next writes. An offset up to 0 allows only the first
       outcome, and a setup phase after COMP only the last.
     - passes
   * - inj_rearm_sf, inj_rearm_tag
     - The sweep of inj_rearm_data for the SF, on EVICT of held lines
       (offsets -2 to 29, COMP at about 15 cycles), and for the SLC tags,
       on WR_UNIQUE_FULL (offsets -2 to 41, COMP at about 35 cycles), with
       memory reads answered after 8 cycles. A READ_ONCE of another line in
       each set of a slice reads the sets again. The double-bit arming must
       be made exactly once per slice, counted once as SF_UNCORR or
       TAG_UNCORR in the set of the first or of the next request, and
       PENDING must clear after the next request. A corrected entry must be
       present in the first set exactly when the first arming was made, and
       the double-bit entry may be in the next set only if PENDING was
       still set after the first request. Corrected counts are checked for
       presence and capture only, because the number of passes that read a
       set is not specified. Every offset uses sets of its own, so the block
       is reset once, after the sweep. An uncorrectable entry that no
       capture places is given to a slice of its step, so a change in the
       passes that read the sets could move a failure to another offset of
       that step.
     - passes
   * - reg_capture_hold
     - A MEM_READ capture holds the first error through a second event and
       writes of the other status bits and of the counter, and is loaded
       again once its status bit is cleared. The event and clear in the
       same cycle are run by reg_capture_clear.
     - passes
   * - reg_irq
     - Each ERR_STATUS bit alone, from its own event. ``hn_irq`` with the
       reset enables (SF_UNCORR and TAG_UNCORR only), with each IRQ_ENABLE
       bit alone, all bits, all but the set one and none, under CTRL.IRQ_EN
       1 and 0, and IRQ_STATUS for each. ``hn_irq`` must take its new level
       exactly one cycle after the write that changes it. W1C of zero and of
       every other bit leaves the bit set, and W1C of the bit clears it and
       its capture.
     - passes
   * - reg_maint
     - Start, busy, done, refused writes while busy and before
       initialization
     - passes
   * - reg_access_types
     - Writes to the read-only registers, the maintenance registers read
       back, a write that clears PROTO_COUNT
     - passes
   * - reg_capture_clear
     - Clearing writes swept across the cycle of a protocol error
     - passes
   * - reg_maint_before_init
     - START during initialization refused
     - passes
   * - reg_address_map
     - Every word of the 4 KB APB space read, and every unaligned address of
       a register. Register offsets answer without an error, every other
       address with PSLVERR and zero data. Writes of 0x5A5A_5A5A to every
       unmapped and unaligned address must be refused and leave every
       register as read before. All ones written to each RW register then
       read back in its listed fields only.
     - passes
   * - reg_maint_status
     - MAINT_STATUS read back to back through FLUSH, CLEAN of one 4 KB page,
       CLEAN_INV of one line and CLEAN of an empty range on an idle block.
       START clears DONE, SLICE_DONE and PROGRESS, PROGRESS ends at 4,096,
       256, 4 and 0, and MAINT_DONE is set in ERR_STATUS. Each slice
       finishes FLUSH in 3,584 to 3,684 cycles and the page in 160 to 260,
       and the line's own slice in 10 to 110. During FLUSH, START and every
       maintenance register are written, each write must be refused and
       leave its register unchanged, REFUSED must be set, and the next
       accepted START must clear it.
     - passes

Each error class is provoked by its own test, which reads ERR_STATUS,
IRQ_STATUS, ``hn_irq``, ERR_COUNT and the capture block over APB, checks
that a second event leaves the capture unchanged, and clears the status and
the counter. The syndrome of an injected ECC error must be the column of
code data bit 0 in the testbench's own Hsiao encoder of the array, XORed
with that of bit 1 for a double error. The captured
way is checked where the architecture fixes it: a line takes the lowest
invalid way of an empty SF set, and a dirty writeback that hits the SLC is
written into the way of the line's tag. An entry or word that stays in
error must be captured again with the same set, way and syndrome after its
status bit is cleared. The tests are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Event
     - Status
   * - err_sf_corr, err_sf_uncorr
     - Single or double injection into an SF entry, read by a later lookup
       of its set. In the uncorrectable case the holder's copy is no longer
       tracked, a later request for the line proceeds as in state I and the
       holder's eviction is answered as row E5. Traffic on the set then
       logs no further event, and the test ends with a reset.
     - passes
   * - err_tag_corr, err_tag_uncorr
     - Injection into the tag of a line written clean into the SLC, then a
       read of the line. An uncorrectable tag of a dirty line loses its
       data, so the read returns the value in memory. In the correctable
       case a data injection into a dirty writeback that hits the line is
       captured in the tag's way.
     - passes
   * - err_two_sf_ways
     - Corrected injections into SF ways 0 and 1 of one set. An I/O read of
       the set must count twice as many events as with way 0 alone, and
       capture way 0.
     - passes
   * - err_sf_lost_completion
     - The testbench flips two bits of the line's stored SF entry after the
       lookup of rows W2, W3, A2, W4 and A3, which no injection through
       INJ_CTRL can time. The completion pass must capture the error once,
       read the base from memory only as often as the row does, and leave
       the line with its written value.
     - passes
   * - err_data_corr, err_data_uncorr
     - Injection into the data of a dirty writeback, then reads. The
       uncorrectable word is returned poisoned on every read.
     - passes
   * - err_mem_read
     - SLVERR and DECERR on reads of requesters and of the I/O port
     - passes
   * - err_mem_read_beat0_atomic, err_mem_read_beat1_atomic
     - Atomics on lines whose memory read fails on beat 0 only or beat 1
       only, with the target word in either beat. Both beats read back
       poisoned, and the capture holds the failed beat's response.
     - passes
   * - err_mem_read_one_beat_read, err_mem_read_one_beat_write
     - RD_SHARED, RD_UNIQUE over sharers and a partial write on lines whose
       memory read fails on one beat only
     - passes
   * - err_atomic_poisoned_operand
     - Atomics with a poisoned operand beat in rows A1 to A4, then a clean
       atomic on the poisoned word
     - passes
   * - err_mem_write
     - SLVERR and DECERR on victim writes of dirty SLC lines
     - passes
   * - err_poison_wr
     - Victim write of a line written with a poisoned beat
     - passes
   * - err_protocol
     - A port-detected, two slice-detected and an I/O burst protocol error,
       with PROTO_COUNT of the port
     - passes

I/O port
--------

The I/O port tests are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Case
     - Status
   * - io_bursts
     - FIXED, INCR and WRAP, every size, lengths 1 to 256, unaligned
       starts, sparse strobes, full and partial lines
     - passes
   * - io_ordering
     - Same-ID writes in issue order, different IDs free, per-ID read
       order, B after the last line
     - passes
   * - io_outstanding
     - 64 read and 64 write transactions, 64 lines in flight. The I/O
       master's count of open transactions checks ready low beyond 64.
     - passes
   * - io_outstanding_limit
     - With R held, 65 one-line reads are offered, and the port must take
       exactly 64. The same for writes with B held. All complete once the
       responses are let go.
     - passes
   * - io_errors
     - SLVERR from memory errors and poisoned data, exclusive access
     - passes
   * - io_page_burst
     - INCR bursts over one whole 4 KB page, 64 lines each
     - passes
   * - io_wrap_ring
     - A wrapping write of four lines whose slots cross the end of the
       write slot ring, read back
     - passes
   * - maint_held_io_read
     - A sharer's EVICT of an O line is served and its COMP is held back by
       RSP out ready. A CLEAN_INV of the line then takes the owner's data to
       memory (row I2), and an I/O read of the line follows. The read must
       end before the COMP arrives, with the sharer never snooped, and
       return the owner's data.
     - passes
   * - binv_held_io_read
     - The same for a back-invalidation (row B2). Every line of a full SF
       set is O with a sharer whose EVICT has been answered and whose COMP
       is held back, and a seventeenth line is read. The line whose owner
       is invalidated is read over the I/O port, with the same checks.
     - passes
   * - io_read_dirty_owner
     - I/O reads of a line held in M (row O3) and in O with a sharer (row
       O2), after an earlier I/O read has left the stale value in memory.
       Each read must return the owner's data exactly, both beats must be
       checked by the reference against the owner's values, and the owner
       keeps its copy and state.
     - passes

Reset
-----

The block has one reset. The reset tests are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Case
     - Status
   * - rst_idle
     - Reset of the block and its models while idle. Outputs during reset,
       initialization time, initial credits.
     - passes
   * - rst_mid_traffic
     - Reset under random traffic on every port, then traffic again. No
       response for any transaction from before the reset.
     - passes
   * - rst_during_init
     - Reset again before initialization has finished.
     - passes
   * - rst_first_cycle
     - An APB access in the first cycle after each reset ends, completed
       with one wait state and correct data, I/O AW and AR valid held from
       that cycle, INIT_STATUS 0xF and credits within 600 cycles
     - passes
   * - rst_init_quiet
     - INIT_STATUS read back to back after each of two resets, with an I/O
       read and write waiting. No credit and no I/O ready in or before a
       cycle whose read finds a slice initializing. INIT_STATUS reads 0xF
       within 602 cycles of the end of reset (600 and the read's own two),
       and the credits of all 48 links start in one cycle, within 20 cycles
       after it.
     - passes
   * - rst_init_memory_quiet
     - The same reads, with no memory valid, BREADY or RREADY in or before a
       cycle whose read finds a slice initializing
     - passes

Rules given a check
-------------------

Each normative rule of the Lisburn-HN Interface Specification that shows at
the block's ports was matched with the check of the testbench that would
catch its break, from the specification, the testbench and the top's port
list. The rules that had no such check, and the check now given to each, are
given in the following table. Three rows of the tables above had named such
a check before the code made it: zero wait states in reg_reset_access, ready
low beyond 64 in io_outstanding and no ready before initialization in
rst_first_cycle. The rules still without a check are listed in the known
issues.

.. list-table::
   :header-rows: 1
   :widths: 12 56 32

   * - Section
     - Rule
     - Check
   * - 12.1
     - An access set up after the registers have left reset takes no wait
       state, and one set up in the cycle after reset ends takes exactly one
     - APB driver, in every test
   * - 12.1, 12.2
     - PSLVERR and zero read data at every address that is not a register
       offset, unaligned addresses included, and a refused access changes
       no register
     - reg_address_map
   * - 12.2
     - Fields that are not listed read as zero and ignore writes, in the RW
       registers after a write of all ones
     - reg_address_map
   * - 12.1, 12.7
     - Writes of MAINT_CTRL, MAINT_BASE_HI, MAINT_LIM_LO and MAINT_LIM_HI
       refused while BUSY is 1, and REFUSED set by a refused START and
       cleared by the next accepted one
     - reg_maint_status
   * - 12.7
     - START clears DONE, SLICE_DONE and PROGRESS, PROGRESS ends at four
       times the groups walked, and MAINT_DONE is set with DONE
     - reg_maint_status
   * - 12.7
     - An idle walk of G groups ends C x G to C x G + 100 cycles after
       START, and a range of one line walks one group in its own slice
     - reg_maint_status
   * - 4.1, 11.3, 13
     - No credit and no I/O ready until every slice has initialized,
       INIT_STATUS 0xF within 600 cycles of the end of reset, and the
       credits of all links starting together within 20 cycles after it
     - rst_init_quiet
   * - 13
     - No memory valid, BREADY or RREADY until every slice has initialized
     - rst_init_memory_quiet
   * - 11.1
     - At most 64 read and 64 write transactions open at the I/O port, and
       64 of each taken when the responses are held
     - I/O master in every test, io_outstanding_limit
   * - 11.3
     - A B response only after every W beat of its write. The check looked
       at the oldest write waiting for W beats only.
     - I/O master, in every test
   * - 6.2, 9
     - Each CRD_GRANT goes to the oldest retried request of its slice and
       class, in first-retry order, as far as the ports show it (section
       2.10.1)
     - Grant checker, in every test
   * - 6.2
     - A retried request with k retried requests of its slice and class
       ahead of it receives its CRD_GRANT within 3(k + 1) cycles in which
       its class can be granted but is not
     - grant_bound, for the general class of one slice only

Credit grant order
~~~~~~~~~~~~~~~~~~

A slice decides on new requests in the order of their acceptance stamps,
oldest first and equal cycles lower port first (interface specification,
section 9). Its first-retry order of a class is therefore the acceptance
order at the ports of the requests that were retried, which the grant
checker records at every port. The RETRY and CRD_GRANT messages of a slice
reach different ports after different delays, so their arrival cycles do
not give the slice's send order. Toward one port, however, a slice's RSP
out keeps its order (Lisburn-HN Microarchitecture, section 2.2), which
obligation 6 of the requesters also needs. The checker applies the
following rules.

1. At each port, the RETRYs of one slice and class arrive in the acceptance
   order of their requests.
2. A CRD_GRANT is for the oldest retried request of its slice and class at
   its own port, as the requester resends that one.
3. When that grant arrives in cycle a, the slice has sent by cycle a the
   grant of every older request of the slice and class that it retried, at
   any port. An RSP out message of the slice that reaches port q for a
   request accepted at q in cycle a or later was sent after those grants.
   Every older request of q that it finds with its RETRY arrived and its
   grant missing fails the check, and one that it finds without a RETRY
   was not retried.

The ports cannot tell a grant that is only late, with no later message of
its slice to its port, from one held in the fabric, so such a grant is
not failed. Requests of the I/O port are not seen at the requester ports.
They only take places in the order, which leaves the order of the requests
that are seen unchanged.

grant_bound
~~~~~~~~~~~

The free entry of the bound cannot be seen at the ports, so grant_bound
makes it known. Eighty WR_UNIQUE_FULL requests to slice 1, five per port in
drawn orders with up to three ports accepted in one cycle, fill the general
class while every requester keeps back its write data. The writes that
received WR_GO hold their entries, and the rest are retried. The test then
frees entries by sending held writes' data, one at a time for the first
third of the retried writes, then two and then four at once. It frees the
next batch only after the resends of the last one have received WR_GO, so
the grants on their way are exactly those of the batch, and they must go to
the ports of the oldest retried requests. An entry is taken as free from
the cycle in which its write's COMP reaches the port. The fixed delay from
that cycle to the grant's arrival is the smallest one seen with one entry
freed. A cycle counts against the bound when a freed entry has waited
longer than the fixed delay with no grant arriving. For each retried
request the counts are summed over the grants up to its own and compared
with 3(k + 1). All ports keep RSP out ready high, so the grant can always
be sent.

The figure rests on three assumptions. The entry is free by the cycle in
which its COMP reaches the port, a COMP and a CRD_GRANT of one slice take
equal times through the fabric, and fewer than 16 grants of the class wait
for their resends, which holds because at most four are on their way. The
EVICT class and grants to both classes at once are not measured. The runs of
``make test TESTS=grant_bound`` on the RTL of commit 141127c are given in
the following table.

=================  =======  =======  ===========  =====================  ======
Simulator          Retried  k        Fixed delay  Worst sum, bound       Result
=================  =======  =======  ===========  =====================  ======
Verilator          30       0 to 29  4 cycles     0, 2 cycles (k = 0)    passes
Second simulator   30       0 to 29  4 cycles     0, 2 cycles (k = 0)    passes
=================  =======  =======  ===========  =====================  ======

Every grant arrived at the fixed delay after its COMP, in the batches of one,
two and four freed entries alike, so no cycle counted against the bound. A
class held back by the same number of cycles at every grant would be taken
into the fixed delay, and only the batches of two and four could show it.

The counts of the grant checker in the tests that fill the tracker, run with
``make test`` on the same RTL, are given in the following table. Both
simulators gave the same counts, and every run passed. Rule 3 is reached only when a port's next message of the
slice follows a grant of a younger request elsewhere, which these tests
give a few dozen times at most.

====================  ======  ====================  ===============  ============
Test                  Grants  Older requests found  Later messages   RETRY orders
                              granted (rule 3)      checked          checked
====================  ======  ====================  ===============  ============
rand_tracker_full     2,891   282                   19               172
rand_large            1,686   219                   64               156
rand_same_set         866     10                    1                51
dr2_fair_background   5,616   234                   2                187
grant_bound           30      0                     0                7
====================  ======  ====================  ===============  ============

The checker also passed in both simulators in smoke_read, fair_one_line,
dt_failed, perr_request, perr_message, err_protocol, rst_mid_traffic,
rand_reset, rand_io_mix, rand_coherence, rand_one_line, rand_backpressure,
rand_errors, rand_atomics, rand_slow_writes, mem_reads_general_pool,
binv_pool_full, dr5_binv_full_sets, bw_slc_hit and request_all_slices, and
in fair_one_line_atomic in the second simulator. The other top-level tests
have not yet been run with it.

A copy of the same RTL was run with a fault in the retry FIFO, which skips
the second-oldest retried request of a class whenever three or more wait,
so that its grant goes to the third-oldest. The results are given in the
following table. fair_one_line passes on the fault in the second
simulator, because it does not retry. The tracker's own grant order
assertion fires first in each failing run, and Verilator stops there unless
its error limit is raised (``+verilator+error+limit+1000``).

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Test
     - Second simulator
     - Verilator, error limit raised
   * - grant_bound
     - Fails at cycle 790 on its own order check, grant 1 went to port 4
       where port 10 was expected
     - The same
   * - rand_tracker_full
     - Fails at cycle 657 on rule 3 of the grant checker, a RETRY at port
       4 ahead of the grant of an older request of slice 0
     - The same
   * - dr2_fair_background
     - Fails at cycle 651 on rule 3 of the grant checker, at port 0
     - The same

============
Random tests
============

The random tests run on fixed seeds from the test list, with backpressure on
every ready signal, errors and resets under traffic, and non-reset datapath
flops started from random values. They are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Traffic
     - Status
   * - rand_coherence
     - 16 requesters on a few lines, every opcode, small SF and SLC
       footprint so that victims and back-invalidations are frequent
     - passes
   * - rand_same_set
     - Many lines of one SLC set and one SF set
     - passes
   * - rand_io_mix
     - Requester and I/O traffic on shared lines. At least one I/O read
       beat must be checked against a dirty owner alone or with a stale
       value at home left out.
     - passes
   * - rand_errors
     - Memory errors and ECC injection under traffic, every 500 cycles, with
       the four kinds in a random order in each group of four (single-bit
       into the SF, the tags and the data array, double-bit into the data
       array). After a readback of every line, SF_CORR and TAG_CORR count
       at least the injections made into their arrays, and every capture
       names a slice armed with its kind, a line of the footprint with its
       set, and the syndrome of the injected bits. DATA_UNCORR counts at
       least one event for each injection whose poison a read showed, and
       DATA_CORR and DATA_UNCORR count no more than the reads of the data
       array allow (below). The MEM_READ count equals the failed memory
       reads, and SF_UNCORR and TAG_UNCORR count nothing.
     - passes
   * - rand_maint
     - Range and full maintenance under traffic
     - passes
   * - rand_reset
     - Resets at random points under traffic
     - passes
   * - rand_slow_writes
     - Large footprint with many evictions and stores, memory writes of
       350 to 400 cycles, so that the write table and the write-back buffer
       fill
     - passes

Injected data errors under traffic
----------------------------------

No port shows which word of which line a data injection took, so the
reference home keeps each double-bit data injection of rand_errors as a free
injection of its slice from the cycle it is armed. A line read served from
the data array (rows R1, R2, R5 and R6 with no memory read of the request)
may show a poisoned beat that no value of the line holds only if a free
injection of the line's slice was armed before the data left and the line
was written into the SLC after that arming. The reference home takes such a
write when the last data beat or the base read from memory has arrived,
which can be before the data array is written, so a write up to 500 cycles
before the arming is accepted. Each such beat takes one injection, because
an injection corrupts exactly one word, and the fewest beats that explain
the read are taken. Each of the four words of the beat is then kept as a
candidate, because the interface specification names the lowest word
written by a beat write but not which words a beat write writes. From then
on the word is returned poisoned on every read until it is written whole,
as any stored poison is. A write that does not cover it keeps it poisoned,
and a write to memory leaves its value unknown, because memory takes the
corrupted data bits without the poison.

A clean SLC copy that is dropped takes the poison of its injected words
with it, and memory then returns the words clean with their old values. The
reference home drops that poison when it sees the copy leave (rows R5 and
R6 and the maintenance rows), and keeps both outcomes where a victim
eviction or a walk may have dropped the copy unseen. A clean private copy
read from such a word keeps its poison after the SLC copy has gone, so a
WB_CLEAN or a clean forward of a line whose injected poison was seen may
carry poison that home no longer holds. A WB_CLEAN written into the SLC
then stores every word of its poisoned beats poisoned, as a poisoned write
beat does. I/O reads and the old value of an atomic take no injected poison,
and rand_errors makes neither.

The data classes are bounded from above by the reads of the data array.
Every transaction of the reference home and every memory write is taken to
read at most one line of its slice's array. No more words of that line are
in error than the injections of the class armed in the slice before the
read whose arming the line's last SLC write followed (with the same 500
cycles), and never more than 8, and the sum over all such reads bounds
DATA_CORR and DATA_UNCORR. An injection is taken as made when its PENDING
bit has cleared before the next arming. One still pending then may have been
made in the few cycles before that arming, so it stays free for the
reference home as well.

rand_errors was run with these checks on seeds 1000 to 1004 at 20,000
cycles, with ``make sweep``, on the RTL of commit 6c78026, in Verilator and
in the second simulator. All ten runs passed, and both simulators gave the
counts of the double-bit injections given in the following table. The upper bound is loose, because every injection armed
in a slice is counted against every read of every line of the slice written
since its arming.

====  ============  ====  ===========  ===========
Seed  Injections    Seen  DATA_UNCORR  Upper bound
      made                count
====  ============  ====  ===========  ===========
1000  23            19    37           68,879
1001  25            22    39           76,231
1002  24            23    45           81,928
1003  22            19    37           72,234
1004  23            22    46           67,013
====  ============  ====  ===========  ===========

After these changes rand_errors, err_data_corr, err_data_uncorr,
err_poison_wr, err_mem_read, err_mem_read_one_beat_write,
err_atomic_poisoned_operand, perr_owner_no_data, perr_owner_no_data_b,
reg_inject, rand_coherence, rand_maint and dt_evictions passed in both
simulators on their listed seeds and cycles. The other tests were not run
again.

Seed sweep
----------

``make sweep`` runs every random scenario of the top-level test list on
SEEDS seeds from seed 1000 (20 by default) for CYCLES cycles each (20,000 by
default) in Verilator, and on the first quarter of those seeds in the second
simulator. ``SIM=`` limits it to one simulator and ``LHN_JOBS`` sets the
number of runs in parallel (2 by default). It prints one line per failing
run and a closing count, and it is not part of CI.

The sweep was run in three parts, at 20,000 cycles per run and on a machine
shared with other work. The first part ran on the RTL of commit 2649ddb from
seed 1000, and the second on the RTL of commit 6ceead5, which adds only size
parameters whose defaults keep the build. The third ran on the RTL of commit
6c78026, whose design is that of commit 6ceead5, as several ``make sweep``
runs at once over seed ranges (``LHN_SWEEP_FIRST_SEED``), with two or three
runs in parallel each, at a load average of 6 to 37 on 8 cores. A Verilator
run took 54 to 190 s of CPU time and up to 1,626 s of wall-clock time, and a
run of the second simulator 103 to 396 s of CPU time and up to 2,308 s of
wall-clock time. The runs are given in the following table.

================  ==================  =========  ===========  ====  ======  ======
Simulator         Scenarios           RTL        Seeds        Runs  Passed  Failed
================  ==================  =========  ===========  ====  ======  ======
Verilator         all 12              2649ddb    1000-1002    36    36      0
Verilator         all 12              6ceead5    1003-1006    48    48      0
Verilator         all 12              6c78026    1007-1019    156   154     2
Second simulator  all 12              2649ddb    1000-1001    24    24      0
Second simulator  all 12              6ceead5    1002-1003    24    24      0
Second simulator  all 12              6ceead5    1004         12    12      0
================  ==================  =========  ===========  ====  ======  ======

Of seed 1004 in the second simulator, four scenarios ran in the second part
and eight in the third, on the tree of commit 6c78026. Ten scenarios of
seed 1007 also ran in Verilator in the second part, and the twelve of seed
1014 ran twice in the third, and every repeat passed. Every scenario has thus run on 20 seeds in Verilator and on 5 in the
second simulator.

The two failures were rand_io_mix on seeds 1009 and 1015 in Verilator. Both
seeds were run again with the test runner on the RTL of commit e1ae5fc. They
fail in Verilator at cycles 1113 and 1028, as in the sweep, also with every
start value zero or drawn from another seed, and pass in the second
simulator at 20,000 cycles, where the testbench draws other I/O bursts from
the same seed. Both failed on faults of the reference model, and both
faults are fixed.

Seed 1015 failed at cycle 1028, where the home sent SNP_INV for an I/O write
to port 12 and, held back by its SNP ready, two cycles later to port 0. The
model had closed the write on the outcome of row W2 with port 12 alone and
took the late snoop for a new transaction. A multicast snoop may reach its
ports in different cycles, and an I/O write sends no answer that tells its
outcomes apart (Lisburn-HN Interface Specification, sections 7 and 8), so
the model now keeps an I/O write open while another outcome waits for a
snoop. With that fix rand_io_mix, rand_io_mix_s1001, io_read_dirty_owner
and rand_coherence passed in both simulators.

Seed 1009 failed at cycle 1113, where an I/O read of line 0x7f900 whose AR
was taken at cycle 823 returned 0xcb and 0xe6 on bytes 63 and 62. That is
the value written from port 14 at cycle 976 with byte 62 of an I/O write
over it, which was still open. The line held that value until port 11's
full write at cycle 1063, inside the read. An open I/O write may land at
any time before its B response (sections 9 and 11.3), but the model took
the values at home during the read only as recorded, without the I/O
writes open then. The model now takes them as given under the reference
model above. Both seeds
stay in the test list as rand_io_mix_s1009 and rand_io_mix_s1015.
rand_errors, with its double-bit data injections added after the sweep, was
run again on seeds 1000 to 1004 at 20,000 cycles in both simulators, and
all ten runs passed.

The RTL as shipped adds to that of commit 6c78026 two changes that keep the
built logic at the shipped sizes (the count of unlinked retried requests in
the tracker's grant and the room check of the I/O write unit, whose widths
are unchanged at 32 slots and 64 entries), and one that changes it: the
memory masters take the initialization flag of all slices, two cycles after
their own slice's. Of the sweep, only rand_io_mix was run again on it,
after the fix of seed 1009, with ``make sweep TESTS=rand_io_mix SEEDS=20
CYCLES=20000`` and two runs at a time at a load average of 15 to 23 on 8
cores. A Verilator run took 34 to 41 s of CPU time and a run of the
second simulator 48 to 98 s. The runs are given in the following table.

================  ===========  =========  ===========  ====  ======  ======
Simulator         Scenario     RTL        Seeds        Runs  Passed  Failed
================  ===========  =========  ===========  ====  ======  ======
Verilator         rand_io_mix  f48aacd    1000-1019    20    20      0
Second simulator  rand_io_mix  f48aacd    1000-1004    5     5       0
================  ===========  =========  ===========  ====  ======  ======

With the fix, env_selftest and the tests that make I/O reads passed in
both simulators on their listed seeds and cycles: rand_io_mix and its seeds
1001, 1009 and 1015, rand_reset and rand_reset_s1001, io_bursts,
io_ordering, io_outstanding, io_errors, io_page_burst, io_wrap_ring,
io_outstanding_limit, io_read_dirty_owner, ptl_write_early_io_read,
maint_held_io_read, binv_held_io_read, cc_io_ptl_dirty, cc_racing_upgrades,
cc_wb_cross_once_clean, dt_read_once, dt_read_once_reuse, dt_slc_cells,
err_mem_read, err_protocol, err_two_sf_ways,
partial_write_over_silent_owner, perr_bad_snp_state_b, perr_io_burst,
perr_once_no_data, reg_address_map, rst_first_cycle, rst_init_quiet,
rst_init_memory_quiet and sr4_mem_err_read. The other tests make no I/O
read and were not run again.

The reference home reports at the end of a run how many I/O read beats only
an open I/O write landed over a past value explains. Run with that count
on the same RTL, rand_io_mix_s1009 gave one such beat in Verilator, and
rand_io_mix, rand_io_mix_s1001, rand_io_mix_s1015, io_bursts and
io_read_dirty_owner gave none in either simulator, nor did
rand_io_mix_s1009 in the second simulator. The seeds of the sweep ran before
the count was added.

On the RTL that changed the SLC data array's latency, holds new requests in
the tracker's request stage and reports data array room per bank,
rand_io_mix_s1009 failed in Verilator at cycle 1192 on line 0x7f900. Two
I/O writes of the line were open: burst 8 (AWID 0, AW at cycle 600, B at
1269) and burst 11 (AWID 3, AW at 815, B at 1272, byte 31 only). The home
served one I/O write line after port 1's RD_SHARED, with SNP_INV_DATA to
port 1 at cycle 1127 (row W4), and then port 9's RD_SHARED accepted at
cycle 1084 (row R1), which returned port 10's value with byte 31 of burst 11.
That order is legal, but the model had taken the I/O write act as burst 8,
the first open write, and refused the value. The model now keeps every open
write that fits the act, as given under the reference model above. With the
fix rand_io_mix and its seeds 1001, 1009 and 1015, io_read_dirty_owner and
env_selftest passed in Verilator. The second simulator was not run.

An earlier sweep ran on the RTL of commit df00fcb (tree a2fe3ca), with four
runs in parallel at a load average of 17 to 30, on seeds 1000 and 1001 in
Verilator and seed 1000 in the second simulator. rand_io_mix and rand_reset
failed in Verilator on seed 1001, and every other run passed. Both failures
came from faults of the reference model, which handled a retried eviction
against the ordering rules of the interface specification, and both were
fixed. rand_io_mix with seed 1001 had also failed once in the second
simulator on read data. Run again on the RTL of commit fdfee81 with
``+trace_line``, it showed an I/O write burst (WRAP, 16 beats of 32 bytes
over eight lines) whose bytes never reached two of its lines, although its B
response was OKAY. The I/O port change of commit 2b3adc5 alone clears the
failure on that RTL, and io_wrap_ring fails when that change is taken out of
the RTL of commit 10c7470. The two seeds stay in the test list as
rand_io_mix_s1001 and rand_reset_s1001. After the fixes they passed in both
simulators, as did rand_maint_s12, rand_errors, env_selftest and the
eviction tests rand_coherence, dt_evictions, cc_wb_cross_fwd,
cc_wb_cross_once_clean and dr9_wb_reorder. The other tests were not run
again on the fixed model.

rand_maint and dt_maint were also run on seeds 1 to 20 at their listed
cycle counts, on the RTL of that time. In the second simulator all 40 runs
passed. In Verilator seeds 1 to 11 of both passed and seed 12 of
rand_maint failed on the reference model fault. After the model fixes,
seeds 12 to 20 of both passed in Verilator, run with the test runner's
command line, and seeds 1 to 11 were not run again.

=======
Targets
=======

The targets are the specification's and are measured by the tests given in
the following table. The method of each is in the interface specification,
section 14.

==============  ===========================================  ==============  =======
Test            Target                                       Make target     Status
==============  ===========================================  ==============  =======
lat_slc_hit     SLC-hit read, at most 18 cycles              ``make test``   passes
lat_forward     Forward, at most 8 cycles port to port       ``make test``   passes
bw_slc_hit      At least 3.2 DAT out beats per cycle         ``make test``   passes
bw_slc_hit_d32  The same, 32 requests outstanding            ``make test``   passes
bw_slc_hit_d64  The same, 64 requests outstanding            ``make test``   known
bw_mem_stream   36 memory reads in flight per slice          ``make test``   known
hold_bound      RETRY within 80 cycles of acceptance         ``make test``   passes
fair_one_line   First-arrival order, one retry at most       ``make test``   passes
==============  ===========================================  ==============  =======

Seed runs of the targets
------------------------

The targets of the RTL as shipped (commit a38bb6c) were run on seeds 1 to 19
and the seed of each test list line, in both simulators, with the runner of
``make test`` given a list of those seeds, three runs at a time in Verilator
and two in the second simulator, on cores shared with layouts and other
simulation runs. Each row of the following table gives 20 runs per
simulator. The two simulators gave the same figure on every seed. Every run
passed except bw_slc_hit_d64 on seed 4, which measured just under 3.2 (shown
rounded as 3.20) in both simulators. At depth 64 ten seeds measured 3.22 or
less and ten 3.23 or more.

==============  ============  =============================  ==========  ======================
Test            Listed seed   Figure                         Limit       Min, median, max
==============  ============  =============================  ==========  ======================
lat_slc_hit     201           First beat after acceptance    18 cycles   18, 18, 18
lat_forward     202           Port to port beyond the owner  8 cycles    8, 8, 8
lat_forward     202           Whole read less the owner      26 cycles   24, 24, 24
bw_slc_hit      203           Beats per cycle, depth 16      3.2         4.00, 4.00, 4.00
bw_slc_hit_d32  216           Beats per cycle, depth 32      3.2         3.97, 3.98, 3.98
bw_slc_hit_d64  217           Beats per cycle, depth 64      3.2         3.20, 3.22, 3.25
==============  ============  =============================  ==========  ======================

fair_one_line and fair_one_line_atomic found no request out of order and no
retry on any of these seeds. The RTL of commit ea8118d, before the line
bucket tables and the grant limit, gave the same figures on seeds 1 to 19
and the listed seeds in both simulators, with a median of 3.22 at depth 64.

The same runs on the RTL of commit 9abdfcc, before data array space per
bank, gave the same latencies, 3.99 to 4.00 at depth 16, 3.35 to 3.51 at
depth 32 and 2.86 to 2.89 at depth 64, where every seed missed the limit.

The earlier runs below are of older RTL and are kept for the changes they
measured.

bw_slc_hit, lat_slc_hit and lat_forward were run on seeds 1 to 19 and 203 (the
seed of their test list line) with the test runner of ``make test``
(``dv/run_tests.sh``), one run per seed and simulator, two runs at a time. The
machine was shared with other work at a load average of 30 to 60, so a run of
bw_slc_hit took from under a minute to 8 minutes, and not every planned run
was made. Before is the RTL of commit 10c7470. After is the RTL of commit
e2767db, which holds new requests in the tracker's request stage while 16
chain heads wait for their lookup (Lisburn-HN Microarchitecture, retry and
credit grants). The runs made are given in DAT out beats per cycle in the
following table, where a dash marks a run that was not made or was stopped
before its end. Before the change seeds 5 and 11 failed the target. Every
other run passed. The RTL before the change was not built in Verilator.

====  ========================  ================  =======================
Seed  Before, second simulator  After, Verilator  After, second simulator
====  ========================  ================  =======================
1     4.00                      4.00              4.00
2     3.36                      4.00              4.00
3     3.86                      4.00              4.00
4     3.98                      4.00              4.00
5     FAIL 2.79                 4.00              4.00
6     3.57                      4.00              4.00
7     3.26                      4.00              4.00
8     3.25                      4.00              4.00
9     3.38                      4.00              4.00
10    --                        4.00              4.00
11    FAIL 2.76                 4.00              4.00
12    --                        4.00              4.00
13    --                        4.00              4.00
14    --                        4.00              4.00
15    --                        4.00              4.00
16    --                        4.00              4.00
17    --                        4.00              4.00
18    --                        4.00              4.00
19    --                        4.00              4.00
203   3.38                      4.00              4.00
====  ========================  ================  =======================

Before the change the runs made in the second simulator measured 2.76 to 4.00
(median 3.38, seeds 1 to 9, 11 and 203). After it, every run measured 4.00
in Verilator (seeds 1 to 19 and 203) and 4.00 in the second simulator (seeds 1
to 19 and 203), so the minimum, median and maximum are all 4.00.

The spread before the change was traced with a copy of the testbench that
counted, per slice and in the second simulator only, the DAT out beats, the
pipeline passes and their replays, the REQ messages taken and refused, and
the tracker's entries in each phase. The copy is not kept. With seeds 7 and
203, three slices sent a beat and took one pass and one REQ message in every
cycle of the window. The fourth, slice 3 in both runs, sent 0.38 beats per
cycle. Both of its retry FIFOs were non-empty in almost every cycle, so every
new request was retried, and the slice sent a RETRY and a CRD_GRANT and took
a resend for each request, while 44 of its 64 entries were free on average.
Its classes had entered retry at the start of the traffic, when each
requester issued its first 16 reads at once and each slice received about 64
reads for 50 general entries. With seed 1 every slice left retry and the run
measured 4.00. No SF victim was chosen in any of these runs, because every
line of the test has an SF set of its own, so the pipeline's victim LFSR plays
no part. Lookups replayed for lack of data array space were under 1% of the
passes of every slice, and no slice's DAT out was held by the fabric.

After the change no run in the table retried a request, as counted by the
reference model.

lat_slc_hit and lat_forward were run after the change only, lat_slc_hit on
seeds 1 to 19 and 203 in Verilator and 1 to 19 and 203 in the second
simulator, and lat_forward on seeds 1 to 19 and 203 in Verilator and 1 to 19
and 203 in the second simulator. The worst figure of each over those seeds is
given in the following table. Each run passed.

===========  =============================  =========  ====================  =======================
Test         Figure                         Limit      Worst, Verilator      Worst, second simulator
===========  =============================  =========  ====================  =======================
lat_slc_hit  First beat after acceptance    18 cycles  17 cycles (20 seeds)  17 cycles (20 seeds)
lat_forward  Port to port beyond the owner  8 cycles   8 cycles (20 seeds)   8 cycles (20 seeds)
lat_forward  Whole read less the owner      26 cycles  24 cycles (20 seeds)  24 cycles (20 seeds)
===========  =============================  =========  ====================  =======================

fair_one_line and fair_one_line_atomic were run on seeds 1 to 19 in both
simulators on the RTL of commit 6ceead5, with the runner of ``make test``
given a list of those seeds, two runs at a time beside the seed sweep. All 76
runs passed. In every run the sixteen requests to the one line received
their first data beat in the order in which they were first accepted, and
none was retried, against a limit of one retry.

On the RTL of commit 2649ddb, which adds the timing changes of
the full top and the completion pass's lookup state to the RTL above, the
three tests were run again in the second simulator only, with ``make test``'s
runner beside the final CI run. lat_slc_hit measured 17 cycles and
lat_forward 8 cycles port to port and 24 cycles whole on each of seeds 1 to
19 and their listed seed. bw_slc_hit measured 4.00 on each of seeds 1 to 12,
with no retry, and the runs of seeds 13 to 19 and 203 were stopped to free
the machine for the CI run. Every run made passed.

After the change, smoke_read, dt_reads, dr2_fair_background, rand_coherence,
rand_same_set, rand_tracker_full, fair_one_line and fair_one_line_atomic passed
in both simulators on their listed seeds. The tracker and trkpipe unit tests
passed in the second simulator and were not run in Verilator. The four formal
jobs that read the request stage (lhn_trk_chain, lhn_trk_chain_claim,
lhn_trk_life and lhn_trk_link) passed. The first run of rand_tracker_full in
the second simulator reached the 900 s limit after 45 s of CPU time on the
loaded machine, and it passed when run again with a limit of 2,700 s. The rest
of ``make test``, ``make coverage`` and ``make mutants`` were not run on this
RTL.

On the RTL of commit 2649ddb the three tests were also run in
Verilator, with the runner of ``make test`` given a list of the seeds, one to
three runs at a time beside the seed sweep. The seeds and figures are given in the following table.
Every run passed. Every bw_slc_hit run measured 4.00 with no retry counted
by the reference model, so its minimum, median and maximum are all 4.00.

===========  =========================  =========================  ============
Test         Seeds                      Figure                     Worst
===========  =========================  =========================  ============
lat_slc_hit  1 to 19, 201 and 203       First beat after accept    17 cycles
lat_forward  1 to 19, 202 and 203       Port to port beyond owner  8 cycles
lat_forward  1 to 19, 202 and 203       Whole read less the owner  24 cycles
bw_slc_hit   1 to 19 and 203            DAT out beats per cycle    4.00 (min)
===========  =========================  =========================  ============


Throughput under load
---------------------

The tests of the following table load the home beyond the single figure of
bw_slc_hit. Each prints, per slice, the DAT out beats per cycle (counted by
the slice in the beat's htid), the REQ messages taken per cycle, and the
RETRY and CRD_GRANT messages sent on RSP out of the requester ports by the
slice and class that they name, within its window and over the whole run.
The depth of the bw_slc_hit runs is set by ``+depth=``, 16 by default.

==================  ===========================================  ======================================  ================
Test                Load                                         Figure                                  Limit
==================  ===========================================  ======================================  ================
bw_slc_hit          As in section 14 of the interface            DAT out beats per cycle, all ports      At least 3.2
                    specification, but 16 requests outstanding
                    per requester
bw_slc_hit_d32      The same, 32 outstanding                     DAT out beats per cycle, all ports      At least 3.2
bw_slc_hit_d64      The same, 64 outstanding (every txn_id, as   DAT out beats per cycle, all ports      At least 3.2
                    section 14 has it)
bw_mem_stream       Reads of lines no cache holds, 16            Memory reads in flight at each slice's  At least 36
                    outstanding per requester, each line           memory master, mean over the window     per slice
                    evicted with EVICT once read
bw_mem_stream_d16   Random reads and evictions of 80 own lines   Memory reads in flight per slice, mean  At least 24.6,
                    per requester, 16 RD_SHARED outstanding,     over the window, DAT out beats per      at least 2.66,
                    resends behind new requests                  cycle, and the longest run of cycles    at most 499
                                                                 in which a slice and class have a       cycles
                                                                 retried request waiting
bw_mem_stream_d32   The same, 32 outstanding                     The same                                The same
bw_mem_stream_d64   The same, 64 outstanding                     The same                                The same
hold_bound          One read at a time into each slice until     Cycles from acceptance at the port to   At most 80
                    its GENERAL class is full                    the RETRY of the first read not taken
==================  ===========================================  ======================================  ================

The throughput target does not depend on the number of requests that a
requester keeps outstanding, so the three bw_slc_hit runs share its limit.
Each requester of a bw_slc_hit run owns half as many lines again as its
depth. In bw_mem_stream each requester reads its own run of consecutive
lines, which the slice hash spreads over the four slices, and the memory
answers every read 72 cycles (150 ns at 480 MHz) after its AR with every
ready high. A read is in flight from the cycle after its AR is accepted to
the cycle in which its last R beat is accepted. Steady state is the window
of 4,000 cycles that begins 2,000 cycles after the first request, and the
limit is the 36 lines in flight that the 64 tracker entries of a slice must
cover to hide a 150 ns memory round trip (Lisburn-HN requirements).

The bw_mem_stream lines of depth 16, 32 and 64 (``+own_lines=80``) give
every requester 80 lines at random addresses, 20 in each slice, that no
other requester uses. In every cycle each requester picks two of its lines
at random. It sends EVICT for a line held in E, and RD_SHARED for a line
not held while fewer than its depth of RD_SHARED are outstanding. Its
resends wait behind its earlier new requests on its REQ link, which
obligation 6 allows, and the memory answers each read 70 to 74 cycles after
its AR with every ready high. The window is 2,500 cycles long and begins
800 cycles after the first request (5,000 cycles for
bw_mem_stream_d64_settled, the same run at depth 64 once its load has
settled). The limit of 24.6 reads in flight is
the figure of the sequential run. A slice passes a streamed line three
times at one pass per cycle, so 8/3 beats per cycle is the ceiling, and the
limit of 2.66 is that figure rounded down to two decimals, because the
window's edges cut lines. A class in retry must leave it once its waiting requests
have been granted (interface specification, section 6.2). The requests of
a slice and class that wait are counted as its RETRY less its CRD_GRANT
seen at the ports, and every slice and class must have a cycle with none
waiting in every span of 500 cycles of the window.

hold_bound fills each slice with reads that the memory answers 4,000 cycles
after their AR, issuing the next read of a slice only once the slice has
taken the AR of the one before, so that no other request to the slice is
ahead of it. The first read that the slice does not take is held and
retried. With RSP out ready at every port, its RETRY must be valid no later
than 80 cycles after its port accepted it (interface specification, section
6.2). That bound is given for a hold of the full 64 cycles, and the test
holds a shorter hold to it too. The EVICT class and the hold while 16
transactions wait for their first lookup are not tried.

Results under load
------------------

The runs on the RTL of commit 141127c are given in the following table.
Each test ran on its listed seed with ``make test`` in both simulators, and
on seeds 1 to 5 in Verilator with the runner of ``make test``
(``dv/run_tests.sh``) given a list of those seeds. The two simulators gave
the same figures on the listed seeds. The figures of bw_mem_stream are the
24 slice means of its six runs.

==============  ========  =========================  =====  ======  =====  ========
Test            Seeds     Figure                     Least  Median  Most   Verdict
==============  ========  =========================  =====  ======  =====  ========
bw_slc_hit      203, 1-5  DAT out beats per cycle    4.00   4.00    4.00   passes
bw_slc_hit_d32  216, 1-5  DAT out beats per cycle    3.34   3.42    3.47   passes
bw_slc_hit_d64  217, 1-5  DAT out beats per cycle    2.85   2.86    2.88   fails
bw_mem_stream   218, 1-5  Memory reads in flight     14.1   14.5    16.1   fails
bw_mem_stream   218, 1-5  DAT out beats per cycle    1.55   1.58    1.68   --
hold_bound      219, 1-5  Cycles to the RETRY        10     10      10     passes
==============  ========  =========================  =====  ======  =====  ========

No bw_slc_hit run sent a RETRY or a CRD_GRANT at any depth. The deeper runs
lose throughput evenly over the slices (0.80 to 0.88 beats per cycle per
slice at depth 32, 0.71 to 0.72 at depth 64), and each slice takes as many
REQ messages per cycle as it sends beats, against 1.00 of each at depth 16.
In bw_mem_stream two or three slices of every run were in retry for the
whole window, each sending 760 to 830 GENERAL and 790 to 885 EVICT RETRY
messages and 760 to 850 GENERAL and 520 to 700 EVICT CRD_GRANT messages in
its 4,000 cycles, so that it took 0.74 to 0.77 REQ messages per cycle for
0.39 to 0.43 beats. The other slices sent none, yet kept only 14.1 to 15.0
reads in flight, because the requesters' 16 reads were mostly waiting on the
slices in retry. Over the whole run the six runs sent 5,288 to 7,163 RETRY
and 4,404 to 6,383 CRD_GRANT messages. hold_bound found 50 GENERAL entries
in every slice, and the 51st read was retried 10 cycles after acceptance
with no hold, which is within the bound.

The same tests, with fair_one_line and fair_one_line_atomic, were run in
the same way on the RTL of commit e1ec8a5, which holds a new request for a
full class in the request stage (interface specification, section 6.2).
The figures are given in the following table. On this RTL seeds 1 to 5 were
also run in the second simulator, and the two simulators gave the same
figures on every seed run in both.

==============  ========  =========================  =====  ======  =====  ========
Test            Seeds     Figure                     Least  Median  Most   Verdict
==============  ========  =========================  =====  ======  =====  ========
bw_slc_hit      203, 1-5  DAT out beats per cycle    4.00   4.00    4.00   passes
bw_slc_hit_d32  216, 1-5  DAT out beats per cycle    3.34   3.42    3.47   passes
bw_slc_hit_d64  217, 1-5  DAT out beats per cycle    2.85   2.86    2.88   fails
bw_mem_stream   218, 1-5  Memory reads in flight     24.6   24.7    24.8   fails
bw_mem_stream   218, 1-5  DAT out beats per cycle    2.67   2.67    2.67   --
hold_bound      219, 1-5  Cycles to the RETRY        12     12      12     passes
==============  ========  =========================  =====  ======  =====  ========

fair_one_line and fair_one_line_atomic passed on seeds 204, 205 and 1 to 5,
with the sixteen requests completed in first-arrival order and none
retried. The bw_slc_hit runs gave the figures of the earlier RTL at every
depth, again with no RETRY. No slice of bw_mem_stream was in retry in the
window. Each run sent 115 to 124 RETRY and as many CRD_GRANT messages, all
in the first cycles of its traffic, and every slice then took 0.67 REQ
messages and sent 0.67 beats per cycle. With 32 and 64 reads outstanding
per requester (``+depth=``, second simulator, seed 218 only) the slices
kept 24.8 to 24.9 and 26.5 to 26.7 reads in flight, so the shortfall is in
the home, not in the requesters. hold_bound's reads were retried 12 cycles
after acceptance.

The bw_mem_stream lines of depth 16, 32 and 64 were run on their listed
seeds with ``make test`` in both simulators, which gave the same figures, on
the RTL of commit 829f67f, before the line bucket hash was folded above the
slice bits and the grants of a class were limited to 16, and on the RTL of
commit e697c4c. They are given in the following table, with the
range over the four slices where a figure is per slice. Longest run is the
longest run of window cycles in which a slice and class had a retried
request waiting.

=========================  =======  ====  ===============  =====  ===========  ======  =======
Test                       RTL      Seed  Reads in flight  Beats  Longest run  RETRY   Verdict
=========================  =======  ====  ===============  =====  ===========  ======  =======
bw_mem_stream_d16          829f67f  222   25.0 to 25.5     2.66   0            96      fails
bw_mem_stream_d32          829f67f  223   13.6 to 14.6     1.49   2,500        1,892   fails
bw_mem_stream_d64          829f67f  224   18.6 to 19.5     2.03   2,500        3,152   fails
bw_mem_stream_d16          e697c4c  222   25.1 to 25.4     2.67   0            69      passes
bw_mem_stream_d32          e697c4c  223   25.1 to 25.7     2.68   0            153     passes
bw_mem_stream_d64          e697c4c  224   24.1 to 25.1     2.50   258 to 300   158     fails
bw_mem_stream_d64_settled  e697c4c  226   25.1 to 25.8     2.68   0            169     passes
=========================  =======  ====  ===============  =====  ===========  ======  =======

The ``.ci/run`` of commit 67167a8, whose RTL is that shipped (a38bb6c),
gave the same reads in flight, beats and longest runs as e697c4c at every
depth in both simulators. Its RETRY counts were not read.

On the RTL of commit 829f67f the GENERAL class of every slice was in retry
for the whole window at depths 32 and 64, with up to 78 (depth 32) and 191
(depth 64) retried requests waiting, and the EVICT class was never retried.
The 1.49 and 2.03 beats per cycle of that RTL were measured against a limit
of 2.67 rounded to two decimals, which the depth 16 run missed by its
rounding only. On the RTL as shipped bw_mem_stream_d64 misses its limits in
the window of the stated conditions, because the requesters' load swings
for about 4,000 cycles after they start at depth 64, and
bw_mem_stream_d64_settled, whose window starts 5,000 cycles after the first
request, meets them (Lisburn-HN Known Issues).

The two failing tests were traced on the RTL of commit e1ec8a5 with
``make test`` in Verilator (bw_slc_hit_d64 on seed 217, bw_mem_stream on
seed 218, and bw_slc_hit on seed 203 for comparison). A probe module bound
into a copy of the testbench counted, per slice and cycle, the REQ messages
taken and held, the pipeline passes by kind, the replays by wake cause, the
chain heads waiting for their lookup and the data array's space. The
slices gave the same counts within 0.01, and the figures of slice 0 over
the 2,000 cycles up to cycle 8,000 are given in the following table.

==============  =========  ========  =======  =======  ==========  =======  =======
Test            REQ taken  REQ held  Read     EVICT    Completion  Replays  No data
                                     lookups  lookups  passes               space
==============  =========  ========  =======  =======  ==========  =======  =======
bw_slc_hit      1.00       0.00      0.50     0.50     0.00        0.00     0.00
bw_slc_hit_d64  0.72       0.28      0.62     0.38     0.00        0.28     0.29
bw_mem_stream   0.67       0.33      0.33     0.33     0.33        0.00     --
==============  =========  ========  =======  =======  ==========  =======  =======

The last column is the share of cycles in which the data array advertised no
space, which was not counted in bw_mem_stream. The pipeline issued a pass in
every cycle in all three tests, and 15 heads on average waited for their
lookup, so in the two failing tests the request stage held a new request for
the lookup backlog in every cycle in which it took none. Every replay of
bw_slc_hit_d64 waited for data array space, which the array advertises only
while each of its four banks holds at most two queued lines. Each bank was
over that limit in 6% to 8% of cycles, and the array's DAT out never
stalled. In bw_mem_stream each line takes three passes, the read's lookup
and completion pass and the EVICT's lookup (Lisburn-HN Known Issues, item
21). A replay for data array space that waited for a read to leave the array
after its result, instead of returning to the lookup at once, was tried on a
copy of the RTL and gave 2.89 beats per cycle on seed 217, within the spread
of the table above, so it was not kept. Space advertised per bank,
tried on a copy of the RTL and the testbench in the same way, gave 2.98
beats per cycle in bw_slc_hit_d64 (seed 217), 3.84 in bw_slc_hit_d32 (seed
216), 4.00 in bw_slc_hit (seed 203) and 24.65 reads in flight in slice 0 of
bw_mem_stream (seed 218), with 0.26 passes per cycle still replayed in
bw_slc_hit_d64.
=======
The SLC-hit runs were repeated on the RTL of commit 939e19b, in which the
data array advertises space per bank and only a read to a bank without
space is replayed. Each ran with ``make test`` on its listed seed in both
simulators, and bw_slc_hit_d64 also on seeds 1 to 3 in both, with the
runner of ``make test`` given a list of those seeds. The two simulators
gave the same figures on every seed. The figures are given in the
following table.

==============  ===========  =========================  =====  ======  =====  ========
Test            Seeds        Figure                     Least  Median  Most   Verdict
==============  ===========  =========================  =====  ======  =====  ========
bw_slc_hit      203          DAT out beats per cycle    4.00   4.00    4.00   passes
bw_slc_hit_d32  216          DAT out beats per cycle    3.97   3.97    3.97   passes
bw_slc_hit_d64  217, 1-3     DAT out beats per cycle    3.20   3.22    3.23   passes
==============  ===========  =========================  =====  ======  =====  ========

No run sent a RETRY or a CRD_GRANT. At depth 64 every slice sent 0.80 to
0.81 beats per cycle. The RTL before the change (commit b312252) measured
2.86 in the second simulator on seed 217, as before. bw_slc_hit_d64 meets
its target with almost no margin (Lisburn-HN Known Issues, item 22).

============
Cover points
============

Each bin of a cover point is one SVA ``cover property`` in a cover module of
``dv/cover``. The module is bound into the unit whose signals it reads, so
the bins are compiled into the top-level testbench and into no unit
testbench. A bin that reads a request's outcome samples it when the pass that
decided it leaves the pipeline without a replay. Verilator's user coverage
writes the bins into the same data as line and branch coverage, and ``make
coverage`` fails when a bin has never been hit in any slice or port. The
cover points and their bins are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 16 64 20

   * - Cover point
     - Bins
     - Cover module
   * - Outcome cell
     - Every row of the outcome tables (R1 to R10, U1 to U5, E1 to E7, W1 to
       W6, A1 to A4, O1 to O3, B1 to B3, C1 to C3, I1 to I3). Rows R1, R2,
       R5, R6, W1, W2, W5, A1 and O1 are crossed with SLC miss, hit clean
       and hit dirty, E1 with SLC hit and miss, C1 and I1 with a dirty SLC
       copy and without, and W6 with each SF state.
     - lhn_pipe_cover
   * - Snoop answer
     - The answer of the snooped owner or holder for each row of the snoop
       table that the home can tell apart (new state and data), and each
       snoop answered without data
     - lhn_snoop_cover
   * - Retry
     - RETRY and CRD_GRANT per class, a resend, a resend that is linked at
       once and one that is parked, a new request retried behind retried
       requests while an entry is free, an EVICT request allocated to a
       general entry, a CRD_GRANT of class EVICT on a general entry, both
       classes ready to be granted in one cycle
     - lhn_top_cover, lhn_trk_alloc_cover, lhn_trk_grant_cover
   * - SF way
     - Invalid way taken, victim back-invalidated (rows B1 to B3), claim
     - lhn_pipe_cover
   * - SLC way
     - Hit, invalid way taken, clean victim, dirty victim, no way so
       written to memory
     - lhn_pipe_cover
   * - Crossings
     - A snoop of each opcode to a port with an eviction of the line
       outstanding, two UPGRADE requests for one line in one cycle and in
       adjacent cycles, stale eviction (row E5)
     - lhn_top_cover, lhn_pipe_cover
   * - Buffers full
     - Each tracker pool full, write-back buffer full, write table full, 64
       memory reads outstanding on a slice, as many memory reads
       outstanding as there are general entries, data array queue full
     - lhn_trk_alloc_cover, lhn_pipe_cover, lhn_mem_wr_cover, lhn_top_cover
   * - Errors
     - Every protocol cause, every error class, memory read and write
       answered SLVERR and DECERR, poisoned data read by a requester,
       poisoned beat written, I/O read and write answered SLVERR
     - lhn_cfg_ras_cover, lhn_top_cover
   * - Registers
     - Every register read and written, the counter arrays read and
       written, each capture field read, each PSLVERR case, a class event
       in the cycle that clears its status bit
     - lhn_cfg_ras_cover
   * - I/O bursts
     - Burst type crossed with size, an INCR burst within one line and one
       over 64 lines, full, partial and empty lines of a write
     - lhn_top_cover, lhn_io_write_cover
   * - Maintenance
     - CLEAN, CLEAN_INV and FLUSH, empty range, the line at the base and
       the line below the limit, tracker passes during the walk
     - lhn_maint_walk_cover
   * - Reset
     - Reset during initialization, under traffic, APB access in the first
       cycle after reset
     - lhn_top_cover

Only the general entries read memory, and the read ID is the tracker entry,
so at most 50 reads can be outstanding on a slice. The bin of 64 reads can
therefore never be hit and is excluded, and the bin of 50 reads stands for a
full read path.

=============
Formal proofs
=============

The formal jobs in ``dv/formal`` are run by SymbiYosys at small sizes on the
units whose rules simulation misses most easily. ``make formal`` runs every
job and fails on any result other than a full proof, so an undecided or
crashed job fails. It runs in CI.

Each property is written twice in the unit's bound checker module. The
formal front end takes only immediate assertions and clocked assertions of
one expression, so that form is proved, and the same rule is also written as
concurrent SVA for simulation. The concurrent assertions are compiled out
when ``FORMAL`` is defined. A harness per job in ``dv/formal`` starts the
unit from reset and adds the assumptions on its inputs. Where a property
needs the other end of a link, it is placed in the harness.

The jobs are given in the following table, with their results and the
process time that SymbiYosys reported for each in one run of ``make
formal``. That run had two jobs at once on a machine shared with other
work, and took 19 minutes 14 seconds of wall-clock time and 4 minutes 58
seconds of CPU time in all, so on 2 free cores it needs about 2.5 minutes.
An earlier run of the first eight jobs on one free core took 2 minutes 8
seconds. The three tracker jobs from lhn_trk_chain on were added later and
timed in a run of their own, two at a time, which took 51 seconds of
wall-clock time. The jobs lhn_fab_req_switch, lhn_fab_snp_switch and
lhn_io_write were added later and timed in runs of their own, two or three at
a time, at a load average near 35 on 8 cores. They took 59, 59 and 35
seconds of wall-clock time. A later run of ``make formal`` on the RTL as
committed, three jobs at once on that machine, passed all 16 jobs in about
12 minutes of wall-clock time, the three new jobs taking 22, 25 and 10 s of
process time. The times vary by about a third from run to run. The
lhn_trk_chain_mixed and lhn_trk_bucket jobs and the invariants of the chain
harness were added later. A run of ``make formal`` with them, three jobs at
once at a load average near 30 on 8 cores, passed all 18 jobs in 9 minutes 40
seconds of wall-clock time and 473 s of process time. The times of the five
chain, lifetime and bucket jobs in the table are from that run. The shared
reference queue of the fabric checkers and the move of the REQ switch job to
induction were made apart from them. A run of ``make formal`` on the RTL of commit 5c018b9,
two jobs at once at a load average near 37 on 8 cores, passed all 16 jobs
in 14 minutes 9 seconds of wall-clock time and 7 minutes 45 seconds of CPU
time. The four fabric rows of the table give that run's times. The I/O write job was moved to k-induction apart from these too, and a run of
``make formal`` with it, two jobs at once (``FORMAL_PARALLEL=2``) at a load
average near 30 on 8 cores, passed all 16 jobs in 17 minutes 46 seconds of
wall-clock time and 7 minutes 34 seconds of CPU time. The I/O write job took
43 s of process time and 2 minutes 53 seconds of wall-clock time there.
The successor rule of the chain checker was added to the three chain jobs
later. The four chain and lifetime jobs were run alone, two at once at a
load average near 17 on 8 cores, once on the RTL of commit d2b07e6 with
the rule and once on that of commit 141127c without it. They took 9, 11, 5
and 6 s of process time with the rule and 9, 10, 5 and 7 s without it, and
34.6 s of CPU time in all both times, so the rule added no time that these
runs resolve.

.. list-table::
   :header-rows: 1
   :widths: 16 18 42 12 12

   * - Job
     - Size
     - Proved
     - Engine
     - Result
   * - lhn_fifo
     - 3 bits by 4 entries, direct and registered output
     - The head always matches a reference queue, so no entry is lost,
       repeated or reordered. The count matches the pushes and pops, and
       ready and valid follow the flags.
     - abc pdr, unbounded
     - proved in 4 s
   * - lhn_age_arb
     - 4 slots
     - The grant is one-hot, lies within the requests, exists whenever a slot
       requests and goes to the oldest request by a reference age rank. A
       request waits at most 3 cycles (N - 1) when requests are held until
       granted and a granted slot requests again only after its next
       allocation.
     - abc pdr, unbounded
     - proved in 1 s
   * - lhn_port_credit
     - 4 credits
     - Nothing is owed before the initial return, and at most the credit
       count is owed. With the requester's credits and the occupied buffers
       modelled, their sum never passes the credit count, and it equals the
       count again within 5 cycles (credits plus one) of the last buffer
       freed, so no credit is lost or duplicated.
     - abc pdr, unbounded
     - proved in under 1 s
   * - lhn_fab_in_switch
     - 3 sources, 4 slices, 2-bit messages
     - Each slice output carries exactly the messages taken for that slice,
       in the order taken, so none is lost, repeated or reordered and each
       source keeps its own order per slice. At most one message is taken
       per slice and cycle. A head waits at most 2 cycles (sources minus one)
       in which its slice's output register was free in the cycle before.
       Sources hold a head, unchanged, until it is taken.
     - abc pdr, unbounded
     - proved in 2 s
   * - lhn_fab_out_switch
     - 4 slices of which 2 send, 2 ports, queues of 3 with a window of 2,
       1-bit messages
     - Each port receives each slice's messages to it in the order the slice
       sent them, none lost or repeated. Each slice queue holds, per port,
       exactly the entries pushed and not yet taken. A slice that offers a
       message to a port is taken within 3 cycles (slices minus one) in
       which the port's output register was free in the cycle before.
       Slices hold a message until it is taken and name existing ports.
     - abc pdr, unbounded
     - proved in 90 s
   * - lhn_fab_req_switch
     - 3 ports (17 as shipped), 2 slices (4 as shipped), stamps within a
       window of 16
     - Each port's head register holds that port's oldest request to the
       slice not yet taken, at most one valid head is taken per cycle, and
       the slice's output register carries the heads taken in the order
       taken. So every request accepted leaves once, to the slice it hashes
       to, and a port's requests to one slice leave in acceptance order. The
       head taken is never younger than another registered head. A head
       that no later request ranks ahead of is taken within 4 cycles
       (2 (ports - 1)) in which its slice's output register has room. Ports
       hold a head, unchanged, until it is taken.
     - smtbmc with Yices, k-induction of depth 8
     - proved in 29 s
   * - lhn_fab_snp_switch
     - 3 ports (16 as shipped), 2 slices (4 as shipped), slice queues of 2
     - Each slice's head is its oldest snoop not yet retired. A head sends
       exactly one copy to each port of its target vector and none to any
       other port, and retires only when every copy has gone. Each port's
       output carries the copies in the order sent. A copy waits at most 1
       cycle (slices - 1) in which its port's output register has room.
       Target vectors are free, the empty one included.
     - abc pdr, unbounded
     - proved in 26 s
   * - lhn_trk_grant
     - 64 entries with free phases, retry FIFOs of 3, reservation queues
       of 2
     - Each CRD_GRANT goes to the oldest retried request of its class whose
       RETRY has left, so every retried request is granted exactly once and
       in first-retry order. The reserved entry is free and of the class's
       pool, and a general entry goes to an eviction only while no general
       request waits. Reservations reach the link head in grant order, and a
       class's reservation queue takes a grant exactly while its reference
       count of unlinked grants is below the queue's depth. A
       class is held back in at most 3 cycles in which it could be granted
       (one to load its FIFO head from RAM, one for a grant to the other
       class, one for an entry taken by a held request in its turn), and a
       retried request with k requests of its class ahead is
       granted within 3(k + 1) such cycles, the bound stated in the
       interface specification (Retry and credit grants). The retried-line
       checks are left to lhn_trk_bucket.
     - abc pdr, unbounded
     - proved in 93 s
   * - lhn_trk_link
     - The linking stage with the grant job's FIFO sizes, 64 entries with
       free state
     - The linking stage removes at most one reservation per cycle, and
       only from a class whose link head is valid, which the grant job
       assumes and the retried-line counter relies on. The grant's other
       checks are removed from this job.
     - abc pdr, unbounded
     - proved in 54 s
   * - lhn_trk_bucket
     - The grant job's FIFO sizes, two tables of 4 buckets (two of 256 as
       shipped), lines of 4 bits
     - While a retried request has not linked, a newcomer to its line reads
       the line as pending. Every bucket that is not full counts exactly the
       unlinked retried requests of its lines, and the unit's total of them
       equals the reference's.
     - smtbmc bitwuzla, k-induction of depth 2
     - proved in 76 s
   * - lhn_trk_issue
     - 4 of 64 entries in use, lines over 8 sets in 4 banks
     - A pass is never presented to a set held by a pass presented in the
       three cycles before (P1 to P3), nor to the bank that the pass
       presented three cycles before writes in P4. At most one pass is
       issued per cycle. The age arbiter is replaced by a free grant within
       its proved rules (one-hot, among the requests, present whenever a
       slot requests), so the rule holds for any such pick.
     - abc pdr, unbounded
     - proved in 4 s
   * - lhn_trk_chain
     - The allocator with 2 of 64 entries in use (general entries 0 and 1),
       lines of 1 bit
     - An entry leads or leaves its line's chain only when no entry linked
       earlier on the line remains, so requests to one line leave the chain
       in arrival order, and no two entries of one line are active (in a
       pass or looked up) at once. A linked entry is its line's head 1 cycle
       after the last entry ahead of it is released.
     - abc pdr, unbounded
     - proved in 16 s
   * - lhn_trk_chain_claim
     - As lhn_trk_chain, with general entry 0 and back-invalidation entry 58
     - The same rules with claims, which go behind the entries of their
       line that have looked up and ahead of the rest.
     - abc pdr, unbounded
     - proved in 17 s
   * - lhn_trk_chain_mixed
     - The allocator with 3 of 64 entries in use (general entries 0 and 1
       and back-invalidation entry 58), lines of 1 bit
     - The rules of lhn_trk_chain and lhn_trk_chain_claim with two requests
       and a claim on one line, and the entry lifetime of lhn_trk_life.
     - smtbmc yices, k-induction of depth 2
     - proved in 9 s
   * - lhn_trk_life
     - The allocator with 3 of 64 entries in use (entries 0 and 1 and
       back-invalidation entry 58), lines of 1 bit
     - An entry is taken only after the release of its last allocation, and
       it is busy exactly from its take to its release, so every entry
       allocated is freed once.
     - abc pdr, unbounded
     - proved in 11 s
   * - lhn_pipe_decide
     - The P3 decision as shipped (16 SF ways, 16 requesters), lookup and
       completion passes
     - A pass that grants E or M sends an invalidating snoop (INV,
       INV_DATA or FWD_UNIQUE) to every other holder in the SF entry. Every
       SF entry written keeps one owner at most: S has holders and no
       owner, O has its owner among the holders, and U has its owner as the
       only holder. The arrays' valid entries are assumed to keep the same
       rules, with one hit way at most, requester opcodes come from
       requester ports, and a completion pass that follows a holder's answer
       finds an owned entry, as the tracker holds the line between the two
       passes.
     - abc pdr, unbounded
     - proved in 3 s
   * - lhn_snoop
     - 2 entries (64 as shipped), 16 requesters, answers, data beats and
       fabric ready free
     - Each target of a request receives one message, every answer is
       counted once and only from a target, and an entry is reported done
       only after one message to and one counted answer from each of its
       targets. The pipeline sends an entry one request at a time, with
       disjoint target vectors.
     - abc pdr, unbounded
     - proved in 76 s
   * - lhn_io_write
     - 4 writes (64 as shipped), 4 line slots (32 as shipped), AWIDs of 1
       bit, increasing bursts of 1 to 4 full beats in the first 4 lines
     - A line of a write issues only when every older write with its AWID
       is complete, both in the write table and by the line slots, and a
       B response is offered only for the oldest write and only once it is
       complete. A write counts as complete only once all its data is in and
       every one of its lines is answered, and B responses leave in
       acceptance order. The home answers only lines it has taken, each
       once, and each beat writes all its lanes or none.
     - smtbmc bitwuzla, k-induction of depth 2, unbounded
     - proved in 43 s

Each proof starts from reset and takes its inputs free within the stated
assumptions. The RSP and DAT inbound classes use ``lhn_fab_in_switch``, and
the RSP and DAT outbound classes use ``lhn_fab_out_switch``, so these two
jobs cover four of the fabric's six classes. The REQ switch and the snoop
multicast have jobs of their own, which cover the other two. The checkers of
all four switches take their reference queues from one module,
``lhn_ref_queue``, a count and an array of entries that shifts on a pop.

The REQ switch job compares requests by their stamps, the only field its
harness leaves free. Its script names the compared bits in a macro
(``LHN_REQ_KEY_MASK``), which the bound checker reads. Without the macro,
as in simulation, the checker compares whole requests. The fields held
constant would otherwise keep registers with free initial values in the
proof. With whole requests compared, pdr had not decided the REQ switch's
order after 5 minutes on the loaded machine, where it was stopped.

The REQ switch job proves its wait bound by k-induction, with smtbmc and
Yices to a depth of 8. A head that no later request ranks ahead of is
taken within 2 (ports - 1) cycles in which its slice's output register has
room (``a_wait_bound``). The bound holds for any stamps, because a request
taken at another port that ranks ahead of a waiting head restarts the head's
count. In the system, stamps are acceptance cycles, so only requests
accepted before the head can restart it.

The bound alone is not inductive, so the job proves further invariants as
assertions and assumes none on the unit's state. The checker asserts that a
head's count plus the requests queued at other ports that rank ahead of it
never passes the bound (``a_wait_ahead``), and this also runs in
simulation. Every counted cycle takes one of those requests, and a later one
that ranks ahead restarts the count. The harness asserts, through
hierarchical names, that the valid flags and data of each head register,
output register and spare entry agree with the checker's reference queues,
and that a queued request differs from the harness's own only in its stamp
(and, at the output, its port). With these the induction passes from a
depth of 2, and without ``a_wait_ahead`` its induction step fails on
``a_wait_bound`` at a depth of 4. The job runs to a depth of 8 so that its
base case reaches the planted faults below, which then end as FAIL with a
trace from reset rather than as an undecided induction. The pdr engine had
proved the bound alone once in 122 s of process time, was still undecided
after 13 minutes in another run, and did not decide a stronger form, which
adds the requests ranked ahead of the head, within 10 minutes, so the job no
longer uses it.

The snoop multicast job proves the copies at the fabric. The answers to
those copies are collected by the snoop engine, whose job (lhn_snoop) proves
one counted answer per copy sent before an entry completes.

The I/O write job proves its rules by k-induction, because they are not
inductive on their own. The write table, line slots, descriptor queue and B
buffer can hold states that no run reaches. Without help, pdr decided
neither of the line count rules within 10 minutes at 2 writes and 2 slots,
and had not decided the B order after 15 minutes at 4 and 4. The unit's bound
checker therefore carries invariants, named ``a_inv_*``, that tie the unit's
state to the checker's reference, and the job proves them together with the
rules. They are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Invariant
     - Holds that
   * - ``a_inv_order_now``
     - The table's accept and W pointers equal the reference's counts, the
       open write count equals the writes accepted and not yet answered, and
       the B pointer lies between the oldest live write and the W pointer.
   * - ``a_inv_entries_now``
     - Every live write has the reference's AWID, line count and data flag.
       Its answered lines and the lines waiting in its slots add up to the
       lines its burst has been given so far (all of them once its data is
       in). A write whose B response has left the table is complete, and a
       write no longer live has no line waiting.
   * - ``a_inv_ring_now``
     - The slot pointers are in order and no slot that has not issued is
       answered.
   * - ``a_inv_w_engine_now``
     - The W engine's beat count matches the reference, its head burst is
       the one of the oldest write whose data is not all in, and in an
       increasing burst its address and previous line are those of its beat.
   * - ``a_inv_desc_now``, ``a_inv_stage_now``
     - The descriptor queue's RAM, pending read and stage hold the bursts of
       the writes whose data is not all in, in order, and their counts
       match the table's pointers.
   * - ``a_inv_b_buffer_now``
     - The B buffer holds the AWIDs of the writes from the oldest live one
       up to the table's B pointer, in order.
   * - ``a_inv_home_now`` (harness)
     - Every line the home holds, in the request buffer or taken, has
       issued, is in a held slot, has not been answered and is held in one
       place only.
   * - ``a_inv_bursts_now`` (harness)
     - The checker's reference holds only bursts of the kind the harness
       sends.

The checker's invariants also run in simulation, each in an immediate and a
concurrent form, so a state that breaks one shows there too. They read the
descriptor queue's RAM and stage and the B buffer through hierarchical names
in the bind, and so need the flop build of the RAM wrapper, which is the one
every simulation uses. The harness's two invariants depend on what the
harness sends, and they run in the proof only.

With the invariants the induction step holds at depth 2, and at depth 1 it
fails on ``a_inv_w_engine_now``. The bitwuzla solver proved the job in 43 s
of process time in the run of ``make formal`` described above. In single
runs with the same invariants at a load average above 20, yices took 249 s
of process time at depth 3 and was still undecided at depth 2 after 4
minutes 46 seconds of wall-clock time, and pdr was still undecided after 10
minutes. Both were stopped there.

The harness sends no write grant, so the data path to the home is outside
the job, and it sends increasing bursts of full beats only. Wrapping and
fixed bursts and partial strobes are checked in simulation only. The unit's
line strobe select is turned into a shifter whose unused positions are x,
which the job's script leaves free (``setundef -anyseq``), because the model
conversion refuses x.

The grant job assumes that the linking stage removes at most one
reservation per cycle and only from a valid head, and the link job proves
it with the linking stage in place.

The retried-line buckets have a job of their own, lhn_trk_bucket, at the
grant job's FIFO sizes with two tables of 4 buckets and lines of 4 bits. It
checks that while a retried request has not linked, a newcomer to its line
reads the line as pending (``a_line_pending``), and that each bucket that is
not full counts exactly the unlinked retried requests of its lines
(``a_bucket_count``). A reservation is assumed to link with the line of the
request that was retried. The grant order, the reserved entry and the link
order are removed from this job, because lhn_trk_grant proves them at the
same FIFO sizes under a subset of its assumptions, and the bucket count does
not enter them. Both checks also run in simulation in the tracker's bound
checker.

The job is proved by k-induction of depth 2 with smtbmc and bitwuzla. Its
harness holds a second checker, ``lhn_trk_bucket_inv``, whose assertions are
proved in the same job and never assumed. They state that the reference
queues of the grant checker keep their pointers within their depths, that
their live flags mark exactly the slots from the head up to the count, that
the lines of live slots fit the job's line width, and that the unit's retry
FIFO counts, unsent RETRY counts and link queue occupancy equal the
reference counts. With yices and with boolector, the induction step was still
undecided after 8 minutes of wall-clock time on the loaded machine, where both
were stopped. The pdr engine had not decided the job in 30 minutes without
the invariants, nor in 8 minutes of wall-clock time with them.

The first induction step of this job failed on a real fault of the unit at
the job's sizes. The count of unlinked retried requests was sized for the
retry FIFOs alone, although a retried request stays counted in the link
queue until it links, so with 8 requests waiting the 3-bit count wrapped to
0. A directed run in Verilator reached that state 8 cycles after reset, one
cycle past the depth of the bounded check that this job replaced. The count
now covers the link queues as well. At the shipped sizes, both the old and
the new width are 12 bits, so the shipped design is unchanged.

The tracker's chain and lifetime jobs share one harness,
``lhn_trk_chain_formal``, and the checker ``lhn_trk_chain_chk``, which is
bound to the allocator at 64 entries in simulation and placed in the
harness at the job's size. The harness holds the shipped allocator and two
or three shipped entries, and the other entries stay busy on a line that no
request uses, so neither unit needed a size parameter. The tracker's frees and wake-ups are repeated in the harness.
Passes go only to chain heads that no claim holds back, as the issue stage
picks them, results come only for entries in a pass, and the completion
events are free. No request is a resend, because the harness makes no
grants, and no maintenance request arrives. The checker keeps a reference
order per line: a request goes behind every entry linked on its line, and
a claim goes behind the entries that have looked up and ahead of the rest.
The checker's rule of progress follows the same order. When the last linked
entry ahead of an entry is in its release cycle, that entry must be its
line's head in the next cycle (``a_succ_head_within_1``, a bound of 1
cycle). The rule reads the order bits rather than the successor pointers,
so an entry that has dropped out of its chain is still caught. The two
order rules and the progress rule are proved in the three chain jobs, and
the lifetime job removes them. The 3-entry job, lhn_trk_chain_mixed,
proves all five of the checker's properties by k-induction of depth 2 with
smtbmc and yices. The harness holds
a second checker, ``lhn_trk_chain_inv``, whose assertions are proved in the
three chain jobs and never assumed. The lifetime job removes them. They tie the entries to the reference
order as follows.

- The reference order is strict and transitive on the linked entries of a
  line and relates no two entries of different lines.
- An entry is a head exactly when no linked entry is ahead of it.
- A successor pointer is set exactly when a linked entry follows, and it
  names the next entry of the order.
- Only a head is active, and the looked-up flag agrees with the phase and
  the completion pass flag.
- An entry that is not linked holds no head, successor or looked-up flag.
- The allocator's request, back-invalidation and deferred stages hold only
  what the harness can send, and a back-invalidation waits only while its
  entry is free.

These invariants hold under the harness's assumptions only, since resends,
parked entries and maintenance links are left out, so they are not run in
simulation. Before they were written, pdr had not decided the 3-entry order
within 6 minutes of wall-clock time on the shared machine. The same job with
more general entries (``-G ACTIVE=N -G BINV_AT=N-1`` added to its
``read_slang`` line) was run once outside ``make formal`` on the loaded
machine. It proved the order at 4 entries in 12 s, at 5 in 24 s and at 6
(five requests and a claim) in 131 s of process time, and at 4 entries with
lines of 2 bits in 12 s.

The issue job checks the issue unit against the pipeline's
stages as the design describes them, while ``a_pass_clear`` in the
tracker's checker compares each pass with the pipeline's own busy report in
simulation. Walk passes of the maintenance engine are outside both.

The size reductions use the units' parameters. The retry and link FIFO
depths of ``lhn_trk_grant`` are parameters whose defaults give the shipped
depths (17 x 64 and 16), and so are its bucket count per table (256) and the
entry count of ``lhn_snoop`` (64), the port and slice counts of
``lhn_fab_req_switch`` and ``lhn_fab_snp_switch`` (``PORTS`` and ``SLICES``)
and the write and slot counts of ``lhn_io_write`` (``WRITES`` and
``SLOTS``). The decision job runs at the shipped size, because the decision
is combinational.

Each job was also run against a copy of its unit with one fault put in,
and each failed as expected. The faults were a registered FIFO output not
loaded on a push into an empty FIFO, an age matrix that never marks new
slots younger, a credit returned twice or freed buffers dropped, a skid
entry bypassed, a skid buffer that accepts while full, a round-robin
pointer that never moves, an output queue that lets a younger entry pass an
older one to the same port or never marks a taken entry gone, a grant turn
that never alternates, an eviction granted a general entry while its own
pool has one free, a retry FIFO head offered before its RETRY has left, a
resend linked without a valid link head, and three of the issue unit's set
and bank compares, each removed on its own. The decision job failed with
row R6 sending no snoop (``a_exclusive_grant``) and with a holder's E or M
answer making the entry U while other holders remain (``a_sf_one_owner``).
The snoop job failed with answers counted without their pending bit
(``a_answer_counted_once``) and with an entry completing before its
answers (``a_done_all_answered``). The wait bounds of the age arbiter, the
credit return, the inbound switch and the grant were also checked as tight,
because one cycle less fails, and so was the per-request bound of the grant
job (2k + 1 cycles fails). With two slices sending,
the outbound switch's bound of 3 cycles is not reached. The queue fault and
the grant turn fault were also run in the fabric and tracker unit
testbenches in the second simulator, where the new assertions fired in both
their immediate and concurrent forms.

The REQ switch job failed with heads taken while the output register was
full (``a_out_order``), with a skid buffer that loads its output from the
input while its spare entry is full (``a_head_order``), and with the
tournament letting a lower candidate beat a higher one only when the higher
is older (``a_out_order`` and ``a_routed_now``, and also ``a_oldest_now`` in
a first run). Those runs used the pdr engine. With induction, the job
failed with port 2 never offered to the arbiter (``a_oldest_now`` at step
3), with a skid buffer whose output register always loads from its input
(``a_head_order`` and the harness's ``a_head_data`` at step 5), and with a
switch that moves no head while its output register holds a request, though
the skid entry is free (``a_wait_ahead`` at step 5). With ``a_wait_ahead``
taken out of that copy, a bounded check of 20 steps from reset failed
``a_wait_bound`` at step 8. With the bound of ``a_wait_bound`` lowered by one
cycle in a copy of the checker, a bounded check of 20 steps failed it at
step 8, so a head does wait the full 4 cycles at 3 ports.

The snoop multicast job failed with the sent flags never set, so that a
copy goes again (``a_copy_exact``), with a head that retires while
port 0 still waits for its copy (``a_retire_after_copies``), and with every
port taking slice 0's snoop (``a_port_order``). Its wait bound fails at 0
cycles.

The faults of the I/O write job and of the tracker's reservation queues are
listed in ``dv/formal/mutants.tsv`` and run by ``dv/formal/mutants.sh``,
which applies each to a copy of the sources under ``build/formal_mutants``
and runs the job there as a bounded check from reset (smtbmc, 16 cycles), so
that a kill is a trace. The reservation queue faults run in lhn_trk_bucket,
because the grant job's pdr engine has no bounded mode. With
``--properties-only`` the invariants are removed from the run, to show that
a rule itself fails and not only an invariant. Neither run is part of ``make
formal``. The results are given in the following table, with the assertions
that failed first and the step (cycle from reset) at which they failed.

.. list-table::
   :header-rows: 1
   :widths: 8 40 26 26

   * - Fault
     - Change
     - Failed with invariants
     - Failed without them
   * - F01
     - A write counts as complete one line early
     - ``a_same_id_visible_now`` (5)
     - ``a_same_id_b_now`` (5)
   * - F02
     - B responses carry the AWID of the other write of their pair (0 and
       1, 2 and 3)
     - ``a_inv_b_buffer_now`` (6)
     - ``a_b_order_now`` (6)
   * - F03
     - The same-AWID check is removed from the issue stage
     - ``a_same_id_order_now`` and ``a_same_id_visible_now`` (5)
     - ``a_same_id_order_now`` and ``a_same_id_visible_now`` (5)
   * - F04
     - B is offered before its write completes
     - ``a_b_complete_now`` (3)
     - ``a_b_complete_now`` (3)
   * - G01
     - The reservation queue's full flag is never set
     - ``a_reserve_room`` (6)
     - ``a_reserve_room`` (6)
   * - G02
     - A link pop does not clear the full flag
     - ``a_reserve_room`` (7)
     - ``a_reserve_room`` (7)

F02 was also run in io_wrap_ring in the second simulator, on a copy of the
sources, where the test failed on ``a_same_id_b``, ``a_b_order`` and
``a_inv_b_buffer`` in both their immediate and concurrent forms, and on
``a_inv_entries`` once the reference had retired the wrong write.

With the reference queue shared, the inbound, outbound and snoop jobs were
run again against one fault each, and failed as expected: the inbound
switch's data select taken as an OR (``a_delivery_order`` at step 4), the
outbound switch's destination inverted (``a_delivery_order`` at step 5) and
the snoop switch's sent flags never set (``a_copy_exact`` at step 5).

The chain job failed with a request linked as the head behind a live tail
(``a_chain_order``) and with an entry that keeps its looked-up flag after
its release (``a_one_active_per_line``). The claim job failed with a claim
linked ahead of a head that has looked up (both properties). The lifetime
job failed with a releasing entry treated as free (``a_take_once``) and
with a released entry that stays busy (``a_free_once``). The first fault
was also run in the tracker's unit testbench in the second simulator, where
tracker_chain and tracker_claim failed on ``a_chain_order`` in both its
immediate and concurrent forms.

The k-induction jobs were run against copies in the same way. A fault that
breaks an invariant makes the induction step fail before the base case of
2 steps reaches it, so each job ended UNKNOWN, which ``make formal`` counts
as a failure. Each copy was then run as a bounded check from reset with the
invariants removed, to show that the checker's own properties fail. The
results are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 14 40 24 22

   * - Job
     - Fault
     - Proof
     - Bounded check from reset
   * - lhn_trk_chain_mixed
     - A request links behind its line's head rather than its tail, which
       shows only with two entries already on the line
     - UNKNOWN, ``a_inv_succ``
     - ``a_chain_order`` at step 7
   * - lhn_trk_chain_mixed
     - A request links as the head behind a live tail
     - UNKNOWN, ``a_chain_order``, ``a_inv_head``
     - ``a_chain_order`` at step 5
   * - lhn_trk_chain_mixed
     - A released entry keeps its looked-up flag
     - UNKNOWN, ``a_inv_idle``
     - ``a_one_active_per_line`` at step 9
   * - lhn_trk_chain_mixed
     - A claim always links ahead of the head
     - UNKNOWN, ``a_chain_order``, ``a_inv_head``, ``a_inv_succ``
     - ``a_chain_order`` at step 6
   * - lhn_trk_chain_mixed
     - A claim behind an active head drops the head's successor
     - UNKNOWN, ``a_inv_succ``
     - ``a_succ_head_within_1`` and ``a_chain_order`` at step 12
   * - lhn_trk_bucket
     - A bucket never counts up
     - UNKNOWN, ``a_bucket_count``
     - ``a_bucket_count``, ``a_line_pending`` at step 3
   * - lhn_trk_bucket
     - A parked reservation is counted down with the request stage's line
     - UNKNOWN, ``a_bucket_count``
     - ``a_bucket_count`` at step 6
   * - lhn_trk_bucket
     - The buckets are cleared when the last request links even while
       another is retried
     - UNKNOWN, ``a_bucket_count``
     - ``a_bucket_count`` at step 6
   * - lhn_trk_bucket
     - The count of unlinked requests at its old width
     - UNKNOWN, ``a_bucket_count``
     - undecided at step 9 after 20 minutes, where it was stopped, and
       ``a_bucket_count_sva`` 8 cycles after reset in a directed run in
       Verilator

The dropped successor leaves the entry behind the claim out of its chain,
so it is never woken. Before the successor rule was written, the checker
passed this copy in a bounded check of 12 steps (steps 0 to 11). The copy
of the RTL of commit d2b07e6 was run to a depth of 30 with the abc bmc3
engine, since smtbmc took over 20 s a step beyond step 10. The check failed
at step 12, one cycle after the claim's release, on ``a_succ_head_within_1``
and ``a_chain_order``, because the trace also links a later request behind
both tails, and on ``a_succ_head_within_1`` alone with the order rules
removed as well. In the tracker's unit testbench in Verilator,
tracker_claim stops on the copy at cycle 425, when the claim links, on
``a_one_tail_per_line`` of the tracker's checker. With that assertion and ``a_one_predecessor`` made
vacuous in the copy, tracker_claim failed at cycle 1005 on
``a_succ_head_within_1`` in Verilator, and in the second simulator on both
its immediate and concurrent forms at that cycle and later on the
testbench's watchdog.

A claim that ignores its wake-up keeps every pointer intact, so the
tracker checker's chain assertions (one head and one tail per line,
consistent links) pass it. On such a copy of the same RTL the claim job
failed at step 8 on ``a_succ_head_within_1`` and ``a_inv_head``, and its
bounded check from reset with the invariants removed failed at step 8 on
``a_succ_head_within_1`` alone. In the unit testbench, tracker_claim failed
on the copy at cycle 635 on ``a_succ_head_within_1`` for back-invalidation
entry 58 in both simulators. The second simulator, which also showed the
concurrent form there, reported nothing else until the testbench's watchdog
stopped the run 20,000 cycles later.

In the grant and issue jobs a failed proof ends as ERROR rather
than FAIL, because the conversion of the pdr engine's counterexample into a
trace stops on these designs. The job still fails. To see the trace, the job
is run again with ``mode bmc`` and the smtbmc engine.

========================
Line and branch coverage
========================

``make coverage`` measures the line and branch coverage of ``rtl/`` and the
cover points of the Cover points section, with Verilator. It takes the data
of a test run in which every Verilator bench was built with line, branch and
user coverage (``LHN_COVERAGE=1``) and every run wrote its data beside its
log. In CI the test stage is that run, and ``make coverage`` only merges and
checks its data. Run alone, without a test log in ``build/coverage``, it
runs every test list in Verilator first. ``COVERAGE_LISTS`` limits that run
to named test lists, and ``COVERAGE_TEST_LOG`` names the log of another run.

Only the data of passing runs is counted. A line or a branch counts once for
its source, over all instances of its module, and it is covered when any
instance hits it. Counting per instance would make the 256 tracker entries
about nine tenths of all branch points. The target is 90% of the lines and
90% of the branches. ``make coverage`` fails when either is lower, when a
test outside the known issues failed, when a passing run left no data, when
a design file carries no point and has no exclusion, when an exclusion
removes nothing, or when a cover point has never been hit and is not listed
as a known issue. It writes the
figures of each file, the points not hit, the points excluded and the count
of every cover point to ``build/coverage/report.txt``.

The bound checker modules (``rtl/**/*_chk.sv``) and the reference queue
that the fabric checkers share (``rtl/common/lhn_ref_queue.sv``) hold
assertions and reference models, and the macro models (``rtl/common/models``) stand in for
the memories, so both are left out. Every other exclusion is listed with its
reason in ``dv/coverage/exclusions.txt``. The kinds of exclusion are given in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Exclusion
     - Reason
   * - ``rtl/**/*_chk.sv``, ``rtl/common/lhn_ref_queue.sv``,
       ``rtl/common/models``
     - Assertions and reference models, and simulation models of the memory
       macros, which are replaced by the macros in the layout
   * - Packages (``lhn_pkg``, ``lhn_io_pkg``, ``lhn_trk_pkg``,
       ``lhn_secded_pkg``, ``lhn_ram_macro_pkg``), ``lhn_top``,
       ``lhn_slice_dout``
     - Verilator placed no point in them. The packages hold types,
       constants and functions, and the other two hold only instances and
       continuous assignments. The branches of the burst decoding functions
       of ``lhn_io_pkg`` are therefore not measured, and the I/O burst
       cover points stand in for them.
   * - Default arms of the cases over every value of ``lhn_sf_plan_e`` and
       ``lhn_slc_plan_e`` in ``lhn_pipe_decide``
     - The case value is a constant of the decision table, so the arm
       cannot be reached.
   * - Saturation of ERR_COUNT and PROTO_COUNT
     - It needs 2^32 events of one class or port.
   * - Cover point of 64 memory reads outstanding
     - Only the general entries read memory, so at most 50 reads are
       outstanding.

Results
-------

The figures of a complete ``.ci/run`` are given in the following table. Its
test stage built every bench with coverage and ran every test list in both
simulators, and every Verilator run passed and was counted. It ran on an
earlier tree, which held a READ_ONCE entry until its data array read had
left the array, as the RTL as shipped does, but lacked the fix of wrapping
I/O writes across the end of the slot ring. The run of the tree as shipped
did not finish in time to be read.

==============  ====================  ==========  ======
Measure         Points covered        Figure      Target
==============  ====================  ==========  ======
Line            1,963 of 1,966        99.8%       90%
Branch          2,378 of 2,381        99.9%       90%
Cover points    225 of 231            97.4%       all
==============  ====================  ==========  ======

Line and branch coverage meet the target. Of the six cover points that this
run did not reach, c_request_all_slices, c_mem_reads_general_pool and
c_clean_not_held are now reached by request_all_slices,
mem_reads_general_pool and clean_not_held, which check at the ports that
their case happened. A Verilator coverage run of the touched tests
(``make coverage`` on their runs) hit all three. The lines
and branches not covered are given in ``build/coverage/report.txt``. Among
them are the default arm of the pipeline's case over a holder's reported
state, which only a snoop answer with an illegal new state reaches, and the
drop of clean data when no SLC way can be taken, which needs every way of a
set locked under a WB_CLEAN that misses.

================
CI and test time
================

CI runs ``.ci/run`` on a clean clone, as root, with an empty home directory
and no input. It installs the packages it uses, then runs ``make lint``,
``make test`` with coverage, ``make coverage``, ``make elab``, ``make formal``
and ``make mutants`` in turn, and fails when any of them fails. It prints the
wall-clock and CPU time of every step, and its output ends with the test count
of ``make test`` (``N passed, N failed``). A test marked ``known`` in its test
list is reported with its result but does not fail CI.

Test runs
---------

``make test`` runs every test of every test list in both simulators, as many
at once as ``nproc`` gives but at most one per 4 GB of memory, because a
top-level run in the second simulator can take over 4 GB. Each testbench is
built once per simulator and shared by all its tests. Verilator builds a bench
under a lock before its first run, and the second simulator keeps each
compiled bench in a cache under ``build/sim``. The test script makes the
cache folder before the runs, because the simulator makes only the last
folder of the path and otherwise compiles the bench again for every test
without a message. Runs of one bench that start together before its
first compile has ended each compile it. The Verilator builds are queued
first, the bench with the most tests ahead because the top-level bench takes
the longest to build. The runs in the second simulator come next and the
Verilator runs last, each group with the random tests ahead, so that no run
waits for its build and no long run ends the queue. A build has a wall-clock
limit of 3,600 s and a run one of 900 s, and the report gives the wall-clock
and CPU time of every run.

Each run in the second simulator is pinned to a core that no other such run
on the machine holds. When every core is held, it shares a core picked by its
process number rather than run unpinned. Unpinned, its helper thread keeps a
second core busy without shortening the run: a top-level test took 22 s of
CPU time pinned, 39 s with idle cores beside it and 58 s in a 2-core CI run,
in about the same wall-clock time.

Every run of ``make test`` keeps its results and logs in a folder of its own
(``run.<time>.<process>`` beside the builds, or ``LHN_RUN_DIR``), so two runs
in one tree can go at once. The folders are kept until ``make clean``. The
builds are shared by all runs. Each run builds a bench once, under the
bench's lock, and Verilator skips a bench whose sources and options have not
changed. The summary names the run's folder and the CPU time of each build.
``make sweep`` keeps its runs in a ``build/sim/sweep.*`` folder in the same
way.

With ``LHN_COVERAGE`` set, which CI does for the test stage, the Verilator
benches are built with line, branch and cover property coverage in
``build/coverage/sim``, and each Verilator run writes its data beside its log
(``<run folder>/verilator/<test>.log.dat``). ``make coverage`` finds the data
through the log paths in the summary of that stage and runs nothing again.
The testbenches, the bound checkers with their reference queue and the
memory models are not instrumented for lines and branches (``dv/coverage.vlt``), because they are
not counted, but the cover properties of the checkers are collected.

The Verilator build options are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Option
     - Reason
   * - ``--x-assign unique``, ``--x-initial unique``,
       ``+verilator+rand+reset+2``
     - Flops start from random values drawn from the test seed.
   * - ``--unroll-count 32``
     - Loops over the 64 tracker entries stay loops, which cuts the generated
       C++ of the top-level bench from 152 MB to 99 MB.
   * - ``--output-groups 0``, and 2 for the environment self-test bench
     - The C++ files are compiled one by one rather than in one group per
       build job, so that no single compile holds up the build. Four groups
       took more CPU time on the fabric bench, at ``-O0`` and at ``-O1``. The
       self-test bench holds only testbench classes in about a hundred small
       files, which took 212 s of CPU time one by one and 57 s in two groups.
   * - C++ ``-O1`` for the code run in every cycle of the top-level bench,
       ``-Og`` for that of the unit benches of the tracker pipeline, I/O port,
       age arbiter, fabric and tracker, ``-O0`` for the rest
     - These benches run tests for minutes at ``-O0`` and 5 to 20 times
       faster at ``-O1``, which doubles the compile time of a large bench.
       On the unit benches ``-Og`` compiles in about half the time of ``-O1``
       and runs about a fifth slower. The tracker pipeline bench with
       coverage took 91 s of build CPU time at ``-O1``, about 20 s of it the
       run-time library, and 31 s at ``-Og`` with the library from the
       cache, and three of its tests took 9 s each at ``-O1`` and 11 s at
       ``-Og``. The top-level bench took 1,576 s at ``-Og``, against 2,067 s
       at ``-O1`` in the last CI run, but rand_coherence and rand_large then
       took 34 s and 38 s of CPU time, against about 13 s for a random test
       at ``-O1``, so it keeps ``-O1``. The tests of the other unit benches
       run for seconds.
   * - Verilator run-time library at ``-O1``, compiled through ccache
     - Every bench compiles the same library, about 20 s of CPU time, so
       all benches after the first take it from the cache of the tree.
   * - gcc 14
     - gcc 12 destroys the temporaries of a conditional expression twice when
       they are arguments of a call that suspends, which aborts class-based
       tests with ``free(): invalid pointer``.

The tracker entry takes its index as a constant input, tied at each
instance, rather than as a parameter. Verilator inlines the entry into the
slice either way, so the slice's code holds one copy of the entry for each of
its 64 entries, shared by the four slices, and the generated C++ of the
top-level bench kept its size (220 files, 165.4 MB). These copies are about
18 MB of it. With the entry kept as a module (``no_inline``), the slice's
code shrank from 79.2 MB to 61.0 MB, but Verilator 5.052 still emitted the
entry's functions once per instance (1,288 functions, most of them reading
the signals of their own tracker directly), and the C++ grew to 167.9 MB in
239 files, so the entry stays inlined. Building the slice and the
requester port once each as hierarchical blocks would share their code, but
Verilator 5.052 refuses it. A hierarchical block is built from every file of
the bench, the testbench package included, and Verilator builds no block
from files that hold delays (``--lib-create with --timing and delays``). The
requester port's unit bench, whose files hold no delays, built and passed
with the port as a hierarchical block, with the same coverage points as the
flat build. The options ``--x-assign fast``, ``--x-initial fast`` and
``-fno-inline`` were tried and change the size by about a tenth or less.

In two-state simulation an asynchronous reset acts on its edge alone. The
reset synchronizer's last flop can start low from its random value, and the
flops it drives would then keep their random values until the first clock
edge. The top-level testbench therefore holds the synchronized reset high
until time 1, so that it always falls before the first clock edge. Verilator's
``--x-initial-edge`` is not used, because it gives every clock and reset both
edges at time 0.

Random test length
------------------

Each random test runs on one seed for the traffic cycles given with
``+cycles`` in its test list, followed by the read-back of every line it
touched. A line may also give ``+sim2_cycles``, which the test script passes
as the cycle count in the second simulator only. The regression seeds
rand_io_mix_s1001, rand_reset_s1001, rand_io_mix_s1009 and
rand_io_mix_s1015 run for 20,000 cycles in Verilator, where coverage is
counted, and for 4,000 in the second simulator, the length of rand_io_mix
and rand_reset. rst_mid_traffic and
dr5_binv_full_sets run half their cycles in the second simulator, where a
Verilator run at that length reached every outcome row and cover point of
the full one. The cycles are sized so that each seed completes at least 1,000
requests, except rand_one_line, where every requester contends for one line
and 8,000 cycles complete about 300. The transactions completed per seed are
given in the following table, with the retries and credit grants among them.
They were counted by the testbench in one run of ``make test`` in the second
simulator, before the last changes to partial writes, poison and the memory
model's read errors, and were not counted again after them.

=================  ======  ======  ============  =======  ==========
Test               Seed    Cycles  Requests      I/O      Retries
=================  ======  ======  ============  =======  ==========
rand_coherence     101     4,000   1,721         0        0
rand_coherence_b   102     4,000   1,733         0        0
rand_one_line      103     8,000   310           0        0
rand_large         104     2,000   3,448         0        1,874
rand_same_set      105     8,000   1,340         0        1,280
rand_backpressure  106     2,000   1,489         0        0
rand_tracker_full  107     2,000   3,341         0        2,869
rand_io_mix        108     4,000   2,338         79       0
rand_errors        109     2,000   3,072         0        0
rand_atomics       110     4,000   1,077         0        0
rand_maint         111     2,000   15,728        0        0
rand_reset         112     4,000   3,571         68       52
=================  ======  ======  ============  =======  ==========

Mutant runs
-----------

``make mutants`` applies each row of the mutant table to its own copy of the
sources and runs the row's unit test there, as many rows at once as ``nproc``
gives. The mutant tests run in the second simulator, which builds a unit bench
in a few seconds where Verilator takes about half a minute, and each of these
tests passes there on the unmutated design. A test failure is a kill, the
cycle watchdog included. Since any error kills a mutant, its run ends at the
first error rather than logging every later one until the watchdog. A build
error, a wall-clock time-out (300 s) or a missing result is no kill and fails
CI. The waivers are counted once over the
whole table, and more than two fail CI.

A mutant waived as equivalent is proved so with eqy. ``dv/mutants/equiv.sh``
writes the row's file with the fault under ``build/``, and the row's job
compares the module as shipped with that copy. M020 (the cast width of the
constant 1 in the HTID table's beat count) was proved equivalent this way,
with every partition of the module proved in one run of 8 minutes 41
seconds on a loaded machine. The same job failed on a copy with the
constant changed to 2. These jobs are not part of CI.

The size parameters of the I/O write unit renamed the width constants of the
lines of M028 and M030, so both rows left the table and two rows were drawn
in the I/O port in their place (M036 and M037). M036 (the B handshake of the
write table count taken as an OR) survived io_port, because no unit test
kept more writes open than the write table holds. io_port_table_full lets
each of the eight streams keep 32 writes open against a stand-in home that
waits 200 cycles between data beats, so the table fills, and the I/O write
unit's checker asserts that the writes open never outnumber it. The test
passes in both simulators, and the mutant fails it with 65 writes open.

M038 to M040 were written on the lines of the injection load signal rather
than drawn, so that each new rule has a fault of its own. M038 drops only
the first of the two done cycles after an arming in the configuration
block, M039 keeps the pipeline's used flag through a load, and M040 stops
the data array from injecting in the load cycle. They are killed by
cfg_ras_inj_window, pipe_inj_rearm and data_random, each of which also
fails on the RTL before the load signal.

Port faults
-----------

Tests whose case no one-line mutant of a unit reaches are also run on a copy
with a fault at the block's ports. The faults from READY_IN_INIT on are drawn
from the port names alone, for the rules given a check.
``dv/faults/run.sh FAULT TESTS SIM`` copies the tree to ``build/faults/FAULT``, renames the block there and wraps
it in ``dv/faults/lhn_top_fault.sv`` with the chosen fault. The bench's
paths into the block and the cover bind are moved one level down in the
copy, and the tests themselves are unchanged. These runs are not part of
CI. The faults and their results are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Fault
     - Change at the ports
     - Result in the second simulator
   * - IO_STALE
     - Each I/O read beat of an address read before returns the data of
       that first read
     - io_read_dirty_owner fails in both rows, on the reference's check
       against the owner's values and on the test's own compare. With the
       open I/O writes taken by the reference, rand_io_mix_s1009,
       rand_io_mix and io_bursts fail, first on the I/O master's check of
       the lanes a beat does not address and then on the reference's check
       of I/O read data
   * - IO_BYTE
     - Bit 0 of the highest nonzero byte of every I/O read beat is inverted
     - rand_io_mix_s1009, rand_io_mix, io_bursts and io_read_dirty_owner
       fail on the reference's check of I/O read data, which takes the open
       I/O writes, first at cycles 787, 764, 674 and 624
   * - SNP_STATE
     - A state that FWD_UNIQUE, INV_DATA, ONCE or CLEAN does not allow is
       replaced before the block sees the answer
     - perr_bad_snp_state_b fails on PROTO_COUNT, ERR_STATUS, ERR_COUNT and
       the capture. perr_owner_no_data_b fails on the answer with both
       errors, which counts one.
   * - POISON_LOST
     - DAT out beats without resp_err lose their poison
     - perr_owner_no_data_b fails on the B2 line read back without poison
       and on the row R8 read of the answer with both errors
   * - STAND_IN_DATA
     - Bit 0 is set in every all-zero memory write beat
     - perr_owner_no_data_b fails on the C2 line read back from memory
   * - READY_IN_INIT
     - BREADY and RREADY of every memory master are high for the first 64
       cycles after ``rst_n`` rises
     - rst_init_memory_quiet fails with BREADY and RREADY high at cycle
       539, one cycle after reset ended. The RTL of commit 6ceead5 failed
       it at cycle 1053, two cycles early, and the RTL as shipped passes it
   * - AR_EXTRA
     - ARREADY stays high for one cycle after the block drops it, and the
       read taken then waits in a skid entry, so the port takes one read
       more than the block holds
     - io_outstanding_limit fails on the I/O master's count of 65 reads
       open and on the test's own count
   * - APB_ALIAS
     - ``apb_hn_paddr[11]`` is cleared before the block sees it
     - reg_address_map fails on every read from 0x800 up, answered without
       PSLVERR and with the data of the register 0x800 below
   * - APB_WAIT
     - The block's APB answer is registered and given one cycle later
     - reg_reset_access fails on the APB driver's check of every access,
       each with one wait state where none is allowed. The bound of one
       wait state in the APB interface does not fire.
   * - APB_FIELDS
     - Bit 31 of the last IRQ_ENABLE write is kept and read back
     - reg_address_map fails on IRQ_ENABLE read back as 0x8000_07FF after
       the write of all ones
   * - MAINT_REFUSED
     - REFUSED reads 0, and MAINT_LIM_HI writes are answered without
       PSLVERR
     - reg_maint_status fails on the MAINT_LIM_HI write during FLUSH, on
       REFUSED after the refused START and on REFUSED at the end
   * - MAINT_SLOW
     - MAINT_STATUS shows every slice busy for 400 cycles after an
       accepted START
     - reg_maint_status fails on the walk time of every slice for the page
       (402 cycles, 160 to 260 allowed) and of the line's own slice
   * - POISON_STRAY
     - The second beat of a line read is poisoned whenever its first beat
       was poisoned without resp_err
     - rand_errors fails on a row R1 read of a line whose first beat took a
       double-bit injection, because two poisoned beats need two
       injections and one was free in the slice
   * - POISON_STICKY
     - A beat of a line once read poisoned without resp_err is poisoned on
       every later line read of that line
     - rand_errors fails on row R1, R4, R5 and R6 reads of lines whose poison
       had been written over or dropped since, in slices with no free
       double-bit injection

Measured time
-------------

CI aims at half an hour on a machine of 2 cores. That aim is not met. The
complete runs of ``.ci/run`` on a clean clone with an empty home directory
are given in the following table, each with the wall-clock and CPU time of
the whole run.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 12 24

   * - Run
     - Cores
     - Wall clock
     - CPU time
     - Note
   * - Before the present build options, no coverage
     - 2
     - 3,300 s
     - not taken
     - ``make test`` 3,058 s, passed
   * - Present options, coverage in the test stage
     - 2
     - 1,904 s
     - 3,562 s
     - 106 tests ended in their first cycles on a checker fault since
       fixed, so the time is too low
   * - Present options, coverage in the test stage
     - 8
     - 1,212 s
     - 5,751 s
     - io_bursts failed in the second simulator on a wrapping I/O write
       whose slots crossed the end of the slot ring, since fixed
   * - Run of the last landing, coverage in the test stage
     - 8
     - 1,906 s
     - 9,993 s
     - About 85 minutes on 2 cores, of which the builds take about 4,000 s
       of CPU time
   * - RTL of commit 2649ddb, coverage in the test stage
     - 8
     - 3,062 s
     - 13,874 s
     - Run beside other work. 136 Verilator runs were ended by a stray
       signal from that work and run again alone (136 passed), and
       ``make coverage`` read both runs (met). Builds about 4,500 s of the
       CPU time, second-simulator runs about 7,200 s
   * - Cuts of the compile cache, regression seeds and unit bench level
       (commit 3a5a276), coverage in the test stage
     - 2
     - stopped after 3,587 s
     - 5,300 s until stopped
     - Load average 37 at the start. Lint 150 s, test stage stopped after
       23 builds (3,579 s) and 37 second-simulator runs (1,542 s)
   * - Same cuts (commit 1e597f6), coverage in the test stage
     - 2
     - 6,719 s
     - 12,946 s
     - Test stage 6,291 s (builds 3,393 s of CPU time), 366 passed.
       Coverage met, formal 230 s. Mutants failed on two rows whose lines
       were gone, since redrawn
   * - Same cuts (commit 1e597f6), coverage in the test stage
     - 6
     - 2,617 s
     - 11,395 s
     - Run beside the 2-core run. Test stage 2,352 s, 366 passed. Mutants
       failed as above
   * - Bank stage, hold of new requests, space per bank (commit ba8a2e3),
       coverage in the test stage
     - 2
     - 3,389 s
     - 6,599 s
     - Test stage 3,135 s. Six other cores loaded (load average 4 to 8).
       Five tests failed, fixed or marked in the tree as shipped
   * - Error injection armed from PENDING (commit d6dec9b), coverage in the
       test stage, every compile from an empty cache
     - 2
     - 3,446 s
     - 6,707 s
     - Test stage 3,199 s, 410 passed and the four ``known`` runs failed.
       The other six cores ran unit tests for part of the run.
   * - Injection load signal (commit 67167a8, RTL a38bb6c), coverage in
       the test stage, every compile from an empty cache
     - 2
     - 6,436 s
     - about 12,620 s
     - Test stage 6,008 s (11,929 s of CPU time), 420 passed and the four
       ``known`` runs failed. Formal 263 s. The other six cores were idle.

The 2-core runs were pinned with ``taskset -c 0,1`` while other work loaded
the remaining six cores, and the 6-core run with ``taskset -c 2-7``. The
2-core run of commit 1e597f6 took 112 minutes beside heavy work. The run of
commit ba8a2e3 took 57 minutes with the other cores lightly loaded, within
the 75 minutes set for a 2-core machine and over the aim of 30. The run of
commit 67167a8 took 107 minutes, over that limit (Lisburn-HN Known Issues,
item 2). The gains of the single build
and run options were measured one job at a time and are given in the
following table, in CPU time. The later rows were measured beside other work
at a load average of 25 to 40 on 8 cores, where the same build took up to a
quarter more or less CPU time from run to run.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Job, before and after
     - Before
     - After
   * - io_port and io_port_reset, unit bench at ``-O0`` and ``-O1``
     - 154 s
     - 20 s
   * - trkpipe_mixed_b and trkpipe_same_set, at ``-O0`` and ``-O1``
     - 143 s
     - 8 s
   * - fabric_mixed, at ``-O0`` and ``-O1``
     - 55 s
     - 5 s
   * - Environment self-test bench build, file by file and in two groups
     - 212 s
     - 57 s
   * - dt_atomics in the second simulator, unpinned and pinned
     - 58 s
     - 22 s
   * - Seven random top-level Verilator runs, without coverage and with
       coverage of the design
     - 67 s
     - 91 s
   * - The 30 mutant test runs, in full and ending at the first error
     - 253 s
     - 32 s
   * - smoke_read in the second simulator, bench compiled for the run and
       taken from the cache
     - 14.9 s
     - 6.2 s
   * - rand_io_mix_s1001 and rand_reset_s1001 in the second simulator,
       20,000 and 4,000 cycles
     - not measured on this RTL
     - 74 s and 106 s
   * - Tracker pipeline bench build with coverage, ``-O1`` and ``-Og``
     - 91 s
     - 31 s
   * - trkpipe_same_set, trkpipe_mixed and trkpipe_mixed_b, ``-O1`` and
       ``-Og``
     - 27 s
     - 33 s
   * - Tracker bench build with coverage, ``-O1`` and ``-Og``, in two runs
       of ``.ci/run``
     - 300 s
     - 221 s
   * - Fabric bench build with coverage, ``-O1`` and ``-Og``, in two runs of
       ``.ci/run``
     - 484 s
     - 249 s
   * - I/O port bench build with coverage, ``-O1`` and ``-Og``, in two runs
       of ``.ci/run``
     - 482 s
     - 297 s
   * - Top-level bench build with coverage, ``-O1`` (last CI run) and
       ``-Og``, not adopted
     - 2,067 s
     - 1,576 s
   * - rand_coherence and rand_large in Verilator, ``-O1`` (a random test in
       the earlier measurement) and ``-Og``
     - about 13 s each
     - 34 s and 38 s
   * - rand_coherence for 1,500 cycles in the second simulator with its
       compile, as run and without cover statements, not adopted
     - 44.2 s
     - 44.7 s
   * - The same run as run and with the simulator's own checks off, not
       adopted
     - 44.2 s
     - 44.3 s

The cuts of the compile cache, the regression seeds and the unit bench level
are estimated from the single jobs above at about 2,000 s of CPU time, which
would bring the last CI run to about 11,800 s, about 100 minutes on 2 cores.
A run of commit 3a5a276 on 2 cores (``taskset -c 6,7``) from a clean clone
with an empty home directory was started at a load average of 37 on the 8
cores and stopped after 60 minutes, before the end of its test stage.
``make lint`` took 156 s and 150 s of CPU time. The test stage had built
23 benches in 3,579 s of CPU time (the top-level bench 1,897 s at ``-O1``,
against 2,067 s in the last CI run) and had finished 37 second-simulator
runs in 1,542 s, every one of which passed. A run of the tree before the cuts
on 8 cores, at a load average of 20 to 40, lost its top-level bench to the
build limit of 3,600 s, so it gives no figure either.

A run on 2 cores (``taskset -c 6,7``) of commit 70c23ca, from a clean clone
with an empty home directory, was stopped after 60 minutes. Other work held
the machine at a load average of 28 to 60, and each compile of the run got
about a fifth of a core. ``make lint`` took 231 s and 168 s of CPU time, and
in the 56 minutes of ``make test`` only three unit benches were built. An
earlier ``make test`` with coverage on the same machine lost its top-level
bench to the build limit, then 1,800 s, and two runs in the second simulator
of a later one hit the run limit of 900 s after 36 s of CPU time. None of
these runs gives a figure for the present suite, and the build time of the
top-level bench was not measured.

The CPU time of each Verilator build with coverage in that earlier run, on
commit 10c7470 with the same benches and options, is given in the following
table. The figures of the three benches that the 2-core run also built are
in parentheses. The unit benches took 2,283 s in all, more than half of the
build time of the last landing, and the three largest, built at ``-O1``,
took 1,118 s of it.

===================  ===============  ===============
Bench                C++ level        CPU time
===================  ===============  ===============
tb_io_port           ``-O1``          408 s
tb_fabric            ``-O1``          391 s
tb_tracker           ``-O1``          319 s (345 s)
tb_slc_data          ``-O0``          294 s
tb_cfg_ras           ``-O0``          146 s
tb_env_selftest      ``-O0``          137 s
tb_pipe              ``-O0``          102 s (77 s)
tb_mem_if            ``-O0``          95 s
tb_trkpipe           ``-O1``          70 s (63 s)
tb_atomic            ``-O0``          70 s
tb_maint_walk        ``-O0``          62 s
tb_snoop             ``-O0``          54 s
tb_req_port          ``-O0``          43 s
tb_slice_dout        ``-O0``          37 s
Eight others         both             5 to 12 s each, 55 s in all
tb_top               ``-O1``          not measured
===================  ===============  ===============

Single runs in the second simulator on the same machine are given in the
following table. Every run passed.

=========================================  ===========
Run                                        CPU time
=========================================  ===========
smoke_read, bench taken from the cache     4.8 s
smoke_read, empty cache                    10.9 s
smoke_read, no cache                       8.9 s
rand_coherence, 4,000 cycles               62 s
rand_coherence_b, 4,000 cycles             83 s
rand_one_line, 8,000 cycles                91 s
rand_large, 2,000 cycles                   88 s
rand_io_mix on seed 1001, 20,000 cycles    177 s
=========================================  ===========

Tracker entry index
~~~~~~~~~~~~~~~~~~~

The tracker entry's index input replaced its index parameter in commit
f26c23b. The effect on the top-level bench was measured by ``make test
SIM=verilator`` with smoke_read and dt_reads on the commit before (141127c)
and on f26c23b, each build with 2 compile jobs and a private empty compile
cache, without coverage, on 8 cores at a load average of 17 to 25.
The results are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Job
     - Index parameter (141127c)
     - Index input (f26c23b)
   * - Top-level bench build, CPU time
     - 957 s
     - 848 s
   * - Generated C++ and headers
     - 220 files, 165.4 MB
     - 220 files, 165.4 MB
   * - smoke_read in Verilator, CPU time
     - 1.2 s
     - 1.3 s
   * - dt_reads in Verilator, CPU time
     - 8.3 s
     - 7.9 s
   * - ``make synth TOP=lhn_tracker``
     - 135,703 cells, 17,424 registers, 23,057.7 um2, 72.2 ps slack
     - The same, with an identical netlist

The generated C++ differs only in the order of its declarations, because
Verilator inlines the entry in both cases, and the bench's executable has the
same size. The difference in build time is within the spread of builds on a
loaded machine. No gain in the second simulator is claimed either. The 102
directed top-level tests took 929 s of CPU time on commit 141127c and 705 s
on commit f26c23b, in two runs of ``make test`` in the second simulator with 2
jobs at load averages of 8 to 20, but single tests varied up to fourfold
between runs of the same commit (dt_binv took 5.9 s to 28 s on 141127c and
6 s to 10 s on f26c23b).

Directed test length
~~~~~~~~~~~~~~~~~~~~

A directed top-level test ends in ``end_test``. It stops new traffic and
waits until no transaction is open at any requester port, the I/O port, the
APB port or a memory port, and 4 cycles more, then runs the final read-back
and the checks of the reference model. The 102 directed tests of the
top-level list (those not named ``rand_*``) were run by ``make test`` in the
second simulator on a copy of commit 141127c that counted the cycles in which the testbench had
nothing open. Every test passed. They took 1,235 s of CPU time and 485,710
cycles in all, 12 s on average and 66 s at most (reg_inject). After the
initialization of 533 cycles the testbench had nothing open in 15.9 % of the
cycles, most of them while the block ran a maintenance walk or a register
sequence that the test polls (dt_maint, reg_maint, reg_inject, reg_irq). No
test has idle cycles after its sequence, so ending a test at its first quiet
cycle gains nothing, and the tests end as before. The longest quiet stretch
outside a reset was 1,962 cycles, where cc_wb_cross_once_clean waits 2,000
cycles for a clean walk to finish. The ends of the tests, from the wait
for quiet through the final read-back, took 40,525 of the cycles.

Builds per run
~~~~~~~~~~~~~~

Every Verilator bench is built once per run, under its own lock. tb_ram is
built from two file lists, because its two tests check the behavioural RAM
and the macro wrapper. The second simulator compiles each bench into its
cache, which the test script makes before the runs, but runs of one bench
that start together before the first compile has ended each compile the
bench. Two smoke_read runs started together with an empty cache took 6.6 s
and 7.0 s of CPU time, against 3.3 s for a run from the cache. This costs at
most one compile per extra job at the start of each bench, about 3.5 s for
the top-level bench, and was left as it is, because only a lock that holds
the other runs of the bench for the whole first run would avoid it. The
mutants run in the second simulator, lint and the elaboration check build no
bench, and ``make coverage`` reads the data of the test stage.
