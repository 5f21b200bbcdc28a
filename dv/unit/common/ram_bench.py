"""Clock, stored words and read-data check shared by the om_ram_sp and om_ram_dp tests."""

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CLOCK_NS = 10


class RamBench:
    def __init__(self, dut, address, inputs):
        self.dut = dut
        self.words = 1 << len(address)
        self.width = len(dut.ram_wdata)
        self.inputs = inputs
        self.contents = {}
        self.last_read = None

    async def start(self):
        for handle in self.inputs:
            handle.value = 0
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        await FallingEdge(self.dut.clk)

    def check_read(self, access):
        """ram_rdata shows the word of the last read, if there was one."""
        if self.last_read is not None:
            got = int(self.dut.ram_rdata.value)
            assert got == self.last_read, f"{access}: rdata {got:#x}, expected {self.last_read:#x}"

    async def sweep(self):
        for address in range(self.words):
            await self.write(address)
