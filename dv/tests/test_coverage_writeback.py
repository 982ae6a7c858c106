"""Dirty victims of one slice against slow memory writes, until the writeback buffer is full."""

import cocotb

from tb.env import setup
from tb.traffic import ConcurrentCore, final_sweep, run_concurrent

WRITEBACK_ENTRIES = 40
# about 570 CPU seconds, past the default limit on a loaded machine
RUN_TIMEOUT = 1200


@cocotb.test()
async def test_writeback_buffer_full(dut):
    env = await setup(dut, seed=31, ready_probability=0.8, memory_ready=0.7, private_capacity=6,
                      store_after_unique=1.0, latency=40, hang_cycles=20_000)
    # B arrives long after W, so writes pile up in the buffer
    env.memory.write_latency = 3_000
    memory = env.memory.slices[2]
    peak = 0

    def watch():
        nonlocal peak
        outstanding = len(memory.writes_outstanding)
        if outstanding > WRITEBACK_ENTRIES:
            env.scoreboard.fail(f"slice 2 has {outstanding} memory writes outstanding")
        peak = max(peak, outstanding)

    env.hooks.append(watch)
    lines = [line for set_index in range(33, 41) for line in env.lines_in_set(2, set_index, 28)]
    streams = [ConcurrentCore(env, core, lines, 50, depth=4,
                              mix=dict(read_unique=0.9, evict=0.2)) for core in range(16)]
    await run_concurrent(env, streams)
    await final_sweep(env, lines)
    env.hooks.remove(watch)
    env.report("slice 2 peak memory writes outstanding", peak)
    env.report("slice 2 memory writes", memory.write_count)
    assert peak == WRITEBACK_ENTRIES, f"the writeback buffer never filled: peak {peak}"
