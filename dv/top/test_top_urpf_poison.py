"""Uncorrectable errors in the bin record, the displacement entry and the VRF default that a source lookup reads:
the source answer is poison and the verdict unknown, a destination that does not read the entry keeps its answer,
each half that reads the entry is logged and counted, and an update that writes the entry again clears it."""

import cocotb

from model.omodel import commands as cmd
from model.omodel import image, urpf
from model.omodel.hashing import hash_key
from model.omodel.updates import initial_load
from model.secded import COLUMNS

from tb import defs
from tb.backdoor import Backdoor
from tb.env import LOOKUP_EN, RING_EN, Top
from tb.stream import Lookup
from tb.tables import FAMILY_WIDTH, IPV4, IPV6, Fib, Route, generate_table, keys_in, random_keys, sample_keys

POISON = {(2, 0, 0)}
RAM_RECORDS = 8
RAM_DISPLACEMENT = 9
RAM_VRF_DEFAULTS = 10
UNCORRECTABLE = 1
DEFAULT_RESULT = 0x5EED0
SOURCE_KEYS = 6
DESTINATION_KEYS = 3
CONTROLS = 10


class Reads:
    """The record slot, displacement bucket and VRF-default index that a lookup reads, from the hash and slot rules
    of the specification and the displacements that the table stored."""

    def __init__(self, fib):
        self.fib = fib

    def __call__(self, vrf, family, address):
        width = self.fib.shape.width[family]
        key = hash_key(vrf, family, address >> (FAMILY_WIDTH[family] - width))
        directory = self.fib.directory
        return {"record": directory.lookup_slot(key), "bucket": directory.bucket_of(key),
                "default": image.vrf_default_index(vrf, family)}


def routes_of_bin(fib, item):
    width = fib.shape.width[item.family]
    host = FAMILY_WIDTH[item.family] - width
    return [route for route in fib.routes.values()
            if (route.vrf, route.family) == (item.vrf, item.family) and route.length >= width
            and route.prefix >> host == item.bits]


def bin_keys(fib, item, rng, count):
    host = FAMILY_WIDTH[item.family] - fib.shape.width[item.family]
    keys = [(item.vrf, item.family, (item.bits << host) | rng.getrandbits(host)) for _ in range(count)]
    for route in routes_of_bin(fib, item):
        keys += keys_in(route, rng, 2)
    return keys


def search(where, rng, vrf, family, wanted, count, tries=200_000):
    """Random addresses of a VRF and family whose read entries satisfy wanted."""
    found = []
    width = FAMILY_WIDTH[family]
    for _ in range(tries):
        address = rng.getrandbits(width)
        if wanted(where(vrf, family, address)):
            found.append((vrf, family, address))
            if len(found) == count:
                break
    return found


def syndrome(bits):
    value = 0
    for bit in bits:
        value ^= COLUMNS[bit]
    return value


async def errlog_overflow(top):
    return (await top.csr.read(defs.OM_REG_ERRLOG_STATUS)) >> 16 & 0xFF


async def run_case(top, case, pool):
    """One damaged entry: plant it, look up keys that read it and keys that do not, check answers, log and
    counters, then write the entry again by a command and check that it is clean."""
    bench = top.bench
    rng = top.rng
    csr = top.csr
    name = case["name"]
    ram = case["ram"]
    address = case["address"]
    reads = case["reads"]
    sources = [key for key in case["sources"] if reads(*key)]
    bench.check(len(sources) > SOURCE_KEYS + DESTINATION_KEYS,
                f"{name}: {len(sources)} source addresses read the entry")
    if case["destinations_read"]:
        # source and destination share VRF and family, so both halves read the VRF default, also where the
        # destination matches a longer route; such destinations and default ones alternate
        latest = top.versions.latest
        same = [key for key in pool if key[:2] == sources[0][:2]]
        longer = [key for key in same if top.versions.answer(*key, latest)[1] > 0]
        default = [key for key in same if top.versions.answer(*key, latest)[1] == 0]
        bench.check(len(longer) > SOURCE_KEYS // 2 and len(default) > SOURCE_KEYS // 2,
                    f"{name}: {len(longer)} destinations match a route longer than /0, {len(default)} do not")
        destinations = [key for pair in zip(longer, default) for key in pair]
    else:
        destinations = [key for key in pool if key[:2] == sources[0][:2] and not reads(*key)]
    clean = [key for key in pool if not reads(*key)]
    neighbours = [key for key in case["neighbours"] if not reads(*key)]
    bench.check(len(destinations) > SOURCE_KEYS and len(clean) > 2 * CONTROLS and neighbours,
                f"{name}: {len(destinations)} destinations, {len(clean)} clean keys and {len(neighbours)} "
                "neighbours to choose from")

    if "prepare" in case:
        await case["prepare"]()
    await bench.writable()
    case["plant"]()
    await bench.cycles(1)
    bench.check(not case["intact"](), f"{name}: the planted error did not land")
    bench.notes.append(f"{name}: RAM {ram} address {address:#x}, bits {case['bits']} of codeword "
                       f"{case['codeword']}")
    errors_before = await top.counter(defs.OM_CNT_UNCORRECTABLE)
    unknown_before = await top.counter(defs.OM_CNT_URPF_UNKNOWN)
    overflow_before = await errlog_overflow(top)
    verdicts_before = top.scoreboard.verdicts[urpf.UNKNOWN]

    def lookup(key, source=None, allow_default=False):
        """A key whose halves that read the damaged entry must be poison and the others as the brute force."""
        expect = POISON if reads(*key) else None
        if source is None:
            return Lookup(*key, expect=expect)
        source_key = key[:2] + (source,)
        return Lookup(*key, expect=expect, source=source, allow_default=allow_default,
                      source_expect=POISON if reads(*source_key) else None)

    def halves(lookups):
        count = sum(1 for item in lookups if reads(item.vrf, item.family, item.address))
        return count + sum(1 for item in lookups if item.source is not None
                           and reads(item.vrf, item.family, item.source))

    def poisoned_sources(lookups):
        return sum(1 for item in lookups if item.source is not None and reads(item.vrf, item.family, item.source))

    # one key whose source reads the entry
    first = lookup(destinations[0], sources[0][2], True)
    top.keys.rate = 1.0
    top.keys.offer([first])
    await top.drain()
    await bench.cycles(4)
    entries = await top.error_log(limit=32)
    overflow = await errlog_overflow(top) - overflow_before
    expected = (ram, address, UNCORRECTABLE, 0, syndrome(case["bits"]), case["codeword"])
    logged = halves([first])
    bench.check(all(entry == expected for entry in entries) and len(entries) + overflow == logged,
                f"{name}: error log {entries} and {overflow} overflows after one key, expected {logged} entries "
                f"(RAM, address, kind, scrub, syndrome, codeword) = {expected}")
    bench.check(len(entries) >= 1, f"{name}: nothing logged after one key")
    pending = await csr.read(defs.OM_REG_UELOG_PENDING)
    held = await csr.read(defs.OM_REG_UELOG_BASE + 4 * ram)
    bench.check(pending == 1 << ram and held & 0xFFFFF == address,
                f"{name}: UELOG_PENDING {pending:#x}, UELOG_ADDR {held:#x}, expected only RAM {ram} with address "
                f"{address:#x}")

    # keys with a poisoned source, the same destinations without uRPF, poisoned destinations with clean
    # sources, and keys that do not read the entry
    lookups = [first]
    batch = []
    for number in range(SOURCE_KEYS):
        key = destinations[1 + number]
        batch.append(lookup(key, sources[1 + number][2], rng.random() < 0.5))
        batch.append(lookup(key))
    if not case["destinations_read"]:
        for number in range(DESTINATION_KEYS):
            key = sources[1 + SOURCE_KEYS + number]
            partner = [item for item in clean if item[:2] == key[:2]]
            batch.append(lookup(key, partner[rng.randrange(len(partner))][2], rng.random() < 0.5))
    for key in neighbours[:CONTROLS]:
        partner = [item for item in clean if item[:2] == key[:2]]
        batch.append(lookup(key, partner[rng.randrange(len(partner))][2] if partner else None, True))
    for number in range(CONTROLS):
        key = clean[number]
        partner = [item for item in clean if item[:2] == key[:2]]
        batch.append(lookup(key, partner[rng.randrange(len(partner))][2], rng.random() < 0.5))
        batch.append(lookup(clean[CONTROLS + number]))
    rng.shuffle(batch)
    lookups += batch
    top.keys.rate = 0.8
    top.keys.offer(batch)
    await top.drain()
    await bench.cycles(4)

    entries += await top.error_log(limit=32)
    overflow = await errlog_overflow(top) - overflow_before
    logged = halves(lookups)
    others = [entry for entry in entries if entry != expected]
    bench.check(not others and len(entries) + overflow == logged,
                f"{name}: {len(entries)} error log entries and {overflow} overflows for {logged} halves that read "
                f"the entry; entries other than {expected}: {others[:4]}")
    errors = await top.counter(defs.OM_CNT_UNCORRECTABLE) - errors_before
    bench.check(errors == logged, f"{name}: uncorrectable counter moved by {errors}, {logged} halves read the entry")
    unknown = await top.counter(defs.OM_CNT_URPF_UNKNOWN) - unknown_before
    wanted = poisoned_sources(lookups)
    bench.check(unknown == wanted, f"{name}: unknown-verdict counter moved by {unknown}, {wanted} keys read the "
                                   "entry in their source half")
    seen = top.scoreboard.verdicts[urpf.UNKNOWN] - verdicts_before
    bench.check(seen == wanted, f"{name}: {seen} results with verdict unknown, {wanted} keys read the entry in "
                                "their source half")
    causes = await csr.read(defs.OM_REG_INT_STATUS)
    bench.check(causes >> defs.OM_INT_ECC_UNCORRECTABLE & 1 and top.irq.level == 1,
                f"{name}: INT_STATUS {causes:#x}, irq {top.irq.level} after uncorrectable errors")

    # the entry written again by an update, then the same keys answer from the table
    version = top.versions.latest
    commands = case["repair"](version) + [cmd.fence(rng.getrandbits(64), version=version, note="entry repaired")]
    posted = await top.ring.post(commands)
    await top.ring.wait_done(posted[-1], 20_000)
    bench.check(case["intact"](), f"{name}: the entry still holds the planted error after its command")
    await csr.write(defs.OM_REG_UELOG_PENDING, 1 << ram)
    await csr.write(defs.OM_REG_INT_STATUS, 1 << defs.OM_INT_ECC_UNCORRECTABLE)
    errors_before = await top.counter(defs.OM_CNT_UNCORRECTABLE)
    again = []
    for item in lookups:
        key = (item.vrf, item.family, item.address)
        again.append(Lookup(*key) if item.source is None else Lookup(*key, source=item.source,
                                                                     allow_default=item.allow_default))
    top.keys.offer(again)
    await top.drain()
    await bench.cycles(4)
    entries = await top.error_log(limit=32)
    errors = await top.counter(defs.OM_CNT_UNCORRECTABLE) - errors_before
    pending = await csr.read(defs.OM_REG_UELOG_PENDING)
    causes = await csr.read(defs.OM_REG_INT_STATUS)
    bench.check(not entries and errors == 0 and pending == 0 and not causes >> defs.OM_INT_ECC_UNCORRECTABLE & 1,
                f"{name}: after the repair, error log {entries[:4]}, uncorrectable counter moved by {errors}, "
                f"UELOG_PENDING {pending:#x}, INT_STATUS {causes:#x}")
    bench.check(top.irq.level == 0, f"{name}: irq high after the repair with the causes cleared")
    bench.notes.append(f"{name}: {len(lookups)} keys, {logged} halves read the entry ({logged - overflow} logged, "
                       f"{overflow} overflows), {wanted} unknown verdicts, {len(lookups)} keys again after the repair")


@cocotb.test()
async def source_entry_errors(dut):
    """An uncorrectable bin record, displacement entry and VRF default, in turn, each read by source halves."""
    top = Top(dut, "source_entry_errors", 97)
    bench = top.bench
    rng = top.rng
    await top.start()
    routes = generate_table(ipv6=400, ipv4=200, vrfs=2, seed=top.seed)
    vrfs = sorted({item.vrf for item in routes})
    default_vrf, default_family = vrfs[-1], rng.choice((IPV4, IPV6))
    routes = [item for item in routes if item.ident != (default_vrf, default_family, 0, 0)]
    routes.append(Route(default_vrf, default_family, 0, 0, DEFAULT_RESULT))
    fib = Fib(routes, top.geometry, seed=top.seed)
    await top.configure(shape=(fib.shape.width[0], fib.shape.width[1]),
                        int_enable=1 << defs.OM_INT_ECC_UNCORRECTABLE)
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    await top.load(fib, routes)
    backdoor = Backdoor(dut, top.log)
    bench.check(backdoor.record_banks and len(backdoor.displacement_banks) == 2 and backdoor.vrf_default_rams,
                f"found {len(backdoor.record_banks)} record banks, {len(backdoor.displacement_banks)} displacement "
                f"banks and {len(backdoor.vrf_default_rams)} VRF-default RAMs")
    where = Reads(fib)
    pool = sample_keys(routes, rng, 1500) + random_keys(rng, 300, vrfs)

    # bins with routes of the family and VRF that hold the most, apart from the VRF-default case
    groups = {}
    for item in fib.bins.values():
        if routes_of_bin(fib, item):
            groups.setdefault((item.vrf, item.family), []).append(item)
    bins = rng.choice(sorted((group for group in groups.values() if len(group) >= 8),
                             key=lambda group: (group[0].vrf, group[0].family)) or [max(groups.values(), key=len)])
    bins.sort(key=lambda item: item.slot)
    rng.shuffle(bins)
    bench.check(len(bins) >= 4, f"only {len(bins)} bins with routes in one VRF and family")

    # bin record
    record_bin = bins[0]
    slot = record_bin.slot
    record_data = fib.record_image(record_bin)
    record_codeword = rng.randrange(3)
    record_bits = sorted(rng.sample(range(72), 2))
    record_place = {}

    def plant_record():
        record_place["at"] = backdoor.flip_record(record_data, [(record_codeword, bit) for bit in record_bits])

    # keys of the next slots, and keys of the same bucket in other slots
    record_bucket = fib.directory.bucket_of(record_bin.key)
    neighbours = search(where, rng, record_bin.vrf, record_bin.family,
                        lambda read: read["record"] != slot and abs(read["record"] - slot) <= 2, 4)
    neighbours += search(where, rng, record_bin.vrf, record_bin.family,
                         lambda read: read["record"] != slot and read["bucket"] == record_bucket, 4)
    cases = [{
        "name": "bin record", "ram": RAM_RECORDS, "address": slot, "codeword": record_codeword, "bits": record_bits,
        "reads": lambda *key: where(*key)["record"] == slot,
        "sources": bin_keys(fib, record_bin, rng, 16), "neighbours": neighbours, "destinations_read": False,
        "plant": plant_record,
        "intact": lambda: backdoor.record_intact(*record_place["at"], record_data),
        "repair": lambda version: [cmd.record_write(slot, record_data, version=version, note="same record")],
    }]

    # displacement entry of the active bank, for a bucket whose pair no other bucket has; a flip that changes
    # nothing first makes the other bank active, so that the bank after the load and the other one alternate
    # with the seed
    pairs = fib.displacements()
    flips = sum(command.opcode == cmd.OP_FLIP for batch in initial_load(fib) for command in batch.commands)
    toggle = rng.random() < 0.5
    active = (flips + toggle) % 2
    unique = [item for item in bins[1:] if fib.directory.bucket_of(item.key) in pairs
              and list(pairs.values()).count(pairs[fib.directory.bucket_of(item.key)]) == 1]
    bench.check(unique, "no bin of the chosen VRF and family has a bucket with a pair of its own")
    bucket_bin = unique[0]
    bucket = fib.directory.bucket_of(bucket_bin.key)
    d0, d1 = pairs[bucket]
    displacement_data = image.displacement_entry(d0, d1)
    stored = backdoor.find_codeword(backdoor.displacement_banks, displacement_data)
    bench.check(sorted(bank for bank, _ in stored) == [0, 1],
                f"the pair of bucket {bucket} is stored at {stored}, expected once in each bank")
    displacement_at = next(address for bank, address in stored if bank == active)
    displacement_bits = sorted(rng.sample(range(72), 2))
    displacement_address = (active << top.geometry.bucket_bits) + bucket
    neighbours = search(where, rng, bucket_bin.vrf, bucket_bin.family,
                        lambda read: abs(read["bucket"] - bucket) in (1, 2), 8)

    async def toggle_bank():
        if toggle:
            version = top.versions.latest
            posted = await top.ring.post([cmd.flip([(bucket, d0, d1)], version=version, note="same pair"),
                                          cmd.fence(rng.getrandbits(64), version=version, note="bank toggled")])
            await top.ring.wait_done(posted[-1], 20_000)

    cases.append({
        "name": "displacement entry", "ram": RAM_DISPLACEMENT, "address": displacement_address, "codeword": 0,
        "bits": displacement_bits,
        "reads": lambda *key: where(*key)["bucket"] == bucket,
        "sources": bin_keys(fib, bucket_bin, rng, 16), "neighbours": neighbours, "destinations_read": False,
        "prepare": toggle_bank,
        "plant": lambda: backdoor.flip_codeword(backdoor.displacement_banks[active], displacement_at,
                                                displacement_data, displacement_bits),
        # the flip writes the inactive bank, toggles, and copies the entry back into the damaged one
        "intact": lambda: all(backdoor.codeword_intact(backdoor.displacement_banks[bank], address, displacement_data)
                              for bank, address in stored),
        "repair": lambda version: [cmd.flip([(bucket, d0, d1)], version=version, note="same pair")],
    })

    # VRF default, read by every lookup of its VRF and family, so by both halves of a key with uRPF
    index = image.vrf_default_index(default_vrf, default_family)
    default_data = image.vrf_default_entry(DEFAULT_RESULT)
    stored_default = backdoor.find_codeword(backdoor.vrf_default_rams, default_data)
    bench.check(len(stored_default) == 1, f"VRF default {index} is stored at {stored_default}")
    default_ram, default_at = stored_default[0]
    default_bits = sorted(rng.sample(range(72), 2))
    latest = top.versions.latest
    default_sources = [key for key in random_keys(rng, 400, [default_vrf], (default_family,))
                       if top.versions.answer(*key, latest) == (1, 0, DEFAULT_RESULT)]
    neighbours = [(vrf, family, rng.getrandbits(FAMILY_WIDTH[family]))
                  for vrf, family in ((default_vrf - 1, default_family), (default_vrf + 1, default_family),
                                      (default_vrf, 1 - default_family)) for _ in range(4) if 0 <= vrf < 4096]
    default_pool = pool + [key for key in sample_keys([item for item in routes if item.vrf == default_vrf
                                                       and item.family == default_family], rng, 40)]
    cases.append({
        "name": "VRF default", "ram": RAM_VRF_DEFAULTS, "address": index, "codeword": 0, "bits": default_bits,
        "reads": lambda *key: where(*key)["default"] == index,
        "sources": default_sources, "neighbours": neighbours, "destinations_read": True,
        "plant": lambda: backdoor.flip_codeword(backdoor.vrf_default_rams[default_ram], default_at, default_data,
                                                default_bits),
        "intact": lambda: backdoor.codeword_intact(backdoor.vrf_default_rams[default_ram], default_at,
                                                   default_data),
        "repair": lambda version: [cmd.entry_write(cmd.TABLE_VRF_DEFAULT, index, default_data, version=version,
                                                   note="same default")],
    })
    bench.notes.append(f"bins of VRF {bins[0].vrf} family {bins[0].family}, displacement bank {active} active "
                       f"{'after a flip' if toggle else 'after the load'}, VRF default of VRF {default_vrf} family "
                       f"{default_family}")

    for case in cases:
        await run_case(top, case, default_pool if case["ram"] == RAM_VRF_DEFAULTS else pool)
    await top.check_counters()
    top.finish()
