from cocotb.triggers import ReadOnly, RisingEdge


class ApbError(Exception):
    pass


class Apb:
    """APB4 requester on the harness host signals, one transfer at a time."""

    def __init__(self, tb, clock=None, timeout=100000):
        self.tb = tb
        self.clock = clock if clock is not None else tb.tx_clk
        self.timeout = timeout
        self.accesses = 0

    async def _transfer(self, addr, write, data=0):
        tb = self.tb
        tb.paddr.value = addr
        tb.pwrite.value = int(write)
        tb.pwdata.value = data & 0xFFFFFFFF
        tb.pstrb.value = 0xF
        tb.pprot.value = 0
        tb.psel.value = 1
        tb.penable.value = 0
        await RisingEdge(self.clock)
        tb.penable.value = 1
        waited = 0
        while True:
            await ReadOnly()
            if int(tb.pready.value):
                rdata = int(tb.prdata.value)
                slverr = int(tb.pslverr.value)
                break
            waited += 1
            if waited > self.timeout:
                raise ApbError(f"no pready for 0x{addr:04x} after {waited} cycles")
            await RisingEdge(self.clock)
        await RisingEdge(self.clock)
        tb.psel.value = 0
        tb.penable.value = 0
        self.accesses += 1
        return rdata, slverr, waited

    async def write(self, addr, data, expect_error=False):
        _, slverr, _ = await self._transfer(addr, True, data)
        if bool(slverr) != expect_error:
            raise ApbError(f"write 0x{addr:04x} = 0x{data:08x}: pslverr {slverr}")
        return slverr

    async def read(self, addr, expect_error=False):
        rdata, slverr, _ = await self._transfer(addr, False)
        if bool(slverr) != expect_error:
            raise ApbError(f"read 0x{addr:04x}: pslverr {slverr}")
        return rdata

    async def access(self, addr, write=False, data=0):
        """Raw transfer returning (rdata, pslverr, wait cycles)."""
        return await self._transfer(addr, write, data)
