"""Random request streams from private caches, sequential or concurrent."""

import cocotb
from cocotb.triggers import Event

from .messages import Op, Priv


def choose_action(core, line, rng, mix):
    """What a private cache does next with one line, as (kind, op)."""
    state = core.state(line)
    roll = rng.random()
    if state == Priv.I:
        if roll < mix.get("read_once", 0.1):
            return "request", Op.READ_ONCE
        if roll < mix.get("read_once", 0.1) + mix.get("read_unique", 0.3):
            return "request", Op.READ_UNIQUE
        return "request", Op.READ_SHARED
    if roll < mix.get("evict", 0.25):
        return "evict", None
    if state == Priv.S:
        return ("request", Op.CLEAN_UNIQUE) if roll < 0.6 else ("none", None)
    return ("store", None) if roll < mix.get("store", 0.8) else ("none", None)


async def sequential_mix(env, lines, count, mix=None, cores=None, cls_of=None):
    """One request at a time, each checked against the model."""
    mix = mix or {}
    cores = cores if cores is not None else list(range(16))
    cls_of = cls_of or (lambda core: core % 4)
    rng = env.rng
    for _ in range(count):
        index = rng.choice(cores)
        core = env.cores[index]
        line = rng.choice(lines)
        kind, op = choose_action(core, line, rng, mix)
        if kind == "request":
            await env.run(core, op, line, cls_of(index))
        elif kind == "evict":
            await env.evict(core, line)
        elif kind == "store":
            core.store(line)
        if len(core.lines) > core.capacity:
            victim = core.victim_line()
            if victim is not None:
                await env.evict(core, victim)


class ConcurrentCore:
    """A core that keeps several requests in flight on its own schedule."""

    def __init__(self, env, index, lines, count, depth=8, mix=None, cls=0, rate=1.0):
        self.env = env
        self.core = env.cores[index]
        self.lines = lines
        self.count = count
        self.depth = depth
        self.mix = mix or {}
        self.cls = cls
        self.rate = rate
        self.issued = 0
        self.rng = self.core.rng
        self.finished = None

    def _blocked(self, line):
        return self.core.busy(line) or any(p[1] == line for p in self.core.pending_snoops)

    def tick(self):
        """One cycle of decisions, called from the environment's cycle loop."""
        core = self.core
        if self.issued >= self.count:
            if self.finished is not None and not core.txns:
                self.finished.set()
                self.finished = None
            return
        if core.outstanding() >= self.depth or self.rng.random() >= self.rate:
            return
        if len(core.lines) >= core.capacity:
            victim = core.victim_line()
            if victim is not None:
                core.evict(victim)
                return
        line = self.rng.choice(self.lines)
        if self._blocked(line):
            return
        kind, op = choose_action(core, line, self.rng, self.mix)
        if kind == "request":
            core.issue(op, line, self.cls)
            self.issued += 1
        elif kind == "evict":
            core.evict(line)
        elif kind == "store":
            core.store(line)

    async def run(self):
        self.finished = Event()
        done = self.finished
        self.env.hooks.append(self.tick)
        await done.wait()
        self.env.hooks.remove(self.tick)


async def run_concurrent(env, streams, settle=True):
    tasks = [cocotb.start_soon(stream.run()) for stream in streams]
    for task in tasks:
        await task
    if settle:
        await env.quiesce()
        env.scoreboard.check_quiet()
        await directory_probe(env, sorted({line for stream in streams for line in stream.lines}))
        env.report("traffic counts", " ".join(f"{key}={value}" for key, value in
                                             env.scoreboard.counts.items()))


async def directory_probe(env, lines, limit=32):
    """For held lines, a ReadUnique from a core that does not hold it must snoop exactly the holders."""
    probed = 0
    for line in lines:
        holders = {core.index for core in env.cores if core.state(line) != Priv.I}
        if not holders or probed >= limit:
            continue
        prober = next(core for core in env.cores if core.index not in holders)
        start = len(env.scoreboard.snoop_log)
        await prober.request(Op.READ_UNIQUE, line)
        await env.quiesce()
        snooped = {core for core, kind, snooped_line in env.scoreboard.snoop_log[start:]
                   if snooped_line == line}
        if snooped != holders:
            env.scoreboard.fail(f"line {line:#x}: held by cores {sorted(holders)}, ReadUnique "
                                f"from core {prober.index} snooped {sorted(snooped)}")
        probed += 1
        if prober.state(line) != Priv.I:
            await prober.wait_evicted(line)
    env.scoreboard.check_quiet()
    return probed


async def final_sweep(env, lines, agent=16):
    """Every line read once more: the cache and memory must hold the latest write."""
    for line in lines:
        if env.io.busy(line):
            continue
        await env.io.request(Op.READ_ONCE, line)
    await env.quiesce()


class SliceOrderedMix:
    """One request in flight per slice, each checked against the model when its slice is quiet."""

    def __init__(self, env, lines, count, mix=None, cores=None, cls_of=None, quiet=20):
        self.env = env
        self.count = count
        self.mix = mix or {}
        self.cores = cores if cores is not None else list(range(16))
        self.cls_of = cls_of or (lambda core: core % 4)
        self.quiet = quiet
        self.rng = env.rng
        self.by_slice = {}
        for line in lines:
            self.by_slice.setdefault(env.model.map.slice_of(line), []).append(line)
        self.active = {}
        self.issued = 0
        self.done = Event()

    def _slice_quiet(self, slice_index, txn):
        env = self.env
        if not txn.done.is_set():
            return False
        memory = env.memory.slices[slice_index]
        if memory.reads_outstanding or memory.writes_outstanding:
            return False
        for core in env.cores:
            if any(env.model.map.slice_of(p[1]) == slice_index for p in core.pending_snoops):
                return False
            if core.srsp_queue or core.wdat_queue or core.delayed_srsp:
                return False
        last = env.scoreboard.slice_quiet_since(slice_index) or 0
        return env.cycle - max(last, txn.done_cycle) >= self.quiet

    def _start(self, slice_index):
        env = self.env
        lines = self.by_slice.get(slice_index)
        if not lines:
            return None
        index = self.rng.choice(self.cores)
        core = env.cores[index]
        # capacity evictions go through the same slice, so pick one of this slice's lines
        held_here = [line for line in core.lines if env.model.map.slice_of(line) == slice_index]
        if len(core.lines) > core.capacity and held_here:
            return core.evict(self.rng.choice(held_here))
        line = self.rng.choice(lines)
        kind, op = choose_action(core, line, self.rng, self.mix)
        if kind == "request":
            return core.issue(op, line, self.cls_of(index))
        if kind == "evict":
            return core.evict(line)
        if kind == "store":
            core.store(line)
        return None

    def tick(self):
        env = self.env
        for slice_index in range(env.num_slices):
            txn = self.active.get(slice_index)
            if txn is not None:
                if not self._slice_quiet(slice_index, txn):
                    continue
                env.scoreboard.compare(txn)
                del self.active[slice_index]
            if self.issued >= self.count:
                continue
            txn = self._start(slice_index)
            if txn is not None:
                self.active[slice_index] = txn
                self.issued += 1
        if self.issued >= self.count and not self.active:
            self.done.set()

    async def run(self):
        self.env.hooks.append(self.tick)
        await self.done.wait()
        self.env.hooks.remove(self.tick)
        await self.env.quiesce()
        self.env.scoreboard.check_quiet()
