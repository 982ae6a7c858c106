"""Random mixes on fixed seeds: cache-fitting and thrashing footprints."""

import cocotb

from tb.env import setup
from tb.traffic import (ConcurrentCore, SliceOrderedMix, final_sweep, run_concurrent,
                        sequential_mix)


def footprint(env, lines_per_set, sets, first_set=40):
    lines = []
    for slice_index in range(env.num_slices):
        for set_index in range(first_set, first_set + sets):
            lines += env.lines_in_set(slice_index, set_index, lines_per_set)
    return lines


@cocotb.test()
async def test_sequential_fitting(dut):
    env = await setup(dut, ordered=True, seed=11)
    await sequential_mix(env, footprint(env, 10, 2), 100)
    env.report("sequential fitting victims checked", env.scoreboard.counts["victims"])


@cocotb.test()
async def test_sequential_thrashing(dut):
    env = await setup(dut, ordered=True, seed=12, private_capacity=8, store_after_unique=0.7)
    lines = env.lines_in_set(0, 70, 22) + env.lines_in_set(3, 71, 22)
    await sequential_mix(env, lines, 100, mix=dict(evict=0.3))
    env.report("sequential thrashing victims checked", env.scoreboard.counts["victims"])


@cocotb.test()
async def test_sequential_secure_thrashing(dut):
    env = await setup(dut, ordered=True, seed=13, private_capacity=12, store_after_unique=0.5)
    await env.set_all_modes(secure=True)
    await env.set_quota(1, 3)
    await sequential_mix(env, env.lines_in_set(2, 63, 24), 120)
    env.report("secure thrashing victims checked", env.scoreboard.counts["victims"])


@cocotb.test()
async def test_concurrent_fitting(dut):
    env = await setup(dut, seed=21, ready_probability=0.7, memory_ready=0.7, store_after_unique=0.5)
    lines = footprint(env, 12, 4)
    streams = [ConcurrentCore(env, core, lines, 40, depth=6, cls=core % 4) for core in range(16)]
    await run_concurrent(env, streams)
    await final_sweep(env, lines[::3])
    env.report("concurrent fitting reads", env.scoreboard.counts["reads"])


@cocotb.test()
async def test_concurrent_thrashing(dut):
    env = await setup(dut, seed=22, ready_probability=0.6, memory_ready=0.6, private_capacity=10,
                      store_after_unique=0.8)
    lines = footprint(env, 40, 1, first_set=65)
    streams = [ConcurrentCore(env, core, lines, 25, depth=4, cls=core % 2,
                              mix=dict(read_unique=0.6, evict=0.15)) for core in range(16)]
    await run_concurrent(env, streams)
    await final_sweep(env, lines[::2])
    env.report("concurrent thrashing memory writes", env.scoreboard.counts["memory_writes"])


@cocotb.test()
async def test_concurrent_secure_masks(dut):
    env = await setup(dut, seed=23, ready_probability=0.8, private_capacity=12, store_after_unique=0.5)
    await env.set_all_modes(secure=True, masks=True)
    await env.set_way_mask(0, 0x00FF)
    await env.set_way_mask(1, 0xFF00)
    await env.set_quota(0, 4)
    lines = footprint(env, 30, 1, first_set=70)
    streams = [ConcurrentCore(env, core, lines, 25, depth=4, cls=core % 2) for core in range(16)]
    await run_concurrent(env, streams)
    await final_sweep(env, lines[::2])


@cocotb.test()
async def test_slice_ordered_thrashing(dut):
    """Every slice busy at once, each victim still checked against the model."""
    env = await setup(dut, ordered="slice", seed=15, private_capacity=10,
                      store_after_unique=0.7)
    mix = SliceOrderedMix(env, footprint(env, 26, 2), 240, mix=dict(evict=0.3))
    await mix.run()
    env.report("slice-ordered victims checked", env.scoreboard.counts["victims"])


@cocotb.test()
async def test_slice_ordered_secure(dut):
    env = await setup(dut, ordered="slice", seed=16, private_capacity=10,
                      store_after_unique=0.5)
    await env.set_all_modes(secure=True, masks=True)
    await env.set_way_mask(1, 0x0FF0)
    await env.set_quota(2, 2)
    await env.set_quota(3, 5)
    mix = SliceOrderedMix(env, footprint(env, 22, 1, first_set=65), 240)
    await mix.run()
    env.report("slice-ordered secure victims checked", env.scoreboard.counts["victims"])


@cocotb.test()
async def test_concurrent_thrashing_clean(dut):
    """Thrashing with shared and exclusive copies but no writes: back-invalidations without data."""
    env = await setup(dut, seed=24, ready_probability=0.6, memory_ready=0.6, private_capacity=10)
    lines = footprint(env, 40, 1, first_set=66)
    mix = dict(read_unique=0.3, evict=0.2)
    streams = [ConcurrentCore(env, core, lines, 25, depth=4, cls=core % 2, mix=mix)
               for core in range(16)]
    for stream in streams:
        stream.mix["store"] = 0.0
    await run_concurrent(env, streams)
    await final_sweep(env, lines[::2])
