"""Expected results from the versioned brute-force LPM, checked against each lookup's window of versions."""

from model.omodel.lpm import VersionedLpm
from model.omodel.routes import FAMILY_WIDTH

from .cover import Cover

STATUS_MISS = 0
STATUS_HIT = 1
STATUS_POISON = 2
STATUS_NAMES = {0: "miss", 1: "hit", 2: "poison", 3: "status 3"}
ANY = "any"


def expected_of(answer):
    return (STATUS_HIT, answer.length, answer.result) if answer.hit else (STATUS_MISS, 0, 0)


def show(result):
    status, length, value = result
    if status == STATUS_HIT:
        return f"hit /{length} -> {value}"
    return STATUS_NAMES[status]


class Versions:
    """The route set in every version, with the routes each version changed so that a key's answer over a range
    of versions needs a brute-force lookup only where a change covers it."""

    def __init__(self):
        self.lpm = VersionedLpm()
        self.changed = {}

    @property
    def latest(self):
        return self.lpm.latest

    def load(self, routes):
        version = self.lpm.add_version(routes)
        self.changed[version] = None
        return version

    def commit(self, updates):
        version = self.lpm.commit(updates)
        self.changed[version] = [route for _, route in updates]
        return version

    def planned(self, updates, first_version):
        """Record changes that the builder's planner committed one per version from first_version."""
        for number, (_, route) in enumerate(updates):
            self.changed[first_version + number] = [route]

    def answer(self, vrf, family, address, version):
        return expected_of(self.lpm.lookup(vrf, family, address, version))

    def profile(self, vrf, family, address, low, high):
        """(first version, answer) of each run of equal answers over versions low to high."""
        lookup = self.lpm.lookup
        points = [(low, expected_of(lookup(vrf, family, address, low)))]
        width = FAMILY_WIDTH[family]
        for version in range(low + 1, high + 1):
            routes = self.changed.get(version, ())
            if routes is None or any(route.vrf == vrf and route.family == family
                                     and address >> (width - route.length) == route.prefix >> (width - route.length)
                                     for route in routes):
                answer = expected_of(lookup(vrf, family, address, version))
                if answer != points[-1][1]:
                    points.append((version, answer))
        return points


class Scoreboard:
    def __init__(self, bench, versions, ring, label=""):
        self.bench = bench
        self.versions = versions
        self.ring = ring
        self.label = label
        self.low = 0
        self.low_edge = 0
        self.low_cause = ""
        self.checked = 0
        self.unchecked = 0
        self.special = 0
        self.mismatches = 0
        self.statuses = [0, 0, 0, 0]
        self.window_cache = {}
        self.widest = 0
        self.barred = 0
        self.cover = Cover(bench, ring, label)

    def key_sent(self, lookup):
        lookup.low = self.ring.jlo
        lookup.high = self.ring.high
        if lookup.high < self.ring.jhi:
            self.barred += 1

    def result(self, lookup, data, edge):
        status = (data >> 28) & 3
        length = (data >> 20) & 0xFF
        value = data & 0xFFFFF
        tag = (data >> 32) & 0xFFFF
        bench = self.bench
        self.statuses[status] += 1
        if tag != lookup.tag:
            bench.error(f"result tag {tag:04x} for key {lookup.describe()}")
        if (data >> 30) & 3:
            bench.error(f"result bits 31:30 set in {data:012x}")
        if status != STATUS_HIT and (length or value):
            bench.error(f"{STATUS_NAMES[status]} result with length {length} and index {value}")
        got = (status, length, value)

        if lookup.expect is not None:
            self.special += 1
            allowed = lookup.expect
            if allowed is ANY:
                return
            self.cover.count(lookup, got)
            if got not in allowed:
                self._mismatch(lookup, got, allowed, edge, "")
            return

        window = self._window(lookup.low, lookup.high)
        if window is None:
            self.unchecked += 1
            return
        low_version, high_version = window
        self.widest = max(self.widest, high_version - low_version)
        profile = self.versions.profile(lookup.vrf, lookup.family, lookup.address, low_version, high_version)
        answers = {answer for _, answer in profile}
        self.checked += 1
        self.cover.count(lookup, got)
        if got not in answers:
            self._mismatch(lookup, got, answers, edge, f"versions {low_version} to {high_version}")
            return

        start = max(lookup.low, self.low)
        cause = f"key {lookup.describe()} got {show(got)}"
        if len(answers) == 1:
            self._advance(start, edge, cause)
            return
        runs = []
        for number, (first, answer) in enumerate(profile):
            last = profile[number + 1][0] - 1 if number + 1 < len(profile) else high_version
            if answer == got:
                runs.append((first, last))
        states = self.ring.states
        for commits in range(start, lookup.high + 1):
            state = states[commits]
            if any(first <= state[1] and state[0] <= last for first, last in runs):
                self._advance(commits, edge, cause)
                return
        states = ", ".join(f"{number}: {self.ring.states[number]}" for number in range(lookup.low, lookup.high + 1))
        self._mismatch(lookup, got, answers, edge,
                       f"but an earlier lookup ({self.low_cause}, result at edge {self.low_edge}) already saw "
                       f"{self.low} commits, and this answer holds only before that (commits {lookup.low} to "
                       f"{lookup.high}, versions after each {states})")

    def _advance(self, commits, edge, cause):
        if commits > self.low:
            self.low = commits
            self.low_edge = edge
            self.low_cause = cause

    def _window(self, first, last):
        key = (first, last)
        cached = self.window_cache.get(key)
        if cached is not None:
            return cached or None
        for start, end in self.ring.opaque:
            if start <= last and first <= end:
                self.window_cache[key] = ()
                return None
        states = self.ring.states[first:last + 1]
        window = (min(state[0] for state in states), max(state[1] for state in states))
        if len(self.window_cache) > 4096:
            self.window_cache.clear()
        self.window_cache[key] = window
        return window

    def _mismatch(self, lookup, got, allowed, edge, context):
        self.mismatches += 1
        choices = ", ".join(sorted(show(answer) for answer in allowed))
        self.bench.error(f"{self.label} key {lookup.describe()} sent at edge {lookup.edge}, result at edge {edge}: "
                         f"got {show(got)}, expected one of [{choices}] {context}".strip())

    def summary(self):
        self.cover.write()
        return (f"{self.cover.summary()}; {self.checked} results checked against the brute force, {self.special} against fixed answers, "
                f"{self.unchecked} unchecked (window inside a table load), statuses "
                f"hit {self.statuses[1]} miss {self.statuses[0]} poison {self.statuses[2]}, "
                f"widest window {self.widest} versions, {self.barred} keys held below fetched commits by a "
                f"failing command, {self.mismatches} mismatches")

