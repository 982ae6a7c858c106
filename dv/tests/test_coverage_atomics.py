"""Atomics of one slice while slow readers keep the response queue full."""

import cocotb

from tb.env import setup
from tb.messages import Op, Err
from tb.traffic import ConcurrentCore, final_sweep, run_concurrent
from test_robust import warm

SLICE = 1
ATOMIC_CORES = range(8)
LINES_PER_CORE = 6
ROUNDS = 8


@cocotb.test()
async def test_atomics_behind_slow_readers(dut):
    """Cores 0 to 7 run adds on lines of their own that hit, while cores 8 to 15 miss on other
    lines of the same slice and every agent takes RDAT rarely. Atomic results and fills then
    wait for the array's write port. Then all 16 cores run adds alone, with RDAT taken even more
    rarely, so that atomics wait in every stage. Every old value is checked by the scoreboard,
    and every sum is read back at the end."""
    env = await setup(dut, seed=45, hang_cycles=40_000, max_cycles=400_000)
    owned = {core: [line for set_index in range(100 + 2 * core, 102 + 2 * core)
                    for line in env.lines_in_set(SLICE, set_index, LINES_PER_CORE // 2)]
             for core in ATOMIC_CORES}
    cold = [line for set_index in range(140, 148)
            for line in env.lines_in_set(SLICE, set_index, 20)]
    await warm(env, [line for lines in owned.values() for line in lines])
    for agent in env.agents:
        agent.ready_probability = 0.15

    answered = []

    async def adder(core, rounds=ROUNDS):
        for round_index in range(rounds):
            txns = []
            for index, line in enumerate(owned[core]):
                operand = (core + 1) << (8 * (index % 4)) | round_index
                txns.append(env.cores[core].issue(Op.ATOMIC, line, atomic_op=0, atomic_size=1,
                                                  offset=8 * (round_index % 8),
                                                  operand=operand))
            for txn in txns:
                await txn.done.wait()
                answered.append(txn)

    readers = [ConcurrentCore(env, core, cold, 40, depth=6, mix=dict(read_once=0.3))
               for core in range(8, 16)]
    tasks = [cocotb.start_soon(adder(core)) for core in ATOMIC_CORES]
    await run_concurrent(env, readers, settle=False)
    for task in tasks:
        await task
    for agent in env.agents:
        agent.ready_probability = 1.0
    await env.quiesce()
    env.scoreboard.check_quiet()

    # atomics alone, from every core, so that nothing but their own results holds them
    for core in range(8, 16):
        owned[core] = [line for set_index in range(100 + 2 * core, 102 + 2 * core)
                       for line in env.lines_in_set(SLICE, set_index, LINES_PER_CORE // 2)]
    await warm(env, [line for core in range(8, 16) for line in owned[core]])
    for agent in env.agents:
        agent.ready_probability = 0.05
    tasks = [cocotb.start_soon(adder(core, 4)) for core in range(16)]
    for task in tasks:
        await task
    for agent in env.agents:
        agent.ready_probability = 1.0
    await env.quiesce()
    env.scoreboard.check_quiet()

    errors = [txn.describe() for txn in answered if txn.response != "atomic" or txn.err != Err.NONE]
    assert not errors, f"atomics answered with errors: {errors[:4]}"
    assert len(answered) == (len(ATOMIC_CORES) * ROUNDS + 16 * 4) * LINES_PER_CORE
    await final_sweep(env, [line for lines in owned.values() for line in lines] + cold)
    env.report("atomics behind slow readers", len(answered))
