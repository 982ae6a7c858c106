"""Stash cases of the third design review: held RSP ready, late snoop answers and late accepts."""

import cocotb

from tb import regs
from tb.env import setup
from tb.messages import Op, Priv, Err, SnpKind, SrspKind, RspKind
from tb.traffic import directory_probe

KIND_PROTOCOL = 7
KIND_TIMEOUT = 8
OVERFLOW = 1 << 8
DATA_ARRAY_WAIT = 32
WRITEBACK_ENTRIES = 40
# REQ in and RDAT out through the router, which the bounds below do not count
ROUTER_TRANSIT = 32
# Due cycle of an answer a core keeps back until the test releases it
NEVER = 10**9


async def set_timeout(env, cycles):
    await env.apb.write(regs.TIMEOUT, cycles)
    await env.cycles(regs.CONFIG_DELAY + 4)


def hold_bound(env, timeout):
    """H of the tracker retirement bound, with S and A at their cap."""
    queue_wait = 5 * env.trackers
    port_wait = 6 * env.trackers
    memory = env.latency + 2
    agent_wait = timeout + 2
    return (2 * (6 + queue_wait) + 2 * memory + 5 * agent_wait + DATA_ARRAY_WAIT + port_wait
            + 8)


def retirement_bound(env, timeout):
    """R of the tracker retirement bound."""
    hold = hold_bound(env, timeout)
    write = env.memory.write_latency + 2
    return env.trackers * hold + WRITEBACK_ENTRIES * (write + 2 * WRITEBACK_ENTRIES)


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
    """Design review T2: core 3 still owes its SnpInvalidate answer when the stash is offered.

    Core 3 takes the snoop at once and keeps its answer past the timeout, sending it when the
    I/O agent has its Comp or 30 cycles later. The slice must not ask core 3 for anything
    under that handle before the answer is in.
    """
    env = await setup(dut, seed=72)
    timeout = 100
    await set_timeout(env, timeout)
    target = env.cores[3]
    target.stash_accept = 1.0
    target.snoop_delay = (0, 0)
    snoops = record_snoops(env, 3)
    answers = []

    def hear_answer(agent, channel, fields):
        if channel == "srsp":
            answers.append((env.cycle, fields["slice"], fields["handle"]))

    target.listeners.append(hear_answer)
    plain_on_snp = target.on_snp
    held = {}

    # The answer stays in core 3's own queue, so core 3 still declines an offer of the line
    # while it owes it (rule 8)
    def keep_answer(fields):
        plain_on_snp(fields)
        if fields["kind"] == SnpKind.INVALIDATE and fields["line_addr"] == held.get("line"):
            for position, entry in enumerate(target.pending_snoops):
                if entry[1] == held["line"]:
                    target.pending_snoops[position] = (NEVER,) + entry[1:]
                    held["taken"] = env.cycle

    def release(cycle):
        for position, entry in enumerate(target.pending_snoops):
            if entry[0] == NEVER and entry[1] == held["line"]:
                target.pending_snoops[position] = (cycle,) + entry[1:]

    target.on_snp = keep_answer
    for round_index, delay in enumerate((0, 30)):
        line = env.lines_in_set(1, 140 + round_index, 1)[0]
        for core in (3, 6):
            await env.cores[core].request(Op.READ_SHARED, line)
        await env.quiesce()
        snoops.clear()
        answers.clear()
        held.clear()
        held["line"] = line

        stash = await env.io.request(Op.WRITE_STASH, line, stash_target=3)
        assert stash.err == Err.NONE, f"WriteStash answered {Err(stash.err).name}"
        invalidates = [entry for entry in snoops if entry[1] == SnpKind.INVALIDATE]
        assert invalidates and "taken" in held, "core 3 never took the stash's SnpInvalidate"
        assert stash.done_cycle >= invalidates[0][0] + timeout, \
            (f"delay {delay}: the Comp came {stash.done_cycle - invalidates[0][0]} cycles after "
             f"core 3 took the snoop, timeout {timeout}")
        release(env.cycle + delay)
        await env.until(stash.issue_cycle + hold_bound(env, timeout))
        for cycle, kind, _, slice_index, handle in snoops:
            env.log.info("core 3 took %s slice %d handle %#x in cycle %d", kind.name,
                         slice_index, handle, cycle)
        _, _, _, owed_slice, owed_handle = invalidates[0]
        answered = [cycle for cycle, slice_index, handle in answers
                    if (slice_index, handle) == (owed_slice, owed_handle)]
        assert answered, f"delay {delay}: core 3's late answer was not sent"
        reused = [entry for entry in snoops[1:] if (entry[3], entry[4]) == (owed_slice, owed_handle)
                  and entry[0] <= answered[0]]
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
    target.on_snp = plain_on_snp


@cocotb.test()
async def test_stash_accept_after_answer_timeout(dut):
    """Design review T3 (a): core 4 accepts an offer that has already lapsed."""
    env = await setup(dut, seed=73)
    timeout = 100
    await set_timeout(env, timeout)
    target, reader = env.cores[4], env.cores[10]
    line = env.lines_in_set(3, 150, 1)[0]
    target.stash_accept = 1.0
    target.snoop_delay = (0, 0)
    target.ready_probability = 0.0
    snoops = record_snoops(env, 4)
    accepts, comp_acks, held = [], [], []

    def hear(agent, channel, fields):
        if channel != "srsp":
            return
        if fields["kind"] == SrspKind.STASH_ACCEPT:
            accepts.append(env.cycle)
            # a load of the line misses right after the accept and waits under rule 8
            held.append(target.issue(Op.READ_SHARED, line))
        elif fields["kind"] == SrspKind.COMP_ACK:
            comp_acks.append(env.cycle)

    target.listeners.append(hear)
    stash = await env.io.request(Op.WRITE_STASH, line, stash_target=4)
    assert stash.err == Err.NONE, f"WriteStash answered {Err(stash.err).name}"

    # the offer lapses while core 4 holds SNP ready low, and the line is released
    read = reader.issue(Op.READ_SHARED, line)
    bound = 2 * hold_bound(env, timeout)
    finished = await wait_until(env, read.done.is_set, stash.issue_cycle + bound)
    assert finished, (f"core 10's ReadShared not answered within {bound} cycles (2H) while core 4 "
                      "holds SNP ready low")
    assert not snoops, "core 4 took a snoop with SNP ready low"
    assert read.err == Err.NONE and read.grant == Priv.S, (read.err, read.grant)
    assert read.data == stash.writeback_data, "core 10 did not read the stashed data"
    status, agent, opcode = await read_log(env)
    assert status & 1 and (status >> 4) & 0xF == KIND_TIMEOUT, f"error status {status:#x}"
    assert agent == 4 and opcode == int(Op.WRITE_STASH), f"timeout logged agent {agent} op {opcode}"
    await env.apb.write(regs.ERR_STATUS, 1)

    # core 4 takes the offer now and accepts it too late
    target.ready_probability = 1.0
    assert await wait_until(env, lambda: bool(accepts), env.cycle + 200), "core 4 never accepted"
    bound = retirement_bound(env, timeout)
    ended = await wait_until(env, lambda: line not in target.stash_offers.values(),
                             accepts[0] + bound)
    assert ended, f"core 4's rule-8 hold on the line not ended within R = {bound} cycles"
    env.report("cycles from the late accept to its state I answer",
               target.stash_refusals[0][0] - accepts[0])
    assert [entry[1] for entry in snoops] == [SnpKind.STASH] and snoops[0][2] == line
    assert target.state(line) == Priv.I

    # the held load goes to the cache and finds the stash in core 10's line
    assert held and await wait_until(env, held[0].done.is_set, accepts[0] + bound), \
        "core 4's load of the line not answered after the hold ended"
    assert held[0].accept_cycle is not None and held[0].accept_cycle > target.stash_refusals[0][0]
    assert held[0].err == Err.NONE and held[0].grant == Priv.S
    assert held[0].data == stash.writeback_data, "core 4 did not read the stashed data"
    await env.quiesce()
    assert len(comp_acks) == 1, f"core 4 sent {len(comp_acks)} CompAcks, one expected (its load)"
    status, agent, _ = await read_log(env)
    assert status & 1 and (status >> 4) & 0xF == KIND_PROTOCOL and agent == 4, \
        f"late accept logged as status {status:#x} agent {agent}, expected a protocol error of 4"
    await env.apb.write(regs.ERR_STATUS, 1)
    target.listeners.remove(hear)
    once = await env.io.request(Op.READ_ONCE, line)
    assert once.data == stash.writeback_data, "the stash was lost"


@cocotb.test()
async def test_stash_eight_offers_with_io_rsp_held(dut):
    """Design review T1: eight WriteStash offered to core 2 while the I/O agent holds RSP ready low."""
    env = await setup(dut, seed=75)
    timeout = 64
    await set_timeout(env, timeout)
    target, reader, io = env.cores[2], env.cores[9], env.io
    target.stash_accept = 1.0
    target.snoop_delay = (0, 4)
    stash_lines = [env.lines_in_set(0, 100 + index, 1)[0] for index in range(8)]
    own_lines = [env.lines_in_set(0, 120 + index, 1)[0] for index in range(8)]
    bound = retirement_bound(env, timeout)
    delivered = {}

    def hear(agent, channel, fields):
        if channel == "rdat" and fields["stash"] and fields["beat"] == 1:
            delivery = target.stash_txns.get((fields["slice"], fields["handle"] & 0x3F))
            if delivery is not None:
                delivered[delivery.line] = env.cycle

    target.listeners.append(hear)

    # WDAT waits for the last DBIDResp, so that no Comp can be taken before RSP ready drops
    held_credits = io.wdat_credits
    io.wdat_credits = 0
    granted = []

    def on_dbid(agent, channel, fields):
        if channel == "rsp" and fields["kind"] == RspKind.DBID_RESP:
            granted.append(env.cycle)
            if len(granted) == len(stash_lines):
                io.ready_probability = 0.0
                io.wdat_credits += held_credits

    io.listeners.append(on_dbid)
    stashes = [io.issue(Op.WRITE_STASH, line, stash_target=2) for line in stash_lines]
    assert await wait_until(env, lambda: len(granted) == len(stash_lines), env.cycle + 2000), \
        f"only {len(granted)} of {len(stash_lines)} DBIDResps arrived"
    io.listeners.remove(on_dbid)

    # every offer finishes with the Comps still held
    start = env.cycle
    done = await wait_until(env, lambda: len(delivered) == len(stash_lines), start + bound)
    assert done, (f"core 2 received {len(delivered)} of {len(stash_lines)} stashes within R = "
                  f"{bound} cycles while the I/O agent holds RSP ready low")
    assert not any(txn.done.is_set() for txn in stashes), "a Comp was taken with ready low"
    for line, txn in zip(stash_lines, stashes):
        assert target.state(line) == Priv.E and target.lines[line][1] == txn.writeback_data

    # core 2's own requests to the slice are admitted and retire
    own = [target.issue(Op.READ_SHARED, line) for line in own_lines]
    flowing = await wait_until(env, lambda: all(txn.done.is_set() for txn in own),
                               env.cycle + bound)
    assert flowing, (f"{sum(not txn.done.is_set() for txn in own)} of core 2's ReadShared to "
                     f"slice 0 not retired within R = {bound} cycles")
    longest = max(txn.done_cycle - txn.accept_cycle for txn in own)
    env.report("longest of core 2's reads beside eight held Comps", longest)
    assert all(txn.err == Err.NONE and txn.grant == Priv.S for txn in own)

    # each stashed line is free for another core
    reads = [reader.issue(Op.READ_SHARED, line) for line in stash_lines]
    freed = await wait_until(env, lambda: all(txn.done.is_set() for txn in reads),
                             env.cycle + bound)
    assert freed, (f"{sum(not txn.done.is_set() for txn in reads)} of core 9's reads of stashed "
                   f"lines not answered within R = {bound} cycles")
    for txn, stash in zip(reads, stashes):
        assert txn.err == Err.NONE and txn.grant == Priv.S and txn.data == stash.writeback_data
    assert not any(txn.done.is_set() for txn in stashes), "a Comp was taken with ready low"

    io.ready_probability = 1.0
    for txn in stashes:
        await txn.done.wait()
    target.listeners.remove(hear)
    await env.quiesce()
    assert all(txn.err == Err.NONE for txn in stashes), [Err(txn.err).name for txn in stashes]
    status = await env.apb.read(regs.ERR_STATUS)
    assert not status & 1, f"error logged: status {status:#x}"


@cocotb.test()
async def test_stash_offer_taken_late_in_snp_path(dut):
    """Design review T3 (b): the SnpStash waits behind other snoops to its target, then is accepted.

    This checks the fix that restarts the stash answer wait when the target takes the SnpStash
    at its port. On the design before that fix (the RTL of the fix commit's parent with this
    testbench) the test failed: the wait ran from the offer, the accept came too late, and
    core 6 never received stash data.
    """
    env = await setup(dut, seed=76)
    timeout = 200
    await set_timeout(env, timeout)
    target, io = env.cores[6], env.io
    line = env.lines_in_set(2, 90, 1)[0]
    target.stash_accept = 1.0
    target.snoop_delay = (0, 2)
    # answered well inside the timeout once taken, but past it when counted from the offer
    target.stash_delay = timeout - 30
    lines_per_slice = 24
    held = [env.lines_in_set(slice_index, 100 + index, 1)[0]
            for index in range(lines_per_slice) for slice_index in range(env.num_slices)]
    for start in range(0, len(held), 8):
        batch = [target.issue(Op.READ_UNIQUE, each) for each in held[start:start + 8]]
        for txn in batch:
            await txn.done.wait()
    await env.quiesce()
    marks = {}
    taken = []

    def on_io(agent, channel, fields):
        if channel == "rsp" and fields["kind"] == RspKind.DBID_RESP:
            marks.setdefault("dbid", env.cycle)
        elif channel == "rsp" and fields["kind"] == RspKind.COMP:
            marks.setdefault("comp", env.cycle)

    def on_target(agent, channel, fields):
        if channel == "snp" and fields["kind"] == SnpKind.STASH:
            marks["taken"] = env.cycle
        elif channel == "snp":
            taken.append(env.cycle)
        elif channel == "srsp" and fields["kind"] == SrspKind.STASH_ACCEPT:
            marks["accept"] = env.cycle
        elif channel == "rdat" and fields["stash"] and fields["state"] != Priv.I:
            marks.setdefault("data", env.cycle)

    io.listeners.append(on_io)
    target.listeners.append(on_target)

    # The stash data is held back until the other cores' reads of core 6's lines have filled
    # its snoop queues, so that the SnpStash is queued behind them.
    held_credits = io.wdat_credits
    io.wdat_credits = 0
    stash = io.issue(Op.WRITE_STASH, line, stash_target=6)
    assert await wait_until(env, lambda: "dbid" in marks, env.cycle + 2000), "no DBIDResp"
    readers = [core for core in range(16) if core != 6]
    reads = [env.cores[readers[index % len(readers)]].issue(Op.READ_SHARED, each)
             for index, each in enumerate(held)]
    assert await wait_until(env, lambda: bool(taken), env.cycle + 500), "core 6 got no snoop"
    await env.cycles(10)
    io.wdat_credits += held_credits
    await stash.done.wait()
    for txn in reads:
        await txn.done.wait()
    await env.until(marks["comp"] + 3 * timeout)
    io.listeners.remove(on_io)
    target.listeners.remove(on_target)

    assert stash.err == Err.NONE, f"WriteStash answered {Err(stash.err).name}"
    assert "taken" in marks and "accept" in marks, f"offer not taken and accepted: {marks}"
    ahead = [cycle for cycle in taken if marks["comp"] <= cycle < marks["taken"]]
    wait = marks["taken"] - marks["comp"]
    env.report("snoops core 6 took between the Comp and the SnpStash", len(ahead))
    env.report("cycles from the Comp to the SnpStash taken", wait)
    assert len(ahead) >= 20, f"only {len(ahead)} snoops ahead of the SnpStash: the case needs a queue"
    assert 30 < wait < timeout - 40, f"SnpStash taken {wait} cycles after the Comp, outside the case"
    assert marks["accept"] - marks["comp"] > timeout, "the case needs the accept past the timeout"
    assert "data" in marks, (f"no stash data for an accept {marks['accept'] - marks['taken']} "
                             f"cycles after the SnpStash was taken (timeout {timeout})")
    assert target.state(line) == Priv.E and target.lines[line][1] == stash.writeback_data
    assert not target.stash_refusals, "the accept was answered as late"
    for txn in reads:
        assert txn.err == Err.NONE and txn.grant == Priv.S, (txn.describe(), txn.err, txn.grant)
    status = await env.apb.read(regs.ERR_STATUS)
    assert not status & 1, f"error logged: status {status:#x}"
    await env.quiesce()
    await target.wait_evicted(line)


async def fill_bank(env, slice_index, sets, way=0):
    """Bring one line into each set whose lower ways are full and the rest free.

    The line lands in the lowest free way, so its data bank is set[1:0] ^ way.
    """
    lines = [env.lines_in_set(slice_index, set_index, way + 1)[way] for set_index in sets]
    for start in range(0, len(lines), 8):
        batch = [env.io.issue(Op.READ_ONCE, line) for line in lines[start:start + 8]]
        for txn in batch:
            await txn.done.wait()
    await env.quiesce()
    return lines


@cocotb.test()
async def test_comp_ack_wait_behind_bank_queue(dut):
    """Design review T4: a read miss whose fill waits behind writebacks to its bank, RegTimeout 16.

    This checks the fix that starts every CompAck wait at the response queue. On the design
    before that fix (the RTL of the fix commit's parent with this testbench) the test failed:
    core 0's CompAck wait timed out while the fill waited in the bank queue, and the error
    log held a timeout of agent 0. An earlier version of this test used read hits, whose wait
    already started late enough, and it passed on that design.
    """
    env = await setup(dut, seed=77, latency=40)
    timeout = 16
    bank_sets = [4 * index for index in range(1, 41)]
    lines = await fill_bank(env, 1, bank_sets)
    # a cold set of the same bank, so the miss fills way 0 there too
    subject = env.lines_in_set(1, 4 * 41, 1)[0]
    rival = env.cores[9]
    owners = [env.cores[4 + index % 5] for index in range(len(lines))]
    for owner, line in zip(owners, lines):
        await owner.request(Op.READ_UNIQUE, line)
        owner.store(line)
    await env.quiesce()
    await set_timeout(env, timeout)
    recorder = record_snoops(env, 0)

    # The writebacks go out with core 0's read, so that their array writes are queued in the
    # bank by the time the fill returns from memory.
    read = env.cores[0].issue(Op.READ_SHARED, subject)
    await wait_until(env, lambda: read.accept_cycle is not None, env.cycle + 500)
    writebacks = [owner.evict(line) for owner, line in zip(owners, lines)]

    # late enough that core 0's ReadShared is in the slice first
    await env.cycles(ROUTER_TRANSIT // 2)
    assert not read.done.is_set(), "core 0's data arrived before core 9's request was sent"
    unique = rival.issue(Op.READ_UNIQUE, subject)
    for txn in writebacks + [read, unique]:
        await txn.done.wait()
    await env.quiesce()

    latency = read.first_beat_cycle - read.accept_cycle
    env.report("core 0's miss behind the bank queue, accept to first beat", latency)
    assert latency > 16 + timeout + env.latency, \
        f"only {latency} cycles: the bank queue was too short for the case"
    assert read.err == Err.NONE and read.grant == Priv.S
    assert rival.state(subject) == Priv.E and env.cores[0].state(subject) == Priv.I
    invalidates = [entry[0] for entry in recorder if entry[1] == SnpKind.INVALIDATE
                   and entry[2] == subject]
    assert invalidates and invalidates[0] > read.done_cycle, \
        f"core 0 snooped in cycle {invalidates}, its data arrived in cycle {read.done_cycle}"
    assert unique.grant == Priv.E and unique.data == read.data
    status, agent, opcode = await read_log(env)
    assert not status & 1, f"error logged: status {status:#x} agent {agent} opcode {opcode}"


@cocotb.test()
async def test_stash_comp_ack_wait_behind_bank_queue(dut):
    """Design review T4: an accepted stash whose data waits behind a long queue in its bank.

    This checks the fix that starts the stash CompAck wait at the response queue. On the
    design before that fix (the RTL of the fix commit's parent with an earlier version of
    this test) the test failed: the slice never went quiet after the accept. The data is
    held back in the bank queue because the specification counts every other delay in the
    wait. Time with RDAT ready low comes after the data enters the response queue, and the
    target's response line is taken when the WriteStash is admitted, so neither can delay
    the data legally.
    """
    env = await setup(dut, seed=78)
    # Core 3 holds its SNP ready low until 10 cycles after the Comp, and a SnpStash
    # not taken within the timeout of being queued is declined, so the timeout leaves
    # room for the Comp's own path out of the slice.
    timeout = 24
    bank_sets = [4 * index for index in range(1, 43)]
    lines = await fill_bank(env, 1, bank_sets)
    subject, target, rival = lines[-1], env.cores[3], env.cores[9]
    owners = [env.cores[4 + index % 5] for index in range(40)]

    # Lines of the same data bank behind the other three tag banks (way w of sets with
    # set[1:0] = w), so that their lookups do not queue behind the writebacks' lookups
    hit_lines = []
    for way in range(1, 4):
        sets = [4 * index + way for index in range(1, 9)]
        for layer in range(way + 1):
            placed = await fill_bank(env, 1, sets, layer)
        hit_lines += placed
    readers = [env.cores[index] for index in (0, 1, 2, 4, 5, 6, 7, 8, 10, 11, 12, 13)]

    for owner, line in zip(owners, lines[:40]):
        await owner.request(Op.READ_UNIQUE, line)
        owner.store(line)
    await env.quiesce()
    await set_timeout(env, timeout)
    target.stash_accept = 1.0
    target.stash_delay = 10
    recorder = record_snoops(env, 3)
    marks = {}
    writebacks = []
    hits = []

    # Each reader keeps four ReadOnce hits in the bank until the stash data arrives. Reads
    # go ahead of queued array writes, so the writebacks alone held the data back only
    # about 10 cycles.
    async def read_hits(core, position):
        mine = []
        stop = env.cycle + 600
        while "data" not in marks and env.cycle < stop:
            mine = [txn for txn in mine if not txn.done.is_set()]
            line = hit_lines[position % len(hit_lines)]
            if len(mine) < 4 and not core.busy(line):
                mine.append(core.issue(Op.READ_ONCE, line))
                hits.append(mine[-1])
                position += 1
                continue
            await env.cycles(1)

    # Forty writebacks to the bank and the read hits start with the DBIDResp, and core 3
    # takes the offer 10 cycles after the Comp, so that the bank queue is long when the
    # accept comes in.
    def on_io(agent, channel, fields):
        if channel == "rsp" and fields["kind"] == RspKind.DBID_RESP and not writebacks:
            writebacks.extend(owner.evict(line) for owner, line in zip(owners, lines[:40]))
            for number, reader in enumerate(readers):
                cocotb.start_soon(read_hits(reader, 2 * number))
        elif channel == "rsp" and fields["kind"] == RspKind.COMP:
            marks["comp"] = env.cycle

    def hear(agent, channel, fields):
        if channel == "srsp" and fields["kind"] == SrspKind.STASH_ACCEPT:
            marks["accept"] = env.cycle
            marks["rival"] = rival.issue(Op.READ_SHARED, subject)
        elif channel == "rdat" and fields["stash"] and fields["beat"] == 1:
            marks["data"] = env.cycle

    target.listeners.append(hear)
    env.io.listeners.append(on_io)
    target.ready_probability = 0.0
    stash = await env.io.request(Op.WRITE_STASH, subject, stash_target=3)
    env.io.listeners.remove(on_io)
    await env.until(marks["comp"] + 10)
    target.ready_probability = 1.0
    assert await wait_until(env, lambda: "rival" in marks, env.cycle + 2000), "no accept"
    assert await wait_until(env, lambda: "data" in marks, env.cycle + 2000), \
        "no stash data for the accept"
    for txn in writebacks + hits + [marks["rival"]]:
        await txn.done.wait()
    await env.quiesce()
    target.listeners.remove(hear)

    assert stash.err == Err.NONE
    assert all(txn.err == Err.NONE for txn in hits), "a read hit failed"
    latency = marks["data"] - marks["accept"]
    env.log.info("writebacks and read hits from cycle %d, answered %s, accept in cycle %d, "
                 "stash data in %d, %d read hits", writebacks[0].issue_cycle,
                 sorted(txn.done_cycle for txn in writebacks), marks["accept"], marks["data"],
                 len(hits))
    env.report("accept to stash data behind the bank queue", latency)
    assert latency > 16 + timeout, f"only {latency} cycles: the bank queue was too short for the case"
    shared = [entry[0] for entry in recorder if entry[1] == SnpKind.SHARED and entry[2] == subject]
    assert shared and shared[0] > marks["data"], \
        f"core 3 snooped in cycle {shared}, its stash data arrived in cycle {marks['data']}"
    rival_read = marks["rival"]
    assert rival_read.grant == Priv.S and rival_read.data == stash.writeback_data
    status, agent, opcode = await read_log(env)
    assert not status & 1, f"error logged: status {status:#x} agent {agent} opcode {opcode}"


@cocotb.test()
async def test_stash_stale_offer_to_holder(dut):
    """A SnpStash that lapsed at the port reaches core 5 after it fetched the line again."""
    env = await setup(dut, seed=79)
    timeout = 100
    await set_timeout(env, timeout)
    target = env.cores[5]
    line = env.lines_in_set(1, 170, 1)[0]
    target.stash_accept = 1.0
    target.snoop_delay = (0, 0)
    target.snp_held = True
    snoops = record_snoops(env, 5)
    answers = []

    def hear(agent, channel, fields):
        if channel == "srsp" and fields["kind"] in (SrspKind.STASH_ACCEPT,
                                                    SrspKind.STASH_DECLINE):
            answers.append(SrspKind(fields["kind"]))

    target.listeners.append(hear)
    stash = await env.io.request(Op.WRITE_STASH, line, stash_target=5)
    assert stash.err == Err.NONE, f"WriteStash answered {Err(stash.err).name}"

    # the offer lapses at the port, and core 5 reads the line on its other channels
    await env.cycles(2 * timeout)
    read = await target.request(Op.READ_SHARED, line)
    assert read.err == Err.NONE and read.grant == Priv.S
    assert read.data == stash.writeback_data, "core 5 did not read the stashed data"
    status, agent, opcode = await read_log(env)
    assert status & 1 and (status >> 4) & 0xF == KIND_TIMEOUT and agent == 5, \
        f"error status {status:#x} agent {agent}, expected the timeout of the SnpStash"
    await env.apb.write(regs.ERR_STATUS, 1)

    target.snp_held = False
    await env.quiesce()
    target.listeners.remove(hear)
    assert [entry[1] for entry in snoops] == [SnpKind.STASH], \
        f"core 5 received {[entry[1].name for entry in snoops]}, expected the stale SnpStash"
    assert env.scoreboard.stale_offers == [(5, line)]
    assert answers == [SrspKind.STASH_DECLINE], f"core 5 answered {answers}"
    assert not target.stash_refusals and target.state(line) == Priv.S
    status, agent, _ = await read_log(env)
    assert status & 1 and (status >> 4) & 0xF == KIND_PROTOCOL and agent == 5, \
        f"late decline logged as status {status:#x} agent {agent}, expected a protocol error of 5"
    await env.apb.write(regs.ERR_STATUS, 1)
    assert await directory_probe(env, [line]) == 1


@cocotb.test()
async def test_snoops_held_in_the_slice_wait_for_the_take(dut):
    """Snoops held inside the slice by SNP ready low never time out, and once they time out
    after their take and get their late answers, every tracker is free again.

    Core 5 holds SNP ready low while 46 CleanInvalid snoop it, so most of the SnpInvalidates
    wait inside the slice. No CleanInvalid may finish and nothing may be logged while the hold
    lasts. Core 5 then takes every snoop and answers each one after the timeout, so each
    CleanInvalid ends no sooner than the timeout after its own snoop was taken. Once the late
    answers are in, every request tracker of the slice takes a miss at once.
    """
    env = await setup(dut, seed=80)
    timeout = 32
    slice_index = 1
    requests = env.trackers - 2
    stalled = env.cores[5]
    cleaners = [env.cores[index] for index in (0, 1, 2, 3, 4, 6)]
    held = [env.lines_in_set(slice_index, 10 + index, 1)[0] for index in range(requests)]
    fresh = [env.lines_in_set(slice_index, 10 + requests + index, 1)[0]
             for index in range(requests)]
    for start in range(0, len(held), 8):
        batch = [stalled.issue(Op.READ_SHARED, line) for line in held[start:start + 8]]
        for txn in batch:
            await txn.done.wait()
    await env.quiesce()
    await set_timeout(env, timeout)
    snoops = record_snoops(env, 5)

    stalled.snp_held = True
    cleans = [cleaners[index % len(cleaners)].issue(Op.CLEAN_INVALID, line)
              for index, line in enumerate(held)]
    await env.cycles(8 * timeout)
    early = [txn.describe() for txn in cleans if txn.done.is_set()]
    assert not early, f"finished while core 5 held its snoops: {early[:4]}"
    status, agent, opcode = await read_log(env)
    assert not status & 1, \
        f"error status {status:#x} agent {agent} before core 5 took any snoop"

    # every answer comes three timeouts after its snoop was taken
    stalled.snoop_delay = (3 * timeout, 3 * timeout)
    stalled.snp_held = False
    bound = retirement_bound(env, timeout)
    finished = await wait_until(env, lambda: all(txn.done.is_set() for txn in cleans),
                                env.cycle + bound)
    assert finished, f"CleanInvalids not answered within R = {bound} cycles of the release"
    assert all(txn.err == Err.NONE for txn in cleans), [Err(txn.err).name for txn in cleans]
    taken = {entry[2]: entry[0] for entry in snoops if entry[1] == SnpKind.INVALIDATE}
    env.report("SnpInvalidates that reached core 5 after the hold", len(taken))
    assert sorted(taken) == sorted(held), \
        f"{len(taken)} of {requests} snoops reached core 5, every one must"
    soon = [txn.describe() for txn in cleans if txn.done_cycle < taken[txn.line] + timeout]
    assert not soon, f"finished within the timeout of the snoop's take: {soon[:4]}"
    status, agent, opcode = await read_log(env)
    assert status & 1 and (status >> 4) & 0xF == KIND_TIMEOUT and agent == 5, \
        f"error status {status:#x} agent {agent}, expected a timeout of core 5"

    # the late answers are dropped, and then the trackers owe nothing
    await env.quiesce()
    stalled.snoop_delay = (0, 8)
    await env.apb.write(regs.ERR_STATUS, 1)

    # every request tracker takes a miss again, all of them at once
    reads_seen = []
    memory_read = env.scoreboard.memory_read

    def count_reads(slice_number, *fields):
        if slice_number == slice_index:
            reads_seen.append(env.cycle)
        return memory_read(slice_number, *fields)

    env.scoreboard.memory_read = count_reads
    reads = [cleaners[index % len(cleaners)].issue(Op.READ_SHARED, line)
             for index, line in enumerate(fresh)]
    finished = await wait_until(env, lambda: all(txn.done.is_set() for txn in reads),
                                env.cycle + bound)
    env.scoreboard.memory_read = memory_read
    assert finished, f"{sum(not txn.done.is_set() for txn in reads)} misses not retired within R"
    together = [cycle for cycle in reads_seen if cycle < reads_seen[0] + env.latency]
    env.report("misses of slice 1 in flight at once after the timeouts", len(together))
    assert len(together) == requests, \
        f"{len(together)} of {requests} misses reached memory within one memory latency"
    assert all(txn.err == Err.NONE and txn.grant == Priv.S for txn in reads)
    await env.quiesce()


@cocotb.test()
async def test_stash_offer_granted_around_its_expiry(dut):
    """A SnpStash whose router grant lands just before, in or just after the cycle it lapses.

    Core 5 shares four lines of slices 0 to 2, holds SNP ready low, and core 0 cleans them,
    so four SnpInvalidates fill core 5's snoop buffer in the router. The I/O agent then
    stashes a line of slice 3 into core 5, whose SnpStash waits in the slice. A moment later,
    swept across the timeout, core 5 takes one snoop for a single cycle, and the router grants
    the offer into the freed place if it is still there.

    From "Ordering" and "WriteStash": a SnpStash not taken within the timeout of being queued
    lapses and may still reach core 5 later, at most once. The line keeps the I/O agent's data
    either way, and the place of an offer that lapsed as it was granted comes back, so every
    SnpInvalidate still reaches core 5. The slice-side probes make sure that the sweep hit a
    grant in the cycle the offer lapsed and a grant whose message never came.
    """
    env = await setup(dut, seed=82)
    timeout = 40
    await set_timeout(env, timeout)
    target, cleaner = env.cores[5], env.cores[0]
    target.stash_accept = 1.0
    snoops = record_snoops(env, 5)
    stash_slice = 3
    engine = env.dut.u_dut.g_slice[stash_slice].u_slice.u_snoop_engine
    snp_out = env.dut.u_dut.u_router.u_snp
    every_slot = (1 << env.trackers) - 1
    hits = {"granted_as_lapsed": 0, "granted_after_lapse": 0}

    def probe():
        expired = int(engine.expired.value)
        offered = (int(engine.snp_offer_pick.value) >> (5 * env.trackers)) & every_slot
        if (int(engine.snp_grant_core.value) >> 5) & 1 and offered & expired:
            hits["granted_as_lapsed"] += 1
        if (int(snp_out.missing.value) >> 5) & 1:
            hits["granted_after_lapse"] += 1

    env.hooks.append(probe)
    received = 0
    for trial, offset in enumerate(range(timeout - 14, timeout - 2)):
        blockers = [env.lines_in_set(slice_index, 20 + 4 * trial + index, 1)[0]
                    for index, slice_index in enumerate((0, 1, 2, 0))]
        line = env.lines_in_set(stash_slice, 20 + trial, 1)[0]
        for blocker in blockers:
            await target.request(Op.READ_SHARED, blocker)
        await env.quiesce()
        snoops.clear()

        target.snp_held = True
        cleans = [cleaner.issue(Op.CLEAN_INVALID, blocker) for blocker in blockers]
        await env.cycles(100)
        stash = await env.io.request(Op.WRITE_STASH, line, stash_target=5)
        assert stash.err == Err.NONE, f"offset {offset}: WriteStash answered {Err(stash.err).name}"
        await env.cycles(offset)
        target.snp_held = False
        await env.cycles(1)
        target.snp_held = True
        await env.cycles(2 * timeout)
        target.snp_held = False
        for txn in cleans:
            await txn.done.wait()
        await env.cycles(2 * timeout)

        # an offer that lapsed unsent leaves the I/O agent's record of it open
        offers = [entry for entry in snoops if entry[1] == SnpKind.STASH and entry[2] == line]
        assert len(offers) <= 1, f"offset {offset}: {len(offers)} SnpStash for the line"
        if not offers:
            env.io.offers_due.pop(line, None)
        await env.quiesce()
        received += len(offers)
        invalidated = sorted(entry[2] for entry in snoops if entry[1] == SnpKind.INVALIDATE)
        assert invalidated == sorted(blockers), \
            f"offset {offset}: {len(invalidated)} of the 4 SnpInvalidates reached core 5"
        for txn in cleans:
            assert txn.err == Err.NONE, f"offset {offset}: {txn.describe()}"
        if target.state(line) == Priv.E:
            assert target.lines[line][1] == stash.writeback_data
            await target.wait_evicted(line)
        once = await env.io.request(Op.READ_ONCE, line)
        assert once.data == stash.writeback_data, f"offset {offset}: the stash was lost"
        await env.apb.write(regs.ERR_STATUS, 1)
        await env.quiesce()
        env.log.info("offset %d: %d SnpStash taken, probes %s", offset, len(offers), hits)

    env.hooks.remove(probe)
    env.report("SnpStash offers that reached core 5", received)
    env.report("grants in the cycle the offer lapsed", hits["granted_as_lapsed"])
    env.report("grants whose SnpStash had lapsed", hits["granted_after_lapse"])
    assert hits["granted_as_lapsed"] and hits["granted_after_lapse"], \
        f"the sweep missed a case: {hits}"
