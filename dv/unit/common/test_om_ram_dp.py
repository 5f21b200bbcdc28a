"""Unit tests of om_ram_dp, in the flop model or the macro build.

A read and a write can share a cycle. A read of the word written in the same cycle returns
the old word. ram_rdata keeps the last word read until the next read.
"""

import random

import cocotb
from cocotb.triggers import FallingEdge

from ram_bench import RamBench


class DualPortBench(RamBench):
    def __init__(self, dut):
        super().__init__(dut, dut.ram_rd_addr,
                         (dut.ram_rd_en, dut.ram_rd_addr, dut.ram_wr_en, dut.ram_wr_addr, dut.ram_wdata))
        self.collisions = 0

    async def cycle(self, read_address, write_address):
        dut = self.dut
        data = random.getrandbits(self.width)
        dut.ram_rd_en.value = int(read_address is not None)
        dut.ram_rd_addr.value = read_address or 0
        dut.ram_wr_en.value = int(write_address is not None)
        dut.ram_wr_addr.value = write_address or 0
        dut.ram_wdata.value = data
        if read_address is not None:
            self.last_read = self.contents[read_address]
            if read_address == write_address:
                self.collisions += 1
        if write_address is not None:
            self.contents[write_address] = data
        await FallingEdge(dut.clk)
        self.check_read(f"read {read_address}, write {write_address}")

    async def write(self, address):
        await self.cycle(None, address)


@cocotb.test()
async def random_access(dut):
    bench = DualPortBench(dut)
    await bench.start()
    await bench.sweep()
    for address in range(bench.words):
        await bench.cycle(address, None)
    for _ in range(3000):
        read_address = random.randrange(bench.words) if random.random() < 0.6 else None
        if read_address is not None and random.random() < 0.2:
            write_address = read_address
        else:
            write_address = random.randrange(bench.words) if random.random() < 0.6 else None
        await bench.cycle(read_address, write_address)
    assert bench.collisions > 50


@cocotb.test()
async def fifo_pattern(dut):
    """Sequential writes with reads trailing by a few words, as in a FIFO."""
    bench = DualPortBench(dut)
    await bench.start()
    await bench.sweep()
    write_pointer = 0
    read_pointer = 0
    for _ in range(6 * bench.words):
        stored = (write_pointer - read_pointer) % bench.words
        read = stored > 0 and random.random() < 0.7
        write = stored < bench.words - 1 and random.random() < 0.7
        await bench.cycle(read_pointer if read else None, write_pointer if write else None)
        read_pointer = (read_pointer + read) % bench.words
        write_pointer = (write_pointer + write) % bench.words
