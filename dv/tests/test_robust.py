"""Review cases and weaknesses: late answers, stalled agents, tracker limits and error bursts."""

import cocotb

from tb import regs
from tb.env import setup
from tb.messages import Op, Priv, Err, SRSP, WDAT, SrspKind, SnpKind, RspKind
from tb.traffic import ConcurrentCore, final_sweep
from test_errors import KIND_PROTOCOL, KIND_TIMEOUT, expect_log, log_problems

ERR_DROP_COUNT = 0x0618
HIT_LINES_PER_CYCLE = 0.45
UNTAKEN_TIMEOUT = 100
UNTAKEN_HOLD = 4000
# The rounds that walk a slice's trackers one request at a time do not depend on
# when memory answers their misses
WALK_LATENCY = 20


async def set_timeout(env, cycles):
    await env.apb.write(regs.TIMEOUT, cycles)
    await env.cycles(regs.CONFIG_DELAY + 4)


async def set_tracker_limit(env, limit):
    await env.apb.write(regs.TRACKER_LIMIT, limit)
    await env.cycles(regs.CONFIG_DELAY + 4)


async def warm(env, lines, agents=None):
    """Bring lines into the cache with ReadOnce from several agents at once."""
    agents = agents or [env.cores[index] for index in range(16)]
    queues = [list(lines[index::len(agents)]) for index in range(len(agents))]
    pending = []
    while any(queues) or any(not txn.done.is_set() for txn in pending):
        for agent, queue in zip(agents, queues):
            if queue and agent.outstanding() < 8 and not agent.busy(queue[-1]):
                pending.append(agent.issue(Op.READ_ONCE, queue.pop()))
        await env.cycles(4)
    await env.quiesce()


class LineCounter:
    """Counts complete RDAT lines per slice for a set of agents."""

    def __init__(self, env, agents):
        self.env = env
        self.agents = agents
        self.by_slice = [0] * env.num_slices
        for agent in agents:
            agent.listeners.append(self)

    def __call__(self, agent, channel, fields):
        if channel == "rdat" and fields["last"]:
            self.by_slice[fields["slice"]] += 1

    def detach(self):
        for agent in self.agents:
            agent.listeners.remove(self)


async def wait_all(env, txns, limit):
    """Wait for every transaction, at most limit cycles; returns those still open."""
    start = env.cycle
    while env.cycle - start < limit:
        if all(txn.done.is_set() for txn in txns):
            return []
        await env.cycles(1)
    return [txn for txn in txns if not txn.done.is_set()]


# Design review R3

@cocotb.test()
async def test_fill_then_read_by_another_core(dut):
    """R3: a fill's array write queued behind hits, the CompAck, then another core's read."""
    env = await setup(dut)
    slice_index = 1
    rounds = []
    for delay in range(12):
        set_index = 8 + 4 * delay + (delay % 4)
        first, line = env.lines_in_set(slice_index, set_index, 2, first_tag=3 + delay)
        rounds.append((delay, set_index, first, line))

    # hits in other sets whose data bank is the one each fill uses (way 1)
    hit_lines = {}
    for bank in range(4):
        hit_lines[bank] = [env.lines_in_set(slice_index, set_index, 1, first_tag=90)[0]
                           for set_index in range(128, 256) if set_index % 4 == bank][:24]
    await warm(env, [line for lines in hit_lines.values() for line in lines])
    for _, _, first, _ in rounds:
        await env.run(16, Op.READ_ONCE, first)

    for delay, set_index, first, line in rounds:
        bank = (set_index ^ 1) & 3
        streams = [ConcurrentCore(env, core, hit_lines[bank], 10**9, depth=8,
                                  mix=dict(read_once=1.0)) for core in range(8, 16)]
        for stream in streams:
            env.hooks.append(stream.tick)
        await env.cycles(60)

        reader = {}

        def after_fill(agent, channel, fields, line=line, delay=delay):
            if channel == "rdat" and fields["last"] and agent.index == 1 and not reader:
                if env.cores[1].by_line.get(line) is not None:
                    reader["due"] = env.cycle + delay

        def issue_read(line=line, delay=delay):
            if reader.get("due") is not None and env.cycle >= reader["due"] and "txn" not in reader:
                op = Op.READ_SHARED if delay % 2 else Op.READ_ONCE
                reader["txn"] = env.cores[2].issue(op, line)

        env.cores[1].listeners.append(after_fill)
        env.hooks.append(issue_read)
        fill = await env.cores[1].request(Op.READ_SHARED, line)
        while "txn" not in reader:
            await env.cycles(1)
        await reader["txn"].done.wait()
        env.hooks.remove(issue_read)
        env.cores[1].listeners.remove(after_fill)
        for stream in streams:
            env.hooks.remove(stream.tick)
        await env.quiesce()
        assert fill.err == Err.NONE and reader["txn"].err == Err.NONE
        # the scoreboard has compared the reader's data with memory's copy of the line
        for core in (1, 2):
            await env.evict(core, line)
    await final_sweep(env, [line for _, _, _, line in rounds])


# Plan review case 3: answers that arrive after their timeout

class HeldAnswer:
    """Keeps one of a core's answers back and releases it when its handle is asked for again."""

    # Write data answers a DBIDResp, which names a write buffer, and a CompAck answers the
    # RDAT or the CleanUnique Comp of a tracker, so each kind only matches its own messages.

    def __init__(self, env, core, kind):
        self.env = env
        self.core = core
        self.kind = kind
        self.handle = None
        self.slice = None
        self.messages = None
        self.reused = []
        self.released = False
        core.listeners.append(self.watch)

    def watch(self, agent, channel, fields):
        if self.messages is None or self.released:
            return
        if (fields.get("slice"), fields.get("handle")) != (self.slice, self.handle):
            return
        if self.kind == "snoop" and channel == "snp":
            self.reused.append(f"SNP {SnpKind(fields['kind']).name} line {fields['line_addr']:#x}")
        elif self.kind == "data" and channel == "rsp" and fields["kind"] == RspKind.DBID_RESP:
            self.reused.append(f"DBIDResp txn {fields['txn_id']}")
        elif self.kind == "ack" and channel == "rdat" and fields["beat"] == 0:
            self.reused.append(f"RDAT txn {fields['txn_id']}")
        elif (self.kind == "ack" and channel == "rsp" and fields["kind"] == RspKind.COMP
              and fields["state"] == Priv.E):
            self.reused.append(f"Comp txn {fields['txn_id']}")
        else:
            return
        self.release()

    def release(self):
        """Send the held message now, ahead of anything the core sends for a later request."""
        self.released = True
        kind, payload = self.messages
        if kind == "srsp":
            self.core.srsp_queue.appendleft(payload)
        else:
            self.core.wdat_queue.extendleft(reversed(payload))

    def detach(self):
        self.core.listeners.remove(self.watch)


@cocotb.test()
async def test_late_snoop_answer_after_timeout(dut):
    """Core 3 answers a snoop after its timeout; the handle must not be reused meanwhile."""
    env = await setup(dut)
    await set_timeout(env, 300)
    slice_index = 2
    line = env.lines_in_set(slice_index, 10, 1)[0]
    owner = env.cores[3]
    owner.snoop_delay = (1, 4)
    await owner.request(Op.READ_UNIQUE, line)
    owner.store(line)
    await env.quiesce()

    held = HeldAnswer(env, owner, "snoop")

    def catch(agent, channel, fields):
        if channel == "snp" and fields["line_addr"] == line and held.handle is None:
            held.slice, held.handle = fields["slice"], fields["handle"]

    def hold():
        if held.handle is None or held.messages is not None:
            return
        for pending in owner.pending_snoops:
            if pending[1] == line:
                owner.pending_snoops.remove(pending)
                held.messages = ("srsp", (pending[2], pending[3]) if pending[3] else pending[2])
                # the modified data is lost with the timeout; the cache's copy is now the latest
                env.scoreboard.accept_loss(line)
                return

    owner.listeners.append(catch)
    env.hooks.append(hold)
    start = env.cycle
    reader = await env.cores[5].request(Op.READ_UNIQUE, line)
    env.report("cycles until the snoop timed out", reader.done_cycle - start)
    assert held.messages is not None, "the owner was never snooped"
    assert reader.grant == Priv.E and reader.err == Err.NONE, (reader.grant, reader.err)
    assert reader.done_cycle - start >= 290, "the tracker did not wait for the timeout"
    await env.quiesce()
    await expect_log(env, KIND_TIMEOUT, agent=3, line=line)

    # many trackers of the slice snoop core 3 again, each for a line it holds modified
    # each round takes two or three trackers, so every tracker of the slice is used at least once
    others = [env.lines_in_set(slice_index, 40 + index, 1)[0]
              for index in range(env.trackers // 2 + 2)]
    env.set_read_latency(WALK_LATENCY)
    for other in others:
        await owner.request(Op.READ_UNIQUE, other)
        owner.store(other)
        await env.cores[6].request(Op.READ_UNIQUE, other)
        if held.reused:
            break
        await env.evict(6, other)
    await env.quiesce()
    env.set_read_latency(env.latency)
    reused = list(held.reused)
    if not held.released:
        held.release()
    await env.quiesce()
    env.hooks.remove(hold)
    owner.listeners.remove(catch)
    held.detach()
    assert not reused, (f"handle {held.handle:#x} of slice {slice_index} reused while core 3 still "
                        f"owed its answer: {reused}")
    await expect_log(env, KIND_PROTOCOL, agent=3, opcode=0)
    await final_sweep(env, [line])


@cocotb.test()
async def test_late_write_data_after_timeout(dut):
    """Core 3 sends its writeback data after the timeout; the buffer must not be reused meanwhile."""
    env = await setup(dut)
    await set_timeout(env, 300)
    slice_index = 1
    line = env.lines_in_set(slice_index, 12, 1)[0]
    writer = env.cores[3]
    await writer.request(Op.READ_UNIQUE, line)
    writer.store(line)
    await env.quiesce()

    held = HeldAnswer(env, writer, "data")
    plain_on_rsp = writer.on_rsp

    def on_rsp(fields):
        txn = writer.txns.get(fields["txn_id"])
        plain_on_rsp(fields)
        if (held.handle is None and txn is not None and txn.line == line
                and fields["kind"] == RspKind.DBID_RESP):
            held.slice, held.handle = fields["slice"], fields["handle"]
            beats = [writer.wdat_queue.pop(), writer.wdat_queue.pop()][::-1]
            held.messages = ("wdat", beats)
            # the data never arrives in time, so the cache keeps its older copy
            env.scoreboard.accept_loss(line)

    writer.on_rsp = on_rsp
    await writer.wait_evicted(line)
    assert held.messages is not None, "the writeback got no DBIDResp"
    await env.cycles(400)
    await env.quiesce()
    await expect_log(env, KIND_TIMEOUT, agent=3, line=line, opcode=int(Op.WRITE_BACK_DIRTY))

    # each round takes two or three trackers, so every tracker of the slice is used at least once
    others = [env.lines_in_set(slice_index, 40 + index, 1)[0]
              for index in range(env.trackers // 2 + 2)]
    written = []
    env.set_read_latency(WALK_LATENCY)
    for other in others:
        await writer.request(Op.READ_UNIQUE, other)
        writer.store(other)
        await writer.wait_evicted(other)
        written.append(other)
        if held.reused:
            break
    await env.quiesce()
    env.set_read_latency(env.latency)
    reused = list(held.reused)
    if not held.released:
        held.release()
    await env.quiesce()
    writer.on_rsp = plain_on_rsp
    held.detach()
    assert not reused, (f"buffer {held.handle:#x} of slice {slice_index} named again while core 3 "
                        f"still owed its data: {reused}")
    await expect_log(env, KIND_PROTOCOL, agent=3, opcode=0)
    await final_sweep(env, [line] + written)


@cocotb.test()
async def test_late_comp_ack_after_timeout(dut):
    """Core 3 sends its CompAck after the timeout; the tracker must not serve core 3 meanwhile."""
    env = await setup(dut)
    await set_timeout(env, 300)
    slice_index = 3
    line = env.lines_in_set(slice_index, 14, 1)[0]
    reader = env.cores[3]
    reader.withhold_comp_ack = True
    txn = await reader.request(Op.READ_SHARED, line)
    reader.withhold_comp_ack = False
    held = HeldAnswer(env, reader, "ack")
    held.slice, held.handle = txn.rsp_slice, txn.rsp_handle
    held.messages = ("srsp", SRSP.pack(kind=SrspKind.COMP_ACK, slice=txn.rsp_slice,
                                       handle=txn.rsp_handle, state=0, data_follows=0))
    await env.cycles(400)
    await env.quiesce()
    await expect_log(env, KIND_TIMEOUT, agent=3, line=line, opcode=int(Op.READ_SHARED))

    # each round takes two or three trackers, so every tracker of the slice is used at least once
    others = [env.lines_in_set(slice_index, 40 + index, 1)[0]
              for index in range(env.trackers // 2 + 2)]
    env.set_read_latency(WALK_LATENCY)
    for other in others:
        await reader.request(Op.READ_SHARED, other)
        if held.reused:
            break
        await env.evict(3, other)
    await env.quiesce()
    env.set_read_latency(env.latency)
    reused = list(held.reused)
    if not held.released:
        held.release()
    await env.quiesce()
    held.detach()
    assert not reused, (f"handle {held.handle:#x} of slice {slice_index} served core 3 again while "
                        f"its CompAck was still owed: {reused}")
    await expect_log(env, KIND_PROTOCOL, agent=3, opcode=0)
    await env.evict(3, line)


# Plan review case 4: an agent at its tracker limit

def withheld_comp_acks(core):
    """Send the CompAcks a core kept back while withhold_comp_ack was set."""
    def release(txns):
        core.withhold_comp_ack = False
        for txn in txns:
            core.send_comp_ack(txn)
    return release


@cocotb.test()
async def test_agent_at_limit_leaves_hits_flowing(dut):
    """Core 3 sits at its limit in slice 0 without CompAcks and sends more; others keep their rate."""
    env = await setup(dut, max_cycles=300_000)
    await set_timeout(env, 60000)
    await set_tracker_limit(env, 8)
    hot = 0
    hit_lines = []
    for slice_index in range(env.num_slices):
        hit_lines += [env.lines_in_set(slice_index, set_index, 1, first_tag=7)[0]
                      for set_index in range(64, 96)]
    await warm(env, hit_lines)

    stalled = env.cores[3]
    stalled.withhold_comp_ack = True
    misses = [env.lines_in_set(hot, set_index, 1, first_tag=40)[0] for set_index in range(20)]
    granted = [stalled.issue(Op.READ_SHARED, line) for line in misses[:8]]
    for txn in granted:
        await txn.done.wait()
    waiting = [stalled.issue(Op.READ_SHARED, line) for line in misses[8:]]
    elsewhere = await stalled.request(Op.READ_SHARED, env.lines_in_set(1, 30, 1, first_tag=40)[0])
    assert elsewhere.err == Err.NONE, "core 3's request to another slice was held back"

    readers = [env.cores[core] for core in range(16) if core != 3]
    counter = LineCounter(env, readers)
    streams = [ConcurrentCore(env, core.index, hit_lines, 10**9, depth=16,
                              mix=dict(read_once=1.0)) for core in readers]
    for stream in streams:
        env.hooks.append(stream.tick)
    await env.cycles(300)
    before = list(counter.by_slice)
    start = env.cycle
    await env.cycles(2000)
    cycles = env.cycle - start
    rates = [(after - first) / cycles for after, first in zip(counter.by_slice, before)]
    for stream in streams:
        env.hooks.remove(stream.tick)
    counter.detach()
    env.report("hit rate per slice beside a core at its limit",
               " ".join(f"{rate:.3f}" for rate in rates), "lines/cycle")
    still_waiting = sum(not txn.done.is_set() for txn in waiting)
    withheld_comp_acks(stalled)(granted + [elsewhere])
    await env.quiesce(limit=100_000)
    assert still_waiting == len(waiting), "core 3 got past its tracker limit"
    assert rates[hot] >= HIT_LINES_PER_CYCLE, (
        f"slice {hot} served {rates[hot]:.3f} lines/cycle to the others, target {HIT_LINES_PER_CYCLE}")
    assert sum(rates) / len(rates) >= HIT_LINES_PER_CYCLE, f"hit rates {rates}"


@cocotb.test()
async def test_limit_lowered_under_load(dut):
    """The limit drops to 1 while core 3 floods slice 0; other agents' hits there still finish."""
    env = await setup(dut)
    hot = 0
    failures = []
    for offset in range(0, 16):
        await set_timeout(env, 60000)
        hit_lines = [env.lines_in_set(hot, set_index, 1, first_tag=7)[0]
                     for set_index in range(100, 108)]
        await warm(env, hit_lines, agents=[env.io])
        stalled = env.cores[3]
        stalled.withhold_comp_ack = True
        flood = env.lines_in_set(hot, 20 + offset, 12, first_tag=50)
        sent = [stalled.issue(Op.READ_SHARED, line) for line in flood]
        await env.cycles(offset)
        await env.apb.write(regs.TRACKER_LIMIT, 1)
        start = env.cycle
        reads = [env.cores[core].issue(Op.READ_ONCE, line)
                 for core, line in zip((0, 1, 2, 4, 5, 6, 7, 8), hit_lines)]
        late = await wait_all(env, reads, 600)
        waited = env.cycle - start
        if late:
            failures.append(f"limit written {offset} cycles into the flood: {len(late)} of "
                            f"{len(reads)} hits still open after {waited} cycles")
        env.log.info("offset %d: others done after %d cycles", offset, waited)
        done = [txn for txn in sent if txn.done.is_set()]
        withheld_comp_acks(stalled)(done)
        await env.reset()
        await env.wait_credits()
        await set_tracker_limit(env, regs.TRACKER_LIMIT_RESET)
    assert not failures, "; ".join(failures)


# Weaknesses

@cocotb.test()
async def test_error_burst_not_lost(dut):
    """Bursts of unexpected answers and data in one slice and cycle: one logged, the rest counted."""
    env = await setup(dut)
    slice_index = 1

    def burst(handle, with_data=False):
        for core in env.cores:
            core.srsp_queue.append(SRSP.pack(kind=SrspKind.COMP_ACK, slice=slice_index,
                                             handle=handle, state=0, data_follows=0))
            if with_data:
                core.wdat_queue.append(WDAT.pack(data=core.index, beat=0, slice=slice_index,
                                                 handle=handle))

    async def settle():
        # a slice passes on one event a cycle, so a burst drains well after the ports go quiet
        await env.quiesce()
        await env.cycles(100)

    assert await env.apb.read(ERR_DROP_COUNT) == 0
    burst(5)
    await settle()
    status = await env.apb.read(regs.ERR_STATUS)
    lost = await env.apb.read(ERR_DROP_COUNT)
    env.report("errors logged and counted after a burst of 16", f"valid {status & 1} lost {lost}")
    assert status & 1 and (status >> 4) & 0xF == KIND_PROTOCOL, hex(status)
    assert (status >> 8) & 1, "OVERFLOW clear after 16 errors"
    assert lost == 15, f"{lost} of 15 errors beyond the logged one were counted"

    # 16 stray CompAcks and 16 stray data beats in one cycle, with the log still full
    burst(9, with_data=True)
    await settle()
    lost = await env.apb.read(ERR_DROP_COUNT)
    assert lost == 47, f"{lost - 15} of 32 errors of a burst on a full log were counted"
    info = await env.apb.read(regs.ERR_INFO)
    assert info & 0xF == slice_index and (info >> 14) & 0xF == 0, hex(info)

    await env.apb.write(regs.ERR_STATUS, 1)
    await env.apb.write(ERR_DROP_COUNT, 0)
    env.cores[7].srsp_queue.append(SRSP.pack(kind=SrspKind.COMP_ACK, slice=slice_index,
                                             handle=11, state=0, data_follows=0))
    await settle()
    await expect_log(env, KIND_PROTOCOL, agent=7, opcode=0, slice_index=slice_index)
    assert await env.apb.read(ERR_DROP_COUNT) == 0


@cocotb.test()
async def test_snoop_answer_with_illegal_state(dut):
    """A snoop answered with a state its kind does not allow: taken as I and logged."""
    env = await setup(dut)
    answerer = env.cores[3]
    plain_on_snp = answerer.on_snp
    cases = [
        ("S to SnpInvalidate", Op.READ_SHARED, Op.READ_UNIQUE, Priv.S),
        ("M to SnpInvalidate", Op.READ_UNIQUE, Op.READ_UNIQUE, Priv.M),
        ("E to SnpShared", Op.READ_UNIQUE, Op.READ_SHARED, Priv.E),
    ]
    wrong = []
    for index, (name, first, second, state) in enumerate(cases):
        line = env.lines_in_set(index % env.num_slices, 70 + index, 1)[0]
        await answerer.request(first, line)
        await env.quiesce()

        def on_snp(fields, line=line, state=state):
            plain_on_snp(fields)
            if fields["line_addr"] != line:
                return
            # the core drops its copy, so the cache's reading of the answer as I is the truth
            answerer.lines.pop(line, None)
            for position, pending in enumerate(answerer.pending_snoops):
                if pending[1] == line:
                    word = SRSP.unpack(pending[2])
                    word["state"] = state
                    answerer.pending_snoops[position] = (pending[0], pending[1],
                                                         SRSP.pack(**word), pending[3])

        answerer.on_snp = on_snp
        txn = await env.cores[5].request(second, line)
        await env.quiesce()
        answerer.on_snp = plain_on_snp
        if txn.err != Err.NONE:
            wrong.append(f"{name}: requester answered {Err(txn.err).name}")
        for problem in await log_problems(env, KIND_PROTOCOL, agent=3, opcode=0, line=line):
            wrong.append(f"{name}: {problem}")
        # core 3's bit must be clear: a ReadUnique from a third core snoops core 5 only
        await env.cores[7].request(Op.READ_UNIQUE, line)
        await env.quiesce()
        await env.evict(7, line)
        await env.evict(5, line)

    # a CompAck with its state field set is still the CompAck, and is logged
    line = env.lines_in_set(3, 80, 1)[0]
    answerer.withhold_comp_ack = True
    txn = await answerer.request(Op.READ_SHARED, line)
    answerer.withhold_comp_ack = False
    answerer.srsp_queue.append(SRSP.pack(kind=SrspKind.COMP_ACK, slice=txn.rsp_slice,
                                         handle=txn.rsp_handle, state=Priv.S, data_follows=0))
    start = env.cycle
    after = await env.cores[5].request(Op.READ_UNIQUE, line)
    if after.done_cycle - start > 1000:
        wrong.append(f"CompAck with state S: the line stayed locked {after.done_cycle - start} cycles")
    await env.quiesce()
    for problem in await log_problems(env, KIND_PROTOCOL, agent=3, opcode=0):
        wrong.append(f"CompAck with state S: {problem}")
    assert not wrong, "; ".join(wrong)


@cocotb.test()
async def test_unaccepted_response_holds_no_line(dut):
    """Core 5 leaves its Comp and its ReadOnce data untaken; core 6's requests for the lines finish."""
    env = await setup(dut, hang_cycles=30000)
    # A short timeout makes the bound H of one tracker about 1,600 cycles, so a
    # shorter hold of the responses still outlasts it.
    await set_timeout(env, UNTAKEN_TIMEOUT)
    quiet = env.cores[5]
    lines = [env.lines_in_set(2, 33, 1)[0], env.lines_in_set(3, 34, 1)[0]]
    await quiet.request(Op.READ_SHARED, lines[0])
    await env.quiesce()

    quiet.ready_probability = 0.0
    evict = quiet.evict(lines[0])
    once = quiet.issue(Op.READ_ONCE, lines[1])
    await env.cycles(300)
    start = env.cycle
    takers = [env.cores[6].issue(Op.READ_UNIQUE, line) for line in lines]
    late = await wait_all(env, takers, 1000)
    waited = env.cycle - start
    env.report("cycles for core 6 beside untaken responses", waited)
    # longer than the bound H of one tracker, so the wait on ready must be outside it
    await env.cycles(UNTAKEN_HOLD)
    assert not evict.done.is_set() and not once.done.is_set(), "core 5 took a response"
    quiet.ready_probability = 1.0
    await env.quiesce()
    assert evict.response == "comp" and once.err == Err.NONE
    assert not late, f"core 6 waited more than 1000 cycles behind core 5's untaken responses"
    assert all(env.cores[6].state(line) == Priv.E for line in lines)
    assert (await env.apb.read(regs.ERR_STATUS)) & 1 == 0, "an untaken response was logged"
    await final_sweep(env, lines)


@cocotb.test()
async def test_stalled_readers_keep_others_throughput(dut):
    """Cores 12 to 15 hold RDAT ready low with reads to slice 0; cores 0 to 11 keep their rate."""
    env = await setup(dut, max_cycles=300_000)
    hit_lines = []
    for slice_index in range(env.num_slices):
        hit_lines += [env.lines_in_set(slice_index, set_index, 1, first_tag=9)[0]
                      for set_index in range(0, 64)]
    await warm(env, hit_lines)

    stalled = [env.cores[core] for core in range(12, 16)]
    for core in stalled:
        core.ready_probability = 0.0
    hot = 0
    hot_lines = [line for line in hit_lines if env.model.map.slice_of(line) == hot]
    stall_streams = [ConcurrentCore(env, core.index, hot_lines, 10**9, depth=16,
                                    mix=dict(read_once=1.0)) for core in stalled]
    for stream in stall_streams:
        env.hooks.append(stream.tick)
    await env.cycles(500)

    # readers of slice 0 and of the other slices apart, so a slow slice 0 cannot starve the rest
    readers = [env.cores[core] for core in range(12)]
    cold_lines = [line for line in hit_lines if line not in hot_lines]
    counter = LineCounter(env, readers)
    streams = [ConcurrentCore(env, core.index, hot_lines if core.index < 6 else cold_lines,
                              10**9, depth=16, mix=dict(read_once=1.0)) for core in readers]
    for stream in streams:
        env.hooks.append(stream.tick)
    await env.cycles(300)
    before = list(counter.by_slice)
    start = env.cycle
    await env.cycles(2000)
    cycles = env.cycle - start
    rates = [(after - first) / cycles for after, first in zip(counter.by_slice, before)]
    for stream in streams + stall_streams:
        env.hooks.remove(stream.tick)
    counter.detach()
    env.report("hit rate per slice beside four stalled readers",
               " ".join(f"{rate:.3f}" for rate in rates), "lines/cycle")
    for core in stalled:
        core.ready_probability = 1.0
    await env.quiesce(limit=100_000)
    slow = [index for index, rate in enumerate(rates) if rate < HIT_LINES_PER_CYCLE]
    assert not slow, f"slices {slow} below {HIT_LINES_PER_CYCLE} lines/cycle: {rates}"


# Plan review case 2: a miss waiting for its class's only way

@cocotb.test()
async def test_way_waiter_not_overtaken(dut):
    """Class 1 may use way 0 only; a parked miss is served before misses that arrive after it."""
    env = await setup(dut)
    await env.set_all_modes(masks=True)
    await env.set_way_mask(1, 0x0001)
    lines = env.lines_in_set(3, 60, 24)
    order = []

    def record(txn):
        env._progress(txn)
        if txn.line in lines and txn.op == Op.READ_SHARED:
            order.append(txn)

    for core in env.cores:
        core.on_complete = record

    first = env.cores[1].issue(Op.READ_SHARED, lines[0], 1)
    await env.cycles(5)
    second = env.cores[2].issue(Op.READ_SHARED, lines[1], 1)
    await env.cycles(5)
    parked = env.cores[3].issue(Op.READ_SHARED, lines[2], 1)
    later = []
    for index, line in enumerate(lines[3:14]):
        await env.cycles(90)
        later.append(env.cores[4 + index % 12].issue(Op.READ_SHARED, line, 1))
    for txn in [first, second, parked] + later:
        await txn.done.wait()
    await env.quiesce()
    for core in env.cores:
        core.on_complete = env._progress
    ahead = [txn.describe() for txn in order[:order.index(parked)] if txn in later]
    env.report("misses issued after the parked one that finished before it", len(ahead))
    assert not ahead, f"the parked miss was overtaken by {ahead}"
