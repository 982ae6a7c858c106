"""Way flushes woken from their way's queue, next to the cases of test_flush_races."""

import cocotb

from tb import regs
from tb.env import setup
from tb.messages import Op, Priv, Err
from tb.traffic import directory_probe
from test_errors import INJECT_TAG_DOUBLE, arm
from test_flush_races import DONE, FLUSH_WAY, HOLD, START, way_value, wait_flush


async def start_flush(env, slice_index, set_index, way):
    await env.apb.write(regs.FLUSH_WAY, way_value(slice_index, set_index, way))
    await env.apb.write(regs.FLUSH_CTRL, START | FLUSH_WAY << 1)


async def settle(env, status, txns, line, allowed, exact=None):
    await env.quiesce()
    assert status == DONE, f"way flush ended with RegFlushStatus {status:#x}"
    for txn in txns:
        assert txn.err == Err.NONE, f"{txn.describe()} was answered with error {txn.err}"
    held = sorted(core.index for core in env.cores if core.state(line) != Priv.I)
    assert set(held) <= allowed, f"line {line:#x} held by cores {held}"
    assert exact is None or held == exact, f"line {line:#x} held by cores {held}, expected {exact}"
    env.scoreboard.check_quiet()
    await directory_probe(env, [line])


@cocotb.test()
async def test_flush_adopts_two_waiters(dut):
    """Two requests queue on the line behind the hit, so the woken flush takes over a chain of two."""
    env = await setup(dut)
    slice_index, set_index = 1, 33
    line = env.lines_in_set(slice_index, set_index, 1)[0]
    await env.run(2, Op.READ_SHARED, line)

    holder = env.cores[3]
    holder.comp_ack_delay = HOLD
    hit = holder.issue(Op.READ_SHARED, line)
    await hit.done.wait()
    holder.comp_ack_delay = 0

    await start_flush(env, slice_index, set_index, 0)
    await env.cycles(20)

    # both park on the line, core 4 first
    first = env.cores[4].issue(Op.READ_SHARED, line)
    await env.cycles(20)
    second = env.cores[5].issue(Op.READ_UNIQUE, line)
    status = await wait_flush(env, 4 * HOLD)
    await first.done.wait()
    await second.done.wait()

    # the ReadUnique came last in the line's queue, so it must own the line alone
    await settle(env, status, [hit, first, second], line, {2, 3, 4, 5}, exact=[5])


@cocotb.test()
async def test_flush_woken_by_miss_that_filled_way(dut):
    """The flush parks on an invalid way that a miss is filling, so it wakes with a new line."""
    env = await setup(dut)
    slice_index, set_index = 2, 57
    line = env.lines_in_set(slice_index, set_index, 1)[0]

    holder = env.cores[3]
    holder.comp_ack_delay = HOLD
    miss = holder.issue(Op.READ_SHARED, line)

    # the miss has taken way 0 by its T5, well before memory answers
    await env.cycles(12)
    await start_flush(env, slice_index, set_index, 0)
    await env.cycles(10)
    waiter = env.cores[4].issue(Op.READ_SHARED, line)

    await miss.done.wait()
    holder.comp_ack_delay = 0
    status = await wait_flush(env, 6 * HOLD)
    await waiter.done.wait()
    await settle(env, status, [miss, waiter], line, {3, 4})


@cocotb.test()
async def test_flush_adopts_dirty_line(dut):
    """A core owns the line Modified, so the adopted flush writes it back before the waiter reads."""
    env = await setup(dut)
    slice_index, set_index = 3, 90
    line = env.lines_in_set(slice_index, set_index, 1)[0]

    owner = env.cores[3]
    owner.comp_ack_delay = HOLD
    unique = owner.issue(Op.READ_UNIQUE, line)
    await unique.done.wait()
    owner.store(line)

    await start_flush(env, slice_index, set_index, 0)
    await env.cycles(20)
    waiter = env.cores[4].issue(Op.READ_SHARED, line)

    owner.comp_ack_delay = 0
    status = await wait_flush(env, 6 * HOLD)
    await waiter.done.wait()
    await settle(env, status, [unique, waiter], line, {3, 4})


@cocotb.test()
async def test_flush_woken_with_way_invalidated(dut):
    """A CleanInvalid by address holds the way, so the flush wakes with the way but no line."""
    env = await setup(dut)
    slice_index, set_index = 1, 77
    line = env.lines_in_set(slice_index, set_index, 1)[0]
    await env.run(2, Op.READ_SHARED, line)

    # core 2 answers the CleanInvalid's snoop late, which keeps the way locked
    env.cores[2].snoop_delay = (HOLD, HOLD)
    clean = env.io.issue(Op.CLEAN_INVALID, line)
    await env.cycles(20)
    await start_flush(env, slice_index, set_index, 0)
    await env.cycles(20)
    waiter = env.cores[4].issue(Op.READ_SHARED, line)

    await clean.done.wait()
    env.cores[2].snoop_delay = (0, 8)
    status = await wait_flush(env, 6 * HOLD)
    await waiter.done.wait()
    await settle(env, status, [clean, waiter], line, {4})


@cocotb.test()
async def test_flush_adopts_with_miss_queued_on_way(dut):
    """A miss restricted to way 0 queues on the way behind the flush, and a read queues on the line."""
    env = await setup(dut)
    slice_index, set_index = 2, 19
    line, other = env.lines_in_set(slice_index, set_index, 2)
    await env.set_mode(slice_index, masks=True)
    await env.set_way_mask(1, 0x0001)
    await env.run(2, Op.READ_SHARED, line)

    holder = env.cores[3]
    holder.comp_ack_delay = HOLD
    hit = holder.issue(Op.READ_SHARED, line)
    await hit.done.wait()
    holder.comp_ack_delay = 0

    await start_flush(env, slice_index, set_index, 0)
    await env.cycles(20)

    # class 1 may only fill way 0, so its miss waits for that way behind the flush
    filler = env.cores[5].issue(Op.READ_SHARED, other, cls=1)
    await env.cycles(20)
    waiter = env.cores[4].issue(Op.READ_SHARED, line)

    status = await wait_flush(env, 6 * HOLD)
    await filler.done.wait()
    await waiter.done.wait()
    assert filler.done_cycle > hit.done_cycle + HOLD, "the class 1 miss did not wait for way 0"
    await settle(env, status, [hit, filler, waiter], line, {2, 3, 4})
    held = sorted(core.index for core in env.cores if core.state(other) != Priv.I)
    assert held == [5], f"line {other:#x} held by cores {held}"
    await directory_probe(env, [other])


@cocotb.test()
async def test_flush_woken_on_uncorrectable_way(dut):
    """The hit's own row write makes way 0 uncorrectable, so the woken flush finds no line to adopt."""
    env = await setup(dut)
    slice_index, set_index = 3, 71
    line = env.lines_in_set(slice_index, set_index, 1)[0]
    await env.run(2, Op.READ_SHARED, line)
    await arm(env, slice_index, INJECT_TAG_DOUBLE)

    holder = env.cores[3]
    holder.comp_ack_delay = HOLD
    hit = holder.issue(Op.READ_SHARED, line)
    await hit.done.wait()
    holder.comp_ack_delay = 0

    await start_flush(env, slice_index, set_index, 0)
    await env.cycles(20)
    waiter = env.cores[4].issue(Op.READ_SHARED, line)

    # the line is lost with its tag, so the waiter misses in a set with a bad way
    status = await wait_flush(env, 6 * HOLD)
    await waiter.done.wait()
    await env.quiesce()
    assert status == DONE, f"way flush ended with RegFlushStatus {status:#x}"
    assert hit.err == Err.NONE, f"the hit was answered with error {hit.err}"
    assert waiter.response == "comp" and waiter.err == Err.TAG, (waiter.response, waiter.err)
