"""Races at a slice's write buffer: a victim snoop timing out between its data beats, and
failed memory reads beside write responses."""

import cocotb

from tb import regs
from tb.env import setup
from tb.messages import Op, Priv, Err, SnpKind
from tb.traffic import ConcurrentCore, final_sweep, run_concurrent
from test_errors import KIND_TIMEOUT, expect_log
from test_robust import set_timeout

TIMEOUT = 300
LATE_BEAT = 40


@cocotb.test()
async def test_victim_snoop_times_out_between_beats(dut):
    """Core 3 owns a line in M that the cache also holds Dirty. The line is evicted, and core 3
    answers the SnpInvalidate with its first data beat in time and the second one after the
    timeout. Memory must get the cache's own Dirty copy and the late beat must be dropped."""
    env = await setup(dut, ordered=True, seed=43)
    await set_timeout(env, TIMEOUT)
    slice_index, set_index = 2, 10
    lines = env.lines_in_set(slice_index, set_index, 17)
    line = lines[0]
    owner = env.cores[3]

    # Dirty in the cache, then owned and modified again by core 3
    await env.run(3, Op.READ_UNIQUE, line)
    owner.store(line)
    await env.evict(3, line)
    cached = env.scoreboard.current(line)
    await env.run(3, Op.READ_UNIQUE, line)
    owner.store(line)

    # every other way is referenced twice, so the line is the oldest of the set
    for other in lines[1:16]:
        await env.run(16, Op.READ_ONCE, other)
        await env.run(16, Op.READ_ONCE, other)

    # from here the answer is shaped by hand, which the ordered model does not follow
    env.ordered = False
    held = {}

    def split_answer():
        if "beat" in held:
            if env.cycle == held["due"]:
                owner.wdat_queue.append(held["beat"])
            return
        for pending in owner.pending_snoops:
            if pending[1] == line:
                owner.pending_snoops.remove(pending)
                _, _, srsp, beats = pending
                assert len(beats) == 2, "core 3 answered without data"
                owner.srsp_queue.append((srsp, beats[:1]))
                held["beat"] = beats[1]
                held["due"] = env.cycle + TIMEOUT + LATE_BEAT
                # core 3's modified data is lost with the timeout
                env.scoreboard.accept_loss(line, cached)
                return

    env.hooks.append(split_answer)
    dropped = await env.apb.read(regs.ERR_DROP_COUNT)
    snoops = len(env.scoreboard.snoop_log)
    miss = await env.cores[5].request(Op.READ_SHARED, lines[16])
    await env.until(held.get("due", env.cycle) + 1)
    await env.quiesce()
    env.hooks.remove(split_answer)

    assert (3, SnpKind.INVALIDATE, line) in env.scoreboard.snoop_log[snoops:], \
        "the line was not evicted by the miss"
    assert "beat" in held, "core 3 was never snooped for the line"
    assert miss.err == Err.NONE and miss.grant == Priv.S, (miss.err, miss.grant)
    assert env.memory.store.line(line) == cached, \
        "memory did not get the cache's own Dirty copy after the snoop timed out"
    # the late beat is a protocol error that meets the logged timeout, so it is only counted
    status = await env.apb.read(regs.ERR_STATUS)
    assert status >> 8 & 1, f"RegErrStatus {status:#x}: the late beat set no OVERFLOW"
    assert await env.apb.read(regs.ERR_DROP_COUNT) == dropped + 1, \
        "the late beat was not counted in RegErrDropCount"
    await expect_log(env, KIND_TIMEOUT, agent=3, line=line)
    await final_sweep(env, [line])


@cocotb.test()
async def test_read_errors_beside_write_responses(dut):
    """Dirty victims of slice 2 keep B responses coming while other cores miss on lines whose
    memory reads fail. Every failed read must answer ErrData on both beats and state I, and every
    write must reach memory."""
    env = await setup(dut, seed=44, ready_probability=0.9, private_capacity=6,
                      store_after_unique=1.0, latency=30, hang_cycles=20_000)
    env.memory.write_latency = 30
    dirty = [line for set_index in range(60, 66) for line in env.lines_in_set(2, set_index, 24)]
    failing = env.lines_in_set(2, 80, 40)
    env.memory.read_errors.update(failing)
    writers = [ConcurrentCore(env, core, dirty, 60, depth=4,
                              mix=dict(read_unique=0.9, evict=0.2)) for core in range(10)]
    readers = [ConcurrentCore(env, core, failing, 40, depth=4, mix=dict(read_once=0.5))
               for core in range(10, 16)]
    failed = []

    def count_failed(agent, channel, fields):
        if channel == "rdat" and fields["last"] and fields["err"] == Err.DATA:
            failed.append(fields["slice"])

    for core in range(10, 16):
        env.cores[core].listeners.append(count_failed)
    await run_concurrent(env, writers + readers)
    for core in range(10, 16):
        env.cores[core].listeners.remove(count_failed)
    env.memory.read_errors.clear()
    await final_sweep(env, dirty + failing)
    writes = env.memory.slices[2].write_count
    env.report("slice 2 memory writes", writes)
    env.report("failed memory reads answered", len(failed))
    assert writes > 100, f"only {writes} memory writes, too few to keep B responses coming"
    assert len(failed) > 50, f"only {len(failed)} reads failed"
