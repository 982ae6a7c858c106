"""Coherence flows and the memory side under conditions the other tests leave out."""

import random

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi.constants import AxiResp

from tb import regs
from tb.env import Env
from tb.memory import write_burst
from tb.messages import LINE_BYTES, REQ_CREDITS, Err, Op, Priv, SnpKind, beat_of
from tb.model import ATOMIC_CAS, atomic_bytes
from tb.traffic import ConcurrentCore, directory_probe, run_concurrent
from test_errors import KIND_READ, KIND_WRITE

OKAY, SLVERR, DECERR = 0, 2, 3
WRITEBACK_ENTRIES = 40
RESPONSE_LINE_CAP = 8
# whole lines that the router's six-beat output FIFO of one agent takes
ROUTER_LINES = 3


class ShuffledMemory:
    """AXI memory that answers reads and writes in any order, interleaves the read beats of
    different IDs and can fail a single read beat or a write with either error code."""

    def __init__(self, env, latency=(10, 60), gap=0.25, interleave=0.5):
        self.env = env
        self.latency = latency
        # writes take the read latency unless a test gives them their own
        self.write_latency = None
        self.gap = gap
        self.interleave = interleave
        self.rng = random.Random(env.seed * 17 + 5)
        self.beat_errors = {}
        self.write_errors = {}
        self.held_writes = set()
        self.reordered_reads = 0
        self.interleaved_reads = 0
        self.reordered_writes = 0
        self.write_responses = {}
        self.serving = set()
        for part in env.memory.slices:
            part.read_if._process_read = lambda part=part: self._reads(part)
            part.write_if._process_write = lambda part=part: self._writes(part)
            # The library starts its processes when it is built and restarts them only
            # after an edge of rst_n. A start with rst_n already low has none, so we
            # restart them here, or the library's in-order memory would keep serving.
            part.read_if.assert_reset()
            part.write_if.assert_reset()

    def _fail(self, message):
        self.env.scoreboard.fail(message)

    async def _reads(self, part):
        env = self.env
        self.serving.add(("read", part.slice_index))
        port = part.read_if
        waiting = []
        busy_ids = set()

        async def respond():
            while True:
                await RisingEdge(env.dut.clk)
                if not port.r_channel.empty() or self.rng.random() < self.gap:
                    continue
                ready = [item for item in waiting if item["due"] <= env.cycle]
                if not ready:
                    continue
                fresh = [item for item in ready if item["beat"] == 0]
                if fresh and len(fresh) < len(ready) and self.rng.random() < self.interleave:
                    ready = fresh
                item = self.rng.choice(ready)
                if item is not waiting[0] and item["beat"] == 0:
                    self.reordered_reads += 1
                if item["beat"] == 0 and any(other["beat"] == 1 for other in waiting):
                    self.interleaved_reads += 1
                line = item["line"]
                if item["data"] is None:
                    item["data"] = port.mem[line * LINE_BYTES:(line + 1) * LINE_BYTES]
                beat = item["beat"]
                if line in self.beat_errors:
                    resp = self.beat_errors[line].get(beat, OKAY)
                else:
                    resp = SLVERR if line in env.memory.read_errors else OKAY
                word = port.r_channel._transaction_obj()
                word.rid = item["arid"]
                word.rlast = beat == 1
                word.rresp = AxiResp(resp)
                # a failed beat carries noise, which must never reach a core or the array
                word.rdata = self.rng.getrandbits(256) if resp else beat_of(item["data"], beat)
                port.r_channel.send_nowait(word)
                item["beat"] += 1
                if item["beat"] == 2:
                    waiting.remove(item)
                    busy_ids.discard(item["arid"])
                    part.reads_outstanding.pop(line, None)

        port.responder = cocotb.start_soon(respond())
        while True:
            request = await port.ar_channel.recv()
            arid = int(request.arid)
            address = int(request.araddr)
            line = address // LINE_BYTES
            part.read_count += 1
            env.scoreboard.memory_read(part.slice_index, arid, address, int(request.arlen),
                                       int(request.arsize), int(request.arburst))
            if arid >= env.trackers:
                self._fail(f"slice {part.slice_index} AR id {arid} names no tracker")
            if arid in busy_ids:
                self._fail(f"slice {part.slice_index} AR id {arid} reused before its last R beat")
            busy_ids.add(arid)
            part.reads_outstanding[line] = arid
            waiting.append(dict(due=env.cycle + self.rng.randint(*self.latency), arid=arid,
                                line=line, beat=0, data=None))

    async def _writes(self, part):
        env = self.env
        self.serving.add(("write", part.slice_index))
        port = part.write_if
        written = []
        busy_ids = set()

        async def respond():
            while True:
                await RisingEdge(env.dut.clk)
                if not port.b_channel.empty() or self.rng.random() < self.gap:
                    continue
                ready = [item for item in written if item["due"] <= env.cycle
                         and item["line"] not in self.held_writes]
                if not ready:
                    continue
                item = self.rng.choice(ready)
                if item is not written[0]:
                    self.reordered_writes += 1
                written.remove(item)
                line = item["line"]
                resp = self.write_errors.get(line, SLVERR if line in env.memory.write_errors
                                             else OKAY)
                if resp == OKAY:
                    port.mem[line * LINE_BYTES:(line + 1) * LINE_BYTES] = item["data"]
                part.writes_outstanding.pop(line, None)
                busy_ids.discard(item["awid"])
                self.write_responses.setdefault(line, []).append(env.cycle)
                word = port.b_channel._transaction_obj()
                word.bid = item["awid"]
                word.bresp = AxiResp(resp)
                port.b_channel.send_nowait(word)

        port.responder = cocotb.start_soon(respond())
        while True:
            request = await port.aw_channel.recv()
            awid = int(request.awid)
            address = int(request.awaddr)
            line = address // LINE_BYTES
            env.scoreboard.memory_write_address(part.slice_index, awid, address,
                                                int(request.awlen), int(request.awsize),
                                                int(request.awburst))
            if awid >= WRITEBACK_ENTRIES:
                self._fail(f"slice {part.slice_index} AW id {awid} names no writeback entry")
            if awid in busy_ids:
                self._fail(f"slice {part.slice_index} AW id {awid} reused before its B")
            busy_ids.add(awid)
            part.writes_outstanding[line] = awid
            data = await write_burst(env, part.slice_index, port.w_channel, line,
                                     int(request.awlen))
            part.write_count += 1
            env.scoreboard.memory_write(part.slice_index, awid, line, data)
            latency = self.write_latency or self.latency
            written.append(dict(due=env.cycle + self.rng.randint(*latency), awid=awid,
                                line=line, data=data))


class ReadyStalls:
    """Longest run of cycles with RREADY or BREADY low under a valid beat, over all slices."""

    def __init__(self, env):
        self.env = env
        self.longest = dict(r=0, b=0)
        self.where = dict(r=None, b=None)
        self.runs = {(kind, index): 0 for kind in "rb" for index in range(env.num_slices)}
        env.hooks.append(self.tick)

    def tick(self):
        dut = self.env.dut
        for kind, index in self.runs:
            valid = getattr(dut, f"m{index}_axi_{kind}valid").value
            ready = getattr(dut, f"m{index}_axi_{kind}ready").value
            if str(valid) == "1" and str(ready) == "0":
                self.runs[kind, index] += 1
                if self.runs[kind, index] > self.longest[kind]:
                    self.longest[kind] = self.runs[kind, index]
                    self.where[kind] = (index, self.env.cycle)
            else:
                self.runs[kind, index] = 0


class HandshakeWatch:
    """A valid message held against ready low must stay valid and unchanged, on RDAT, RSP and
    SNP of every agent and on AR, AW and W of every slice."""

    def __init__(self, env):
        self.env = env
        self.stalled = {}
        self.stalls = 0
        driver = env.driver
        dut = env.dut
        self.agent_channels = [
            ("RDAT", dut.rdat_valid, "rdat_ready", driver.rdat_payload),
            ("RSP", dut.rsp_valid, "rsp_ready", driver.rsp_payload),
            ("SNP", dut.snp_valid, "snp_ready", driver.snp_payload)]
        self.axi_channels = [
            (f"slice {index} {name}", getattr(dut, f"m{index}_axi_{prefix}valid"),
             getattr(dut, f"m{index}_axi_{prefix}ready"),
             [getattr(dut, f"m{index}_axi_{prefix}{field}") for field in fields])
            for index in range(env.num_slices)
            for name, prefix, fields in (("AR", "ar", ("id", "addr")), ("AW", "aw", ("id", "addr")),
                                         ("W", "w", ("data", "last")))]
        env.hooks.append(self.tick)

    def _check(self, name, valid, ready, payload):
        held = self.stalled.get(name)
        if held is not None and (not valid or payload() != held):
            self.env.scoreboard.fail(f"{name}: valid message changed or dropped while ready was "
                                     f"low (cycle {self.env.cycle})")
        if valid and not ready:
            self.stalled[name] = payload()
            self.stalls += 1
        else:
            self.stalled.pop(name, None)

    def tick(self):
        read = self.env.driver._read
        for name, valid_handle, ready_name, payloads in self.agent_channels:
            valid = read(valid_handle) or 0
            ready = getattr(self.env.driver, ready_name)
            for index in range(len(payloads)):
                key = f"agent {index} {name}"
                if valid >> index & 1 or key in self.stalled:
                    self._check(key, valid >> index & 1, ready >> index & 1,
                                lambda handle=payloads[index]: read(handle))
        for name, valid_handle, ready_handle, fields in self.axi_channels:
            valid = read(valid_handle)
            if valid or name in self.stalled:
                self._check(name, valid, read(ready_handle),
                            lambda fields=fields: tuple(read(field) for field in fields))


async def start(dut, shuffled=True, **settings):
    settings.setdefault("latency", 40)
    settings.setdefault("max_cycles", 20_000)
    env = Env(dut, **settings)
    memory = ShuffledMemory(env) if shuffled else None
    await env.start()
    await env.wait_credits()
    if memory is not None:
        ports = len(env.memory.slices)
        assert len(memory.serving) == 2 * ports, (
            f"the shuffled memory serves {len(memory.serving)} of {2 * ports} ports")
    return env, memory


async def read_all_once(env, lines):
    """A ReadOnce of every line from the I/O agent at once; the scoreboard checks each."""
    txns = [env.io.issue(Op.READ_ONCE, line) for line in lines]
    for txn in txns:
        await txn.done.wait()
        assert txn.err == Err.NONE, f"{txn.describe()}: {txn.err.name}"
    await env.quiesce()


async def own_modified(env, core, lines):
    txns = [env.cores[core].issue(Op.READ_UNIQUE, line) for line in lines]
    for txn in txns:
        await txn.done.wait()
    for line in lines:
        env.cores[core].store(line)
    await env.quiesce()


def hold_rdat(env, agent_index, until):
    """Keep one agent's RDAT ready low until a cycle, with its SNP and RSP ready as usual."""
    driver = env.driver
    step = driver.step

    def held_step():
        step()
        if env.cycle < until[0]:
            driver.rdat_ready &= ~(1 << agent_index)
            driver._write(env.dut.rdat_ready, driver.rdat_ready)

    driver.step = held_step


@cocotb.test()
async def test_memory_answers_out_of_order(dut):
    """Twelve cores thrash three sets while memory reorders reads and writes and interleaves
    read beats of different IDs, with AR, AW and W ready random. Every message held by ready
    low must stay as it was, and the longest stretches of RREADY and BREADY low under a valid
    beat are reported."""
    env, memory = await start(dut, seed=301, ready_probability=0.7, memory_ready=0.6,
                              private_capacity=5, store_after_unique=0.8)
    # Half the requests from I are ReadUnique and a B takes up to 300 cycles, so that
    # several dirty victims of one slice wait for their B at once. The earlier traffic
    # (12 requests a core, 26 lines a set, writes as fast as reads, interleave 0.5)
    # reordered 1 or 2 writes and interleaved 8 reads, too close to the limits below.
    memory.latency = (5, 120)
    memory.write_latency = (5, 300)
    memory.gap = 0.1
    memory.interleave = 0.8
    lines = (env.lines_in_set(0, 21, 32) + env.lines_in_set(2, 77, 32)
             + env.lines_in_set(3, 78, 32))
    stalls = ReadyStalls(env)
    watch = HandshakeWatch(env)
    for core in range(1, 12, 2):
        env.cores[core].keep_on_snp_shared = False
    streams = [ConcurrentCore(env, core, lines, 24, depth=4,
                              mix=dict(read_once=0.15, read_unique=0.5))
               for core in range(12)]
    await run_concurrent(env, streams, settle=False)
    await env.quiesce()
    env.scoreboard.check_quiet()
    await directory_probe(env, lines, limit=4)
    await read_all_once(env, lines)
    env.report("probe reordered reads", memory.reordered_reads)
    env.report("probe interleaved reads", memory.interleaved_reads)
    env.report("probe reordered writes", memory.reordered_writes)
    for kind in "rb":
        env.report(f"probe longest {kind.upper()}READY low", stalls.longest[kind],
                   f"cycles (slice and cycle {stalls.where[kind]})")
    assert watch.stalls >= 100, f"only {watch.stalls} messages waited for ready"
    assert (memory.reordered_reads >= 20 and memory.interleaved_reads >= 6
            and memory.reordered_writes >= 2), "the memory seldom reordered, so the test showed little"


@cocotb.test()
async def test_clean_comp_after_own_write_response(dut):
    """Twelve Dirty lines of one slice are cleaned at once while memory returns B responses in
    a shuffled order, some with SLVERR or DECERR. Every Comp must follow the B of its own line
    and carry ErrWrite exactly when that B failed."""
    env, memory = await start(dut, seed=310)
    memory.latency = (5, 160)
    memory.gap = 0.0
    lines = [env.lines_in_set(2, set_index, 1)[0] for set_index in range(130, 142)]
    owners = [env.cores[index] for index in range(len(lines))]
    for txn in [core.issue(Op.READ_UNIQUE, line) for core, line in zip(owners, lines)]:
        await txn.done.wait()
    for core, line in zip(owners, lines):
        core.store(line)
    for txn in [core.evict(line) for core, line in zip(owners, lines)]:
        await txn.done.wait()
    await env.quiesce()

    # the lines whose CleanShared fails stay Dirty, so only they are written by the CleanInvalid
    rounds = [(Op.CLEAN_SHARED, {lines[1]: SLVERR, lines[4]: DECERR, lines[7]: DECERR,
                                 lines[10]: SLVERR}),
              (Op.CLEAN_INVALID, {lines[1]: DECERR, lines[4]: OKAY, lines[7]: SLVERR,
                                  lines[10]: OKAY})]
    problems = []
    for op, errors in rounds:
        memory.write_errors = dict(errors)
        memory.write_responses.clear()
        txns = [env.cores[(index + 5) % 16].issue(op, line) for index, line in enumerate(lines)]
        for txn in txns:
            await txn.done.wait()
        for txn in txns:
            responses = memory.write_responses.get(txn.line, [])
            failed = errors.get(txn.line, OKAY) != OKAY
            expected = Err.WRITE if failed else Err.NONE
            if txn.err != expected:
                problems.append(f"{txn.describe()}: {txn.err.name}, expected {expected.name}")
            written = op == Op.CLEAN_SHARED or txn.line in errors
            if written and not responses:
                problems.append(f"{txn.describe()}: no memory write of the Dirty line")
            elif responses and txn.done_cycle <= responses[-1]:
                problems.append(f"{txn.describe()}: Comp at {txn.done_cycle} before its B at "
                                f"{responses[-1]}")
        await env.quiesce()
        status = await env.apb.read(regs.ERR_STATUS)
        if status & 0xF1 != KIND_WRITE << 4 | 1:
            problems.append(f"{op.name}: ERR_STATUS {status:#x}, expected a memory write error")
        await env.apb.write(regs.ERR_STATUS, 1)
    memory.write_errors = {}
    env.report("probe reordered writes", memory.reordered_writes)
    assert memory.reordered_writes >= 6, "too few B responses were reordered"
    assert not problems, "; ".join(problems)
    await read_all_once(env, lines)


@cocotb.test()
async def test_read_errors_among_interleaved_beats(dut):
    """Eight cores miss on 48 lines at once with every read type and atomics while memory
    interleaves R beats, and one beat of every third line fails with SLVERR or DECERR. Only
    those lines get ErrData on every beat, and only they are read again. With RDAT ready always
    high, the two beats of every line come in consecutive cycles."""
    env, memory = await start(dut, seed=311)
    memory.latency = (20, 60)
    memory.gap = 0.0
    lines = [line for set_index in range(150, 162) for line in env.lines_in_set(1, set_index, 4)]
    rng = random.Random(311)
    failing = set(lines[::3])
    for line in failing:
        memory.beat_errors[line] = {rng.randrange(2): rng.choice((SLVERR, DECERR))}
        env.memory.read_errors.add(line)
    reads = {}
    memory_read = env.scoreboard.memory_read

    def counted_read(slice_index, arid, address, length, size, burst):
        line = address // LINE_BYTES
        reads[line] = reads.get(line, 0) + 1
        memory_read(slice_index, arid, address, length, size, burst)

    env.scoreboard.memory_read = counted_read
    # a CleanUnique from a core without the line is served as ReadUnique
    ops = (Op.READ_SHARED, Op.READ_UNIQUE, Op.READ_ONCE, Op.ATOMIC, Op.CLEAN_UNIQUE)
    txns = []
    for index, line in enumerate(lines):
        op = ops[index % len(ops)]
        fields = dict(atomic_op=0, atomic_size=1, operand=index) if op == Op.ATOMIC else {}
        txns.append(env.cores[index % 8].issue(op, line, **fields))
    problems = []
    for txn in txns:
        await txn.done.wait()
        beats = 1 if txn.op == Op.ATOMIC else 2
        errors = [txn.beat_err.get(beat) for beat in range(beats)]
        if txn.line in failing:
            wrong = any(error != Err.DATA for error in errors) or txn.grant != Priv.I
        else:
            wrong = txn.err != Err.NONE
        if wrong or env.cores[txn.agent].state(txn.line) != Priv.I and txn.line in failing:
            problems.append(f"{txn.describe()}: beat errors {errors}, state {txn.grant}, core "
                            f"holds {env.cores[txn.agent].state(txn.line).name}")

        # every agent takes RDAT in every cycle, so a line's beats come in consecutive cycles
        if beats == 2 and txn.done_cycle != txn.first_beat_cycle + 1:
            problems.append(f"{txn.describe()}: beats in cycles {txn.first_beat_cycle} and "
                            f"{txn.done_cycle}")
    await env.quiesce()
    status = await env.apb.read(regs.ERR_STATUS)
    logged = ((await env.apb.read(regs.ERR_ADDR_HI)) & 0xFF) << 32 | await env.apb.read(
        regs.ERR_ADDR_LO)
    if status & 0xF1 != KIND_READ << 4 | 1 or logged not in failing:
        problems.append(f"ERR_STATUS {status:#x} with line {logged:#x}, expected a memory read "
                        "error of a failing line")
    await env.apb.write(regs.ERR_STATUS, 1)
    env.report("probe interleaved reads", memory.interleaved_reads)
    memory.beat_errors.clear()
    env.memory.read_errors.clear()
    await read_all_once(env, lines)
    for line in lines:
        expected = 2 if line in failing else 1
        if reads.get(line) != expected:
            problems.append(f"line {line:#x} read {reads.get(line)} times, expected {expected}")
    assert memory.interleaved_reads >= 10, "too few interleaved read beats"
    assert not problems, "; ".join(problems[:12])


@cocotb.test()
async def test_requests_wait_for_held_victim_write(dut):
    """A dirty victim's B is held for 250 cycles while other writes complete. A ReadShared, a
    CleanShared and a ReadOnce of the line must all wait for that B."""
    env, memory = await start(dut, seed=302)
    # class 0 may use way 0 only, so the next miss in the set evicts the dirty line
    await env.set_mode(1, masks=True)
    await env.set_way_mask(0, 0x0001)
    victim = env.lines_in_set(1, 40, 1)[0]
    await own_modified(env, 3, [victim])
    await env.cores[3].wait_evicted(victim)
    memory.held_writes.add(victim)

    fillers = env.lines_in_set(1, 40, 4, first_tag=9)
    part = env.memory.slices[1]
    for index, line in enumerate(fillers):
        await env.cores[index % 8 + 4].request(Op.READ_ONCE, line)
        if victim in part.writes_outstanding:
            break
    assert victim in part.writes_outstanding, "the dirty line was never evicted"

    # another line's write must still complete meanwhile
    other = env.lines_in_set(1, 41, 1)[0]
    await env.cores[4].request(Op.READ_UNIQUE, other)
    env.cores[4].store(other)
    clean = await env.cores[4].request(Op.CLEAN_SHARED, other)
    assert clean.err == Err.NONE and victim in part.writes_outstanding

    reader = env.cores[6].issue(Op.READ_SHARED, victim)
    cleaner = env.cores[7].issue(Op.CLEAN_SHARED, victim)
    once = env.io.issue(Op.READ_ONCE, victim)
    await env.cycles(250)
    waiting = [txn.describe() for txn in (reader, cleaner, once) if txn.done.is_set()]
    assert not waiting, f"finished before the victim's B: {waiting}"
    released = env.cycle
    memory.held_writes.discard(victim)
    for txn in (reader, cleaner, once):
        await txn.done.wait()
        assert txn.err == Err.NONE, f"{txn.describe()}: {txn.err.name}"
        assert txn.done_cycle > released
    await env.quiesce()
    env.scoreboard.check_quiet()
    assert env.memory.store.line(victim) == env.scoreboard.current(victim), \
        "memory does not hold the victim's data after the CleanShared"


@cocotb.test()
async def test_snoop_data_ahead_of_answer(dut):
    """Core 5 sends its snoop data before the SRSP, with its beats apart, while it also writes
    other lines back. Readers, an atomic, a CleanShared and a victim take the data."""
    env, _ = await start(dut, seed=305, shuffled=False)
    owner = env.cores[5]
    targets = env.lines_in_set(0, 60, 5)
    spare = env.lines_in_set(1, 61, 4)
    await own_modified(env, 5, targets + spare)
    early = []

    def data_first():
        for position, pending in enumerate(owner.pending_snoops):
            due, line, srsp, beats = pending
            if not beats:
                continue
            owner.wdat_queue.append(beats[0])
            owner.delayed_wdat.append((env.cycle + 5, beats[1]))
            owner.pending_snoops[position] = (max(due, env.cycle) + 12, line, srsp, [])
            early.append(line)

    env.hooks.append(data_first)
    requests = [env.cores[6].issue(Op.READ_SHARED, targets[0]),
                env.cores[7].issue(Op.READ_UNIQUE, targets[1]),
                env.cores[8].issue(Op.ATOMIC, targets[2], atomic_op=0, atomic_size=1, operand=3),
                env.cores[9].issue(Op.CLEAN_SHARED, targets[3]),
                env.io.issue(Op.READ_ONCE, targets[4])]
    requests += [owner.evict(line) for line in spare]
    for txn in requests:
        await txn.done.wait()
        assert txn.err == Err.NONE, f"{txn.describe()}: {txn.err.name}"
    await env.quiesce()

    # the victim case: the set's ways fill until one of core 5's lines is evicted
    for line in targets:
        if owner.state(line) == Priv.I:
            await own_modified(env, 5, [line])
    victims = env.lines_in_set(0, 60, 16, first_tag=20)
    await run_concurrent(env, [ConcurrentCore(env, core, victims[core - 10::6], 3, depth=1,
                                              mix=dict(read_once=1.0)) for core in range(10, 16)],
                         settle=False)
    await env.quiesce()
    env.hooks.remove(data_first)
    env.scoreboard.check_quiet()
    await read_all_once(env, targets + spare)
    assert len(early) >= 5, f"only {len(early)} snoops were answered with data first"


@cocotb.test()
async def test_atomics_racing_writers(dut):
    """Cores 0 to 7 read, own and write four lines while cores 8 to 11 run atomics of every
    operation on them, each core on its own word, two of them with late operands."""
    env, _ = await start(dut, seed=306, shuffled=False, ready_probability=0.8,
                         store_after_unique=0.8)
    lines = env.lines_in_set(3, 30, 2) + env.lines_in_set(1, 31, 2)
    rng = random.Random(306)
    answered = []

    async def atomics(core):
        for _ in range(8):
            line = rng.choice(lines)
            while env.cores[core].busy(line):
                await env.cycles(3)
            size = rng.randrange(2)
            offset = 16 * (core - 8) + 8 * rng.randrange(2)
            op = rng.randrange(7)
            operand = rng.getrandbits(64)
            compare = 0
            if op == ATOMIC_CAS and rng.random() < 0.6:
                current = env.scoreboard.current(line)
                compare = int.from_bytes(current[offset:offset + atomic_bytes(size)], "little")
            txn = env.cores[core].issue(Op.ATOMIC, line, atomic_op=op, atomic_size=size,
                                        offset=offset, operand=operand, compare=compare)
            await txn.done.wait()
            answered.append(txn)

    # odd writers give the line up on SnpShared, and two atomic cores send late operands
    for core in range(1, 8, 2):
        env.cores[core].keep_on_snp_shared = False
    env.cores[9].operand_delay = 25
    env.cores[11].operand_delay = 60
    writers = [ConcurrentCore(env, core, lines, 9, depth=2, mix=dict(read_once=0.1, evict=0.3))
               for core in range(8)]
    tasks = [cocotb.start_soon(atomics(core)) for core in range(8, 12)]
    await run_concurrent(env, writers, settle=False)
    for task in tasks:
        await task
    await env.quiesce()
    env.scoreboard.check_quiet()
    bad = [txn.describe() for txn in answered if txn.err != Err.NONE]
    assert not bad, f"atomics answered with errors: {bad}"
    await directory_probe(env, lines)
    await read_all_once(env, lines)


@cocotb.test()
async def test_snoop_after_held_read_data(dut):
    """Core 2 holds its RDAT ready low for 500 cycles after a ReadUnique and a ReadShared, while
    core 9 asks for both lines. Core 2 must have its data before any snoop for those lines."""
    env, _ = await start(dut, seed=307, shuffled=False)
    unique_line, shared_line = env.lines_in_set(2, 70, 1)[0], env.lines_in_set(3, 71, 1)[0]
    await env.cores[11].request(Op.READ_SHARED, shared_line)
    await env.quiesce()
    env.cores[2].store_after_unique = 1.0
    seen = []

    def watch(agent, channel, fields):
        line = fields.get("line_addr")
        if channel == "snp" and line in (unique_line, shared_line):
            seen.append((env.cycle, "snoop", line))
        if channel == "rdat" and fields["last"]:
            txn = agent.txns.get(fields["txn_id"])
            if txn is not None:
                seen.append((env.cycle, "data", txn.line))

    env.cores[2].listeners.append(watch)
    until = [env.cycle + 500]
    hold_rdat(env, 2, until)
    first = env.cores[2].issue(Op.READ_UNIQUE, unique_line)
    second = env.cores[2].issue(Op.READ_SHARED, shared_line)
    await env.cycles(60)
    thief = env.cores[9].issue(Op.READ_SHARED, unique_line)
    writer = env.cores[10].issue(Op.READ_UNIQUE, shared_line)
    await env.cycles(300)
    early = [txn.describe() for txn in (thief, writer) if txn.done.is_set()]
    assert not early, f"finished while core 2 had not taken its data: {early}"
    for txn in (first, second, thief, writer):
        await txn.done.wait()
        assert txn.err == Err.NONE, f"{txn.describe()}: {txn.err.name}"
    await env.quiesce()
    env.scoreboard.check_quiet()
    for line in (unique_line, shared_line):
        data = [cycle for cycle, kind, seen_line in seen if kind == "data" and seen_line == line]
        snoops = [cycle for cycle, kind, seen_line in seen
                  if kind == "snoop" and seen_line == line]
        assert data and snoops, f"line {line:#x}: data at {data}, snoops at {snoops}"
        assert snoops[0] > data[0], \
            f"line {line:#x}: snoop at cycle {snoops[0]} before the data at {data[0]}"
    assert env.cores[2].state(unique_line) == Priv.S
    assert thief.data == env.cores[2].lines[unique_line][1], "core 2's write did not reach core 9"


@cocotb.test()
async def test_writeback_from_a_sharer(dut):
    """A WriteBackDirty from a core that holds the line in S gets a plain Comp, logs nothing and
    leaves both sharers' bits set."""
    env, _ = await start(dut, seed=308, shuffled=False)
    line = env.lines_in_set(1, 50, 1)[0]
    for core in (3, 4):
        await env.cores[core].request(Op.READ_SHARED, line)
    await env.quiesce()
    writes = env.scoreboard.counts["memory_writes"]
    txn = await env.cores[3].request(Op.WRITE_BACK_DIRTY, line,
                                     writeback_data=env.memory.store.line(line))
    assert txn.response == "comp" and txn.err == Err.NONE, (txn.response, txn.err)
    await env.quiesce()
    status = await env.apb.read(regs.ERR_STATUS)
    assert not status & 1, f"the sharer's WriteBackDirty was logged (ERR_STATUS {status:#x})"

    start_index = len(env.scoreboard.snoop_log)
    upgrade = await env.cores[7].request(Op.READ_UNIQUE, line)
    assert upgrade.grant == Priv.E and upgrade.err == Err.NONE
    await env.quiesce()
    snooped = sorted(core for core, kind, snooped_line in env.scoreboard.snoop_log[start_index:]
                     if snooped_line == line and kind == SnpKind.INVALIDATE)
    assert snooped == [3, 4], f"ReadUnique snooped {snooped}, expected cores 3 and 4"
    assert env.scoreboard.counts["memory_writes"] == writes, "the line was written to memory"
    env.scoreboard.check_quiet()


@cocotb.test()
async def test_response_line_cap(dut):
    """Core 3 holds RDAT ready low and sends 43 ReadShared misses to slice 0. Eight lines fill
    its share of the response queue and three more wait in its output FIFO in the router, so 11
    requests are admitted and read memory. The other 32 fill its request buffer at the port and
    hold every REQ credit. Core 6 keeps reading in the same slice meanwhile."""
    env, _ = await start(dut, seed=309, shuffled=False)
    admitted = RESPONSE_LINE_CAP + ROUTER_LINES
    lines = [line for set_index in range(100, 122)
             for line in env.lines_in_set(0, set_index, 2)][:admitted + REQ_CREDITS]
    others = [line for set_index in range(130, 134) for line in env.lines_in_set(0, set_index, 2)]
    core = env.cores[3]
    until = [env.cycle + 10_000_000]
    hold_rdat(env, 3, until)
    reads = env.memory.slices[0].read_count
    txns = [core.issue(Op.READ_SHARED, line) for line in lines]
    await env.cycles(300)
    fetched = env.memory.slices[0].read_count - reads
    credits = core.req_credits
    assert fetched == admitted, \
        f"{fetched} of core 3's {len(lines)} misses reached memory, expected {admitted}"
    assert credits == REQ_CREDITS - len(lines) + fetched, \
        f"core 3 holds {credits} REQ credits after {fetched} requests were admitted"
    assert not core.req_queue, f"{len(core.req_queue)} of core 3's requests never left it"

    # another core's requests to the slice are still admitted
    passing = [env.cores[6].issue(Op.READ_SHARED, line) for line in others]
    for txn in passing:
        await txn.done.wait()
        assert txn.err == Err.NONE
    assert not any(txn.done.is_set() for txn in txns)

    until[0] = env.cycle
    for txn in txns:
        await txn.done.wait()
        assert txn.err == Err.NONE and txn.grant == Priv.S, f"{txn.describe()}: {txn.err.name}"
    await env.quiesce()
    env.scoreboard.check_quiet()


@cocotb.test()
async def test_clean_unique_crossing_held_victim(dut):
    """Cores 1 and 2 share a Dirty line in way 0 of its set. A miss of class 0, which may use
    way 0 only, evicts it while core 2 sends CleanUnique, at four offsets, and the victim's B
    is held. A CleanUnique that lost its copy is served as ReadUnique, and its memory read and
    data must wait for that B."""
    env, memory = await start(dut, seed=312)
    await env.set_mode(1, masks=True)
    await env.set_way_mask(0, 0x0001)
    problems = []
    # a negative offset sends the CleanUnique first
    for step, offset in enumerate((-6, 0, 3, 10)):
        line, filler = env.lines_in_set(1, 180 + step, 2)
        await own_modified(env, 1, [line])
        await env.cores[2].request(Op.READ_SHARED, line)
        await env.quiesce()
        memory.held_writes.add(line)
        if offset < 0:
            upgrade = env.cores[2].issue(Op.CLEAN_UNIQUE, line)
            await env.cycles(-offset)
            miss = env.cores[8].issue(Op.READ_ONCE, filler)
        else:
            miss = env.cores[8].issue(Op.READ_ONCE, filler)
            await env.cycles(offset)
            upgrade = env.cores[2].issue(Op.CLEAN_UNIQUE, line)
        await env.cycles(100)
        released = env.cycle
        memory.held_writes.discard(line)
        for txn in (miss, upgrade):
            await txn.done.wait()
            if txn.err != Err.NONE:
                problems.append(f"offset {offset}: {txn.describe()} got {txn.err.name}")
        if upgrade.response == "data" and upgrade.done_cycle <= released:
            problems.append(f"offset {offset}: CleanUnique data at {upgrade.done_cycle} before "
                            f"the victim's B was released at {released}")
        await env.quiesce()
        if line not in memory.write_responses:
            problems.append(f"offset {offset}: the Dirty victim was never written")
        env.scoreboard.check_quiet()
        env.report(f"probe CleanUnique at offset {offset}", upgrade.response)
    assert not problems, "; ".join(problems)
