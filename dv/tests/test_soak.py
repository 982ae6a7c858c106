"""Random soak: every request type at once beside maintenance, configuration changes and injected errors."""

import os
import random

import cocotb

from tb import inject, regs
from tb.counts import IRQ_CORE_MASK, RANDOM, CROSS
from tb.env import setup
from tb.messages import Op, Priv, Err, NUM_AGENTS, NUM_CORES
from tb.model import apply_atomic
from tb.traffic import ConcurrentCore, directory_probe
from test_random import EveryTypeCore, io_stream, split_footprint

RUN_TIMEOUT = 3600

START = 1
FLUSH_WAY, FLUSH_CLEAN_SHARED, FLUSH_CLEAN_INVALID = 0, 1, 2
BUSY, DONE, ERROR = 1, 2, 4
SCRUB_ENABLE = 1
KIND_TAG, KIND_DATA = 2, 4

# requests per core in one phase, and the default length of make test
PHASE_REQUESTS = 10
DEFAULT_LENGTH = 10
TAGS = 22
SETS_PER_SLICE = 2
# a flush that is still busy this long under traffic counts as a hang
FLUSH_LIMIT = 60_000


def soak_length():
    return int(os.environ.get("SMN_SOAK_LENGTH", str(DEFAULT_LENGTH)))


class Soak:
    """One soak run: its footprint, the injections it armed and what it expects of them."""

    def __init__(self, env, length):
        self.env = env
        self.length = length
        self.rng = random.Random(env.seed * 1009 + 17)
        rng = self.rng
        mapping = env.model.map
        self.first_set = rng.randrange(0, env.sets - SETS_PER_SLICE - 1)
        self.lines = [line for tag in range(1, TAGS + 1)
                      for set_index in range(self.first_set, self.first_set + SETS_PER_SLICE)
                      for slice_index in range(env.num_slices)
                      for line in env.lines_in_set(slice_index, set_index, 1, first_tag=tag)]
        self.stash_lines, self.atomic_lines = split_footprint(self.lines)

        # one set next to the footprint loses a way to a two-bit tag error
        self.bad_slice = rng.randrange(env.num_slices)
        self.bad_set = self.first_set + SETS_PER_SLICE
        self.bad_lines = env.lines_in_set(self.bad_slice, self.bad_set, 4)
        self.bad_set_broken = False
        assert all(mapping.set_of(line) != self.bad_set for line in self.lines)

        self.doubles = {index: [] for index in range(env.num_slices)}
        self.last_tag_arm = {}
        self.tag_singles = 0
        self.data_singles = 0
        self.logged = {}
        self.flush = None
        self.flushes = {FLUSH_WAY: 0, FLUSH_CLEAN_SHARED: 0, FLUSH_CLEAN_INVALID: 0}
        self.config_writes = 0
        self.counting = True
        self.finished = []
        self.streams = []
        self.traffic_done = False
        self.claimed = 0
        # actions a run can leave out while a known fault in them stands (flush_way)
        self.left_out = set(os.environ.get("SMN_SOAK_LEAVE_OUT", "").split(","))
        self._hook_scoreboard()
        for agent in env.agents:
            agent.on_complete = self._completed(agent.on_complete)

    # completed requests
    def _completed(self, previous):
        def record(txn):
            self.finished.append(txn)
            if previous is not None:
                previous(txn)
        return record

    # two-bit data error owners
    def _candidates(self, line):
        scoreboard = self.env.scoreboard
        base = scoreboard.current(line)
        values = [base]
        for item in scoreboard.pending.get(line, []):
            if item["kind"] == "stash":
                values.append(item["data"])
            else:
                values.append(apply_atomic(base, item["offset"], item["op"], item["size"],
                                           item["operand"], item["compare"])[1])
        values += [data for _, data in scoreboard.history.get(line, [])[-4:]]
        return values

    def _claim(self, line, seen, flagged=None):
        """Attribute a corrupted copy of line to one armed two-bit injection of its slice."""
        slice_index = self.env.model.map.slice_of(line)
        for arm in self.doubles[slice_index]:
            if arm["line"] is not None:
                continue
            if flagged is not None and flagged != [arm["beat"]]:
                continue
            for written in self._candidates(line):
                stored = inject.stored_line(written, inject.DATA_TWO, arm["bit"], arm["word"],
                                            arm["beat"])
                if flagged is None:
                    if stored == written or seen != stored:
                        continue
                else:
                    part = slice(32 * arm["beat"], 32 * arm["beat"] + 32)
                    if seen[part] != stored[part]:
                        continue
                arm["line"] = line
                self.claimed += 1
                self.env.scoreboard.data_error_stored(line, stored, [arm["beat"]])
                self.env.log.info("two-bit injection %s taken by line %#x", arm, line)
                return True
        return False

    def _hook_scoreboard(self):
        scoreboard = self.env.scoreboard
        plain_read = scoreboard.read_data
        plain_write = scoreboard.memory_write

        def read_data(txn):
            line = txn.line
            if txn.err == Err.DATA and line not in self.env.memory.read_errors and txn.data:
                flagged = sorted(beat for beat, error in txn.beat_err.items()
                                 if error == Err.DATA)
                known = scoreboard.uncorrectable.get(line)
                if known is None or tuple(flagged) != known[1] or any(
                        txn.data[32 * beat:32 * beat + 32] != known[0][32 * beat:32 * beat + 32]
                        for beat in flagged):
                    if not self._claim(line, txn.data, flagged):
                        scoreboard.fail(f"{txn.describe()}: ErrData on beats {flagged} that no "
                                        "armed two-bit injection of its slice explains")
            plain_read(txn)
            if txn.err == Err.NONE and txn.response == "data":
                scoreboard.data_error_replaced(line)

        def memory_write(slice_index, awid, line, data):
            known = scoreboard.uncorrectable.get(line)
            if known is not None and data != known[0]:
                if scoreboard.matches(line, data):
                    # a later line write replaced the bad copy where the ports could not see it
                    scoreboard.data_error_replaced(line)
                else:
                    scoreboard.data_error_replaced(line)
                    self._claim(line, data)
            elif known is None and not scoreboard.matches(line, data):
                self._claim(line, data)
            plain_write(slice_index, awid, line, data)

        scoreboard.read_data = read_data
        scoreboard.memory_write = memory_write

    # APB actions under traffic
    # Only the chaos loop drives APB while a phase runs, because two coroutines on the one
    # driver would interleave their transfers.
    async def poll_log(self):
        env = self.env
        status = await env.apb.read(regs.ERR_STATUS)
        if not status & 1:
            return
        info = await env.apb.read(regs.ERR_INFO)
        kind = (status >> 4) & 0xF
        slice_index = info & 0xF
        set_index = (info >> 18) & 0x7FF
        way = (info >> 4) & 0xF
        in_footprint = self.first_set <= set_index < self.first_set + SETS_PER_SLICE
        allowed = ((kind == KIND_DATA and self.doubles[slice_index] and in_footprint)
                   or (kind == KIND_TAG and self.bad_set_broken and slice_index == self.bad_slice
                       and set_index == self.bad_set and way == 0))
        if not allowed:
            low = await env.apb.read(regs.ERR_ADDR_LO)
            high = await env.apb.read(regs.ERR_ADDR_HI)
            env.scoreboard.fail(f"error log kind {kind}, info {info:#x}, line "
                                f"{(high & 0xFF) << 32 | low:#x}: no injection explains it")
        self.logged[kind] = self.logged.get(kind, 0) + 1
        await env.apb.write(regs.ERR_STATUS, 1)

    async def poll_flush(self):
        if self.flush is None:
            return
        env = self.env
        status = await env.apb.read(regs.FLUSH_STATUS)
        kind, started = self.flush
        if status & BUSY:
            if env.cycle - started > FLUSH_LIMIT:
                env.scoreboard.fail(f"flush of kind {kind} still busy after {FLUSH_LIMIT} cycles")
            return
        if status != DONE:
            env.scoreboard.fail(f"flush of kind {kind} ended with RegFlushStatus {status:#x}")
        self.flush = None

    async def start_flush(self, kind):
        env = self.env
        rng = self.rng
        if kind == FLUSH_WAY:
            value = (rng.randrange(env.num_slices) | rng.randrange(16) << 4
                     | (self.first_set + rng.randrange(SETS_PER_SLICE)) << 16)
            await env.apb.write(regs.FLUSH_WAY, value)
            detail = f"RegFlushWay {value:#x}"
        else:
            first_tag = rng.randint(1, TAGS)
            last_tag = min(TAGS, first_tag + rng.randint(0, 1))
            first = first_tag << 10 | self.first_set << 2
            # the end runs into the broken set, one past the footprint
            last = last_tag << 10 | (self.first_set + SETS_PER_SLICE) << 2 | 3
            await self._set_range(first, last)
            detail = f"lines {first:#x} to {last:#x}"
        await env.apb.write(regs.FLUSH_CTRL, START | kind << 1)
        env.log.info("flush of kind %d (%s) started at cycle %d", kind, detail, env.cycle)
        self.flush = (kind, env.cycle)
        self.flushes[kind] += 1

    async def _set_range(self, first, last):
        apb = self.env.apb
        await apb.write(regs.FLUSH_START_LO, (first << 6) & 0xFFFF_FFC0)
        await apb.write(regs.FLUSH_START_HI, (first << 6) >> 32 & 0x3FFF)
        await apb.write(regs.FLUSH_END_LO, (last << 6) & 0xFFFF_FFC0)
        await apb.write(regs.FLUSH_END_HI, (last << 6) >> 32 & 0x3FFF)

    def _late(self):
        """Injections whose firing must be seen stop in the last quarter of a phase."""
        wanted = sum(stream.count for stream in self.streams)
        return len(self.finished) * 4 >= wanted * 3

    async def act(self):
        env = self.env
        rng = self.rng
        roll = rng.random()
        slice_index = rng.randrange(env.num_slices)
        if roll < 0.15:
            mask = rng.getrandbits(16) or 1 << rng.randrange(16)
            await env.set_way_mask(rng.randrange(4), mask)
            self.config_writes += 1
        elif roll < 0.3:
            await env.set_quota(rng.randrange(4), rng.randint(0, 16))
            self.config_writes += 1
        elif roll < 0.33:
            await env.set_seed(slice_index, rng.randrange(1, 1 << 16))
            self.config_writes += 1
        elif roll < 0.36:
            await env.apb.write(regs.TRACKER_LIMIT, rng.randint(1, env.trackers - 2))
            self.config_writes += 1
        elif roll < 0.38:
            env.memory.slices[slice_index].latency = rng.randint(20, 300)
        elif roll < 0.45:
            enable = SCRUB_ENABLE if rng.random() < 0.7 else 0
            await env.apb.write(regs.SCRUB_CTRL, enable | rng.randrange(64) << 16)
        elif roll < 0.55:
            bit, word, beat = rng.randrange(inject.DATA_CODE_BITS), rng.randrange(4), rng.randrange(2)
            await env.apb.write(regs.ERR_INJECT, inject.register(slice_index, inject.DATA_ONE,
                                                                 bit, word, beat))
            self.data_singles += 1
        elif roll < 0.62:
            bit, word, beat = rng.randrange(inject.DATA_CODE_BITS), rng.randrange(4), rng.randrange(2)
            await env.apb.write(regs.ERR_INJECT, inject.register(slice_index, inject.DATA_TWO,
                                                                 bit, word, beat))
            self.doubles[slice_index].append(dict(bit=bit, word=word, beat=beat, line=None,
                                                  cycle=env.cycle))
        elif roll < 0.72:
            last = self.last_tag_arm.get(slice_index)
            if self._late() or (last is not None and env.cycle - last < 150):
                return
            width = inject.tag_code_bits(env.num_slices, env.sets)
            await env.apb.write(regs.ERR_INJECT, inject.register(slice_index, inject.TAG_ONE,
                                                                 rng.randrange(width)))
            self.last_tag_arm[slice_index] = env.cycle
            self.tag_singles += 1
        elif self.flush is None:
            kinds = [FLUSH_CLEAN_SHARED]
            if not self.counting:
                # a flush step's SnpInvalidate would pass for a victim in the count check
                kinds.append(FLUSH_CLEAN_INVALID)
                if "flush_way" not in self.left_out:
                    kinds.append(FLUSH_WAY)
            await self.start_flush(rng.choice(kinds))

    async def chaos(self):
        env = self.env
        while not self.traffic_done:
            await env.cycles(self.rng.randint(10, 80))
            await self.poll_log()
            await self.poll_flush()
            if not self.traffic_done:
                await self.act()
        while self.flush is not None:
            await env.cycles(40)
            await self.poll_flush()
        await self.poll_log()

    # phases
    async def configure(self):
        """Slice modes, agent and memory back-pressure and memory latency for one phase."""
        env = self.env
        rng = self.rng
        for slice_index in range(env.num_slices):
            await env.set_mode(slice_index, secure=rng.random() < 0.5, masks=rng.random() < 0.5)
        self.counting = rng.random() < 0.6
        env.counts.enabled = self.counting
        for agent in env.agents:
            agent.ready_probability = rng.choice((1.0, rng.uniform(0.3, 1.0)))
        env.memory.set_ready(rng.choice((1.0, rng.uniform(0.3, 1.0))))
        for part in env.memory.slices:
            part.latency = rng.randint(20, 300)
        env.memory.write_latency = rng.randint(20, 300)
        env.log.info("phase: modes %s, counting %s, latencies %s",
                     [(slice.config.secure, slice.config.masks_on) for slice in env.model.slices],
                     self.counting, [part.latency for part in env.memory.slices])

    async def resync_counts(self):
        """Load the count registers into the count model after a phase that did not check them."""
        env = self.env
        model = env.counts.model
        read = env.apb.read
        for cls in range(16):
            model.counts[RANDOM][cls] = await read(regs.per_class(regs.RAND_COUNT, cls))
            model.counts[CROSS][cls] = await read(regs.per_class(regs.XCORE_COUNT, cls))
        for agent in range(NUM_AGENTS):
            model.caused[agent] = await read(regs.per_agent(regs.CAUSED_COUNT, agent))
            model.received[agent] = await read(regs.per_agent(regs.RECEIVED_COUNT, agent))
        model.alarms = [await read(regs.RAND_ALARM), await read(regs.XCORE_ALARM)]
        model.irq_status = await read(regs.IRQ_STATUS) & IRQ_CORE_MASK
        env.counts.observer.reset()
        env.counts.used = 0

    async def phase(self, count):
        env = self.env
        rng = self.rng
        await self.configure()
        lines = self.lines + (self.bad_lines if self.bad_set_broken else [])
        mix = dict(read_once=rng.uniform(0.05, 0.2), read_unique=rng.uniform(0.2, 0.5),
                   evict=rng.uniform(0.1, 0.3), store=rng.uniform(0.5, 0.9))
        self.streams = [EveryTypeCore(env, core, lines, count, self.atomic_lines,
                                      cls=rng.randrange(4), depth=rng.randint(2, 8),
                                      rate=rng.uniform(0.3, 1.0), mix=dict(mix))
                        for core in range(NUM_CORES)]
        for core in env.cores:
            core.stash_accept = rng.random()
        sent = []
        self.finished = []
        self.traffic_done = False
        tasks = [cocotb.start_soon(stream.run()) for stream in self.streams]
        tasks.append(cocotb.start_soon(io_stream(env, lines, self.stash_lines,
                                                 max(4, count * 2), sent)))
        chaos = cocotb.start_soon(self.chaos())
        for task in tasks:
            await task
        self.traffic_done = True
        await chaos
        await env.quiesce()
        env.scoreboard.check_quiet()
        self.check_answers()
        await directory_probe(env, self.lines, limit=4)
        if not self.counting:
            await self.resync_counts()

    def check_answers(self):
        """Every request answered without error, but those an injection or the broken set explains."""
        wrong = []
        for txn in self.finished:
            if txn.response in ("local", "reset") or txn.err == Err.NONE:
                continue
            slice_index = self.env.model.map.slice_of(txn.line)
            if txn.err == Err.TAG and txn.line in self.bad_lines and self.bad_set_broken:
                continue
            if txn.err == Err.DATA and self.doubles[slice_index]:
                continue
            wrong.append(f"{txn.describe()} {Err(txn.err).name}")
        if wrong:
            self.env.scoreboard.fail(f"{len(wrong)} requests answered with errors, first {wrong[:4]}")

    async def break_set(self):
        """Arm a two-bit tag error in a quiet slice and let one fill of an empty set take it."""
        env = self.env
        await env.apb.write(regs.ERR_INJECT, inject.register(self.bad_slice, inject.TAG_TWO,
                                                             self.rng.randrange(8)))
        await env.cycles(regs.CONFIG_DELAY + 2)
        await env.io.request(Op.READ_ONCE, self.bad_lines[0])
        await env.quiesce()
        self.bad_set_broken = True
        txn = await env.io.request(Op.READ_ONCE, self.bad_lines[0])
        await env.quiesce()
        assert txn.err == Err.TAG, f"miss in the broken set answered {Err(txn.err).name}"
        await self.poll_log()
        assert self.logged.get(KIND_TAG), "the broken tag way was not logged"

    # the end
    async def clean_everything(self, lines):
        """CleanInvalid of every line from the I/O agent, many at once."""
        env = self.env
        queue = list(lines)
        sent = []
        while queue or env.io.txns:
            while queue and env.io.outstanding() < 24 and not env.io.busy(queue[-1]):
                sent.append(env.io.issue(Op.CLEAN_INVALID, queue.pop()))
            await env.cycles(4)
        await env.quiesce()
        wrong = [txn.describe() for txn in sent if txn.err != Err.NONE]
        assert not wrong, f"CleanInvalid answered with errors: {wrong[:4]}"

    async def read_everything(self, lines):
        """ReadOnce of every line over all agents; each one must miss."""
        env = self.env
        before = env.scoreboard.counts["memory_reads"]
        queues = [list(lines[index::len(env.agents)]) for index in range(len(env.agents))]
        while any(queues) or any(agent.txns for agent in env.agents):
            for agent, queue in zip(env.agents, queues):
                if queue and agent.outstanding() < 8 and not agent.busy(queue[-1]):
                    agent.issue(Op.READ_ONCE, queue.pop())
            await env.cycles(4)
        await env.quiesce()
        reads = env.scoreboard.counts["memory_reads"] - before
        assert reads == len(lines), f"{len(lines) - reads} lines stayed in the cache after the flush"

    async def finish(self):
        env = self.env
        scoreboard = env.scoreboard
        await env.apb.write(regs.SCRUB_CTRL, 0)
        await env.cycles(regs.CONFIG_DELAY + 2)
        env.counts.enabled = False
        await self.clean_everything(self.lines)

        held = [(hex(line), core.index) for line in self.lines + self.bad_lines
                for core in env.cores if core.state(line) != Priv.I]
        assert not held, f"lines still in private caches after CleanInvalid: {held[:8]}"
        assert not scoreboard.pending, f"writes never shown: {list(scoreboard.pending)[:4]}"
        stale = [hex(line) for line in self.lines + self.bad_lines
                 if env.memory.store.line(line) != scoreboard.current(line)]
        assert not stale, f"memory does not hold the latest data of {len(stale)} lines: {stale[:8]}"

        corrected = await env.apb.read(regs.TAG_CORR_COUNT)
        await self.read_everything(self.lines)
        await self.poll_log()
        dropped = await env.apb.read(regs.ERR_DROP_COUNT)
        data_corrected = await env.apb.read(regs.DATA_CORR_COUNT)
        env.report("soak tag corrections", f"{corrected} of {self.tag_singles} armed")
        env.report("soak data corrections", data_corrected)
        env.report("soak two-bit data injections", f"{sum(map(len, self.doubles.values()))} armed, "
                                                   f"{self.claimed} seen")
        env.report("soak errors logged", f"{self.logged} dropped {dropped}")
        env.report("soak flushes", " ".join(f"kind{kind}={count}"
                                           for kind, count in self.flushes.items()))
        env.report("soak configuration writes", self.config_writes)
        env.report("soak traffic counts", " ".join(f"{key}={value}" for key, value in
                                                  scoreboard.counts.items()))
        assert corrected == self.tag_singles, (
            f"RegTagCorrCount {corrected} after {self.tag_singles} one-bit tag injections")


async def soak(dut, seed=None, length=None):
    length = length if length is not None else soak_length()
    env = await setup(dut, seed=seed, private_capacity=10, store_after_unique=0.6,
                      max_cycles=20_000 + 2_000 * length)
    run = Soak(env, length)
    # one class below the full quota keeps the count check's random-tier range on, because a
    # quota changed under traffic leaves the tier of a cross-core victim unknown at the ports
    await env.set_quota(15, 8)
    env.log.info("soak seed %d length %d, sets %d-%d, broken set %d in slice %d", env.seed,
                 length, run.first_set, run.first_set + SETS_PER_SLICE - 1, run.bad_set,
                 run.bad_slice)
    await run.break_set()
    remaining = length
    while remaining > 0:
        count = min(PHASE_REQUESTS, remaining)
        await run.phase(count)
        remaining -= count
    await run.finish()


@cocotb.test()
async def test_soak(dut):
    """Seed from SMN_SEED and length from SMN_SOAK_LENGTH (requests per core)."""
    await soak(dut)


# Failing seeds and their reduced cases

@cocotb.test()
async def test_soak_seed_8(dut):
    """Seed 8 at length 20: a way flush in mid-traffic."""
    await soak(dut, seed=8, length=20)


@cocotb.test()
async def test_flush_way_under_traffic(dut):
    """Every way of one busy set flushed in turn while 16 cores read, write and evict its lines."""
    env = await setup(dut, private_capacity=10, store_after_unique=0.6, max_cycles=60_000)
    slice_index, set_index = 0, 40
    lines = env.lines_in_set(slice_index, set_index, 24)
    streams = [ConcurrentCore(env, core, lines, 20, depth=4) for core in range(NUM_CORES)]
    for stream in streams:
        env.hooks.append(stream.tick)
    way = 0
    flushed = 0
    while any(stream.issued < stream.count for stream in streams):
        await env.apb.write(regs.FLUSH_WAY, slice_index | way << 4 | set_index << 16)
        await env.apb.write(regs.FLUSH_CTRL, START | FLUSH_WAY << 1)
        start = env.cycle
        env.log.info("flush of way %d started at cycle %d", way, start)
        while (status := await env.apb.read(regs.FLUSH_STATUS)) & BUSY:
            assert env.cycle - start < FLUSH_LIMIT, f"way flush still busy after {FLUSH_LIMIT} cycles"
        assert status == DONE, f"way flush ended with RegFlushStatus {status:#x}"
        way = (way + 1) % 16
        flushed += 1
    for stream in streams:
        env.hooks.remove(stream.tick)
    await env.quiesce()
    env.scoreboard.check_quiet()
    env.report("ways flushed under traffic", flushed)
    await directory_probe(env, lines)
