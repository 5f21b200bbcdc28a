"""Versioned brute-force longest-prefix match over a route list.

Version 0 is the initial route set and every commit of changes makes the next version. Each route keeps its own
history, so a lookup at any version costs one dictionary probe per prefix length present in its VRF and family.
"""

from typing import NamedTuple

from .routes import FAMILY_WIDTH, Route


class Answer(NamedTuple):
    hit: bool
    length: int
    result: int


MISS = Answer(False, 0, 0)


class VersionedLpm:
    def __init__(self, routes=()):
        self.latest = 0
        self._tables = {}
        self._lengths = {}
        self._routes_cache = None
        for route in routes:
            self._set(route.vrf, route.family, route.length, route.prefix, route.result, 0)

    def _set(self, vrf, family, length, prefix, result, version):
        self._routes_cache = None
        table = self._tables.setdefault((vrf, family), {})
        by_length = table.get(length)
        if by_length is None:
            by_length = table[length] = {}
            self._lengths[(vrf, family)] = sorted(table, reverse=True)
        bits = prefix >> (FAMILY_WIDTH[family] - length)
        history = by_length.setdefault(bits, [])
        if history and history[-1][0] == version:
            history[-1] = (version, result)
        else:
            history.append((version, result))

    def _current(self, vrf, family, length, prefix, version):
        table = self._tables.get((vrf, family))
        if table is None or length not in table:
            return None
        history = table[length].get(prefix >> (FAMILY_WIDTH[family] - length))
        return _value_at(history, version) if history else None

    def commit(self, updates):
        """Apply (add, route) pairs as one new version and return its number."""
        version = self.latest + 1
        for add, route in updates:
            present = self._current(route.vrf, route.family, route.length, route.prefix, version)
            if add:
                self._set(route.vrf, route.family, route.length, route.prefix, route.result, version)
            else:
                if present is None:
                    raise KeyError(f"delete of an absent route {route}")
                self._set(route.vrf, route.family, route.length, route.prefix, None, version)
        self.latest = version
        return version

    def add_version(self, routes):
        """Make the next version hold exactly the given routes."""
        wanted = {route.ident: route for route in routes}
        updates = []
        for route in self.routes_at(self.latest):
            new = wanted.get(route.ident)
            if new is None:
                updates.append((False, route))
            elif new.result != route.result:
                updates.append((True, new))
            wanted.pop(route.ident, None)
        updates.extend((True, route) for route in wanted.values())
        return self.commit(updates)

    def routes_at(self, version):
        # a committed version never changes, so the list of the last one asked for is kept and copied out
        cached = self._routes_cache
        if cached is not None and cached[0] == version:
            return list(cached[1])
        routes = []
        append = routes.append
        for (vrf, family), table in self._tables.items():
            width = FAMILY_WIDTH[family]
            for length, by_length in table.items():
                shift = width - length
                for bits, history in by_length.items():
                    entry_version, result = history[-1]
                    if entry_version > version:
                        result = _value_at(history, version)
                    if result is not None:
                        append(Route(vrf, family, length, bits << shift, result))
        # no two routes share vrf, family, length and prefix, so whole tuples sort as those four fields do
        routes.sort()
        if version <= self.latest:
            self._routes_cache = (version, routes)
            return list(routes)
        return routes

    def lookup(self, vrf, family, address, version=None):
        """Answer for an address in its family's own width."""
        if version is None:
            version = self.latest
        table = self._tables.get((vrf, family))
        if table is None:
            return MISS
        width = FAMILY_WIDTH[family]
        for length in self._lengths[(vrf, family)]:
            history = table[length].get(address >> (width - length))
            if history is not None:
                entry_version, result = history[-1]
                if entry_version > version:
                    result = _value_at(history, version)
                if result is not None:
                    return Answer(True, length, result)
        return MISS

    def answers(self, vrf, family, address, versions):
        """Set of answers over a range or list of versions, for lookups that overlap commits."""
        return {self.lookup(vrf, family, address, version) for version in versions}


def _value_at(history, version):
    for entry_version, result in reversed(history):
        if entry_version <= version:
            return result
    return None
