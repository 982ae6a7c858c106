"""Way flushes that meet requests on the line in their way."""

import cocotb

from tb import regs
from tb.env import setup
from tb.messages import Op, Priv, Err
from tb.traffic import directory_probe

START = 1
FLUSH_WAY = 0
BUSY, DONE = 1, 2
RUN_TIMEOUT = 600

# cycles a core sits on its CompAck, so its hit keeps the line and the way locked
HOLD = 300


def way_value(slice_index, set_index, way):
    return slice_index | way << 4 | set_index << 16


async def wait_flush(env, limit):
    start = env.cycle
    while (status := await env.apb.read(regs.FLUSH_STATUS)) & BUSY:
        assert env.cycle - start < limit, f"way flush still busy after {limit} cycles"
        await env.cycles(8)
    return status


async def flush_behind_hit(env, slice_index, set_index, waiter_op):
    """Way 0 holds a line shared by cores 2 and 3. Core 3's hit holds the way while the
    flush of way 0 queues on the way and core 4 queues on the line."""
    line = env.lines_in_set(slice_index, set_index, 1)[0]
    await env.run(2, Op.READ_SHARED, line)

    holder = env.cores[3]
    holder.comp_ack_delay = HOLD
    hit = holder.issue(Op.READ_SHARED, line)
    await hit.done.wait()
    holder.comp_ack_delay = 0

    # the flush step finds way 0 locked and waits for it
    await env.apb.write(regs.FLUSH_WAY, way_value(slice_index, set_index, 0))
    await env.apb.write(regs.FLUSH_CTRL, START | FLUSH_WAY << 1)
    await env.cycles(20)

    # the request parks on the line behind core 3's tracker
    waiter = env.cores[4].issue(waiter_op, line)
    status = await wait_flush(env, 4 * HOLD)
    await waiter.done.wait()
    await env.quiesce()

    # either order is allowed, but the flush must end DONE and the directory stay exact
    assert status == DONE, f"way flush ended with RegFlushStatus {status:#x}"
    assert hit.err == Err.NONE and waiter.err == Err.NONE, "a request was answered with an error"
    held = sorted(core.index for core in env.cores if core.state(line) != Priv.I)
    assert set(held) <= {2, 3, 4}, f"line {line:#x} held by cores {held}"
    env.scoreboard.check_quiet()
    await directory_probe(env, [line])
    return line


@cocotb.test()
async def test_flush_handed_way_with_read_shared_waiting(dut):
    """A way flush handed its way by a hit, with a ReadShared queued on the line in it."""
    env = await setup(dut)
    await flush_behind_hit(env, 1, 30, Op.READ_SHARED)


@cocotb.test()
async def test_flush_handed_way_with_read_unique_waiting(dut):
    """The same with a ReadUnique queued on the line, which must snoop whoever is left."""
    env = await setup(dut)
    await flush_behind_hit(env, 2, 41, Op.READ_UNIQUE)
