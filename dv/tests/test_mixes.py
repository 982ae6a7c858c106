"""Cache-fitting and thrashing cores sharing a few sets: back-invalidations in each mode."""

import cocotb

from tb.env import setup
from tb.traffic import ConcurrentCore, run_concurrent

FITTING = list(range(8))
THRASHING = list(range(8, 16))
FITTING_CLASS = 0
THRASHING_CLASS = 1


async def mix(dut, seed, secure, masks):
    env = await setup(dut, seed=seed, ready_probability=0.9, private_capacity=64,
                      store_after_unique=0.5)
    await env.set_all_modes(secure=secure, masks=masks)
    env.counts.enable()
    if masks:
        await env.set_way_mask(FITTING_CLASS, 0x00FF)
        await env.set_way_mask(THRASHING_CLASS, 0xFF00)
    sets = []
    for slice_index in range(env.num_slices):
        for set_index in (100, 101):
            sets.append(env.lines_in_set(slice_index, set_index, 64))
    streams = []
    for index, core in enumerate(FITTING):
        # one line in every shared set: the fitting cores fill half of each set
        own = [lines[index] for lines in sets]
        streams.append(ConcurrentCore(env, core, own, 40, depth=2, cls=FITTING_CLASS,
                                      mix=dict(evict=0.3, read_unique=0.2, read_once=0.0)))
    for index, core in enumerate(THRASHING):
        env.cores[core].capacity = 8
        stream = [lines[8 + n] for lines in sets for n in range(32)]
        streams.append(ConcurrentCore(env, core, stream, 60, depth=4, cls=THRASHING_CLASS,
                                      mix=dict(evict=0.1, read_unique=0.2, read_once=0.2)))
    await run_concurrent(env, streams)

    events, problems = env.counts.observer.events()
    assert not problems, problems[:3]
    requests = sum(stream.issued for stream in streams)
    cross = [event for event in events
             if event.core_valid & ~(1 << event.agent if event.agent < 16 else 0)]
    on_fitting = [event for event in cross if event.agent in THRASHING
                  and any(event.core_valid >> core & 1 for core in FITTING)]
    mode = ("secure" if secure else "DRRIP") + (" with way masks" if masks else "")
    env.report(f"{mode}: back-invalidations per 1000 requests",
               f"{1000 * len(cross) / requests:.1f}")
    env.report(f"{mode}: fitting cores' lines back-invalidated by thrashing cores per 1000 "
               "requests", f"{1000 * len(on_fitting) / requests:.1f}")
    env.report(f"{mode}: requests", requests)
    assert requests >= 600, f"only {requests} requests were made"
    return env, cross, on_fitting


@cocotb.test()
async def test_mix_drrip(dut):
    env, cross, on_fitting = await mix(dut, 51, secure=False, masks=False)
    assert cross, "the thrashing cores never back-invalidated a line"


@cocotb.test()
async def test_mix_drrip_masks(dut):
    env, cross, on_fitting = await mix(dut, 52, secure=False, masks=True)
    # the two classes own disjoint ways, so the thrashing class never reaches a fitting line
    assert not on_fitting, f"{len(on_fitting)} fitting lines evicted across the way masks"


@cocotb.test()
async def test_mix_secure(dut):
    env, cross, on_fitting = await mix(dut, 53, secure=True, masks=False)


@cocotb.test()
async def test_mix_secure_masks(dut):
    env, cross, on_fitting = await mix(dut, 54, secure=True, masks=True)
    assert not on_fitting, f"{len(on_fitting)} fitting lines evicted across the way masks"
