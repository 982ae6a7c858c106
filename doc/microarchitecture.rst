==================================
Semnan last-level cache: internals
==================================

Semnan is a router, 16 identical slices and a monitor. The router carries the
agents' messages to and from the slices, each slice runs the cache for the
lines that hash to it and owns one AXI4 master, and the monitor holds the
registers, counters and interrupts. Everything runs on ``clk_i`` at 575 MHz.
What the block does at its ports is specified in the interface document.
Here we explain how it does it, for someone about to read or change the RTL.

.. code-block:: text

      agent ports 0..15 (cores) and 16 (I/O)          APB4      irq_core_o, irq_error_o
      REQ WDAT SRSP in, RDAT RSP SNP out                |               |
   +------------------- smn_router (17 x 16) ---------+ |               |
   |   slice hash, credits, six separate networks     | |               |
   +----+------------------+------------------+-------+ |               |
        |                  |                  |   +-----+---------------+--+
   +----+----+        +----+----+        +----+-+ |      smn_monitor       |
   | slice 0 |  ...   | slice s |  ...   |  15  | | registers, counters,   |
   +----+----+        +----+----+        +----+-+ | error log, flush       |
        |                  |                  |   +----+--------------+----+
     AXI4 m0            AXI4 ms            AXI4 m15     | config, maint |
                                                        v               ^ events
   inside one slice:

     router --> smn_slice_arb ---> smn_tag_pipe ---> smn_victim_sel
                 (stage A)          (T1 .. T5)         (T3, T4)
                    ^                    |
                    |                    v
              smn_lock_table <--- smn_tracker (TRACKERS flows, line buffers)
              (retry chains)        |        |            |
                                    |        |            +--> RSP queue --> router
                                    |        +--> smn_snoop_engine --> SNP --> router
                                    v
                       smn_data_ctrl (4 banks, SECDED) --> response queue --> RDAT
                                    |
                                    v
                       smn_wb_axi (writeback buffer, AXI4 master)


Units
=====

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Module
     - Instances
     - Job
   * - ``smn_llc_top``
     - 1
     - Ports, parameters and wiring.
   * - ``smn_router``
     - 1
     - Six networks between the agent ports (17 in the LLC) and the slices,
       credits, slice hash.
   * - ``smn_slice``
     - per slice
     - Wrapper for the units below.
   * - ``smn_slice_arb``
     - per slice
     - Stage A: picks one pass a cycle and allocates trackers. The input
       buffer and its pick are in ``smn_arb_buffer``, the allowance toward the
       router in ``smn_arb_allowance``.
   * - ``smn_lock_table``
     - per slice
     - Line locks, way locks and the retry chains. The T2 lookup is in
       ``smn_lock_lookup``, the T5 park check in ``smn_lock_park``, and the
       whole-table invariants, for simulation only, in
       ``smn_lock_chain_check``.
   * - ``smn_tag_pipe``
     - per slice
     - Tag and directory SRAM in 4 banks with the reset walk
       (``smn_tag_banks``), SECDED correct and rewrite, tag compare,
       directory decision (``smn_dir_decide``), tag error events
       (``smn_tag_error_report``), T5 row write and result
       (``smn_tag_write``).
   * - ``smn_victim_sel``
     - per slice
     - DRRIP with set dueling, secure tiers, way masks, shield quota, LFSR.
   * - ``smn_tracker``
     - per slice
     - TRACKERS flows (``smn_tracker_entry``), one line buffer each, the RSP
       queue (see `Trackers`_).
   * - ``smn_stash``
     - per slice
     - The stash offers that follow a WriteStash, one per tracker.
   * - ``smn_snoop_engine``
     - per slice
     - Sends snoops by core-valid bits, collects answers, steers snoop data.
   * - ``smn_data_ctrl``
     - per slice
     - Four data banks with SECDED per 64 bits, bank queues, response queue.
       Write encoding and injection are in ``smn_data_encode``, the line
       buffer and writeback ports in ``smn_data_ports``, the scrub in
       ``smn_data_scrub`` and the error events in ``smn_data_events``.
   * - ``smn_atomic``
     - per slice
     - Far atomics on the line-write path, operand store.
   * - ``smn_wb_axi``
     - per slice
     - Writeback buffer of 40 entries and the AXI4 master.
   * - ``smn_monitor``
     - 1
     - APB4 registers, counters, windows, thresholds, interrupts, flush
       engine, error log.

The arbiter, the lock table, the tag pipe and the data array controller
contain sub-blocks of their own, named in the table, and the slice connects
only to the outer module. Each sub-block carries the assertions and cover
points of its own logic. Checks that relate two sub-blocks stay in the outer
module, for example the arbiter's held count per agent against the requests
in its buffer. The lock table's entry types and the arbiter's shared helpers
are in ``smn_lock_pkg`` and ``smn_arb_pkg``.

Common pieces live in ``rtl/common``: the SECDED encoder and decoder, RAM
wrappers that map arrays above 4,096 bits to the platform's SRAM macros,
FIFOs, round-robin arbiters, a one-hot multiplexer for any packed type, a
lowest-one finder and the assertion macros. The RAM wrappers choose their
macros through ``smn_pkg::ram_macro_pick``, which takes each wrapper's table
of candidate macros, and keep a multi-row RAM's read row select one-hot. The
atomics unit (``smn_atomic``) sits between the trackers' line writes and the
data array.


The slice pipeline
==================

Every request, flush step and scrub step runs in a tracker, and a tracker
makes one or more *passes* through the tag pipeline. A pass reads the whole
set row, decides, and writes the whole row back at a fixed stage.

===== ==========================================================================
Stage Work
===== ==========================================================================
A     The arbiter picks one pass: completion passes and woken retries first,
      then new requests, then maintenance. A new request takes a tracker here.
T1    Tag bank read.
T2    SECDED check and correction of all 16 ways. Lock lookup.
T3    Tag compare, directory decision, victim classification.
T4    Victim choice. A hit's data read goes to the data array.
T5    Row write. The result goes to the trackers and the lock table. Snoops
      and memory reads are issued in the next cycle.
===== ==========================================================================

The tag SRAM is four single-port banks selected by ``set[1:0]``. A pass reads
its bank in T1 and writes it in T5, so the arbiter never issues a pass whose
T1 would meet the T5 write of the pass issued four cycles earlier on the same
bank, and never issues a pass to a set that a pass in T1 to T5 holds. There
is no bypass: a pass always sees every earlier pass's write. With a single
candidate the bank rule would cap issue at 0.8 passes a cycle, so new
requests wait in an eight-entry input buffer and the arbiter takes the oldest
one whose bank and set are free, round robin over agents and then classes
among equals, and never ahead of an older request for the same line.

The lookup pass writes the directory entry the request will leave. A miss
writes the new line's entry (tag, Clean, the requester's bit) straight into
the victim's way and locks the way, so the fill is invisible until the
tracker finishes. When the final state depends on snoop answers, for example
dirty data came back or an owner had already dropped the line, the tracker
makes a completion pass that rewrites only that way's state, core-valid bits
and owner.

A way that cannot be corrected is written back exactly as read, so the error
stays visible, and it never matches and is never a victim. A miss in its set
is answered with ErrTag until reset, because the missing line may be the one
that was lost. Every pass that reads the set reports the way to the error
log again. A pass that corrects ways rewrites all of them but reports one
correction, for the lowest corrected way.


Slice input buffer
------------------

The input buffer is shared by all agents, so it must never fill with the
requests of an agent that cannot get a tracker. The arbiter therefore tells
the router, every cycle and per agent, how many more requests it may admit.
This *allowance* is the agent's tracker limit less its busy trackers and its
requests already in the buffer (or just picked from it). It is also never
more than the agent's room under the response-line cap, as the data array
reports it, less the agent's requests that the data array does not count
yet: those in the buffer and those picked in the last two cycles, whatever
their opcode, and for a WriteStash also for its stash target. It is
registered and capped at 7, which limits one agent's requests in flight from
the router toward one slice. One agent streaming alone into an empty slice
FIFO has four in flight and needs room for one more, so the cap holds back
only an agent that already has four or more of its own requests waiting in
that FIFO. Requests of other agents never count against it. The router keeps
the rest in the agent's own port buffer (see `Router`_).

A request from the router is registered at the slice's edge before the
arbiter looks at it, because the router drives it late in the cycle from
across the die. The buffer takes it from that register in the next cycle,
either into a free entry or, when the buffer is empty, straight into the pick.
The allowance counts a request from the cycle after the buffer takes it, so
the allowance sent in cycle t counts every request that the port took before
cycle t - 1. The ready toward the router is registered too, and it promises a
place to the request that the port may hand over next, on top of the one in
the edge register. It is therefore high when the buffer will have two free
entries, or one free entry and no handshake at the port in this cycle. For
example, with seven entries full and a request in the edge register, the ready
drops until a request leaves the buffer.

An agent's requests in the buffer and in trackers thus never exceed its
limit, and a buffered request waits only for its bank and set, for an older
request for its line, or for a free tracker. A new request needs more than
two free trackers, because two are kept for maintenance. A scrub step in a
tracker uses up one of those two, so with one scrub step in a tracker a
request needs more than one free tracker, and with two it needs one.

A buffered request was admitted within its agent's limit, so the arbiter
picks it without looking at the limit again. When software lowers the limit
under load, the requests already in the buffer still take trackers as these
come free, and the agent gets no allowance until it is below the new limit,
so the buffer never fills with requests that cannot leave. The arbiter keeps
an owner for every tracker, so the retirement of a maintenance tracker
counts for no agent. The port checks of a request (a core ID other than the
port's, an Atomic with a reserved operation or an address not aligned to its
size) are worked out as it is written into the buffer, so the lookup refuses
such a request with ErrProtocol before it changes anything.

A maintenance step is first taken into a register of the arbiter and issued
from there, so that the ready returned to the monitor comes from a flop, and
a slice takes a step at most every other cycle. A flush of one way whose way
is valid and not locked reports the line in the way as its line and as a
hit, so the step holds that line's lock and the way lock like a hit.


Locks and retry chains
======================

The lock table serializes all work on a line. Each tracker has two line
locks, A for its requested line and B for its victim line or for the line it
parked behind, each with its own successor link, plus a way lock on the way
it hit or filled. Each writeback entry locks its line from the eviction until
AXI B. The holders of one line form a FIFO through the successor links.

- At T2 a pass whose line is locked looks up the newest holder of the line,
  and at T5 it parks behind it. The holder wakes it when it releases, and the
  woken tracker issues a retry pass.
- If the holder released between the pass's T2 lookup and its T5, the pass
  replays at once instead of parking, because it would otherwise wait for a
  wake-up that has already happened. This is design review finding R1. The
  release is compared by line address with the passes in T2 to T5, T2
  included, and a handover of a line to its next holder counts as a
  release. The compare covers a pass that would wait for the line's way as
  well as one that wants the line itself, because the protocol models found
  the shortest failing case with a miss parked behind a way.
- A miss whose winning victim tier is all locked waits for the way the
  victim order would choose if nothing were locked. Misses waiting for one
  way form a queue of their own, linked behind the tracker that holds the
  way, so they get it in the order they began to wait even when the line in
  the way changes meanwhile. Queued on the line in the way instead, a miss
  could be overtaken by a newer miss every time the way was refilled.
- When the holder lets the way go, the first waiting miss is woken with the
  way lock and, if the line stays in the way, with that line's lock in its
  slot B, ahead of the line's own waiters. Hits and evictions on that line
  therefore queue behind the miss, so it gets the way in its turn (R4).
  Falling through to a later tier instead would let misses in flight push
  the random tier onto shielded lines (R10).
- A flush of one way waits in the same queue and is woken the same way.
  When its replay hits the line it already holds in slot B, that lock moves
  to slot A with its waiters, so requests queued on the line run after the
  flush. Taking a fresh lock in A and handing B on would give the line two
  heads, and the flush's CleanInvalid would run beside the woken request.
- The woken miss takes the way on its replay and keeps the queue behind it.
  If it takes another way instead (the configuration changed) or ends in an
  error, it passes the way and the line straight on, to the next waiting
  miss or, when nobody waits, to the line's next holder.
- A way lock handed down with its line covers the line until the receiving
  tracker's own pass takes a way. If that tracker ends without using it, for
  example when its request is answered with an error, the release passes the
  way lock on as if the way had been kept, so a line with requests waiting on
  it is never left in an unlocked way where a miss could choose it as a
  victim.
- When a dirty victim moves to the writeback buffer, the tracker hands its
  victim lock and successor link to the writeback entry in one cycle. A
  tracker whose victim is dirty holds the victim lock while it waits for a
  free entry.
- A writeback entry's B wakes the request waiting on its line (R5), which
  then misses and reads memory that now holds the data.
- A pass that finds no free writeback entry for a dirty or owned victim
  replays. Its victim choice is undone, so replays leave no trace in the
  replacement state.

A tracker releases all its locks at once, and only when its flow is
complete: every message sent and answered, CompAck included, every snoop
answered, and every array write done. The last condition is finding R3: a
fill that is still in a bank queue when the lock drops could be overtaken by
another core's read of the old line. When the requested line stays in its
way, the way lock passes to the next holder of the line (``keep_way``).


Transactions and data
=====================

Each tracker owns a 64-byte line buffer in one 1R1W RAM, and all data
entering the slice lands in one: AXI R data (ARID is the tracker), write data
after DBIDResp, and snoop data for the line being served. Data leaving the
cache goes through the writeback buffer. A victim's snoop to an owner names a
writeback entry taken at T5, so its data lands there. Every sink is reserved
before anyone is asked to send, so WDAT, SRSP and AXI R never stall on the
slice and the router's inbound FIFOs always drain.

A read hit updates the row and sends the data array's beats straight into the
response queue. A miss issues its AXI read right after T5 and evicts its
victim in parallel: the victim's holders get SnpInvalidate, and dirty data,
from a snoop or from the array's own Dirty copy, goes to the writeback
entry. Snoop data wins over the array copy, except after a snoop timeout.
Then the tracker reads the array's Dirty copy into the entry. The read
*claims* the entry, which clears any snoop beats already in it, so the entry
holds exactly the array's line. The read waits until the snoop is done, and
the snoop engine drops beats that come after a timeout, so no snoop beat
reaches an entry after its claim (the writeback buffer asserts this).

The fill is written from the line buffer into the array only after the
victim's array read has been issued ahead of it in the same bank queue, and
the same line-buffer read feeds the response to the requester.

The snoop engine keeps one snoop slot per tracker: the kind, line and sink
in a register, and a core-by-tracker matrix of snoops still to send. Each
core's SNP output picks round robin among its pending bits. Answers and
data are matched by handle and core, and the slot reports done when every
snooped core has answered and any announced data has arrived, or on timeout.
A slot's timeout record takes two registers on its way to the unit's error
port. The done grant comes from a reduction over every slot late in the
cycle, so in the cycle the slot closes we register only the one-hot grant
(``timeout_slot_q``). In the next cycle the silent cores, opcode and line are
read from the slot through that register into the record register, where the
lowest silent core is picked. The slot is idle by then, and a new request
writes it no earlier than the end of that cycle, so it still holds the
timed-out snoop. A record therefore reaches the monitor two cycles after the
slot's close. Another timed-out slot can close only while both registers are
free or the record is leaving, so two timeouts close at least two cycles
apart.

The slot's timer stays at zero until every snooped core has taken its snoop
at its port. The top reports each SNP handshake of the slice's snoops with
the tracker of its handle (``snp_taken_i``), the engine registers the
reports, and the slot clears a core in ``untaken_q`` at its report or its
answer. The timer runs from the cycle of the last report, which makes up
for the register stage. A SnpInvalidate or SnpShared slot therefore never
closes with a snoop still in the router, so a late report can only belong to
a SnpStash that timed out before its target took it. That target owes the
slot an answer, which keeps the tracker from being taken again until the
answer is in, and the answer comes after the report.

The RSP queue is one pending message per tracker, offered to the router per
destination. The trackers' requests and messages are registered at the
queue's input, because the 48 trackers are spread across the slice and their
request logic already fills half a cycle. A request granted in a cycle is
dropped at the input register in that cycle, so it is never offered twice.

The RSP queue and the SNP output use the same offer logic
(``smn_tracker_offer``). A pick over all 48 entries with its payload mux in
one cycle took 1.07 to 1.36 ns at WC, so we pick in two registered levels.
The entries form groups of eight (``GROUP``). For every destination and
group, a head is picked round robin among the group's waiting entries and
registered (``head_q``). In the next cycle the destination loads its offer
from the heads, round robin among the groups that have one, and registers the
entry, its index and payload and a valid flop (``pick_q``, ``offer_q``,
``picked_q``). The offer stays until it is granted or withdrawn, and the heads
leave the current offer out. Each pointer moves past the group and the entry
of an offer when the offer is loaded.

A head is a cycle old when it is used, so it is checked against the entries
still waiting, the entry granted in the cycle before (``held_q``) and the
current offer. A head that fails the check loads nothing for one cycle. That
happens after a withdrawal, and when an offer loaded in one cycle is granted
in the next, because its group's head still shows it. The real router cannot
grant that fast, but the tracker testbench's router model can.

The pending bit is a copy of the offer's valid flop, kept apart so that the
port is driven by a flop of its own. The router grants on the pending
bit of the cycle before and never grants one destination of a slice in two
cycles in a row, so a granted destination always finds its offer unless the
entry was withdrawn in the cycle before the grant. The grant comes from a
router register and only selects among the offer flops, and the message
leaves in the next cycle. For example, with trackers 3 and 7 waiting for
core 2 and tracker 3 offered, the head of group 0 is tracker 7. If tracker 3
is granted in cycle 10, tracker 7 is loaded in cycle 10 and offered from
cycle 11, and the router can grant it in cycle 12, as before. A message that
reaches an idle destination's offer logic in cycle 20 becomes a head in
cycle 21 and is offered from cycle 22, one cycle later than with a single
pick. A snoop slot that times out is left out of the next head and offer at
once.

A waiting entry sees at most ``GROUP - 1`` loads from its own group ahead of
it, and before each load from its group, including its own, at most one
load from every other group. One more grant can come from an offer that was
loaded before the entry arrived. With six groups of eight that is
7 + 8 * 5 + 1 = 48 grants to other entries, the bound stated in the
interface. Messages that left the slice earlier can still wait in the
router's buffer of four for that destination, so at the agent's port the
bound is 51, as the interface explains. In
``test_probe_outbound.test_snoop_round_robin_bound`` one snoop arrived
behind four buffered snoops, the held offer and 44 grants, 49 in all. The proof ``formal/tracker_offer.sby`` checks the bound, the
single send and the withdrawal at eight entries in two groups of four and
three destinations, and its checker is bound into every top-level
simulation at full size.

The valid flop also gives the outgoing valid and, on RSP, the load enable of
the message register, so the grant never reduces the 48 bits of the granted
pick. The SNP message register still loads on the reduced pick.

Trackers
--------

``smn_tracker`` holds the TRACKERS entries of a slice and the pieces they
share, each a module of its own:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents
   * - ``smn_tracker_entry``
     - One tracker: its lifecycle (idle, lookup, parked, retry, flow,
       release, drain, owed), the progress flags, the directory entry its
       completion pass will write, the debts a timeout leaves, and the scrub
       step.
   * - ``smn_tracker_decision``
     - The request taken at allocation, with the core ID and atomic checks,
       and the lookup's decision. A maintenance step's snoops are decided
       here from the entry the pass found.
   * - ``smn_tracker_sequence``
     - No state. From the request, the decision and the flags it derives
       what the tracker may ask for in this cycle (pass, snoop, memory read,
       array read or write, RSP, commit, writeback entry, record, stash
       offer) and whether the flow is done.
   * - ``smn_tracker_ports``
     - One two-level port (``smn_tracker_port``) per shared resource: passes
       (completion passes first), lock releases, snoops, memory reads, array
       reads, writeback commits, retirements and writeback entries.
   * - ``smn_tracker_answers``
     - Matches CompAck and WDAT to trackers by handle and agent, marks late
       answers that a timed-out tracker still owes, and logs the rest
       together with the trackers' own records.
   * - ``smn_tracker_linebuf``
     - The line buffer RAM (two rows per tracker) and the path that reads a
       line out, beat 0 then beat 1, into the data array's write queue.
   * - ``smn_tracker_rsp``
     - The RSP queue: one message per tracker, picked round robin per
       destination a cycle ahead of the router's grant.
   * - ``smn_tracker_offer``
     - The registered pick per destination and its pending bit, used by the
       RSP queue and by the snoop engine's SNP output.
   * - ``smn_stash``
     - The stash offers, one per tracker.

The choice of which beat is written into the line buffers stays in
``smn_tracker``.

Every tracker port picks among the 48 trackers in two levels, because a
single round-robin pick with its multiplexer took 0.9 to 1.35 ns of logic
after the tracker's own request logic and missed setup at WC. The trackers
are split into groups of eight. Each group picks one request round robin
and registers it in a slot of its own, and the tracker is told it was
issued at that edge, as it was before when the message entered the port's
output register. The port's output is then picked round robin among the
full slots straight from their flops, and a slot is refilled in the cycle it
is taken. An idle port therefore delivers a message in the cycle after it
was asked for, as before, and the port still passes one message a cycle.
For example, if trackers 3 and 13 ask for a memory read in cycle 10, both
are issued in cycle 10 (they are in groups 0 and 1), one read leaves in
cycle 11 and the other in cycle 12.

The retirement port is the exception. Its message leaves the slice as
``maint_done_o`` and must leave from a flop, so its pick among the slots is
registered once more, and a retirement reaches the allowance two cycles
after it was asked for, one cycle later than with the single pick.

The pass port has two slots per group, one for completion passes and one
for retries, and any full completion slot goes out first. A port that waits
on its ready keeps the slot it showed, so a slot filled later cannot change
the message under the handshake.

Since several groups can issue in one cycle, a message can now wait in its
slot after the tracker has moved on. Four rules keep the order that the
slice relied on:

- a release is not issued while the same tracker's writeback commit waits
  in its slot,
- a retirement waits in its slot while the same tracker's release does,
- a retirement also waits while the same tracker's error record is in its
  slot,
- a tracker is not shown free for allocation while its release or
  retirement waits.

The line buffer's write port and the error record use the same module. The
line write must start its read-out in the cycle the tracker is issued, so
that port issues a tracker only when its slot is taken, and a slot follows
its tracker's request and payload until then. A slot whose tracker stopped
asking is dropped. The read-out of a line therefore starts one cycle after
the request at the earliest, one cycle later than with the single pick.
A tracker record (a timeout or an illegal request) is issued when it enters
its slot and reaches the error record's free cycle from there. The slot keeps
the record's own fields, and the tracker may release its locks while the
record still waits, so the record can reach the error output after the
release. Stray answers take the error record's cycles first, so a record can
wait there for as long as strays keep arriving. The retirement waits for it,
which keeps the tracker from being taken again before its record has left.
For example, a tracker whose record enters its slot in cycle 10 behind a
stray can be released in cycle 11 with the record logged in cycle 12, and it
retires no earlier than cycle 13.

The progress of a flow is one packed struct, ``tracker_flags_t``, with a bit
for every step sent or answered: snoop sent and done, memory read sent and
done, array read accepted, data queued for the requester, line write sent
and done, DBIDResp and Comp sent, completion pass sent and done, CompAck in,
message taken by the agent, timeout, record, writeback entry taken and
written. It is cleared with one assignment when the lookup's decision is
taken, each bit is set by the event it names, and the sequence
block only reads it. For example, a ReadShared hit whose owner must be
snooped asks for the snoop while ``snoop_sent`` is clear, then waits for
``snoop_done``. If the owner sent no data, it asks for the array read while
``read_sent`` is clear. The flow is done when the read is accepted, the
CompAck is in and the completion pass, if one was needed, is done. Only
``done_o`` of the sequence block decides this, a scrub step's rewrite
included. A wait that times out in the cycle its answer arrives takes the
answer and owes nothing.

A CompAck is accepted once beat 0 of the grant is linked into the agent's
list in the response queue, which the queue reports with the line's header.
The tracker sets ``data_queued`` only for a header with its own agent and
transaction ID. A ReadOnce can retire while its line still waits in a bank
queue, and its link may then reach the next request in the same tracker. The
agent cannot reuse that transaction ID before the line has reached it, so the
ID tells the two apart.

The waits on the agent run on the entry's timer, but only once the agent has
taken the message that asks for the answer. The top reports, per agent and
slice, every RSP handshake of a DBIDResp or of a Comp in E, and every last
RDAT beat in S or E or with ErrData, with the tracker, transaction ID and
``stash`` of the line. The slice registers them at its edge (``rsp_taken_q``,
``rdat_taken_q``), and each entry looks at the report of its own agent and
sets ``message_taken``. The timer runs from the cycle of that report. Such
messages are awaited until they are taken, so a message of an earlier flow
of the tracker that is still in the router is final. A final Comp is not
reported. A final line is reported only when it carries I and ErrData, like
a ReadShared whose memory read failed, and then it belongs to a request that
was outstanding when ours was sent, so its transaction ID differs from ours.

Stash, clean and atomic flows
-----------------------------

These run in ordinary trackers and are decided by the lookup. A WriteStash
sends DBIDResp at once and takes the I/O beats into its line buffer. Holders
are snooped with the drop sink. The line is written to the array once every
answer is in. In the cycle the Comp is queued, the tracker raises an offer to
``smn_stash`` and holds it (target, line, set and way) until the unit reports
it finished. The offer does not wait for the I/O agent to take the Comp, and
the tracker releases the line when the offer finishes. If the Comp is still
waiting for RSP ready then, the tracker sits in drain holding no line and
counting only against the I/O agent's limit. The unit then:

1. Sends SnpStash to the target through the tracker's own snoop slot and its
   place in the snoop port's round robin, so the SNP carries the tracker's
   handle. The snoop engine times the answer like any snoop answer, but
   starts the count again when the target takes the SnpStash at its port.
   The top forms these reports from the SNP handshakes (``snp_taken_i``), and
   the engine registers them, so the restart loads 1 to make up for the
   register stage. A SnpStash the target has not taken within RegTimeout of
   the request still times out, so a core that holds SNP ready low cannot
   hold the line.
2. On an accept (the target's bit in ``kept``), tells the tracker, which asks
   for a completion pass that makes the target the only holder and owner,
   and asks for a respond-only line write from the tracker's line buffer:
   two RDAT beats to the target with state E, ``stash`` set and transaction
   ID 0.
3. Waits for the target's CompAck under RegTimeout from the cycle the target
   takes the last beat, which the top reports with ``stash`` set and a state
   other than I. The answer to a late accept carries state I, so it is never
   taken for the data of a later offer. The wait runs on the tracker entry's
   own timer, which is idle at that point, and the entry reports the expiry
   back to the unit.

A decline, or a stash answer that timed out in the snoop engine, finishes
the offer at once, and the line stays Dirty with no holder. An offer whose
target still owes the tracker's snoop slot an answer or data finishes the
same way without a SnpStash. The snoop engine reports these debts per slot
and core (``owed_cores_o``), and the unit reads the target's bit before it
asks for the snoop. A CompAck timeout also finishes the offer. The tracker
logs it with the target as the agent, and the CompAck stays owed, which
keeps the tracker out of use until it arrives.

A SrspStashAccept that arrives after its answer wait timed out is reported by
the snoop engine (``late_accept_valid_o``) besides being logged. The unit
answers it with a respond-only write marked ``blank``, so the line buffer
hands the array controller zero data, and the header carries state I,
``stash`` and ErrProtocol. The core can then end its rule 8 hold. The tracker
stays owed until the write is both done and linked in the response queue, so
the next flow of the tracker never sees that link.

The unit holds one offer per tracker, so all TRACKERS offers can be in flight
at once and an offer never waits for a free slot. A shared pool would make a
WriteStash wait behind other offers' agent waits, which the tracker
retirement bound does not allow for. Each offer keeps eight flags and an
owed bit, and four more flags for a late accept's answer. SnpStash and the offer's line write use the same
snoop slot and write request as the tracker's own steps. The tracker's own
snoops and line write are finished before it raises the offer, so the two
never ask at once, and ``smn_tracker`` routes each snoop answer and write
completion to whichever side is waiting for it.

CleanShared and CleanInvalid snoop as their tables say, and owner data is
written into the array first. For the memory write the tracker takes a
writeback entry of its own through a second allocation path, used only in
cycles where T5 takes none. That entry has ``notify`` set and locks
nothing, because the tracker holds the line until B. The array is read into
the entry, the entry is committed, and on the notice a completion pass writes
Clean, leaves the line Dirty after SLVERR, or invalidates it for
CleanInvalid. The Comp carries ErrWrite after a failed write. Maintenance
steps use the same flow, decided from the entry the pass found, report their
end on the maintenance port and retire toward no agent.

An atomic sends DBIDResp and gathers its line from the owner's data, an
array read or the memory fill, then issues one data write marked atomic (see
`Atomics`_).

A wait that times out leaves a debt: the WDAT beats or CompAck still owed,
and in the snoop engine the silent cores and any announced data that never
came. A snoop that had not left the slice when its slot timed out is owed
nothing, because no answer to it can come. The tracker finishes and releases its lines, but is not reused until
every owed message has arrived, or until reset. A late message is dropped
and logged, and only clears its debt. Locks are released once the final Comp
is queued (for a WriteStash, once its offer has finished), and the tracker
keeps its place in the agent's allowance until the Comp has been granted.

Data array
----------

The data array is four single-port banks, ``SETS * 16 * 2`` rows of 288 bits
in all. A row is one beat, four 72-bit SECDED words. A line's two beats sit
at adjacent rows of one bank, and the bank is ``set[1:0] ^ way[1:0]``, so the
16 ways of a set spread over all four banks. Each bank has queues for hits,
tracker reads and line writes. A write never passes a read queued ahead of
it, and once eligible it waits for at most two reads, which bounds the time
a tracker waits for its array writes. An unloaded hit that finds its bank
idle goes straight to the RAM.

The response queue holds 48 whole lines in one RAM, linked into one FIFO per
agent, so a slow agent never holds up the others' lines. Space for a hit is
reserved a pipeline depth ahead through a credit to the tag pipe, which cannot
stall. Each agent's lines are counted from the admission of a request that can
return data: ReadShared, ReadUnique, CleanUnique, ReadOnce and Atomic count
for the requester and WriteStash for its stash target. A miss waiting for
memory therefore already holds its line. When the request reserves its line it
uses the one it holds, and the line comes back when it leaves the queue, or at
the release of the tracker's locks for a request that returned no data. A
WriteStash releases its locks when its offer finishes, so a declined offer
gives the target's line back even while the I/O agent leaves its Comp
untaken. The data array reports each
agent's room below 8, and the arbiter keeps the allowance within that room
less the agent's requests still on their way. An agent therefore never holds
more than 8 lines, and four agents that stop taking their data hold at most 32
and leave 16 to the others. The price is that an agent has at most 8 requests
in one slice whose data has not left the response queue. A WriteStash already on its way
when its target reached 8 still comes in.

Read beats are decoded in the sink stage. Correctable errors are corrected on
the way out and counted once per beat, whichever sink the beat goes to.
Uncorrectable beats carry their error flag.

Toward the router every signal of the response queue leaves a flop but the
pending bits. An agent's pending bit is set in the cycle that a line's beat 0
is written into the queue, one cycle before the line is on the agent's list.
That bit is a register in the router, which takes it at its edge before any
logic, so the slice's port carries its next value, and the router's RDAT
allocator starts its frame from a flop of its own. The router's grant is
registered at the slice's edge and reads the list head in the next cycle, so
the early pending bit wins back the cycle of that register. The beat's error code is written into the queue's RAM
with the beat, so ``rdat_o`` comes from the RAM's read register and the header
flops with no logic after them. For example, an unloaded hit writes beat 0 in
cycle L, and the router's pending register shows it in L. The router samples it in L and grants in
L + 1, the slice reads the head in L + 2, and beat 0 leaves in L + 3, as it
did before the grant was registered.

Error injection can invert any bit of any word of a line write. The data
arm decodes ``BIT`` into a 72-bit mask when the monitor's pulse arrives, and
keeps it with ``WORD`` and ``BEAT`` until the next accepted write that
stores a line. That write enters its bank's write queue with clean code and
the mask beside it, and the bank inverts the masked bits of the chosen word
only on their way into the RAM's input register. We keep the queue entry
clean because a tracker write that also answers the request takes its
response from the data bits of that entry, so the answer stays clean even
when data bits were chosen, while every later read through the decoder
corrects or flags the beat. The mask comes from flops, so the RAM write path
gains one XOR. A scrub rewrite blocks tracker writes in its cycle and never
takes the arm.

Every bank registers the RAM request, address and write data before the
macros, because one address drives all 64 macros of a bank, and the RAM's
output is registered again before the SECDED decoder. Responding writes copy
both beats from the head of the bank's write queue before it moves on. Error
events are registered after the decoder before they enter the sink's event
queue of eight, and a sink starts an operation only with room for six events.
The AXI master reports read errors and write errors on two event outputs, so
both are logged when they come in one cycle, and W leaves it from its own
register.

Atomics
-------

An atomic runs in the tracker of its line like any other request. Its operand
beat does not go to the line buffer: ``smn_atomic`` keeps bits 127:0 of every
operand beat the tracker takes, in a store of one entry per tracker. The unit
sits on the line-write path between the trackers and the data array. The
tracker sends the whole line as an ordinary write that carries the operation,
size and offset, and the unit computes in four stages.

===== ==========================================================================
Stage Work
===== ==========================================================================
1     Pick the old value out of the line, zero-extend 32-bit values
2     Add and compare the low 32 bits
3     Add the high 32 bits with the carry, compare them
4     Choose the new value by operation and merge it into the line
===== ==========================================================================

A 64-bit add does not fit one 1.74 ns stage beside the selection, so we split
it at bit 32. Zero-extended 32-bit values compare like 64-bit ones, and only
the sign bit used by the signed operations moves. The pipeline takes one
atomic a cycle and moves while its two-entry result queue has room by its
registered count, so the array's ready reaches no stage register. Plain
writes pass straight through while no result waits.

The array writes the new line and queues one response beat with the old value
instead of the line's beats, sent with ``last`` set. For example, a 32-bit
AtomicAdd at offset 0x24 takes bytes 36 to 39 of the line, returns them in
bits 31:0 of the beat and writes their sum with the operand back into the same
bytes. When the line is uncorrectable or its fill failed, nothing is written
and the beat carries ErrData. When the operand never came, the line is written
as it came, because it may hold an owner's dirty data, and the beat carries
ErrProtocol.

Writeback buffer and AXI master
-------------------------------

The writeback buffer holds 40 entries of address and data. An entry is taken
at T5 for a victim that is Dirty or owned, filled by an array read or by
snoop data, and then committed or, when no data came, dropped. An array read
claims its entry and clears the snoop beats in it (see `Transactions and
data`_). Committed entries write in commit order: AW once
both beats are in, then the two W beats. B responses come back by ID in any
order and free the entry, which releases its line lock. Reads use the
tracker index as ARID, come back in any order and go one beat a cycle into
the line buffers.

Because a line stays locked until its write's B, the slice never has two
writes to one line outstanding, and never reads a line that is being
written.

The data RAM of the buffer is written from a register of address, data and
enable placed beside the macro. Snoop data is matched to its entry in the
snoop engine, which sits elsewhere in the slice, so the macro's write pins
would otherwise end a long wire after that match. The beat flags change in
the beat's own cycle, so AW can be loaded the next cycle, but W reads a
beat at the earliest three cycles after it arrived, two after the
registered write (``WriteBeforeRead`` asserts it).


Victim selection
================

``smn_victim_sel`` sorts the allowed ways into tiers in T3 and picks in T4.
Shield counting adds 16 one-bit class matches per class. In T4 the winning
tier's ways are laid out in priority order, for the DRRIP tiers the ways of
RRPV 3 first, then 2, 1 and 0, each group in way order, and one lowest-one
network takes the first unlocked way and the first way of all. The random
tier does the same with the ways at or after the LFSR start followed by all
ways. No RRPVs are compared in T4, and the chosen way leaves it one-hot, so
the tag pipe reads the victim's entry and tag through one-hot muxes. PSEL, the BRRIP counter and the LFSR change only when the
pass commits at T5, so a pass that parks or replays leaves them alone, and
the next pass in T4 already sees the committed values. The exact algorithm,
with worked examples, is in the interface document.


Router
======

The router has six separate networks, so responses never wait behind
requests.

The agent count is a parameter of ``smn_router`` (``NUM_AGENTS``), like the
slice count. The LLC top sets it to the package's 17, and the layout and the
router testbench also build a router of 4 agents by 4 slices. The last agent
is always the I/O port, so there are ``NUM_AGENTS - 1`` SRSP and SNP ports.
Agent numbers inside the router are as wide as the count needs, and the
messages to and from the slices carry them in the package's 5-bit field.

REQ
---

Each port has a 32-entry request buffer. Its entries are linked into one list
per slice, so the oldest request for every slice is known from the list heads
without a search, and one busy slice does not block the port. The crossbar has
two planes. Every cycle a port offers up to two slices, one on each plane,
among those whose list is not empty, whose input FIFO has room and for which
the agent's allowance has room. Each slice grants one port per plane, round
robin among the ports offering on that plane, and takes the granted requests
into an eight-entry input FIFO that it drains into its input buffer at one a
cycle. One plane with a single-pass allocator cannot carry 0.9 requests a
cycle from every port under uniform traffic, which two planes can. A request
takes four cycles from the port to the slice: buffer write, port offer, slice
grant and crossbar traversal. The slice side of each slice FIFO is a head
register with a seven-entry two-lane FIFO behind it, so ``slice_req_o`` comes
straight from flops at no cost in depth or latency. Both lanes are always
written into the FIFO. When the FIFO is empty and the head register is free or
being emptied, the older lane passes through into the head register in the
same cycle. The slice's ready arrives late, so it moves
only the head register, the read pointer and the count, never the wide writes.
Whether a slice FIFO has room is kept in a flop of its own, written from the
next room count, because it starts the ports' offer logic, which needs the
whole cycle. The slices' allocators read a second copy of that flop.

A port offers a slice again while an earlier offer to it is in flight only
when a second request for that slice waits behind the first and the
allowance has room for both. The granted slice always gets the head of the
list as it stands, so requests from one port to one slice leave in order,
which gives the per-line order the slices rely on.

A port takes its two slices in ring order from a priority mask: the first
eligible slice at or above the mask, then the next one after it. The mask
moves past the later of the port's offers that a slice granted, and it stays
where it is while no offer of the port is granted, as the accept pointers of
iSLIP do. In a cycle in which the port has no offer live no grant can come,
and the mask moves past that cycle's picks as in a plain round robin. All
ports see the same open and room flags, so masks that moved past every pick,
granted or not, would keep the ports' picks in step, and in many cycles the
ports together would offer only some of the slices while the others, with
room in their FIFOs, got no offer at all. Each slice grants a different port
on each plane, so masks that move on grants spread the ports over the
slices. For example, if a port's mask stands at slice 1 and it offers slices
1 and 2, a grant from slice 2 moves the mask to slice 3, a grant from slice 1
alone moves it to slice 2, and with no grant the port starts from slice 1
again.

A grant comes late in the cycle after its offer. The port registers only
whether each plane was granted, beside a register per plane that holds the
mask past that plane's offer, and chooses the new mask from these flops in
the next cycle, ahead of its picks. The grant therefore passes through no
more than an OR before a flop.

Every offer is picked from the mask of its own cycle, and a grant moves the
mask just past the granted slice. A list whose slice refused the port can
therefore be passed, and it is offered again when the mask comes round. No
proof bounds that wait (README, Known issues). In ``slice_rate`` of
``dv/unit/router/run.sh``, where every port sends whenever it holds a credit
and each of the four slices is ready in 95 % of cycles, every slice takes 0.94
to 0.95 requests a cycle, at least the 0.9 that 0.45 read hits a cycle need
when every read is followed by an EvictClean.

While the slices decide, each port reads the head entry of every live offer
into a register of its plane, whether the offer is granted or not, and the
crossbar takes the granted request from that register in the next cycle. The
late grant therefore reaches neither the read of the 32 entries nor a wide
register. A granted entry is freed at the grant, and an arrival can rewrite
it from the next cycle on, when its copy is already in the register.

The router counts, per slice and agent, the requests it has granted that the
slice's allowance does not count yet. A request leaves this count two cycles
after the slice takes it at the port, because the slice registers the request
at its edge first. That is the cycle in which the allowance starts to count
it, so the two neither overlap nor leave a gap. A slice grants a port only while
that count is below the allowance, and the port's offers use the same
compare a cycle earlier. An agent at its limit therefore keeps its requests
in its own port buffer and never fills a slice FIFO that other agents need.

Every round-robin arbiter of the design, in the router and in the slices,
is ``smn_rr_arb``. It finds both picks with a prefix OR and takes the next
mask from the same prefix, so the grant and the mask need no carry chain. The
request ports pick their two slices the same way.

WDAT and SRSP
-------------

WDAT and SRSP have one FIFO per port (8 entries), whose head names its
slice. Every slice grants one port a cycle, round robin among the heads
addressed to it, and the granted entry crosses in the next cycle into a
three-entry FIFO at the slice. Traffic on these channels only answers
requests the slice made, and the slice always has room for it, so a head
never waits long and head-of-line blocking costs little.
The slice side is driven from a head register with a FIFO one entry shorter
behind it, so capacity and latency are unchanged.
The slice registers both messages at its edge before it decodes them,
because the head register's path across the die leaves too little of the
cycle for the split between trackers and snoop engine. That costs WDAT and
SRSP one cycle and no throughput, since the slice takes one of each every
cycle.

In a build of fewer than 16 slices a beat can name a slice that does not
exist. Its head is dropped at once, which frees the port's place and returns
its credit as a delivery would, so the agent's later beats keep moving. Every
port of both networks can drop a head in the same cycle, up to 33 in the
LLC. We report them to the monitor from a register in the next cycle, as one
``route_error_t``: the agent and slice field of the first drop, WDAT before
SRSP and then by agent, and the number of the others. The monitor can log
only one error a cycle and counts the rest in any case, so the others need
no fields, and no drop has to wait for the report. With 16 slices no drop
can happen and synthesis removes the logic.

RDAT
----

A line holds its slice and its agent for two cycles, so RDAT grants are made
in two-cycle frames by a wavefront allocator. The request matrix has a bit
for every slice with a whole line queued for an agent whose six-beat output
FIFO has room for two beats. In the first cycle of a frame the allocator
samples the matrix, pads it to a square (17 by 17 in the LLC) and rotates
its columns so that the diagonal with top priority comes first. It then
visits the wrapped diagonals in order, two thirds of them in the first cycle
(eleven of 17) and the rest in the second, and a
cell wins when its slice and its agent are both still free. Whether an
agent's FIFO has room for a whole line is registered a cycle ahead, because
the first stage needs all of its cycle. The result is a maximal matching, so no
slice and agent that could be paired are left idle in a frame, and the top
diagonal moves on by one every frame. Frames never overlap, so no slice or
agent is granted while it still streams. The slice registers the grant at its
edge and sends beat 0 two cycles after the grant and beat 1 right behind it.
An atomic's single beat, marked last, frees the second place. Because the
slice's lists see the grant a cycle late, its pending bit still shows the
granted line in the cycle after the grant, so the router leaves that slice
and agent out of the frame that starts in that cycle. The agent's output FIFO
takes its two places at the grant, two cycles before beat 0 arrives. With
five places an agent at full rate would then miss every other frame, so the
FIFO holds six beats, which keeps one line a frame flowing to a ready agent
(0.93 beats a cycle for the slowest core in ``saturate_rdat`` of
``dv/unit/router/run.sh``). The oldest beat of the FIFO sits in a head
register, so ``rdat_o`` leaves flops. The beat on the granted slice's lane is
written into the tail of the body behind it in every cycle of a stream, and
the slice's valid, which arrives late, only moves the body's pointer and
count and the head's valid. The place written is free while the stream
lasts, because the room was taken at the grant.
The allocator keeps a registered table of the unrotated column of every
rotated position, which steps with the rotation, so no add follows the
second stage. The rotation is an AND-OR of each row with a one-hot copy of
the rotation held in flops, rather than a shifter with five levels of muxes
behind every request.

A line whose pending bit rises in the second cycle of a frame would wait
for the next frame's grant, a cycle longer than in an idle router. It joins
late instead when its slice had nothing pending in the frame's first cycle
and no slice had anything pending for its agent then. Such a pair cannot be
in the frame, so a joiner never takes a slice or agent that the frame
grants and never passes a line that was waiting. In the second cycle the
router picks among the joiners, the lowest agent of each slice and then the
lowest slice of each agent, and writes them into the allocator's grant
registers. They are granted in the next cycle, the first of the next frame,
and that frame leaves their slices and agents out. A joiner that loses the
pick takes part in the next frame, or in the one after it when it shares a
slice or an agent with a winner, which the next frame leaves out. The RDAT
proof in ``formal/`` bounds that wait at 8 cycles at 3 slices by 3 agents. For
example, while slices 0, 2 and 3 keep every frame busy toward cores 1 to
15, a line for core 0 in slice 1 is granted in the cycle after its pending
bit rises wherever that falls in the frame, so a read hit there keeps its
16 cycles. The joiners' grants leave through the second stage itself: in a
first cycle the later diagonals hold no requests, so the stage passes its
registers through, and ``slice_rdat_grant_o`` needs no gate on the frame's
phase.

RSP and SNP
-----------

RSP and SNP carry single-beat messages and allocate in two stages. In the
first, every destination with room in its four-entry output FIFO picks one
slice, round robin among those pending for it. In the second, every slice
accepts one of the destinations that picked it, checked against its pending
bits of that cycle.

The grant is registered. The slice sees it one cycle after the decision and
sends the message in the cycle after that, so a message reaches its
destination FIFO two cycles after the decision. The slice drives its pending
bits from flops, so no path crosses between the blocks twice in a cycle. In
the cycle the grant is on its way, the slice's pending bit still shows the
message just granted, so the router leaves that slice and destination out of
both stages for one cycle. One slice can therefore send to one destination
every other cycle, while every destination can still take a message a cycle
from different slices, which the fourth FIFO entry covers. The slices rely
on this rule, because they leave a granted entry out of their picks only
from the cycle after the grant. A snoop whose
slot gives up after its pending bit was sampled can leave a grant with
nothing to send. The slice then sends nothing, and the router sees no
message in the expected cycle and returns the FIFO place. As in RDAT, the
expected message is written into the FIFO's tail in every cycle one is due,
and the slice's valid only moves the write pointer and the count. The room
of a destination counts the places that neither hold a message nor wait for
one, and the last cycle's grants are taken off from flops when room is
checked, so this cycle's grants never reach the count.

Credits
-------

Credits cover the round trip: 16 REQ credits per port would sustain 0.9
requests a cycle (R12). The port has 32, so that requests waiting for a few
busy slices leave enough for the others (P4). The router returns no credits
until every slice has finished its reset walk. The AND of the slices' flags
is formed at the top and registered in the router before it reaches the
credit counters, which delays the first credits by one cycle and nothing
after them.


Monitor
=======

The monitor decodes APB4 in the setup phase and registers the read data, the
error answer and the decoded write, so the access phase never waits and every
write lands at the end of it from flops. Configuration reaches the slices
through registers timed so that a write is seen by victim selection exactly
``ConfigDelay`` cycles after the APB transfer completes.

The monitor's last stage leaves ``cfg_o`` three cycles after the access
phase, and each slice adds one register. The victim selector's own
configuration register takes ``cfg_i`` as it comes, and the slice's edge
register (``cfg_q`` in ``smn_slice``) feeds the arbiter, the trackers, the
snoop engine and the scrub walk. Every setting therefore applies exactly
``ConfigDelay`` cycles after its write, and no path from the configuration
port goes further than one flop.

Victim event counts
-------------------

Every slice registers its victim event before it leaves the slice, and all
16 can land in one cycle on one count. The monitor registers the events
again on entry, so that the route from the farthest slice ends at a flop,
and combines them in a pipeline. An event that commits in T5 in cycle E is
in the count update of cycle E + 3.

===== =============================================================
Stage Work
===== =============================================================
0     Slice output register
1     Monitor input register
2     Per count, the events that hit it and their number; per event,
      its rank among the events of its own count in slice order; per
      agent, the caused and received increments
3     Saturating add into every count. The window close, plain count
      writes and the swap act here
4     Alarm and interrupt bits set from the crossings of stage 3
===== =============================================================

A 32-bit add takes a whole stage at the slow corner, so a crossing is found
beside the add, not after it. The count crosses when the gap between the
threshold and the old count is between 1 and the increment, and the
increment is below 32, so stage 3 takes the gap from the low five bits of
each (three in the reduced build) and checks with an equality of the high
bits that the gap is not larger. The event that brings the count to the
threshold is the one whose rank equals the gap, so naming the core to
interrupt needs only a 5-bit compare per event. For example, with a
threshold of 10, a count of 8 and random-tier events of class 1 from slices
2, 5 and 9 in one update, the gap is 2 and the crossing belongs to the
requester of the event from slice 5. The window's last-cycle flag is
computed a cycle ahead, so the close that reaches all 32 class counts comes
from a flop.

The swap register latches the sum of stage 3 for the selected count, that
cycle's events included, and loads the written value in its place, so every
event is in exactly one of the two values.

Error events
------------

Each slice passes its units' error events through one short queue per unit
(``smn_event_merge``). A full queue still takes an event in the cycle its
head leaves. An event that finds no room is dropped, and the number dropped
in a cycle, together with the drops the units report themselves, travels in
the ``dropped`` field of the next output event, whatever its ``valid`` bit.
The monitor registers the slice events and the router's drop report on
entry. The error log keeps the first error, taking the lowest slice when
several arrive together and the router's drop after every slice, and a clear
in the cycle of a new error leaves the new one logged. Every error the log
turns away and every dropped event is added to RegErrDropCount, the router's
other drops of a cycle included. The
corrected counts and RegErrDropCount take two stages, a sum over the slices
and then a saturating add. A software write replaces the count in the second
stage, and the increment waiting there is lost.

An error injection write sends a one-cycle arm with the kind, bit, word and
beat to the named slice in the next cycle. The slice takes the arm into an
edge register first. The tag pipe and the data array controller then each
decode the bit into their own mask and hold it until the next row or line
write they can apply it to. The tag pipe applies
the mask to the lowest-numbered valid way of the row at T5, after the check
bits have been corrected for the RRPV changes.

Flush engine
------------

A start copies RegFlushWay or the range into the engine, so register writes
during a flush do not change it. A range is walked one line a cycle in
increasing line address. The step for the current line is held on its
slice's maintenance port until the slice takes it, and the next line's slice
is computed from the address hash while the current step waits. Each slice's
``maint_valid_o`` and ``maint_o`` come from flops of its own, loaded with the
step, because one flop cannot drive the route to all 16 slices in time. The
engine registers the slices' done reports on entry and counts steps taken
less steps reported done, and BUSY clears the cycle after the walk has ended
and that number is zero.

Scrub walk
----------

Each slice has its own scrub walk (``smn_scrub_walk``), driven by the
``ENABLE`` and ``INTERVAL`` fields of RegScrubCtrl. The walk holds the next
set and way and offers it to the arbiter as a scrub step once
``INTERVAL + 1`` cycles have passed since the previous step entered the
pipeline. It moves on only when the arbiter takes the step, so no step is
lost, and its count starts full, so the first step is offered as soon as
``ENABLE`` is set. Clearing ``ENABLE`` withdraws an offered step but keeps the
place, and the walk goes on from there when it is set again.

The arbiter takes a scrub step straight into the pipeline as a second
maintenance source, without the register that flush steps go through. A
scrub step needs a free tracker, its set and bank free like every pass, and
fewer than two scrub steps already in trackers. The arbiter counts scrub
trackers itself, from the pick to the retirement, and a scrub tracker counts
against the two trackers kept for maintenance. The cap of two is needed
because the data array scrubs one line at a time, about one every six
cycles. Without it, a walk over valid ways at ``INTERVAL`` 0 piled up steps in
trackers (holds grew to 133 cycles over 64 valid ways) until none would have
been left for requests.

Flush steps and scrub steps take turns when both can go, so neither starves
the other. Maintenance normally goes after new requests. A flush step moves
ahead of them after waiting 8 cycles, and a scrub step after 64. With 8, the
scrub at ``INTERVAL`` 0 took one pass in nine from full-rate hits and brought
the hit throughput down to 0.431 lines per cycle per slice. With 64 it takes
at most one pass in 65 (``test_maintenance.test_scrub_beside_full_rate_traffic``).

Consecutive steps of one set are passes into the same set, so the set rule
keeps them at least 5 cycles apart, even in an idle slice. At ``INTERVAL`` 0
an idle slice of invalid ways therefore takes 76 cycles a set (15 gaps of 5
and one of 1 into the next set). A valid way keeps its tracker for about 18
cycles in an idle slice, so with two scrub trackers a run of valid ways goes
at about 9 cycles a way.

In the tag pipe a scrub step names its way like a flush of one way, and the
way mask from the lock lookup decides what happens:

=============================== =============================================
Way found                       Result at T5
=============================== =============================================
Invalid, or tag uncorrectable   Done, no hit. The tracker retires at once
Locked                          Done, no hit. The step is skipped, not queued
Valid and unlocked              Done, hit, with the line in the way as the
                                result's line. The lock table locks the line
                                and the way for the tracker
=============================== =============================================

A scrub pass changes no RRPV and writes its row back as read, with tag errors
corrected and counted like on any other pass. It ignores line locks, because
a cached line that is locked always has its way locked as well.

After a hit the tracker sends one array read with destination ``DestScrub``
through the shared tracker read port. The data array controller decodes both
beats, counts corrections, logs an uncorrectable beat (kind 4, with set, way
and beat), rewrites the line when a beat was corrected and none was
uncorrectable, and then reports a write completion for the tracker. The
tracker releases its locks keeping the way, so a request that waited for the
line gets the way with it. The step sends no message and makes no completion
pass. It retires through the ordinary retirement port rather than the
maintenance port, so the flush engine counts only its own steps, and the
arbiter counts the retirement for no agent because it took the tracker for
maintenance.


Budgets
=======

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Item
     - Budget
   * - Read hit latency
     - Router in 4 (buffer write, allocation in two stages, traversal), slice
       edge register 1, arbiter 1, T1 to T4 4, macro access register 1,
       macro read 1, RAM output register 1, ECC into the response queue 1,
       router out 3 (grant, the slice's grant register and beat 0, with
       pending sampled in the cycle beat 0 is written): 17 cycles by this
       count, and
       ``test_performance.test_read_hit_latency`` measures 16 from port
       accept to first beat. The bank queue and the response path must be
       bypassed when empty, or the latency grows past 16 (R13).
   * - Hit throughput
     - 0.45 lines per cycle per slice is 0.9 beats per cycle out of every
       slice and into every core. With an EvictClean for every read the
       pipeline runs 0.9 passes a cycle, which the bank rule allows only with
       a choice among buffered requests (two candidates give about 0.94).
   * - Miss throughput
     - 0.22 misses per cycle times about 175 cycles of tracker life is 39
       trackers, and the private evictions each miss causes bring it to 40
       to 43 of 48. With every victim dirty, about 35 writes wait for B at
       once, within the 40 writeback entries.
   * - Data banks
     - Hits need 0.9 beat reads a cycle. A miss with a dirty victim and a
       core writeback takes about 6 beat accesses, 1.32 a cycle at the miss
       target, 0.33 per bank.
   * - Clock
     - 1.74 ns. A 32-bit add takes 1.1 ns at the slow corner and a macro
       read 0.22 ns, so victim choice, router allocation and counter updates
       take two stages each.


Known limits
============

These are places where the design, as built, does less than a reader of the
specification might expect, or keeps a rule that holds only because of how
the rest of the slice behaves today. None of them loses data or hangs a
well-behaved agent.

Response queue and caps
-----------------------

Each agent may hold 8 of the 48 lines of a slice's response queue, so six
agents that stop taking their data fill it, and the hits of every other
agent in that slice then stop until one of them takes a line. Four such
agents still leave 16 lines to the others.

The answer to a stash accept that came after its offer lapsed is a line
write with state I, and it takes a response-queue line outside the target's
cap of 8. There is at most one such answer per tracker, because the tracker
stays owed until that write is done and linked in the response queue.

Errors and timeouts
-------------------

An uncorrectable data beat met by a victim, CleanShared, CleanInvalid or
flush write goes to memory with its stored bits and no AXI error, and the
beat is logged. We do not mark the write, because poison propagation is
later work in the statement of work.

RegErrDropCount counts every error event that the log turns away, but it
records no kind, so software cannot tell what was lost.

A tracker tells the take of its own grant from that of an earlier final line
by the transaction ID. An agent that reuses an ID before its data has
arrived, which the interface rules forbid, can therefore start the CompAck
wait of its newer request early. A core that answers a snoop it has not
taken, which no rule allows either, lets its slot close with the snoop still
in the router, and the late handshake report can then start the timer of the
slot's next snoop to that core early. The assertion ``TakeOfSentSnoop``
fires on it in simulation.

A SnpStash that the SNP offer picks in the cycle its slot times out is still
sent. The core's answer then arrives for a closed slot and is logged as
unexpected. A stash offer that is declined at once, because its target
still owes the tracker's snoop slot an answer, logs nothing of its own. The
timeout that left the debt was logged when it happened.

Locks and maintenance
---------------------

A miss keeps its victim line locked until the tracker retires, while the
specification only needs it locked until the victim's snoops are answered
and any write has its B. Requests for that line wait a little longer as a
result, and nothing else changes.

The arbiter counts scrub steps against the two trackers kept for
maintenance, but not flush steps. With two scrub steps in trackers,
requests can take every free tracker, and a flush step then waits for one
to come free.

A scrub pass ignores line locks. This is safe only because a cached line
that is locked always has its way locked too, and that rule is checked by
the lock table's consistency assertion (``ChainsConsistent``) in simulation
alone. A scrub read at the head of a bank's read queue also holds up later
tracker reads of that bank for about six cycles.

When a woken way flush takes over its slot B lock, slot A takes slot B's
successor link as it stands. A writeback entry spliced into that chain in
the same cycle would be lost. This cannot happen today, because a
writeback entry only links behind an eviction of its own line. A change to
how writeback entries link must keep it that way.

Secure victim selection
-----------------------

Besides the occupancy that the prime and reprime patterns still read (see
the specification, section Prime and reprime patterns), two limits remain.
The class of a request is not checked against its core, so an attacker
that sends requests in the victim's class unshields the victim's lines. An
attacker that stays below its class threshold in every window raises no
alarm, and only the free-running RegCausedCount keeps its total.

Module size
-----------

``smn_tag_pipe`` has 617 lines of logic and ``smn_tracker_entry`` 636,
which is at the limit past which we split a module.
