"""Unit test of om_delay for its DEPTH and RESET parameters."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

CLOCK_NS = 10


def parameters(dut):
    return len(dut.delay_in), int(dut.DEPTH.value), int(dut.RESET.value)


@cocotb.test()
async def delayed_stream(dut):
    width, depth, reset = parameters(dut)
    dut.rst_n.value = 0
    dut.delay_in.value = 0
    if depth == 0:
        for _ in range(200):
            value = random.getrandbits(width)
            dut.delay_in.value = value
            await Timer(1, unit="ns")
            assert int(dut.delay_out.value) == value
        return

    Clock(dut.clk, CLOCK_NS, unit="ns").start()
    await Timer(2 * CLOCK_NS + 3, unit="ns")
    if reset:
        assert int(dut.delay_out.value) == 0, "output not cleared in reset"
    history = deque([0 if reset else None] * depth)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    for cycle in range(400):
        value = random.getrandbits(width)
        dut.delay_in.value = value
        history.append(value)
        expected = history.popleft()
        if expected is not None:
            got = int(dut.delay_out.value)
            assert got == expected, f"cycle {cycle}: out {got:#x}, expected {expected:#x}"
        if cycle % 97 == 50:
            # reset between edges: a reset line clears at once, a plain one keeps flowing
            await Timer(CLOCK_NS // 4, unit="ns")
            dut.rst_n.value = 0
            await Timer(1, unit="ns")
            if reset:
                assert int(dut.delay_out.value) == 0, "output not cleared at once by reset"
                history = deque([0] * depth)
            await FallingEdge(dut.clk)
            dut.rst_n.value = 1
        else:
            await FallingEdge(dut.clk)
