"""Far atomics: every operation on every directory case, contention, crossings and errors."""

import cocotb

from tb import regs
from tb.env import setup
from tb.messages import Op, Priv, Err, SnpKind
from tb.model import atomic_bytes, atomic_result

OPERATIONS = ["add", "swap", "cas", "smax", "smin", "umax", "umin"]
CASES = ["miss", "clean", "shared", "modified"]
KIND_READ = 5
KIND_DATA = 4
KIND_PROTOCOL = 7
KIND_TIMEOUT = 8
IRQ_ERROR = 1 << 16
INJECT_DATA_DOUBLE = 3
# The fills that bring a line into its directory case do not depend on when memory
# answers them, so they get a 20-cycle memory. The atomics keep the usual one.
FILL_LATENCY = 20


def word(data, offset, size):
    return int.from_bytes(data[offset:offset + atomic_bytes(size)], "little")


def operands(op, size, old, index):
    """Operand and compare value that make the operation's outcome depend on its kind."""
    bits = 8 * atomic_bytes(size)
    mask = (1 << bits) - 1
    if op in (3, 4, 5, 6):
        # flipping the sign bit makes the signed and unsigned orders disagree
        return old ^ (1 << (bits - 1)) ^ (index & 1), 0
    if op == 2:
        return (old * 3 + 1) & mask, old if index % 2 == 0 else (old + 1) & mask
    return (0x0123_4567_89AB_CDEF * (index + 1)) & mask, 0


async def prepare(env, case, line, owner):
    env.set_read_latency(FILL_LATENCY)
    if case == "clean":
        await env.run(16, Op.READ_ONCE, line)
    elif case == "shared":
        for core in (1, 4, 9):
            await env.run(core, Op.READ_SHARED, line)
    elif case == "modified":
        await env.run(owner, Op.READ_UNIQUE, line)
        env.cores[owner].store(line)
    env.set_read_latency(env.latency)


async def check_error_log(env, kind, problems, **fields):
    status = await env.apb.read(regs.ERR_STATUS)
    if not status & 1 or (status >> 4) & 0xF != kind:
        problems.append(f"error log status {status:#x}, expected kind {kind} valid")
    info = await env.apb.read(regs.ERR_INFO)
    for name, (shift, width) in dict(slice_index=(0, 4), beat=(8, 1), agent=(9, 5),
                                     opcode=(14, 4)).items():
        if name in fields and (info >> shift) & ((1 << width) - 1) != fields[name]:
            problems.append(f"logged {name} {(info >> shift) & ((1 << width) - 1)}, "
                            f"expected {fields[name]}")
    await env.apb.write(regs.IRQ_ENABLE, IRQ_ERROR)
    await env.cycles(2)
    if int(env.dut.irq_error.value) != 1:
        problems.append("irq_error_o not raised")
    await env.apb.write(regs.ERR_STATUS, 1)
    await env.apb.write(regs.IRQ_ENABLE, 0)
    await env.cycles(2)


@cocotb.test()
async def test_atomic_every_operation(dut):
    """Seven operations, both sizes, four directory cases, offsets walked through the line."""
    env = await setup(dut, ordered=True, seed=31, ready_probability=0.8)
    wrong = []
    index = 0
    for op in range(7):
        for size in (0, 1):
            for case in CASES:
                width = atomic_bytes(size)
                offset = (index * width) % 64
                line = env.lines_in_set(index % env.num_slices, 20 + index // 4, 1)[0]
                requester = 16 if index % 5 == 4 else (index * 7) % 16
                owner = requester if requester < 16 and index % 3 == 0 else (requester + 3) % 16
                await prepare(env, case, line, owner)
                before = env.scoreboard.current(line)
                old = word(before, offset, size)
                operand, compare = operands(op, size, old, index)
                txn = await env.run(requester, Op.ATOMIC, line, atomic_op=op, atomic_size=size,
                                    offset=offset, operand=operand, compare=compare)
                where = f"{OPERATIONS[op]}{8 * width} {case} offset {offset} agent {requester}"
                if txn.response != "atomic" or txn.err != Err.NONE:
                    wrong.append(f"{where}: answered {txn.response} {Err(txn.err).name}")
                    index += 1
                    continue
                if txn.data_word != old:
                    wrong.append(f"{where}: old value {txn.data_word:#x}, expected {old:#x}")
                expected = atomic_result(op, size, old, operand, compare)
                if case in ("shared", "modified") and not txn.expected.snoops:
                    wrong.append(f"{where}: the model sent no snoop to the holders")
                for core in env.cores:
                    if core.state(line) != Priv.I:
                        wrong.append(f"{where}: core {core.index} still holds the line")
                once = await env.run(16, Op.READ_ONCE, line)
                if word(once.data, offset, size) != expected:
                    wrong.append(f"{where}: memory word {word(once.data, offset, size):#x} "
                                 f"after the atomic, expected {expected:#x}")
                rest = once.data[:offset] + once.data[offset + width:]
                if rest != before[:offset] + before[offset + width:]:
                    wrong.append(f"{where}: bytes outside the operand changed")
                entry = env.model.entry(line)
                if entry is None or not entry.dirty or entry.core_valid:
                    wrong.append(f"{where}: model entry {entry} after the atomic")
                index += 1
    assert not wrong, f"{len(wrong)} atomics wrong: " + "; ".join(wrong[:12])


@cocotb.test()
async def test_atomic_every_offset(dut):
    """Every aligned offset of a line at both sizes, on a miss and on a line owned by a core."""
    env = await setup(dut, ordered=True, seed=37, ready_probability=0.8)
    wrong = []
    index = 0
    for size in (0, 1):
        width = atomic_bytes(size)
        for offset in range(0, 64, width):
            op = index % 7
            line = env.lines_in_set(index % env.num_slices, 200 + index // 4, 1)[0]
            requester = 16 if index % 6 == 5 else (index * 5 + 1) % 16
            if index % 2:
                await prepare(env, "modified", line, (requester + 1) % 16)
            before = env.scoreboard.current(line)
            old = word(before, offset, size)
            operand, compare = operands(op, size, old, index)
            txn = await env.run(requester, Op.ATOMIC, line, atomic_op=op, atomic_size=size,
                                offset=offset, operand=operand, compare=compare)
            where = f"{OPERATIONS[op]}{8 * width} offset {offset} agent {requester}"
            index += 1
            if txn.response != "atomic" or txn.err != Err.NONE:
                wrong.append(f"{where}: answered {txn.response} {Err(txn.err).name}")
                continue
            if txn.data_word != old:
                wrong.append(f"{where}: old value {txn.data_word:#x}, expected {old:#x}")
            expected = atomic_result(op, size, old, operand, compare)
            once = await env.run(16, Op.READ_ONCE, line)
            if word(once.data, offset, size) != expected:
                wrong.append(f"{where}: word {word(once.data, offset, size):#x} after the "
                             f"atomic, expected {expected:#x}")
            if once.data[:offset] + once.data[offset + width:] != \
                    before[:offset] + before[offset + width:]:
                wrong.append(f"{where}: bytes outside the operand changed")
    assert not wrong, f"{len(wrong)} atomics wrong: " + "; ".join(wrong[:12])


@cocotb.test()
async def test_atomic_illegal_encodings(dut):
    """Operation 7 and misaligned addresses: Comp with ErrProtocol, logged, nothing changes."""
    env = await setup(dut, ordered=True, seed=32)
    line = env.lines_in_set(1, 33, 1)[0]
    await env.run(2, Op.READ_SHARED, line)
    wrong = []
    for agent, fields in ((3, dict(atomic_op=7, offset=0)),
                          (4, dict(atomic_op=0, atomic_size=0, offset=2)),
                          (16, dict(atomic_op=2, atomic_size=1, offset=4)),
                          (5, dict(atomic_op=1, atomic_size=1, offset=63))):
        txn = await env.run(agent, Op.ATOMIC, line, operand=0x55, **fields)
        if txn.response != "comp" or txn.err != Err.PROTOCOL or txn.dbid_received:
            wrong.append(f"agent {agent} {fields}: answered {txn.response} {Err(txn.err).name}"
                         f"{' after DBIDResp' if txn.dbid_received else ''}")
        await check_error_log(env, KIND_PROTOCOL, wrong, agent=agent, opcode=int(Op.ATOMIC))
    assert env.cores[2].state(line) == Priv.S, "an illegal atomic took core 2's copy"
    assert not wrong, "; ".join(wrong)
    await env.run(16, Op.READ_ONCE, line)


@cocotb.test()
async def test_atomic_sixteen_cores_add_one_address(dut):
    """Every core adds its own powers of two to one 64-bit word, four times each."""
    env = await setup(dut, seed=33, ready_probability=0.7, memory_ready=0.8)
    env.scoreboard.track_atomics = False
    line = env.lines_in_set(2, 44, 1)[0]
    offset = 24
    for core in (3, 8, 12):
        await env.cores[core].request(Op.READ_SHARED, line)
    await env.quiesce()
    start = word(env.scoreboard.current(line), offset, 1)
    rounds = 4
    done = []

    async def adder(core):
        for round_index in range(rounds):
            operand = 1 << (core * rounds + round_index)
            txn = await env.cores[core].request(Op.ATOMIC, line, atomic_op=0, atomic_size=1,
                                                offset=offset, operand=operand)
            done.append(txn)

    tasks = [cocotb.start_soon(adder(core)) for core in range(16)]
    for task in tasks:
        await task
    await env.quiesce()

    errors = [txn.describe() for txn in done if txn.response != "atomic" or txn.err != Err.NONE]
    assert not errors, f"atomics answered with errors: {errors[:4]}"
    mask = (1 << 64) - 1
    olds = [txn.data_word for txn in done]
    assert len(set(olds)) == len(olds), "two atomics returned the same old value"
    chain = sorted(done, key=lambda txn: (txn.data_word - start) & mask)
    assert chain[0].data_word == start, \
        f"no atomic saw the start value {start:#x}; lowest old {chain[0].data_word:#x}"
    for first, second in zip(chain, chain[1:]):
        assert (first.data_word + first.operand) & mask == second.data_word, \
            f"{second.describe()} saw {second.data_word:#x}, not the sum after " \
            f"{first.describe()}"
    total = (start + sum(txn.operand for txn in done)) & mask
    data = env.scoreboard.current(line)
    env.scoreboard.set_line(line, data[:offset] + total.to_bytes(8, "little") + data[offset + 8:])
    env.scoreboard.track_atomics = True
    once = await env.io.request(Op.READ_ONCE, line)
    assert word(once.data, offset, 1) == total
    env.report("concurrent atomics on one word", len(done))


@cocotb.test()
async def test_atomic_compare_swap_loops(dut):
    """Every core increments one 32-bit counter three times with compare-swap loops."""
    env = await setup(dut, seed=34, ready_probability=0.8)
    env.scoreboard.track_atomics = False
    line = env.lines_in_set(3, 45, 1)[0]
    offset = 52
    start = word(env.scoreboard.current(line), offset, 0)
    mask = (1 << 32) - 1
    wins = []
    attempts = [0]

    async def loop(core):
        guess = start
        for _ in range(3):
            while True:
                attempts[0] += 1
                txn = await env.cores[core].request(
                    Op.ATOMIC, line, atomic_op=2, atomic_size=0, offset=offset,
                    operand=(guess + 1) & mask, compare=guess)
                assert txn.response == "atomic" and txn.err == Err.NONE, txn.describe()
                if txn.data_word == guess:
                    wins.append(guess)
                    guess = (guess + 1) & mask
                    break
                guess = txn.data_word

    tasks = [cocotb.start_soon(loop(core)) for core in range(16)]
    for task in tasks:
        await task
    await env.quiesce()
    assert sorted(wins) == [(start + step) & mask for step in range(48)], \
        "successful compare-swaps did not see every counter value exactly once"
    total = (start + 48) & mask
    data = env.scoreboard.current(line)
    env.scoreboard.set_line(line, data[:offset] + total.to_bytes(4, "little") + data[offset + 4:])
    env.scoreboard.track_atomics = True
    once = await env.io.request(Op.READ_ONCE, line)
    assert word(once.data, offset, 0) == total
    env.report("compare-swap attempts for 48 increments", attempts[0])


@cocotb.test()
async def test_atomic_crossing_writeback(dut):
    """Core 3 writes X back while core 5's atomic on X snoops it, in both orders."""
    env = await setup(dut, seed=35)
    owner, requester = env.cores[3], env.cores[5]
    for round_index, crossing in enumerate((True, False, True)):
        line = env.lines_in_set(1, 50 + round_index, 1)[0]
        owner.snoop_delay = (round_index, round_index)
        await owner.request(Op.READ_UNIQUE, line)
        await env.quiesce()
        owner.store(line)
        stored = owner.lines[line][1]
        offset = 8 * round_index
        old = word(stored, offset, 1)
        seen = {}

        def writeback_on_snoop(agent, channel, fields):
            if (channel == "snp" and fields["line_addr"] == line and "txn" not in seen
                    and fields["kind"] == SnpKind.INVALIDATE):
                seen["txn"] = agent.evict(line)

        if crossing:
            owner.listeners.append(writeback_on_snoop)
            atomic = requester.issue(Op.ATOMIC, line, atomic_op=0, atomic_size=1,
                                     offset=offset, operand=5)
        else:
            seen["txn"] = owner.evict(line)
            atomic = requester.issue(Op.ATOMIC, line, atomic_op=0, atomic_size=1,
                                     offset=offset, operand=5)
        await atomic.done.wait()
        await env.quiesce()
        if crossing:
            owner.listeners.remove(writeback_on_snoop)
        writeback = seen.get("txn")
        assert writeback is not None, "core 3 was never snooped"
        assert atomic.response == "atomic" and atomic.err == Err.NONE
        assert atomic.data_word == old, \
            f"atomic saw {atomic.data_word:#x}, core 3 had written {old:#x}"
        if crossing:
            assert writeback.response == "comp" and not writeback.dbid_received, \
                "the WriteBackDirty that lost its data to the atomic's snoop got DBIDResp"
        once = await env.io.request(Op.READ_ONCE, line)
        assert word(once.data, offset, 1) == (old + 5) & ((1 << 64) - 1)
    owner.snoop_delay = (0, 8)


@cocotb.test()
async def test_atomic_data_errors(dut):
    """A failed memory read and an uncorrectable line: ErrData, nothing written, logged."""
    env = await setup(dut, seed=36)
    problems = []

    # failed fill
    line = env.lines_in_set(0, 70, 1)[0]
    env.memory.read_errors.add(line)
    txn = await env.cores[6].request(Op.ATOMIC, line, atomic_op=0, atomic_size=1, offset=16,
                                     operand=1)
    await env.quiesce()
    if txn.response != "atomic" or txn.err != Err.DATA or txn.grant != Priv.I:
        problems.append(f"failed memory read answered {txn.response} {Err(txn.err).name} "
                        f"state {txn.grant}")
    await check_error_log(env, KIND_READ, problems, slice_index=0)
    env.memory.read_errors.clear()
    reads = env.scoreboard.counts["memory_reads"]
    again = await env.io.request(Op.READ_ONCE, line)
    if env.scoreboard.counts["memory_reads"] != reads + 1:
        problems.append("the failed fill was installed")
    if again.data != env.memory.store.line(line):
        problems.append("memory changed after a failed atomic")

    # uncorrectable beat 0, operand in beat 1
    line = env.lines_in_set(3, 71, 1)[0]
    await env.apb.write(regs.ERR_INJECT, 3 | (INJECT_DATA_DOUBLE << 4))
    await env.cycles(8)
    await env.cores[2].request(Op.READ_SHARED, line)
    env.scoreboard.data_errors.clear()
    await env.quiesce()
    txn = await env.cores[7].request(Op.ATOMIC, line, atomic_op=1, atomic_size=1, offset=40,
                                     operand=0x1234)
    await env.quiesce()
    if txn.response != "atomic" or txn.err != Err.DATA:
        problems.append(f"atomic on an uncorrectable line answered {txn.response} "
                        f"{Err(txn.err).name}")
    if env.cores[2].state(line) != Priv.I:
        problems.append("core 2 kept its copy through the atomic")
    await check_error_log(env, KIND_DATA, problems, slice_index=3, beat=0)
    once = await env.io.request(Op.READ_ONCE, line)
    if once.beat_err.get(0) != Err.DATA or once.beat_err.get(1) != Err.NONE:
        problems.append(f"read after the failed atomic has beat errors {once.beat_err}")
    elif word(once.data, 40, 1) != word(env.memory.store.line(line), 40, 1):
        problems.append("the atomic wrote its operand into an uncorrectable line")
    await env.quiesce()

    # the line was Clean, so pushing it out must not write the damaged copy over memory
    writes = env.scoreboard.counts["memory_writes"]
    good = env.memory.store.line(line)
    others = env.lines_in_set(3, env.model.map.set_of(line), 48, first_tag=400)
    for other in others:
        for _ in range(2):
            await env.io.request(Op.READ_ONCE, other)
    await env.quiesce()
    if env.scoreboard.counts["memory_writes"] != writes or env.memory.store.line(line) != good:
        problems.append("evicting the line after the failed atomic wrote memory, so the "
                        "failed atomic left a Clean line Dirty")
    refetched = await env.io.request(Op.READ_ONCE, line)
    if refetched.err != Err.NONE:
        problems.append("the damaged line was never evicted by 48 newer lines")
    await env.apb.write(regs.ERR_STATUS, 1)
    assert not problems, "; ".join(problems)


@cocotb.test()
async def test_atomic_operand_timeout(dut):
    """The operand comes after the timeout: ErrProtocol, nothing performed, the line kept."""
    env = await setup(dut, seed=38)
    timeout = 300
    await env.apb.write(regs.TIMEOUT, timeout)
    await env.cycles(8)
    owner, requester = env.cores[3], env.cores[5]
    problems = []
    for round_index, case in enumerate(("modified", "miss")):
        line = env.lines_in_set(1 + round_index, 75, 1)[0]
        if case == "modified":
            await owner.request(Op.READ_UNIQUE, line)
            await env.quiesce()
            owner.store(line)
        latest = env.scoreboard.current(line)
        memory_before = env.memory.store.line(line)
        reads = env.scoreboard.counts["memory_reads"]
        requester.operand_delay = 2 * timeout
        txn = await requester.request(Op.ATOMIC, line, atomic_op=1, atomic_size=1, offset=8,
                                      operand=0xDEAD_BEEF)
        requester.operand_delay = None
        await env.cycles(2 * timeout + 50)
        await env.quiesce()
        where = f"{case}: atomic with a late operand"
        if txn.response != "atomic" or txn.err != Err.PROTOCOL or txn.grant != Priv.I:
            problems.append(f"{where} answered {txn.response} {Err(txn.err).name} "
                            f"state {txn.grant}")
        if owner.state(line) != Priv.I:
            problems.append(f"{where}: core 3 still holds the line")
        status = await env.apb.read(regs.ERR_STATUS)
        info = await env.apb.read(regs.ERR_INFO)
        if not status & 1 or (status >> 4) & 0xF != KIND_TIMEOUT:
            problems.append(f"{where}: error status {status:#x}, expected a timeout")
        elif (info >> 9) & 0x1F != 5 or (info >> 14) & 0xF != int(Op.ATOMIC):
            problems.append(f"{where}: timeout logged agent {(info >> 9) & 0x1F} "
                            f"opcode {(info >> 14) & 0xF}")
        if not status & (1 << 8):
            problems.append(f"{where}: the late operand was not counted as a further error")
        await env.apb.write(regs.ERR_STATUS, 1)

        # the snooped or filled line stays in the cache, Dirty and unchanged
        once = await env.io.request(Op.READ_ONCE, line)
        if once.data != latest:
            problems.append(f"{where}: the line changed, or lost core 3's data")
        if env.scoreboard.counts["memory_reads"] != reads + (case == "miss"):
            problems.append(f"{where}: {env.scoreboard.counts['memory_reads'] - reads} memory "
                            "reads, so the line did not stay in the cache")
        if env.memory.store.line(line) != memory_before:
            problems.append(f"{where}: memory written")
    assert not problems, "; ".join(problems)
    await env.apb.write(regs.TIMEOUT, regs.TIMEOUT_RESET)


@cocotb.test()
async def test_atomic_owner_data_over_uncorrectable_line(dut):
    """The array copy is uncorrectable: ErrData from a clean owner, the data of a dirty one used."""
    env = await setup(dut, seed=39)
    owner, requester = env.cores[2], env.cores[7]
    problems = []
    for round_index, written in enumerate((False, True)):
        line = env.lines_in_set(3, 76 + round_index, 1)[0]
        where = "owner in M" if written else "owner in E"
        await owner.request(Op.READ_UNIQUE, line)
        await env.quiesce()
        owner.store(line)

        # the owner's data that a ReadOnce's SnpShared writes is the damaged array write
        await env.apb.write(regs.ERR_INJECT, 3 | (INJECT_DATA_DOUBLE << 4))
        await env.cycles(8)
        await env.io.request(Op.READ_ONCE, line)
        await env.quiesce()
        env.scoreboard.data_errors.clear()
        upgrade = await owner.request(Op.CLEAN_UNIQUE, line)
        await env.quiesce()
        if upgrade.grant != Priv.E or owner.state(line) != Priv.E:
            problems.append(f"{where}: CleanUnique granted {upgrade.grant}, core 2 in "
                            f"{owner.state(line)}")
            continue
        if written:
            owner.store(line)
        latest = owner.lines[line][1]
        old = word(latest, 24, 1)
        await env.apb.write(regs.ERR_STATUS, 1)

        txn = await requester.request(Op.ATOMIC, line, atomic_op=0, atomic_size=1, offset=24,
                                      operand=0x77)
        await env.quiesce()
        if owner.state(line) != Priv.I:
            problems.append(f"{where}: core 2 kept its copy through the atomic")
        status = await env.apb.read(regs.ERR_STATUS)
        if not written:
            # the clean owner sends nothing, so the damaged array copy is all there is
            if txn.response != "atomic" or txn.err != Err.DATA:
                problems.append(f"{where}: atomic answered {txn.response} {Err(txn.err).name}, "
                                "expected ErrData")
            await check_error_log(env, KIND_DATA, problems, slice_index=3, beat=0)
            await env.apb.write(regs.ERR_STATUS, 1)
            continue
        if txn.response != "atomic" or txn.err != Err.NONE:
            problems.append(f"{where}: atomic answered {txn.response} {Err(txn.err).name}, "
                            "expected the owner's data to be used")
        elif txn.data_word != old:
            problems.append(f"{where}: atomic saw {txn.data_word:#x}, core 2 had {old:#x}")
        if status & 1:
            problems.append(f"{where}: the atomic logged an error (status {status:#x})")
        once = await env.io.request(Op.READ_ONCE, line)
        if once.err != Err.NONE or any(error != Err.NONE for error in once.beat_err.values()):
            problems.append(f"{where}: read after the atomic has beat errors {once.beat_err}")
        elif word(once.data, 24, 1) != (old + 0x77) & ((1 << 64) - 1):
            problems.append(f"{where}: word after the atomic {word(once.data, 24, 1):#x}")
        await env.apb.write(regs.ERR_STATUS, 1)
    assert not problems, "; ".join(problems)
