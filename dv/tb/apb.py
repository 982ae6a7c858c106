"""APB4 requester on the configuration port."""

from cocotb.triggers import RisingEdge


class ApbError(AssertionError):
    pass


def bit_value(value):
    try:
        return int(value)
    except ValueError:
        return None


class ApbDriver:
    def __init__(self, dut, max_wait=64):
        self.dut = dut
        self.max_wait = max_wait
        self.idle()

    def idle(self):
        dut = self.dut
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = 0
        dut.pwdata.value = 0
        dut.pstrb.value = 0
        dut.pprot.value = 0

    async def _transfer(self, address, write, data, strobe):
        dut = self.dut
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(write)
        dut.paddr.value = address
        dut.pwdata.value = data if write else 0
        dut.pstrb.value = strobe if write else 0
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        for _ in range(self.max_wait):
            await RisingEdge(dut.clk)
            if bit_value(dut.pready.value):
                break
        else:
            raise ApbError(f"APB transfer to {address:#06x} never completed")
        error = bit_value(dut.pslverr.value)
        if error is None:
            raise ApbError(f"PSLVERR unknown on the transfer to {address:#06x}")
        result = None
        if not write:
            value = dut.prdata.value
            if not value.is_resolvable:
                raise ApbError(f"PRDATA unknown on the read of {address:#06x}")
            result = value.to_unsigned()
        dut.psel.value = 0
        dut.penable.value = 0
        return result, bool(error)

    async def write(self, address, data, strobe=0xF, expect_error=False):
        _, error = await self._transfer(address, True, data, strobe)
        if error != expect_error:
            raise ApbError(f"write {data:#x} to {address:#06x}: PSLVERR {int(error)}, "
                           f"expected {int(expect_error)}")
        return error

    async def read(self, address, expect_error=False):
        value, error = await self._transfer(address, False, 0, 0)
        if error != expect_error:
            raise ApbError(f"read of {address:#06x}: PSLVERR {int(error)}, expected {int(expect_error)}")
        return value
