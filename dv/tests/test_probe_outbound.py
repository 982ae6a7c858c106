"""Probes of what leaves the cache toward the agents on RDAT, RSP and SNP."""

import random

import cocotb

from tb import regs
from tb.agents import NEEDS_COMP_ACK
from tb.env import Env
from tb.messages import NUM_AGENTS, RDAT, Err, Op, Priv, RspKind, SnpKind, SrspKind
from tb.traffic import ConcurrentCore, directory_probe, run_concurrent
from test_probe_coherence import HandshakeWatch, own_modified, read_all_once

HIT_LATENCY_LIMIT = 16
# Snoops the router buffers for each core
SNP_BUFFER = 4
# Tracker field of a handle, below its snoop bit
TRACKER_MASK = 0x3F
CHANNELS = ("rdat", "rsp", "snp")


class OutboundLedger:
    """Every RDAT, RSP and SNP transfer and the answers to them, checked as they happen.

    SnpStash is left out of the snoop-ordering checks, because a stale one may reach a core
    at any time.
    """

    def __init__(self, env):
        self.env = env
        self.problems = []
        self.snoops = []
        self.outstanding = [dict() for _ in env.cores]
        self.granted = [dict() for _ in env.cores]
        self.open_line = {}
        self.beat_gaps = 0
        self.transfers = dict.fromkeys(CHANNELS, 0)
        for agent in env.agents:
            agent.listeners.append(self.hear)
        env.hooks.append(self.tick)

    def fail(self, message):
        self.problems.append(f"cycle {self.env.cycle}: {message}")
        self.env.scoreboard.fail(message)

    def hear(self, agent, channel, fields):
        if channel in self.transfers:
            self.transfers[channel] += 1
        getattr(self, f"_{channel}")(agent, fields)

    # snoops and their answers
    def _snp(self, agent, fields):
        core = agent.index
        kind = SnpKind(fields["kind"])
        line = fields["line_addr"]
        key = (fields["slice"], fields["handle"])
        self.snoops.append((self.env.cycle, core, fields["slice"], fields["handle"], line, kind))
        if key in self.outstanding[core]:
            self.fail(f"core {core}: {kind.name} for line {line:#x} under slice {key[0]} handle "
                      f"{key[1]:#x}, whose snoop for line {self.outstanding[core][key][0]:#x} "
                      "is not answered yet")
        if kind != SnpKind.STASH:
            twin = [other for other, other_kind in self.outstanding[core].values()
                    if other == line and other_kind != SnpKind.STASH]
            if twin:
                self.fail(f"core {core}: second snoop for line {line:#x} while one is outstanding")
            if line in self.granted[core].values():
                self.fail(f"core {core}: {kind.name} for line {line:#x} after its grant and "
                          "before its CompAck")
        self.outstanding[core][key] = (line, kind)

    def _srsp(self, agent, fields):
        kind = SrspKind(fields["kind"])
        if kind == SrspKind.COMP_ACK:
            self.granted[agent.index].pop((fields["slice"], fields["handle"]), None)
        else:
            self.outstanding[agent.index].pop((fields["slice"], fields["handle"]), None)

    # responses
    def _rsp(self, agent, fields):
        txn = agent.txns.get(fields["txn_id"])
        kind = RspKind(fields["kind"])
        if txn is None:
            self.fail(f"agent {agent.index}: {kind.name} for transaction {fields['txn_id']}, "
                      "which is not outstanding")
            return
        where = f"agent {agent.index}: {kind.name} for {txn.describe()}"
        if txn.accept_cycle is None:
            self.fail(f"{where} before its request was transferred")
        if fields["slice"] != self.env.model.map.slice_of(txn.line):
            self.fail(f"{where} names slice {fields['slice']}")
        # kept on the transaction, because the id() of a finished one is reused
        seen = txn.__dict__.setdefault("probe_rsp_kinds", set())
        if kind in seen:
            self.fail(f"{where} sent twice")
        seen.add(kind)
        if (agent.is_core and txn.op == Op.CLEAN_UNIQUE and kind == RspKind.COMP
                and fields["err"] == Err.NONE):
            self.granted[agent.index][(fields["slice"], fields["handle"])] = txn.line

    # read data
    def _rdat(self, agent, fields):
        index = agent.index
        if fields["beat"] == 0 and not fields["last"]:
            self.open_line[index] = (self.env.cycle, fields["slice"], fields["handle"],
                                     fields["txn_id"], fields["stash"])
        elif fields["beat"] == 1:
            self.open_line.pop(index, None)
        if not agent.is_core or fields["beat"] != 0:
            return
        key = (fields["slice"], fields["handle"])
        if fields["stash"]:
            line = agent.stash_offers.get((fields["slice"], fields["handle"] & 0x3F))
            if line is not None and fields["state"] == Priv.E:
                self.granted[index][key] = line
            return
        txn = agent.txns.get(fields["txn_id"])
        if txn is not None and txn.op in NEEDS_COMP_ACK:
            self.granted[index][key] = txn.line

    def tick(self):
        if not self.open_line:
            return
        driver = self.env.driver
        valid = driver._read(driver.rdat_valid_handle) or 0
        for index, (cycle, slice_index, handle, txn_id, stash) in list(self.open_line.items()):
            if not driver.rdat_ready >> index & 1:
                continue
            self.beat_gaps += 1
            fields = None
            if valid >> index & 1:
                fields = RDAT.unpack(driver._read(driver.rdat_payload[index]))
            if (fields is None or fields["beat"] != 1 or fields["slice"] != slice_index
                    or fields["handle"] != handle or fields["txn_id"] != txn_id
                    or fields["stash"] != stash):
                self.open_line.pop(index)
                self.fail(f"agent {index}: ready high and beat 1 of the line whose beat 0 went "
                          f"in cycle {cycle} not offered (valid {valid >> index & 1}, "
                          f"beat {None if fields is None else fields['beat']})")

    def sent_to(self, core, slice_index, since=0):
        return [entry for entry in self.snoops
                if entry[1] == core and entry[2] == slice_index and entry[0] >= since]


class ReadyStretches:
    """Random stretches of ready low on some channels of some agents, over the driver's own
    per-cycle draw."""

    def __init__(self, env, agents, channels=CHANNELS, rate=0.005, low=30, high=300, seed=0):
        self.env = env
        self.agents = list(agents)
        self.channels = [channel for channel in channels if channel in CHANNELS]
        self.rate = rate
        self.low = low
        self.high = high
        self.rng = random.Random(env.seed * 29 + seed)
        self.until = {}
        self.longest = 0
        self.held_cycles = 0
        self.enabled = True
        driver = env.driver
        step = driver.step

        def stretched_step():
            step()
            self._apply()

        driver.step = stretched_step

    def _apply(self):
        driver = self.env.driver
        cycle = self.env.cycle
        masks = dict.fromkeys(self.channels, 0)
        for agent in self.agents:
            for channel in self.channels:
                if channel == "snp" and agent >= len(self.env.cores):
                    continue
                key = (agent, channel)
                if self.enabled and key not in self.until and self.rng.random() < self.rate:
                    length = self.rng.randint(self.low, self.high)
                    self.until[key] = cycle + length
                    self.longest = max(self.longest, length)
                if key in self.until:
                    if cycle >= self.until[key] or not self.enabled:
                        del self.until[key]
                    else:
                        masks[channel] |= 1 << agent
                        self.held_cycles += 1
        for channel, mask in masks.items():
            if mask:
                name = f"{channel}_ready"
                value = getattr(driver, name) & ~mask
                setattr(driver, name, value)
                driver._write(getattr(self.env.dut, name), value)


def hold_ready(env, agent_index, channels, until):
    """Keep some outbound channels of one agent low until a cycle (a list, so it can move)."""
    driver = env.driver
    step = driver.step

    def held_step():
        step()
        if env.cycle < until[0]:
            for channel in channels:
                name = f"{channel}_ready"
                value = getattr(driver, name) & ~(1 << agent_index)
                setattr(driver, name, value)
                driver._write(getattr(env.dut, name), value)

    driver.step = held_step


async def start(dut, **settings):
    settings.setdefault("latency", 40)
    settings.setdefault("max_cycles", 30_000)
    env = Env(dut, **settings)
    await env.start()
    await env.wait_credits()
    return env, OutboundLedger(env), HandshakeWatch(env)


def distinct_sets(env, slice_index, count, first_set=0, tag=1):
    return [env.lines_in_set(slice_index, first_set + index, 1, tag)[0] for index in range(count)]


async def finish(env, ledger, txns):
    for txn in txns:
        await txn.done.wait()
    await env.quiesce()
    env.scoreboard.check_quiet()
    assert not ledger.problems, "; ".join(ledger.problems[:4])


@cocotb.test()
async def test_messages_once_under_long_ready_stalls(dut):
    """Twelve cores share the lines of a few sets in two slices, and the I/O agent sends
    CleanShared and ReadOnce among them, while every agent holds each outbound channel low in
    random stretches of 30 to 300 cycles, on top of a random ready.

    From "Outbound valid and ready" and "Ordering" in the specification: each message is
    transferred once and held unchanged while ready is low, no snoop reaches a core between
    its grant and its CompAck, a core never has two snoops for one line outstanding, and
    every request finishes. The scoreboard checks the data and the directory probe the
    core-valid bits at the end.
    """
    env, ledger, watch = await start(dut, seed=401, ready_probability=0.8, private_capacity=6,
                                     store_after_unique=0.7)
    lines = env.lines_in_set(0, 40, 20) + env.lines_in_set(1, 41, 20)
    stretches = ReadyStretches(env, range(NUM_AGENTS), seed=1)
    for core in range(0, 12, 3):
        env.cores[core].keep_on_snp_shared = False
    streams = [ConcurrentCore(env, core, lines, 14, depth=4, mix=dict(read_once=0.15))
               for core in range(12)]
    io = env.io
    cleans = []

    def clean_at_random():
        if io.outstanding() < 4 and env.rng.random() < 0.2:
            line = env.rng.choice(lines)
            if not io.busy(line):
                cleans.append(io.issue(Op.CLEAN_SHARED if env.rng.random() < 0.7
                                       else Op.READ_ONCE, line))

    env.hooks.append(clean_at_random)
    await run_concurrent(env, streams, settle=False)
    env.hooks.remove(clean_at_random)
    for txn in cleans:
        await txn.done.wait()
        assert txn.err == Err.NONE, f"{txn.describe()}: {txn.err.name}"
    stretches.enabled = False
    await env.quiesce()
    env.scoreboard.check_quiet()
    await directory_probe(env, lines, limit=6)
    await read_all_once(env, lines[::4])
    env.report("probe outbound transfers", " ".join(f"{channel}={count}" for channel, count
                                                    in ledger.transfers.items()))
    env.report("probe held messages", watch.stalls)
    env.report("probe longest ready stretch", stretches.longest, "cycles")
    assert not ledger.problems, "; ".join(ledger.problems[:4])
    assert watch.stalls >= 200, f"only {watch.stalls} messages waited for ready"
    assert ledger.transfers["snp"] >= 40, f"only {ledger.transfers['snp']} snoops were sent"


@cocotb.test()
async def test_snoop_round_robin_bound(dut):
    """Core 5 holds 64 lines of slice 0 in S and keeps SNP ready low while 46 CleanInvalid fill
    every request tracker of the slice with a snoop for it. Then 18 more CleanInvalid are sent
    and core 5 takes snoops at random.

    From "Snoop answers": a slice sends its snoops for one core in round robin over groups of
    eight trackers and in round robin within each group, so a snoop reaches the core behind at
    most 8 * ceil(TRACKERS / 8) + 3 others from that slice, counting the router's buffer of four.
    Every snoop of the first 46 was queued before core 5 took anything, so each must leave with
    at most that many snoops ahead of it, and no tracker may send twice before every one of them
    in its own group of eight has left. Each line must be snooped exactly once.
    """
    env, ledger, _ = await start(dut, seed=402)
    slice_index = 0
    target = env.cores[5]
    first = env.trackers - 2
    lines = distinct_sets(env, slice_index, first + 18, first_set=20)
    reads = [target.issue(Op.READ_SHARED, line) for line in lines]
    await finish(env, ledger, reads)

    target.snp_held = True
    cleaners = [env.cores[index] for index in (0, 1, 2)]
    batch = [cleaners[index % 3].issue(Op.CLEAN_INVALID, line)
             for index, line in enumerate(lines[:first])]
    await env.cycles(600)
    assert not ledger.sent_to(5, slice_index), "core 5 took a snoop while its ready was low"
    valid = env.driver._read(env.dut.snp_valid) or 0
    assert valid >> 5 & 1, "no snoop is offered to core 5 after 600 cycles"

    # A REQ credit comes back when a request leaves the port for the slice, which shows
    # when the later requests took trackers.
    late_cores = [env.cores[3], env.cores[6]]
    credits = [core.req_credits for core in late_cores]
    admitted = []

    def watch_credits():
        for position, core in enumerate(late_cores):
            if core.req_credits > credits[position]:
                admitted.append(env.cycle)
            credits[position] = core.req_credits

    opened = env.cycle
    later = [late_cores[index % 2].issue(Op.CLEAN_INVALID, line)
             for index, line in enumerate(lines[first:])]
    env.hooks.append(watch_credits)
    target.ready_probability = 0.6
    target.snp_held = False
    await finish(env, ledger, batch + later)
    env.hooks.remove(watch_credits)

    sent = ledger.sent_to(5, slice_index, opened)
    order = [entry[4] for entry in sent]
    assert sorted(order) == sorted(lines), \
        f"{len(order)} snoops for {len(set(order))} of the {len(lines)} lines"
    handles = [entry[3] for entry in sent]
    repeat = next((position for position, handle in enumerate(handles)
                   if handle in handles[:position]), len(handles))
    ahead = {line: order.index(line) for line in lines[:first]}

    def group(handle):
        return (handle & TRACKER_MASK) // 8

    twice = [(position, line) for position, handle in enumerate(handles)
             if handle in handles[:position]
             for line in lines[:first]
             if ahead[line] > position and group(handles[ahead[line]]) == group(handle)]
    worst = max(ahead, key=ahead.get)
    last_early = sent[ahead[worst]][0]
    overlap = len([cycle for cycle in admitted if cycle < last_early])
    env.report("probe snoops ahead of the last queued one", ahead[worst])
    env.report("probe first tracker to snoop core 5 twice at", repeat)
    env.report("probe later requests admitted before it left", overlap)
    assert overlap >= 4, (f"only {overlap} later requests took a tracker before the last "
                          "early snoop left, so the order was not put to the test")
    bound = 8 * -(-env.trackers // 8) + SNP_BUFFER - 1
    assert ahead[worst] <= bound, \
        f"the snoop for line {worst:#x} waited behind {ahead[worst]} others"
    if twice:
        position, line = twice[0]
        raise AssertionError(f"handle {handles[position]:#x} snooped core 5 twice (position "
                             f"{position}) before line {line:#x} of its own group, queued "
                             "earlier")
    for txn in batch + later:
        assert txn.err == Err.NONE, f"{txn.describe()}: {txn.err.name}"


@cocotb.test()
async def test_held_comps_release_lines_and_credits(dut):
    """Core 4 may use 30 trackers of slice 2 and sends 30 CleanShared of lines in the cache
    while it holds RSP and RDAT ready low for 700 cycles. Core 9 meanwhile reads eight of
    those lines, and core 11 takes four modified lines from core 4, whose snoop answers and
    data must still get their SRSP and WDAT credits back.

    From "Tracker retirement bound" and "Where requests meet": a tracker releases its line
    once its final message is queued, and counts only against its own agent. From "Inbound
    credits": WDAT and SRSP credits return whatever the other channels are doing. Then core 4
    takes its Comps, first after the hold and again in random stretches, and each must come
    exactly once.
    """
    env, ledger, watch = await start(dut, seed=403)
    slice_index = 2
    count = 30
    await env.apb.write(regs.TRACKER_LIMIT, count)
    await env.cycles(regs.CONFIG_DELAY + 4)
    holder = env.cores[4]
    lines = distinct_sets(env, slice_index, 2 * count, first_set=60)
    modified = distinct_sets(env, 3, 4, first_set=30)
    await read_all_once(env, lines)
    await own_modified(env, 4, modified)

    until = [env.cycle + 700]
    hold_ready(env, 4, ("rsp", "rdat"), until)
    cleans = [holder.issue(Op.CLEAN_SHARED, line) for line in lines[:count]]
    await env.cycles(150)
    readers = [env.cores[9].issue(Op.READ_UNIQUE, line) for line in lines[:8]]
    takers = [env.cores[11].issue(Op.READ_UNIQUE, line) for line in modified]
    await env.cycles(500)
    stuck = [txn.describe() for txn in readers + takers if not txn.done.is_set()]
    assert not stuck, f"waiting behind core 4's held Comps: {stuck}"
    assert not any(txn.done.is_set() for txn in cleans), "a Comp reached core 4 with ready low"
    assert holder.srsp_credits == 8 and holder.wdat_credits == 8, \
        f"core 4 holds {holder.srsp_credits} SRSP and {holder.wdat_credits} WDAT credits"

    await finish(env, ledger, cleans + readers + takers)
    stretches = ReadyStretches(env, [4], channels=("rsp",), rate=0.02, low=20, high=150, seed=3)
    holder.ready_probability = 0.5
    again = [holder.issue(Op.CLEAN_SHARED, line) for line in lines[count:]]
    await finish(env, ledger, again)
    env.report("probe Comps held in stretches", watch.stalls)
    for txn in cleans + again:
        assert txn.response == "comp" and txn.err == Err.NONE, f"{txn.describe()}: {txn.err.name}"
    assert stretches.held_cycles > 0


@cocotb.test()
async def test_rdat_beats_back_to_back(dut):
    """Eight cores and the I/O agent read hits and misses of slice 1 with RDAT ready drawn
    at random every cycle, and atomics run beside them.

    From "Outbound valid and ready": a line's two beats go out on consecutive cycles as far
    as ready allows, beat 0 first, with no beat of another line between them, and an atomic's
    single beat is marked last. The ledger fails any cycle with ready high between the beats
    that does not carry beat 1.
    """
    env, ledger, watch = await start(dut, seed=404, ready_probability=0.5)
    slice_index = 1
    lines = distinct_sets(env, slice_index, 48, first_set=100)
    await read_all_once(env, lines[:24])
    txns = []
    for round_index in range(3):
        for core in range(8):
            agent = env.cores[core]
            for line in lines[core::8][:3]:
                if agent.state(line) == Priv.I and not agent.busy(line):
                    op = (Op.READ_ONCE, Op.READ_SHARED)[(core + round_index) % 2]
                    txns.append(agent.issue(op, line))
        words = distinct_sets(env, slice_index, 4, first_set=200 + 4 * round_index)
        txns += [env.io.issue(Op.ATOMIC, line, atomic_op=0, atomic_size=1, operand=round_index + 1)
                 for line in words]
        txns += [env.io.issue(Op.READ_ONCE, line) for line in lines[24 + round_index::3][:4]]
        await env.cycles(120)
        for core in range(8):
            agent = env.cores[core]
            for line in [line for line in agent.lines if not agent.busy(line)]:
                txns.append(agent.evict(line))
    await finish(env, ledger, txns)
    for txn in txns:
        assert txn.err == Err.NONE, f"{txn.describe()}: {txn.err.name}"
    env.report("probe RDAT beats checked", ledger.transfers["rdat"])
    env.report("probe cycles after beat 0 with ready high", ledger.beat_gaps)
    env.report("probe held messages", watch.stalls)
    assert ledger.transfers["rdat"] >= 150
    assert ledger.beat_gaps >= 40, f"ready was high after only {ledger.beat_gaps} first beats"


@cocotb.test()
async def test_hit_latency_beside_busy_receivers(dut):
    """Cores 1 to 15 and the I/O agent keep reading hits from slices 0, 2 and 3, so their RDAT
    ports stay busy, while core 0 reads hits from slice 1, which has no other traffic.

    From "Performance targets": an unloaded read hit takes at most 16 cycles from the cycle
    in which req_valid_i carries it to the first cycle of its data on rdat_valid_o. Only the
    router is shared with the other readers, so the hit in slice 1 still counts as unloaded.
    """
    env, ledger, _ = await start(dut, seed=405, private_capacity=8)
    quiet_slice = 1
    busy_lines = [line for slice_index in (0, 2, 3)
                  for line in distinct_sets(env, slice_index, 24, first_set=120)]
    probe_lines = distinct_sets(env, quiet_slice, 10, first_set=140)
    await read_all_once(env, busy_lines + probe_lines)
    readers = env.cores[1:] + [env.io]

    def keep_busy():
        for agent in readers:
            while agent.outstanding() < 4:
                line = agent.rng.choice(busy_lines)
                if agent.busy(line):
                    break
                agent.issue(Op.READ_ONCE, line)

    env.hooks.append(keep_busy)
    await env.cycles(100)
    samples = []
    for line in probe_lines:
        op = Op.READ_ONCE if len(samples) % 2 else Op.READ_SHARED
        txn = await env.cores[0].request(op, line)
        samples.append(txn.first_beat_cycle - txn.accept_cycle)
        if env.cores[0].state(line) != Priv.I:
            await env.cores[0].wait_evicted(line)
        await env.cycles(env.rng.randint(3, 20))
    busy_beats = ledger.transfers["rdat"]
    env.hooks.remove(keep_busy)
    await env.quiesce()
    env.report("probe hit latency beside busy receivers (worst of 10)", max(samples), "cycles")
    env.report("probe RDAT beats during the samples", busy_beats)
    assert not ledger.problems, "; ".join(ledger.problems[:4])
    assert max(samples) <= HIT_LATENCY_LIMIT, f"read hits took {samples} cycles"


@cocotb.test()
async def test_stash_offers_to_one_stalled_core(dut):
    """The I/O agent stashes 16 lines of slice 3 into core 5, which keeps SNP ready low for 400
    cycles and then takes snoops in random stretches, accepts every offer and holds RDAT ready
    low at random. The I/O agent holds its RSP ready low in stretches too.

    From "WriteStash": the SnpStash does not wait for the I/O agent's Comp, and an accepted
    offer brings two RDAT beats with state E and stash set. Each offer must reach core 5
    exactly once and each Comp and stash delivery must come once. Core 9's reads of other
    lines in the slice must finish during the hold, because the held offers count only
    against core 5's response lines.
    """
    env, ledger, watch = await start(dut, seed=406)
    slice_index = 3
    target = env.cores[5]
    target.stash_accept = 1.0
    lines = distinct_sets(env, slice_index, 16, first_set=30)
    others = distinct_sets(env, slice_index, 6, first_set=80)
    target.snp_held = True
    stashes = [env.io.issue(Op.WRITE_STASH, line, stash_target=5) for line in lines]
    ReadyStretches(env, [16], channels=("rsp",), rate=0.02, low=10, high=60, seed=4)
    await env.cycles(200)
    reads = [env.cores[9].issue(Op.READ_SHARED, line) for line in others]
    await env.cycles(200)
    stuck = [txn.describe() for txn in reads if not txn.done.is_set()]
    assert not stuck, f"core 9's reads waited behind the offers held for core 5: {stuck}"
    target.snp_held = False
    ReadyStretches(env, [5], channels=("snp", "rdat"), rate=0.02, low=10, high=80, seed=5)
    target.ready_probability = 0.7
    await finish(env, ledger, stashes + reads)
    offers = [entry[4] for entry in ledger.sent_to(5, slice_index) if entry[5] == SnpKind.STASH]
    assert sorted(offers) == sorted(lines), \
        f"{len(offers)} SnpStash for {len(set(offers))} of the 16 lines"
    for txn in stashes:
        assert txn.err == Err.NONE, f"{txn.describe()}: {txn.err.name}"
    kept = [line for line in lines if target.state(line) == Priv.E]
    assert len(kept) == len(lines), f"core 5 holds {len(kept)} of the 16 stashed lines in E"
    assert not target.stash_refusals, f"offers answered as late: {target.stash_refusals}"
    env.report("probe held messages", watch.stalls)


@cocotb.test()
async def test_response_line_cap_with_atomics(dut):
    """Core 3 holds RDAT ready low and sends 14 AtomicAdd to lines of slice 0. Its RSP ready
    stays high, so every admitted atomic gets its DBIDResp, sends its operand and queues its
    single RDAT beat.

    From "Slice configuration": an atomic takes one of the agent's 8 response lines until its
    beat leaves the response queue. The agent's output FIFO in the router holds 6 beats and
    takes a line only with 2 places free, so it holds at most 5 one-beat answers, and at most
    13 atomics of an agent that stops taking RDAT are admitted by one slice. No more than 13
    DBIDResps may reach core 3 during the hold, and every atomic must finish with its old
    value once it ends.
    """
    env, ledger, _ = await start(dut, seed=407)
    lines = distinct_sets(env, 0, 14, first_set=150)
    core = env.cores[3]
    admitted = []

    def hear(agent, channel, fields):
        if channel == "rsp" and fields["kind"] == RspKind.DBID_RESP:
            admitted.append(env.cycle)

    core.listeners.append(hear)
    until = [env.cycle + 10_000_000]
    hold_ready(env, 3, ("rdat",), until)
    atomics = [core.issue(Op.ATOMIC, line, atomic_op=0, atomic_size=1, operand=index + 1)
               for index, line in enumerate(lines)]
    await env.cycles(500)
    held = len(admitted)
    env.report("probe atomics admitted with RDAT held", held)
    until[0] = env.cycle
    await finish(env, ledger, atomics)
    for txn in atomics:
        assert txn.err == Err.NONE and txn.response == "atomic", f"{txn.describe()}: {txn.err.name}"

    # A line is granted into the output FIFO only with two places free, so one-beat answers
    # fill all places but one
    response_lines = 8
    fifo_beats = 6
    most_admitted = response_lines + fifo_beats - 1
    assert held <= most_admitted, (f"{held} atomics of core 3 were admitted by slice 0 with RDAT "
                                   f"held, at most {most_admitted} allowed")
    assert held >= response_lines, f"only {held} atomics admitted, fewer than the 8 response lines"
