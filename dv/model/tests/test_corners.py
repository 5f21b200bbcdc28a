import ipaddress
import random

from omodel.check import compare, device_for, run_batches, sample_keys
from omodel.fib import Fib
from omodel.lpm import VersionedLpm
from omodel.routes import IPV4, IPV6, Route
from omodel.shape import SIM
from omodel.trie import Leaf
from omodel.updates import Planner, initial_load
from omodel.walker import HIT, MISS, Walker


def v6(text):
    address, length = text.split("/")
    return int(ipaddress.IPv6Address(address)), int(length)


def route6(vrf, text, result):
    value, length = v6(text)
    return Route(vrf, IPV6, length, value, result)


def check_all(routes, keys, **options):
    fib = Fib(routes, SIM, **options)
    walker = Walker(fib.image())
    assert compare(walker, VersionedLpm(routes), keys, [0]) == []
    return fib, walker


def test_default_only_table_has_no_bins():
    routes = [Route(vrf, family, 0, 0, 1000 + 2 * vrf + family) for vrf in (0, 7, 4095) for family in (IPV4, IPV6)]
    fib, walker = check_all(routes, [(vrf, family, 12345) for vrf in (0, 1, 7, 4095) for family in (IPV4, IPV6)])
    assert fib.bins == {}
    assert walker.lookup(7, IPV6, 1) == (HIT, 0, 1015)
    assert walker.lookup(1, IPV4, 1) == (MISS, 0, 0)


def test_short_prefix_answers_keys_that_hit_no_bin():
    routes = [route6(3, "2001:db8::/20", 7), route6(3, "2001:db8:1::/48", 8), route6(3, "2001:a00::/40", 9)]
    inside_bin = v6("2001:db8:1::5/128")[0]
    no_bin = v6("2001:7ff::1/128")[0]
    outside = v6("2002::1/128")[0]
    keys = [(3, IPV6, key) for key in (inside_bin, no_bin, outside, v6("2001:db8:2::/128")[0])]
    fib, walker = check_all(routes, keys)
    assert fib.shape.width[IPV6] == 23
    assert walker.lookup(3, IPV6, no_bin) == (HIT, 20, 7)
    assert walker.lookup(3, IPV6, inside_bin) == (HIT, 48, 8)
    assert walker.lookup(3, IPV6, v6("2001:db8:2::/128")[0]) == (HIT, 20, 7)
    assert walker.lookup(3, IPV6, outside) == (MISS, 0, 0)
    assert sum(entry is not None for entry in fib.spt) == 1


def test_twelve_prefix_leaf_over_four_words_at_the_last_level():
    base = v6("2001:db8::/54")[0]
    routes = [Route(1, IPV6, 54, base | (index << (128 - 54)), 500 + index) for index in range(12)]
    keys = [(1, IPV6, route.prefix | 77) for route in routes] + [(1, IPV6, base | (13 << 74))]
    fib, walker = check_all(routes, keys, placement="deep")
    (item,) = fib.bins.values()
    trees = [tree for tree in item.trees if tree is not None]
    assert len(trees) == 1 and isinstance(trees[0], Leaf)
    assert trees[0].words == [3, 3, 3, 3]
    engine = item.trees.index(trees[0])
    assert item.roots[engine][1] == 4
    assert walker.lookup(1, IPV6, routes[11].prefix) == (HIT, 54, 511)


def test_loopbacks_under_one_124():
    routes = [route6(0, "2001:db8::/124", 1)] + [route6(0, f"2001:db8::{index}/128", 10 + index)
                                                 for index in range(1, 10)]
    keys = [(0, IPV6, v6(f"2001:db8::{index}/128")[0]) for index in range(0, 17)]
    fib, walker = check_all(routes, keys, placement="deep")
    assert walker.lookup(0, IPV6, v6("2001:db8::9/128")[0]) == (HIT, 128, 19)
    assert walker.lookup(0, IPV6, v6("2001:db8::c/128")[0]) == (HIT, 124, 1)


def test_dense_block_of_127s():
    base = v6("2001:db8:5::/112")[0]
    rng = random.Random(4)
    picks = sorted(rng.sample(range(1 << 15), 400))
    routes = [Route(2, IPV6, 127, base | (index << 1), 2000 + index) for index in picks]
    routes.append(Route(2, IPV6, 112, base, 3))
    keys = [(2, IPV6, base | (index << 1) | rng.getrandbits(1)) for index in range(0, 1 << 15, 37)]
    keys += [(2, IPV6, route.prefix | 1) for route in routes]
    check_all(routes, keys)


def test_more_short_prefixes_than_entries():
    rng = random.Random(8)
    routes = []
    seen = set()
    while len(routes) < 400:
        length = rng.randrange(9, 16)
        prefix = rng.getrandbits(length) << (32 - length)
        if (length, prefix) not in seen:
            seen.add((length, prefix))
            routes.append(Route(0, IPV4, length, prefix, len(routes)))
    for index in range(300):
        routes.append(Route(0, IPV4, 24, rng.getrandbits(24) << 8, 10000 + index))
    keys = sample_keys(routes, rng, 4000)
    fib, walker = check_all(routes, keys)
    assert sum(entry is not None for entry in fib.spt) == 256
    assert any(not any(item.entries) for item in fib.bins.values())


def test_every_vrf_with_defaults_and_short_prefixes():
    routes = [Route(vrf, family, 0, 0, vrf * 2 + family) for vrf in range(4096) for family in (IPV4, IPV6)]
    routes += [Route(vrf, IPV4, 8, 10 << 24, 90000 + vrf) for vrf in range(0, 4096, 512)]
    keys = [(vrf, family, 10 << 24 if family == IPV4 else 5) for vrf in range(0, 4096, 97) for family in (0, 1)]
    fib, walker = check_all(routes, keys)
    assert len(fib.vrf_defaults) == 8192
    assert walker.lookup(512, IPV4, (10 << 24) | 1) == (HIT, 8, 90512)


def test_updates_of_short_prefixes_and_defaults():
    routes = [route6(1, "2001:db8::/32", 1), route6(1, "2001:db8:8000::/33", 2), Route(1, IPV4, 24, 10 << 24, 3)]
    fib = Fib(routes, SIM)
    lpm = VersionedLpm(routes)
    device = device_for(fib)
    keys = [(1, IPV6, v6("2001:db8::1/128")[0]), (1, IPV6, v6("2001:db9::1/128")[0]),
            (1, IPV6, v6("2001:c00::1/128")[0]), (1, IPV4, (10 << 24) | 7), (1, IPV4, (11 << 24) | 7)]
    assert run_batches(device, initial_load(fib), lpm, keys, strict=False) == ([], [])
    changes = [
        (True, route6(1, "2001:c00::/22", 4)),
        (True, Route(1, IPV4, 0, 0, 5)),
        (True, Route(1, IPV4, 12, 10 << 24, 6)),
        (True, route6(1, "2001:c00::/22", 7)),
        (False, route6(1, "2001:db8::/32", 1)),
        (False, Route(1, IPV4, 0, 0, 5)),
        (False, route6(1, "2001:c00::/22", 7)),
    ]
    batches = Planner(fib).apply(changes, lpm)
    assert run_batches(device, batches, lpm, keys) == ([], [])
