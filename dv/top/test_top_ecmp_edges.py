"""ECMP_WINDOW and ECMP_SEED written under keys in every cycle, at the edges where a write takes effect, and
resolved results held back by the result port."""

import cocotb

from tb import defs
from tb.env import Top
from tb.tables import IPV4, IPV6, route

from ecmp_helpers import (WINDOW_STAGE, Check, Traffic, bring_up, fill_block, load_tables, set_seed, set_window,
                          window_value)

WINDOW = 0x77
OTHER = 0x78
VRF = 5


def edge_routes():
    return [route(VRF, IPV4, "198.51.100.0/24", (WINDOW << 12) | 30),
            route(VRF, IPV4, "203.0.113.0/24", (OTHER << 12) | 31),
            route(VRF, IPV6, "2001:db8::/32", (WINDOW << 12) | 31),
            route(VRF, IPV6, "2001:db8:1::/48", (OTHER << 12) | 30),
            route(VRF, IPV4, "0.0.0.0/0", (WINDOW << 12) | 32),
            route(VRF, IPV6, "::/0", 0x00ABC)]


async def edge_tables(top, rng):
    routes = edge_routes()
    fib, tables = await bring_up(top, routes)
    used = set()
    for group, (base, size) in {30: (0, 1024), 31: (1024, 7), 32: (1040, 0)}.items():
        tables.set_group(group, base, size)
        if size:
            fill_block(tables, rng, base, size, used)
    await load_tables(top, tables)
    return routes, fib, tables


def differs(check, plan, lookup, first, second):
    """True when the key's result under the registers of two edges would differ."""
    registers = check.registers
    window = registers.window_of
    seed = registers.seed_of
    state = check.tables
    return (state.resolve(plan.answer, plan.flow_hash, seed(lookup.edge), window(first - WINDOW_STAGE))
            != state.resolve(plan.answer, plan.flow_hash, seed(lookup.edge), window(second - WINDOW_STAGE)))


class Edges:
    """The keys whose stage 49 (for the window) or transfer edge (for the seed) fell on a write's accepting edge
    or one edge before it, counted where the write changed their result."""

    def __init__(self, check):
        self.check = check
        self.forward = check.top.sink.on_result
        check.top.sink.on_result = self.result
        self.keys = []

    def result(self, lookup, data, edge):
        plan = self.check.plans.get(id(lookup))
        if plan is not None:
            self.keys.append((lookup, plan))
        self.forward(lookup, data, edge)


@cocotb.test()
async def window_write_edges(dut):
    """ECMP_WINDOW written 30 times under keys in every cycle, a third of them with uRPF, cycling through the window
    at one base, the window at another base and the window off, so that every write changes the result of the
    keys of one route or another. A key whose destination half is in stage 49 in the cycle after the accepting edge
    (transferred 49 edges before it) sees the new value, one a cycle earlier the old one. Then 64 results held in
    the result FIFO across a write keep the value of their own stage 49, and counters 0, 17 and 18 read while they
    are held count them already."""
    top = Top(dut, "window_write_edges", 331)
    bench = top.bench
    rng = top.rng
    csr = top.csr
    routes, fib, tables = await edge_tables(top, rng)
    check = Check(top, tables)
    edges = Edges(check)
    await set_seed(top, 0x2468)
    traffic = Traffic(top, check, fib, rng, routes, urpf_share=0.35)
    top.keys.rate = 1.0
    top.keys.source = traffic.lookup
    await bench.cycles(80)

    values = [window_value(WINDOW), window_value(OTHER), window_value(WINDOW, enabled=False)]
    writes = []
    for number in range(30):
        access = csr.start_write(defs.OM_REG_ECMP_WINDOW, values[number % 3])
        await access.event.wait()
        writes.append(access.accepted)
        await bench.cycles(rng.randint(60, 110))
    await top.quiesce()

    new_side = old_side = 0
    for lookup, plan in edges.keys:
        for accepted in writes:
            if lookup.edge + WINDOW_STAGE == accepted and differs(check, plan, lookup, accepted, accepted - 1):
                new_side += 1
            if lookup.edge + WINDOW_STAGE + 1 == accepted and differs(check, plan, lookup, accepted, accepted - 1):
                old_side += 1
    bench.check(new_side > 0 and old_side > 0,
                f"keys 49 edges before a write that changed their result: {new_side}, 50 edges before: {old_side}")
    bench.notes.append(f"{len(writes)} writes; {new_side} keys took the new value at the edge, {old_side} the old one "
                       "an edge earlier")

    # 64 results held in the result FIFO across a write
    for round_number in range(2):
        top.sink.hold = True
        top.keys.source = traffic.lookup
        await bench.until(lambda: len(top.sink.pending) == defs.OM_RESULT_CREDITS, 2000, "64 keys in flight")
        top.keys.source = None
        await bench.cycles(top.latency + 10)
        held = list(top.sink.pending)
        access = csr.start_write(defs.OM_REG_ECMP_WINDOW, values[round_number])
        await access.event.wait()
        last_key = max(lookup.edge for lookup in held)
        bench.check(access.accepted > last_key + top.latency,
                    f"write accepted at edge {access.accepted}, the last held key transferred at edge {last_key}")
        await bench.cycles(4)
        expected = [check.expected(check.plans[id(lookup)], lookup, tables) for lookup in held]
        counts = check.counts()
        want = {0: counts[0] + len(held), 17: counts[17] + sum(answer.resolved for answer in expected),
                18: counts[18] + sum(answer.status == 3 for answer in expected)}
        got = {index: await top.counter(index) for index in want}
        bench.check(got == want, f"counters {got} with {len(held)} results held, expected {want}")
        top.sink.hold = False
        await top.drain()
    counts = await check.check_counters()
    await top.check_counters()
    bench.notes.append(f"{check.checked} results checked, counters {counts}")
    top.finish()


@cocotb.test()
async def seed_write_edges(dut):
    """ECMP_SEED written 30 times with random values under keys in every cycle, most of them resolved through a
    group of 1,024 slots with a distinct index in each. A key that transfers at the edge that accepts the write
    uses the new seed, one that transfers an edge earlier the old one."""
    top = Top(dut, "seed_write_edges", 332)
    bench = top.bench
    rng = top.rng
    csr = top.csr
    routes, fib, tables = await edge_tables(top, rng)
    check = Check(top, tables)
    edges = Edges(check)
    await set_window(top, WINDOW)
    traffic = Traffic(top, check, fib, rng, routes[:1] * 4 + routes[1:], urpf_share=0.2)
    top.keys.rate = 1.0
    top.keys.source = traffic.lookup
    await bench.cycles(80)

    writes = []
    for _ in range(30):
        seed = rng.getrandbits(16)
        access = csr.start_write(defs.OM_REG_ECMP_SEED, seed)
        await access.event.wait()
        writes.append(access.accepted)
        await bench.cycles(rng.randint(60, 110))
    await top.quiesce()
    read = await csr.read(defs.OM_REG_ECMP_SEED)
    bench.check(read == check.registers.seed_value, f"ECMP_SEED reads {read:#06x}, last written "
                                                    f"{check.registers.seed_value:#06x}")

    def changed(lookup, plan, accepted):
        registers = check.registers
        window = registers.window_of(lookup.edge)
        return (tables.resolve(plan.answer, plan.flow_hash, registers.seed_of(accepted), window)
                != tables.resolve(plan.answer, plan.flow_hash, registers.seed_of(accepted - 1), window))

    new_side = sum(1 for lookup, plan in edges.keys for accepted in writes
                   if lookup.edge == accepted and changed(lookup, plan, accepted))
    old_side = sum(1 for lookup, plan in edges.keys for accepted in writes
                   if lookup.edge + 1 == accepted and changed(lookup, plan, accepted))
    bench.check(new_side > 0 and old_side > 0,
                f"keys at the accepting edge of a seed write that changed their result: {new_side}, an edge before: "
                f"{old_side}")
    counts = await check.check_counters()
    await top.check_counters()
    bench.notes.append(f"{len(writes)} seed writes; {new_side} keys took the new seed at the edge, {old_side} the old "
                       f"one an edge earlier; counters {counts}")
    top.finish()


@cocotb.test()
async def resolved_results_held_back(dut):
    """Resolved, empty-group and plain results with m_res_tready low for long stretches (up to 400 cycles, with
    all 64 result slots taken) and at random: every result keeps its latency where tready is high, and counters
    0, 17 and 18 read during a stretch count the results that wait in the result FIFO."""
    top = Top(dut, "resolved_results_held_back", 333)
    bench = top.bench
    rng = top.rng
    routes, fib, tables = await edge_tables(top, rng)
    check = Check(top, tables)
    await set_seed(top, 0x1357)
    await set_window(top, WINDOW)
    traffic = Traffic(top, check, fib, rng, routes, urpf_share=0.25)
    top.keys.rate = 1.0
    top.keys.source = traffic.lookup
    top.sink.stall_chance = 0.01
    top.sink.stall = (20, 200)
    held_checks = 0
    for hold in (400, 120, 64, 250, 30, 300):
        await bench.cycles(rng.randint(200, 500))
        top.sink.hold = True
        await bench.cycles(hold)
        pending = list(top.sink.pending)
        # with every result slot taken no key can transfer, and a result has left the pipeline for the FIFO by
        # the latency after its key
        counted = [lookup for lookup in pending if lookup.edge + top.latency < bench.edge - 2]
        if len(pending) == defs.OM_RESULT_CREDITS and len(counted) == len(pending):
            expected = [check.expected(check.plans[id(lookup)], lookup, tables) for lookup in counted]
            counts = check.counts()
            want = {0: counts[0] + len(counted), 17: counts[17] + sum(answer.resolved for answer in expected),
                    18: counts[18] + sum(answer.status == 3 for answer in expected)}
            got = {index: await top.counter(index) for index in want}
            bench.check(got == want, f"counters {got} with {len(counted)} results held, expected {want}")
            held_checks += 1
        top.sink.hold = False
    await top.quiesce()
    bench.check(held_checks >= 3, f"counters read with results held only {held_checks} times")
    bench.check(top.sink.max_outstanding == defs.OM_RESULT_CREDITS,
                f"at most {top.sink.max_outstanding} results outstanding")
    counts = await check.check_counters()
    await top.check_counters()
    bench.notes.append(f"{check.checked} results, {held_checks} counter reads with results held, counters {counts}")
    top.finish()
