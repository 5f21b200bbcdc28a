"""Driver and scoreboard shared by the om_fifo and om_fifo_ram tests.

Inputs change and outputs are sampled at the falling clock edge. The scoreboard is a plain
queue: after every rising edge the head, count, full and empty must match it. The driver
never pushes when full or pops when empty, so the bound checkers stay quiet.
"""

import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

CLOCK_NS = 10


class FifoBench:
    def __init__(self, dut):
        self.dut = dut
        self.width = len(dut.push_data)
        self.depth = 1 << (len(dut.count) - 1)
        self.queue = deque()
        self.pushes = 0
        self.pops = 0

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.push.value = 0
        dut.pop.value = 0
        dut.push_data.value = 0
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        await Timer(3 * CLOCK_NS + 2, unit="ns")
        self.check_reset()
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def check_reset(self):
        dut = self.dut
        assert int(dut.empty.value) == 1, "empty low in reset"
        assert int(dut.full.value) == 0, "full high in reset"
        assert int(dut.count.value) == 0, "count not zero in reset"

    def check(self):
        dut = self.dut
        count = int(dut.count.value)
        empty = int(dut.empty.value)
        full = int(dut.full.value)
        expected = len(self.queue)
        assert count == expected, f"count {count}, expected {expected}"
        assert empty == (expected == 0), f"empty {empty} with {expected} words"
        assert full == (expected == self.depth), f"full {full} with {expected} words"
        if self.queue:
            head = int(dut.pop_data.value)
            assert head == self.queue[0], f"head {head:#x}, expected {self.queue[0]:#x}"

    async def cycle(self, push_wanted, pop_wanted):
        """Check the state, then drive one cycle. Returns (pushed, popped)."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.check()
        push = push_wanted and len(self.queue) < self.depth
        pop = pop_wanted and len(self.queue) > 0
        data = random.getrandbits(self.width)
        dut.push.value = int(push)
        dut.pop.value = int(pop)
        dut.push_data.value = data
        if pop:
            self.queue.popleft()
            self.pops += 1
        if push:
            self.queue.append(data)
            self.pushes += 1
        return push, pop

    async def traffic(self, cycles, push_rate, pop_rate):
        for _ in range(cycles):
            await self.cycle(random.random() < push_rate, random.random() < pop_rate)

    async def idle(self):
        await self.cycle(False, False)
        await FallingEdge(self.dut.clk)
        self.check()

    async def reset_in_traffic(self):
        """Assert reset between clock edges, then push in the first cycle after it ends."""
        dut = self.dut
        await self.traffic(random.randint(5, 20), 0.7, 0.4)
        await Timer(CLOCK_NS // 2 - 2, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        self.check_reset()
        self.queue.clear()
        dut.push.value = 0
        dut.pop.value = 0
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self.check_reset()
        dut.rst_n.value = 1
        data = random.getrandbits(self.width)
        dut.push.value = 1
        dut.push_data.value = data
        self.queue.append(data)
        await self.traffic(3 * self.depth, 0.6, 0.6)

    async def rate_mix(self, rates):
        """Traffic at each (push, pop) rate in turn, then at least 100 words out."""
        await self.start()
        for push_rate, pop_rate in rates:
            await self.traffic(40 * self.depth, push_rate, pop_rate)
        await self.idle()
        assert self.pops > 100, f"only {self.pops} words popped"

    async def fill_and_drain(self):
        await self.start()
        for _ in range(3):
            await self.traffic(self.depth + 2, 1.0, 0.0)
            assert len(self.queue) == self.depth
            await self.cycle(True, True)
            await self.cycle(True, False)
            await self.traffic(self.depth + 2, 0.0, 1.0)
            assert not self.queue
        await self.idle()

    async def resets_in_traffic(self, count=4):
        await self.start()
        for _ in range(count):
            await self.reset_in_traffic()
        await self.idle()
