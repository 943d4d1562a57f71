.. ============================================================================
.. interface.rst
.. Lisburn-HN port, message and register specification
.. ============================================================================

##################################
Lisburn-HN Interface Specification
##################################

.. sectnum::

.. contents::
   :local:
   :depth: 1

========
Overview
========

Lisburn-HN is the coherent home node of a 16-core chiplet. It keeps 64-byte
lines coherent under MOESI for 16 requesters, each with a private cache, and
for one AXI4 I/O master that caches nothing. Four slices share the address
space. Each slice holds a 64-entry transaction tracker, a 2,048-set by 16-way
inclusive snoop filter (SF) and a 1 MiB, 1,024-set by 16-way system-level
cache (SLC), and drives its own AXI4 master to memory. An APB4 slave gives
access to configuration, error logging, error injection and cache
maintenance, and one level interrupt reports errors.

Each line has one home slice, which is the point of coherence and
serialization for that line. Requests to one line are processed one at a
time, in the order given in section 9. Requests to different lines are
processed in parallel, and their order is free unless section 9 states
otherwise.

The block has one clock and one reset. Requester ports are numbered 0 to 15,
and the I/O port is port 16.

Address mapping
---------------

Addresses are 48-bit byte addresses. The line address is ``PA[47:6]``. The
fields derived from it are given in the following table. The slice hash is
the function ``slice_of`` of the package.

=================  =========================================================
Field              Definition
=================  =========================================================
Slice              XOR of ``PA[7+2k:6+2k]`` over k = 0 to 20
SF set             ``PA[16:6]`` (11 bits)
SF tag             ``PA[47:17]`` (31 bits)
SLC set            ``PA[15:6]`` (10 bits)
SLC tag            ``PA[47:16]`` (32 bits)
Bank               ``PA[7:6]``
=================  =========================================================

A line's memory traffic appears only on the AXI4 master of its slice. The
home transaction ID (HTID) of a transaction is ``{slice, entry}``, 8 bits,
where entry is the tracker entry (0 to 63).

======================
Clock, reset and ports
======================

Clock and reset
---------------

All ports are synchronous to the rising edge of ``clk``, whose target
frequency is 480 MHz. ``rst_n`` is active low. It is asserted
asynchronously and released synchronously inside the block. Section 13
gives the effect of reset.

Requester ports
---------------

The 16 requester ports are given in the following table. Each signal is a
packed array with one element per port, and element p belongs to port p.

.. list-table::
   :header-rows: 1
   :widths: 24 8 24 44

   * - Name
     - Dir
     - Type
     - Meaning
   * - ``rn_hn_req_valid``
     - in
     - ``logic [15:0]``
     - REQ valid, one credit used per cycle
   * - ``rn_hn_req``
     - in
     - ``lhn_req_t [15:0]``
     - Request (section 3.1)
   * - ``hn_rn_req_credit``
     - out
     - ``logic [15:0]``
     - One REQ credit returned per cycle high
   * - ``rn_hn_rsp_valid``
     - in
     - ``logic [15:0]``
     - RSP in valid, one credit used per cycle
   * - ``rn_hn_rsp``
     - in
     - ``lhn_rspi_t [15:0]``
     - Snoop response or completion acknowledgment (section 3.2)
   * - ``hn_rn_rsp_credit``
     - out
     - ``logic [15:0]``
     - One RSP in credit returned per cycle high
   * - ``rn_hn_dat_valid``
     - in
     - ``logic [15:0]``
     - DAT in valid, one credit used per beat
   * - ``rn_hn_dat``
     - in
     - ``lhn_dat_t [15:0]``
     - Data beat to the home (section 3.3)
   * - ``hn_rn_dat_credit``
     - out
     - ``logic [15:0]``
     - One DAT in credit returned per cycle high
   * - ``hn_rn_snp_valid``
     - out
     - ``logic [15:0]``
     - Snoop valid
   * - ``hn_rn_snp``
     - out
     - ``lhn_snp_t [15:0]``
     - Snoop (section 3.4)
   * - ``rn_hn_snp_ready``
     - in
     - ``logic [15:0]``
     - Snoop ready
   * - ``hn_rn_rsp_valid``
     - out
     - ``logic [15:0]``
     - RSP out valid
   * - ``hn_rn_rsp``
     - out
     - ``lhn_rspo_t [15:0]``
     - Response to the requester (section 3.5)
   * - ``rn_hn_rsp_ready``
     - in
     - ``logic [15:0]``
     - RSP out ready
   * - ``hn_rn_dat_valid``
     - out
     - ``logic [15:0]``
     - DAT out valid
   * - ``hn_rn_dat``
     - out
     - ``lhn_dat_t [15:0]``
     - Data beat to the requester (section 3.3)
   * - ``rn_hn_dat_ready``
     - in
     - ``logic [15:0]``
     - DAT out ready

I/O port
--------

The AXI4 slave of the I/O port is given in the following table. The channel
structs are those of the package, with an 8-bit ID, 48-bit address and
256-bit data.

.. list-table::
   :header-rows: 1
   :widths: 24 8 24 44

   * - Name
     - Dir
     - Type
     - Meaning
   * - ``io_hn_aw_valid``, ``hn_io_aw_ready``
     - in, out
     - ``logic``
     - Write address handshake
   * - ``io_hn_aw``
     - in
     - ``lhn_axi_ax_t``
     - Write address channel
   * - ``io_hn_w_valid``, ``hn_io_w_ready``
     - in, out
     - ``logic``
     - Write data handshake
   * - ``io_hn_w``
     - in
     - ``lhn_axi_w_t``
     - Write data channel
   * - ``hn_io_b_valid``, ``io_hn_b_ready``
     - out, in
     - ``logic``
     - Write response handshake
   * - ``hn_io_b``
     - out
     - ``lhn_axi_b_t``
     - Write response channel
   * - ``io_hn_ar_valid``, ``hn_io_ar_ready``
     - in, out
     - ``logic``
     - Read address handshake
   * - ``io_hn_ar``
     - in
     - ``lhn_axi_ax_t``
     - Read address channel
   * - ``hn_io_r_valid``, ``io_hn_r_ready``
     - out, in
     - ``logic``
     - Read data handshake
   * - ``hn_io_r``
     - out
     - ``lhn_axi_r_t``
     - Read data channel

Memory masters
--------------

The four AXI4 memory masters are given in the following table. Each signal is
a packed array with one element per slice, and element s belongs to slice s.

.. list-table::
   :header-rows: 1
   :widths: 24 8 24 44

   * - Name
     - Dir
     - Type
     - Meaning
   * - ``hn_mem_aw_valid``, ``mem_hn_aw_ready``
     - out, in
     - ``logic [3:0]``
     - Write address handshake
   * - ``hn_mem_aw``
     - out
     - ``lhn_axi_ax_t [3:0]``
     - Write address channel
   * - ``hn_mem_w_valid``, ``mem_hn_w_ready``
     - out, in
     - ``logic [3:0]``
     - Write data handshake
   * - ``hn_mem_w``
     - out
     - ``lhn_axi_w_t [3:0]``
     - Write data channel
   * - ``mem_hn_b_valid``, ``hn_mem_b_ready``
     - in, out
     - ``logic [3:0]``
     - Write response handshake
   * - ``mem_hn_b``
     - in
     - ``lhn_axi_b_t [3:0]``
     - Write response channel
   * - ``hn_mem_ar_valid``, ``mem_hn_ar_ready``
     - out, in
     - ``logic [3:0]``
     - Read address handshake
   * - ``hn_mem_ar``
     - out
     - ``lhn_axi_ax_t [3:0]``
     - Read address channel
   * - ``mem_hn_r_valid``, ``hn_mem_r_ready``
     - in, out
     - ``logic [3:0]``
     - Read data handshake
   * - ``mem_hn_r``
     - in
     - ``lhn_axi_r_t [3:0]``
     - Read data channel

The fields that the memory masters drive are given in the following table.

=============  ==============================================================
Field          Value
=============  ==============================================================
ARID           Tracker entry of the read (0 to 63), upper two bits zero
AWID           Write table slot (0 to 31), upper three bits zero
AxADDR         Line address, bits 5:0 zero
AxLEN          1 (two beats)
AxSIZE         5 (32 bytes)
AxBURST        INCR
AxLOCK         0
AxCACHE        0b0011
AxPROT         0b000
AxQOS          0
WSTRB          All ones
=============  ==============================================================

Each master has at most 64 reads and 32 writes outstanding. The memory may
return R and B responses of different IDs in any order and may interleave
the R beats of different IDs. W beats are sent in AW order, and a master
may drive W before its AW is accepted. Two writes of one line are issued in
order, the second only after the B response of the first. A read of a line
is issued only after the B response of every earlier write of that line, so
a read always returns the data last written. Beat 0 of a line holds bytes 0
to 31.

APB and interrupt
-----------------

The APB4 slave and the interrupt are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 24 8 24 44

   * - Name
     - Dir
     - Type
     - Meaning
   * - ``apb_hn_psel``
     - in
     - ``logic``
     - Select
   * - ``apb_hn_penable``
     - in
     - ``logic``
     - Access phase
   * - ``apb_hn_pwrite``
     - in
     - ``logic``
     - Write
   * - ``apb_hn_paddr``
     - in
     - ``logic [11:0]``
     - Byte address
   * - ``apb_hn_pwdata``
     - in
     - ``logic [31:0]``
     - Write data
   * - ``apb_hn_pstrb``
     - in
     - ``logic [3:0]``
     - Write strobes (ignored)
   * - ``apb_hn_pprot``
     - in
     - ``logic [2:0]``
     - Protection (ignored)
   * - ``hn_apb_pready``
     - out
     - ``logic``
     - Ready (section 12.1)
   * - ``hn_apb_prdata``
     - out
     - ``logic [31:0]``
     - Read data
   * - ``hn_apb_pslverr``
     - out
     - ``logic``
     - Error response (section 12.1)
   * - ``hn_irq``
     - out
     - ``logic``
     - Level interrupt (section 12.4)

===============
Message formats
===============

The messages are packed structs of the package. The fields are listed from
the most significant bit down, with their bit positions in the packed
struct. The DAT format is shared by DAT in and DAT out.

REQ
---

The request format ``lhn_req_t`` (64 bits) is given in the following table.

============  =====  =======  ===============================================
Field         Width  Bits     Meaning
============  =====  =======  ===============================================
addr          48     63:16    Byte address. Line requests ignore bits 5:0.
opcode        4      15:12    ``lhn_opcode_e``
atomic_op     4      11:8     ``lhn_atomic_op_e``, ATOMIC only
atomic_size   1      7        ``lhn_atomic_size_e``, ATOMIC only
txn_id        6      6:1      Requester transaction ID
resend        1      0        Resent after a credit grant
============  =====  =======  ===============================================

RSP in
------

The format ``lhn_rspi_t`` (14 bits) of snoop responses and acknowledgments is
given in the following table.

=============  =====  =====  ================================================
Field          Width  Bits   Meaning
=============  =====  =====  ================================================
opcode         1      13     ``lhn_rspi_opcode_e``
htid           8      12:5   HTID of the snoop or of the completion
new_state      3      4:2    SNP_RESP: the requester's state after the snoop
data_to_home   1      1      SNP_RESP: both beats sent to the home
forwarded      1      0      SNP_RESP: both beats sent to ``fwd_port``
=============  =====  =====  ================================================

For COMP_ACK only opcode and htid are meaningful.

DAT
---

The data beat format ``lhn_dat_t`` (315 bits) is given in the following
table.

==========  =====  ========  =================================================
Field       Width  Bits      Meaning
==========  =====  ========  =================================================
opcode      2      314:313   ``lhn_dat_opcode_e``
htid        8      312:305   HTID of the transaction
tgt_port    5      304:300   Port the beat is for (DAT out and DAT_FWD)
txn_id      6      299:294   Requester transaction ID (DAT out and DAT_FWD)
state       3      293:291   Granted state (DAT out and DAT_FWD)
beat        1      290       0 for bytes 0 to 31, 1 for bytes 32 to 63
poison      1      289       Data of this beat is poisoned
resp_err    1      288       The transaction failed (DAT out only)
be          32     287:256   Byte enables, bit k for byte k of the beat
data        256    255:0     Data, byte k in ``data[8k+7:8k]``
==========  =====  ========  =================================================

The use of the fields by each DAT opcode is given in the following table.
Fields marked "ignored" are not meaningful and must be ignored by the
receiver.

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - Opcode
     - Link
     - Fields
   * - DAT_WRITE
     - DAT in
     - htid from WR_GO, beat, be, poison, data. tgt_port, txn_id, state and
       resp_err ignored.
   * - DAT_SNOOP
     - DAT in
     - htid from the snoop, beat, poison, data. be, tgt_port, txn_id, state
       and resp_err ignored, and the whole beat is taken.
   * - DAT_FWD
     - DAT in, DAT out
     - tgt_port = ``fwd_port`` and txn_id = ``fwd_txn_id`` of the snoop,
       htid of the snoop, state chosen by the owner (section 7), beat,
       poison, data, be all ones, resp_err 0. The home passes the beat on
       unchanged to ``tgt_port``.
   * - DAT_READ
     - DAT out
     - tgt_port, txn_id and htid of the transaction, state granted, beat,
       poison, resp_err, data. be is all ones for line data, and selects
       the returned bytes of an atomic's old-value beat.

SNP
---

The snoop format ``lhn_snp_t`` (64 bits) is given in the following table.

==========  =====  =======  ==================================================
Field       Width  Bits     Meaning
==========  =====  =======  ==================================================
opcode      3      63:61    ``lhn_snp_opcode_e``
line_addr   42     60:19    ``PA[47:6]`` of the line
htid        8      18:11    HTID of the home transaction
fwd_port    5      10:6     Requester of the forwarded data (forwards only)
fwd_txn_id  6      5:0      Its transaction ID (forwards only)
==========  =====  =======  ==================================================

RSP out
-------

The response format ``lhn_rspo_t`` (23 bits) is given in the following table.

============  =====  =======  ================================================
Field         Width  Bits     Meaning
============  =====  =======  ================================================
opcode        3      22:20    ``lhn_rspo_opcode_e``
txn_id        6      19:14    Requester transaction ID
htid          8      13:6     HTID of the home transaction
state         3      5:3      Granted state
slice         2      2:1      Slice of a RETRY or CRD_GRANT
retry_class   1      0        Class of a RETRY or CRD_GRANT
============  =====  =======  ================================================

The fields that each RSP out opcode carries are given in the following table.
Fields not listed are ignored by the requester.

============  ===============================================================
Opcode        Meaningful fields
============  ===============================================================
COMP          txn_id, htid, state (E or M for UPGRADE, I otherwise)
COMP_FAIL     txn_id, htid
WR_GO         txn_id, htid (the htid that the data beats must carry)
RETRY         txn_id, slice, retry_class
CRD_GRANT     slice, retry_class
ERROR         txn_id
============  ===============================================================

Encodings
---------

The request opcodes ``lhn_opcode_e`` are given in the following table.
Codes 4'hA to 4'hF are illegal at all ports. Codes 4'hC to 4'hE name the
home's internal transactions, which appear in the capture registers only.

=====  =================  ===================================================
Code   Opcode             Use
=====  =================  ===================================================
0x0    RD_SHARED          Read for a shared copy
0x1    RD_UNIQUE          Read for a writable copy
0x2    UPGRADE            Make a shared or owned copy writable
0x3    WB_DIRTY           Evict a dirty line (M or O) with data
0x4    WB_CLEAN           Evict a clean line (E or S), data if asked
0x5    EVICT              Evict a clean line (E or S) without data
0x6    WR_UNIQUE_PTL      Write bytes of a line the requester does not hold
0x7    WR_UNIQUE_FULL     Write a whole line the requester does not hold
0x8    ATOMIC             Far atomic on 32 or 64 bits of a line the
                          requester does not hold
0x9    READ_ONCE          Read without caching, I/O port only
0xC    BINV               Internal back-invalidation
0xD    CLEAN              Internal maintenance clean
0xE    CLEAN_INV          Internal maintenance clean and invalidate
=====  =================  ===================================================

The atomic operations ``lhn_atomic_op_e`` and sizes ``lhn_atomic_size_e``
are given in the following table. Codes 4'hA to 4'hF are illegal.

=====  =====  ================================================================
Code   Op     New value stored (old is the value before, opd the operand)
=====  =====  ================================================================
0x0    ADD    old + opd, modulo 2^size
0x1    AND    old AND opd
0x2    OR     old OR opd
0x3    XOR    old XOR opd
0x4    SMAX   Larger of old and opd as signed integers
0x5    SMIN   Smaller of old and opd as signed integers
0x6    UMAX   Larger of old and opd as unsigned integers
0x7    UMIN   Smaller of old and opd as unsigned integers
0x8    SWAP   opd
0x9    CAS    swap value if old equals the compare value, else old
=====  =====  ================================================================

atomic_size 0 selects 32 bits and 1 selects 64 bits. The other encodings are
given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Type
     - Encoding
   * - ``lhn_cstate_e``
     - I = 0, S = 1, E = 2, M = 3, O = 4. Values 5 to 7 are never sent.
   * - ``lhn_sf_state_e``
     - I = 0 (way invalid), S = 1 (sharers only), O = 2 (owner with dirty
       data, possibly sharers), U = 3 (one holder in E or M). Seen only in
       the capture registers and the testbench.
   * - ``lhn_snp_opcode_e``
     - FWD_SHARED = 0, FWD_UNIQUE = 1, INV = 2, INV_DATA = 3, ONCE = 4,
       CLEAN = 5
   * - ``lhn_rspo_opcode_e``
     - COMP = 0, COMP_FAIL = 1, WR_GO = 2, RETRY = 3, CRD_GRANT = 4,
       ERROR = 5
   * - ``lhn_rspi_opcode_e``
     - SNP_RESP = 0, COMP_ACK = 1
   * - ``lhn_dat_opcode_e``
     - DAT_WRITE = 0, DAT_SNOOP = 1, DAT_FWD = 2, DAT_READ = 3
   * - ``lhn_retry_class_e``
     - GENERAL = 0 (all requests other than evictions), EVICT = 1
       (WB_DIRTY, WB_CLEAN and EVICT)

=============
Link protocol
=============

Each requester port has six links. REQ, RSP in and DAT in run from the
requester to the home and are credited. SNP, RSP out and DAT out run from the
home to the requester and use valid and ready. The credit counts are given
in the following table.

=========  =======  ==========================================================
Link       Credits  Unit
=========  =======  ==========================================================
REQ        4        One request
RSP in     4        One SNP_RESP or COMP_ACK
DAT in     4        One beat
=========  =======  ==========================================================

Credited links
--------------

A requester may drive valid on a credited link only while it holds a credit
of that link. Each cycle with valid high delivers one message and uses one
credit, and the home accepts it in that cycle. The home returns a credit by
driving the link's ``hn_rn_*_credit`` high for one cycle, and each cycle with
the signal high returns one credit. A requester holds zero credits after
reset. Once all slices have finished initialization (section 13), the home
returns the full count of each link as consecutive single-cycle pulses, one
per cycle, on all three links of all 16 ports in parallel. No credit is
returned while any part of the block is in reset or initializing. A
requester never holds more credits than the counts of the table, and the
home asserts this.

Valid and ready links
---------------------

On SNP, RSP out and DAT out a message is transferred in a cycle where valid
and ready are both high. The home keeps the message stable while valid is
high and ready is low, and never drops valid before the transfer. Ready may
be low for any bounded time, and may depend on valid. The requester must not
make ready wait on a message that it is yet to receive from the home
(obligations 2 and 3 of section 5).

Data beats
----------

A line is two beats. Beat 0 carries bytes 0 to 31 and beat 1 bytes 32 to 63,
and all senders, home or requester, send beat 0 before beat 1. Beats of
different lines may interleave on any DAT link, in any order between lines.
An atomic's operand and old value are a single beat with beat = 0.

=====================
Requester obligations
=====================

The home is free of deadlock and keeps coherence only if every requester
keeps the rules of the following list. The requester model of the testbench
checks each of them.

1. A requester has at most one outstanding request per line, evictions
   included.
2. Snoops are accepted and answered without waiting for any of the
   requester's own requests.
3. RSP out and DAT out are accepted without waiting for anything from the
   home. Ready may be low for a bounded number of cycles.
4. A line with an eviction outstanding keeps its data and answers snoops
   from its state before the eviction, forwarding data where the snoop asks
   for it, until the home answers the eviction with WR_GO or COMP.
5. Each completion of RD_SHARED, RD_UNIQUE or UPGRADE, a COMP_FAIL and a
   read that failed included, is acknowledged with one COMP_ACK after both
   data beats or the completion have arrived.
6. A retried request is held. It is resent with resend = 1 only after a
   CRD_GRANT of the same slice and class, and the oldest retried request of
   that slice and class is resent first.
7. A line is never dropped silently. It leaves the cache only by WB_DIRTY,
   WB_CLEAN or EVICT, or by a snoop. The change from E to M is silent.

A txn_id is unique among the requester's outstanding requests, and a
retried request keeps its txn_id until it completes. READ_ONCE is issued
only by the I/O port.

=================
Transaction flows
=================

The messages that each request causes at the requester's own port are given
in the following table. Snoops to other requesters are described in
sections 7 and 8.

.. list-table::
   :header-rows: 1
   :widths: 20 44 36

   * - Request
     - Home answers
     - Requester then
   * - RD_SHARED, RD_UNIQUE
     - Two DAT out beats, DAT_READ from the home or DAT_FWD from the owner,
       each with txn_id, htid and the granted state
     - Sends COMP_ACK with the htid after both beats
   * - UPGRADE
     - COMP (state E or M) or COMP_FAIL, with htid
     - Sends COMP_ACK. After COMP_FAIL its copy is gone, and it issues
       RD_UNIQUE if it still needs the line.
   * - WB_DIRTY, WB_CLEAN, EVICT
     - WR_GO (htid) or COMP
     - After WR_GO sends both beats (DAT_WRITE, htid) and is done. After
       COMP sends nothing. The line is I in both cases.
   * - WR_UNIQUE_PTL, WR_UNIQUE_FULL
     - WR_GO (htid), then COMP or ERROR once the write is done
     - Sends both beats (DAT_WRITE, htid) after WR_GO
   * - ATOMIC
     - WR_GO (htid), then one DAT out beat (DAT_READ, beat 0) with the old
       value
     - Sends one operand beat (DAT_WRITE, beat 0, htid) after WR_GO
   * - READ_ONCE
     - Two DAT out beats (DAT_READ, state I)
     - Nothing
   * - Any
     - RETRY (txn_id, slice, class)
     - Holds the request and resends it after CRD_GRANT (section 6.2)
   * - Any
     - ERROR (txn_id)
     - The transaction has ended. No acknowledgment is sent.

A transaction has ended for the requester when it has sent COMP_ACK (reads
and upgrades), its data beats (evictions after WR_GO), or received COMP
(evictions without data, writes), the old-value beat (atomics), both beats
(READ_ONCE) or ERROR. Only then may its txn_id be reused and a new request
to the line be issued.

Write data and atomic operands
------------------------------

WR_UNIQUE_PTL always sends both beats, and a beat may have all byte
enables low. A byte is written when its enable is set. WR_UNIQUE_FULL sends
both beats with all enables set, and the home writes all 64 bytes whatever
the enables. WB_DIRTY and WB_CLEAN also send both beats with all enables
set, and the home takes all 64 bytes. Poison in a write beat marks each
64-bit word with an enabled byte as poisoned.

An ATOMIC address is the byte address of its operand and must be aligned to
4 bytes (32-bit) or 8 bytes (64-bit). The operand beat carries the operand
right-aligned in ``data[63:0]``, or ``data[31:0]`` for 32 bits, whatever the
address. For CAS, ``data[63:0]`` (``data[31:0]``) holds the compare value
and ``data[127:64]`` (``data[63:32]``) the swap value. The operand beat's be
is ignored, and its poison applies to the whole operand (section 8.7). The
old-value beat returns the old value right-aligned in ``data[63:0]``
(``data[31:0]``), with be set for bytes 0 to 7 (0 to 3), all other data bits
zero and state I. The line is written whether or not a CAS matches. Bytes
are little endian, and a 64-bit word of the line occupies bytes 8w to
8w + 7.

Retry and credit grants
-----------------------

Each slice has two retry classes, GENERAL and EVICT. An eviction may use a
general entry. The pool of GENERAL is the general entries. The pool of
EVICT is the eviction entries, together with the general entries while no
general request waits for its grant or is held. A request without the
resend flag (a new request) is accepted, held or retried. It is accepted
when its class has a free entry and no retried request of its class waits
for its grant, or when it is held and has its turn (below). It is never
accepted ahead of a retried request of its own line that has not yet been
resent.

RETRY returns the txn_id, slice and class. The slice keeps its retried
requests in first-retry order per class, and as entries free up it sends
CRD_GRANT to the port of the oldest one, reserving an entry for it. A resend
(resend = 1) is always accepted into the reserved entry and is never retried
or held, so no request is retried more than once. A freed general entry
goes to the EVICT class when no general request is waiting or held.

A new request that cannot be accepted is held at the front of its slice's
request queue, neither accepted nor retried, while all the conditions of
the following list hold. It is retried in the first cycle in which one of
them fails.

1. It has been held for fewer than 64 cycles.
2. No retried request of its class that has not yet been resent may be for
   its line. The slice compares lines by a hash, so a request can also be
   retried here for a retried request of another line, and either outcome
   is then correct.
3. An entry of its class's pool holds a transaction that needs no further
   request to finish, that is, an entry that is neither free, nor reserved
   for a resend, nor holding a resend that waits for an older one.
4. An entry of its class's pool has been free in at least one of the last
   16 cycles.

A new request is also held, even when its class has a free entry, while 16
or more transactions of the slice waited for a lookup, a first one or one
after a replay, in the cycle before. That hold ends after the same 64
cycles, and the request is then accepted or retried by the rules above. The cycles of a hold are counted from the first cycle in which the
request is at the front of the queue. A request that is retried sends its
RETRY through the slice's RSP out queue like any response. With RSP out ready
at every port, the RETRY of a request held for the full 64 cycles is valid at
its port no later than 80 cycles after the port accepted the request, when no
other request to the slice is ahead of it.

While retried requests of its class wait for their grants, a held request
has its turn when a CRD_GRANT of its class has been sent since a new request
of the class was last accepted, or when 16 CRD_GRANTs of its class wait for
their resends. It then takes the next free entry ahead of the oldest retried
request. Freed entries therefore go in turn to the retried requests and to
the held requests, and all go to held requests while 16 grants of the class
wait. A held request waits for at most two such entries.

A CRD_GRANT waits for its resend from the cycle in which it is sent until
the slice links the resend. The slice links the resends of a class in grant
order, so a resend that arrives early is counted until every older resend of
its class has arrived. The ports cannot see this count exactly. The limit of
16 keeps entries free for work when requesters send their resends behind
their new requests, which obligation 6 allows. The time that a retried
request waits for its grant therefore also depends on the other requesters'
resend delay, which this specification does not bound.

A class leaves retry when no retried request of the class waits for its
grant. A held request keeps every new request behind it from being retried
for lack of an entry, but new requests are still retried under the
conditions of the list above. A class therefore stays in retry while new
requests of the class are retried as fast as its grants are linked.

The requests behind a held request wait in the fabric and in their ports'
REQ slots. A port shares its four REQ slots among the four slices, so a
slice that holds requests can delay a port's requests to the other slices
until the slots that it fills move on.

A class can be granted in a cycle in which the RETRY of its oldest retried
request has been sent, an entry of its pool is free, the CRD_GRANT can be
sent and fewer than 16 CRD_GRANTs of the class wait for their resends. A
class is held back in at most three such cycles between its grants, one to
load the head of its retry FIFO from RAM, one for a grant to the other class
and one for an entry taken by a held request in its turn. Its grants follow
first-retry order. A retried request with k retried requests of the same
slice and class ahead of it therefore receives its CRD_GRANT within 3(k + 1)
cycles in which its class can be granted but is not, and k is at most 1,087
(17 x 64 - 1).

======
Snoops
======

A requester answers each snoop with one SNP_RESP that carries the
snoop's htid. The state changes and data movements are given in the
following table. A snoop for a line the requester does not hold, or no
longer holds because its eviction has completed, is answered with new_state
I and no data. A requester with an eviction outstanding answers from its
state before the eviction (obligation 4).

.. list-table::
   :header-rows: 1
   :widths: 14 8 12 22 44

   * - Snoop
     - From
     - New state
     - Data
     - Sent to
   * - FWD_SHARED
     - M
     - O
     - forwarded, state S
     - Owner, to give a shared copy to ``fwd_port``
   * - FWD_SHARED
     - O
     - O
     - forwarded, state S
     -
   * - FWD_SHARED
     - E
     - S
     - forwarded, state S
     -
   * - FWD_UNIQUE
     - M
     - I
     - forwarded, state M
     - Sole holder, to give a writable copy to ``fwd_port``
   * - FWD_UNIQUE
     - O
     - I
     - forwarded, state M
     -
   * - FWD_UNIQUE
     - E
     - I
     - forwarded, state E
     -
   * - INV
     - M, O, E, S
     - I
     - none
     - Any holder whose data is not needed
   * - INV_DATA
     - M, O
     - I
     - to home
     - Owner or sole holder whose data is needed
   * - INV_DATA
     - E, S
     - I
     - none
     -
   * - ONCE
     - M, O, E
     - unchanged
     - to home
     - Owner or sole holder, for READ_ONCE
   * - CLEAN
     - M
     - E
     - to home
     - Owner or sole holder, for maintenance
   * - CLEAN
     - O
     - S
     - to home
     -
   * - CLEAN
     - E
     - E
     - none
     -

FWD_SHARED, FWD_UNIQUE, ONCE and CLEAN are never sent to a holder in S.
"To home" means SNP_RESP with data_to_home = 1 and both beats as DAT_SNOOP
with the snoop's htid. "Forwarded" means SNP_RESP with forwarded = 1 and
both beats as DAT_FWD to ``fwd_port``, with txn_id = ``fwd_txn_id``, htid
of the snoop and the state of the table. The SNP_RESP and the data beats
may be sent in any order. A forwarded beat reaches the requester on its DAT
out through the line's slice without entering the tracker.

A requester can receive a snoop for a line while its own request for that
line waits at the home (UPGRADE or RD_UNIQUE from S, and evictions), and it
answers from its current state. It never receives a snoop of a later
transaction for a line whose read or upgrade it has not yet acknowledged,
because the home holds the line until COMP_ACK.

The slice that sent a snoop checks each SNP_RESP against it. The new states
that an answer may report are given in the following table. State I is
allowed for every snoop, because the requester may no longer hold the line.

==========================  ====================
Snoop                       Allowed new_state
==========================  ====================
FWD_SHARED                  I, S, O
FWD_UNIQUE, INV, INV_DATA   I
ONCE                        I, E, M, O
CLEAN                       I, S, E
==========================  ====================

An answer that reports any other value, 5 to 7 included, is a protocol
error with cause BAD_SNP_STATE (section 10). The home then takes the answer
as if it had reported I for FWD_UNIQUE, INV and INV_DATA, and O for
FWD_SHARED, ONCE and CLEAN, and takes its data flags as sent. The
transaction goes on by its row in section 8 with that state. For example a
FWD_SHARED in row R4 answered E with forwarded data leaves O(u, {u, R}), and
R keeps the forwarded beats.

The owner of an O line holds it dirty, so it must answer INV_DATA and CLEAN
with data_to_home = 1. An answer of the recorded owner o of an O(o, P) line
to INV_DATA (rows R8, W3, A3, B2 and I2) or CLEAN (row C2) with
data_to_home = 0 is a protocol error with cause OWNER_NO_DATA. The home then
stands in for the missing data with two beats of zero data and poison = 1,
which it takes as o's data, so every byte that no one else supplies is
stored or returned poisoned. The outcome of each row is given in section
8.7. An answer can have both errors, and each is then logged.

================
Request outcomes
================

The outcome of a request depends on the SF state of its line when the
request reaches the head of the line's order (section 9), that is after
every earlier transaction on the line has completed. The states are I (no
SF entry), S(P) (sharers P, no owner), O(o, P) (owner o with dirty data, P
the holders with o included) and U(u) (one holder u in E or M, P = {u}). R
is the requester, and R is a holder when it is in P. "SLC/mem" means the SLC
copy when the SLC holds the line, otherwise memory. Where the table names a
response "after answers", it is sent only after all snoops of the
transaction has been answered and all snoop data has arrived, so a write is
acknowledged only after every invalidation has been collected.

A row whose snoops leave the line without holders (W2 to W4, W6, A2 to A4,
I1 with holders, I2, I3 and B1 to B3) keeps the line's SF way valid until
every snoop has been answered. The way is freed in the transaction's
completion pass, which the home makes after the last answer and before the
line's next transaction. Until then the way is held by the transaction, so a
lookup that needs a way of the set waits for it as for any other held way
(section 9) and takes it, without a back-invalidation, once it is freed. A
forwarded read (rows R3, R4, R7 and R9) likewise writes its SF state in its
completion pass.

The rows for reads, upgrades, evictions, I/O writes, READ_ONCE and the
internal transactions follow the decision procedure of the message-level
protocol model, which is described in the protocol models document. ATOMIC
and writes from requester ports are not in that model. Rows R10, U4 and E7
are requester protocol errors in the model and here alike.

Reads
-----

The outcomes of RD_SHARED and RD_UNIQUE are given in the following table.
The data always arrives as two beats with the granted state, and R answers
with COMP_ACK.

.. list-table::
   :header-rows: 1
   :widths: 6 13 16 17 14 12 10 12

   * - Row
     - Request, SF
     - Snoops
     - Data to R
     - Granted
     - SF after
     - SLC
     - Response
   * - R1
     - RD_SHARED, I
     - none
     - SLC/mem
     - E
     - U(R)
     - unchanged
     - DAT_READ
   * - R2
     - RD_SHARED, S(P)
     - none
     - SLC/mem
     - S
     - S(P + R)
     - unchanged
     - DAT_READ
   * - R3
     - RD_SHARED, O(o, P), R not o
     - FWD_SHARED to o
     - from o
     - S
     - O(o, P + R)
     - unchanged
     - DAT_FWD
   * - R4
     - RD_SHARED, U(u), R not u
     - FWD_SHARED to u
     - from u
     - S
     - O(u, {u, R}) if u answers O, else S({u, R})
     - unchanged
     - DAT_FWD
   * - R5
     - RD_UNIQUE, I
     - none
     - SLC/mem
     - M if the SLC copy was dirty, else E
     - U(R)
     - hit invalidated
     - DAT_READ
   * - R6
     - RD_UNIQUE, S(P)
     - INV to P - R
     - SLC/mem
     - M if the SLC copy was dirty, else E
     - U(R)
     - hit invalidated
     - DAT_READ after answers
   * - R7
     - RD_UNIQUE, O(o, P), P - R = {o}
     - FWD_UNIQUE to o
     - from o
     - M
     - U(R)
     - unchanged
     - DAT_FWD
   * - R8
     - RD_UNIQUE, O(o, P), R not o, P - R larger than {o}
     - INV_DATA to o, INV to P - o - R
     - o's data through the home
     - M
     - U(R)
     - unchanged
     - DAT_READ after answers
   * - R9
     - RD_UNIQUE, U(u), R not u
     - FWD_UNIQUE to u
     - from u
     - M if u was M, E if u was E
     - U(R)
     - unchanged
     - DAT_FWD
   * - R10
     - RD_SHARED or RD_UNIQUE, O(o, P) with R = o, or U(u) with R = u;
       RD_SHARED, S(P) or O(o, P) with R in P
     - none
     - none
     - none
     - unchanged
     - unchanged
     - ERROR

A RD_SHARED from a requester that is already a holder, and a RD_UNIQUE from
the owner or the unique holder, are answered by row R10, the READ_FROM_OWNER
protocol error. A RD_UNIQUE from a sharer (rows R6 to R8) is legal and
replaces its copy.
While a line has an owner or a unique holder, an SLC copy of it may be stale
and is never returned. It is replaced or invalidated before the line has no
owner again (rows E1, W3, W4, B2, C2 and C3).

Upgrades
--------

The outcomes of UPGRADE are given in the following table. R answers COMP and
COMP_FAIL with COMP_ACK.

.. list-table::
   :header-rows: 1
   :widths: 6 26 22 10 12 24

   * - Row
     - SF before
     - Snoops
     - Granted
     - SF after
     - Response
   * - U1
     - S(P), R in P
     - INV to P - R
     - E
     - U(R)
     - COMP(E) after answers
   * - U2
     - O(o, P), R = o
     - INV to P - R
     - M
     - U(R)
     - COMP(M) after answers
   * - U3
     - O(o, P), R in P, R not o
     - INV to P - R, o included
     - M
     - U(R)
     - COMP(M) after answers
   * - U4
     - U(u), R = u
     - none
     - none
     - unchanged
     - ERROR
   * - U5
     - R not in P (I, S, O or U)
     - none
     - none
     - unchanged
     - COMP_FAIL

Row U2 lets a producer that has shared its modified line write it again
without a writeback. In row U3 the owner's dirty data is discarded, because
R's shared copy holds the same data and R becomes responsible for it. Row
U5 is the losing side of two racing upgrades (section 9). Row U4 is a
requester protocol error, because UPGRADE is legal only from S or O, and it
cannot arise from requesters that keep the obligations of section 5.

Evictions
---------

The outcomes of WB_DIRTY, WB_CLEAN and EVICT are given in the following
table. No eviction sends a snoop. "R removed" takes R out of P. An S entry
with no holder left becomes I, an O entry whose owner leaves becomes S(P -
R), or I when P - R is empty, and U(R) becomes I. Data that the home takes
is written into the SLC, into the hit way or a newly allocated way. A new
way is an invalid way of the set that no transaction holds when there is
one, otherwise the pseudo-LRU way among the ways that no transaction holds,
whose line is evicted (written to memory when dirty). A way whose tag the
same pass found uncorrectable is not taken. When no way of the set can be
taken, dirty data is written to memory instead and clean data is dropped.

.. list-table::
   :header-rows: 1
   :widths: 6 22 24 16 14 18

   * - Row
     - Request
     - Condition
     - SF after
     - SLC
     - Response
   * - E1
     - WB_DIRTY
     - R is o of O(o, P) or u of U(u)
     - R removed
     - line written dirty
     - WR_GO, then R's data
   * - E2
     - WB_CLEAN
     - R is u of U(u), SLC miss
     - I
     - line written clean
     - WR_GO, then R's data
   * - E3
     - WB_CLEAN
     - R is u of U(u), SLC hit
     - I
     - unchanged
     - COMP
   * - E4
     - EVICT
     - R is u of U(u)
     - I
     - unchanged
     - COMP
   * - E5
     - any eviction
     - R not a holder
     - unchanged
     - unchanged
     - COMP (stale)
   * - E6
     - any eviction
     - R a sharer of S(P), or of O(o, P) with R not o
     - R removed
     - unchanged
     - COMP
   * - E7
     - WB_CLEAN or EVICT
     - R is o of O(o, P)
     - unchanged
     - unchanged
     - ERROR

Row E5 answers an eviction that a snoop has overtaken. The requester's line
is already I, and no data moves. The owner of an O line must evict with
WB_DIRTY. A WB_CLEAN or EVICT from it is a requester protocol error (row
E7), and the SF keeps it as the owner. A WB_DIRTY from a holder that a CLEAN has turned
from O into S is answered by row E6, because the CLEAN has already written
its data to memory.

Writes and atomics
------------------

The outcomes of WR_UNIQUE_PTL, WR_UNIQUE_FULL and ATOMIC are given in the
following table. The SF entry always ends in I, and a row with snoops frees
its way in the completion pass. The line is written dirty
into the SLC, into the hit way on an SLC hit or a newly allocated way on a
miss, or to memory when no way of the set can be taken. WR_GO is sent after
answers, R then sends its data, and the response follows the write.

.. list-table::
   :header-rows: 1
   :widths: 6 22 12 28 32

   * - Row
     - Request
     - SF before
     - Snoops
     - Base data (bytes not written)
   * - W1
     - WR_UNIQUE_PTL
     - I
     - none
     - SLC/mem
   * - W2
     - WR_UNIQUE_PTL
     - S(P)
     - INV to P
     - SLC/mem
   * - W3
     - WR_UNIQUE_PTL
     - O(o, P)
     - INV_DATA to o, INV to P - o
     - o's data
   * - W4
     - WR_UNIQUE_PTL
     - U(u)
     - INV_DATA to u
     - u's data if u returned data, else SLC/mem
   * - W5
     - WR_UNIQUE_FULL
     - I
     - none
     - none
   * - W6
     - WR_UNIQUE_FULL
     - S, O or U
     - INV to every holder
     - none
   * - A1
     - ATOMIC
     - I
     - none
     - SLC/mem
   * - A2
     - ATOMIC
     - S(P)
     - INV to P
     - SLC/mem
   * - A3
     - ATOMIC
     - O(o, P)
     - INV_DATA to o, INV to P - o
     - o's data
   * - A4
     - ATOMIC
     - U(u)
     - INV_DATA to u
     - u's data if u returned data, else SLC/mem

Base data never replaces a byte that R has written. The SLC or memory is
read for the base only when no owner is snooped (rows W1, W2, A1 and A2) or
a unique holder has answered without data (rows W4 and A4). In rows W4, A3
and A4 the home therefore waits for the owner's answer before it reads the
base, and takes the SLC way for the line at that point. A memory read error
can fail such a request (section 8.7) only when the holder sent no data.
Row W3 takes its way at lookup and reads no base, because an O owner holds
the line dirty and must return it with INV_DATA. Row A2 reads its base at lookup but
also takes its SLC way after the last answer, because the result of an
atomic is written last. An O owner that answers
without data in rows W3 and A3 is replaced by poisoned data (section 7).
WR_UNIQUE_PTL and WR_UNIQUE_FULL are answered with COMP. An ATOMIC is
answered with its old-value beat, computed from the base data once every
snoop has been answered and the operand has arrived, and the new line is
written to the SLC. In row W6 a dirty owner's data is discarded,
because every byte is overwritten.

READ_ONCE
---------

The outcomes of READ_ONCE are given in the following table. The SF and the
SLC are never changed, and the beats carry state I.

=====  ==========  ==============  ==========================================
Row    SF before   Snoops          Data to the I/O port
=====  ==========  ==============  ==========================================
O1     I or S(P)   none            SLC/mem
O2     O(o, P)     ONCE to o       o's data through the home
O3     U(u)        ONCE to u       u's data through the home
=====  ==========  ==============  ==========================================

Internal transactions
---------------------

The home makes three kinds of transaction of its own. A back-invalidation
(BINV) frees an SF way for a lookup that needs one. CLEAN and CLEAN_INV are
made by the maintenance walk (section 12.7) for every line in the range.
Their outcomes are given in the following table. "To memory" means a write
through the write-back buffer to the slice's memory master.

.. list-table::
   :header-rows: 1
   :widths: 6 14 12 26 30 12

   * - Row
     - Kind
     - SF before
     - Snoops
     - Data and SLC
     - SF after
   * - B1
     - BINV
     - S(P)
     - INV to P
     - none
     - I
   * - B2
     - BINV
     - O(o, P)
     - INV_DATA to o, INV to P - o
     - o's data written dirty into the SLC (hit way, or a new way), or to
       memory when the set has no free way
     - I
   * - B3
     - BINV
     - U(u)
     - INV_DATA to u
     - u's data, if any, as in B2
     - I
   * - C1
     - CLEAN
     - I or S(P)
     - none
     - Dirty SLC copy to memory and marked clean
     - unchanged
   * - C2
     - CLEAN
     - O(o, P)
     - CLEAN to o
     - o's data to memory, SLC copy invalidated
     - S(P)
   * - C3
     - CLEAN
     - U(u)
     - CLEAN to u
     - u's data, if any, to memory and SLC copy invalidated. Without data,
       a dirty SLC copy to memory and marked clean.
     - U(u)
   * - I1
     - CLEAN_INV
     - I or S(P)
     - INV to P
     - Dirty SLC copy to memory, SLC copy invalidated (after the answers
       when P is not empty)
     - I
   * - I2
     - CLEAN_INV
     - O(o, P)
     - INV_DATA to o, INV to P - o
     - o's data to memory, SLC copy invalidated
     - I
   * - I3
     - CLEAN_INV
     - U(u)
     - INV_DATA to u
     - u's data, else a dirty SLC copy, to memory. SLC copy invalidated.
     - I

Owner data from a CLEAN is written to memory only, and the SLC copy is
invalidated because it may be stale.

Failed transactions
-------------------

A memory read fails when either of its beats is answered SLVERR or DECERR.
Every reader then treats the whole line as failed, so a failed beat poisons
the words of both beats. The outcomes of errors met by a transaction are
given in the following table. Section 10 lists the logging.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - RD_SHARED or RD_UNIQUE whose data comes from memory, memory read
       answered SLVERR or DECERR on either beat
     - Both beats carry resp_err = 1, poison = 1 and state I. R installs
       nothing (a RD_UNIQUE from S drops its S copy) and sends COMP_ACK. R
       is removed from the SF, so the SF ends as in the matching row
       without R (I for rows R1, R5 and R6).
   * - READ_ONCE, memory read failed
     - Both beats carry resp_err = 1, poison = 1 and state I.
   * - WR_UNIQUE_PTL whose base data comes from memory, memory read failed
     - Each word not written whole is stored poisoned. The response is
       ERROR instead of COMP.
   * - ATOMIC whose base data comes from memory, memory read failed
     - The old-value beat carries resp_err = 1 and poison = 1, and every
       word of the line is stored poisoned.
   * - FWD_SHARED, FWD_UNIQUE or ONCE answered without data
     - The request is answered with ERROR. The snooped holder's SF state
       follows its reported new state, and R is not added.
   * - INV_DATA answered without data by the owner of an O line, row R8
     - R receives both beats with poison = 1, resp_err = 0 and state M,
       after every answer, and answers with COMP_ACK. The SF ends U(R) and
       the SLC is unchanged.
   * - Same, row W3
     - R's bytes are stored. Each word that R does not write whole is
       stored poisoned, and its bytes that R did not write read as zero.
       The line is written dirty into the SLC as in row W3, the SF ends I
       and the response is COMP.
   * - Same, row A3
     - The old value is taken from zero data. The old-value beat carries
       poison = 1 and resp_err = 0, and every word of the line is stored
       poisoned. No base is read.
   * - Same, row B2
     - Every word of the line is written poisoned and dirty into the SLC
       (hit way or a new way), or to memory when the set has no free way.
       The SF way is freed.
   * - Same, row I2
     - Every word of the line is written poisoned to memory, the SLC copy
       is invalidated and the SF ends I.
   * - CLEAN answered without data by the owner of an O line, row C2
     - Every word of the line is written poisoned to memory, the SLC copy
       is invalidated and the SF ends S(P).
   * - SLC data word uncorrectable on a read
     - The beat that holds it carries poison = 1. The transaction is
       otherwise normal.
   * - Poisoned base word under a write or atomic
     - A write keeps the word poisoned unless it writes the word whole. An
       atomic on it returns the old value with poison = 1, resp_err = 0, and
       stores the result poisoned.
   * - Poisoned write beat
     - Each word with an enabled byte is stored poisoned. Later reads
       return it with poison = 1.
   * - Poisoned operand beat of an ATOMIC
     - The old-value beat carries poison = 1 and resp_err = 0. The word that
       holds the operand's bytes is stored poisoned, even by a CAS that
       does not match.
   * - SF entry uncorrectable
     - The way is invalidated and the request proceeds as in state I. The
       lines the way tracked are no longer coherent (fatal). A completion
       pass that finds its line's way uncorrectable still does the work of
       the row that its lookup took, because the lookup's snoops have been
       sent. Rows W2, W3 and A2 therefore fill the SLC and read the base
       no more than once. A forwarded read or a failed forward (rows R3, R4,
       R7 and R9) then writes no SF entry, so the new holder is not tracked.
   * - SLC tag uncorrectable
     - The way is invalidated and the request proceeds as an SLC miss. Dirty
       data in the way is lost (fatal).

A requester that receives poisoned data with resp_err = 0 holds the line in
the granted state, and the poison stays with the data.

===============================
Ordering and requests that meet
===============================

Requests to one line are serialized at the line's home slice. Each request
is stamped with the cycle in which its port accepted it, and each slice
allocates oldest stamp first, equal stamps going to the lower port number.
A retried request takes its place when its resend is allocated, and the
resends of one slice and class are placed in the order in which the slice
first retried them. Each transaction on a line completes before the next
one on that line starts its lookup. A read or upgrade completes at its
COMP_ACK, a write, atomic or eviction with data when its data has been
written, a READ_ONCE, an eviction answered COMP and a request answered ERROR
when the answer has been sent, and an internal transaction when its last
snoop answer and data write are done.

A write from a requester port therefore completes before its COMP reaches
the requester. Its data is sent only after WR_GO, so a READ_ONCE served
after the write can return the written bytes from the cycle in which the
write's last data beat is accepted, while the writer still waits for COMP.
This holds in every row of the write table, including rows W3 and W4 over
an owner, and matches an I/O write, whose lines can be read before its B
response.

The outcome wherever requests can meet on one address or one resource is
given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Meeting
     - Outcome
   * - Requests to one line from different ports
     - Served in acceptance order at the ports, equal cycles lower port
       first. Each sees the SF state left by the one before.
   * - Requests to different lines
     - Order free, on one slice or on different slices.
   * - Retried requests
     - Served in first-retry order per slice and class. A new request of
       that class is retried while a retried request of the class that
       may be for its line waits, so it cannot overtake one of its own
       line (section 6.2). No request is retried twice.
   * - 16 requesters with RD_UNIQUE or ATOMIC to one line
     - Completed in first-arrival order, each retried at most once.
   * - Two sharers upgrade one line
     - The first wins by row U1 (or U2, U3) and the loser's copy is
       invalidated by that transaction. The loser then gets COMP_FAIL (row
       U5), acknowledges it and issues RD_UNIQUE.
   * - WB_DIRTY crosses FWD_SHARED
     - The owner forwards a shared copy and goes to O. Its WB_DIRTY then
       gets WR_GO and its data is written into the SLC dirty (row E1), and
       the SF becomes S with the reader.
   * - WB_DIRTY crosses FWD_UNIQUE, INV or INV_DATA
     - The snoop takes the line (forwarded, dropped or sent home). The
       WB_DIRTY gets COMP (stale, row E5) and sends no data.
   * - WB_DIRTY crosses ONCE
     - The owner sends its data home and keeps the line. The WB_DIRTY then
       gets WR_GO (row E1).
   * - WB_DIRTY crosses CLEAN
     - The requester sends its data home (it goes to memory). From M it
       keeps the line in E, and the WB_DIRTY gets WR_GO (row E1). From O it
       keeps the line in S, and the WB_DIRTY gets COMP (row E6).
   * - WB_CLEAN or EVICT crosses any snoop
     - The snoop is answered from the pre-eviction state. If the snoop
       removed R, the eviction gets COMP (stale, row E5), otherwise rows E2,
       E3, E4 or E6.
   * - Back-invalidation of a line another port is reading
     - The back-invalidation is linked directly behind the active read. The
       read completes and the reader receives its data, then the reader's
       new copy is invalidated (row B1 to B3), and requests queued after the
       back-invalidation see state I and the data that it wrote back.
   * - Lookup needing an SF way in a set whose ways all have live
       transactions
     - A way is held from the lookup of its line's active transaction to
       that transaction's completion pass, and is never taken while held.
       The lookup waits until a way is released. A way that the releasing
       transaction freed is taken without a back-invalidation. When the
       released way's line still has requests that have not looked up, the
       oldest waiting lookup claims the way. A back-invalidation of its line
       is placed ahead of those requests, and the claiming lookup then takes
       the way. No request starves. A way whose line is being invalidated by
       a write, atomic, CLEAN_INV or back-invalidation is therefore released
       free, and is not claimed.
   * - I/O partial write to a line a core holds dirty
     - Row W3 or W4. The owner's data is taken home by INV_DATA, the written
       bytes are merged over it, and the core must read the line again.
   * - I/O full write to a line a core holds dirty
     - Row W6. The owner is invalidated and its data discarded.
   * - Compare-and-swap on a line shared by 15 ports
     - Row A2. All 15 sharers are invalidated, and the old-value beat is
       sent after the last INV is answered.
   * - I/O writes with the same AXI ID
     - Visible in issue order. A write's lines start only after every line
       of the previous write with that ID has completed.
   * - I/O writes with different AXI IDs
     - Order free. Overlapping bytes end with the value of either write,
       chosen per line.
   * - Lines of one I/O burst
     - Issued and completed in any order.
   * - I/O read and I/O write of one line
     - Order free, as between the AXI read and write channels. A read
       issued after the write's B response returns the written data.
   * - I/O reads with the same AXI ID
     - Data returned in AR order. Different IDs return in any order.
   * - Maintenance transaction and traffic on one line
     - The CLEAN or CLEAN_INV joins the line's order like a request. Earlier
       requests complete before it and later ones after it. A line written
       after its set index was walked may stay dirty. Done is reported only
       after the walk and after every memory write then pending in the slice
       has its B response.
   * - Maintenance and back-invalidation entries
     - Separate tracker entries, so neither waits for the other's pool.
   * - Two writes of one line to memory
     - Issued in order, the second after the first's B response.
   * - Memory read of a line with a write to memory pending
     - Issued after the write's B response, so it returns the written data.
   * - Atomic and reads of one line
     - Serialized like a write (rows A1 to A4).

======
Errors
======

Each error is logged in the registers of section 12: its class bit in
ERR_STATUS, the class counter ERR_COUNT, the capture block of the class if it
is free, and for protocol errors the counter PROTO_COUNT of the port
concerned. The errors, their causes and the block's response are given in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 28 14 32 26

   * - Error
     - Detected by
     - Response
     - Class, cause
   * - Request opcode 4'hA to 4'hF
     - port
     - ERROR (txn_id). The request never reaches a slice.
     - PROTOCOL, BAD_OPCODE
   * - READ_ONCE from a requester port
     - port
     - ERROR
     - PROTOCOL, READ_ONCE_PORT
   * - ATOMIC with atomic_op above CAS
     - port
     - ERROR
     - PROTOCOL, BAD_ATOMIC_OP
   * - ATOMIC not aligned to its size
     - port
     - ERROR
     - PROTOCOL, ATOMIC_ALIGN
   * - txn_id of an outstanding request reused
     - port
     - ERROR with that txn_id. The outstanding request continues.
     - PROTOCOL, TXN_ID_REUSE
   * - resend = 1 with no retried request of that txn_id
     - port or slice
     - ERROR
     - PROTOCOL, RESEND_NO_RETRY
   * - DAT in beat that no transaction of the port expects
     - port
     - Dropped
     - PROTOCOL, DAT_UNEXPECTED
   * - COMP_ACK that no transaction of the port expects, or whose tracker
       entry waits for none
     - port or slice
     - Dropped
     - PROTOCOL, ACK_UNEXPECTED
   * - RD_SHARED or RD_UNIQUE from the recorded owner (row R10)
     - slice
     - ERROR. The SF is unchanged.
     - PROTOCOL, READ_FROM_OWNER
   * - Forward or ONCE answered without data
     - slice
     - ERROR to the requester. Counted on the snooped port.
     - PROTOCOL, FWD_NO_DATA
   * - SNP_RESP whose new_state is not allowed for its snoop (section 7)
     - slice
     - Taken with the replacement state of section 7. Counted on the
       answering port.
     - PROTOCOL, BAD_SNP_STATE
   * - INV_DATA or CLEAN answered without data by the owner of an O line
     - slice
     - Poisoned data stands in for the owner's (sections 7 and 8.7).
       Counted on the answering port.
     - PROTOCOL, OWNER_NO_DATA
   * - SNP_RESP for which no snoop is outstanding
     - slice
     - Dropped
     - PROTOCOL, SNP_RESP_UNEXP
   * - Illegal AXI burst on the I/O port
     - I/O port
     - SLVERR (section 11.2). Counted on port 16.
     - PROTOCOL, IO_BAD_BURST
   * - Memory read SLVERR or DECERR
     - slice
     - Section 8.7
     - MEM_READ
   * - Memory write SLVERR or DECERR
     - slice
     - None. The line's data in memory is not updated.
     - MEM_WRITE
   * - Poisoned word written to memory
     - slice
     - Written with its stored data bits, because AXI4 carries no poison.
     - POISON_WR
   * - SF entry, single-bit error
     - slice
     - Corrected on the read
     - SF_CORR
   * - SF entry, double-bit error
     - slice
     - Way invalidated (fatal)
     - SF_UNCORR
   * - SLC tag, single-bit error
     - slice
     - Corrected on the read
     - TAG_CORR
   * - SLC tag, double-bit error
     - slice
     - Way invalidated (fatal)
     - TAG_UNCORR
   * - SLC data word, single-bit error
     - slice
     - Corrected on the read. A poisoned word is returned poisoned.
     - DATA_CORR
   * - SLC data word, double-bit error
     - slice
     - Word returned poisoned. It stays in error and is counted on each
       read until it is written.
     - DATA_UNCORR

A message that is dropped still returns its credit. A requester that
receives ERROR for a txn_id it reused cannot tell it from an answer to its
outstanding request, which is why reuse is an error. A poisoned word written
into the SLC keeps its poison as a data bit of its SECDED code word. It reads
back as poisoned and is not counted as DATA_UNCORR, and a single-bit error in
it, on the poison bit as well, is corrected without losing the poison.

==================
I/O coherence port
==================

The I/O port turns AXI4 transactions into coherent line requests on port
16. It has no SNP link and no presence bit, and it caches nothing. Reads
snoop an owner for its data, and writes invalidate every cached copy.

Transactions and lines
----------------------

The port accepts up to 64 read and 64 write transactions. ARREADY or
AWREADY is low while 64 of that kind are outstanding, until the R beat with
RLAST or the B response of one of them has been transferred. Up to 64 line
requests of reads and writes together are in flight, each with its own
txn_id.

All burst types (FIXED, INCR, WRAP) and all sizes from 1 to 32 bytes are
accepted with the lengths that AXI4 allows. The bytes that each beat
addresses follow the AXI4 rules for narrow and unaligned transfers. A
transaction is split into the 64-byte lines that its bytes fall in, and
each line becomes one request, chosen as in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Line of
     - Request
   * - A read
     - READ_ONCE. The R beats take their bytes from the line's data. Byte
       lanes not addressed by a beat are zero.
   * - A FIXED read
     - One READ_ONCE of the line. All beats return data from it.
   * - A write whose strobes cover all 64 bytes
     - WR_UNIQUE_FULL
   * - A write whose strobes cover some bytes of the line
     - WR_UNIQUE_PTL with those bytes enabled
   * - A write with no strobe set in the line
     - No request

The strobes of all beats of a write are collected per line before its
request is issued. When beats of a FIXED write address the same byte, the
later beat's data is written. WLAST is not checked, and the length is taken
from AWLEN. The port may keep WREADY low until the AW of the transaction has
been accepted.

Illegal bursts
--------------

A transaction with AxSIZE above 5, an INCR burst that crosses a 4 KiB
boundary, a WRAP burst whose length is not 2, 4, 8 or 16 or whose address is
not aligned to its size, or a FIXED or WRAP burst longer than 16 beats is
not split. A read returns AxLEN + 1 beats with SLVERR and zero data. A write
takes all its W beats and returns SLVERR on B. Each is logged as a
PROTOCOL error with cause IO_BAD_BURST on port 16.

Ordering and responses
----------------------

The lines of one transaction are issued and completed in any order. A write
transaction issues its first line only after every line of the previous
write with the same AWID has completed, and its B response follows the
completion of its own last line. Writes with the same AWID therefore become
visible in issue order, and their B responses are in issue order. Writes
with different AWIDs are not ordered.

R beats of transactions with the same ARID are returned in AR order. The
beats of one transaction are returned together, in burst order, and never
interleaved with another transaction's beats. Transactions with different
ARIDs are returned in any order. Reads and writes are not ordered against
each other, as in AXI4.

The responses are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Response
   * - All lines completed normally
     - OKAY
   * - A write line answered ERROR
     - SLVERR on B, after every line of the transaction has completed
   * - A read line whose beats carry resp_err or poison, or answered ERROR
     - SLVERR on every R beat that returns bytes of that line. The bytes
       that those beats address are undefined.
   * - AxLOCK = 1
     - Treated as a normal access and answered OKAY, so an exclusive access
       always fails
   * - Any
     - EXOKAY and DECERR are never returned

AxCACHE, AxPROT and AxQOS are ignored. AWREADY, WREADY and ARREADY stay low
during reset and until all slices have finished initialization.

==================================
Configuration and status registers
==================================

The block has one APB4 slave with a 12-bit byte address and 32-bit data.
All registers are 32 bits wide and word aligned. Fields that are not listed
read as zero and ignore writes.

APB access
----------

An access whose setup phase is sampled while the block is out of reset has no
wait states. ``hn_apb_pready`` is then high in its access phase, so the
transfer takes one setup cycle and one access cycle. Read data and
``hn_apb_pslverr`` are valid in the cycle in which ``hn_apb_pready`` is high.
No register has a side effect on read. ``apb_hn_pstrb`` and ``apb_hn_pprot``
are ignored, and each write writes all 32 bits of the register.

The cases that answer with ``hn_apb_pslverr`` high are listed in the following
table. An access that is answered with an error changes no register, and a
read that is answered with an error returns zero.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Access
     - Condition
   * - Read or write
     - The address is not a register offset of section 12.2 (this
       includes every address with ``paddr[1:0]`` not zero).
   * - Write to INJ_CTRL
     - ARM is 1 and ARRAY is 3.
   * - Write to MAINT_CTRL
     - START is 1 and OP is 3, or START is 1 while any INIT_STATUS bit is 0.
   * - Write to MAINT_CTRL, MAINT_BASE_LO, MAINT_BASE_HI, MAINT_LIM_LO or
       MAINT_LIM_HI
     - MAINT_STATUS.BUSY is 1.

Writes to read-only registers and fields are ignored and answered without an
error.

The registers leave reset two cycles after ``rst_n`` is sampled high, because
``rst_n`` passes through the internal reset synchronizer, and
``hn_apb_pready`` is low until then. An access phase that follows a setup
phase sampled in reset completes, with correct read data, at the third
rising edge after the edge that ends reset, as does an access whose setup
phase is driven in the cycle that follows that edge. Reset ends at the first
rising edge of ``clk`` at which ``rst_n`` is sampled high. A setup phase
driven in the cycle that follows that edge therefore takes exactly one wait
state. A write takes effect at the edge that ends the access phase, while the
slices may still be initializing.

Register map
------------

The register map is given in the following table. Offsets are byte offsets
on ``apb_hn_paddr``. The index c runs over the ten error classes of section
12.4 and the index p over the 17 ports (16 is the I/O port).

.. list-table::
   :header-rows: 1
   :widths: 18 22 10 16 34

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x4C48_4E01
     - Block identification
   * - 0x004
     - BUILD
     - RO
     - 0x0040_1104
     - Build parameters
   * - 0x008
     - CTRL
     - RW
     - 0x0000_0001
     - Interrupt master enable
   * - 0x00C
     - INIT_STATUS
     - RO
     - 0x0000_0000
     - Initialization done per slice
   * - 0x010
     - ERR_STATUS
     - W1C
     - 0x0000_0000
     - Error class and maintenance-done status
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0x0000_000A
     - Interrupt enable per ERR_STATUS bit
   * - 0x018
     - IRQ_STATUS
     - RO
     - 0x0000_0000
     - ERR_STATUS AND IRQ_ENABLE
   * - 0x020
     - INJ_CTRL
     - RW
     - 0x0000_0000
     - ECC error injection
   * - 0x030
     - MAINT_CTRL
     - RW
     - 0x0000_0000
     - Maintenance operation and start
   * - 0x034
     - MAINT_STATUS
     - RO
     - 0x0000_0000
     - Maintenance busy, done, refusal and progress
   * - 0x038
     - MAINT_BASE_LO
     - RW
     - 0x0000_0000
     - Range base, address bits 31:6
   * - 0x03C
     - MAINT_BASE_HI
     - RW
     - 0x0000_0000
     - Range base, address bits 47:32
   * - 0x040
     - MAINT_LIM_LO
     - RW
     - 0x0000_0000
     - Range limit, address bits 31:6
   * - 0x044
     - MAINT_LIM_HI
     - RW
     - 0x0000_0000
     - Range limit, address bits 47:32
   * - 0x080 + 4c (0x080 to 0x0A4)
     - ERR_COUNT[c]
     - WC
     - 0x0000_0000
     - Event count of error class c
   * - 0x100 + 4p (0x100 to 0x140)
     - PROTO_COUNT[p]
     - WC
     - 0x0000_0000
     - Protocol error count of port p
   * - 0x200 + 16c + 0x0
     - CAPTURE_ADDR_LO[c]
     - RO
     - 0x0000_0000
     - First error of class c, address bits 31:0
   * - 0x200 + 16c + 0x4
     - CAPTURE_ADDR_HI[c]
     - RO
     - 0x0000_0000
     - First error of class c, address bits 47:32
   * - 0x200 + 16c + 0x8
     - CAPTURE_LOC[c]
     - RO
     - 0x0000_0000
     - First error of class c, slice, set, way and port
   * - 0x200 + 16c + 0xC
     - CAPTURE_INFO[c]
     - RO
     - 0x0000_0000
     - First error of class c, syndrome, opcode and valid

The access types are defined in the following table.

=======  ===================================================================
Access   Meaning
=======  ===================================================================
RO       Read only. Writes are ignored.
RW       Read and write.
W1C      Writing 1 to a bit clears it, writing 0 leaves it unchanged.
WC       Any write clears the whole register to zero.
=======  ===================================================================

Identification and control
--------------------------

The fields of ID, BUILD, CTRL and INIT_STATUS are given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 8 48

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ID
     - 31:0
     - ID
     - 0x4C484E01
     - Constant. The three ASCII characters LHN and revision 1.
   * - BUILD
     - 7:0
     - SLICES
     - 4
     - Number of slices.
   * - BUILD
     - 15:8
     - PORTS
     - 17
     - Number of ports, the 16 requester ports and the I/O port.
   * - BUILD
     - 23:16
     - ENTRIES
     - 64
     - Tracker entries per slice.
   * - CTRL
     - 0
     - IRQ_EN
     - 1
     - Interrupt master enable. ``hn_irq`` is low while this bit is 0.
   * - INIT_STATUS
     - 3:0
     - SLICE_DONE
     - 0
     - Bit s is set when slice s has written every snoop filter, SLC tag and
       pseudo-LRU set invalid. All four bits are set no later than 600
       cycles after reset ends and stay set until the next reset.

Error status and interrupt
--------------------------

ERR_STATUS, IRQ_ENABLE and IRQ_STATUS share the bit layout of the following
table. Bits 0 to 9 are the error classes of ``lhn_err_class_e``, and the bit
number equals the class encoding.

===  ===============  ======================================================
Bit  Name             Set when
===  ===============  ======================================================
0    SF_CORR          A snoop filter entry read had a corrected error.
1    SF_UNCORR        A snoop filter entry read had an uncorrectable error.
2    TAG_CORR         An SLC tag entry read had a corrected error.
3    TAG_UNCORR       An SLC tag entry read had an uncorrectable error.
4    DATA_CORR        An SLC data word read had a corrected error.
5    DATA_UNCORR      An SLC data word read had an uncorrectable error.
6    MEM_READ         A memory read returned SLVERR or DECERR.
7    MEM_WRITE        A memory write returned SLVERR or DECERR.
8    POISON_WR        Poisoned data was written to memory.
9    PROTOCOL         A port or a slice detected a protocol error.
10   MAINT_DONE       A maintenance operation finished in every slice.
===  ===============  ======================================================

An ERR_STATUS bit is set by its event and cleared by writing 1 to it. When an
event and the clearing write fall in the same cycle, the bit stays set and
the capture registers of the class hold the new event. IRQ_STATUS is
ERR_STATUS AND IRQ_ENABLE. ``hn_irq`` is a level output, driven from a flop,
and is high in the cycle after CTRL.IRQ_EN is 1 and IRQ_STATUS is not zero.

IRQ_ENABLE resets with SF_UNCORR and TAG_UNCORR enabled, and CTRL.IRQ_EN
resets to 1. An uncorrectable snoop filter or tag error therefore raises the
interrupt without any configuration. These two errors are fatal, because the
way is invalidated and the lines it tracked are no longer kept coherent. The
block must be reset after either.

Error counters and capture
--------------------------

ERR_COUNT[c] counts all events of class c in all slices and ports. It is
32 bits wide and saturates at 0xFFFF_FFFF. A write of any value clears it,
and events of the same cycle are counted after the clear. Several events of
one class in one cycle add their number to the count, and a count that would
pass 0xFFFF_FFFF stays there. The event of each class is given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Class
     - One event
   * - SF_CORR, SF_UNCORR
     - One SF way whose code word has a corrected or an uncorrectable error,
       found by one pass that reads the set. All 16 ways are checked,
       valid or not, so one pass can add up to 16 to the count, and one
       pass can count in both classes.
   * - TAG_CORR, TAG_UNCORR
     - One SLC tag way, counted in the same way.
   * - DATA_CORR, DATA_UNCORR
     - One 64-bit word with a corrected or an uncorrectable error in one
       beat read from the data array, by a read or by the read of a
       read-modify-write. A beat can add up to 4.
   * - MEM_READ
     - One line read from memory that is answered SLVERR or DECERR on
       either beat or both.
   * - MEM_WRITE
     - One line write answered SLVERR or DECERR on B.
   * - POISON_WR
     - One line written to memory with at least one poisoned word, however
       many of its words are poisoned.
   * - PROTOCOL
     - One offending request or message and cause. An answer with both
       BAD_SNP_STATE and OWNER_NO_DATA adds two.

Every pass of the pipeline reads the SF set and the SLC tag set of its line
and reports the errors that it finds, whatever its kind: lookup, completion,
back-invalidation and maintenance walk passes alike, replayed passes
included. A corrected SF or tag entry is not written back until its way is
next written, so a single corrected error is counted on every pass that
reads its set until then. A way found uncorrectable is written invalid by
the pass that finds it, so it is counted once.

PROTO_COUNT[p] counts the protocol errors attributed to port p, whether
detected by the port or by a slice. It has the same width, saturation and
clearing as ERR_COUNT.

An event is counted, captured and shown in ERR_STATUS within 16 cycles after
the message that reports it leaves the block, or after the event itself when
no message reports it. Software and testbenches must therefore allow that
time before they read the registers of an event.

The capture block of class c holds the first event of the class that occurred
while CAPTURE_INFO[c].VALID was 0. It is loaded, and VALID is set, together
with ERR_STATUS bit c. It holds until software clears ERR_STATUS bit c,
which also clears VALID. When one read finds several events of one class,
the event captured is the one in the lowest SF or tag way, or in the lowest
word of the beat (word k holds bytes 8k to 8k + 7). An answer with both
snoop errors is captured as BAD_SNP_STATE. When events of one class from
different reads, messages, slices or ports occur in the same cycle, which of
them is captured is not specified. The capture fields are given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 20 10 14 56

   * - Register
     - Bits
     - Field
     - Meaning
   * - CAPTURE_ADDR_LO
     - 31:0
     - ADDR_LO
     - Byte address bits 31:0 of the line, or of the request for a
       port-detected protocol error.
   * - CAPTURE_ADDR_HI
     - 15:0
     - ADDR_HI
     - Byte address bits 47:32.
   * - CAPTURE_LOC
     - 10:0
     - SET
     - Snoop filter set (11 bits) for SF classes, SLC set (10 bits) for tag
       and data classes.
   * - CAPTURE_LOC
     - 15:12
     - WAY
     - Way of the entry or data word in error.
   * - CAPTURE_LOC
     - 17:16
     - SLICE
     - Slice that detected the error.
   * - CAPTURE_LOC
     - 24:20
     - PORT
     - Port of the request, or the port that sent the offending message.
   * - CAPTURE_INFO
     - 7:0
     - SYNDROME
     - SECDED syndrome for ECC classes, the AXI response for memory classes,
       the cause code of section 12.5 for PROTOCOL.
   * - CAPTURE_INFO
     - 11:8
     - OPCODE
     - Request opcode (``lhn_opcode_e``) of the transaction involved.
   * - CAPTURE_INFO
     - 31
     - VALID
     - The capture block holds an event.

The fields that each class fills are given in the following table. Fields
not named are zero.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Class
     - Captured fields
   * - SF_CORR, SF_UNCORR
     - ADDR (line of the pass that read the set), SLICE, SET, WAY, PORT and
       OPCODE of that pass, SYNDROME (7 bits) of the captured way.
   * - TAG_CORR, TAG_UNCORR
     - ADDR (line of the pass that read the set), SLICE, SET, WAY, PORT and
       OPCODE of that pass, SYNDROME (7 bits) of the captured way.
   * - DATA_CORR, DATA_UNCORR
     - ADDR (line read), SLICE, SET, WAY, PORT and OPCODE of the tracker
       entry that caused the read, SYNDROME (8 bits) of the captured word.
   * - MEM_READ
     - ADDR, SLICE, PORT and OPCODE of the tracker entry, SYNDROME[1:0] =
       RRESP of the first failed beat (beat 0 when both failed).
   * - MEM_WRITE
     - ADDR, SLICE, SYNDROME[1:0] = BRESP.
   * - POISON_WR
     - ADDR, SLICE.
   * - PROTOCOL
     - SYNDROME = cause code, PORT of the port that sent the offending
       request or message, OPCODE and ADDR of the request or transaction
       concerned, and SLICE for slice-detected errors. OPCODE and ADDR are
       zero for a DAT or RSP message dropped by a port and for
       SNP_RESP_UNEXP, whose SLICE is the slice named by its HTID.

The passes and transactions that the home makes itself carry PORT 0. Their
OPCODE is BINV for a back-invalidation, CLEAN or CLEAN_INV for a maintenance
transaction, and CLEAN or CLEAN_INV for a maintenance walk's set pass, whose
ADDR is its SF set index times 64 (the tag bits are zero). For BAD_SNP_STATE
and OWNER_NO_DATA, ADDR is the line snooped and OPCODE the opcode of the
transaction that sent the snoop. For IO_BAD_BURST, ADDR is AxADDR and OPCODE
is READ_ONCE for a read burst and WR_UNIQUE_PTL for a write burst.

The protocol error cause codes are given in the following table. Section 10
describes each error and its response.

====  =================  ====================================================
Code  Name               Cause
====  =================  ====================================================
0x01  BAD_OPCODE         Request opcode 4'hA to 4'hF.
0x02  READ_ONCE_PORT     READ_ONCE from a requester port.
0x03  BAD_ATOMIC_OP      ATOMIC with atomic_op above CAS.
0x04  ATOMIC_ALIGN       ATOMIC address not aligned to its size.
0x05  TXN_ID_REUSE       Request with a txn_id that is still outstanding.
0x06  RESEND_NO_RETRY    resend = 1 with no retried request of that txn_id.
0x07  DAT_UNEXPECTED     DAT in beat that no transaction expects.
0x08  ACK_UNEXPECTED     COMP_ACK that no transaction expects.
0x09  READ_FROM_OWNER    RD_SHARED from a holder, RD_UNIQUE from the owner.
0x0A  FWD_NO_DATA        Forwarding snoop answered without data.
0x0B  SNP_RESP_UNEXP     SNP_RESP for which no snoop is outstanding.
0x0C  IO_BAD_BURST       Illegal AXI burst on the I/O port.
0x0D  BAD_STATE          UPGRADE from the unique holder, WB_CLEAN or EVICT
                         from the owner (rows U4 and E7).
0x0E  BAD_SNP_STATE      SNP_RESP new_state not allowed for its snoop.
0x0F  OWNER_NO_DATA      INV_DATA or CLEAN answered without data by the
                         owner of an O line.
====  =================  ====================================================

Error injection
---------------

INJ_CTRL corrupts the next write to a chosen array in the chosen slices, so
that each correction and detection path can be exercised from the registers.
Its fields are given in the following table.

=====  ==========  ======  =================================================
Bits   Field       Access  Meaning
=====  ==========  ======  =================================================
0      ARM         RW      Reads 1 while any PENDING bit is set.
2:1    ARRAY       RW      0 snoop filter, 1 SLC tag, 2 SLC data, 3 reserved.
3      DOUBLE      RW      0 flips one bit, 1 flips two bits.
7:4    SLICE_MASK  RW      Slices that inject, bit s for slice s.
11:8   PENDING     RO      Slice s has not yet made its injection.
=====  ==========  ======  =================================================

A write with ARM = 1 loads PENDING with SLICE_MASK. A write with ARM = 0
clears PENDING, which cancels any injection not yet made. A slice whose
PENDING bit is set inverts one stored bit (two bits when DOUBLE is 1) of the
next code word that it writes to the chosen array, and then clears its
PENDING bit. ARM therefore clears by itself once every selected slice has
made its injection. The writes of the initialization sequence are never
corrupted. The code word and bits are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - ARRAY
     - Code word corrupted
     - Bits inverted
   * - Snoop filter
     - The lowest way written by the first pass that writes the SF after
       ARM. A pass that replays writes only the ways that it invalidates,
       and makes the injection only if the lowest way that it would write
       is one of them.
     - Code data bit 0 (SF tag bit 0), and bit 1 when DOUBLE is 1
   * - SLC tag
     - The lowest way written by the first pass that writes the tags
       after ARM, with the same rule for a replayed pass.
     - Code data bit 0 (tag bit 0), and bit 1 when DOUBLE is 1
   * - SLC data
     - The lowest word written by the first beat write after ARM. A
       read-modify-write writes back every word of its beat.
     - Data bit 0 of the word, and bit 1 when DOUBLE is 1

The code of the array then reports syndrome 0x07 for a single injected error
and 0x0C for a double one, in all three arrays, because code data bits 0 and
1 have the check columns 0x07 and 0x0B. The corrupted entry is first read by
the next pass of the pipeline that reads its set (section 12.5), which can
be the completion pass of the transaction that wrote it, and the corrupted
word by the next beat read of it. Each reports a corrected error
(DOUBLE = 0) or an uncorrectable error (DOUBLE = 1).

Maintenance
-----------

Maintenance is started from MAINT_CTRL and runs in all four slices at once.
The operations are given in the following table, with the OP encoding of
``lhn_maint_op_e``.

==  ==========  =============================================================
OP  Name        Effect on each line in the range
==  ==========  =============================================================
0   CLEAN       Dirty data is written to memory. Copies in the private caches
                stay valid.
1   CLEAN_INV   Dirty data is written to memory, and every copy in the SLC
                and in the private caches is invalidated.
2   FLUSH       CLEAN_INV of all lines. The range is ignored.
3   --          Reserved.
==  ==========  =============================================================

The fields of the maintenance registers are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 18 10 14 10 48

   * - Register
     - Bits
     - Field
     - Access
     - Meaning
   * - MAINT_CTRL
     - 1:0
     - OP
     - RW
     - Operation.
   * - MAINT_CTRL
     - 4
     - START
     - W
     - Writing 1 starts OP. Reads 0.
   * - MAINT_STATUS
     - 0
     - BUSY
     - RO
     - OR of SLICE_BUSY.
   * - MAINT_STATUS
     - 1
     - DONE
     - RO
     - AND of SLICE_DONE. Cleared by START.
   * - MAINT_STATUS
     - 2
     - REFUSED
     - RO
     - A write of START = 1 was refused because BUSY was 1. Cleared by an
       accepted START.
   * - MAINT_STATUS
     - 7:4
     - SLICE_BUSY
     - RO
     - Slice s is running the operation.
   * - MAINT_STATUS
     - 11:8
     - SLICE_DONE
     - RO
     - Slice s has finished the operation. Cleared by START.
   * - MAINT_STATUS
     - 24:12
     - PROGRESS
     - RO
     - Set indices walked, summed over the four slices (0 to 4,096).
       Cleared by START.
   * - MAINT_BASE_LO
     - 31:6
     - BASE
     - RW
     - Base byte address bits 31:6. Bits 5:0 read 0.
   * - MAINT_BASE_HI
     - 15:0
     - BASE
     - RW
     - Base byte address bits 47:32.
   * - MAINT_LIM_LO
     - 31:6
     - LIMIT
     - RW
     - Limit byte address bits 31:6. Bits 5:0 read 0.
   * - MAINT_LIM_HI
     - 15:0
     - LIMIT
     - RW
     - Limit byte address bits 47:32.

The range holds the lines whose byte address A satisfies BASE <= A < LIMIT.
The range is empty when LIMIT <= BASE, and an operation on an empty range
walks no set index and touches no line. The last line of the address space
(0xFFFF_FFFF_FFC0) can be reached only by FLUSH.

A write of START = 1 sets SLICE_BUSY to 0xF, clears SLICE_DONE, DONE,
REFUSED and PROGRESS, and starts the operation with the OP value of the same
write. While BUSY is 1 the maintenance registers cannot be written (section
12.1), so the operation runs with the range and OP that were written before
START. A write of START = 1 in that time is answered with an error and sets
REFUSED.

Each slice walks its SLC set indices in groups of four consecutive indices,
one in each bank. For set index t it reads SLC set t and those of SF sets t
and t + 1,024 that a line of the range can occupy, and makes one maintenance
transaction for each line found there that lies in the range. CLEAN takes
every dirty SLC line and every SF line in state O or U. CLEAN_INV and FLUSH
take every valid line. A line found in both the SLC and the SF gets two
transactions, and the second finds nothing left to do. Section 8.6 gives the effect of the CLEAN and CLEAN_INV
transactions on each line, and section 9 their ordering against other
traffic.

FLUSH walks all 256 groups, starting with indices 0 to 3. CLEAN and
CLEAN_INV walk only the groups that the slice's lines in the range can map
to. A slice's first and last lines are the lowest and highest lines of the
range that the slice hash maps to that slice. The slice walks from the group
of its first line's set index to the group of its last line's, in increasing
order and wrapping from index 1,023 to index 0. It walks all 256 groups,
starting with the group of its first line, when the two lines are at least
1,024 lines apart or when the last line's set index lies below the first
line's in the same group. A slice that has no line in the range walks no
group. For example, a range of one 4 KiB page walks 16 groups in each slice,
and a range of one line walks one group in its own slice and none in the
others. PROGRESS counts four set indices for each group walked, so it ends
at four times the number of groups walked in the four slices.

A slice reads both SF sets of each walked index unless its first and last
lines are fewer than 1,024 lines apart and have the same value b of address
bit 16. It then reads only SF set t + 1,024 × b. FLUSH always reads both.

Requests to the set indices of a group wait before their lookup from the
start of the group's walk until its sets have been read. The sets are read
only once every request that had already looked up in the group has
finished, so a line on its way between the SLC and a private cache is found
where it lands. Requests to the other set indices keep flowing. A request
has finished when its transaction has ended at the home (section 9), which
for a read or an upgrade is its COMP_ACK.

A held group waits without a time limit. When a requester never sends a
COMP_ACK that it owes, the held group's four set indices take no lookup, the
slice keeps SLICE_BUSY at 1, PROGRESS stops and no error is recorded, until
reset. A bounded wait would not help, because the unacknowledged request
still holds its line, and the maintenance transaction for that line would
wait behind it in the same way (section 9). Every requester must therefore
send COMP_ACK as section 5 requires.

The walk uses one pipeline pass per SF set read, so two passes per set
index walk a group as its four first passes followed by its four second
passes. A walk pass takes an issue cycle
that no request uses and that the pipeline's set and bank rules allow. A
walk pass that has waited three cycles for one stops the issue of requests
until it has gone, which takes at most three cycles. A slice therefore walks
at most four set indices in 14 cycles, or in 10 cycles when it reads one SF
set per index. A slice without traffic or lines to clean finishes a walk of
G groups in C × G to C × G + 100 cycles after the start, with C = 14 for
two SF sets per index and C = 10 for one. This is 3,584 to 3,684 cycles for
FLUSH and 160 to 260 cycles for a 4 KiB page.

A slice clears its SLICE_BUSY bit and sets its SLICE_DONE bit when it has
walked its groups, every transaction it made has finished, and every
memory write that was in its write-back buffer or write table at that moment
has received its B response. ERR_STATUS.MAINT_DONE is set in the cycle in
which DONE becomes 1.

========================
Reset and initialization
========================

The block has one clock domain and one reset, ``rst_n``. Reset clears all
control state and all credit counts, and the SF, SLC tag and pseudo-LRU
contents are lost. All transactions in flight are dropped without a
response. The requesters, the I/O master and the memory must therefore be
reset together with the block, because the SF no longer records their
cached lines and the memory masters forget their outstanding AXI
transactions. A reset of the block alone, while requesters keep lines, is
not supported. Data in memory is kept, and dirty data in the SLC is lost.

No port accepts or completes a transfer while the logic behind it is in
reset. ``rst_n`` resets the whole block asynchronously, and the block leaves
reset two cycles after ``rst_n`` is sampled high. From the cycle in which
``rst_n`` falls until the block has left reset, all valid outputs, all credit
outputs, AWREADY, WREADY, ARREADY, BREADY and RREADY of all AXI ports,
``hn_apb_pready`` and ``hn_irq`` are low. A transfer in progress when
``rst_n`` falls is abandoned, and the master must start it again after
reset.

After reset each slice writes all SF, SLC tag and pseudo-LRU sets invalid,
the four banks in parallel, which takes 512 cycles. The SLC data array is
not cleared. Until all slices have finished, no credit is returned, the I/O
port keeps AWREADY, WREADY and ARREADY low, and the memory masters issue
nothing and keep BREADY and RREADY low. INIT_STATUS shows the progress and
reads 0xF no later than 600 cycles after reset ends. The first credit pulse
of each link comes within 20 cycles after INIT_STATUS has become 0xF, and
the initial credits follow as in section 4.1.

The APB port takes an access in the first cycle after reset, with the wait
state given in section 12.1. An injection armed during initialization
applies to the first write after it, and a maintenance start is refused
until initialization has finished.

===================
Performance targets
===================

The targets are the specification's and are measured by tests run by
``make test``. They are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 18 42 20 20

   * - Target
     - Requirement
     - Test
     - Make target
   * - SLC-hit latency
     - At most 18 cycles
     - lat_slc_hit
     - ``make test``
   * - Forward latency
     - At most 8 cycles port to port, at most 18 + 8 cycles plus the owner's
       response time in all
     - lat_forward
     - ``make test``
   * - Throughput
     - At least 3.2 DAT out beats per cycle (80% of 4 x 32 bytes)
     - bw_slc_hit
     - ``make test``
   * - Fairness
     - Completion in first-arrival order, at most one RETRY per request
     - fair_one_line
     - ``make test``

Each target is measured as follows:

lat_slc_hit
   One RD_SHARED on an otherwise idle block, to a line held by the SLC in
   SF state I or S. The latency runs from the cycle in which
   ``rn_hn_req_valid`` is high (acceptance) to the cycle in which the first
   DAT out beat is valid on ``hn_rn_dat_valid`` of the same port with
   ``rn_hn_dat_ready`` high.

lat_forward
   One RD_SHARED on an otherwise idle block, to a line held in M or E by
   another requester. The port-to-port time runs from the cycle in which
   the owner's first DAT_FWD beat is valid on ``rn_hn_dat_valid`` to the
   cycle in which that beat is valid on the reader's ``hn_rn_dat_valid``.
   The owner's response time runs from the cycle in which the snoop is
   transferred at the owner's port to the cycle in which its first
   forwarded beat is valid. The whole read is measured as in lat_slc_hit.

bw_slc_hit
   All 16 requesters issue random RD_SHARED requests to lines held by the
   SLC, each keeping as many requests outstanding as its credits and
   txn_ids allow. Each requester reads lines of its own and evicts a line
   (EVICT) before reading it again, so each read finds SF state I or S.
   ``rn_hn_dat_ready`` of each port is high in a random 90% of cycles. DAT
   out beats are counted over all 16 ports across a fixed window after a
   warm-up, and divided by the window's length in cycles.

fair_one_line
   Each of the 16 requesters issues one RD_UNIQUE to one line, port p at
   cycle t0 + p. Completion is the first data beat at the port, and the
   completions must come in port order with no request retried more than
   once. The test is repeated with ATOMIC.

The results are reported in the README. A target that has not been measured
is reported as not yet measured.
