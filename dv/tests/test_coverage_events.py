"""Error events of one slice that arrive faster than the slice passes them on."""

import cocotb

from tb import regs
from tb.env import setup
from tb.messages import SRSP, WDAT, SrspKind, snoop_handle
from test_errors import KIND_PROTOCOL

SLICE = 1
CYCLES = 24
ERR_DROP_COUNT = 0x0618


@cocotb.test()
async def test_stray_answers_from_two_units(dut):
    """For 24 cycles in a row one core sends a stray CompAck and another a stray snoop data beat,
    both to slice 1, so the tracker and the snoop engine each raise a protocol error every cycle
    while the slice passes on one a cycle. Logged errors plus RegErrDropCount must still equal
    the 48 errors sent."""
    env = await setup(dut)
    assert await env.apb.read(ERR_DROP_COUNT) == 0
    assert (await env.apb.read(regs.ERR_STATUS)) & 1 == 0
    sent = []

    def send():
        step = len(sent)
        if step >= CYCLES:
            return
        acker = env.cores[step % 4]
        sender = env.cores[4 + step % 4]
        acker.srsp_queue.append(SRSP.pack(kind=SrspKind.COMP_ACK, slice=SLICE, handle=5 + step % 8,
                                          state=0, data_follows=0))
        sender.wdat_queue.append(WDAT.pack(data=step, beat=step % 2, slice=SLICE,
                                           handle=snoop_handle(9 + step % 8)))
        sent.append(env.cycle)

    env.hooks.append(send)
    while len(sent) < CYCLES:
        await env.cycles(1)
    env.hooks.remove(send)
    # the slice passes on one event a cycle, so the errors drain well after the ports go quiet
    await env.quiesce()
    await env.cycles(200)

    status = await env.apb.read(regs.ERR_STATUS)
    lost = await env.apb.read(ERR_DROP_COUNT)
    env.report("errors logged and counted after two units' bursts",
               f"valid {status & 1} lost {lost}")
    assert status & 1 and (status >> 4) & 0xF == KIND_PROTOCOL, f"RegErrStatus {status:#x}"
    assert status >> 8 & 1, "OVERFLOW clear after 48 errors"
    assert lost == 2 * CYCLES - 1, \
        f"{lost} of {2 * CYCLES - 1} errors beyond the logged one were counted"
    info = await env.apb.read(regs.ERR_INFO)
    assert info & 0xF == SLICE, f"logged slice {info & 0xF}"
    await env.apb.write(regs.ERR_STATUS, 1)
    await env.apb.write(ERR_DROP_COUNT, 0)
