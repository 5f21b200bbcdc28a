"""The update rate at 75% load with host read latencies of 400 to 500 cycles."""

import cocotb

from test_top_commits import (MEMBER_CHANGES, RATE_LAG, incremental_source, leaf_commit_source, rate_run, rate_table,
                              report_rate)
from tb.env import Top

# A fence every 32 leaf commits: with up to RATE_LAG + 1 batches in flight the ring holds more work than one
# host read latency covers at the target rate, so the block and not software sets the figure.
FENCE_EVERY = 32


@cocotb.test()
async def rate_commits_slow_host(dut):
    """75% offered load on a 58k table whose every route names a weighted ECMP group and whose every key is
    classified, with in-place leaf commits, a fence every 32 of them, group and member changes and an ACL change in
    every batch, fetched from a host whose reads take 400 to 500 cycles: no intake stall and at least one node word
    written every 4 cycles."""
    top = Top(dut, "rate_commits_slow_host", 58, cmd_size=13)
    routes, planner, stream, members, acls = await rate_table(top, RATE_LAG, MEMBER_CHANGES)
    top.host.read_latency = (400, 500)
    levels = set()
    batches = leaf_commit_source(top, planner, stream, members, acls, fence_every=FENCE_EVERY, levels=levels)
    result = await rate_run(top, batches, RATE_LAG, members=members, acls=acls)
    await top.quiesce()
    top.bench.notes.append(f"slow host: reads take {top.host.read_latency[0]} to {top.host.read_latency[1]} cycles, "
                           f"leaf commits at levels {sorted(levels)}, a fence every {FENCE_EVERY}")
    report_rate(top, "slow host", result)
    members.report("slow host", result.cycles, result.offered, result.executed)
    await acls.report("slow host", result.cycles, result.offered, result.executed)
    await top.report_errors()
    top.finish()


@cocotb.test()
async def rate_incremental_slow_host(dut):
    """As top_rate75_incremental, with host reads that take 400 to 500 cycles: the builder's incremental stream of
    inserts and withdrawals (in-place commits, copy-on-write blocks, records and a fence every 16 changes), group
    and member changes and an ACL change in every batch, every key classified: no intake stall and at least one
    node word written every 4 cycles."""
    top = Top(dut, "rate_incremental_slow_host", 59, cmd_size=13)
    routes, planner, stream, members, acls = await rate_table(top, RATE_LAG, MEMBER_CHANGES)
    top.host.read_latency = (400, 500)
    batches = incremental_source(top, planner, routes, stream, members, acls)
    result = await rate_run(top, batches, RATE_LAG, members=members, acls=acls)
    await top.quiesce()
    top.bench.notes.append(f"slow host incremental: reads take {top.host.read_latency[0]} to "
                           f"{top.host.read_latency[1]} cycles")
    report_rate(top, "slow host incremental", result)
    members.report("slow host incremental", result.cycles, result.offered, result.executed)
    await acls.report("slow host incremental", result.cycles, result.offered, result.executed)
    await top.report_errors()
    top.finish()
