=============
Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it, recomputed
its budgets and reported the faults they could show. Every finding below was
fixed in the plan, and the specification carries the fix. The last column
names the test or run that covers the finding, or says that none is written
yet. Top-level tests are named by module and function, and the results of
each run are in the README.

.. list-table::
   :header-rows: 1
   :widths: 5 37 11 27 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Core 1's ReadShared X finds X locked by tracker T0 at T2. Core 0's
       CompAck retires T0 in the next cycle. At T5 core 1's tracker links
       behind a tracker that is gone and is never woken.
     - Hang
     - A release is compared with the passes in T2 to T5, and such a pass
       replays instead of parking.
     - ``test_races.test_comp_ack_delay_sweep`` and
       ``test_model_cases.test_model_release_during_lookup``. The lock
       table's own testbench (``dv/unit/lock_table``) releases the line in
       every cycle from just before T1 to two cycles after T5, with a
       tracker and with a writeback entry as the holder (cases
       ``r1_tracker_release_at_t*`` and ``r1_wb_release_at_t*``). The
       pipeline model (``model/smn_pipeline.m``, ``make model``, outside
       CI) reaches the case and fails with its ``ReplayOnRelease`` rule
       removed.
   * - R2
     - Core 3 has WriteBackDirty X in flight. A WriteStash to X targets
       core 3, which answers the invalidation with its data and then accepts
       the offer. The late writeback overwrites the I/O data and clears
       core 3's bit while it holds X.
     - Data corruption
     - Protocol rule 8: a core declines SnpStash for a line on which it has
       any request outstanding.
     - ``test_stash.test_stash_target_busy_on_the_line`` and
       ``test_model_cases.test_model_stash_with_read_outstanding``. The
       message model (``model/smn_messages.m``, ``make model``, outside CI)
       checks rule 8 with stash and fails with its ``DeclineStashWhenBusy``
       rule removed.
   * - R3
     - A fill's array write waits in a bank queue behind hits. The
       requester's CompAck retires the tracker, and another core's read of
       the line reaches the bank first and returns the old line.
     - Data corruption
     - A tracker releases its lines only after its array writes have
       completed.
     - ``test_robust.test_fill_then_read_by_another_core``.
   * - R4
     - Class 1's mask is one way holding L. Cores 2 and 3 keep L's waiter
       chain busy with ReadShared and EvictClean, and core 1's miss parked on
       the set never runs.
     - Hang
     - A miss that cannot take a way parks behind the line in the way the
       victim order would choose, so later requests for that line queue
       behind it.
     - ``test_races.test_one_way_mask_progress``.
   * - R5
     - A miss on Y evicting X has waiters on both Y and X but one successor
       link. Or X is held only by a writeback entry waiting for B, and
       nothing wakes the request parked on X.
     - Hang
     - One successor link per locked line. Writeback entries head chains,
       and their B wakes the successor.
     - ``test_races.test_read_of_victim_waits_for_write_response``,
       ``test_model_cases.test_model_miss_with_two_waiters`` and
       ``test_model_read_behind_writeback``, and the lock table
       testbench's cases ``r5_two_lines_release_then_b``,
       ``r5_two_lines_b_then_release`` and ``r5_two_lines_together``, in
       which a miss has waiters on both of its lines and a writeback entry
       holds the victim line.
   * - R6
     - A double-bit tag error hits a way holding L in M in core 3. Core 5's
       ReadUnique L misses and allocates another way from stale memory. Two
       owners exist and core 3's writeback is dropped.
     - Data corruption
     - Misses in a set with an uncorrectable way complete with ErrTag and
       allocate nothing, until reset. Hits in the other ways go on.
     - ``test_errors.test_tag_double_bit_blocks_misses``, and
       ``test_coverage_lock_table.test_waiter_ends_with_tag_error`` for a
       request that waits on the line while the line's own way goes bad.
   * - R7
     - The OS reads a class's random-tier count, an event lands, and the OS
       writes the restore value. The event is in no count.
     - Lost count
     - A swap register exchanges the count atomically, that cycle's events
       included, and the window sequence number is readable.
     - ``test_counts.test_swap_during_events``, and
       ``test_coverage_counts.test_crossing_during_swap`` for a crossing in
       the cycle of a swap.
   * - R8
     - CleanInvalid's writeback gets SLVERR. The Comp goes out clean and the
       data is gone.
     - Silent data loss
     - The Comp of CleanShared and CleanInvalid carries ErrWrite, the flush
       status shows it, and victim write errors are logged with the address
       and raise the error interrupt.
     - ``test_errors.test_victim_write_error`` for the victim write,
       ``test_clean.test_clean_write_error`` for CleanShared and
       CleanInvalid, and ``test_maintenance.test_flush_write_error`` for
       the flush.
   * - R9
     - One core holds RDAT ready low with 48 reads outstanding to one slice,
       or never sends CompAck. Every tracker is its own, and every other
       agent and the scrubber stall.
     - Hang
     - A per-agent tracker limit per slice, two trackers kept for
       maintenance, and a timeout on CompAck, SRSP and WDAT waits that logs
       an error and completes the tracker. The design adds a cap of 8
       response-queue lines per agent and slice, and requests that a slice
       cannot admit wait in their agent's own port buffer.
     - ``test_races.test_stalled_core_does_not_block_others`` and
       ``test_errors.test_comp_ack_timeout``.
   * - R10
     - Set pinning. Eight attacker misses lock ways 8 to 15. A ninth finds
       tiers 2 and 3 locked, falls to the random tier and back-invalidates
       the victim's shielded lines. The victim ends near one way.
     - Target missed
     - Tiers are judged with locked ways counted, and a miss whose winning
       tier is all locked parks. The victim's class needs a quota of at
       least 8.
     - ``test_victim.test_set_pinning_steady_state``.
   * - R11
     - With one candidate request a cycle, the rule that a T1 read must not
       meet a T5 write on its bank caps issue at 0.8 passes a cycle, below
       the 0.9 that reads plus EvictCleans need.
     - Target missed
     - A slice input buffer of at least 4 entries, from which the arbiter
       takes the oldest request whose bank and set are free.
     - ``test_performance.test_hit_throughput``, and the router testbench's
       ``saturate_req`` run (``dv/unit/router``).
   * - R12
     - 8 request credits per port cannot cover the round trip at 0.9
       requests a cycle per core.
     - Target missed
     - Request buffers per port, now of 32 entries (P4).
     - ``test_performance.test_hit_throughput``, and the router testbench's
       ``saturate_req`` run (``dv/unit/router``).
   * - R13
     - The plan counted 13 cycles for a read hit but left out the inbound
       traversal and the bank queue. The real count is 14 to 15 with no
       slack for a queue cycle.
     - Target at risk
     - Budget recounted. Empty bank queues and an idle response path are
       bypassed.
     - ``test_performance.test_read_hit_latency``.

Second review
-------------

A second reading of the plan and the requirements found the cases below.
Nothing was run for the review itself; each case was then written as a test
and run on the design.

.. list-table::
   :header-rows: 1
   :widths: 5 37 11 27 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Core 2 accepts SnpStash for X and, before the stash data arrives,
       misses on X and sends ReadUnique X, which parks behind the stash lock.
       The stash data arrives in E, core 2 sends CompAck and writes the line.
       The woken ReadUnique finds core 2 as owner and returns the slice's
       older copy, which core 2 installs over its dirty line.
     - Data corruption
     - Protocol rules 1 and 8: an accepted stash is the core's one request
       for the line until its CompAck, and the core sends no request for
       the line until the stash data has arrived.
     - ``test_model_cases.test_model_request_behind_accepted_stash``; the
       message model finds the case with the rule removed
       (``HoldRequestsDuringStash``).
   * - S2
     - A class may use one way only. Misses B and C wait for that way behind
       miss A. B takes it, and a new miss D finds line B in the way and
       waits on it. When B retires, C and D wake together, C must wait behind
       D, and the pattern repeats with every new miss, so C is overtaken
       without bound.
     - Hang
     - Misses that wait for a way queue on the set and way in arrival order,
       and keep that order when the line in the way changes.
     - ``test_robust.test_way_waiter_not_overtaken``, and the lock table's
       own tests ``way_order`` and ``way_order_with_hit``.
   * - S3
     - Core 3 answers a snoop for X after its tracker timed out. The tracker
       has meanwhile been given to a request for Y that snoops core 3 again,
       so the late answer, with X's dirty data, is taken as the answer for
       Y. A late WDAT or CompAck does the same.
     - Data corruption
     - A tracker whose agent wait timed out keeps its handle, line buffer and
       snoop slot until every answer it asked for has arrived, or until
       reset, so a late answer is always unexpected, dropped and logged.
     - ``test_robust.test_late_snoop_answer_after_timeout``,
       ``test_late_write_data_after_timeout`` and
       ``test_late_comp_ack_after_timeout``, and
       ``test_coverage_writeback_races.test_victim_snoop_times_out_between_beats``
       for a victim's data beat that arrives after the timeout.
   * - S4
     - With a limit of 8 trackers per agent and a 4-entry slice input buffer,
       a core at its limit sends four more requests, which fill the buffer,
       and no other agent enters the slice until a timeout.
     - Hang
     - The per-agent allowance sent to the router already keeps such requests
       in the agent's own port buffer. The case remained open when software
       lowers the limit under load: requests already buffered then could not
       get a tracker. Buffered requests are now picked without the limit,
       which applies only to admission.
     - ``test_robust.test_agent_at_limit_leaves_hits_flowing`` and
       ``test_limit_lowered_under_load``, and the arbiter's own tests
       ``limit_keeps_buffer_free`` and ``lowered_limit``.

Third review
------------

The registered RSP and SNP grants, the scrub walk's connection and the stash
unit were reviewed from the specification and the microarchitecture alone.
Nothing was run for the review itself. The two specification faults (T5,
T6) are fixed in the text, and T1 to T4 in the design, each with the tests
named below.

.. list-table::
   :header-rows: 1
   :widths: 5 37 11 27 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - The I/O agent sends five WriteStash to one slice and holds RSP ready
       low. Four Comps fill its RSP output FIFO, the fifth is never granted,
       so its stash offer never starts, and its tracker keeps the line. A
       core's ReadShared of that line waits for as long as the agent holds
       ready low, a wait that neither a timeout nor the bounds H and R cover.
       With eight such WriteStash offered to one core, they hold that core's
       eight response lines in the slice, and the core's requests to the
       slice are no longer admitted.
     - Hang
     - Fixed: the offer starts in the cycle the Comp is queued, the line is
       released when the offer finishes, and the tracker retires once the
       Comp is taken, holding no line and counting only against the I/O
       agent's limit meanwhile (WriteStash).
     - ``test_stash_review.test_stash_comp_held_by_io_ready`` and
       ``test_stash_eight_offers_with_io_rsp_held``
   * - T2
     - Core 3 holds X in S and is the stash target of a WriteStash of X. It
       takes its SnpInvalidate under handle k and keeps the answer past the
       timeout, and SnpStash is then sent under the same handle k. The late
       SrspSnoop under k is taken as the stash answer, the real accept is
       dropped, and core 3 waits for stash data that never comes.
     - Hang
     - Fixed: an offer whose target still owes the tracker's snoop slot an
       answer sends no SnpStash and counts as declined (WriteStash).
     - ``test_stash_review.test_stash_after_timed_out_snoop``, and the
       stash unit testbench's directed case ``directed_owed_target``
       (``dv/unit/stash``).
   * - T3
     - SnpStash waits in the target's SNP FIFO past RegTimeout, the offer
       counts as declined, and the target then accepts. The accept is
       dropped as late, and under rule 8 the core sends no request for the
       line until stash data arrives, which is never.
     - Hang
     - Fixed: a late accept is logged and answered with two RDAT beats in
       state I with ``stash`` set and ErrProtocol, which end the core's rule 8
       hold. The answer wait also starts again at the SNP handshake at the
       target, and a SnpStash not taken within RegTimeout counts as declined
       (WriteStash, Slice configuration).
     - ``test_stash_review.test_stash_accept_after_answer_timeout``,
       ``test_stash_offer_taken_late_in_snp_path`` and
       ``test_stash_stale_offer_to_holder``;
       ``test_model_cases.test_model_late_stash_accept`` (the message
       model's counterexample with the answer taken out)
   * - T4
     - The stash CompAck wait starts when the line write is issued, not when
       the RDAT is queued as the specification counts waits. With RegTimeout
       16 and a bank queue wait of up to 32 cycles, the wait times out
       before the data is sent, the line is released, and a later request
       can snoop the target before its stash data arrives (rule 5).
     - Protocol
     - Fixed: every CompAck wait, the stash's included, starts when beat 0
       is linked in the response queue (or the CleanUnique Comp is queued)
       (Slice configuration).
     - ``test_stash_review.test_comp_ack_wait_behind_bank_queue`` and
       ``test_stash_comp_ack_wait_behind_bank_queue``
   * - T5
     - Full-rate hits keep new requests ahead of a waiting scrub step for 64
       cycles, after which it waits like a retry pass, so it can wait
       ``64 + Q + 4`` cycles where the specification said ``Q``.
     - Specification
     - Fixed in the text. The reach bound holds, because a scrub step makes
       one pass where M counts two.
     - ``test_maintenance.test_scrub_beside_full_rate_traffic`` (reach
       within the bound under traffic)
   * - T6
     - A scrub step on a valid way with an uncorrectable tag does nothing,
       which the Scrub section did not say.
     - Specification
     - Fixed in the text.
     - ``test_coverage_scrub.test_scrub_step_over_uncorrectable_tag``

Held under the cases tried: the tracker retirement bound with scrub steps,
the scrub reach bounds, four RSP and SNP FIFO entries against the
four-cycle round trip of a place, the RSP and SNP rate against the hit and
miss targets, a snoop slot that gives up around its grant, the tracker
reserve with scrub steps, hit throughput beside scrub at ``INTERVAL`` 0, a
scrub pass that ignores line locks, scrub beside set pinning, and reset in
the middle of a scrub, a stash offer or a grant.

Review of the sign-off work
---------------------------

The proofs, the mutants, the coverage run and CI were reviewed against the
requirements once the sign-off work was in place. These findings are gaps in
what the checks show rather than faults of the design, so the last column
names the check that now closes each gap, or says that it is still open.

.. list-table::
   :header-rows: 1
   :widths: 5 37 11 27 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - The router proof is bounded at depth 10, and a check of the credit
       return needs at least 21 cycles, so ``CreditsReturned`` is proven for
       no case.
     - Unproven property
     - A second router task drives WDAT and SRSP alone to depth 12, where a
       credit is handed out beyond the first round. The property is also
       checked in every top-level simulation, and a planted bug shows that
       it fires there.
     - ``make formal``, tasks ``credits`` and ``credits_cover`` of
       ``formal/router.sby``. ``make assertion-bugs``, row
       ``CreditsReturned``, which fires in
       ``test_flows.test_read_shared_miss_then_hit``.
   * - V2
     - The lock table proof covers hits only. Misses, victims, writeback
       entries, way waits and overlapping passes are not in its harness, so
       the way order is checked only in simulation.
     - Unproven property
     - The harness keeps a directory of its own with a two-way and a
       one-way set, so misses evict or wait for a way and dirty victims take
       writeback entries. Two narrower tasks reach two line waiters and two
       way waiters woken in order.
     - ``make formal``, tasks ``bmc``, ``order`` and ``ways`` of
       ``formal/lock_table.sby`` with their cover tasks. ``make
       assertion-bugs``, rows ``WakeInOrder`` and ``LineHeldIsLocked``,
       which fire in ``test_robust.test_way_waiter_not_overtaken`` and
       ``test_races.test_dirty_owner_read_by_many``.
   * - V3
     - The lock table harness keeps a released tracker from sending a T2
       query in the next cycle, and nothing in simulation asserts that the
       slice does the same.
     - Unchecked assumption
     - The lock table checker asserts the rule in simulation, as the other
       checkers do with their proof assumptions.
     - ``NoQueryAfterRelease`` in ``smn_lock_table_check``, in every
       top-level test.
   * - V4
     - No planted fault showed that the assertions bound into simulation
       can fire, so a checker that never fires could pass unnoticed.
     - Unshown check
     - One deliberate test bug for each family of properties, applied to a
       copy, and a runner that fails unless the named assertion fires.
     - ``make assertion-bugs`` (``dv/mutants/assertions.py``), whose results
       are in ``formal/README.rst``, section Deliberate test bugs. All seven
       rows fire.
   * - V5
     - Three stash review tests were weaker than their names.
       ``test_stash_review.test_comp_ack_wait_behind_bank_queue`` used read
       hits, whose CompAck wait already started after the bank queue, and
       passed on the design before its fix.
     - Test weaker than its name
     - Each test now builds its case and was run against the RTL before its
       fix, where it failed.
     - ``test_stash_review.test_comp_ack_wait_behind_bank_queue``,
       ``test_stash_comp_ack_wait_behind_bank_queue`` and
       ``test_stash_offer_taken_late_in_snp_path``. The testbench README's
       section on tests of design fixes gives each failure before the fix.
   * - V6
     - ``make coverage`` was not part of CI, so the 90% line and branch
       target and the cover points were not checked in CI.
     - CI incomplete
     - ``make ci`` runs ``make coverage`` beside the tests, and the coverage
       run is the random two-state start of every reduced-build test.
     - ``make ci``, which runs ``make coverage``. The clean-clone CI run of
       the final tree measured 99.5% of lines, 98.3% of branches and 75 of
       80 cover points, the other five listed as known issues
       (``dv/README.rst``, section Time in CI).
   * - V7
     - CI ran past its time. One ``make test`` run from X took 38 minutes
       of wall time and 219 minutes of CPU time on the loaded machine,
       against the half hour that CI aims at.
     - CI over time
     - ``make test`` runs every top-level test once from X, and the random
       start runs in ``make coverage``. The mutant rows with the longest
       tests run one simulation that kills each, which took ``make
       mutants`` from 39 to 20 minutes of CPU time
       (``dv/mutants/README.rst``).
     - The step times in the testbench README, section Time in CI, with the
       clean-clone CI run of the final tree: about 450 CPU minutes, so this
       finding is still open.
   * - V8
     - ``test_coverage_banks.test_each_sink_on_its_own_bank`` passed without
       reaching its cover point, a cycle in which all four data banks start
       an operation.
     - False pass
     - The four streams repeat, up to six phases, until a cycle starts all
       four banks, and the test fails when none does.
     - ``test_coverage_banks.test_each_sink_on_its_own_bank``.

Review before release
---------------------

Before release the block was run under a soak test that mixes every kind of
traffic with flushes, scrub, configuration changes and error injection
(``test_soak``), the slice was laid out a second time, and the last gaps of
the coverage plan were closed. Two probe modules were then written from the
specification and the top-level ports alone (``test_probe_coherence`` and
``test_probe_controls``, 28 tests). They found no design fault, and three
sentences of the specification that needed to change. A third probe module
after the release (``test_probe_outbound``, the messages toward the agents)
found two more such sentences (W9 and W10). These are the findings and what checks
each.

.. list-table::
   :header-rows: 1
   :widths: 5 37 11 27 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - A way flush that waited in the way's queue is woken holding the line
       in that way in slot B. Its replay hit the line, took a fresh lock in
       slot A and handed slot B on, so the line had two heads. The flush's
       CleanInvalid then ran beside the woken request, and the core-valid
       bits went wrong (a non-holder snooped, a line kept by a core after a
       CleanInvalid of everything).
     - Coherence fault
     - The replay moves the slot B lock and its waiters to slot A
       (``adopts_b`` in ``smn_lock_table``, cover ``CoverAdoptB``).
     - ``test_flush_races`` (both tests fail before the fix),
       ``test_flush_review`` (six cases around the fix, five of which fail
       before it), ``test_soak.test_flush_way_under_traffic``, the lock
       table unit testbench with way flushes in its random traffic.
   * - W2
     - The stray-answer test broke the environment rule ``DataAfterSnp`` on
       purpose, so it failed and its two cover points were reached by no
       passing test.
     - Test gap
     - A test module names the rules it breaks in ``RULES_OFF``, and only
       that test runs without them. The test now checks the error log,
       memory traffic, directory and data itself.
     - ``test_coverage_events.test_stray_answers_from_two_units``.
   * - W3
     - No top-level test let a stash CompAck time out or arrive late, or met
       a dropped writeback with a waiting B response.
     - Test gap
     - Directed tests that fail when their cover condition is not reached.
     - ``test_coverage_stash``, ``test_coverage_wb_drop``.
   * - W4
     - The slice's first layout missed setup from ``cfg_i`` into the snoop
       engine, from the snoop slots into the error record and from the WDAT
       register into the writeback RAM, all met in synthesis.
     - Timing
     - Registers at the slice's edge, before the error port and beside the
       RAM, and a registered valid in the RSP and SNP offers.
     - ``make synth-slice``, ``make pnr-slice``. The second layout still
       misses at WC (README, known issues).
   * - W5
     - The layout's signoff step recorded the wrong exit code when the flow
       ran under a nested make.
     - False pass
     - The block script reads the nested make's error line too, and signoff
       fails on an unconstrained port or endpoint.
     - ``make pnr`` (a signoff that exits 4 is recorded as 4).
   * - W6
     - The interface said ``m_axi_rready_o`` is low for a cycle at a time.
       Under snoop and hit traffic it stayed low for two cycles, while the R
       buffer waited for the line buffers' write port.
     - Specification
     - The interface now says when R and B ready drop and that R ready can
       stay low for several cycles.
     - ``test_probe_coherence.test_memory_answers_out_of_order`` (reports
       the longest stretch).
   * - W7
     - The interface said an agent has at most 8 requests that can return
       data in one slice. A core that stops taking RDAT had 10 admitted,
       because two lines wait in its output FIFO in the router and no longer
       count.
     - Specification
     - The interface states the cap for lines in the response queue and the
       lines beyond it in the router (three since the output FIFO holds six
       beats).
     - ``test_probe_coherence.test_response_line_cap`` (expects 11).
   * - W8
     - The interface did not say whether a write to the RO fields of a
       register with writable fields (RegErrStatus, for example) gets
       ``PSLVERR``.
     - Specification
     - Such writes are taken and the RO fields ignore them.
     - No test. Listed in the README's known issues.
   * - W9
     - The interface said an agent that stops taking RDAT has at most 10
       requests admitted by one slice. A core holding RDAT ready low had 12
       of 14 AtomicAdd admitted, because the output FIFO in the router,
       then five beats deep, took four one-beat atomic answers but only two
       lines.
     - Specification
     - The interface gives the FIFO depth in beats and the most admitted
       requests for two-beat answers and with one-beat answers among them
       (11 and 13 since the FIFO holds six beats). The slice still holds at
       most 8 of the agent's lines.
     - ``test_probe_outbound.test_response_line_cap_with_atomics`` (expects
       at most 13).
   * - W10
     - The interface said that with the two-level offer a snoop waits behind
       at most ``8 * ceil(TRACKERS / 8)`` (48) other snoops from a slice to a
       core. A probe saw one arrive behind 49, four of them still in the
       router's SNP buffer from before it was queued.
     - Specification
     - The interface counts the router's four-place buffer and states 51 at
       the port for SNP and RSP, and says that the round robin is fair
       between groups, not between trackers.
     - ``test_probe_outbound.test_snoop_round_robin_bound`` (at most 51, no
       tracker twice before its own group's waiting snoops).

Slice timing after the second layout
------------------------------------

The slice's second layout missed setup at WC by up to 290 ps, on paths
whose logic alone took most of the cycle. Each row is one such path, the
change to the RTL, and the runs that cover it. The slice with all of them
passes ``make pnr-slice`` at WC and BC, with +13.01 ps of setup slack at
WC on the RTL of 76c2e72 and +30.66 ps on that of 808de81, which adds L9
(Layout, Results, in ``syn/pnr/README.rst``). The router, whose RTL changed
with the slice's edge, missed by 48 ps in ``make synth`` until L10, and the
whole-LLC run still misses (L12).

.. list-table::
   :header-rows: 1
   :widths: 5 37 11 27 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - The slice's second layout missed setup by 254.0 ps at WC from
       ``rdat_grant_i`` into the response queue's head, header and RAM
       address, through up to 810 ps of logic after half a cycle of input
       delay.
     - Timing
     - The slice registers the grant at its edge. Pending is raised as beat
       0 is written, a cycle before the line is linked, which wins the cycle
       back, and the router leaves a just-granted slice and agent out of the
       next frame.
     - ``make synth-slice`` (grant register +839 ps before repair),
       ``dv/unit/router/run.sh``, ``dv/unit/data/run.sh``,
       ``formal/router.sby``, ``make pnr-slice``.
   * - L2
     - The same layout missed by 160.7 ps from ``req_i`` into the arbiter's
       allowance registers.
     - Timing
     - The slice registers the request at its edge. The ready keeps room for
       it, the allowance counts it a cycle later, and the router keeps it in
       its own count for two cycles after the handshake.
     - ``make synth-slice`` (``req_i`` +1,375.8 ps, ``req_valid_i``
       +572.8 ps before repair), ``dv/unit/lock_table/run.sh``,
       ``dv/unit/router/run.sh``,
       ``test_performance.test_read_hit_latency`` (16 cycles),
       ``make pnr-slice``.
   * - L3
     - The same layout missed by 156.8 ps from ``nonempty_q`` to
       ``rdat_pending_o``, a flop that also feeds the list logic in the
       middle of the die.
     - Timing
     - Pending has a flop of its own that drives only the port, so it can be
       placed by the port, and ``rdat_o`` leaves the RAM and header flops
       with no logic after them.
     - ``make synth-slice`` (``rdat_pending_o`` +150.2 ps before repair),
       ``make pnr-slice``.
   * - L4
     - The slice's second layout missed setup at WC from the trackers' state
       into the registers of the shared ports (``u_ports.u_pass_port.data_q``
       at -217.0 ps). Each port picked one of 48 trackers round robin and
       multiplexed its message into one register, 0.9 to 1.35 ns of logic
       after the trackers' own request logic.
     - Timing
     - Every port picks in two levels (``smn_tracker_port``). Groups of
       eight register their pick in a slot, and the output is picked among
       the slots from their flops. The retirement port registers its output
       once more, because it leaves the slice as ``maint_done_o``.
     - ``make synth-slice``, the tracker unit testbench,
       ``test_performance``,
       ``test_robust.test_stalled_readers_keep_others_throughput``,
       ``test_flows``, ``test_errors``, ``test_races``.
   * - L5
     - The same layout missed from the trackers' decisions into the line
       buffer's stage-1 information (``u_linebuf.stage1_info_q`` at
       -201.1 ps), through the 48-way write pick and a multiplexer by index.
     - Timing
     - The line write uses the same two-level pick, but issues a tracker
       only when its slot is taken, so the read-out still starts in the
       cycle of the grant. It starts one cycle after the request at the
       earliest.
     - ``make synth-slice``, the tracker unit testbench,
       ``test_performance.test_miss_throughput``.
   * - L6
     - The same layout missed from the trackers' flags into the error
       record (``u_answers.u_error_record.event_q`` at -255.6 ps), through
       the 48-way record pick.
     - Timing
     - The tracker records use the same two-level pick, and the error
       record takes a record from the slots' flops.
     - ``make synth-slice``, ``test_errors``.
   * - L7
     - The slice's second layout missed setup at WC by 290.2 ps from the
       snoop slots (``snooped_q``) into the SNP offer, and by 268.3 ps from
       a tracker's flags into the RSP offer. Each destination picked one of
       48 entries and muxed its payload in one cycle, 1.07 to 1.36 ns of
       logic.
     - Timing
     - ``smn_tracker_offer`` picks within groups of eight into registered
       heads and loads a held offer from them in the next cycle. The new
       fairness bound is in the interface.
     - ``make synth-slice``, ``formal/tracker_offer.sby`` and its checker in
       every top-level simulation, ``dv/unit/tracker/run.sh``.
   * - L8
     - The snoop timeout record missed setup at WC by 231.8 ps from
       ``beats_q`` into ``timeout_opcode_q``, behind the done grant's
       reduction over every slot.
     - Timing
     - The record registers the one-hot grant and reads the idle slot in
       the next cycle (``timeout_slot_q``).
     - ``make synth-slice``, ``dv/unit/tracker/run.sh`` (snoop timeout
       cases), ``formal/snoop_engine.sby``, ``formal/row22_equiv.sby.in``.
   * - L9
     - With the records picked in two levels (L6), a tracker's error record
       can wait in its slot while stray answers and timeout records take the
       error port first, and only the release held back the retirement. The
       tracker testbench at 48 trackers saw a release before its record, and
       under a long run of stray answers the tracker could retire and be
       reused before its record was logged.
     - Error log
     - A retirement also waits while the same tracker's error record is in
       its slot, and an assertion checks it. The testbench requires the
       record before the retirement rather than the release.
     - ``dv/unit/tracker/run.sh`` (``tracker_48_1``, and a copy without the
       fix whose records were held up to 16 cycles, which failed).
   * - L10
     - ``make synth`` missed the clock by 48 ps in the router, from the REQ
       room count (``u_req.avail_q``) through a port's two offer picks into
       its priority mask (``pointer_mask_q``). Before repair the REQ unit
       showed -697.7 ps.
     - Timing
     - Whether a slice FIFO has room is kept in a flop of its own. A port
       takes its new mask from the prefixes that it forms for its picks,
       and its offer flags from the count of eligible slices, rather than
       from the picks, and its lists take the grants slice by slice. None of
       this changes an offer or a grant (the unit testbench's
       ``saturate_req`` gives 0.924 requests a cycle before and after). The
       change moved the RTL enough for synthesis to drive the WDAT head's 136
       data enables of one slice from the net of ``slice_wdat_valid_o``,
       which then missed by 214 ps, so the WDAT and SRSP ports' valid now
       has a flop of its own with a keep attribute.
     - ``make synth-router`` on the RTL of 8fa2614 (+4.5 ps after repair,
       REQ unit -384.6 ps before repair), ``dv/unit/router/run.sh``,
       ``formal/router.sby``, ``test_performance``.
   * - L11
     - A read hit in an idle slice took 17 cycles in 7 of 10 hits while
       other slices kept every RDAT frame busy, because a pending bit that
       rose in a frame's second cycle waited for the next frame. Letting the
       line join the frame's second stage lengthened ``slice_rdat_grant_o``
       by about 100 ps before repair.
     - Performance
     - A line whose slice and agent had nothing pending at the frame's start
       is picked in the second cycle and granted in the next from the
       allocator's own grant registers, and the next frame leaves that slice
       and agent out. Only a pair that nobody waited on may join, so the
       frame's grants and its fairness are unchanged, and the grant port
       gains no gate.
     - ``test_probe_outbound.test_hit_latency_beside_busy_receivers`` (16
       cycles, worst of 10), ``dv/unit/router/run.sh`` (``late_join_16`` and
       ``late_join_4x4``, which failed with 5 cycles on the RTL before the
       change), ``formal/router.sby``, ``make synth-router``,
       ``formal/router_rdat.sby`` (unbounded at 3 slices by 3 agents, with
       a wait of at most 8 cycles), ``test_probe_rdat`` (five tests) and
       mutant rows 55 and 56.
   * - L12
     - The whole-LLC run of ``make synth`` misses by 55.0 ps from the
       router's SNP grant register into a slice's ``snp_grant_i``, which the
       slice does not register at its edge. The estimate starts the router's
       flop about 139 ps after the edge for its clock tree, and the flop
       and its inverter take about 160 ps against the slice's budget of
       210 ps.
     - Timing, open
     - Tried and not kept: a grant flop of its own for the port, with a
       keep attribute, left the router at -1.0 ps and the whole-LLC run at
       -51.7 ps. The fix lies in the slice, by registering ``rsp_grant_i``
       and ``snp_grant_i`` at its edge like the other inputs from the
       router, with the offer's withdrawal moved a cycle, or in the budget
       split between the two blocks.
     - ``make synth`` on 971010e (Synthesis, Room for layout, in
       ``syn/README.rst``).

Faults found at the ports after the slice's layout
--------------------------------------------------

A check of the laid-out block from its ports and constraints found four
faults of behaviour and one of the constraints. Every row has a top-level
test that failed on the RTL before its fix (Verification, Tests of design
fixes, in ``dv/README.rst``). Rows P6 to P8 were found in measurements of
the router after its request buffers grew (P4), and P9 and P10 in the
closure of the port budgets. P6 has such a test, and P7 to P10 are timing
rows, covered by synthesis and layout.

.. list-table::
   :header-rows: 1
   :widths: 5 37 11 27 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - RegTimeout 64. Core 4 holds X in M and keeps ``snp_ready_i`` low.
       Core 6 sends ReadUnique X, and the SnpInvalidate to core 4 waits in
       the router. The snoop wait counted from the cycle the slice queued
       the snoop, so it timed out, cleared core 4's bit and granted core 6
       E with the stale data. The write-data wait after a DBIDResp held in
       the router and the CompAck wait after data held in the router failed
       the same way (lost write, snoop before the core's own data).
     - Data corruption
     - Every wait on an agent starts when the agent takes the message that
       asks for the answer: the snoop, the DBIDResp, the Comp of a
       CleanUnique or the last RDAT beat. The top reports those handshakes
       to the slice (``rsp_taken_i``, ``rdat_taken_i`` beside
       ``snp_taken_i``), which registers them at its edge. SnpStash keeps
       its own rules (Interface, Slice configuration).
     - ``test_waits`` (six tests),
       ``test_probe_controls.test_victim_snoop_timeout_logged``,
       ``test_stash_review.test_snoops_held_in_the_slice_wait_for_the_take``,
       ``dv/unit/tracker`` and ``dv/unit/stash``, ``formal/snoop_engine.sby``
       and ``formal/tracker_entry.sby``.
   * - P2
     - DRRIP, follower set 5 of slice 0. A CleanShared hit on way 3, the
       way of highest RRPV, set its RRPV to 0, so the next miss evicted way
       9 rather than way 3.
     - Wrong victim
     - A CleanShared or CleanInvalid hit keeps its way's RRPV. The other
       cases of the RRPV rule (flush and scrub steps, completion passes and
       answers with an error at lookup) were checked in the tag pipe and
       already kept it.
     - ``test_victim.test_clean_shared_hit_keeps_rrpv`` and
       ``test_clean_invalid_hit_keeps_rrpv``, ``dv/unit/tag_pipe``.
   * - P3
     - Reduced build. Core 9 sends an SRSP or a WDAT beat whose slice field
       is 4. The router dropped it with no error logged and no count.
     - Lost error
     - The router reports every such drop to the monitor in one registered
       event a cycle (``route_error_o``), with the first drop's agent and
       slice field and the number of others. The monitor logs it as a
       protocol error and counts the rest in RegErrDropCount.
     - ``test_errors.test_answer_for_missing_slice_logged`` and
       ``test_answers_for_missing_slices_in_one_cycle``,
       ``dv/unit/router`` (``missing_4``, ``missing_4x4``),
       ``dv/unit/monitor`` (``router_drops``), ``formal/router.sby``
       (``drops``) and ``formal/error_log.sby``.
   * - P4
     - Full size, uniform random hits from 16 cores with evicting private
       caches were measured at 0.446 to 0.452 line reads per cycle per
       slice against 0.45. Requests that waited at a port for the few
       slices with long queues held all 16 of that port's REQ credits in
       about 11 % of cycles, and the four-entry FIFO before each slice took
       one grant a cycle.
     - Performance
     - Each port has 32 REQ credits and a 32-entry request buffer, whose
       offered head is read into a register of its plane so that the
       crossbar reads flops. The FIFO before each slice holds eight
       requests, every lane is written into it, and an empty FIFO passes a
       lane to its head in the same cycle, so the slice's late ready
       reaches no wide write enable.
     - ``test_full_size.test_full_size_hit_throughput`` (two windows of
       2,500 cycles, each at least 0.45), ``dv/unit/router``
       (``slice_fifo``), ``formal/router.sby``.
   * - P5
     - The port budgets between router, slices and monitor added up to
       exactly one period, with no time for the route between blocks and no
       load on the outputs, so the block layouts did not show that the
       assembled LLC runs at 575 MHz.
     - Timing, open
     - Every port between blocks keeps 800 ps for the route, with a load
       on outputs and a slew on inputs (Synthesis, Ports between blocks).
       Ports that missed were registered where no cycle is lost: the
       slice's injection, request, WDAT, SRSP and maintenance inputs and
       its ready, init and maintenance outputs, the router's
       ``init_done_i``, and the monitor's victim events, maintenance done
       and step ports. Still missing: the RSP and SNP grants into the
       slice, and the router's RDAT, RSP and SNP pending, valid and message
       inputs and its REQ ready, which cost a cycle of latency or
       throughput to register.
     - ``make synth`` and ``make pnr`` (Synthesis, Results, and Layout,
       Results).
   * - P6
     - Reduced build, the case of P4 on eight seeds: 0.442 to 0.455 line
       reads per cycle per slice, four seeds below 0.45. Each port moved its
       priority mask past its picks whether or not a slice granted them, and
       every port read the same open and room flags, so the ports' picks
       fell into step. In about a fifth of the cycles all ports together
       offered only two of the four slices, and a slice with room got no
       offer in 13 to 21 % of cycles.
     - Performance
     - A port moves its mask past the later of its granted offers, and
       past its picks only in a cycle with no offer live, as the accept
       pointers of iSLIP do.
     - ``test_performance.test_hit_throughput_seeds`` (seeds 1 and 6 in CI,
       1 to 8 in ``make perf-seeds``), ``dv/unit/router`` (``slice_rate_4``),
       ``formal/router.sby``.
   * - P7
     - The whole-LLC run of ``make synth`` started every slice output 149.5
       ps after the edge once the router grew, and missed by 367.0 ps
       against 218.0 before. The estimate delays a signal that it takes to
       be read across a large die, and the slice model's pin times already
       hold the 800 ps of route between the blocks, so the route counted
       twice.
     - Timing
     - The whole-LLC run leaves that allowance out. The slice, router and
       monitor runs keep it for their own inputs and registers.
     - ``make synth`` (Synthesis, Results, in ``syn/README.rst``).
   * - P8
     - With the mend of P6, ``make synth-router`` missed by 343.3 ps against
       332.4 before, on the RDAT pending inputs, whose logic it does not
       touch. Each row of the RDAT request matrix was rotated by a shifter,
       five levels of multiplexers behind pending bits that arrive 1,150 ps
       into the cycle.
     - Timing, open
     - The wavefront allocator keeps a one-hot copy of its rotation in flops
       and rotates each row by an AND-OR with it. The matching and every
       port's timing are unchanged. The router now misses by 272.0 ps.
     - ``make synth-router``, ``make pnr-router``, ``dv/unit/router/run.sh``,
       ``formal/router_rdat.sby``.
   * - P9
     - Under the port budgets the RDAT pending bits left a slice's flop,
       crossed the 800 ps route and went through the first wavefront stage
       in what was left of the cycle, and missed by 272.0 ps in the router
       run and 168.3 ps in the whole-LLC run.
     - Timing
     - The flop moved to the router's side of the port: the slice drives
       the next value of its pending flop, and the router registers it
       before any logic. The router's register holds what the slice's
       flop held, so the cycles at the LLC's ports are the same. The
       interface's port table states the change.
     - ``make synth``, ``dv/unit/router/run.sh`` (``rdat_pending``),
       ``formal/router_rdat.sby``, port traces of eight top-level tests.
   * - P10
     - The RSP and SNP grants, which reach the slice after the route,
       loaded the message registers on an enable reduced from the granted
       pick and picked the payload by the grant's agent, and missed by
       131.4 ps in synthesis and 366.34 ps in the slice's layout.
     - Timing, open
     - Each destination's next message is formed from registers, and the
       decoded grant only picks one in front of the message register. The
       slice meets synthesis by 15.0 ps, but its layout still misses by
       45.72 ps on these grants, and the whole-LLC run by 4.0 ps on the
       RSP pending bits into the router.
     - ``make synth``, ``make pnr-slice``, the snoop engine's proofs, port
       traces of eight top-level tests.
