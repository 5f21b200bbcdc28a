"""Keys with uRPF: source answers from every resolution path, verdicts, the discard range, source walk errors and
keys with and without uRPF back to back."""

import cocotb

from model.omodel import image, urpf
from model.omodel.hashing import hash_key

from tb import defs
from tb.backdoor import Backdoor
from tb.env import LOOKUP_EN, RING_EN, Top
from tb.stream import Lookup
from tb.tables import (FAMILY_WIDTH, IPV4, IPV6, Fib, KeyStream, Planner, generate_table, keys_in, plan,
                       random_keys, random_updates, route, sample_keys)

POISON = {(2, 0, 0)}
RESULT_TOP = (1 << 20) - 1


async def bring_up(top, routes, int_enable=0, **fib_options):
    await top.start()
    fib = Fib(routes, top.geometry, seed=top.seed, **fib_options)
    await top.configure(shape=(fib.shape.width[0], fib.shape.width[1]), int_enable=int_enable)
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    await top.load(fib, routes)
    return fib


def bin_of(fib, vrf, family, address):
    width = fib.shape.width[family]
    return fib.bins.get(hash_key(vrf, family, address >> (FAMILY_WIDTH[family] - width)))


def bin_keys(fib, item, rng, count):
    host = FAMILY_WIDTH[item.family] - fib.shape.width[item.family]
    return [(item.vrf, item.family, (item.bits << host) | rng.getrandbits(host)) for _ in range(count)]


def paired(keys, sources, rng, allow=None):
    """uRPF keys: each key with a source drawn from sources of its own VRF and family."""
    pools = {}
    for vrf, family, address in sources:
        pools.setdefault((vrf, family), []).append(address)
    out = []
    for key in keys:
        pool = pools.get(key[:2])
        source = pool[rng.randrange(len(pool))] if pool else rng.getrandbits(FAMILY_WIDTH[key[1]])
        out.append(key + (source, rng.random() < 0.5 if allow is None else allow))
    return out


async def look_up(top, keys, rate=1.0, rounds=1):
    rng = top.rng
    top.keys.rate = rate
    for _ in range(rounds):
        batch = list(keys)
        rng.shuffle(batch)
        top.keys.offer(top.lookups(batch))
    await top.drain()


def check_reasons(top, names, what):
    reasons = top.scoreboard.reasons
    missing = [name for name in names if not reasons[name]]
    top.bench.check(not missing, f"{what}: no checked source answer met the rule(s) {missing}; {reasons}")


async def check_discard_registers(top, low, high, what):
    got = (await top.csr.read(defs.OM_REG_URPF_DISCARD_LO), await top.csr.read(defs.OM_REG_URPF_DISCARD_HI))
    top.bench.check(got == (low, high), f"{what}: URPF_DISCARD_LO, HI read {got[0]:#x}, {got[1]:#x}, expected "
                                        f"{low:#x}, {high:#x}")


@cocotb.test()
async def source_walk_error(dut):
    """An uncorrectable root word read only by source walks: the verdict is unknown, the destination answer is
    intact, and each poisoned half is logged and counted; a poisoned destination leaves the verdict to the source."""
    top = Top(dut, "source_walk_error", 81)
    bench = top.bench
    rng = top.rng
    routes = generate_table(ipv6=2000, ipv4=700, vrfs=2, seed=top.seed)
    fib = await bring_up(top, routes, int_enable=1 << defs.OM_INT_ECC_UNCORRECTABLE)
    backdoor = Backdoor(dut, top.log)

    bins = sorted(fib.bins.values(), key=lambda item: item.slot)
    rng.shuffle(bins)
    damaged = next((item, engine, root) for item in bins for engine, root in enumerate(item.roots)
                   if root is not None and root[2] == 1)
    item, engine, root = damaged
    level, pointer = root[1], root[4]
    tile, word = image.pointer_fields(pointer)
    await bench.writable()
    backdoor.flip_word(level, tile, word, fib.words[(level, pointer)], [(0, 3), (0, 17)])
    top.scoreboard.cover.damage_word(level, tile, word)
    bench.notes.append(f"uncorrectable root word of engine {engine} at level {level} pointer {pointer:#x}, bin "
                       f"vrf {item.vrf} family {item.family}")

    inside = bin_keys(fib, item, rng, 200)
    same = [key for key in sample_keys([entry for entry in routes
                                        if (entry.vrf, entry.family) == (item.vrf, item.family)], rng, 600)
            if bin_of(fib, *key) is not item]
    elsewhere = [key for key in sample_keys(routes, rng, 400) if bin_of(fib, *key) is not item]

    # one key whose source alone reads the damaged word
    first = same[0]
    top.keys.rate = 1.0
    top.keys.offer([Lookup(*first, source=inside[0][2], allow_default=True, source_expect=POISON)])
    await top.drain()
    entries = await top.error_log()
    expected = (level, pointer, 1, 0)
    bench.check([entry[:4] for entry in entries] == [expected],
                f"error log {entries} after one poisoned source walk, expected one entry for RAM {level} "
                f"address {pointer:#x}, uncorrectable, from a lookup")
    bench.check(top.scoreboard.verdicts[urpf.UNKNOWN] == 1, f"verdicts {top.scoreboard.verdicts} after the first key")

    # poisoned sources, poisoned destinations, both, neither, and keys without uRPF, back to back
    lookups = []
    for number in range(60):
        key = same[1 + number % (len(same) - 1)]
        lookups.append(Lookup(*key, source=inside[number][2], allow_default=rng.random() < 0.5,
                              source_expect=POISON))
    for number in range(30):
        key = inside[60 + number]
        source = same[rng.randrange(len(same))][2]
        lookups.append(Lookup(*key, expect=POISON, source=source, allow_default=rng.random() < 0.5))
    for number in range(30):
        key = inside[90 + number]
        lookups.append(Lookup(*key, expect=POISON, source=inside[120 + number][2], allow_default=True,
                              source_expect=POISON))
    for key in inside[150:180]:
        lookups.append(Lookup(*key, expect=POISON))
    for key in paired(elsewhere[:150], elsewhere, rng):
        lookups.append(Lookup(*key[:3], source=key[3], allow_default=key[4]))
    lookups += [Lookup(*key) for key in elsewhere[150:300]]
    rng.shuffle(lookups)
    poisoned_halves = 1 + 60 + 30 + 2 * 30 + 30
    uncorrectable_before = await top.counter(defs.OM_CNT_UNCORRECTABLE)
    bench.check(uncorrectable_before == 1, f"uncorrectable counter {uncorrectable_before} after one poisoned walk")
    top.keys.rate = 0.9
    top.keys.offer(lookups)
    await top.drain()
    await bench.cycles(10)

    entries = await top.error_log(limit=64)
    others = [entry for entry in entries if entry[:4] != expected]
    bench.check(entries and not others, f"error log entries other than the damaged word: {others[:4]}")
    uncorrectable = await top.counter(defs.OM_CNT_UNCORRECTABLE)
    bench.check(uncorrectable == poisoned_halves,
                f"uncorrectable counter {uncorrectable}, {poisoned_halves} lookup halves read the damaged word")
    pending = await top.csr.read(defs.OM_REG_UELOG_PENDING)
    held = await top.csr.read(defs.OM_REG_UELOG_BASE + 4 * level)
    bench.check(pending >> level & 1 and held & 0xFFFFF == pointer,
                f"UELOG_PENDING {pending:#x}, UELOG_ADDR {held:#x}, expected RAM {level} address {pointer:#x}")
    bench.check(top.irq.level == 1, "irq low with ECC_UNCORRECTABLE pending and enabled")
    scoreboard = top.scoreboard
    bench.check(scoreboard.verdicts[urpf.UNKNOWN] == 1 + 60 + 30,
                f"{scoreboard.verdicts[urpf.UNKNOWN]} unknown verdicts, 91 keys had a poisoned source")
    await top.check_counters()
    bench.notes.append(f"{poisoned_halves} poisoned halves, uncorrectable counter {uncorrectable}, "
                       f"{len(entries)} error log entries read after the burst")
    top.finish()


@cocotb.test()
async def source_short_prefix(dut):
    """Sources that hit no bin answered by the short-prefix table, and the short-prefix counter, which counts
    destination answers only."""
    top = Top(dut, "source_short_prefix", 82)
    bench = top.bench
    rng = top.rng
    cover6 = route(3, IPV6, "2400:c000::/20", 0x20)
    cover4 = route(3, IPV4, "10.16.0.0/12", 0x12)
    routes = [cover6, cover4,
              route(3, IPV6, "2400:cc00::/32", 0x32), route(3, IPV6, "2400:cc00:1234::/48", 0x48),
              route(3, IPV6, "2400:ce00::/31", 0x31), route(3, IPV6, "2400:cf00::/24", 0x24),
              route(3, IPV4, "10.17.1.0/24", 0x124), route(3, IPV4, "10.20.0.0/16", 0x116),
              route(3, IPV4, "10.20.128.0/17", 0x117), route(3, IPV4, "0.0.0.0/0", 0x99),
              route(5, IPV6, "2400:c000::/20", 0x520), route(5, IPV6, "2400:c100::/32", 0x532)]
    fib = await bring_up(top, routes)

    candidates = keys_in(cover6, rng, 600) + keys_in(cover4, rng, 600) + keys_in(routes[10], rng, 200)
    candidates += random_keys(rng, 200, [3, 5])
    for item in routes:
        candidates += keys_in(item, rng, 30)
    latest = top.versions.latest
    short = [key for key in candidates if bin_of(fib, *key) is None and top.versions.answer(*key, latest)[1] > 0]
    binned = [key for key in candidates if bin_of(fib, *key) is not None]
    other = [key for key in candidates if bin_of(fib, *key) is None and top.versions.answer(*key, latest)[1] == 0]
    bench.check(len(short) > 200 and len(binned) > 100 and other,
                f"{len(short)} keys answered by the short-prefix table, {len(binned)} in bins, {len(other)} others")

    # destinations in bins, sources from the short-prefix table: no short-prefix answer is counted
    before = await top.counter(defs.OM_CNT_SPT_ANSWERS)
    bench.check(before == 0, f"short-prefix counter {before} before any lookup")
    await look_up(top, paired(binned, short, rng), 1.0)
    counted = await top.counter(defs.OM_CNT_SPT_ANSWERS)
    bench.check(counted == 0, f"short-prefix counter {counted} after keys whose source halves alone were answered "
                              "by the short-prefix table")
    check_reasons(top, ["pass"], "sources answered by the short-prefix table")

    # destinations from the short-prefix table, sources from everywhere, with keys without uRPF between
    keys = paired(short, short + binned + other, rng) + other + binned[:100]
    await look_up(top, keys, 0.8)
    counted = await top.counter(defs.OM_CNT_SPT_ANSWERS)
    bench.check(counted == len(short), f"short-prefix counter {counted}, {len(short)} destinations answered by the "
                                       "short-prefix table")
    check_reasons(top, ["pass", "pass on default allowed", "fail by default not allowed", "fail by miss"],
                  "sources of every kind")
    await top.check_counters()
    bench.notes.append(f"{len(short)} keys answered by the short-prefix table, {len(binned)} in bins, "
                       f"{len(other)} by the VRF default or missed")
    top.finish()


@cocotb.test()
async def default_only_sources(dut):
    """A /0-only table: sources pass only on ALLOW_DEFAULT, fail in VRFs without a default, and fail on a default
    whose index is in the discard range."""
    top = Top(dut, "default_only_sources", 83)
    bench = top.bench
    rng = top.rng
    routes = [route(7, IPV6, "::/0", 0x12345), route(7, IPV4, "0.0.0.0/0", 0xABCDE),
              route(900, IPV4, "0.0.0.0/0", 1)]
    fib = await bring_up(top, routes)
    bench.check(not fib.bins, f"the builder made {len(fib.bins)} bins for a /0-only table")
    keys = random_keys(rng, 600, [7, 900, 8, 0])
    sources = random_keys(rng, 600, [7, 900, 8, 0])

    await look_up(top, paired(keys[:400], sources, rng) + keys[400:], 1.0)
    check_reasons(top, ["pass on default allowed", "fail by default not allowed", "fail by miss"], "empty range")
    bench.check(not top.scoreboard.reasons["pass"], "a source passed on a route longer than /0 in a /0-only table")

    await top.set_discard(0xABCDE, 0xABCDE)
    await check_discard_registers(top, 0xABCDE, 0xABCDE, "one-index range")
    await look_up(top, paired(keys[:400], sources, rng, allow=True), 0.7)
    check_reasons(top, ["fail by discard range"], "the IPv4 default of VRF 7 in the range")
    await top.check_counters()
    top.finish()


def blackhole_routes(vrf, low, high):
    """Routes whose indices lie inside the discard range, at both of its ends and just outside it."""
    return [route(vrf, IPV4, "198.51.100.66/32", low + 5), route(vrf, IPV4, "198.51.100.0/24", low),
            route(vrf, IPV4, "203.0.113.0/24", high), route(vrf, IPV4, "192.0.2.0/24", low - 1),
            route(vrf, IPV4, "198.18.0.0/15", high + 1), route(vrf, IPV4, "0.0.0.0/0", low + 9),
            route(vrf, IPV6, "2001:db8:bad::/48", low + 7), route(vrf, IPV6, "2001:db8:100::/40", high),
            route(vrf, IPV6, "2001:db8:200::/40", low - 1), route(vrf, IPV6, "2001:db8:300::/40", high + 1),
            route(vrf, IPV6, "2001:db8:300:100::/56", low), route(vrf, IPV6, "::/0", high + 2)]


@cocotb.test()
async def discard_range(dut):
    """Source-based blackhole routes: sources hitting indices inside the discard range, at both ends and just
    outside it, with ranges of many indices, of one, empty and back at the reset values, and range writes while
    keys are in flight."""
    top = Top(dut, "discard_range", 84)
    bench = top.bench
    rng = top.rng
    csr = top.csr
    low = 0x40000 + rng.randrange(0x10000)
    high = low + 0x100
    background = generate_table(ipv6=500, ipv4=200, vrfs=2, seed=top.seed)
    vrf = background[0].vrf
    special = blackhole_routes(vrf, low, high)
    taken = {item.ident for item in special}
    routes = special + [item for item in background if item.ident not in taken]
    fib = await bring_up(top, routes)
    await check_discard_registers(top, defs.OM_DISCARD_LO_RESET, defs.OM_DISCARD_HI_RESET, "after reset")

    sources = []
    for item in special:
        sources += keys_in(item, rng, 40)
    sources += random_keys(rng, 100, [vrf])
    keys = sample_keys([item for item in routes if item.vrf == vrf], rng, 400)
    results = {item.result for item in special}
    answered = {top.versions.answer(*key, top.versions.latest)[2] for key in sources}
    bench.check(results <= answered, f"indices {sorted(results - answered)} answer none of the sources")

    phases = [("range of 257 indices", low, high), ("one index at the low end", low, low),
              ("one index at the high end", high, high), ("empty, first above last", high + 1, high),
              ("reset values", defs.OM_DISCARD_LO_RESET, defs.OM_DISCARD_HI_RESET),
              ("range of 257 indices again", low, high)]
    for name, first, last in phases:
        await top.set_discard(first, last, order=rng.choice((None, "high first")))
        await check_discard_registers(top, first, last, name)
        before = dict(top.scoreboard.reasons)
        await look_up(top, paired(keys, sources, rng), rng.choice((1.0, 0.7)))
        moved = {reason: top.scoreboard.reasons[reason] - before[reason] for reason in before}
        if first <= last:
            bench.check(moved["fail by discard range"] > 0, f"{name}: no source failed by the range, {moved}")
        else:
            bench.check(moved["fail by discard range"] == 0, f"{name}: {moved['fail by discard range']} sources "
                                                            "failed by an empty range")
        bench.notes.append(f"{name} ({first:#x} to {last:#x}): {moved}")

    # upper bits read 0, and byte strobes select bytes
    await csr.write(defs.OM_REG_URPF_DISCARD_LO, 0xFFF00000 | low)
    await csr.write(defs.OM_REG_URPF_DISCARD_HI, 0xABC00000 | high)
    await check_discard_registers(top, low, high, "writes with bits 31:20 set")
    await csr.write(defs.OM_REG_URPF_DISCARD_HI, 0x000F0000, strobe=0x4)
    await check_discard_registers(top, low, (high & 0xFFFF) | 0xF0000, "a write of byte 2 alone")
    await look_up(top, paired(keys[:100], sources, rng), 1.0)

    # range writes while keys are in flight: each key takes the range of its source half's stage 49
    pool = paired(keys, sources, rng)

    def offered():
        key = pool[rng.randrange(len(pool))]
        return Lookup(*key[:3], source=key[3], allow_default=key[4])

    top.keys.rate = 1.0
    top.keys.source = offered
    settings = [(low, high), (low, low), (high + 1, high), (low + 5, low + 5), (high, high), (0, RESULT_TOP)]
    for _ in range(40):
        await bench.cycles(rng.randint(0, 90))
        first, last = settings[rng.randrange(len(settings))]
        await top.set_discard(first, last, order=rng.choice((None, "high first")))
    await top.quiesce()
    sensitive = top.scoreboard.edge_sensitive
    bench.check(sensitive > 0, "no verdict fell on the edge at which a range write takes effect")
    bench.notes.append(f"range written {top.scoreboard.discard.writes} times, {sensitive} verdicts decided by the "
                       "edge at which a write takes effect")
    check_reasons(top, ["pass", "pass on default allowed", "fail by discard range", "fail by default not allowed"],
                  "blackhole sources")
    await top.check_counters()
    top.finish()


@cocotb.test()
async def mixed_back_to_back(dut):
    """Keys with and without uRPF back to back at full rate, with a key offered and not offered in second slots,
    under result backpressure that takes the last slot with a pair, and under route changes."""
    top = Top(dut, "mixed_back_to_back", 85)
    bench = top.bench
    rng = top.rng
    routes = generate_table(ipv6=3000, ipv4=1000, vrfs=2, seed=top.seed)
    fib = await bring_up(top, routes)
    keys = sample_keys(routes, rng, 1200)
    sources = sample_keys(routes, rng, 1200)
    pairs = paired(keys, sources, rng)

    # fixed patterns of keys with (P) and without (K) uRPF, at full rate
    patterns = ["PPPP", "PK", "KP", "PKK", "PPK", "KKKP", "PKPKKP"]
    lookups = []
    position = 0
    for _ in range(60):
        for letter in patterns[rng.randrange(len(patterns))]:
            position = (position + 1) % len(keys)
            lookups.append(Lookup(*pairs[position][:3], source=pairs[position][3], allow_default=pairs[position][4])
                           if letter == "P" else Lookup(*keys[position]))
    top.keys.rate = 1.0
    top.intake.clear()
    top.intake.expect_open = True
    waits_before = top.keys.second_slot_waits
    top.keys.offer(lookups)
    await top.drain()
    waits = top.keys.second_slot_waits - waits_before
    bench.check(waits > 0, "no key waited in a second slot at full rate")
    bench.notes.append(f"patterns: {len(lookups)} keys, {top.keys.pairs} pairs, {waits} second-slot waits")

    # a pipe that offers nothing in second slots sees tready high whenever it offers
    top.keys.skip_second_slot = True
    waits_before = top.keys.second_slot_waits
    await look_up(top, pairs[:600] + keys[600:900], 1.0)
    bench.check(top.keys.second_slot_waits == waits_before,
                f"{top.keys.second_slot_waits - waits_before} second-slot waits with no key offered in them")
    top.keys.skip_second_slot = False
    top.intake.expect_open = False
    bench.check(top.intake.other == 0, f"{top.intake.other} cycles with tready low for no stated reason")

    # result backpressure: pairs and single keys take the last result slots
    def mixed():
        key = pairs[rng.randrange(len(pairs))]
        if rng.random() < 0.5:
            return Lookup(*key[:3], source=key[3], allow_default=key[4])
        return Lookup(*key[:3])

    top.keys.source = mixed
    for hold in (100, 40, 150, 70):
        await bench.cycles(rng.randint(80, 160))
        top.sink.hold = True
        await bench.cycles(hold)
        if hold > 90:
            bench.check(len(top.sink.pending) == defs.OM_RESULT_CREDITS,
                        f"{len(top.sink.pending)} results outstanding after {hold} stalled cycles")
        top.sink.hold = False
    await top.quiesce()
    bench.check(top.intake.credit > 0, "no credit stall was seen")

    # LOOKUP_EN cleared at random edges, some of them the accept edge of a pair: its second half still enters
    pair_edges = set()
    top.keys.listeners.append(lambda lookup: lookup.source is not None and pair_edges.add(lookup.edge))
    top.keys.rate = 1.0
    top.keys.source = mixed
    disabled_before = await top.counter(defs.OM_CNT_STALL_DISABLED)
    other_before = top.intake.other
    at_pairs = 0
    for _ in range(40):
        await bench.cycles(rng.randint(3, 30))
        access = top.csr.start_write(defs.OM_REG_CTRL, RING_EN)
        await access.event.wait()
        at_pairs += access.accepted in pair_edges
        await bench.cycles(rng.randint(0, 8))
        await top.set_ctrl(LOOKUP_EN | RING_EN)
    await top.quiesce()
    disabled = await top.counter(defs.OM_CNT_STALL_DISABLED) - disabled_before
    bench.check(at_pairs > 0, "LOOKUP_EN was never cleared at the accept edge of a pair")
    bench.check(disabled == top.intake.other - other_before,
                f"disabled stall counter moved by {disabled}, {top.intake.other - other_before} cycles with a key "
                "waiting while disabled")
    bench.notes.append(f"LOOKUP_EN cleared 40 times, {at_pairs} of them at the accept edge of a pair; "
                       f"{disabled} disabled stall cycles")

    # route changes under keys with and without uRPF
    planner = Planner(fib)
    stream = KeyStream(rng, routes, focus_share=0.6, urpf_share=0.5)
    top.keys.rate = 0.9
    top.keys.source = stream.lookup
    for _ in range(4):
        updates = random_updates(top.versions.lpm, rng, 15, routes)
        stream.add_focus([item for _, item in updates], per_route=4)
        await top.ring.run_batches(plan(planner, top.versions, updates))
        stream.set_routes(top.versions.lpm.routes_at(top.versions.latest))
    await bench.cycles(200)
    await top.quiesce()
    await top.report_errors()
    await top.check_counters()
    bench.notes.append(f"{top.keys.pairs} pairs in all, {top.keys.second_slot_waits} second-slot waits")
    top.finish()


@cocotb.test()
async def reset_between_halves(dut):
    """A reset asserted between the two halves of a key: both are lost with everything in flight, the discard
    range and the uRPF counters return to their reset values, and keys with uRPF work on the table loaded after
    the sweep, from the first cycle in which the key port opens."""
    top = Top(dut, "reset_between_halves", 86)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    routes = generate_table(ipv6=800, ipv4=300, vrfs=2, seed=top.seed)
    await bring_up(top, routes)
    await top.set_discard(0, RESULT_TOP)
    stream = KeyStream(rng, routes, urpf_share=0.5)
    top.keys.rate = 1.0
    top.keys.source = stream.lookup
    await bench.cycles(rng.randint(100, 300))
    await bench.until(lambda: top.keys.pair_edge == bench.edge and len(top.sink.pending) > 20, 2000,
                      "a pair accepted with results in flight")
    accepted = bench.edge
    top.keys.source = None
    top.keys.queue.clear()
    ring.writer.cancel()
    pending = len(top.sink.pending)
    await bench.reset(rng.randint(2, 6))
    bench.notes.append(f"reset asserted after the pair accepted at edge {accepted}, {pending} keys in flight")

    after = [route(0, IPV4, "10.0.0.0/8", 0x108), route(0, IPV4, "10.1.0.0/16", 0x116),
             route(0, IPV4, "0.0.0.0/0", 0x100), route(0, IPV6, "2001:db8::/32", 0x632),
             route(0, IPV6, "2001:db8:7::/48", 0x648)]
    ring.table_reset(top.versions.load([]))
    ring.restart_software()
    await top.wait_init()
    await check_discard_registers(top, defs.OM_DISCARD_LO_RESET, defs.OM_DISCARD_HI_RESET, "after the reset")
    counters = [await top.counter(index) for index in (defs.OM_CNT_LOOKUPS, defs.OM_CNT_URPF_CHECKED,
                                                        defs.OM_CNT_URPF_FAILS, defs.OM_CNT_URPF_UNKNOWN,
                                                        defs.OM_CNT_STALL_SECOND_SLOT)]
    bench.check(not any(counters), f"counters 0, 13, 14, 15 and 16 read {counters} after the reset")
    fib = Fib(after, top.geometry, seed=top.seed + 1)
    await top.configure(shape=(fib.shape.width[0], fib.shape.width[1]))
    await top.set_ctrl(RING_EN)
    await top.load(fib, after)

    # keys offered before LOOKUP_EN is set, so the first transfers in the first cycle the port opens
    received = top.sink.received
    verdicts = list(top.scoreboard.verdicts)
    waits = top.keys.second_slot_waits
    sources = [(0, IPV4, 0x0A010203), (0, IPV4, 0x0B000001), (0, IPV6, 0x20010DB8000700000000000000000001),
               (0, IPV6, 0x20010DB9000000000000000000000001)]
    keys = sample_keys(after, rng, 300) + random_keys(rng, 100, [0, 1])
    first = top.lookups(paired(keys[:4], sources, rng))
    top.keys.offer(first)
    await bench.cycles(5)
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    await top.drain()
    await look_up(top, paired(keys, sources + keys, rng) + keys[:100], 1.0)
    got = [await top.counter(index) for index in (defs.OM_CNT_LOOKUPS, defs.OM_CNT_URPF_CHECKED,
                                                   defs.OM_CNT_URPF_FAILS, defs.OM_CNT_URPF_UNKNOWN,
                                                   defs.OM_CNT_STALL_SECOND_SLOT)]
    now = top.scoreboard.verdicts
    want = [top.sink.received - received, sum(now[1:]) - sum(verdicts[1:]), now[urpf.FAIL] - verdicts[urpf.FAIL],
            now[urpf.UNKNOWN] - verdicts[urpf.UNKNOWN], top.keys.second_slot_waits - waits]
    bench.check(got == want, f"counters 0, 13, 14, 15 and 16 read {got} after the reset, results seen {want}")
    check_reasons(top, ["pass", "fail by miss"], "after the reset")
    bench.notes.append(f"first keys after the reset transferred at edges {[lookup.edge for lookup in first]}")
    top.finish()
