"""Probes of the router's RDAT grants from the agent ports."""

import cocotb

from tb.messages import NUM_AGENTS, Err, Op
from test_probe_coherence import read_all_once
from test_probe_outbound import HIT_LATENCY_LIMIT, distinct_sets, hold_ready, start

# Reads each agent keeps in flight in the contention tests
DEPTH = 4
# Cycles of an RDAT frame
FRAME = 2
# Line reads per cycle per slice on hits from every agent
READ_RATE = 0.45


def contention_bound(env):
    """Cycles from port accept to the last beat of a read hit under all-to-all contention."""
    pipeline_wait = 5 * env.trackers
    shared_ports = 6 * env.trackers
    router_wait = DEPTH * NUM_AGENTS * FRAME
    return HIT_LATENCY_LIMIT + pipeline_wait + shared_ports + router_wait + 1


class AllToAll:
    """Every agent in a list keeps DEPTH ReadOnce hits in flight, stepping through the slices,
    each on lines of its own."""

    def __init__(self, env, agents, per_slice=6, first_set=0):
        self.env = env
        self.agents = list(agents)
        self.lines = {}
        self.next_slice = {}
        for position, agent in enumerate(self.agents):
            self.next_slice[agent.index] = agent.index % env.num_slices
            for slice_index in range(env.num_slices):
                self.lines[agent.index, slice_index] = distinct_sets(
                    env, slice_index, per_slice, first_set=first_set + position * per_slice)
        self.txns = []
        self.running = False

    def all_lines(self):
        return [line for lines in self.lines.values() for line in lines]

    def tick(self):
        if not self.running:
            return
        for agent in self.agents:
            while agent.outstanding() < DEPTH:
                slice_index = self.next_slice[agent.index]
                free = [line for line in self.lines[agent.index, slice_index]
                        if not agent.busy(line)]
                if not free:
                    break
                self.txns.append(agent.issue(Op.READ_ONCE, agent.rng.choice(free)))
                self.next_slice[agent.index] = (slice_index + 1) % self.env.num_slices

    def start(self):
        self.running = True
        self.env.hooks.append(self.tick)

    def stop(self):
        self.running = False
        self.env.hooks.remove(self.tick)

    def waits(self, agents=None):
        chosen = None if agents is None else {agent.index for agent in agents}
        return [(txn.done_cycle - txn.accept_cycle, txn) for txn in self.txns
                if txn.done_cycle is not None and (chosen is None or txn.agent in chosen)]


async def warm(env, lines):
    """Bring every line into the cache, in batches the I/O agent's transaction IDs allow."""
    for first in range(0, len(lines), 128):
        await read_all_once(env, lines[first:first + 128])


def switched_reads(env, agents, lines):
    """Keep two ReadOnce hits on the lines in flight from each agent while the flag is set.
    Returns the flag and the hook, which the test removes when it is done."""
    streaming = [False]

    def stream():
        if not streaming[0]:
            return
        for agent in agents:
            if agent.outstanding() < 2:
                free = [line for line in lines if not agent.busy(line)]
                agent.issue(Op.READ_ONCE, agent.rng.choice(free))

    env.hooks.append(stream)
    return streaming, stream


def check_beats(env, ledger, txns):
    """Each read has both beats from its own line's slice, with no error."""
    for txn in txns:
        assert txn.err == Err.NONE, f"{txn.describe()}: {txn.err.name}"
        assert sorted(txn.beats) == [0, 1], f"{txn.describe()}: beats {sorted(txn.beats)}"
        assert txn.rsp_slice == env.model.map.slice_of(txn.line), \
            f"{txn.describe()}: data from slice {txn.rsp_slice}"
    assert not ledger.problems, "; ".join(ledger.problems[:4])


@cocotb.test()
async def test_rdat_no_starvation_all_to_all(dut):
    """All 17 agents keep four ReadOnce hits in flight, each stepping through every slice in
    turn, for 1,500 cycles, so every slice has lines queued for many agents and every agent
    has lines queued in many slices.

    The bound on accept to last beat is the sum of these terms:

    * 16 cycles for the unloaded hit ("Performance targets");
    * Q = 5 * TRACKERS for the pipeline and P = 6 * TRACKERS for the slice's shared ports
      ("Tracker retirement bound");
    * the router's RDAT wait. The interface states no order at an agent's RDAT port, so we
      take the allocator of the microarchitecture, whose top diagonal moves on by one every
      two-cycle frame: the pair of slice and agent comes first once every 17 frames, and the
      agent has at most three other lines in that slice ahead of ours, so 4 * 17 * 2 cycles;
    * one cycle for beat 1.

    With 48 trackers that is 681 cycles. Reads use lines of their own agent only, so no read
    waits for another agent's lock, and with 17 * 4 reads in flight no slice reaches its
    tracker limit. Every read must finish inside the bound and the scoreboard checks its
    data. The reads that end in the last 1,200 cycles must also reach the 0.45 line reads per
    cycle per slice of "Performance targets", because frames left idle would lower it.
    """
    env, ledger, _ = await start(dut, seed=501, private_capacity=8)
    load = AllToAll(env, env.agents)
    await warm(env, load.all_lines())
    load.start()
    await env.cycles(300)
    window = (env.cycle, env.cycle + 1200)
    await env.until(window[1])
    load.stop()
    for txn in load.txns:
        await txn.done.wait()
    await env.quiesce()
    env.scoreboard.check_quiet()

    bound = contention_bound(env)
    waits = load.waits()
    worst, slowest = max(waits, key=lambda pair: pair[0])
    beats = [txn.first_beat_cycle - txn.accept_cycle for _, txn in waits]
    in_window = [txn for _, txn in waits if window[0] <= txn.done_cycle < window[1]]
    rate = len(in_window) / (window[1] - window[0]) / env.num_slices
    env.report("probe RDAT line reads per cycle per slice, all to all", round(rate, 3))
    env.report("probe RDAT reads under all-to-all contention", len(waits))
    env.report("probe RDAT worst wait, accept to last beat", worst, "cycles")
    env.report("probe RDAT mean wait to first beat", round(sum(beats) / len(beats), 1), "cycles")
    check_beats(env, ledger, load.txns)
    assert len(waits) >= 17 * 20, f"only {len(waits)} reads finished"
    assert worst <= bound, f"{slowest.describe()} took {worst} cycles, bound {bound}"
    assert rate >= READ_RATE, f"{rate:.3f} line reads per cycle per slice"


@cocotb.test()
async def test_rdat_bursts_at_every_phase(dut):
    """Sixteen rounds of short bursts. In round r a group of agents, a different one each
    round, issues one to three reads to lines of every slice in the cycle base + r, where
    base is a multiple of 16, so each round's first lines turn pending one cycle later in
    the frame than the last round's. In odd rounds cores 12 to 15 stream reads of slice 3
    beside the burst, and the burst agents take RDAT with ready drawn at random in rounds
    that are multiples of three. Each round drains before the next begins.

    From "Outbound valid and ready": a line's two beats go out beat 0 first on consecutive
    cycles as far as ready allows, with no other line's beat between them. Every beat must
    arrive exactly once at the agent that asked for it (the agent checks the transaction ID,
    beat number and order, the scoreboard the data), carry its line's slice, and the number
    of RDAT transfers must be twice the number of reads.
    """
    env, ledger, _ = await start(dut, seed=502, private_capacity=8)
    per_slice = 3
    lines = {slice_index: distinct_sets(env, slice_index, per_slice * NUM_AGENTS, first_set=8)
             for slice_index in range(env.num_slices)}
    background = [env.cores[index] for index in range(12, 16)]
    stream_lines = distinct_sets(env, 3, 8, first_set=200)
    await warm(env, [line for group in lines.values() for line in group] + stream_lines)
    streaming, stream = switched_reads(env, background, stream_lines)
    reads = []
    beats_before = ledger.transfers["rdat"]
    reads_before = sum(agent.completed for agent in env.agents)
    for round_index in range(16):
        group = [agent for agent in env.agents[:12] + [env.io]
                 if (agent.index + round_index) % 3 != 0]
        streaming[0] = round_index % 2 == 1
        base = -(-env.cycle // 16) * 16 + 16
        await env.until(base + round_index)
        for agent in group:
            agent.ready_probability = 0.6 if round_index % 3 == 0 else 1.0
            count = 1 + (agent.index + round_index) % 3
            for offset in range(count):
                slice_index = (agent.index + round_index + offset) % env.num_slices
                pool = lines[slice_index][agent.index * per_slice:(agent.index + 1) * per_slice]
                line = pool[(round_index + offset) % per_slice]
                reads.append(agent.issue(Op.READ_ONCE, line))
        await env.cycles(40)
        streaming[0] = False
        for txn in reads:
            await txn.done.wait()
        await env.quiesce()
    env.hooks.remove(stream)
    for agent in env.agents:
        agent.ready_probability = 1.0
    env.scoreboard.check_quiet()
    check_beats(env, ledger, reads)
    beats = ledger.transfers["rdat"] - beats_before
    finished = sum(agent.completed for agent in env.agents) - reads_before
    env.report("probe RDAT burst reads", len(reads))
    env.report("probe RDAT reads streamed beside them", finished - len(reads))
    assert finished > len(reads), "no read was streamed beside the bursts"
    assert beats == 2 * finished, f"{beats} RDAT beats for {finished} reads"


@cocotb.test()
async def test_hit_latency_at_every_phase(dut):
    """Core 0 reads hits of slice 1, started at each of eight consecutive cycles, in four
    settings: everything else idle, the other agents streaming from slices 0, 2 and 3, one
    line of slice 1 for core 2 sent alongside (slice busy), and one line of slice 2 for core 0
    sent alongside (agent busy).

    From "Performance targets": a hit whose slice and agent are idle at the router takes at
    most 16 cycles from accept to the first beat, whatever the other slices and agents do and
    wherever its line turns pending in a frame. When one other line needs the same slice or
    agent, ours may also wait for that line's two beats and for one frame of two cycles, and
    in the slice-busy case for one request ahead of it at the slice's input (one cycle) and a
    bank conflict (at most 4 cycles, "Tracker retirement bound"), so the bounds are 20 and 25.
    """
    env, ledger, _ = await start(dut, seed=503, private_capacity=8)
    probe_lines = distinct_sets(env, 1, 32, first_set=40)
    rival_slice = distinct_sets(env, 1, 32, first_set=100)
    rival_agent = distinct_sets(env, 2, 32, first_set=100)
    busy_lines = [line for slice_index in (0, 2, 3)
                  for line in distinct_sets(env, slice_index, 24, first_set=160)]
    await warm(env, probe_lines + rival_slice + rival_agent + busy_lines)
    readers = env.cores[1:] + [env.io]
    streaming = [False]

    def keep_busy():
        if not streaming[0]:
            return
        for agent in readers:
            while agent.outstanding() < 4:
                line = agent.rng.choice(busy_lines)
                if agent.busy(line):
                    break
                agent.issue(Op.READ_ONCE, line)

    env.hooks.append(keep_busy)
    settings = (("idle", HIT_LATENCY_LIMIT), ("others streaming", HIT_LATENCY_LIMIT),
                ("slice busy", HIT_LATENCY_LIMIT + 9), ("agent busy", HIT_LATENCY_LIMIT + 4))
    results = {}
    position = 0
    for name, limit in settings:
        streaming[0] = name == "others streaming"
        samples = []
        for phase in range(8):
            await env.cycles(30)
            base = -(-env.cycle // 16) * 16 + 16
            await env.until(base + phase)
            rival = None
            if name == "slice busy":
                rival = env.cores[2].issue(Op.READ_ONCE, rival_slice[position])
            elif name == "agent busy":
                rival = env.cores[0].issue(Op.READ_ONCE, rival_agent[position])
            probe = env.cores[0].issue(Op.READ_ONCE, probe_lines[position])
            position += 1
            await probe.done.wait()
            if rival is not None:
                await rival.done.wait()
            samples.append(probe.first_beat_cycle - probe.accept_cycle)
        results[name] = (samples, limit)
        streaming[0] = False
        await env.quiesce()
    env.hooks.remove(keep_busy)
    for name, (samples, _) in results.items():
        env.report(f"probe hit latency by phase, {name}", " ".join(map(str, samples)), "cycles")
    assert not ledger.problems, "; ".join(ledger.problems[:4])
    over = {name: samples for name, (samples, limit) in results.items() if max(samples) > limit}
    assert not over, f"hit latencies over their bounds: {over}"


@cocotb.test()
async def test_stalled_agent_blocks_no_one(dut):
    """Core 3 keeps RDAT ready low for 1,500 cycles while it keeps four reads of every slice
    in flight, so its lines fill the router's output FIFO and wait in every slice. The other
    16 agents run the all-to-all load of the starvation test meanwhile.

    From "Outbound valid and ready" an agent may hold ready low as long as it likes, and from
    "Ordering" and "Slice configuration" its stalled lines count against its own response
    lines only. Every read of the other agents must finish within the starvation test's
    bound, and core 3 must take no beat during the hold and get all its data afterwards.
    """
    env, ledger, watch = await start(dut, seed=504, private_capacity=8)
    stalled = env.cores[3]
    others = [agent for agent in env.agents if agent is not stalled]
    load = AllToAll(env, others)
    own = {slice_index: distinct_sets(env, slice_index, 4, first_set=240)
           for slice_index in range(env.num_slices)}
    await warm(env, load.all_lines() + [line for group in own.values()
                                                  for line in group])
    until = [env.cycle + 1_000_000]
    hold_ready(env, stalled.index, ("rdat",), until)
    held = [stalled.issue(Op.READ_ONCE, line) for group in own.values() for line in group]
    load.start()
    await env.cycles(1500)
    load.stop()
    for txn in load.txns:
        await txn.done.wait()
    taken = [txn.describe() for txn in held if txn.first_beat_cycle is not None]
    until[0] = env.cycle
    for txn in held:
        await txn.done.wait()
    await env.quiesce()
    env.scoreboard.check_quiet()

    bound = contention_bound(env)
    waits = load.waits()
    worst, slowest = max(waits, key=lambda pair: pair[0])
    env.report("probe RDAT reads beside a stalled agent", len(waits))
    env.report("probe RDAT worst wait beside a stalled agent", worst, "cycles")
    env.report("probe RDAT held against ready low", watch.stalls)
    assert not taken, f"core 3 took data with ready low: {taken[:3]}"
    check_beats(env, ledger, load.txns + held)
    assert len(waits) >= 16 * 20, f"only {len(waits)} reads finished"
    assert worst <= bound, f"{slowest.describe()} took {worst} cycles, bound {bound}"


@cocotb.test()
async def test_line_waits_for_a_full_output_fifo(dut):
    """Core 3 holds RDAT ready low and reads one line from each of slices 0, 1 and 2, which
    fill its output FIFO. Once nothing else is pending for core 3, a fourth read from slice 3
    is sent at base + r, so its line turns pending at each cycle of a frame across eight
    rounds, and ready rises again at a cycle that also moves by one each round. Odd rounds
    keep cores 8 to 15 reading slice 3 so the slice has other work.

    From "Slice configuration": the FIFO holds 6 beats and takes a line only while 2 places
    are free, so it holds at most three lines, and the fourth must wait in its slice until
    core 3 takes data. Each of the four lines must then arrive whole, beat 0 first and back
    to back, with no beat lost or repeated; a line granted into a full FIFO would lose beats
    and leave its read unfinished.
    """
    env, ledger, watch = await start(dut, seed=505, private_capacity=8)
    core = env.cores[3]
    rounds = 8
    first = {slice_index: distinct_sets(env, slice_index, rounds, first_set=60)
             for slice_index in range(3)}
    fourth = distinct_sets(env, 3, rounds, first_set=60)
    busy_lines = distinct_sets(env, 3, 16, first_set=120)
    await warm(env, [line for group in first.values() for line in group] + fourth + busy_lines)
    readers = env.cores[8:]
    streaming, keep_busy = switched_reads(env, readers, busy_lines)
    until = [0]
    hold_ready(env, core.index, ("rdat",), until)
    taken = []

    def hear(agent, channel, fields):
        if channel == "rdat":
            taken.append(env.cycle)

    core.listeners.append(hear)
    reads = []
    for round_index in range(rounds):
        until[0] = env.cycle + 1_000_000
        streaming[0] = round_index % 2 == 1
        held = [core.issue(Op.READ_ONCE, first[slice_index][round_index])
                for slice_index in range(3)]
        await env.cycles(60)
        base = -(-env.cycle // 16) * 16 + 16
        await env.until(base + round_index)
        late = core.issue(Op.READ_ONCE, fourth[round_index])
        await env.cycles(60 + round_index)
        assert not taken, f"core 3 took RDAT with ready low in cycles {taken[:4]}"
        until[0] = env.cycle
        for txn in held + [late]:
            await txn.done.wait()
        streaming[0] = False
        await env.quiesce()
        assert len(taken) == 8, f"round {round_index}: {len(taken)} RDAT beats for four lines"
        taken.clear()
        reads += held + [late]
    env.hooks.remove(keep_busy)
    env.scoreboard.check_quiet()
    check_beats(env, ledger, reads)
    env.report("probe RDAT beats held against a full FIFO", watch.stalls)
