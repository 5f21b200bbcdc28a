"""Self-checks: images and command streams against the versioned brute force."""

from . import commands as cmd
from . import ecmp
from .device import Device
from .routes import FAMILY_WIDTH, IPV6, Route
from .walker import HIT, MISS, Walker


def expected(answer):
    return (HIT, answer.length, answer.result) if answer.hit else (MISS, 0, 0)


def sample_keys(routes, rng, count, vrfs=None):
    """Keys inside random prefixes (mostly at random depth below them), some fully random, some in other VRFs."""
    routes = list(routes)
    vrfs = sorted(vrfs or {route.vrf for route in routes} or {0})
    return [sample_key(routes, rng, vrfs) for _ in range(count)]


def sample_key(routes, rng, vrfs):
    """One key of sample_keys, from a list of routes and the sorted VRFs."""
    route = routes[rng.randrange(len(routes))] if routes else Route(0, IPV6, 0, 0, 0)
    width = FAMILY_WIDTH[route.family]
    host = width - route.length
    pick = rng.random()
    if pick < 0.1:
        address = rng.getrandbits(width)
    elif pick < 0.2 and host:
        address = route.prefix | ((1 << host) - 1)
    else:
        address = route.prefix | (rng.getrandbits(host) if host else 0)
    vrf = route.vrf if rng.random() < 0.95 else vrfs[rng.randrange(len(vrfs))]
    return vrf, route.family, address


def route_keys(route, rng, count=3):
    width = FAMILY_WIDTH[route.family]
    host = width - route.length
    keys = [(route.vrf, route.family, route.prefix)]
    for _ in range(count - 1):
        keys.append((route.vrf, route.family, route.prefix | (rng.getrandbits(host) if host else 0)))
    return keys


def compare(walker, lpm, keys, versions):
    """Keys whose walker answer is not the brute-force answer of any of the versions."""
    bad = []
    for vrf, family, address in keys:
        got = walker.lookup(vrf, family, address)
        allowed = {expected(lpm.lookup(vrf, family, address, version)) for version in versions}
        if got not in allowed:
            bad.append(((vrf, family, address), got, sorted(allowed)))
    return bad


def device_for(fib):
    geometry = fib.geometry
    return Device(geometry.tile_bits, geometry.word_bits, geometry.record_bits, geometry.bucket_bits,
                  fib.shape.width)


def run_batches(device, batches, lpm, keys, strict=True, batch_keys=None):
    """Execute batches; after the posted writes of a batch (applied before any of its commits) every key must
    still give the version before the batch, after each commit its own version or the one before, and after the
    fence the batch's last version. batch_keys, when given, adds keys per batch number. Returns (errors,
    mismatches)."""
    walker = Walker(device.image)
    errors = []
    mismatches = []
    for number, batch in enumerate(batches):
        watched = keys + (batch_keys.get(number, []) if batch_keys else [])
        before = batch.base_version
        if strict:
            for command in batch.commands:
                if command.opcode == 0x01 and not command.commit:
                    for level, tile, word, data, _ in device.posted_writes(command.beats):
                        device.image.words[(level, tile, word)] = data
            for item in compare(walker, lpm, watched, [before]):
                mismatches.append((number, "after posted writes", item))
        for index, command in enumerate(batch.commands):
            code = device.execute(command.beats)
            if code:
                errors.append((number, index, code))
            if strict and command.commit:
                versions = sorted({max(command.version - 1, 0), command.version})
                for item in compare(walker, lpm, watched, versions):
                    mismatches.append((number, f"after command {index} ({command.note})", item))
        for item in compare(walker, lpm, watched, [batch.last_version]):
            mismatches.append((number, "after fence", item))
    return errors, mismatches


def keys_by_batch(batches, updates_by_version, rng, per_route=3):
    """Keys inside the routes that each batch changes."""
    out = {}
    for number, batch in enumerate(batches):
        keys = []
        for version in range(batch.base_version + 1, batch.last_version + 1):
            for route in updates_by_version.get(version, []):
                keys.extend(route_keys(route, rng, per_route))
        out[number] = keys
    return out


def random_updates(lpm, rng, count, distribution_routes, family=None):
    """Route changes against the latest version: deletes of present routes, result changes, and adds of
    new prefixes shaped like the table's own (siblings and children of present ones)."""
    present = lpm.routes_at(lpm.latest)
    if family is not None:
        present = [route for route in present if route.family == family]
    idents = {route[:4] for route in present}
    updates = []
    for _ in range(count):
        pick = rng.random()
        if pick < 0.35 and present:
            route = present.pop(rng.randrange(len(present)))
            idents.discard(route.ident)
            updates.append((False, route))
            continue
        if pick < 0.5 and present:
            route = present[rng.randrange(len(present))]
            updates.append((True, route._replace(result=rng.randrange(1 << 20))))
            continue
        base = distribution_routes[rng.randrange(len(distribution_routes))]
        width = FAMILY_WIDTH[base.family]
        length = min(width, max(0, base.length + rng.choice((-8, -1, 0, 0, 1, 2, 8))))
        prefix = 0
        if length:
            low = max(0, length - 8)
            noise = rng.getrandbits(length - low) << (width - length) if rng.random() < 0.7 else 0
            prefix = (base.prefix ^ noise) & (((1 << length) - 1) << (width - length))
        route = Route(base.vrf, base.family, length, prefix, rng.randrange(1 << 20))
        if route.ident in idents:
            continue
        idents.add(route.ident)
        present.append(route)
        updates.append((True, route))
    return updates


def group_answers(device, probes, window):
    """Resolution by the device's tables of a hit on each probed group: (group number, mixed hash) pairs."""
    readers = ecmp.table_readers(device.image.groups, device.image.members)
    bits = device.ecmp_geometry.group_bits
    return [ecmp.resolve((ecmp.HIT, 16, window.index_of(number)), mixed, window, bits, *readers).answer
            for number, mixed in probes]


def versioned_answers(lpm, probes, window, version, group_bits):
    return [lpm.resolve((ecmp.HIT, 16, window.index_of(number)), version, mixed, window, group_bits).answer
            for number, mixed in probes]


def run_group_batches(device, batches, lpm, probes, window):
    """Execute batches of group and member commands. The posted member words of a batch are applied first and
    must change nothing; after each commit every probe must answer as the commit's version or the one before,
    and after the fence as the batch's last version. Returns (errors, mismatches)."""
    bits = device.ecmp_geometry.group_bits
    errors = []
    mismatches = []

    def check(number, where, versions):
        got = group_answers(device, probes, window)
        allowed = [set() for _ in probes]
        for version in versions:
            for index, answer in enumerate(versioned_answers(lpm, probes, window, version, bits)):
                allowed[index].add(answer)
        for index, answer in enumerate(got):
            if answer not in allowed[index]:
                mismatches.append((number, where, probes[index], answer, sorted(allowed[index])))

    for number, batch in enumerate(batches):
        for command in batch.commands:
            if command.opcode == cmd.OP_MEMBER and not command.commit:
                code = device.execute(command.beats)
                if code:
                    errors.append((number, command.note, code))
        check(number, "after posted words", [batch.base_version])
        for index, command in enumerate(batch.commands):
            code = device.execute(command.beats)
            if code:
                errors.append((number, index, code))
            if command.commit:
                check(number, f"after command {index} ({command.note})",
                      sorted({max(command.version - 1, 0), command.version}))
        check(number, "after fence", [batch.last_version])
    return errors, mismatches
