"""Hits, atomics, cleans and write-backs in one slice, each aimed at a data bank of its own."""

import cocotb

from tb.env import setup
from tb.messages import Op, Err
from tb.traffic import final_sweep

SLICE = 1
BANKS = 4
PHASES = 6
# six phases when the banks never line up
RUN_TIMEOUT = 1800
WARM_UP_LATENCY = 20


def bank_watch(env):
    """Counts cycles by the number of data banks that start an operation."""
    issue = env.dut.u_dut.g_slice[SLICE].u_slice.u_data_ctrl.bank_issue
    histogram = [0] * (BANKS + 1)

    def watch():
        value = issue.value
        busy = bin(int(value)).count("1") if value.is_resolvable else 0
        histogram[busy] += 1

    env.hooks.append(watch)
    return watch, histogram


def read_latency(env, cycles):
    for part in env.memory.slices:
        part.latency = cycles


def lines_by_bank(env, lines):
    """Resident lines grouped by data bank, from the model's way of each line."""
    groups = [[] for _ in range(BANKS)]
    for line in lines:
        _, set_index, way = env.model.locate(line)
        if way is not None:
            groups[(set_index ^ way) % BANKS].append(line)
    return groups


@cocotb.test()
async def test_each_sink_on_its_own_bank(dut):
    """Full sets of one slice are brought in, and the model tells which bank holds each line.
    Every stream then works on one bank and only on resident lines, so nothing moves: ReadOnce
    hits from cores 0 to 5 on bank 0 keep the response sink busy, adds from cores 6 to 9 on
    bank 1 read through the line buffer, and on bank 2 cores 10 to 12 dirty lines that the I/O
    agent then cleans with CleanShared, which reads them for the writeback port. Cores 13 to 15
    take bank 3 lines unique, store and write them back, so that bank sees writes that answer
    nothing."""
    env = await setup(dut, ordered=True, seed=58, hang_cycles=40_000, max_cycles=1_000_000)
    lines = [line for set_index in range(200, 208)
             for line in env.lines_in_set(SLICE, set_index, 16)]

    # The warm-up misses only place the lines, so memory answers them in 20 cycles
    read_latency(env, WARM_UP_LATENCY)
    for index, line in enumerate(lines):
        await env.run(env.cores[index % 16], Op.READ_ONCE, line)
    read_latency(env, env.latency)
    groups = lines_by_bank(env, lines)

    # The model follows only ordered requests, and from here on no line moves
    env.ordered = False
    assert all(len(group) >= 12 for group in groups), \
        f"lines per bank after the warm-up: {[len(group) for group in groups]}"
    watch, histogram = bank_watch(env)
    rounds = 20
    answered = []

    async def reader(core, share):
        agent = env.cores[core]
        for _ in range(rounds * 4):
            line = env.rng.choice([line for line in share if not agent.busy(line)])
            txn = await agent.request(Op.READ_ONCE, line)
            answered.append(txn)

    async def adder(core, line):
        for round_index in range(rounds):
            txn = await env.cores[core].request(Op.ATOMIC, line, atomic_op=0, atomic_size=1,
                                                offset=8 * (round_index % 8),
                                                operand=(core << 4) | round_index)
            answered.append(txn)

    async def dirty(core, line, clean):
        for _ in range(rounds):
            answered.append(await env.cores[core].request(Op.READ_UNIQUE, line))
            env.cores[core].store(line)
            written = env.cores[core].evict(line)
            await written.done.wait()
            answered.append(written)
            if clean:
                answered.append(await env.io.request(Op.CLEAN_SHARED, line))

    # The four banks line up in a few cycles of each phase only, so the phase
    # is repeated until one cycle starts them all, to keep the test from
    # losing the case to a small change of timing.
    for phase in range(PHASES):
        tasks = [cocotb.start_soon(reader(core, groups[0][core::6])) for core in range(6)
                 for _ in range(4)]
        tasks += [cocotb.start_soon(adder(6 + index % 4, line))
                  for index, line in enumerate(groups[1][:24])]
        tasks += [cocotb.start_soon(dirty(10 + index % 3, line, True))
                  for index, line in enumerate(groups[2][:24])]
        tasks += [cocotb.start_soon(dirty(13 + index % 3, line, False))
                  for index, line in enumerate(groups[3][:24])]
        for task in tasks:
            await task
        if histogram[BANKS]:
            break
    env.hooks.remove(watch)
    await env.quiesce()
    env.scoreboard.check_quiet()

    errors = [txn.describe() for txn in answered if txn.err != Err.NONE]
    assert not errors, f"requests answered with errors: {errors[:4]}"
    await final_sweep(env, lines)
    env.report("cycles by data banks started", " ".join(str(count) for count in histogram))
    env.report("cycles with all data banks started", histogram[BANKS])
    env.report("phases of the four streams", phase + 1)
    assert histogram[BANKS], f"no cycle started all {BANKS} data banks in {PHASES} phases"
