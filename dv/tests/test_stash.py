"""WriteStash: hit and miss, accept and decline, busy targets, timeouts and races."""

import cocotb

from tb import regs
from tb.env import setup
from tb.messages import Op, Priv, Err, SnpKind, SrspKind, RspKind
from tb.traffic import directory_probe

KIND_TIMEOUT = 8
IRQ_ERROR = 1 << 16


def listen(env, agents):
    seen = []

    def hear(agent, channel, fields):
        seen.append((env.cycle, agent.index, channel, fields))

    for index in agents:
        env.agents[index].listeners.append(hear)
    return seen, hear


def stop(env, agents, hear):
    for index in agents:
        env.agents[index].listeners.remove(hear)


@cocotb.test()
async def test_stash_hit_and_miss(dut):
    """Every directory case of the table, each offer accepted and declined."""
    env = await setup(dut, ordered=True, seed=41, ready_probability=0.8)
    wrong = []
    index = 0
    for case in ("miss", "clean", "shared", "modified", "target holds"):
        for accept in (True, False):
            line = env.lines_in_set(index % env.num_slices, 30 + index, 1)[0]
            target = env.cores[(index * 5 + 2) % 16]
            target.stash_accept = 1.0 if accept else 0.0
            if case == "clean":
                await env.run(16, Op.READ_ONCE, line)
            elif case == "shared":
                for core in (0, 6, 11):
                    if core != target.index:
                        await env.run(core, Op.READ_SHARED, line)
            elif case == "modified":
                holder = (target.index + 1) % 16
                await env.run(holder, Op.READ_UNIQUE, line)
                env.cores[holder].store(line)
            elif case == "target holds":
                await env.run(target.index, Op.READ_UNIQUE, line)
                target.store(line)
            original = env.memory.store.line(line)
            txn = await env.run(16, Op.WRITE_STASH, line, cls=index % 4,
                                stash_target=target.index)
            where = f"{case}, {'accepted' if accept else 'declined'} by core {target.index}"
            if txn.err != Err.NONE or not txn.dbid_received:
                wrong.append(f"{where}: answered {txn.response} {Err(txn.err).name}")
                index += 1
                continue
            state = target.state(line)
            if state != (Priv.E if accept else Priv.I):
                wrong.append(f"{where}: target holds {state.name}")
            if accept and target.lines[line][1] != txn.writeback_data:
                wrong.append(f"{where}: target holds other data than the stash")
            for core in env.cores:
                if core is not target and core.state(line) != Priv.I:
                    wrong.append(f"{where}: core {core.index} still holds the line")
            if env.memory.store.line(line) != original:
                wrong.append(f"{where}: memory written by the stash")
            entry = env.model.entry(line)
            if not entry.dirty:
                wrong.append(f"{where}: model line not Dirty")
            # the stashed data is what every later reader gets
            reader = (target.index + 7) % 16
            read = await env.run(reader, Op.READ_SHARED, line)
            if read.data != txn.writeback_data:
                wrong.append(f"{where}: a later ReadShared did not return the stashed data")
            index += 1
    assert not wrong, "; ".join(wrong)


@cocotb.test()
async def test_stash_miss_uses_class_way_mask(dut):
    """With masks off a WriteStash miss still takes a way of its class's mask."""
    env = await setup(dut, ordered=True, seed=42)
    lines = env.lines_in_set(1, 90, 17)
    for way, line in enumerate(lines[:16]):
        await env.run(way, Op.READ_SHARED, line)
    await env.set_way_mask(5, 0x0010)
    txn = await env.run(16, Op.WRITE_STASH, lines[16], cls=5, stash_target=0)
    victim = txn.expected.victim
    assert victim is not None and victim.way == 4, f"model victim {victim}"
    assert txn.err == Err.NONE
    assert env.cores[4].state(lines[4]) == Priv.I, "way 4's holder was not back-invalidated"


@cocotb.test()
async def test_stash_target_busy_on_the_line(dut):
    """Design review R2: the target has a writeback, an EvictClean or a read of X outstanding."""
    env = await setup(dut, seed=43)
    target = env.cores[9]
    target.stash_accept = 1.0
    target.snoop_delay = (2, 2)
    for round_index, kind in enumerate(("writeback", "evict", "read unique")):
        line = env.lines_in_set(2, 100 + round_index, 1)[0]
        original = env.memory.store.line(line)
        if kind == "writeback":
            await target.request(Op.READ_UNIQUE, line)
            target.store(line)
        elif kind == "evict":
            await target.request(Op.READ_SHARED, line)
        await env.quiesce()
        seen, hear = listen(env, [9, 16])
        started = {}

        # the writeback and the EvictClean cross the stash's snoop, the read follows its DBIDResp
        def busy_on_dbid(agent, channel, fields):
            if (channel == "rsp" and fields["kind"] == RspKind.DBID_RESP
                    and fields["txn_id"] == stash.txn_id and "txn" not in started
                    and kind == "read unique"):
                started["txn"] = target.issue(Op.READ_UNIQUE, line)

        def busy_on_snoop(agent, channel, fields):
            if (channel == "snp" and fields["line_addr"] == line and "txn" not in started
                    and fields["kind"] == SnpKind.INVALIDATE):
                started["txn"] = target.evict(line)

        env.io.listeners.append(busy_on_dbid)
        target.listeners.append(busy_on_snoop)
        stash = env.io.issue(Op.WRITE_STASH, line, stash_target=9)
        await stash.done.wait()
        for _ in range(3000):
            if "txn" in started:
                break
            await env.cycles(1)
        assert "txn" in started, f"{kind}: the target was never snooped by the stash"
        own = started["txn"]
        await own.done.wait()
        await env.quiesce()
        env.io.listeners.remove(busy_on_dbid)
        target.listeners.remove(busy_on_snoop)
        stop(env, [9, 16], hear)

        assert stash.err == Err.NONE, f"{kind}: WriteStash answered {Err(stash.err).name}"
        answers = [fields["kind"] for _, index, channel, fields in seen
                   if channel == "srsp" and fields["kind"] in (SrspKind.STASH_ACCEPT,
                                                               SrspKind.STASH_DECLINE)]
        stash_beats = [1 for _, index, channel, fields in seen
                       if channel == "rdat" and fields["stash"]]
        offered = any(channel == "snp" and fields["kind"] == SnpKind.STASH
                      for _, index, channel, fields in seen)
        assert offered, f"{kind}: no SnpStash sent to the target"
        assert answers == [SrspKind.STASH_DECLINE], \
            f"{kind}: target answered {answers} while its own request was outstanding"
        assert not stash_beats, f"{kind}: stash data sent after a decline"
        if kind == "writeback":
            assert own.response == "comp" and not own.dbid_received, \
                "the writeback that lost its data to the stash's snoop got DBIDResp"
        if kind == "read unique":
            assert own.grant == Priv.E and own.data == stash.writeback_data
        else:
            assert target.state(line) == Priv.I
        assert env.memory.store.line(line) == original, f"{kind}: memory written"
        once = await env.io.request(Op.READ_ONCE, line)
        assert once.data == stash.writeback_data
        if target.state(line) != Priv.I:
            await target.wait_evicted(line)


@cocotb.test()
async def test_stash_answer_timeout(dut):
    """The target answers the offer after the timeout: declined, logged, the line free."""
    env = await setup(dut, seed=44)
    timeout = 300
    await env.apb.write(regs.TIMEOUT, timeout)
    await env.cycles(8)
    target, reader = env.cores[4], env.cores[10]
    target.stash_accept = 1.0
    target.stash_delay = 2 * timeout
    line = env.lines_in_set(3, 110, 1)[0]
    seen, hear = listen(env, [4, 10, 16])
    stash = await env.io.request(Op.WRITE_STASH, line, stash_target=4)
    assert stash.err == Err.NONE
    offered = [cycle for cycle, index, channel, fields in seen
               if channel == "snp" and fields["kind"] == SnpKind.STASH]
    for _ in range(3000):
        if offered:
            break
        await env.cycles(1)
        offered = [cycle for cycle, index, channel, fields in seen
                   if channel == "snp" and fields["kind"] == SnpKind.STASH]
    assert offered, "no SnpStash to the target after the Comp"
    read = await reader.request(Op.READ_SHARED, line)
    waited = read.done_cycle - offered[0]
    assert read.data == stash.writeback_data and read.grant == Priv.S
    assert waited >= timeout - 20, \
        f"the line was released {waited} cycles after the offer, before the timeout"
    # the late accept is answered with state I, which ends core 4's hold on the line
    deadline = env.cycle + 3 * timeout
    while line in target.stash_offers.values() and env.cycle < deadline:
        await env.cycles(1)
    assert line not in target.stash_offers.values(), \
        f"core 4's accept not answered {3 * timeout} cycles after the read"
    await env.quiesce()
    stop(env, [4, 10, 16], hear)
    beats = [fields for _, index, channel, fields in seen if channel == "rdat" and fields["stash"]]
    assert [(fields["state"], fields["err"], fields["data"]) for fields in beats] == \
        [(Priv.I, Err.PROTOCOL, 0)] * 2, "a late accept not answered with two empty state I beats"
    assert target.stash_refusals and target.state(line) == Priv.I
    status = await env.apb.read(regs.ERR_STATUS)
    info = await env.apb.read(regs.ERR_INFO)
    assert status & 1 and (status >> 4) & 0xF == KIND_TIMEOUT, f"error status {status:#x}"
    assert (info >> 9) & 0x1F == 4 and (info >> 14) & 0xF == int(Op.WRITE_STASH), \
        f"timeout logged agent {(info >> 9) & 0x1F} opcode {(info >> 14) & 0xF}"
    assert status & (1 << 8), "the late StashAccept was not counted as a further error (OVERFLOW)"
    await env.apb.write(regs.ERR_STATUS, 1)
    await env.apb.write(regs.TIMEOUT, regs.TIMEOUT_RESET)
    env.report("cycles a read waited behind an unanswered stash offer", waited)
    # the line has no owner: core 10's copy is the only one, and a probe snoops only it
    assert await directory_probe(env, [line]) == 1


@cocotb.test()
async def test_stash_racing_read(dut):
    """Core 7 reads X around a WriteStash of X offered to core 3, at every small offset."""
    env = await setup(dut, seed=45, ready_probability=0.8)
    target, reader = env.cores[3], env.cores[7]
    for delay in range(0, 24, 2):
        line = env.lines_in_set(delay % env.num_slices, 120 + delay, 1)[0]
        target.stash_accept = 0.0 if delay % 4 else 1.0
        if delay % 6 == 0:
            await env.cores[12].request(Op.READ_SHARED, line)
        stash = env.io.issue(Op.WRITE_STASH, line, stash_target=3)
        await env.cycles(delay)
        op = Op.READ_UNIQUE if delay % 8 == 2 else Op.READ_SHARED
        read = await reader.request(op, line)
        await stash.done.wait()
        await env.quiesce()
        assert stash.err == Err.NONE and read.err == Err.NONE
        assert read.data in (env.memory.store.line(line), stash.writeback_data), \
            "the racing read returned neither the old line nor the stash"
        once = await env.io.request(Op.READ_ONCE, line)
        assert once.data == stash.writeback_data, "the stash was lost in the race"
        env.scoreboard.check_quiet()
        for core in (target, reader, env.cores[12]):
            if core.state(line) != Priv.I:
                await core.wait_evicted(line)
