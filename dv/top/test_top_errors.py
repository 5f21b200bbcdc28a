"""Malformed commands and fetch errors halting the ring while lookups go on."""

import cocotb

from model.omodel.commands import Batch, Command, fence

from tb import defs
from tb.backdoor import Backdoor, layouts, stored_value
from tb.axil import SLVERR as AXIL_SLVERR
from tb.env import LOOKUP_EN, RING_EN, RING_RESTART, Top
from tb.hostmem import BEAT_BYTES, DECERR, SLVERR
from tb.tables import Fib, KeyStream, Planner, generate_table, plan, random_updates

OPCODE, RESERVED, LEVEL, TILE, WORD, COUNT, SLOT, ENTRY, ENGINE, BUCKET, FETCH_SLVERR, FETCH_DECERR = range(1, 13)


def target(level, tile, first, count, commit=0):
    return level | (tile << 4) | (first << 8) | ((count - 1) << 18) | (commit << 28)


def node(targets, count=None, extra=0, payload=None):
    count = len(targets) if count is None else count
    header = 0x01 | (count << 8) | extra
    for number, value in enumerate(targets):
        header |= value << (24 + 29 * number)
    words = payload if payload is not None else sum(((value >> 18) & 0x3FF) + 1 for value in targets)
    return [header] + [0x5A5A << number for number in range(words)]


def flip_beats(entries, count=None, extra=0):
    count = len(entries) if count is None else count
    beats = [0x05 | (count << 8) | extra]
    for first in range(0, len(entries), 6):
        beat = 0
        for number, (bucket, d0, d1) in enumerate(entries[first:first + 6]):
            beat |= (bucket | (d0 << 12) | (d1 << 26)) << (40 * number)
        beats.append(beat)
    return beats


def spt_entry(valid, vrf, family, length, prefix, result):
    return valid | (vrf << 1) | (family << 13) | (length << 14) | (prefix << 19) | (result << 43)


def entry_write(table, index, entry, extra=0):
    return [0x03 | (table << 8) | (index << 16) | (entry << 64) | extra]


def bad_commands(geometry, free_word, free_slot, live_tile, vrf):
    """(code, description, beats, fetch error on beat numbers) for every check the geometry can reach.

    Node targets go to a tile that no table uses, so that a write made by mistake shows there. Entry writes and
    reassigns carry contents that would change lookups if they were made: a short-prefix entry and a VRF default
    for a VRF of the table, and a move of a tile in use to another engine.
    """
    tiles, words = geometry.tiles, geometry.tile_words
    level, tile, word = free_word
    good = target(level, tile, word, 1)
    spt = spt_entry(1, vrf, 0, 1, 1 << 23, 0xBAD01)
    vdef = (1 << 20) | 0xBAD02
    vdef_index = 4096 + vrf
    live_level, live_tile, live_engine = live_tile
    moved = 0x04 | (live_level << 8) | (live_tile << 12) | (((live_engine + 1) % 4) << 16)
    reserved_flip = flip_beats([(number, 0, 0) for number in range(7)])
    reserved_flip[1] |= 1 << 250
    cases = [
        (OPCODE, "opcode 0x00", [0x00], None),
        (OPCODE, "opcode 0x0c", [0x0C | (0x1234 << 8)], None),
        (OPCODE, "opcode 0xff", [0xFF], None),
        (RESERVED, "node header bit 12", node([good], extra=1 << 12), None),
        (RESERVED, "node target field past the count", node([good], count=1, extra=good << (24 + 29)), None),
        (RESERVED, "record write bit 22", [0x02 | (free_slot << 8) | (1 << 22)], None),
        (RESERVED, "record bit 0", [0x02 | (free_slot << 8) | (1 << 64)], None),
        (RESERVED, "entry write bit 9", entry_write(0, 200, spt, 1 << 9), None),
        (RESERVED, "entry write bit 40", entry_write(0, 200, spt, 1 << 40), None),
        (RESERVED, "short-prefix entry bit 63", entry_write(0, 200, spt | (1 << 63)), None),
        (RESERVED, "VRF-default entry bit 21", entry_write(1, vdef_index, vdef | (1 << 21)), None),
        (RESERVED, "entry write bit 200", entry_write(1, vdef_index, vdef, 1 << 200), None),
        (RESERVED, "reassign bit 19", [moved | (1 << 19)], None),
        (RESERVED, "flip header bit 14", flip_beats([(1, 0, 0)], extra=1 << 14), None),
        (RESERVED, "flip payload bit 250", flip_beats([(1, 0, 0)])[:1] + [1 << 250], None),
        (RESERVED, "flip entry past the count", flip_beats([(1, 0, 0), (2, 0, 0)], count=1), None),
        (RESERVED, "fence bit 8", [0x06 | (1 << 8)], None),
        (RESERVED, "fence bit 200", [0x06 | (1 << 200)], None),
        (RESERVED, "node count 9 with header bit 12", [0x01 | (9 << 8) | (1 << 12)], None),
        (COUNT, "node count 0", [0x01], None),
        (COUNT, "node count 9", [0x01 | (9 << 8)], None),
        (COUNT, "flip count 0", [0x05], None),
        (COUNT, "flip count 33", flip_beats([(number, 0, 0) for number in range(33)]), None),
        (LEVEL, "node target level 8", node([target(8, tile, word, 1)]), None),
        (LEVEL, "reassign level 9", [0x04 | (9 << 8)], None),
        (LEVEL, "target 0 level 8 and word out of range", node([target(8, tile, 1000, 1)]), None),
        (WORD, "node first word past the tile", node([target(level, tile, words, 1)], payload=1), None),
        (WORD, "node target running past its tile", node([target(level, tile, words - 2, 3)]), None),
        (LEVEL, "target 0 word error, target 1 level error",
         node([target(level, tile, words, 1), target(9, tile, word, 1)], payload=2), None),
        (WORD, "commit target of two words past the tile", node([target(level, tile, words - 1, 2, 1)]), None),
        (COUNT, "commit target of two words", node([target(level, tile, word, 2, 1)]), None),
        (COUNT, "commit target of two words after a good target", node([good, target(level, tile, word + 2, 2, 1)]),
         None),
        (WORD, "target 0 commit of two words, target 1 word error",
         node([target(level, tile, word, 2, 1), target(level, tile, words, 1)], payload=3), None),
        (RESERVED, "node header bit 20 and target 0 level 8", node([target(8, tile, word, 1)], extra=1 << 20), None),
        (ENTRY, "short-prefix index 256", entry_write(0, 256, 0), None),
        (ENTRY, "VRF-default index 8192", entry_write(1, 8192, 0), None),
        (ENTRY, "valid short-prefix entry of length 0", entry_write(0, 250, spt_entry(1, vrf, 0, 0, 0, 5)), None),
        (ENTRY, "valid short-prefix entry of length 25",
         entry_write(0, 250, spt_entry(1, vrf, 0, 25, 1 << 23, 5)), None),
        (RESERVED, "short-prefix index 300 with entry bit 63", entry_write(0, 300, spt | (1 << 63)), None),
        (ENGINE, "reassign engine 4", [moved & ~(7 << 16) | (4 << 16)], None),
        (ENGINE, "reassign engine 7", [moved | (7 << 16)], None),
        (FETCH_SLVERR, "fence fetched with SLVERR", [0x06 | (0x77 << 64)], {0: SLVERR}),
        (FETCH_SLVERR, "short-prefix entry fetched with SLVERR", entry_write(0, 201, spt), {0: SLVERR}),
        (FETCH_DECERR, "record write fetched with DECERR", [0x02 | (free_slot << 8)], {0: DECERR}),
        (FETCH_SLVERR, "node payload beat fetched with SLVERR", node([target(level, tile, word, 2)]), {2: SLVERR}),
        (FETCH_SLVERR, "node first payload beat fetched with SLVERR", node([target(level, tile, word, 2)]),
         {1: SLVERR}),
        (FETCH_DECERR, "node second target cut by DECERR",
         node([target(level, tile, word + 4, 1), target(level, tile, word + 8, 3)]), {3: DECERR}),
        (FETCH_SLVERR, "fence with a reserved bit fetched with SLVERR", [0x06 | (1 << 8)], {0: SLVERR}),
        (FETCH_DECERR, "node header with a level error fetched with DECERR", node([target(8, tile, word, 1)]),
         {0: DECERR}),
        (FETCH_SLVERR, "flip with a reserved payload bit and SLVERR on a later beat",
         reserved_flip, {2: SLVERR}),
        (FETCH_DECERR, "flip entry past the count and DECERR on that beat",
         flip_beats([(1, 0, 0), (2, 0, 0)], count=1), {1: DECERR}),
    ]
    if tiles < 16:
        cases += [
            (TILE, "node target tile out of range", node([target(level, tiles, word, 1)]), None),
            (LEVEL, "target 0 tile error, target 1 level error",
             node([target(level, tiles, word, 1), target(8, tile, word, 1)]), None),
            (TILE, "target 0 word error, target 1 tile error",
             node([target(level, tile, words, 1), target(level, tiles, word, 1)], payload=2), None),
            (TILE, "reassign tile out of range", [0x04 | (tiles << 12)], None),
            (LEVEL, "reassign level 8 and tile out of range", [0x04 | (8 << 8) | (tiles << 12)], None),
        ]
    if geometry.records < 1 << 14:
        cases += [
            (SLOT, "record slot out of range", [0x02 | (geometry.records << 8)], None),
            (RESERVED, "record slot out of range with bit 22", [0x02 | (geometry.records << 8) | (1 << 22)], None),
        ]
    if geometry.bucket_bits < 12:
        buckets = 1 << geometry.bucket_bits
        cases += [
            (BUCKET, "flip bucket out of range", flip_beats([(buckets, 1, 2)]), None),
            (BUCKET, "flip of seven entries, the last out of range",
             flip_beats([(number, 0, 0) for number in range(6)] + [(buckets + 5, 0, 0)]), None),
            (FETCH_SLVERR, "flip bucket out of range and SLVERR on its beat", flip_beats([(buckets, 1, 2)]),
             {1: SLVERR}),
        ]
    return cases


def landed_words(code, beats, fetch_errors):
    """Words that a node command writes before a fetch error cuts it: {(level, tile, word): data}."""
    if beats[0] & 0xFF != 0x01 or code not in (FETCH_SLVERR, FETCH_DECERR):
        return {}
    cut = min(fetch_errors)
    header = beats[0]
    words = {}
    number = 1
    for index in range((header >> 8) & 0xF):
        value = (header >> (24 + 29 * index)) & ((1 << 29) - 1)
        level, tile, first, count = value & 0xF, (value >> 4) & 0xF, (value >> 8) & 0x3FF, ((value >> 18) & 0x3FF) + 1
        for offset in range(count):
            if number < cut:
                words[(level, tile, first + offset)] = beats[number]
            number += 1
    return words


def stored_forms(data):
    """A tile word as the RAM may hold it, in either codeword layout."""
    return {stored_value(data, 4, place) for place in layouts(4).values()}


def reserve_tile(fib):
    """An unclaimed tile, kept from the builder, for node targets that must never be written."""
    memory = fib.memory
    for level in range(7, -1, -1):
        for tile in range(fib.geometry.tiles - 1, -1, -1):
            if not memory.claimed[level][tile]:
                memory.claimed[level][tile] = True
                memory.used[level][tile][:] = b"\x01" * fib.geometry.tile_words
                return level, tile
    raise AssertionError("no unclaimed tile to reserve")


def live_tile_of(fib):
    for level in range(8):
        for tile in range(fib.geometry.tiles):
            if fib.memory.claimed[level][tile] and fib.memory.used[level][tile].count(1):
                return level, tile, fib.memory.engine[level][tile]
    raise AssertionError("no tile in use")


@cocotb.test()
async def malformed_commands(dut):
    """Each malformed command halts the ring with its code and index; a restart skips it."""
    top = Top(dut, "malformed_commands", 12)
    bench = top.bench
    csr = top.csr
    ring = top.ring
    await top.start()
    routes = generate_table(ipv6=300, ipv4=120, vrfs=2, seed=top.seed)
    # two tiles per level leave room for two engines only at the place-and-route geometry
    groups = 4 if top.geometry.tiles >= 4 else 2
    fib = Fib(routes, top.geometry, seed=top.seed, groups=groups)
    await top.configure(shape=(fib.shape.width[0], fib.shape.width[1]),
                        int_enable=1 << defs.OM_INT_RING_HALT)
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    await top.load(fib, routes)
    planner = Planner(fib)
    stream = KeyStream(top.rng, routes)
    top.keys.rate = 0.6
    top.keys.source = stream.lookup

    # CMD_CONS is not writable while the ring runs, and a restart then does nothing
    await csr.write(defs.OM_REG_CMD_CONS, 0, expect=AXIL_SLVERR)
    await csr.write(defs.OM_REG_CTRL, LOOKUP_EN | RING_EN | RING_RESTART)
    updates = random_updates(top.versions.lpm, top.rng, 3, routes)
    await ring.run_batches(plan(planner, top.versions, updates))

    free_slot = next(slot for slot in range(fib.geometry.records) if not fib.directory.busy(slot))
    reserved = reserve_tile(fib)
    backdoor = Backdoor(dut, top.log)
    untouched = backdoor.tiles[reserved]
    cases = bad_commands(top.geometry, reserved + (9,), free_slot, live_tile_of(fib), min(item.vrf for item in routes))
    seen = set()
    for code, description, beats, fetch_errors in cases:
        seen.add(code)
        updates = random_updates(top.versions.lpm, top.rng, 2, routes)
        batches = plan(planner, top.versions, updates)
        stream.add_focus([item for _, item in updates])
        bad = Command(beats[0] & 0xFF, beats, False, top.versions.latest, description)
        bad.expect = code
        commands = [command for batch in batches for command in batch.commands] + [bad]
        index = (ring.prod + sum(len(command.beats) for command in commands[:-1])) % ring.cmd_beats
        injected = []
        for number, response in (fetch_errors or {}).items():
            address = ring.cmd_base + BEAT_BYTES * ((index + number) % ring.cmd_beats)
            top.host.read_errors[address] = response
            injected.append(address)
        entries = await ring.post(commands)
        await top.expect_halt(entries[-1], code, description)
        for address in injected:
            top.host.read_errors.pop(address)
        bench.check(top.irq.level == 1, f"{description}: irq low with RING_HALT pending and enabled")
        await bench.cycles(top.rng.randint(0, 60))
        await top.restart((index + len(beats)) % ring.cmd_beats, description)
        bench.check(top.irq.level == 0, f"{description}: irq still high after RING_HALT was cleared")
        if beats[0] & 0xFF == 0x01:
            # a fence after the restart waits for every earlier posted write, so the tile holds all that landed
            await ring.run_batches([Batch([fence(top.rng.getrandbits(64), top.versions.latest)])])
            landed = landed_words(code, beats, fetch_errors)
            expected = {word: data for (_, _, word), data in landed.items()}
            written = []
            for word in range(len(untouched)):
                stored = untouched[word].value.to_unsigned()
                if word in expected:
                    bench.check(stored in stored_forms(expected[word]),
                                f"{description}: word {word} of level {reserved[0]} tile {reserved[1]}, written "
                                f"before the fetch error cut the command, holds {stored:#x}")
                elif stored:
                    written.append(word)
            if written:
                bench.error(f"{description}: words {written} of level {reserved[0]} tile {reserved[1]} were "
                            "written by a command that failed its checks or after the beat that cut it")
            if written or expected:
                await bench.writable()
                for word in written + list(expected):
                    untouched[word].value = 0

    updates = random_updates(top.versions.lpm, top.rng, 4, routes)
    stream.add_focus([item for _, item in updates])
    await ring.run_batches(plan(planner, top.versions, updates))
    await bench.cycles(200)
    await top.quiesce()
    bench.notes.append(f"{len(cases)} malformed commands, codes {sorted(seen)}; STATUS.RING_HALTED read as 1 "
                       f"{min(top.halt_delays)} to {max(top.halt_delays)} cycles after the error completion was "
                       "written")
    await top.report_errors()
    top.finish()


POISON = {(2, 0, 0)}
KINDS = ("corrected", "uncorrectable", "format", "map fault")


def bin_keys(fib, item, rng, count):
    width = 32 if item.family == 0 else 128
    host = width - fib.shape.width[item.family]
    return [(item.vrf, item.family, (item.bits << host) | rng.getrandbits(host)) for _ in range(count)]


@cocotb.test()
async def ecc_errors(dut):
    """Uncorrectable errors in a record, a node word and a continuation word give poisoned misses and log
    entries; correctable ones give the right answer."""
    from tb.backdoor import Backdoor, syndrome_of_bit
    from model.omodel import image

    top = Top(dut, "ecc_errors", 41)
    bench = top.bench
    csr = top.csr
    rng = top.rng
    await top.start()
    routes = generate_table(ipv6=2500, ipv4=800, vrfs=2, seed=top.seed)
    fib = Fib(routes, top.geometry, seed=top.seed)
    await top.configure(shape=(fib.shape.width[0], fib.shape.width[1]),
                        int_enable=(1 << defs.OM_INT_ECC_CORRECTED) | (1 << defs.OM_INT_ECC_UNCORRECTABLE))
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    await top.load(fib, routes)
    backdoor = Backdoor(dut, top.log)
    bench.check(len(backdoor.tiles) == 8 * top.geometry.tiles and backdoor.record_banks,
                f"found {len(backdoor.tiles)} tile RAMs and {len(backdoor.record_banks)} record banks")

    # bins for each fault
    bins = sorted(fib.bins.values(), key=lambda item: item.slot)
    rng.shuffle(bins)
    word_roots = [(item, engine, root) for item in bins for engine, root in enumerate(item.roots)
                  if root is not None and root[2] == 1]
    chained = [(item, engine, root) for item, engine, root in word_roots
               if root[0] == image.ROOT_LEAF and item.trees[engine].chain]
    used = set()

    def pick(candidates):
        for candidate in candidates:
            if candidate[0].slot not in used:
                used.add(candidate[0].slot)
                return candidate
        return None

    node_ue = pick(word_roots)
    node_ce = pick(word_roots)
    continuation_ue = pick(chained)
    record_ue = pick([(item,) for item in bins])[0]
    record_ce = pick([(item,) for item in bins])[0]
    bench.check(continuation_ue is not None, "no root leaf with a continuation word in this table")

    await bench.writable()

    def word_of(level, pointer):
        tile, word = image.pointer_fields(pointer)
        return level, tile, word, fib.words[(level, pointer)]

    faults = []
    item, engine, root = node_ue
    level, tile, word, data = word_of(root[1], root[4])
    backdoor.flip_word(level, tile, word, data, [(1, 5), (1, 40)])
    faults.append(("uncorrectable in a root word", item, POISON, level, root[4], 1))
    item, engine, root = node_ce
    level, tile, word, data = word_of(root[1], root[4])
    backdoor.flip_word(level, tile, word, data, [(2, 0)])
    faults.append(("correctable in a root word", item, None, level, root[4], 0))
    if continuation_ue is not None:
        item, engine, root = continuation_ue
        pointer = item.trees[engine].chain[0]
        level, tile, word, data = word_of(root[1] + 1, pointer)
        backdoor.flip_word(level, tile, word, data, [(3, 63), (3, 64)])
        faults.append(("uncorrectable in a continuation word", item, POISON, level, pointer, 1))
    bank, address = backdoor.flip_record(fib.record_image(record_ue), [(0, 7), (0, 9)])
    faults.append(("uncorrectable in a bin record", record_ue, POISON, 8, record_ue.slot, 1))
    backdoor.flip_record(fib.record_image(record_ce), [(0, 0)])
    faults.append(("correctable in a bin record", record_ce, None, 8, record_ce.slot, 0))

    # one fault at a time: its results and its log entry
    top.keys.rate = 0.7
    corrected = 0
    for description, item, expect, ram, address, kind in faults:
        count = 1 if kind == 1 else 4
        top.keys.offer(top.lookups(bin_keys(fib, item, rng, count), expect))
        await top.drain()
        entries = await top.error_log()
        matching = [entry for entry in entries if entry[:3] == (ram, address, kind)]
        bench.check(len(matching) == 1 and len(entries) == 1,
                    f"{description}: error log {entries}, expected one entry for RAM {ram} address {address:#x} "
                    f"{KINDS[kind]}")
        if matching:
            entry = matching[0]
            bench.check(entry[3] == 0, f"{description}: logged as a scrub error")
            if kind == 0:
                codeword = 2 if ram < 8 else 0
                bench.check(entry[4:] == (syndrome_of_bit(0), codeword),
                            f"{description}: syndrome {entry[4]:#04x} codeword {entry[5]}, expected "
                            f"{syndrome_of_bit(0):#04x} and {codeword}")
        corrected += kind == 0

    # every fault together, with lookups elsewhere checked against the brute force
    keys = []
    for description, item, expect, ram, address, kind in faults:
        keys += top.lookups(bin_keys(fib, item, rng, 40), expect)
    keys += top.lookups(sample_keys_away(routes, rng, 400, {item.slot for _, item, *_ in faults}, fib))
    rng.shuffle(keys)
    top.keys.offer(keys)
    await top.drain()
    errlog = await csr.read(defs.OM_REG_ERRLOG_STATUS)
    causes = await csr.read(defs.OM_REG_INT_STATUS)
    pending = await csr.read(defs.OM_REG_UELOG_PENDING)
    bench.check(errlog >> 16 & 0xFF, f"ERRLOG_STATUS {errlog:#x} shows no overflow after 120 uncorrectable reads")
    for bit in (defs.OM_INT_ECC_CORRECTED, defs.OM_INT_ECC_UNCORRECTABLE, defs.OM_INT_LOG_OVERFLOW):
        bench.check(causes >> bit & 1, f"INT_STATUS {causes:#x} lacks cause {bit}")
    bench.check(top.irq.level == 1, "irq low with ECC causes pending and enabled")
    for description, item, expect, ram, address, kind in faults:
        if kind != 1:
            continue
        bench.check(pending >> ram & 1, f"{description}: UELOG_PENDING {pending:#x} lacks RAM {ram}")
        held = await csr.read(defs.OM_REG_UELOG_BASE + 4 * ram)
        bench.check(held & 0xFFFFF == address, f"{description}: UELOG_ADDR {held:#x}, expected {address:#x}")
    counted = await top.counter(defs.OM_CNT_UNCORRECTABLE)
    fixed = await top.counter(defs.OM_CNT_CORRECTED)
    poisoned = await top.counter(defs.OM_CNT_POISONED)
    bench.check(poisoned == top.scoreboard.statuses[2], f"poisoned counter {poisoned}, "
                f"{top.scoreboard.statuses[2]} poisoned results seen")
    bench.check(counted > 0 and fixed > 0, f"uncorrectable counter {counted}, corrected counter {fixed}")
    bench.notes.append(f"faults: {[fault[0] for fault in faults]}; counters uncorrectable {counted} "
                       f"corrected {fixed} poisoned {poisoned}; syndrome of data bit 0 is "
                       f"{syndrome_of_bit(0):#04x}")
    top.finish()


def sample_keys_away(routes, rng, count, slots, fib):
    """Keys of the table that fall in none of the damaged bins."""
    from tb.tables import sample_keys
    from model.omodel.hashing import hash_key
    keys = []
    while len(keys) < count:
        vrf, family, address = sample_keys(routes, rng, 1)[0]
        width = fib.shape.width[family]
        bits = address >> ((32 if family == 0 else 128) - width)
        item = fib.bins.get(hash_key(vrf, family, bits))
        if item is not None and item.slot in slots:
            continue
        keys.append((vrf, family, address))
    return keys
