"""Hitless updates under lookups: route streams, closely spaced commits and displacement flips."""

import cocotb

from model.omodel.commands import Command
from model.omodel.hashing import hash_key

from tb import defs
from tb.env import LOOKUP_EN, RING_EN, Top
from tb.hostmem import BEAT_BYTES, SLVERR
from tb.stream import Lookup
from tb.tables import (IPV4, IPV6, Fib, KeyStream, Planner, generate_table, keys_in, make_route, plan,
                       plan_fenced, random_updates, route)

FETCH_SLVERR = 11
BUCKET = 10


async def bring_up(top, routes, bubble=None, **fib_options):
    await top.start()
    fib = Fib(routes, top.geometry, seed=top.seed, **fib_options)
    await top.configure(shape=(fib.shape.width[0], fib.shape.width[1]), bubble=bubble,
                        int_enable=1 << defs.OM_INT_RING_HALT)
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    await top.load(fib, routes)
    return fib


def bin_keys(fib, item, rng, count):
    """Keys inside one bin, whatever routes it holds."""
    width = 32 if item.family == IPV4 else 128
    host = width - fib.shape.width[item.family]
    return [(item.vrf, item.family, (item.bits << host) | rng.getrandbits(host)) for _ in range(count)]


def colliding_route(fib, rng, vrfs, family=IPV6, tries=200_000, members=2):
    """A route in a new bin whose bucket already holds bins and whose slot under the bucket's displacement is
    taken, so that inserting it re-displaces the bucket with a flip."""
    directory = fib.directory
    width = fib.shape.width[family]
    family_width = 32 if family == IPV4 else 128
    length = min(family_width, width + (25 if family == IPV6 else 8))
    for _ in range(tries):
        vrf = vrfs[rng.randrange(len(vrfs))]
        bits = rng.getrandbits(width)
        key = hash_key(vrf, family, bits)
        if key in fib.bins:
            continue
        bucket = directory.bucket_of(key)
        if len(directory.members.get(bucket, ())) < members or not directory.busy(directory.lookup_slot(key)):
            continue
        prefix = (bits << (family_width - width)) | (rng.getrandbits(length - width) << (family_width - length))
        return make_route(vrf, family, prefix, length, rng.randrange(1 << 20)), bucket
    if members > 1:
        return colliding_route(fib, rng, vrfs, family, tries, 1)
    raise RuntimeError("no colliding bin found")


def bucket_bins(fib, bucket):
    return [fib.bins[key] for key in fib.directory.members.get(bucket, ()) if key in fib.bins]


@cocotb.test()
async def hitless_update_stream(dut):
    """Route adds and removes with in-place commits, new records, fences and frees, under random lookups. Every
    other round posts its fenced batches at once, with the frees of the round held until its last completion,
    so commands run while the fences before them drain. Half the keys ask for uRPF, so both answers of a key must
    come from one version across the changes."""
    top = Top(dut, "hitless_update_stream", 21, cmd_size=8, cpl_size=2)
    bench = top.bench
    routes = generate_table(ipv6=5000, ipv4=1500, vrfs=3, seed=top.seed)
    fib = await bring_up(top, routes)
    planner = Planner(fib)
    stream = KeyStream(top.rng, routes, focus_share=0.6, urpf_share=0.5)
    low = top.rng.randrange(1 << 20)
    await top.set_discard(low, min(low + (1 << 16), (1 << 20) - 1))
    top.keys.rate = 0.8
    top.keys.pause_chance = 0.005
    top.sink.stall_chance = 0.01
    top.ring.cpl_lag = (0, 60)
    top.keys.source = stream.lookup
    changes = 0
    for round_number in range(12):
        updates = random_updates(top.versions.lpm, top.rng, 20, routes)
        changes += len(updates)
        planner.lag = 100 if round_number % 2 else 0
        batches = plan_fenced(planner, top.versions, updates, top.rng.randint(1, 6))
        stream.add_focus([item for _, item in updates], per_route=4)
        stream.set_routes(top.versions.lpm.routes_at(top.versions.latest))
        if round_number % 2:
            await top.ring.run_together(batches)
            planner.lag = 0
            planner.settle()
        else:
            await top.ring.run_batches(batches)
    await bench.cycles(300)
    await top.quiesce()
    bench.notes.append(f"{changes} route changes in {len(top.ring.completions)} fenced batches")
    await top.report_errors()
    top.finish()


@cocotb.test()
async def record_and_short_prefix_commits(dut):
    """Bin-record and short-prefix commits back to back, with lookups of the affected keys in every cycle."""
    top = Top(dut, "record_and_short_prefix_commits", 22)
    bench = top.bench
    rng = top.rng
    base = generate_table(ipv6=300, ipv4=300, vrfs=1, seed=top.seed)
    shorts = [route(0, IPV4, f"{octet}.0.0.0/8", 0x800 + octet) for octet in (10, 44, 100, 172)]
    present = {(item.vrf, item.family, item.length, item.prefix) for item in base}
    routes = base + [item for item in shorts if item.ident not in present]
    fib = await bring_up(top, routes, bubble=2)
    planner = Planner(fib)
    top.keys.rate = 1.0
    for round_number in range(8):
        short = shorts[round_number % len(shorts)]
        octet = short.prefix >> 24
        inner = route(0, IPV4, f"{octet}.{round_number + 1}.0.0/16", 0x1600 + round_number)
        other = route(0, IPV4, f"{octet}.{round_number + 101}.0.0/24", 0x2400 + round_number)
        if round_number % 2:
            updates = [(True, short._replace(result=rng.randrange(1 << 20))), (True, inner), (True, other)]
        else:
            updates = [(True, inner), (True, short._replace(result=rng.randrange(1 << 20))), (True, other)]
        updates.append((False, inner))
        batches = plan(planner, top.versions, updates)
        keys = keys_in(inner, rng, 40) + keys_in(route(0, IPV4, f"{octet}.{round_number + 50}.0.0/16", 0), rng, 40)
        keys += keys_in(other, rng, 10)
        top.keys.source = lambda keys=keys: Lookup(*keys[rng.randrange(len(keys))])
        await top.ring.run_batches(batches)
        await bench.cycles(100)
    await top.quiesce()
    await top.report_errors()
    top.finish()


@cocotb.test()
async def closely_spaced_commits(dut):
    """A /48 in a level-7 leaf: a /0 commit and an in-place leaf rewrite that removes the /48, a few cycles apart,
    with lookups of the /48 in every cycle."""
    top = Top(dut, "closely_spaced_commits", 23)
    bench = top.bench
    rng = top.rng
    base = [item for item in generate_table(ipv6=300, ipv4=100, vrfs=1, seed=top.seed, defaults=False)]
    leaf = [route(0, IPV6, f"2a00:1234:{0x5600 + number:x}::/48", 0x4800 + number) for number in range(4)]
    default = route(0, IPV6, "::/0", 0x70000)
    routes = base + leaf + [default]
    fib = await bring_up(top, routes, bubble=2, placement="deep")
    width = fib.shape.width[IPV6]
    item = fib.bins[hash_key(0, IPV6, leaf[0].prefix >> (128 - width))]
    roots = [root for root in item.roots if root is not None]
    bench.check(len(roots) == 1 and roots[0][0] == 2 and roots[0][1] == 7 and roots[0][2] == 1,
                f"the /48 leaf has roots {item.roots}, the test needs one full-word leaf at level 7")
    planner = Planner(fib)
    top.keys.rate = 1.0
    for round_number in range(8):
        target = leaf[round_number % 4]
        keys = keys_in(target, rng, 30)
        top.keys.source = lambda keys=keys: Lookup(*keys[rng.randrange(len(keys))])
        new_default = (True, default._replace(result=0x70000 + round_number + 1))
        if round_number % 2 == 0:
            updates = [new_default, (False, target)]
        else:
            updates = [(False, target), new_default]
        await top.ring.run_batches(plan(planner, top.versions, updates))
        await bench.cycles(80)
        await top.ring.run_batches(plan(planner, top.versions, [(True, target)]))
        await bench.cycles(60)
    await top.quiesce()
    await top.report_errors()
    top.finish()


@cocotb.test()
async def flips_under_lookups(dut):
    """Inserts into full buckets re-displace them; lookups of the bucket's bins run in every cycle across each
    flip, and the vacated slots are written invalid after the fence."""
    top = Top(dut, "flips_under_lookups", 24)
    bench = top.bench
    rng = top.rng
    routes = generate_table(ipv6=4000, ipv4=1000, vrfs=2, seed=top.seed)
    fib = await bring_up(top, routes)
    planner = Planner(fib)
    vrfs = sorted({item.vrf for item in routes})
    top.keys.rate = 1.0
    flips = 0
    for round_number in range(6):
        family = IPV6 if round_number % 3 else IPV4
        new, bucket = colliding_route(fib, rng, vrfs, family)
        keys = []
        for item in bucket_bins(fib, bucket):
            keys += bin_keys(fib, item, rng, 30)
        keys += keys_in(new, rng, 20)
        top.keys.source = lambda keys=keys: Lookup(*keys[rng.randrange(len(keys))])
        batches = plan(planner, top.versions, [(True, new)])
        flips += sum(1 for batch in batches for command in batch.commands if command.opcode == 0x05)
        await top.ring.run_batches(batches)
        await bench.cycles(100)
        # the next batch starts with the vacated slots written invalid
        filler = random_updates(top.versions.lpm, rng, 2, routes)
        await top.ring.run_batches(plan(planner, top.versions, filler))
        await bench.cycles(100)
    bench.check(flips >= 6, f"only {flips} flips were planned")
    await top.quiesce()
    bench.notes.append(f"{flips} flips under lookups")
    await top.report_errors()
    top.finish()


@cocotb.test()
async def failed_flips(dut):
    """A flip whose last payload beat returns SLVERR, and at small geometry one with an out-of-range bucket,
    each followed by good flips: the failed flip's buckets keep answering from the old displacement."""
    top = Top(dut, "failed_flips", 25)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    routes = generate_table(ipv6=300, ipv4=150, vrfs=2, seed=top.seed)
    groups = 4
    await top.start()
    if top.geometry.tiles < 4:
        groups = 2
    fib = Fib(routes, top.geometry, seed=top.seed, groups=groups)
    await top.configure(shape=(fib.shape.width[0], fib.shape.width[1]), int_enable=1 << defs.OM_INT_RING_HALT)
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    await top.load(fib, routes)
    planner = Planner(fib)
    vrfs = sorted({item.vrf for item in routes})
    buckets = 1 << top.geometry.bucket_bits
    used = [bucket for bucket, members in fib.directory.members.items() if members]
    rng.shuffle(used)
    chosen = used[:7]
    keys = []
    for bucket in chosen:
        for item in bucket_bins(fib, bucket):
            keys += bin_keys(fib, item, rng, 10)
    top.keys.rate = 0.9
    top.keys.source = lambda: Lookup(*keys[rng.randrange(len(keys))])

    cases = [(FETCH_SLVERR, "flip with SLVERR on its last payload beat", chosen)]
    if top.geometry.bucket_bits < 12:
        cases.append((BUCKET, "flip with an out-of-range bucket last", chosen[:6] + [buckets + 3]))
    for code, description, targets in cases:
        entries = [(bucket, rng.randrange(1, 1 << 14), rng.randrange(1 << 14)) for bucket in targets]
        beats = [0x05 | (len(entries) << 8)]
        for first in range(0, len(entries), 6):
            beat = 0
            for number, (bucket, d0, d1) in enumerate(entries[first:first + 6]):
                beat |= (bucket | (d0 << 12) | (d1 << 26)) << (40 * number)
            beats.append(beat)
        bad = Command(0x05, beats, False, top.versions.latest, description)
        bad.expect = code
        index = ring.prod
        injected = None
        if code == FETCH_SLVERR:
            injected = ring.cmd_base + BEAT_BYTES * ((index + len(beats) - 1) % ring.cmd_beats)
            top.host.read_errors[injected] = SLVERR
        posted = await ring.post([bad])
        await top.expect_halt(posted[0], code, description)
        if injected is not None:
            top.host.read_errors.pop(injected)
        await bench.cycles(200)
        await top.restart((index + len(beats)) % ring.cmd_beats, description)

        # two good flips toggle the banks back and forth
        for _ in range(2):
            new, bucket = colliding_route(fib, rng, vrfs, IPV6 if rng.random() < 0.5 else IPV4)
            more = keys_in(new, rng, 10)
            for item in bucket_bins(fib, bucket):
                more += bin_keys(fib, item, rng, 5)
            keys += more
            await ring.run_batches(plan(planner, top.versions, [(True, new)]))
            await bench.cycles(150)
        await ring.run_batches(plan(planner, top.versions, random_updates(top.versions.lpm, rng, 2, routes)))
        await bench.cycles(200)
    await top.quiesce()
    bench.notes.append(f"failed flips: {[case[1] for case in cases]}")
    await top.report_errors()
    top.finish()
