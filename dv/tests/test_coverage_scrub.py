"""A scrub step on a valid way whose tag is uncorrectable."""

import cocotb

from tb import regs
from tb.env import setup
from tb.messages import Op, Err
from test_errors import INJECT_DATA_SINGLE, INJECT_TAG_DOUBLE, KIND_TAG, arm, log_problems
from test_maintenance import SEEN_MARGIN, plant, position, scrub_bound, scrub_off, scrub_on

SLICE = 1
SET = 2
WAYS = 4
ERR_DROP_COUNT = 0x0618


@cocotb.test()
async def test_scrub_step_over_uncorrectable_tag(dut):
    """Way 0 of slice 1 set 2 holds a line with a one-bit data error, and its tag then takes a
    two-bit error. The walk over that set must not read or rewrite the line, so nothing is
    counted in RegDataCorrCount, while every pass that reads the set logs the tag way again."""
    env = await setup(dut, ordered=True, seed=47)
    lines = await plant(env, SLICE, SET, WAYS, bad=(0,), kind=INJECT_DATA_SINGLE)

    # the hit's row write flips two bits of the lowest valid way, way 0
    await arm(env, SLICE, INJECT_TAG_DOUBLE)
    await env.run(16, Op.READ_ONCE, lines[2])
    env.ordered = False
    await env.apb.write(regs.DATA_CORR_COUNT, 0)
    await env.apb.write(ERR_DROP_COUNT, 0)
    assert (await env.apb.read(regs.ERR_STATUS)) & 1 == 0, "an error was logged before the scrub"
    reads = env.scoreboard.counts["memory_reads"]
    writes = env.scoreboard.counts["memory_writes"]

    interval = 0
    await scrub_on(env, interval)
    await env.cycles(scrub_bound(env, interval, position(SET, 15) + 1, WAYS) + SEEN_MARGIN)
    await scrub_off(env, interval)
    await env.quiesce()
    await env.cycles(20)

    corrected = await env.apb.read(regs.DATA_CORR_COUNT)
    dropped = await env.apb.read(ERR_DROP_COUNT)
    env.report("tag errors counted beside the logged one during the walk", dropped)
    assert corrected == 0, f"the scrub read the line behind the bad tag: {corrected} corrections"
    problems = await log_problems(env, KIND_TAG, slice_index=SLICE, set_index=SET, way=0)
    assert not problems, "; ".join(problems)
    # one pass per step of the set, each logging the way
    assert dropped >= 15, f"only {dropped + 1} passes over set {SET} logged the bad way"
    assert env.scoreboard.counts["memory_reads"] == reads, "the scrub read memory"
    assert env.scoreboard.counts["memory_writes"] == writes, "the scrub wrote memory"

    # the good ways still hit with the right data, and a miss in the set is still refused
    for line in lines[1:]:
        txn = await env.io.request(Op.READ_ONCE, line)
        assert txn.err == Err.NONE, f"hit on a good way answered {txn.err.name}"
    txn = await env.cores[4].request(Op.READ_SHARED, env.lines_in_set(SLICE, SET, WAYS + 1)[-1])
    assert txn.err == Err.TAG, f"a miss in the set answered {txn.err.name}"
    await env.quiesce()
    await env.apb.write(regs.ERR_STATUS, 1)
