"""Unit test of om_rst_sync: asynchronous assertion, release on the second rising edge."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

CLOCK_PS = 10000


async def release_and_count(dut):
    """Release rst_n_in between edges and return the edge count at which rst_n_out rises."""
    await RisingEdge(dut.clk)
    await Timer(random.randint(100, CLOCK_PS - 100), unit="ps")
    dut.rst_n_in.value = 1
    for edge in range(1, 6):
        await RisingEdge(dut.clk)
        await Timer(1, unit="ps")
        if int(dut.rst_n_out.value):
            return edge
    return None


@cocotb.test()
async def release_after_two_edges(dut):
    dut.rst_n_in.value = 0
    Clock(dut.clk, CLOCK_PS, unit="ps").start()
    await Timer(3 * CLOCK_PS, unit="ps")
    assert int(dut.rst_n_out.value) == 0, "output released while the input is asserted"
    for _ in range(20):
        edge = await release_and_count(dut)
        assert edge == 2, f"released after {edge} edges"
        for _ in range(random.randint(1, 5)):
            await RisingEdge(dut.clk)
        await Timer(random.randint(100, CLOCK_PS - 100), unit="ps")
        dut.rst_n_in.value = 0
        await Timer(1, unit="ps")
        assert int(dut.rst_n_out.value) == 0, "assertion waited for the clock"
        for _ in range(random.randint(0, 2)):
            await RisingEdge(dut.clk)


@cocotb.test()
async def assert_without_clock(dut):
    """Assertion must reach the output while the clock is stopped."""
    dut.clk.value = 0
    dut.rst_n_in.value = 0
    await Timer(CLOCK_PS, unit="ps")
    clock = Clock(dut.clk, CLOCK_PS, unit="ps")
    clock.start()
    edge = await release_and_count(dut)
    assert edge == 2, f"released after {edge} edges"
    await Timer(CLOCK_PS // 3, unit="ps")
    clock.stop()
    await Timer(CLOCK_PS, unit="ps")
    dut.rst_n_in.value = 0
    await Timer(1, unit="ps")
    assert int(dut.rst_n_out.value) == 0, "assertion needed a clock edge"


@cocotb.test()
async def short_pulse(dut):
    """A pulse shorter than a clock period between two edges still resets for two edges."""
    dut.rst_n_in.value = 0
    Clock(dut.clk, CLOCK_PS, unit="ps").start()
    edge = await release_and_count(dut)
    assert edge == 2
    for _ in range(10):
        await RisingEdge(dut.clk)
        await Timer(CLOCK_PS // 4, unit="ps")
        dut.rst_n_in.value = 0
        await Timer(CLOCK_PS // 4, unit="ps")
        assert int(dut.rst_n_out.value) == 0
        dut.rst_n_in.value = 1
        await RisingEdge(dut.clk)
        await Timer(1, unit="ps")
        assert int(dut.rst_n_out.value) == 0, "released on the first edge after a pulse"
        await RisingEdge(dut.clk)
        await Timer(1, unit="ps")
        assert int(dut.rst_n_out.value) == 1, "not released on the second edge after a pulse"
