"""Errors in the group and member tables: read by lookups, and found by the two ECMP scrubbers at full load."""

import cocotb

from tb import defs
from tb.env import Top
from tb.tables import IPV4, IPV6, route

from ecmp_helpers import (CORRECTED, EMPTY, POISON, RAM_GROUP, RAM_MEMBER, UNCORRECTABLE, Check, EcmpBackdoor,
                          Keys, Traffic, bring_up, error_entries, fill_block, load_tables, set_seed, set_window,
                          syndrome)
from test_top_scrub import pass_bounds

WINDOW = 0x21
SEED = 0x4A5B
GROUP_STAGE = defs.OM_STAGE_GROUP_READ
MEMBER_STAGE = defs.OM_STAGE_MEMBER_READ


def group_index(group):
    return (WINDOW << 12) | group


async def start(top, routes, layout, rng, int_enable=0, bubble=None):
    fib, tables = await bring_up(top, routes, int_enable=int_enable, bubble=bubble)
    used = set()
    for group, (base, size) in layout.items():
        tables.set_group(group, base, size)
        if size:
            fill_block(tables, rng, base, size, used)
    return fib, tables, used


@cocotb.test()
async def table_errors_on_lookup(dut):
    """One group at a time: an uncorrectable group entry (check bits only, the member words it names uncorrectable
    too) poisons its flows and logs RAM 11 alone, since the member table is not read; an uncorrectable member word
    poisons only the flows on it; an empty group whose base word is uncorrectable answers empty group and logs
    nothing; a correctable group entry and member word give the right members and one entry each. Then counters
    3, 10, 11, 17 and 18, UELOG, INT_STATUS and irq."""
    top = Top(dut, "table_errors_on_lookup", 321)
    bench = top.bench
    rng = top.rng
    csr = top.csr
    vrf = 11
    layout = {21: (0, 5), 22: (8, 4), 23: (16, 0), 24: (20, 6), 25: (40, 2)}
    text = {21: "2001:db8:21::/48", 22: "2001:db8:22::/48", 23: "198.51.100.0/24", 24: "203.0.113.0/24",
            25: "2001:db8:25::/48"}
    routes = [route(vrf, IPV6 if ":" in prefix else IPV4, prefix, group_index(group)) for group, prefix in text.items()]
    enable = (1 << defs.OM_INT_ECC_CORRECTED) | (1 << defs.OM_INT_ECC_UNCORRECTABLE)
    fib, tables, _ = await start(top, routes, layout, rng, int_enable=enable)
    tables.words[8] = tables.words.get(8, 0) | 0x12345
    await load_tables(top, tables)
    check = Check(top, tables)
    keys = Keys(top, check, fib, rng)
    await set_seed(top, SEED)
    await set_window(top, WINDOW)
    by_group = {item.result & 0xFFF: item for item in routes}

    backdoor = EcmpBackdoor(dut, top.log)
    backdoor.learn("group", 22, tables.entries[22])
    backdoor.learn("member", 4, tables.words[4])
    plants = {("group", 21): [65, 70], ("member", 0): [1, 2], ("member", 1): [10, 50], ("member", 2): [33, 71],
              ("member", 5): [7, 60], ("member", 8): [0, 64], ("group", 24): [3], ("member", 11): [45]}
    await bench.writable()
    for (table, address), bits in plants.items():
        data = tables.entries[address] if table == "group" else tables.words[address]
        backdoor.flip(table, address, data, bits)
    tables.damage(top, "group", 21)
    for word in (0, 1, 2, 5, 8):
        tables.damage(top, "member", word)
    top.keys.pause_chance = 1.0
    top.keys.pause = (4, 8)

    uncorrectable = corrected = 0

    async def case(group, what, offsets, expected_log, poisoned):
        nonlocal uncorrectable, corrected
        base, size = layout[group]
        before = list(check.statuses)
        if size:
            keys.slots(by_group[group], base, size, SEED, offsets, what)
        else:
            keys.random(by_group[group], 10, what)
        count = await keys.run()
        await bench.cycles(8)
        entries, overflow = await error_entries(top)
        wanted = []
        for ram, address, kind, bits, times in expected_log:
            wanted += [(ram, address, kind, 0, syndrome(bits), 0)] * times
        bench.check(sorted(entries) == sorted(wanted) and not overflow,
                    f"{what}: error log {entries} ({overflow} overflows) after {count} keys, expected {wanted}")
        got = check.statuses[POISON] - before[POISON]
        bench.check(got == poisoned, f"{what}: {got} poisoned results, expected {poisoned}")
        for ram, address, kind, bits, times in expected_log:
            if kind == UNCORRECTABLE:
                uncorrectable += times
        return count

    count = await case(21, "uncorrectable group entry", range(5), [(RAM_GROUP, 21, UNCORRECTABLE, [65, 70], 10)], 10)
    bench.check(count == 10, f"{count} keys for group 21")
    await case(22, "uncorrectable member word", range(4), [(RAM_MEMBER, 5, UNCORRECTABLE, [7, 60], 4)], 4)
    empty_before = check.statuses[EMPTY]
    await case(23, "empty group on an uncorrectable word", None, [], 0)
    bench.check(check.statuses[EMPTY] - empty_before == 10, "empty group 23 did not answer empty group 10 times")

    # a correctable entry is logged once while it stays in the log; every read is counted
    offsets = range(6)
    keys_on_word = 2 * 2
    await case(24, "correctable group entry and member word", offsets,
               [(RAM_GROUP, 24, CORRECTED, [3], 1), (RAM_MEMBER, 11, CORRECTED, [45], 1)], 0)
    corrected = 2 * len(offsets) + keys_on_word
    await case(25, "clean group", range(2), [], 0)

    counted = (await top.counter(defs.OM_CNT_CORRECTED), await top.counter(defs.OM_CNT_UNCORRECTABLE))
    bench.check(counted == (corrected, uncorrectable),
                f"corrected and uncorrectable counters {counted}, expected {(corrected, uncorrectable)}")
    pending = await csr.read(defs.OM_REG_UELOG_PENDING)
    held = [await csr.read(defs.OM_REG_UELOG_BASE + 4 * ram) & 0xFFFFF for ram in (RAM_GROUP, RAM_MEMBER)]
    causes = await csr.read(defs.OM_REG_INT_STATUS)
    bench.check(pending == (1 << RAM_GROUP) | (1 << RAM_MEMBER) and held == [21, 5],
                f"UELOG_PENDING {pending:#x}, UELOG_ADDR 11 and 12 {held}, expected group 21 and word 5")
    bench.check(causes & enable == enable and top.irq.level == 1, f"INT_STATUS {causes:#x}, irq {top.irq.level}")
    counts = await check.check_counters()
    bench.notes.append(f"counters {counts}, corrected {corrected}, uncorrectable {uncorrectable}")
    top.finish()


SCRUB = 1
BUBBLE = 3
POLL = 128


def step(stage):
    return SCRUB + BUBBLE + stage + 4


def read_deadline(address, stage, passes, words, corrections):
    """Cycles from the SCRUB write to the read of address in pass number passes (from 0): the first access, one
    step per word before it, and the allowance of each correctable word met before it."""
    return (BUBBLE + 1 + stage) + (passes * words + address) * step(stage) + 4 * corrections * step(stage)


@cocotb.test()
async def ecmp_scrub_at_full_load(dut):
    """A correctable group entry and member word are written back corrected, an uncorrectable group entry and
    member word are logged with the scrub source on every pass and left alone, while a key is offered in every
    cycle, keys resolve through a clean group and the sink is always ready, with BUBBLE 3 and SCRUB 1. Each read
    must come within the bounds of the Scrubbing section for the stage of its table, and both uncorrectable words
    are met again on the second pass of their table; counter 12 counts at least the passes the bounds owe."""
    top = Top(dut, "ecmp_scrub_at_full_load", 322)
    bench = top.bench
    rng = top.rng
    csr = top.csr
    vrf = 12
    layout = {2: (0, 4), 5: (4, 2), 8: (40, 8)}
    routes = [route(vrf, IPV6, "2001:db8:8::/48", group_index(8)), route(vrf, IPV4, "198.51.100.0/24", 0x00444),
              route(vrf, IPV6, "::/0", group_index(8))]
    enable = (1 << defs.OM_INT_ECC_CORRECTED) | (1 << defs.OM_INT_ECC_UNCORRECTABLE)
    fib, tables, used = await start(top, routes, layout, rng, int_enable=enable, bubble=BUBBLE)
    fill_block(tables, rng, 6, 2, used)
    fill_block(tables, rng, 18, 2, used)
    await load_tables(top, tables)
    check = Check(top, tables)
    await set_seed(top, SEED)
    await set_window(top, WINDOW)
    traffic = Traffic(top, check, fib, rng, routes)
    top.keys.rate = 1.0
    top.keys.source = traffic.lookup
    await bench.cycles(300)

    backdoor = EcmpBackdoor(dut, top.log)
    backdoor.learn("group", 8, tables.entries[8])
    backdoor.learn("member", 20, tables.words[20])
    group_words, member_words = tables.groups, tables.member_words
    plants = {("group", 2): [9], ("member", 3): [66], ("group", 5): [12, 13], ("member", 9): [20, 68]}
    stored = {}
    await bench.writable()
    for (table, address), bits in plants.items():
        data = tables.entries[address] if table == "group" else tables.words[address]
        stored[(table, address)] = backdoor.flip(table, address, data, bits)
    tables.damage(top, "group", 5)
    tables.damage(top, "member", 9)
    passes_before = await top.counter(defs.OM_CNT_SCRUB_PASSES)
    await csr.write(defs.OM_REG_SCRUB, SCRUB)
    enabled = bench.edge

    fix_deadlines = {("group", 2): read_deadline(2, GROUP_STAGE, 0, group_words, 0) + BUBBLE + GROUP_STAGE + 5,
                     ("member", 3): read_deadline(3, MEMBER_STAGE, 0, member_words, 0) + BUBBLE + MEMBER_STAGE + 5}
    report_deadlines = [(RAM_GROUP, 5, read_deadline(5, GROUP_STAGE, passes, group_words, 1)) for passes in range(2)]
    report_deadlines += [(RAM_MEMBER, 9, read_deadline(9, MEMBER_STAGE, passes, member_words, 1))
                         for passes in range(2)]
    limit = max(deadline for _, _, deadline in report_deadlines) + 2 * POLL
    fixed = {}
    late = set()
    log = []
    while bench.edge - enabled <= limit:
        await bench.cycles(POLL)
        elapsed = bench.edge - enabled
        entries, overflow = await error_entries(top, 32)
        log += [(entry, elapsed) for entry in entries]
        bench.check(not overflow, f"error log overflowed ({overflow}) by the edge {bench.edge}")
        for (table, address), deadline in fix_deadlines.items():
            data = tables.entries[address] if table == "group" else tables.words[address]
            if (table, address) not in fixed and backdoor.intact(table, address, data):
                fixed[(table, address)] = elapsed
            elif (table, address) not in fixed and elapsed > deadline and (table, address) not in late:
                late.add((table, address))
                bench.error(f"{table} address {address} still damaged {elapsed} cycles after SCRUB was set, the "
                            f"bound is {deadline}")
        for ram, address, deadline in report_deadlines:
            seen = sum(1 for entry, _ in log if entry[:4] == (ram, address, UNCORRECTABLE, 1))
            wanted = sum(1 for other_ram, other, other_deadline in report_deadlines
                         if (other_ram, other) == (ram, address) and other_deadline < elapsed - POLL)
            if seen < wanted and (ram, address, wanted) not in late:
                late.add((ram, address, wanted))
                bench.error(f"RAM {ram} address {address}: {seen} scrub reports by {elapsed} cycles after SCRUB "
                            f"was set, {wanted} due by the bounds")
        # done once both tables have been met twice and a pass has been counted
        reported = all(sum(1 for entry, _ in log if entry[:4] == (ram, address, UNCORRECTABLE, 1))
                       >= sum(1 for other in report_deadlines if other[:2] == (ram, address))
                       for ram, address, _ in report_deadlines)
        if len(fixed) == len(fix_deadlines) and reported:
            if await top.counter(defs.OM_CNT_SCRUB_PASSES) > passes_before:
                break
    elapsed = bench.edge - enabled
    passes = await top.counter(defs.OM_CNT_SCRUB_PASSES)
    await top.quiesce()

    for key in fix_deadlines:
        bench.check(key in fixed, f"{key} never written back")
    for (table, address), value in stored.items():
        if (table, address) in (("group", 5), ("member", 9)):
            bench.check(backdoor.stored(table, address) == value,
                        f"uncorrectable {table} address {address} changed by the scrubber")
    kinds = {}
    for entry, _ in log:
        kinds.setdefault(entry[:4], []).append(entry[4:])
    expected = {(RAM_GROUP, 2, CORRECTED, 1): [(syndrome([9]), 0)],
                (RAM_MEMBER, 3, CORRECTED, 1): [(syndrome([66]), 0)]}
    for key, codes in expected.items():
        bench.check(kinds.get(key) == codes, f"scrub log entries {key}: {kinds.get(key)}, expected {codes}")
    for ram, address, bits in ((RAM_GROUP, 5, [12, 13]), (RAM_MEMBER, 9, [20, 68])):
        codes = kinds.get((ram, address, UNCORRECTABLE, 1), [])
        bench.check(codes and all(code == (syndrome(bits), 0) for code in codes),
                    f"scrub reports of RAM {ram} address {address}: {codes}")
    others = [key for key in kinds if key not in expected and key[:2] not in ((RAM_GROUP, 5), (RAM_MEMBER, 9))]
    bench.check(not others, f"unexpected error log entries {others}")
    reports = sum(len(codes) for key, codes in kinds.items() if key[2] == UNCORRECTABLE)
    counted = (await top.counter(defs.OM_CNT_CORRECTED), await top.counter(defs.OM_CNT_UNCORRECTABLE))
    bench.check(counted == (2, reports), f"corrected and uncorrectable counters {counted}, expected (2, {reports})")
    held = [await csr.read(defs.OM_REG_UELOG_BASE + 4 * ram) & 0xFFFFF for ram in (RAM_GROUP, RAM_MEMBER)]
    pending = await csr.read(defs.OM_REG_UELOG_PENDING)
    causes = await csr.read(defs.OM_REG_INT_STATUS)
    bench.check(held == [5, 9] and pending == (1 << RAM_GROUP) | (1 << RAM_MEMBER),
                f"UELOG_PENDING {pending:#x}, UELOG_ADDR 11 and 12 {held}, expected bits 11 and 12, addresses 5 and 9")
    bench.check(causes & enable == enable and top.irq.level == 1, f"INT_STATUS {causes:#x}, irq {top.irq.level}")

    bounds = pass_bounds(top.geometry, BUBBLE)
    bounds += [(BUBBLE + 1 + GROUP_STAGE) + (group_words + 4) * step(GROUP_STAGE),
               (BUBBLE + 1 + MEMBER_STAGE) + (member_words + 4) * step(MEMBER_STAGE)]
    owed = sum(elapsed // bound for bound in bounds)
    bench.check(passes - passes_before >= max(owed, 1),
                f"scrub-pass counter moved from {passes_before} to {passes} in {elapsed} cycles, the bounds owe {owed}")
    counts = await check.check_counters()
    reported = [(entry[:2], at) for entry, at in log if entry[2] == UNCORRECTABLE]
    bench.notes.append(f"written back after {fixed}; uncorrectable reports (RAM, address, cycles) {reported}; "
                       f"passes {passes - passes_before} in {elapsed} cycles; counters {counts}")
    top.finish()
