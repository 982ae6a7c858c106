"""Random mixes on fixed seeds: cache-fitting and thrashing footprints."""

import cocotb

from tb.env import setup
from tb.messages import Op, Err
from tb.traffic import (ConcurrentCore, SliceOrderedMix, choose_action, final_sweep,
                        run_concurrent, sequential_mix)


def footprint(env, lines_per_set, sets, first_set=40):
    lines = []
    for slice_index in range(env.num_slices):
        for set_index in range(first_set, first_set + sets):
            lines += env.lines_in_set(slice_index, set_index, lines_per_set)
    return lines


# Requests made one at a time, each checked against the model, do not depend on
# when memory answers them
SEQUENTIAL_LATENCY = 20


@cocotb.test()
async def test_sequential_fitting(dut):
    env = await setup(dut, ordered=True, seed=11, latency=SEQUENTIAL_LATENCY)
    await sequential_mix(env, footprint(env, 10, 2), 100)
    env.report("sequential fitting victims checked", env.scoreboard.counts["victims"])


@cocotb.test()
async def test_sequential_thrashing(dut):
    env = await setup(dut, ordered=True, seed=12, private_capacity=8, store_after_unique=0.7,
                      latency=SEQUENTIAL_LATENCY)
    lines = env.lines_in_set(0, 70, 22) + env.lines_in_set(3, 71, 22)
    await sequential_mix(env, lines, 100, mix=dict(evict=0.3))
    env.report("sequential thrashing victims checked", env.scoreboard.counts["victims"])


@cocotb.test()
async def test_sequential_secure_thrashing(dut):
    env = await setup(dut, ordered=True, seed=13, private_capacity=12, store_after_unique=0.5,
                      latency=SEQUENTIAL_LATENCY)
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


# mixes with every request type
ATOMIC_SIZES = (0, 1)


def atomic_fields(core_index, rng, line_group):
    """An atomic on the core's own word: 32 bits in group 0, 64 bits in group 1 (cores 0-7)."""
    size = line_group if core_index < 8 else 0
    offset = 8 * core_index if size else 4 * core_index
    bits = 32 << size
    op = rng.randrange(7)
    operand = rng.getrandbits(bits)
    return dict(atomic_op=op, atomic_size=size, offset=offset, operand=operand,
                compare=rng.getrandbits(bits) if rng.random() < 0.5 else 0)


class EveryTypeCore(ConcurrentCore):
    """A core stream that adds atomics, CleanShared and CleanInvalid to the usual requests.

    Atomics go only to the atomic lines, each core to its own word, so the scoreboard can
    place every atomic between the line versions it observes.
    """

    def __init__(self, env, index, lines, count, atomic_lines, rates=(0.12, 0.08), **settings):
        super().__init__(env, index, lines, count, **settings)
        self.atomic_lines = atomic_lines
        self.atomic_rate, self.clean_rate = rates
        self.sent = []

    def tick(self):
        core = self.core
        if self.issued >= self.count:
            if self.finished is not None and not core.txns:
                self.finished.set()
                self.finished = None
            return
        if core.outstanding() >= self.depth or self.rng.random() >= self.rate:
            return
        roll = self.rng.random()
        if roll < self.atomic_rate:
            # 64-bit words of cores 0 to 7 cover the whole line, so cores 8 to 15 keep to group 0
            group = self.rng.randrange(len(self.atomic_lines)) if core.index < 8 else 0
            line = self.rng.choice(self.atomic_lines[group])
            if not self._blocked(line):
                self.sent.append(core.issue(Op.ATOMIC, line, self.cls,
                                            **atomic_fields(core.index, self.rng, group)))
                self.issued += 1
            return
        if roll < self.atomic_rate + self.clean_rate:
            line = self.rng.choice(self.lines)
            if not self._blocked(line):
                op = Op.CLEAN_SHARED if self.rng.random() < 0.5 else Op.CLEAN_INVALID
                self.sent.append(core.issue(op, line, self.cls))
                self.issued += 1
            return
        super().tick()


async def io_stream(env, lines, stash_lines, count, sent, depth=3):
    """The I/O agent: WriteStash to random targets, ReadOnce, CleanShared and CleanInvalid."""
    io = env.io
    rng = io.rng
    issued = 0
    while issued < count:
        await env.cycles(rng.randint(1, 12))
        if io.outstanding() >= depth:
            continue
        roll = rng.random()
        if roll < 0.45:
            line = rng.choice(stash_lines)
            op = Op.WRITE_STASH
        else:
            line = rng.choice(lines)
            op = Op.READ_ONCE if roll < 0.75 else rng.choice((Op.CLEAN_SHARED, Op.CLEAN_INVALID))
        if io.busy(line):
            continue
        sent.append(io.issue(op, line, cls=rng.randrange(4), stash_target=rng.randrange(16)))
        issued += 1
    while io.txns:
        await env.cycles(10)


def split_footprint(lines):
    """Stash lines and two groups of atomic lines, disjoint, the rest plain."""
    return lines[0::5], [lines[1::10], lines[6::10]]


async def every_type_mix(env, lines, count, io_count, **stream_settings):
    stash_lines, atomic_lines = split_footprint(lines)
    streams = [EveryTypeCore(env, core, lines, count, atomic_lines, cls=core % 4,
                             **stream_settings) for core in range(16)]
    for core in env.cores:
        core.stash_accept = 0.6
    sent = []
    io_task = cocotb.start_soon(io_stream(env, lines, stash_lines, io_count, sent))
    await run_concurrent(env, streams, settle=False)
    await io_task
    await env.quiesce()
    env.scoreboard.check_quiet()
    await final_sweep(env, lines)
    for stream in streams:
        sent += stream.sent
    served = {op: 0 for op in (Op.ATOMIC, Op.WRITE_STASH, Op.CLEAN_SHARED, Op.CLEAN_INVALID)}
    for txn in sent:
        if txn.op in served and txn.err == Err.NONE:
            served[txn.op] += 1
    wrong = [f"{txn.describe()} {Err(txn.err).name}" for txn in sent if txn.err != Err.NONE]
    assert not wrong, f"{len(wrong)} requests answered with errors, first {wrong[:4]}"
    assert all(served.values()), f"request types served without error: {served}"
    env.report("every-type requests served", " ".join(f"{op.name}={count}"
                                                      for op, count in served.items()))
    env.report("every-type traffic counts", " ".join(f"{key}={value}" for key, value in
                                                   env.scoreboard.counts.items()))


@cocotb.test()
async def test_concurrent_every_type(dut):
    env = await setup(dut, seed=25, ready_probability=0.7, memory_ready=0.7,
                      private_capacity=10, store_after_unique=0.6)
    await every_type_mix(env, footprint(env, 14, 2, first_set=80), 30, 60, depth=4,
                         mix=dict(read_unique=0.4, evict=0.2))


@cocotb.test()
async def test_concurrent_every_type_secure_masks(dut):
    env = await setup(dut, seed=26, ready_probability=0.8, memory_ready=0.8,
                      private_capacity=10, store_after_unique=0.6)
    await env.set_all_modes(secure=True, masks=True)
    await env.set_way_mask(0, 0x00FF)
    await env.set_way_mask(1, 0xFF00)
    await env.set_quota(2, 3)
    await every_type_mix(env, footprint(env, 24, 1, first_set=84), 30, 60, depth=4)


@cocotb.test()
async def test_sequential_every_type(dut):
    """One request at a time from every agent, every type, each checked against the model."""
    env = await setup(dut, ordered=True, seed=27, private_capacity=8, store_after_unique=0.6,
                      latency=SEQUENTIAL_LATENCY)
    lines = env.lines_in_set(1, 88, 20) + env.lines_in_set(2, 89, 20)
    rng = env.rng
    for core in env.cores:
        core.stash_accept = 0.5
    for _ in range(160):
        roll = rng.random()
        line = rng.choice(lines)
        if roll < 0.15:
            await env.run(16, Op.WRITE_STASH, line, cls=rng.randrange(4),
                          stash_target=rng.randrange(16))
        elif roll < 0.3:
            agent = rng.randrange(17)
            fields = atomic_fields(agent % 16, rng, rng.randrange(2))
            await env.run(agent, Op.ATOMIC, line, cls=agent % 4, **fields)
        elif roll < 0.42:
            agent = rng.randrange(17)
            await env.run(agent, rng.choice((Op.CLEAN_SHARED, Op.CLEAN_INVALID)), line)
        else:
            index = rng.randrange(16)
            core = env.cores[index]
            kind, op = choose_action(core, line, rng, {})
            if kind == "request":
                await env.run(core, op, line, index % 4)
            elif kind == "evict":
                await env.evict(core, line)
            elif kind == "store":
                core.store(line)
            if len(core.lines) > core.capacity:
                victim = core.victim_line()
                if victim is not None:
                    await env.evict(core, victim)
    env.report("sequential every-type victims checked", env.scoreboard.counts["victims"])
