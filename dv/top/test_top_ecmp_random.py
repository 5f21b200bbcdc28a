"""Random tables with a share of ECMP group routes, and a continuous stream of group, member and route changes,
under random lookups checked against the brute force and its resolution through the groups."""

import cocotb

from model.omodel.commands import OP_GROUP, OP_MEMBER

from tb.env import LOOKUP_EN, RING_EN, Top
from tb.scoreboard import expected_ecmp_geometry
from tb.spread import spread_lines
from tb.tables import (Fib, KeyStream, Planner, ecmp, ecmp_stream, generate_table, group_routes, keys_in,
                       plan_fenced, random_keys, random_updates, sample_keys, with_sources)

GROUP_SHARE = 0.35
URPF_SHARE = 0.5
EMPTY_GROUPS = 8


class GroupTable:
    """The groups of a test and the group numbers that its group routes name: mostly groups with members, and
    some written empty, never written (empty after the clearing sweep) and past the group table."""

    def __init__(self, top, count, fill, sizes, most=16, lag=0):
        rng = top.rng
        geometry = top.ecmp_geometry or expected_ecmp_geometry()
        self.geometry = geometry
        self.planner = top.ecmp_planner(lag=lag)
        groups = ecmp.random_groups(rng, geometry, count, fill=fill, sizes=sizes, most=most)
        free = [number for number in range(geometry.groups) if number not in groups]
        rng.shuffle(free)
        self.empty = free[:EMPTY_GROUPS]
        self.unwritten = free[EMPTY_GROUPS:EMPTY_GROUPS + 4]
        for number in self.empty:
            groups[number] = []
        left = self.planner.populate(groups)
        if left:
            top.bench.fail(f"{len(left)} groups did not fit the member table")
        self.filled = sorted(number for number, members in groups.items() if members)
        self.past = [geometry.groups, geometry.groups + 1, rng.randrange(geometry.groups + 2, ecmp.WINDOW_INDICES)]
        self.numbers = self.filled * 12 + self.empty * 2 + self.unwritten + self.past
        self.base = rng.randrange(1, 0xFF)
        self.window = ecmp.Window(True, self.base)

    def edges(self):
        """Result indices at the window's edges and around the end of the group table."""
        first = self.window.first
        return (first, first + ecmp.WINDOW_INDICES - 1, first - 1, first + ecmp.WINDOW_INDICES,
                first + self.geometry.groups - 1, first + self.geometry.groups)

    def routes(self, routes, rng, share=GROUP_SHARE):
        return group_routes(routes, rng, share, self.base, self.numbers, self.edges())

    def index(self, rng):
        return self.window.index_of(self.numbers[rng.randrange(len(self.numbers))])

    def describe(self):
        sizes = [group.size for group in self.planner.groups.values()]
        return (f"{len(self.filled)} groups with members (sizes {min(size for size in sizes if size)} to "
                f"{max(sizes)}, {sum(sizes)} slots of {self.geometry.slots}), {len(self.empty)} written empty, "
                f"window base {self.base:#x}")


def edge_keys(routes, rng, window, per_route=6):
    """Keys inside the routes whose index is at an edge of the window or of the group table."""
    keys = []
    edges = {window.first, window.first - 1, window.first + ecmp.WINDOW_INDICES - 1,
             window.first + ecmp.WINDOW_INDICES}
    for item in routes:
        if item.result in edges or (window.covers(item.result) and item.length == 0):
            keys += keys_in(item, rng, per_route)
    return keys


async def bring_up(top, routes, table):
    await top.start()
    fib = Fib(routes, top.geometry, seed=top.seed, ecmp=table.planner)
    top.log.info(fib.shape.describe())
    top.log.info(f"{len(routes)} routes, {sum(1 for item in routes if table.window.covers(item.result))} of them "
                 f"group routes; {table.describe()}")
    await top.configure(shape=(fib.shape.width[0], fib.shape.width[1]))
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    await top.load(fib, routes)
    await top.set_ecmp_window(True, table.base)
    await top.set_ecmp_seed(top.rng.getrandbits(16))
    return fib


def report(top, table, least=200):
    top.bench.notes.extend(spread_lines(top.scoreboard, table.planner, skip=table.planner.touched, least=least))
    top.bench.check(top.scoreboard.outcomes["resolved"] > 0, "no result was resolved through a group")


def spread_keys(top, routes, table, count, per_group):
    """Keys that the brute force answers with a group route, per_group of them for each of the count largest
    groups with two or more members, for the spread measurement."""
    rng = top.rng
    latest = top.versions.latest
    ranked = sorted(((group.size, number) for number, group in table.planner.groups.items()
                     if len(set(group.slots)) > 1), reverse=True)
    keys = []
    for _, number in ranked[:count]:
        index = table.window.index_of(number)
        found = []
        for item in [item for item in routes if item.result == index]:
            found += [key for key in keys_in(item, rng, per_group) if top.versions.answer(*key, latest)[2] == index]
            if len(found) >= per_group:
                break
        keys += found[:per_group]
    return keys


async def tables_and_lookups(top, ipv6, ipv4, key_count, random_count, groups, spread_groups, per_group):
    rng = top.rng
    table = GroupTable(top, groups, fill=0.7, sizes=(ecmp.SIZE_MAX, 1009, 1, 3))
    routes = table.routes(generate_table(ipv6=ipv6, ipv4=ipv4, vrfs=4, seed=top.seed), rng)
    await bring_up(top, routes, table)
    vrfs = sorted({item.vrf for item in routes})
    keys = sample_keys(routes, rng, key_count) + random_keys(rng, random_count, vrfs)
    keys += edge_keys(routes, rng, table.window)
    rng.shuffle(keys)
    keys = with_sources(keys, rng, URPF_SHARE)
    low = rng.randrange(1 << 20)
    await top.set_discard(low, min(low + rng.randrange(1 << 15, 1 << 17), (1 << 20) - 1))
    top.keys.rate = 0.85
    top.keys.pause_chance = 0.01
    top.sink.stall_chance = 0.01
    top.sink.stall = (1, 30)
    top.keys.offer(top.lookups(keys))
    await top.drain(limit=20 * len(keys) + 10_000)

    # spread: many flows into the largest groups
    keys = spread_keys(top, routes, table, spread_groups, per_group)
    top.keys.offer(top.lookups(keys))
    await top.drain(limit=20 * len(keys) + 10_000)
    await top.report_errors()
    await top.check_counters()
    report(top, table, least=per_group // 2)
    top.finish()


@cocotb.test()
async def ecmp_random_29k(dut):
    """A 29k-prefix table with a third of its routes pointing at groups of random sizes and weights, random keys
    mostly inside its prefixes, half of them with uRPF, then many flows into the largest groups, whose measured
    member shares are reported against their weights."""
    top = Top(dut, "ecmp_random_29k", 101)
    await tables_and_lookups(top, 24_000, 5_000, 6000, 300, 300, 4, 1500)


@cocotb.test()
async def ecmp_random_58k(dut):
    """The same at 58k prefixes, with fewer keys."""
    top = Top(dut, "ecmp_random_58k", 102, cmd_size=13)
    await tables_and_lookups(top, 48_000, 10_000, 2500, 100, 300, 2, 1000)


def group_updates(updates, rng, table, share=GROUP_SHARE):
    """Route changes with a share of the added routes pointing at groups."""
    out = []
    for add, item in updates:
        if add and rng.random() < share:
            item = item._replace(result=table.index(rng))
        out.append((add, item))
    return out


def changed_groups(planner, batches):
    """Group numbers whose entry or member words the batches write."""
    owners = {word: number for number, group in planner.groups.items() for word in group.words()}
    numbers = set()
    for batch in batches:
        for command in batch.commands:
            if command.opcode == OP_GROUP:
                numbers.add((command.beats[0] >> 8) & 0xFFF)
            elif command.opcode == OP_MEMBER and command.commit:
                word = (command.beats[0] >> 16) & 0x1FFF
                if word in owners:
                    numbers.add(owners[word])
    return numbers


def routes_of_groups(routes, window, numbers):
    wanted = {window.index_of(number) for number in numbers}
    return [item for item in routes if item.result in wanted]


async def toggle_window(top, table, cycles):
    await top.set_ecmp_window(False, table.base)
    await top.bench.cycles(cycles)
    await top.set_ecmp_window(True, table.base)


@cocotb.test()
async def ecmp_update_stream(dut):
    """Group changes make-before-break and in place, route changes that add group routes, and writes of the seed
    and the window, all under random lookups (half with uRPF) that lean on the changed routes and groups. A phase
    with the window at base 0 checks that misses stay misses."""
    top = Top(dut, "ecmp_update_stream", 103, cmd_size=10, cpl_size=2)
    bench = top.bench
    rng = top.rng
    table = GroupTable(top, 150, fill=0.35, sizes=(ecmp.SIZE_MAX, 1, 3))
    routes = table.routes(generate_table(ipv6=5000, ipv4=1500, vrfs=3, seed=top.seed), rng, 0.4)
    fib = await bring_up(top, routes, table)
    planner = Planner(fib)
    groups = table.planner
    stream = KeyStream(rng, routes, focus_share=0.6, urpf_share=URPF_SHARE)
    low = rng.randrange(1 << 20)
    await top.set_discard(low, min(low + (1 << 16), (1 << 20) - 1))
    top.keys.rate = 0.8
    top.keys.pause_chance = 0.005
    top.sink.stall_chance = 0.01
    top.ring.cpl_lag = (0, 60)
    top.keys.source = stream.lookup
    changeable = table.filled + table.empty + table.unwritten
    route_changes = 0
    for round_number in range(10):
        updates = group_updates(random_updates(top.versions.lpm, rng, 12, routes), rng, table)
        route_changes += len(updates)
        batches = plan_fenced(planner, top.versions, updates, rng.randint(1, 6))
        current = top.versions.lpm.routes_at(top.versions.latest)
        stream.set_routes(current)
        stream.add_focus([item for _, item in updates], per_route=3)
        await top.ring.run_batches(batches)

        batches = ecmp_stream(groups, rng, 14, fence_every=rng.randint(2, 6), numbers=changeable)
        touched = changed_groups(groups, batches)
        stream.add_focus(routes_of_groups(current, table.window, touched)[:60], per_route=4)
        seed_write = cocotb.start_soon(seed_writes(top, rng, 4))
        await top.ring.run_batches(batches)
        await seed_write
        if round_number % 4 == 2:
            await toggle_window(top, table, rng.randint(20, 200))
        if round_number == 6:
            # misses with the window at base 0 must stay misses, and routes to indices 0 to 4,095 resolve
            await top.set_ecmp_window(True, 0)
            await bench.cycles(600)
            await top.set_ecmp_window(True, table.base)
    await bench.cycles(300)
    await top.quiesce()
    bench.notes.append(f"{route_changes} route changes, {groups.group_commits} group commits "
                       f"({groups.posted_words} posted member words), {groups.committed_words} committed member "
                       f"words, {len(top.ring.completions)} completions")
    await top.report_errors()
    await top.check_counters()
    report(top, table, least=100)
    top.finish()


async def seed_writes(top, rng, count):
    for _ in range(count):
        await top.bench.cycles(rng.randint(10, 120))
        await top.set_ecmp_seed(rng.getrandbits(16))
