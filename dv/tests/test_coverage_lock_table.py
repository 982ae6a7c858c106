"""A request that waits on a line's lock and then ends with an error."""

import cocotb

from tb import regs
from tb.env import setup
from tb.messages import Op, Priv, Err
from test_errors import INJECT_TAG_DOUBLE, KIND_TAG, arm, log_problems

SLICE = 1
SET = 30


@cocotb.test()
async def test_waiter_ends_with_tag_error(dut):
    """Core 5 misses on line X in an empty set with a two-bit tag injection armed, so X's own way
    becomes uncorrectable when it is allocated. Core 6 asks for X while core 5's miss holds it.
    Core 6 then finds no good copy of X and gets ErrTag, and the way that core 5 left it must not
    hold up the next miss of another line in that set."""
    env = await setup(dut)
    lines = env.lines_in_set(SLICE, SET, 3)
    line = lines[0]
    await arm(env, SLICE, INJECT_TAG_DOUBLE)

    first = env.cores[5].issue(Op.READ_SHARED, line)
    await env.cycles(4)
    second = env.cores[6].issue(Op.READ_SHARED, line)
    await first.done.wait()
    await second.done.wait()
    await env.quiesce()

    assert first.err == Err.NONE and first.grant == Priv.S, (first.err, first.grant)
    assert second.response == "comp" and second.err == Err.TAG, \
        f"the waiter got {second.response} with {second.err.name}, not a Comp with ErrTag"
    assert env.cores[6].state(line) == Priv.I
    problems = await log_problems(env, KIND_TAG, slice_index=SLICE, set_index=SET)
    assert not problems, "; ".join(problems)

    # misses in the set are refused while the bad way stays, and in other sets they go on
    reads = env.scoreboard.counts["memory_reads"]
    third = await env.cores[7].request(Op.READ_SHARED, lines[1])
    assert third.err == Err.TAG, f"a miss in the set answered {third.err.name}"
    assert env.scoreboard.counts["memory_reads"] == reads, "a miss in the set read memory"
    await env.quiesce()
    await env.apb.write(regs.ERR_STATUS, 1)
    other = env.lines_in_set(SLICE, SET + 1, 1)[0]
    txn = await env.cores[7].request(Op.READ_SHARED, other)
    assert txn.err == Err.NONE, "a miss in another set was refused"
