"""Stash cases of the third design review: held RSP ready, late snoop answers and late accepts."""

import cocotb

from tb import regs
from tb.env import setup
from tb.messages import Op, Priv, Err, SnpKind, RspKind

KIND_TIMEOUT = 8
OVERFLOW = 1 << 8
DATA_ARRAY_WAIT = 32
# REQ in and RDAT out through the router, which the bounds below do not count
ROUTER_TRANSIT = 32


async def set_timeout(env, cycles):
    await env.apb.write(regs.TIMEOUT, cycles)
    await env.cycles(regs.CONFIG_DELAY + 4)


def hold_bound(env, timeout):
    """H of the tracker retirement bound, with S and A at their cap."""
    queue_wait = 5 * env.trackers
    port_wait = 6 * env.trackers
    memory = env.latency + 2
    agent_wait = timeout + 2
    return (2 * (6 + queue_wait) + 2 * memory + 4 * agent_wait + DATA_ARRAY_WAIT + port_wait
            + 8)


def record_snoops(env, core):
    seen = []

    def hear(agent, channel, fields):
        if channel == "snp":
            seen.append((env.cycle, SnpKind(fields["kind"]), fields["line_addr"],
                         fields["slice"], fields["handle"]))

    env.cores[core].listeners.append(hear)
    return seen


async def read_log(env):
    status = await env.apb.read(regs.ERR_STATUS)
    info = await env.apb.read(regs.ERR_INFO)
    return status, (info >> 9) & 0x1F, (info >> 14) & 0xF


async def wait_until(env, condition, deadline):
    while not condition() and env.cycle < deadline:
        await env.cycles(1)
    return condition()


@cocotb.test()
async def test_stash_comp_held_by_io_ready(dut):
    """Design review T1: five WriteStash to slice 0 whose Comps the I/O agent leaves untaken."""
    env = await setup(dut, seed=71, hang_cycles=40_000)
    timeout = 64
    await set_timeout(env, timeout)
    target, reader, io = env.cores[2], env.cores[9], env.io
    target.stash_accept = 1.0
    lines = [env.lines_in_set(0, 160 + index, 1)[0] for index in range(5)]

    # The I/O agent keeps its write data back until every DBIDResp is in, so that no Comp
    # can reach it before RSP ready goes low. It holds only DBIDResps, so this is legal.
    held_credits = io.wdat_credits
    io.wdat_credits = 0
    granted = []

    def on_dbid(agent, channel, fields):
        if channel == "rsp" and fields["kind"] == RspKind.DBID_RESP:
            granted.append(env.cycle)
            if len(granted) == len(lines):
                io.ready_probability = 0.0
                io.wdat_credits += held_credits

    io.listeners.append(on_dbid)
    stashes = [io.issue(Op.WRITE_STASH, line, stash_target=2) for line in lines]
    assert await wait_until(env, lambda: len(granted) == len(lines), env.cycle + 2000), \
        f"only {len(granted)} of {len(lines)} DBIDResps arrived"
    io.listeners.remove(on_dbid)

    # core 9 reads the fifth line once its stash data is in
    await env.cycles(40)
    assert not any(txn.done.is_set() for txn in stashes), "a Comp was taken with ready low"
    bound = 2 * hold_bound(env, timeout)
    read = reader.issue(Op.READ_SHARED, lines[-1])
    deadline = stashes[-1].accept_cycle + bound + ROUTER_TRANSIT
    finished = await wait_until(env, read.done.is_set, deadline)
    if finished:
        env.report("cycles from the fifth WriteStash to core 9's data",
                   read.done_cycle - stashes[-1].accept_cycle)
    assert finished, (f"core 9's ReadShared of the fifth stashed line not answered within "
                      f"{bound} cycles (2H) of the WriteStash while the I/O agent holds RSP "
                      "ready low")
    assert read.err == Err.NONE and read.grant == Priv.S, (read.err, read.grant)

    io.ready_probability = 1.0
    for txn in stashes:
        await txn.done.wait()
    await env.quiesce()
    assert all(txn.err == Err.NONE for txn in stashes), [Err(txn.err).name for txn in stashes]
    assert read.data == stashes[-1].writeback_data, "core 9 did not read the stashed data"
    for line, txn in zip(lines, stashes):
        once = await io.request(Op.READ_ONCE, line)
        assert once.data == txn.writeback_data, f"stash of line {line:#x} lost"


@cocotb.test()
async def test_stash_after_timed_out_snoop(dut):
    """Design review T2: core 3 still owes its SnpInvalidate answer when the stash is offered."""
    env = await setup(dut, seed=72)
    timeout = 100
    await set_timeout(env, timeout)
    target = env.cores[3]
    target.stash_accept = 1.0
    snoops = record_snoops(env, 3)
    answers = []

    def hear_answer(agent, channel, fields):
        if channel == "srsp":
            answers.append((env.cycle, fields["slice"], fields["handle"]))

    target.listeners.append(hear_answer)

    # With no delay core 3 answers the late snoop at once and accepts the offer behind it.
    # With a delay the offer arrives while the answer is still owed, and core 3 declines.
    for round_index, delay in enumerate((0, 30)):
        line = env.lines_in_set(1, 140 + round_index, 1)[0]
        for core in (3, 6):
            await env.cores[core].request(Op.READ_SHARED, line)
        await env.quiesce()
        snoops.clear()
        answers.clear()

        target.snoop_delay = (delay, delay)
        target.ready_probability = 0.0
        stash = await env.io.request(Op.WRITE_STASH, line, stash_target=3)
        assert stash.err == Err.NONE, f"WriteStash answered {Err(stash.err).name}"
        assert not snoops, "core 3 took a snoop with SNP ready low"

        # core 3 now takes the timed-out SnpInvalidate and whatever follows it
        await env.cycles(20)
        target.ready_probability = 1.0
        await env.until(stash.issue_cycle + hold_bound(env, timeout))
        for cycle, kind, _, slice_index, handle in snoops:
            env.log.info("core 3 took %s slice %d handle %#x in cycle %d", kind.name,
                         slice_index, handle, cycle)
        invalidates = [entry for entry in snoops if entry[1] == SnpKind.INVALIDATE]
        assert invalidates, "core 3 never received the SnpInvalidate of the stash"
        _, _, _, owed_slice, owed_handle = invalidates[0]
        answered = [cycle for cycle, slice_index, handle in answers
                    if (slice_index, handle) == (owed_slice, owed_handle)]
        reused = [entry for entry in snoops[1:] if (entry[3], entry[4]) == (owed_slice, owed_handle)
                  and (not answered or entry[0] <= answered[0])]
        assert not reused, (f"delay {delay}: {reused[0][1].name} sent to core 3 under slice "
                            f"{owed_slice} handle {owed_handle:#x} before its late answer")
        assert line not in target.stash_offers.values(), \
            (f"delay {delay}: core 3 accepted the offer and has no stash data "
             f"{hold_bound(env, timeout)} cycles after the WriteStash")

        status, agent, opcode = await read_log(env)
        assert status & 1 and (status >> 4) & 0xF == KIND_TIMEOUT, f"error status {status:#x}"
        assert agent == 3 and opcode == int(Op.WRITE_STASH), \
            f"timeout logged agent {agent} opcode {opcode}"
        await env.apb.write(regs.ERR_STATUS, 1)

        # an offer declined without SnpStash leaves the I/O agent's record of it open
        if not any(entry[1] == SnpKind.STASH for entry in snoops):
            env.io.offers_due.pop(line, None)
        await env.quiesce()
        assert target.state(line) in (Priv.I, Priv.E), target.state(line)
        if target.state(line) == Priv.E:
            assert target.lines[line][1] == stash.writeback_data
            await target.wait_evicted(line)
        once = await env.io.request(Op.READ_ONCE, line)
        assert once.data == stash.writeback_data, "the stash was lost"
        await env.quiesce()


@cocotb.test()
async def test_stash_accept_after_answer_timeout(dut):
    """Design review T3: SnpStash waits past the timeout behind SNP ready, then core 4 accepts."""
    env = await setup(dut, seed=73)
    timeout = 100
    await set_timeout(env, timeout)
    target, reader = env.cores[4], env.cores[10]
    line = env.lines_in_set(3, 150, 1)[0]
    target.stash_accept = 1.0
    target.snoop_delay = (0, 0)
    target.ready_probability = 0.0
    snoops = record_snoops(env, 4)
    stash_data = []

    def stash_beats(agent, channel, fields):
        if channel == "rdat" and fields["stash"]:
            stash_data.append(env.cycle)

    target.listeners.append(stash_beats)
    stash = await env.io.request(Op.WRITE_STASH, line, stash_target=4)
    assert stash.err == Err.NONE, f"WriteStash answered {Err(stash.err).name}"

    # the offer's wait includes the time core 4 holds SNP ready low
    read = reader.issue(Op.READ_SHARED, line)
    bound = 2 * hold_bound(env, timeout)
    finished = await wait_until(env, read.done.is_set, stash.issue_cycle + bound)
    assert finished, (f"core 10's ReadShared not answered within {bound} cycles (2H) while core 4 "
                      "holds SNP ready low")
    assert not snoops, "core 4 took a snoop with SNP ready low"
    waited = read.done_cycle - stash.done_cycle
    env.report("cycles a read waited behind an offer held in the SNP queue", waited)
    assert waited >= timeout - 20, f"the line was released {waited} cycles after the Comp"
    assert read.err == Err.NONE and read.grant == Priv.S, (read.err, read.grant)
    assert read.data == stash.writeback_data, "core 10 did not read the stashed data"

    # core 4 takes the offer now and accepts it too late
    target.ready_probability = 1.0
    await env.cycles(hold_bound(env, timeout))
    offers = [entry for entry in snoops if entry[1] == SnpKind.STASH]
    assert [entry[1] for entry in snoops] == [SnpKind.STASH], \
        f"core 4 received {[entry[1].name for entry in snoops]}, expected one SnpStash"
    assert offers[0][2] == line
    assert not stash_data, "stash data sent for an accept that came after the timeout"
    status, agent, opcode = await read_log(env)
    assert status & 1 and (status >> 4) & 0xF == KIND_TIMEOUT, f"error status {status:#x}"
    assert agent == 4 and opcode == int(Op.WRITE_STASH), f"timeout logged agent {agent} op {opcode}"
    assert status & OVERFLOW, "the late StashAccept was not logged as a further error"
    await env.apb.write(regs.ERR_STATUS, 1)

    # As the rules stand, core 4 has accepted and may not send a request for the line until
    # stash data arrives, which never happens. The testbench gives the offer up to go on.
    assert line in target.stash_offers.values()
    target.abandon_stash(line)
    target.listeners.remove(stash_beats)
    await env.quiesce()
    assert target.state(line) == Priv.I
    once = await env.io.request(Op.READ_ONCE, line)
    assert once.data == stash.writeback_data, "the stash was lost"
