"""Intake flow control: latency under stalls and backpressure, and the update rate at 75% load."""

import cocotb

from tb import defs
from tb.axil import SLVERR
from tb.env import LOOKUP_EN, RING_EN, Top
from tb.tables import Fib, KeyStream, Planner, generate_table, padding, plan, random_updates, snapshot

from test_top_commits import MEMBER_CHANGES, AclStream, MemberStream, rate_run, report_rate

# group and member changes in each batch; a batch here carries about four times the node words of a batch of the
# builder's streams, so it carries four times their member changes
BATCH_MEMBER_CHANGES = 4 * MEMBER_CHANGES
# Each padded batch holds several hundred cycles of writes, so one batch beyond the one whose fence software waits
# for keeps the ring fed. The measured window spans about eight batches.
PADDED_LAG = 1
PADDED_CYCLES = 7_000


async def small_table(top, ipv6, ipv4, bubble=None, members=None, acls=None):
    """A table loaded through the ring; with members (a MemberStream), every route names one of its groups and
    the ECMP window and seed are set after the load; with acls (an AclStream), its ACLs are loaded after that."""
    await top.start()
    routes = generate_table(ipv6=ipv6, ipv4=ipv4, vrfs=2, seed=top.seed)
    groups = None
    if members is not None:
        routes = members.group_routes(routes)
        groups = members.planner
    fib = Fib(routes, top.geometry, seed=top.seed, ecmp=groups)
    await top.configure(shape=(fib.shape.width[0], fib.shape.width[1]), bubble=bubble)
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    await top.load(fib, routes)
    if members is not None:
        await members.enable()
    if acls is not None:
        await acls.load()
    return routes, fib


@cocotb.test()
async def latency_under_stalls(dut):
    """Every key keeps the 52-cycle latency under credit stalls, forced bubbles and output backpressure."""
    top = Top(dut, "latency_under_stalls", 7)
    bench = top.bench
    csr = top.csr
    routes, fib = await small_table(top, 2500, 700)
    stream = KeyStream(top.rng, routes)
    top.keys.rate = 1.0

    await csr.write(defs.OM_REG_BUBBLE, 0, expect=SLVERR)
    bubble = await csr.read(defs.OM_REG_BUBBLE)
    bench.check(bubble == 63, f"BUBBLE reads {bubble} after a refused write of 0, expected 63")

    # credit stalls with the ring idle
    credit_before = await top.counter(defs.OM_CNT_STALL_CREDIT)
    top.intake.clear()
    top.intake.expect_open = True
    top.keys.source = stream.lookup
    for hold in (200, 30, 120, 64, 300):
        await bench.cycles(top.rng.randint(100, 200))
        top.sink.hold = True
        await bench.cycles(hold)
        if hold > 70:
            bench.check(len(top.sink.pending) == 64,
                        f"{len(top.sink.pending)} results outstanding after {hold} stalled cycles, expected 64")
        top.sink.hold = False
    await top.quiesce()
    top.intake.expect_open = False
    credit_after = await top.counter(defs.OM_CNT_STALL_CREDIT)
    bench.check(credit_after - credit_before == top.intake.credit,
                f"credit stall counter moved by {credit_after - credit_before}, "
                f"{top.intake.credit} credit stall cycles were seen")
    bench.check(top.intake.credit > 0, "no credit stall was seen")
    bench.notes.append(f"credit phase: {top.intake.credit} credit stall cycles, "
                       f"at most {top.sink.max_outstanding} results outstanding")

    # forced bubbles while updates wait
    await csr.write(defs.OM_REG_BUBBLE, 3)
    planner = Planner(fib)
    updates = random_updates(top.versions.lpm, top.rng, 40, routes)
    batches = plan(planner, top.versions, updates)
    stream.add_focus([item for _, item in updates])
    stream.set_routes(top.versions.lpm.routes_at(top.versions.latest))
    bubble_before = await top.counter(defs.OM_CNT_STALL_BUBBLE)
    top.intake.clear()
    top.keys.runs = []
    top.keys.source = stream.lookup
    await top.ring.run_batches(batches)
    await top.quiesce()
    bubble_after = await top.counter(defs.OM_CNT_STALL_BUBBLE)
    stretches = top.intake.stretches
    bench.check(top.intake.other > 0, "no forced bubble was seen while updates waited")
    bench.check(all(length == 1 for length in stretches),
                f"forced bubbles of {sorted(set(stretches))} cycles, expected 1")
    # keys without uRPF see the bubble after BUBBLE - 1 of them while a write waits
    runs = top.keys.runs[1:-1]
    short = [length for length in runs if length < 2]
    bench.check(not short, f"{len(short)} runs of fewer than BUBBLE - 1 = 2 keys between bubbles")
    bench.check(bubble_after - bubble_before == top.intake.other,
                f"bubble stall counter moved by {bubble_after - bubble_before}, {top.intake.other} bubbles seen")
    bench.notes.append(f"bubble phase: {top.intake.other} bubbles, {len(runs)} runs between them")

    # output backpressure under updates
    await csr.write(defs.OM_REG_BUBBLE, 8)
    updates = random_updates(top.versions.lpm, top.rng, 40, routes)
    batches = plan(planner, top.versions, updates)
    stream.add_focus([item for _, item in updates])
    top.sink.stall_chance = 0.03
    top.sink.stall = (1, 90)
    top.sink.ready_chance = 0.8
    top.keys.source = stream.lookup
    await top.ring.run_batches(batches)
    await bench.cycles(500)
    await top.quiesce()
    await top.report_errors()
    top.finish()


def padded_source(top, fib, planner, routes, stream, members, acls):
    """Batches of 30 route changes without end, every added or changed route naming a group, group and member
    changes and an ACL change spliced in front of each. Route changes alone write too few words to load the write
    path, so each batch also carries posted writes of free words, as software staging new subtrees would."""
    while True:
        before = snapshot(fib)
        updates = members.grouped(random_updates(top.versions.lpm, top.rng, 30, routes))
        members.splice(planner)
        acls.splice(planner)
        made = plan(planner, top.versions, updates)
        made[0].commands[0:0] = padding(fib, top.rng, 320, before, top.versions.latest, beats_max=64)
        stream.add_focus([item for _, item in updates], per_route=2)
        stream.set_routes(top.versions.lpm.routes_at(top.versions.latest))
        yield from made


@cocotb.test()
async def update_rate_at_75_percent(dut):
    """At 75% offered load with continuous updates offered faster than the block takes them, every route naming a
    weighted ECMP group, every key classified, and group and member changes and an ACL change in every batch: no
    intake stall, a node word written every 4 cycles, and the member and ACL streams' rates."""
    top = Top(dut, "update_rate_at_75_percent", 14)
    members = MemberStream(top, PADDED_LAG, BATCH_MEMBER_CHANGES)
    acls = AclStream(top, PADDED_LAG)
    routes, fib = await small_table(top, 6000, 2000, members=members, acls=acls)
    stream = KeyStream(top.rng, routes)
    planner = Planner(fib, lag=PADDED_LAG)
    top.host.read_latency = (20, 120)
    top.host.arready_chance = 1.0
    top.host.rvalid_chance = 1.0
    top.keys.rate = 0.75
    top.keys.source = acls.keys(stream.lookup)
    batches = padded_source(top, fib, planner, routes, stream, members, acls)
    result = await rate_run(top, batches, PADDED_LAG, min_cycles=PADDED_CYCLES, members=members, acls=acls)
    await top.quiesce()
    report_rate(top, "75% load", result, min_cycles=PADDED_CYCLES)
    members.report("75% load", result.cycles, result.offered, result.executed)
    await acls.report("75% load", result.cycles, result.offered, result.executed)
    await top.report_errors()
    top.finish()
