"""Synthetic forwarding tables.

IPv4-style prefixes are drawn from a length distribution over clustered /16 blocks, with a share of them nested
under shorter prefixes. An IPv6 table is made from an IPv4-style table one prefix for one prefix, as the SHIP
document does for its synthetic tables: the /16 block of an IPv4-style prefix gets its own /32 allocation inside a
registry pool, and the IPv4 bits below /16 are spread over the IPv6 bits below /32 so that /24 lands on /48. The
distribution file gives the IPv6 length of every IPv4 length. Everything is deterministic from the seed.
"""

import argparse
import bisect
import random
from pathlib import Path

from .routes import IPV4, IPV6, RESULT_LIMIT, Route, write_routes

DISTRIBUTION = Path(__file__).resolve().parents[2] / "tests" / "cases" / "prefix_lengths.txt"

MASK64 = (1 << 64) - 1

# registry pools as (top 12 bits, weight)
POOLS = ((0x200, 6), (0x240, 24), (0x260, 25), (0x280, 8), (0x2A0, 34), (0x2C0, 3))

# reserved IPv4 first octets
RESERVED_OCTETS = {0, 10, 127}

NEST_SHARE = 0.3
PREFIXES_PER_BLOCK = 10
MAIN_VRF_SHARE = 0.6
DEFAULT_ROUTE_SHARE = 0.5


def read_distribution(path=DISTRIBUTION):
    rows = []
    with open(path) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if not fields:
                continue
            if len(fields) != 3:
                raise ValueError(f"{path}: bad line {line.strip()!r}")
            rows.append(tuple(int(field) for field in fields))
    lengths6 = [row[2] for row in rows]
    if any(b <= a for a, b in zip(lengths6, lengths6[1:])):
        raise ValueError(f"{path}: IPv6 lengths must rise strictly")
    return rows


def mix64(value):
    value = (value + 0x9E3779B97F4A7C15) & MASK64
    value = ((value ^ (value >> 30)) * 0xBF58476D1CE4E5B9) & MASK64
    value = ((value ^ (value >> 27)) * 0x94D049BB133111EB) & MASK64
    return value ^ (value >> 31)


class Ipv4Style:
    """Unique IPv4-style prefixes clustered in /16 blocks."""

    def __init__(self, rng, distribution, count):
        self.rng = rng
        self.lengths = [row[0] for row in distribution]
        self.cumulative = []
        total = 0
        for row in distribution:
            total += row[1]
            self.cumulative.append(total)

        # active blocks with heavy-tailed popularity
        octets = [octet for octet in range(1, 224) if octet not in RESERVED_OCTETS]
        octet_weight = {octet: rng.paretovariate(1.0) for octet in octets}
        octet_cumulative = []
        running = 0.0
        for octet in octets:
            running += octet_weight[octet]
            octet_cumulative.append(running)
        wanted = max(16, count // PREFIXES_PER_BLOCK)
        blocks = set()
        while len(blocks) < wanted:
            octet = octets[bisect.bisect(octet_cumulative, rng.random() * running)]
            blocks.add((octet << 8) | rng.randrange(256))
        self.blocks = sorted(blocks)
        self.block_cumulative = []
        running = 0.0
        for _ in self.blocks:
            running += rng.paretovariate(1.3)
            self.block_cumulative.append(running)
        self.block_total = running

    def _length(self):
        index = bisect.bisect(self.cumulative, self.rng.random() * self.cumulative[-1])
        return self.lengths[min(index, len(self.lengths) - 1)]

    def generate(self, count, accept=None):
        """List of (length, prefix, parent) triples, parent being the (length, prefix) a nested prefix was drawn
        under or None; accept may refuse a triple (for example a mapping collision)."""
        rng = self.rng
        seen = set()
        by_length = {length: [] for length in range(16, 33)}
        out = []
        while len(out) < count:
            length = self._length()
            parent = None
            if length <= 16:
                block = self.blocks[rng.randrange(len(self.blocks))]
                prefix = (block << 16) >> (32 - length) << (32 - length)
            else:
                parents = [size for size in range(16, length) if by_length[size]]
                if parents and rng.random() < NEST_SHARE:
                    size = parents[rng.randrange(len(parents))]
                    parent = (size, by_length[size][rng.randrange(len(by_length[size]))])
                    low = rng.getrandbits(length - size) << (32 - length)
                    prefix = parent[1] | low
                else:
                    index = bisect.bisect(self.block_cumulative, rng.random() * self.block_total)
                    block = self.blocks[min(index, len(self.blocks) - 1)]
                    prefix = (block << 16) | (rng.getrandbits(length - 16) << (32 - length))
            if (length, prefix) in seen:
                continue
            if accept is not None and not accept(length, prefix, parent):
                continue
            seen.add((length, prefix))
            if length >= 16:
                by_length[length].append(prefix)
            out.append((length, prefix, parent))
        return out


class Ipv6Mapping:
    """One-to-one map from IPv4-style prefixes to IPv6 prefixes."""

    def __init__(self, rng, distribution):
        self.rng = rng
        self.length6 = {row[0]: row[2] for row in distribution}
        if self.length6.get(16) != 32:
            raise ValueError("the distribution must map IPv4 /16 to IPv6 /32")
        self.salt = rng.getrandbits(64)
        pool_total = sum(weight for _, weight in POOLS)
        self.pool_of_octet = {}
        for octet in range(256):
            pick = rng.random() * pool_total
            for index, (_, weight) in enumerate(POOLS):
                pick -= weight
                if pick < 0:
                    break
            self.pool_of_octet[octet] = index
        self.cursor = [rng.getrandbits(20) for _ in POOLS]
        self.allocation = {}
        self.used = set()
        self.taken = set()
        self.images = {}

    def _allocate(self, block):
        top = self.allocation.get(block)
        if top is not None:
            return top
        rng = self.rng
        pool = self.pool_of_octet[block >> 8]
        while True:
            # registries hand out /32s in runs of neighbouring /29 reservations, with jumps between runs
            if rng.random() < 0.6:
                self.cursor[pool] = (self.cursor[pool] + 8 * (1 + rng.randrange(4))) & 0xFFFFF
            else:
                self.cursor[pool] = rng.getrandbits(20)
            top = (POOLS[pool][0] << 20) | self.cursor[pool]
            if top not in self.used:
                break
        self.used.add(top)
        self.allocation[block] = top
        return top

    def map(self, length, prefix, parent=None):
        """IPv6 (length, prefix) of an IPv4-style prefix, or None when the image is already taken.

        Below /16 the IPv4 bits follow the /32 allocation (or the parent's image for a nested prefix) without a
        gap, and the bits up to the IPv6 length are filler drawn from the prefix, the way sites are numbered
        inside a provider block.
        """
        length6 = self.length6[length]
        top = self._allocate(prefix >> 16)
        if length <= 16:
            value = top >> (32 - length6) if length6 < 32 else top
        else:
            if parent is not None and parent in self.images:
                base_length4, _ = parent
                base_length6, base = self.images[parent]
                value = base >> (128 - base_length6)
            else:
                base_length4, base_length6, value = 16, 32, top
            extra = length - base_length4
            value = (value << extra) | ((prefix >> (32 - length)) & ((1 << extra) - 1))
            filler_bits = length6 - base_length6 - extra
            if filler_bits < 0:
                raise ValueError(f"IPv6 lengths rise too slowly after /{base_length4}")
            if filler_bits:
                filler = mix64((prefix << 6 | length) ^ self.salt) | (mix64(prefix ^ ~self.salt) << 64)
                value = (value << filler_bits) | (filler & ((1 << filler_bits) - 1))
        image = (length6, value << (128 - length6))
        if image in self.taken:
            return None
        return image

    def claim(self, length, prefix, image):
        self.taken.add(image)
        self.images[(length, prefix)] = image


def _results(rng, count):
    return [rng.randrange(RESULT_LIMIT) for _ in range(count)]


def _vrf_sizes(total, vrfs):
    if vrfs == 1:
        return [total]
    main = int(total * MAIN_VRF_SHARE)
    rest = total - main
    sizes = [main] + [rest // (vrfs - 1)] * (vrfs - 1)
    sizes[-1] += total - sum(sizes)
    return sizes


def generate_family(rng, distribution, family, count, vrf_ids, defaults):
    routes = []
    for vrf, size in zip(vrf_ids, _vrf_sizes(count, len(vrf_ids))):
        default = defaults and rng.random() < DEFAULT_ROUTE_SHARE and size > 0
        body = size - 1 if default else size
        source = Ipv4Style(random.Random(rng.getrandbits(64)), distribution, body)
        if family == IPV4:
            pairs = [(length, prefix) for length, prefix, _ in source.generate(body)]
        else:
            mapping = Ipv6Mapping(random.Random(rng.getrandbits(64)), distribution)
            pairs = []

            def accept(length, prefix, parent):
                image = mapping.map(length, prefix, parent)
                if image is None:
                    return False
                mapping.claim(length, prefix, image)
                pairs.append(image)
                return True

            source.generate(body, accept)
        results = _results(rng, len(pairs) + 1)
        for (length, prefix), result in zip(pairs, results):
            routes.append(Route(vrf, family, length, prefix, result))
        if default:
            routes.append(Route(vrf, family, 0, 0, results[-1]))
    return routes


def generate_table(ipv6=0, ipv4=0, vrfs=1, seed=1, defaults=True, distribution=None):
    """Routes of a synthetic table: ipv6 and ipv4 prefixes in all, spread over vrfs VRFs."""
    if distribution is None:
        distribution = read_distribution()
    rng = random.Random(seed)
    vrf_ids = [0] + sorted(rng.sample(range(1, 4096), vrfs - 1))
    routes = []
    if ipv6:
        routes += generate_family(rng, distribution, IPV6, ipv6, vrf_ids, defaults)
    if ipv4:
        routes += generate_family(rng, distribution, IPV4, ipv4, vrf_ids, defaults)
    routes.sort(key=lambda route: (route.vrf, route.family, route.length, route.prefix))
    return routes


def group_routes(routes, rng, share, window_base, numbers, extra_indices=()):
    """The routes with a share of them, drawn at random, turned into ECMP group routes: result index
    window_base × 4,096 plus a group number drawn from numbers. Each of extra_indices (window edges, say) goes
    to one more route."""
    routes = list(routes)
    picked = rng.sample(range(len(routes)), min(len(routes), int(share * len(routes)) + len(extra_indices)))
    first = window_base << 12
    for position, index in enumerate(picked):
        if position < len(extra_indices):
            result = extra_indices[position]
        else:
            result = first + numbers[rng.randrange(len(numbers))]
        routes[index] = routes[index]._replace(result=result)
    return routes


def length_histogram(routes, family):
    histogram = {}
    for route in routes:
        if route.family == family:
            histogram[route.length] = histogram.get(route.length, 0) + 1
    return dict(sorted(histogram.items()))


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write a synthetic route list.")
    parser.add_argument("--ipv6", type=int, default=0, help="IPv6 prefixes in all")
    parser.add_argument("--ipv4", type=int, default=0, help="IPv4 prefixes in all")
    parser.add_argument("--vrfs", type=int, default=1)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--no-defaults", action="store_true", help="leave out /0 routes")
    parser.add_argument("--distribution", type=Path, default=DISTRIBUTION)
    parser.add_argument("--histogram", action="store_true")
    parser.add_argument("output", type=Path)
    args = parser.parse_args(argv)
    routes = generate_table(args.ipv6, args.ipv4, args.vrfs, args.seed, not args.no_defaults,
                            read_distribution(args.distribution))
    header = (f"generated by omodel.tablegen: ipv6 {args.ipv6}, ipv4 {args.ipv4}, vrfs {args.vrfs}, "
              f"seed {args.seed}")
    write_routes(args.output, routes, header)
    if args.histogram:
        for family, name in ((IPV6, "ipv6"), (IPV4, "ipv4")):
            histogram = length_histogram(routes, family)
            if histogram:
                print(name, " ".join(f"/{length}:{count}" for length, count in histogram.items()))


if __name__ == "__main__":
    main()
