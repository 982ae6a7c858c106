"""Flush engine and scrubber: way and range flushes, write errors, invalid values, scrub walks."""

import cocotb

from tb import regs
from tb.env import setup
from tb.messages import Op, Priv, Err
from tb.traffic import ConcurrentCore, final_sweep
from test_errors import KIND_WRITE, KIND_DATA, INJECT_DATA_DOUBLE, INJECT_TAG_SINGLE, inject
from test_errors import log_problems

START = 1
FLUSH_WAY, FLUSH_CLEAN_SHARED, FLUSH_CLEAN_INVALID = 0, 1, 2
BUSY, DONE, ERROR = 1, 2, 4
SCRUB_ENABLE = 1
ERR_DROP_COUNT = 0x0618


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
    await set_range(env, 0x6000, 0x6000 + 4095)
    await env.apb.write(regs.FLUSH_CTRL, START | FLUSH_CLEAN_INVALID << 1)
    assert (await env.apb.read(regs.FLUSH_STATUS)) & BUSY, "BUSY clear during a 4096-line flush"
    await env.apb.write(regs.FLUSH_CTRL, START | FLUSH_WAY << 1, expect_error=True)
    await env.apb.write(regs.FLUSH_CTRL, START | FLUSH_CLEAN_SHARED << 1, expect_error=True)
    status, _ = await wait_flush(env, limit=50_000)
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
    for core, line in enumerate(lines[:64:4]):
        await env.run(core % 16, Op.READ_UNIQUE, line)
        env.cores[core % 16].store(line)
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
async def test_flush_steps_do_not_count_for_agent_zero(dut):
    """Maintenance trackers retire beside core 0 at its limit; core 0 gets no extra tracker."""
    env = await setup(dut)
    await env.apb.write(regs.TIMEOUT, 60000)
    await env.apb.write(regs.TRACKER_LIMIT, 2)
    await env.cycles(regs.CONFIG_DELAY + 4)
    lines = list(range(0x4_0000, 0x4_0000 + 1024))
    for core, line in enumerate(lines[:256:8]):
        await env.run(1 + core % 15, Op.READ_UNIQUE, line)
        env.cores[1 + core % 15].store(line)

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
    await final_sweep(env, lines[:256:8])


# Scrub

SCRUB_Q = 5  # per tracker: Q is 5 * TRACKERS cycles


def scrub_bound(env, interval, ways, loaded=False):
    """Cycles within which the walk reaches its ways-th way, from the Maintenance section."""
    wait = SCRUB_Q * env.trackers
    return ways * (interval + 1 + wait) if loaded else ways * (interval + 1) + wait


async def scrub_on(env, interval):
    await env.apb.write(regs.SCRUB_CTRL, SCRUB_ENABLE | interval << 16)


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
    env = await setup(dut)
    wanted = {}
    quarter = env.sets // env.num_slices
    for slice_index in range(env.num_slices):
        # distinct sets everywhere, so no two errors are found in the same cycle
        places = [(64 * k + 16 * slice_index + 3, (5 * k + slice_index) % 16) for k in range(4)]
        places.append(((slice_index + 1) * quarter - 1, 15))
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
    bound = scrub_bound(env, interval, env.sets * 16)
    found = await collect_logged(env, wanted, bound + 200)
    await env.apb.write(regs.SCRUB_CTRL, interval << 16)
    for key, (cycles, kind, beat) in sorted(found.items()):
        env.report(f"cycles until the scrub logged slice {key[0]} set {key[1]} way {key[2]}", cycles)
    missing = [key for key in wanted if key not in found]
    assert not missing, f"not logged within {bound + 200} cycles: {missing}"
    late = {key: value[0] for key, value in found.items() if value[0] > bound}
    assert not late, f"logged after the bound of {bound} cycles: {late}"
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
    bound = scrub_bound(env, interval, 3 * 16, loaded=True)
    found = await collect_logged(env, {(1, 2, 0): bad}, max(0, enabled + bound - env.cycle))
    for stream in streams:
        env.hooks.remove(stream.tick)
    await env.apb.write(regs.SCRUB_CTRL, interval << 16)
    await env.quiesce()
    env.report("hit throughput with the scrub every cycle", f"{rate:.3f}", "lines/cycle/slice")
    assert rate >= 0.45, f"{rate:.3f} lines/cycle/slice with the scrub on, target 0.45"
    assert found, f"the scrub did not reach slice 1 set 2 way 0 within {bound} cycles under traffic"
