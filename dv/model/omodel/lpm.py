"""Versioned brute-force longest-prefix match over a route list, with the ECMP group and member tables.

Version 0 is the initial route set and every commit of changes makes the next version. Each route keeps its own
history, so a lookup at any version costs one dictionary probe per prefix length present in its VRF and family.
Group entries and member words are versioned with the routes, so a resolved answer takes its route, its group
entry and its member word from one version.
"""

from typing import NamedTuple

from . import ecmp
from .routes import FAMILY_WIDTH, Route


class Answer(NamedTuple):
    hit: bool
    length: int
    result: int


MISS = Answer(False, 0, 0)


class VersionedLpm:
    def __init__(self, routes=(), groups=None, words=None):
        self.latest = 0
        self._tables = {}
        self._lengths = {}
        self._routes_cache = None
        # routes of the latest version by vrf, family, length and prefix bits
        self._live = {}
        self._groups = {}
        self._words = {}
        # versions that changed a group entry or a member word
        self.ecmp_versions = set()
        # (group numbers, member word indices) that each of those versions wrote
        self.ecmp_changes = {}
        for route in routes:
            self._set(route.vrf, route.family, route.length, route.prefix, route.result, 0)
        self._set_ecmp(groups, words, 0)

    def _set(self, vrf, family, length, prefix, result, version):
        self._routes_cache = None
        table = self._tables.setdefault((vrf, family), {})
        by_length = table.get(length)
        if by_length is None:
            by_length = table[length] = {}
            self._lengths[(vrf, family)] = sorted(table, reverse=True)
        shift = FAMILY_WIDTH[family] - length
        bits = prefix >> shift
        history = by_length.setdefault(bits, [])
        if history and history[-1][0] == version:
            history[-1] = (version, result)
        else:
            history.append((version, result))
        if result is None:
            self._live.pop((vrf, family, length, bits), None)
        else:
            self._live[(vrf, family, length, bits)] = Route(vrf, family, length, bits << shift, result)

    def _current(self, vrf, family, length, prefix, version):
        table = self._tables.get((vrf, family))
        if table is None or length not in table:
            return None
        history = table[length].get(prefix >> (FAMILY_WIDTH[family] - length))
        return _value_at(history, version) if history else None

    def _set_ecmp(self, groups, words, version):
        for kind, (table, values) in enumerate(((self._groups, groups), (self._words, words))):
            for address, value in (values or {}).items():
                history = table.setdefault(address, [])
                if history and history[-1][0] == version:
                    history[-1] = (version, value)
                else:
                    history.append((version, value))
                self.ecmp_versions.add(version)
                self.ecmp_changes.setdefault(version, (set(), set()))[kind].add(address)

    def commit(self, updates=(), groups=None, words=None):
        """Apply (add, route) pairs, group entries {number: entry} and member words {index: data} as one new
        version and return its number."""
        version = self.latest + 1
        self._set_ecmp(groups, words, version)
        for add, route in updates:
            if add:
                self._set(route.vrf, route.family, route.length, route.prefix, route.result, version)
            else:
                if self._current(route.vrf, route.family, route.length, route.prefix, version) is None:
                    raise KeyError(f"delete of an absent route {route}")
                self._set(route.vrf, route.family, route.length, route.prefix, None, version)
        self.latest = version
        return version

    def add_version(self, routes, groups=None, words=None):
        """Make the next version hold exactly the given routes, group entries and member words; entries and words
        not given are zero, as after the clearing sweep."""
        tables = []
        for table, values in ((self._groups, groups or {}), (self._words, words or {})):
            changes = {address: value for address, value in values.items()
                       if _value_at(table.get(address, []), self.latest) != value}
            for address, history in table.items():
                if address not in values and (_value_at(history, self.latest) or 0):
                    changes[address] = 0
            tables.append(changes)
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
        return self.commit(updates, groups=tables[0], words=tables[1])

    def routes_at(self, version):
        # a committed version never changes, so the list of the last one asked for is kept and copied out
        cached = self._routes_cache
        if cached is not None and cached[0] == version:
            return list(cached[1])
        if version >= self.latest:
            routes = list(self._live.values())
        else:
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

    def group_at(self, number, version=None):
        history = self._groups.get(number)
        value = _value_at(history, self.latest if version is None else version) if history else None
        return value or 0

    def word_at(self, index, version=None):
        history = self._words.get(index)
        value = _value_at(history, self.latest if version is None else version) if history else None
        return value or 0

    def tables_at(self, version=None):
        """Nonzero group entries and member words of a version."""
        groups = {number: self.group_at(number, version) for number in self._groups}
        words = {index: self.word_at(index, version) for index in self._words}
        return ({number: entry for number, entry in groups.items() if entry},
                {index: data for index, data in words.items() if data})

    def readers(self, version, damaged=()):
        """Group and member readers of one version; damaged places read as uncorrectable."""

        def read_group(number):
            if ("group", number) in damaged:
                raise ecmp.Uncorrectable(f"group {number}")
            return self.group_at(number, version)

        def read_word(index):
            if ("member", index) in damaged:
                raise ecmp.Uncorrectable(f"member word {index}")
            return self.word_at(index, version)

        return read_group, read_word

    def resolve(self, answer, version, mixed, window, group_bits, damaged=()):
        """Resolution of a destination answer (status, length, index) with the tables of one version."""
        return ecmp.resolve(answer, mixed, window, group_bits, *self.readers(version, damaged))

    def lookup_resolved(self, vrf, family, address, version, mixed, window, group_bits, damaged=()):
        """(status, length, index, resolved, group field) of a destination lookup."""
        answer = self.lookup(vrf, family, address, version)
        raw = (ecmp.HIT, answer.length, answer.result) if answer.hit else (ecmp.MISS, 0, 0)
        return self.resolve(raw, version, mixed, window, group_bits, damaged).answer

    def answers(self, vrf, family, address, versions):
        """Set of answers over a range or list of versions, for lookups that overlap commits."""
        return {self.lookup(vrf, family, address, version) for version in versions}


def _value_at(history, version):
    for entry_version, result in reversed(history):
        if entry_version <= version:
            return result
    return None
