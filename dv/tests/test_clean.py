"""CleanShared and CleanInvalid: every directory case, write errors, traffic on the line."""

import cocotb

from tb import regs
from tb.env import setup
from tb.messages import Op, Priv, Err, RspKind, SnpKind
from tb.traffic import ConcurrentCore, final_sweep, run_concurrent

KIND_WRITE = 6
IRQ_ERROR = 1 << 16
# The fills that bring a line into its directory case do not depend on when memory
# answers them, so they get a 20-cycle memory. Memory writes keep their latency.
FILL_LATENCY = 20


def memory_at_comp(env, agent, line):
    """Memory's copy of the line in the cycle the agent takes its Comp for the line."""
    seen = {}

    def hear(listener, channel, fields):
        txn = listener.txns.get(fields.get("txn_id"))
        if (channel == "rsp" and fields["kind"] == RspKind.COMP and txn is not None
                and txn.line == line and txn.op in (Op.CLEAN_SHARED, Op.CLEAN_INVALID)):
            seen["data"] = env.memory.store.line(line)
            seen["writing"] = env.memory.outstanding_writes(line)

    env.agents[agent].listeners.append(hear)
    return seen, hear


async def make_case(env, case, line, owner):
    """Bring the line into one directory case; returns the cores expected to hold it."""
    env.set_read_latency(FILL_LATENCY)
    if case == "clean":
        await env.run(16, Op.READ_ONCE, line)
    elif case == "clean shared":
        for core in (2, 5):
            await env.run(core, Op.READ_SHARED, line)
    elif case == "dirty":
        await env.run(owner, Op.READ_UNIQUE, line)
        env.cores[owner].store(line)
        await env.evict(owner, line)
    elif case == "dirty shared":
        await env.run(owner, Op.READ_UNIQUE, line)
        env.cores[owner].store(line)
        await env.run(11, Op.READ_SHARED, line)
    elif case == "owned clean":
        await env.run(owner, Op.READ_UNIQUE, line)
    elif case == "owned modified":
        await env.run(owner, Op.READ_UNIQUE, line)
        env.cores[owner].store(line)
    env.set_read_latency(env.latency)


CASES = ["miss", "clean", "clean shared", "dirty", "dirty shared", "owned clean",
         "owned modified"]


@cocotb.test()
async def test_clean_every_directory_case(dut):
    """Both operations on every case, from a core, from the owner itself and from the I/O agent."""
    env = await setup(dut, ordered=True, seed=51, ready_probability=0.8)
    wrong = []
    index = 0
    for op in (Op.CLEAN_SHARED, Op.CLEAN_INVALID):
        for case in CASES:
            for requester in (16, 3, "owner"):
                owner = 8
                agent = owner if requester == "owner" else requester
                line = env.lines_in_set(index % env.num_slices, 60 + index // 4, 1)[0]
                await make_case(env, case, line, owner)
                holders_before = {core.index: core.state(line) for core in env.cores
                                  if core.state(line) != Priv.I}
                seen, hear = memory_at_comp(env, agent, line)
                txn = await env.run(agent, op, line)
                env.agents[agent].listeners.remove(hear)
                where = f"{op.name} {case} from agent {agent}"
                index += 1
                if txn.response != "comp" or txn.err != Err.NONE:
                    wrong.append(f"{where}: answered {txn.response} {Err(txn.err).name}")
                    continue
                latest = env.scoreboard.current(line)
                if seen.get("writing") or seen.get("data") != latest:
                    wrong.append(f"{where}: at the Comp memory did not hold the latest data"
                                 f"{' (write still open)' if seen.get('writing') else ''}")
                entry = env.model.entry(line)
                if op == Op.CLEAN_INVALID:
                    if entry is not None or any(core.state(line) != Priv.I for core in env.cores):
                        wrong.append(f"{where}: line still cached")
                    continue
                if case == "miss":
                    continue
                if entry.dirty or entry.owner is not None:
                    wrong.append(f"{where}: model line dirty {entry.dirty} owner {entry.owner}")
                for core, state in holders_before.items():
                    if env.cores[core].state(line) == Priv.I:
                        wrong.append(f"{where}: core {core} lost its copy")
                for core in list(holders_before):
                    if env.cores[core].state(line) != Priv.I:
                        await env.evict(core, line)
    assert not wrong, f"{len(wrong)} cases wrong: " + "; ".join(wrong[:10])


@cocotb.test()
async def test_clean_shared_owner_gives_up(dut):
    """The owner answers CleanShared's SnpShared with I: its data reaches memory, no holder stays."""
    env = await setup(dut, seed=56)
    owner, prober = env.cores[8], env.cores[5]
    owner.keep_on_snp_shared = False
    wrong = []
    for round_index, (agent, written) in enumerate(((16, False), (16, True), (3, True),
                                                     (8, True), (8, False))):
        line = env.lines_in_set(round_index % env.num_slices, 210 + round_index, 1)[0]
        await owner.request(Op.READ_UNIQUE, line)
        await env.quiesce()
        if written:
            owner.store(line)
        latest = owner.lines[line][1]
        where = f"CleanShared from agent {agent}, owner {'in M' if written else 'in E'}"
        seen, hear = memory_at_comp(env, agent, line)
        start = len(env.scoreboard.snoop_log)
        writes = env.scoreboard.counts["memory_writes"]
        txn = await env.agents[agent].request(Op.CLEAN_SHARED, line)
        await env.quiesce()
        env.agents[agent].listeners.remove(hear)
        snooped = [(core, kind) for core, kind, snooped_line in env.scoreboard.snoop_log[start:]
                   if snooped_line == line]
        if txn.response != "comp" or txn.err != Err.NONE:
            wrong.append(f"{where}: answered {txn.response} {Err(txn.err).name}")
        if snooped != [(8, SnpKind.SHARED)]:
            wrong.append(f"{where}: snoops {snooped}, expected SnpShared to core 8 only")
        if owner.state(line) != Priv.I:
            wrong.append(f"{where}: core 8 still holds the line in {owner.state(line).name}")
        if seen.get("writing") or seen.get("data") != latest:
            wrong.append(f"{where}: memory did not hold core 8's data at the Comp")
        if env.scoreboard.counts["memory_writes"] - writes != int(written):
            wrong.append(f"{where}: {env.scoreboard.counts['memory_writes'] - writes} memory "
                         f"writes, expected {int(written)}")

        # no holder and no owner: a ReadUnique snoops nobody and gets the cleaned data
        start = len(env.scoreboard.snoop_log)
        unique = await prober.request(Op.READ_UNIQUE, line)
        await env.quiesce()
        if [1 for _, _, snooped_line in env.scoreboard.snoop_log[start:] if snooped_line == line]:
            wrong.append(f"{where}: a later ReadUnique snooped a core")
        if unique.data != latest or unique.grant != Priv.E:
            wrong.append(f"{where}: a later ReadUnique got other data or {unique.grant}")
        await prober.wait_evicted(line)
    owner.keep_on_snp_shared = True
    assert not wrong, "; ".join(wrong)


@cocotb.test()
async def test_clean_write_error(dut):
    """Design review R8: SLVERR on the write gives ErrWrite, a log entry and the interrupt."""
    env = await setup(dut, ordered=True, seed=52)
    wrong = []
    for round_index, op in enumerate((Op.CLEAN_SHARED, Op.CLEAN_INVALID)):
        line = env.lines_in_set(2, 80 + round_index, 1)[0]
        await env.run(6, Op.READ_UNIQUE, line)
        env.cores[6].store(line)
        written = env.cores[6].lines[line][1]
        env.memory.write_errors.add(line)
        txn = await env.run(1, op, line)
        env.memory.write_errors.clear()
        if txn.response != "comp" or txn.err != Err.WRITE:
            wrong.append(f"{op.name}: answered {txn.response} {Err(txn.err).name}, expected ErrWrite")
        status = await env.apb.read(regs.ERR_STATUS)
        low = await env.apb.read(regs.ERR_ADDR_LO)
        high = await env.apb.read(regs.ERR_ADDR_HI)
        if not status & 1 or (status >> 4) & 0xF != KIND_WRITE:
            wrong.append(f"{op.name}: error status {status:#x}, expected a memory write error")
        if (high & 0xFF) << 32 | low != line:
            wrong.append(f"{op.name}: logged line {(high & 0xFF) << 32 | low:#x}")
        await env.apb.write(regs.IRQ_ENABLE, IRQ_ERROR)
        await env.cycles(2)
        if int(env.dut.irq_error.value) != 1:
            wrong.append(f"{op.name}: irq_error_o not raised")
        await env.apb.write(regs.ERR_STATUS, 1)
        await env.apb.write(regs.IRQ_ENABLE, 0)
        if op == Op.CLEAN_SHARED:
            # the line stayed Dirty, so a second CleanShared writes the same data again
            entry = env.model.entry(line)
            if entry is None or not entry.dirty:
                wrong.append("CleanShared: model line not Dirty after the failed write")
            again = await env.run(1, op, line)
            if again.err != Err.NONE or env.memory.store.line(line) != written:
                wrong.append("CleanShared: the retry did not write the kept data")
        else:
            once = await env.run(16, Op.READ_ONCE, line)
            if once.data == written:
                wrong.append("CleanInvalid: the data survived a failed write in the cache")
    assert not wrong, "; ".join(wrong)


@cocotb.test()
async def test_clean_miss_waits_for_victim_write(dut):
    """A CleanShared miss of X, evicted dirty with its B held back, completes after the B."""
    env = await setup(dut, latency=40, seed=53)
    await env.set_all_modes(masks=True)
    await env.set_way_mask(0, 0x0001)
    env.memory.write_latency = 400
    wrong = []
    for round_index, op in enumerate((Op.CLEAN_SHARED, Op.CLEAN_INVALID)):
        line, other = env.lines_in_set(1, 140 + round_index, 2)
        writer = env.cores[2]
        await writer.request(Op.READ_UNIQUE, line)
        writer.store(line)
        written = writer.lines[line][1]
        times = {}

        def watch():
            pending = env.memory.outstanding_writes(line)
            if pending and "write" not in times:
                times["write"] = env.cycle
                times["txn"] = env.io.issue(op, line)
            if not pending and "write" in times and "b" not in times:
                times["b"] = env.cycle

        env.hooks.append(watch)
        await env.cores[4].request(Op.READ_SHARED, other)
        for _ in range(5000):
            if "txn" in times:
                break
            await env.cycles(1)
        assert "txn" in times, "the victim of X was never written to memory"
        clean = times["txn"]
        await clean.done.wait()
        await env.quiesce()
        env.hooks.remove(watch)
        if clean.err != Err.NONE:
            wrong.append(f"{op.name}: answered {Err(clean.err).name}")
        if "b" not in times or clean.done_cycle <= times["b"]:
            wrong.append(f"{op.name}: Comp in cycle {clean.done_cycle}, the victim's B in "
                         f"cycle {times.get('b')}")
        if env.memory.store.line(line) != written:
            wrong.append(f"{op.name}: memory lost the victim's data")
        await env.cores[4].wait_evicted(other)
    env.memory.write_latency = env.latency
    assert not wrong, "; ".join(wrong)


@cocotb.test()
async def test_clean_with_traffic(dut):
    """Cleans from the I/O agent and some cores while every core reads and writes the lines."""
    env = await setup(dut, seed=54, ready_probability=0.7, memory_ready=0.7,
                      private_capacity=10, store_after_unique=0.7)
    lines = []
    for slice_index in range(env.num_slices):
        lines += env.lines_in_set(slice_index, 150, 6)
    streams = [ConcurrentCore(env, core, lines, 30, depth=4, cls=core % 2,
                              mix=dict(read_unique=0.4, evict=0.15)) for core in range(14)]
    cleans = []

    async def cleaner(agent, count):
        rng = env.agents[agent].rng
        for _ in range(count):
            line = rng.choice(lines)
            if env.agents[agent].busy(line):
                await env.cycles(5)
                continue
            op = Op.CLEAN_SHARED if rng.random() < 0.5 else Op.CLEAN_INVALID
            txn = await env.agents[agent].request(op, line)
            cleans.append(txn)
            await env.cycles(rng.randint(0, 30))

    tasks = [cocotb.start_soon(cleaner(agent, 25)) for agent in (14, 15, 16)]
    await run_concurrent(env, streams, settle=False)
    for task in tasks:
        await task
    await env.quiesce()
    env.scoreboard.check_quiet()
    wrong = [f"{txn.describe()} {Err(txn.err).name}" for txn in cleans if txn.err != Err.NONE
             or txn.response != "comp"]
    assert not wrong, f"cleans answered with errors: {wrong[:5]}"
    await final_sweep(env, lines)
    env.report("cleans beside traffic", len(cleans))


@cocotb.test()
async def test_clean_racing_requests(dut):
    """A clean of X and another core's request for X, sent at every small offset."""
    env = await setup(dut, seed=55, ready_probability=0.8)
    owner, other = env.cores[5], env.cores[12]
    wrong = []
    for delay in range(0, 20, 2):
        for op in (Op.CLEAN_SHARED, Op.CLEAN_INVALID):
            line = env.lines_in_set(delay % env.num_slices, 160 + delay, 2)[op == Op.CLEAN_INVALID]
            await owner.request(Op.READ_UNIQUE, line)
            owner.store(line)
            await env.quiesce()
            clean = env.io.issue(op, line)
            await env.cycles(delay)
            request = Op.READ_UNIQUE if delay % 4 == 0 else Op.READ_SHARED
            racing = await other.request(request, line)
            if request == Op.READ_UNIQUE:
                other.store(line)
            await clean.done.wait()
            await env.quiesce()
            if clean.err != Err.NONE or racing.err != Err.NONE:
                wrong.append(f"{op.name} delay {delay}: {Err(clean.err).name} "
                             f"{Err(racing.err).name}")
            # a last CleanShared must leave memory with the latest write whatever the order
            await env.io.request(Op.CLEAN_SHARED, line)
            if env.memory.store.line(line) != env.scoreboard.current(line):
                wrong.append(f"{op.name} delay {delay}: memory is not the latest after a "
                             "CleanShared")
            for core in (owner, other):
                if core.state(line) != Priv.I:
                    await core.wait_evicted(line)
    env.scoreboard.check_quiet()
    assert not wrong, "; ".join(wrong)
