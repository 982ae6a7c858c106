"""Register reset values, read-back, and PSLVERR on bad addresses, writes and values."""

import cocotb

from tb import regs
from tb.env import setup

RESET_VALUES = [
    (regs.ID, regs.ID_VALUE),
    (regs.TRACKER_LIMIT, regs.TRACKER_LIMIT_RESET),
    (regs.TIMEOUT, regs.TIMEOUT_RESET),
    (regs.SCRUB_CTRL, 0x00FF_0000),
    (regs.ERR_STATUS, 0),
    (regs.ERR_INFO, 0),
    (regs.IRQ_ENABLE, 0),
    (regs.IRQ_STATUS, 0),
]

# Counters, windows, thresholds, swap and flush, not built in this release
LATER_RESET_VALUES = [
    (regs.WINDOW_LENGTH, regs.WINDOW_LENGTH_RESET),
]


@cocotb.test()
async def test_reset_values(dut):
    env = await setup(dut)
    for address, value in RESET_VALUES:
        got = await env.apb.read(address)
        assert got == value, f"{address:#06x}: {got:#x}, expected {value:#x}"
    assert (await env.apb.read(regs.STATUS)) & 1
    for index in range(env.num_slices):
        assert await env.apb.read(regs.per_slice(regs.SLICE_MODE, index)) == 0
        assert await env.apb.read(regs.per_slice(regs.LFSR_SEED, index)) == regs.LFSR_SEED_RESET
    for cls in range(16):
        assert await env.apb.read(regs.per_class(regs.WAY_MASK, cls)) == regs.WAY_MASK_RESET
        assert await env.apb.read(regs.per_class(regs.QUOTA, cls)) == regs.QUOTA_RESET


@cocotb.test()
async def test_write_and_read_back(dut):
    env = await setup(dut)
    checks = [
        (regs.per_slice(regs.SLICE_MODE, 1), regs.SLICE_MODE_SECURE | regs.SLICE_MODE_MASKS),
        (regs.per_slice(regs.LFSR_SEED, 2), 0x1234),
        (regs.per_class(regs.WAY_MASK, 5), 0x0F0F),
        (regs.per_class(regs.QUOTA, 7), 4),
        (regs.per_class(regs.QUOTA, 8), 0),
        (regs.TRACKER_LIMIT, env.trackers - 2),
        (regs.TIMEOUT, 100),
    ]
    for address, value in checks:
        await env.apb.write(address, value)
        got = await env.apb.read(address)
        assert got == value, f"{address:#06x}: wrote {value:#x}, read {got:#x}"


@cocotb.test()
async def test_unmapped_addresses(dut):
    env = await setup(dut)
    beyond = [regs.per_slice(regs.SLICE_MODE, env.num_slices),
              regs.per_slice(regs.LFSR_SEED, env.num_slices)] if env.num_slices < 16 else []
    for address in [0x0008, 0x00FC, 0x0388, 0x0800, 0x0FFC, 0xFFFC, 0x0002, 0x0101] + beyond:
        value = await env.apb.read(address, expect_error=True)
        assert value == 0, f"read of unmapped {address:#06x} returned {value:#x}"
        await env.apb.write(address, 0x5A5A, expect_error=True)


@cocotb.test()
async def test_counter_registers(dut):
    env = await setup(dut)
    for address, value in LATER_RESET_VALUES:
        got = await env.apb.read(address)
        assert got == value, f"{address:#06x}: {got:#x}, expected {value:#x}"
    for cls in (0, 9):
        await env.apb.write(regs.per_class(regs.RAND_THRESH, cls), 1000 + cls)
        assert await env.apb.read(regs.per_class(regs.RAND_THRESH, cls)) == 1000 + cls
    await env.apb.write(regs.SWAP_SELECT, (1 << 4) | 3)
    assert await env.apb.read(regs.SWAP_SELECT) == (1 << 4) | 3
    await env.apb.write(regs.SWAP_DATA, 77)
    assert await env.apb.read(regs.SWAP_DATA) == 0
    await env.apb.write(regs.SWAP_DATA, 5)
    assert await env.apb.read(regs.SWAP_DATA) == 77


@cocotb.test()
async def test_read_only_registers(dut):
    env = await setup(dut)
    for address in (regs.ID, regs.STATUS, regs.WINDOW_SEQ, regs.ERR_INFO, regs.ERR_ADDR_LO):
        before = await env.apb.read(address)
        await env.apb.write(address, 0xFFFF_FFFF, expect_error=True)
        assert await env.apb.read(address) == before


@cocotb.test()
async def test_invalid_values_rejected(dut):
    env = await setup(dut)
    cases = [
        (regs.per_class(regs.WAY_MASK, 3), 0),
        (regs.per_class(regs.QUOTA, 3), 17),
        (regs.per_class(regs.QUOTA, 3), 31),
        (regs.per_slice(regs.LFSR_SEED, 0), 0),
        (regs.TRACKER_LIMIT, 0),
        (regs.TRACKER_LIMIT, env.trackers - 1),
        (regs.TIMEOUT, 0),
        (regs.ERR_INJECT, env.num_slices | (1 << 4)),
    ]
    for address, value in cases:
        before = await env.apb.read(address)
        await env.apb.write(address, value, expect_error=True)
        after = await env.apb.read(address)
        assert after == before, f"{address:#06x} changed to {after:#x} on a rejected write"


@cocotb.test()
async def test_counter_register_fields(dut):
    """Reserved bits of the count registers read as zero, and full-width counts keep every bit."""
    env = await setup(dut)
    for address, value in ((regs.SWAP_SELECT, 0x1F), (regs.IO_IRQ_CORE, 0xF),
                           (regs.IRQ_ENABLE, 0x1FFFF)):
        assert await env.apb.read(address) == 0
        await env.apb.write(address, 0xFFFF_FFFF)
        got = await env.apb.read(address)
        assert got == value, f"{address:#06x}: wrote all ones, read {got:#x}, expected {value:#x}"
        await env.apb.write(address, 0)
    full = [regs.per_class(regs.RAND_THRESH, 15), regs.per_class(regs.XCORE_THRESH, 4),
            regs.per_class(regs.RAND_COUNT, 7), regs.per_class(regs.XCORE_COUNT, 0),
            regs.per_agent(regs.CAUSED_COUNT, 16), regs.per_agent(regs.RECEIVED_COUNT, 16),
            regs.WINDOW_LENGTH]
    for address in full:
        await env.apb.write(address, 0xA5C3_0F69)
        got = await env.apb.read(address)
        assert got == 0xA5C3_0F69, f"{address:#06x}: read {got:#x}"
    assert await env.apb.read(regs.per_class(regs.RAND_COUNT, 7)) == 0, \
        "the window-length write did not clear the counts"
    assert await env.apb.read(regs.WINDOW_SEQ) == 1
    await env.apb.write(regs.RAND_ALARM, 0xFFFF)
    await env.apb.write(regs.IRQ_STATUS, 0xFFFF)
    assert await env.apb.read(regs.RAND_ALARM) == 0
    assert (await env.apb.read(regs.IRQ_STATUS)) & 0xFFFF == 0
