"""Test-plan cover points of the top-level tests.

The points are counted from the reference model's own walk of each checked lookup over a shadow image, which
replays every command of the ring in order, with the node words that a load stores by the backdoor, and takes
the bin widths from the SHAPE writes that were accepted. A
lookup counts only when the model's answer equals the answer checked, so that its features are those of the walk
that gave it. Uncorrectable words are known to the walk only where a test marks them. The source half of a key
with uRPF is walked too; it counts where its answer came from and the rule that decided the verdict. A
destination answer is resolved over the shadow image's group and member tables with the key's window and mixed
hash, and counts the ECMP outcome, the member word's last write (posted or committed), the group's size and the
window edges; the scoreboard adds the points of keys at a window or seed write. A checked ACL answer is walked
over a shadow of the ACL RAMs, which the ACL commands of the ring write, and counts its status, the level of its
leaf word, the node levels above it, its block size, the catch-all and the cause of a poisoned answer.
"""

import os
from pathlib import Path

from model.omodel import aclimage
from model.omodel import commands as cmd
from model.omodel import ecmp, urpf
from model.omodel.acl import MATCH, STATUS_NAMES
from model.omodel.device import Device
from model.omodel.shape import GEOMETRIES, W_DEFAULT, W_LIMITS
from model.omodel.walker import HIT, MISS, POISON, POISON_CAUSES, SUFFIX_BUCKETS, Walker

from . import defs

REPORT = "cover.txt"
STATUS_CODES = {MISS: 0, HIT: 1, POISON: 2}
FAMILY_NAMES = ("ipv4", "ipv6")
SOURCES = ("engine 0", "engine 1", "engine 2", "engine 3", "bin default", "short prefix", "VRF default", "miss")

POINTS = ([f"stride {value}" for value in range(1, 11)]
          + [f"nL {value}" for value in range(6)]
          + [f"nH {value}" for value in range(6)]
          + [f"packing {value}" for value in (1, 2, 4)]
          + [f"leaf words {value}" for value in range(1, 5)]
          + [f"leaf entries {value}" for value in range(1, 13)]
          + [f"suffix width {low}-{high}" for low, high in SUFFIX_BUCKETS]
          + ["skip node"]
          + [f"start level {value}" for value in range(8)]
          + [f"root {kind}" for kind in ("node", "leaf", "packed 2", "packed 4")]
          + [f"bin width {family} {value}" for family in FAMILY_NAMES
             for value in range(W_LIMITS[0], W_LIMITS[1] + 1)]
          + [f"source {source}" for source in SOURCES]
          + [f"poison {cause}" for cause in POISON_CAUSES]
          + [f"urpf source {source}" for source in SOURCES]
          + [f"urpf {reason}" for reason in urpf.REASONS])

ECMP_POINTS = [f"ecmp {name}" for name in (
    "resolved", "empty group", "poison group number", "poison group entry", "poison member word",
    "member word posted", "member word committed", "group size 1", "group size odd", "group size 1024",
    "last group of the table", "first group past the table", "window first index", "window last index",
    "below the window", "above the window", "miss in a window at base 0", "hit in a disabled window",
    "source hit in the window", "window write at stage 49", "window write one edge late",
    "seed write at the transfer edge", "seed write one edge late")]
POINTS = POINTS + ECMP_POINTS

ACL_POISON_CAUSES = ("root entry uncorrectable", "reserved reference kind", "word out of range", "word uncorrectable",
                     "node reference to a word of another type", "node at level 7", "cut A", "cut A offset", "cut B",
                     "leaf reference to a word of another type", "leaf slot", "descriptor", "rule row uncorrectable",
                     "rule row type or family")
ACL_POINTS = ([f"acl status {name}" for name in STATUS_NAMES.values()]
              + [f"acl leaf word at level {level}" for level in range(8)]
              + [f"acl node levels {count}" for count in range(8)]
              + [f"acl block of {count}" for count in range(1, 17)]
              + ["acl empty reference", "acl catch-all", "acl no rule of the block matches",
                 "acl match in the last bank", "acl ipv6"]
              + [f"acl poison {cause}" for cause in ACL_POISON_CAUSES])
POINTS = POINTS + ACL_POINTS
ACL_OPCODES = (cmd.OP_ACL_ROOT, cmd.OP_ACL_WORDS, cmd.OP_RULE_ROWS)

NAMES = {"ltoh": "nL", "htol": "nH", "start": "start level", "suffix": "suffix width"}


_POINT_NAMES = {}


def point_name(feature):
    """point_of, kept for each feature seen, since a run meets few distinct features."""
    name = _POINT_NAMES.get(feature)
    if name is None:
        name = _POINT_NAMES[feature] = point_of(feature)
    return name


def point_of(feature):
    kind = feature[0]
    if kind == "width":
        return f"bin width {FAMILY_NAMES[feature[1]]} {feature[2]}"
    return " ".join([NAMES.get(kind, kind)] + [str(value) for value in feature[1:]])


def report_path():
    folder = os.environ.get("TEST_BUILD_DIR")
    return Path(folder) / REPORT if folder else None


# one report per simulator run: a stale one goes at start, and every test of the run adds to the same totals
_TOTALS = {"lookups": 0, "counted": 0, "disagreed": 0, "points": dict.fromkeys(POINTS, 0)}
_STALE = report_path()
if _STALE is not None:
    _STALE.unlink(missing_ok=True)


class Cover:
    def __init__(self, bench, ring, label=""):
        self.bench = bench
        self.ring = ring
        self.label = label
        self.geometry = GEOMETRIES[os.environ.get("OM_GEOMETRY", "sim")]
        self.ecmp_geometry = ecmp.GEOMETRIES[os.environ.get("OM_GEOMETRY", "sim")]
        self.damaged = set()
        self.shape_writes = []
        self.acl_geometry = aclimage.GEOMETRIES["full"]
        self._new_image()
        bench.on_reset.append(self._reset)
        self._watch_shape(ring.csr)

    def _new_image(self):
        geometry = self.geometry
        self.device = Device(geometry.tile_bits, geometry.word_bits, geometry.record_bits, geometry.bucket_bits,
                             W_DEFAULT, self.ecmp_geometry)
        self.walker = Walker(self.device.image, self.damaged)
        self.acl_memory = aclimage.AclMemory(self.acl_geometry, repair_only=False)
        self.applied = len(self.ring.entries)

    def _reset(self):
        # a hard reset clears every RAM, the tile map and SHAPE, and the ring starts again
        self.damaged.clear()
        self.shape_writes.clear()
        self._new_image()

    def _watch_shape(self, csr):
        # SHAPE writes are seen at the register master, which has no listeners of its own
        start_write = csr.start_write

        def watched(address, data, *options, **named):
            access = start_write(address, data, *options, **named)
            if address == defs.OM_REG_SHAPE:
                self.shape_writes.append(access)
            return access

        csr.start_write = watched

    # marks from tests that corrupt stored codewords

    def set_acl_geometry(self, geometry):
        """The ACL RAM sizes that ACL_GEOMETRY reports, before any ACL command."""
        self.acl_geometry = geometry
        self.acl_memory = aclimage.AclMemory(geometry, repair_only=False)

    def damage_acl(self, place):
        """("root", index), ("word", level, word) or ("row", row, bank)."""
        self.damaged.add(("acl",) + tuple(place))

    def damage_record(self, slot):
        self.damaged.add(("record", slot))

    def damage_word(self, level, tile, word):
        self.damaged.add(("word", level, tile, word))

    def damage_group(self, number):
        self.damaged.add(("group", number))

    def damage_member(self, word):
        self.damaged.add(("member", word))

    def repair(self, place):
        self.damaged.discard(place)

    def store_words(self, words, edge):
        """Node words that the backdoor wrote at edge, after every command fetched by then."""
        self._catch_up(edge)
        for targets in cmd.node_targets(words):
            code = self.device.execute(cmd.node_write(targets).beats)
            if code:
                self.bench.fail(f"the shadow image refused backdoor words with code {code}")

    # counting

    def _catch_up(self, edge):
        entries = self.ring.entries
        while self.applied < len(entries):
            entry = entries[self.applied]
            if entry.passed or entry.expect:
                self.applied += 1
                continue
            if entry.fetched_edge is None or entry.fetched_edge > edge:
                break
            if entry.command.beats[0] & 0xFF in ACL_OPCODES:
                self.acl_memory.execute(entry.command.beats)
            else:
                self.device.execute(entry.command.beats)
            self.applied += 1
        widths = dict(W_DEFAULT)
        for access in self.shape_writes:
            if access.done and access.response == 0 and access.edge <= edge:
                widths = {0: access.data & 0x1F, 1: access.data >> 8 & 0x1F}
        self.device.image.widths.update(widths)

    def count(self, lookup, got, mixed=0, window=ecmp.WINDOW_OFF, group_bits=None, extra=(), damaged=frozenset()):
        """Count a checked destination answer of five fields; returns its ECMP outcome when the shadow walk gives
        the same answer, else None. damaged adds ECMP places that read as uncorrectable."""
        self._catch_up(lookup.edge)
        notes = []
        raw = self.walker.lookup(lookup.vrf, lookup.family, lookup.address, notes)
        if group_bits is None:
            group_bits = self.ecmp_geometry.group_bits
        resolution = self.walker.resolve(raw, mixed, window, group_bits, damaged)
        _TOTALS["lookups"] += 1
        if resolution.answer != tuple(got):
            _TOTALS["disagreed"] += 1
            return None
        _TOTALS["counted"] += 1
        points = _TOTALS["points"]
        distinct = set(notes)
        try:
            names = set(map(_POINT_NAMES.__getitem__, distinct))
        except KeyError:
            names = {point_name(feature) for feature in distinct}
        for point in names:
            if point in points:
                points[point] += 1
        for point in self._ecmp_points(raw, resolution, window, group_bits):
            points[point] += 1
        for point in extra:
            points[point] += 1
        return resolution.outcome

    def _ecmp_points(self, raw, resolution, window, group_bits):
        found = []
        outcome = resolution.outcome
        if outcome != "not resolved":
            found.append(f"ecmp {outcome}")
        if outcome == "resolved":
            found.append(f"ecmp member word {self.device.image.member_kinds.get(resolution.word, 'posted')}")
        if outcome in ("resolved", "empty group"):
            size = ecmp.group_fields(self.device.image.groups.get(resolution.group, 0))[1]
            if size == 1:
                found.append("ecmp group size 1")
            if size & 1:
                found.append("ecmp group size odd")
            if size == ecmp.SIZE_MAX:
                found.append("ecmp group size 1024")
        if resolution.group is not None:
            if resolution.group == (1 << group_bits) - 1:
                found.append("ecmp last group of the table")
            if resolution.group == 1 << group_bits:
                found.append("ecmp first group past the table")
        status, _, index = raw
        if status == HIT and window.enabled:
            edges = {window.first: "window first index", window.first + ecmp.WINDOW_INDICES - 1: "window last index",
                     window.first - 1: "below the window", window.first + ecmp.WINDOW_INDICES: "above the window"}
            if index in edges:
                found.append(f"ecmp {edges[index]}")
        if status == MISS and window.enabled and window.base == 0:
            found.append("ecmp miss in a window at base 0")
        if status == HIT and not window.enabled and window.base and index >> ecmp.GROUP_NUMBER_BITS == window.base:
            found.append("ecmp hit in a disabled window")
        return found

    def count_source(self, lookup, got, reason, window=ecmp.WINDOW_OFF):
        """The source half of a key with uRPF, with the verdict rule that its checked answer meets."""
        self._catch_up(lookup.edge)
        notes = []
        status, length, result = self.walker.lookup(lookup.vrf, lookup.family, lookup.source, notes)
        model = (STATUS_CODES[status], length, result)
        _TOTALS["lookups"] += 1
        if model != got:
            _TOTALS["disagreed"] += 1
            return
        _TOTALS["counted"] += 1
        points = _TOTALS["points"]
        for feature in notes:
            if feature[0] == "source":
                points[f"urpf source {feature[1]}"] += 1
        points[f"urpf {reason}"] += 1
        if model[0] == STATUS_CODES[HIT] and window.covers(model[2]):
            points["ecmp source hit in the window"] += 1

    def count_acl(self, lookup, got, classified=True):
        """Count a checked ACL answer when the shadow walk gives the same one."""
        points = _TOTALS["points"]
        if not classified:
            points["acl status not classified"] += 1
            return
        self._catch_up(lookup.edge)
        key = lookup.acl_key
        damaged = {place[1:] for place in self.damaged if place[0] == "acl"}
        walk = aclimage.walk(self.acl_memory, lookup.number, key, damaged)
        _TOTALS["lookups"] += 1
        if walk.answer != tuple(got):
            _TOTALS["disagreed"] += 1
            return
        _TOTALS["counted"] += 1
        found = {f"acl status {STATUS_NAMES[got[0]]}"}
        if key.family:
            found.add("acl ipv6")
        if walk.poison:
            found.add(f"acl poison {walk.poison}")
        elif walk.block is not None:
            found.add(f"acl leaf word at level {walk.levels[-1]}")
            found.add(f"acl node levels {len(walk.levels) - 1}")
            found.add(f"acl block of {walk.block.count}")
            root = aclimage.decode_root(self.acl_memory.roots.get(aclimage.root_index(key.family, lookup.number), 0))
            numbers = [aclimage.row_fields(self.acl_memory.rows.get((walk.block.row, bank), 0)).number
                       for bank in range(walk.block.bank, walk.block.bank + walk.block.count)]
            if got[0] != MATCH or got[1] not in numbers:
                found.add("acl no rule of the block matches")
            elif got[1] == numbers[-1] and walk.block.bank + walk.block.count == aclimage.BANKS:
                found.add("acl match in the last bank")
            if got[0] == MATCH and root.catch_all == got[1] and got[1] not in numbers:
                found.add("acl catch-all")
        else:
            found.add("acl empty reference")
            root = aclimage.decode_root(self.acl_memory.roots.get(aclimage.root_index(key.family, lookup.number), 0))
            if got[0] == MATCH and root.catch_all == got[1]:
                found.add("acl catch-all")
        for point in found:
            points[point] += 1

    def write(self):
        path = report_path()
        if path is None:
            return
        lines = [f"test\t{self.label}"]
        lines += [f"{name}\t{_TOTALS[name]}" for name in ("lookups", "counted", "disagreed")]
        lines += [f"point\t{name}\t{count}" for name, count in _TOTALS["points"].items()]
        path.write_text("\n".join(lines) + "\n")

    def summary(self):
        zero = sum(1 for count in _TOTALS["points"].values() if not count)
        return (f"cover: {_TOTALS['counted']} of {_TOTALS['lookups']} checked lookups counted "
                f"({_TOTALS['disagreed']} where the shadow walk disagreed), {zero} of {len(POINTS)} points at zero")
