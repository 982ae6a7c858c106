Protocol models
===============

Two Murphi models, checked with rumur, cover the parts of the slice where
coherence and ordering are decided. The message model holds one slice, two
cores and the I/O agent on one set and checks the coherence protocol between
them. The pipeline model runs the slice pipeline cycle by cycle with its
tracker table, line locks and waiter chains, and checks that no request is
lost or overtaken. Both are small, so every state is visited. ``make model``
runs them outside CI, and ``model/README.rst`` gives the commands and the
measured run times.

Message model
-------------

``model/smn_messages.m`` has two cores, the I/O agent and one slice. Each
core keeps a private line in I, S, E or M, at most one request outstanding per
line, and a writeback that waits for DBIDResp or Comp. Cores send ReadShared,
ReadUnique, CleanUnique, EvictClean, WriteBackDirty, CleanShared,
CleanInvalid and Atomic, and may store to a line they hold in E or M. A core
may go on storing while its own clean or atomic of the line waits for the
snoop it will bring. The I/O agent sends WriteStash, naming either core as
its target. The cores follow the eight protocol rules of the specification
and answer every snoop with one SRSP, from the answers the specification
allows (a core in E or M may keep S or give the line up on SnpShared).

The slice has one directory entry per way (Invalid, Clean or Dirty, exact
core-valid bits and an owner flag), a tracker for each locked line, an
eviction record for each victim being back-invalidated, a writeback buffer
entry that holds a victim's line until memory has it, and memory. A request
for a locked line waits in its REQ slot, and any waiting request may go next
once the line is free. That covers every order of the real waiter chains,
which the pipeline model runs as they are built.

We track data with one bit per copy that is true while the copy holds the
latest write. A store, and the moment a WriteStash or an atomic writes its
line, clear the bit in every other copy: memory, the LLC, the private caches,
the writeback buffer, a clean's memory write and every message on its way. A
copy with a clear bit that is handed to a reader, that an atomic operates on,
that memory holds when a clean gets its Comp, or that is all that is left of
the line at quiescence, is a lost write.

A WriteStash writes its line once the I/O data and every snoop answer are
in, and in that step the slice sends Comp to the I/O agent and SnpStash to
the target. The line stays locked until the offer has finished. RegTimeout
can end the offer while the SnpStash still waits in the core's slot. The
offer then counts as declined, the tracker lets the line go, and the slice
notes that the target still owes an answer. When that answer is an accept,
the slice replies with RDAT with state I, which the core takes without
installing anything and without a CompAck, and which ends the hold of rule
8. A late decline is dropped.

Cleans and atomics follow the tables of the specification. A CleanShared hit
sends SnpShared to the owner, if there is one, and a CleanInvalid or Atomic
hit sends SnpInvalidate to every holder, the requester included. A clean of
a Dirty line writes it to memory and answers after the B, and a clean miss
answers at once. An atomic miss allocates like a read. When every answer and,
on a miss, the memory data are in, the atomic writes the line, which is left
Dirty with no holder.

Channels
~~~~~~~~

Each channel holds at most one message per agent and line, and the model
asserts this on every send. It follows from one request per line per agent,
one snoop per line at a time from the slice, and the line lock held until
CompAck. With at most one message in each slot there is nothing to order, so
every channel is a set of unordered slots, one per agent and line, and any
message may arrive before any other. The model therefore also shows that the
protocol needs no ordering within or between channels.

Three hops are taken in one step, to keep the run short:

- RSP is taken by the agent in the step that sends it. While its RSP is on
  the way an agent can do nothing more with the line, so a delay there would
  only narrow what the agents may do. This also covers the Comp of a
  WriteStash, which the specification lets arrive before or after the
  SnpStash. The Comp holds no line, and an I/O agent that takes it later can
  only send its next request later.
- CompAck is taken by the slice in the step in which the core takes its RDAT
  or its Comp. The line is locked in between, so nothing else can happen to
  it there. RDAT itself is a slot of its own, because a snoop that passes it
  is the race the lock prevents.
- An SRSP that says data follows is taken together with its WDAT. The
  tracker needs both before it moves on, so the order in which they arrive
  changes nothing.
- An atomic's operand is taken with its DBIDResp, and its RDAT beat in the
  step that sends it. The operand holds no line data and the tracker waits
  for it and for the snoop answers in any order. While the old value is on
  its way the core can do nothing more with the line, as with an RSP.

What it leaves out
~~~~~~~~~~~~~~~~~~

The set has one way and two lines. A version with two ways and three lines
passed 12 million states in nine minutes without finishing. With one way
every miss evicts the other line, so back-invalidation meets every request
type, but the model never chooses between ways and never sees a hit in one
way while the other way fills.

Cleans and atomics made the state space too large, so three limits keep it
small. Only one clean or atomic is outstanding at a time in the whole
model, and none is sent while the I/O agent waits for the Comp of its
WriteStash. A clean or atomic still meets every core request, eviction and
writeback on both lines, but two of them never meet, which would only queue them on the line lock like any two
requests. The I/O agent keeps one request outstanding at a time. Since the
stash timeout joined the model, a clean or atomic no longer meets a stash
offer, and the offer of a finished WriteStash no longer overlaps the next
one (see below). The I/O agent sends no ReadOnce (constant ``IoSendsReadOnce``), because the snoop
that ReadOnce sends to an owner is the one CleanShared sends, and its
directory change is part of CleanShared's. With ReadOnce on and the I/O
agent free to keep one request per line, the model passed 8.4 million states
in 400 s without finishing. With cleans and atomics free to overlap a
WriteStash it found no error in 6,015,341 states, but took 593 s at a load
average near 40.

The stash timeout made the state space too large again, so four more limits
keep the run short:

- The offer lapses only while the SnpStash waits for the core. An answer
  that is already on its way when the offer times out arrives late in the
  same way. A version that let the offer lapse at any point, and kept the
  WriteStash Comp in a slot of its own, passed 6 million states in five
  minutes without finishing.
- The answer to a lapsed offer and the slice's state I reply are taken in
  the step in which the core answers. So the model never sends a new
  SnpStash for the line while that reply is on its way. An earlier version
  with the reply in its own slot found that case, and the core declines it
  under rule 8 because its accepted stash still counts as its request.
- A line whose lapsed offer still owes its answer takes no new tracker,
  although the slice has released it, and the I/O agent sends nothing and
  cores send no clean or atomic until the answer is in. Without the first
  of these, a request for the line could bring a second snoop to the core
  while the stale SnpStash still sits in its slot, which the one-slot
  channels cannot hold. The model therefore does not show what a core does
  with a SnpStash that reaches it after it has fetched the line again.
- No clean or atomic is sent, and the I/O agent sends no WriteStash, while
  a stash offer runs. With the limit above on the I/O agent's Comp, a clean
  or atomic never overlaps a WriteStash, and two WriteStash never overlap.
  The case of ``model_clean_from_holder.yaml`` comes after the offer, so it
  is still reached. With only the next WriteStash free to overlap an offer,
  the model passed 3.2 million states in ten minutes without finishing, at
  a load average above 50.

The timeout of a CompAck is left out as well, because the slice takes the
CompAck in the step in which the core takes its data.

The I/O agent sends no CleanShared, CleanInvalid or Atomic, since the slice
serves them exactly as a core's request from a core that holds nothing, and
cores send no ReadOnce for the same reason. The model also leaves out
errors (ErrWrite, ErrData and ErrProtocol), every timeout but the stash
offer's, classes and way masks,
operand values, data beats, the router and more than one slice.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - At most one core in E or M, and then no other core valid
     - invariant ``single owner``
   * - Every private copy, and every RDAT on its way to a core, holds the
       latest write
     - invariant ``private copies hold the latest data``
   * - ReadOnce returns the latest write
     - assertion as the RDAT leaves
   * - An atomic operates on the latest write
     - assertion as the atomic writes its line
   * - Memory holds the latest write when a CleanShared or CleanInvalid gets
       its Comp
     - assertion as the Comp leaves
   * - CleanInvalid leaves no core-valid bit behind
     - assertion as it invalidates the way
   * - A valid private copy has its core-valid bit set, or is a victim copy
       whose SnpInvalidate is still unanswered
     - invariant ``inclusion``
   * - An owner is the only core with its bit set
     - invariant ``an owner is the only valid core``
   * - Core-valid bits and owner are exact, and the latest write is in the
       line's owner, the LLC or memory, at quiescence
     - assertions in the rule ``agents resume``
   * - Every message is expected by the state that takes it
     - ``error`` and ``assert`` in every receive rule
   * - No deadlock
     - the ``agents stop`` rule and rumur's deadlock check

Quiescence means no message in flight, no tracker, eviction or writeback
busy and no request outstanding. For the deadlock check the agents may stop
at any point. From then on they send no requests and make no stores, and the
slice must reach quiescence. rumur reports a deadlock in any state from which
nothing but repeating the same state is left. No rule after the stop can
repeat a state, so every path after the stop ends at quiescence, where the
rule ``agents resume`` lets the agents start again.

Pipeline model
--------------

``model/smn_pipeline.m`` runs stage A and T1 to T5 one cycle per clock rule.
Stage A issues one pass a cycle: a completion pass first, then a woken or
replayed request, then the oldest new request, and only to a set that no
pass holds in T1 to T5 and whose bank the pass in T5 does not write in that
cycle. T1 reads the set. The model takes the T2 lock lookup, the T3 compare
and the T4 victim choice together as the pass enters T2 and carries the
result to T5, which is safe because no other pass can change that set in
between. In T5 the pass parks behind the newest holder of its line, parks
behind the line of the way the victim order picks, takes its lock and is
served, allocates a way, or replays.

It has two agents, three trackers, one writeback buffer entry, a one-entry
slice input buffer, and two sets over two banks with one way each. Lines 0
and 1 share set 0 and line 2 is alone in set 1. An agent has at most one
request per line until the slice responds, and may send the next one for that
line before the tracker retires. Reads allocate on a miss and wait for
CompAck. EvictClean is served in one pass. Every tracker has a requested-line
lock and a victim-line lock, each with its own successor link, and the
writeback entry has one link too. Memory data, a victim's departure (clean, or
dirty into the writeback entry), CompAck and the B response come after any
delay, and on CompAck a tracker either retires at once or first makes a
completion pass.

What it leaves out
~~~~~~~~~~~~~~~~~~

With one way per set the victim order has one candidate, so choosing among
unlocked ways is left to the victim selector's own tests. A version with two
ways in set 0 passed 4 million states in five minutes without finishing, and
one with a two-entry input buffer passed 10 million. The model also leaves
out maintenance passes, the per-agent tracker limit and the two trackers kept
for maintenance, timeouts, the data array bank queues and the messages
themselves. For a miss with a victim, memory data is taken to return as the
victim leaves, since between the two the tracker holds only its line, as it
does after the fill. Without the two-entry buffer the rule that stage A never
lets a request pass an older one for its line is not exercised.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - Every parked request is linked from a live holder of the line it
       waits on, so it will be woken
     - invariant ``every parked request has a live predecessor``
   * - A line has at most one active holder
     - invariant ``at most one active holder per line``
   * - The holders of a line form one chain, every link leading to a request
       parked on that line
     - invariant ``holders of one line form one chain``
   * - A request is served only after every earlier request for its line
       from its agent has retired
     - assertion when a pass is served
   * - The set hazard and the bank rule hold
     - invariants ``no two passes to one set`` and ``no T1 read meets a T5
       write on its bank``
   * - No deadlock
     - the ``agents stop`` rule and rumur's deadlock check, as above
   * - The design review's R1 and R5 cases happen
     - five ``cover`` properties, each of which must be reached

With two banks and one set per bank the set hazard already keeps a T1 read
away from a T5 write on its bank, so the bank invariant holds by itself in
this size. In the run listed in ``model/README.rst`` the cover properties
held in these numbers of states: a request parked on its own line replaying
after a release (918,784), a miss waiting for a way replaying after a release
(66,816), a miss with waiters on both of its lines (480), a request waiting
behind a writeback entry (353,288) and a miss waiting for a way (82,788).

Results
-------

Both models pass, and every cover property of the pipeline model is
reached. ``model/README.rst`` has their state counts and run times.

Nine protocol rules and three lock rules have a constant in the models. We
ran each model once with each of its constants false and put every constant
back to true. Every run failed, and each counterexample is a test case in
``dv/tests/cases``. Since cleans and atomics joined the message model, the
shortest counterexamples for its second and third rules have core 0's
atomic on X where the table below has core 0's ReadUnique X, and are
otherwise the same. We ran all eight again after that change. When the
stash offer's timeout and late accept joined the message model, only its new
constant was run false, so the counterexamples of the other eight are from
the model before that change.

.. list-table::
   :header-rows: 1

   * - Rule removed
     - What the model found
     - Test case
   * - The slice keeps the line locked until CompAck
     - One core's ReadShared X fills the only way and its RDAT is on the
       way. The other core's read of Y evicts X, and SnpInvalidate X
       reaches the first core before the RDAT. That core would install X
       after the LLC dropped it.
     - ``model_fill_overtaken_by_back_invalidation.yaml``
   * - DBIDResp only to the current owner
     - Core 1's WriteBackDirty X waits while core 0's ReadUnique X takes
       core 1's dirty data. The late writeback then gets DBIDResp, and its
       write clears core 0's bit and ownership while core 0 holds X in E.
       Had core 0 written X by then, its write would be lost as well.
     - ``model_writeback_crossing_snoop.yaml``
   * - CleanUnique without a core-valid bit is served as ReadUnique
     - Core 1's CleanUnique X waits while core 0's ReadUnique X invalidates
       core 1. Served as an upgrade, it would give core 1 E with no data.
     - ``model_clean_unique_after_invalidation.yaml``
   * - A core declines SnpStash while it has a request outstanding
     - Core 1's ReadShared X waits behind a WriteStash X aimed at core 1.
       Core 1 accepts the stash and then its ReadShared finds it already
       valid.
     - ``model_stash_with_read_outstanding.yaml``
   * - A core sends no request for a line while its accepted stash is on
       the way
     - Core 0 accepts a stash of X and, before the data arrives, sends
       ReadShared X, which waits behind the stash's lock. The stash data
       makes core 0 the owner in E, and the slice then serves the ReadShared
       of a core that already holds X. Had core 0 written X in between, the
       slice would have sent its older copy over the new data.
     - ``model_request_behind_accepted_stash.yaml``
   * - A late stash accept is answered with state I
     - The I/O agent's WriteStash X misses and is written, and core 1 has
       not taken the SnpStash when the offer lapses. Core 1 then accepts,
       the slice drops the late accept, and core 1 waits for stash data
       that never comes. After the agents stop this is a deadlock.
     - ``model_late_stash_accept.yaml``
   * - A clean that misses waits for a memory write of its line
     - Core 0's atomic on X misses and leaves X Dirty with no holder. Core 0
       then sends CleanShared X, and core 1's ReadShared Y evicts X to the
       writeback buffer. The CleanShared misses and gets its Comp while the
       write of X is still on its way, so memory does not yet hold X.
     - ``model_clean_miss_behind_victim_write.yaml``
   * - A clean answers only after the B of its memory write
     - Core 1's atomic leaves X Dirty with no holder. Core 1's CleanShared X
       then writes X to memory and gets its Comp as the write starts, before
       memory holds the data.
     - ``model_clean_dirty_line_comp_after_b.yaml``
   * - CleanShared, CleanInvalid and Atomic snoop the requester as well
     - Core 0 accepts a stash of X, holds X in E and sends CleanInvalid X.
       Without a snoop to core 0 the line leaves the cache while core 0
       still holds it. The test takes X in E with a ReadUnique.
     - ``model_clean_from_holder.yaml``
   * - A release replays the passes in T2 to T5
     - A miss on line 1 finds the only way of set 0 held by the fill of
       line 0 and decides in T2 to wait behind it. The fill's CompAck
       retires it while the miss is in T5, and the miss links behind a
       tracker that is gone.
     - ``model_release_during_lookup.yaml``
   * - Separate successor links for the requested and the victim line
     - A miss on line 1 waits for the way held by line 0's fill and holds
       line 1. A read of line 0 then parks behind it, and the single link
       now stands for two lines.
     - ``model_miss_with_two_waiters.yaml``
   * - The writeback entry keeps the victim's successor link
     - A read of line 0 parks behind the miss that evicts line 0. The dirty
       victim moves to the writeback entry without the link, and the read
       is never woken.
     - ``model_read_behind_writeback.yaml``

The replay counterexample is worth a note. The design review found the race
for a request parked behind its own line, and the shortest case the model
found is a miss parked behind the line of the way it wants. The release
compare must therefore cover the line a pass waits on for a way as well as
its requested line.

Decisions for the specification
-------------------------------

Writing the models forced the choices below. The specification must state
each one, and the RTL must follow them.

Message protocol:

1. A WriteBackDirty that finds its line locked waits for the lock like any
   request. When a snoop and a crossing WriteBackDirty meet, the snoop is
   resolved first if its tracker holds the line. The core answers it with
   the dirty data and final state I, and its WriteBackDirty then gets Comp
   only. If the WriteBackDirty holds the line first, its data is written and
   the core's bit cleared, so no snoop for that line goes to the core.
2. A core whose WriteBackDirty waits answers SnpInvalidate and SnpShared
   alike, with its data and final state I. The answer clears the core's bit,
   so the slice sends it no second snoop for that line before the Comp.
3. A core whose EvictClean waits answers any snoop with final state I and no
   data.
4. SnpShared goes only to the owner. A core in M answers it with its data
   and final state S or I, and the LLC line becomes Dirty. A core in E
   answers with final state S or I and no data. The line then has no owner.
5. ReadShared always grants S, even when no other core holds the line.
6. ReadOnce to an owned line sends SnpShared to the owner. A ReadOnce miss
   allocates a way like a read and leaves the line Clean with no core-valid
   bit.
7. EvictClean and WriteBackDirty that miss in the LLC get Comp and allocate
   nothing. A WriteBackDirty from a core that is valid but not the owner
   gets a plain Comp. The model shows that no core keeping the rules sends
   one.
8. A WriteStash takes a way on a miss like a read, sends DBIDResp at once and
   invalidates every private copy, the target's included. The I/O data is
   written to the line only when every invalidation has been answered, and
   dirty data snooped for that line is dropped, because the stash overwrites
   the whole line. Only then does the slice send Comp to the I/O agent and
   SnpStash to the target, in one step and in either order.
9. An accepted stash grants E with the line's data, and the target becomes
   the owner of a line that stays Dirty in the LLC. The line stays locked
   until CompAck. From its accept until the data arrives the target counts
   the stash as its request for the line and sends no other. An offer that
   times out counts as declined and releases the line, and an accept that
   arrives after that gets RDAT with state I and no CompAck, which ends the
   target's wait.
10. A victim's back-invalidation must end in state I. Dirty data from it, or
    the LLC's own Dirty copy when the owner answers without data, goes to
    the writeback buffer entry, which holds the line until the B response.
11. The slice takes an SRSP and its WDAT in either order and acts on the
    snoop only when it has both.
12. CompAck, WDAT or SRSP with no tracker waiting for it is a protocol
    error.
13. The model's cores send ReadShared and ReadUnique only from I and
    CleanUnique only from S, and the model's slice treats anything else as
    an error. The specification must say what the slice does with
    ReadShared from a core whose bit is set, with ReadUnique from a core in
    S, and with CleanUnique from the owner. None of these is checked.
14. CleanShared, CleanInvalid and Atomic may come from a core in any state.
    A core that holds the line is snooped by its own request and answers
    from its state like any other holder, and a core in E or M may go on
    storing to the line until that snoop arrives.
15. A clean that misses waits behind any memory write of its line, and a
    clean of a Dirty line answers only after its own write's B, so memory
    holds the latest write whenever a clean gets its Comp.
16. An owner may answer SnpShared with I as well as S. It then gives the
    line up, with its data when it was in M.
17. An atomic runs once it has its operand, every snoop answer and, on a
    miss, the memory data, in any order. It writes the line even when the
    value does not change, and leaves it Dirty with no holder.

Pipeline and locks:

18. A release is compared with the passes in T2 to T5 of the cycle in which
    it happens, T2 included, so a T2 lookup may read the lock table from
    before the release.
19. The compare is by line address. Any release of a line, and any handover
    of it, makes every pass in T2 to T5 that would park on that line replay,
    whether it waits on the line as its own or for the line's way.
20. A miss that cannot take a way first takes the lock of its own line, then
    parks behind the line of the way the victim order picks. Later requests
    for its own line queue behind it.
21. A miss woken from a way's chain holds that line's lock and takes that
    way on its replay. It holds the line as its victim from then on, with
    the same successor link.
22. When a dirty victim moves to the writeback buffer, the tracker hands its
    victim lock to the writeback entry together with the successor link, in
    one cycle, and the handover counts as a release for the compare. A
    tracker whose victim is dirty waits for a free writeback entry while it
    holds its victim lock.
23. A parked request keeps its tracker. When woken it enters stage A as a
    retry, ahead of new requests and behind completion passes. A replayed
    pass enters the same way.
24. Stage A judges the set hazard against the passes in T1 to T4, which are
    in T2 to T5 when the new pass is in T1, and the bank rule against the
    pass in T4. The pass leaving T5 blocks nothing.
25. An EvictClean that holds its line when served, because it was woken,
    releases the line in its own T5.
