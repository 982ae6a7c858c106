"""Victim writebacks dropped for want of data while earlier writes' B responses come in."""

import cocotb

from tb.env import setup
from tb.messages import Op, Priv, Err
from tb.traffic import final_sweep

SLICE = 3
WAYS = 16
ROUNDS = 4
DIRTY_OWNERS = (0, 1, 2, 3)
CLEAN_OWNERS = (4, 5, 6, 7)
REQUESTERS = (8, 9)
# every round takes two sets of its own, so neither holds lines of an earlier round
FIRST_SET = 180
RUN_TIMEOUT = 1200
SWEEP_LATENCY = 20


def drop_watch(env):
    """Counts the cycles of a dropped writeback entry, and those in which a B waits beside it,
    from the writeback unit's own signals."""
    unit = env.dut.u_dut.g_slice[SLICE].u_slice.u_wb_axi
    drop, empty = unit.drop_now, unit.b_empty
    counts = dict(drops=0, met=0, b=0)
    bvalid = getattr(env.dut, f"m{SLICE}_axi_bvalid")
    bready = getattr(env.dut, f"m{SLICE}_axi_bready")

    def watch():
        if not drop.value.is_resolvable or not empty.value.is_resolvable:
            return
        if int(drop.value):
            counts["drops"] += 1
            if not int(empty.value):
                counts["met"] += 1
        if int(bvalid.value) and int(bready.value):
            counts["b"] += 1

    env.hooks.append(watch)
    return watch, counts


def read_latency(env, cycles):
    for part in env.memory.slices:
        part.latency = cycles


async def fill(env, owners, lines, dirty):
    """Each owner takes its share of the lines unique. Dirty lines are stored to and written
    back, so the cache holds them Dirty with no holder; clean ones stay in the owner in E."""
    async def take(core, share):
        for line in share:
            await env.cores[core].request(Op.READ_UNIQUE, line)
            if dirty:
                env.cores[core].store(line)
                await env.cores[core].wait_evicted(line)

    tasks = [cocotb.start_soon(take(core, lines[index::len(owners)]))
             for index, core in enumerate(owners)]
    for task in tasks:
        await task


async def drop_round(env, first_set, counts):
    """A set of Dirty lines and a set of lines owned clean, then a miss for a new line in each
    way of both. A Dirty victim is written to memory, and an owned clean victim is snooped,
    answered without data and dropped. The memory holds the B responses of the writes until the
    owners may answer, and then sends them one every other cycle."""
    dirty = env.lines_in_set(SLICE, first_set, WAYS)
    clean = env.lines_in_set(SLICE, first_set + 1, WAYS)
    await fill(env, DIRTY_OWNERS, dirty, dirty=True)
    await fill(env, CLEAN_OWNERS, clean, dirty=False)
    await env.quiesce()
    owned = [line for line in clean
             if any(env.cores[core].state(line) == Priv.E for core in CLEAN_OWNERS)]
    assert owned == clean, f"{len(owned)} of {WAYS} lines owned clean"

    memory = env.memory.slices[SLICE]
    written = memory.write_count
    responses = memory.write_if.b_channel
    responses.pause = True
    for core in CLEAN_OWNERS:
        env.cores[core].snp_held = True
        env.cores[core].snoop_delay = (0, 24)
    newcomers = [line for each in (first_set, first_set + 1)
                 for line in env.lines_in_set(SLICE, each, WAYS, first_tag=WAYS + 1)]
    misses = [env.cores[REQUESTERS[index % 2]].issue(Op.READ_SHARED, line)
              for index, line in enumerate(newcomers)]

    # wait until the writes of the Dirty victims have stopped coming
    last, quiet = written, 0
    while quiet < 2 * env.latency:
        await env.cycles(1)
        quiet = quiet + 1 if memory.write_count == last else 0
        last = memory.write_count
    held = memory.write_count - written
    assert held, "no write of a Dirty victim reached memory"

    def every_other():
        while True:
            yield False
            yield True

    responses.set_pause_generator(every_other())
    for core in CLEAN_OWNERS:
        env.cores[core].snp_held = False
    for txn in misses:
        await txn.done.wait()
    responses.clear_pause_generator()
    responses.pause = False
    await env.quiesce()
    for core in CLEAN_OWNERS:
        env.cores[core].snoop_delay = (0, 8)

    errors = [txn.describe() for txn in misses if txn.err != Err.NONE]
    assert not errors, f"misses answered with errors: {errors[:4]}"

    # The sweep reads the lines one at a time and checks only their data, so memory
    # answers its misses in 20 cycles. The next round gets the usual latency back.
    read_latency(env, SWEEP_LATENCY)
    await final_sweep(env, dirty + clean + newcomers)
    read_latency(env, env.latency)
    env.scoreboard.check_quiet()
    return held


@cocotb.test()
async def test_dropped_writeback_meets_b(dut):
    """In slice 3 misses evict Dirty lines and lines that cores own clean at the same time, with
    the memory holding the B responses of the Dirty victims' writes until the owners answer their
    snoops. A dropped entry must meet a waiting B response in one cycle. Up to four rounds run,
    each on sets of its own, and the test fails if none gives that cycle."""
    env = await setup(dut, seed=94, hang_cycles=40_000, max_cycles=1_000_000)
    watch, counts = drop_watch(env)
    for round_index in range(ROUNDS):
        held = await drop_round(env, FIRST_SET + 2 * round_index, counts)
        env.log.info("round %d: %d B responses held, %s", round_index, held, counts)
        if counts["met"]:
            break
    env.hooks.remove(watch)
    env.report("dropped writeback entries", counts["drops"])
    env.report("cycles a dropped entry met a waiting B response", counts["met"])
    env.report("rounds", round_index + 1)
    assert counts["drops"], "no victim writeback entry was dropped"
    assert counts["met"], f"no dropped entry met a waiting B response in {ROUNDS} rounds"
