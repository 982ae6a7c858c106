"""Stash targets that take the offered line and hold their CompAck past the timeout."""

import cocotb

from tb import regs
from tb.env import setup
from tb.messages import SRSP, Op, Priv, Err, SnpKind, SrspKind
from tb.traffic import directory_probe, final_sweep
from test_errors import KIND_PROTOCOL, KIND_TIMEOUT, log_problems

TIMEOUT = 100
SLICE = 2
TARGET = 6
READER = 10
OVERFLOW = 1 << 8
# REQ in and RDAT out through the router, outside the slice's own wait
ROUTER_TRANSIT = 32


async def set_timeout(env, cycles):
    await env.apb.write(regs.TIMEOUT, cycles)
    await env.cycles(regs.CONFIG_DELAY + 4)


def watch(env, cores):
    """Snoops, SRSP and stash data of some cores, each with its cycle."""
    seen = []

    def hear(agent, channel, fields):
        if channel in ("snp", "srsp") or (channel == "rdat" and fields["stash"]):
            seen.append((env.cycle, agent.index, channel, fields))

    for core in cores:
        env.cores[core].listeners.append(hear)
    return seen


def comp_acks(seen, core):
    return [cycle for cycle, index, channel, fields in seen
            if index == core and channel == "srsp" and fields["kind"] == SrspKind.COMP_ACK]


async def stash_with_ack_held(env, line, seen):
    """WriteStash of the line to the target, which accepts at once and keeps its CompAck.
    Returns the stash, the cycle its last data beat reached the target and that beat."""
    target = env.cores[TARGET]
    target.stash_accept = 1.0
    target.stash_delay = 4
    target.withhold_comp_ack = True
    stash = await env.io.request(Op.WRITE_STASH, line, stash_target=TARGET)
    assert stash.err == Err.NONE, f"WriteStash answered {Err(stash.err).name}"
    deadline = env.cycle + 4 * TIMEOUT
    while target.state(line) != Priv.E and env.cycle < deadline:
        await env.cycles(1)
    assert target.state(line) == Priv.E, "the target never installed the stash"
    assert target.lines[line][1] == stash.writeback_data, "the stash delivered other data"

    accepts = [cycle for cycle, index, channel, fields in seen
               if index == TARGET and channel == "srsp"
               and fields["kind"] == SrspKind.STASH_ACCEPT]
    beats = [(cycle, fields) for cycle, index, channel, fields in seen
             if index == TARGET and channel == "rdat"]
    assert len(accepts) == 1 and len(beats) == 2, (accepts, beats)
    assert all(fields["state"] == Priv.E and fields["err"] == Err.NONE for _, fields in beats)
    # The answer came before the data, so only the CompAck wait is left to time out
    assert accepts[0] < beats[0][0]
    return stash, beats[1][0], beats[1][1]


async def wait_for_log(env, deadline):
    while env.cycle < deadline:
        if (await env.apb.read(regs.ERR_STATUS)) & 1:
            return True
        await env.cycles(8)
    return False


async def expect_one_error(env, kind, **fields):
    status = await env.apb.read(regs.ERR_STATUS)
    assert not status & OVERFLOW, f"more than one error logged: RegErrStatus {status:#x}"
    problems = await log_problems(env, kind, **fields)
    assert not problems, "; ".join(problems)


@cocotb.test()
async def test_stash_comp_ack_times_out(dut):
    """Core 6 accepts a stash to slice 2 and never sends its CompAck. When the wait times out
    the line must be released with core 6 as its owner, the timeout logged against core 6 and
    WriteStash, and a read from core 10 that waited on the lock must get the stashed data."""
    env = await setup(dut, seed=91)
    await set_timeout(env, TIMEOUT)
    line = env.lines_in_set(SLICE, 120, 1)[0]
    seen = watch(env, [TARGET, READER])
    stash, arrived, _ = await stash_with_ack_held(env, line, seen)

    # core 10 asks for the line while the stash still holds it
    read = env.cores[READER].issue(Op.READ_SHARED, line)
    deadline = arrived + TIMEOUT + 2000
    while not read.done.is_set() and env.cycle < deadline:
        await env.cycles(1)
    assert read.done.is_set(), f"core 10's read not answered {deadline - arrived} cycles after " \
        "the stash data"
    waited = read.done_cycle - arrived
    env.report("cycles from the stash data to a waiting read's data", waited)
    assert waited >= TIMEOUT - ROUTER_TRANSIT, \
        f"the line was released {waited} cycles after the stash data, before the CompAck timeout"
    assert read.err == Err.NONE and read.grant == Priv.S, (read.err, read.grant)
    assert read.data == stash.writeback_data, "core 10 did not read the stashed data"

    # The timed-out CompAck counts as received, so core 6 is the owner that the read snoops
    snooped = [SnpKind(fields["kind"]) for cycle, index, channel, fields in seen
               if index == TARGET and channel == "snp" and fields["line_addr"] == line]
    assert snooped == [SnpKind.STASH, SnpKind.SHARED], f"core 6 was sent {snooped}"
    assert not comp_acks(seen, TARGET), "core 6 sent a CompAck"
    await env.quiesce()
    await expect_one_error(env, KIND_TIMEOUT, line=line, agent=TARGET,
                           opcode=int(Op.WRITE_STASH))

    # later accesses see the two sharers and the stashed data
    assert await directory_probe(env, [line]) == 1
    await final_sweep(env, [line])
    others = env.lines_in_set(SLICE, 121, 4)
    for index, other in enumerate(others):
        await env.cores[index].request(Op.READ_UNIQUE, other)
    await env.quiesce()
    env.scoreboard.check_quiet()
    status = await env.apb.read(regs.ERR_STATUS)
    assert not status & 1, f"an error was logged after the timeout: RegErrStatus {status:#x}"


@cocotb.test()
async def test_stash_comp_ack_after_timeout(dut):
    """Core 6 holds the CompAck of an accepted stash until after its wait has timed out and then
    sends it. The late CompAck must be dropped and logged as a protocol error of core 6, leave
    the line and directory alone, and free the tracker for later stashes to core 6."""
    env = await setup(dut, seed=92)
    await set_timeout(env, TIMEOUT)
    target = env.cores[TARGET]
    line = env.lines_in_set(SLICE, 130, 1)[0]
    seen = watch(env, [TARGET])
    stash, arrived, beat = await stash_with_ack_held(env, line, seen)

    assert await wait_for_log(env, arrived + TIMEOUT + 500), \
        f"no timeout logged {TIMEOUT + 500} cycles after the stash data"
    await expect_one_error(env, KIND_TIMEOUT, line=line, agent=TARGET,
                           opcode=int(Op.WRITE_STASH))

    # the CompAck, late, under the slice and handle of the stash data
    target.withhold_comp_ack = False
    target.srsp_queue.append(SRSP.pack(kind=SrspKind.COMP_ACK, slice=beat["slice"],
                                       handle=beat["handle"], state=0, data_follows=0))
    await env.cycles(50)
    assert len(comp_acks(seen, TARGET)) == 1, "the late CompAck was not sent"
    env.report("cycles from the stash data to the late CompAck",
               comp_acks(seen, TARGET)[0] - arrived)
    assert await wait_for_log(env, env.cycle + 200), "the late CompAck was not logged"
    address = (await env.apb.read(regs.ERR_ADDR_HI)) << 32 | await env.apb.read(regs.ERR_ADDR_LO)
    assert address == 0, f"the late CompAck logged line {address:#x}, expected 0"
    await expect_one_error(env, KIND_PROTOCOL, slice_index=SLICE, agent=TARGET, opcode=0)

    # core 6 is still the only holder, with the stashed data
    assert await directory_probe(env, [line]) == 1
    await final_sweep(env, [line])

    # Stashes to core 6 in the same slice, which may reuse the tracker now that its answer is in
    lines = env.lines_in_set(SLICE, 131, 6)
    stashes = [env.io.issue(Op.WRITE_STASH, each, stash_target=TARGET) for each in lines]
    for txn in stashes:
        await txn.done.wait()
    await env.quiesce()
    assert all(txn.err == Err.NONE for txn in stashes), [Err(txn.err).name for txn in stashes]
    for each, txn in zip(lines, stashes):
        assert target.state(each) == Priv.E and target.lines[each][1] == txn.writeback_data, \
            f"stash of line {each:#x} not installed in core 6"
    assert len(comp_acks(seen, TARGET)) == 1 + len(lines)
    await final_sweep(env, lines)
    env.scoreboard.check_quiet()
    status = await env.apb.read(regs.ERR_STATUS)
    assert not status & 1, f"an error was logged after the late CompAck: RegErrStatus {status:#x}"
