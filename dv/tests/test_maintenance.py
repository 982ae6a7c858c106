"""Flush engine and scrubber: way and range flushes, write errors, invalid values, scrub walks."""

import cocotb

from tb import regs
from tb.env import setup
from tb.messages import Op, Priv, Err
from tb.traffic import ConcurrentCore, final_sweep
from test_errors import KIND_WRITE, KIND_DATA, INJECT_DATA_DOUBLE, INJECT_DATA_SINGLE
from test_errors import INJECT_TAG_SINGLE, arm, inject
from test_errors import log_problems

START = 1
FLUSH_WAY, FLUSH_CLEAN_SHARED, FLUSH_CLEAN_INVALID = 0, 1, 2
BUSY, DONE, ERROR = 1, 2, 4
SCRUB_ENABLE = 1
RUN_TIMEOUT = 1200
# Fills made one at a time before a scenario, and the reads that check the lines
# after it, get a 20-cycle memory latency. No check depends on when memory answers them.
FILL_LATENCY = 20


def way_value(slice_index, set_index, way):
    return slice_index | way << 4 | set_index << 16


async def set_range(env, first, last):
    await env.apb.write(regs.FLUSH_START_LO, (first << 6) & 0xFFFF_FFC0)
    await env.apb.write(regs.FLUSH_START_HI, (first << 6) >> 32 & 0x3FFF)
    await env.apb.write(regs.FLUSH_END_LO, (last << 6) & 0xFFFF_FFC0)
    await env.apb.write(regs.FLUSH_END_HI, (last << 6) >> 32 & 0x3FFF)


async def wait_flush(env, limit=20_000):
    """Poll RegFlushStatus until BUSY drops; returns the status and the cycles taken."""
    start = env.cycle
    while True:
        status = await env.apb.read(regs.FLUSH_STATUS)
        if not status & BUSY:
            return status, env.cycle - start
        if env.cycle - start > limit:
            raise AssertionError(f"flush still busy after {limit} cycles")
        await env.cycles(8)


async def flush(env, kind, limit=20_000):
    await env.apb.write(regs.FLUSH_CTRL, START | kind << 1)
    status, cycles = await wait_flush(env, limit)
    assert status & DONE, f"flush ended with status {status:#x}, DONE clear"
    return status, cycles


async def flush_way(env, slice_index, set_index, way):
    await env.apb.write(regs.FLUSH_WAY, way_value(slice_index, set_index, way))
    return await flush(env, FLUSH_WAY)


def counts(env):
    return dict(env.scoreboard.counts)


def delta(env, before, key):
    return env.scoreboard.counts[key] - before[key]


def memory_is_latest(env, line):
    return env.memory.store.line(line) == env.scoreboard.current(line)


def read_latency(env, cycles):
    for part in env.memory.slices:
        part.latency = cycles


async def read_all(env, lines):
    """ReadOnce of every line, spread over all agents; the scoreboard checks each one's data."""
    queues = [list(lines[index::len(env.agents)]) for index in range(len(env.agents))]
    while any(queues) or any(agent.txns for agent in env.agents):
        for agent, queue in zip(env.agents, queues):
            if queue and agent.outstanding() < 8 and not agent.busy(queue[-1]):
                agent.issue(Op.READ_ONCE, queue.pop())
        await env.cycles(4)
    await env.quiesce()


# Flush of one way

@cocotb.test()
async def test_flush_way_cases(dut):
    """Flush ways holding a Dirty line, a line modified in a core, a shared line, and nothing."""
    env = await setup(dut)
    slice_index, set_index = 1, 30
    dirty, modified, shared = env.lines_in_set(slice_index, set_index, 3)

    await env.run(2, Op.READ_UNIQUE, dirty)
    env.cores[2].store(dirty)
    await env.evict(2, dirty)
    await env.run(3, Op.READ_UNIQUE, modified)
    env.cores[3].store(modified)
    for core in (4, 5, 6):
        await env.run(core, Op.READ_SHARED, shared)

    cases = [("Dirty in the cache", 0, dirty, 1, 0), ("modified in core 3", 1, modified, 1, 1),
             ("shared by cores 4 to 6", 2, shared, 0, 3), ("invalid way", 3, None, 0, 0)]
    wrong = []
    for name, way, line, writes, snoops in cases:
        before = counts(env)
        status, cycles = await flush_way(env, slice_index, set_index, way)
        await env.quiesce()
        env.report(f"cycles to flush a way {name}", cycles)
        if status & ERROR:
            wrong.append(f"{name}: ERROR set")
        if delta(env, before, "memory_writes") != writes:
            wrong.append(f"{name}: {delta(env, before, 'memory_writes')} memory writes, "
                         f"expected {writes}")
        if delta(env, before, "snoops") != snoops:
            wrong.append(f"{name}: {delta(env, before, 'snoops')} snoops, expected {snoops}")
        if line is not None:
            if not memory_is_latest(env, line):
                wrong.append(f"{name}: memory does not hold the latest data")
            holders = [core.index for core in env.cores if core.state(line) != Priv.I]
            if holders:
                wrong.append(f"{name}: still held by cores {holders}")
    assert (await env.apb.read(regs.ERR_STATUS)) & 1 == 0, "a clean flush logged an error"

    # every flushed line now misses
    before = counts(env)
    for line in (dirty, modified, shared):
        txn = await env.cores[7].request(Op.READ_SHARED, line)
        assert txn.err == Err.NONE
    await env.quiesce()
    if delta(env, before, "memory_reads") != 3:
        wrong.append(f"{delta(env, before, 'memory_reads')} of 3 flushed lines read memory again")
    assert not wrong, "; ".join(wrong)


# Range flushes under traffic

async def range_flush_under_traffic(dut, kind):
    env = await setup(dut, private_capacity=1000, max_cycles=600_000)
    first = 0x2_0000
    lines = list(range(first, first + 384))
    busy = lines[1::2]
    quiet = lines[0::2]

    # leave Dirty lines, owners and sharers all over the range
    streams = [ConcurrentCore(env, core, lines, 24, depth=6) for core in range(16)]
    for stream in streams:
        env.hooks.append(stream.tick)
    while any(stream.issued < stream.count for stream in streams):
        await env.cycles(50)
    for stream in streams:
        env.hooks.remove(stream.tick)
    await env.quiesce()

    touched = set()
    plain_issued = env.scoreboard.request_issued

    def issued(txn):
        touched.add(txn.line)
        plain_issued(txn)

    env.scoreboard.request_issued = issued
    await set_range(env, lines[0], lines[-1])
    streams = [ConcurrentCore(env, core, busy, 20, depth=4) for core in range(16)]
    for stream in streams:
        env.hooks.append(stream.tick)
    status, cycles = await flush(env, kind)
    while any(stream.issued < stream.count for stream in streams):
        await env.cycles(50)
    for stream in streams:
        env.hooks.remove(stream.tick)
    await env.quiesce()
    env.scoreboard.request_issued = plain_issued
    env.report("cycles for a range flush of 384 lines under traffic", cycles)
    assert not status & ERROR, f"status {status:#x}"

    checked = [line for line in quiet if line not in touched]
    stale = [hex(line) for line in checked if not memory_is_latest(env, line)]
    assert not stale, f"memory not latest after the flush for {stale[:8]}"
    if kind == FLUSH_CLEAN_SHARED:
        owned = [(hex(line), core.index) for line in checked for core in env.cores
                 if core.state(line) in (Priv.E, Priv.M)]
        assert not owned, f"lines still owned after CleanShared: {owned[:8]}"
    else:
        held = [(hex(line), core.index) for line in checked for core in env.cores
                if core.state(line) != Priv.I]
        assert not held, f"lines still in private caches after CleanInvalid: {held[:8]}"
        before = counts(env)
        await read_all(env, checked)
        reads = delta(env, before, "memory_reads")
        assert reads == len(checked), f"{len(checked) - reads} lines stayed in the cache"
    env.report("lines checked after the flush", len(checked))
    assert len(checked) >= 150
    await read_all(env, busy)


@cocotb.test()
async def test_range_clean_shared_under_traffic(dut):
    await range_flush_under_traffic(dut, FLUSH_CLEAN_SHARED)


@cocotb.test()
async def test_range_clean_invalid_under_traffic(dut):
    await range_flush_under_traffic(dut, FLUSH_CLEAN_INVALID)


# Write errors, invalid values, reset

@cocotb.test()
async def test_flush_write_error(dut):
    """R8, flush half: SLVERR on a flush write sets ERROR, logs the line and raises the interrupt."""
    env = await setup(dut)
    slice_index, set_index = 2, 17
    line, other = env.lines_in_set(slice_index, set_index, 2)
    await env.run(4, Op.READ_UNIQUE, line)
    env.cores[4].store(line)
    await env.evict(4, line)

    env.memory.write_errors.add(line)
    status, _ = await flush_way(env, slice_index, set_index, 0)
    assert status & ERROR, f"status {status:#x} after a failed flush write"
    env.scoreboard.accept_loss(line)
    problems = await log_problems(env, KIND_WRITE, line=line)
    assert not problems, "; ".join(problems)

    # a CleanShared range keeps the line Dirty when its write fails, and a new start clears ERROR
    await env.run(5, Op.READ_UNIQUE, other)
    env.cores[5].store(other)
    await env.evict(5, other)
    env.memory.write_errors = {other}
    await set_range(env, other, other)
    status, _ = await flush(env, FLUSH_CLEAN_SHARED)
    assert status & ERROR, f"status {status:#x} after a failed CleanShared write"
    problems = await log_problems(env, KIND_WRITE, line=other)
    assert not problems, "; ".join(problems)
    env.memory.write_errors.clear()
    status, _ = await flush(env, FLUSH_CLEAN_SHARED)
    assert status == DONE, f"status {status:#x} after a good flush"
    assert memory_is_latest(env, other), "the line did not stay Dirty after the failed write"
    await final_sweep(env, [line, other])


@cocotb.test()
async def test_flush_invalid_values(dut):
    """Every invalid flush value is refused with PSLVERR and changes nothing."""
    env = await setup(dut)
    good = way_value(1, 5, 3)
    await env.apb.write(regs.FLUSH_WAY, good)
    await env.apb.write(regs.FLUSH_WAY, way_value(env.num_slices, 5, 3), expect_error=True)
    await env.apb.write(regs.FLUSH_WAY, way_value(15, 5, 3), expect_error=True)
    await env.apb.write(regs.FLUSH_WAY, way_value(1, env.sets, 3), expect_error=True)
    await env.apb.write(regs.FLUSH_WAY, way_value(1, 0x7FF, 3), expect_error=True)
    assert await env.apb.read(regs.FLUSH_WAY) == good, "a refused RegFlushWay write changed it"

    await env.apb.write(regs.FLUSH_CTRL, FLUSH_CLEAN_SHARED << 1)
    await env.apb.write(regs.FLUSH_CTRL, START | 3 << 1, expect_error=True)
    await env.apb.write(regs.FLUSH_CTRL, 3 << 1, expect_error=True)
    assert await env.apb.read(regs.FLUSH_CTRL) == FLUSH_CLEAN_SHARED << 1, "KIND 3 was taken"
    assert await env.apb.read(regs.FLUSH_STATUS) == 0, "a refused start changed the status"

    await set_range(env, 0x5000, 0x4FFF)
    for kind in (FLUSH_CLEAN_SHARED, FLUSH_CLEAN_INVALID):
        await env.apb.write(regs.FLUSH_CTRL, START | kind << 1, expect_error=True)
    await set_range(env, 0x1_0000_0000, 0xFFFF_FFFF)
    await env.apb.write(regs.FLUSH_CTRL, START | FLUSH_CLEAN_INVALID << 1, expect_error=True)
    assert await env.apb.read(regs.FLUSH_STATUS) == 0

    # one line is a valid range, and a start while busy is refused
    await set_range(env, 0x5000, 0x5000)
    await flush(env, FLUSH_CLEAN_INVALID)
    # An empty cache flushes about a line a cycle, so 1,024 lines stay BUSY well past
    # the three transfers below.
    await set_range(env, 0x6000, 0x6000 + 1023)
    await env.apb.write(regs.FLUSH_CTRL, START | FLUSH_CLEAN_INVALID << 1)
    assert (await env.apb.read(regs.FLUSH_STATUS)) & BUSY, "BUSY clear during a 1024-line flush"
    await env.apb.write(regs.FLUSH_CTRL, START | FLUSH_WAY << 1, expect_error=True)
    await env.apb.write(regs.FLUSH_CTRL, START | FLUSH_CLEAN_SHARED << 1, expect_error=True)
    status, cycles = await wait_flush(env, limit=50_000)
    env.report("cycles for a range flush of 1024 lines that the cache does not hold", cycles)
    assert status == DONE, f"status {status:#x}"
    await env.apb.write(regs.FLUSH_CTRL, START | 3 << 1, expect_error=True)
    assert await env.apb.read(regs.FLUSH_STATUS) == DONE, "a refused start cleared DONE"
    await env.apb.write(regs.FLUSH_STATUS, DONE)
    assert await env.apb.read(regs.FLUSH_STATUS) == 0, "writing 1 to DONE did not clear it"


@cocotb.test()
async def test_reset_in_mid_flush(dut):
    """Reset during a range flush, then a flush started in the first cycles APB can be written."""
    env = await setup(dut)
    lines = list(range(0x3_0000, 0x3_0000 + 2048))
    read_latency(env, FILL_LATENCY)
    for core, line in enumerate(lines[:64:4]):
        await env.run(core % 16, Op.READ_UNIQUE, line)
        env.cores[core % 16].store(line)
    read_latency(env, env.latency)
    await set_range(env, lines[0], lines[-1])
    await env.apb.write(regs.FLUSH_CTRL, START | FLUSH_CLEAN_INVALID << 1)
    await env.cycles(150)
    assert (await env.apb.read(regs.FLUSH_STATUS)) & BUSY

    # RegFlushWay is back at slice 0, set 0, way 0, so the start can be the first transfer
    await env.reset(cycles=3)
    await env.apb.write(regs.FLUSH_CTRL, START | FLUSH_WAY << 1)
    status, cycles = await wait_flush(env, limit=20_000)
    env.report("cycles for a way flush started during initialization", cycles)
    assert status == DONE, f"status {status:#x}"
    await env.wait_credits()

    line = lines[0]
    await env.run(3, Op.READ_UNIQUE, line)
    env.cores[3].store(line)
    await set_range(env, line, line + 63)
    status, _ = await flush(env, FLUSH_CLEAN_INVALID)
    await env.quiesce()
    assert status == DONE and env.cores[3].state(line) == Priv.I
    assert memory_is_latest(env, line)


@cocotb.test()
async def test_reset_clears_flush_registers(dut):
    """A reset during a range flush returns every flush register, the status included, to zero."""
    env = await setup(dut)
    await env.apb.write(regs.FLUSH_WAY, way_value(2, 7, 5))
    await set_range(env, 0x3_0000, 0x3_0000 + 4095)
    await env.apb.write(regs.FLUSH_CTRL, START | FLUSH_CLEAN_SHARED << 1)
    await env.cycles(100)
    assert (await env.apb.read(regs.FLUSH_STATUS)) & BUSY
    await env.reset(cycles=3)
    registers = [regs.FLUSH_CTRL, regs.FLUSH_WAY, regs.FLUSH_START_LO, regs.FLUSH_START_HI,
                 regs.FLUSH_END_LO, regs.FLUSH_END_HI, regs.FLUSH_STATUS]
    values = [await env.apb.read(address) for address in registers]
    await env.wait_credits()
    left = {f"{address:#06x}": f"{value:#x}" for address, value in zip(registers, values) if value}
    assert not left, f"flush registers not at their reset value after reset: {left}"


@cocotb.test()
async def test_range_flush_of_lines_beside_others(dut):
    """Range lines sit in way 1, behind lines outside the range: only the range leaves the cache."""
    env = await setup(dut)
    inside = list(range(0x6_0000, 0x6_0000 + 16))
    outside = list(range(0x7_0000, 0x7_0000 + 16))
    read_latency(env, FILL_LATENCY)
    for line in outside + inside:
        await env.run(16, Op.READ_ONCE, line)
    read_latency(env, env.latency)
    await env.run(2, Op.READ_UNIQUE, outside[5])
    env.cores[2].store(outside[5])
    await env.evict(2, outside[5])

    await set_range(env, inside[0], inside[-1])
    status, _ = await flush(env, FLUSH_CLEAN_INVALID)
    await env.quiesce()
    assert status == DONE, f"status {status:#x}"
    before = counts(env)
    await read_all(env, inside)
    flushed = delta(env, before, "memory_reads")
    before = counts(env)
    await read_all(env, outside)
    lost = delta(env, before, "memory_reads")
    assert (flushed, lost) == (len(inside), 0), \
        f"{flushed} of {len(inside)} range lines left the cache, and {lost} lines outside it"


@cocotb.test()
async def test_range_clean_shared_beside_others(dut):
    """CleanShared of range lines in way 1: their Dirty data is written, the Dirty way 0 lines are not."""
    env = await setup(dut)
    inside = list(range(0x6_0000, 0x6_0000 + 16))
    outside = list(range(0x7_0000, 0x7_0000 + 16))
    read_latency(env, FILL_LATENCY)
    for line in outside + inside:
        await env.run(16, Op.READ_ONCE, line)
    read_latency(env, env.latency)
    dirty_inside, dirty_outside = inside[2::5], outside[1::5]
    for core, line in enumerate(dirty_inside + dirty_outside):
        await env.run(core, Op.READ_UNIQUE, line)
        env.cores[core].store(line)
        await env.evict(core, line)

    await set_range(env, inside[0], inside[-1])
    before = counts(env)
    status, _ = await flush(env, FLUSH_CLEAN_SHARED)
    await env.quiesce()
    assert status == DONE, f"status {status:#x}"
    writes = delta(env, before, "memory_writes")
    stale = [hex(line) for line in dirty_inside if not memory_is_latest(env, line)]
    assert not stale, f"Dirty range lines not written: {stale}"
    assert writes == len(dirty_inside), \
        f"{writes} memory writes for {len(dirty_inside)} Dirty lines in the range"
    before = counts(env)
    await read_all(env, inside + outside)
    assert delta(env, before, "memory_reads") == 0, "CleanShared took lines out of the cache"

    # the lines outside are still Dirty, so a CleanShared of their range writes each once
    await set_range(env, outside[0], outside[-1])
    before = counts(env)
    await flush(env, FLUSH_CLEAN_SHARED)
    await env.quiesce()
    written = delta(env, before, "memory_writes")
    assert written == len(dirty_outside), \
        f"{written} writes for the {len(dirty_outside)} Dirty lines outside the first range"
    assert all(memory_is_latest(env, line) for line in dirty_outside)


@cocotb.test()
async def test_flush_registers_copied_at_start(dut):
    """Range and way writes while BUSY leave the running flush alone and are kept for the next."""
    env = await setup(dut, private_capacity=1000)
    first = list(range(0x6_0000, 0x6_0000 + 128))
    second = list(range(0x7_0000, 0x7_0000 + 128))
    await read_all(env, first + second)
    for index, line in enumerate(first[:32:4]):
        core = env.cores[index]
        await env.run(core, Op.READ_UNIQUE, line)
        core.store(line)

    await set_range(env, first[0], first[-1])
    await env.apb.write(regs.FLUSH_CTRL, START | FLUSH_CLEAN_INVALID << 1)
    await set_range(env, second[0], second[-1])
    await env.apb.write(regs.FLUSH_WAY, way_value(1, 3, 2))
    assert (await env.apb.read(regs.FLUSH_STATUS)) & BUSY, "the flush ended before the rewrite"
    status, _ = await wait_flush(env)
    await env.quiesce()
    assert status == DONE, f"status {status:#x}"

    expected = {regs.FLUSH_START_LO: (second[0] << 6) & 0xFFFF_FFC0,
                regs.FLUSH_START_HI: (second[0] << 6) >> 32 & 0x3FFF,
                regs.FLUSH_END_LO: (second[-1] << 6) & 0xFFFF_FFC0,
                regs.FLUSH_END_HI: (second[-1] << 6) >> 32 & 0x3FFF,
                regs.FLUSH_WAY: way_value(1, 3, 2),
                regs.FLUSH_CTRL: FLUSH_CLEAN_INVALID << 1}
    for address, value in expected.items():
        seen = await env.apb.read(address)
        assert seen == value, f"register {address:#06x} reads {seen:#x}, written {value:#x}"

    stale = [hex(line) for line in first if not memory_is_latest(env, line)]
    assert not stale, f"memory not latest for {stale[:8]}"
    before = counts(env)
    await read_all(env, first)
    assert delta(env, before, "memory_reads") == len(first), "the first range was not flushed"
    before = counts(env)
    await read_all(env, second)
    missed = delta(env, before, "memory_reads")
    assert missed == 0, f"{missed} lines of the range written while BUSY were flushed"


@cocotb.test()
async def test_flush_steps_do_not_count_for_agent_zero(dut):
    """Maintenance trackers retire beside core 0 at its limit; core 0 gets no extra tracker."""
    env = await setup(dut)
    await env.apb.write(regs.TIMEOUT, 60000)
    await env.apb.write(regs.TRACKER_LIMIT, 2)
    await env.cycles(regs.CONFIG_DELAY + 4)
    lines = list(range(0x4_0000, 0x4_0000 + 1024))
    read_latency(env, FILL_LATENCY)
    for core, line in enumerate(lines[:256:8]):
        await env.run(1 + core % 15, Op.READ_UNIQUE, line)
        env.cores[1 + core % 15].store(line)
    read_latency(env, env.latency)

    first = env.cores[0]
    first.withhold_comp_ack = True
    mine = [env.lines_in_set(0, 200 + index, 1, first_tag=90)[0] for index in range(6)]
    txns = [first.issue(Op.READ_SHARED, line) for line in mine]
    await env.cycles(400)
    await set_range(env, lines[0], lines[-1])
    status, cycles = await flush(env, FLUSH_CLEAN_INVALID)
    await env.cycles(200)
    served = sum(txn.done.is_set() for txn in txns)
    env.report("core 0 requests served at limit 2 during a flush", served)
    release = [txn for txn in txns if txn.done.is_set()]
    first.withhold_comp_ack = False
    for txn in release:
        first.send_comp_ack(txn)
    for txn in txns:
        await txn.done.wait()
    await env.quiesce()
    assert served == 2, f"core 0 had {served} requests served at once with a limit of 2"
    assert not status & ERROR
    read_latency(env, FILL_LATENCY)
    await final_sweep(env, lines[:256:8])


# Scrub

SCRUB_Q = 5  # per tracker: Q is 5 * TRACKERS cycles
PORT_WAIT = 6  # per tracker: P is 6 * TRACKERS cycles
BANK_WAIT = 32  # D
IDLE_STEP = 5  # steps of one set are at least 5 cycles apart
VALID_STEP = 40  # longest tracker hold of a step on a valid way, idle slice
# A step's count or log entry shows up after its data read, the two-cycle
# counting pipeline and our polling, so a found time may pass its bound by this.
SEEN_MARGIN = 100
POLL_SLACK = 16


def scrub_bound(env, interval, steps, valid=0, loaded=False):
    """Cycles within which the walk makes its steps-th step, from the Scrub section."""
    wait = SCRUB_Q * env.trackers
    if loaded:
        hold = 2 * (6 + wait) + 2 * BANK_WAIT + PORT_WAIT * env.trackers + 8
        return steps * (interval + 1 + wait + hold)
    return steps * max(interval + 1, IDLE_STEP) + VALID_STEP * valid + wait


def position(set_index, way):
    return set_index * 16 + way


async def scrub_on(env, interval):
    await env.apb.write(regs.SCRUB_CTRL, SCRUB_ENABLE | interval << 16)


async def scrub_off(env, interval=0):
    await env.apb.write(regs.SCRUB_CTRL, interval << 16)


async def plant(env, slice_index, set_index, ways, bad=(), dirty=(), kind=INJECT_DATA_SINGLE):
    """Fill ways 0 to ways - 1 of an empty set in order.

    Ways in bad get the armed data error on their line write. Ways in dirty are taken
    unique by a core, stored to and written back, so they stay Dirty in the cache and
    the writeback is the write that takes the error.
    """
    ordered = env.ordered
    env.ordered = True
    lines = env.lines_in_set(slice_index, set_index, ways)
    for way, line in enumerate(lines):
        if way in dirty:
            core = env.cores[way]
            await env.run(core, Op.READ_UNIQUE, line)
            core.store(line)
            if way in bad:
                await arm(env, slice_index, kind)
            await env.evict(core, line)
        else:
            if way in bad:
                await arm(env, slice_index, kind)
            await env.run(16, Op.READ_ONCE, line)
        placed = env.model.locate(line)[2]
        assert placed == way, f"line {line:#x} went to way {placed}, the test expects way {way}"
    env.ordered = ordered
    return lines


async def watch_count(env, target, limit, address=regs.DATA_CORR_COUNT):
    """Poll a count until it reaches target; returns the cycle of every rise, from the call."""
    start = env.cycle
    times = []
    last = await env.apb.read(address)
    while last < target and env.cycle - start < limit:
        await env.cycles(2)
        value = await env.apb.read(address)
        times += [env.cycle - start] * (value - last)
        last = value
    return times, last


def late_finds(env, interval, positions, times, valid):
    """Finds later than the bound of their place in the walk.

    The i-th find must come by the bound of the i-th earliest place, because by then
    every place up to it has been stepped.
    """
    late = []
    for place, found in zip(sorted(positions), sorted(times)):
        bound = scrub_bound(env, interval, place + 1, valid) + SEEN_MARGIN
        if found > bound:
            late.append(f"place {place} found after {found} cycles, bound {bound}")
    return late


async def read_gains(env, lines, agent=16):
    """ReadOnce of every line, alone; returns the corrections each one counted."""
    gains = []
    for line in lines:
        before = await env.apb.read(regs.DATA_CORR_COUNT)
        txn = await env.agents[agent].request(Op.READ_ONCE, line)
        await env.quiesce()
        assert txn.err == Err.NONE, f"line {line:#x}: {txn.beat_err}"
        gains.append(await env.apb.read(regs.DATA_CORR_COUNT) - before)
    return gains


async def collect_logged(env, wanted, limit):
    """Poll and clear the error log until every (slice, set, way) in wanted has been logged."""
    found = {}
    start = env.cycle
    while len(found) < len(wanted) and env.cycle - start < limit:
        status = await env.apb.read(regs.ERR_STATUS)
        if status & 1:
            info = await env.apb.read(regs.ERR_INFO)
            key = (info & 0xF, (info >> 18) & 0x7FF, (info >> 4) & 0xF)
            if key in wanted and key not in found:
                found[key] = (env.cycle - start, (status >> 4) & 0xF, (info >> 8) & 1)
            await env.apb.write(regs.ERR_STATUS, 1)
        else:
            await env.cycles(4)
    return found


@cocotb.test()
async def test_scrub_walk_finds_errors(dut):
    """Double-bit data errors spread over the walk of every slice, its last way included."""
    env = await setup(dut, latency=FILL_LATENCY)
    wanted = {}
    valid = 0
    quarter = env.sets // env.num_slices
    for slice_index in range(env.num_slices):
        # distinct sets everywhere, so no two errors are found in the same cycle
        places = [(64 * k + 16 * slice_index + 3, (5 * k + slice_index) % 16) for k in range(4)]
        places.append(((slice_index + 1) * quarter - 1, 15))
        valid = max(valid, sum(way + 1 for _, way in places) + 1)
        for set_index, bad_way in places:
            lines = env.lines_in_set(slice_index, set_index, bad_way + 1)
            for way, line in enumerate(lines):
                if way == bad_way:
                    await env.apb.write(regs.ERR_INJECT, inject(slice_index, INJECT_DATA_DOUBLE))
                    await env.cycles(8)
                await env.run(16, Op.READ_ONCE, line)
            wanted[(slice_index, set_index, bad_way)] = lines[bad_way]
        await env.apb.write(regs.ERR_INJECT, inject(slice_index, INJECT_TAG_SINGLE))
        await env.cycles(8)
        await env.run(16, Op.READ_ONCE, env.lines_in_set(slice_index, 5, 1)[0])
    await env.apb.write(regs.TAG_CORR_COUNT, 0)
    assert (await env.apb.read(regs.ERR_STATUS)) & 1 == 0, "an error was logged before the scrub"

    interval = 0
    await scrub_on(env, interval)
    bound = scrub_bound(env, interval, env.sets * 16, valid)
    found = await collect_logged(env, wanted, bound + SEEN_MARGIN)
    await scrub_off(env, interval)
    for key, (cycles, kind, beat) in sorted(found.items()):
        env.report(f"cycles until the scrub logged slice {key[0]} set {key[1]} way {key[2]}", cycles)
    missing = [key for key in wanted if key not in found]
    assert not missing, f"not logged within {bound + SEEN_MARGIN} cycles: {missing}"
    late = {key: value[0] for key, value in found.items()
            if value[0] > scrub_bound(env, interval, position(key[1], key[2]) + 1, valid)
            + SEEN_MARGIN}
    assert not late, f"logged after the bound of their place in the walk: {late}"
    assert all(kind == KIND_DATA and beat == 0 for _, kind, beat in found.values()), found
    corrected = await env.apb.read(regs.TAG_CORR_COUNT)
    assert corrected == env.num_slices, f"{corrected} tag corrections, one per slice expected"
    assert await env.apb.read(regs.DATA_CORR_COUNT) == 0

    # the uncorrectable line is left as it is, and its good beat still reads right
    await env.quiesce()
    for line in wanted.values():
        txn = await env.cores[2].request(Op.READ_ONCE, line)
        assert txn.beat_err.get(0) == Err.DATA and txn.beat_err.get(1) == Err.NONE, txn.beat_err
    env.scoreboard.data_errors.clear()
    await env.apb.write(regs.ERR_STATUS, 1)


@cocotb.test()
async def test_scrub_corrects_single_bit_errors(dut):
    """One-bit errors in Clean and Dirty lines of every slice: counted once, rewritten, data kept."""
    env = await setup(dut, latency=FILL_LATENCY)
    last_set = env.sets - 1
    places = []
    for slice_index in range(env.num_slices):
        chosen = [(5 + 9 * slice_index, 0, False), (70 + 11 * slice_index, 3, True),
                  (140 + 13 * slice_index, 7, False), (200 + 5 * slice_index, 12, True)]
        if slice_index == 0:
            chosen.append((last_set, 15, False))
        for set_index, way, dirty in chosen:
            lines = await plant(env, slice_index, set_index, way + 1, bad={way},
                                dirty={way} if dirty else set())
            places.append((slice_index, set_index, way, lines[way], dirty))
    bad_lines = [place[3] for place in places]
    valid = max(sum(place[2] + 1 for place in places if place[0] == slice_index)
                for slice_index in range(env.num_slices))
    dirty_places = [place for place in places if place[4]]

    # before the scrub every read corrects and counts, and returns the right data
    gains = await read_gains(env, bad_lines)
    assert gains == [1] * len(bad_lines), f"reads before the scrub counted {gains}"
    await env.apb.write(regs.DATA_CORR_COUNT, 0)
    await env.cycles(4)
    assert await env.apb.read(regs.DATA_CORR_COUNT) == 0
    before = counts(env)

    interval = 0
    await scrub_on(env, interval)
    bound = scrub_bound(env, interval, env.sets * 16, valid)
    times, seen = await watch_count(env, len(bad_lines), bound + SEEN_MARGIN)
    env.report("cycles until the scrub corrected every planted line", times[-1] if times else "never")
    assert seen == len(bad_lines), f"{seen} of {len(bad_lines)} lines corrected within {bound} cycles"
    late = late_finds(env, interval, [position(place[1], place[2]) for place in places], times,
                      valid)
    assert not late, "; ".join(late)

    # a second round finds every line rewritten
    await env.cycles(bound)
    again = await env.apb.read(regs.DATA_CORR_COUNT)
    await scrub_off(env, interval)
    assert again == len(bad_lines), f"the second round counted {again - len(bad_lines)} more"
    assert delta(env, before, "memory_writes") == 0, "the scrub wrote memory"
    assert (await env.apb.read(regs.ERR_STATUS)) & 1 == 0, "the scrub logged an error"
    assert await env.apb.read(regs.FLUSH_STATUS) == 0, "the scrub changed RegFlushStatus"

    gains = await read_gains(env, bad_lines)
    assert gains == [0] * len(bad_lines), f"reads after the scrub counted {gains}"

    # the Dirty lines stayed Dirty, and a flush writes their latest data
    for slice_index, set_index, way, line, _ in dirty_places:
        writes = counts(env)
        status, _ = await flush_way(env, slice_index, set_index, way)
        await env.quiesce()
        assert status == DONE, f"status {status:#x}"
        assert delta(env, writes, "memory_writes") == 1, f"line {line:#x} was not Dirty any more"
        assert memory_is_latest(env, line)


@cocotb.test()
async def test_scrub_interval_and_enable(dut):
    """Steps INTERVAL + 1 apart at 65535 and 499; clearing ENABLE stops the walk, setting it goes on."""
    env = await setup(dut, latency=FILL_LATENCY, max_cycles=300_000, hang_cycles=200_000)
    slice_index = 1
    valid = 9
    await plant(env, slice_index, 0, valid, bad={0, 1, 3, 6, 7})
    wait = SCRUB_Q * env.trackers

    # the longest interval the field holds, between ways 0 and 1
    long = 0xFFFF
    await scrub_on(env, long)
    times, seen = await watch_count(env, 2, scrub_bound(env, long, 2, valid) + SEEN_MARGIN)
    await scrub_off(env, long)
    assert seen == 2, f"{seen} of ways 0 and 1 corrected at INTERVAL {long}"
    spacing = times[1] - times[0]
    env.report(f"cycles from way 0 to way 1 at INTERVAL {long}", spacing)
    assert long + 1 - POLL_SLACK <= spacing <= long + 1 + wait + SEEN_MARGIN, spacing

    # a short interval, between ways 3 and 6
    short = 499
    await scrub_on(env, short)
    times, seen = await watch_count(env, 4, scrub_bound(env, short, 5, valid) + SEEN_MARGIN)
    await scrub_off(env, short)
    assert seen == 4, f"{seen - 2} of ways 3 and 6 corrected at INTERVAL {short}"
    spacing = times[1] - times[0]
    env.report(f"cycles from way 3 to way 6 at INTERVAL {short}", spacing)
    assert 3 * (short + 1) - POLL_SLACK <= spacing <= 3 * (short + 1) + wait + SEEN_MARGIN, spacing

    # way 7 is due one interval after way 6, but the walk is stopped
    _, seen = await watch_count(env, 5, 2 * (short + 1) + wait + SEEN_MARGIN)
    assert seen == 4, "a step was made with ENABLE clear"

    # set again, the walk goes on at way 7 rather than at way 0
    await scrub_on(env, short)
    times, seen = await watch_count(env, 5, short + 1 + wait + SEEN_MARGIN)
    await scrub_off(env, short)
    assert seen == 5, f"way 7 not corrected within {short + 1 + wait + SEEN_MARGIN} cycles of ENABLE"
    env.report(f"cycles from ENABLE again to way 7 at INTERVAL {short}", times[0])


@cocotb.test()
async def test_scrub_beside_full_rate_traffic(dut):
    """The fastest scrub beside uniform read hits: the hit target holds and the walk moves on."""
    env = await setup(dut, private_capacity=12, max_cycles=400_000)
    lines = []
    for slice_index in range(env.num_slices):
        for set_index in range(64):
            lines += env.lines_in_set(slice_index, set_index, 6)
    # the bad line goes in first, so it sits in way 0 of its set
    bad = env.lines_in_set(1, 2, 7)[6]
    await env.apb.write(regs.ERR_INJECT, inject(1, INJECT_DATA_DOUBLE))
    await env.cycles(8)
    await env.run(16, Op.READ_ONCE, bad)
    queues = [list(lines[core::16]) for core in range(16)]

    def warm():
        for core, queue in zip(env.cores, queues):
            if queue and core.outstanding() < 12:
                core.issue(Op.READ_ONCE, queue.pop())

    env.hooks.append(warm)
    while any(queues):
        await env.cycles(50)
    env.hooks.remove(warm)
    await env.quiesce()

    interval = 0
    enabled = env.cycle
    await scrub_on(env, interval)
    mix = dict(read_once=0.0, read_unique=0.0, evict=0.0)
    streams = [ConcurrentCore(env, core, lines, 10**9, depth=16, mix=mix) for core in range(16)]
    for stream in streams:
        env.hooks.append(stream.tick)
    await env.cycles(300)
    start_cycle, start_reads = env.cycle, env.scoreboard.counts["reads"]
    await env.cycles(2000)
    rate = (env.scoreboard.counts["reads"] - start_reads) / ((env.cycle - start_cycle) * env.num_slices)
    bound = scrub_bound(env, interval, position(2, 0) + 1, loaded=True)
    found = await collect_logged(env, {(1, 2, 0): bad}, max(0, enabled + bound - env.cycle))
    for stream in streams:
        env.hooks.remove(stream.tick)
    await scrub_off(env, interval)
    await env.quiesce()
    env.report("hit throughput with the scrub every cycle", f"{rate:.3f}", "lines/cycle/slice")
    assert rate >= 0.45, f"{rate:.3f} lines/cycle/slice with the scrub on, target 0.45"
    assert found, f"the scrub did not reach slice 1 set 2 way 0 within {bound} cycles under traffic"


@cocotb.test()
async def test_scrub_during_range_flush(dut):
    """Scrub enabled while a CleanInvalid range runs: both finish, and DONE shows only the flush."""
    env = await setup(dut, latency=FILL_LATENCY, private_capacity=1000, max_cycles=400_000)
    first = 0x5_0000
    lines = list(range(first, first + 256))

    # The range fills sets 0 to 63 of every slice. The planted lines sit just beyond
    # them, where the walk arrives thousands of cycles after the flush has ended.
    outside = []
    for slice_index in range(env.num_slices):
        placed = await plant(env, slice_index, 64 + 4 * slice_index, 3, bad={2})
        outside.append(placed[2])
    range_sets = {env.model.map.set_of(line) for line in lines}
    assert max(range_sets) < 64, f"the range reaches set {max(range_sets)}"

    streams = [ConcurrentCore(env, core, lines, 16, depth=6) for core in range(16)]
    for stream in streams:
        env.hooks.append(stream.tick)
    while any(stream.issued < stream.count for stream in streams):
        await env.cycles(50)
    for stream in streams:
        env.hooks.remove(stream.tick)
    await env.quiesce()

    # one Dirty line per slice inside the range takes a one-bit error on its writeback
    inside = {}
    for line in lines:
        slice_index = env.model.map.slice_of(line)
        if slice_index not in inside and all(core.state(line) == Priv.I for core in env.cores):
            inside[slice_index] = line
    for slice_index, line in sorted(inside.items()):
        await env.run(3, Op.READ_UNIQUE, line)
        env.cores[3].store(line)
        await arm(env, slice_index, INJECT_DATA_SINGLE)
        await env.evict(3, line)
    planted = len(outside) + len(inside)
    await env.apb.write(regs.DATA_CORR_COUNT, 0)
    await env.cycles(4)

    await set_range(env, lines[0], lines[-1])
    await env.apb.write(regs.FLUSH_CTRL, START | FLUSH_CLEAN_INVALID << 1)
    await env.cycles(20)
    interval = 0
    await scrub_on(env, interval)
    enabled = env.cycle
    status, cycles = await wait_flush(env)
    env.report("cycles for a range flush of 256 lines beside the scrub", cycles)
    assert status == DONE, f"flush ended with status {status:#x}"

    # the walk goes on; the flush status must not move
    bound = scrub_bound(env, interval, env.sets * 16, len(lines) + 3)
    statuses = set()
    times, seen = await watch_count(env, planted, bound + SEEN_MARGIN)
    for _ in range(20):
        statuses.add(await env.apb.read(regs.FLUSH_STATUS))
        await env.cycles(37)
    await scrub_off(env, interval)
    await env.quiesce()
    env.report("cycles from ENABLE until every planted line was corrected",
               env.cycle - enabled if seen == planted else "never")
    assert statuses == {DONE}, f"RegFlushStatus read {sorted(statuses)} while the scrub ran"
    assert seen == planted, f"{seen} of {planted} planted errors corrected"
    assert (await env.apb.read(regs.ERR_STATUS)) & 1 == 0, "an error was logged"

    stale = [hex(line) for line in lines if not memory_is_latest(env, line)]
    assert not stale, f"memory not latest after the flush for {stale[:8]}"
    held = [(hex(line), core.index) for line in lines for core in env.cores
            if core.state(line) != Priv.I]
    assert not held, f"lines still in private caches after CleanInvalid: {held[:8]}"
    before = counts(env)
    await read_all(env, lines)
    reads = delta(env, before, "memory_reads")
    assert reads == len(lines), f"{len(lines) - reads} lines of the range stayed in the cache"
    gains = await read_gains(env, outside)
    assert gains == [0] * len(outside), f"lines outside the range were not rewritten: {gains}"


@cocotb.test()
async def test_reset_in_mid_scrub(dut):
    """Reset in the middle of a walk: registers back to reset values, old lines gone, walk restarts."""
    env = await setup(dut, latency=FILL_LATENCY)
    planted_set = env.sets // 2
    later_set = planted_set + 8
    for slice_index in range(env.num_slices):
        await plant(env, slice_index, 1, 1, bad={0})
        await plant(env, slice_index, later_set, 1, bad={0})
    interval = 0
    await scrub_on(env, interval)
    times, seen = await watch_count(env, 1, scrub_bound(env, interval, position(1, 0) + 1, 2)
                                    + SEEN_MARGIN)
    assert seen >= 1, "the scrub did not reach set 1"
    assert seen < 2 * env.num_slices, \
        f"the walk reached set {later_set} too early to test a reset before it"

    await env.reset(cycles=3)
    scrub = await env.apb.read(regs.SCRUB_CTRL)
    corrected = await env.apb.read(regs.DATA_CORR_COUNT)
    flush_status = await env.apb.read(regs.FLUSH_STATUS)
    await scrub_on(env, interval)
    await env.wait_credits()
    assert scrub == regs.SCRUB_CTRL_RESET, f"RegScrubCtrl read {scrub:#x} after reset"
    assert corrected == 0 and flush_status == 0, (corrected, flush_status)

    # A walk as far as the second old line of each slice shows both that the old lines
    # are gone and that a new line is found. The new line sits halfway through the walk,
    # which reaches it some 10,000 cycles after the fill, so any further correction comes
    # from a line that is gone.
    lines = await plant(env, 2, planted_set, 1, bad={0})
    bound = scrub_bound(env, interval, position(later_set, 0) + 1, 1)
    times, seen = await watch_count(env, 2, bound + SEEN_MARGIN)
    await scrub_off(env, interval)
    assert seen <= 1, f"the walk after reset counted {seen} corrections, one line was planted"
    assert seen == 1, "a line planted after the reset was not corrected by the walk"
    due = scrub_bound(env, interval, position(planted_set, 0) + 1, 1) + SEEN_MARGIN
    assert times[0] <= due, f"the planted line was corrected {times[0]} cycles after its fill, " \
        f"bound {due}"
    assert (await env.apb.read(regs.ERR_STATUS)) & 1 == 0
    assert await read_gains(env, lines) == [0]


@cocotb.test()
async def test_request_meets_scrub_step(dut):
    """Requests timed around the steps on one set: each outcome is one of the two orders."""
    env = await setup(dut, max_cycles=300_000)
    slice_index = 2
    lines = await plant(env, slice_index, 0, 16, bad=set(range(16)))
    spacing = 1000
    interval = spacing - 1
    other = env.lines_in_set(slice_index, 9, 1)[0]
    await env.io.request(Op.READ_ONCE, other)
    await env.quiesce()
    hit = await env.io.request(Op.READ_ONCE, other)
    plain_latency = hit.done_cycle - hit.issue_cycle
    await env.quiesce()

    await scrub_on(env, interval)
    _, seen = await watch_count(env, 1, scrub_bound(env, interval, 1, 17) + SEEN_MARGIN)
    assert seen == 1, "way 0 was not corrected"
    calibration = env.cycle

    # aim each request a little earlier or later at the step on its way
    outcomes = []
    offsets = [-45, -40, -35, -30, -25, -20, -15, -10, -5, 0, 5, 10, 20, 40, 80]
    for way, offset in zip(range(1, 16), offsets):
        due = calibration + way * spacing
        await env.until(due - 300)
        before = await env.apb.read(regs.DATA_CORR_COUNT)
        await env.until(due + offset)
        line = lines[way]
        if way % 2:
            txn = env.io.issue(Op.READ_ONCE, line)
            await txn.done.wait()
        else:
            core = env.cores[way]
            txn = core.issue(Op.READ_UNIQUE, line)
            await txn.done.wait()
            core.store(line)
            core.evict(line)
        latency = txn.done_cycle - txn.issue_cycle
        await env.until(due + 400)
        outcomes.append((way, offset, latency, await env.apb.read(regs.DATA_CORR_COUNT) - before))
    await env.quiesce()

    # a second, quiet round must rewrite whatever the first one skipped
    skipped = await env.apb.read(regs.DATA_CORR_COUNT)
    await scrub_on(env, 0)
    await env.cycles(scrub_bound(env, 0, env.sets * 16, 17) + SEEN_MARGIN)
    await scrub_off(env)
    skipped = await env.apb.read(regs.DATA_CORR_COUNT) - skipped
    finals = await read_gains(env, lines[1:])

    wrong = []
    waited = 0
    for way, offset, latency, gained in outcomes:
        env.report(f"way {way}: offset {offset}, latency {latency}, counted", gained)
        waited += latency > plain_latency + 8
        # the request went first (1 + 1), the step went first (1 + 0), or the step skipped it
        # (1); for a ReadUnique the writeback rewrites the line in any order
        if gained not in (1, 2):
            wrong.append(f"way {way}: counted {gained} around its step")
    env.report("requests that took longer than an idle hit", waited)
    env.report("lines the second round corrected", skipped)
    if any(finals):
        wrong.append(f"after a quiet round, reads still counted {finals}")
    assert not wrong, "; ".join(wrong)


@cocotb.test()
async def test_scrub_beside_stalled_agents(dut):
    """R9, scrub half: agents that keep trackers and response lines busy do not stop the walk."""
    env = await setup(dut, max_cycles=200_000, hang_cycles=100_000)
    await env.apb.write(regs.TIMEOUT, 60000)
    await env.apb.write(regs.TRACKER_LIMIT, env.trackers - 2)
    await env.cycles(regs.CONFIG_DELAY + 4)
    lines = await plant(env, 0, 3, 1, bad={0})

    # core 5 takes no data, cores 6 to 10 send no CompAck; all of it in slice 0
    others = [env.lines_in_set(0, set_index, 1, first_tag=40)[0] for set_index in range(8, 60)]
    stalled = env.cores[5]
    stalled.ready_probability = 0.0
    held = [stalled.issue(Op.READ_SHARED, line) for line in others[:10]]
    silent = []
    for index, core in enumerate(env.cores[6:11]):
        core.withhold_comp_ack = True
        silent += [core.issue(Op.READ_SHARED, line) for line in others[10 + 8 * index:18 + 8 * index]]
    await env.cycles(600)
    answered = sum(txn.done.is_set() for txn in silent)
    env.report("requests of the silent cores answered before the scrub", answered)

    interval = 0
    await scrub_on(env, interval)
    bound = scrub_bound(env, interval, position(3, 0) + 1, loaded=True)
    times, seen = await watch_count(env, 1, bound + SEEN_MARGIN)
    await scrub_off(env, interval)
    env.report("cycles until the scrub corrected its line beside the stalled agents",
               times[0] if times else "never")

    stalled.ready_probability = 1.0
    for core in env.cores[6:11]:
        core.withhold_comp_ack = False
    for txn in silent:
        if txn.done.is_set():
            env.agents[txn.agent].send_comp_ack(txn)
    for txn in held + silent:
        await txn.done.wait()
    await env.quiesce()
    assert seen == 1, f"the scrub did not correct slice 0 set 3 way 0 within {bound} cycles"
    assert await read_gains(env, lines) == [0]
