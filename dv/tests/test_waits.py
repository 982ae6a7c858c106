"""Waits on an agent that holds ready low on the message asking for its answer."""

import cocotb

from tb import regs
from tb.env import setup
from tb.messages import Op, Priv, Err, SnpKind, RspKind
from tb.model import CoreView
from tb.traffic import directory_probe, final_sweep
from test_errors import KIND_TIMEOUT, log_problems
from test_model_cases import Recorder, answered_as_modelled, close_window, expect_entry, \
    open_window, serve
from test_probe_outbound import hold_ready

TIMEOUT = 64
# A held message stays in the router this long, several timeouts
HOLD = 4 * TIMEOUT
LATENCY = 40
# Seen from the ports, a logged error lags the end of its wait by the monitor's pipeline
# and the APB read that finds it
LOG_LAG = 40


async def start(dut, seed):
    env = await setup(dut, seed=seed, latency=LATENCY)
    await env.apb.write(regs.TIMEOUT, TIMEOUT)
    await env.cycles(8)
    return env


async def place(env, requests):
    """Requests served one at a time, each predicted by the model."""
    env.ordered = True
    for agent, op, line in requests:
        await env.run(agent, op, line)
    env.ordered = False


async def nothing_logged(env, where):
    status = await env.apb.read(regs.ERR_STATUS)
    info = await env.apb.read(regs.ERR_INFO)
    assert not status & 1, (f"{where}: RegErrStatus {status:#x}, agent {(info >> 9) & 0x1F}, "
                            f"kind {(status >> 4) & 0xF}")


def offered(env, channel, agent):
    return bool((env.driver._read(getattr(env.dut, f"{channel}_valid")) or 0) >> agent & 1)


async def settled(env, line):
    """The model's directory against the private caches, the design's against both, and the
    line's latest data from the cache. The model follows the probes, so that later requests
    can still be predicted."""
    await env.quiesce()
    env.ordered = True
    env.scoreboard.check_quiet()
    await env.run(16, Op.READ_ONCE, line)
    await directory_probe(env, [line])
    await final_sweep(env, [line])
    env.scoreboard.window = None
    env.ordered = False


@cocotb.test()
async def test_snoop_waits_for_snp_ready(dut):
    """Core 4 holds X in M and keeps SNP ready low while core 6 asks for X unique. The
    SnpInvalidate wait must not end before core 4 takes the snoop, so core 6 gets E only
    after core 4 has answered, and with core 4's data."""
    env = await start(dut, seed=501)
    line = env.lines_in_set(1, 20, 1)[0]
    owner, reader = env.cores[4], env.cores[6]
    await place(env, [(4, Op.READ_UNIQUE, line)])
    owner.store(line)
    written = owner.lines[line][1]
    recorder = Recorder(env, [4, 6])
    open_window(env)

    owner.snp_held = True
    unique = reader.issue(Op.READ_UNIQUE, line)
    await env.cycles(HOLD)
    assert offered(env, "snp", 4), "no snoop waits for core 4 at the end of the hold"
    assert not unique.done.is_set(), \
        f"core 6 got X {unique.done_cycle - unique.issue_cycle} cycles after its request, " \
        "while core 4 held the snoop in the router"
    await nothing_logged(env, "while core 4 held SNP ready low")

    owner.snp_held = False
    released = env.cycle
    await unique.done.wait()
    await env.quiesce()
    recorder.close()
    taken = recorder.snoop_cycles(4, SnpKind.INVALIDATE, line)
    assert taken and taken[0] >= released, f"core 4 took the snoop in cycle {taken}"
    assert unique.grant == Priv.E and unique.data == written, "core 4's write did not reach core 6"
    assert owner.state(line) == Priv.I
    await nothing_logged(env, "after core 4 answered")

    outcomes = [serve(env, 6, Op.READ_UNIQUE, line, {(4, line): CoreView(Priv.M)})]
    close_window(env, outcomes)
    answered_as_modelled(env, unique, outcomes[0])
    expect_entry(env, line, True, {6}, 6)
    await settled(env, line)


@cocotb.test()
async def test_writeback_data_waits_for_dbid_taken(dut):
    """Core 4 keeps RSP ready low and evicts X, which it holds in M. The write-data wait must
    not end before core 4 takes the DBIDResp, so the line stays locked, and core 6's read of X
    made meanwhile returns core 4's data."""
    env = await start(dut, seed=502)
    line = env.lines_in_set(2, 24, 1)[0]
    writer, reader = env.cores[4], env.cores[6]
    await place(env, [(4, Op.READ_UNIQUE, line)])
    writer.store(line)
    written = writer.lines[line][1]
    open_window(env)

    until = [env.cycle + HOLD]
    hold_ready(env, 4, ("rsp",), until)
    writeback = writer.evict(line)
    await env.cycles(2 * TIMEOUT)
    read = reader.issue(Op.READ_SHARED, line)
    await env.until(until[0] - 4)
    assert offered(env, "rsp", 4), "no DBIDResp waits for core 4 at the end of the hold"
    assert not read.done.is_set(), \
        f"core 6 read X {read.done_cycle - read.issue_cycle} cycles after its request, while " \
        "core 4 held its DBIDResp in the router"
    await nothing_logged(env, "while core 4 held RSP ready low")

    await env.until(until[0])
    for txn in (writeback, read):
        await txn.done.wait()
    await env.quiesce()
    assert writeback.response == "dbid" and writeback.err == Err.NONE, \
        (writeback.response, writeback.err)
    assert read.grant == Priv.S and read.data == written, "core 4's write did not reach core 6"
    assert env.memory.store.line(line) != written, "the writeback went to memory"
    await nothing_logged(env, "after core 4 sent its data")

    outcomes = [serve(env, 4, Op.WRITE_BACK_DIRTY, line), serve(env, 6, Op.READ_SHARED, line)]
    close_window(env, outcomes)
    for txn, outcome in zip((writeback, read), outcomes):
        answered_as_modelled(env, txn, outcome)
    expect_entry(env, line, True, {6}, None)
    await settled(env, line)


@cocotb.test()
async def test_comp_ack_waits_for_read_data_taken(dut):
    """Core 3 keeps RDAT ready low and misses on X with ReadShared, then core 8 asks for X
    unique. The CompAck wait must not end before core 3 takes its last beat, so core 3 is
    snooped only after its data and its CompAck."""
    env = await start(dut, seed=503)
    line = env.lines_in_set(3, 28, 1)[0]
    reader, rival = env.cores[3], env.cores[8]
    recorder = Recorder(env, [3, 8])
    open_window(env)

    until = [env.cycle + HOLD + 2 * TIMEOUT]
    hold_ready(env, 3, ("rdat",), until)
    shared = reader.issue(Op.READ_SHARED, line)
    await env.cycles(LATENCY + 3 * TIMEOUT)
    unique = rival.issue(Op.READ_UNIQUE, line)
    await env.until(until[0] - 4)
    assert offered(env, "rdat", 3), "no data waits for core 3 at the end of the hold"
    assert not unique.done.is_set(), "core 8 got X while core 3 held its data in the router"
    assert not recorder.snoop_cycles(3, SnpKind.INVALIDATE, line), \
        "core 3 was snooped for X before it had its data"
    await nothing_logged(env, "while core 3 held RDAT ready low")

    await env.until(until[0])
    for txn in (shared, unique):
        await txn.done.wait()
    await env.quiesce()
    recorder.close()
    comp_ack = recorder.comp_ack_cycle(shared)
    snooped = recorder.snoop_cycles(3, SnpKind.INVALIDATE, line)
    assert shared.done_cycle >= until[0], "core 3 took its data with ready low"
    assert snooped and snooped[0] > comp_ack, \
        f"core 3 snooped in cycle {snooped}, its CompAck went in cycle {comp_ack}"
    assert shared.grant == Priv.S and unique.grant == Priv.E
    assert reader.state(line) == Priv.I and unique.data == env.memory.store.line(line)
    await nothing_logged(env, "after core 3 took its data")

    outcomes = [serve(env, 3, Op.READ_SHARED, line),
                serve(env, 8, Op.READ_UNIQUE, line, {(3, line): CoreView(Priv.S)})]
    close_window(env, outcomes)
    for txn, outcome in zip((shared, unique), outcomes):
        answered_as_modelled(env, txn, outcome)
    expect_entry(env, line, False, {8}, 8)
    await settled(env, line)


@cocotb.test()
async def test_stash_data_waits_for_dbid_taken(dut):
    """The I/O agent keeps RSP ready low and stashes X, which core 5 holds in M, into core 7.
    The write-data wait must not end before the I/O agent takes the DBIDResp, so the stash is
    written, offered and accepted, and neither it nor core 5's answer is lost."""
    env = await start(dut, seed=504)
    line = env.lines_in_set(0, 32, 1)[0]
    holder, target, io = env.cores[5], env.cores[7], env.io
    target.stash_accept = 1.0
    await place(env, [(5, Op.READ_UNIQUE, line)])
    holder.store(line)
    recorder = Recorder(env, [5, 7, 16])
    open_window(env)

    until = [env.cycle + HOLD]
    hold_ready(env, 16, ("rsp",), until)
    stash = io.issue(Op.WRITE_STASH, line, stash_target=7)
    await env.until(until[0] - 4)
    assert offered(env, "rsp", 16), "no DBIDResp waits for the I/O agent at the end of the hold"
    assert not recorder.snoop_cycles(7, SnpKind.STASH, line), \
        "core 7 was offered X before the I/O agent had its DBIDResp"
    await nothing_logged(env, "while the I/O agent held RSP ready low")

    await env.until(until[0])
    await stash.done.wait()
    await env.quiesce()
    recorder.close()
    assert stash.dbid_received and stash.err == Err.NONE, \
        f"WriteStash answered {Err(stash.err).name}"
    assert recorder.snoop_cycles(5, SnpKind.INVALIDATE, line), "core 5 was not snooped"
    assert target.state(line) == Priv.E and target.lines[line][1] == stash.writeback_data, \
        "core 7 does not hold the stash"
    assert holder.state(line) == Priv.I
    await nothing_logged(env, "after the I/O agent sent its data")

    outcomes = [env.model.access(16, Op.WRITE_STASH, line, 0,
                                 lambda core, seen: CoreView(Priv.M) if core == 5 else CoreView(),
                                 stash_target=7)]
    env.model.stash_answer(line, 7, True)
    close_window(env, outcomes)
    answered_as_modelled(env, stash, outcomes[0])
    expect_entry(env, line, True, {7}, 7)
    await settled(env, line)


@cocotb.test()
async def test_clean_unique_comp_ack_waits_for_comp_taken(dut):
    """Cores 2 and 9 share X. Core 2 keeps RSP ready low and upgrades with CleanUnique, and
    core 11 reads X meanwhile. The CompAck wait must not end before core 2 takes its Comp, so
    core 11 is served only after core 2's CompAck and gets the data core 2 wrote."""
    env = await start(dut, seed=505)
    line = env.lines_in_set(1, 36, 1)[0]
    upgrader, reader = env.cores[2], env.cores[11]
    await place(env, [(2, Op.READ_SHARED, line), (9, Op.READ_SHARED, line)])
    upgrader.store_after_unique = 1.0
    recorder = Recorder(env, [2, 9, 11])
    open_window(env)

    until = [env.cycle + HOLD]
    hold_ready(env, 2, ("rsp",), until)
    upgrade = upgrader.issue(Op.CLEAN_UNIQUE, line)
    await env.cycles(2 * TIMEOUT)
    read = reader.issue(Op.READ_SHARED, line)
    await env.until(until[0] - 4)
    assert offered(env, "rsp", 2), "no Comp waits for core 2 at the end of the hold"
    assert not read.done.is_set(), "core 11 read X while core 2 held its Comp in the router"
    assert not recorder.snoop_cycles(2, SnpKind.SHARED, line), \
        "core 2 was snooped for X before it had its Comp"
    await nothing_logged(env, "while core 2 held RSP ready low")

    await env.until(until[0])
    for txn in (upgrade, read):
        await txn.done.wait()
    await env.quiesce()
    recorder.close()
    comp_ack = recorder.comp_ack_cycle(upgrade)
    snooped = recorder.snoop_cycles(2, SnpKind.SHARED, line)
    assert upgrade.response == "comp_state" and upgrade.grant == Priv.E, \
        (upgrade.response, upgrade.grant)
    assert snooped and snooped[0] > comp_ack, \
        f"core 2 snooped in cycle {snooped}, its CompAck went in cycle {comp_ack}"
    assert read.grant == Priv.S and read.data == upgrader.lines[line][1], \
        "core 2's write did not reach core 11"
    await nothing_logged(env, "after core 2 took its Comp")

    outcomes = [serve(env, 2, Op.CLEAN_UNIQUE, line, {(9, line): CoreView(Priv.S)}),
                serve(env, 11, Op.READ_SHARED, line, {(2, line): CoreView(Priv.M)})]
    close_window(env, outcomes)
    for txn, outcome in zip((upgrade, read), outcomes):
        answered_as_modelled(env, txn, outcome)
    expect_entry(env, line, True, {2, 11}, None)
    await settled(env, line)


async def first_log(env, deadline):
    """The cycle in which a read first finds the error log valid, or None by the deadline."""
    while env.cycle < deadline:
        if (await env.apb.read(regs.ERR_STATUS)) & 1:
            return env.cycle
        await env.cycles(2)
    return None


async def timed_from_take(env, take, where, **fields):
    """A timeout is logged no sooner than TIMEOUT cycles after the take, and soon after."""
    seen = await first_log(env, take + TIMEOUT + LOG_LAG)
    assert seen is not None, f"{where}: no timeout logged {TIMEOUT + LOG_LAG} cycles after the take"
    assert seen >= take + TIMEOUT, \
        f"{where}: timeout logged {seen - take} cycles after the take, timeout {TIMEOUT}"
    problems = await log_problems(env, KIND_TIMEOUT, **fields)
    assert not problems, f"{where}: " + "; ".join(problems)
    return seen - take


@cocotb.test()
async def test_timeouts_count_from_the_take(dut):
    """An agent holds ready low for two timeouts, then takes the message and never answers:
    a snoop, a DBIDResp and a last RDAT beat in turn. Nothing is logged during the hold, and
    each wait times out counted from the take, with the follower served as if the agent had
    answered I, with no data or with its CompAck."""
    env = await start(dut, seed=506)

    # snoop: core 4 owns X modified and stays silent after taking the SnpInvalidate
    line = env.lines_in_set(1, 40, 1)[0]
    owner = env.cores[4]
    await place(env, [(4, Op.READ_UNIQUE, line)])
    owner.store(line)
    taken = {}
    plain_on_snp = owner.on_snp

    def silent_on_snp(fields):
        plain_on_snp(fields)
        if fields["line_addr"] == line and "cycle" not in taken:
            taken["cycle"] = env.cycle
            owner.pending_snoops = [pending for pending in owner.pending_snoops
                                    if pending[1] != line]
            # core 4's write is lost with the timeout, and the cache's copy is memory's
            env.scoreboard.accept_loss(line)

    owner.on_snp = silent_on_snp
    open_window(env)
    owner.snp_held = True
    unique = env.cores[6].issue(Op.READ_UNIQUE, line)
    await env.cycles(2 * TIMEOUT)
    await nothing_logged(env, "snoop held by SNP ready low")
    owner.snp_held = False
    while "cycle" not in taken:
        await env.cycles(1)
    lag = await timed_from_take(env, taken["cycle"], "snoop", agent=4, line=line,
                                opcode=int(Op.READ_UNIQUE))
    env.report("cycles from the snoop taken to its timeout seen", lag)
    await unique.done.wait()
    owner.on_snp = plain_on_snp
    assert unique.done_cycle >= taken["cycle"] + TIMEOUT, "core 6 got X before the timeout"
    assert unique.grant == Priv.E and unique.data == env.memory.store.line(line)
    outcomes = [serve(env, 6, Op.READ_UNIQUE, line, {(4, line): CoreView()})]
    close_window(env, outcomes)
    answered_as_modelled(env, unique, outcomes[0])
    expect_entry(env, line, False, {6}, 6)
    await settled(env, line)

    # write data: core 5 takes the DBIDResp of its WriteBackDirty and sends no data
    line = env.lines_in_set(2, 44, 1)[0]
    writer = env.cores[5]
    await place(env, [(5, Op.READ_UNIQUE, line)])
    writer.store(line)
    plain_on_rsp = writer.on_rsp
    taken = {}

    def silent_on_rsp(fields):
        txn = writer.txns.get(fields["txn_id"])
        plain_on_rsp(fields)
        if txn is not None and txn.line == line and fields["kind"] == RspKind.DBID_RESP:
            taken["cycle"] = env.cycle
            writer.wdat_queue.clear()
            env.scoreboard.accept_loss(line)

    writer.on_rsp = silent_on_rsp
    open_window(env)
    until = [env.cycle + 2 * TIMEOUT]
    hold_ready(env, 5, ("rsp",), until)
    writeback = writer.evict(line)
    await env.until(until[0])
    await nothing_logged(env, "DBIDResp held by RSP ready low")
    while "cycle" not in taken:
        await env.cycles(1)
    read = env.cores[9].issue(Op.READ_SHARED, line)
    lag = await timed_from_take(env, taken["cycle"], "write data", agent=5, line=line,
                                opcode=int(Op.WRITE_BACK_DIRTY))
    env.report("cycles from the DBIDResp taken to its timeout seen", lag)
    await read.done.wait()
    writer.on_rsp = plain_on_rsp
    assert writeback.response == "dbid"
    assert read.done_cycle >= taken["cycle"] + TIMEOUT, "core 9 read X before the timeout"
    assert read.grant == Priv.S and read.data == env.memory.store.line(line)
    outcomes = [serve(env, 5, Op.WRITE_BACK_DIRTY, line), serve(env, 9, Op.READ_SHARED, line)]
    # nothing was written, so the line is still Clean
    env.model.entry(line).dirty = False
    close_window(env, outcomes)
    answered_as_modelled(env, read, outcomes[1])
    expect_entry(env, line, False, {9}, None)
    await settled(env, line)

    # CompAck: core 3 takes its data after the hold and keeps its CompAck
    line = env.lines_in_set(3, 48, 1)[0]
    reader = env.cores[3]
    recorder = Recorder(env, [3])
    open_window(env)
    until = [env.cycle + 2 * TIMEOUT + LATENCY]
    hold_ready(env, 3, ("rdat",), until)
    reader.withhold_comp_ack = True
    shared = reader.issue(Op.READ_SHARED, line)
    await env.until(until[0])
    await nothing_logged(env, "data held by RDAT ready low")
    await shared.done.wait()
    take = shared.done_cycle
    unique = env.cores[8].issue(Op.READ_UNIQUE, line)
    lag = await timed_from_take(env, take, "CompAck", agent=3, line=line,
                                opcode=int(Op.READ_SHARED))
    env.report("cycles from the last beat taken to the CompAck timeout seen", lag)
    await unique.done.wait()
    reader.withhold_comp_ack = False
    recorder.close()
    assert not recorder.comp_acks, "core 3 sent a CompAck"
    assert unique.done_cycle >= take + TIMEOUT, "core 8 got X before the timeout"
    assert unique.grant == Priv.E and reader.state(line) == Priv.I
    outcomes = [serve(env, 3, Op.READ_SHARED, line),
                serve(env, 8, Op.READ_UNIQUE, line, {(3, line): CoreView(Priv.S)})]
    close_window(env, outcomes)
    for txn, outcome in zip((shared, unique), outcomes):
        answered_as_modelled(env, txn, outcome)
    expect_entry(env, line, False, {8}, 8)
    await settled(env, line)
