"""Tables and keys for the top-level tests, built with the builder's generator and planner."""

from model.omodel import commands as cmd
from model.omodel.check import random_updates, sample_key, sample_keys
from model.omodel.fib import Fib
from model.omodel.routes import FAMILY_WIDTH, IPV4, IPV6, Route, make_route, parse_prefix
from model.omodel.tablegen import generate_table
from model.omodel.updates import Planner

__all__ = ["FAMILY_WIDTH", "IPV4", "IPV6", "Route", "Fib", "Planner", "generate_table", "random_updates",
           "sample_keys", "make_route", "route", "KeyStream", "plan_fenced", "padding", "snapshot", "keys_in",
           "random_keys", "plan"]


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


class KeyStream:
    """Endless keys for background lookups: mostly inside the routes in force, some near recent changes."""

    def __init__(self, rng, routes, focus_share=0.5):
        self.rng = rng
        self.set_routes(routes)
        self.focus = []
        self.focus_share = focus_share
        self.made = 0

    def set_routes(self, routes):
        # the route list and its VRFs are kept, since a key is drawn in nearly every cycle
        self.routes = list(routes)
        self.vrfs = sorted({route.vrf for route in self.routes} or {0})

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

    def lookup(self):
        from .stream import Lookup
        self.made += 1
        return Lookup(*self.key())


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
