"""The full-size top level: 16 slices of 2,048 sets."""

import time

import cocotb

from tb.env import setup
from tb.messages import Priv
from tb.read_hits import HELD_LINES, placed_lines, place_with_read_once, read_hits
from tb.traffic import ConcurrentCore, final_sweep, run_concurrent, sequential_mix
from test_performance import HIT_LATENCY_LIMIT, HIT_LINES_PER_CYCLE, measure_hit_latency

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


# hit throughput case
PLACED_SETS = 1024
WINDOW = 2500
WINDOWS = 2


@cocotb.test()
async def test_full_size_hit_throughput(dut):
    env = await setup(dut, seed=33, private_capacity=HELD_LINES, snoop_delay=(0, 0),
                      max_cycles=60_000)
    started = time.monotonic()
    lines = placed_lines(env, PLACED_SETS)
    await place_with_read_once(env, lines)
    env.log.info("%d lines placed at cycle %d, %.0f s", len(lines), env.cycle,
                 time.monotonic() - started)

    counts, misses = await read_hits(env, lines, WINDOW, WINDOWS)
    rates = []
    for number, (low, high, reads) in enumerate(counts, 1):
        rates.append(reads / WINDOW / env.num_slices)
        env.report(f"full-size hit throughput, window {number}", f"{rates[-1]:.4f}",
                   f"lines/cycle/slice, {reads} reads in cycles {low} to {high}")
    assert misses == 0, f"{misses} reads missed in a footprint that fits"
    low_windows = [f"{number}: {rate:.4f}" for number, rate in enumerate(rates, 1)
                   if rate < HIT_LINES_PER_CYCLE]
    assert not low_windows, (f"windows below {HIT_LINES_PER_CYCLE} lines/cycle/slice: "
                             + ", ".join(low_windows))
