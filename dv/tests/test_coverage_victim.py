"""Set dueling at the ends of the PSEL range, checked against the model's victims."""

import cocotb

from tb.env import setup
from tb.messages import Op
from tb.victim import PSEL_BITS

PSEL_MAX = (1 << PSEL_BITS) - 1


async def probe(env, lines, agent=16):
    for line in lines:
        await env.run(agent, Op.READ_ONCE, line)


@cocotb.test()
async def test_psel_saturates_and_holds(dut):
    env = await setup(dut, ordered=True, seed=11, latency=20, max_cycles=400_000)
    replacement = env.model.slices[1].replacement

    # SRRIP leader misses until PSEL is at its top, then 16 more
    extra = 0
    tag = 1
    while extra < 16:
        for line in env.lines_in_set(1, 0, 16, first_tag=tag):
            await env.run(16, Op.READ_ONCE, line)
            extra += replacement.psel == PSEL_MAX
        tag += 16
    assert replacement.psel == PSEL_MAX
    env.report("slice 1 PSEL in the model", replacement.psel)

    # A counter that wrapped would now send followers back to SRRIP
    follower = env.lines_in_set(1, 9, 24)
    for line in follower:
        await env.run(16, Op.READ_ONCE, line)
    await probe(env, follower)

    # A few BRRIP leader misses move it down from the top without a switch
    brrip = env.lines_in_set(1, 63, 8)
    for line in brrip:
        await env.run(16, Op.READ_ONCE, line)
    assert PSEL_MAX - 8 <= replacement.psel < PSEL_MAX
    for line in follower[::2]:
        await env.run(16, Op.READ_ONCE, line)
    await probe(env, follower)
    env.report("DRRIP victims checked", env.scoreboard.counts["victims"])
