"""Memory errors, illegal requests and timeouts: responses, the error log and the interrupt."""

import cocotb

from tb import regs
from tb.env import setup
from tb.messages import SRSP, SRSP_CREDITS, WDAT, WDAT_CREDITS, Err, Op, Priv, SrspKind
from tb.traffic import final_sweep

KIND_READ = 5
KIND_WRITE = 6
KIND_PROTOCOL = 7
KIND_TIMEOUT = 8
IRQ_ERROR = 1 << 16


async def log_problems(env, kind, line=None, agent=None, opcode=None, slice_index=None,
                       set_index=None, way=None, beat=None):
    """Compare the error log and interrupt with one expected entry, then clear it."""
    problems = []
    status = await env.apb.read(regs.ERR_STATUS)
    if not status & 1:
        return [f"error log not valid (expected kind {kind})"]
    if (status >> 4) & 0xF != kind:
        problems.append(f"logged kind {(status >> 4) & 0xF}, expected {kind}")
    info = await env.apb.read(regs.ERR_INFO)
    if line is not None:
        low = await env.apb.read(regs.ERR_ADDR_LO)
        high = await env.apb.read(regs.ERR_ADDR_HI)
        if (high & 0xFF) << 32 | low != line:
            problems.append(f"logged line {(high & 0xFF) << 32 | low:#x}, expected {line:#x}")
        if info & 0xF != env.model.map.slice_of(line):
            problems.append(f"logged slice {info & 0xF}")
    if slice_index is not None and info & 0xF != slice_index:
        problems.append(f"logged slice {info & 0xF}, expected {slice_index}")
    if set_index is not None and (info >> 18) & 0x7FF != set_index:
        problems.append(f"logged set {(info >> 18) & 0x7FF}, expected {set_index}")
    if way is not None and (info >> 4) & 0xF != way:
        problems.append(f"logged way {(info >> 4) & 0xF}, expected {way}")
    if beat is not None and (info >> 8) & 1 != beat:
        problems.append(f"logged beat {(info >> 8) & 1}, expected {beat}")
    if agent is not None and (info >> 9) & 0x1F != agent:
        problems.append(f"logged agent {(info >> 9) & 0x1F}, expected {agent}")
    if opcode is not None and (info >> 14) & 0xF != opcode:
        problems.append(f"logged opcode {(info >> 14) & 0xF}, expected {opcode}")
    await env.apb.write(regs.IRQ_ENABLE, IRQ_ERROR)
    await env.cycles(2)
    if int(env.dut.irq_error.value) != 1:
        problems.append("irq_error_o not raised")
    await env.apb.write(regs.ERR_STATUS, 1)
    await env.cycles(2)
    if (await env.apb.read(regs.ERR_STATUS)) & 1:
        problems.append("writing 1 to VALID did not clear the log")
    if int(env.dut.irq_error.value) != 0:
        problems.append("irq_error_o still high after the clear")
    await env.apb.write(regs.IRQ_ENABLE, 0)
    return problems


async def expect_log(env, kind, **fields):
    problems = await log_problems(env, kind, **fields)
    assert not problems, "; ".join(problems)


@cocotb.test()
async def test_memory_read_error(dut):
    env = await setup(dut)
    line = env.lines_in_set(1, 12, 1)[0]
    env.memory.read_errors.add(line)
    txn = await env.cores[0].request(Op.READ_SHARED, line)
    assert txn.err == Err.DATA and txn.grant == Priv.I, (txn.err, txn.grant)
    assert env.cores[0].state(line) == Priv.I
    await env.quiesce()
    await expect_log(env, KIND_READ, line=line)
    env.memory.read_errors.clear()
    reads = env.scoreboard.counts["memory_reads"]
    again = await env.cores[1].request(Op.READ_SHARED, line)
    assert again.err == Err.NONE and again.grant == Priv.S
    assert env.scoreboard.counts["memory_reads"] == reads + 1, "the failed fill was installed"


@cocotb.test()
async def test_victim_write_error(dut):
    env = await setup(dut, ordered=True)
    lines = env.lines_in_set(2, 19, 17)
    await env.run(3, Op.READ_UNIQUE, lines[0])
    env.cores[3].store(lines[0])
    await env.evict(3, lines[0])
    for line in lines[1:16]:
        await env.run(16, Op.READ_ONCE, line)
        await env.run(16, Op.READ_ONCE, line)
    env.memory.write_errors.add(lines[0])
    txn = await env.run(5, Op.READ_SHARED, lines[16])
    assert txn.expected.mem_writes == [lines[0]]
    env.scoreboard.accept_loss(lines[0])
    await expect_log(env, KIND_WRITE, line=lines[0])
    env.memory.write_errors.clear()
    await final_sweep(env, [lines[0]])


@cocotb.test()
async def test_illegal_requests(dut):
    env = await setup(dut)
    line = env.lines_in_set(0, 8, 1)[0]
    cases = [
        (env.cores[3], Op.READ_SHARED, dict(core_id=5)),
        (env.io, Op.READ_SHARED, {}),
        (env.cores[2], Op.WRITE_STASH, {}),
    ]
    wrong = []
    for agent, op, fields in cases:
        txn = await agent.request(op, line, **fields)
        await env.quiesce()
        if txn.response != "comp" or txn.err != Err.PROTOCOL:
            wrong.append(f"agent {agent.index} {op.name} {fields}: {txn.response} "
                         f"{Err(txn.err).name}")
            if txn.response == "data" and op == Op.READ_SHARED and agent.is_core:
                await env.evict(agent.index, line)
            continue
        for problem in await log_problems(env, KIND_PROTOCOL, agent=agent.index, opcode=int(op)):
            wrong.append(f"agent {agent.index} {op.name}: {problem}")
    assert not wrong, "; ".join(wrong)
    txn = await env.cores[1].request(Op.READ_SHARED, line)
    assert txn.err == Err.NONE


@cocotb.test()
async def test_comp_ack_timeout(dut):
    env = await setup(dut)
    await env.apb.write(regs.TIMEOUT, 300)
    await env.cycles(8)
    line = env.lines_in_set(3, 40, 1)[0]
    env.cores[2].withhold_comp_ack = True
    await env.cores[2].request(Op.READ_SHARED, line)
    env.cores[2].withhold_comp_ack = False
    start = env.cycle
    other = await env.cores[6].request(Op.READ_UNIQUE, line)
    waited = other.done_cycle - start
    env.report("cycles a request waited behind a missing CompAck", waited)
    assert other.grant == Priv.E and env.cores[2].state(line) == Priv.I
    assert waited >= 250, f"the line was released after {waited} cycles, before the timeout"
    await env.quiesce()
    await expect_log(env, KIND_TIMEOUT, agent=2, opcode=int(Op.READ_SHARED))


KIND_TAG = 2
KIND_DATA = 4
INJECT_TAG_SINGLE = 1
INJECT_TAG_DOUBLE = 2
INJECT_DATA_DOUBLE = 3
INJECT_DATA_SINGLE = 4


def inject(slice_index, kind):
    return slice_index | (kind << 4)


@cocotb.test()
async def test_tag_single_bit_corrected(dut):
    env = await setup(dut, ordered=True)
    lines = env.lines_in_set(2, 14, 4)
    for line in lines:
        await env.run(16, Op.READ_ONCE, line)
    await env.apb.write(regs.ERR_INJECT, inject(2, INJECT_TAG_SINGLE))
    await env.run(3, Op.READ_SHARED, lines[1])
    await env.run(4, Op.READ_SHARED, lines[0])
    for line in lines:
        await env.run(5, Op.READ_SHARED, line)
    assert await env.apb.read(regs.TAG_CORR_COUNT) >= 1, "corrected tag error not counted"
    assert (await env.apb.read(regs.ERR_STATUS)) & 1 == 0, "a corrected error was logged"


@cocotb.test()
async def test_tag_double_bit_blocks_misses(dut):
    """R6: way 0 of a set goes bad; hits in other ways go on, misses in the set get ErrTag."""
    env = await setup(dut, ordered=True)
    slice_index, set_index = 1, 22
    lines = env.lines_in_set(slice_index, set_index, 6)
    for line in lines[:4]:
        await env.run(16, Op.READ_ONCE, line)
    await env.apb.write(regs.ERR_INJECT, inject(slice_index, INJECT_TAG_DOUBLE))
    await env.run(16, Op.READ_ONCE, lines[2])
    env.ordered = False
    reads = env.scoreboard.counts["memory_reads"]
    for line in lines[1:4]:
        txn = await env.io.request(Op.READ_ONCE, line)
        assert txn.err == Err.NONE, f"hit on a good way of the set answered {txn.err.name}"
    for line in (lines[0], lines[4]):
        txn = await env.cores[6].request(Op.READ_SHARED, line)
        assert txn.response == "comp" and txn.err == Err.TAG, (txn.response, txn.err)
    await env.quiesce()
    assert env.scoreboard.counts["memory_reads"] == reads, "a miss in the set read memory"
    problems = await log_problems(env, KIND_TAG, slice_index=slice_index, set_index=set_index,
                                  way=0)
    assert not problems, "; ".join(problems)
    other = env.lines_in_set(slice_index, set_index + 1, 1)[0]
    txn = await env.cores[6].request(Op.READ_SHARED, other)
    assert txn.err == Err.NONE, "a miss in another set was refused"


@cocotb.test()
async def test_data_double_bit_flagged(dut):
    env = await setup(dut, ordered=True)
    line = env.lines_in_set(3, 5, 1)[0]
    await env.apb.write(regs.ERR_INJECT, inject(3, INJECT_DATA_DOUBLE))
    await env.cycles(8)
    await env.run(2, Op.READ_SHARED, line)
    env.scoreboard.data_errors.clear()
    await env.evict(2, line)
    env.ordered = False
    txn = await env.cores[4].request(Op.READ_SHARED, line)
    assert txn.beat_err.get(0) == Err.DATA and txn.beat_err.get(1) == Err.NONE, txn.beat_err
    assert txn.grant == Priv.S
    await env.quiesce()
    await expect_log(env, KIND_DATA, slice_index=3, set_index=env.model.map.set_of(line), beat=0)


async def corrections_over(env, action):
    """RegDataCorrCount gained while action runs, once the slice is quiet again."""
    before = await env.apb.read(regs.DATA_CORR_COUNT)
    result = await action()
    await env.cycles(8)
    return await env.apb.read(regs.DATA_CORR_COUNT) - before, result


async def arm(env, slice_index, kind):
    await env.apb.write(regs.ERR_INJECT, inject(slice_index, kind))
    await env.cycles(regs.CONFIG_DELAY + 4)


@cocotb.test()
async def test_data_single_bit_counted_until_rewritten(dut):
    """A one-bit injection is corrected and counted on every read until a write replaces the line."""
    env = await setup(dut, ordered=True)
    slice_index = 3
    line, spare = env.lines_in_set(slice_index, 9, 2)
    await arm(env, slice_index, INJECT_DATA_SINGLE)
    await env.run(2, Op.READ_SHARED, line)

    wrong = []
    readers = [(4, Op.READ_SHARED), (16, Op.READ_ONCE), (5, Op.READ_SHARED)]
    for agent, op in readers:
        gained, txn = await corrections_over(env, lambda: env.run(agent, op, line))
        if gained != 1:
            wrong.append(f"{op.name} from agent {agent} counted {gained}, expected 1")
        if any(error != Err.NONE for error in txn.beat_err.values()):
            wrong.append(f"{op.name} from agent {agent} flagged {txn.beat_err}")

    # a ReadUnique still reads the flipped bit; the writeback then replaces the line
    gained, _ = await corrections_over(env, lambda: env.run(6, Op.READ_UNIQUE, line))
    if gained != 1:
        wrong.append(f"ReadUnique counted {gained}, expected 1")
    env.cores[6].store(line)
    await env.evict(6, line)
    for agent in (7, 16):
        gained, _ = await corrections_over(env, lambda: env.run(agent, Op.READ_SHARED if agent < 16
                                                               else Op.READ_ONCE, line))
        if gained:
            wrong.append(f"agent {agent} read after the writeback counted {gained}")

    # the arm fired once: the next fill in the slice is clean
    gained, _ = await corrections_over(env, lambda: env.run(8, Op.READ_SHARED, spare))
    gained_again, _ = await corrections_over(env, lambda: env.run(9, Op.READ_SHARED, spare))
    if gained or gained_again:
        wrong.append(f"a fill after the fired arm counted {gained} and {gained_again}")
    if (await env.apb.read(regs.ERR_STATUS)) & 1:
        wrong.append("a correctable data error was logged")
    assert not wrong, "; ".join(wrong)


@cocotb.test()
async def test_inject_reserved_kinds(dut):
    """KIND 5 to 7 and a slice out of range are refused and leave an armed injection alone."""
    env = await setup(dut, ordered=True)
    slice_index = 1
    await arm(env, slice_index, INJECT_DATA_SINGLE)
    for kind in (5, 6, 7):
        await env.apb.write(regs.ERR_INJECT, inject(slice_index, kind), expect_error=True)
    await env.apb.write(regs.ERR_INJECT, inject(env.num_slices, INJECT_DATA_DOUBLE),
                        expect_error=True)
    await env.cycles(regs.CONFIG_DELAY + 4)
    line, other = env.lines_in_set(slice_index, 33, 2)
    await env.run(3, Op.READ_SHARED, line)
    gained, txn = await corrections_over(env, lambda: env.run(4, Op.READ_SHARED, line))
    assert gained == 1, f"the one-bit arm did not survive the refused writes ({gained} counted)"
    assert txn.err == Err.NONE, txn.beat_err

    # a refused kind on an idle slice arms nothing
    for kind in (5, 6, 7):
        await env.apb.write(regs.ERR_INJECT, inject(slice_index, kind), expect_error=True)
    await env.cycles(regs.CONFIG_DELAY + 4)
    await env.run(3, Op.READ_SHARED, other)
    gained, txn = await corrections_over(env, lambda: env.run(4, Op.READ_SHARED, other))
    assert gained == 0 and txn.err == Err.NONE, (gained, txn.beat_err)
    assert await env.apb.read(regs.TAG_CORR_COUNT) == 0
    assert (await env.apb.read(regs.ERR_STATUS)) & 1 == 0


@cocotb.test()
async def test_inject_data_group_replaces(dut):
    """Kinds 3 and 4 replace each other before firing; a tag arm stays beside a data arm."""
    env = await setup(dut, ordered=True)
    slice_index = 2
    first, second, third = env.lines_in_set(slice_index, 41, 3)

    # double then single: the fill gets one bit
    await arm(env, slice_index, INJECT_DATA_DOUBLE)
    await arm(env, slice_index, INJECT_DATA_SINGLE)
    await env.run(16, Op.READ_ONCE, first)
    gained, txn = await corrections_over(env, lambda: env.run(5, Op.READ_SHARED, first))
    assert gained == 1 and txn.err == Err.NONE, (gained, txn.beat_err)

    # single then double: the fill gets two bits
    await arm(env, slice_index, INJECT_DATA_SINGLE)
    await arm(env, slice_index, INJECT_DATA_DOUBLE)
    await env.run(16, Op.READ_ONCE, second)
    env.ordered = False
    gained, txn = await corrections_over(env, lambda: env.cores[6].request(Op.READ_SHARED, second))
    assert gained == 0, f"a replaced one-bit arm still counted {gained}"
    assert txn.beat_err.get(0) == Err.DATA and txn.beat_err.get(1) == Err.NONE, txn.beat_err
    await env.quiesce()
    env.scoreboard.data_errors.clear()
    await expect_log(env, KIND_DATA, slice_index=slice_index,
                     set_index=env.model.map.set_of(second), way=1, beat=0)

    # a tag arm and a data arm at once both fire on the next fill
    await arm(env, slice_index, INJECT_TAG_SINGLE)
    await arm(env, slice_index, INJECT_DATA_SINGLE)
    await env.apb.write(regs.TAG_CORR_COUNT, 0)
    await env.io.request(Op.READ_ONCE, third)
    await env.quiesce()
    gained, txn = await corrections_over(env, lambda: env.cores[7].request(Op.READ_SHARED, third))
    await env.quiesce()
    assert gained == 1 and txn.err == Err.NONE, (gained, txn.beat_err)
    assert await env.apb.read(regs.TAG_CORR_COUNT) >= 1, "the tag arm beside the data arm was lost"


# Answers and write data whose slice field names no slice

MISSING_SLICE = 4
STRAY_HANDLE = 0x45


async def stray_problems(env, agent, slice_index):
    """The log after one stray message, read with the error interrupt enabled beforehand."""
    problems = []
    if int(env.dut.irq_error.value) != 1:
        problems.append("irq_error_o low")
    lost = await env.apb.read(regs.ERR_DROP_COUNT)
    if lost:
        problems.append(f"RegErrDropCount {lost}")
    status = await env.apb.read(regs.ERR_STATUS)
    if status >> 8 & 1:
        problems.append("OVERFLOW set after one error")
    address = ((await env.apb.read(regs.ERR_ADDR_HI)) & 0xFF) << 32
    address |= await env.apb.read(regs.ERR_ADDR_LO)
    if status & 1 and address:
        problems.append(f"logged line {address:#x}, expected 0")
    problems += await log_problems(env, KIND_PROTOCOL, agent=agent, opcode=0,
                                   slice_index=slice_index)
    return problems


def credits_missing(env):
    return [f"agent {agent.index} holds {agent.wdat_credits} WDAT and {agent.srsp_credits} "
            "SRSP credits" for agent in env.agents
            if agent.wdat_credits != WDAT_CREDITS
            or (agent.is_core and agent.srsp_credits != SRSP_CREDITS)]


@cocotb.test()
async def test_answer_for_missing_slice_logged(dut):
    """In the 4-slice build core 9 sends an SrspSnoop for slice 4 (handle 0x45), and after a
    reset one WDAT beat for slice 4. Each is a protocol error with AGENT 9, OPCODE 0, line 0
    and SLICE 4, and raises the error interrupt."""
    env = await setup(dut)
    assert env.num_slices == 4
    core = env.cores[9]
    messages = {
        "SRSP": lambda: core.srsp_queue.append(SRSP.pack(
            kind=SrspKind.SNOOP, slice=MISSING_SLICE, handle=STRAY_HANDLE, state=0,
            data_follows=0)),
        "WDAT": lambda: core.wdat_queue.append(WDAT.pack(
            data=0x5A, beat=0, slice=MISSING_SLICE, handle=STRAY_HANDLE)),
    }
    failures = []
    for index, (channel, send) in enumerate(messages.items()):
        if index:
            await env.reset()
            await env.wait_credits()
        assert (await env.apb.read(regs.ERR_STATUS)) & 1 == 0
        await env.apb.write(regs.IRQ_ENABLE, IRQ_ERROR)
        send()
        await env.quiesce()
        await env.cycles(20)
        problems = await stray_problems(env, 9, MISSING_SLICE) + credits_missing(env)
        failures += [f"{channel}: {problem}" for problem in problems]
    assert not failures, "; ".join(failures)


@cocotb.test()
async def test_answers_for_missing_slices_in_one_cycle(dut):
    """Every agent sends a WDAT beat and every core an SRSP in one cycle, each naming a slice
    from 4 to 15. Logged errors plus RegErrDropCount equal the 33 messages, and core 0's WDAT
    beat is the one logged."""
    env = await setup(dut)
    assert env.num_slices == 4
    await env.apb.write(regs.IRQ_ENABLE, IRQ_ERROR)
    sent = []
    for agent in env.agents:
        slice_index = 4 + agent.index % 12
        agent.wdat_queue.append(WDAT.pack(data=agent.index, beat=agent.index % 2,
                                          slice=slice_index, handle=agent.index))
        sent.append((agent.index, slice_index))
        if agent.is_core:
            slice_index = 15 - agent.index % 12
            agent.srsp_queue.append(SRSP.pack(kind=SrspKind.COMP_ACK, slice=slice_index,
                                              handle=agent.index, state=0, data_follows=0))
            sent.append((agent.index, slice_index))
    await env.quiesce()
    await env.cycles(100)

    status = await env.apb.read(regs.ERR_STATUS)
    lost = await env.apb.read(regs.ERR_DROP_COUNT)
    info = await env.apb.read(regs.ERR_INFO)
    env.report("stray messages logged and counted", f"valid {status & 1} lost {lost}",
               f"of {len(sent)}")
    assert (status & 1) + lost == len(sent), \
        f"{status & 1} logged and {lost} counted of {len(sent)} messages"
    assert (status >> 4) & 0xF == KIND_PROTOCOL and status >> 8 & 1, f"RegErrStatus {status:#x}"
    # of beats dropped in one cycle, WDAT ranks before SRSP and a lower agent first
    logged = ((info >> 9) & 0x1F, info & 0xF)
    assert logged == sent[0], f"logged agent {logged[0]} slice {logged[1]}, expected core 0's " \
        f"WDAT for slice {sent[0][1]}"
    assert (info >> 14) & 0xF == 0, f"logged opcode {(info >> 14) & 0xF}"
    assert int(env.dut.irq_error.value) == 1, "irq_error_o low"
    missing = credits_missing(env)
    assert not missing, "; ".join(missing)
