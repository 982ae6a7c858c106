"""Uniform random read hits from cores that evict, on lines placed with no private holder."""

import time
from collections import deque

from .messages import Op, Priv

SET_STRIDE = 5
PORT_WAIT = 4
IN_FLIGHT = 200
HELD_LINES = 8
PLACE_LATENCY = 10
MEMORY_LATENCY = 150
WARM_UP = 300


def placed_lines(env, per_slice):
    """Line i of every slice lies in set 5 * i mod SETS, with tag 1 + i div SETS."""
    return [env.lines_in_set(slice_index, SET_STRIDE * index % env.sets, 1,
                             first_tag=1 + index // env.sets)[0]
            for index in range(per_slice) for slice_index in range(env.num_slices)]


def port_open(agent):
    return len(agent.req_queue) < PORT_WAIT and agent.outstanding() < IN_FLIGHT


async def place_with_read_once(env, lines, latency=PLACE_LATENCY):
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


async def read_hits(env, lines, window, windows):
    """Run the cores on the placed lines against the slow memory for WARM_UP cycles and
    then windows of window cycles. Returns the ReadShared finished in each window, as
    (first cycle, last cycle, reads), and the memory reads the run made."""
    started = time.monotonic()
    env.set_read_latency(MEMORY_LATENCY)
    env.memory.write_latency = MEMORY_LATENCY
    misses_before = env.scoreboard.counts["memory_reads"]
    finished = []

    def record(txn, chained):
        if txn.op == Op.READ_SHARED and txn.response == "data":
            finished.append(txn.done_cycle)
        chained(txn)

    chains = [core.on_complete for core in env.cores]
    for core, chained in zip(env.cores, chains):
        core.on_complete = lambda txn, chained=chained: record(txn, chained)
    streams = [ReadSharedOrEvict(core, lines) for core in env.cores]
    ticks = [stream.tick for stream in streams]
    env.hooks.extend(ticks)
    first = env.cycle + WARM_UP
    edges = [first + window * number for number in range(windows + 1)]
    for edge in edges[1:]:
        await env.until(edge + 1)
        env.log.info("window to cycle %d done, %.0f s", edge, time.monotonic() - started)
    for tick in ticks:
        env.hooks.remove(tick)
    await env.quiesce()
    for core, chained in zip(env.cores, chains):
        core.on_complete = chained

    # a read counts in the window that holds the cycle of its last beat
    counts = [(low + 1, high, sum(low < cycle <= high for cycle in finished))
              for low, high in zip(edges, edges[1:])]
    return counts, env.scoreboard.counts["memory_reads"] - misses_before
