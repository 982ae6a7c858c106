=====================================
Semnan last-level cache: interface
=====================================

Semnan is a 32 MiB inclusive last-level cache shared by 16 cores and one
I/O agent. It is built from 16 slices, each holding 2,048 sets of 16 ways of
64-byte lines, and every way carries an exact directory entry: the core-valid
vector of the private caches that hold the line, the owner when one core holds
it exclusively, and the replacement state. Each slice has its own 256-bit AXI4
master toward memory. A router connects the 17 agent ports to the slices, and
a monitor holds the APB4 registers, the security counters and the interrupts.
The whole block runs on one clock, ``clk_i``, with one active-low asynchronous
reset, ``rst_ni``.

This document says what is seen at the ports and in the registers. The
internal units are described in the microarchitecture document. Anything
stated here can be checked from the ports, and where a test needs a number,
the number is given here once.

We call the 16 cores and the I/O agent *agents*, numbered 0 to 15 for the
cores and 16 for the I/O agent. A *line address* is ``addr[45:6]``. A
*tracker* is the slice resource that runs one request from start to end.


Parameters
==========

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Parameter
     - Default
     - Meaning and legal values
   * - ``NUM_SLICES``
     - 16
     - Number of slices and AXI4 masters, 16 or 4.
   * - ``SETS``
     - 2048
     - Sets per slice, a power of two from 256 to 2,048.
       ``log2(NUM_SLICES) + log2(SETS)`` must be at least 10.
   * - ``TRACKERS``
     - 48
     - Trackers per slice, 18 to 64.

Ways (16), cores (16), the I/O agent, the line size (64 bytes), the beat width
(256 bits) and the writeback buffer (40 entries per slice) are fixed. The
reduced build used for layout and for most tests has ``NUM_SLICES = 4`` and
``SETS = 256``. Nothing else changes between builds.


Top-level ports
===============

Clock, reset and interrupts
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - In
     - 1
     - The only clock, 575 MHz in the reference flow. APB4 and AXI4 run on it.
   * - ``rst_ni``
     - In
     - 1
     - Active-low asynchronous reset of the whole block (see `Reset and
       initialization`_).
   * - ``irq_core_o``
     - Out
     - 16
     - Level interrupt per core, ``RegIrqStatus[k] & RegIrqEnable[k]``.
   * - ``irq_error_o``
     - Out
     - 1
     - Level interrupt, error log valid and ``RegIrqEnable[16]``.

Agent ports
-----------

The agent ports are packed arrays indexed by agent. REQ, WDAT, RDAT and RSP
have 17 entries (cores 0 to 15 and the I/O agent at index 16). SRSP and SNP
have 16 entries, because the I/O agent holds no private copies and is never
snooped. The message types are the packed structs of ``smn_pkg``, laid out in
`Messages`_.

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 56

   * - Signal
     - Dir
     - Type
     - Description
   * - ``req_valid_i[16:0]``
     - In
     - 1 per agent
     - A request is transferred in every cycle this is high.
   * - ``req_i[16:0]``
     - In
     - ``req_t`` (74)
     - Request message.
   * - ``req_credit_o[16:0]``
     - Out
     - 1 per agent
     - One REQ credit returned per cycle high.
   * - ``wdat_valid_i[16:0]``
     - In
     - 1 per agent
     - A data beat is transferred in every cycle this is high.
   * - ``wdat_i[16:0]``
     - In
     - ``wdat_t`` (268)
     - Write data or snoop data beat.
   * - ``wdat_credit_o[16:0]``
     - Out
     - 1 per agent
     - One WDAT credit returned per cycle high.
   * - ``srsp_valid_i[15:0]``
     - In
     - 1 per core
     - A snoop response, stash answer or CompAck is transferred in every
       cycle this is high.
   * - ``srsp_i[15:0]``
     - In
     - ``srsp_t`` (16)
     - SRSP message.
   * - ``srsp_credit_o[15:0]``
     - Out
     - 1 per core
     - One SRSP credit returned per cycle high.
   * - ``rdat_valid_o[16:0]``
     - Out
     - 1 per agent
     - Read data beat valid.
   * - ``rdat_o[16:0]``
     - Out
     - ``rdat_t`` (283)
     - Read data beat.
   * - ``rdat_ready_i[16:0]``
     - In
     - 1 per agent
     - The agent takes the beat.
   * - ``rsp_valid_o[16:0]``
     - Out
     - 1 per agent
     - Response valid.
   * - ``rsp_o[16:0]``
     - Out
     - ``rsp_t`` (26)
     - Comp or DBIDResp.
   * - ``rsp_ready_i[16:0]``
     - In
     - 1 per agent
     - The agent takes the response.
   * - ``snp_valid_o[15:0]``
     - Out
     - 1 per core
     - Snoop valid.
   * - ``snp_o[15:0]``
     - Out
     - ``snp_t`` (53)
     - Snoop message.
   * - ``snp_ready_i[15:0]``
     - In
     - 1 per core
     - The core takes the snoop.

AXI4 masters
------------

Slice ``s`` drives master ``s`` (index ``s`` of every ``m_axi_*`` array). Only
the signals below exist. The missing AXI4 signals take their defaults
(AxLOCK normal, AxCACHE, AxPROT, AxQOS and AxREGION zero, no user signals).

.. list-table::
   :header-rows: 1
   :widths: 30 8 10 52

   * - Signal (per slice)
     - Dir
     - Width
     - Value
   * - ``m_axi_awvalid_o``, ``m_axi_awready_i``
     - Out, in
     - 1
     - Write address handshake.
   * - ``m_axi_awid_o``
     - Out
     - 6
     - Writeback buffer entry, 0 to 39.
   * - ``m_axi_awaddr_o``
     - Out
     - 46
     - Line address followed by six zero bits.
   * - ``m_axi_awlen_o``
     - Out
     - 8
     - Always 1 (two beats).
   * - ``m_axi_awsize_o``
     - Out
     - 3
     - Always 5 (32 bytes).
   * - ``m_axi_awburst_o``
     - Out
     - 2
     - Always INCR (``2'b01``).
   * - ``m_axi_wvalid_o``, ``m_axi_wready_i``
     - Out, in
     - 1
     - Write data handshake.
   * - ``m_axi_wdata_o``
     - Out
     - 256
     - Beat 0 holds bytes 0 to 31 of the line, beat 1 bytes 32 to 63.
   * - ``m_axi_wstrb_o``
     - Out
     - 32
     - Always all ones.
   * - ``m_axi_wlast_o``
     - Out
     - 1
     - High on beat 1.
   * - ``m_axi_bvalid_i``, ``m_axi_bready_o``
     - In, out
     - 1
     - Write response handshake.
   * - ``m_axi_bid_i``
     - In
     - 6
     - Writeback entry of the response.
   * - ``m_axi_bresp_i``
     - In
     - 2
     - OKAY, or SLVERR or DECERR for a write error.
   * - ``m_axi_arvalid_o``, ``m_axi_arready_i``
     - Out, in
     - 1
     - Read address handshake.
   * - ``m_axi_arid_o``
     - Out
     - 6
     - Tracker, 0 to ``TRACKERS - 1``.
   * - ``m_axi_araddr_o``, ``m_axi_arlen_o``, ``m_axi_arsize_o``,
       ``m_axi_arburst_o``
     - Out
     - 46, 8, 3, 2
     - As for writes: line-aligned, length 1, size 5, INCR.
   * - ``m_axi_rvalid_i``, ``m_axi_rready_o``
     - In, out
     - 1
     - Read data handshake.
   * - ``m_axi_rid_i``, ``m_axi_rdata_i``, ``m_axi_rresp_i``,
       ``m_axi_rlast_i``
     - In
     - 6, 256, 2, 1
     - Read data beat. SLVERR or DECERR on either beat is a read error.

Every transfer on a master is a whole line. A slice issues at most one read
per tracker and one write per writeback entry, so up to ``TRACKERS`` reads
and 40 writes can be outstanding on one master, and IDs are never reused
before their last R beat or their B. Read data may return in any order across
IDs, and beats of different IDs may be interleaved. Write data leaves in the
order of the write addresses, without interleaving. ``m_axi_rready_o`` and
``m_axi_bready_o`` are low only while the slice's two-entry R or B buffer is
full. The R buffer drains into the line buffers, whose write port serves snoop
data and array reads first, so under snoop and hit traffic
``m_axi_rready_o`` can stay low for several cycles.

A slice never has two writes to one line outstanding, and never reads a line
while a write to it is outstanding, because the writeback entry keeps its
line locked until B arrives and any request for that line waits. The memory
is therefore free to reorder transfers with different IDs.

APB4
----

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Description
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - In
     - 1
     - APB4 control.
   * - ``paddr_i``
     - In
     - 16
     - Byte address. Bits 1:0 must be zero.
   * - ``pwdata_i``, ``prdata_o``
     - In, out
     - 32
     - Write and read data.
   * - ``pstrb_i``
     - In
     - 4
     - Ignored. Every write updates the whole register.
   * - ``pprot_i``
     - In
     - 3
     - Ignored.
   * - ``pready_o``
     - Out
     - 1
     - Always high, so every transfer takes two cycles.
   * - ``pslverr_o``
     - Out
     - 1
     - Error response, see `Register access`_.


Channel handshakes
==================

Inbound credits
---------------

REQ, WDAT and SRSP carry no ready signal. An agent may transfer a message
only while it holds a credit for that channel, and every transfer uses one
credit. The router returns a credit with a one-cycle pulse on
``*_credit_o``. A credit returned in cycle *n* can be used from cycle *n + 1*
on. After reset an agent holds no credits. Once every slice has finished
initialization the router returns one credit per cycle on each channel until
the agent holds the full depth, and from then on one credit per message that
leaves the port's input buffer.

================ ======= ======================================
Channel          Credits Buffer
================ ======= ======================================
REQ              32      Request buffer per port
WDAT             8       FIFO per port, shared by write data and snoop data
SRSP             8       FIFO per core
================ ======= ======================================

A transfer without a credit is a protocol violation that the design does not
recover from. The testbench must never make one, and the router asserts on
it.

Slices always accept WDAT and SRSP traffic, because the sink of every data
beat and answer is reserved before the agent is asked to send it. WDAT and
SRSP credits therefore return within a bounded time whatever the other
channels are doing. REQ credits return as requests move on to the slices.
A request that its slice cannot admit yet (see `Slice configuration`_) keeps
its place in the port's request buffer, and so keeps its credit, until the
slice admits it.

Outbound valid and ready
------------------------

RDAT, RSP and SNP use valid and ready. The cache raises ``valid`` without
waiting for ``ready``, keeps the message stable while ``valid`` is high and
``ready`` low, and drops ``valid`` only after the cycle in which both are
high. An agent may hold ``ready`` low for as long as it likes, and may wait
for ``valid`` before raising ``ready``. An agent must never make ``ready``
depend on its own traffic toward the cache, for example on holding a REQ
credit, because that credit may only come back once the refused message has
been taken.

A line's two RDAT beats go out on consecutive cycles as far as ``ready``
allows, beat 0 first, and no beat of another line goes between them on that
port. An atomic's single RDAT beat is marked last.

Ordering
--------

Requests from one port to one slice reach the slice in the order they were
sent, and a slice never reorders two requests for one line. Nothing else is
ordered. Responses, data and snoops for different requests reach an agent in
any order, including traffic from one slice. An agent matches RDAT and RSP to
its requests by transaction ID, and the cache matches WDAT and SRSP to its
trackers by slice and handle.

A slice sends the RSP messages for one agent in the same two-level round
robin as its snoops (see `Snoop answers`_). The router's RSP buffer for an
agent also holds four, so an RSP reaches the agent behind at most
``8 * ceil(TRACKERS / 8) + 3`` other RSPs from that slice.

A core never receives a snoop for a line before the data of its own earlier
request for that line. The slice keeps the line locked until the core's
CompAck, so a snoop for the line is only sent after the core has the data
(rule 5 below). A CompAck that times out releases the line too, but its wait
starts only when the core takes the last beat of its data or the Comp (see
`Slice configuration`_), so the core has its grant by then. In the same way
a SnpInvalidate or SnpShared is never timed out before the core takes it.
For these reasons a core never has two snoops for one line outstanding, and
never two RDAT lines or two RSP messages for one line on their way to it.

A SnpStash that timed out before its target took it is the one exception.
The slice no longer holds the line for it, so the target can take it much
later, when it may hold the line again or have another snoop for the line
outstanding. The target declines it (rule 8), and the slice drops and logs
that late decline like any late answer. In the same way, once the state I
answer to a late accept is queued, a new offer of the line to the same core
can reach the core before those two beats. The core declines it, because its
accepted stash still counts as its request for the line.

A slice admits an agent's requests only up to its tracker limit and only
while the agent is below its response-line cap (see `Slice configuration`_).
The requests it cannot admit yet wait in the agent's own request buffer at
the port. They hold up neither other agents' requests to that slice nor the
agent's own requests to other slices, because the oldest request for every
slice can leave the buffer. The only cost falls on the agent itself, whose
REQ credits stay in its buffer until the slice admits those requests. For
example, a core that holds ``rdat_ready_i`` low and keeps sending reads to
slice 3 ends with its whole request buffer waiting for slice 3 and no REQ
credit left, while every other agent keeps the full use of slice 3.

Between the router and the slices
---------------------------------

These ports are internal to the LLC, but the timing between the two blocks
sets the latency at the agent ports, and the router's unit testbench and
proof model a slice by it. Every input of a slice from the router is
registered at the slice's edge before any logic, but for ``rsp_grant_i`` and
``snp_grant_i``, which select the granted message in the cycle they
arrive. Every output toward the
router leaves a flop (``rdat_o`` leaves the response queue's RAM read
register and header flops), but for ``rdat_pending_o``, which the router
registers instead. The table gives the handshakes in cycles, with
the cycle of the handshake or grant at the port as 0.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - Timing
   * - ``req_valid_i``, ``req_i``, ``req_ready_o``
     - A request is taken in a cycle in which both valid and ready are high.
       The slice holds it in its edge register in cycle 1 and can issue it
       to the tag pipe in cycle 2. The ready is registered and is high only
       while the input buffer has room for the request in the edge register
       and for one more.
   * - ``req_allowance_o``
     - The allowance shown in cycle t counts every request taken at the port
       before cycle t - 1. The router must count a request it handed over
       as its own until two cycles after the handshake, or it can admit one
       request too many.
   * - ``rdat_pending_o``
     - Not a flop. The router registers it before any logic, and its
       register is high from the cycle in which beat 0 of the agent's line
       is written into the response queue. That register still shows a
       granted line in cycle 1, so the router must not grant that slice and
       agent again on the value of cycle 1.
   * - ``rdat_grant_i``, ``rdat_valid_o``, ``rdat_o``
     - The slice registers the grant and sends beat 0 in cycle 2 and beat 1
       in cycle 3. The slice can be granted again in cycle 2, never in
       cycle 1.
   * - ``rsp_grant_i``, ``snp_grant_i``
     - Not registered. The grant of cycle 0 selects the offered message,
       which the slice sends with its valid in cycle 1.
   * - ``snp_taken_i``, ``rsp_taken_i``, ``rdat_taken_i``
     - Formed at the top from the handshakes at the agent ports of this
       slice's messages that ask for an answer (SNP, DBIDResp, the Comp in E
       of a CleanUnique, the last beat of a line in S or E or with ErrData),
       with the tracker of the handle and, for RDAT, the transaction ID and
       ``stash``. They are registered before any logic. A wait that one of
       them starts counts the cycle of the register, so it starts in cycle 0.

Before these registers, the slice took a request and counted it in the same
cycle, used the grant in the cycle it arrived and sent beat 0 in cycle 1,
and raised pending a cycle after beat 0 was written. The request register
adds one cycle to the unloaded read hit, and the early pending bit wins back
the cycle of the grant register, so the read hit takes 16 cycles
(`Performance targets`_).


Messages
========

The packed structs of ``smn_pkg`` are the wire formats. The first member of a
struct is in the most significant bits. Reserved values of an encoding are
protocol errors when they reach the cache, and the cache never sends them.

REQ (``req_t``, 74 bits)
------------------------

============== ====== ======= ===================================================
Field          Bits   Width   Meaning
============== ====== ======= ===================================================
opcode         73:70  4       Request type, see `Opcodes`_
addr           69:24  46      Byte address. Bits 5:0 are ignored except by Atomic
core_id        23:20  4       Requesting core. Must equal the port index on core
                              ports (rule 7). Ignored on the I/O port
cls            19:16  4       Class of service, 0 to 15
txn_id         15:8   8       Agent's transaction ID, returned in RDAT and RSP
atomic_op      7:5    3       Atomic operation, see `Atomic operations`_
atomic_size    4      1       0 for 32 bits, 1 for 64 bits
stash_target   3:0    4       Core offered the line by WriteStash
============== ====== ======= ===================================================

``atomic_op``, ``atomic_size`` and ``stash_target`` are ignored by requests
that do not use them.

WDAT (``wdat_t``, 268 bits)
---------------------------

============== ======= ======= ===================================================
Field          Bits    Width   Meaning
============== ======= ======= ===================================================
data           267:12  256     Beat data, little-endian, see `Data layout`_
beat           11      1       0 for bytes 0 to 31 of the line, 1 for bytes 32 to 63
slice          10:7    4       Slice that named the buffer
handle         6:0     7       Buffer handle from the DBIDResp or the SNP
============== ======= ======= ===================================================

Write data of a request uses the handle of its DBIDResp (``snoop`` bit 0).
Snoop data uses the handle of the SNP (``snoop`` bit 1). An agent sends
beat 0 before beat 1. Other WDAT beats may go between the two.

SRSP (``srsp_t``, 16 bits)
--------------------------

============== ======= ======= ===================================================
Field          Bits    Width   Meaning
============== ======= ======= ===================================================
kind           15:14   2       SrspSnoop, SrspStashAccept, SrspStashDecline,
                               SrspCompAck
slice          13:10   4       Slice of the SNP, or of the RDAT or RSP being
                               acknowledged
handle         9:3     7       Handle of the SNP, or of the RDAT or RSP being
                               acknowledged
state          2:1     2       SrspSnoop: the core's state after the snoop, I or S.
                               Zero for other kinds
data_follows   0       1       SrspSnoop: two WDAT beats with the SNP's handle
                               follow. Zero for other kinds
============== ======= ======= ===================================================

RDAT (``rdat_t``, 283 bits)
---------------------------

============== ======= ======= ===================================================
Field          Bits    Width   Meaning
============== ======= ======= ===================================================
data           282:27  256     Beat data
beat           26      1       Beat index
last           25      1       Last beat of the response
txn_id         24:17   8       Transaction ID of the request. Zero in a stash
                               delivery
slice          16:13   4       Slice that sends the data
handle         12:6    7       Tracker, for the CompAck. ``snoop`` bit is 0
state          5:4     2       State granted: S, E, or I for no copy
err            3:1     3       Error of this beat, see `Error codes`_
stash          0       1       1 in the data of an accepted stash offer
============== ======= ======= ===================================================

RSP (``rsp_t``, 26 bits)
------------------------

============== ======= ======= ===================================================
Field          Bits    Width   Meaning
============== ======= ======= ===================================================
kind           25:24   2       RspComp or RspDbidResp
txn_id         23:16   8       Transaction ID of the request
slice          15:12   4       Slice that answers
handle         11:5    7       Tracker. After DBIDResp it names the write buffer,
                               after the Comp of CleanUnique it is acknowledged
state          4:3     2       E in the Comp of CleanUnique, I otherwise
err            2:0     3       Error of the request
============== ======= ======= ===================================================

SNP (``snp_t``, 53 bits)
------------------------

============== ======= ======= ===================================================
Field          Bits    Width   Meaning
============== ======= ======= ===================================================
kind           52:51   2       SnpInvalidate, SnpShared or SnpStash
line_addr      50:11   40      Line address, ``addr[45:6]``
slice          10:7    4       Slice to answer
handle         6:0     7       Handle to answer with, ``snoop`` bit 1
============== ======= ======= ===================================================

Handles
-------

A handle (``handle_t``, 7 bits) names a tracker in one slice. Bit 6
(``snoop``) is 1 in snoops and in the snoop data that answers them, and 0
everywhere else. Bits 5:0 are the tracker index. Together with the slice
field a handle is unique in the whole cache while its tracker is busy. An
agent never interprets a handle, it only returns it.

Transaction IDs are chosen by the agent. An agent must not reuse an ID while
a request that carries it is outstanding. A WriteBackDirty is outstanding
until its DBIDResp or its Comp.

Encodings
---------

.. _Opcodes:

========== ================== ===========================================
Value      Opcode             Sent by
========== ================== ===========================================
0          ReadShared         Cores
1          ReadUnique         Cores
2          CleanUnique        Cores
3          ReadOnce           Cores and the I/O agent
4          WriteBackDirty     Cores
5          EvictClean         Cores
6          WriteStash         The I/O agent
7          CleanShared        Cores and the I/O agent
8          CleanInvalid       Cores and the I/O agent
9          Atomic             Cores and the I/O agent
10 to 15   reserved           Answered with ErrProtocol
========== ================== ===========================================

An opcode sent on a port that may not send it is answered with a Comp
carrying ErrProtocol. The I/O agent has no snoop channel and therefore may
not take or report a private copy.

.. _Atomic operations:

========== ============ =====================================================
Value      Operation    New memory value (old value *m*, operand *d*, compare *c*)
========== ============ =====================================================
0          AtomicAdd    *m* + *d*, modulo 2\ :sup:`32` or 2\ :sup:`64`
1          AtomicSwap   *d*
2          AtomicCas    *d* if *m* = *c*, otherwise *m*
3          AtomicSmax   the larger of *m* and *d* as signed numbers
4          AtomicSmin   the smaller of *m* and *d* as signed numbers
5          AtomicUmax   the larger of *m* and *d* as unsigned numbers
6          AtomicUmin   the smaller of *m* and *d* as unsigned numbers
7          reserved     Answered with ErrProtocol
========== ============ =====================================================

Every atomic returns the old value *m*. The address must be aligned to the
size (4 or 8 bytes), otherwise the request is answered with ErrProtocol.

================ ====== ======================================
Field            Value  Name
================ ====== ======================================
state            0      PrivI
state            1      PrivS
state            2      PrivE
state            3      PrivM (never sent or granted by the cache)
SRSP kind        0      SrspSnoop
SRSP kind        1      SrspStashAccept
SRSP kind        2      SrspStashDecline
SRSP kind        3      SrspCompAck
RSP kind         0      RspComp
RSP kind         1      RspDbidResp
SNP kind         0      SnpInvalidate
SNP kind         1      SnpShared
SNP kind         2      SnpStash
================ ====== ======================================

.. _Error codes:

===== ================ ======================================================
Value Name             Meaning
===== ================ ======================================================
0     ErrNone          No error
1     ErrData          Uncorrectable data in this beat, or a memory read error
2     ErrTag           Miss in a set that holds an uncorrectable tag way
3     ErrProtocol      Illegal request, or its own write data timed out
4     ErrWrite         Memory write error of a CleanShared or CleanInvalid
5     ErrUnsupported   Never sent by this design
6, 7  reserved
===== ================ ======================================================

Data layout
-----------

Data is little-endian. Byte *i* of a line (``addr[5:0] = i``) is
``data[8*(i%32)+7 : 8*(i%32)]`` of beat ``i/32``.

An atomic sends one WDAT beat with ``beat`` 0. Bits 63:0 hold the operand and
bits 127:64 the compare value (used by AtomicCas only). A 32-bit atomic uses
bits 31:0 and 95:64. The old value comes back in one RDAT beat with ``beat``
0 and ``last`` 1, in bits 63:0, or in bits 31:0 with bits 63:32 zero for a
32-bit atomic. The other bits are ignored in the WDAT beat and zero in the
RDAT beat. The operand always sits at the bottom of the beat, whatever the
address offset.


Coherence protocol
==================

Private cache states
--------------------

Each core's private cache holds a line in one of four states.

===== ==========================================================================
State Meaning
===== ==========================================================================
I     Not present.
S     Read-only copy. Other cores may hold S as well.
E     The only private copy, clean. The core may write it and move to M without
      telling the cache.
M     The only private copy, written since it was granted.
===== ==========================================================================

The cache grants S to ReadShared and E to ReadUnique, CleanUnique and an
accepted stash. ReadShared always grants S, even when no other core holds the
line. ReadOnce and Atomic leave the requester without a copy.

Directory entry
---------------

Every way of the cache holds one directory entry.

============== ================================================================
Field          Meaning
============== ================================================================
state          Invalid, Clean (the line equals memory) or Dirty (newer than
               memory)
core_valid     One bit per core, set exactly when that core holds the line in
               S, E or M
owner          Valid when one core holds the line in E or M. Then that core's
               bit is the only one set
class          Class of the last request that allocated the way or took a
               private copy of the line
RRPV           2-bit re-reference prediction value
============== ================================================================

The lookup of a request writes the request's class into the way when it
allocates the way, and when a ReadShared, ReadUnique, CleanUnique or
WriteStash hits. Every other request leaves the class as it was.

The cache keeps these invariants, and the testbench checks them at every
quiet point:

- Inclusion. Every line held by a private cache is valid in the cache with
  that core's bit set.
- The core-valid bits are exact, never a superset, because private caches
  report every line they drop.
- At most one core holds a line in E or M, and then no other core holds it.
- No write is lost or applied twice, whatever back-invalidations,
  writebacks and evictions race.

Protocol rules
--------------

Agents and the cache keep the eight rules below. Each is needed for the
reason given with it.

1. **An agent keeps at most one request outstanding per line.** The directory
   has room for one pending change of a core's state per line, and a core
   answers a snoop from its current state and that one request. With two
   requests outstanding, their answers could arrive in any order and the core
   could not tell which state the cache believes it holds. A stash that a
   core has accepted counts as its request for that line from the
   SrspStashAccept until the core sends its CompAck, or until it receives
   the state I answer to a late accept (rule 8).

2. **A private cache never drops a line silently.** It sends EvictClean for a
   line in S or E and WriteBackDirty for a line in M. The core-valid bits then
   stay exact, so snoops go only to real holders, and secure victim
   selection, which sorts lines by whether a private cache holds them, sees
   the true picture. A stale bit would shield a line that nobody holds and
   count back-invalidations that invalidated nothing.

3. **A core answers every snoop with exactly one SRSP, whatever its own
   requests are doing.** The tracker that sent the snoop holds the line's
   lock until every answer is in, and any request of the snooped core for
   that line waits behind the lock. An answer that waited for the core's own
   request would deadlock. A snoop that finds the line waiting in the core's
   writeback (WriteBackDirty sent, no DBIDResp or Comp yet) is answered with
   the dirty data and final state I, because the writeback cannot proceed
   until the snoop's tracker finishes.

4. **Write data is sent only after DBIDResp, which names the buffer.** WDAT has
   no ready signal, so the buffer must be reserved before data can arrive.
   A WriteBackDirty whose sender is no longer the owner gets a Comp without
   DBIDResp, and the agent drops its data. The data already reached the cache
   in the snoop answer that took ownership away, and a later owner may have
   written the line since, so writing the old data again would lose a write.

5. **ReadShared, ReadUnique, CleanUnique and an accepted stash finish with
   CompAck.** The core sends CompAck after it has received the whole grant
   (both RDAT beats, or the Comp of CleanUnique). The slice keeps the line
   locked until CompAck. Data and snoops travel on separate networks, and
   without the lock a later snoop for the line could reach the core before
   the data, which the core could not answer correctly.

6. **CleanUnique from a core whose core-valid bit is already clear is served
   as ReadUnique and returns data.** The core's S copy was invalidated by a
   snoop that crossed its CleanUnique, so granting E without data would give
   it a line it does not have. A core with a CleanUnique outstanding must
   therefore accept either a Comp with state E or two RDAT beats with state E.

7. **On core ports the core ID must equal the port index.** The router routes
   and sets core-valid bits by port, not by the ID in the message. A
   mismatched ID shows a broken agent, and the request is answered with
   ErrProtocol so that the fault is seen rather than hidden.

8. **A core declines SnpStash for any line it holds or on which it has a
   request outstanding, a WriteBackDirty or EvictClean included, and once it
   has accepted a stash it sends no request for that line until the stash
   data has arrived.** Otherwise a late writeback or EvictClean from that core,
   waiting behind the stash, would overwrite the stashed data or clear the
   bit of a core that holds the line again. The second half covers the
   opposite order. Take core 2, which accepts SnpStash for X and then misses
   on a store to X before the data arrives. A ReadUnique X sent then would
   wait behind the stash's lock, and by the time it runs core 2 holds X from
   the stash and may have written it. The slice would find core 2 already
   the owner and send its own older copy, which core 2 would install over
   its modified line. So the core holds such an access until the stash data
   arrives, and then serves it from the line it now holds in E. A request
   that still needs the cache afterwards (CleanShared, CleanInvalid or
   Atomic) is sent after the CompAck. When the accept came too late (see
   `WriteStash`_), the two RDAT beats with state I end the hold instead. The
   core installs nothing, sends no CompAck and may then send requests for
   the line. A SnpStash normally goes only to a core whose bit is clear, but
   a stale one can arrive while the core holds the line again (see
   `Ordering`_), and the core declines it too.

Snoop answers
-------------

A core answers a snoop from its state for the line and its outstanding
request, if any. SnpInvalidate goes only to cores whose core-valid bit is
set, SnpShared only to the owner, and SnpStash only to a core whose bit is
clear, so the combinations marked "not sent" never occur. The SnpStash
entries marked "stale" are the exception described in `Ordering`_.

A slice sends its snoops for one core in round robin over groups of eight
trackers, and in round robin within each group. While a snoop waits, the
slice sends at most ``8 * ceil(TRACKERS / 8)`` other snoops to that core,
which is ``TRACKERS`` (48) in both builds. That count starts in the cycle
the snoop is queued and includes the offer the slice holds then, granted in
that cycle, and the pick made in that cycle from group heads that do not show
the new snoop yet. The router's SNP buffer for the core holds four snoops,
and snoops the slice sent earlier can still wait there. A grant needs a free
place in the buffer, so with three of them there the count is 3 + 48, and
with four the held offer is not granted in that cycle and no pick is made,
which gives 4 + 47. A snoop therefore reaches the core's port behind at most
``8 * ceil(TRACKERS / 8) + 3`` (51) other snoops from that slice.

The round robin is fair between groups and not between trackers. Within a
group, a tracker snoops the core a second time only after every snoop of its
group that was waiting when its first one was offered has been sent. A
tracker in a group with few snoops waiting, however, can snoop the core
again in every round while a snoop in a full group still waits.

.. list-table::
   :header-rows: 1
   :widths: 34 22 24 20

   * - Core's view of the line
     - SnpInvalidate
     - SnpShared
     - SnpStash
   * - I, no request outstanding
     - not sent
     - not sent
     - Accept or decline
   * - I, EvictClean outstanding
     - I
     - I
     - Decline
   * - I, WriteBackDirty outstanding
     - I with data
     - I with data
     - Decline
   * - I, any other request outstanding
     - not sent
     - not sent
     - Decline
   * - I, stash accepted, data not yet arrived
     - not sent
     - not sent
     - Decline (stale, or a new offer)
   * - S, with or without a request outstanding
     - I
     - not sent
     - Decline (stale)
   * - E, with or without a request outstanding
     - I
     - S or I
     - Decline (stale)
   * - M, with or without a request outstanding
     - I with data
     - S or I, with data
     - Decline (stale)

"With data" means an SRSP with ``data_follows`` set, followed by two WDAT
beats carrying the SNP's slice and handle. Only a core in M, or one with the
line waiting in its writeback, sends data. A core sends the SRSP first and
then the data beats, but the slice accepts them in either order of arrival
and acts on the answer only when it has the SRSP and both beats. A core in
S, E or M can be snooped by the tracker of its own CleanShared, CleanInvalid
or Atomic, and answers like any other snoop. Until that snoop arrives, a core
in E or M may go on writing the line, and its answer carries the data as it
then is.

SnpShared leaves the line with no owner. An owner that answers S keeps an S
copy, and one that answers I gives the line up. When it was in M, its data
makes the line Dirty in the cache either way.

Once a core has answered with I, its core-valid bit is clear, so it gets no
further snoop for the line until it requests the line again. In particular a
core whose WriteBackDirty waits answers exactly one snoop for that line
before its Comp. A later WriteBackDirty of the line gets Comp only (rule 4),
and a later EvictClean gets a Comp that changes nothing.

Requests and flows
------------------

Every request runs in a tracker of the slice that owns its line. The
tracker's first pass through the tag pipeline (the *lookup*) finds whether
the line is present (a *hit*) and writes the directory entry the request will
leave, so the lookup alone decides what is sent. A request for a line that
another tracker is working on waits until that tracker has finished, and then
runs as if it had arrived at that moment. We write *r* for the requester,
*holders* for the cores whose core-valid bits are set and *others* for the
holders other than *r*.

Every miss that allocates a way evicts that way's line first (see `Victim
eviction`_), in parallel with the memory read of the requested line. The way
is chosen by `Victim selection`_. A request that misses and does not allocate
(EvictClean, WriteBackDirty, CleanShared, CleanInvalid) changes no directory
entry. A request that is answered with an error Comp changes nothing at all.

The tables below give, for each request type, what each case sends and what
the directory holds afterwards. The data of a hit comes from the data array
unless a snooped owner returns newer data, which is then written into the
array (the line becomes Dirty) and sent to the requester.

ReadShared
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 24 26 28

   * - Case
     - Snoops
     - Requester receives
     - Directory afterwards
   * - Miss
     - Victim eviction only
     - RDAT, two beats, state S, data from memory
     - Clean, core_valid {r}, no owner, class of the request
   * - Hit, no other core owns the line
     - None
     - RDAT, state S, data from the array
     - R added to core_valid, no owner, class of the request
   * - Hit, another core *o* owns the line
     - SnpShared to *o*
     - RDAT, state S, with *o*'s data if it sent any
     - R added, *o* kept only if it answered S, no owner, Dirty if *o* sent
       data

The requester then sends CompAck, and the line stays locked until it
arrives.

ReadUnique
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 24 26 28

   * - Case
     - Snoops
     - Requester receives
     - Directory afterwards
   * - Miss
     - Victim eviction only
     - RDAT, state E, data from memory
     - Clean, core_valid {r}, owner r, class of the request
   * - Hit, no others
     - None
     - RDAT, state E
     - Core_valid {r}, owner r, class of the request
   * - Hit, others hold the line
     - SnpInvalidate to each of the others
     - RDAT, state E, after every answer, with the owner's data if it sent
       any
     - Core_valid {r}, owner r, class of the request, Dirty if data came

The requester then sends CompAck.

CleanUnique
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 24 26 28

   * - Case
     - Snoops
     - Requester receives
     - Directory afterwards
   * - Hit, r's bit set, no others
     - None
     - RSP Comp with state E
     - Core_valid {r}, owner r
   * - Hit, r's bit set, others hold S
     - SnpInvalidate to each of the others
     - RSP Comp with state E, after every answer
     - Core_valid {r}, owner r
   * - r's bit clear, hit or miss
     - As ReadUnique
     - As ReadUnique (RDAT, state E)
     - As ReadUnique

The requester then sends CompAck with the slice and handle of the Comp or
RDAT. Because r's bit is set in the first two cases, no other core can own
the line there, and no data moves.

ReadOnce
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 24 26 28

   * - Case
     - Snoops
     - Requester receives
     - Directory afterwards
   * - Miss
     - Victim eviction only
     - RDAT, state I, data from memory
     - Clean, core_valid empty, class of the request
   * - Hit, no core owns the line
     - None
     - RDAT, state I
     - Unchanged
   * - Hit, core *o* owns the line
     - SnpShared to *o*
     - RDAT, state I, with *o*'s data if it sent any
     - *o* kept only if it answered S, no owner, Dirty if *o* sent data

ReadOnce ends with the last RDAT beat. There is no CompAck.

EvictClean
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 24 26 28

   * - Case
     - Snoops
     - Requester receives
     - Directory afterwards
   * - Hit, r's bit set
     - None
     - RSP Comp
     - R's bit cleared, and ownership if r was the owner
   * - r's bit clear, or miss
     - None
     - RSP Comp
     - Unchanged

WriteBackDirty
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 24 26 28

   * - Case
     - Snoops
     - Requester receives
     - Directory afterwards
   * - Hit, r is the owner
     - None
     - RSP DBIDResp, then sends two WDAT beats
     - Dirty with r's data, r's bit and ownership cleared
   * - r is not the owner, or miss
     - None
     - RSP Comp, and drops its data
     - Unchanged

From the agent's side a WriteBackDirty ends when it has its DBIDResp and has
sent both beats, or when it has its Comp. The slice keeps the line locked
until the data is written into the array. A WriteBackDirty that finds the
line locked waits like any other request, and when a snoop for the line is
already under way the core answers it first (rule 3).

A core sends WriteBackDirty only for a line it holds in M, so one from a
core whose bit is set but which is not the owner breaks the protocol. The
cache does not tell it apart from a writeback that lost its data to a snoop.
It answers with a plain Comp and logs nothing.

WriteStash
~~~~~~~~~~

WriteStash comes from the I/O agent only. It writes a whole line into the
cache and then offers the line to ``stash_target``. A miss allocates within
the way mask of the request's class in every mode, masks on or off, and does
not read memory.

.. list-table::
   :header-rows: 1
   :widths: 22 24 26 28

   * - Case
     - Snoops
     - I/O agent receives
     - Directory afterwards
   * - Miss
     - Victim eviction only
     - DBIDResp, sends two WDAT beats, then Comp
     - Dirty, core_valid empty, class of the request
   * - Hit
     - SnpInvalidate to every holder, the target included. Their data, if
       any, is discarded
     - DBIDResp, sends two WDAT beats, then Comp after every answer
     - Dirty, core_valid empty, no owner, class of the request

The DBIDResp goes out in the lookup, without waiting for the snoops. The I/O
data is written into the line only when both beats and every snoop answer
are in, and snooped data is dropped because the stash replaces the whole
line. Once the line is written into the array, the slice queues the Comp to
the I/O agent and starts the offer in the same step. The SnpStash does not
wait for the I/O agent to take its Comp, so the Comp and the SnpStash can
reach their agents in either order. The target core answers with
SrspStashAccept or SrspStashDecline.

- On accept, the target receives two RDAT beats with state E, the line's
  data and ``stash`` set, and sends CompAck. The directory then has
  core_valid {target} and owner target, and the line stays Dirty and locked
  until the CompAck.
- On decline, nothing more happens. The line stays Dirty with no holder.

The line stays locked until the offer has finished. An offer finishes with
a decline, with a timed-out answer, when it is declined at once (below), or
after an accept with the target's CompAck or that CompAck's timeout. The
tracker retires once the offer has finished and the I/O agent has taken the
Comp. While only the Comp is left, the tracker holds no line and counts only
against the I/O agent's tracker limit, like the final message of any other
request (see `Tracker retirement bound`_). An I/O agent that holds
``rsp_ready_i`` low once it has taken the DBIDResp therefore never keeps a
line locked and never holds a core's response lines. For example, eight
WriteStash offered to core 5 while the I/O agent holds RSP ready low all
finish their offers, and core 5's own requests to that slice keep being
admitted and retire within the bound.

The target's answer is waited for like any answer from an agent, with the
start given in `Slice configuration`_. When the wait times out, the offer
counts as declined and the line stays Dirty with no holder. A
SrspStashAccept that arrives after that is logged as a protocol error, as
every late answer is, and is answered with two RDAT beats:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - ``state``
     - I
   * - ``stash``
     - 1
   * - ``err``
     - ErrProtocol, on both beats
   * - ``data``
     - Zero
   * - ``txn_id``
     - 0
   * - ``handle``
     - The offer's tracker with ``snoop`` bit 0, as in the data of an
       accepted offer

The target installs nothing and sends no CompAck for these beats (rule 8).
A SrspStashDecline that arrives late is dropped and logged like any other
late answer.

When the target still owes the tracker the answer or data of one of its hit
snoops that timed out, no SnpStash is sent, because it would carry the same
handle (see `Errors`_). The offer then counts as declined at once. A
WriteStash answered with an error Comp (ErrTag on a miss in a set with an
uncorrectable tag way, or ErrProtocol when its write data timed out) sends
no SnpStash. In the ErrTag case the Comp goes
out in the lookup instead of the DBIDResp, so the I/O agent sends no data.
When the I/O agent's data times out, a hit keeps its previous data and Clean
or Dirty state with every holder invalidated, so data that a modified holder
returned to the stash is lost. A miss leaves its way invalid.

CleanShared
~~~~~~~~~~~

CleanShared makes memory hold the latest data and leaves private copies in
place.

.. list-table::
   :header-rows: 1
   :widths: 22 24 26 28

   * - Case
     - Snoops
     - Requester receives
     - Directory afterwards
   * - Miss, or hit on a Clean line with no owner
     - None
     - RSP Comp
     - Unchanged
   * - Hit on a Dirty line with no owner
     - None
     - RSP Comp after the memory write's B
     - Clean
   * - Hit, core *o* owns the line
     - SnpShared to *o*
     - RSP Comp, after the B of the memory write if one was made
     - *o* kept only if it answered S, no owner, Clean

The data written is *o*'s data if it sent any, and otherwise the array's copy
if the line is Dirty. *o*'s data is also written into the array. If the
memory write fails, the Comp carries ErrWrite and the line stays Dirty. The
failure is logged as a memory write error (kind 6) and raises the error
interrupt.

A miss whose line still has a memory write outstanding, for example a victim
waiting for its B in the writeback buffer, waits behind that write's lock, so
memory holds the line by the time the Comp arrives. The requester may itself
be the owner or a holder. It is then snooped by its own request like any
other holder. CleanShared leaves the class and the RRPV of the way as they
were.

CleanInvalid
~~~~~~~~~~~~

CleanInvalid writes dirty data to memory and removes the line from every
private cache and from the cache itself.

.. list-table::
   :header-rows: 1
   :widths: 22 24 26 28

   * - Case
     - Snoops
     - Requester receives
     - Directory afterwards
   * - Miss
     - None
     - RSP Comp
     - Unchanged
   * - Hit
     - SnpInvalidate to every holder, the requester included
     - RSP Comp, after the B of the memory write if one was made, otherwise
       after every answer
     - Invalid

The data written is the owner's data if it sent any, and otherwise the
array's copy if the line is Dirty. If the memory write fails, the Comp
carries ErrWrite and the data is lost. The failure is logged as a memory
write error (kind 6) and raises the error interrupt. A miss waits for an
outstanding memory write of its line as CleanShared does, and a later
request for the line misses and reads memory.

Atomic
~~~~~~

An atomic runs in the slice after every private copy has been removed.

.. list-table::
   :header-rows: 1
   :widths: 22 24 26 28

   * - Case
     - Snoops
     - Requester receives
     - Directory afterwards
   * - Miss
     - Victim eviction only
     - DBIDResp, sends one WDAT beat, then one RDAT beat with the old value
     - Dirty, core_valid empty, class of the request
   * - Hit
     - SnpInvalidate to every holder, the requester included
     - DBIDResp, sends one WDAT beat, then one RDAT beat with the old value
     - Dirty, core_valid empty, no owner

The slice performs the operation once it has the operand, every snoop answer
and, on a miss, the memory data, in whatever order they arrive. The line
operated on is the owner's data if it sent any, otherwise the array's copy,
or memory's on a miss. The line is written back and marked
Dirty even when the operation leaves the value unchanged. The RDAT beat has
state I, and there is no CompAck. If the line's data is uncorrectable or the
memory read fails, the operation is not performed, nothing is written, and
the RDAT beat carries ErrData.

The cases of ErrData are these. On a hit without data from an owner, the
array's copy is uncorrectable when either of its beats is, and the error is
logged as for any uncorrectable read. The holders have been invalidated by
then, so the line stays in the cache with no holder and its previous Clean
or Dirty state. On a miss whose memory read fails, nothing is installed and
the way is left invalid, as for any failed fill. Data from an owner is never
uncorrectable. It is written into the line, and the operation uses it.

An Atomic with operation 7 or an address not aligned to its size is illegal.
It gets a Comp with ErrProtocol and no DBIDResp, changes nothing and is
logged as a protocol error (kind 7, opcode 9). A miss in a set with an
uncorrectable tag way gets a Comp with ErrTag in place of the DBIDResp. When
the operand does not arrive within the timeout, the RDAT beat carries
ErrProtocol and the operation is not performed. Data snooped from an owner,
or read from memory on a miss, is still written into the line, which is left
Dirty with no holder. In every error case the answer is a
single message, so the requester can free its transaction ID on the Comp or
on the RDAT beat.

For example, an AtomicSmin of 32 bits at ``addr[5:0] = 0x24`` with operand
``0xFFFF_FFFE`` (-2) on a line whose bytes 0x24 to 0x27 hold 5 returns 5 in
bits 31:0 of the RDAT beat and leaves ``0xFFFF_FFFE`` in those bytes.

Victim eviction
~~~~~~~~~~~~~~~

A miss that allocates a way first removes the line in it. The requested
line's memory read is issued at the same time, not after the eviction.

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Victim
     - Snoops
     - Memory write
   * - Invalid way
     - None
     - None
   * - Valid, no holder
     - None
     - The array's copy if Dirty
   * - Valid, held in S by one or more cores
     - SnpInvalidate to each holder
     - The array's copy if Dirty
   * - Valid, owned by core *o*
     - SnpInvalidate to *o*
     - *o*'s data if it sent any, otherwise the array's copy if Dirty

Every holder of a victim ends in I. The victim's holders may include the
requester itself. Requests for the victim line wait until every answer is in
and, if a write was made, until its B has arrived. They then miss and read
memory.

When *o*'s answer times out (see `Slice configuration`_), the memory write
takes the array's copy if the line is Dirty, and nothing is written if it is
Clean. Data that *o* sends after the timeout is dropped, so a line that *o*
had modified is lost.

Message sequences
~~~~~~~~~~~~~~~~~

A ReadShared miss whose victim V is owned, and modified, by another core:

.. code-block:: text

   core 2               slice                    core 7            memory
     |--REQ ReadShared X-->|                         |                 |
     |                     | lookup: miss, victim V  |                 |
     |                     |--SNP SnpInvalidate V--->|                 |
     |                     |--AR X------------------------------------>|
     |                     |<--SRSP I, data_follows--|                 |
     |                     |<--WDAT V beats 0, 1-----|                 |
     |                     |--AW V, W V beats 0, 1-------------------->|
     |                     |<--R X beats 0, 1--------------------------|
     |<--RDAT X 0, 1 (S)---|                         |                 |
     |--SRSP CompAck------>|                         |                 |
     |                     |<--B V-------------------------------------|

A WriteBackDirty from core 3 that crosses a ReadUnique from core 5. Core 5's
tracker holds X when core 3's writeback arrives, so the writeback waits:

.. code-block:: text

   core 3                       slice                       core 5
     | evicts X (M)                 |<--REQ ReadUnique X---------|
     |--REQ WriteBackDirty X------->| waits behind core 5's lock |
     |<--SNP SnpInvalidate X--------|                            |
     |--SRSP I, data_follows------->|                            |
     |--WDAT X beats 0, 1---------->| X written, Dirty           |
     |                              |--RDAT X 0, 1 (E)---------->|
     |                              |<--SRSP CompAck-------------|
     |<--RSP Comp (no DBIDResp)-----| core 3 is not the owner    |
     | drops its data               |                            |

A WriteStash from the I/O agent to line X, held in S by core 4, offered to
core 9:

.. code-block:: text

   I/O agent                   slice              core 4        core 9
     |--REQ WriteStash X-------->|                   |             |
     |<--RSP DBIDResp------------|--SNP SnpInval X-->|             |
     |--WDAT X beats 0, 1------->|<--SRSP I----------|             |
     |                           | X written, Dirty  |             |
     |<--RSP Comp----------------|--SNP SnpStash X---------------->|
     |                           |<--SRSP StashAccept--------------|
     |                           |--RDAT X 0, 1 (E, stash)-------->|
     |                           |<--SRSP CompAck------------------|

An Atomic from core 1 on line X, owned by core 6:

.. code-block:: text

   core 1                       slice                       core 6
     |--REQ Atomic X (add, 64)---->|                           |
     |<--RSP DBIDResp--------------|--SNP SnpInvalidate X----->|
     |--WDAT beat 0 (operand)----->|<--SRSP I, data_follows----|
     |                             |<--WDAT X beats 0, 1-------|
     |                             | old = X[63:0], X += d     |
     |                             | X written, Dirty          |
     |<--RDAT beat 0, last (old)---|                           |


Address mapping
===============

The line address ``LA = addr[45:6]`` picks the slice, the set and the tag.
The slice hash is the XOR of the ten 4-bit groups of ``LA``::

   h = LA[3:0] ^ LA[7:4] ^ LA[11:8] ^ ... ^ LA[39:36]

and it is folded to the number of slice bits ``SB = log2(NUM_SLICES)``:

============ ===== ==============================
NUM_SLICES   SB    Slice
============ ===== ==============================
16           4     ``h``
4            2     ``h[3:2] ^ h[1:0]``
2            1     ``h[3] ^ h[2] ^ h[1] ^ h[0]``
1            0     0
============ ===== ==============================

With ``SETB = log2(SETS)``, the set index is ``LA[SB+SETB-1 : SB]`` and the
tag is ``LA[39 : SB+SETB]``. The low ``SB`` bits of ``LA`` are not stored.
A slice recovers them from its own index, because they enter the hash
directly: ``LA[SB-1:0]`` is the slice index XOR the folded hash of ``LA``
with those bits set to zero.

========================== ============ ============== ==============
Build                      Set index    Tag            Tag width
========================== ============ ============== ==============
16 slices, 2,048 sets      ``LA[14:4]`` ``LA[39:15]``  25
4 slices, 256 sets         ``LA[9:2]``  ``LA[39:10]``  30
========================== ============ ============== ==============

For example, ``addr = 0x1234_5678_9AC0`` has ``LA = 0x48_D159_E26B`` and
``h = 0xD``. At full size it goes to slice 13, set 0x626 (1574), tag
0x91A2B3. In the reduced build it goes to slice 2 (``h[3:2] ^ h[1:0]`` is
``3 ^ 1``), set 0x9A, tag 0x1234_5678.

Inside a slice, the tag bank is ``set[1:0]`` and the data bank is
``set[1:0] ^ way[1:0]``. These are not visible at the ports but explain why
traffic to one bank is slower.


Victim selection
================

Each slice chooses victims in one of two modes, set per slice in
``RegSliceMode``:

- **DRRIP** with set dueling (``SECURE`` = 0).
- **Secure**, hierarchy-aware selection in tiers over DRRIP (``SECURE`` = 1),
  after the secure replacement policy discussed in *How Sharp is SHARP?*
  (section 1.1), with the fixes below for the weaknesses that paper shows.

Either mode can run with way masks per class (``MASKS`` = 1). The DRRIP
state (RRPVs, PSEL, the BRRIP counter) and the LFSR are kept the same way in
every mode, so a mode change needs no conversion and takes effect like any
other configuration write.

Everything below happens in the lookup of a request that misses and may
allocate: ReadShared, ReadUnique, CleanUnique served as ReadUnique, ReadOnce,
Atomic and WriteStash. A miss in a set that holds an uncorrectable tag way
never allocates (see `Errors`_), so selection only ever sees sets whose 16
ways all decoded.

Candidates
----------

The *allowed* ways of a miss are ``RegWayMask[c]`` of the request's class
*c* when masks are on or the request is a WriteStash, and all 16 ways
otherwise. Only allowed ways are candidates. Shield counting and aging look
at the whole set.

A way is *locked* while a tracker is working on it (see `Locked ways`_).
Every allowed way is classified, locked or not, the first non-empty tier
wins, and a locked way is never chosen.

A line is *privately held* when its core_valid vector is not zero.

Shield quota
------------

For each class *k*, let *P(k)* be the number of valid ways in the set, among
all 16 and locked ones included, that are privately held and have class *k*.
A privately held line of class *k* is *shielded* while *P(k)* is at most
``RegQuota[k]``. A quota of 16 shields every held line of the class, and a
quota of 0 shields none.

The class is the ``cls`` field of each request, and the cache does not check
it against the requesting core. A core that sends another class can fill that
class past its quota, so that the other class's held lines lose their shield
and go to tier 2, and its own evictions are counted in that class. Software
must therefore control which classes each core may use. RegCausedCount still
charges every cross-core back-invalidation to the agent that caused it.

Tiers
-----

In DRRIP mode there are two tiers:

1. An invalid allowed way.
2. By DRRIP, every valid allowed way.

In secure mode there are four:

1. An invalid allowed way.
2. By DRRIP, every valid allowed way that is not shielded: lines in no
   private cache, and privately held lines of a class past its quota.
3. By DRRIP, shielded ways held only by the requester (core_valid equals the
   requester's bit). This tier is always empty for the I/O agent.
4. At random, every other valid allowed way (all of them shielded and held
   by another core).

Within tier 1 the lowest-numbered unlocked way is taken.

DRRIP choice and aging
----------------------

Within a DRRIP tier the victim is the unlocked member with the highest RRPV,
the lowest-numbered one on ties. Then, with *M* the highest RRPV among all
members of the tier, locked ones included, ``3 - M`` is added to the RRPV of
every valid way in the set, saturating at 3. The filled way then gets the
insertion RRPV. Tier 1 and tier 4 do not age the set.

RRPV updates
------------

- A lookup that hits sets the way's RRPV to 0. This applies to ReadShared,
  ReadUnique, CleanUnique, ReadOnce, Atomic, WriteStash, WriteBackDirty and
  EvictClean, whether or not the request changes the entry.
- A fill takes the insertion RRPV of the set's policy.
- CleanShared and CleanInvalid, flush and scrub steps, completion passes and
  requests answered with an error found at lookup (ErrTag, or ErrProtocol
  for an illegal request) leave every RRPV as it was.

An error found at lookup also allocates nothing, but a request whose error
is found later keeps every update of its lookup. A hit keeps its way's RRPV
of 0. A miss keeps its victim choice, its aging and its steps of PSEL, the
BRRIP counter and the LFSR, even when its completion pass then leaves the
way invalid (after a failed memory read, or a WriteStash whose data never
came).
These errors are found after the lookup:

- An Atomic whose operand times out (ErrProtocol on its RDAT beat).
- A WriteStash whose write data times out (ErrProtocol on its Comp).
- A hit whose copy in the array is uncorrectable (ErrData on each such
  beat, or on the one beat of an Atomic).
- A miss whose memory read fails (ErrData on both beats).

For example, take a DRRIP set with ways 3 and 9 at RRPV 3 and every other
way at 0. A ReadOnce hit on way 3 that gets ErrData, because the line was
stored with an uncorrectable beat, still sets way 3 to 0, and the next miss
in the set evicts way 9.

Insertion policy and set dueling
--------------------------------

Each slice has a 10-bit PSEL, reset to 512, and a 5-bit BRRIP counter, reset
to 0. The set index is split into an offset ``set[5:0]`` and a group
``set[SETB-1:6]``, zero-extended to 5 bits.

- The set is an **SRRIP leader** when ``offset == {1'b0, group}``.
- The set is a **BRRIP leader** when ``offset == {1'b1, ~group}``.
- Every other set is a **follower**, which uses BRRIP while ``PSEL[9]`` is 1
  and SRRIP while it is 0.

That gives 32 leaders of each kind at 2,048 sets (one in 64 each) and 4 of
each at 256 sets. The SRRIP leaders are sets 0, 65, 130, ... (``65 * g``)
and the BRRIP leaders 63, 126, 189, ... (``63 * g + 63``) for group *g*.

SRRIP inserts at RRPV 2. BRRIP inserts at RRPV 2 when the BRRIP counter is 0
and at 3 otherwise, and every BRRIP insertion then increments the counter,
modulo 32. The first BRRIP insertion after reset is therefore at 2, and so is
every 32nd after it.

Every miss that allocates a way in an SRRIP leader increments PSEL, and one
in a BRRIP leader decrements it, both saturating (at 1,023 and 0). The
insertion RRPV of a miss is decided with PSEL as it was before the miss's own
update. At reset PSEL bit 9 is set, so followers start with BRRIP.

Random tier and the LFSR
------------------------

Each slice has a 16-bit Fibonacci LFSR with polynomial
x\ :sup:`16` + x\ :sup:`14` + x\ :sup:`13` + x\ :sup:`11` + 1::

   feedback = q[15] ^ q[13] ^ q[12] ^ q[10]
   next     = {q[14:0], feedback}

It is loaded from ``RegLfsrSeed`` of its slice at reset (0xACE1) and on every
write of that register. Its period is 65,535. A random pick starts at way
``q[3:0]`` and takes the first unlocked allowed way at or after it, wrapping
from 15 to 0. The LFSR steps once after every pick that takes a way. A miss
that parks does not step it. From the reset seed the LFSR runs 0xACE1,
0x59C3, 0xB387, 0x670F, 0xCE1E, 0x9C3C and so on.

Locked ways
-----------

A way is locked from the lookup that allocates or hits it until the tracker
that took it has finished. Locked ways are classified like any other.
If every member of the winning tier is locked, the miss does not fall through
to a later tier. It *parks* behind the line in the way that the order would
choose if nothing were locked:

- Tier 1, the lowest-numbered invalid allowed way.
- Tiers 2 and 3, the member with the highest RRPV, lowest-numbered on ties.
- Tier 4, the first allowed way at or after ``q[3:0]``.

The parked miss holds the lock of its own line as well. Requests for either
line that arrive later queue behind it, so the way is free for the miss when
the holders ahead of it are done. Misses parked behind one way take it in
the order they parked, even when the line in the way changes (see `Where
requests meet`_). The miss then runs its lookup again, with
the state of that moment, and takes that way. Falling through
instead would let misses in flight push the random tier onto shielded lines,
which is how a set-pinning attacker would defeat the quota.

A miss that parks, and any lookup that is repeated because the slice ran out
of writeback entries or because a lock was released under it, leaves no
trace. It changes no RRPV, PSEL, BRRIP counter, LFSR or count, and makes no
event.

Events and counts
-----------------

Every victim choice that evicts a valid line produces one event with the
tier, the requester, its class and the victim's core_valid vector. The event
is a *cross-core back-invalidation* when the victim's core_valid has a bit
set other than the requester's (any bit, for the I/O agent). This is so in
every mode. The monitor counts, from these events:

- Per class of the requester, the random-tier evictions and the cross-core
  back-invalidations, both in windows (``RegRandCount``, ``RegXcoreCount``).
- Per agent, the cross-core back-invalidations it caused
  (``RegCausedCount``).
- Per core, the cross-core back-invalidations it received, one for each core
  whose bit was set in the victim's vector other than the requester
  (``RegReceivedCount``).

In DRRIP mode the event's tier is reported as tier 2. A miss that takes an
invalid way produces no event. In secure mode a cross-core back-invalidation
of a shielded line can only come from tier 4, and every tier-4 victim is a
cross-core back-invalidation.

Configuration timing
--------------------

A pass through the tag pipeline samples the slice's configuration (mode,
masks on, way masks, quotas) when it enters victim classification (T3) and
uses that sample for its whole choice. A configuration write whose APB
transfer completes in cycle *C* (the access phase) is seen by every pass that
enters T3 in cycle ``C + ConfigDelay`` or later, and by no pass that entered
before. ``ConfigDelay`` is 4. An LFSR seed write replaces the LFSR state so
that the first pass entering T3 at ``C + ConfigDelay`` or later picks with
the new seed. A step made by a pass that entered earlier is lost.

At the ports this means that a request accepted after a configuration write
has completed always sees the new value, because it needs more than
``ConfigDelay`` cycles to reach T3. A miss in flight at the time of the write
uses either the old or the new configuration for its whole choice, never a
mix. A parked miss uses the configuration of its retry.

The tracker limit, timeout and scrub settings take effect ``ConfigDelay``
cycles after their write as well.

Worked examples
---------------

The first example is a secure-mode miss with masks off, in set 1574 (a
follower) of a slice with PSEL = 600 and the BRRIP counter at 7. The
requester is core 2, class 1. ``RegQuota`` is 4 for class 1, 2 for class 3
and 16 for the rest. Way 1 is locked.

==== ========== ========= ====== ===== ====== ====== ===========
Way  State      Holders   Class  RRPV  Locked Tier   RRPV after
==== ========== ========= ====== ===== ====== ====== ===========
0    Clean      5         3      1            2      2
1    Clean      6         3      2     yes    2      3
2    Dirty      7 (owner) 3      2            2      3 (fill)
3    Clean      none      0      1            2      2
4    Clean      2         1      3            3      3
5    Clean      2, 9      1      3            4      3
6-15 Clean      9 to 14   0      below        4      below
==== ========== ========= ====== ===== ====== ====== ===========

Ways 6 to 15 have RRPVs 0, 1, 2, 3, 0, 1, 2, 3, 1, 2 and become 1, 2, 3,
3, 1, 2, 3, 3, 2, 3.

- Class 3 holds three lines (ways 0, 1, 2), more than its quota of 2, so
  none of them is shielded and all three are in tier 2 with the unheld way 3.
  Class 1 holds two lines, within its quota of 4, so ways 4 and 5 are
  shielded. Way 4 is held only by the requester (tier 3), way 5 also by core 9
  (tier 4). Class 0 has quota 16, so ways 6 to 15 are shielded (tier 4).
- Tier 2 wins. Its unlocked members are ways 0, 2 and 3, and the highest RRPV
  among them is 2, so way 2 is the victim. The highest RRPV in the tier,
  counting the locked way 1, is 2, so every valid way ages by 1.
- Way 2 is owned by core 7, so core 7 gets SnpInvalidate and its data, if
  any, goes to memory. The event is tier 2 and cross-core, so class 1's
  cross-core count, core 2's caused count and core 7's received count each
  go up by one.
- The set is a follower and PSEL bit 9 is set, so the fill uses BRRIP. The
  counter is 7, so the fill is inserted at 3 and the counter becomes 8. PSEL
  does not change.

The second example shows the random tier. Masks are on, class 1's mask is
0x00F0 (ways 4 to 7), and ways 4 to 7 are held by cores 8, 9, 10 and 11 in
class 0, all shielded. The requester is core 2, class 1, and the LFSR holds
0x59C3. Tiers 1 to 3 are empty, so tier 4 wins with ways 4 to 7. The pick
starts at way 3, which is not allowed, and way 4 is locked, so way 5 is the
victim. The LFSR steps to 0xB387 and the set does not age. Class 1's
random-tier and cross-core counts both go up by one, as do core 2's caused
count and core 9's received count. If ways 4 to 7 were all locked, the miss
would park behind the line in way 4, and the LFSR would stay at 0x59C3.

Set pinning
-----------

The set-pinning pattern of *How Sharp is SHARP?* (section 4.2) has attacker
cores keep a set's lines in their private caches so that a victim's misses
find nothing but their own lines to evict. With 15 attacker cores in one
class with quota 4, and the victim's class given a quota of at least 8, the
attackers' held lines beyond their quota are tier 2 for everyone, the
victim's own lines (at most 8) stay shielded, and attacker misses that find
tier 2 locked wait instead of taking the random tier. The victim then keeps
at least 8 of the 16 ways in steady state.

Prime and reprime patterns
--------------------------

Secure mode does not stop the occupancy attacks of *How Sharp is SHARP?*. It
changes which lines they evict and makes them visible in the counts.

In Prime+Reprime+Probe (section 3.3) the attackers prime a set from their
private caches, drop their private copies, let the victim run and then probe
their lines. In secure mode the dropped lines are unheld and form tier 2,
while the victim's own held lines are shielded, so every victim miss evicts
one of the attackers' lines and the probe sees it. In DRRIP mode a victim
miss takes the line with the highest RRPV, which in a BRRIP set is often the
victim's own newest line, so the probe sees fewer of its accesses. The modes
also differ in the prime. In DRRIP mode the prime
back-invalidates the victim's lines. In secure mode, with the attackers'
class past its quota and the victim's lines within its own, the priming
misses evict the attackers' own held lines through tier 2 and never a
shielded victim line. Every such eviction of another attacker core's line is
a cross-core back-invalidation of the attackers' class, so its cross-core
count crosses a threshold set for it and interrupts the core whose miss
crossed it.

In Prime+Reprime+Reprime (section 4.1) the attackers fill a set with 16 held
lines and count how many of them survive. In secure mode exactly ``16 - h``
survive when the victim holds *h* shielded lines in the set, so the attack
reads the victim's private occupancy of the set, up to its class's quota. In
DRRIP mode the priming misses back-invalidate some of the victim's lines
instead, and the number that survive depends on the RRPVs.


Registers
=========

The monitor holds every register on one APB4 port. Software sees them through
``sw/smn_regs.h``, which matches this map and ``smn_reg_pkg``.

Register access
---------------

Every transfer takes two cycles, setup and access, and the slave never adds
wait states. A read returns the value the register holds in the setup cycle
of its transfer. APB works from the first cycle after reset, also while the
slices initialize. ``PSLVERR`` is returned for:

- An address that is not in the map, including bits 1:0 not zero and
  per-slice registers of slices at or above ``NUM_SLICES``.
- A write to a read-only register. A register with at least one writable
  field (RegFlushStatus, RegErrStatus and RegIrqStatus, for example) takes
  every write, and its RO fields ignore the bits written to them.
- A write of a value the register marks invalid.

A transfer answered with ``PSLVERR`` changes nothing, and a read answered with
it returns zero. Reserved bits read as zero and ignore writes. Access types
are RW (read and write), RO (read only), W1C (write 1 to clear, 0 has no
effect) and WO (reads as zero).

Register map
------------

Indexed registers are 4 bytes apart: *s* is a slice (0 to
``NUM_SLICES - 1``), *c* a class (0 to 15), *a* an agent (0 to 16).

.. list-table::
   :header-rows: 1
   :widths: 14 22 8 14 42

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x0000
     - RegId
     - RO
     - 0x534D4E01
     - Identification
   * - 0x0004
     - RegStatus
     - RO
     - 0
     - ``INIT_DONE`` [0]: every slice has finished initialization
   * - 0x0100 + 4\ *s*
     - RegSliceMode
     - RW
     - 0
     - ``SECURE`` [0], ``MASKS`` [1]
   * - 0x0140 + 4\ *s*
     - RegLfsrSeed
     - RW
     - 0xACE1
     - ``SEED`` [15:0], zero is invalid. A write loads the slice's LFSR
   * - 0x0200 + 4\ *c*
     - RegWayMask
     - RW
     - 0xFFFF
     - ``MASK`` [15:0], zero is invalid
   * - 0x0240 + 4\ *c*
     - RegQuota
     - RW
     - 16
     - ``QUOTA`` [4:0], above 16 is invalid
   * - 0x0280 + 4\ *c*
     - RegRandThresh
     - RW
     - 0
     - Random-tier threshold [31:0], 0 disables
   * - 0x02C0 + 4\ *c*
     - RegXcoreThresh
     - RW
     - 0
     - Cross-core threshold [31:0], 0 disables
   * - 0x0300 + 4\ *c*
     - RegRandCount
     - RW
     - 0
     - Random-tier evictions in the current window [31:0]
   * - 0x0340 + 4\ *c*
     - RegXcoreCount
     - RW
     - 0
     - Cross-core back-invalidations in the current window [31:0]
   * - 0x0380
     - RegSwapSelect
     - RW
     - 0
     - ``CLASS`` [3:0], ``COUNTER`` [4] (0 random-tier, 1 cross-core)
   * - 0x0384
     - RegSwapData
     - RW
     - 0
     - Write: new count. Read: the count it replaced [31:0]
   * - 0x0390
     - RegWindowLength
     - RW
     - 0xFFFFFFFF
     - Window length minus one [31:0]
   * - 0x0394
     - RegWindowSeq
     - RO
     - 0
     - Windows closed since reset [31:0], wrapping
   * - 0x0398
     - RegIoIrqCore
     - RW
     - 0
     - ``CORE`` [3:0]: core interrupted for the I/O agent's crossings
   * - 0x0400 + 4\ *a*
     - RegCausedCount
     - RW
     - 0
     - Cross-core back-invalidations caused by agent *a* [31:0]
   * - 0x0480 + 4\ *a*
     - RegReceivedCount
     - RW
     - 0
     - Cross-core back-invalidations received by core *a* [31:0]
   * - 0x0500
     - RegTrackerLimit
     - RW
     - 16
     - ``LIMIT`` [5:0], 0 and above ``TRACKERS - 2`` are invalid
   * - 0x0504
     - RegTimeout
     - RW
     - 4096
     - ``CYCLES`` [15:0], zero is invalid
   * - 0x0508
     - RegScrubCtrl
     - RW
     - 0x00FF0000
     - ``ENABLE`` [0], ``INTERVAL`` [31:16]
   * - 0x0520
     - RegFlushCtrl
     - RW
     - 0
     - ``START`` [0] (WO), ``KIND`` [2:1]
   * - 0x0524
     - RegFlushWay
     - RW
     - 0
     - ``SLICE`` [3:0], ``WAY`` [7:4], ``SET`` [26:16]
   * - 0x0528
     - RegFlushStartLo
     - RW
     - 0
     - ``addr[31:6]`` of the first line, in bits [31:6]
   * - 0x052C
     - RegFlushStartHi
     - RW
     - 0
     - ``addr[45:32]`` of the first line, in bits [13:0]
   * - 0x0530
     - RegFlushEndLo
     - RW
     - 0
     - ``addr[31:6]`` of the last line, in bits [31:6]
   * - 0x0534
     - RegFlushEndHi
     - RW
     - 0
     - ``addr[45:32]`` of the last line, in bits [13:0]
   * - 0x0538
     - RegFlushStatus
     - RO, W1C
     - 0
     - ``BUSY`` [0] (RO), ``DONE`` [1] (W1C), ``ERROR`` [2] (W1C)
   * - 0x0600
     - RegErrStatus
     - RO, W1C
     - 0
     - ``VALID`` [0] (W1C), ``KIND`` [7:4], ``OVERFLOW`` [8]
   * - 0x0604
     - RegErrInfo
     - RO
     - 0
     - ``SLICE`` [3:0], ``WAY`` [7:4], ``BEAT`` [8], ``AGENT`` [13:9],
       ``OPCODE`` [17:14], ``SET`` [28:18]
   * - 0x0608
     - RegErrAddrLo
     - RO
     - 0
     - Line address bits 31:0
   * - 0x060C
     - RegErrAddrHi
     - RO
     - 0
     - Line address bits 39:32, in bits [7:0]
   * - 0x0610
     - RegTagCorrCount
     - RW
     - 0
     - Corrected tag errors, all slices [31:0]
   * - 0x0614
     - RegDataCorrCount
     - RW
     - 0
     - Corrected data errors, all slices [31:0]
   * - 0x0618
     - RegErrDropCount
     - RW
     - 0
     - Error events that were not logged, all slices [31:0]
   * - 0x0620
     - RegErrInject
     - RW
     - 0
     - ``SLICE`` [3:0], ``KIND`` [6:4], ``BIT`` [14:8], ``WORD`` [17:16],
       ``BEAT`` [18]. A write arms one injection
   * - 0x0700
     - RegIrqStatus
     - RO, W1C
     - 0
     - ``CORE`` [15:0] (W1C), ``ERROR`` [16] (RO)
   * - 0x0704
     - RegIrqEnable
     - RW
     - 0
     - ``CORE`` [15:0], ``ERROR`` [16]
   * - 0x0708
     - RegRandAlarm
     - W1C
     - 0
     - ``CLASS`` [15:0]: class crossed its random-tier threshold
   * - 0x070C
     - RegXcoreAlarm
     - W1C
     - 0
     - ``CLASS`` [15:0]: class crossed its cross-core threshold

RegWindowSeq is read-only and refuses writes with ``PSLVERR`` like every
read-only register.

Slice configuration
-------------------

RegSliceMode, RegLfsrSeed, RegWayMask and RegQuota are used by victim
selection as described in `Victim selection`_, with the timing given in
`Configuration timing`_. A way mask applies to misses of its class when the
slice's ``MASKS`` bit is set, and to WriteStash misses always.

RegTrackerLimit is the number of requests one agent may have in one slice at
once. A request counts from the cycle the slice admits it until its tracker
retires, and it keeps its tracker while it waits behind a locked line. Two
trackers of every slice are kept for flush and scrub steps, so requests can
use at most ``TRACKERS - 2``. Lowering the limit below what an agent has
takes nothing away, and the slice admits no request from the agent until it
is below the new limit.

An agent also has a response-line cap of 8 in every slice. A request that
can return data takes one line of its agent when the slice admits it, and
keeps it until its data leaves the slice's response queue, or until it
retires if it returned none. ReadShared, ReadUnique, CleanUnique, ReadOnce and
Atomic count for the requester, and WriteStash counts for its stash target.
A WriteStash whose offer finishes without sending data gives the target's
line back at that point, not at its retirement. A
slice admits a request only while the agent's lines and its requests waiting
in the slice stay below 8. An agent therefore holds at most 8 of the 48 lines
of a slice's response queue, whatever its tracker limit.

A line no longer counts once it has left the queue for the agent's output
FIFO in the router. That FIFO holds 6 beats, and the router grants it a line
only while at least 2 places are free. It therefore holds at most 3 lines
of two beats, or at most 5 answers when atomic answers of one beat are
among them. An agent that stops taking RDAT can have at most this many
requests admitted by one slice whose data it has not yet taken:

============================== ========
Answers                        Admitted
============================== ========
Two beats (reads, stash data)  11
Some of one beat (atomics)     13
============================== ========

For example, core 3 holds ``rdat_ready_i`` low and sends 14 AtomicAdd to
slice 0. The slice admits 13 of them. Five answers wait in the output FIFO
and the other 8 hold their lines in the response queue. The last atomic
waits in the port's request buffer until core 3 takes data again.

A WriteStash already on its way when its target reached the cap still comes
in, so a target core can pass 8 by at most 7 stash offers.

Every slice tells the router, per agent, how many more requests it can
admit: the tracker limit less the agent's busy trackers and its requests
waiting in the slice, or none while the agent is at its response-line cap.
The router keeps the agent's other requests for that slice in the agent's
request buffer at the port, as described in `Ordering`_, and other agents'
requests pass them.

RegTimeout bounds every wait of a tracker on an agent: a snoop answer and
its data, write data after DBIDResp, a stash answer and a CompAck. Each wait
starts in the cycle the agent takes, at its port, the message that asks for
the answer (valid and ready both high), so the time the message spends in
the slice and the router and the time the agent holds its ``ready`` low are
never counted:

- A snoop answer and its data (SnpInvalidate and SnpShared, for a request,
  a victim or a flush step) start when the last of the snooped cores takes
  its snoop on ``snp_o``.
- Write data (WriteBackDirty, WriteStash and the operand of an Atomic)
  starts when the agent takes the DBIDResp on ``rsp_o``.
- A CompAck (ReadShared, ReadUnique, CleanUnique and an accepted stash)
  starts when the agent takes the last beat of its data on ``rdat_o``, or
  the Comp of a CleanUnique served without data on ``rsp_o``.
- A stash answer starts when the target takes the SnpStash on ``snp_o``. A
  SnpStash that the target has not taken within ``CYCLES`` cycles of being
  queued also counts as declined, so a core that holds ``snp_ready_i`` low
  cannot keep the line.

An agent that takes its message and answers within ``CYCLES`` cycles is
therefore never timed out, however long the message waited. A message that
asks for an answer keeps its line locked until it is taken (see `Tracker
retirement bound`_).

A wait that lasts more than ``CYCLES`` cycles ends as follows, and logs a
timeout error (kind 8) with the agent and opcode:

- A snoop answer or its data: the core is taken to have answered I without
  data, and its bit is cleared. For a victim, the array's copy is written to
  memory if the line is Dirty (see `Victim eviction`_).
- Write data: nothing is written and the line keeps its previous data. A
  WriteBackDirty still clears the writer's bit and ownership. The Comp of a
  WriteStash and the RDAT beat of an Atomic then carry ErrProtocol.
- A stash answer, or a SnpStash not taken in time: the offer counts as
  declined. A later accept is answered as described in `WriteStash`_.
- A CompAck: the tracker finishes as if it had arrived.

A new timeout value applies to waits already running, and a wait that has
already lasted longer than the new value ends at once. A zero value is
refused, so every wait is bounded. Answers and data that arrive after their
wait has ended are unexpected, and are dropped and logged as protocol errors.

Windows, counts and thresholds
------------------------------

Class counts are kept in windows. A window lasts ``RegWindowLength + 1``
cycles, from 1 to 2\ :sup:`32`. The first window starts in the first cycle
after reset. When a window closes at the end of its last cycle, every
RegRandCount and RegXcoreCount is cleared, RegWindowSeq goes up by one, and
the next window starts in the following cycle. A write to
RegWindowLength closes the current window at the end of its access cycle,
in the same way, and the new window has the new length. Software can compare
RegWindowSeq before and after reading a count to learn which window the count
belongs to.

Each count is updated at most once a cycle with all of that cycle's events
for it, from every slice, and saturates at 2\ :sup:`32` - 1. Events of a
window's last cycle belong to that window. A count *crosses* its threshold
``T`` when an update takes it from below ``T`` to ``T`` or above, so a
threshold of 0 never fires and a count already at or above ``T`` cannot
cross it again until it has been cleared or rewritten below ``T``. A
crossing:

- Sets the class's bit in RegRandAlarm or RegXcoreAlarm.
- Sets bit *k* of RegIrqStatus, where *k* is the core whose request caused
  the crossing, or RegIoIrqCore for the I/O agent.

When events from several slices land in one update, they are taken in
increasing slice order, and the crossing belongs to the event that brings the
count to ``T``.

The counts run three cycles behind the slices. An event whose victim choice
commits in cycle *E* is taken by the update of cycle *E + 3*, and that cycle
decides its window. A register write, a swap or a window close in cycle *C*
therefore meets the events committed in cycle *C - 3*. A crossing sets its
alarm and interrupt bits at the end of the cycle after its update, with
RegIoIrqCore as it is then. A bit that is set in the cycle of a write that
clears it stays set. Seen from the ports, the update that takes an event
comes after the request is accepted and no later than two cycles after the
first SNP for its victim is offered.

A crossing in the last cycle of a window is reported like any other. The
alarm and interrupt bits are set, and the count is then cleared with the
window. Nothing is lost when a window closes on a crossing.

A write to a threshold applies to updates from the next cycle on and never
causes a crossing by itself. A plain write to a count replaces the count at
the end of the access cycle. Events of that same cycle are discarded, and the
write never causes a crossing. When the window closes at the end of the
access cycle, the written value becomes the first count of the new window,
as with a swap. The swap register exists so that save and restore lose
nothing.

RegCausedCount and RegReceivedCount are free-running 32-bit counts that
wrap. They are not windowed and have no thresholds, so they keep the total
of an agent that stays below a class threshold in every window (the
threshold-aware attack of *How Sharp is SHARP?*, section 6.1). A write replaces the
count, and events of the same cycle are discarded. The I/O agent holds no
lines, so RegReceivedCount for agent 16 only changes when written.

Count save and restore
----------------------

RegSwapSelect names one count by its class and ``COUNTER``, 0 for the
random-tier count and 1 for the cross-core count. A write to RegSwapData in
cycle *C* exchanges that count with the written value:

- The value the count would have had at the end of cycle *C*, with that
  cycle's events included, is latched and is what RegSwapData reads from then
  on.
- The written value is the count from cycle *C + 1* on, and events from
  *C + 1* on add to it.

Every event is therefore either in the value read back or in the value
written. An event in cycle *C* that crosses the threshold is reported as
usual. If the window closes at the end of cycle *C*, the latched value is the
closing window's final count and the written value becomes the first count of
the new window. The swap itself never causes a crossing.

A context switch saves a class's two counts by swapping in the incoming
process's values, and reads RegWindowSeq to tag what it saved.

Interrupts
----------

``irq_core_o[k]`` is ``RegIrqStatus.CORE[k] & RegIrqEnable.CORE[k]`` and
``irq_error_o`` is ``RegErrStatus.VALID & RegIrqEnable.ERROR``. Both are
levels. Status bits are set whatever the enables are, and software clears
them by writing 1: RegIrqStatus and the alarm registers directly, the error
bit through RegErrStatus. RegIrqStatus bit 16 reads the error log's
``VALID`` bit.


Maintenance
===========

Flush and scrub steps run in trackers like requests, use the two trackers
each slice keeps for them, and lock the lines they work on like requests do.
They change no RRPV and send no messages to the requesting agent, because
there is none.

Flush
-----

The flush engine cleans or invalidates either one way or a range of
addresses. Software writes RegFlushWay or the four range registers, then
RegFlushCtrl with ``START`` set and ``KIND``:

==== ============ ==========================================================
KIND Operation    Each step
==== ============ ==========================================================
0    Flush way    Way ``WAY`` of set ``SET`` in slice ``SLICE``: the line in
                  it is handled as a CleanInvalid. An invalid way needs
                  nothing
1    CleanShared  Every line from the start address to the end address,
                  inclusive, as a CleanShared
2    CleanInvalid As kind 1, as a CleanInvalid
3    reserved     Invalid value
==== ============ ==========================================================

A range is walked in increasing line address, one line a cycle, each line
going to its own slice. A step waits when that slice's maintenance input is
busy. A step for a line that is not in the cache completes at once, after any
outstanding memory write of that line. RegFlushStatus shows ``BUSY`` from the
start until every step has completed, then ``DONE``. ``ERROR`` is set if any
step had a memory write error, and each such error is also logged. A start
clears ``DONE`` and ``ERROR``. ``START`` reads as zero and ``KIND`` reads back
the last value written. A start copies RegFlushWay or the range, so writes to
those registers while ``BUSY`` do not change the running flush. A ``DONE`` or
``ERROR`` bit that is set in the cycle of a write that clears it stays set.

``BUSY`` is set from the end of the start's access cycle, so a read of
RegFlushStatus right after the start sees it unless the flush has already
completed, and ``DONE`` is then set in the cycle ``BUSY`` drops. A reset ends
a flush like any other work in flight: the steps in progress are abandoned,
and every flush register, the status included, returns to its reset value. A
start is accepted from the first cycle after reset, and its steps wait at the
maintenance inputs until the slices have finished initialization.

Invalid values, answered with ``PSLVERR``: a start while ``BUSY``, a
RegFlushCtrl write with ``KIND`` 3 (with or without ``START``), a RegFlushWay
write with ``SLICE`` at or above ``NUM_SLICES`` or ``SET`` at or above
``SETS``, and a range start whose end line is below its start line.

Scrub
-----

Each slice has a scrubber that reads its lines in the background, so that a
single-bit data error is corrected before a second bit fails in the same
word. It runs while RegScrubCtrl ``ENABLE`` is set and makes one *step* per
way. The walk takes the ways of set 0 from way 0 to way 15, then set 1 and so
on, and wraps after the last set. It starts at set 0, way 0 after reset.
Clearing ``ENABLE`` stops the walk after the step in progress, and setting it
again continues with the next way.

A step runs in a tracker like a request. At most two scrub steps of a slice
are in trackers at once, and the two trackers that requests cannot take (see
`Slice configuration`_) keep room for them and for flush steps. A step does
nothing when its way is invalid, locked or has an uncorrectable tag (the
step's pass logs the tag again, as every pass that reads the set does). On a
valid way it locks the line like a hit and reads both beats through the ECC
decoder:

- Every beat that needed correction adds one to RegDataCorrCount. When no
  beat was uncorrectable, the corrected line is written back into the data
  array, so later reads of it count nothing.
- An uncorrectable beat is logged as kind 4 with ``SLICE``, ``SET``, ``WAY``
  and ``BEAT``, and the line is left as it is.

A step writes no memory, changes no state, core-valid bit, owner or RRPV,
sends no message and counts for no agent. A Dirty line therefore stays Dirty
until a flush or an eviction writes it back. Scrub steps never change
RegFlushStatus. Tag errors in the set are corrected by the step's pass like
by any other pass.

Every way takes one step, invalid and locked ones included. The walk offers
a step once ``INTERVAL + 1`` cycles have passed since the previous step
entered the tag pipeline, with ``INTERVAL`` as it is then, so steps are at
least ``INTERVAL + 1`` cycles apart. Steps of one set are also
at least 5 cycles apart, because a step never enters a set that an earlier
pass still holds in T1 to T4. New requests may go ahead of a waiting step
for 64 cycles, and after that it waits for the pipeline like a retry pass,
so it enters within ``64 + Q + 4`` cycles (see `Tracker retirement bound`_).
While two earlier steps are still
in trackers it also waits for one of them to finish. The flush engine's
steps and the walk's steps take turns when both are waiting. A step on an
invalid, locked or uncorrectable way gives its tracker back after its pass, and a step on a
valid way keeps it until its read and rewrite are done. That takes at most 40
cycles when no request uses the slice, and at most
``M = 2 * (6 + Q) + 2 * D + P + 8`` cycles under any traffic. A setting written to
RegScrubCtrl applies from ``ConfigDelay`` cycles after the write, like other
configuration, and a walk enabled during initialization makes its first step
once the slice has finished it.

When no request and no flush uses a slice that holds ``V`` valid ways, the
walk therefore reaches every way within
``SETS * 16 * max(INTERVAL + 1, 5) + 40 * V + Q`` cycles of ``ENABLE`` being
set. Under any request traffic, with no flush running, it reaches every way
within ``SETS * 16 * (INTERVAL + 1 + Q + M)`` cycles. This holds for 13 or
more trackers, because a scrub step makes one pass where M counts two, so
its wait and its hold together stay within ``Q + M``. For example, with
``INTERVAL`` 0 in the reduced build (256 sets, 48 trackers, D = 32), an idle
slice with 100 valid ways reaches its last way within 24,720 cycles, and with
``INTERVAL`` 255 within 1,052,816 cycles. Under traffic M is 852 cycles, and
with ``INTERVAL`` 0 the walk reaches way 0 of set 2 (its 33rd step) within
36,069 cycles.

A request for a line that a scrub step holds waits for the step, as for any
other lock, and then reads the rewritten line. A step that finds its way
locked skips it until the next round. A way that is locked each time the
walk reaches it is therefore never scrubbed, and a line in constant use is
only checked by the reads that use it.

Error log and injection
-----------------------

The error log keeps the first error. While ``VALID`` is set, a further error
sets ``OVERFLOW`` and is otherwise dropped. When errors from several slices
arrive in one cycle with ``VALID`` clear, the one from the lowest-numbered
slice is logged and ``OVERFLOW`` is set. A WDAT or SRSP beat whose slice field
names no slice is logged with that field in ``SLICE`` and ranks after the
errors of every slice. Such a beat is dropped when it reaches the head of its
port's queue, and every port can drop one in the same cycle. Among the beats
dropped in one cycle (for example beats sent in one cycle to idle ports),
WDAT ranks before SRSP and then the lower agent first, and the others are
counted at once. Writing 1 to ``VALID`` clears it and
``OVERFLOW``, and an error that arrives in the cycle of the clear is logged.
A clear leaves ``KIND`` and the information registers as they were, so they
read the last logged error until the next one is logged, and ``KIND`` does
not return to zero.

An uncorrectable tag way is logged again by every pass that reads its set.
While ``VALID`` is set those passes only set ``OVERFLOW``, and after a clear
the next access to the set logs the way again.

Every error event that is not logged is counted in RegErrDropCount: one that
arrives while ``VALID`` is set, one that arrives beside the logged one in the
same cycle, and one that a slice could not pass on. Logged errors plus this
count therefore equal the errors that occurred, whatever the burst. For
example, 16 cores that send an unexpected CompAck to one slice in the same
cycle, with the log clear, leave one protocol error logged, ``OVERFLOW`` set
and RegErrDropCount at 15. Each slice passes on one event a cycle, so the log
and the count take in a burst of n events of one slice over the n cycles
after it, plus the two cycles of the count. The count saturates at 2\ :sup:`32` - 1 and behaves
like the corrected counts below when written. A corrected error is in it only
when a slice could not pass it on.

Corrected errors are only counted, in RegTagCorrCount and RegDataCorrCount,
which saturate at 2\ :sup:`32` - 1. A pass that corrects tag ways counts one,
however many ways it corrected. A data read counts one for every beat that
needed correction, and the beat counts again on every later read until it is
rewritten. A beat that also has an uncorrectable word is logged as
uncorrectable and not counted. A write to either count replaces it at the end
of its access cycle. The counts run two cycles behind the slices, and the
increment in that pipeline when the write lands is lost. Corrections of later
cycles add to the written value.

==== ==================== ==========================================================
KIND Error                Fields filled in
==== ==================== ==========================================================
2    Tag uncorrectable    ``SLICE``, ``SET``, ``WAY``
4    Data uncorrectable   ``SLICE``, ``SET``, ``WAY``, ``BEAT``
5    Memory read error    ``SLICE``, line address
6    Memory write error   ``SLICE``, line address
7    Protocol error       ``SLICE``, ``AGENT``, ``OPCODE``, line address of the
                          request. An unexpected WDAT or SRSP has ``OPCODE`` 0,
                          line address 0 and ``SLICE`` from its slice field. A
                          snoop answer with a state its kind does not allow has
                          ``OPCODE`` 0 and the line of its snoop
8    Timeout              ``SLICE``, ``AGENT`` that did not answer, ``OPCODE`` of
                          the tracker's request, line address of the line waited
                          on (the victim line for a victim's snoop)
==== ==================== ==========================================================

Kinds 1 (tag corrected) and 3 (data corrected) are never logged. Fields that
do not apply to a kind read as zero.

RegErrInject arms one injection in slice ``SLICE`` with ``KIND``. The
injection inverts bit ``BIT`` of one stored code word. A two-bit kind also
inverts the next bit up, or bit 0 when ``BIT`` is the last bit of the word.

==== ================ ==================================================================
KIND Injection        Effect
==== ================ ==================================================================
0    none             Nothing is armed
1    tag, one bit     The next tag row write in the slice that holds a valid way inverts
                      bit ``BIT`` of the lowest-numbered valid way's code word. A way
                      with an uncorrectable tag is not a candidate. The next pass that
                      reads the set corrects the way, rewrites the row and counts one
2    tag, two bits    As kind 1 with two bits. The way becomes uncorrectable, with the
                      effects given in `Errors`_
3    data, two bits   The next line write into the slice's data array, other than a scrub
                      rewrite, stores word ``WORD`` of beat ``BEAT`` with two bits
                      inverted. Later reads of the line find that beat uncorrectable
4    data, one bit    As kind 3 with one bit. Later reads correct the beat and count it
5-7  reserved         Invalid value
==== ================ ==================================================================

``BIT`` must be below the width of the code word, which is 72 for the data
kinds and ``TagCodeW`` (below) for the tag kinds. Kind 0 takes any ``BIT``.
``WORD`` and ``BEAT`` only apply to the data kinds. The tag kinds and kind 0
keep them and read them back, but do not use them.

A write whose access phase completes in cycle *C* arms the slice from cycle
``C + 3`` on, within ``ConfigDelay`` cycles like a configuration write, and
the injection applies to the first matching write from then on. Kinds 1 and
2 form the tag group and kinds 3 and 4 the data group. A tag injection and a
data injection can be armed at the same time, and a second arm of the same
group before the first has fired replaces it, fields included. A write is
answered with ``PSLVERR``, arms nothing and leaves the register as it was
when ``SLICE`` is at or above ``NUM_SLICES``, when ``KIND`` is 5 to 7, or when
``BIT`` is not below the width of the kind's code word. Otherwise the
register reads back the last value written, with the unused bits as zero.
When several line writes of the slice are in flight at the arm, which of
them takes the injection is free, so software and tests arm a data injection
while the slice is quiet and then make the write they want.

Note that ``BIT``, ``WORD`` and ``BEAT`` at zero select data bit 0 of the
first word of beat 0, so kind 3 with only ``SLICE`` and ``KIND`` set inverts
bits 0 and 1 of line byte 0, and a read returns them inverted. Software that
wants the data bits left intact selects a check bit (``BIT`` 64 to 71). For the
tag kinds, ``BIT`` 0 is bit 0 of the RRPV.

Code words
~~~~~~~~~~

A data beat is stored as four SECDED(72,64) words. Word *w* holds beat bits
``64w + 63`` to ``64w`` in its bits 63:0, so bit *b* of the word is bit
``b % 8`` of line byte ``32 * BEAT + 8 * w + b / 8``, and its eight check bits
are bits 71:64. For example, kind 3 with ``BIT`` 5, ``WORD`` 1 and ``BEAT`` 1
inverts bits 5 and 6 of line byte 40.

A way's tag code word holds the directory entry in its low bits and the check
bits above them. The stored tag is the top ``TagW`` bits of the line address,
``TagW = 40 - log2(NUM_SLICES) - log2(SETS)``, so the entry has
``EntryW = TagW + 29`` bits. There are 7 check bits when ``EntryW`` is at most
57 and 8 otherwise, and ``TagCodeW = EntryW`` plus the check bits. The full
build (16 slices, 2,048 sets) has ``TagW`` 25 and ``TagCodeW`` 61, and the
reduced build (4 slices, 256 sets) has ``TagW`` 30 and ``TagCodeW`` 67.

=============================== ===============================================
Bits                            Content
=============================== ===============================================
1:0                             RRPV
5:2                             class
9:6                             owner
10                              owner valid
26:11                           core_valid, bit ``11 + core``
28:27                           state (0 Invalid, 1 Clean, 2 Dirty)
``EntryW - 1`` to 29            tag, line address bits 39 to ``40 - TagW``
``TagCodeW - 1`` to ``EntryW``  check bits
=============================== ===============================================

Every single-bit error of a code word is corrected and every two-bit error is
detected, wherever the bits lie. The position therefore only decides which
data bits an uncorrectable data beat carries inverted. For the tag kinds it
changes nothing that can be seen outside the slice.

Injected data errors
~~~~~~~~~~~~~~~~~~~~

A data injection changes only the array's copy of the line. The write that
stores it is unaffected: a fill or an owner's data that also answers a
request is sent as written, with no error, and nothing is counted. The error
stays until a later line write replaces the line, or, for one bit, until a
scrub step rewrites it. A line write always replaces both beats, so a
WriteBackDirty, an owner's data, a WriteStash, a fill or an atomic's result
removes the error without counting or logging it. A Clean line that is
evicted or invalidated is not read, so its error goes with it unseen.

In the table, *counted* means one added to RegDataCorrCount for the beat on
every read that meets it, and *logged* means an error of kind 4 with
``SLICE``, ``SET`` and ``WAY`` of the line and ``BEAT`` of the beat. A logged
error follows the log rules above, so it sets ``VALID`` (and with it the
error interrupt, when enabled) only if the log was clear. The stored
data bits of a two-bit beat are the written data with each inverted bit below
64 still inverted. The other beat of the line is read as usual.

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - Reader of the line
     - One bit
     - Two bits
   * - Read for an agent: a hit, or a tracker's read of the array's copy
     - Corrected and counted. The RDAT beat carries the written data without
       an error. The line keeps the error
     - Logged. The RDAT beat carries ErrData and the stored data bits. The
       grant, the state and the directory are as for good data, and the line
       keeps the error
   * - Atomic on a hit without data from an owner
     - Corrected and counted, and the operation is performed on the written
       data. Its result line replaces the line
     - Logged. The operation is not performed, nothing is written, and the
       RDAT beat carries ErrData (see `Atomic`_)
   * - Scrub step
     - Counted. The corrected line is written back, and later reads count
       nothing
     - Logged. The line is left as it is
   * - Memory write of the array's copy: victim eviction, CleanShared,
       CleanInvalid and flush steps, for a Dirty line with no data from an
       owner
     - Corrected and counted. Memory receives the written data
     - Logged. Memory receives the stored data bits, and the AXI write shows
       no error. No Comp, flush status or other response reports it. A line
       that stays in the cache (CleanShared and a range CleanShared) keeps
       the error

For example, software that wants to see the scrubber at work writes
RegErrInject with ``SLICE`` 2, ``KIND`` 4 and ``BIT`` 64, and then lets an agent read a
line of slice 2 that misses. The fill is the next line write in slice 2, so
that line now holds one flipped bit. The miss itself counts nothing, because
its data comes from memory. Each later read of the line adds one to
RegDataCorrCount and returns the right data. Once the walk has passed the
line, it is clean again and reads add nothing.


Where requests meet
===================

Requests, snoops, evictions and maintenance can meet on one line, one set or
one register. The slice serializes everything on a line through its lock:
a tracker locks its requested line from its lookup until it finishes, a miss
also locks its victim line until the victim's snoops are answered, and a
writeback entry locks its line until the memory write's B. A request for a
locked line waits, and the waiters of one line are served in arrival order.
The table gives the outcome of each meeting, or says that the order is free.
Where the order is free, the result is always that of one of the two orders,
each request behaving as if it had run alone.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Meeting
     - Outcome
   * - Two requests from different agents for one line
     - Order free. The second waits until the first's tracker has finished,
       CompAck and array writes included, and then runs against the
       directory the first left.
   * - Two requests from one agent for one line
     - Not allowed (rule 1).
   * - A snoop crossing the core's WriteBackDirty of the line
     - The core answers with its data and I (rule 3), the snooping tracker
       uses that data, and the WriteBackDirty then gets Comp only and is
       dropped (rule 4). If the WriteBackDirty reaches the slice before the
       other request's lookup, it is served first and no snoop is sent.
   * - A snoop crossing the core's EvictClean of the line
     - The core answers I without data. The EvictClean then finds the bit
       clear and gets a Comp that changes nothing.
   * - A snoop crossing the core's CleanUnique
     - The core answers I. The CleanUnique then finds its bit clear and is
       served as ReadUnique with data (rule 6).
   * - A snoop crossing the core's own CleanShared, CleanInvalid or Atomic
       of the line
     - The core answers from its state as in `Snoop answers`_, with its data
       if it is in M, and may keep writing the line until then if it is in E
       or M. Its own request then runs against the directory the other
       request left, and snoops the core only if the core still holds the
       line.
   * - An eviction of line X crossing a request for X
     - The request waits for the eviction's snoops and, when data was
       written, for its B, then misses and reads memory.
   * - A stash offer crossing a request of the target core for the line
     - The target declines (rule 8) and the line stays in the cache, Dirty.
       The target's request then runs against that directory.
   * - Two misses in one set
     - Their lookups never overlap in the pipeline, so the second sees the
       first's fill as a valid, locked way.
   * - A miss whose winning tier is all locked
     - The miss waits for the way the order would choose, behind the misses
       that began to wait for it earlier (see `Locked ways`_), and runs its
       lookup again when the way's holder has finished.
   * - A configuration write during misses
     - Each miss uses the old or the new configuration as a whole, by the
       cycle it enters T3 (see `Configuration timing`_). Way masks and
       quotas are never applied to lines already in the cache, only to new
       choices.
   * - A mode change with lines in the cache
     - No conversion. The next choice in the slice uses the new mode.
   * - An LFSR seed write during random picks
     - Picks by passes that entered T3 ``ConfigDelay`` cycles after the
       write or later use the new sequence from its start.
   * - A count write or swap in the cycle of an increment
     - A plain write discards that cycle's events. A swap puts them in the
       value read back.
   * - A window closing in the cycle a count crosses its threshold
     - The crossing is reported, then the count is cleared with the window.
   * - A window closing in the cycle of a count write or swap
     - The written value becomes the new window's first count. A swap
       returns the closing window's final count.
   * - A threshold write during counting
     - Updates from the next cycle on compare with the new threshold.
       Lowering a threshold below the count raises nothing.
   * - A flush step meeting a request on the same line
     - Order free. Both lock the line, and the later one runs against what
       the earlier one left. A request that comes after a CleanInvalid step
       misses and reads memory.
   * - A flush range while requests refill lines already walked
     - Only lines present when their own step runs are flushed.
   * - A scrub step meeting a request
     - A locked way is skipped. A request for a line being scrubbed waits
       for the step and reads the rewritten line.
   * - A flush running while the scrubber is enabled
     - Both go on and share the slice's two maintenance trackers. A flush
       step for a line that a scrub step holds waits for it, and the
       flush's ``BUSY``, ``DONE`` and ``ERROR`` show only its own steps.
   * - A memory write and a later read of the same line
     - The read waits for the write's B, so memory never sees them reordered.
   * - Requests of an agent at its tracker limit or response-line cap in a
       slice, and other agents' requests to that slice
     - The others are admitted. The held-back requests wait in their own
       agent's port buffer (see `Ordering`_). This holds as well right after
       software has lowered the limit below what the agent has.
   * - A final Comp or RDAT that its agent does not take, and another
       agent's request for the line
     - The request runs, because the tracker released the line when it
       queued the message (see `Tracker retirement bound`_).
   * - A snoop, DBIDResp, or grant answered by CompAck that its agent does
       not take, and another request for the line
     - The request waits. The tracker keeps the line until the answer comes
       or times out, and that wait starts only when the message is taken
       (see `Slice configuration`_).
   * - Misses parked behind one way, and later misses that want it
     - The parked misses take the way in the order they parked, whatever
       line the way holds meanwhile.
   * - An answer or write data that arrives after its wait timed out
     - Dropped and logged as a protocol error. The tracker's handle is not
       used again for that agent until the answer is in (see `Errors`_).
   * - A victim's snoop timing out while the owner's data is on its way
     - The data is dropped when it arrives, and the array's copy is written
       to memory if the line is Dirty (see `Victim eviction`_).
   * - An error-log clear in the cycle a new error arrives
     - The new error is logged (see `Error log and injection`_).
   * - A write to RegTagCorrCount or RegDataCorrCount while corrections are
       counted
     - The increment in the counting pipeline at the write is lost (see
       `Error log and injection`_).


Errors
======

.. list-table::
   :header-rows: 1
   :widths: 20 34 18 14 14

   * - Event
     - Action
     - Response
     - Logged
     - Interrupt
   * - Correctable tag error
     - Corrected, and rewritten by the pass that found it
     - None
     - Counted
     - No
   * - Correctable data error
     - Corrected on the way out. Rewritten by scrub or replaced by a line write
     - None
     - Counted
     - No
   * - Uncorrectable tag error
     - The way no longer matches and is never a victim. Hits in the other
       ways of the set go on. A request that misses in that set may be for
       the lost line, so it allocates nothing and changes nothing. This
       lasts until reset
     - Misses: Comp with ErrTag
     - Slice, set, way
     - Error
   * - Uncorrectable data error
     - The beat is sent with the error flag. The grant and the directory are
       as for good data. A memory write of the line takes the stored data
       bits (see `Injected data errors`_)
     - RDAT beat with ErrData
     - Slice, set, way, beat
     - Error
   * - Memory read error
     - Nothing installed, the filled entry is invalidated. The requester
       gets no copy but still sends CompAck where the request type needs one
     - Both RDAT beats with ErrData, state I
     - Line address
     - Error
   * - Memory write error of a CleanShared, CleanInvalid or flush step
     - As in those flows
     - Comp with ErrWrite, flush ``ERROR``
     - Line address
     - Error
   * - Memory write error of a victim
     - The data is lost. There is no requester to tell
     - None
     - Line address
     - Error
   * - Illegal request
     - Nothing changes
     - Comp with ErrProtocol
     - Agent, opcode
     - Error
   * - Unexpected WDAT, SRSP, stash answer or CompAck, including one whose
       slice field names no slice or whose handle names no waiting tracker
     - Dropped. A late SrspStashAccept is also answered with state I (see
       `WriteStash`_)
     - None
     - Agent
     - Error
   * - Snoop answer with a state its snoop kind does not allow (S to
       SnpInvalidate, E or M to either), or a stash answer or CompAck with
       ``state`` or ``data_follows`` set
     - Taken as I, as a decline or as the CompAck. Announced data is taken
       as usual
     - None
     - Agent, line
     - Error
   * - Timeout of a wait on an agent
     - As in `Slice configuration`_
     - None
     - Agent, opcode
     - Error

A request is illegal when its opcode is reserved or not allowed on its port,
its core ID differs from the port index on a core port, or it is an Atomic
with a reserved operation or a misaligned address. A request answered with
an error Comp needs no CompAck, and its data, if the agent was going to send
any, is never asked for.

A tracker whose wait on an agent timed out releases its lines and answers its
requester, but keeps its handle, line buffer and snoop slot until every answer
it asked that agent for has arrived, or until reset. The slice therefore never
asks that agent for an answer under the same slice and handle in the
meantime, and a late answer is always unexpected: it is dropped and logged,
and the line it was meant for is not touched. A late stash accept is the
one answer that gets a reply, and that reply carries no data. For example, core 3 answers a
snoop for X after the timeout, with data. Its answer cannot be taken for the
answer to a later snoop for Y, because no later snoop to core 3 carries that
handle until the answer for X is in. An agent that never answers keeps the
tracker out of use until reset.


Reset and initialization
========================

The block has one clock and one reset, so a reset always covers all of it.
``rst_ni`` is asynchronous when asserted and must be released synchronously
to ``clk_i``. While it is low every control register is reset: trackers,
locks, queues, credits, PSEL, BRRIP counters, LFSRs and all APB registers.
The contents of the tag and data arrays are not reset. During reset every
``*_valid_o``, ``*_credit_o``, AXI valid, ``irq_core_o``, ``irq_error_o`` and
``pslverr_o`` is low, and ``pready_o`` is high.

After ``rst_ni`` rises, each slice writes every tag row invalid, which takes
``SETS / 4`` cycles (512 at full size). Only when every slice has finished
does the router return credits, so no port accepts a transfer while the
logic behind it is in reset or initializing. RegStatus ``INIT_DONE`` shows
it. APB works from the first cycle after reset, and configuration written
during initialization takes effect as usual.

A reset in mid-traffic loses everything in flight and the whole cache
content, dirty lines included. Agents and the memory must be reset together
with the cache, since answers to requests made before the reset are never
sent and AXI transfers in flight are abandoned. The first request after
reset can be sent in the cycle after the agent receives its first REQ
credit.


Tracker retirement bound
========================

Every tracker finishes within a bound that follows from the lock chains, the
memory latency and the time agents take to answer. We write:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Symbol
     - Meaning
   * - LR
     - Longest memory read time, AR handshake to the last R beat.
   * - LW
     - Longest memory write time, AW handshake to B.
   * - S
     - Longest snoop answer time, from the last snooped core taking the snoop
       to every SRSP and data in the slice.
   * - A
     - Longest agent answer time, from taking a DBIDResp, SnpStash or RDAT to
       its WDAT beats, stash answer or CompAck, or from the SnpStash being
       queued to its being taken.
   * - Q
     - Longest wait of a pass for the pipeline, ``5 * TRACKERS`` cycles. Each
       tracker has at most one pass waiting, completions and retries go
       before new requests, and a blocked pass waits at most 4 cycles for its
       bank and set.
   * - D
     - Longest wait of an array write in its bank queue, a fixed number of
       cycles stated by the data array.
   * - P
     - Longest total wait of a tracker for the ports that all trackers of a
       slice share and take in round robin, ``6 * TRACKERS`` cycles.
   * - N
     - ``TRACKERS``.
   * - E
     - 40, the writeback entries of a slice.

The timeout caps S and A at ``RegTimeout + 2`` cycles each. A tracker that
holds its line runs for at most ::

   H = 2 * (6 + Q) + LR + LW + 5 * max(S, A) + D + P + 8

cycles: two passes (lookup and completion), one memory read, one memory write
(CleanShared and CleanInvalid), at most five waits on agents one after the
other (the WriteStash flow: write data, snoop answers, the SnpStash being
taken, the stash answer and the CompAck), one array write and the waits for
the shared ports. A writeback entry holds
its line for at most ``LW + 2 * E`` cycles, its own write time plus the
writes ahead of it in AW order. A tracker can wait behind at most N - 1
other trackers and E writeback entries for its line, so it retires
within ::

   R = N * H + E * (LW + 2 * E)

cycles of its allocation. A miss that waits for a way has at most N - 1
trackers ahead of it, the way's holder and the misses that began to wait
earlier, and later misses and later requests for the line in the way queue
behind it, so the same bound holds for it.

The bound assumes nothing about when an agent takes a message. A message
that asks for an answer (a SnpInvalidate or SnpShared, a DBIDResp, or the
data or Comp that a CompAck answers) waits in the slice and the router
until its agent takes it, which may be never, and its tracker holds its line
all that time. H does not count the cycles from queuing such a message to
its last take, and R does not count the cycles in which any tracker of the
slice waits for such a take, because other trackers can be waiting behind
that one's line.

A request's final message, the last Comp or RDAT that is answered by no
CompAck, holds no line. The Comp of a WriteStash is such a message, although
its offer goes on after it is queued. The tracker releases its lines once
that message is queued, or for a WriteStash once the offer has finished, and
stays busy only until the agent takes it, which may be never. In that time
it counts only against its own agent's tracker limit, so no other agent's
request waits for it, and the assertions on H and R do not count the wait.

With the defaults (48 trackers, ``RegTimeout`` 4,096, a 150-cycle memory and
D = 32), H is 21,610 cycles and R is 1,046,480. The bound is loose, because it
assumes every agent stalls to the timeout. With agents that answer within
100 cycles, R drops to 86,960. Each tracker checks H and R with assertions
computed from these terms, with S and A taken at their cap of
``RegTimeout + 2``.


Performance targets
===================

These are measured by the tests at the ports, with a memory whose LR and LW
are 150 cycles (see `Tracker retirement bound`_) and agents that never hold
``ready`` low unless the test says so. Each target holds in both builds.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Measurement
     - Target
   * - Unloaded read hit, from the cycle in which ``req_valid_i`` carries
       the request to the cycle in which ``rdat_valid_o`` first carries its
       data, counted as the difference of the two cycle numbers
     - At most 16 cycles
   * - Uniform random read hits from all cores, with private caches that
       evict
     - At least 0.45 line reads per cycle per slice
   * - Misses against the 150-cycle memory
     - At least 0.22 misses per cycle per slice
   * - Set pinning: 15 attacker cores in one class with quota 4, a victim core
       in another class with quota 8
     - The victim keeps at least 8 of the 16 ways in steady state
