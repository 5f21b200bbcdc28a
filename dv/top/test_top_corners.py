"""Corner shapes of the table and of displacement flips, checked against the versioned brute force."""

import cocotb

from model.omodel import corners
from model.omodel.hashing import mix, slot_of
from model.omodel.routes import FAMILY_WIDTH

from tb import defs
from tb.backdoor import Backdoor
from tb.env import LOOKUP_EN, RING_EN, Top, expected_geometry
from tb.stream import Lookup
from tb.tables import IPV4, IPV6, Fib, Planner, generate_table, keys_in, plan

PIPELINE = defs.OM_LATENCY


async def bring_up(top, routes, bubble=None, **fib_options):
    await top.start()
    fib = Fib(routes, top.geometry, seed=top.seed, **fib_options)
    await top.configure(shape=(fib.shape.width[0], fib.shape.width[1]), bubble=bubble,
                        int_enable=1 << defs.OM_INT_RING_HALT)
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    await top.load(fib, routes)
    return fib


def with_background(top, special, ipv6=400, ipv4=150):
    taken = {item.ident for item in special}
    background = generate_table(ipv6=ipv6, ipv4=ipv4, vrfs=2, seed=top.seed)
    return special + [item for item in background if item.ident not in taken]


def bin_keys(fib, item, rng, count):
    """Keys inside one bin, whatever routes it holds."""
    width = FAMILY_WIDTH[item.family]
    host = width - fib.shape.width[item.family]
    return [(item.vrf, item.family, (item.bits << host) | rng.getrandbits(host)) for _ in range(count)]


def member_keys(fib, key, rng, inside=12, anywhere=4):
    """Keys of one bin: inside each of its routes, so that a missed bin changes the answer, and anywhere in it."""
    keys = bin_keys(fib, fib.bins[key], rng, anywhere)
    for item in corners.bin_routes(fib, key):
        keys += keys_in(item, rng, inside)
    return keys


def answer_of(top, key):
    return top.versions.answer(*key, top.versions.latest)


async def look_up(top, keys, rate, rounds=2):
    """Offer every key rounds times in random order at the given rate and wait for the results."""
    rng = top.rng
    top.keys.rate = rate
    for _ in range(rounds):
        batch = list(keys)
        rng.shuffle(batch)
        top.keys.offer(top.lookups(batch))
    await top.drain()


def source_of(rng, keys):
    return lambda: Lookup(*keys[rng.randrange(len(keys))])


@cocotb.test()
async def split_leaf_at_last_level(dut):
    """A 12-prefix leaf over four words whose last word is read at level 7: keys that hit each entry, keys between
    the entries and keys that match none, at full and at random rate."""
    top = Top(dut, "split_leaf_at_last_level", 51)
    bench = top.bench
    rng = top.rng
    leaf_routes = corners.split_leaf_routes(1, rng)
    routes = with_background(top, leaf_routes)
    fib = await bring_up(top, routes, placement="deep")
    found = corners.split_leaf(fib, leaf_routes)
    if found is None:
        bench.fail("the builder did not make one four-word leaf ending at level 7 of the twelve prefixes")
    item, engine, leaf = found
    root = item.roots[engine]
    bench.notes.append(f"leaf of engine {engine} from level {root[1]}, words {leaf.words}, suffix width "
                       f"{leaf.width}, offset {leaf.offset}")

    # a key answered by each entry
    by_entry = {}
    for entry in leaf_routes:
        for _ in range(200):
            key = keys_in(entry, rng, 1)[0]
            status, length, result = answer_of(top, key)
            if (length, result) == (entry.length, entry.result):
                by_entry.setdefault(entry.result, []).append(key)
                if len(by_entry[entry.result]) == 6:
                    break
    bench.check(len(by_entry) == len(leaf_routes),
                f"only {len(by_entry)} of {len(leaf_routes)} entries are the longest match of some key")

    # keys inside the leaf's /48 that no entry matches, and keys of the bin outside it
    results = {entry.result for entry in leaf_routes}
    covering = corners.route(1, IPV6, "2001:db8:4400::/48", 0)
    between = []
    for key in keys_in(covering, rng, 400):
        status, length, result = answer_of(top, key)
        if not (status == 1 and result in results and length > 48):
            between.append(key)
    outside = [key for key in bin_keys(fib, item, rng, 200) if key[2] >> 80 != covering.prefix >> 80]
    bench.check(len(between) >= 40 and len(outside) >= 100,
                f"{len(between)} keys between entries and {len(outside)} outside the /48")
    hits = [key for keys in by_entry.values() for key in keys]
    keys = hits + between[:120] + outside[:120]
    await look_up(top, keys, 1.0)
    await look_up(top, keys, 0.6)
    bench.notes.append(f"{len(hits)} keys on entries, {len(between[:120])} between them, "
                       f"{len(outside[:120])} outside the leaf's /48")
    await top.report_errors()
    top.finish()


@cocotb.test()
async def skipped_bits(dut):
    """Nine /128 loopbacks under a /124 and 400 /127 routes under a /112, in one bin, built with nodes that skip
    bits: keys on every route, keys beside them, and keys that differ from a route only in a skipped bit."""
    top = Top(dut, "skipped_bits", 52)
    bench = top.bench
    rng = top.rng
    loopbacks = corners.loopback_routes(0)
    dense = corners.dense_127_routes(0, rng)
    routes = with_background(top, loopbacks + dense)
    fib = await bring_up(top, routes)
    width = fib.shape.width[IPV6]
    home = corners.bin_of(fib, loopbacks[0])
    bench.check(home is corners.bin_of(fib, dense[0]), "the loopbacks and the /127 block are in different bins")
    skips = {}
    for name, group in (("loopbacks", loopbacks), ("/127 block", dense)):
        engine = fib.shape.group_of(IPV6, group[-1].length)
        found = corners.skipping_nodes(home.trees[engine], width)
        skips[name] = [(node.offset, gap) for node, gap in found]
        bench.check(found, f"the {name} tree of engine {engine} has no node that skips bits")
    bench.notes.append(f"nodes that skip bits (offset, positions skipped): {skips}")

    keys = []
    loop_base = loopbacks[0].prefix
    keys += [(0, IPV6, loop_base | index) for index in range(16)]
    keys += corners.skipped_bit_keys(loopbacks[1:], rng, width, 124, 120)
    keys += corners.skipped_bit_keys(loopbacks[1:], rng, 124, 128, 20)
    picked = rng.sample(dense[1:], 120)
    keys += [(0, IPV6, item.prefix | low) for item in picked for low in (0, 1)]
    keys += keys_in(dense[0], rng, 150)
    keys += corners.skipped_bit_keys(dense[1:], rng, width, 112, 160)
    keys += bin_keys(fib, home, rng, 100)
    statuses = {}
    for key in keys:
        status, length, _ = answer_of(top, key)
        statuses[length] = statuses.get(length, 0) + 1
    bench.check(statuses.get(128, 0) >= 9 and statuses.get(127, 0) >= 200 and statuses.get(124, 0) >= 6,
                f"expected answers by length {sorted(statuses.items())}")
    await look_up(top, keys, 1.0)
    await look_up(top, keys, 0.5, rounds=1)
    bench.notes.append(f"{len(keys)} keys, expected answers by length {sorted(statuses.items())}")
    await top.report_errors()
    top.finish()


def crowded_table(top):
    """A generated table plus bins placed three to five to a bucket, in VRFs of their own."""
    rng = top.rng
    bucket_bits = expected_geometry().bucket_bits
    routes = generate_table(ipv6=1500, ipv4=600, vrfs=2, seed=top.seed)
    routes += corners.bucket_routes(rng, 3001, IPV6, 23, bucket_bits, 4, 48, 0x9000)
    routes += corners.bucket_routes(rng, 3001, IPV4, 16, bucket_bits, 3, 24, 0x9100)
    routes += corners.bucket_routes(rng, 3002, IPV6, 23, bucket_bits, 5, 40, 0x9200, per_bin=1)
    return routes


def flip_rounds(planner, buckets, count, rng):
    """Batches of one forced flip each, the buckets in turn; each batch first clears the slots that the flip
    before it vacated, and a last batch clears those of the last flip."""
    directory = planner.fib.directory
    start = len(planner.batches)
    for round_number in range(count):
        bucket = buckets[round_number % len(buckets)]
        pair = corners.free_pair(directory, directory.members[bucket], rng)
        if pair is None:
            raise RuntimeError(f"no free displacement for bucket {bucket}")
        corners.redisplace(planner, bucket, pair)
        planner.close()
    planner.close()
    return planner.batches[start:]


@cocotb.test()
async def flip_between_reads(dut):
    """Repeated flips of crowded buckets at full load, each moving every bin of its bucket, with the moved bins'
    keys offered in every cycle: each toggle enters in a bubble after at least a pipeline's worth of keys, so it
    lands between the displacement read and the record read of the lookups ahead of it."""
    top = Top(dut, "flip_between_reads", 53)
    bench = top.bench
    rng = top.rng
    fib = await bring_up(top, crowded_table(top))
    directory = fib.directory
    buckets = corners.crowded_buckets(fib, 3)[:3]
    bench.check(len(buckets) == 3, f"only {len(buckets)} buckets hold three bins or more")
    keys = []
    for bucket in buckets:
        for key in directory.members[bucket]:
            keys += member_keys(fib, key, rng)

    planner = Planner(fib)
    planner.version = top.versions.latest
    batches = flip_rounds(planner, buckets, 12, rng)
    moved = sum(1 for batch in batches for command in batch.commands if command.note == "moved bin record")

    top.keys.rate = 1.0
    top.keys.source = source_of(rng, keys)
    await bench.cycles(200)
    top.keys.runs = []
    top.intake.clear()
    completions = len(top.ring.completions)
    await top.ring.run_together(batches)
    await bench.cycles(200)
    runs = top.keys.runs[1:]
    await top.quiesce()
    bench.check(len(top.ring.completions) - completions == len(batches),
                f"{len(top.ring.completions) - completions} completions for {len(batches)} batches")
    bench.check(runs and min(runs) >= PIPELINE,
                f"runs of admitted keys between bubbles as short as {min(runs) if runs else None} cycles; every "
                f"token must follow at least {PIPELINE} keys")
    hits = top.scoreboard.statuses[1]
    bench.check(hits * 2 > top.scoreboard.checked, f"only {hits} of {top.scoreboard.checked} results are hits, so "
                "a lookup that missed a moved bin would mostly go unnoticed")
    bench.check(all(length == 1 for length in top.intake.stretches),
                f"intake gaps of {sorted(set(top.intake.stretches))} cycles at full load")
    bench.notes.append(f"12 flips moving {moved} records, {len(runs)} runs of keys between bubbles, the shortest "
                       f"{min(runs) if runs else None}")

    # the same at a random rate, where tokens take natural gaps after short runs
    rest = flip_rounds(planner, buckets, 6, rng)
    top.keys.rate = 0.85
    top.keys.source = source_of(rng, keys)
    await top.ring.run_together(rest)
    await bench.cycles(200)
    await top.quiesce()
    await top.report_errors()
    top.finish()


@cocotb.test()
async def vacated_slot_mapped_back(dut):
    """A flip vacates the slot of bin A; software writes it invalid after the fence and later removes A; a second
    flip of the bucket maps A's key back to that slot. A's keys, looked up in every cycle, never see the stale
    record."""
    top = Top(dut, "vacated_slot_mapped_back", 54)
    bench = top.bench
    rng = top.rng
    fib = await bring_up(top, crowded_table(top))
    directory = fib.directory
    backdoor = Backdoor(dut, top.log)

    # a bucket of two bins or more, one of them with few routes
    chosen = None
    for bucket in corners.crowded_buckets(fib, 2):
        for key in sorted(directory.members[bucket]):
            owned = corners.bin_routes(fib, key)
            if 1 <= len(owned) <= 4 and fib.bins[key].default is None:
                chosen = (bucket, key, owned)
                break
        if chosen:
            break
    if chosen is None:
        bench.fail("no bucket with a bin of one to four routes")
    bucket, victim, owned = chosen
    item = fib.bins[victim]
    keys_victim = member_keys(fib, victim, rng)
    keys_others = []
    for key in directory.members[bucket]:
        if key != victim:
            keys_others += member_keys(fib, key, rng)
    keys = keys_victim + keys_others
    top.keys.rate = 1.0
    top.keys.source = lambda: Lookup(*keys[rng.randrange(len(keys))])

    planner = Planner(fib)
    planner.version = top.versions.latest
    old_slot = directory.slot[victim]
    record = fib.record_image(item)
    copies = len(backdoor.find_records(record))
    bench.check(copies == 1, f"the record of bin A is stored {copies} times before the first flip")

    # first flip: A moves and its old slot keeps a stale copy until software clears it
    pair = corners.free_pair(directory, directory.members[bucket], rng)
    corners.redisplace(planner, bucket, pair, note="first flip")
    made = len(planner.batches)
    planner.close()
    await top.ring.run_batches(planner.batches[made:])
    await bench.cycles(2 * PIPELINE)
    copies = len(backdoor.find_records(record))
    bench.check(copies == 2, f"the record of bin A is stored {copies} times after the first flip, expected the new "
                             "slot and the stale copy")
    made = len(planner.batches)
    planner.close()
    invalidated = [command for batch in planner.batches[made:] for command in batch.commands
                   if command.opcode == 0x02 and command.beats[0] >> 8 & 0x3FFF == old_slot]
    bench.check(len(invalidated) == 1, "the vacated slot is not written invalid after the fence")
    await top.ring.run_batches(planner.batches[made:])
    await bench.cycles(2 * PIPELINE)
    copies = len(backdoor.find_records(record))
    bench.check(copies == 1, f"the record of bin A is stored {copies} times after the vacated slot was cleared")

    # A's routes go away, then a second flip maps A's key back to its first slot
    await top.ring.run_batches(plan(planner, top.versions, [(False, route) for route in owned]))
    bench.check(victim not in fib.bins, "bin A was not removed with its routes")
    await bench.cycles(2 * PIPELINE)
    pair = corners.free_pair(directory, directory.members[bucket], rng, pinned=(victim, old_slot))
    if pair is None:
        bench.fail("no displacement maps bin A back to its first slot")
    _, h1, h2 = mix(victim)
    bench.check(slot_of(h1, h2, pair[0], pair[1], directory.record_bits) == old_slot, "pinned pair misses the slot")
    planner.version = top.versions.latest
    corners.redisplace(planner, bucket, pair, note="second flip")
    made = len(planner.batches)
    planner.close()
    planner.close()
    await top.ring.run_batches(planner.batches[made:])
    await bench.cycles(300)
    await top.quiesce()
    victim_answers = {answer_of(top, key) for key in keys_victim}
    bench.notes.append(f"bucket {bucket}: bin A slot {old_slot:#x}, {len(owned)} routes removed, A's keys now "
                       f"answer {sorted(victim_answers)}")
    await top.report_errors()
    top.finish()
