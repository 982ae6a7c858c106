"""Injected errors on chosen data bits: core reads, the scrub walk and victim writebacks."""

import cocotb

from tb import inject, regs
from tb.env import setup
from tb.messages import Op, Priv, Err
from test_errors import KIND_DATA, expect_log

SCRUB_ENABLE = 1
IRQ_ERROR = 1 << 16
# the walk's first step reaches way 0 of set 0 well within this, with INTERVAL 0
SCRUB_REACH = 400


async def arm(env, slice_index, kind, bit, word=0, beat=0):
    await env.apb.write(regs.ERR_INJECT, inject.register(slice_index, kind, bit, word, beat))
    await env.cycles(regs.CONFIG_DELAY + 4)


async def corrected(env):
    await env.cycles(4)
    return await env.apb.read(regs.DATA_CORR_COUNT)


async def assert_nothing_logged(env):
    await env.apb.write(regs.IRQ_ENABLE, IRQ_ERROR)
    await env.cycles(2)
    status = await env.apb.read(regs.ERR_STATUS)
    irq = int(env.dut.irq_error.value)
    await env.apb.write(regs.IRQ_ENABLE, 0)
    assert not status & 1, f"error logged: status {status:#x}"
    assert irq == 0, "irq_error_o raised"


def expect_stored(env, line, kind, bit, word, beat):
    """Tell the scoreboard what the array now holds for a two-bit injection into line."""
    stored = inject.stored_line(env.scoreboard.current(line), kind, bit, word, beat)
    assert stored != env.scoreboard.current(line), "the case needs a data bit inverted"
    env.scoreboard.data_error_stored(line, stored, [beat])
    return stored


def place(env, line):
    _, set_index, way = env.model.locate(line)
    return set_index, way


async def scrub_first_step(env, condition):
    """Enable the walk from set 0, way 0 until condition holds, then stop it."""
    await env.apb.write(regs.SCRUB_CTRL, SCRUB_ENABLE)
    start = env.cycle
    met = False
    while not met and env.cycle - start < SCRUB_REACH:
        met = await condition()
    await env.apb.write(regs.SCRUB_CTRL, 0)
    await env.cycles(regs.CONFIG_DELAY + 4)
    await env.quiesce()
    return met


async def dirty_in_array(env, slice_index, set_index, core, arm_kind, bit, word, beat):
    """A Dirty line with no holder, whose array copy took the injection from its writeback."""
    line = env.lines_in_set(slice_index, set_index, 1)[0]
    await env.run(core, Op.READ_UNIQUE, line)
    env.cores[core].store(line)
    await arm(env, slice_index, arm_kind, bit, word, beat)
    await env.evict(core, line)
    return line


async def evict_by_miss(env, line, cls=1):
    """One ReadOnce miss of a class whose way mask leaves it only the line's way."""
    slice_index = env.model.map.slice_of(line)
    set_index, way = place(env, line)
    await env.set_mode(slice_index, masks=True)
    await env.set_way_mask(cls, 1 << way)
    other = env.lines_in_set(slice_index, set_index, 1, first_tag=200)[0]
    txn = await env.run(16, Op.READ_ONCE, other, cls)
    victim = txn.expected.victim
    assert victim is not None and victim.line == line, "the model chose another victim"
    assert line in txn.expected.mem_writes, "the model evicted the line without a write"
    assert txn.err == Err.NONE, f"the miss that evicted the line answered {txn.err.name}"


@cocotb.test()
async def test_data_bit_single_core_reads(dut):
    """A data bit of a filled line is inverted: every later read corrects and counts it."""
    env = await setup(dut, ordered=True)
    slice_index, bit, word, beat = 2, 13, 2, 1
    line = env.lines_in_set(slice_index, 30, 1)[0]
    await arm(env, slice_index, inject.DATA_ONE, bit, word, beat)
    start = await corrected(env)
    await env.run(3, Op.READ_SHARED, line)
    assert await corrected(env) == start, "the fill that took the injection counted"

    for count, (agent, op) in enumerate([(4, Op.READ_SHARED), (5, Op.READ_ONCE),
                                         (16, Op.READ_ONCE)], 1):
        txn = await env.run(agent, op, line)
        assert txn.beat_err == {0: Err.NONE, 1: Err.NONE}, txn.beat_err
        gained = await corrected(env) - start
        assert gained == count, f"{count} reads of the line counted {gained}"
    await assert_nothing_logged(env)


@cocotb.test()
async def test_data_bits_double_core_reads(dut):
    """Two data bits of a filled line are inverted: reads get ErrData and the stored bits."""
    env = await setup(dut, ordered=True)
    slice_index, bit, word, beat = 1, 62, 3, 0
    line = env.lines_in_set(slice_index, 40, 1)[0]
    await arm(env, slice_index, inject.DATA_TWO, bit, word, beat)
    start = await corrected(env)
    await env.run(3, Op.READ_SHARED, line)
    await assert_nothing_logged(env)
    expect_stored(env, line, inject.DATA_TWO, bit, word, beat)
    set_index, way = place(env, line)

    for agent, op, grant in [(4, Op.READ_SHARED, Priv.S), (5, Op.READ_ONCE, Priv.I)]:
        txn = await env.run(agent, op, line)
        assert txn.beat_err == {0: Err.DATA, 1: Err.NONE}, txn.beat_err
        assert txn.grant == grant, f"{op.name} granted {txn.grant.name} on the bad beat"
        await expect_log(env, KIND_DATA, slice_index=slice_index, set_index=set_index, way=way,
                         beat=beat)
    assert await corrected(env) == start, "an uncorrectable beat was counted"
    assert env.model.entry(line).core_valid == (1 << 3) | (1 << 4)


@cocotb.test()
async def test_data_bit_single_scrub(dut):
    """The walk finds a one-bit data error, counts it and rewrites the line."""
    env = await setup(dut, ordered=True)
    slice_index, bit, word, beat = 3, 40, 0, 0
    line = env.lines_in_set(slice_index, 0, 1)[0]
    await arm(env, slice_index, inject.DATA_ONE, bit, word, beat)
    await env.run(16, Op.READ_ONCE, line)
    assert place(env, line) == (0, 0)
    start = await corrected(env)
    writes = env.scoreboard.counts["memory_writes"]

    async def counted():
        return await env.apb.read(regs.DATA_CORR_COUNT) != start

    assert await scrub_first_step(env, counted), \
        f"the walk counted nothing within {SCRUB_REACH} cycles"
    assert await corrected(env) - start == 1, "the step counted more than one beat"
    assert env.scoreboard.counts["memory_writes"] == writes, "the scrub step wrote memory"
    txn = await env.run(6, Op.READ_SHARED, line)
    assert txn.err == Err.NONE
    assert await corrected(env) - start == 1, "a read after the rewrite counted"
    await assert_nothing_logged(env)


@cocotb.test()
async def test_data_bits_double_scrub(dut):
    """The walk logs a two-bit data error and leaves the line as it is."""
    env = await setup(dut, ordered=True)
    # bit 71 is the last check bit, so the second bit wraps to data bit 0
    slice_index, bit, word, beat = 0, 71, 1, 1
    line = env.lines_in_set(slice_index, 0, 1)[0]
    await arm(env, slice_index, inject.DATA_TWO, bit, word, beat)
    await env.run(16, Op.READ_ONCE, line)
    assert place(env, line) == (0, 0)
    start = await corrected(env)
    writes = env.scoreboard.counts["memory_writes"]

    async def logged():
        return bool(await env.apb.read(regs.ERR_STATUS) & 1)

    assert await scrub_first_step(env, logged), \
        f"the walk logged nothing within {SCRUB_REACH} cycles"
    assert env.scoreboard.counts["memory_writes"] == writes, "the scrub step wrote memory"
    await expect_log(env, KIND_DATA, slice_index=slice_index, set_index=0, way=0, beat=beat)
    assert await corrected(env) == start, "an uncorrectable beat was counted"

    expect_stored(env, line, inject.DATA_TWO, bit, word, beat)
    txn = await env.run(7, Op.READ_SHARED, line)
    assert txn.beat_err == {0: Err.NONE, 1: Err.DATA}, txn.beat_err
    await expect_log(env, KIND_DATA, slice_index=slice_index, set_index=0, way=0, beat=beat)


@cocotb.test()
async def test_data_bit_single_victim_writeback(dut):
    """A Dirty victim with a one-bit data error goes to memory corrected, and is counted."""
    env = await setup(dut, ordered=True, latency=40)
    slice_index, set_index, bit, word, beat = 2, 50, 7, 1, 0
    line = await dirty_in_array(env, slice_index, set_index, 2, inject.DATA_ONE, bit, word, beat)
    assert env.model.entry(line).dirty and not env.model.entry(line).core_valid
    start = await corrected(env)
    await evict_by_miss(env, line)
    assert await corrected(env) - start == 1, "the victim's read did not count one beat"
    await assert_nothing_logged(env)
    assert env.memory.store.line(line) == env.scoreboard.current(line), \
        "memory does not hold the written data"
    txn = await env.run(8, Op.READ_SHARED, line)
    assert txn.err == Err.NONE


@cocotb.test()
async def test_data_bits_double_victim_writeback(dut):
    """A Dirty victim with a two-bit data error goes to memory with the stored bits, logged."""
    env = await setup(dut, ordered=True, latency=40)
    slice_index, set_index, bit, word, beat = 1, 60, 20, 2, 1
    line = await dirty_in_array(env, slice_index, set_index, 2, inject.DATA_TWO, bit, word, beat)
    _, way = place(env, line)
    stored = expect_stored(env, line, inject.DATA_TWO, bit, word, beat)
    start = await corrected(env)
    await evict_by_miss(env, line)
    assert env.memory.store.line(line) == stored, "memory does not hold the stored bits"
    env.scoreboard.data_error_replaced(line)
    await expect_log(env, KIND_DATA, slice_index=slice_index, set_index=set_index, way=way,
                     beat=beat)
    assert await corrected(env) == start, "an uncorrectable beat was counted"

    # the line comes back from memory as it was written there, with no error
    txn = await env.run(8, Op.READ_SHARED, line)
    assert txn.err == Err.NONE and txn.data == stored
    await assert_nothing_logged(env)


@cocotb.test()
async def test_tag_bit_single_in_tag_field(dut):
    """A tag bit of a valid way is inverted: the next pass corrects it once and the line hits."""
    env = await setup(dut, ordered=True)
    slice_index, set_index = 2, 70
    first, second = env.lines_in_set(slice_index, set_index, 2)
    await env.run(16, Op.READ_ONCE, first)
    assert place(env, first) == (set_index, 0)
    await env.apb.write(regs.TAG_CORR_COUNT, 0)
    await arm(env, slice_index, inject.TAG_ONE, inject.TAG_TAG + 3)

    # the miss's row write holds way 0 valid, so way 0 takes the injection
    await env.run(16, Op.READ_ONCE, second)
    for agent in (3, 4):
        txn = await env.run(agent, Op.READ_SHARED, first)
        assert txn.err == Err.NONE and txn.grant == Priv.S
    count = await env.apb.read(regs.TAG_CORR_COUNT)
    assert count == 1, f"RegTagCorrCount {count}, expected one pass that corrected the way"
    assert await env.apb.read(regs.DATA_CORR_COUNT) == 0
    await assert_nothing_logged(env)


@cocotb.test()
async def test_inject_bit_limits(dut):
    """BIT must be below the code word width of its kind, and fields read back."""
    env = await setup(dut)
    tag_width = inject.tag_code_bits(env.num_slices, env.sets)
    accepted = [(inject.DATA_ONE, inject.DATA_CODE_BITS - 1, 3, 1),
                (inject.DATA_TWO, 0, 2, 0),
                (inject.TAG_ONE, tag_width - 1, 3, 1),
                (inject.TAG_TWO, inject.TAG_TAG, 0, 0),
                (inject.NONE, 127, 1, 1)]
    for kind, bit, word, beat in accepted:
        value = inject.register(1, kind, bit, word, beat)
        await env.apb.write(regs.ERR_INJECT, value)
        assert await env.apb.read(regs.ERR_INJECT) == value, f"read back of {value:#x}"
    last = value
    refused = [(inject.DATA_ONE, inject.DATA_CODE_BITS), (inject.DATA_TWO, 127),
               (inject.TAG_ONE, tag_width), (inject.TAG_TWO, tag_width + 1)]
    for kind, bit in refused:
        await env.apb.write(regs.ERR_INJECT, inject.register(1, kind, bit), expect_error=True)
        assert await env.apb.read(regs.ERR_INJECT) == last, f"kind {kind} bit {bit} changed it"
    unused = inject.register(1, inject.DATA_ONE, 5) | 1 << 7 | 1 << 15 | 1 << 19 | 1 << 31
    await env.apb.write(regs.ERR_INJECT, unused)
    assert await env.apb.read(regs.ERR_INJECT) == inject.register(1, inject.DATA_ONE, 5)
    await env.apb.write(regs.ERR_INJECT, 0)
