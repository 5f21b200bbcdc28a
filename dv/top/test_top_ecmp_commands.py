"""Group and member commands: every malformed one halts the ring with its code while lookups go on, and the legal
ones at the edges of each field take effect."""

import cocotb

from tb import defs
from tb.env import Top
from tb.hostmem import BEAT_BYTES, DECERR, SLVERR
from tb.tables import IPV4, IPV6, route

from ecmp_helpers import (Check, EcmpBackdoor, History, Keys, Traffic, bad_command, bring_up, closing_fence,
                          committed_word, fill_block, group_beats, group_entry, load_tables, member_beats,
                          member_word, raw_command, set_seed, set_window)

WINDOW = 0x2D
RESERVED, COUNT, GROUP, MEMBER, OPCODE = (defs.OM_ERR_RESERVED, defs.OM_ERR_COUNT, defs.OM_ERR_GROUP,
                                           defs.OM_ERR_MEMBER, defs.OM_ERR_OPCODE)
FETCH_SLVERR, FETCH_DECERR = defs.OM_ERR_SLVERR, defs.OM_ERR_DECERR
LIVE = {0: (0, 4), 7: (4, 3), 1023: (8, 6)}


def group_index(group):
    return (WINDOW << 12) | group


def bad_cases(group_bits, slot_bits):
    """(code, description, beats, fetch errors by beat number). Every command that a check should refuse would
    change a live group or member word if it were carried out, or alias one."""
    groups = 1 << group_bits
    slots = 1 << slot_bits
    words = slots >> 1
    entry = group_entry(40, 2)
    member = [member_word(0xBAD01, 0xBAD02)]
    posted = [member_word(0xBAD10 + number, 0xBAD20 + number) for number in range(5)]
    cases = [
        (GROUP, "group number 2^GROUP_BITS", group_beats(groups, entry), None),
        (GROUP, "group number aliasing group 7", group_beats(groups + 7, entry), None),
        (GROUP, "group number 4095", group_beats(4095, entry), None),
        (GROUP, "size 1,025", group_beats(7, group_entry(4, 1025)), None),
        (GROUP, "size 2,047", group_beats(7, group_entry(4, 2047)), None),
        (GROUP, "odd base", group_beats(7, group_entry(5, 2)), None),
        (GROUP, "odd base at the last slot", group_beats(0, group_entry(slots - 1, 1)), None),
        (GROUP, "base plus size one past the table", group_beats(7, group_entry(slots - 4, 5)), None),
        (GROUP, "size 1,024 one slot past the table", group_beats(1023, group_entry(slots - 1022, 1024)), None),
        (GROUP, "empty group based past the table", group_beats(7, group_entry(slots + 2, 0)), None),
        (GROUP, "largest even base", group_beats(0, group_entry((1 << 14) - 2, 0)), None),
        (RESERVED, "group write bit 20", group_beats(7, entry, 1 << 20), None),
        (RESERVED, "group write bit 63", group_beats(7, entry, 1 << 63), None),
        (RESERVED, "group write bit 128", group_beats(7, entry, 1 << 128), None),
        (RESERVED, "group write bit 255", group_beats(7, entry, 1 << 255), None),
        (RESERVED, "group entry bit 14", group_beats(7, entry | 1 << 14), None),
        (RESERVED, "group entry bit 15", group_beats(7, entry | 1 << 15), None),
        (RESERVED, "group entry bit 27", group_beats(7, entry | 1 << 27), None),
        (RESERVED, "group entry bit 63", group_beats(7, entry | 1 << 63), None),
        (RESERVED, "reserved bit and a group number out of range", group_beats(groups, entry, 1 << 40), None),
        (RESERVED, "reserved entry bit and an odd base", group_beats(7, group_entry(5, 2) | 1 << 30), None),
        (COUNT, "committed member write of two words", member_beats(2, member * 2, commit=True), None),
        (COUNT, "committed write of two words from an index out of range",
         member_beats(words, member * 2, commit=True), None),
        (RESERVED, "committed write of two words with bit 30", member_beats(2, member * 2, True, 1 << 30), None),
        (MEMBER, "member word index 2^(SLOT_BITS - 1)", member_beats(words, member), None),
        (MEMBER, "member word index 8191", member_beats(8191, member), None),
        (MEMBER, "committed member word index out of range", member_beats(words, member, commit=True), None),
        (MEMBER, "member write running one word past the end", member_beats(words - 4, posted), None),
        (RESERVED, "member write bit 9", member_beats(2, member, True, 1 << 9), None),
        (RESERVED, "member write bit 15", member_beats(2, member, True, 1 << 15), None),
        (RESERVED, "member write bit 29", member_beats(2, member, True, 1 << 29), None),
        (RESERVED, "member write bit 31", member_beats(2, member, True, 1 << 31), None),
        (RESERVED, "member write bit 41", member_beats(2, member, True, 1 << 41), None),
        (RESERVED, "member write bit 255", member_beats(2, member, True, 1 << 255), None),
        (RESERVED, "reserved bit and a word index out of range", member_beats(words, member, extra=1 << 100), None),
        (OPCODE, "opcode 0x0c", [0x0C | (7 << 8)], None),
        (OPCODE, "opcode 0x88", [0x88], None),
        (FETCH_SLVERR, "group write fetched with SLVERR", group_beats(7, entry), {0: SLVERR}),
        (FETCH_DECERR, "committed member word header fetched with DECERR", member_beats(2, member, True),
         {0: DECERR}),
        (FETCH_SLVERR, "committed member word payload fetched with SLVERR", member_beats(2, member, True),
         {1: SLVERR}),
    ]
    return cases


def long_cases(group_bits, slot_bits):
    """Malformed member commands of 129 beats, and a node command of 201 beats for comparison, each refused from
    its first beat while the rest is still being fetched."""
    words = 1 << (slot_bits - 1)
    member = [member_word(0xBAD01, 0xBAD02)]
    node_target = 8 | ((200 - 1) << defs.OM_TGT_CNTM1_LSB)
    node = [defs.OM_OP_NODE | (1 << defs.OM_NODE_NTGT_LSB) | (node_target << defs.OM_NODE_TGT_BASE)] + [0x5A5A] * 200
    return [
        (COUNT, "committed member write of 512 words", member_beats(2, member * 512, commit=True), None),
        (MEMBER, "512 member words past the end", member_beats(words - 511, member * 512), None),
        (RESERVED, "512 member words with bit 41", member_beats(2, member * 512, extra=1 << 41), None),
        (defs.OM_ERR_LEVEL, "node target of 200 words at level 8", node, None),
    ]


async def halting_cases(dut, name, seed_offset, make_cases):
    top = Top(dut, name, seed_offset)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    vrf = 13
    routes = [route(vrf, IPV4, "198.51.100.0/24", group_index(0)), route(vrf, IPV4, "203.0.113.0/24",
                                                                         group_index(7)),
              route(vrf, IPV6, "2001:db8::/32", group_index(1023)), route(vrf, IPV6, "::/0", 0x0CAFE)]
    fib, tables = await bring_up(top, routes, int_enable=1 << defs.OM_INT_RING_HALT)
    used = set()
    for group, (base, size) in LIVE.items():
        tables.set_group(group, base, size)
        fill_block(tables, rng, base, size, used)
    await load_tables(top, tables)
    history = History(top, tables)
    check = Check(top, history=history)
    await set_seed(top, 0x7E57)
    await set_window(top, WINDOW)
    traffic = Traffic(top, check, fib, rng, routes)
    top.keys.rate = 0.7
    top.keys.source = traffic.lookup

    cases = make_cases(tables.group_bits, tables.slot_bits)
    codes = set()
    for code, description, beats, fetch_errors in cases:
        codes.add(code)
        # a committed change of group 1023's first word just before the bad command
        value = rng.getrandbits(20)
        while value in used:
            value = rng.getrandbits(20)
        used.add(value)
        good = committed_word(top, 4, member_word(value, history.latest.slot(9)), "group 1023 first word")
        bad = bad_command(beats, code, top.versions.latest, description)
        index = (ring.prod + len(good.beats)) % ring.cmd_beats
        injected = []
        for number, response in (fetch_errors or {}).items():
            address = ring.cmd_base + BEAT_BYTES * ((index + number) % ring.cmd_beats)
            top.host.read_errors[address] = response
            injected.append(address)
        entries = await history.post([good, bad])
        await top.expect_halt(entries[-1], code, description)
        for address in injected:
            top.host.read_errors.pop(address)
        bench.check(top.irq.level == 1, f"{description}: irq low with RING_HALT pending and enabled")
        await bench.cycles(rng.randint(0, 60))
        await top.restart((index + len(beats)) % ring.cmd_beats, description)
        bench.check(top.irq.level == 0, f"{description}: irq still high after RING_HALT was cleared")

    entries = await history.post([committed_word(top, 4, member_word(0x12345, 0x23456), "after the halts"),
                                  closing_fence(top)])
    await ring.wait_done(entries[-1], 20_000)
    await bench.cycles(200)
    await top.quiesce()
    bench.check(check.between > 0, "no key saw a choice of states around a commit")
    counts = await check.check_counters()
    bench.notes.append(f"{len(cases)} malformed commands, codes {sorted(codes)}, {check.checked} results, counters "
                       f"{counts}")
    top.finish()


@cocotb.test()
async def malformed_ecmp_commands(dut):
    """Each malformed group or member command halts the ring with its code (RESERVED ahead of COUNT, COUNT ahead of
    GROUP and MEMBER), its ring index and opcode in the completion and HALT_INFO, and CMD_CONS at it; lookups of
    live groups go on and never see its effect; a committed member word posted just before it is in force when its
    error completion is written; a restart past it goes on."""
    await halting_cases(dut, "malformed_ecmp_commands", 351, bad_cases)


@cocotb.test()
async def long_malformed_commands(dut):
    """The same for member commands of 512 words and a node command of 200 words refused from their first beat:
    the block stops fetching and waits for every outstanding read burst before it writes the error completion."""
    await halting_cases(dut, "long_malformed_commands", 353, long_cases)


@cocotb.test()
async def command_field_edges(dut):
    """Legal commands at the edges of their fields take effect: a group ending at the last slot of the member
    table, an empty group based at 2^SLOT_BITS, posted member words ending at the last word, member words with bits
    63:40 set (stored as given and ignored by lookups), a last payload beat whose unused words are not zero
    (ignored), and a committed word with bits 63:40 set."""
    top = Top(dut, "command_field_edges", 352)
    bench = top.bench
    rng = top.rng
    vrf = 14
    routes = [route(vrf, IPV4, "198.51.100.0/24", group_index(1)), route(vrf, IPV4, "203.0.113.0/24",
                                                                         group_index(2)),
              route(vrf, IPV6, "2001:db8::/32", group_index(1023)), route(vrf, IPV6, "2001:db8:1::/48",
                                                                          group_index(3))]
    fib, tables = await bring_up(top, routes)
    slots = 1 << tables.slot_bits
    words = slots >> 1
    check = Check(top, tables)
    keys = Keys(top, check, fib, rng)
    seed = 0x0E0E
    await set_seed(top, seed)
    await set_window(top, WINDOW)
    versions = top.versions

    def posted(first, data, tail=()):
        versions.post_words({first + number: value for number, value in enumerate(data)})
        return raw_command(member_beats(first, data, tail=tail), versions.latest, f"posted words from {first}")

    def committed(word, data):
        version = versions.commit([], words={word: data})
        return raw_command(member_beats(word, [data], commit=True), version, f"committed word {word}")

    def group(number, base, size):
        entry = group_entry(base, size)
        version = versions.commit([], groups={number: entry})
        return raw_command(group_beats(number, entry), version, f"group {number} base {base} size {size}")

    last = [member_word(rng.getrandbits(20), rng.getrandbits(20), rng.getrandbits(24)) for _ in range(4)]
    middle = [member_word(rng.getrandbits(20), rng.getrandbits(20), rng.getrandbits(24) | 1) for _ in range(5)]
    tail = [rng.getrandbits(64) | 1 for _ in range(3)]
    word51 = member_word(rng.getrandbits(20), rng.getrandbits(20), (1 << 24) - 1)
    layout = ((1, slots - 8, 8), (1023, slots, 0), (2, 600, 10), (3, 100, 4))
    commands = [posted(words - 4, last), posted(300, middle, tail=tail)]
    commands += [group(number, base, size) for number, base, size in layout]
    commands += [committed(51, word51), closing_fence(top)]
    for number, data in enumerate(last):
        tables.words[words - 4 + number] = data
    for number, data in enumerate(middle):
        tables.words[300 + number] = data
    tables.words[51] = word51
    for number, base, size in layout:
        tables.set_group(number, base, size)
    entries = await top.ring.post(commands)
    await top.ring.wait_done(entries[-1], 20_000)

    backdoor = EcmpBackdoor(dut, top.log)
    backdoor.learn("member", words - 1, last[3])
    for word, data in [(300 + number, value) for number, value in enumerate(middle)] + \
            [(words - 4 + number, value) for number, value in enumerate(last)] + [(51, word51)]:
        bench.check(backdoor.intact("member", word, data), f"member word {word} holds "
                                                          f"{backdoor.stored('member', word):#x}, expected the "
                                                          f"codeword of {data:#x}")
    for word in range(305, 308):
        stored = backdoor.stored("member", word)
        bench.check(stored == 0, f"member word {word}, past the last word of its command, holds {stored:#x}")

    for item in routes:
        keys.random(item, 40, "field edges")
    keys.slots(routes[0], slots - 8, 8, seed, range(8), "last slots")
    keys.slots(routes[1], 600, 10, seed, range(10), "words with bits 63:40 set")
    await keys.run()
    counts = await check.check_counters()
    bench.notes.append(f"{check.checked} results, counters {counts}")
    top.finish()
