"""The full-size top level: 16 slices of 2,048 sets."""

import time

import cocotb

from tb.env import setup
from tb.messages import Op, Priv
from tb.traffic import ConcurrentCore, final_sweep, run_concurrent, sequential_mix
from test_performance import (HIT_LATENCY_LIMIT, measure_hit_latency, measure_hit_throughput,
                              place_lines)

TOPLEVEL_PARAMETERS = dict(NUM_SLICES=16, SETS=2048, TRACKERS=48)
# Each test took 754 to 819 s of wall time on 2 shared cores, so the runner's limit
# leaves room for a loaded machine; the testbench's cycle watchdog still ends a hang.
RUN_TIMEOUT = 1800


@cocotb.test()
async def test_full_size_flows_and_latency(dut):
    env = await setup(dut, ordered=True, seed=31)
    assert env.num_slices == 16 and env.sets == 2048
    lines = []
    for slice_index in (0, 7, 15):
        lines += env.lines_in_set(slice_index, 2047 - slice_index, 18)
    await sequential_mix(env, lines, 40)
    env.ordered = False
    worst = await measure_hit_latency(env, samples=6)
    env.report("full-size unloaded read-hit latency (worst of 6)", worst, "cycles")
    assert worst <= HIT_LATENCY_LIMIT


@cocotb.test()
async def test_full_size_concurrent_mix(dut):
    env = await setup(dut, seed=32, ready_probability=0.8, memory_ready=0.8)
    lines = []
    for slice_index in range(16):
        lines += env.lines_in_set(slice_index, 1000 + slice_index, 18)
    streams = [ConcurrentCore(env, core, lines, 20, depth=6, cls=core % 3) for core in range(16)]
    await run_concurrent(env, streams)
    await final_sweep(env, lines[::5])
    assert env.cores[0].state(lines[0]) in (Priv.I, Priv.S, Priv.E, Priv.M)


class ReadSharedOrEvict:
    """A core that every cycle evicts a line while it holds more than its capacity,
    and otherwise reads a line it does not hold."""

    def __init__(self, core, lines, depth):
        self.core = core
        self.lines = lines
        self.depth = depth

    def _free(self, line):
        core = self.core
        return (core.state(line) == Priv.I and not core.busy(line)
                and not any(pending[1] == line for pending in core.pending_snoops))

    def tick(self):
        core = self.core
        if core.outstanding() >= self.depth:
            return
        if len(core.lines) > core.capacity:
            victim = core.victim_line()
            if victim is not None:
                core.evict(victim)
                return
        line = core.rng.choice(self.lines)
        while not self._free(line):
            line = core.rng.choice(self.lines)
        core.issue(Op.READ_SHARED, line)


@cocotb.test()
async def test_full_size_hit_throughput(dut):
    env = await setup(dut, seed=33, private_capacity=8, max_cycles=100_000)
    started = time.monotonic()
    # consecutive lines are in consecutive slices, so each core's fills walk all 16 slices
    lines = [env.lines_in_set((set_index + step) % 16, set_index, 1)[0]
             for set_index in range(1024) for step in range(16)]
    await place_lines(env, lines, depth=64, latency=20)
    env.log.info("%d lines placed at cycle %d, %.0f s", len(lines), env.cycle,
                 time.monotonic() - started)

    # 200 in flight is more than the REQ credits let out, so the credits set the pace
    streams = [ReadSharedOrEvict(core, lines, depth=200) for core in env.cores]
    await measure_hit_throughput(env, [stream.tick for stream in streams],
                                 "full-size hit throughput", warm_up=300, measured=2500)
