"""Error events of one slice that arrive faster than the slice passes them on."""

import cocotb

from tb import regs
from tb.env import setup
from tb.messages import SRSP, WDAT, Op, Priv, SrspKind, snoop_handle
from tb.traffic import directory_probe, final_sweep
from test_errors import KIND_PROTOCOL, log_problems

SLICE = 1
CYCLES = 24
ERR_DROP_COUNT = 0x0618
# Stray snoop data breaks the checkers' rule that a core sends snoop data only for a snoop
# it was sent, so the runner turns that rule off for this test alone
RULES_OFF = {"test_stray_answers_from_two_units": ["DataAfterSnp"]}


async def resident_lines(env):
    """Lines of the slice in every state the stray beats could spoil: Dirty in the cache,
    shared by two cores, and modified in a core."""
    dirty, shared, modified = ([env.lines_in_set(SLICE, first + index, 1)[0] for index in range(4)]
                               for first in (40, 60, 80))
    for line in dirty:
        await env.cores[9].request(Op.READ_UNIQUE, line)
        env.cores[9].store(line)
        await env.cores[9].wait_evicted(line)
    for line in shared:
        for core in (10, 11):
            await env.cores[core].request(Op.READ_SHARED, line)
    for line in modified:
        await env.cores[12].request(Op.READ_UNIQUE, line)
        env.cores[12].store(line)
    await env.quiesce()
    return dirty + shared + modified


@cocotb.test()
async def test_stray_answers_from_two_units(dut):
    """For 24 cycles in a row one core sends a stray CompAck and another a stray snoop data beat,
    both to slice 1, so the tracker and the snoop engine each raise a protocol error every cycle
    while the slice passes on one a cycle. Logged errors plus RegErrDropCount must still equal
    the 48 errors sent, and the stray data must reach no line, directory entry or memory."""
    env = await setup(dut)
    lines = await resident_lines(env)
    assert await env.apb.read(ERR_DROP_COUNT) == 0
    assert (await env.apb.read(regs.ERR_STATUS)) & 1 == 0
    memory = env.memory.slices[SLICE]
    traffic_before = (memory.read_count, memory.write_count)
    sent = []

    def send():
        step = len(sent)
        if step >= CYCLES:
            return
        acker = env.cores[step % 4]
        sender = env.cores[4 + step % 4]
        acker.srsp_queue.append(SRSP.pack(kind=SrspKind.COMP_ACK, slice=SLICE, handle=5 + step % 8,
                                          state=0, data_follows=0))
        sender.wdat_queue.append(WDAT.pack(data=step, beat=step % 2, slice=SLICE,
                                           handle=snoop_handle(9 + step % 8)))
        sent.append(env.cycle)

    env.hooks.append(send)
    while len(sent) < CYCLES:
        await env.cycles(1)
    env.hooks.remove(send)
    # the slice passes on one event a cycle, so the errors drain well after the ports go quiet
    await env.quiesce()
    await env.cycles(200)

    status = await env.apb.read(regs.ERR_STATUS)
    lost = await env.apb.read(ERR_DROP_COUNT)
    env.report("errors logged and counted after two units' bursts",
               f"valid {status & 1} lost {lost}")
    assert status & 1 and (status >> 4) & 0xF == KIND_PROTOCOL, f"RegErrStatus {status:#x}"
    assert status >> 8 & 1, "OVERFLOW clear after 48 errors"
    assert lost == 2 * CYCLES - 1, \
        f"{lost} of {2 * CYCLES - 1} errors beyond the logged one were counted"
    info = await env.apb.read(regs.ERR_INFO)
    assert info & 0xF == SLICE, f"logged slice {info & 0xF}"

    # The first error of the burst is one of the two stray messages of its first cycle, and an
    # unexpected message logs opcode 0 and line 0
    agent = (info >> 9) & 0x1F
    assert agent in (0, 4), f"logged agent {agent}, expected core 0 or core 4"
    address = (await env.apb.read(regs.ERR_ADDR_HI)) << 32 | await env.apb.read(regs.ERR_ADDR_LO)
    assert address == 0, f"logged line {address:#x}"
    problems = await log_problems(env, KIND_PROTOCOL, agent=agent, opcode=0, slice_index=SLICE)
    assert not problems, "; ".join(problems)
    await env.apb.write(ERR_DROP_COUNT, 0)
    assert (memory.read_count, memory.write_count) == traffic_before, \
        "the stray messages made the slice read or write memory"

    # Nothing was written by the stray beats: the directory still names exactly the holders,
    # and every line reads back its latest data
    holders = {line: [core.index for core in env.cores if core.state(line) != Priv.I]
               for line in lines}
    assert all(holders[line] for line in lines[4:]), f"holders after the burst: {holders}"
    probed = await directory_probe(env, lines)
    assert probed == 8, f"{probed} of 8 held lines probed"
    await final_sweep(env, lines)
    env.scoreboard.check_quiet()
    status = await env.apb.read(regs.ERR_STATUS)
    assert status & 1 == 0, f"an error was logged after the burst: RegErrStatus {status:#x}"
