"""Route sets and builder steps that force the corner shapes of the directed tests."""

from . import commands as cmd
from .hashing import gf_mul, hash_key, mix, slot_of
from .routes import FAMILY_WIDTH, IPV6, KEY_BITS, make_route, parse_prefix
from .trie import Leaf, Node

LEVELS = 8


def route(vrf, family, text, result):
    prefix, length = parse_prefix(family, text)
    return make_route(vrf, family, prefix, length, result)


def family_key(family, value):
    """Address in the family's own width from a left-aligned key value."""
    return value >> (KEY_BITS - FAMILY_WIDTH[family])


def bin_of(fib, item):
    width = fib.shape.width[item.family]
    return fib.bins.get(hash_key(item.vrf, item.family, item.key_value() >> (KEY_BITS - width)))


# split leaf

def split_leaf_routes(vrf, rng, base="2001:db8:4400::/48", lengths=(49, 50, 51, 52, 53, 54, 54, 54, 55, 56, 57, 58),
                      result=0x500):
    """Twelve nested prefixes under one /48, longer than it by 1 to 10 bits."""
    prefix, length = parse_prefix(IPV6, base)
    routes = []
    seen = set()
    for number, size in enumerate(lengths):
        while True:
            value = prefix | (rng.getrandbits(size - length) << (128 - size))
            if (value, size) not in seen:
                break
        seen.add((value, size))
        routes.append(make_route(vrf, IPV6, value, size, result + number))
    return routes


def split_leaf(fib, routes):
    """(bin, engine, leaf) of the routes' tree when it is one leaf of four words ending at level 7, else None."""
    item = bin_of(fib, routes[0])
    if item is None:
        return None
    engine = fib.shape.group_of(IPV6, routes[0].length)
    tree = item.trees[engine]
    root = item.roots[engine]
    if not isinstance(tree, Leaf) or len(tree.entries) != len(routes) or len(tree.words) != 4:
        return None
    if root is None or root[1] + len(tree.words) - 1 != LEVELS - 1:
        return None
    return item, engine, tree


# nodes that skip bits

def loopback_routes(vrf, base="2001:db8:77::", count=9, result=0x1280):
    """A /124 and count /128 loopbacks inside it."""
    prefix, _ = parse_prefix(IPV6, base + "/124")
    routes = [make_route(vrf, IPV6, prefix, 124, result)]
    routes += [make_route(vrf, IPV6, prefix | index, 128, result + index) for index in range(1, count + 1)]
    return routes


def dense_127_routes(vrf, rng, base="2001:db8:75::/112", count=400, result=0x2000):
    """A /112 and count /127 routes picked from its 2^15 /127 blocks."""
    prefix, _ = parse_prefix(IPV6, base)
    picks = sorted(rng.sample(range(1 << 15), count))
    routes = [make_route(vrf, IPV6, prefix, 112, result)]
    routes += [make_route(vrf, IPV6, prefix | (index << 1), 127, result + 1 + number)
               for number, index in enumerate(picks)]
    return routes


def skipping_nodes(tree, checked):
    """(node, positions skipped) for every node below checked whose offset lies past the positions above it."""
    found = []

    def walk(item, depth):
        if isinstance(item, Node):
            if item.offset > depth:
                found.append((item, item.offset - depth))
            for child in item.children:
                walk(child, item.offset + item.stride)

    walk(tree, checked)
    return found


def skipped_bit_keys(routes, rng, low, high, count):
    """Keys equal to a route's prefix except one flipped bit in positions low to high - 1, which a node above
    the route's leaf skips, so that the leaf alone must reject them."""
    keys = []
    for _ in range(count):
        item = routes[rng.randrange(len(routes))]
        position = rng.randrange(low, high)
        width = FAMILY_WIDTH[item.family]
        address = item.prefix ^ (1 << (width - 1 - position))
        keys.append((item.vrf, item.family, address))
    return keys


# displacement flips

def free_pair(directory, keys, rng, tries=4096, pinned=None):
    """A (d0, d1) that maps every key to a distinct slot free in the builder's view, and pinned (key, slot), when
    given, to that slot."""
    mask = directory.records - 1
    hashes = [mix(key)[1:] for key in keys]
    for _ in range(tries):
        d0 = rng.randrange(1, 1 << 14)
        if pinned is not None:
            key, slot = pinned
            _, h1, h2 = mix(key)
            d1 = (h1 ^ gf_mul(d0, h2) ^ slot) & mask
        else:
            d1 = rng.randrange(directory.records)
        slots = [slot_of(h1, h2, d0, d1, directory.record_bits) for h1, h2 in hashes]
        if len(set(slots)) == len(slots) and not any(directory.busy(slot) for slot in slots):
            if pinned is None or pinned[1] not in slots:
                return d0, d1
    return None


def redisplace(planner, bucket, pair, note="forced flip"):
    """Plan a flip of a bucket to pair, as the planner does for an insert: records at the new slots, then the
    flip; the old slots are vacated and written invalid after the next fence. Returns the moves."""
    fib = planner.fib
    directory = fib.directory
    members = sorted(directory.members[bucket])
    moves = []
    for key in members:
        _, h1, h2 = mix(key)
        moves.append((key, directory.slot[key], slot_of(h1, h2, pair[0], pair[1], directory.record_bits)))
    for _, _, new_slot in moves:
        if directory.busy(new_slot):
            raise ValueError(f"slot {new_slot} of the new displacement is not free")
    for key, old_slot, _ in moves:
        del directory.owner[old_slot]
        directory.held.add(old_slot)
    for key, old_slot, new_slot in moves:
        directory.slot[key] = new_slot
        directory.owner[new_slot] = key
        directory._take(new_slot)
        item = fib.bins[key]
        item.slot = new_slot
        planner.emit(cmd.record_write(new_slot, fib.record_image(item), note="moved bin record"))
        planner.vacated_slots.append(old_slot)
    directory.displacement[bucket] = pair
    planner.emit(cmd.flip([(bucket, pair[0], pair[1])], note=note))
    return moves


def bucket_routes(rng, vrf, family, width, bucket_bits, bins, length, result, per_bin=2):
    """Routes of the given length in bins chosen to share one bucket, so that a flip moves several bins."""
    family_width = FAMILY_WIDTH[family]
    mask = (1 << bucket_bits) - 1
    first = rng.getrandbits(width)
    bucket = mix(hash_key(vrf, family, first))[0] & mask
    chosen = [first]
    while len(chosen) < bins:
        bits = rng.getrandbits(width)
        if bits not in chosen and mix(hash_key(vrf, family, bits))[0] & mask == bucket:
            chosen.append(bits)
    prefixes = set()
    for bits in chosen:
        while len(prefixes) < per_bin * (chosen.index(bits) + 1):
            prefixes.add((bits << (length - width) | rng.getrandbits(length - width)) << (family_width - length))
    return [make_route(vrf, family, prefix, length, result + number) for number, prefix in enumerate(sorted(prefixes))]


def crowded_buckets(fib, members=2):
    """Buckets with at least members bins, largest first."""
    directory = fib.directory
    found = [bucket for bucket, keys in directory.members.items() if len(keys) >= members]
    return sorted(found, key=lambda bucket: (-len(directory.members[bucket]), bucket))


def bin_routes(fib, key):
    """Routes of the table that live in the bin of key (its long prefixes)."""
    vrf, family, bits = key >> 25, key >> 24 & 1, key & 0xFFFFFF
    width = fib.shape.width[family]
    return [item for item in fib.routes.values()
            if item.vrf == vrf and item.family == family and item.length >= width
            and item.key_value() >> (KEY_BITS - width) == bits]
