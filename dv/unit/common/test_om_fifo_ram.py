"""Unit tests of om_fifo_ram (RAM storage behind two output registers)."""

import cocotb

from fifo_bench import FifoBench

RATES = ((0.9, 0.1), (0.1, 0.9), (0.5, 0.5), (1.0, 1.0), (1.0, 0.0), (0.0, 1.0), (0.7, 0.6), (0.6, 0.7))


@cocotb.test()
async def random_traffic(dut):
    await FifoBench(dut).rate_mix(RATES)


@cocotb.test()
async def streaming_through_ram(dut):
    """Fill, then push and pop every cycle: no bubble may appear at the head."""
    bench = FifoBench(dut)
    await bench.start()
    for level in sorted({level for level in (1, 2, 3, bench.depth // 2, bench.depth - 1) if 0 < level < bench.depth}):
        await bench.traffic(level, 1.0, 0.0)
        for _ in range(4 * bench.depth):
            pushed, popped = await bench.cycle(True, True)
            assert pushed and popped, f"stream stalled at {len(bench.queue)} words"
        await bench.traffic(bench.depth + 4, 0.0, 1.0)
        assert not bench.queue


@cocotb.test()
async def fill_and_drain(dut):
    await FifoBench(dut).fill_and_drain()


@cocotb.test()
async def reset_in_traffic(dut):
    await FifoBench(dut).resets_in_traffic()
