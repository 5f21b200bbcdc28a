"""Unit tests of om_fifo_ram (RAM storage behind two output registers)."""

import cocotb

from fifo_bench import FifoBench


@cocotb.test()
async def random_traffic(dut):
    bench = FifoBench(dut)
    await bench.start()
    for push_rate, pop_rate in ((0.9, 0.1), (0.1, 0.9), (0.5, 0.5), (1.0, 1.0), (1.0, 0.0), (0.0, 1.0), (0.7, 0.6),
                                (0.6, 0.7)):
        await bench.traffic(40 * bench.depth, push_rate, pop_rate)
    await bench.idle()
    assert bench.pops > 100, f"only {bench.pops} words popped"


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
    bench = FifoBench(dut)
    await bench.start()
    for _ in range(3):
        await bench.traffic(bench.depth + 2, 1.0, 0.0)
        assert len(bench.queue) == bench.depth
        await bench.cycle(True, True)
        await bench.cycle(True, False)
        await bench.traffic(bench.depth + 2, 0.0, 1.0)
        assert not bench.queue
    await bench.idle()


@cocotb.test()
async def reset_in_traffic(dut):
    bench = FifoBench(dut)
    await bench.start()
    for _ in range(4):
        await bench.reset_in_traffic()
    await bench.idle()
