"""Expected results from the versioned brute-force LPM, checked against each lookup's window of versions.

A key with uRPF gets its source answer from the same brute force, and both answers must come from one version
that the key could see; the verdict is computed from the source answer with the discard range in force. A
destination answer is resolved through the ECMP group and member tables of the same version, with the window of
the key's stage 49 and the seed of its transfer; a source answer never is. A classified key's ACL answer comes
from the first-match classifier over the rule lists of the same versions, and the route and ACL answers of one
key must come from one version that the key could see.
"""

from functools import reduce

import os

from model.omodel import ecmp, urpf
from model.omodel.lpm import VersionedLpm
from model.omodel.routes import FAMILY_WIDTH

from . import defs
from .acl import AclBook, result_answer, show_answer
from .acl import UNCLASSIFIED as ACL_UNCLASSIFIED
from .axil import OKAY
from .cover import Cover

STATUS_MISS = 0
STATUS_HIT = 1
STATUS_POISON = 2
STATUS_EMPTY = 3
STATUS_NAMES = {0: "miss", 1: "hit", 2: "poison", 3: "empty group"}
ANY = "any"
RESULT_MASK = (1 << defs.OM_RESULT_BITS) - 1
GROUP_MASK = (1 << defs.OM_GROUP_NUM_BITS) - 1


def expected_of(answer):
    return (STATUS_HIT, answer.length, answer.result) if answer.hit else (STATUS_MISS, 0, 0)


def widened(answer):
    """A destination answer with its resolved flag and group field; three fields stand for both at 0."""
    return tuple(answer) if len(answer) == 5 else tuple(answer) + (0, 0)


def show(result):
    status, length, value = result[:3]
    resolved, group = result[3:] if len(result) == 5 else (0, 0)
    if status == STATUS_HIT:
        text = f"hit /{length} -> {value}"
        if resolved:
            text += f" resolved in group {group}"
        elif group:
            text += f" group field {group}"
        return text
    if status == STATUS_EMPTY:
        return f"empty group {group} /{length}" + (f" index {value}" if value else "")
    if len(result) == 5 and (length or value or resolved or group):
        return f"{STATUS_NAMES[status]} with length {length} index {value} resolved {resolved} group {group}"
    return STATUS_NAMES[status]


def runs_of(profile, got, high_version):
    """Version ranges of a profile over which the answer is got."""
    runs = []
    for number, (first, answer) in enumerate(profile):
        last = profile[number + 1][0] - 1 if number + 1 < len(profile) else high_version
        if answer == got:
            runs.append((first, last))
    return runs


def meet(first_runs, second_runs):
    joint = []
    for low, high in first_runs:
        for other_low, other_high in second_runs:
            if max(low, other_low) <= min(high, other_high):
                joint.append((max(low, other_low), min(high, other_high)))
    return joint


def touches(runs, state):
    return any(first <= state[1] and state[0] <= last for first, last in runs)


class DiscardRange:
    """URPF_DISCARD_LO and HI as the register port wrote them: (edge, low, high) for each accepted write, with the
    reset values (an empty range) from each reset on."""

    def __init__(self, bench, csr):
        self.bench = bench
        self.reset_value = (defs.OM_DISCARD_LO_RESET, defs.OM_DISCARD_HI_RESET)
        self.history = [(0,) + self.reset_value]
        self.writes = 0
        csr.write_listeners.append(self._written)
        bench.on_reset.append(self._reset)

    @property
    def in_force(self):
        return self.history[-1][1:]

    def _reset(self):
        self.history = [(self.bench.edge,) + self.reset_value]

    def _written(self, access, edge):
        if access.address not in (defs.OM_REG_URPF_DISCARD_LO, defs.OM_REG_URPF_DISCARD_HI):
            return
        if access.expect != OKAY:
            return
        mask = sum(0xFF << (8 * byte) for byte in range(4) if access.strobe >> byte & 1)
        low, high = self.in_force
        if access.address == defs.OM_REG_URPF_DISCARD_LO:
            low = ((low & ~mask) | (access.data & mask)) & urpf.RESULT_MASK
        else:
            high = ((high & ~mask) | (access.data & mask)) & urpf.RESULT_MASK
        self.history.append((edge, low, high))
        self.writes += 1

    def at(self, edge):
        """The range in force in the cycle after edge."""
        for written, low, high in reversed(self.history):
            if written <= edge:
                return low, high
        return self.history[0][1:]


class Register:
    """A register as the register port wrote it: (edge, value) for each accepted write, with the reset value from
    each reset on. mask holds its fields."""

    def __init__(self, bench, csr, address, reset_value, mask):
        self.bench = bench
        self.address = address
        self.reset_value = reset_value
        self.mask = mask
        self.history = [(0, reset_value)]
        self.writes = 0
        csr.write_listeners.append(self._written)
        bench.on_reset.append(self._reset)

    @property
    def in_force(self):
        return self.history[-1][1]

    def _reset(self):
        self.history = [(self.bench.edge, self.reset_value)]

    def _written(self, access, edge):
        if access.address != self.address or access.expect != OKAY:
            return
        strobes = sum(0xFF << (8 * byte) for byte in range(4) if access.strobe >> byte & 1) & self.mask
        value = (self.in_force & ~strobes) | (access.data & strobes)
        self.history.append((edge, value))
        self.writes += 1

    def at(self, edge):
        """The value in the cycle after edge."""
        for written, value in reversed(self.history):
            if written <= edge:
                return value
        return self.history[0][1]

    def written_at(self, edge):
        """Whether a write accepted at edge changed the value."""
        if len(self.history) == 1:
            return False
        return self.at(edge) != self.at(edge - 1)


ECMP_WINDOW_MASK = (1 << defs.OM_ECMP_WINDOW_ENABLE) | (
    ((1 << defs.OM_WINDOW_BASE_BITS) - 1) << defs.OM_ECMP_WINDOW_BASE_LSB)


def expected_ecmp_geometry():
    return ecmp.GEOMETRIES[os.environ.get("OM_GEOMETRY", "sim")]


class Versions:
    """The route set and the ECMP group and member tables in every version, with the routes each version changed
    so that a key's answer over a range of versions needs a brute-force lookup only where a change covers it.

    damaged holds the ECMP places that read as uncorrectable, ("group", number) and ("member", word), for tests
    that plant errors. Posted member words that the testbench writes itself (member_words) are held until the
    next commit made here, which links them."""

    def __init__(self):
        self.lpm = VersionedLpm()
        self.changed = {}
        self._matchers = {}
        self.damaged = set()
        self.posted_words = {}
        self.acls = AclBook(self)

    @property
    def latest(self):
        return self.lpm.latest

    def load(self, routes, groups=None, words=None):
        """The next version holds exactly routes, and the group entries and member words given (others zero)."""
        version = self.lpm.add_version(routes, groups, words)
        self.changed[version] = None
        self.posted_words = {}
        return version

    def commit(self, updates=(), groups=None, words=None):
        words = dict(words or {})
        if self.posted_words:
            words = {**self.posted_words, **words}
            self.posted_words = {}
        version = self.lpm.commit(updates, groups=groups, words=words)
        self.changed[version] = [route for _, route in updates]
        return version

    def post_words(self, words):
        self.posted_words.update(words)

    def resolver(self, mixed, window, group_bits):
        """Resolution of brute-force answers at a version, for one key's hash and window."""
        return Resolver(self.lpm, mixed, window, group_bits, self.damaged)

    def planned(self, updates, first_version):
        """Record changes that the builder's planner committed one per version from first_version."""
        for number, (_, route) in enumerate(updates):
            self.changed[first_version + number] = [route]

    def answer(self, vrf, family, address, version):
        return expected_of(self.lpm.lookup(vrf, family, address, version))

    def profile(self, vrf, family, address, low, high, resolver=None):
        """(first version, answer) of each run of equal answers over versions low to high; with a resolver
        (Versions.resolver) the answers are final destination answers of five fields."""
        lookup = self.lpm.lookup
        raw = expected_of(lookup(vrf, family, address, low))
        resolution = None
        if resolver:
            resolution = resolver.resolution(raw, low)
            points = [(low, resolution.answer)]
        else:
            points = [(low, raw)]
        changed = self.changed
        matchers = self._matchers
        tables = self.lpm.ecmp_changes if resolver else {}
        for version in range(low + 1, high + 1):
            routes = changed.get(version, ())
            covered = routes is None
            if not covered and routes:
                cached = matchers.get(version)
                if cached is None or cached[0] is not routes:
                    cached = matchers[version] = (routes, _matcher(routes))
                for route_vrf, route_family, shift, bits in cached[1]:
                    if route_vrf == vrf and route_family == family and address >> shift == bits:
                        covered = True
                        break
            if covered:
                raw = expected_of(lookup(vrf, family, address, version))
            elif version in tables:
                # with the route answer unchanged, a version that wrote neither the group entry nor the member
                # word that the last resolution read leaves the final answer as it was
                groups, words = tables[version]
                if resolution.group not in groups and resolution.word not in words:
                    continue
            else:
                continue
            if resolver:
                resolution = resolver.resolution(raw, version)
                answer = resolution.answer
            else:
                answer = raw
            if answer != points[-1][1]:
                points.append((version, answer))
        return points


class Resolver:
    """Resolution of brute-force answers at any version for one key's mixed hash and window."""

    __slots__ = ("lpm", "mixed", "window", "group_bits", "damaged")

    def __init__(self, lpm, mixed, window, group_bits, damaged):
        self.lpm = lpm
        self.mixed = mixed
        self.window = window
        self.group_bits = group_bits
        self.damaged = damaged

    def resolution(self, answer, version):
        return self.lpm.resolve(answer, version, self.mixed, self.window, self.group_bits, self.damaged)


def _matcher(routes):
    """(vrf, family, shift, prefix bits) of each route, for the cover test of profile."""
    return [(route.vrf, route.family, FAMILY_WIDTH[route.family] - route.length,
             route.prefix >> (FAMILY_WIDTH[route.family] - route.length)) for route in routes]


class Scoreboard:
    # the verdict uses the discard range of the cycle after the edge 49 edges past the source half's slot, which
    # is the edge after the key's
    SOURCE_STAGE = 49
    # the ECMP window of the cycle after the edge 49 edges past the key's own (the destination half's stage 49)
    WINDOW_STAGE = defs.OM_STAGE_GROUP_READ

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
        self.resolved = 0
        self.window_cache = {}
        self.widest = 0
        self.barred = 0
        self.group_bits = expected_ecmp_geometry().group_bits
        self.cover = Cover(bench, ring, label)
        self.discard = DiscardRange(bench, ring.csr)
        self.window = Register(bench, ring.csr, defs.OM_REG_ECMP_WINDOW, 0, ECMP_WINDOW_MASK)
        self.windows = {}
        self.seed = Register(bench, ring.csr, defs.OM_REG_ECMP_SEED, 0, (1 << defs.OM_FLOW_HASH_BITS) - 1)
        self.acl_ctrl = Register(bench, ring.csr, defs.OM_REG_ACL_CTRL, 0, 1 << defs.OM_ACL_CTRL_ENABLE)
        self.acl_statuses = [0, 0, 0, 0]
        self.acl_checked = 0
        self.acl_special = 0
        self.acl_mismatches = 0
        self.acl_mixed = 0
        self.urpf_keys = 0
        self.verdicts = [0, 0, 0, 0]
        self.source_statuses = [0, 0, 0, 0]
        self.reasons = dict.fromkeys(urpf.REASONS, 0)
        self.outcomes = dict.fromkeys(ecmp.OUTCOMES, 0)
        self.pairs_checked = 0
        self.pairs_one_version = 0
        self.pairs_between = 0
        # verdicts that a range write one edge earlier or later would have changed
        self.edge_sensitive = 0
        # destination answers that a window or seed write one edge earlier or later would have changed
        self.ecmp_edge_sensitive = 0
        # resolved results by group and member index, for the spread report
        self.members = {}
        self.listeners = []

    def key_sent(self, lookup):
        lookup.low = self.ring.jlo
        lookup.high = self.ring.high
        if lookup.high < self.ring.jhi:
            self.barred += 1

    @property
    def urpf_counts(self):
        """Results received with a verdict other than 0, fails and unknown verdicts, as counters 13 to 15 count."""
        return sum(self.verdicts[1:]), self.verdicts[urpf.FAIL], self.verdicts[urpf.UNKNOWN]

    # ECMP context of a key

    def window_of(self, lookup, shift=0):
        value = self.window.at(lookup.edge + self.WINDOW_STAGE + shift)
        window = self.windows.get(value)
        if window is None:
            window = self.windows[value] = ecmp.Window.from_register(value)
        return window

    def mixed_of(self, lookup, shift=0):
        return ecmp.mix(lookup.flow_hash or 0, self.seed.at(lookup.edge + shift))

    def resolver_of(self, lookup, window_shift=0, seed_shift=0):
        return self.versions.resolver(self.mixed_of(lookup, seed_shift), self.window_of(lookup, window_shift),
                                      self.group_bits)

    def _fields(self, lookup, data):
        """The destination answer of five fields, after the field rules of the result."""
        bench = self.bench
        status = (data >> defs.OM_RES_STATUS_LSB) & 3
        length = (data >> defs.OM_RES_LEN_LSB) & 0xFF
        value = data & RESULT_MASK
        resolved = (data >> defs.OM_RES_RESOLVED_BIT) & 1
        group = (data >> defs.OM_RES_GROUP_LSB) & GROUP_MASK
        tag = (data >> defs.OM_RES_TAG_LSB) & 0xFFFF
        self.statuses[status] += 1
        self.resolved += resolved
        if tag != lookup.tag:
            bench.error(f"result tag {tag:04x} for key {lookup.describe()}")
        if (data >> 31) & 1 or (data >> 94) & 3 or data >> (defs.OM_RES_RULE_MSB + 1):
            bench.error(f"result bit 31, bits 95:94 or bits above 111 set in {data:028x}")
        if status in (STATUS_MISS, STATUS_POISON) and (length or value or resolved or group):
            bench.error(f"{STATUS_NAMES[status]} result with length {length}, index {value}, resolved {resolved}, "
                        f"group {group}")
        if status == STATUS_EMPTY and (value or resolved):
            bench.error(f"empty-group result with index {value} and resolved {resolved}")
        if status == STATUS_HIT and group and not resolved:
            bench.error(f"unresolved hit with group field {group}")
        return (status, length, value, resolved, group)

    def classified(self, lookup):
        """Whether a key is classified: CLASSIFY set and ACL_CTRL.ENABLE in its stage 0."""
        return (getattr(lookup, "classify", False)
                and self.acl_ctrl.at(lookup.edge) >> defs.OM_ACL_CTRL_ENABLE & 1)

    def _acl_fields(self, lookup, data, edge):
        """The ACL answer; returns it when it is to be checked against the versions, else None."""
        answer = result_answer(data)
        self.acl_statuses[answer.status] += 1
        if answer.status != 1 and answer.rule:
            self.bench.error(f"key {lookup.describe()}: {show_answer(answer)}, rule number must be 0")
        if not self.classified(lookup):
            if answer != ACL_UNCLASSIFIED:
                self._acl_mismatch(lookup, answer, [ACL_UNCLASSIFIED], edge, "(not classified)")
            self.cover.count_acl(lookup, answer, classified=False)
            return None
        allowed = lookup.acl_expect
        if allowed is None:
            return answer
        self.acl_special += 1
        if allowed is not ANY and answer not in allowed:
            self._acl_mismatch(lookup, answer, allowed, edge, "(fixed answers)")
        else:
            self.cover.count_acl(lookup, answer)
        return None

    def _acl_mismatch(self, lookup, got, allowed, edge, context):
        self.mismatches += 1
        self.acl_mismatches += 1
        choices = ", ".join(sorted(show_answer(answer) for answer in allowed))
        self.bench.error(f"{self.label} key {lookup.describe()} sent at edge {lookup.edge}, result at edge {edge}: "
                         f"got {show_answer(got)}, expected one of [{choices}] {context}".strip())

    def result(self, lookup, data, edge):
        bench = self.bench
        got = self._fields(lookup, data)
        acl_got = self._acl_fields(lookup, data, edge)
        source = None
        if lookup.source is None:
            if (data >> 48) & 0xFFFFFFFF:
                bench.error(f"key {lookup.describe()} without uRPF has result bits 79:48 "
                            f"{(data >> 48) & 0xFFFFFFFF:08x}")
        else:
            source = self._source_fields(lookup, data, edge)
        for listener in self.listeners:
            listener(lookup, got, source, edge)

        halves = [(lookup.address, got, lookup.expect, "")]
        if source is not None:
            halves.append((lookup.source, source, lookup.source_expect, "source "))
        mixed = self.mixed_of(lookup)
        ecmp_window = self.window_of(lookup)
        version_checked = []
        window = None
        for address, answer, allowed, what in halves:
            if allowed is None:
                version_checked.append((address, answer, what))
                continue
            self.special += 1
            if allowed is ANY:
                continue
            if what:
                self._count_source(lookup, answer, ecmp_window)
            else:
                allowed = {widened(item) for item in allowed}
                self._count(lookup, answer, mixed, ecmp_window)
            if answer not in allowed:
                self._mismatch(lookup, answer, allowed, edge, "", what)
        if not version_checked and acl_got is None:
            return
        window = self._window(lookup.low, lookup.high)
        if window is None:
            self.unchecked += len(version_checked) + (acl_got is not None)
            return
        low_version, high_version = window
        self.widest = max(self.widest, high_version - low_version)
        runs = []
        single = True
        for address, answer, what in version_checked:
            resolver = None if what else self.versions.resolver(mixed, ecmp_window, self.group_bits)
            profile = self.versions.profile(lookup.vrf, lookup.family, address, low_version, high_version, resolver)
            answers = {item for _, item in profile}
            self.checked += 1
            if what:
                self._count_source(lookup, answer, ecmp_window)
            else:
                self._count(lookup, answer, mixed, ecmp_window,
                            self._edge_points(lookup, answer, low_version, high_version))
            if answer not in answers:
                self._mismatch(lookup, answer, answers, edge, f"versions {low_version} to {high_version}", what)
                return
            single = single and len(answers) == 1
            runs.append(runs_of(profile, answer, high_version))
        pair = len(runs) == 2
        if acl_got is not None:
            profile = self.versions.acls.profile(lookup.number, lookup.acl_key, low_version, high_version)
            answers = {item for _, item in profile}
            self.acl_checked += 1
            if acl_got not in answers:
                self._acl_mismatch(lookup, acl_got, answers, edge, f"versions {low_version} to {high_version}")
                return
            self.cover.count_acl(lookup, acl_got)
            single = single and len(answers) == 1
            runs.append(runs_of(profile, acl_got, high_version))

        start = max(lookup.low, self.low)
        if pair:
            self.pairs_checked += 1
        if single:
            self._advance(start, edge, lookup, got)
            return
        joint = reduce(meet, runs)
        states = self.ring.states
        for commits in range(start, lookup.high + 1):
            state = states[commits]
            if touches(joint, state):
                if pair:
                    self.pairs_one_version += 1
                self._advance(commits, edge, lookup, got)
                return
            # between the commits of one version each key sees the version before or after it, so the two halves,
            # which see the same commits, may answer from each of the two, and so may the route and ACL answers
            if len(runs) > 1 and state[0] < state[1] and all(touches(run, state) for run in runs):
                if pair:
                    self.pairs_between += 1
                if acl_got is not None:
                    self.acl_mixed += 1
                self._advance(commits, edge, lookup, got)
                return
        listed = ", ".join(f"{number}: {self.ring.states[number]}" for number in range(lookup.low, lookup.high + 1))
        if acl_got is not None and not joint:
            self._acl_mismatch(lookup, acl_got, [], edge,
                               f"with destination {show(got)}{' and source ' + show(source) if pair else ''}: no "
                               f"version from {low_version} to {high_version} gives every answer of the key "
                               f"(versions of each: {runs}), commits {lookup.low} to {lookup.high}, versions after "
                               f"each {listed}")
            return
        if pair and not joint:
            self._mismatch(lookup, source, [], edge,
                           f"with destination {show(got)}: no version from {low_version} to {high_version} gives "
                           f"both answers (destination in versions {runs[0]}, source in versions {runs[1]}), "
                           f"commits {lookup.low} to {lookup.high}, versions after each {listed}", "source ")
            return
        self._mismatch(lookup, got, [got], edge,
                       f"but an earlier lookup ({self.low_cause}, result at edge {self.low_edge}) already saw "
                       f"{self.low} commits, and this answer{' pair' if pair else ''} holds only before that "
                       f"(commits {lookup.low} to {lookup.high}, versions after each {listed})")

    def _edge_points(self, lookup, answer, low_version, high_version):
        """Cover points of a key at a window or seed write: the write one edge earlier or later would have given
        an answer that no version of the key's window gives."""
        points = []
        for name, register, stage, first in (("window", self.window, self.WINDOW_STAGE, "at stage 49"),
                                             ("seed", self.seed, 0, "at the transfer edge")):
            for label, offset in ((first, 0), ("one edge late", 1)):
                if not register.written_at(lookup.edge + stage + offset):
                    continue
                # the value that the key would have used had the write come on the other side of its edge
                other = -1 if offset == 0 else 1
                if name == "window":
                    resolver = self.resolver_of(lookup, window_shift=other)
                else:
                    resolver = self.resolver_of(lookup, seed_shift=other)
                profile = self.versions.profile(lookup.vrf, lookup.family, lookup.address, low_version,
                                                high_version, resolver)
                if answer not in {item for _, item in profile}:
                    self.ecmp_edge_sensitive += 1
                    points.append(f"ecmp {name} write {label}")
        return points

    def _count(self, lookup, answer, mixed, window, points=()):
        status, length, value, resolved, group = answer
        if resolved:
            members = self.members.setdefault(group, {})
            members[value] = members.get(value, 0) + 1
        outcome = self.cover.count(lookup, answer, mixed, window, self.group_bits, points, self.versions.damaged)
        if outcome is not None:
            self.outcomes[outcome] += 1

    def _source_fields(self, lookup, data, edge):
        bench = self.bench
        status, length, value, verdict = urpf.unpack(data)
        self.urpf_keys += 1
        self.verdicts[verdict] += 1
        self.source_statuses[status] += 1
        if status == 3:
            bench.error(f"key {lookup.describe()}: source status 3 in result {data:024x}")
        if status != STATUS_HIT and (length or value):
            bench.error(f"key {lookup.describe()}: source {STATUS_NAMES[status]} with length {length} and index "
                        f"{value}")
        source = (status, length, value)
        used = lookup.edge + 1 + self.SOURCE_STAGE
        discard = self.discard.at(used)
        wanted = urpf.verdict(source, lookup.allow_default, discard)
        if any(urpf.verdict(source, lookup.allow_default, self.discard.at(near)) != wanted
               for near in (used - 1, used + 1)):
            self.edge_sensitive += 1
        if verdict != wanted:
            self.mismatches += 1
            bench.error(f"{self.label} key {lookup.describe()} sent at edge {lookup.edge}, result at edge {edge}: "
                        f"verdict {urpf.VERDICT_NAMES[verdict]} for source {show(source)}, expected "
                        f"{urpf.VERDICT_NAMES[wanted]} (discard range {discard[0]:#x} to {discard[1]:#x} after edge "
                        f"{used})")
        return source

    def _count_source(self, lookup, source, window):
        discard = self.discard.at(lookup.edge + 1 + self.SOURCE_STAGE)
        reason = urpf.reason(source, lookup.allow_default, discard)
        self.reasons[reason] += 1
        self.cover.count_source(lookup, source, reason, window)

    def _advance(self, commits, edge, lookup, got):
        if commits > self.low:
            self.low = commits
            self.low_edge = edge
            self.low_cause = f"key {lookup.describe()} got {show(got)}"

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

    def _mismatch(self, lookup, got, allowed, edge, context, what=""):
        self.mismatches += 1
        choices = ", ".join(sorted(show(answer) for answer in allowed))
        self.bench.error(f"{self.label} key {lookup.describe()} sent at edge {lookup.edge}, result at edge {edge}: "
                         f"got {what}{show(got)}, expected one of [{choices}] {context}".strip())

    def summary(self):
        self.cover.write()
        text = (f"{self.cover.summary()}; {self.checked} answers checked against the brute force, {self.special} "
                f"against fixed answers, {self.unchecked} unchecked (window inside a table load), statuses "
                f"hit {self.statuses[1]} ({self.resolved} resolved) miss {self.statuses[0]} poison "
                f"{self.statuses[2]} empty group {self.statuses[3]}, widest window {self.widest} versions, "
                f"{self.barred} keys held below fetched commits by a failing command, {self.mismatches} mismatches")
        if self.window.writes or self.resolved or self.statuses[3]:
            outcomes = ", ".join(f"{name} {count}" for name, count in self.outcomes.items())
            text += (f"; ECMP outcomes of the counted keys: {outcomes}; window written {self.window.writes} times, "
                     f"seed {self.seed.writes} times, {self.ecmp_edge_sensitive} answers that such a write one "
                     "edge earlier or later would have changed")
        if sum(self.acl_statuses[1:]):
            text += (f"; ACL: not classified {self.acl_statuses[0]} match {self.acl_statuses[1]} no match "
                     f"{self.acl_statuses[2]} poison {self.acl_statuses[3]}, {self.acl_checked} checked against "
                     f"the classifier over versions, {self.acl_special} against fixed answers, {self.acl_mixed} "
                     f"between the commits of one version, {self.acl_mismatches} ACL mismatches")
        if self.urpf_keys:
            reasons = ", ".join(f"{name} {count}" for name, count in self.reasons.items())
            text += (f"; uRPF: {self.urpf_keys} keys, verdicts pass {self.verdicts[1]} fail {self.verdicts[2]} "
                     f"unknown {self.verdicts[3]}, source statuses hit {self.source_statuses[1]} miss "
                     f"{self.source_statuses[0]} poison {self.source_statuses[2]}; checked reasons: {reasons}; "
                     f"{self.pairs_checked} pairs checked against versions, {self.pairs_one_version} with both "
                     f"answers from one version over changes, {self.pairs_between} between the commits of one "
                     f"version; discard range written {self.discard.writes} times, {self.edge_sensitive} verdicts "
                     "that a write one edge earlier or later would have changed")
        return text
