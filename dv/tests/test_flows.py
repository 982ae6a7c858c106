"""Directed flows of every request type the main path serves, hit and miss."""

import cocotb

from tb.env import setup
from tb.messages import Op, Priv, Err, SnpKind


def one_line(env, slice_index=1, set_index=9, tag=1):
    return env.lines_in_set(slice_index, set_index, 1, tag)[0]


@cocotb.test()
async def test_read_shared_miss_then_hit(dut):
    env = await setup(dut, ordered=True)
    line = one_line(env)
    first = await env.run(0, Op.READ_SHARED, line)
    assert first.grant == Priv.S and first.expected.mem_read == line
    second = await env.run(1, Op.READ_SHARED, line)
    assert second.expected.hit and second.grant == Priv.S
    assert env.cores[0].state(line) == Priv.S and env.cores[1].state(line) == Priv.S


@cocotb.test()
async def test_read_unique_miss_hit_and_invalidation(dut):
    env = await setup(dut, ordered=True)
    line = one_line(env)
    await env.run(0, Op.READ_SHARED, line)
    await env.run(1, Op.READ_SHARED, line)
    txn = await env.run(2, Op.READ_UNIQUE, line)
    assert txn.grant == Priv.E and txn.expected.hit
    assert env.cores[0].state(line) == Priv.I and env.cores[1].state(line) == Priv.I
    other = one_line(env, tag=2)
    txn = await env.run(3, Op.READ_UNIQUE, other)
    assert txn.grant == Priv.E and not txn.expected.hit


@cocotb.test()
async def test_owner_dirty_data_forwarded(dut):
    env = await setup(dut, ordered=True)
    line = one_line(env)
    await env.run(0, Op.READ_UNIQUE, line)
    env.cores[0].store(line)
    shared = await env.run(1, Op.READ_SHARED, line)
    assert shared.expected.snoops == [(0, SnpKind.SHARED, line)]
    assert env.cores[0].state(line) == Priv.S
    await env.run(2, Op.READ_UNIQUE, line)
    env.cores[2].store(line)
    once = await env.run(16, Op.READ_ONCE, line)
    assert once.grant == Priv.I
    unique = await env.run(3, Op.READ_UNIQUE, line)
    assert (2, SnpKind.INVALIDATE, line) in unique.expected.snoops


@cocotb.test()
async def test_clean_unique_upgrade_and_lost_copy(dut):
    env = await setup(dut, ordered=True)
    line = one_line(env)
    await env.run(0, Op.READ_SHARED, line)
    await env.run(1, Op.READ_SHARED, line)
    upgrade = await env.run(0, Op.CLEAN_UNIQUE, line)
    assert upgrade.response == "comp_state" and upgrade.grant == Priv.E
    env.cores[0].store(line)
    await env.run(1, Op.READ_SHARED, line)
    # core 1 upgrades, then core 0, whose copy that upgrade invalidated, asks as well
    await env.run(1, Op.CLEAN_UNIQUE, line)
    assert env.cores[0].state(line) == Priv.I
    lost = await env.run(0, Op.CLEAN_UNIQUE, line)
    assert lost.response == "data" and lost.grant == Priv.E
    # a CleanUnique for a line the cache no longer holds misses and reads memory
    absent = one_line(env, tag=9)
    miss = await env.run(2, Op.CLEAN_UNIQUE, absent)
    assert miss.response == "data" and miss.expected.mem_read == absent


@cocotb.test()
async def test_read_once_miss_and_hit(dut):
    env = await setup(dut, ordered=True)
    line = one_line(env)
    miss = await env.run(16, Op.READ_ONCE, line)
    assert miss.grant == Priv.I and miss.expected.mem_read == line
    hit = await env.run(5, Op.READ_ONCE, line)
    assert hit.expected.hit and env.cores[5].state(line) == Priv.I


@cocotb.test()
async def test_evict_clean_and_writeback_dirty(dut):
    env = await setup(dut, ordered=True)
    line = one_line(env)
    await env.run(0, Op.READ_SHARED, line)
    evict = await env.evict(0, line)
    assert evict.response == "comp"
    await env.run(1, Op.READ_UNIQUE, line)
    env.cores[1].store(line)
    writeback = await env.evict(1, line)
    assert writeback.response == "dbid"
    again = await env.run(2, Op.READ_SHARED, line)
    assert again.expected.hit
    # an EvictClean or WriteBackDirty for a line the cache does not hold
    missing = one_line(env, tag=7)
    txn = await env.run(3, Op.EVICT_CLEAN, missing)
    assert txn.response == "comp" and txn.expected.mem_read is None
    txn = await env.run(3, Op.WRITE_BACK_DIRTY, missing,
                        writeback_data=env.scoreboard.current(missing))
    assert txn.response == "comp"


@cocotb.test()
async def test_victim_back_invalidates_shared_and_owned(dut):
    env = await setup(dut, ordered=True)
    lines = env.lines_in_set(2, 17, 18)
    for way, line in enumerate(lines[:16]):
        core = way % 16
        op = Op.READ_UNIQUE if way % 2 else Op.READ_SHARED
        await env.run(core, op, line)
        if op == Op.READ_UNIQUE and way % 4 == 1:
            env.cores[core].store(line)
    await env.run(5, Op.READ_SHARED, lines[0])
    victims = 0
    for line in lines[16:]:
        txn = await env.run(7, Op.READ_SHARED, line)
        assert txn.expected.victim is not None and txn.expected.victim.core_valid
        victims += 1
    assert victims == 2


@cocotb.test()
async def test_no_request_unsupported(dut):
    env = await setup(dut, ordered=True)
    line = one_line(env)
    await env.run(0, Op.READ_SHARED, line)
    for agent, op in ((3, Op.ATOMIC), (16, Op.WRITE_STASH), (4, Op.CLEAN_SHARED),
                      (16, Op.CLEAN_INVALID)):
        txn = await env.run(agent, op, line, stash_target=2)
        assert txn.err == Err.NONE, f"{op.name} answered {Err(txn.err).name}"
    await env.run(1, Op.READ_SHARED, line)


@cocotb.test()
async def test_victim_modified_in_private_cache(dut):
    """A victim that a core holds in M: its snoop data must reach memory."""
    env = await setup(dut, ordered=True)
    lines = env.lines_in_set(3, 44, 17)
    await env.run(3, Op.READ_UNIQUE, lines[0])
    env.cores[3].store(lines[0])
    for line in lines[1:16]:
        await env.run(16, Op.READ_ONCE, line)
        await env.run(16, Op.READ_ONCE, line)
    miss = await env.run(7, Op.READ_SHARED, lines[16])
    assert miss.expected.victim.line == lines[0] and miss.expected.mem_writes == [lines[0]]
    again = await env.run(9, Op.READ_SHARED, lines[0])
    assert again.expected.mem_read == lines[0]
