"""Reset under traffic, then the first request and APB access the ports can take."""

import cocotb

from tb import regs
from tb.env import setup
from tb.messages import Op, Priv, REQ_CREDITS
from tb.traffic import ConcurrentCore, final_sweep


@cocotb.test()
async def test_reset_in_mid_traffic(dut):
    env = await setup(dut, ready_probability=0.8)
    lines = []
    for slice_index in range(env.num_slices):
        lines += env.lines_in_set(slice_index, 44, 20)
    streams = [ConcurrentCore(env, core, lines, 1000, depth=6) for core in range(16)]
    for stream in streams:
        env.hooks.append(stream.tick)
    await env.cycles(800)
    for stream in streams:
        env.hooks.remove(stream.tick)
    await env.reset(cycles=3)

    # no transfer while in reset or initializing: no credit may arrive early
    for agent in env.agents:
        assert agent.req_credits == 0
    line = lines[0]
    txn = env.cores[0].issue(Op.READ_SHARED, line)
    waited = await env.wait_credits()
    await txn.done.wait()
    assert txn.accept_cycle is not None
    env.report("cycles from reset release to full credits", waited)
    assert env.cores[0].state(line) == Priv.S
    await env.quiesce()
    await final_sweep(env, lines[::4])


@cocotb.test()
async def test_request_in_first_cycle_after_init(dut):
    env = await setup(dut)
    await env.reset(cycles=5)
    line = env.lines_in_set(1, 3, 1)[0]
    txn = env.cores[6].issue(Op.READ_UNIQUE, line)
    await txn.done.wait()
    first_credit = env.cores[6].first_req_credit
    assert first_credit is not None
    assert txn.accept_cycle == first_credit + 1, (txn.accept_cycle, first_credit)
    assert txn.grant == Priv.E


@cocotb.test()
async def test_apb_in_first_cycle_after_reset(dut):
    env = await setup(dut)
    await env.set_mode(1, secure=True)
    env.in_reset = True
    dut.rst_n.value = 0
    for agent in env.agents:
        agent.reset()
    env.model.reset()
    await env.cycles(4)

    # cycles at which each port first holds a REQ credit and then all of them
    first_seen, full_seen = {}, {}

    def watch_credits():
        for agent in env.agents:
            if agent.req_credits:
                first_seen.setdefault(agent.index, env.cycle)
            if agent.req_credits == REQ_CREDITS:
                full_seen.setdefault(agent.index, env.cycle)

    env.hooks.append(watch_credits)
    dut.rst_n.value = 1
    env.in_reset = False
    value = await env.apb.read(regs.ID)
    assert value == regs.ID_VALUE, hex(value)
    assert (await env.apb.read(regs.STATUS)) & 1 == 0, "INIT_DONE set before the tag walk"

    assert await env.apb.read(regs.per_slice(regs.SLICE_MODE, 1)) == 0
    await env.apb.write(regs.per_slice(regs.SLICE_MODE, 2), regs.SLICE_MODE_SECURE)
    assert await env.apb.read(regs.per_slice(regs.SLICE_MODE, 2)) == regs.SLICE_MODE_SECURE
    await env.wait_credits()
    status = await env.apb.read(regs.STATUS)
    assert status & 1, "initialization done bit clear after credits returned"
    assert all(agent.req_credits == REQ_CREDITS for agent in env.agents)
    await env.cycles(2)
    env.hooks.remove(watch_credits)
    slow = [(index, full_seen.get(index, 0) - first) for index, first in first_seen.items()
            if full_seen.get(index, 0) - first != REQ_CREDITS - 1]
    assert len(first_seen) == len(env.agents) and not slow, \
        f"REQ credits not returned one a cycle: (agent, cycles from first to last) {slow}"
