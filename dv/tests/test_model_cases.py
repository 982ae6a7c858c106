"""The protocol models' counterexamples from tests/cases, each driven as a top-level race."""

import cocotb

from tb import regs
from tb.env import setup
from tb.memory import initial_line
from tb.messages import Op, Priv, Err, SnpKind, SrspKind, RspKind
from tb.model import CoreView
from tb.traffic import directory_probe

RUN_TIMEOUT = 1200
KIND_PROTOCOL = 7
KIND_TIMEOUT = 8

ONE_WAY = 0x0001
DATA_ARRAY_QUEUE = 32
WRITEBACK_ENTRIES = 40


class Recorder:
    """Cycle of every message seen on the listened ports, by channel, agent and line."""

    def __init__(self, env, agents):
        self.env = env
        self.agents = [env.agents[index] for index in agents]
        self.snoops = []
        self.comp_acks = []
        self.stash_answers = []
        self.stash_beats = []
        self.responses = []
        for agent in self.agents:
            agent.listeners.append(self.hear)

    def hear(self, agent, channel, fields):
        cycle = self.env.cycle
        if channel == "snp":
            self.snoops.append((cycle, agent.index, SnpKind(fields["kind"]), fields["line_addr"]))
        elif channel == "srsp" and fields["kind"] == SrspKind.COMP_ACK:
            self.comp_acks.append((cycle, agent.index, fields["slice"], fields["handle"]))
        elif channel == "srsp" and fields["kind"] in (SrspKind.STASH_ACCEPT,
                                                      SrspKind.STASH_DECLINE):
            self.stash_answers.append((cycle, agent.index, SrspKind(fields["kind"])))
        elif channel == "rdat" and fields["stash"]:
            self.stash_beats.append((cycle, agent.index))
        elif channel == "rsp":
            self.responses.append((cycle, agent.index, RspKind(fields["kind"]), fields["txn_id"]))

    def close(self):
        for agent in self.agents:
            agent.listeners.remove(self.hear)

    def snoop_cycles(self, core, kind, line):
        return [cycle for cycle, index, seen, snooped in self.snoops
                if index == core and seen == kind and snooped == line]

    def comp_ack_cycle(self, txn):
        cycles = [cycle for cycle, index, slice_index, handle in self.comp_acks
                  if index == txn.agent and slice_index == txn.rsp_slice
                  and handle == txn.rsp_handle]
        assert cycles, f"{txn.describe()}: no CompAck sent"
        return cycles[0]


def at_cycle(env, cycle, action):
    """Run action in the given cycle, before the port driver drives that cycle's requests."""
    if env.cycle >= cycle:
        action()
        return

    def fire():
        if env.cycle >= cycle:
            env.hooks.remove(fire)
            action()

    env.hooks.append(fire)


def retirement_bound(env, answer):
    """R of the specification, with this testbench's memory and agent answer times."""
    trackers = env.trackers
    read = env.latency + 4
    write = env.memory.write_latency + 4
    hold = (2 * (6 + 5 * trackers) + read + write + 4 * answer + DATA_ARRAY_QUEUE
            + 6 * trackers + 8)
    return trackers * hold + WRITEBACK_ENTRIES * (write + 2 * WRITEBACK_ENTRIES)


# model replay
def serve(env, agent, op, line, views=None):
    """Apply one request to the model in the order the slice served it."""
    views = views or {}
    return env.model.access(agent, op, line, 0,
                            lambda core, snooped: views.get((core, snooped), CoreView()))


def open_window(env):
    env.scoreboard.window = dict(txn=None, snoops=[], reads=[], writes=[], last=env.cycle)


def close_window(env, outcomes):
    """The race's snoops, memory reads and memory writes against the model's, in any order."""
    window = env.scoreboard.window
    env.scoreboard.window = None
    snoops = sorted(snoop for outcome in outcomes for snoop in outcome.snoops)
    reads = sorted(outcome.mem_read for outcome in outcomes if outcome.mem_read is not None)
    writes = sorted(line for outcome in outcomes for line in outcome.mem_writes)
    if sorted(window["snoops"]) != snoops:
        env.scoreboard.fail(f"race snoops {env.scoreboard._snoops(window['snoops'])}, model "
                            f"{env.scoreboard._snoops(snoops)}")
    if sorted(window["reads"]) != reads:
        env.scoreboard.fail(f"race memory reads {[hex(l) for l in window['reads']]}, model "
                            f"{[hex(l) for l in reads]}")
    if sorted(window["writes"]) != writes:
        env.scoreboard.fail(f"race memory writes {[hex(l) for l in window['writes']]}, model "
                            f"{[hex(l) for l in writes]}")


def answered_as_modelled(env, txn, outcome):
    where = txn.describe()
    if txn.response != outcome.response or txn.err != outcome.err:
        env.scoreboard.fail(f"{where}: answered {txn.response} {Err(txn.err).name}, model "
                            f"{outcome.response} {outcome.err.name}")
    if outcome.response in ("data", "comp_state") and txn.grant != outcome.grant:
        env.scoreboard.fail(f"{where}: granted {txn.grant.name}, model {outcome.grant.name}")


def expect_entry(env, line, dirty=None, holders=(), owner=None):
    """The model's entry after the replay is the one the case states (dirty None: absent)."""
    entry = env.model.entry(line)
    if dirty is None:
        assert entry is None, f"line {line:#x} should be in no cache, model has {entry}"
        return
    vector = sum(1 << core for core in holders)
    assert entry is not None, f"line {line:#x} missing from the model"
    assert (entry.dirty, entry.core_valid, entry.owner) == (dirty, vector, owner), \
        f"line {line:#x}: model has dirty {entry.dirty} core_valid {entry.core_valid:#06x} " \
        f"owner {entry.owner}, case expects {dirty} {vector:#06x} {owner}"


async def probe(env, line, first_tag=200):
    """Read the line once, then push it out of the cache, every step predicted by the model.

    The ReadOnce shows whether the line is present and who owns it. The eviction snoops
    exactly the core-valid bits and writes memory only when the line is Dirty.
    """
    await env.quiesce()
    env.ordered = True
    env.scoreboard.check_quiet()
    await env.run(16, Op.READ_ONCE, line)
    slice_index = env.model.map.slice_of(line)
    set_index = env.model.map.set_of(line)
    for other in env.lines_in_set(slice_index, set_index, 32, first_tag):
        if env.model.entry(line) is None:
            break
        await env.run(16, Op.READ_ONCE, other)
        # a second read lifts the newcomer to RRPV 0, or BRRIP insertion would keep
        # evicting the newcomers and never age the line
        if env.model.entry(line) is not None and env.model.entry(other) is not None:
            await env.run(16, Op.READ_ONCE, other)
    assert env.model.entry(line) is None, f"line {line:#x} never left the model's set"
    env.ordered = False


async def one_way_setup(env):
    """DRRIP with way masks, class 0 limited to way 0."""
    await env.set_all_modes(masks=True)
    await env.set_way_mask(0, ONE_WAY)


@cocotb.test()
async def test_model_fill_overtaken_by_back_invalidation(dut):
    """Core 1's miss on Y evicts X while core 0 still owes CompAck for X."""
    env = await setup(dut, latency=40)
    await one_way_setup(env)
    holder, other = env.cores[0], env.cores[1]
    holder.comp_ack_delay = 200
    holder.snoop_delay = (0, 0)
    for offset in range(3):
        x_line, y_line = env.lines_in_set(2, 70 + offset, 2)
        recorder = Recorder(env, [0, 1])
        open_window(env)
        started = {}

        def read_y():
            started["txn"] = other.issue(Op.READ_UNIQUE, y_line)

        def first_beat(agent, channel, fields):
            if (channel == "rdat" and fields["txn_id"] == fill.txn_id and fields["beat"] == 0
                    and "txn" not in started and not fields["stash"]):
                at_cycle(env, env.cycle + offset, read_y)

        holder.listeners.append(first_beat)
        fill = holder.issue(Op.READ_SHARED, x_line)
        await fill.done.wait()
        while "txn" not in started:
            await env.cycles(1)
        unique = started["txn"]
        await unique.done.wait()
        await env.quiesce()
        holder.listeners.remove(first_beat)
        recorder.close()

        outcomes = [serve(env, 0, Op.READ_SHARED, x_line),
                    serve(env, 1, Op.READ_UNIQUE, y_line, {(0, x_line): CoreView(Priv.S)})]
        close_window(env, outcomes)
        answered_as_modelled(env, fill, outcomes[0])
        answered_as_modelled(env, unique, outcomes[1])

        comp_ack = recorder.comp_ack_cycle(fill)
        assert unique.issue_cycle < comp_ack, "ReadUnique Y went out after the CompAck, no race"
        invalidations = recorder.snoop_cycles(0, SnpKind.INVALIDATE, x_line)
        assert invalidations, f"offset {offset}: no SnpInvalidate X to core 0"
        assert invalidations[0] > comp_ack, \
            f"offset {offset}: SnpInvalidate X reached core 0 in cycle {invalidations[0]}, " \
            f"before its CompAck in cycle {comp_ack}"
        assert holder.state(x_line) == Priv.I
        assert unique.grant == Priv.E and unique.data == env.memory.store.line(y_line)
        bound = retirement_bound(env, holder.comp_ack_delay + 10)
        assert unique.done_cycle - comp_ack <= bound, \
            f"ReadUnique Y took {unique.done_cycle - comp_ack} cycles after the CompAck"

        expect_entry(env, x_line)
        expect_entry(env, y_line, False, {1}, 1)
        await probe(env, y_line)


@cocotb.test()
async def test_model_miss_with_two_waiters(dut):
    """Core 1's miss waits for L0's way while core 2 waits on L0 and core 3 on L1."""
    env = await setup(dut, latency=40)
    await one_way_setup(env)
    for core in env.cores[:4]:
        core.snoop_delay = (0, 4)
    env.cores[0].comp_ack_delay = 300
    line0, line1 = env.lines_in_set(1, 90, 2)
    recorder = Recorder(env, [0, 1, 2, 3])
    open_window(env)

    first = env.cores[0].issue(Op.READ_SHARED, line0)
    await first.done.wait()
    miss = env.cores[1].issue(Op.READ_SHARED, line1)
    await env.cycles(20)
    own_line = env.cores[2].issue(Op.READ_SHARED, line0)
    await env.cycles(20)
    victim_line = env.cores[3].issue(Op.READ_SHARED, line1)
    for txn in (miss, own_line, victim_line):
        await txn.done.wait()
    await env.quiesce()
    recorder.close()
    env.cores[0].comp_ack_delay = 0

    outcomes = [serve(env, 0, Op.READ_SHARED, line0),
                serve(env, 1, Op.READ_SHARED, line1, {(0, line0): CoreView(Priv.S)}),
                serve(env, 3, Op.READ_SHARED, line1),
                serve(env, 2, Op.READ_SHARED, line0,
                      {(1, line1): CoreView(Priv.S), (3, line1): CoreView(Priv.S)})]
    close_window(env, outcomes)
    for txn, outcome in zip((first, miss, victim_line, own_line), outcomes):
        answered_as_modelled(env, txn, outcome)
    assert outcomes[2].hit and not outcomes[3].hit

    # one holder per line at a time, seen from the ports
    first_ack = recorder.comp_ack_cycle(first)
    assert victim_line.issue_cycle < first_ack, "the waiters went out after core 0's CompAck"
    miss_ack = recorder.comp_ack_cycle(miss)
    victim_ack = recorder.comp_ack_cycle(victim_line)
    back_invalidation = recorder.snoop_cycles(0, SnpKind.INVALIDATE, line0)
    assert back_invalidation and back_invalidation[0] > first_ack, \
        "L0 was back-invalidated from core 0 before its CompAck"
    assert miss.first_beat_cycle > back_invalidation[0]
    assert victim_line.first_beat_cycle > miss_ack, \
        "core 3's ReadShared L1 got data before core 1's CompAck for L1"
    for core in (1, 3):
        cycles = recorder.snoop_cycles(core, SnpKind.INVALIDATE, line1)
        assert cycles and cycles[0] > victim_ack, \
            f"L1 left core {core} before core 3's CompAck for L1"
    assert own_line.first_beat_cycle > max(back_invalidation[0], victim_ack)

    bound = retirement_bound(env, 310)
    for txn in (first, miss, own_line, victim_line):
        assert txn.done_cycle - txn.issue_cycle <= bound, \
            f"{txn.describe()} took {txn.done_cycle - txn.issue_cycle} cycles"

    expect_entry(env, line0, False, {2}, None)
    expect_entry(env, line1)
    await probe(env, line0)


@cocotb.test()
async def test_model_read_behind_writeback(dut):
    """Core 0 reads L0 while core 1's miss evicts it dirty and memory holds back the B."""
    env = await setup(dut, latency=40)
    await one_way_setup(env)
    env.memory.write_latency = 500
    line0, line1 = env.lines_in_set(3, 120, 2)
    writer, reader = env.cores[1], env.cores[0]
    writer.snoop_delay = (10, 10)
    recorder = Recorder(env, [0, 1])
    open_window(env)

    unique = await writer.request(Op.READ_UNIQUE, line0)
    await env.quiesce()
    writer.store(line0)
    written = writer.lines[line0][1]
    late = {}

    def read_behind(agent, channel, fields):
        if (channel == "snp" and fields["line_addr"] == line0 and "txn" not in late
                and fields["kind"] == SnpKind.INVALIDATE):
            late["txn"] = reader.issue(Op.READ_SHARED, line0)

    writer.listeners.append(read_behind)
    state = {"write": None, "b": None}

    def watch_write():
        pending = env.memory.outstanding_writes(line0)
        if pending and state["write"] is None:
            state["write"] = env.cycle
        if not pending and state["write"] is not None and state["b"] is None:
            state["b"] = env.cycle

    env.hooks.append(watch_write)
    miss = writer.issue(Op.READ_SHARED, line1)
    await miss.done.wait()
    while "txn" not in late:
        await env.cycles(1)
    read = late["txn"]
    await read.done.wait()
    await env.quiesce()
    env.hooks.remove(watch_write)
    writer.listeners.remove(read_behind)
    recorder.close()
    env.memory.write_latency = env.latency

    outcomes = [serve(env, 1, Op.READ_UNIQUE, line0),
                serve(env, 1, Op.READ_SHARED, line1, {(1, line0): CoreView(Priv.M)}),
                serve(env, 0, Op.READ_SHARED, line0, {(1, line1): CoreView(Priv.S)})]
    close_window(env, outcomes)
    for txn, outcome in zip((unique, miss, read), outcomes):
        answered_as_modelled(env, txn, outcome)

    assert state["write"] is not None, "no AXI write of L0 after its dirty eviction"
    assert state["b"] is not None, "the write of L0 never got its B"
    assert read.issue_cycle < state["write"], "core 0's read went out after the victim write"
    assert read.first_beat_cycle > state["b"], \
        f"core 0's ReadShared L0 got data in cycle {read.first_beat_cycle}, before the B " \
        f"in cycle {state['b']}"
    assert read.data == written and env.memory.store.line(line0) == written
    bound = retirement_bound(env, 20)
    for txn in (miss, read):
        assert txn.done_cycle - state["b"] <= bound

    await probe(env, line0)


@cocotb.test()
async def test_model_release_during_lookup(dut):
    """CompAck for L0 lands in every stage of the lookup of a miss that wants L0's way."""
    env = await setup(dut, latency=40)
    await one_way_setup(env)
    core0, core1 = env.cores[0], env.cores[1]
    core0.snoop_delay = core1.snoop_delay = (0, 0)

    async def race(requester, follower, second_line, delay, set_index):
        line0 = env.lines_in_set(0, set_index, 1)[0]
        recorder = Recorder(env, [0, 1])
        open_window(env)
        requester.comp_ack_delay = delay
        started = {}

        def second_beat(agent, channel, fields):
            if (channel == "rdat" and fields["txn_id"] == fill.txn_id and fields["beat"] == 1
                    and "txn" not in started and not fields["stash"]):
                target = second_line if second_line is not None else line0
                started["txn"] = follower.issue(Op.READ_SHARED, target)

        requester.listeners.append(second_beat)
        fill = requester.issue(Op.READ_SHARED, line0)
        await fill.done.wait()
        waiter = started["txn"]
        await waiter.done.wait()
        await env.quiesce()
        requester.listeners.remove(second_beat)
        recorder.close()
        requester.comp_ack_delay = 0
        comp_ack = recorder.comp_ack_cycle(fill)
        bound = retirement_bound(env, delay + 10)
        assert waiter.done_cycle - comp_ack <= bound, \
            f"d = {delay}: the waiting ReadShared took {waiter.done_cycle - comp_ack} cycles"
        return line0, fill, waiter, recorder

    for delay in range(13):
        line1 = env.lines_in_set(0, 130 + delay, 2)[1]
        line0, fill, miss, recorder = await race(core1, core1, line1, delay, 130 + delay)
        outcomes = [serve(env, 1, Op.READ_SHARED, line0),
                    serve(env, 1, Op.READ_SHARED, line1, {(1, line0): CoreView(Priv.S)})]
        close_window(env, outcomes)
        answered_as_modelled(env, fill, outcomes[0])
        answered_as_modelled(env, miss, outcomes[1])
        invalidations = recorder.snoop_cycles(1, SnpKind.INVALIDATE, line0)
        assert invalidations and invalidations[0] < miss.first_beat_cycle, \
            f"d = {delay}: L1's data came before L0 was back-invalidated from core 1"
        expect_entry(env, line0)
        expect_entry(env, line1, False, {1}, None)
        await probe(env, line1)

    # the design review's form: core 1 waits on L0 itself while core 0 owes the CompAck
    for delay in range(13):
        line0, fill, waiter, _ = await race(core0, core1, None, delay, 150 + delay)
        outcomes = [serve(env, 0, Op.READ_SHARED, line0),
                    serve(env, 1, Op.READ_SHARED, line0)]
        close_window(env, outcomes)
        answered_as_modelled(env, fill, outcomes[0])
        answered_as_modelled(env, waiter, outcomes[1])
        expect_entry(env, line0, False, {0, 1}, None)
        await probe(env, line0)


@cocotb.test()
async def test_model_clean_unique_after_invalidation(dut):
    """Core 1's CleanUnique waits behind core 0's ReadUnique, which invalidates core 1's copy."""
    env = await setup(dut, latency=40)
    sharer, taker = env.cores[1], env.cores[0]
    for round_index, delay in enumerate((0, 3, 8)):
        line = env.lines_in_set(1, 40 + round_index, 1)[0]
        sharer.snoop_delay = (delay, delay)
        recorder = Recorder(env, [0, 1])
        open_window(env)

        shared = await sharer.request(Op.READ_SHARED, line)
        await env.quiesce()
        upgrade = {}

        def upgrade_on_snoop(agent, channel, fields):
            if (channel == "snp" and fields["line_addr"] == line and "txn" not in upgrade
                    and fields["kind"] == SnpKind.INVALIDATE):
                upgrade["txn"] = agent.issue(Op.CLEAN_UNIQUE, line)

        sharer.listeners.append(upgrade_on_snoop)
        unique = await taker.request(Op.READ_UNIQUE, line)
        evict = taker.evict(line)
        await evict.done.wait()
        assert "txn" in upgrade, "core 1 was never snooped"
        clean_unique = upgrade["txn"]
        await clean_unique.done.wait()
        await env.quiesce()
        sharer.listeners.remove(upgrade_on_snoop)
        recorder.close()

        # the EvictClean may be served on either side of the CleanUnique
        outcomes = [serve(env, 1, Op.READ_SHARED, line),
                    serve(env, 0, Op.READ_UNIQUE, line, {(1, line): CoreView(Priv.S)})]
        evicting = {(0, line): CoreView(evict_pending=True)}
        if recorder.snoop_cycles(0, SnpKind.INVALIDATE, line):
            late = serve(env, 1, Op.CLEAN_UNIQUE, line, evicting)
            outcomes += [late, serve(env, 0, Op.EVICT_CLEAN, line)]
        else:
            outcomes += [serve(env, 0, Op.EVICT_CLEAN, line)]
            late = serve(env, 1, Op.CLEAN_UNIQUE, line)
            outcomes.append(late)
        close_window(env, outcomes)
        answered_as_modelled(env, shared, outcomes[0])
        answered_as_modelled(env, unique, outcomes[1])
        answered_as_modelled(env, clean_unique, late)
        assert evict.response == "comp" and evict.err == Err.NONE

        assert clean_unique.response == "data", \
            f"CleanUnique answered {clean_unique.response}, expected RDAT as for ReadUnique"
        assert clean_unique.grant == Priv.E and clean_unique.data == initial_line(line)
        recorder.comp_ack_cycle(clean_unique)
        expect_entry(env, line, False, {1}, 1)
        await probe(env, line, first_tag=300)


@cocotb.test()
async def test_model_stash_with_read_outstanding(dut):
    """Core 1's ReadShared X waits behind a WriteStash X offered to core 1, which declines."""
    env = await setup(dut, latency=40)
    target = env.cores[1]
    line = env.lines_in_set(2, 60, 1)[0]
    original = env.memory.store.line(line)
    recorder = Recorder(env, [1, 16])
    open_window(env)
    started = {}

    def read_on_dbid(agent, channel, fields):
        if (channel == "rsp" and fields["kind"] == RspKind.DBID_RESP
                and fields["txn_id"] == stash.txn_id and "txn" not in started):
            started["txn"] = target.issue(Op.READ_SHARED, line)

    env.io.listeners.append(read_on_dbid)
    stash = env.io.issue(Op.WRITE_STASH, line, stash_target=1)
    await stash.done.wait()
    assert stash.err == Err.NONE, \
        f"WriteStash answered {Err(stash.err).name}, expected DBIDResp and then Comp"
    assert stash.dbid_received and stash.response == "comp"
    read = started["txn"]
    await read.done.wait()
    await env.quiesce()
    env.io.listeners.remove(read_on_dbid)
    recorder.close()
    window = env.scoreboard.window
    env.scoreboard.window = None

    assert [answer for _, core, answer in recorder.stash_answers] == [SrspKind.STASH_DECLINE], \
        f"stash answers {recorder.stash_answers}, expected one StashDecline from core 1"
    assert not recorder.stash_beats, "stash data sent after a decline"
    assert window["reads"] == [] and window["writes"] == [], \
        f"memory reads {window['reads']} and writes {window['writes']} during the stash"
    assert read.grant == Priv.S and read.data == stash.writeback_data
    assert env.memory.store.line(line) == original

    # Dirty with core 1's bit only and no owner: a ReadOnce hits without snooping, and a
    # ReadUnique from core 2 snoops core 1 alone
    open_window(env)
    once = await env.io.request(Op.READ_ONCE, line)
    window = env.scoreboard.window
    env.scoreboard.window = None
    assert once.data == stash.writeback_data
    assert window["snoops"] == [] and window["reads"] == [], \
        f"ReadOnce after the stash: snoops {window['snoops']}, memory reads {window['reads']}"
    assert await directory_probe(env, [line]) == 1
    assert env.memory.store.line(line) == original


@cocotb.test()
async def test_model_writeback_crossing_snoop(dut):
    """Core 1's WriteBackDirty X waits behind core 0's ReadUnique X, which takes the data."""
    env = await setup(dut, latency=40)
    owner, taker = env.cores[1], env.cores[0]
    taker.snoop_delay = (0, 4)
    for round_index, delay in enumerate((0, 1, 2)):
        line = env.lines_in_set(3, 80 + round_index, 1)[0]
        original = env.memory.store.line(line)
        owner.snoop_delay = (delay, delay)
        recorder = Recorder(env, [0, 1, 16])
        open_window(env)

        first = await owner.request(Op.READ_UNIQUE, line)
        await env.quiesce()
        owner.store(line)
        first_write = owner.lines[line][1]
        crossing = {}

        def writeback_on_snoop(agent, channel, fields):
            if (channel == "snp" and fields["line_addr"] == line and "txn" not in crossing
                    and fields["kind"] == SnpKind.INVALIDATE):
                crossing["txn"] = agent.evict(line)

        owner.listeners.append(writeback_on_snoop)
        unique = await taker.request(Op.READ_UNIQUE, line)
        taker.store(line)
        second_write = taker.lines[line][1]
        assert "txn" in crossing, "core 1 was never snooped"
        writeback = crossing["txn"]
        await writeback.done.wait()
        once = await env.io.request(Op.READ_ONCE, line)
        await env.quiesce()
        owner.listeners.remove(writeback_on_snoop)
        recorder.close()

        outcomes = [serve(env, 1, Op.READ_UNIQUE, line),
                    serve(env, 0, Op.READ_UNIQUE, line,
                          {(1, line): CoreView(writeback_pending=True)}),
                    serve(env, 1, Op.WRITE_BACK_DIRTY, line),
                    serve(env, 16, Op.READ_ONCE, line, {(0, line): CoreView(Priv.M)})]
        close_window(env, outcomes)
        for txn, outcome in zip((first, unique, writeback, once), outcomes):
            answered_as_modelled(env, txn, outcome)

        assert unique.grant == Priv.E and unique.data == first_write
        assert writeback.response == "comp" and not writeback.dbid_received, \
            f"WriteBackDirty answered {writeback.response}, expected Comp without DBIDResp"
        assert recorder.snoop_cycles(0, SnpKind.SHARED, line), "ReadOnce sent no SnpShared"
        assert once.data == second_write
        assert env.memory.store.line(line) == original
        expect_entry(env, line, True, {0}, None)
        await probe(env, line, first_tag=300)


@cocotb.test()
async def test_model_request_behind_accepted_stash(dut):
    """Core 1 accepts a stash of X and wants X before the data arrives."""
    env = await setup(dut, latency=40)
    target, reader = env.cores[1], env.cores[2]
    target.stash_accept = 1.0
    for round_index, (op, delay) in enumerate(((Op.READ_SHARED, 0), (Op.READ_UNIQUE, 6),
                                               (Op.CLEAN_INVALID, 3))):
        line = env.lines_in_set(2, 61 + round_index, 1)[0]
        original = env.memory.store.line(line)
        target.snoop_delay = (delay, delay)
        recorder = Recorder(env, [1, 2, 16])
        open_window(env)
        started = {}

        def want_on_accept(agent, channel, fields):
            if (channel == "srsp" and fields["kind"] == SrspKind.STASH_ACCEPT
                    and "txn" not in started):
                started["txn"] = target.issue(op, line)

        target.listeners.append(want_on_accept)
        stash = await env.io.request(Op.WRITE_STASH, line, stash_target=1)
        assert stash.err == Err.NONE and stash.dbid_received, \
            f"WriteStash answered {Err(stash.err).name}"
        for _ in range(3000):
            if "txn" in started:
                break
            await env.cycles(1)
        assert "txn" in started, "core 1 never accepted the stash"
        held = started["txn"]
        await held.done.wait()
        await env.quiesce()
        target.listeners.remove(want_on_accept)

        outcomes = [env.model.access(16, Op.WRITE_STASH, line, stash_target=1)]
        env.model.stash_answer(line, 1, True)
        assert [answer for _, _, answer in recorder.stash_answers] == [SrspKind.STASH_ACCEPT]
        assert len(recorder.stash_beats) == 2, f"stash beats {recorder.stash_beats}"
        assert len([ack for ack in recorder.comp_acks if ack[1] == 1]) == 1, \
            f"core 1 sent CompAcks {recorder.comp_acks}, expected one for the stash"
        if op == Op.CLEAN_INVALID:
            # sent after the CompAck, it snoops core 1 itself and writes the stashed data
            assert held.accept_cycle is not None and held.err == Err.NONE
            assert recorder.snoop_cycles(1, SnpKind.INVALIDATE, line), \
                "CleanInvalid did not snoop core 1, which held the stash in E"
            assert env.memory.store.line(line) == stash.writeback_data
            assert target.state(line) == Priv.I
            recorder.close()
            outcomes.append(serve(env, 1, Op.CLEAN_INVALID, line, {(1, line): CoreView(Priv.E)}))
            close_window(env, outcomes)
            answered_as_modelled(env, held, outcomes[-1])
            expect_entry(env, line)
            await probe(env, line, first_tag=300)
            continue
        assert held.response == "local" and held.accept_cycle is None, \
            "core 1 sent a request for a line whose stash it had accepted"
        assert target.state(line) == Priv.E and held.data == stash.writeback_data
        target.store(line)
        stored = target.lines[line][1]
        shared = await reader.request(Op.READ_SHARED, line)
        await env.quiesce()
        recorder.close()
        assert recorder.snoop_cycles(1, SnpKind.SHARED, line), "no SnpShared to the stash owner"
        assert shared.grant == Priv.S and shared.data == stored
        assert target.state(line) == Priv.S
        assert env.memory.store.line(line) == original
        outcomes.append(serve(env, 2, Op.READ_SHARED, line, {(1, line): CoreView(Priv.M)}))
        close_window(env, outcomes)
        answered_as_modelled(env, shared, outcomes[-1])
        expect_entry(env, line, True, {1, 2}, None)
        await probe(env, line, first_tag=300)
    target.snoop_delay = (0, 8)


# cleans and atomics
def word_of(data, offset, size=1):
    width = 8 if size else 4
    return int.from_bytes(data[offset:offset + width], "little")


def with_word(data, offset, value, size=1):
    width = 8 if size else 4
    return data[:offset] + value.to_bytes(width, "little") + data[offset + width:]


class WriteWatch:
    """Cycles of the first AXI write of a line and of its B, and memory at a clean's Comp."""

    def __init__(self, env, line, on_write=None):
        self.env = env
        self.line = line
        self.on_write = on_write
        self.write = None
        self.b = None
        self.at_comp = {}
        env.hooks.append(self.tick)

    def tick(self):
        pending = self.env.memory.outstanding_writes(self.line)
        if pending and self.write is None:
            self.write = self.env.cycle
            if self.on_write is not None:
                self.on_write()
        if not pending and self.write is not None and self.b is None:
            self.b = self.env.cycle

    def listen(self, agent):
        def hear(listener, channel, fields):
            txn = listener.txns.get(fields.get("txn_id"))
            if (channel == "rsp" and fields["kind"] == RspKind.COMP and txn is not None
                    and txn.line == self.line and txn.op in (Op.CLEAN_SHARED, Op.CLEAN_INVALID)):
                self.at_comp = dict(cycle=self.env.cycle,
                                    data=self.env.memory.store.line(self.line),
                                    writing=bool(self.env.memory.outstanding_writes(self.line)))

        self.agent = agent
        self.hear = hear
        agent.listeners.append(hear)

    def close(self):
        self.env.hooks.remove(self.tick)
        self.agent.listeners.remove(self.hear)


@cocotb.test()
async def test_model_clean_miss_behind_victim_write(dut):
    """Core 0's clean of X misses while X, made Dirty by its own atomic, waits for its B."""
    env = await setup(dut, latency=40)
    await one_way_setup(env)
    adder, reader = env.cores[0], env.cores[1]
    for round_index, op in enumerate((Op.CLEAN_SHARED, Op.CLEAN_INVALID)):
        env.memory.write_latency = 400
        x_line, y_line = env.lines_in_set(1, 170 + round_index, 2)
        before = env.memory.store.line(x_line)
        recorder = Recorder(env, [0, 1])
        open_window(env)

        atomic = await adder.request(Op.ATOMIC, x_line, atomic_op=0, atomic_size=1, offset=8,
                                     operand=0x1111)
        assert atomic.response == "atomic" and atomic.err == Err.NONE, atomic.describe()
        result = with_word(before, 8, (word_of(before, 8) + 0x1111) & ((1 << 64) - 1))
        started = {}

        def clean_on_write():
            started["txn"] = adder.issue(op, x_line)

        watch = WriteWatch(env, x_line, on_write=clean_on_write)
        watch.listen(adder)
        read = await reader.request(Op.READ_SHARED, y_line)
        for _ in range(3000):
            if "txn" in started:
                break
            await env.cycles(1)
        assert "txn" in started, "the eviction of X never wrote memory"
        clean = started["txn"]
        await clean.done.wait()
        await env.quiesce()
        watch.close()
        recorder.close()
        env.memory.write_latency = env.latency

        outcomes = [serve(env, 0, Op.ATOMIC, x_line),
                    serve(env, 1, Op.READ_SHARED, y_line),
                    serve(env, 0, op, x_line)]
        close_window(env, outcomes)
        for txn, outcome in zip((atomic, read, clean), outcomes):
            answered_as_modelled(env, txn, outcome)
        assert atomic.data_word == word_of(before, 8)
        assert not outcomes[2].hit, "the model found X still cached"
        assert watch.b is not None, "X's write never got its B"
        assert watch.at_comp, f"{op.name} X got no Comp"
        assert not watch.at_comp["writing"] and watch.at_comp["cycle"] > watch.b, \
            f"{op.name} X got its Comp in cycle {watch.at_comp['cycle']}, X's B came in " \
            f"cycle {watch.b}"
        assert watch.at_comp["data"] == result, \
            f"memory lacked the atomic's result at the Comp of {op.name} X"
        expect_entry(env, x_line)
        expect_entry(env, y_line, False, {1}, None)
        await probe(env, y_line)


@cocotb.test()
async def test_model_clean_dirty_line_comp_after_b(dut):
    """A clean of a line left Dirty by an atomic answers only after the memory write's B."""
    env = await setup(dut, latency=40)
    requester = env.cores[1]
    for round_index, op in enumerate((Op.CLEAN_SHARED, Op.CLEAN_INVALID)):
        x_line = env.lines_in_set(2, 180 + round_index, 1)[0]
        before = env.memory.store.line(x_line)
        recorder = Recorder(env, [1])
        open_window(env)
        atomic = await requester.request(Op.ATOMIC, x_line, atomic_op=1, atomic_size=0,
                                         offset=36, operand=0xA5A5_0F0F)
        result = with_word(before, 36, 0xA5A5_0F0F, size=0)
        await env.quiesce()

        env.memory.write_latency = 300
        watch = WriteWatch(env, x_line)
        watch.listen(requester)
        clean = await requester.request(op, x_line)
        await env.quiesce()
        watch.close()
        recorder.close()
        env.memory.write_latency = env.latency

        outcomes = [serve(env, 1, Op.ATOMIC, x_line), serve(env, 1, op, x_line)]
        close_window(env, outcomes)
        answered_as_modelled(env, atomic, outcomes[0])
        answered_as_modelled(env, clean, outcomes[1])
        assert outcomes[1].mem_writes == [x_line], f"model writes {outcomes[1].mem_writes}"
        assert atomic.data_word == word_of(before, 36, 0)
        assert watch.write is not None and watch.b is not None, f"{op.name} wrote no memory"
        assert watch.at_comp and watch.at_comp["cycle"] > watch.b, \
            f"{op.name} got its Comp in cycle {watch.at_comp.get('cycle')}, before the B in " \
            f"cycle {watch.b}"
        assert watch.at_comp["data"] == result, f"memory at the Comp of {op.name} is not the " \
            "atomic's result"
        if op == Op.CLEAN_SHARED:
            # Clean with no holder: a ReadOnce hits without a memory read, and the
            # probe's eviction writes nothing
            expect_entry(env, x_line, False, (), None)
            open_window(env)
            once = await env.io.request(Op.READ_ONCE, x_line)
            window = env.scoreboard.window
            env.scoreboard.window = None
            assert window["reads"] == [] and window["writes"] == [], \
                f"ReadOnce after CleanShared: reads {window['reads']}, writes {window['writes']}"
            assert once.data == result
            await probe(env, x_line)
        else:
            expect_entry(env, x_line)


@cocotb.test()
async def test_model_clean_from_holder(dut):
    """Cleans and an atomic from a core that holds the line snoop that core too."""
    env = await setup(dut, latency=40)
    holder = env.cores[1]
    holder.snoop_delay = (2, 2)
    rounds = ((Op.CLEAN_INVALID, False), (Op.CLEAN_INVALID, True), (Op.ATOMIC, True),
              (Op.CLEAN_SHARED, True), (Op.ATOMIC, False))
    for round_index, (op, written) in enumerate(rounds):
        line = env.lines_in_set(3, 190 + round_index, 1)[0]
        recorder = Recorder(env, [1])
        open_window(env)
        unique = await holder.request(Op.READ_UNIQUE, line)
        await env.quiesce()
        if written:
            holder.store(line)
        latest = holder.lines[line][1]
        state = holder.state(line)
        fields = dict(atomic_op=0, atomic_size=1, offset=16, operand=3) if op == Op.ATOMIC else {}
        txn = await holder.request(op, line, **fields)
        await env.quiesce()
        recorder.close()

        outcomes = [serve(env, 1, Op.READ_UNIQUE, line),
                    serve(env, 1, op, line, {(1, line): CoreView(state)})]
        close_window(env, outcomes)
        answered_as_modelled(env, unique, outcomes[0])
        answered_as_modelled(env, txn, outcomes[1])
        kind = SnpKind.SHARED if op == Op.CLEAN_SHARED else SnpKind.INVALIDATE
        where = f"{op.name} from core 1 in {state.name}"
        assert recorder.snoop_cycles(1, kind, line), f"{where}: core 1 was not snooped"
        if op == Op.ATOMIC:
            assert txn.data_word == word_of(latest, 16), \
                f"{where}: old value {txn.data_word:#x}, core 1 held {word_of(latest, 16):#x}"
            assert holder.state(line) == Priv.I
            once = await env.io.request(Op.READ_ONCE, line)
            assert once.data == with_word(latest, 16, (word_of(latest, 16) + 3) & ((1 << 64) - 1))
            expect_entry(env, line, True, (), None)
        elif op == Op.CLEAN_INVALID:
            assert holder.state(line) == Priv.I
            assert env.memory.store.line(line) == latest
            assert (outcomes[1].mem_writes == [line]) == written
            expect_entry(env, line)
        else:
            assert holder.state(line) == Priv.S and holder.lines[line][1] == latest
            assert env.memory.store.line(line) == latest
            expect_entry(env, line, False, {1}, None)
        if op != Op.CLEAN_INVALID:
            await probe(env, line, first_tag=300)


@cocotb.test()
async def test_model_late_stash_accept(dut):
    """Core 1 accepts a stash of X after the offer lapsed, then wants X."""
    env = await setup(dut, latency=40)
    timeout = 64
    await env.apb.write(regs.TIMEOUT, timeout)
    await env.cycles(regs.CONFIG_DELAY + 4)
    target = env.cores[1]
    target.stash_accept = 1.0
    target.snoop_delay = (0, 0)
    line = env.lines_in_set(2, 64, 1)[0]
    original = env.memory.store.line(line)
    recorder = Recorder(env, [1, 16])
    open_window(env)
    started = {}

    def want_on_accept(agent, channel, fields):
        if channel == "srsp" and fields["kind"] == SrspKind.STASH_ACCEPT and "txn" not in started:
            started["txn"] = target.issue(Op.READ_SHARED, line)

    target.listeners.append(want_on_accept)
    target.ready_probability = 0.0
    stash = await env.io.request(Op.WRITE_STASH, line, stash_target=1)
    assert stash.err == Err.NONE and stash.dbid_received, \
        f"WriteStash answered {Err(stash.err).name}"
    await env.cycles(2 * timeout)
    assert not recorder.snoops, "core 1 took a snoop with SNP ready low"
    status = await env.apb.read(regs.ERR_STATUS)
    assert status & 1 and (status >> 4) & 0xF == KIND_TIMEOUT, \
        f"error status {status:#x}, expected the stash answer's timeout"
    await env.apb.write(regs.ERR_STATUS, 1)

    target.ready_probability = 1.0
    for _ in range(3000):
        if "txn" in started:
            break
        await env.cycles(1)
    assert "txn" in started, "core 1 never accepted the stash"
    held = started["txn"]
    await held.done.wait()
    await env.quiesce()
    target.listeners.remove(want_on_accept)
    recorder.close()

    outcomes = [env.model.access(16, Op.WRITE_STASH, line, stash_target=1)]
    assert [answer for _, _, answer in recorder.stash_answers] == [SrspKind.STASH_ACCEPT]
    assert len(recorder.stash_beats) == 2 and len(target.stash_refusals) == 1, \
        f"stash beats {recorder.stash_beats}, expected the two beats of the state I answer"
    assert len([ack for ack in recorder.comp_acks if ack[1] == 1]) == 1, \
        f"core 1 sent CompAcks {recorder.comp_acks}, expected one for its ReadShared"
    assert held.accept_cycle is not None and held.accept_cycle > recorder.stash_beats[-1][0], \
        "core 1's ReadShared reached the cache before the state I answer"
    assert held.grant == Priv.S and held.data == stash.writeback_data
    status = await env.apb.read(regs.ERR_STATUS)
    info = await env.apb.read(regs.ERR_INFO)
    assert status & 1 and (status >> 4) & 0xF == KIND_PROTOCOL and (info >> 9) & 0x1F == 1, \
        f"error status {status:#x} info {info:#x}, expected the late accept as protocol error"
    await env.apb.write(regs.ERR_STATUS, 1)
    outcomes.append(serve(env, 1, Op.READ_SHARED, line))
    close_window(env, outcomes)
    answered_as_modelled(env, held, outcomes[-1])
    expect_entry(env, line, True, {1}, None)
    assert env.memory.store.line(line) == original
    await probe(env, line, first_tag=300)
