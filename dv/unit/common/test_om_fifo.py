"""Unit tests of om_fifo (flop storage, first-word fall-through)."""

import cocotb

from fifo_bench import FifoBench


@cocotb.test()
async def random_traffic(dut):
    bench = FifoBench(dut)
    await bench.start()
    for push_rate, pop_rate in ((0.9, 0.1), (0.1, 0.9), (0.5, 0.5), (1.0, 1.0), (1.0, 0.0), (0.0, 1.0), (0.7, 0.6)):
        await bench.traffic(40 * bench.depth, push_rate, pop_rate)
    await bench.idle()
    assert bench.pops > 100, f"only {bench.pops} words popped"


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
