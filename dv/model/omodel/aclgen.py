"""Synthetic ACLs after the method of ClassBench (Taylor and Turner, "ClassBench: A Packet Classification
Benchmark"): a protocol distribution, port-pair classes for TCP and UDP rules (wildcard, high ports, low ports,
arbitrary range, exact port), a joint prefix-pair length distribution, and addresses drawn from clustered trees so
that prefixes nest. The seed parameters of the acl-, fw- and ipc-like kinds are our own files in tests/cases.

An IPv6 list is derived from an IPv4-style list rule for rule. Prefix lengths follow the IPv6 column of the route
generator's length file, and every IPv4 bit is followed by filler bits drawn from the bits before it, so that one
prefix contains another in IPv6 exactly when it does in IPv4. ICMP becomes ICMPv6. Everything is deterministic
from the seed.
"""

import argparse
import bisect
import json
import random
from pathlib import Path

from .acl import PORT_MAX, PROTOCOL_NAMES, Acl, make_rule, wildcard_rule, write_acls
from .routes import IPV4, IPV6
from .tablegen import DISTRIBUTION, mix64, read_distribution

CASES = Path(__file__).resolve().parents[2] / "tests" / "cases"
KINDS = ("acl", "fw", "ipc")
PORT_CLASSES = ("wc", "hi", "lo", "ar", "em")
PORTED_PROTOCOLS = (6, 17)
HIGH_PORTS = (1024, PORT_MAX)
LOW_PORTS = (0, 1023)
RULE_STEP = 10

# IPv6 lengths of the IPv4 lengths that the route length file leaves out
EXTRA_LENGTHS6 = {0: 0, 1: 4, 2: 6, 3: 8, 4: 10, 5: 12, 6: 13, 7: 14, 31: 127, 32: 128}
# the first IPv4 bit is preceded by these three bits, which put every image in 2000::/3
GLOBAL_UNICAST = 0b001

# the fit target: six IPv4 ACLs and two IPv6 ACLs of 256 rules, 1,536 and 512 rules in all
FIT_LAYOUT = tuple((number, IPV4, 256) for number in range(6)) + tuple((number, IPV6, 256) for number in (6, 7))


def seed_path(kind):
    return CASES / f"acl_seed_{kind}.json"


def read_seed(kind=None, path=None):
    """Seed parameters of a kind (acl, fw, ipc), checked."""
    path = Path(path) if path else seed_path(kind)
    with open(path) as handle:
        seed = json.load(handle)
    for name in ("protocols", "port_pairs", "exact_ports", "exact_random", "ranges", "range_random",
                 "prefix_pairs", "branching", "catch_all"):
        if name not in seed:
            raise ValueError(f"{path}: no {name}")
    for name, weight in seed["protocols"]:
        if name != "any" and name not in PROTOCOL_NAMES:
            raise ValueError(f"{path}: unknown protocol {name}")
    for source, destination, _ in seed["port_pairs"]:
        if source not in PORT_CLASSES or destination not in PORT_CLASSES:
            raise ValueError(f"{path}: unknown port class in {source}/{destination}")
    for low, high, _ in seed["ranges"]:
        if not 0 <= low <= high <= PORT_MAX:
            raise ValueError(f"{path}: bad range {low}..{high}")
    for source, destination, _ in seed["prefix_pairs"]:
        if not (0 <= source <= 32 and 0 <= destination <= 32):
            raise ValueError(f"{path}: bad prefix pair {source}/{destination}")
    for side in ("source", "destination"):
        if len(seed["branching"][side]) != 4 or min(seed["branching"][side]) < 1:
            raise ValueError(f"{path}: branching of {side} needs four counts of at least one")
    return seed


class Weighted:
    def __init__(self, items):
        items = [(value, weight) for value, weight in items if weight > 0]
        self.values = [value for value, _ in items]
        self.cumulative = []
        total = 0
        for _, weight in items:
            total += weight
            self.cumulative.append(total)
        self.total = total

    def draw(self, rng):
        return self.values[bisect.bisect(self.cumulative, rng.random() * self.total)]


class AddressTree:
    """IPv4-style addresses clustered octet by octet; a node at depth k has branching[k] children, the first ones
    drawn most often, so prefixes of different lengths often sit on one path and nest."""

    def __init__(self, rng, branching):
        self.rng = rng
        self.branching = branching
        self.children = {}

    def _child(self, path):
        choices = self.children.get(path)
        if choices is None:
            depth = len(path)
            count = self.branching[depth]
            if depth == 0:
                pool = [octet for octet in range(1, 224) if octet != 127]
            else:
                pool = range(256)
            choices = self.rng.sample(pool, count)
            self.children[path] = choices
        weights = [1.0 / (index + 1) for index in range(len(choices))]
        pick = self.rng.random() * sum(weights)
        for choice, weight in zip(choices, weights):
            pick -= weight
            if pick < 0:
                return choice
        return choices[-1]

    def prefix(self, length):
        path = ()
        for _ in range(-(-length // 8)):
            path += (self._child(path),)
        value = 0
        for octet in path + (0,) * (4 - len(path)):
            value = (value << 8) | octet
        return value >> (32 - length) << (32 - length)


def _ports(rng, seed, port_class, exact, ranges):
    if port_class == "wc":
        return 0, PORT_MAX
    if port_class == "hi":
        return HIGH_PORTS
    if port_class == "lo":
        return LOW_PORTS
    if port_class == "em":
        port = exact.draw(rng)
        if port is None:
            port = rng.randrange(1024, PORT_MAX + 1)
        return port, port
    span = ranges.draw(rng)
    if span is None:
        width = int(2 ** rng.uniform(1, 12))
        low = rng.randrange(1, PORT_MAX - width + 2)
        return low, low + width - 1
    return span


def _specified_bits(rule):
    bits = rule.source_length + rule.destination_length + (8 if rule.protocol is not None else 0)
    for low, high in ((rule.source_low, rule.source_high), (rule.destination_low, rule.destination_high)):
        bits += 16 - (high - low + 1).bit_length() + 1
    return bits


def generate_ipv4_style(kind, size, rng, seed=None):
    """An IPv4 ACL of size rules (the trailing catch-all rule included), most specific rules first."""
    seed = seed or read_seed(kind)
    protocols = Weighted([(None if name == "any" else PROTOCOL_NAMES[name], weight)
                          for name, weight in seed["protocols"]])
    port_pairs = Weighted([((source, destination), weight) for source, destination, weight in seed["port_pairs"]])
    exact = Weighted([(port, weight) for port, weight in seed["exact_ports"]] + [(None, seed["exact_random"])])
    ranges = Weighted([((low, high), weight) for low, high, weight in seed["ranges"]] +
                      [(None, seed["range_random"])])
    pairs = Weighted([((source, destination), weight) for source, destination, weight in seed["prefix_pairs"]])
    sources = AddressTree(rng, seed["branching"]["source"])
    destinations = AddressTree(rng, seed["branching"]["destination"])
    catch_all = size > 0 and rng.random() < seed["catch_all"]
    body = size - 1 if catch_all else size

    drawn = []
    seen = set()
    attempts = 0
    while len(drawn) < body:
        attempts += 1
        if attempts > 100 * (body + 10):
            raise RuntimeError(f"{kind}: cannot draw {body} distinct rules")
        protocol = protocols.draw(rng)
        source_class, destination_class = port_pairs.draw(rng) if protocol in PORTED_PROTOCOLS else ("wc", "wc")
        source_ports = _ports(rng, seed, source_class, exact, ranges)
        destination_ports = _ports(rng, seed, destination_class, exact, ranges)
        source_length, destination_length = pairs.draw(rng)
        rule = make_rule(0, IPV4, sources.prefix(source_length), source_length,
                         destinations.prefix(destination_length), destination_length,
                         source_ports, destination_ports, protocol)
        if rule.is_wildcard() or rule.match_fields in seen:
            continue
        seen.add(rule.match_fields)
        drawn.append(rule)

    drawn.sort(key=_specified_bits, reverse=True)
    step = max(1, min(RULE_STEP, 0xFFFF // max(1, size)))
    rules = [rule._replace(number=step * (index + 1)) for index, rule in enumerate(drawn)]
    if catch_all:
        rules.append(wildcard_rule(step * size, IPV4))
    return Acl(IPV4, rules)


class PrefixSpread:
    """Containment-keeping map of IPv4 prefixes to IPv6 prefixes."""

    def __init__(self, salt, distribution=None):
        distribution = distribution or read_distribution(DISTRIBUTION)
        lengths = dict(EXTRA_LENGTHS6)
        lengths.update({row[0]: row[2] for row in distribution})
        self.length6 = [lengths[length] for length in range(33)]
        if any(b <= a for a, b in zip(self.length6, self.length6[1:])) or self.length6[32] != 128:
            raise ValueError("IPv6 lengths must rise strictly from /0 to /128")
        if self.length6[1] != 4:
            raise ValueError("the first IPv4 bit must land on IPv6 bit 3")
        self.salt = salt

    def _filler(self, position, head, bits):
        if position == 0:
            return GLOBAL_UNICAST
        value = mix64((head << 6 | position) ^ self.salt) | mix64(head ^ ~self.salt ^ position) << 64
        return value & ((1 << bits) - 1)

    def map(self, value, length):
        """(IPv6 prefix value, length) of an IPv4 prefix."""
        out = 0
        for position in range(length):
            bits = self.length6[position + 1] - self.length6[position] - 1
            head = value >> (32 - position)
            out = (out << bits) | self._filler(position, head, bits)
            out = (out << 1) | ((value >> (31 - position)) & 1)
        length6 = self.length6[length]
        return out << (128 - length6), length6


def derive_ipv6(acl, salt):
    spread = PrefixSpread(salt)
    rules = []
    for rule in acl.rules:
        source, source_length = spread.map(rule.source, rule.source_length)
        destination, destination_length = spread.map(rule.destination, rule.destination_length)
        protocol = PROTOCOL_NAMES["icmpv6"] if rule.protocol == PROTOCOL_NAMES["icmp"] else rule.protocol
        rules.append(make_rule(rule.number, IPV6, source, source_length, destination, destination_length,
                               (rule.source_low, rule.source_high), (rule.destination_low, rule.destination_high),
                               protocol))
    return Acl(IPV6, rules, acl.catch_all)


def generate_acl(kind, family, size, seed, parameters=None):
    rng = random.Random(f"{kind}-{family}-{size}-{seed}")
    acl = generate_ipv4_style(kind, size, rng, parameters)
    if family == IPV6:
        acl = derive_ipv6(acl, rng.getrandbits(64))
    return acl


def generate_acls(kind, layout=FIT_LAYOUT, seed=1, parameters=None):
    """{(ACL number, family): Acl} for a layout of (number, family, rules) rows; each ACL draws from its own
    stream, so one list does not change when another's size does."""
    parameters = parameters or read_seed(kind)
    return {(number, family): generate_acl(kind, family, size, seed * 1000 + number, parameters)
            for number, family, size in layout}


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write synthetic ACLs.")
    parser.add_argument("--kind", choices=KINDS, default="acl")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ipv4", type=int, nargs="*", default=None, help="sizes of the IPv4 ACLs")
    parser.add_argument("--ipv6", type=int, nargs="*", default=None, help="sizes of the IPv6 ACLs")
    parser.add_argument("--output", type=Path, required=True)
    args = parser.parse_args(argv)
    if args.ipv4 is None and args.ipv6 is None:
        layout = FIT_LAYOUT
    else:
        sizes = [(IPV4, size) for size in args.ipv4 or ()] + [(IPV6, size) for size in args.ipv6 or ()]
        layout = tuple((number, family, size) for number, (family, size) in enumerate(sizes))
    acls = generate_acls(args.kind, layout, args.seed)
    write_acls(args.output, acls, f"generated by omodel.aclgen: kind {args.kind}, seed {args.seed}")


if __name__ == "__main__":
    main()
