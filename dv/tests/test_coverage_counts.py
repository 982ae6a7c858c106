"""Threshold crossings that land in the same cycle as a swap of the counts."""

import cocotb

from tb import regs
from tb.env import setup
from tb.messages import Op, Tier
from test_counts import IO, secure_source

SWAP_VALUE = 40
PHASES = 8


async def swap_around_event(env, source, select, value, delay):
    """One cross-core eviction of class 1 with back-to-back swaps from delay cycles after its
    request on. Returns the eviction's transaction."""
    await env.apb.write(regs.SWAP_SELECT, select)
    line = source._line()
    task = cocotb.start_soon(env.run(IO, Op.READ_ONCE, line, 1))
    await env.cycles(delay)
    while not task.done():
        await env.apb.write(regs.SWAP_DATA, value)
    txn = await task
    assert txn.expected.victim.tier == Tier.RANDOM
    await env.run(source._next_holder(), Op.READ_SHARED, line, 0)
    return txn


@cocotb.test()
async def test_crossing_during_swap(dut):
    """Swaps of another count and then of the crossing count itself, every cycle around an
    eviction that brings the cross-core count of class 1 to its threshold. The crossing is never
    lost, and a swap of the crossing count takes the event into the value it latches."""
    env = await setup_source(dut)
    source = env.source

    # Another count swapped: the crossing count moves by exactly one
    other = (0 << 4) | 5
    for phase in range(PHASES):
        before = await env.apb.read(regs.per_class(regs.XCORE_COUNT, 1))
        await env.apb.write(regs.per_class(regs.XCORE_THRESH, 1), before + 1)
        await swap_around_event(env, source, other, SWAP_VALUE + phase, phase)
        after = await env.apb.read(regs.per_class(regs.XCORE_COUNT, 1))
        alarm = await env.apb.read(regs.XCORE_ALARM)
        swapped = await env.apb.read(regs.per_class(regs.RAND_COUNT, 5))
        assert after == before + 1, f"phase {phase}: count {before} went to {after}"
        assert alarm >> 1 & 1, f"phase {phase}: the crossing to {before + 1} set no alarm"
        assert swapped == SWAP_VALUE + phase, f"phase {phase}: the swapped count reads {swapped}"
        await env.apb.write(regs.XCORE_ALARM, 0xFFFF)

    # The crossing count itself swapped, each swap read back, with every written value one
    # below the threshold so that the event crosses whichever swap it lands beside
    await env.apb.write(regs.per_class(regs.XCORE_COUNT, 1), SWAP_VALUE)
    await env.apb.write(regs.per_class(regs.XCORE_THRESH, 1), SWAP_VALUE + 1)
    await env.apb.write(regs.SWAP_SELECT, (1 << 4) | 1)
    for phase in range(PHASES):
        line = source._line()
        task = cocotb.start_soon(env.run(IO, Op.READ_ONCE, line, 1))
        await env.cycles(phase)
        latched = []
        while not task.done():
            await env.apb.write(regs.SWAP_DATA, SWAP_VALUE)
            latched.append(await env.apb.read(regs.SWAP_DATA))
        txn = await task
        assert txn.expected.victim.tier == Tier.RANDOM
        count = await env.apb.read(regs.per_class(regs.XCORE_COUNT, 1))
        alarm = await env.apb.read(regs.XCORE_ALARM)
        gained = sum(value - SWAP_VALUE for value in latched) + count - SWAP_VALUE
        assert gained == 1, f"phase {phase}: the swaps account for {gained} events, not 1 " \
                            f"(latched {latched}, count {count})"
        assert alarm >> 1 & 1, f"phase {phase}: the crossing beside a swap of its count was lost"
        await env.apb.write(regs.XCORE_ALARM, 0xFFFF)
        await env.apb.write(regs.per_class(regs.XCORE_COUNT, 1), SWAP_VALUE)
        await env.run(source._next_holder(), Op.READ_SHARED, line, 0)
    assert await env.apb.read(regs.RAND_ALARM) == 0


async def setup_source(dut):
    env = await setup(dut, ordered=True, seed=41)
    env.source = await secure_source(env)
    # the swaps change the counts under the model, so this test checks them itself
    env.counts.enabled = False
    return env
