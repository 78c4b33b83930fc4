# APB access

from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster


class ApbResult:
    def __init__(self, data, error, waits):
        self.data = data
        self.error = error
        self.waits = waits

    def __repr__(self):
        data = "X" if self.data is None else f"{self.data:#010x}"
        return f"ApbResult(data={data}, error={self.error}, waits={self.waits})"


class ApbPort:
    """cocotbext-apb master for ordinary accesses, plus a cycle-exact access
    that reports PSLVERR instead of raising, for the reset tests."""

    def __init__(self, dut, timeout=4000):
        self.dut = dut
        self.master = ApbMaster(ApbBus.from_entity(dut), dut.pclk, timeout_max=timeout)
        self.timeout = timeout

    async def write(self, address, data):
        await self.master.write(address, data & 0xFFFFFFFF)

    async def read(self, address):
        data = await self.master.read(address)
        return int.from_bytes(data, "little") if isinstance(data, (bytes, bytearray)) else data

    async def access(self, address, write=False, data=0, strobe=0xF, on_falling_edge=False):
        """One access driven here; returns data, PSLVERR and wait states, or
        None when presetn falls during it. With on_falling_edge the caller is
        already at a falling edge of pclk and the setup phase starts there."""
        dut = self.dut
        if not on_falling_edge:
            await FallingEdge(dut.pclk)
        dut.paddr.value = address
        dut.pwrite.value = int(write)
        dut.pwdata.value = data & 0xFFFFFFFF
        dut.pstrb.value = strobe if write else 0
        dut.pprot.value = 0
        dut.psel.value = 1
        dut.penable.value = 0
        await RisingEdge(dut.pclk)
        dut.penable.value = 1
        waits = 0
        while True:
            await RisingEdge(dut.pclk)
            if not dut.presetn.value:
                result = None
                break
            if dut.pready.value:
                result = ApbResult(int(dut.prdata.value) if dut.prdata.value.is_resolvable else None,
                                   bool(dut.pslverr.value), waits)
                break
            waits += 1
            if waits >= self.timeout:
                result = ApbResult(None, None, waits)
                break
        await FallingEdge(dut.pclk)
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        return result
