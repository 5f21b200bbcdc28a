"""Unit tests of om_ram_sp, in the flop model or the macro build.

Inputs change at the falling edge. ram_rdata is checked at every falling edge: it must show
the word of the last read and keep it through writes and idle cycles.
"""

import random

import cocotb
from cocotb.triggers import FallingEdge

from ram_bench import RamBench


class SinglePortBench(RamBench):
    def __init__(self, dut):
        super().__init__(dut, dut.ram_addr, (dut.ram_en, dut.ram_we, dut.ram_addr, dut.ram_wdata))
        self.reads = 0

    async def access(self, kind, address=None, data=None):
        """Drive one cycle ('read', 'write' or 'idle'), then check ram_rdata."""
        dut = self.dut
        if address is None:
            address = random.randrange(self.words)
        if data is None:
            data = random.getrandbits(self.width)
        dut.ram_en.value = int(kind != "idle")
        dut.ram_we.value = int(kind == "write")
        dut.ram_addr.value = address
        dut.ram_wdata.value = data
        if kind == "write":
            self.contents[address] = data
        elif kind == "read":
            self.last_read = self.contents[address]
            self.reads += 1
        await FallingEdge(dut.clk)
        self.check_read(f"after {kind} of {address:#x}")

    async def write(self, address):
        await self.access("write", address)

    async def random_accesses(self, cycles):
        for _ in range(cycles):
            kind = random.choice(("read", "read", "write", "idle"))
            if kind == "read" and not self.contents:
                kind = "write"
            address = random.choice(list(self.contents)) if kind == "read" else None
            await self.access(kind, address)


@cocotb.test()
async def random_access(dut):
    bench = SinglePortBench(dut)
    await bench.start()
    await bench.sweep()
    for address in range(bench.words):
        await bench.access("read", address)
    await bench.random_accesses(2000)
    assert bench.reads > 500


@cocotb.test()
async def read_data_holds(dut):
    """A read followed by a burst of writes to the same word and idle cycles."""
    bench = SinglePortBench(dut)
    await bench.start()
    await bench.sweep()
    for _ in range(50):
        address = random.randrange(bench.words)
        await bench.access("read", address)
        for _ in range(random.randint(1, 4)):
            await bench.access("write", address)
            await bench.access("idle")
        await bench.access("read", address)


@cocotb.test()
async def backdoor(dut):
    """Words put into `mem` are read at the port, and port writes land in `mem`."""
    bench = SinglePortBench(dut)
    await bench.start()
    await bench.sweep()
    for _ in range(100):
        address = random.randrange(bench.words)
        data = random.getrandbits(bench.width)
        dut.mem[address].value = data
        bench.contents[address] = data
        await bench.access("read", address)
        address = random.randrange(bench.words)
        await bench.access("write", address)
        await FallingEdge(dut.clk)
        got = int(dut.mem[address].value)
        assert got == bench.contents[address], f"mem[{address:#x}] {got:#x}, expected {bench.contents[address]:#x}"
