"""Tables and keys for the top-level tests, built with the builder's generator and planner."""

from model.omodel import commands as cmd
from model.omodel import ecmp
from model.omodel.check import random_updates, sample_key, sample_keys
from model.omodel.fib import Fib
from model.omodel.routes import FAMILY_WIDTH, IPV4, IPV6, Route, make_route, parse_prefix
from model.omodel.streams import ecmp_stream
from model.omodel.tablegen import generate_table, group_routes
from model.omodel.updates import Planner

__all__ = ["FAMILY_WIDTH", "IPV4", "IPV6", "Route", "Fib", "Planner", "generate_table", "random_updates",
           "sample_keys", "make_route", "route", "KeyStream", "plan_fenced", "padding", "snapshot", "keys_in",
           "random_keys", "plan", "with_sources", "ecmp", "ecmp_stream", "group_routes"]


def route(vrf, family, text, result):
    prefix, length = parse_prefix(family, text)
    return make_route(vrf, family, prefix, length, result)


def keys_in(item, rng, count):
    """Keys inside a route, spread over its host bits."""
    width = FAMILY_WIDTH[item.family]
    host = width - item.length
    keys = []
    for _ in range(count):
        address = item.prefix | (rng.getrandbits(host) if host else 0)
        keys.append((item.vrf, item.family, address))
    return keys


def random_keys(rng, count, vrfs, families=(IPV4, IPV6)):
    keys = []
    for _ in range(count):
        family = families[rng.randrange(len(families))]
        keys.append((vrfs[rng.randrange(len(vrfs))], family, rng.getrandbits(FAMILY_WIDTH[family])))
    return keys


def with_sources(keys, rng, share=0.5):
    """About share of the keys with a uRPF source: the address of a key of the same VRF and family from the same
    list, so that sources hit, miss and take short-prefix and default answers as destinations do; ALLOW_DEFAULT
    at random."""
    pools = {}
    for vrf, family, address in keys:
        pools.setdefault((vrf, family), []).append(address)
    out = []
    for key in keys:
        if rng.random() >= share:
            out.append(key)
            continue
        pool = pools[key[:2]]
        out.append(key + (pool[rng.randrange(len(pool))], rng.random() < 0.5))
    return out


class KeyStream:
    """Endless keys for background lookups: mostly inside the routes in force, some near recent changes. With
    urpf_share, that share of the keys asks for uRPF, with a source drawn as a key of the same VRF and family is."""

    def __init__(self, rng, routes, focus_share=0.5, urpf_share=0.0):
        self.rng = rng
        self.set_routes(routes)
        self.focus = []
        self.focus_share = focus_share
        self.urpf_share = urpf_share
        self.made = 0

    def set_routes(self, routes):
        # the route list and its VRFs are kept, since a key is drawn in nearly every cycle
        self.routes = list(routes)
        self.vrfs = sorted({route.vrf for route in self.routes} or {0})
        self.groups = {}
        for item in self.routes:
            self.groups.setdefault((item.vrf, item.family), []).append(item)

    def add_focus(self, items, per_route=8):
        keys = []
        for item in items:
            keys += keys_in(item, self.rng, per_route)
            keys.append((item.vrf, item.family, item.prefix))
        self.focus = keys + self.focus[:200]

    def key(self):
        rng = self.rng
        if self.focus and rng.random() < self.focus_share:
            return self.focus[rng.randrange(len(self.focus))]
        return sample_key(self.routes, rng, self.vrfs)

    def source_for(self, vrf, family):
        rng = self.rng
        group = self.groups.get((vrf, family))
        if not group:
            return rng.getrandbits(FAMILY_WIDTH[family])
        if self.focus and rng.random() < self.focus_share:
            focus = [key for key in self.focus[:40] if key[:2] == (vrf, family)]
            if focus:
                return focus[rng.randrange(len(focus))][2]
        return sample_key(group, rng, [vrf])[2]

    def lookup(self):
        from .stream import Lookup
        self.made += 1
        key = self.key()
        if self.urpf_share and self.rng.random() < self.urpf_share:
            return Lookup(*key, source=self.source_for(*key[:2]), allow_default=self.rng.random() < 0.5)
        return Lookup(*key)


def plan(planner, versions, updates):
    """Batches for route changes, one version each, recorded in the versions for the scoreboard."""
    return plan_fenced(planner, versions, updates, len(updates) + 1)


def plan_fenced(planner, versions, updates, fence_every):
    """The same with a fence after every fence_every changes. The planner keeps every batch it made, so only the
    new ones are returned."""
    first = versions.latest + 1
    made = len(planner.batches)
    planner.apply(updates, versions.lpm, fence_every=fence_every)
    versions.planned(updates, first)
    return planner.batches[made:]


def snapshot(fib):
    """Word occupancy of every tile, to find words that a planned change leaves free."""
    return [[bytes(row) for row in level] for level in fib.memory.used]


def padding(fib, rng, count, before, version=0, beats_max=16):
    """Posted writes of words in unclaimed tiles that are free before and after a planned change: invisible to
    lookups, and harmless when written twice."""
    words = {}
    memory = fib.memory
    start = rng.randrange(fib.geometry.tile_words)
    for level in rng.sample(range(8), 8):
        for tile in range(fib.geometry.tiles):
            if memory.claimed[level][tile]:
                continue
            for step in range(fib.geometry.tile_words):
                word = (start + step) % fib.geometry.tile_words
                if not before[level][tile][word] and not memory.used[level][tile][word]:
                    words[(level, tile, word)] = rng.getrandbits(256)
                if len(words) >= count:
                    break
            if len(words) >= count:
                break
        if len(words) >= count:
            break
    return [cmd.node_write(targets, version=version, note="padding")
            for targets in cmd.node_targets(words, beats_max=beats_max)]
