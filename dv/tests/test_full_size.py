"""The full-size top level: 16 slices of 2,048 sets."""

import time
from collections import deque

import cocotb

from tb.env import setup
from tb.messages import Op, Priv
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
SET_STRIDE = 5
PORT_WAIT = 4
IN_FLIGHT = 200
HELD_LINES = 8
WARM_UP = 300
WINDOW = 2500
WINDOWS = 2


def port_open(agent):
    return len(agent.req_queue) < PORT_WAIT and agent.outstanding() < IN_FLIGHT


async def place_with_read_once(env, lines, latency):
    """Every agent reads its share of the lines once, so they are cached with no holder."""
    env.set_read_latency(latency)
    env.memory.write_latency = latency
    queues = [deque(lines[agent.index::len(env.agents)]) for agent in env.agents]

    def place():
        for agent, queue in zip(env.agents, queues):
            if queue and port_open(agent):
                agent.issue(Op.READ_ONCE, queue.popleft())

    env.hooks.append(place)
    while any(queues):
        await env.cycles(50)
    env.hooks.remove(place)
    await env.quiesce()


class ReadSharedOrEvict:
    """Each cycle one EvictClean while the core holds more than HELD_LINES lines, and
    otherwise one ReadShared of a line it neither holds nor has outstanding."""

    def __init__(self, core, lines):
        self.core = core
        self.lines = lines

    def _free(self, line):
        core = self.core
        return (core.state(line) == Priv.I and not core.busy(line)
                and not any(pending[1] == line for pending in core.pending_snoops))

    def tick(self):
        core = self.core
        if not port_open(core):
            return
        if len(core.lines) > HELD_LINES:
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
    env = await setup(dut, seed=33, private_capacity=HELD_LINES, snoop_delay=(0, 0),
                      max_cycles=60_000)
    started = time.monotonic()
    lines = [env.lines_in_set(slice_index, SET_STRIDE * index % env.sets, 1)[0]
             for index in range(PLACED_SETS) for slice_index in range(env.num_slices)]
    await place_with_read_once(env, lines, latency=10)
    env.log.info("%d lines placed at cycle %d, %.0f s", len(lines), env.cycle,
                 time.monotonic() - started)

    env.set_read_latency(150)
    env.memory.write_latency = 150
    misses_before = env.scoreboard.counts["memory_reads"]
    finished = []

    def record(txn, chained):
        if txn.op == Op.READ_SHARED and txn.response == "data":
            finished.append(txn.done_cycle)
        chained(txn)

    for core in env.cores:
        core.on_complete = lambda txn, chained=core.on_complete: record(txn, chained)
    streams = [ReadSharedOrEvict(core, lines) for core in env.cores]
    ticks = [stream.tick for stream in streams]
    env.hooks.extend(ticks)
    first = env.cycle + WARM_UP
    edges = [first + WINDOW * number for number in range(WINDOWS + 1)]
    for edge in edges[1:]:
        await env.until(edge + 1)
        env.log.info("window to cycle %d done, %.0f s", edge, time.monotonic() - started)
    for tick in ticks:
        env.hooks.remove(tick)
    await env.quiesce()

    # a read counts in the window that holds the cycle of its last beat
    rates = []
    for number, (low, high) in enumerate(zip(edges, edges[1:]), 1):
        reads = sum(low < cycle <= high for cycle in finished)
        rates.append(reads / WINDOW / env.num_slices)
        env.report(f"full-size hit throughput, window {number}", f"{rates[-1]:.4f}",
                   f"lines/cycle/slice, {reads} reads in cycles {low + 1} to {high}")
    misses = env.scoreboard.counts["memory_reads"] - misses_before
    assert misses == 0, f"{misses} reads missed in a footprint that fits"
    low_windows = [f"{number}: {rate:.4f}" for number, rate in enumerate(rates, 1)
                   if rate < HIT_LINES_PER_CYCLE]
    assert not low_windows, (f"windows below {HIT_LINES_PER_CYCLE} lines/cycle/slice: "
                             + ", ".join(low_windows))
