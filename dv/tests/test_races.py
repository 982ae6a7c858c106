"""Requests that meet on one line: writebacks, evictions and upgrades against snoops."""

import cocotb

from tb.env import setup
from tb.messages import Op, Priv, Err
from tb.traffic import final_sweep

# Fills made one at a time ahead of a race do not depend on when memory answers
FILL_LATENCY = 20


async def fill_set(env, lines, holders):
    """Fill one set in order, each line taken by the given core (None: ReadOnce by I/O)."""
    for line, core in zip(lines, holders):
        if core is None:
            await env.run(16, Op.READ_ONCE, line)
        else:
            await env.run(core, Op.READ_SHARED, line)


@cocotb.test()
async def test_backinval_crosses_dirty_writeback(dut):
    """Core 3's WriteBackDirty of X meets the back-invalidation of X as a victim."""
    env = await setup(dut, ordered=True)
    for offset in range(0, 12, 2):
        env.log.info("writeback %s the miss by %d cycles", "before" if offset % 4 == 0 else "after",
                     offset)
        lines = env.lines_in_set(1, 20 + offset, 17, first_tag=1 + 40 * offset)
        target = lines[0]
        env.set_read_latency(FILL_LATENCY)
        await env.run(3, Op.READ_UNIQUE, target)
        env.cores[3].store(target)
        # the other ways are unheld and recently used, so X ages out first
        for line in lines[1:16]:
            await env.run(16, Op.READ_ONCE, line)
        for line in lines[1:16]:
            await env.run(16, Op.READ_ONCE, line)
        env.set_read_latency(env.latency)
        env.ordered = False
        if offset % 4 == 0:
            env.cores[3].evict(target)
            await env.cycles(offset)
            miss = env.cores[7].issue(Op.READ_SHARED, lines[16])
        else:
            miss = env.cores[7].issue(Op.READ_SHARED, lines[16])
            await env.cycles(offset)
            if target in env.cores[3].lines:
                env.cores[3].evict(target)
        await miss.done.wait()
        await env.quiesce()
        await final_sweep(env, [target])
        env.ordered = True
        env.model.reset()
        await env.reset()
        await env.wait_credits()


@cocotb.test()
async def test_snoop_crosses_evict_clean(dut):
    """Core 2 drops X with EvictClean while core 5's ReadUnique snoops it."""
    env = await setup(dut)
    for offset in range(0, 16):
        line = env.lines_in_set(2, 30 + offset, 1)[0]
        env.set_read_latency(FILL_LATENCY)
        first = env.cores[2].issue(Op.READ_SHARED, line)
        await first.done.wait()
        await env.quiesce()
        env.set_read_latency(env.latency)
        if offset % 2:
            unique = env.cores[5].issue(Op.READ_UNIQUE, line)
            await env.cycles(offset // 2)
            if line in env.cores[2].lines:
                env.cores[2].evict(line)
        else:
            env.cores[2].evict(line)
            await env.cycles(offset // 2)
            unique = env.cores[5].issue(Op.READ_UNIQUE, line)
        await unique.done.wait()
        await env.quiesce()
        assert env.cores[5].state(line) == Priv.E and env.cores[2].state(line) == Priv.I
        await env.evict(5, line)


@cocotb.test()
async def test_clean_unique_after_copy_lost(dut):
    """Two sharers upgrade at once; the loser's CleanUnique is served as ReadUnique."""
    env = await setup(dut)
    for round_index in range(8):
        line = env.lines_in_set(3, 50 + round_index, 1)[0]
        for core in (0, 1):
            txn = env.cores[core].issue(Op.READ_SHARED, line)
            await txn.done.wait()
        await env.quiesce()
        first = env.cores[0].issue(Op.CLEAN_UNIQUE, line)
        await env.cycles(round_index % 4)
        second = env.cores[1].issue(Op.CLEAN_UNIQUE, line)
        await first.done.wait()
        await second.done.wait()
        await env.quiesce()
        kinds = sorted([first.response, second.response])
        assert kinds == ["comp_state", "data"], kinds
        owners = [core for core in (0, 1) if env.cores[core].state(line) == Priv.E]
        assert len(owners) == 1
        env.cores[owners[0]].store(line)
        await env.evict(owners[0], line)
        await final_sweep(env, [line])


@cocotb.test()
async def test_dirty_owner_read_by_many(dut):
    """Several cores read a line that one core holds modified, all at once."""
    env = await setup(dut, ready_probability=0.5)
    line = env.lines_in_set(0, 90, 1)[0]
    await env.cores[4].request(Op.READ_UNIQUE, line)
    env.cores[4].store(line)
    reads = [env.cores[core].issue(op, line) for core, op in
             ((1, Op.READ_SHARED), (2, Op.READ_ONCE), (6, Op.READ_SHARED), (9, Op.READ_UNIQUE))]
    for txn in reads:
        await txn.done.wait()
    await env.quiesce()
    owners = [core for core in env.cores if core.state(line) in (Priv.E, Priv.M)]
    assert len(owners) <= 1
    await final_sweep(env, [line])


@cocotb.test()
async def test_comp_ack_delay_sweep(dut):
    """A second reader meets the first one's line lock in every cycle of the CompAck wait."""
    env = await setup(dut)
    for delay in range(0, 14):
        line = env.lines_in_set(delay % env.num_slices, 60 + delay, 1)[0]
        env.cores[0].comp_ack_delay = delay
        first = env.cores[0].issue(Op.READ_SHARED, line)
        await first.done.wait()
        second = env.cores[1].issue(Op.READ_UNIQUE if delay % 2 else Op.READ_SHARED, line)
        await second.done.wait()
        await env.quiesce()
    env.cores[0].comp_ack_delay = 0


@cocotb.test()
async def test_read_of_victim_waits_for_write_response(dut):
    """A request for a dirty victim waits for the victim write's B, held back by memory."""
    env = await setup(dut, ordered=True)
    env.memory.write_latency = 600
    lines = env.lines_in_set(1, 25, 17)
    await env.run(4, Op.READ_UNIQUE, lines[0])
    env.cores[4].store(lines[0])
    await env.evict(4, lines[0])
    for line in lines[1:16]:
        await env.run(16, Op.READ_ONCE, line)
        await env.run(16, Op.READ_ONCE, line)
    env.ordered = False
    miss = env.cores[5].issue(Op.READ_SHARED, lines[16])
    while env.scoreboard.counts["memory_writes"] == 0:
        await env.cycles(1)
    start = env.cycle
    again = await env.cores[6].request(Op.READ_SHARED, lines[0])
    await miss.done.wait()
    assert again.done_cycle - start >= 400, "read of the victim finished before its write's B"
    await env.quiesce()


@cocotb.test()
async def test_stalled_core_does_not_block_others(dut):
    """R9: core 5 never takes its RDAT; the other cores' requests to the same slice finish."""
    env = await setup(dut)
    stalled = env.cores[5]
    stalled.ready_probability = 0.0
    lines = []
    for set_index in range(60):
        lines += env.lines_in_set(0, set_index, 1)
    for line in lines[:40]:
        stalled.issue(Op.READ_SHARED, line)
    await env.cycles(400)
    start = env.cycle
    others = [env.cores[1 + index % 4].issue(Op.READ_SHARED, line)
              for index, line in enumerate(lines[40:60])]
    for txn in others:
        await txn.done.wait()
    env.report("cycles for 20 requests beside a stalled core", env.cycle - start)
    assert stalled.outstanding() > 0, "the stalled core's requests finished anyway"
    stalled.ready_probability = 1.0
    await env.quiesce()


@cocotb.test()
async def test_one_way_mask_progress(dut):
    """R4: class 1 may use one way; two cores keep that way's line busy; the miss still retires."""
    env = await setup(dut)
    await env.set_all_modes(masks=True)
    await env.set_way_mask(1, 0x0001)
    lines = env.lines_in_set(2, 40, 4)
    first = await env.cores[0].request(Op.READ_SHARED, lines[0], 1)
    assert first.err == Err.NONE
    await env.evict(0, lines[0])

    busy = {"on": True}

    def churn():
        if not busy["on"]:
            return
        for core in (2, 3):
            agent = env.cores[core]
            if agent.busy(lines[0]) or any(p[1] == lines[0] for p in agent.pending_snoops):
                continue
            if agent.state(lines[0]) == Priv.I:
                agent.issue(Op.READ_SHARED, lines[0], 0)
            else:
                agent.evict(lines[0])

    env.hooks.append(churn)
    await env.cycles(100)
    start = env.cycle
    miss = await env.cores[1].request(Op.READ_SHARED, lines[1], 1)
    env.report("cycles for the masked miss beside the churn", env.cycle - start)
    busy["on"] = False
    env.hooks.remove(churn)
    await env.quiesce()
    assert miss.err == Err.NONE and env.cores[1].state(lines[1]) == Priv.S
