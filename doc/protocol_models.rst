===============
Protocol models
===============

The coherence protocol and the slice pipeline are model-checked in Murphi
with rumur before their RTL is written.  There are two models in ``model/``:
a message-level model of the protocol (``lhn_msg.m``) and a cycle model of
one slice pipeline (``lhn_pipe.m``).  ``make -C model`` generates the
verifiers, compiles them with ``cc -O2 -mcx16`` and runs each configuration
on two threads.  A run fails when it reports an error, a deadlock, a
liveness failure or a scenario it never reached, or when it does not finish
within 300 s.  The make target is not part of CI.  Build products go to
``build/model/``, and a failing run leaves its counterexample trace in
``build/model/<run>.log.run``.

The decision table in section 3 is the one the message model implements.
The RTL's decision tables must match it, and ``make model`` and ``make
test`` compare the two row by row (section 6).

1. Message model
================

1.1 Contents
------------

The model contains caching requesters, one I/O port, one home and two
lines.  Its parts are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Part
     - Contents
   * - Requesters
     - MOESI copies per line (I, S, E, M, O), silent E to M, stores.  A
       requester issues RD_SHARED, RD_UNIQUE, UPGRADE, WB_DIRTY, WB_CLEAN
       and EVICT, holds a retried request until its credit grant, answers
       every snoop from its current state (also with an eviction
       outstanding), sends forwarded data directly to the requester, and
       acknowledges reads and upgrades with COMP_ACK.  After COMP_FAIL it
       acknowledges and issues RD_UNIQUE.
   * - I/O port
     - One line request at a time: READ_ONCE, WR_UNIQUE_PTL,
       WR_UNIQUE_FULL and ATOMIC, retried and resent like a requester's.
       An ATOMIC takes the snoops and SF updates of WR_UNIQUE_PTL, but with
       snoops it records its SLC way only after the last answer.  Its old
       value is checked as the merge base of a partial write.
   * - Snoop filter
     - One set of one way, so the two lines collide and a read of one
       line back-invalidates the other.  States I, S, O, U, a presence bit
       per requester and the owner.
   * - SLC
     - One way shared by both lines, non-inclusive, with a dirty bit.
       Writebacks, writes and back-invalidation data fill it.  A fill
       evicts the other line at once, and dirty victim data goes to memory.
       A way recorded by a live entry is locked, and a fill that finds no
       unlocked way goes to memory.
   * - Tracker
     - Per-line chains in allocation order, general, eviction,
       back-invalidation and maintenance pools, per-class retry FIFOs,
       reservations filled by credited resends and linked in grant order.
       The oldest entry of a line looks it up, issues its snoops, collects
       responses, COMP_ACK and data, and makes its completion pass.
   * - Back-invalidation
     - A read that needs the SF way and finds it taken claims the way and
       starts a back-invalidation of the other line.  The entry heads that
       line's chain, or goes directly behind the entry active on it (the
       SF victim starvation rule of the specification), sends INV_DATA to
       an owner and INV to other holders, places dirty data in the SLC and
       frees the way.  The claimant then takes the way.
   * - Maintenance
     - CLEAN and CLEAN_INV entries of either line at any time, from a pool
       of one.
   * - Data
     - Each copy, message with data, line buffer, the SLC way and memory
       carries a flag that is set when it holds the latest value in the
       line's serialization order.  A store or a merged I/O write clears
       every other flag of the line.

Messages from home to requester (SNP, RSP out, DAT out) and requests travel
in their own slots and are taken in any order.  Snoop responses,
COMP_ACK and write data are taken by the home in the step that sends them,
because the home never holds back RSP in or DAT in and takes them in any
order.  RETRY and CRD_GRANT also take effect when sent, and the resend then
travels like any request.  A data message carries its granted state, so
the data beats of a read are its completion.

1.2 Configurations
------------------

One run of every feature at once does not finish in 300 s, so
``make -C model`` runs the model in five configurations set by its
constants, as listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 14 10 10 12 26 28

   * - Run
     - Cores
     - I/O port
     - Maintenance
     - Requests outstanding per requester
     - Tracker entries (general, eviction, back-invalidation, maintenance)
   * - cores
     - 3
     - none
     - no
     - 1
     - 1, 1, 1, unused
   * - classes
     - 2
     - none
     - no
     - 1 general and 1 eviction, on different lines
     - 2, 1, 1, unused
   * - io
     - 2
     - READ_ONCE and writes
     - no
     - 1
     - 2, 1, 1, unused
   * - atomics
     - 2
     - READ_ONCE and ATOMIC
     - no
     - 1
     - 2, 1, 1, unused
   * - maint
     - 2
     - none
     - yes
     - 1
     - 1, 1, 1, 1

The cores run holds the three-requester races (an owner, a sharer and a
reader of one line, two racing upgrades with a third copy).  The classes
run holds a requester whose own read back-invalidates the line it is
writing back, and retries of both classes.  The io run holds the I/O port
with two cores, which makes three requesters of the general class over two
general entries.  The atomics run is the io run with ATOMIC in place of the
writes, because a run with all four I/O requests did not finish its
liveness check within the limit.

1.3 Checks
----------

A message that a state does not expect stops the run with an error, as do
the error cells of the decision table.  The other checks are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Property
   * - One writer or many readers
     - Per line, a copy in E or M is the only copy, at most one copy is in
       O, and every copy holds the latest value.  A copy whose eviction the
       home has answered with COMP is no longer counted.
   * - Inclusion
     - Every copy has an SF entry with its presence bit, except while the
       active entry of its line is invalidating it, is its own eviction or
       is its own forwarded read.
   * - SF agrees on a quiet line
     - With no live entry and no message on a line, the presence bits equal
       the holders, U has one holder in E or M, O's owner is in O and S has
       only S copies.
   * - Home copy
     - On a quiet line with no copy in M or O, the SLC copy (or memory when
       the SLC misses or is clean) holds the latest value.  A clean SLC copy
       always equals memory.
   * - Read values
     - Read data, the base of a partial write and READ_ONCE data hold the
       latest value when they are taken.
   * - First-arrival order
     - Requests of a class are linked into the tracker in the order they
       first reached the home, and a credited resend is always accepted, so
       no request is retried twice.
   * - Nothing duplicated
     - No slot is written while full, no request is linked twice, and no
       grant or resend arrives without its retry or reservation.
   * - Deadlock
     - rumur's deadlock detection (stuttering).
   * - Liveness
     - From every reachable state a state is reachable with every request
       completed and the tracker empty.  A lost request, or one that can
       never complete, fails this check.
   * - Scenarios
     - Cover points that must be reached: retry, credited resend waiting
       for an older reservation, eviction retry, COMP_FAIL after a racing
       upgrade, UPGRADE from O, dirty writeback crossed by a forward, stale
       eviction, back-invalidation with dirty data, back-invalidation
       behind an active entry, claim of a way whose line has a live entry,
       blocked lookup taking the freed way, dirty SLC victim written back,
       write bypassing a locked SLC way, partial write over a dirty owner,
       CLEAN and CLEAN_INV of a dirty owner, and a read back-invalidating
       its own requester's line under writeback.  A run that cannot reach
       a scenario of a feature it leaves out counts it as reached.

1.4 What it leaves out
----------------------

The message model leaves out the following, which the slice pipeline
model, the unit tests or the top-level tests cover instead.

* Memory and data errors, poison and ERROR responses, and requester
  protocol errors other than the error cells.
* Byte-level data.  A partial write is a new value whose base must be the
  latest one.
* More than one outstanding request per requester, except one general and
  one eviction request in the classes run, and more than one I/O request.
  ATOMIC and the I/O writes are never in one run.
* The I/O port's AXI4 side, its same-ID write ordering and burst
  splitting.
* Slices, the fabric, link credits and the timing of the pipeline.  Lookups
  and completion passes are single steps.
* The write-back buffer and the write table.  A write to memory takes
  effect at once.
* The maintenance walk.  Maintenance entries appear on either line at any
  time.
* The delay of RSP in and DAT in messages, RETRY and CRD_GRANT (section
  1.1).
* The SLC way locks of reads, and the hit-way locks of rows that record
  their SLC way after the answers (back-invalidations, CLEAN, CLEAN_INV,
  WR_UNIQUE_PTL over U and ATOMIC with snoops).  With one SLC way and two
  lines, the only other live entry a back-invalidation can meet is the
  blocked read, so its dirty data never bypasses the SLC here.
* Starvation under unfair scheduling.  The liveness check shows that every
  state can drain, not that a waiting request is served within a bound.
* All features at once.  No single run holds three cores with the I/O port
  or with maintenance (section 1.2).

1.5 Decisions made writing it
-----------------------------

The following decisions were needed to write the model.  The RTL and the
specification must follow them.

#. SF presence bits are added, and the final SF state written, in the
   decision pass, except after a forward.  A forwarded read adds R and
   writes the state the owner reports in its completion pass, so that a
   forward answered without data can leave R out.  A way whose line ends
   with no holder after snoops (writes, atomics, CLEAN_INV,
   back-invalidation) is freed in the completion pass, after every
   response, and every row follows that rule.  An eviction frees the way
   in its decision pass.
#. A RD_UNIQUE that takes its data from the SLC invalidates the SLC copy
   and is granted M if that copy was dirty, in the S row as in the I row.
#. UPGRADE from the U holder is unreachable with compliant requesters (no
   transition leaves a requester in S or O while the SF records it as U).
   It is an error cell.  So are WB_CLEAN and EVICT from the recorded O
   owner, and RD_SHARED from any recorded holder.
#. WB_DIRTY from a holder that the SF records as a sharer (its O copy was
   cleaned by CLEAN while the writeback waited) is answered COMP without
   data, as the S row says.
#. A writeback or write records an SLC way in its decision pass: the hit
   way, else an unlocked way whose victim is evicted in that pass, else
   none, and then the data goes to memory.  WB_CLEAN data without a way is
   dropped.  A back-invalidation, a partial write over U and an atomic with
   snoops choose their way in the completion pass.
#. WR_GO for WR_UNIQUE_PTL and WR_UNIQUE_FULL is sent only after every
   invalidation is acknowledged, and it is the completion of the write for
   the I/O port.  The entry keeps the line until its SLC or memory write.
#. The base of a partial write comes from the owner's INV_DATA data when
   the owner answers with data.  The SLC or memory is read for the base
   only when no owner was snooped or the owner answered without data
   (counterexample 1 in section 5).
#. An entry that sent a forward waits for both the owner's SNP_RESP and
   the requester's COMP_ACK.  For FWD_SHARED the completion pass writes O
   when the owner reports O (it was M or O), else S.
#. A requester does not load from a line once it has issued its eviction.
   It keeps the copy only to answer snoops until the home's answer.
#. A back-invalidation goes directly behind the entry active on its line,
   else at the head of the chain.  One that finds its line gone ends at
   lookup, and a writeback queued behind it becomes stale (COMP).
#. At most one claim per SF set is held at a time.  The first blocked
   lookup to decide takes it, and the claimed way is locked for it.
#. CLEAN in the O row writes SF S in its decision pass.

2. Slice pipeline model
=======================

2.1 Contents
------------

The model steps one slice pipeline cycle by cycle.  A pass issues in
stage I and goes through R (bank read), C (ECC and compare), D (decision,
ways recorded, victims chosen) and W (bank write).  The parts are listed in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Part
     - Contents
   * - Arrays
     - One SF set and one SLC set, each a bank of its own, of one or two
       ways.  SF ways hold a line.  SLC ways hold a line, a dirty bit and
       the data flag of section 1.1.
   * - Lines
     - Three lines, all in that set.
   * - Tracker
     - Two general entries and one back-invalidation entry, per-line
       chains, allocation order for arbitration.
   * - Requests
     - RD (needs an SF way, locks its SLC hit way until its data read),
       WB_DIRTY (frees the SF way, fills the SLC in a completion pass) and
       the back-invalidation (frees the SF way in its completion pass and
       places dirty data).
   * - Issue
     - One pass per cycle, completion passes first, then lookups, each
       oldest first among the ready entries.  A pass waits while an older
       pass is in R, C or D (set hazard, section 5), or when its read would
       fall in the cycle the pass in D writes its bank.
   * - Decision
     - SF hit, else the first invalid unlocked way, else an unlocked way
       whose line has no live entry (pseudo-random pick) with a
       back-invalidation from its own pool, else the starvation rule's
       claim.  SLC hit, else an unlocked way (invalid first, else the
       pick), whose victim is evicted in this pass and registered in the
       write-back buffer if dirty, and the pass replays when the buffer is
       full.  Without an unlocked way the data goes to the buffer.
   * - Environment
     - Request arrival, snoop and data completion, a one-entry write-back
       buffer that drains to memory, and holders that write their lines.

Lookup results take effect in W.  A lookup that cannot get a way is
marked blocked in D, and every release or SF way invalidation wakes the
blocked lookups, which replay through arbitration.

2.2 Configurations
------------------

``make -C model`` runs the pipeline model with the way counts in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Run
     - SF ways
     - SLC ways
     - Reaches
   * - ways2
     - 2
     - 2
     - victim choice among two ways in both arrays
   * - ways1
     - 1
     - 2
     - the starvation rule (two general entries fill two SF ways only
       with one way)
   * - slc1
     - 2
     - 1
     - an SLC write that bypasses to the write-back buffer

2.3 Checks
----------

The checks are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Property
   * - One line per way
     - A bank write never puts a line into a way that another live entry
       has recorded for another line, and never overwrites a valid way
       holding another line, except the victim its own pass evicted.  No
       line is valid in two ways, and no two live entries of different
       lines record one SLC way.
   * - Victims
     - A victim's way is never one recorded by another live entry.
   * - Dirty data
     - The latest value of every line is always at a holder, in a line
       buffer, in the SLC, in the write-back buffer or in memory.  A read
       returns the latest value from its recorded SLC way, the buffer or
       memory.
   * - Inclusion
     - A line held by a requester is in the SF, or has a writeback or
       back-invalidation live on it.
   * - Banks
     - No bank is read and written in one cycle.
   * - Deadlock and liveness
     - rumur's deadlock detection, and every state can reach a state with
       every entry free.
   * - Scenarios
     - Back-invalidation of a victim, back-invalidation behind an active
       entry, claim of a way whose line has a live entry, claimed way taken
       after its back-invalidation, dirty victim evicted at decision,
       replay on a full write-back buffer, SLC bypass, stale writeback.

2.4 What it leaves out
----------------------

* More than one set per array.  The bank write-slot rule is modeled, but
  with one set per bank the set hazard already covers it, so conflicts
  between sets of one bank are not checked.
* The coherence actions, snoops and their states.  Holders are one flag
  per line.
* Writes from the I/O port, RD_UNIQUE's SLC invalidation, maintenance
  entries, clean fills and the write table.
* Data-array timing and ECC errors.
* Starvation under unfair scheduling (section 1.4).

2.5 Decisions made writing it
-----------------------------

#. The set hazard covers every older pass of the set until it writes
   (section 5).
#. A read records its SLC hit way, which stays locked until the data has
   been read.
#. An entry starts its snoops and data transfers once its lookup pass has
   written, and frees itself when its completion pass writes.
#. A lookup that blocks is marked blocked in its decision cycle, so a
   release in the same cycle wakes it.
#. A back-invalidation completion pass with dirty data and no recorded SLC
   way reads the SLC set, chooses a way and evicts its victim in that pass,
   and replays when the write-back buffer is full.
#. A writeback or back-invalidation whose lookup misses the SF ends there.

3. Decision table
=================

The message model implements the decision table below.  R is the
requester, o the O owner and u the U holder.  "Home data" is the SLC copy
on a hit, otherwise memory.  "After acks" means once every snoop of the
row has been answered.  Presence bits are added and the SF state is
written in the decision pass unless a cell says "completion".  A read, an
upgrade and a failed upgrade keep the line until COMP_ACK, a writeback and
a write until their data are written, and internal entries until their
last response.  A cell marked error is a requester protocol error and is
unreachable from compliant requesters.

.. list-table::
   :header-rows: 1
   :widths: 11 9 16 13 8 15 14 14

   * - Request
     - SF state
     - Snoops
     - Data source
     - Granted
     - SF next
     - SLC action
     - Response
   * - RD_SHARED
     - I
     - none
     - home data
     - E
     - U(R)
     - none
     - data(E)
   * - RD_SHARED
     - S
     - none
     - home data
     - S
     - S, add R
     - none
     - data(S)
   * - RD_SHARED
     - O
     - FWD_SHARED to o (o stays O)
     - o
     - S
     - completion: add R, O(o)
     - none
     - data(S) from o
   * - RD_SHARED
     - U
     - FWD_SHARED to u
     - u
     - S
     - completion: add R, O(u) if u was M, else S
     - none
     - data(S) from u
   * - RD_SHARED
     - R present
     - error
     - 
     - 
     - 
     - 
     - 
   * - RD_UNIQUE
     - I
     - none
     - home data
     - M if SLC copy dirty, else E
     - U(R)
     - hit invalidated
     - data
   * - RD_UNIQUE
     - S
     - INV to sharers except R
     - home data
     - M if SLC copy dirty, else E
     - U(R)
     - hit invalidated
     - data after acks
   * - RD_UNIQUE
     - O, o the only holder besides R
     - FWD_UNIQUE to o
     - o
     - M
     - completion: U(R)
     - none
     - data(M) from o
   * - RD_UNIQUE
     - O, other sharers
     - INV_DATA to o, INV to sharers except R
     - o's data
     - M
     - U(R)
     - none
     - data(M) after acks
   * - RD_UNIQUE
     - U, u not R
     - FWD_UNIQUE to u
     - u
     - M if u was M, E if u was E
     - completion: U(R)
     - none
     - data from u
   * - RD_UNIQUE
     - R is o or u
     - error
     - 
     - 
     - 
     - 
     - 
   * - UPGRADE
     - I, or R not present
     - none
     - 
     - 
     - unchanged
     - none
     - COMP_FAIL; R acknowledges, then sends RD_UNIQUE
   * - UPGRADE
     - S, R present
     - INV to other sharers
     - 
     - E
     - U(R)
     - none
     - COMP(E) after acks
   * - UPGRADE
     - O, R present (o or a sharer)
     - INV to every other holder, o included
     - 
     - M
     - U(R)
     - none
     - COMP(M) after acks
   * - UPGRADE
     - U, R is u
     - error
     - 
     - 
     - 
     - 
     - 
   * - WB_DIRTY, WB_CLEAN, EVICT
     - I, or R not present
     - none
     - 
     - 
     - unchanged
     - none
     - COMP (stale)
   * - WB_DIRTY, WB_CLEAN, EVICT
     - S, R present
     - none
     - 
     - 
     - remove R; I if none left
     - none
     - COMP
   * - WB_DIRTY
     - O, R is o
     - none
     - R's data
     - 
     - remove R; S if sharers left, else I
     - way recorded (hit, else unlocked way with victim evicted, else none); fill dirty
     - WR_GO
   * - WB_CLEAN, EVICT
     - O, R is o
     - error
     - 
     - 
     - 
     - 
     - 
   * - WB_DIRTY, WB_CLEAN, EVICT
     - O, R a sharer
     - none
     - 
     - 
     - remove R
     - none
     - COMP
   * - WB_DIRTY
     - U, R is u
     - none
     - R's data
     - 
     - I
     - way recorded; fill dirty, or memory without a way
     - WR_GO
   * - WB_CLEAN
     - U, R is u, SLC miss
     - none
     - R's data
     - 
     - I
     - way recorded; fill clean, or data dropped without a way
     - WR_GO
   * - WB_CLEAN
     - U, R is u, SLC hit
     - none
     - 
     - 
     - I
     - none
     - COMP
   * - EVICT
     - U, R is u
     - none
     - 
     - 
     - I
     - none
     - COMP
   * - WR_UNIQUE_PTL or ATOMIC
     - I
     - none
     - base: home data
     - 
     - unchanged
     - way recorded; write dirty, or memory
     - WR_GO at once
   * - WR_UNIQUE_PTL
     - S
     - INV to every sharer
     - base: home data
     - 
     - completion: I
     - way recorded; write dirty, or memory
     - WR_GO after acks
   * - WR_UNIQUE_PTL
     - O
     - INV_DATA to o, INV to sharers
     - base: o's data
     - 
     - completion: I
     - way recorded; write dirty, or memory
     - WR_GO after acks
   * - WR_UNIQUE_PTL
     - U
     - INV_DATA to u
     - base: u's data if u was M, else home data read after u's answer
     - 
     - completion: I
     - completion: hit way, else unlocked way with victim evicted; write dirty, or memory
     - WR_GO after the ack
   * - ATOMIC
     - S
     - INV to every sharer
     - base: home data
     - 
     - completion: I
     - completion: as for WR_UNIQUE_PTL in U
     - WR_GO after acks
   * - ATOMIC
     - O, U
     - INV_DATA to the owner, INV to sharers
     - base: owner's data, else home data read after the answers
     - 
     - completion: I
     - completion: as for WR_UNIQUE_PTL in U
     - WR_GO after acks
   * - WR_UNIQUE_FULL
     - I
     - none
     - 
     - 
     - unchanged
     - way recorded; write dirty, or memory
     - WR_GO at once
   * - WR_UNIQUE_FULL
     - S, O, U
     - INV to every holder (no data)
     - 
     - 
     - completion: I
     - way recorded; write dirty, or memory
     - WR_GO after acks
   * - READ_ONCE
     - I, S
     - none
     - home data
     - 
     - unchanged
     - none
     - data to the port
   * - READ_ONCE
     - O, U
     - ONCE to the owner (state kept)
     - owner's data
     - 
     - unchanged
     - none
     - data to the port after the answer
   * - CLEAN
     - I, S
     - none
     - 
     - 
     - unchanged
     - completion: a dirty copy written to memory and marked clean
     - none
   * - CLEAN
     - O
     - CLEAN to o (O to S with data)
     - 
     - 
     - S (o stays a sharer)
     - completion: o's data to memory, SLC copy invalidated
     - none
   * - CLEAN
     - U
     - CLEAN to u (M to E with data, E unchanged without)
     - 
     - 
     - unchanged
     - completion: u's data to memory and SLC copy invalidated; without data a dirty copy written to memory and marked clean
     - none
   * - CLEAN_INV
     - I
     - none
     - 
     - 
     - unchanged
     - completion: a dirty copy written to memory, copy invalidated
     - none
   * - CLEAN_INV
     - S
     - INV to every sharer
     - 
     - 
     - completion: I
     - completion: a dirty copy written to memory, copy invalidated
     - none
   * - CLEAN_INV
     - O, U
     - INV_DATA to the owner, INV to sharers
     - 
     - 
     - completion: I
     - completion: owner's data, else a dirty copy, written to memory; copy invalidated
     - none
   * - back-invalidation
     - I (line already gone)
     - none
     - 
     - 
     - unchanged
     - none
     - none
   * - back-invalidation
     - S
     - INV to every sharer
     - 
     - 
     - completion: I (way freed)
     - none
     - none
   * - back-invalidation
     - O, U
     - INV_DATA to the owner, INV to sharers
     - 
     - 
     - completion: I (way freed)
     - completion: owner's data filled dirty (hit, else unlocked way with victim evicted, else memory)
     - none

The snoops change a requester's copy as the specification's snoop table
states (FWD_SHARED
M to O, O stays O, E to S; FWD_UNIQUE to I; INV to I; INV_DATA to I with
data from M or O only; ONCE keeps the state and returns data; CLEAN M to E
and O to S with data, E unchanged without data).  A forward, ONCE or CLEAN
to a copy in S or I, an INV or INV_DATA to a copy in I, and a forward
answered without data are errors.

4. Results
==========

The results below are of the models as shipped, measured by ``make model``
with two verifier threads per run and the limit of 300 s per run, after the
table comparison passed. The whole target took 536 s of wall-clock time, at
a load average of 3 to 7 on 8 cores, and every run finished within its
limit. An earlier run of the target at a load average of about 20 stopped
lhn_pipe_ways2 at the limit, so the times below hold only on a machine that
is nearly idle. No model was cut down.

.. list-table::
   :header-rows: 1
   :widths: 30 25 20 25

   * - Run
     - States
     - Time (s)
     - Result
   * - lhn_msg_cores
     - 1,557,872
     - 107
     - passed
   * - lhn_msg_classes
     - 1,739,154
     - 79
     - passed
   * - lhn_msg_io
     - 1,236,883
     - 64
     - passed
   * - lhn_msg_atomics
     - 835,317
     - 43
     - passed
   * - lhn_msg_maint
     - 326,657
     - 18
     - passed
   * - lhn_pipe_ways2
     - 1,362,062
     - 88
     - passed
   * - lhn_pipe_ways1
     - 86,358
     - 3
     - passed
   * - lhn_pipe_slc1
     - 576,585
     - 25
     - passed

During development, single-line faults were put into copies of the models
to confirm that the checks fail.  Each of the faults in the following table
was caught, and none of them is in the models.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Fault
     - Check that failed
   * - RD_UNIQUE in the S row sends no INV
     - inclusion
   * - FWD_SHARED in the U row always leaves S
     - SF agrees on a quiet line
   * - UPGRADE in the O row grants E
     - home copy
   * - CLEAN keeps a stale SLC copy after writing owner data to memory
     - home copy
   * - A request without a credit is accepted while the retry FIFO holds
       requests
     - first-arrival order
   * - SLC victim choice ignores way locks (pipeline)
     - recorded ways distinct per line
   * - Dirty SLC victim not registered in the write-back buffer (pipeline)
     - no dirty data lost
   * - A release does not wake blocked lookups (pipeline)
     - deadlock

Two faults were not caught, and each shows a limit of the models.  A
victim chosen without the check that its line has no live entry passed,
because the back-invalidation is then placed behind the active entry as the
starvation rule places it.  A blocked lookup that never claims a way also
passed, because in these sizes the victim line always drains, and the
liveness check does not cover starvation.

5. Counterexamples and fixes
============================

Two faults were found in the protocol as the architecture states it.  Each
is fixed in the models and in the decisions above, and each is a directed
scenario in ``dv/tests/cases/model_cex.txt``.

5.1 Partial write over a silent owner
-------------------------------------

Found by the message model, io run, with the line buffer filled by
whichever base data arrives first (Lisburn-HN Architecture, section 4.2)
and the SLC or memory read issued at lookup.  Requester A reads line X
with RD_SHARED, is granted E and stores (silent E to M), so memory is
stale.  The I/O port's WR_UNIQUE_PTL of X finds the SF in U(A), sends
INV_DATA to A and reads memory.  The memory data arrives first and fills
every byte not written.  A then answers with its dirty data, which finds no
byte left to fill, and the merged line written to the SLC loses A's store.
A run of that variant stopped with "partial write merged over a value
older than the latest write" after 25,646 states.

The fix is decision 7 of section 1.5.  When an owner (O, or U whose holder
may be M) is snooped, the owner's data is the base, and the SLC or memory
is read only after the owner answered without data.  The same holds for
ATOMIC.  The scenarios are ``partial_write_over_silent_owner`` and
``atomic_over_silent_owner``.

5.2 Completion pass and a younger pass of the same set
------------------------------------------------------

Found by the pipeline model, ways2 run, with the set hazard as the
architecture states it (Lisburn-HN Architecture, section 4.3): a pass waits
only for older passes of its set that have not recorded their way.  A
completion pass has recorded its way at lookup, so it blocks nothing.
WB_DIRTY of line X reserves an invalid SLC way w at lookup, and its
completion pass issues in cycle t to fill w in cycle t + 4.  WB_DIRTY of
line Y issues its lookup in cycle t + 2 and reads the SLC set in cycle
t + 3, when w is still invalid.  X's entry frees in cycle t + 4, so the
lookup of Y decides in cycle t + 5 with w unlocked and, from its read,
invalid.  It takes w as a free way and records it.  A read of X then hits
w as well, and Y's fill would overwrite X's dirty data without a
write-back.  A run of that variant stopped with "recorded ways of live
entries are distinct per line" after 12,581 states.

The fix is decision 1 of section 2.5.  A pass waits while any older pass of
its set is in R, C or D, so that it reads the set only after every older
pass has written it.  The stall costs up to three cycles only between
passes of one set.  The scenario is
``completion_pass_then_same_set_fill``.

6. Table comparison
===================

``model/check_table.py`` compares the RTL's decision and completion tables
(``rtl/pipe/lhn_pipe_table.sv``) with the decision and completion switches
of the message model.  The pipeline model has no decision table and is not
read.  ``make model`` runs it before the verifiers, and ``make test`` runs
it before any simulation, so a difference fails either target.

6.1 Row labels
--------------

Every entry of both tables carries a comment that names its rows, as the
request outcomes of the Lisburn-HN Interface Specification (section 8)
name them (R1 to R10, U1 to U5, E1 to E7, W1 to W6, A1 to A4, O1 to O3,
B1 to B3, C1 to C3, I1 to I3).
Two rows are added.  B0 is a back-invalidation that finds its line gone,
and I1 is split into I1 (I) and I1 (S), because only the latter snoops.
A row's plan is read from its labelled block, from the unlabelled blocks
inside it and from the statements of the blocks around it, an inner
assignment overriding an outer one.

6.2 What is compared
--------------------

The fields compared for every row are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Contents
   * - Error
     - Whether the row is a requester protocol error
   * - Snoops
     - Opcode and targets of the snoops
   * - Grant
     - Granted state, or "from the owner" for a forwarded read
   * - SF
     - SF change made at lookup
   * - SLC
     - SLC change or way recorded at lookup
   * - Completion
     - SF, SLC and memory work after the last answer, with and without
       snoop data

Responses, waits and data sources are not compared.  The RTL's branches for
memory errors and forwards answered without data are labelled as such and
left out, because the model has no errors.  A model row that sends no snoop
makes its completion pass in its decision step, so its work without snoop
data counts as lookup work.  The script fails on a row found on one side
only, on two labels of one row that disagree, on a completion entry of the
RTL without a completion pass, and on any statement, condition or label it
cannot read.  It prints one line per difference and a verdict.

6.3 Differences found and fixed
-------------------------------

The first comparison found the differences in the following table.  Each
was fixed on the side that the request outcomes of the specification show
to be wrong (Lisburn-HN Interface Specification, sections 8 and 9).

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Rows
     - Difference
     - Fix
   * - W2 to W4, W6, A2 to A4, I1 (S), I2, I3
     - The RTL freed the SF way at lookup, the model after every answer
     - RTL, completion pass frees the way
   * - I1 (S)
     - The RTL wrote back and invalidated the SLC copy at lookup
     - RTL, done in the completion pass
   * - R3, R4, R7, R9
     - The model added R (and wrote U(R)) at decision, the RTL after the
       forward, which a forward answered without data requires
     - Model, completion pass
   * - W4
     - The model recorded the SLC way at decision, the RTL after u's answer
     - Model, completion pass
   * - A1 to A4
     - Rows missing from the model
     - Model, ATOMIC added to the I/O port

Single-line changes to copies of the two files were each reported: the SF
way of W2 freed at lookup, the completion work of W6 removed, the grant of
R1, an I1 (S) label written as I1, the SLC way of W4 recorded at decision in
the model, INV in place of INV_DATA for I2 and I3 in the model, and a model
statement without a plan, which stops the script as unreadable.

On the tables as shipped the script passes, with 46 rows in agreement and
the five RTL branches of memory errors and failed forwards left out.
