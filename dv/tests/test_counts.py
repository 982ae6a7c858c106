"""Class counts, windows, thresholds, alarms, core interrupts and the swap register."""

import cocotb

from tb import regs
from tb.counts import COUNT_MAX
from tb.env import setup
from tb.messages import Op, Tier
from tb.traffic import ConcurrentCore, run_concurrent

IO = 16


class RandomTierSource:
    """A set whose 16 ways are held by cores 8 to 15, so a ReadOnce miss of any other agent takes
    the random tier. After each miss a holder reads the new line, which keeps every way held and
    shielded.
    """

    def __init__(self, env, slice_index=0, set_index=20):
        self.env = env
        self.lines = env.lines_in_set(slice_index, set_index, 400)
        self.used = 0
        self.holder = 0
        self.last_txn = None

    def _line(self):
        line = self.lines[self.used]
        self.used += 1
        return line

    def _next_holder(self):
        self.holder = (self.holder + 1) % 8
        return 8 + self.holder

    async def fill(self):
        for _ in range(16):
            await self.env.run(self._next_holder(), Op.READ_SHARED, self._line(), 0)

    async def event(self, agent=IO, cls=1):
        """One random-tier, cross-core eviction caused by agent in class cls."""
        line = self._line()
        txn = await self.env.run(agent, Op.READ_ONCE, line, cls)
        self.last_txn = txn
        victim = txn.expected.victim
        assert victim is not None and victim.tier == Tier.RANDOM, \
            f"the model chose {victim} instead of the random tier"
        await self.env.run(self._next_holder(), Op.READ_SHARED, line, 0)
        return victim


async def secure_source(env, **place):
    await env.set_all_modes(secure=True)
    env.counts.enable()
    source = RandomTierSource(env, **place)
    await source.fill()
    return source


async def read_class(env, cls):
    random_count = await env.apb.read(regs.per_class(regs.RAND_COUNT, cls))
    cross_count = await env.apb.read(regs.per_class(regs.XCORE_COUNT, cls))
    return random_count, cross_count


def irq_pins(env):
    return int(env.dut.irq_core.value)


@cocotb.test()
async def test_event_counts_and_attribution(dut):
    env = await setup(dut, ordered=True, seed=31)
    source = await secure_source(env)
    receivers = [0] * 17
    for index in range(6):
        agent = IO if index % 2 else 0
        victim = await source.event(agent, cls=3)
        for core in range(16):
            if victim.core_valid >> core & 1 and core != agent:
                receivers[core] += 1
    assert await read_class(env, 3) == (6, 6)
    assert await env.apb.read(regs.per_agent(regs.CAUSED_COUNT, 0)) == 3
    assert await env.apb.read(regs.per_agent(regs.CAUSED_COUNT, IO)) == 3
    for core in range(17):
        got = await env.apb.read(regs.per_agent(regs.RECEIVED_COUNT, core))
        assert got == receivers[core], f"core {core} received {got}, expected {receivers[core]}"

    # the same evictions in DRRIP mode are cross-core but never random-tier
    await env.set_all_modes(secure=False)
    for _ in range(3):
        line = source._line()
        txn = await env.run(IO, Op.READ_ONCE, line, 4)
        assert txn.expected.victim.cross_core
        await env.run(source._next_holder(), Op.READ_SHARED, line, 0)
    assert await read_class(env, 4) == (0, 3)


@cocotb.test()
async def test_thresholds_zero_one_and_max(dut):
    env = await setup(dut, ordered=True, seed=32)
    source = await secure_source(env)
    counts = env.counts
    await counts.write(regs.IO_IRQ_CORE, 5)
    await counts.write(regs.IRQ_ENABLE, (1 << 5) | (1 << 2))
    await counts.write(regs.per_class(regs.XCORE_THRESH, 1), 1)

    # threshold 0 never fires, threshold 1 fires on the first event
    await source.event(IO, 1)
    assert await env.apb.read(regs.RAND_ALARM) == 0
    assert await env.apb.read(regs.XCORE_ALARM) == 1 << 1
    assert (await env.apb.read(regs.IRQ_STATUS)) & 0xFFFF == 1 << 5
    await env.cycles(2)
    assert irq_pins(env) == 1 << 5, f"irq_core_o {irq_pins(env):#06x}"

    # the pin follows the enable while the status bit stays
    await counts.write(regs.IRQ_ENABLE, 1 << 2)
    await env.cycles(2)
    assert irq_pins(env) == 0
    assert (await env.apb.read(regs.IRQ_STATUS)) & 0xFFFF == 1 << 5
    await counts.write(regs.IRQ_ENABLE, (1 << 5) | (1 << 2))
    await env.cycles(2)
    assert irq_pins(env) == 1 << 5

    # a count at or above its threshold does not cross again
    await counts.write(regs.IRQ_STATUS, 0xFFFF)
    await counts.write(regs.XCORE_ALARM, 0xFFFF)
    await env.cycles(2)
    assert irq_pins(env) == 0
    await source.event(IO, 1)
    assert await env.apb.read(regs.XCORE_ALARM) == 0
    assert (await env.apb.read(regs.IRQ_STATUS)) & 0xFFFF == 0

    # a plain write below the threshold rearms it, and never crosses by itself
    await counts.write(regs.per_class(regs.XCORE_COUNT, 1), 0)
    await source.event(2, 1)
    assert await env.apb.read(regs.XCORE_ALARM) == 1 << 1
    assert (await env.apb.read(regs.IRQ_STATUS)) & 0xFFFF == 1 << 2
    await counts.write(regs.XCORE_ALARM, 0xFFFF)
    await counts.write(regs.IRQ_STATUS, 0xFFFF)
    await counts.write(regs.per_class(regs.XCORE_THRESH, 6), 10)
    await counts.write(regs.per_class(regs.XCORE_COUNT, 6), 40)
    await counts.write(regs.per_class(regs.RAND_THRESH, 6), 3)
    await counts.write(regs.per_class(regs.RAND_COUNT, 6), 2)
    await counts.write(regs.per_class(regs.RAND_THRESH, 6), 1)
    assert await env.apb.read(regs.XCORE_ALARM) == 0
    assert await env.apb.read(regs.RAND_ALARM) == 0

    # threshold 2^32 - 1 is reached once, then the count saturates there
    await counts.write(regs.per_class(regs.RAND_THRESH, 2), COUNT_MAX)
    await counts.write(regs.per_class(regs.RAND_COUNT, 2), COUNT_MAX - 1)
    await source.event(3, 2)
    assert await env.apb.read(regs.per_class(regs.RAND_COUNT, 2)) == COUNT_MAX
    assert await env.apb.read(regs.RAND_ALARM) == 1 << 2
    await counts.write(regs.RAND_ALARM, 1 << 2)
    await source.event(3, 2)
    assert await env.apb.read(regs.per_class(regs.RAND_COUNT, 2)) == COUNT_MAX
    assert await env.apb.read(regs.RAND_ALARM) == 0

    # the agent counts wrap instead
    await counts.write(regs.per_agent(regs.CAUSED_COUNT, 4), COUNT_MAX)
    victim = await source.event(4, 2)
    assert await env.apb.read(regs.per_agent(regs.CAUSED_COUNT, 4)) == 0
    holder = next(core for core in range(16) if victim.core_valid >> core & 1)
    await counts.write(regs.per_agent(regs.RECEIVED_COUNT, holder), COUNT_MAX)
    await counts.write(regs.per_agent(regs.RECEIVED_COUNT, IO), 123)
    assert await env.apb.read(regs.per_agent(regs.RECEIVED_COUNT, IO)) == 123


@cocotb.test()
async def test_window_of_one_cycle(dut):
    """With RegWindowLength 0 every cycle is the last of its window, so every crossing closes one."""
    env = await setup(dut, ordered=True, seed=33)
    source = await secure_source(env)
    # the model cannot place events in one-cycle windows, so this test checks its own values
    env.counts.enabled = False
    await env.apb.write(regs.per_class(regs.XCORE_THRESH, 1), 1)
    await env.apb.write(regs.per_class(regs.RAND_THRESH, 1), 1)
    await env.apb.write(regs.per_class(regs.XCORE_THRESH, 2), 2)
    await env.apb.write(regs.WINDOW_LENGTH, 0)

    first = await env.apb.read(regs.WINDOW_SEQ)
    first_cycle = env.cycle
    await env.cycles(37)
    second = await env.apb.read(regs.WINDOW_SEQ)
    elapsed = env.cycle - first_cycle
    assert (second - first) & COUNT_MAX == elapsed, \
        f"RegWindowSeq moved {second - first} in {elapsed} cycles of one-cycle windows"

    for round_index in range(4):
        await source.event(IO if round_index % 2 else 7, 1)
        assert await env.apb.read(regs.RAND_ALARM) == 1 << 1, f"round {round_index}"
        assert await env.apb.read(regs.XCORE_ALARM) == 1 << 1, f"round {round_index}"
        assert await read_class(env, 1) == (0, 0)
        await env.apb.write(regs.RAND_ALARM, 0xFFFF)
        await env.apb.write(regs.XCORE_ALARM, 0xFFFF)
    # one event at a time never brings a count to 2 within one cycle
    for _ in range(3):
        await source.event(IO, 2)
    assert await env.apb.read(regs.XCORE_ALARM) == 0
    status = (await env.apb.read(regs.IRQ_STATUS)) & 0xFFFF
    assert status == (1 << 7) | (1 << 0), f"RegIrqStatus {status:#06x}"


@cocotb.test()
async def test_window_closes_on_crossing(dut):
    """Sweep a miss across every phase of a 48-cycle window; the crossing is never lost."""
    env = await setup(dut, ordered=True, seed=34)
    source = await secure_source(env)
    env.counts.enabled = False
    length = 48
    await env.apb.write(regs.per_class(regs.XCORE_THRESH, 1), 1)
    lost = []
    decided = 0
    for phase in range(length):
        await env.apb.write(regs.WINDOW_LENGTH, length - 1)
        start = env.cycle
        await env.cycles(phase)
        seq_before = await env.apb.read(regs.WINDOW_SEQ)
        victim = await source.event(IO, 1)
        if not (await env.apb.read(regs.XCORE_ALARM)) >> 1 & 1:
            lost.append(phase)
        seq_after = await env.apb.read(regs.WINDOW_SEQ)
        count = await env.apb.read(regs.per_class(regs.XCORE_COUNT, 1))
        read_cycle = env.cycle
        seq_last = await env.apb.read(regs.WINDOW_SEQ)
        if seq_before == seq_last:
            assert count == 1, f"phase {phase}: no window closed, count {count}"
        assert count <= 1, f"phase {phase}: count {count} after one event"

        # the update lies between the request's acceptance and two cycles after the victim's
        # first snoop; the windows' last cycles are start + 48 k
        txn = source.last_txn
        snoop = min(cycle for cycle, _, line, _, _ in env.counts.observer.snoops
                    if line == victim.line and cycle >= txn.issue_cycle)
        ends = [start + length * k for k in range(1, 40)]
        if any(snoop + 2 + 1 <= end <= read_cycle - 2 for end in ends):
            decided += 1
            assert count == 0, f"phase {phase}: the window closed after the update, count {count}"
        elif not any(txn.accept_cycle - 2 <= end <= read_cycle + 1 for end in ends):
            decided += 1
            assert count == 1, f"phase {phase}: no window closed around the update, count {count}"
        await env.apb.write(regs.XCORE_ALARM, 0xFFFF)
        assert seq_after >= seq_before and env.cycle > start
    assert not lost, f"crossings lost at window phases {lost}"
    env.report("window phases whose count the event timing decides", decided)
    assert decided >= length // 2


@cocotb.test()
async def test_window_length_write_mid_window(dut):
    env = await setup(dut, ordered=True, seed=35)
    source = await secure_source(env)
    for _ in range(3):
        await source.event(IO, 5)
    assert await read_class(env, 5) == (3, 3)
    assert await env.apb.read(regs.WINDOW_SEQ) == 0
    assert await env.apb.read(regs.WINDOW_LENGTH) == COUNT_MAX

    env.counts.enabled = False
    await env.apb.write(regs.WINDOW_LENGTH, 999)
    written = env.cycle
    assert await read_class(env, 5) == (0, 0)
    assert await env.apb.read(regs.WINDOW_LENGTH) == 999
    for target in (50, 700, 1500, 2600, 5100):
        await env.until(written + target)
        seq = await env.apb.read(regs.WINDOW_SEQ)
        expected = 1 + (env.cycle - written - 1) // 1000
        assert seq == expected, f"{env.cycle - written} cycles after the write: RegWindowSeq " \
                                f"{seq}, expected {expected}"
    await env.apb.write(regs.WINDOW_LENGTH, COUNT_MAX)
    await source.event(IO, 5)
    assert await read_class(env, 5) == (1, 1)


def background_traffic(env, count=30):
    """All sixteen cores thrash one set per slice in class 1, secure mode with every line shielded."""
    lines = []
    for slice_index in range(env.num_slices):
        lines += env.lines_in_set(slice_index, 90, 40)
    streams = [ConcurrentCore(env, core, lines, count, depth=4, cls=1,
                              mix=dict(read_unique=0.3, evict=0.1)) for core in range(16)]
    return streams


@cocotb.test()
async def test_concurrent_counts(dut):
    """The counts of concurrent secure traffic, checked at every quiet point by the scoreboard."""
    env = await setup(dut, seed=38, private_capacity=10)
    await env.set_all_modes(secure=True)
    await run_concurrent(env, background_traffic(env))
    cross = len(observed_cross(env, 1))
    env.report("cross-core evictions in concurrent secure traffic", cross)
    assert cross > 20 and env.counts.checked_reads > 0


def observed_cross(env, cls):
    events, problems = env.counts.observer.events()
    assert not problems, problems[:3]
    return [event for event in events if event.cls == cls
            and event.core_valid & ~(1 << event.agent if event.agent < 16 else 0)]


@cocotb.test()
async def test_swap_during_events(dut):
    """Swaps back to back while evictions land: every event is in a read-back or a written value."""
    env = await setup(dut, seed=36, private_capacity=10)
    await env.set_all_modes(secure=True)
    # the test writes the counts under traffic and checks them itself
    env.counts.enabled = False
    await env.apb.write(regs.per_class(regs.XCORE_THRESH, 1), 100_000)
    streams = background_traffic(env)
    tasks = [cocotb.start_soon(stream.run()) for stream in streams]
    saved = {0: [], 1: []}
    written = {0: [0], 1: [0]}
    value = 1000
    swaps = 0
    while not all(task.done() for task in tasks):
        for counter in (0, 1):
            await env.apb.write(regs.SWAP_SELECT, (counter << 4) | 1)
            await env.apb.write(regs.SWAP_DATA, value)
            saved[counter].append(await env.apb.read(regs.SWAP_DATA))
            written[counter].append(value)
            value += 1000
            swaps += 1
    await env.quiesce()
    final = [await env.apb.read(regs.per_class(regs.RAND_COUNT, 1)),
             await env.apb.read(regs.per_class(regs.XCORE_COUNT, 1))]
    cross = len(observed_cross(env, 1))
    gained = []
    for counter in (0, 1):
        total = sum(old - new for old, new in zip(saved[counter], written[counter]))
        gained.append(total + final[counter] - written[counter][-1])
    # with every quota at 16 each cross-core victim is also a random-tier victim
    assert gained == [cross, cross], f"swaps account for {gained[0]} random-tier and " \
                                     f"{gained[1]} cross-core events, the ports showed {cross}"
    assert await env.apb.read(regs.XCORE_ALARM) == 0, "a swap above the threshold crossed it"
    env.report("swaps during evictions", swaps)
    env.report("cross-core evictions during the swaps", cross)
    assert cross > 20, "too few evictions to test the swap"


@cocotb.test()
async def test_plain_write_during_events(dut):
    """A plain write drops the events of its own cycle and keeps the later ones."""
    env = await setup(dut, seed=37, private_capacity=10)
    await env.set_all_modes(secure=True)
    # the test writes the counts under traffic and checks them itself
    env.counts.enabled = False
    # The threshold sits above every count the traffic can reach before the write and below the
    # written value, so only the write could take the count across it.
    threshold = 1000
    await env.apb.write(regs.per_class(regs.XCORE_THRESH, 1), threshold)
    streams = background_traffic(env)
    tasks = [cocotb.start_soon(stream.run()) for stream in streams]
    await env.cycles(600)
    target = regs.per_class(regs.XCORE_COUNT, 1)
    caused = regs.per_agent(regs.CAUSED_COUNT, 3)
    await env.apb.write(target, 5000)
    write_cycle = env.cycle
    await env.apb.write(caused, 7000)
    caused_cycle = env.cycle
    for task in tasks:
        await task
    await env.quiesce()
    slack = 16
    events = observed_cross(env, 1)
    after = [event for event in events if event.earliest > write_cycle + slack]
    unsure = [event for event in events if event.earliest <= write_cycle + slack
              and event.latest >= write_cycle - slack]
    value = await env.apb.read(target)
    assert 5000 + len(after) <= value <= 5000 + len(after) + len(unsure), \
        f"count {value} after writing 5000: {len(after)} events came later, {len(unsure)} near"
    mine = [event for event in events if event.agent == 3]
    after = [event for event in mine if event.earliest > caused_cycle + slack]
    unsure = [event for event in mine if event.earliest <= caused_cycle + slack
              and event.latest >= caused_cycle - slack]
    value = await env.apb.read(caused)
    assert 7000 + len(after) <= value <= 7000 + len(after) + len(unsure), \
        f"caused count {value} after writing 7000"
    before = [event for event in events if event.earliest <= write_cycle + slack]
    assert len(before) < threshold, \
        f"{len(before)} events may have come before the write, enough to cross {threshold}"
    assert not (await env.apb.read(regs.XCORE_ALARM)) >> 1 & 1, \
        "a write above the threshold caused a crossing"
    env.report("cross-core evictions around the plain write", len(events))


@cocotb.test()
async def test_counts_cleared_by_reset(dut):
    env = await setup(dut, ordered=True, seed=39)
    source = await secure_source(env)
    await env.counts.write(regs.per_class(regs.XCORE_THRESH, 1), 1)
    await env.counts.write(regs.IRQ_ENABLE, 1 << 4)
    await source.event(4, 1)
    await env.cycles(2)
    assert irq_pins(env) == 1 << 4
    await env.apb.write(regs.WINDOW_LENGTH, 500)
    await env.reset()
    await env.wait_credits()
    expected = [(regs.per_class(regs.RAND_COUNT, 1), 0), (regs.per_class(regs.XCORE_COUNT, 1), 0),
                (regs.per_class(regs.XCORE_THRESH, 1), 0), (regs.per_agent(regs.CAUSED_COUNT, 4), 0),
                (regs.XCORE_ALARM, 0), (regs.IRQ_ENABLE, 0), (regs.WINDOW_LENGTH, COUNT_MAX),
                (regs.WINDOW_SEQ, 0), (regs.SWAP_DATA, 0)]
    for address, value in expected:
        got = await env.apb.read(address)
        assert got == value, f"{address:#06x} reads {got:#x} after reset, expected {value:#x}"
    assert irq_pins(env) == 0


@cocotb.test()
async def test_swap_beside_one_event(dut):
    """Swaps every four cycles around a single eviction, the eviction shifted by one cycle each
    round, so that in one round the swap falls in the update that takes it."""
    env = await setup(dut, ordered=True, seed=40)
    source = await secure_source(env)
    # the swaps change the count under the model, so this test checks the sums itself
    env.counts.enabled = False
    await env.apb.write(regs.SWAP_SELECT, (1 << 4) | 1)
    for phase in range(8):
        before = await env.apb.read(regs.per_class(regs.XCORE_COUNT, 1))
        random_before = await env.apb.read(regs.per_class(regs.RAND_COUNT, 1))
        line = source._line()
        task = cocotb.start_soon(env.run(IO, Op.READ_ONCE, line, 1))
        await env.cycles(phase % 4)
        written = [before]
        latched = []
        value = 100
        while not task.done():
            await env.apb.write(regs.SWAP_DATA, value)
            latched.append(await env.apb.read(regs.SWAP_DATA))
            written.append(value)
            value += 100
        txn = await task
        assert txn.expected.victim.tier == Tier.RANDOM
        after = await env.apb.read(regs.per_class(regs.XCORE_COUNT, 1))
        gained = sum(old - new for old, new in zip(latched, written)) + after - written[-1]
        assert gained == 1, f"round {phase}: the swaps account for {gained} events, not 1 " \
                            f"(latched {latched[:6]}...)"
        assert await env.apb.read(regs.per_class(regs.RAND_COUNT, 1)) == random_before + 1
        await env.run(source._next_holder(), Op.READ_SHARED, line, 0)
    assert await env.apb.read(regs.XCORE_ALARM) == 0


@cocotb.test()
async def test_plain_write_beside_one_event(dut):
    """Plain writes of T - 1 back to back around a single eviction, the eviction shifted by one
    cycle each round. An update that meets a write drops the event and crosses nothing, one that
    falls between writes crosses, so some rounds must end without the alarm."""
    env = await setup(dut, ordered=True, seed=41)
    source = await secure_source(env)
    env.counts.enabled = False
    threshold = 10
    target = regs.per_class(regs.XCORE_COUNT, 1)
    await env.apb.write(regs.per_class(regs.XCORE_THRESH, 1), threshold)
    alarms = []
    for phase in range(8):
        await env.apb.write(target, threshold - 1)
        await env.apb.write(regs.XCORE_ALARM, 0xFFFF)
        await env.apb.write(regs.IRQ_STATUS, 0xFFFF)
        random_before = await env.apb.read(regs.per_class(regs.RAND_COUNT, 1))
        line = source._line()
        task = cocotb.start_soon(env.run(IO, Op.READ_ONCE, line, 1))
        await env.cycles(phase)
        while not task.done():
            await env.apb.write(target, threshold - 1)
        txn = await task
        assert txn.expected.victim.tier == Tier.RANDOM
        alarms.append((await env.apb.read(regs.XCORE_ALARM)) >> 1 & 1)
        assert await env.apb.read(target) == threshold - 1, f"round {phase}: a later write lost"
        assert await env.apb.read(regs.per_class(regs.RAND_COUNT, 1)) == random_before + 1, \
            f"round {phase}: a write of the cross-core count dropped the random-tier event"
        await env.run(source._next_holder(), Op.READ_SHARED, line, 0)
    env.report("cross-core alarm of each round", alarms)
    assert 0 in alarms, "no write met the update of its event, or a write that did crossed"


async def crossing_core(env, sources, agents, delay):
    """Two cross-core evictions of class 1 from two slices, the second agent's miss delay cycles
    after the first's, with the threshold at 2. Returns the core that got the interrupt."""
    await env.apb.write(regs.per_class(regs.XCORE_COUNT, 1), 0)
    await env.apb.write(regs.XCORE_ALARM, 0xFFFF)
    await env.apb.write(regs.IRQ_STATUS, 0xFFFF)
    lines = [source._line() for source in sources]
    order = [0, 1] if delay >= 0 else [1, 0]
    txns = [None, None]
    txns[order[0]] = env.cores[agents[order[0]]].issue(Op.READ_ONCE, lines[order[0]], 1)
    await env.cycles(abs(delay))
    txns[order[1]] = env.cores[agents[order[1]]].issue(Op.READ_ONCE, lines[order[1]], 1)
    for txn in txns:
        await txn.done.wait()
    await env.quiesce()
    status = (await env.apb.read(regs.IRQ_STATUS)) & 0xFFFF
    for source, line in zip(sources, lines):
        await source.env.cores[source._next_holder()].request(Op.READ_SHARED, line, 0)
    await env.quiesce()
    assert status in (1 << agents[0], 1 << agents[1]), f"RegIrqStatus {status:#06x}"
    return agents[0] if status == 1 << agents[0] else agents[1]


@cocotb.test()
async def test_crossing_in_slice_order(dut):
    """Two events of one class in one update are taken in increasing slice order.

    The second miss is swept across the first. Where both land in one update the crossing goes
    to the event of the higher slice, so the sweep switches one step later when that event is
    the first one issued."""
    env = await setup(dut, seed=46)
    await env.set_all_modes(secure=True)
    env.counts.enabled = False
    low = RandomTierSource(env, slice_index=0, set_index=20)
    high = RandomTierSource(env, slice_index=3, set_index=20)
    for source in (low, high):
        for _ in range(16):
            await env.cores[source._next_holder()].request(Op.READ_SHARED, source._line(), 0)
    await env.quiesce()
    await env.apb.write(regs.per_class(regs.XCORE_THRESH, 1), 2)
    switches = {}
    for name, sources in (("high first", (high, low)), ("low first", (low, high))):
        winners = []
        for delay in range(-5, 6):
            winners.append(await crossing_core(env, sources, (1, 2), delay))
        # core 2 issues second for positive delays, so it must win from some delay on
        assert winners == sorted(winners), f"{name}: crossing cores {winners} over delays -5 to 5"
        switches[name] = winners.index(2) - 5 if 2 in winners else None
    env.report("delay from which the second miss takes the crossing", switches)
    assert None not in switches.values()
    assert switches["high first"] == switches["low first"] + 1, \
        f"same-update events not taken in increasing slice order: {switches}"
