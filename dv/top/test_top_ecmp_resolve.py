"""Weighted ECMP resolution: groups of every size class, the window at index 0, and group numbers at the size of
the group table."""

import cocotb

from tb import defs
from tb.backdoor import Backdoor
from tb.env import Top
from tb.tables import IPV4, IPV6, route

from ecmp_helpers import (EMPTY, FORMAT, MISS, POISON, RAM_GROUP, Check, EcmpBackdoor, Keys, bin_of, bring_up,
                          error_entries, fill_block, load_tables, mixed_range, route_keys, set_seed, set_window,
                          syndrome, unmix)


WINDOW = 0x5A
MOVED = 0x5B
VRF = 7


def sizes_routes():
    def group(number, base=WINDOW):
        return (base << 12) | number

    return [
        route(VRF, IPV4, "198.51.100.0/24", group(1)),
        route(VRF, IPV4, "198.51.100.128/25", group(2)),
        route(VRF, IPV4, "203.0.113.0/24", group(3)),
        route(VRF, IPV4, "10.0.0.0/8", group(5)),
        route(VRF, IPV4, "0.0.0.0/0", group(7)),
        route(VRF, IPV4, "192.0.2.0/24", group(3, MOVED)),
        route(VRF, IPV4, "192.0.2.64/26", (WINDOW << 12) - 1),
        route(VRF, IPV4, "192.0.2.128/26", (MOVED << 12) | 0xFFF),
        route(VRF, IPV6, "2001:db8::/32", group(100)),
        route(VRF, IPV6, "2001:db8:1::/48", group(101)),
        route(VRF, IPV6, "2001:db8:2::/48", group(102)),
        route(VRF, IPV6, "2001:db8:3::/48", group(103)),
        route(VRF, IPV6, "2400::/12", group(104)),
        route(VRF, IPV6, "2400:1::/32", group(5)),
        route(VRF, IPV6, "::/0", 0x01234),
    ]


# group: (base, size); 104 stays as the clearing sweep left it
GROUPS = {1: (0, 1), 2: (2, 2), 3: (4, 3), 5: (8, 5), 7: (14, 7), 100: (1024, 1024), 101: (2048, 1023),
          102: (3072, 1024), 103: (30, 0)}


@cocotb.test()
async def group_sizes(dut):
    """Groups of 1, 2, 3, 5, 7, 1,023 and 1,024 slots, one of them ending at the last slot of the member table,
    an empty group written with size 0 and one left as the clearing sweep made it, reached through engines, bin
    defaults, the short-prefix table and the VRF default. Flow hashes are chosen so that every slot of every group
    is picked by the first and the last mixed value that maps to it; the slot after an odd group and the unused
    slots hold indices that must never be returned. The window disabled, at its base, and moved; two seeds."""
    top = Top(dut, "group_sizes", 301)
    bench = top.bench
    rng = top.rng
    routes = sizes_routes()
    fib, tables = await bring_up(top, routes)
    used = set()
    for slot in range(0, 1 << tables.slot_bits, 2):
        fill_block(tables, rng, slot, 2, used)
    for group, (base, size) in GROUPS.items():
        tables.set_group(group, base, size)
    await load_tables(top, tables)
    check = Check(top, tables)
    keys = Keys(top, check, fib, rng)
    by_group = {}
    for item in routes:
        if item.result >> 12 == WINDOW:
            by_group.setdefault(item.result & 0xFFF, []).append(item)

    # window disabled: every route answers with its own index
    for item in routes:
        keys.random(item, 6, "window disabled")
    await keys.run()

    # every slot at both ends of its range of mixed values
    for seed in (0x9E37, 0):
        await set_seed(top, seed)
        await set_window(top, WINDOW)
        for group, (base, size) in GROUPS.items():
            offsets = list(range(size)) if size <= 7 or seed else rng.sample(range(size), 40)
            for item in by_group[group]:
                if size:
                    keys.slots(item, base, size, seed, offsets, f"group {group} size {size}")
                keys.random(item, 40 if size > 7 else 12, f"group {group} size {size}")
        keys.random(by_group[104][0], 20, "group left by the sweep")
        for item in routes:
            if item.result >> 12 != WINDOW:
                keys.random(item, 8, "outside the window")
        count = await keys.run()
        bench.notes.append(f"seed {seed:#06x}: {count} keys")

    # the window moved: the old group routes answer with their own index
    await set_window(top, MOVED)
    for item in routes:
        keys.random(item, 10, f"window at {MOVED:#x}")
    await keys.run(rate=0.8)

    # no returned index is a dead or unused slot
    live = {tables.slot(base + offset) for base, size in GROUPS.values() for offset in range(size)}
    dead = used - live
    bench.check(len(dead) > 100, f"only {len(dead)} indices that no group reaches")
    counts = await check.check_counters()
    bench.check(counts[17] > 6000 and counts[18] == 64,
                f"{counts[17]} resolved results and {counts[18]} empty groups")
    await top.check_counters()
    bench.notes.append(f"{check.checked} results checked, counters {counts}")
    top.finish()


@cocotb.test()
async def window_at_index_zero(dut):
    """The window at base 0. With group 0 empty, a hit on index 0 gives an empty group, while misses and poisoned
    answers keep their status; once group 0 and group 9 have members, hits on them resolve and misses and poison
    still do not; with the window off, the route index 0 is a plain hit."""
    top = Top(dut, "window_at_index_zero", 302)
    bench = top.bench
    rng = top.rng
    vrf = 2
    routes = [route(vrf, IPV4, "198.51.100.0/24", 0), route(vrf, IPV4, "203.0.113.0/24", 9),
              route(vrf, IPV4, "192.0.2.0/24", 0x1000), route(vrf, IPV6, "2001:db8::/32", 0),
              route(vrf, IPV6, "2001:db8:8000::/33", 0x7000), route(vrf, IPV4, "10.0.0.0/8", 0)]
    fib, tables = await bring_up(top, routes)
    check = Check(top, tables)
    keys = Keys(top, check, fib, rng)
    await set_seed(top, 0x0BAD)
    await set_window(top, 0)

    # a bin whose record is damaged poisons every key of it, with result index 0
    poisoned = bin_of(fib, vrf, IPV4, route_keys(top, routes[2], rng, 1)[0][2])
    backdoor = Backdoor(dut, top.log)
    await bench.writable()
    backdoor.flip_record(fib.record_image(poisoned), [(1, 3), (1, 30)])
    top.scoreboard.cover.damage_record(poisoned.slot)
    poison_keys = route_keys(top, routes[2], rng, 30)

    misses = [(vrf, IPV4, address) for address in (0x01020304, 0xC6336501, 0xFFFFFFFF, 0)]
    misses += [(vrf, IPV6, (0x2001_0db9 << 96) | rng.getrandbits(96)) for _ in range(20)]
    misses += [(vrf + 1, IPV4, rng.getrandbits(32)) for _ in range(20)]
    wrong = [key for key in misses if top.versions.answer(*key, top.versions.latest)[0] != MISS]
    bench.check(not wrong, f"test table: keys {wrong} are not misses")

    def phase(what):
        for key in misses:
            keys.add(key, rng.getrandbits(16), f"{what}: miss", answer=(MISS, 0, 0))
        for key in poison_keys:
            keys.add(key, rng.getrandbits(16), f"{what}: poisoned record", answer=(POISON, 0, 0),
                     board={(POISON, 0, 0)})
        for item in routes:
            if item is not routes[2]:
                keys.random(item, 16, what)

    phase("group 0 empty")
    await keys.run()
    empty_seen = check.statuses[EMPTY]
    bench.check(empty_seen == 4 * 16, f"{empty_seen} empty-group results, 64 keys hit routes to groups 0 and 9")
    bench.check(check.statuses[MISS] == len(misses), f"{check.statuses[MISS]} misses, {len(misses)} keys miss")

    used = set()
    tables.set_group(0, 0, 6)
    fill_block(tables, rng, 0, 6, used)
    tables.set_group(9, 6, 1)
    fill_block(tables, rng, 6, 1, used)
    await load_tables(top, tables)
    phase("groups 0 and 9 filled")
    await keys.run()
    for offset in range(6):
        first, last = mixed_range(6, offset)
        for mixed in (first, last):
            keys.add(route_keys(top, routes[0], rng, 1)[0], unmix(mixed, 0x0BAD), f"group 0 slot {offset}")

    await keys.run()
    await set_window(top, 0, enabled=False)
    phase("window off")
    await keys.run()
    counts = await check.check_counters()
    entries, overflow = await error_entries(top)
    bench.check(all(entry[0] == 8 for entry in entries),
                f"error log entries other than the damaged record: {[entry for entry in entries if entry[0] != 8]}")
    bench.notes.append(f"counters {counts}, {len(entries)} record errors logged, {overflow} overflows")
    top.finish()


@cocotb.test()
async def group_numbers_at_table_size(dut):
    """Group numbers 1,023 (the last entry of the 1,024-entry table) and 0 resolve; 1,024, 1,029 and 4,095 give a
    poisoned result with index, length and group 0, each lookup logged as a format error of the group table with
    the group number as address, never counted as an uncorrectable error, and never read from group 0 or 5, which
    they would alias: first with live members there, then with those entries uncorrectable."""
    top = Top(dut, "group_numbers_at_table_size", 303)
    bench = top.bench
    rng = top.rng
    csr = top.csr
    vrf = 4
    inside = {1023: "2001:db8:1::/48", 0: "2001:db8:2::/48", 5: "2001:db8:3::/48"}
    outside = {1024: "2001:db8:4::/48", 1029: "2001:db8:5::/48", 4095: "2001:db8:6::/48"}
    routes = [route(vrf, IPV6, text, (WINDOW << 12) | group) for group, text in {**inside, **outside}.items()]
    fib, tables = await bring_up(top, routes, int_enable=1 << defs.OM_INT_ECC_UNCORRECTABLE)
    by_group = {item.result & 0xFFF: item for item in routes}
    used = set()
    for group, (base, size) in {1023: (100, 4), 0: (0, 6), 5: (6, 5)}.items():
        tables.set_group(group, base, size)
        fill_block(tables, rng, base, size, used)
    await load_tables(top, tables)
    check = Check(top, tables)
    keys = Keys(top, check, fib, rng)
    await set_seed(top, rng.getrandbits(16))
    await set_window(top, WINDOW)

    for group in inside:
        keys.random(by_group[group], 30, f"group {group}")
    await keys.run()
    bench.check(check.resolved == 90, f"{check.resolved} of 90 keys inside the table resolved")

    overflows = [0]

    async def out_of_range(group, count, what):
        for key in route_keys(top, by_group[group], rng, count):
            keys.add(key, rng.getrandbits(16), f"{what}: group {group}")
        await keys.run(rate=0.5)
        entries, total = await error_entries(top)
        overflow = total - overflows[0]
        overflows[0] = total
        expected = (RAM_GROUP, group, FORMAT, 0)
        others = [entry for entry in entries if entry[:4] != expected]
        bench.check(not others and len(entries) + overflow == count,
                    f"{what}: group {group}: error log {entries[:3]}... ({len(entries)} entries, {overflow} "
                    f"overflows) after {count} lookups, expected one (RAM, address, kind, scrub) = {expected} each; "
                    f"other entries {others[:4]}")
        return len(entries)

    logged = 0
    for group in outside:
        logged += await out_of_range(group, 10, "live aliases")
    poisoned = check.statuses[POISON]
    bench.check(poisoned == 30, f"{poisoned} poisoned results, 30 lookups named groups past the table")
    uncorrectable = await top.counter(defs.OM_CNT_UNCORRECTABLE)
    pending = await csr.read(defs.OM_REG_UELOG_PENDING)
    causes = await csr.read(defs.OM_REG_INT_STATUS)
    bench.check(uncorrectable == 0 and pending == 0 and not causes >> defs.OM_INT_ECC_UNCORRECTABLE & 1,
                f"after format errors only: uncorrectable counter {uncorrectable}, UELOG_PENDING {pending:#x}, "
                f"INT_STATUS {causes:#x}")

    # the aliased entries made uncorrectable: a read of either would be logged as such
    backdoor = EcmpBackdoor(dut, top.log)
    backdoor.learn("group", 5, tables.entries[5])
    await bench.writable()
    for group in (0, 5):
        backdoor.flip("group", group, tables.entries[group], [2, 40])
        tables.damage(top, "group", group)
    for group in outside:
        logged += await out_of_range(group, 6, "uncorrectable aliases")
    bench.check(await top.counter(defs.OM_CNT_UNCORRECTABLE) == 0, "an uncorrectable error counted after lookups "
                                                                   "of out-of-range groups only")

    # control: the damaged entries are seen by their own groups, keys spaced so that each error reaches the log
    top.keys.pause_chance = 1.0
    top.keys.pause = (4, 8)
    for group in (0, 5):
        keys.random(by_group[group], 3, f"uncorrectable group {group}")
    await keys.run()
    entries, overflow = await error_entries(top)
    code = (syndrome([2, 40]), 0)
    wanted = sorted([(RAM_GROUP, 0, 1, 0) + code] * 3 + [(RAM_GROUP, 5, 1, 0) + code] * 3)
    bench.check(sorted(entries) == wanted and overflow == overflows[0],
                f"error log {entries} after 3 lookups each of uncorrectable groups 0 and 5, expected {wanted}")
    bench.check(top.irq.level == 1, "irq low with ECC_UNCORRECTABLE pending and enabled")
    bench.check(await top.counter(defs.OM_CNT_UNCORRECTABLE) == 6, "uncorrectable counter is not 6")
    held = await csr.read(defs.OM_REG_UELOG_BASE + 4 * RAM_GROUP)
    pending = await csr.read(defs.OM_REG_UELOG_PENDING)
    bench.check(pending == 1 << RAM_GROUP and held & 0xFFFFF in (0, 5),
                f"UELOG_PENDING {pending:#x}, UELOG_ADDR 11 {held:#x}")
    counts = await check.check_counters()
    bench.notes.append(f"{logged} format errors logged, counters {counts}")
    top.finish()
