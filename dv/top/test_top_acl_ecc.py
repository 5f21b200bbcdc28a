"""Uncorrectable and correctable words in the ACL root table, the ACL levels and the rule RAM, met by lookups and
by the scrubbers: the classification is poisoned or corrected, the route answer stays right, and the error log,
the held addresses and the counters name the ACL RAMs."""

import cocotb

from model.omodel.acl import AclKey
from model.omodel.aclgen import generate_acl

from tb import defs
from tb.acl import RAM_LEVEL0, RAM_ROOT, RAM_RULES, AclBackdoor, fmt
from tb.env import Top
from tb.tables import IPV4, IPV6

from acl_helpers import Hand, bring_up, chain_list, keys_for, lookups, run, small_routes, vrfs_of

CORRECTED = 0
UNCORRECTABLE = 1


def ram_of(place):
    kind = place[0]
    if kind == "root":
        return RAM_ROOT, place[1]
    if kind == "word":
        return RAM_LEVEL0 + place[1], place[2]
    return RAM_RULES, place[1] * 16 + place[2]


def data_of(memory, place):
    if place[0] == "root":
        return memory.roots.get(place[1], 0)
    if place[0] == "word":
        return memory.words.get(place[1:], 0)
    return memory.rows.get(place[1:], 0)


def reads(memory, number, key, place):
    """Whether the walk of a key reads a place (from the image that the test wrote)."""
    if place[0] == "root":
        return place[1] == fmt.root_index(key.family, number)
    walk = fmt.walk(memory, number, key)
    if place[0] == "word":
        if place[1] not in walk.levels:
            return False
        return walk_words(memory, number, key).get(place[1]) == place[2]
    block = walk.block
    return (block is not None and not walk.poison and block.row == place[1]
            and block.bank <= place[2] < block.bank + block.count)


def walk_words(memory, number, key):
    """{level: word} that a walk reads."""
    root = fmt.decode_root(memory.roots.get(fmt.root_index(key.family, number), 0))
    ref, level = root.ref, root.start
    values = fmt.key_values(key)
    out = {}
    while ref >> 10:
        word = ref & fmt.WORD_MASK
        out[level] = word
        data = memory.words.get((level, word), 0)
        if ref >> 13:
            break
        ref = fmt.node_reference(data, fmt.child_of(data, values))
        level += 1
    return out


def chain_acls(top, rng, numbers, family=IPV4, nodes=7, start=0, bank=14):
    hand = Hand(top)
    lists = {}
    for number in numbers:
        acl = chain_list(family, nodes, rng)
        hand.chain((number, family), acl, nodes, start, bank=bank)
        lists[(number, family)] = acl
    return hand, lists


async def set_up(top, rng, scrub=0):
    routes = small_routes(top)
    await bring_up(top, routes, int_enable=(1 << defs.OM_INT_ECC_UNCORRECTABLE) | (1 << defs.OM_INT_ECC_CORRECTED),
                   scrub=scrub)
    hand, lists = chain_acls(top, rng, (1, 2, 5, 6))
    await run(top, hand.commands(top), "chains")
    built = {(3, IPV4): generate_acl("acl", IPV4, 40, top.seed), (4, IPV6): generate_acl("ipc", IPV6, 30, top.seed)}
    await run(top, top.acl.load(built), "built ACLs")
    lists.update(built)
    return routes, lists


def keys_reading(top, lists, place, rng, count):
    """Keys of the ACLs whose walk reads a place, and (number, key) pairs."""
    memory = top.acl.memory
    found = []
    for (number, family), acl in lists.items():
        for key in keys_for(acl, rng, 40):
            if reads(memory, number, key, place):
                found.append((number, key))
    rng.shuffle(found)
    return found[:count]


async def one_by_one(top, vrfs, pairs):
    for number, key in pairs:
        top.keys.offer(lookups(top, vrfs, number, [key]))
        await top.drain()
        await top.bench.cycles(20)


@cocotb.test()
async def lookup_errors(dut):
    """Uncorrectable codewords in a root entry, a node word, a leaf word at level 7 and a rule row in the last
    bank, and a correctable one in a rule row: each key whose walk reads a damaged word is poisoned and logs it
    under its ACL RAM and address (uncorrectable, from a lookup, with its codeword), the held address of each RAM
    is its first one, the route answers and the other keys stay right, and the corrected row answers."""
    top = Top(dut, "lookup_errors", 421)
    bench = top.bench
    rng = top.rng
    routes, lists = await set_up(top, rng)
    vrfs = vrfs_of(routes)
    memory = top.acl.memory
    book = top.versions.acls

    # one damaged place on each chain's path, so that no walk meets two of them
    root = fmt.root_index(IPV4, 1)
    deep = AclKey(IPV4, 0, 0xFFFFFFFF, 6, 0, 0)
    node = (3, walk_words(memory, 2, deep)[3])
    leaf = (7, walk_words(memory, 5, deep)[7])
    block = fmt.walk(memory, 6, deep).block
    # (place, codeword, flipped bits): two bits of one codeword each
    places = [("root", root, 0, [(0, 3), (0, 40)]),
              ("word", node[0], node[1], 2, [(2, 7), (2, 70)]),
              ("word", leaf[0], leaf[1], 3, [(3, 1), (3, 64)]),
              ("row", block.row, 15, 5, [(5, 2), (5, 30)])]
    backdoor = AclBackdoor(dut, top.log)
    bench.check(backdoor.arrays, "no RAM wrapper found inside the ACL unit")
    await bench.writable()
    damaged = []
    for *place, codeword, bits in places:
        place = tuple(place)
        name = backdoor.flip(place, data_of(memory, place), bits)
        top.log.info(f"{place} is stored in {name}")
        damaged.append((place, codeword))
        book.damaged.add(place)
        top.scoreboard.cover.damage_acl(place)
    book.image = memory
    corrected_row = sorted(place for place in memory.rows if place[0] in top.acl.placed[(3, IPV4)].rows)[0]
    backdoor.flip(("row",) + corrected_row, memory.rows[corrected_row], [(1, 9)])

    # one key per damaged word, then the log and the held addresses
    for place, codeword in damaged:
        pairs = keys_reading(top, lists, place, rng, 1)
        bench.check(pairs, f"no key of the test reads {place}")
        await one_by_one(top, vrfs, pairs)
        entries = await top.error_log(limit=8)
        ram, address = ram_of(place)
        wanted = [entry for entry in entries if entry[:4] == (ram, address, UNCORRECTABLE, 0)]
        bench.check(len(wanted) == 1 and len(entries) == 1,
                    f"{place}: log {entries}, one uncorrectable lookup entry of RAM {ram} address {address:#x} "
                    "expected")
        if wanted:
            bench.check(wanted[0][5] == codeword and wanted[0][4], f"{place}: codeword {wanted[0][5]} syndrome "
                                                                   f"{wanted[0][4]:#x}, codeword {codeword} flipped")
    pending = await top.csr.read(defs.OM_REG_UELOG_PENDING)
    for place, _ in damaged:
        ram, address = ram_of(place)
        bench.check(pending >> ram & 1, f"UELOG_PENDING {pending:#x} without RAM {ram}")
        held = await top.csr.read(defs.OM_REG_UELOG_BASE + 4 * ram)
        bench.check(held & 0xFFFFF == address, f"UELOG_ADDR {ram} holds {held:#x}, first uncorrectable {address:#x}")
    causes = await top.csr.read(defs.OM_REG_INT_STATUS)
    bench.check(causes >> defs.OM_INT_ECC_UNCORRECTABLE & 1, f"INT_STATUS {causes:#x} without ECC_UNCORRECTABLE")

    # the corrected row answers right and logs once as corrected
    pairs = keys_reading(top, lists, ("row",) + corrected_row, rng, 3)
    bench.check(pairs, f"no key of the test reads row {corrected_row}")
    await one_by_one(top, vrfs, pairs)
    entries = await top.error_log(limit=8)
    ram, address = ram_of(("row",) + corrected_row)
    bench.check([entry[:4] for entry in entries] == [(ram, address, CORRECTED, 0)],
                f"corrected row {corrected_row}: log {entries}")

    # every ACL under full-rate keys, with uRPF beside
    before = await top.counter(defs.OM_CNT_UNCORRECTABLE)
    keys = []
    for (number, family), acl in lists.items():
        keys += lookups(top, vrfs, number, keys_for(acl, rng, 25), urpf_share=0.3)
    rng.shuffle(keys)
    top.keys.rate = 1.0
    top.keys.offer(keys)
    await top.drain()
    after = await top.counter(defs.OM_CNT_UNCORRECTABLE)
    poisoned = top.scoreboard.acl_statuses[3]
    bench.check(after > before, f"uncorrectable counter stayed at {before} with {poisoned} poisoned answers")
    await top.error_log(limit=64)
    await top.check_counters()
    bench.check(poisoned >= len(damaged), f"only {poisoned} poisoned classifications")
    top.finish()


@cocotb.test()
async def scrub_every_ram(dut):
    """A correctable codeword in the root table, in a word of every ACL level and in rule rows of the first and
    last banks, and an uncorrectable one in a rule row, none of them read by lookups: the scrubbers log each with
    the scrub source, write the correctable ones back and leave the uncorrectable one, and keys then answer from
    the repaired words."""
    top = Top(dut, "scrub_every_ram", 422)
    bench = top.bench
    rng = top.rng
    routes, lists = await set_up(top, rng, scrub=1)
    vrfs = vrfs_of(routes)
    memory = top.acl.memory
    book = top.versions.acls

    chain_words = walk_words(memory, 1, AclKey(IPV4, 0, 0xFFFFFFFF, 6, 0, 0))
    block = fmt.walk(memory, 1, AclKey(IPV4, 0, 0xFFFFFFFF, 6, 0, 0)).block
    first_bank = min(place for place in memory.rows if place[1] == 0)
    places = [("root", fmt.root_index(IPV4, 1), [(0, 5)])]
    places += [("word", level, word, [(level % 4, 11 + level)]) for level, word in sorted(chain_words.items())]
    places += [("row",) + first_bank + ([(0, 17)],), ("row", block.row, 15, [(5, 60)])]
    bad_row = ("row", block.row, 14)
    backdoor = AclBackdoor(dut, top.log)
    passes = await top.counter(defs.OM_CNT_SCRUB_PASSES)
    await bench.writable()
    for *place, bits in places:
        backdoor.flip(tuple(place), data_of(memory, tuple(place)), bits)
    backdoor.flip(bad_row, data_of(memory, bad_row), [(2, 3), (2, 4)])
    book.damaged.add(bad_row)
    book.image = memory
    top.scoreboard.cover.damage_acl(bad_row)

    # the rule RAM's pass is the longest: 16 banks of rows, a read at most every 3 cycles
    expected = {ram_of(tuple(place[:-1])) for place in places}
    found = set()
    uncorrectable = False
    start = bench.edge
    limit = 3 * 16 * top.acl.geometry.rows * 2 + 4000
    while bench.edge - start < limit and not (expected <= found and uncorrectable):
        for ram, address, kind, scrub, _, _ in await top.error_log(limit=16):
            bench.check(scrub == 1, f"RAM {ram} address {address:#x}: an entry from a lookup, none expected")
            if kind == CORRECTED:
                found.add((ram, address))
            elif (ram, address) == ram_of(bad_row) and kind == UNCORRECTABLE:
                uncorrectable = True
            else:
                bench.error(f"unexpected log entry RAM {ram} address {address:#x} kind {kind}")
        await bench.cycles(500)
    bench.check(expected <= found, f"scrubbers logged {sorted(found)}, missing {sorted(expected - found)} after "
                                   f"{bench.edge - start} cycles")
    bench.check(uncorrectable, f"the uncorrectable rule row {bad_row} was not logged by its scrubber")
    await bench.cycles(200)
    for *place, _ in places:
        place = tuple(place)
        bench.check(backdoor.intact(place, data_of(memory, place)), f"{place} was not written back corrected")
    bench.check(not backdoor.intact(bad_row, data_of(memory, bad_row)), f"{bad_row} was rewritten")
    done = await top.counter(defs.OM_CNT_SCRUB_PASSES)
    bench.check(done - passes >= 10, f"scrub passes went from {passes} to {done}, 10 ACL scrubbers at least")

    keys = []
    for (number, family), acl in lists.items():
        keys += lookups(top, vrfs, number, keys_for(acl, rng, 20), urpf_share=0.2)
    rng.shuffle(keys)
    top.keys.rate = 1.0
    top.keys.offer(keys)
    await top.drain()
    await top.error_log(limit=64)
    await top.check_counters()
    top.finish()
