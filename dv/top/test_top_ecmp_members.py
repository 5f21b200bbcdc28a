"""Member and group writes under lookups: committed words beside live groups, a posted block behind a commit, a
group moved to a new block, a member moved in place, and an uncorrectable member word repaired by a write."""

import cocotb

from tb import defs
from tb.env import Top
from tb.tables import IPV4, IPV6, route

from ecmp_helpers import (CORRECTED, POISON, RAM_MEMBER, UNCORRECTABLE, Check, EcmpBackdoor, History, Keys,
                          Tables, Traffic, bring_up, closing_fence, committed_word, error_entries, fill_block,
                          group_command, load_tables, member_word, mix, posted_words, set_seed, set_window,
                          slot_offset, syndrome)

WINDOW = 0x3C
SEED = 0x6D2B


def group_index(group):
    return (WINDOW << 12) | group


async def start_tables(top, routes, layout, rng, bubble=None, int_enable=0):
    """Route table, groups of layout {group: (base, size)} with distinct member indices, window and seed."""
    fib, tables = await bring_up(top, routes, bubble=bubble, int_enable=int_enable)
    used = set()
    for group, (base, size) in layout.items():
        tables.set_group(group, base, size)
        if size:
            fill_block(tables, rng, base, size, used)
    await load_tables(top, tables)
    return fib, tables, used


def fresh(rng, used, count):
    values = []
    while len(values) < count:
        value = rng.getrandbits(20)
        if value not in used:
            used.add(value)
            values.append(value)
    return values


async def start_keys(top, tables, fib, routes, warm_up, keep=False):
    """History and checker of the loaded tables, window and seed set, then keys of the routes in every cycle."""
    history = History(top, tables)
    check = Check(top, history=history)
    if keep:
        check.keep = True
    await set_seed(top, SEED)
    await set_window(top, WINDOW)
    traffic = Traffic(top, check, fib, top.rng, routes)
    top.keys.rate = 1.0
    top.keys.source = traffic.lookup
    await top.bench.cycles(warm_up)
    return history, check


async def settle(top, history, commands, limit=40_000):
    entries = await history.post(commands)
    await top.ring.wait_done(entries[-1], limit)
    return entries


def check_fenced_states(top, check, history):
    """Every state that a fence closed was seen by some key: keys run after every fence."""
    fenced = sorted({commits for _, commits in history.fences})
    missing = [state for state in fenced if state not in check.states_seen]
    top.bench.check(not missing, f"no key saw the states {missing} that fences closed; states seen "
                                 f"{sorted(check.states_seen)}")


@cocotb.test()
async def committed_words_beside_live_groups(dut):
    """Committed one-word writes into the last word of a group of odd size (its dead slot included) and into the
    first words of the next live group, then, in one posting, a committed word, a posted block into words that no
    group covers, a group entry committed onto that block and another committed word. Lookups of every group go on
    throughout, each checked against one state of both tables; the stored words hold exactly the committed and
    posted values at the end, so no commit was lost to the posted block."""
    top = Top(dut, "committed_words_beside_live_groups", 311)
    bench = top.bench
    rng = top.rng
    vrf = 3
    layout = {50: (100, 3), 51: (104, 4), 52: (108, 2), 53: (120, 0)}
    text = {50: "198.51.100.0/24", 51: "203.0.113.0/24", 52: "192.0.2.0/24", 53: "2001:db8:53::/48"}
    routes = [route(vrf, IPV6 if ":" in prefix else IPV4, prefix, group_index(group))
              for group, prefix in text.items()]
    routes.append(route(vrf, IPV6, "2001:db8::/32", 0x00321))
    fib, tables, used = await start_tables(top, routes, layout, rng, bubble=6)
    history, check = await start_keys(top, tables, fib, routes, 150)

    def committed(word, values, note):
        return committed_word(top, word, member_word(*values), note)

    written = {}

    # the last word of group 50: slot 102 and the dead slot 103
    values = fresh(rng, used, 2)
    written[51] = member_word(*values)
    await settle(top, history, [committed(51, values, "slot 102 and dead slot 103"), closing_fence(top)])
    await bench.cycles(rng.randint(100, 200))

    # the first word of group 51, beside it
    values = fresh(rng, used, 2)
    written[52] = member_word(*values)
    await settle(top, history, [committed(52, values, "slots 104 and 105"), closing_fence(top)])
    await bench.cycles(rng.randint(100, 200))

    # one posting: a commit, a posted block behind it, a group entry onto the block, another commit
    block = fresh(rng, used, 8)
    posted = {60 + number: member_word(block[2 * number], block[2 * number + 1]) for number in range(4)}
    values = fresh(rng, used, 2)
    written[53] = member_word(*values)
    last = fresh(rng, used, 2)
    written[54] = member_word(*last)
    commands = [committed(53, values, "slots 106 and 107")]
    commands += posted_words(top, posted, note="block for group 53")
    commands.append(group_command(top, 53, 120, 7))
    commands.append(committed(54, last, "slots 108 and 109 of group 52"))
    commands.append(closing_fence(top))
    await settle(top, history, commands)
    await bench.cycles(300)
    await top.quiesce()

    backdoor = EcmpBackdoor(dut, top.log)
    backdoor.learn("member", 54, written[54])
    for word, data in {**written, **posted}.items():
        bench.check(backdoor.intact("member", word, data),
                    f"member word {word} holds {backdoor.stored('member', word):#x}, expected the codeword of "
                    f"{data:#x}")
    check_fenced_states(top, check, history)
    counts = await check.check_counters()
    bench.notes.append(f"{check.checked} results, {check.between} over a commit, states seen "
                       f"{sorted(check.states_seen)}, counters {counts}")
    top.finish()


BLOCK_SLOTS = 1024
SIZES = (7, 1024, 512, 1023, 2, 1000, 1)


@cocotb.test()
async def make_before_break(dut):
    """Group 40 moves between two blocks of 1,024 slots: the new block is written with posted words, the group
    entry is committed onto it with a new size, a fence follows, and the old block is written again only after
    that fence's completion. Keys of the group, of an unchanged group and of a plain route are offered in every
    cycle; each result must come from one state of group entry and member words, and no key may see an older state
    than a key before it. The free block holds indices of no state in force, so a group entry read with member
    words that had not landed gives a wrong index."""
    top = Top(dut, "make_before_break", 312)
    bench = top.bench
    rng = top.rng
    vrf = 1
    routes = [route(vrf, IPV6, "2001:db8:40::/48", group_index(40)), route(vrf, IPV4, "198.51.100.0/24",
                                                                          group_index(41)),
              route(vrf, IPV4, "203.0.113.0/24", 0x00777), route(vrf, IPV6, "::/0", group_index(40))]
    layout = {40: (0, BLOCK_SLOTS), 41: (3000, 5)}
    fib, tables, used = await start_tables(top, routes, layout, rng, bubble=8)
    fill_block(tables, rng, BLOCK_SLOTS, BLOCK_SLOTS, used)
    await load_tables(top, tables)
    history, check = await start_keys(top, tables, fib, routes, 200)

    current = 0
    for size in SIZES:
        free = BLOCK_SLOTS * (1 - current)
        scratch = Tables(tables.group_bits, tables.slot_bits)
        scratch.set_slots(free, fresh(rng, used, BLOCK_SLOTS))
        commands = posted_words(top, scratch.words, note=f"block at slot {free}")
        commands.append(group_command(top, 40, free, size))
        commands.append(closing_fence(top))
        started = bench.edge
        entries = await settle(top, history, commands, limit=100_000)
        bench.notes.append(f"size {size} at slot {free}: fence completed {bench.edge - started} cycles after "
                           f"posting, group entry fetched at edge {entries[-2].fetched_edge}")
        current = 1 - current
        await bench.cycles(rng.randint(20, 200))
    await top.quiesce()

    check_fenced_states(top, check, history)
    bench.check(check.between > 0, "no key was offered while a group commit was in flight")
    counts = await check.check_counters()
    bench.notes.append(f"{check.checked} results, {check.between} with two states possible, counters {counts}")
    top.finish()


@cocotb.test()
async def member_moved_in_place(dut):
    """A group of 16 slots whose four members hold 5, 5, 3 and 3 slots, the first boundary inside a word. A
    member's index is changed by committed one-word writes of the words that hold its slots, each carrying both
    slots (a neighbour's slot written with its own index again). Flows whose slot lies on another word keep their
    member throughout; flows on the rewritten words move when the word's commit passes."""
    top = Top(dut, "member_moved_in_place", 313)
    bench = top.bench
    rng = top.rng
    vrf = 9
    base, size = 2000, 16
    routes = [route(vrf, IPV6, "2001:db8:60::/48", group_index(60)), route(vrf, IPV4, "10.0.0.0/8", group_index(60)),
              route(vrf, IPV4, "198.51.100.0/24", 0x04321)]
    fib, tables = await bring_up(top, routes, bubble=10)
    used = set()
    spans = [(0, 5), (5, 10), (10, 13), (13, 16)]
    members = fresh(rng, used, 4)
    tables.set_group(60, base, size)
    tables.set_slots(base, [members[next(number for number, (low, high) in enumerate(spans) if low <= offset < high)]
                            for offset in range(size)])
    await load_tables(top, tables)
    history, check = await start_keys(top, tables, fib, routes, 200, keep=True)

    rewritten = []
    for member in (1, 3, 0, 1, 2):
        low, high = spans[member]
        members[member] = fresh(rng, used, 1)[0]
        software = history.latest.copy()
        software.set_slots(base + low, [members[member]] * (high - low))
        words = sorted({(base + offset) >> 1 for offset in range(low, high)})
        rewritten.append(words)
        commands = [committed_word(top, word, software.words[word], f"member {member} word {word}")
                    for word in words]
        await settle(top, history, commands + [closing_fence(top)])
        await bench.cycles(rng.randint(80, 250))
    await top.quiesce()

    # flows by the word their slot lies on: a flow on a word that no commit of its span rewrote has one answer
    steady = moved = 0
    for lookup, answer, _ in check.seen:
        if answer.group != 60:
            continue
        low, high = history.span(lookup)
        slot = base + slot_offset(mix(lookup.flow_hash, SEED), size)
        values = {history.states[state].slot(slot) for state in range(low, high + 1)}
        if len(values) == 1:
            steady += high > low
            bench.check(answer.index in values, f"key {lookup.describe()} on slot {slot}: index {answer.index:#x}, "
                                                f"its word was not rewritten and holds {values}")
        else:
            moved += 1
    bench.check(steady > 0 and moved > 0, f"{steady} flows on other words and {moved} flows on rewritten words "
                                          "were in flight over a commit")
    check_fenced_states(top, check, history)
    counts = await check.check_counters()
    bench.notes.append(f"words rewritten per change {rewritten}; {steady} steady flows and {moved} moving flows over "
                       f"a commit; counters {counts}")
    top.finish()


@cocotb.test()
async def member_word_repaired(dut):
    """A correctable and an uncorrectable member word of a live group of four slots: flows on the first get their
    members and one log entry, flows on the second a poisoned result and a log entry each, counters 3, 10 and 11,
    UELOG and INT_STATUS follow; committed one-word writes carrying both slots then repair both words, after
    which every flow resolves and nothing more is logged."""
    top = Top(dut, "member_word_repaired", 314)
    bench = top.bench
    rng = top.rng
    csr = top.csr
    vrf = 6
    base, size = 200, 4
    routes = [route(vrf, IPV6, "2001:db8:70::/48", group_index(70)), route(vrf, IPV4, "198.51.100.0/24", 0x01111)]
    enable = (1 << defs.OM_INT_ECC_CORRECTED) | (1 << defs.OM_INT_ECC_UNCORRECTABLE)
    fib, tables, used = await start_tables(top, routes, {70: (base, size)}, rng, int_enable=enable)
    check = Check(top, tables)
    keys = Keys(top, check, fib, rng)
    await set_seed(top, SEED)
    await set_window(top, WINDOW)

    backdoor = EcmpBackdoor(dut, top.log)
    good_word, bad_word = base >> 1, (base >> 1) + 1
    backdoor.learn("member", bad_word, tables.words[bad_word])
    ce_bits, ue_bits = [rng.randrange(72)], sorted(rng.sample(range(72), 2))
    await bench.writable()
    backdoor.flip("member", good_word, tables.words[good_word], ce_bits)
    backdoor.flip("member", bad_word, tables.words[bad_word], ue_bits)
    tables.damage(top, "member", bad_word)

    # keys spaced apart, so that each error reaches the log before the next
    top.keys.pause_chance = 1.0
    top.keys.pause = (4, 8)
    per_slot = 3
    for _ in range(per_slot):
        keys.slots(routes[0], base, size, SEED, range(size), "damaged group")
    keys.random(routes[1], 10, "plain route")
    await keys.run()
    await bench.cycles(8)
    on_good = on_bad = 2 * per_slot * 2
    entries, overflow = await error_entries(top)
    corrected = [entry for entry in entries if entry[:4] == (RAM_MEMBER, good_word, CORRECTED, 0)]
    failed = [entry for entry in entries if entry[:4] == (RAM_MEMBER, bad_word, UNCORRECTABLE, 0)]
    bench.check(len(corrected) == 1 and corrected[0][4:] == (syndrome(ce_bits), 0),
                f"corrected entries {corrected}, expected one for word {good_word} with syndrome "
                f"{syndrome(ce_bits):#04x}")
    bench.check(len(failed) == on_bad and not overflow and all(entry[4:] == (syndrome(ue_bits), 0) for entry in failed),
                f"{len(failed)} uncorrectable entries for word {bad_word} and {overflow} overflows, {on_bad} flows "
                f"read it; entries {entries[:3]}")
    bench.check(len(entries) == 1 + on_bad, f"error log entries of other RAMs or words: {entries}")
    counted = (await top.counter(defs.OM_CNT_CORRECTED), await top.counter(defs.OM_CNT_UNCORRECTABLE))
    bench.check(counted == (on_good, on_bad), f"corrected and uncorrectable counters {counted}, expected "
                                              f"{(on_good, on_bad)}")
    bench.check(check.statuses[POISON] == on_bad, f"{check.statuses[POISON]} poisoned results, {on_bad} expected")
    pending = await csr.read(defs.OM_REG_UELOG_PENDING)
    held = await csr.read(defs.OM_REG_UELOG_BASE + 4 * RAM_MEMBER)
    causes = await csr.read(defs.OM_REG_INT_STATUS)
    bench.check(pending == 1 << RAM_MEMBER and held & 0xFFFFF == bad_word,
                f"UELOG_PENDING {pending:#x}, UELOG_ADDR 12 {held:#x}, expected word {bad_word}")
    bench.check(causes >> defs.OM_INT_ECC_CORRECTED & 1 and causes >> defs.OM_INT_ECC_UNCORRECTABLE & 1
                and top.irq.level == 1, f"INT_STATUS {causes:#x}, irq {top.irq.level}")

    # both words written again from software's values, with new indices in the damaged word
    values = fresh(rng, used, 2)
    repaired = Tables(tables.group_bits, tables.slot_bits)
    repaired.words = {good_word: tables.words[good_word], bad_word: member_word(*values)}
    commands = [committed_word(top, word, data, f"repair word {word}") for word, data in repaired.words.items()]
    entries = await top.ring.post(commands + [closing_fence(top)])
    await top.ring.wait_done(entries[-1], 20_000)
    tables.words.update(repaired.words)
    tables.repaired(top)
    for word, data in repaired.words.items():
        bench.check(backdoor.intact("member", word, data), f"member word {word} not repaired in the RAM")
    await csr.write(defs.OM_REG_UELOG_PENDING, 1 << RAM_MEMBER)
    await csr.write(defs.OM_REG_INT_STATUS, enable)
    for _ in range(per_slot):
        keys.slots(routes[0], base, size, SEED, range(size), "repaired group")
    await keys.run()
    await bench.cycles(8)
    entries, overflow_after = await error_entries(top)
    pending = await csr.read(defs.OM_REG_UELOG_PENDING)
    causes = await csr.read(defs.OM_REG_INT_STATUS)
    bench.check(not entries and overflow_after == overflow and not pending and not causes & enable
                and top.irq.level == 0,
                f"after the repair: error log {entries[:4]}, UELOG_PENDING {pending:#x}, INT_STATUS {causes:#x}, "
                f"irq {top.irq.level}")
    counts = await check.check_counters()
    resolved = on_good + 2 * per_slot * size
    bench.check(counts[17] == resolved, f"resolved counter {counts[17]}, {resolved} flows resolved")
    bench.notes.append(f"{on_bad} poisoned flows before the repair, counters {counts}")
    top.finish()
