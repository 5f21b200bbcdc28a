"""Geometry, bin widths and prefix-length groups."""

import bisect
from dataclasses import dataclass, field
from itertools import combinations

from .routes import FAMILY_WIDTH, IPV4, IPV6, KEY_BITS, make_route
from .trie import FREE, Builder, BuildError

LEVELS = 8
ENGINES = 4
SPT_ENTRIES = 256
W_LIMITS = (8, 24)
W_DEFAULT = {IPV4: 16, IPV6: 23}
PEAK_SHARE = 0.2


@dataclass(frozen=True)
class Geometry:
    tile_bits: int
    word_bits: int
    record_bits: int
    bucket_bits: int

    @property
    def tiles(self):
        return 1 << self.tile_bits

    @property
    def tile_words(self):
        return 1 << self.word_bits

    @property
    def records(self):
        return 1 << self.record_bits


FULL = Geometry(4, 10, 14, 12)
SIM = Geometry(4, 8, 14, 12)
PNR = Geometry(1, 8, 10, 8)
GEOMETRIES = {"full": FULL, "sim": SIM, "pnr": PNR}


@dataclass
class Shape:
    width: dict = field(default_factory=lambda: dict(W_DEFAULT))
    groups: dict = field(default_factory=dict)  # family -> list of (low, high) or None, one per engine

    def group_of(self, family, length):
        for engine, span in enumerate(self.groups[family]):
            if span is not None and span[0] <= length <= span[1]:
                return engine
        raise ValueError(f"length {length} of family {family} has no group")

    def describe(self):
        lines = []
        for family in (IPV4, IPV6):
            spans = ", ".join("-" if span is None else f"/{span[0]}-/{span[1]}" for span in self.groups[family])
            lines.append(f"{'ipv4' if family == IPV4 else 'ipv6'}: W {self.width[family]}, groups {spans}")
        return "\n".join(lines)


def choose_groups(histogram, width, family_width, count=ENGINES):
    """Contiguous length ranges, one per engine, after the two prefix-length-sorting principles.

    A length holding a large share of the prefixes closes its group, and the groups are as balanced as that
    allows. The ranges cover every length from width to the family's width so later routes always have a group.
    """
    lengths = sorted(length for length in histogram if length >= width)
    if not lengths:
        return [(width, family_width)] + [None] * (count - 1)
    total = sum(histogram[length] for length in lengths)
    peaks = {length for length in lengths if histogram[length] >= PEAK_SHARE * total}
    groups = min(count, len(lengths))
    best = None
    for cuts in combinations(range(1, len(lengths)), groups - 1):
        bounds = (0,) + cuts + (len(lengths),)
        sizes = []
        ends = set()
        for start, stop in zip(bounds, bounds[1:]):
            sizes.append(sum(histogram[length] for length in lengths[start:stop]))
            ends.add(lengths[stop - 1])
        score = (len(peaks - ends), max(sizes), sum(size * size for size in sizes), cuts)
        if best is None or score < best[0]:
            best = (score, bounds)
    bounds = best[1]
    spans = []
    for index, (start, stop) in enumerate(zip(bounds, bounds[1:])):
        low = width if index == 0 else lengths[start]
        high = family_width if stop == len(lengths) else lengths[stop] - 1
        spans.append((low, high))
    return spans + [None] * (count - len(spans))


def bins_at(routes_by_family, family, width):
    return {(route.vrf, route.prefix >> (FAMILY_WIDTH[family] - width))
            for route in routes_by_family[family] if route.length >= width}


def expansion_costs(routes_by_family, family, width):
    """Bins of a family at a bin width, and for each short prefix the records it would need as default-only
    records if it got no short-prefix entry, largest first."""
    bins = bins_at(routes_by_family, family, width)
    by_vrf = {}
    for vrf, bits in bins:
        by_vrf.setdefault(vrf, []).append(bits)
    for values in by_vrf.values():
        values.sort()
    costs = []
    family_width = FAMILY_WIDTH[family]
    for route in routes_by_family[family]:
        if 0 < route.length < width:
            low = route.prefix >> (family_width - width)
            span = 1 << (width - route.length)
            present = by_vrf.get(route.vrf, [])
            inside = bisect.bisect_left(present, low + span) - bisect.bisect_left(present, low)
            costs.append(span - inside)
    costs.sort(reverse=True)
    return len(bins), costs


def records_needed(costs4, costs6):
    """Records for both families when the short-prefix table takes the prefixes that would cost most."""
    merged = sorted(costs4[1] + costs6[1], reverse=True)
    return costs4[0] + costs6[0] + sum(merged[SPT_ENTRIES:])


def choose_shape(routes, geometry, load=0.9, groups=ENGINES, width=None):
    """Bin width per family, lowered from the defaults until the records fit, and the length groups."""
    by_family = {IPV4: [], IPV6: []}
    for route in routes:
        by_family[route.family].append(route)
    width = dict(W_DEFAULT if width is None else width)
    budget = int(geometry.records * load)
    cache = {}

    def costs(family, value):
        if (family, value) not in cache:
            cache[(family, value)] = expansion_costs(by_family, family, value)
        return cache[(family, value)]

    def need(value4, value6):
        return records_needed(costs(IPV4, value4), costs(IPV6, value6))

    while need(width[IPV4], width[IPV6]) > budget:
        options = []
        if width[IPV4] > W_LIMITS[0] and by_family[IPV4]:
            options.append((need(width[IPV4] - 1, width[IPV6]), IPV4))
        if width[IPV6] > W_LIMITS[0] and by_family[IPV6]:
            options.append((need(width[IPV4], width[IPV6] - 1), IPV6))
        if not options:
            break
        width[min(options)[1]] -= 1
    shape = Shape(width=width)
    for family in (IPV4, IPV6):
        histogram = {}
        for route in by_family[family]:
            histogram[route.length] = histogram.get(route.length, 0) + 1
        shape.groups[family] = choose_groups(histogram, width[family], FAMILY_WIDTH[family], groups)
    return shape


def random_groups(rng, width, family_width, active):
    """Contiguous length ranges from width to the family's width, cut at random into active groups that sit on
    randomly chosen engines."""
    lengths = family_width - width + 1
    active = max(1, min(active, ENGINES, lengths))
    cuts = sorted(rng.sample(range(width + 1, family_width + 1), active - 1))
    bounds = [width] + cuts + [family_width + 1]
    spans = [(low, high - 1) for low, high in zip(bounds, bounds[1:])]
    engines = sorted(rng.sample(range(ENGINES), active))
    groups = [None] * ENGINES
    for engine, span in zip(engines, spans):
        groups[engine] = span
    return groups


def shaped_bins(rng, vrf, family, width, span, force=FREE, tile_words=256, bins=4, entries=(1, 12), shared=0.3,
                results=None):
    """Routes of a few bins whose trees the builder can make under force: each bin gets a cluster of prefixes
    with lengths in span, and a cluster that shares bits below the bin width makes nodes that skip bits. A bin
    whose tree cannot be built is drawn again, up to a limit."""
    family_width = FAMILY_WIDTH[family]
    low = max(span[0], width)
    high = span[1]
    builder = Builder(tile_words, force)
    routes = []
    used = set()
    attempts = 0
    while len(used) < bins and attempts < 20 * bins:
        attempts += 1
        bits = rng.getrandbits(width)
        if bits in used:
            continue
        base = bits << (family_width - width)
        common = 0
        if rng.random() < shared and high - width > 2:
            common = rng.randint(1, min(24, high - width - 1))
            base |= rng.getrandbits(common) << (family_width - width - common)
        cluster = {}
        for _ in range(rng.randint(*entries)):
            length = rng.randint(max(low, min(high, width + common)), high) if common else rng.randint(low, high)
            host = family_width - length
            free = max(0, length - width - common)
            prefix = base | ((rng.getrandbits(free) << host) if free else 0)
            prefix = prefix >> host << host
            result = rng.randrange(1 << 20) if results is None else results()
            cluster[(prefix, length)] = make_route(vrf, family, prefix, length, result)
        shift = KEY_BITS - family_width
        entries_of = [(item.prefix << shift, item.length, item.result) for item in cluster.values()]
        try:
            builder.build(entries_of, width, width, LEVELS)
        except BuildError:
            continue
        used.add(bits)
        routes += cluster.values()
    return routes
