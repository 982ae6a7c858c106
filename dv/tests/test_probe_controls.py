"""Monitor and control registers: fields, refused transfers, the error log, counts and reset."""

import cocotb
from cocotb.triggers import RisingEdge

from tb import inject, regs
from tb.counts import COUNT_MAX
from tb.env import setup
from tb.messages import Op, Priv, Err, SRSP, SrspKind
from tb.traffic import ConcurrentCore, final_sweep, run_concurrent
from test_counts import background_traffic, observed_cross
from test_data_errors import arm, corrected, scrub_first_step

START = 1
FLUSH_WAY, FLUSH_CLEAN_SHARED, FLUSH_CLEAN_INVALID = 0, 1, 2
BUSY, DONE, ERROR = 1, 2, 4
ERR_VALID, ERR_OVERFLOW = 1, 1 << 8
IRQ_ERROR = 1 << 16
KIND_PROTOCOL, KIND_TIMEOUT = 7, 8
INJECT_TAG_SINGLE, INJECT_DATA_SINGLE = 1, 4
IO = 16


def inject_value(slice_index, kind, bit=0, word=0, beat=0):
    return slice_index | kind << 4 | bit << 8 | word << 16 | beat << 18


def way_value(slice_index, set_index, way):
    return slice_index | way << 4 | set_index << 16


def tag_code_width(env):
    tag = 40 - (env.num_slices.bit_length() - 1) - (env.sets.bit_length() - 1)
    entry = tag + 29
    return entry + (7 if entry <= 57 else 8)


def reset_values(env):
    """Every register with its reset value, RegStatus read once initialization is done."""
    table = [(regs.ID, regs.ID_VALUE), (regs.STATUS, 1)]
    for index in range(env.num_slices):
        table += [(regs.per_slice(regs.SLICE_MODE, index), 0),
                  (regs.per_slice(regs.LFSR_SEED, index), 0xACE1)]
    for cls in range(16):
        table += [(regs.per_class(regs.WAY_MASK, cls), 0xFFFF),
                  (regs.per_class(regs.QUOTA, cls), 16),
                  (regs.per_class(regs.RAND_THRESH, cls), 0),
                  (regs.per_class(regs.XCORE_THRESH, cls), 0),
                  (regs.per_class(regs.RAND_COUNT, cls), 0),
                  (regs.per_class(regs.XCORE_COUNT, cls), 0)]
    table += [(regs.SWAP_SELECT, 0), (regs.SWAP_DATA, 0), (regs.WINDOW_LENGTH, 0xFFFF_FFFF),
              (regs.WINDOW_SEQ, 0), (regs.IO_IRQ_CORE, 0)]
    for agent in range(17):
        table += [(regs.per_agent(regs.CAUSED_COUNT, agent), 0),
                  (regs.per_agent(regs.RECEIVED_COUNT, agent), 0)]
    table += [(regs.TRACKER_LIMIT, 16), (regs.TIMEOUT, 4096), (regs.SCRUB_CTRL, 0x00FF_0000)]
    for address in (regs.FLUSH_CTRL, regs.FLUSH_WAY, regs.FLUSH_START_LO, regs.FLUSH_START_HI,
                    regs.FLUSH_END_LO, regs.FLUSH_END_HI, regs.FLUSH_STATUS,
                    regs.ERR_STATUS, regs.ERR_INFO, regs.ERR_ADDR_LO, regs.ERR_ADDR_HI,
                    regs.TAG_CORR_COUNT, regs.DATA_CORR_COUNT, regs.ERR_DROP_COUNT,
                    regs.ERR_INJECT, regs.IRQ_STATUS, regs.IRQ_ENABLE, regs.RAND_ALARM,
                    regs.XCORE_ALARM):
        table.append((address, 0))
    return table


async def differences(env, table):
    wrong = []
    for address, expected in table:
        got = await env.apb.read(address)
        if got != expected:
            wrong.append(f"{address:#06x} reads {got:#x}, expected {expected:#x}")
    return wrong


async def raw_write(env, address, value):
    """A write whose PSLVERR is not judged here; returns it."""
    _, error = await env.apb._transfer(address, True, value, 0xF)
    return error


def pins(env):
    return int(env.dut.irq_core.value), int(env.dut.irq_error.value)


async def wait_flush(env, limit=20_000):
    start = env.cycle
    while True:
        status = await env.apb.read(regs.FLUSH_STATUS)
        if not status & BUSY:
            return status
        if env.cycle - start > limit:
            raise AssertionError(f"flush still busy after {limit} cycles")
        await env.cycles(8)


async def set_range(env, first, last):
    await env.apb.write(regs.FLUSH_START_LO, (first << 6) & 0xFFFF_FFC0)
    await env.apb.write(regs.FLUSH_START_HI, (first << 6) >> 32 & 0x3FFF)
    await env.apb.write(regs.FLUSH_END_LO, (last << 6) & 0xFFFF_FFC0)
    await env.apb.write(regs.FLUSH_END_HI, (last << 6) >> 32 & 0x3FFF)


async def read_log(env):
    status = await env.apb.read(regs.ERR_STATUS)
    info = await env.apb.read(regs.ERR_INFO)
    line = (await env.apb.read(regs.ERR_ADDR_HI)) << 32 | await env.apb.read(regs.ERR_ADDR_LO)
    return status, info, line


def info_fields(info):
    return dict(slice=info & 0xF, agent=info >> 9 & 0x1F, opcode=info >> 14 & 0xF)


@cocotb.test()
async def test_registers_return_to_reset_under_traffic(dut):
    """Every register at its reset value at power-up, and again after a reset that lands in
    traffic, a range flush, an error and an armed injection."""
    env = await setup(dut, ready_probability=0.8)
    wrong = await differences(env, reset_values(env))
    assert not wrong, "at power-up: " + "; ".join(wrong)
    assert pins(env) == (0, 0), f"interrupt pins {pins(env)} at power-up"

    # every writable register away from its reset value
    program = []
    for index in range(env.num_slices):
        program += [(regs.per_slice(regs.SLICE_MODE, index), 3),
                    (regs.per_slice(regs.LFSR_SEED, index), 0x1234 + index)]
    for cls in range(16):
        program += [(regs.per_class(regs.WAY_MASK, cls), 0xFFFF ^ (1 << (15 - cls))),
                    (regs.per_class(regs.QUOTA, cls), cls),
                    (regs.per_class(regs.RAND_THRESH, cls), 5000 + cls),
                    (regs.per_class(regs.XCORE_THRESH, cls), 6000 + cls),
                    (regs.per_class(regs.RAND_COUNT, cls), 100 + cls),
                    (regs.per_class(regs.XCORE_COUNT, cls), 200 + cls)]
    program += [(regs.WINDOW_LENGTH, 0x0010_0000), (regs.SWAP_SELECT, 0x13),
                (regs.SWAP_DATA, 77), (regs.IO_IRQ_CORE, 9)]
    for agent in range(17):
        program += [(regs.per_agent(regs.CAUSED_COUNT, agent), 300 + agent),
                    (regs.per_agent(regs.RECEIVED_COUNT, agent), 400 + agent)]
    program += [(regs.TRACKER_LIMIT, 8), (regs.TIMEOUT, 3000), (regs.SCRUB_CTRL, 0x0010_0001),
                (regs.FLUSH_WAY, way_value(1, 9, 4)), (regs.TAG_CORR_COUNT, 11),
                (regs.DATA_CORR_COUNT, 12), (regs.ERR_DROP_COUNT, 13),
                (regs.IRQ_ENABLE, 0x1_FFFF)]
    for address, value in program:
        await env.apb.write(address, value)
    for index in range(env.num_slices):
        env.model.configure(index, secure=True, masks_on=True)
        env.model.load_seed(index, 0x1234 + index)
    for cls in range(16):
        env.model.set_way_mask(cls, 0xFFFF ^ (1 << (15 - cls)))
        env.model.set_quota(cls, cls)
    await env.cycles(regs.CONFIG_DELAY + 2)

    # traffic, a long range flush, a protocol error and an armed tag injection
    lines = []
    for slice_index in range(env.num_slices):
        lines += env.lines_in_set(slice_index, 61, 12)
    streams = [ConcurrentCore(env, core, lines, 400, depth=6, cls=core % 4)
               for core in range(0, 16, 2)]
    for stream in streams:
        env.hooks.append(stream.tick)
    await set_range(env, 0x7_0000, 0x7_0000 + 4095)
    await env.apb.write(regs.FLUSH_CTRL, START | FLUSH_CLEAN_SHARED << 1)
    stray = env.cores[15].issue(Op.READ_UNIQUE, env.lines_in_set(2, 80, 1)[0], core_id=4)
    await env.apb.write(regs.ERR_INJECT, inject_value(1, INJECT_TAG_SINGLE, bit=3))
    await env.cycles(500)
    before = {name: await env.apb.read(address) for name, address in
              (("flush", regs.FLUSH_STATUS), ("log", regs.ERR_STATUS),
               ("seq", regs.WINDOW_SEQ))}
    for stream in streams:
        env.hooks.remove(stream.tick)
    assert stray.done.is_set() and stray.err == Err.PROTOCOL, "the illegal request got no error"
    assert before["flush"] & BUSY and before["log"] & ERR_VALID and before["seq"] >= 1, \
        f"nothing for the reset to clear: {before}"
    assert pins(env)[1] == 1, "irq_error_o low with the log valid and enabled"

    await env.reset(cycles=3)
    await env.wait_credits()
    wrong = await differences(env, reset_values(env))
    assert not wrong, "after the reset under traffic: " + "; ".join(wrong)
    assert pins(env) == (0, 0), f"interrupt pins {pins(env)} after the reset"

    # the cache works with the reset configuration
    for core in (1, 6):
        await env.cores[core].request(Op.READ_UNIQUE, lines[core])
    await env.quiesce()
    await final_sweep(env, lines[::4])


@cocotb.test()
async def test_register_fields_and_reserved_bits(dut):
    """Reserved bits read as zero, fields keep every bit, the strobes and PPROT are ignored,
    and the swap register keeps the value it latched."""
    env = await setup(dut)
    slices, sets = env.num_slices, env.sets
    cases = [
        (regs.per_slice(regs.SLICE_MODE, 0), 0xFFFF_FFFF, 0x3),
        (regs.per_slice(regs.LFSR_SEED, slices - 1), 0xFFFF_1234, 0x1234),
        (regs.per_class(regs.WAY_MASK, 2), 0xABCD_0F0F, 0x0F0F),
        (regs.per_class(regs.QUOTA, 3), 0xFFFF_FFE5, 5),
        (regs.per_class(regs.QUOTA, 4), 0xFFFF_FFF0, 16),
        (regs.TRACKER_LIMIT, 0xFFFF_FFC5, 5),
        (regs.TIMEOUT, 0xFFFF_0123, 0x123),
        (regs.SCRUB_CTRL, 0xFFFF_FFFE, 0xFFFF_0000),
        (regs.FLUSH_CTRL, 0xFFFF_FFFC, FLUSH_CLEAN_INVALID << 1),
        (regs.FLUSH_WAY, 0xF800_FF00 | way_value(slices - 1, sets - 1, 15),
         way_value(slices - 1, sets - 1, 15)),
        (regs.FLUSH_START_LO, 0xFFFF_FFFF, 0xFFFF_FFC0),
        (regs.FLUSH_START_HI, 0xFFFF_FFFF, 0x3FFF),
        (regs.FLUSH_END_LO, 0xFFFF_FFFF, 0xFFFF_FFC0),
        (regs.FLUSH_END_HI, 0xFFFF_FFFF, 0x3FFF),
        (regs.ERR_INJECT, 0xFFF8_0080 | inject_value(1, 0, 0x7F, 3, 1),
         inject_value(1, 0, 0x7F, 3, 1)),
        (regs.ERR_INJECT, inject_value(0, INJECT_TAG_SINGLE, 5, 2, 1),
         inject_value(0, INJECT_TAG_SINGLE, 5, 2, 1)),
    ]
    wrong = []
    for address, value, expected in cases:
        await env.apb.write(address, value)
        got = await env.apb.read(address)
        if got != expected:
            wrong.append(f"{address:#06x}: wrote {value:#x}, read {got:#x}, expected {expected:#x}")
    await env.apb.write(regs.SCRUB_CTRL, 0x00FF_0000)
    status = await env.apb.read(regs.FLUSH_STATUS)
    if status:
        wrong.append(f"RegFlushStatus {status:#x} after a RegFlushCtrl write without START")

    # status registers with nothing set: only W1C bits are writable, and they only clear
    for address in (regs.ERR_STATUS, regs.IRQ_STATUS, regs.FLUSH_STATUS, regs.RAND_ALARM,
                    regs.XCORE_ALARM):
        await raw_write(env, address, 0xFFFF_FFFF)
        got = await env.apb.read(address)
        if got:
            wrong.append(f"{address:#06x} reads {got:#x} after all ones were written")

    # the strobes and PPROT change nothing
    await env.apb.write(regs.per_class(regs.WAY_MASK, 6), 0x1234, strobe=0)
    await env.apb.write(regs.per_class(regs.RAND_THRESH, 6), 0x89AB_CDEF, strobe=0x1)
    dut.pprot.value = 0x7
    await env.apb.write(regs.per_class(regs.XCORE_THRESH, 6), 0x0102_0304, strobe=0x8)
    dut.pprot.value = 0
    for address, expected in ((regs.per_class(regs.WAY_MASK, 6), 0x1234),
                              (regs.per_class(regs.RAND_THRESH, 6), 0x89AB_CDEF),
                              (regs.per_class(regs.XCORE_THRESH, 6), 0x0102_0304)):
        got = await env.apb.read(address)
        if got != expected:
            wrong.append(f"{address:#06x}: read {got:#x} after a strobed write of {expected:#x}")

    # swap: the latched value stays readable after RegSwapSelect moves
    await env.apb.write(regs.per_class(regs.RAND_COUNT, 5), 11)
    await env.apb.write(regs.per_class(regs.XCORE_COUNT, 5), 22)
    await env.apb.write(regs.SWAP_SELECT, 5)
    await env.apb.write(regs.SWAP_DATA, 0xDEAD_BEEF)
    await env.apb.write(regs.SWAP_SELECT, 0x10 | 5)
    expected = [(regs.SWAP_DATA, 11), (regs.per_class(regs.RAND_COUNT, 5), 0xDEAD_BEEF),
                (regs.per_class(regs.XCORE_COUNT, 5), 22)]
    wrong += [f"first swap: {item}" for item in await differences(env, expected)]
    await env.apb.write(regs.SWAP_DATA, 44)
    expected = [(regs.SWAP_DATA, 22), (regs.per_class(regs.RAND_COUNT, 5), 0xDEAD_BEEF),
                (regs.per_class(regs.XCORE_COUNT, 5), 44)]
    wrong += [f"second swap: {item}" for item in await differences(env, expected)]
    assert not wrong, "; ".join(wrong)


@cocotb.test()
async def test_refused_transfers_change_nothing(dut):
    """Unmapped, misaligned and out-of-range addresses, read-only registers and invalid field
    values: PSLVERR, a read of zero, and no register changes, aliases included."""
    env = await setup(dut)
    slices = env.num_slices

    # distinctive values where an aliased write would land
    for index in range(slices):
        await env.apb.write(regs.per_slice(regs.SLICE_MODE, index), 1)
    for agent in range(17):
        await env.apb.write(regs.per_agent(regs.CAUSED_COUNT, agent), 0x100 + agent)
    await env.apb.write(regs.ERR_INJECT, inject_value(0, 0, 9))
    watched = [address for address, _ in reset_values(env)
               if address not in (regs.STATUS, regs.WINDOW_SEQ)]
    snapshot = [(address, await env.apb.read(address)) for address in watched]

    unmapped = [0x0001, 0x0101, 0x0142, 0x0203, 0x0241, 0x0301, 0x0385, 0x0391, 0x0401,
                0x0502, 0x0505, 0x0521, 0x0525, 0x0611, 0x0621, 0x0705, 0x0703,
                0x0008, 0x0180, 0x01FC, 0x0388, 0x038C, 0x039C, 0x0444, 0x047C, 0x04C4,
                0x04FC, 0x050C, 0x0510, 0x051C, 0x053C, 0x061C, 0x0624, 0x0710, 0x0800,
                0x1000, 0x8000, 0xFFFC]
    for index in range(slices, 16):
        unmapped += [regs.per_slice(regs.SLICE_MODE, index), regs.per_slice(regs.LFSR_SEED, index)]
    wrong = []
    for address in unmapped:
        value, error = await env.apb._transfer(address, False, 0, 0)
        if not error or value:
            wrong.append(f"read of {address:#06x}: PSLVERR {int(error)}, data {value:#x}")
        if not await raw_write(env, address, 0x5A5A_5A5A):
            wrong.append(f"write to {address:#06x} taken without PSLVERR")

    read_only = [regs.ID, regs.STATUS, regs.WINDOW_SEQ, regs.ERR_INFO, regs.ERR_ADDR_LO,
                 regs.ERR_ADDR_HI]
    invalid = [
        (regs.per_slice(regs.LFSR_SEED, 0), 0xFFFF_0000),
        (regs.per_class(regs.WAY_MASK, 1), 0x0001_0000),
        (regs.per_class(regs.QUOTA, 2), 0x0000_0031),
        (regs.TIMEOUT, 0xFFFF_0000),
        (regs.TRACKER_LIMIT, 0x40),
        (regs.TRACKER_LIMIT, 0x3F),
        (regs.TRACKER_LIMIT, env.trackers - 1),
        (regs.ERR_INJECT, inject_value(0, 3, 72)),
        (regs.ERR_INJECT, inject_value(0, 2, tag_code_width(env))),
        (regs.ERR_INJECT, inject_value(0, 5)),
        (regs.FLUSH_WAY, way_value(slices, 0, 0)),
        (regs.FLUSH_WAY, way_value(0, env.sets, 0)),
        (regs.FLUSH_CTRL, 3 << 1),
    ]
    for address in read_only:
        if not await raw_write(env, address, 0xFFFF_FFFF):
            wrong.append(f"write to read-only {address:#06x} taken without PSLVERR")
    for address, value in invalid:
        if not await raw_write(env, address, value):
            wrong.append(f"invalid {value:#x} to {address:#06x} taken without PSLVERR")

    for address, before in snapshot:
        after = await env.apb.read(address)
        if after != before:
            wrong.append(f"{address:#06x} changed from {before:#x} to {after:#x}")
    assert await env.apb.read(regs.ID) == regs.ID_VALUE
    assert not wrong, "; ".join(wrong)


@cocotb.test()
async def test_error_log_keeps_first_error(dut):
    """A second error while VALID only sets OVERFLOW and is counted as dropped. The clear keeps
    KIND and the fields, RegIrqStatus.ERROR is read-only, and irq_error_o follows the log."""
    env = await setup(dut)
    first_line = env.lines_in_set(1, 30, 1)[0]
    second_line = env.lines_in_set(2, 31, 1)[0]
    third_line = env.lines_in_set(3, 32, 1)[0]
    await env.apb.write(regs.IRQ_ENABLE, IRQ_ERROR)
    await env.apb.write(regs.ERR_DROP_COUNT, 0)

    first = await env.cores[3].request(Op.READ_UNIQUE, first_line, core_id=5)
    await env.quiesce()
    second = await env.io.request(Op.READ_SHARED, second_line)
    await env.quiesce()
    await env.cycles(4)
    assert first.err == Err.PROTOCOL and second.err == Err.PROTOCOL, (first.err, second.err)

    wrong = []
    status, info, line = await read_log(env)
    fields = info_fields(info)
    if status != ERR_VALID | KIND_PROTOCOL << 4 | ERR_OVERFLOW:
        wrong.append(f"RegErrStatus {status:#x} after two errors")
    if fields != dict(slice=1, agent=3, opcode=int(Op.READ_UNIQUE)) or line != first_line:
        wrong.append(f"log holds {fields} line {line:#x}, not the first error "
                     f"(slice 1, agent 3, ReadUnique, line {first_line:#x})")
    drops = await env.apb.read(regs.ERR_DROP_COUNT)
    if drops != 1:
        wrong.append(f"RegErrDropCount {drops}, expected 1")
    irq_status = await env.apb.read(regs.IRQ_STATUS)
    if irq_status != IRQ_ERROR:
        wrong.append(f"RegIrqStatus {irq_status:#x} with the log valid")
    if pins(env) != (0, 1):
        wrong.append(f"interrupt pins {pins(env)} with the log valid")

    # neither RegIrqStatus.ERROR nor a zero clears the log
    await raw_write(env, regs.IRQ_STATUS, IRQ_ERROR)
    await raw_write(env, regs.ERR_STATUS, 0xFFFF_FFFE)
    await env.cycles(2)
    again = await read_log(env)
    if again != (status, info, line):
        wrong.append(f"log changed to {again} by writes that clear nothing")
    if pins(env)[1] != 1:
        wrong.append("irq_error_o dropped without a clear")

    # the clear keeps KIND and the fields
    await env.apb.write(regs.ERR_STATUS, ERR_VALID)
    await env.cycles(2)
    cleared = await read_log(env)
    if cleared != (KIND_PROTOCOL << 4, info, line):
        wrong.append(f"after the clear the log reads {cleared}")
    if (await env.apb.read(regs.IRQ_STATUS)) != 0 or pins(env)[1] != 0:
        wrong.append("RegIrqStatus.ERROR or irq_error_o still set after the clear")

    # the next error is logged in full, without OVERFLOW
    third = await env.cores[2].request(Op.WRITE_STASH, third_line)
    await env.quiesce()
    await env.cycles(4)
    status, info, line = await read_log(env)
    fields = info_fields(info)
    if status != ERR_VALID | KIND_PROTOCOL << 4 or line != third_line \
            or fields != dict(slice=3, agent=2, opcode=int(Op.WRITE_STASH)):
        wrong.append(f"third error: {third.err.name}, status {status:#x}, {fields}, line {line:#x}")
    if await env.apb.read(regs.ERR_DROP_COUNT) != 1:
        wrong.append("a logged error was counted as dropped")
    await env.apb.write(regs.IRQ_ENABLE, 0)
    await env.cycles(2)
    if pins(env)[1] != 0:
        wrong.append("irq_error_o high with ERROR disabled")
    assert not wrong, "; ".join(wrong)


@cocotb.test()
async def test_error_counts_saturate(dut):
    """RegDataCorrCount, RegTagCorrCount and RegErrDropCount take a written value and saturate
    at 2^32 - 1 rather than wrap."""
    env = await setup(dut, ordered=True)
    wrong = []

    # data: a one-bit check-bit error read three times from 2^32 - 2
    line = env.lines_in_set(2, 50, 1)[0]
    await env.apb.write(regs.ERR_INJECT, inject_value(2, INJECT_DATA_SINGLE, 64))
    await env.cycles(regs.CONFIG_DELAY + 4)
    await env.run(IO, Op.READ_ONCE, line)
    await env.apb.write(regs.DATA_CORR_COUNT, COUNT_MAX - 1)
    if await env.apb.read(regs.DATA_CORR_COUNT) != COUNT_MAX - 1:
        wrong.append("RegDataCorrCount did not take the written value")
    for core in (4, 5, 6):
        txn = await env.run(core, Op.READ_SHARED, line)
        if txn.err != Err.NONE:
            wrong.append(f"core {core} read flagged {txn.beat_err}")
    await env.cycles(8)
    got = await env.apb.read(regs.DATA_CORR_COUNT)
    if got != COUNT_MAX:
        wrong.append(f"RegDataCorrCount {got:#x} after three corrections from 2^32 - 2")

    # tag: a corrected pass from 2^32 - 1
    lines = env.lines_in_set(1, 14, 3)
    for each in lines:
        await env.run(IO, Op.READ_ONCE, each)
    await env.apb.write(regs.TAG_CORR_COUNT, COUNT_MAX)
    await env.apb.write(regs.ERR_INJECT, inject_value(1, INJECT_TAG_SINGLE, 40))
    await env.cycles(regs.CONFIG_DELAY + 4)
    await env.run(3, Op.READ_SHARED, lines[1])
    await env.run(7, Op.READ_SHARED, lines[0])
    await env.run(8, Op.READ_SHARED, lines[2])
    await env.cycles(8)
    got = await env.apb.read(regs.TAG_CORR_COUNT)
    if got != COUNT_MAX:
        wrong.append(f"RegTagCorrCount {got:#x} after a correction from 2^32 - 1")

    # drops: three errors with the log clear, counted from 2^32 - 2
    env.ordered = False
    await env.apb.write(regs.ERR_DROP_COUNT, COUNT_MAX - 1)
    stray = env.lines_in_set(0, 70, 3)
    for index, each in enumerate(stray):
        txn = await env.io.request(Op.READ_SHARED, each)
        await env.quiesce()
        if txn.err != Err.PROTOCOL:
            wrong.append(f"illegal I/O ReadShared {index} answered {txn.err.name}")
    await env.cycles(4)
    got = await env.apb.read(regs.ERR_DROP_COUNT)
    if got != COUNT_MAX:
        wrong.append(f"RegErrDropCount {got:#x} after two drops from 2^32 - 2")
    status = await env.apb.read(regs.ERR_STATUS)
    if status & (ERR_VALID | ERR_OVERFLOW) != ERR_VALID | ERR_OVERFLOW:
        wrong.append(f"RegErrStatus {status:#x} after three errors")
    assert not wrong, "; ".join(wrong)


@cocotb.test()
async def test_timeout_change_applies_to_running_wait(dut):
    """A raised RegTimeout lets a running CompAck wait go on, and a lowered one below what the
    wait has lasted ends it within a few cycles."""
    env = await setup(dut)
    await env.apb.write(regs.TIMEOUT, 150)
    await env.cycles(regs.CONFIG_DELAY + 4)
    line = env.lines_in_set(0, 90, 1)[0]
    env.cores[2].withhold_comp_ack = True
    await env.cores[2].request(Op.READ_SHARED, line)
    env.cores[2].withhold_comp_ack = False
    data_cycle = env.cycle
    await env.apb.write(regs.TIMEOUT, 3000)
    raised = env.cycle
    assert raised - data_cycle < 100, f"the raise came {raised - data_cycle} cycles after the data"

    follower = env.cores[6].issue(Op.READ_UNIQUE, line)
    await env.until(data_cycle + 800)
    status = await env.apb.read(regs.ERR_STATUS)
    assert not status & ERR_VALID, f"RegErrStatus {status:#x}: the wait ended under the old 150"
    assert not follower.done.is_set(), \
        f"the ReadUnique finished at {follower.done_cycle - data_cycle} cycles, CompAck missing"

    await env.apb.write(regs.TIMEOUT, 50)
    lowered = env.cycle
    await follower.done.wait()
    waited = follower.done_cycle - lowered
    env.report("cycles from the lowered timeout to the waiting ReadUnique's end", waited)
    assert follower.grant == Priv.E and env.cores[2].state(line) == Priv.I
    assert waited < 200, f"the ReadUnique ended {waited} cycles after the timeout was lowered"
    await env.quiesce()
    status, info, logged = await read_log(env)
    fields = info_fields(info)
    assert status & 0xF1 == ERR_VALID | KIND_TIMEOUT << 4 and logged == line \
        and fields["agent"] == 2 and fields["opcode"] == int(Op.READ_SHARED), \
        f"log {status:#x} {fields} line {logged:#x}"


@cocotb.test()
async def test_flush_status_bits(dut):
    """DONE and ERROR clear only by their own W1C bit, BUSY ignores writes, a start clears DONE
    at once, and RegFlushCtrl without START starts nothing."""
    env = await setup(dut)
    wrong = []

    # a way flush of an empty way
    await env.apb.write(regs.FLUSH_WAY, way_value(0, 3, 5))
    await env.apb.write(regs.FLUSH_CTRL, START | FLUSH_WAY << 1)
    status = await wait_flush(env)
    if status != DONE:
        wrong.append(f"status {status:#x} after a way flush")
    if await env.apb.read(regs.FLUSH_CTRL) != 0:
        wrong.append("RegFlushCtrl START did not read as zero")
    for value in (0, BUSY, ERROR, 0xFFFF_FFF9):
        await raw_write(env, regs.FLUSH_STATUS, value)
        status = await env.apb.read(regs.FLUSH_STATUS)
        if status != DONE:
            wrong.append(f"writing {value:#x} to RegFlushStatus left {status:#x}")
    await env.apb.write(regs.FLUSH_CTRL, FLUSH_CLEAN_INVALID << 1)
    await env.cycles(8)
    status = await env.apb.read(regs.FLUSH_STATUS)
    if status != DONE or await env.apb.read(regs.FLUSH_CTRL) != FLUSH_CLEAN_INVALID << 1:
        wrong.append(f"RegFlushCtrl without START changed the status to {status:#x}")

    # a long range: the start clears DONE, and BUSY shows at the next read
    await set_range(env, 0x6_0000, 0x6_0000 + 1023)
    await env.apb.write(regs.FLUSH_CTRL, START | FLUSH_CLEAN_INVALID << 1)
    status = await env.apb.read(regs.FLUSH_STATUS)
    if status != BUSY:
        wrong.append(f"status {status:#x} right after a 1024-line start, expected BUSY alone")
    await raw_write(env, regs.FLUSH_STATUS, 0xFFFF_FFFF)
    status = await env.apb.read(regs.FLUSH_STATUS)
    if not status & BUSY:
        wrong.append(f"status {status:#x} after all ones were written during the flush")

    # a refused start while BUSY leaves KIND as it was
    if not await raw_write(env, regs.FLUSH_CTRL, START | FLUSH_CLEAN_SHARED << 1):
        wrong.append("a start while BUSY was taken without PSLVERR")
    kind = await env.apb.read(regs.FLUSH_CTRL)
    if kind != FLUSH_CLEAN_INVALID << 1:
        wrong.append(f"RegFlushCtrl reads {kind:#x} after a refused start while BUSY")
    status = await wait_flush(env)
    if status != DONE:
        wrong.append(f"status {status:#x} at the end of the range flush")

    # a failed write: ERROR and DONE clear one at a time
    slice_index, set_index = 2, 19
    line = env.lines_in_set(slice_index, set_index, 1)[0]
    await env.run(4, Op.READ_UNIQUE, line)
    env.cores[4].store(line)
    await env.evict(4, line)
    env.memory.write_errors = {line}
    await set_range(env, line, line)
    await env.apb.write(regs.FLUSH_CTRL, START | FLUSH_CLEAN_SHARED << 1)
    status = await wait_flush(env)
    if status != DONE | ERROR:
        wrong.append(f"status {status:#x} after a failed CleanShared write")
    await env.apb.write(regs.FLUSH_STATUS, ERROR)
    status = await env.apb.read(regs.FLUSH_STATUS)
    if status != DONE:
        wrong.append(f"writing ERROR left {status:#x}")
    await env.apb.write(regs.FLUSH_STATUS, DONE)
    status = await env.apb.read(regs.FLUSH_STATUS)
    if status != 0:
        wrong.append(f"writing DONE left {status:#x}")
    await env.apb.write(regs.ERR_STATUS, ERR_VALID)

    # the line stayed Dirty, so a good flush now writes it
    env.memory.write_errors = set()
    await env.apb.write(regs.FLUSH_CTRL, START | FLUSH_CLEAN_SHARED << 1)
    status = await wait_flush(env)
    if status != DONE:
        wrong.append(f"status {status:#x} after the good CleanShared")
    await env.quiesce()
    if env.memory.store.line(line) != env.scoreboard.current(line):
        wrong.append("memory does not hold the line after the good CleanShared")
    await final_sweep(env, [line])
    assert not wrong, "; ".join(wrong)


@cocotb.test()
async def test_errors_of_several_slices_in_one_cycle(dut):
    """Stray CompAcks from four cores to four slices in one cycle, the log clear: one is logged
    whole with OVERFLOW, and the other three are counted as dropped."""
    env = await setup(dut)
    await env.apb.write(regs.ERR_DROP_COUNT, 0)
    slices = min(env.num_slices, 4)
    for core in range(slices):
        env.cores[core].srsp_queue.append(SRSP.pack(kind=SrspKind.COMP_ACK,
                                                    slice=slices - 1 - core, handle=7,
                                                    state=0, data_follows=0))
    await env.quiesce()
    await env.cycles(40)
    status, info, line = await read_log(env)
    fields = info_fields(info)
    drops = await env.apb.read(regs.ERR_DROP_COUNT)
    env.report("slice logged from four stray CompAcks in one cycle", fields["slice"])
    assert status == ERR_VALID | KIND_PROTOCOL << 4 | ERR_OVERFLOW, f"RegErrStatus {status:#x}"
    assert fields["agent"] == slices - 1 - fields["slice"] and fields["opcode"] == 0 \
        and line == 0, f"logged {fields} line {line:#x}, which is none of the four errors"
    assert fields["slice"] == 0, f"slice {fields['slice']} logged, not the lowest"
    assert drops == slices - 1, f"RegErrDropCount {drops}, expected {slices - 1}"


@cocotb.test()
async def test_flush_beside_requests_holding_trackers(dut):
    """Sixteen cores send 48 misses to slice 0 and keep their CompAcks back. Requests get at most
    TRACKERS - 2 trackers, so a range flush in the slice still finishes on the two kept back."""
    env = await setup(dut)
    await env.apb.write(regs.TIMEOUT, 60000)
    await env.apb.write(regs.TRACKER_LIMIT, env.trackers - 2)
    await env.cycles(regs.CONFIG_DELAY + 4)

    # a Dirty line to flush
    line = env.lines_in_set(0, 5, 1)[0]
    await env.run(4, Op.READ_UNIQUE, line)
    env.cores[4].store(line)
    await env.evict(4, line)

    # three misses per core, each held by its missing CompAck
    misses = []
    for core in env.cores:
        core.withhold_comp_ack = True
        for index in range(3):
            other = env.lines_in_set(0, 20 + 3 * core.index + index, 1, first_tag=40)[0]
            misses.append(core.issue(Op.READ_SHARED, other))
    start = env.cycle
    while sum(txn.done.is_set() for txn in misses) < env.trackers - 2 and env.cycle - start < 3000:
        await env.cycles(20)
    await env.cycles(200)
    served = sum(txn.done.is_set() for txn in misses)
    env.report("misses served while every CompAck is held", served)

    await set_range(env, line, line)
    await env.apb.write(regs.FLUSH_CTRL, START | FLUSH_CLEAN_INVALID << 1)
    flushed = env.cycle
    status = await wait_flush(env, limit=3000)
    took = env.cycle - flushed
    env.report("cycles for the one-line flush beside held trackers", took)
    in_memory = env.memory.store.line(line) == env.scoreboard.current(line)

    for core in env.cores:
        core.withhold_comp_ack = False
    for txn in misses:
        if txn.done.is_set():
            env.agents[txn.agent].send_comp_ack(txn)
    for txn in misses:
        await txn.done.wait()
    await env.quiesce()
    assert served <= env.trackers - 2, f"{served} misses held trackers, above TRACKERS - 2"
    assert status == DONE and in_memory, f"flush status {status:#x}, line in memory {in_memory}"
    await final_sweep(env, [line])


@cocotb.test()
async def test_range_step_waits_for_victim_write(dut):
    """A range flush of a line whose victim write still awaits its B ends only after the B."""
    env = await setup(dut, latency=40)
    await env.set_all_modes(masks=True)
    await env.set_way_mask(0, 0x0001)
    env.memory.write_latency = 600
    wrong = []
    for round_index, kind in enumerate((FLUSH_CLEAN_SHARED, FLUSH_CLEAN_INVALID)):
        line, other = env.lines_in_set(1, 150 + round_index, 2)
        await set_range(env, line, line)
        await env.cores[2].request(Op.READ_UNIQUE, line)
        env.cores[2].store(line)
        times = {}

        def watch():
            pending = env.memory.outstanding_writes(line)
            if pending and "write" not in times:
                times["write"] = env.cycle
            if not pending and "write" in times and "b" not in times:
                times["b"] = env.cycle

        env.hooks.append(watch)
        miss = env.cores[4].issue(Op.READ_SHARED, other)
        for _ in range(3000):
            if "write" in times:
                break
            await env.cycles(1)
        assert "write" in times, "the victim was never written to memory"
        await env.apb.write(regs.FLUSH_CTRL, START | kind << 1)
        started = env.cycle
        status = await wait_flush(env, limit=5000)
        seen = env.cycle
        await miss.done.wait()
        await env.quiesce()
        env.hooks.remove(watch)
        if status != DONE:
            wrong.append(f"kind {kind}: status {status:#x}")
        if "b" not in times or seen <= times["b"]:
            wrong.append(f"kind {kind}: flush started in cycle {started} was done by cycle "
                         f"{seen}, the victim's B came in cycle {times.get('b')}")
        await env.cores[4].wait_evicted(other)
    env.memory.write_latency = env.latency
    assert not wrong, "; ".join(wrong)


@cocotb.test()
async def test_victim_snoop_timeout_logged(dut):
    """Core 5 holds its SNP ready low on a victim's SnpInvalidate for three timeouts, in which
    nothing may be logged, and then takes the snoop and keeps its answer back. The wait counts
    from the take, the log names the victim line and the miss's opcode, and the answer, sent
    after the timeout, is dropped and counted."""
    env = await setup(dut, latency=40)
    await env.set_all_modes(masks=True)
    await env.set_way_mask(0, 0x0001)
    timeout = 100
    await env.apb.write(regs.TIMEOUT, timeout)
    await env.cycles(regs.CONFIG_DELAY + 4)
    victim, line = env.lines_in_set(3, 77, 2)
    holder = env.cores[5]
    await holder.request(Op.READ_SHARED, victim)
    assert holder.state(victim) != Priv.I

    held = {}
    plain_on_snp = holder.on_snp

    def keep_answer(fields):
        plain_on_snp(fields)
        if fields["line_addr"] == victim and "taken" not in held:
            held["taken"] = env.cycle
            held["answer"] = next(entry for entry in holder.pending_snoops if entry[1] == victim)
            holder.pending_snoops.remove(held["answer"])

    holder.on_snp = keep_answer
    holder.snp_held = True
    start = env.cycle
    miss = env.io.issue(Op.READ_ONCE, line)
    await env.until(start + 3 * timeout)
    status = await env.apb.read(regs.ERR_STATUS)
    assert not status & ERR_VALID, \
        f"RegErrStatus {status:#x} before core 5 had taken the victim's snoop"

    holder.snp_held = False
    while "taken" not in held:
        await env.cycles(1)
    taken = held["taken"]
    logged_at = None
    while logged_at is None and env.cycle < taken + timeout + 40:
        if (await env.apb.read(regs.ERR_STATUS)) & ERR_VALID:
            logged_at = env.cycle
    env.report("cycles from the victim's snoop taken to its timeout seen",
               logged_at - taken if logged_at is not None else "never")
    await miss.done.wait()
    waited = miss.done_cycle - taken
    env.report("cycles of the ReadOnce after the victim snoop was taken", waited)
    status, info, logged = await read_log(env)
    fields = info_fields(info)
    drops = await env.apb.read(regs.ERR_DROP_COUNT)

    # the answer comes late
    holder.on_snp = plain_on_snp
    srsp, beats = held["answer"][2], held["answer"][3]
    holder.srsp_queue.append((srsp, beats) if beats else srsp)
    await env.quiesce()
    await env.cycles(20)
    late_status = await env.apb.read(regs.ERR_STATUS)
    late_drops = await env.apb.read(regs.ERR_DROP_COUNT)
    assert logged_at is not None and logged_at >= taken + timeout, \
        f"timeout seen in cycle {logged_at}, the snoop was taken in cycle {taken}"
    assert miss.err == Err.NONE and waited < timeout + 400, (miss.err, waited)
    assert status == ERR_VALID | KIND_TIMEOUT << 4 and logged == victim \
        and fields == dict(slice=3, agent=5, opcode=int(Op.READ_ONCE)), \
        f"log {status:#x} {fields} line {logged:#x}, expected the victim {victim:#x}"
    assert late_status & ERR_OVERFLOW and late_drops == drops + 1, \
        f"after the late answer: RegErrStatus {late_status:#x}, drops {drops} then {late_drops}"

    # core 5's bit was cleared, so a ReadUnique snoops nobody
    mark = len(env.scoreboard.snoop_log)
    txn = await env.cores[7].request(Op.READ_UNIQUE, victim)
    assert txn.grant == Priv.E and not env.scoreboard.snoop_log[mark:], \
        f"grant {txn.grant}, snoops {env.scoreboard.snoop_log[mark:]}"
    await env.quiesce()


@cocotb.test()
async def test_error_meeting_the_log_clear(dut):
    """A stray CompAck sent a little earlier each round than the clear of a full log. Every error
    is either logged after the clear or counted as dropped, never both and never neither."""
    env = await setup(dut)
    stray = SRSP.pack(kind=SrspKind.COMP_ACK, slice=2, handle=9, state=0, data_follows=0)
    outcomes = []
    wrong = []
    for offset in range(0, 20):
        if not (await env.apb.read(regs.ERR_STATUS)) & ERR_VALID:
            env.cores[3].srsp_queue.append(stray)
            await env.cycles(25)
        dropped = await env.apb.read(regs.ERR_DROP_COUNT)
        env.cores[3].srsp_queue.append(stray)
        await env.cycles(offset)
        await env.apb.write(regs.ERR_STATUS, ERR_VALID)
        await env.cycles(25)
        status = await env.apb.read(regs.ERR_STATUS)
        counted = await env.apb.read(regs.ERR_DROP_COUNT) - dropped
        logged = status & ERR_VALID
        outcomes.append((offset, logged, counted))
        if logged + counted != 1:
            wrong.append(f"offset {offset}: logged {logged}, counted {counted}")
        elif logged and status & ERR_OVERFLOW:
            wrong.append(f"offset {offset}: OVERFLOW set beside the one error after the clear")
    env.report("clear offsets at which the stray error was logged",
               [offset for offset, logged, _ in outcomes if logged])
    assert not wrong, "; ".join(wrong)
    logged_at = [logged for _, logged, _ in outcomes]
    assert any(logged_at) and not all(logged_at), f"the sweep did not cross the clear: {outcomes}"


@cocotb.test()
async def test_configuration_written_during_initialization(dut):
    """A way mask, masks on and a data injection written while the slices initialize take effect
    for the first requests."""
    env = await setup(dut, ordered=True)
    await env.reset(cycles=3)
    await env.apb.write(regs.per_class(regs.WAY_MASK, 2), 0x0100)
    await env.apb.write(regs.per_slice(regs.SLICE_MODE, 0), regs.SLICE_MODE_MASKS)
    await env.apb.write(regs.ERR_INJECT, inject_value(1, INJECT_DATA_SINGLE, 64))
    initializing = not (await env.apb.read(regs.STATUS)) & 1
    env.model.set_way_mask(2, 0x0100)
    env.model.configure(0, masks_on=True)
    await env.wait_credits()
    assert initializing, "the writes did not land during initialization"

    # class 2 has way 8 alone in slice 0, so each miss evicts the one before
    lines = env.lines_in_set(0, 10, 3)
    for core, line in zip((3, 4, 5), lines):
        await env.run(core, Op.READ_SHARED, line, 2)
    for core, line in zip((3, 4), lines):
        assert env.cores[core].state(line) == Priv.I, f"core {core} kept {line:#x}"

    # the first fill of slice 1 took the injection
    line = env.lines_in_set(1, 12, 1)[0]
    await env.run(IO, Op.READ_ONCE, line)
    await env.run(6, Op.READ_SHARED, line)
    await env.cycles(8)
    assert await env.apb.read(regs.DATA_CORR_COUNT) == 1, "the injection armed during init was lost"


@cocotb.test()
async def test_fields_of_other_kinds_read_zero(dut):
    """Protocol, data and protocol errors logged in turn: every field the new kind does not use
    reads zero, whatever the previous entry left there."""
    env = await setup(dut, ordered=True)
    data_line = env.lines_in_set(3, 5, 1)[0]
    await env.apb.write(regs.ERR_INJECT, inject_value(3, 3, bit=0, word=0, beat=1))
    await env.cycles(regs.CONFIG_DELAY + 4)
    await env.run(2, Op.READ_SHARED, data_line)
    env.scoreboard.data_errors.clear()
    await env.evict(2, data_line)
    _, set_index, way = env.model.locate(data_line)
    env.ordered = False
    wrong = []

    # protocol error: no set, way or beat
    protocol_line = env.lines_in_set(1, 44, 1)[0]
    await env.cores[3].request(Op.READ_UNIQUE, protocol_line, core_id=5)
    await env.quiesce()
    status, info, line = await read_log(env)
    expected = 1 | int(Op.READ_UNIQUE) << 14 | 3 << 9
    if status != ERR_VALID | KIND_PROTOCOL << 4 or info != expected or line != protocol_line:
        wrong.append(f"first protocol error: status {status:#x} info {info:#x} line {line:#x}, "
                     f"expected info {expected:#x} line {protocol_line:#x}")
    await env.apb.write(regs.ERR_STATUS, ERR_VALID)

    # data error: no agent, opcode or address
    txn = await env.cores[4].request(Op.READ_SHARED, data_line)
    await env.quiesce()
    status, info, line = await read_log(env)
    expected = 3 | way << 4 | 1 << 8 | set_index << 18
    if txn.beat_err.get(1) != Err.DATA or status != ERR_VALID | 4 << 4 or info != expected \
            or line != 0:
        wrong.append(f"data error: beats {txn.beat_err}, status {status:#x} info {info:#x} "
                     f"line {line:#x}, expected info {expected:#x} line 0")
    await env.apb.write(regs.ERR_STATUS, ERR_VALID)

    # protocol error again: the data error's set, way and beat are gone
    protocol_line = env.lines_in_set(2, 45, 1)[0]
    await env.io.request(Op.READ_SHARED, protocol_line)
    await env.quiesce()
    status, info, line = await read_log(env)
    expected = 2 | int(Op.READ_SHARED) << 14 | IO << 9
    if status != ERR_VALID | KIND_PROTOCOL << 4 or info != expected or line != protocol_line:
        wrong.append(f"second protocol error: status {status:#x} info {info:#x} line {line:#x}, "
                     f"expected info {expected:#x} line {protocol_line:#x}")
    assert not wrong, "; ".join(wrong)


async def back_to_back(env, transfers):
    """APB transfers with PSEL held high from one to the next, so each setup phase follows the
    previous access phase directly. Returns (data, PSLVERR) of each."""
    dut = env.dut
    results = []
    for address, write, data in transfers:
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(write)
        dut.paddr.value = address
        dut.pwdata.value = data if write else 0
        dut.pstrb.value = 0xF if write else 0
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        await RisingEdge(dut.clk)
        assert int(dut.pready.value) == 1, f"PREADY low on the transfer to {address:#06x}"
        results.append((None if write else dut.prdata.value.to_unsigned(),
                        int(dut.pslverr.value)))
    env.apb.idle()
    return results


@cocotb.test()
async def test_back_to_back_transfers(dut):
    """Reads, writes and refused transfers with no idle cycle between them."""
    env = await setup(dut)
    mask = regs.per_class(regs.WAY_MASK, 9)
    quota = regs.per_class(regs.QUOTA, 9)
    count = regs.per_class(regs.RAND_COUNT, 9)
    transfers = [
        ((mask, True, 0x1111), (None, 0)),
        ((mask, False, 0), (0x1111, 0)),
        ((mask, True, 0x2222), (None, 0)),
        ((0x0203, True, 0x3333), (None, 1)),
        ((mask, False, 0), (0x2222, 0)),
        ((0x0FFC, False, 0), (0, 1)),
        ((regs.ID, False, 0), (regs.ID_VALUE, 0)),
        ((quota, True, 17), (None, 1)),
        ((quota, False, 0), (16, 0)),
        ((count, True, 33), (None, 0)),
        ((regs.SWAP_SELECT, True, 9), (None, 0)),
        ((regs.SWAP_DATA, True, 5), (None, 0)),
        ((regs.SWAP_DATA, False, 0), (33, 0)),
        ((count, False, 0), (5, 0)),
        ((regs.ID, True, 0), (None, 1)),
        ((mask, False, 0), (0x2222, 0)),
    ]
    results = await back_to_back(env, [transfer for transfer, _ in transfers])
    wrong = [f"{index}: {transfer[0]:#06x} {'write' if transfer[1] else 'read'} gave {got}, "
             f"expected {expected}"
             for index, ((transfer, expected), got) in enumerate(zip(transfers, results))
             if got != expected]
    assert not wrong, "; ".join(wrong)


async def hold_modified(env, lines, first_core=0):
    txns = [env.cores[(first_core + index) % 16].issue(Op.READ_UNIQUE, line)
            for index, line in enumerate(lines)]
    for txn in txns:
        await txn.done.wait()
    for index, line in enumerate(lines):
        env.cores[(first_core + index) % 16].store(line)
    await env.quiesce()


@cocotb.test()
async def test_range_flush_across_address_boundaries(dut):
    """Ranges across the RegFlushStartLo/Hi split (byte address 2^32) and ending at the last line
    of the 40-bit space: exactly the range is flushed, the walk ends, and a failed write logs the
    full line address."""
    env = await setup(dut)
    wrong = []

    # across byte address 2^32, one held line either side of the range
    boundary = 1 << 26
    lines = list(range(boundary - 7, boundary + 7))
    await hold_modified(env, lines)
    await set_range(env, lines[1], lines[-2])
    await env.apb.write(regs.FLUSH_CTRL, START | FLUSH_CLEAN_INVALID << 1)
    status = await wait_flush(env, limit=5000)
    await env.quiesce()
    if status != DONE:
        wrong.append(f"status {status:#x} after the range across 2^32")
    for index, line in enumerate(lines):
        holder = env.cores[index % 16]
        inside = 0 < index < len(lines) - 1
        if inside and (holder.state(line) != Priv.I
                       or env.memory.store.line(line) != env.scoreboard.current(line)):
            wrong.append(f"line {line:#x} in the range: core {holder.index} "
                         f"{holder.state(line).name}, memory latest "
                         f"{env.memory.store.line(line) == env.scoreboard.current(line)}")
        if not inside and holder.state(line) != Priv.M:
            wrong.append(f"line {line:#x} outside the range lost by core {holder.index}")

    # the last lines of the address space, the last write failing
    top = (1 << 40) - 1
    lines = list(range(top - 6, top + 1))
    await hold_modified(env, lines, first_core=3)
    env.memory.write_errors = {top}
    await env.apb.write(regs.ERR_STATUS, ERR_VALID)
    await set_range(env, lines[1], top)
    await env.apb.write(regs.FLUSH_CTRL, START | FLUSH_CLEAN_INVALID << 1)
    status = await wait_flush(env, limit=5000)
    await env.quiesce()
    env.scoreboard.accept_loss(top)
    env.memory.write_errors = set()
    if status != DONE | ERROR:
        wrong.append(f"status {status:#x} after the range at the top with a failed write")
    status, info, logged = await read_log(env)
    if status & 0xF1 != ERR_VALID | 6 << 4 or logged != top:
        wrong.append(f"log {status:#x} line {logged:#x}, expected kind 6 line {top:#x}")
    if env.cores[3].state(lines[0]) != Priv.M:
        wrong.append(f"line {lines[0]:#x} below the range lost by core 3")
    for index, line in enumerate(lines[1:-1], start=1):
        if env.memory.store.line(line) != env.scoreboard.current(line):
            wrong.append(f"memory does not hold line {line:#x}")

    # the walk is over: a later flush starts and ends
    await set_range(env, 0x1000, 0x1003)
    await env.apb.write(regs.FLUSH_CTRL, START | FLUSH_CLEAN_SHARED << 1)
    status = await wait_flush(env, limit=2000)
    if status != DONE:
        wrong.append(f"status {status:#x} of the flush after the top range")
    assert not wrong, "; ".join(wrong)


@cocotb.test()
async def test_scrub_rewrite_leaves_injection_armed(dut):
    """A one-bit injection armed before the walk rewrites a corrected line is not spent on that
    rewrite. It goes to the next fill instead."""
    env = await setup(dut, ordered=True)
    slice_index = 1
    line = env.lines_in_set(slice_index, 0, 1)[0]
    later = env.lines_in_set(slice_index, 30, 1)[0]
    await arm(env, slice_index, inject.DATA_ONE, 64)
    await env.run(IO, Op.READ_ONCE, line)
    await arm(env, slice_index, inject.DATA_ONE, 66, 2, 1)
    start = await corrected(env)

    async def counted():
        return await env.apb.read(regs.DATA_CORR_COUNT) != start

    assert await scrub_first_step(env, counted), "the walk did not correct set 0, way 0"
    assert await corrected(env) - start == 1, "the scrub step counted more than one beat"

    await env.run(4, Op.READ_SHARED, line)
    after_read = await corrected(env) - start
    await env.run(IO, Op.READ_ONCE, later)
    await env.run(5, Op.READ_SHARED, later)
    after_fill = await corrected(env) - start
    assert after_read == 1, "the scrub rewrite took the armed injection"
    assert after_fill == 2, f"the next fill did not take the armed injection ({after_fill - 1})"


@cocotb.test()
async def test_swaps_under_concurrent_traffic(dut):
    """Sixteen cores evict each other's shielded lines in class 1 while both of its counts are
    swapped at random moments. Every event must be in exactly one read-back or the final count."""
    env = await setup(dut, seed=41, private_capacity=10)
    await env.set_all_modes(secure=True)
    env.counts.enabled = False
    rng = env.rng
    gained = [0, 0]
    written = [0, 0]
    swaps = 0
    streams = background_traffic(env, count=12)
    traffic = cocotb.start_soon(run_concurrent(env, streams))
    while not traffic.done():
        await env.cycles(rng.randint(30, 150))
        counter = rng.randint(0, 1)
        value = rng.randint(0, 1000)
        await env.apb.write(regs.SWAP_SELECT, counter << 4 | 1)
        await env.apb.write(regs.SWAP_DATA, value)
        gained[counter] += await env.apb.read(regs.SWAP_DATA) - written[counter]
        written[counter] = value
        swaps += 1
    await traffic
    final = [await env.apb.read(regs.per_class(regs.RAND_COUNT, 1)),
             await env.apb.read(regs.per_class(regs.XCORE_COUNT, 1))]
    totals = [gained[counter] + final[counter] - written[counter] for counter in (0, 1)]
    cross = len(observed_cross(env, 1))
    env.report("class 1 cross-core evictions and swaps", f"{cross} {swaps}")
    assert cross > 10 and swaps > 5, f"{cross} evictions and {swaps} swaps test nothing"
    assert totals == [cross, cross], \
        f"random-tier and cross-core totals {totals} over {swaps} swaps, {cross} evictions seen"
