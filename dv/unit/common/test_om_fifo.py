"""Unit tests of om_fifo (flop storage, first-word fall-through)."""

import cocotb

from fifo_bench import FifoBench

RATES = ((0.9, 0.1), (0.1, 0.9), (0.5, 0.5), (1.0, 1.0), (1.0, 0.0), (0.0, 1.0), (0.7, 0.6))


@cocotb.test()
async def random_traffic(dut):
    await FifoBench(dut).rate_mix(RATES)


@cocotb.test()
async def fill_and_drain(dut):
    await FifoBench(dut).fill_and_drain()


@cocotb.test()
async def reset_in_traffic(dut):
    await FifoBench(dut).resets_in_traffic()
