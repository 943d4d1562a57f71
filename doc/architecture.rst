.. ============================================================================
.. architecture.rst
.. Lisburn-HN microarchitecture
.. ============================================================================

############################
Lisburn-HN Microarchitecture
############################

.. sectnum::

.. contents::
   :local:
   :depth: 1

========
Overview
========

Lisburn-HN is built from one slice design instantiated four times with
strapped slice IDs 0 to 3, seventeen ports, one fabric and one configuration
block. Every cacheable line has one home slice, chosen by the address hash,
and that slice serializes every transaction on the line. The block runs on
one 480 MHz clock (2.083 ns) with one reset and has no clock crossing. The
behaviour seen at the ports and registers is specified in the Lisburn-HN
Interface Specification, and this document describes how it is built.

The block diagram is shown below.

.. code-block:: text

    16 requesters (REQ/RSP/DAT in, SNP/RSP/DAT out)   AXI4 I/O slave     APB4
            |                                              |               |
     lhn_req_port x16                                lhn_io_port      lhn_cfg
            |_______________ ports 0..15 ______ port 16 ___|               |
                                   |                                       |
                              lhn_fabric   (17 -> 4 and 4 -> 17, six classes)
                                   |                                       |
         +------------+------------+------------+                          |
     lhn_slice 0  lhn_slice 1  lhn_slice 2  lhn_slice 3  <-- config, events
         |            |            |            |
     AXI4 mem 0   AXI4 mem 1   AXI4 mem 2   AXI4 mem 3

The units are listed in the following table. Each unit is a directory under
``rtl/`` with its own file list.

.. list-table::
   :header-rows: 1
   :widths: 24 10 12 54

   * - Unit
     - Directory
     - Instances
     - Contents
   * - Requester port
     - port
     - 16
     - Inbound credit accounting, REQ, RSP and DAT ingress queues, protocol
       checks and error responses, acceptance stamps, SNP, RSP and DAT
       egress buffers
   * - I/O coherence port
     - io
     - 1
     - AXI4 slave, burst splitting into lines, read and write tables,
       same-ID write ordering, read reordering
   * - Slice fabric
     - fabric
     - 1
     - Six class switches with per-class, per-source queues, slice hash,
       snoop multicast
   * - Transaction tracker
     - tracker
     - 4
     - 64 entries, address CAM and per-line chains, entry pools, retry
       FIFOs and credit grants, line buffers and operand registers
   * - Slice pipeline
     - pipe
     - 4
     - Pass issue, SF and SLC tag arrays, pseudo-LRU, set-hazard checks,
       decision and completion tables, victim choice
   * - Snoop engine
     - snoop
     - 4
     - Snoop queue, multicast issue, response aggregation per entry
   * - SLC data array
     - data
     - 4
     - Banked macros, SECDED per 64 bits, masked writes by
       read-modify-write, poison
   * - Memory interface
     - mem
     - 4
     - AXI4 master, read steering by ID, 16-line write-back buffer, 32-entry
       write table, read hazards
   * - Atomics unit
     - atomic
     - 4
     - Atomic ALU on one line, old-value return
   * - Configuration and RAS
     - cfg
     - 1
     - APB4 registers, syndrome capture, counters, interrupt, error
       injection, maintenance registers
   * - Maintenance walker
     - maint
     - 4
     - Set walk, issue hold, CLEAN and CLEAN_INV requests, write drain
   * - Slice top
     - slice
     - 4
     - Unit wiring, inbound steering, DAT out merge

================
Ports and fabric
================

Requester port
--------------

Each requester port holds a 4-entry REQ queue, a 4-entry RSP in queue and a
4-beat DAT in queue, and returns one credit per freed entry. It checks every
request before it leaves the port (opcode, atomic operation and alignment,
txn_id reuse, resend without a retry) and answers an illegal request with
ERROR itself, so no slice ever sees one. The port keeps a table of its
requester's outstanding txn_ids and of the HTIDs that may send it data or
acknowledgments, which lets it drop and log unexpected DAT in beats and
COMP_ACKs. Each accepted request is stamped with the acceptance cycle
(``STAMP_WIDTH`` bits, compared modulo 2^16) and placed in one of four REQ
queues, one per slice, which share the port's credits.

On the outbound side the port has a 2-entry SNP buffer, a 2-entry RSP out
buffer and a 4-beat DAT out buffer. The DAT out buffer absorbs the cycles in
which the requester holds ready low.

Fabric
------

The fabric carries six message classes, each in its own switch with its own
queue per source, so that no class ever waits on another. REQ, RSP in and
DAT in run from 17 ports to 4 slices. SNP, RSP out and DAT out run from 4
slices to 17 ports. REQ goes to the slice given by the hash, and RSP in and
DAT in go to the slice named in their HTID.

Each port's REQ head for a slice is first taken into a head register with
a spare entry behind it, so the port sees a ready driven from flops. Each
slice's REQ arbiter takes the oldest stamp among the 17 registered heads,
ties going to the lower port, and moves the winner into an output register
with a skid entry. The arbiter is a tournament of 4-input nodes in which
every pair is compared at once, three levels for 17 ports. The spare entry
puts a port's next head in place in the cycle after its predecessor leaves,
so no younger head of another port can pass it, and requests to one slice
are allocated in the order in which the ports accepted them.

The other switches use round-robin arbiters at each output, and DAT
switches arbitrate per beat. RSP in and DAT in arbitrate among the port
queue heads into an output register with a skid entry per slice. Every
outbound class (SNP, RSP out and DAT out) ends in an output register with a
skid entry per port, so no slice queue waits on a port's ready in the same
cycle. A snoop carries a target vector and is copied to each target port as
that port's output register has room. The slice's snoop queue entry retires
when every copy has gone.

RSP out and DAT out keep a queue per slice whose oldest entries may leave
out of order, each toward a different port, so the order toward each port
is kept. An entry taken by a port's arbiter is removed from its queue in the
next cycle, which keeps the queue's compaction off the arbitration path. The
window therefore holds one entry more than it offers in steady flow. The
sizes are given in the following table.

=========  ===========  ======  ===============================================
Class      Queue depth  Window  Output register
=========  ===========  ======  ===============================================
SNP        2            1       2 entries per requester port
RSP out    3            2       2 entries per port
DAT out    5            3       2 beats per port
=========  ===========  ======  ===============================================

=====
Slice
=====

Flow through a slice
--------------------

A request enters the tracker, which allocates an entry, links it behind any
older entry of the same line, and presents it to the pipeline once it heads
its line's chain and waits for nothing. The pipeline reads the SF set and
the SLC tag set of the line in the same cycle, applies the decision table,
updates both arrays, and hands out the entry's work directly to the units:
snoops to the snoop engine, a memory read to the memory interface, a data
array read, a write-back buffer slot for a dirty SLC victim, or a
back-invalidation request to the tracker. It returns a result to the
tracker that records the ways used, the data source, the state to grant and
the response to send.

The tracker then sequences the entry. It sends WR_GO, COMP, COMP_FAIL or
ERROR on RSP out, receives write data and snoop data into the entry's line
buffer, takes memory and data array fills, sends buffer data to the
requester, and writes the buffer into the SLC or to memory. When every
outstanding event of the entry is done, the entry either makes a second
pass (the completion pass) to update the SF or the SLC, or frees itself and
wakes the next entry of its chain. A COMP_ACK frees nothing unless it is the
last event the entry waits for.

A READ_ONCE answered from the SLC without a snoop waits for one more event,
the last beat of its data array read being taken by the slice's DAT out
merge. The data array fills the error capture of a beat with the line, port
and opcode held by the entry, so the entry is not freed while any beat of
its read is still in the array. An entry is free for reuse only when no
data array or memory read still names it.

Forwarded data bypasses the tracker. A DAT_FWD beat from the owner is steered
at the slice input straight to the slice's DAT out merge, which passes it to
the fabric within two cycles when the path is free.

Tracker
-------

The tracker has 64 entries in four pools, given in the following table.
HTID is ``{slice, entry}``.

==============  =======  ==========  =======================================
Pool            Entries  Indices     Used by
==============  =======  ==========  =======================================
General         50       0 to 49     Every request, evictions included
Eviction        8        50 to 57    WB_DIRTY, WB_CLEAN and EVICT
Back-invalid.   4        58 to 61    SF victim back-invalidations
Maintenance     2        62 to 63    CLEAN and CLEAN_INV of the walk
==============  =======  ==========  =======================================

An address CAM compares each allocation with every live entry. A match makes
the new entry the tail of that line's chain, so the transactions of one line
run in allocation order. Internal entries join chains in the same way, with
one exception: a back-invalidation created by a claim is linked directly
behind the line's active entry, ahead of entries that have not yet looked
up.

An entry leaves its chain through a release cycle and is free in the next.
The release wakes the entry's successor, which becomes the line's head 1
cycle after the release, in the cycle of the free. The chain checker asserts
this bound. A request that links behind a tail in its release cycle is
linked as the head, and a claim whose line head is in its release cycle
waits one cycle.

Each entry has a 64-byte line buffer with a byte-valid mask, a
written-byte mask and one poison flag per 64-bit word, and an operand
register of 128 data bits, 16 byte enables and a poison flag for atomics. The buffers sit
in RAM behind the RAM wrapper. Inbound write data, snoop data, memory data
and data array reads always find their buffer, so RSP in and DAT in never
wait on an allocation. The fill rule is given in the following table.

==============  =============================================================
Source          Effect on the line buffer
==============  =============================================================
Write beat      Writes its enabled bytes and marks them written and valid.
                It always overwrites.
Fill beat       Writes only bytes neither written nor valid, and marks them
                valid (owner data, SLC data or memory data).
Atomic result   Writes the result bytes as a write beat (none for a failed
                CAS on a clean word), and puts the old value in the
                operand register in place of the operand.
Memory error    Marks every word poisoned and sets the entry's memory-error
                flag.
==============  =============================================================

Poison per word follows the bytes written. A merge clears a word's poison
only when it writes the word whole.

Retry and credit grants
-----------------------

Admission is decided per class (general and eviction) in the request stage,
which holds one request at a time. The general class uses the general pool.
The eviction class uses the eviction pool, and the general pool while the
general FIFO is empty and no general newcomer is held. A request without the
resend flag (a newcomer) is accepted when its class has a free entry that no
grant takes in the same cycle, the class's retry FIFO is empty or the
newcomer holds the class's claim (below), and no retried request of the
class that is not yet linked can be for its line. The lines of retried
requests are counted in two tables of 256 hash buckets from the retry until
the resend is linked, and a full bucket stays set until no retried request
is left. A line can be pending only while both of its buckets are set. Each
bucket index is an XOR fold, eight bits wide, of the line address without
its two lowest bits. In the first table bit j of the index folds address
bits 2 + j, 10 + j, 18 + j and so on, and in the second it folds the five
bits 2 + 5j to 6 + 5j. Bits 1 and 0 are left out because the slice hash
fixes them given the other bits, and a fold over them would reach only a
quarter of the buckets in a slice. A resend is always accepted into its
reserved entry and is linked in grant order. A resend that arrives early
waits parked until every older reservation of its class has been filled.

A newcomer that cannot be accepted is held in the request stage, neither
accepted nor retried, and a hold counter counts its cycles there. It is
retried in the first cycle in which one of the following holds:

* the hold counter has reached 64;
* the line buckets show a retried request of the class, not yet linked,
  that can be for its line;
* no entry of the class's pool is linked, so only a resend could free one;
* no entry of the class's pool has been free for 16 cycles.

A counter per class counts the cycles since an entry of the class's pool
was last free, and saturates at 16. The last condition lets a slice whose
entries free slowly retry its newcomers as it did before the hold, so that
its requests do not sit in the ports' shared REQ slots. A loaded slice
frees an entry every few cycles and holds its newcomers instead. The hold
counter and the idle counters are reset with the rest of the control state,
and a request in the request stage at reset is lost with every other
request in the slice.

The retry FIFO and a held newcomer share the freed entries of a class in
turn. A turn flag per class is set by each grant of the class and cleared
when a newcomer of the class is accepted. A newcomer that has been held for
at least one cycle claims its class when the class's turn flag is set or its
reservation queue is full, it is not held for the lookup backlog, the line
buckets show no retried request of its class that can be for its line, and
no back-invalidation, deferred resend or maintenance entry takes the link
CAM in that cycle. A newcomer held for the backlog can find its line's
bucket set when the backlog clears, and it is then retried in that cycle, so
it makes no claim. The grant stage does not grant a claimed class, so a free
entry of the class goes to the newcomer in that cycle, and a claim never
leaves an entry unused. A held general newcomer also keeps free general
entries from the eviction FIFO. Resends are never held, but they queue
behind a held newcomer in the fabric. The third condition above ends a hold
that only a queued resend could end.

A class therefore enters retry when no entry of its pool frees for 16
cycles, when a newcomer's line can have a retried request waiting, or when
every entry of the class waits for a resend. A held newcomer keeps every
newcomer behind it from being retried for lack of an entry, so the FIFO of a
class in retry is granted at least every second free while its reservation
queue has room. The FIFO empties, and the class leaves retry, only when its
grants are linked faster than newcomers are retried under the conditions
above. Each FIFO holds 17 x 64 port numbers, the most that can be
outstanding, in RAM.

A freed entry is reserved for the head of the matching FIFO and granted with
CRD_GRANT while the class's reservation queue has room. The queue holds 16
reservations per class, each from its grant until its resend is linked,
parked time included. Its full flag is a register, and the late link pop
only selects the flag's next value. While the queue is full, the held
newcomer claims the free entries, so requesters that send their resends
behind new requests cannot leave the pool reserved and idle. A freed general
entry goes to the eviction FIFO when the general FIFO is empty and no
general newcomer is held. Chain order is first-arrival order for each line
and no request is retried twice.

A newcomer is also held while 16 or more chain heads wait for their lookup,
within the same 64 cycles. The pipeline takes one pass per cycle, so such a
request would not be looked up sooner, and an entry taken early only brings
its class closer to retry. A newcomer held for the backlog makes no claim.
When its hold reaches the bound it is accepted if it can be, and otherwise
retried.

Slice pipeline
--------------

The pipeline accepts one pass per cycle. The tracker picks the oldest ready
entry, completion passes ahead of lookups, and skips entries whose SLC set
is held by a pass in flight or whose bank's write slot the new pass's read
would hit. The stages are given in the following table.

=====  =======================================================================
Stage  Work
=====  =======================================================================
P0     Issue from the tracker
P1     Read the SF set and SLC tag set (and pseudo-LRU) of the pass's bank,
       request the set's way locks from the tracker
P2     Correct ECC and compare tags
P3     Decision table (lookup) or completion table, victim choice, one
       address CAM query for an SF victim's line
P4     Write the SF, tag and pseudo-LRU arrays, issue the actions and return
       the result
=====  =======================================================================

A lookup's result is back within five cycles of its issue. Every pass
reserves the write cycle of its SF and tag bank at P4, and a later pass
whose P1 read would fall in that cycle waits. A data array read issued at P4
is queued at its data array bank and, when that bank is idle, takes the
bank's stage register in the P4 cycle itself (see Data path). A pass whose
set has an older pass in flight that has not yet recorded its way also waits
(set-hazard check). A pass that cannot get a resource it needs (data array
space, a write-back buffer slot, an SF way, a back-invalidation entry or an
SLC way) is replayed, and the tracker wakes it on the event named in the
result, never by polling.

A data array read is replayed only when the bank it reads has no space. The
data array advertises space per bank (``da_pipe_space``, one bit per bank),
and P4 tests the bit of the pass's bank, which is ``set[1:0]`` of its data
array request (``PA[7:6]``). A busy bank therefore costs passes only for the
reads that go to it. The tracker wakes a pass replayed for data array space
on the freed event of its own line's bank (see Data path).

SF and SLC organization
-----------------------

The SF has 2,048 sets of 16 ways, and the SLC tags 1,024 sets of 16 ways.
Both are single-port macros, way-sliced so that one way can be written
without reading its set, and split into four banks by ``PA[7:6]``. A lookup
reads all ways of one bank. The entry formats are given in the following
table.

=========  =============================================================  ======
Array      Fields                                                         Bits
=========  =============================================================  ======
SF         state (2), presence (16), owner (4), tag (31), SECDED (7)      60
SLC tag    valid (1), dirty (1), tag (32), SECDED (7)                     41
PLRU       one 15-bit tree per SLC set, in its own array                  15
=========  =============================================================  ======

The SF state I marks an invalid way, so no separate valid bit is kept.
Every entry that has looked up its line records its SF and SLC set and way.
These records form per-set lock masks, and a locked way is never chosen as
a victim.

An SLC victim is evicted in the pass that chooses it. That pass invalidates
the victim's tag and reserves the way for the fill. A dirty victim also
takes its write-back buffer slot in that pass, which registers its address
for the read-hazard check at once, and its data is read into the slot before
the fill writes the way. The pass replays if no slot or no write table
entry is free in that cycle. A later lookup of the victim line therefore
misses the SLC and waits on the write-back buffer. When no way of the set
can be taken, data bound for the SLC is written to memory instead (dirty
data) or dropped (clean data).

The SF victim is the first invalid way, otherwise an unlocked way whose line
has no live tracker entry, found by one CAM query. The lookup locks that way
and allocates a back-invalidation entry for the victim line, and then
replays. The back-invalidation heads the victim line's chain, sends
INV_DATA to the owner and INV to the other holders, writes dirty data into
the SLC (or to memory when the SLC set has no unlocked way) and frees the
way, so it waits only on snoop answers and the write-back buffer. When every
unlocked way of the set has a live entry on its line, the oldest blocked
lookup of the set claims one way, and the back-invalidation of that way's
line is linked directly behind the line's active entry. When it has
finished, the claiming lookup replays and takes the way, so no lookup
starves.

The SLC is non-inclusive, and read misses do not allocate. It is filled by
writebacks from the private caches (victim fills), by back-invalidation data,
by partial and full writes and by atomics. An SLC copy of a line with an
owner may be stale and is never served. It is replaced or invalidated when
the owner gives up the line.

Snoop engine
------------

The snoop engine has one queue entry per tracker entry, so it always accepts
a request from the pipeline. A request with both forward or data targets
and INV targets becomes two fabric messages, one per opcode, each with its
target vector. The engine counts SNP_RESP per entry against an outstanding
vector, counts DAT_SNOOP beats for the responses that announced data, and
reports to the tracker once every answer and beat is in: whether data came
home, whether data was forwarded, whether it was dirty, the state reported
by the snooped owner, the holders left, and a protocol error for a forward
or ONCE answered without data. It also checks each answer's new state
against the snoop that the port was sent, and, for a line recorded O, that
the owner sent its data home. When the owner did not, the engine feeds two
poisoned beats of its own into the tracker's line buffer ahead of the
fabric's beats, so the transaction completes with defined, poisoned data.
It keeps each transaction's line and opcode in a small RAM for the error
records, which leave two cycles after the answer.

Data path
---------

The SLC data array is four banks of single-port macros, one line in one
bank. Each 64-bit word is stored with its poison bit and 8 SECDED check bits
as one 73-bit code word, 292 bits per beat. Reads return one beat per cycle
to the slice's DAT out, to a line buffer or to a write-back buffer slot,
corrected on the way. A masked write reads the affected words, corrects,
merges and re-encodes them, and full words are written directly. An
uncorrectable word is returned poisoned and counted. Requests to one bank
are served in order, so a victim read always precedes a later fill of the
same way.

Each bank has a read queue of four lines and a write queue of two beats,
tagged with their arrival order, and the older head is served first. One
read slot and one write slot per cycle are shared by the banks, so the
array reads one beat per cycle into one correction stage. Between the
shared logic and the macros every path runs from register to register. Each
bank has its own stage register for the macros' enable, write enable, lane
mask, row and write code word, and its own read data register, both placed
with the bank, and no bank-select logic sits between these registers and
the macro pins. The steps of one access are given in the following table,
counted from the cycle S in which the access takes its slot.

=====  =======================================================================
Cycle  Work
=====  =======================================================================
S      The read or write slot picks a bank. The bank's stage register takes
       the row and enables, and for a write the code word that the bank
       encodes from its own write queue head. A read puts its destination,
       entry, line and beat into the shared read stages.
S+1    The bank's macros are accessed from the stage register alone.
S+2    The bank's read data register takes the macro output.
S+3    The bank forms the syndromes of its read data register. The shared
       stage selects the code word and syndromes of the read's bank and
       corrects them. A beat for a requester enters the output FIFO, and
       any other beat the stage-two register. The error flags and
       syndromes are registered.
S+4    The beat is at the output FIFO head, or is written into the line
       buffer or write-back buffer slot. A merge is encoded in the bank and
       takes the write slot of that cycle. The ECC records are built with
       the request fields of the read's entry.
=====  =======================================================================

A bank asks for the read or write slot from registers, which it loads from
its queue heads each cycle, and the grant returns to the bank's stage
register. Every path across the array therefore starts and ends at a
register and passes the shared arbiter once. The ask of a bank granted in
the previous cycle still names the access just taken, so the arbiter masks
it. A bank therefore takes a slot at most every other cycle, while the array
still starts one read beat per cycle when two banks have reads queued.
Without such a grant the head is the access that asked, as a push only adds
a younger access or fills an empty queue. A queued read takes its slot two
cycles after it was queued, at the earliest. A read that finds both queues
of its bank empty while the arbiter grants no queued read takes the slot in
the cycle it arrives from the pipeline (direct start). Its beat 0 then
enters the bank's stage register at once, and the line is queued as usual
with beat 0 marked done, so its beat 1 takes the slot from the queue head in
a later cycle. Only the stage register's enables depend on the arriving
request, because the row of an empty bank is always taken from the
pipeline's request. A direct start cannot pass an older access of its bank,
which has none in its queues.

A read and a write never take one bank's stage register in the same cycle.
The write slot serves a bank only when its head is a write, the read slot
only when its head is a read, and a direct start only when both of its
queues are empty. A masked write first takes the read slot for its beat,
which holds the bank until the merged beat takes the bank's stage register
four cycles later (macro write at S+5). The read carries the entry, line and
beat of the write, so its ECC record names the entry of the write.
The bank's other queue heads wait meanwhile, and the merged write takes
the write slot ahead of direct writes, which are blocked for that cycle. A
read queued behind the masked write is therefore started only after the
merge has taken the bank's stage register, and it reads the merged beat.
Every access passes through the stage register, so the order of the macro
accesses of one bank is that of its slots.

A bank advertises space while its read queue holds at most three lines.
The bit is formed from the queue's count register and is tested at P4 in
the cycle the read is issued, and the read is pushed in that cycle, so the
bit of the next cycle already counts it and a read never meets a full
queue. The bit must therefore reach P4 without a register, which would
need a second line of margin. The freed event ``da_trk_space_freed`` is a
register per bank that is set for one cycle when the bank's space bit
rises, computed from the queue's next count. A pass replayed for data
array space wakes only on a rise of its own bank's bit after its P4 cycle.
A rise while the pass was in the pipeline was already taken by another
read, as the pass found no space, so it does not send the pass straight
back. A bank without space always has a read queued, so its space returns
without help from the tracker. Every rise wakes all the passes waiting on
that bank, and usually only one of them finds space, so the others are
replayed again.

A beat for a requester is started only when the output FIFO of six beats
has room for it and for every requester beat still in the read stages
(three at most), so the correction stage never stalls. The places taken
are counted in a register, which rises when a requester beat starts and
falls when a beat leaves the FIFO. Write done is
reported the cycle after a line's last beat took the write slot, in the
cycle of its macro write, so a read that the tracker starts afterwards
cannot reach the bank ahead of that write. The stage and read data
registers' valid bits are reset, so an access in flight at reset writes
nothing and is not delivered. Error injection corrupts the lowest written
lane of the next write that takes a stage register after the injection is
armed.

The poison bit is a data bit of the code, so a single-bit error anywhere in
the code word, the poison bit included, is corrected and a poisoned word
stays poisoned. A double-bit error is detected. The SF, SLC tag and data
codes are Hsiao codes built by one rule. Code data bit i has the i-th
check-bit column of odd weight three or more, taken by increasing weight and
then by increasing value, and check bit j has the column with only bit j
set. The data word's code data bits are its 64 data bits followed by the
poison bit. A code word is stored as check bits above the poison bit above
the data, so a data lane holds {check[7:0], poison, data[63:0]}.

The slice's DAT out merge takes beats from four sources (forward
pass-through, data array, memory and tracker) with a per-beat round-robin
arbiter, and keeps the two beats of one line from one source in order.

Memory interface
----------------

The memory interface drives the slice's AXI4 master. It issues one read per
missing line (INCR, two 32-byte beats) with the entry index as ARID, and
steers the data to the requester's port or to the entry's line buffer. A
line with SLVERR or DECERR on either beat is delivered with resp_err and
poison on both beats and state I, so beat 0 of every read is held until
beat 1's response is known. A read into a line buffer writes both beats
after that, poisoned when the line failed, and reports the read done once
beat 1 is written. Beat 0 waits in a RAM indexed by entry and is written
from that RAM's output, which must hold while the line buffer stalls, so no
other line reads the RAM until the waiting line's last beat has been taken.

Writes leave from the 16-line write-back buffer, with AWIDs from a 32-entry
write table that holds each address until its B response. A write whose
line is still in the table waits for that B response before its AW, so two
writes of one line reach memory in order. A read whose line matches the
buffer or the table waits for the B response of the line's last write.
Write errors and poisoned data sent to memory are reported as events.

Atomics unit
------------

The atomics unit executes one operation per cycle in three pipelined
stages. The first adds and compares the low 32 bits of the old value and
the operand, the second completes the high 32 bits with the carry and the
low comparison, selects the result by operation and merges it into the
beat, and the third holds the result for the tracker. A 32-bit add takes
about 1.1 ns of the 2.083 ns period at the slow corner, so the 64-bit add
and the 65-bit signed or unsigned comparison are split at bit 32.

An atomic runs in the last round of its entry, once WR_GO has been sent,
the operand has arrived, every snoop has been answered and the base line is
in the buffer. The tracker then reads the beat that holds the operand's
word and the operand register in the same cycle, through the buffer's read
port, and sends both to the unit. A request is sent only when the unit has
room, which a count of the three stages guarantees, so the unit never
stalls the read port. The result beat is written back into the buffer
ahead of DAT in and memory fills, and the old value replaces the operand in
the operand register. The old-value beat and the SLC or memory write of the
line then leave in parallel, and the entry frees when the write is done.

In row A1 the lookup reads the base from the SLC or memory and takes the
SLC way as a partial write does. In row A2 the lookup reads the base, sends
INV to the sharers and locks the hit way only. In rows A3 and A4 the lookup
sends INV_DATA to the owner and INV to the other holders, sends WR_GO once
they have answered, and locks the hit way only. The completion pass that
follows takes the hit way or a new way for the line, frees the SF way and,
in rows A3 and A4 when the owner answered without data, reads the base from
the SLC or memory. The base is therefore never read beside an owner that
may hold newer data. A partial write over a unique holder (row W4) takes
the same completion pass.

The old-value beat carries the poison of the base word, and resp_err with
poison when the base came from a failed memory read. A poisoned operand
counts as a poisoned base word. A poisoned word stays poisoned under the
result, because the unit writes the result with the word's poison, and
writes it back even when a CAS does not match.

==================
I/O coherence port
==================

The I/O port is port 16. It has no presence bit and caches nothing. It
splits each AXI4 burst into line requests (READ_ONCE, WR_UNIQUE_FULL or
WR_UNIQUE_PTL) and issues them through the fabric like any port, with txn_ids
0 to 63 naming its 64 line slots. A read table and a write table of 64
transactions each hold the AXI state. The descriptor of each burst waits in
a RAM queue for each unit that takes bursts in acceptance order (the W
engine, the read splitter and the R engine). Each queue fetches ahead into a
three-entry stage, and a burst accepted while its RAM holds none waiting goes
straight to the stage. Write line requests leave the write table from an
output register. Write strobes are collected per line
in the line slot before the request is issued. A write transaction waits
until every line of the previous write with the same AWID has completed,
and its B response follows its own last line. Read data is buffered per line
slot and returned in AR order per ARID.

===========================
Errors, RAS and maintenance
===========================

Every slice reports events from the SF, the tags, the data array, the memory
master, the snoop engine and the tracker's four protocol checks, and every
port reports its protocol errors. Each source has its own registered lane to
the configuration block, which counts every lane in every cycle. The memory
master queues its events and holds its B and W channels while the queue is
full, so no event is lost. The configuration block captures the first event
of each class, counts events per class and protocol errors per port, and
drives one level interrupt from the status and enable registers. Injection
corrupts the next code word that an armed slice writes to the chosen array.
The pipeline and the data array each make one injection per arming and
report it done in the next cycle. A done reaches the configuration block's
register one cycle later, where it clears the slice's PENDING bit. Every
write of INJ_CTRL with ARM = 1 also sends the slices a one-cycle load
signal in the first cycle of the new PENDING value, which opens a new
injection in an array that has made one while PENDING stayed set. A done
that reaches the configuration block in the two cycles after such a write
comes from an injection made before the new arming was seen, so it is
dropped.

An uncorrectable SF or SLC tag error invalidates the way and is fatal,
because the lines the way tracked are no longer coherent or their dirty data
is lost. The pipeline keeps the SF state that each entry's lookup found, and
the completion pass of a partial write or atomic takes its row from that
state rather than from the set it reads again. A way lost between the two
passes then reads as I without turning rows W2, W3 and A2 into the work of
rows W4 and A3, which would fill the SLC and read the base a second time.

Maintenance runs on all four slices at once, each with its own walker
(``lhn_maint_walk``) and the two maintenance entries of its tracker, so it
never takes a general, eviction or back-invalidation entry. Each slice walks
its SLC set indices in groups of four, one index per bank, under one hold
per group. For index t the walker issues two walk passes, one reading SLC
set t with SF set t and one reading SF set t + 1,024. The four first passes
of a group go before its four second passes, so each second pass finds its
set already out of the hazard stages and the group takes 14 cycles on an
idle slice. The pipeline gives a walk pass no table row and hands the
corrected ways it read to the walker in P3.

A FLUSH walks all 256 groups from group 0. For a range the walker first
finds the slice's first and last lines of the range, in two cycles after the
start. Every aligned four lines hold one line of each slice, at the bank
given by the slice number XOR the fold of the upper address bits, so the
first line lies in the base's four lines or the next four, and the last line
in the four lines of the limit or the four before. Two folds and a compare
pick each of them, and no search is needed. The walk then runs from the
first line's group to the last line's, wrapping, and ends when its count of
walked indices reaches four times the number of groups. A slice with no line
in the range goes straight to the drain. The edge groups are walked whole,
so up to three indices at each end are read without a line of the range.

The second passes are left out when the slice's first and last lines are
fewer than 1,024 lines apart and agree in line address bit 10, because every
line of the range in that slice then lies in one half of the SF. Each index
then gets one pass, with bit 10 of its address set to that half, which reads
SLC set t together with the SF set of that half. The group takes 10 cycles
on an idle slice. A 4 KiB page thus costs each slice 16 groups of four
passes, 64 walk passes, where a FLUSH costs 256 groups of eight, 2,048 walk
passes.

A held group waits for as long as an entry of the group that has looked up
is live, with no time limit. An entry that waits for a COMP_ACK that never
comes keeps its line, and any maintenance entry of that line would link
behind it and wait as well, so a walk that gave up waiting could not finish
either. The wait therefore ends only at reset.

The hold stops the lookups of the group in the tracker. Entries of the group
that have already looked up may still issue their completion passes, and
the walker issues its first pass only once the tracker reports none of them
left, so every line that such an entry was moving between the SLC and a
private cache is recorded in one of the arrays when they are read. A dirty
line that migrates during the walk is therefore found at its one walk. The
walk passes themselves are muxed into the pipeline in a cycle that the
tracker leaves idle. After three cycles without one the walker stops the
tracker's picks until its pass has gone, and two cycles after each walk pass
it blocks the picks to the pass's bank, whose P1 read would meet the walk
pass's P4 write. Walk passes also enter the tracker's history of recent
passes, and while the walker waits to issue, the set of its next pass is
kept out of the tracker's pick.

The two reads of an index fill its candidate list of 48 lines (16 SLC ways
and 32 SF ways), one list per bank. CLEAN keeps the dirty SLC lines and the
SF lines in state O or U, and CLEAN_INV and FLUSH keep every valid line. One
candidate a cycle is checked against the range and offered to the tracker,
which links it as a CLEAN or CLEAN_INV entry behind any older entry of its
line. The next group starts once the lists are empty, while the last
entries are still running.

When every group has been walked and both maintenance entries are free, the
walker marks the drain set of the memory interface, which holds every write
table entry then valid (each line in the write-back buffer has one) and
loses each entry as its B response is taken. The slice reports done when the
drain set is empty. Writes that enter afterwards do not delay it, so done
comes in bounded time under traffic. Done and the interrupt follow the last
slice.

Two simpler schemes are unsound. Making an entry also for every line held
by a live tracker entry of the set needs a list of up to 64 lines per
index, and the line of an entry that frees before the walker has read its
address is lost. Waiting for those entries under the hold needs no list.
Issuing the two passes of an index back to back breaks the set-hazard rule,
because the first pass holds its set until it leaves P3, so the four first
passes of a group fill those cycles instead.

========================
Reset and initialization
========================

``rst_n`` is asserted asynchronously and released through a two-stage
reset synchronizer. Every control flop is reset, and datapath flops without
reset carry explicit enables. After reset each slice writes every SF, SLC
tag and pseudo-LRU set invalid, the four banks in parallel, in 512 cycles
(2,048 SF sets over four banks). Until every slice has finished, the ports
return no credit, the I/O port holds its ready outputs low and the memory
masters are idle with BREADY and RREADY low. All of them take one flag,
which the configuration block sets in the cycle after its INIT_STATUS bits
show every slice finished. The configuration block leaves reset through the same
synchronizer two edges after ``rst_n`` rises, in time for an APB access
whose setup phase starts in the first cycle after reset. The clock gate
wrapper lhn_clk_gate, which lhn_top does not use, drives clk_gated as clk AND
a latch of enable OR test_enable that is open while clk is low.

=======
Budgets
=======

The targets are the specification's. The path of an unloaded SLC-hit
RD_SHARED is budgeted in the following table against the 18-cycle target,
from acceptance at the port to the first data beat at the port.

===================================================================  ======
Step                                                                 Cycles
===================================================================  ======
Port ingress and fabric REQ                                          4
Tracker CAM and allocation                                           2
Pipeline issue, SF and tag read, ECC, compare, decision              4
Data array direct start and bank stage register                      1
Data array macro read                                                1
Data array read data register                                        1
Data array correction into the output FIFO                           1
Slice DAT out, fabric, port egress                                   4
Total                                                                18
===================================================================  ======

The forward path is budgeted in the following table against the 8-cycle
bound from the owner's first DAT_FWD beat at its port to that beat at the
reader's port. The whole forwarded read must stay within 18 + 8 cycles plus
the owner model's response time.

===================================================================  ======
Step                                                                 Cycles
===================================================================  ======
Owner port DAT in ingress                                            1
Fabric DAT in                                                        1
Slice DAT out merge (pass-through)                                   2
Fabric DAT out                                                       3
Reader port egress                                                   1
Total                                                                8
===================================================================  ======

The SLC-hit total meets the specification's 18 cycles with no margin, and
only because the read takes the direct start. A read that finds its bank
busy is queued and takes at least two cycles more. On the RTL of commit
1bb6c41 the unloaded SLC-hit read measures 18 cycles (``make test
TESTS=lat_slc_hit``) and the forward 8 cycles (``make test
TESTS=lat_forward``), on their listed seeds in both simulators.

For the throughput target (3.2 beats per cycle on random SLC-hit reads with
DAT out ready high 90% of cycles), each slice must finish 0.4 reads per
cycle. That takes 0.4 SF reads, 0.4 SF writes and 0.4 tag reads per cycle,
within one access per bank per cycle, and 0.8 data beats per cycle out of a
one-beat-per-cycle data path. The DAT out fabric alone carries 0.997 beats
per slice per cycle to random ports whose requesters hold ready high 90% of
cycles (``make test TESTS=fabric_dato_throughput``), and the port egress
buffers absorb the cycles with ready low.

At that rate a loaded slice frees 0.4 entries per cycle, about one entry
every 2.5 cycles, so a newcomer held for a full class waits a few cycles and
the 64-cycle hold bound is reached only when the slice stops freeing
entries. A memory read keeps its entry for its 72-cycle memory latency and
about 25 cycles of lookup, data and acknowledgment. Keeping 36 memory reads
in flight over that latency is 0.5 reads per cycle, which holds about 49 of
the 50 general entries, so an entry left reserved for a resend costs
memory reads directly. In retry a
request costs a RETRY, a CRD_GRANT and a resend. With the slice's RSP out
at one message per cycle, a read and its eviction then take five RSP out
messages and the slice falls to about 0.4 DAT out beats per cycle, which
is why admission holds a newcomer rather than retrying it.

A data array bank starts at most one access every other cycle, so a slice
reaches one beat per cycle only while two or more of its banks have reads
queued. Random SLC-hit reads spread over the four banks, and bw_slc_hit
measured 4.00 beats per cycle on the RTL of commit 1bb6c41 (seeds 203 and 1
to 3, both simulators).

Storage per slice is given in the following table, from the sizes of the
package. Mbit and Kbit are 10^6 and 10^3 bits.

.. list-table::
   :header-rows: 1
   :widths: 22 50 14 14

   * - Array
     - Arithmetic
     - Bits
     - Size
   * - SF
     - 2,048 sets x 16 ways x (53 + 7)
     - 1,966,080
     - 1.97 Mbit
   * - SLC data
     - 16,384 lines x 8 words x (64 + 1 + 8)
     - 9,568,256
     - 9.57 Mbit
   * - SLC tags
     - 1,024 sets x 16 ways x (34 + 7)
     - 671,744
     - 0.67 Mbit
   * - Pseudo-LRU
     - 1,024 sets x 15
     - 15,360
     - 15 Kbit
   * - Line buffers
     - 64 entries x (512 data + 64 valid + 64 written + 8 poison)
     - 41,472
     - 41 Kbit
   * - Operand registers
     - 64 entries x (128 + 16)
     - 9,216
     - 9 Kbit
   * - Write-back buffer
     - 16 lines x (512 data + 8 poison)
     - 8,320
     - 8 Kbit
   * - Retry FIFOs
     - 2 classes x 17 x 64 x 5-bit port number
     - 10,880
     - 11 Kbit
   * - Total
     -
     - 12,291,328
     - 12.3 Mbit

The four slices hold 49.2 Mbit, all behind the RAM wrapper. Arrays over
4,096 bits map to SRAM macros, and smaller ones to flops.

===============
Protocol models
===============

The coherence protocol is model-checked in Murphi before its RTL, with three
requesters, one home, two lines, retries, SF evictions and I/O writes. The
message-level model checks ownership, data, order, nothing lost or
duplicated, and deadlock freedom, and the slice's decision and completion
tables must match it. ``make model`` runs it outside CI. Its results, what it
leaves out and the decisions it fixed are given in the Lisburn-HN Protocol
Models document.
