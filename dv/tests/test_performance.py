"""Measured targets: read-hit latency, hit throughput and miss throughput."""

import os
import time

import cocotb

from tb.env import setup
from tb.messages import Op
from tb.read_hits import HELD_LINES, placed_lines, place_with_read_once, read_hits
from tb.traffic import ConcurrentCore

HIT_LATENCY_LIMIT = 16
HIT_LINES_PER_CYCLE = 0.45
MISS_LINES_PER_CYCLE = 0.22


async def measure_hit_latency(env, samples=8):
    worst = 0
    for index in range(samples):
        slice_index = index % env.num_slices
        line = env.lines_in_set(slice_index, 100 + index, 1)[0]
        await env.cores[index % 16].request(Op.READ_SHARED, line)
        await env.quiesce()
        op = Op.READ_ONCE if index % 2 else Op.READ_SHARED
        txn = await env.cores[(index + 5) % 16].request(op, line)
        await env.quiesce()
        worst = max(worst, txn.first_beat_cycle - txn.accept_cycle)
    return worst


@cocotb.test()
async def test_read_hit_latency(dut):
    env = await setup(dut)
    worst = await measure_hit_latency(env)
    env.report("unloaded read-hit latency (worst of 8)", worst, "cycles")
    assert worst <= HIT_LATENCY_LIMIT, f"read hit took {worst} cycles, target {HIT_LATENCY_LIMIT}"


class Window:
    def __init__(self, env):
        self.env = env
        self.start_cycle = env.cycle
        self.start_reads = env.scoreboard.counts["reads"]
        self.start_memory = env.scoreboard.counts["memory_reads"]

    def rates(self):
        cycles = self.env.cycle - self.start_cycle
        reads = self.env.scoreboard.counts["reads"] - self.start_reads
        misses = self.env.scoreboard.counts["memory_reads"] - self.start_memory
        per_slice = cycles * self.env.num_slices
        return cycles, reads / per_slice, misses / per_slice


async def place_lines(env, lines, depth=12, latency=None):
    """ReadOnce every line into the cache, all cores at once, with the memory's read latency
    set to latency until the last fill."""
    if latency is not None:
        env.set_read_latency(latency)
    queues = [list(lines[core::16]) for core in range(16)]

    def place():
        for core, queue in zip(env.cores, queues):
            if queue and core.outstanding() < depth:
                core.issue(Op.READ_ONCE, queue.pop())

    env.hooks.append(place)
    while any(queues):
        await env.cycles(50)
    env.hooks.remove(place)
    await env.quiesce()
    env.set_read_latency(env.latency)


async def measure_hit_throughput(env, ticks, name, warm_up=300, measured=2000):
    """Line reads per cycle per slice while ticks run, on lines already in the cache."""
    misses_before = env.scoreboard.counts["memory_reads"]
    env.hooks.extend(ticks)
    await env.cycles(warm_up)
    window = Window(env)
    await env.cycles(measured)
    cycles, reads, _ = window.rates()
    for tick in ticks:
        env.hooks.remove(tick)
    await env.quiesce()
    extra_misses = env.scoreboard.counts["memory_reads"] - misses_before
    env.report(name, f"{reads:.3f}", f"lines/cycle/slice over {cycles} cycles")
    assert extra_misses == 0, f"{extra_misses} reads missed in a footprint that fits"
    assert reads >= HIT_LINES_PER_CYCLE, f"{reads:.3f} lines/cycle/slice, target {HIT_LINES_PER_CYCLE}"


@cocotb.test()
async def test_hit_throughput(dut):
    env = await setup(dut, private_capacity=12, max_cycles=400_000)
    started = time.monotonic()
    lines = []
    for slice_index in range(env.num_slices):
        for set_index in range(64):
            lines += env.lines_in_set(slice_index, set_index, 6)
    await place_lines(env, lines)
    env.log.info("warm-up done at cycle %d, %.0f s", env.cycle, time.monotonic() - started)

    mix = dict(read_once=0.0, read_unique=0.0, evict=0.0)
    streams = [ConcurrentCore(env, core, lines, 10**9, depth=16, mix=mix) for core in range(16)]
    await measure_hit_throughput(env, [stream.tick for stream in streams], "hit throughput")


# full-size hit throughput case, reduced build, several seeds
PLACED_PER_SLICE = 384
HIT_WINDOW = 4000
HIT_SEEDS = "1 6"
SEED_CYCLES = 8_000


def hit_seeds():
    text = os.environ.get("SMN_HIT_SEEDS", HIT_SEEDS)
    return [int(word) for word in text.replace(",", " ").split()]


@cocotb.test()
async def test_hit_throughput_seeds(dut):
    """Seeds from SMN_HIT_SEEDS, each run from reset."""
    seeds = hit_seeds()
    env = await setup(dut, seed=seeds[0], private_capacity=HELD_LINES, snoop_delay=(0, 0),
                      max_cycles=SEED_CYCLES * len(seeds))
    lines = placed_lines(env, PLACED_PER_SLICE)
    rates = {}
    for number, seed in enumerate(seeds):
        if number:
            await env.reset()
            await env.wait_credits()
        env.reseed(seed)
        snoops_before = sum(core.snoops_answered for core in env.cores)
        await place_with_read_once(env, lines)
        env.log.info("seed %d: %d lines placed at cycle %d", seed, len(lines), env.cycle)

        [(low, high, reads)], misses = await read_hits(env, lines, HIT_WINDOW, 1)
        rates[seed] = reads / HIT_WINDOW / env.num_slices
        env.report(f"hit throughput, seed {seed}", f"{rates[seed]:.4f}",
                   f"lines/cycle/slice, {reads} reads in cycles {low} to {high}")
        snoops = sum(core.snoops_answered for core in env.cores) - snoops_before
        assert misses == 0, f"seed {seed}: {misses} reads missed in a footprint that fits"
        assert snoops == 0, f"seed {seed}: {snoops} snoops, where the cores share clean lines"
    low_seeds = [f"{seed}: {rate:.4f}" for seed, rate in rates.items() if rate < HIT_LINES_PER_CYCLE]
    assert not low_seeds, (f"seeds below {HIT_LINES_PER_CYCLE} lines/cycle/slice: "
                           + ", ".join(low_seeds))


class FreshLines:
    """A stream of lines that no one has used, spread over every slice."""

    def __init__(self, core):
        self.next = (core + 1) << 24

    def __call__(self):
        self.next += 1
        return self.next


@cocotb.test()
async def test_miss_throughput(dut):
    env = await setup(dut, private_capacity=16, max_cycles=400_000)
    sources = [FreshLines(core) for core in range(16)]
    cores = env.cores

    def tick():
        for core, source in zip(cores, sources):
            if len(core.lines) >= core.capacity:
                victim = core.victim_line()
                if victim is not None:
                    core.evict(victim)
                    continue
            if core.outstanding() < 16:
                core.issue(Op.READ_SHARED, source())

    env.hooks.append(tick)
    await env.cycles(500)
    window = Window(env)
    await env.cycles(2000)
    cycles, _, misses = window.rates()
    env.hooks.remove(tick)
    await env.quiesce()
    env.report("miss throughput", f"{misses:.3f}", f"misses/cycle/slice over {cycles} cycles")
    assert misses >= MISS_LINES_PER_CYCLE, f"{misses:.3f} misses/cycle/slice, target {MISS_LINES_PER_CYCLE}"
