"""Bring-up, rule lists, hand-made trees and keys shared by the ACL top-level tests."""

import ipaddress

from model.omodel import commands as cmd
from model.omodel.acl import PORT_MAX, Acl, AclKey, make_rule, wildcard_rule

from tb.acl import AclLookup, fmt, keys_in_rules
from tb.env import LOOKUP_EN, RING_EN
from tb.tables import FAMILY_WIDTH, IPV4, IPV6, Fib, generate_table

TCP = 6
UDP = 17
FIELD_BITS = (None, None, 16, 16, 8)


def v4(text):
    return int(ipaddress.IPv4Address(text))


def v6(text):
    return int(ipaddress.IPv6Address(text))


def small_routes(top, ipv6=240, ipv4=160):
    return generate_table(ipv6=ipv6, ipv4=ipv4, vrfs=2, seed=top.seed)


async def bring_up(top, routes, int_enable=0, bubble=None, scrub=0, enable=True):
    await top.start()
    fib = Fib(routes, top.geometry, seed=top.seed)
    await top.configure(shape=(fib.shape.width[0], fib.shape.width[1]), int_enable=int_enable, bubble=bubble,
                        scrub=scrub)
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    await top.load(fib, routes)
    if enable:
        await top.set_acl_enable(True)
    return fib


def fence(top, note="fence"):
    return cmd.fence(top.rng.getrandbits(64), version=top.versions.latest, note=note)


async def run(top, commands, note="ACL"):
    """Post commands and a fence, wait for its completion, then free what the commands unlinked."""
    await top.ring.run_batches([cmd.Batch(commands=list(commands) + [fence(top, f"{note} fence")])])
    top.acl.fence_done()


def vrfs_of(routes):
    return sorted({item.vrf for item in routes})


def lookups(top, vrfs, number, keys, urpf_share=0.0, classify=True, expect=None):
    """AclLookups of five-tuples against one ACL, each in a random VRF of the route table, a share with uRPF of
    the five-tuple's source."""
    rng = top.rng
    out = []
    for key in keys:
        source = key.source if urpf_share and rng.random() < urpf_share else None
        out.append(AclLookup(vrfs[rng.randrange(len(vrfs))], key.family, key.destination, source=source,
                             allow_default=rng.random() < 0.5, number=number, classify=classify,
                             acl_source=key.source, protocol=key.protocol, source_port=key.source_port,
                             destination_port=key.destination_port, acl_expect=expect))
    return out


def point_key(family, point):
    source, destination, source_port, destination_port, protocol = point
    return AclKey(family, source, destination, protocol, source_port, destination_port)


def edge_keys(acl, rng, outside=True):
    """For every rule: keys at its low and high corners and inside it, and keys just outside one field of it."""
    width = FAMILY_WIDTH[acl.family]
    tops = (width, width, 16, 16, 8)
    keys = []
    for rule in acl.rules:
        box = rule.intervals()
        for corner in ([low for low, _ in box], [high for _, high in box],
                       [rng.randint(low, high) for low, high in box]):
            keys.append(point_key(acl.family, corner))
        if not outside:
            continue
        for field in range(5):
            for value in (box[field][0] - 1, box[field][1] + 1):
                if 0 <= value < 1 << tops[field]:
                    point = [rng.randint(low, high) for low, high in box]
                    point[field] = value
                    keys.append(point_key(acl.family, point))
    return keys


def edge_list(family, rng, catch_all=None):
    """Rules at the edges of every field: prefix lengths 0, 1, W - 1 and W, full, single and adjacent port
    ranges, protocols 0, 255, one value and any, and a broad rule that overlaps the others."""
    width = FAMILY_WIDTH[family]

    def address():
        return rng.getrandbits(width)

    high = 1 << (width - 1)
    rules = [
        make_rule(10, family, address(), width, address(), width - 1, source_ports=(49152, 49152), protocol=TCP),
        make_rule(20, family, high, 1, address(), width, destination_ports=(1000, 1999), protocol=UDP),
        make_rule(25, family, high, 1, address(), width, destination_ports=(2000, 2999), protocol=UDP),
        make_rule(30, family, address(), width - 1, high, 1, destination_ports=(3000, 3000)),
        make_rule(40, family, source_ports=(0, 0), destination_ports=(PORT_MAX, PORT_MAX), protocol=255),
        make_rule(50, family, 0, 0, address(), width, protocol=0),
        make_rule(60, family, 0, 1, 0, 1, destination_ports=(0, 1023)),
        make_rule(70, family, address(), width, 0, 0, source_ports=(PORT_MAX, PORT_MAX), destination_ports=(0, 0),
                  protocol=TCP),
        make_rule(80, family, high, 1, high, 1, source_ports=(1024, PORT_MAX), protocol=TCP),
    ]
    if catch_all is not None:
        rules.append(wildcard_rule(catch_all, family))
    return Acl(family, rules)


def dr31_list():
    """Rule 5 denies tcp 198.51.100.0/24 to any port 22, rule 9 permits tcp any to port 22."""
    return Acl(IPV4, [make_rule(5, IPV4, v4("198.51.100.0"), 24, destination_ports=(22, 22), protocol=TCP),
                      make_rule(9, IPV4, destination_ports=(22, 22), protocol=TCP)])


def nested_nine(extra=0, rng=None):
    """The nine nested tcp/22 rules of the review: four sources to 192.0.2.10/32, the same to 192.0.2.0/24,
    and 10.0.0.0/8 to any; then extra filler rules elsewhere."""
    sources = [(v4("10.1.1.0"), 24), (v4("10.1.0.0"), 16), (v4("10.0.0.0"), 8), (0, 0)]
    rules = []
    for destination, length in ((v4("192.0.2.10"), 32), (v4("192.0.2.0"), 24)):
        for source, source_length in sources:
            rules.append(make_rule(10 * (len(rules) + 1), IPV4, source, source_length, destination, length,
                                   destination_ports=(22, 22), protocol=TCP))
    rules.append(make_rule(90, IPV4, v4("10.0.0.0"), 8, destination_ports=(22, 22), protocol=TCP))
    for index in range(extra):
        rules.append(make_rule(100 + index, IPV4, v4(f"172.16.{index}.0"), 24, rng.getrandbits(32), 32,
                               destination_ports=(index + 1, index + 1), protocol=UDP))
    return Acl(IPV4, rules)


def nested_point_keys(rng, count):
    """Keys at the shared point of the nine rules and next to it."""
    keys = [AclKey(IPV4, v4("10.1.1.5"), v4("192.0.2.10"), TCP, 40000, 22)]
    variants = [("10.1.1.5", "192.0.2.11"), ("10.1.2.5", "192.0.2.10"), ("10.2.0.1", "192.0.2.10"),
                ("11.0.0.1", "192.0.2.10"), ("10.1.1.5", "192.0.3.10"), ("11.0.0.1", "198.51.100.1"),
                ("10.200.0.1", "203.0.113.5")]
    for _ in range(count):
        source, destination = variants[rng.randrange(len(variants))]
        port = rng.choice((22, 22, 21, 23))
        protocol = rng.choice((TCP, TCP, UDP))
        keys.append(AclKey(IPV4, v4(source), v4(destination), protocol, rng.randrange(65536), port))
    return keys


# hand-made trees

class Hand:
    """Trees written word by word from the formats, in words and rows taken from the test's free space."""

    def __init__(self, top):
        self.space = top.acl.space
        self.geometry = top.acl.geometry
        self.images = {}

    def word(self, level):
        return self.space.take_words(level, 1)[0]

    def row(self):
        return self.space.take_rows(1)[0]

    def image(self, ident):
        image = self.images.get(ident)
        if image is None:
            image = self.images[ident] = [None, fmt.AclImageData(self.geometry)]
        return image[1]

    def set_acl(self, ident, acl):
        self.image(ident)
        self.images[ident][0] = acl

    def root(self, ident, ref, start, catch_all=None):
        number, family = ident
        self.image(ident).roots[fmt.root_index(family, number)] = fmt.root_entry(ref, start, catch_all)

    def put_word(self, ident, level, word, data):
        self.image(ident).words[(level, word)] = data

    def put_block(self, ident, row, bank, rule_list):
        for offset, rule in enumerate(rule_list):
            self.image(ident).rows[(row, bank + offset)] = fmt.rule_row(rule)
        return fmt.Descriptor(row, bank, len(rule_list))

    def chain(self, ident, acl, nodes, start, catch_all=None, bank=0):
        """A root at level start, then nodes cutting destination positions 0 to nodes - 1, one bit each: child 1
        goes on down, child 0 is empty; the last node's child 1 is a leaf holding every rule of the list."""
        family = ident[1]
        self.set_acl(ident, acl)
        row = self.row()
        descriptor = self.put_block(ident, row, bank, [rule for rule in acl.rules if not rule.is_wildcard()])
        leaf_level = start + nodes
        leaf_word = self.word(leaf_level)
        self.put_word(ident, leaf_level, leaf_word, fmt.leaf_word([descriptor]))
        ref = fmt.leaf_ref(leaf_word, 0)
        for level in range(leaf_level - 1, start - 1, -1):
            word = self.word(level)
            self.put_word(ident, level, word, fmt.node_word([fmt.NodeCut(1, level - start, 1)],
                                                           [fmt.empty_ref(), ref]))
            ref = fmt.node_ref(word)
        self.root(ident, ref, start, catch_all)
        return family

    def commands(self, top):
        return top.acl.place_image({ident: (acl, image) for ident, (acl, image) in self.images.items()})


def chain_list(family, nodes, rng, catch_all=None):
    """Two rules inside the region whose destination positions 0 to nodes - 1 are all 1, neither covering it."""
    width = FAMILY_WIDTH[family]
    ones = ((1 << nodes) - 1) << (width - nodes)
    longer = ones | (rng.getrandbits(8) << (width - nodes - 8))
    rules = [make_rule(10, family, 0, 0, ones, nodes, protocol=TCP),
             make_rule(20, family, 0, 0, longer, nodes + 8, source_ports=(1024, PORT_MAX))]
    if catch_all is not None:
        rules.append(wildcard_rule(catch_all, family))
    return Acl(family, rules)


def sixteen_blocks(family, rng):
    """Blocks of 1 to 16 rules under one node of 16 children that cuts the destination port's top two bits and
    the protocol's low two bits: child i holds i + 1 rules that lie inside its own region only."""
    rules = []
    for child in range(16):
        port_base = (child >> 2) << 14
        for member in range(child + 1):
            protocol = (member << 2) | (child & 3)
            low = port_base + 900 * member
            rules.append(make_rule(len(rules) + 1, family, rng.getrandbits(FAMILY_WIDTH[family]) if member % 3 else 0,
                                   0 if member % 3 == 0 else 8 + member, 0, 0,
                                   destination_ports=(low, low + 899 - (member & 1) * 400), protocol=protocol))
    return Acl(family, rules)


def keys_for(acl, rng, count, outside=True):
    return edge_keys(acl, rng, outside) + keys_in_rules(acl, rng, count)


__all__ = ["v4", "v6", "TCP", "UDP", "IPV4", "IPV6", "bring_up", "run", "fence", "lookups", "edge_keys", "edge_list",
           "dr31_list", "nested_nine", "nested_point_keys", "Hand", "chain_list", "sixteen_blocks", "keys_for",
           "small_routes", "vrfs_of"]
