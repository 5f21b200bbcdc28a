"""Lookup over memory images by the rules of the interface specification.

It reads only the image (words, records, displacement, short-prefix and VRF-default entries, tile map and
shape), never the builder's trees, so it checks the builder's encoding as well as its algorithms.
"""

from dataclasses import dataclass, field

from . import ecmp
from .hashing import gf_mul, mix

HIT = "hit"
MISS = "miss"
POISON = "poison"


@dataclass
class Image:
    tile_bits: int
    word_bits: int
    record_bits: int
    bucket_bits: int
    widths: dict  # family -> W
    tile_map: list  # [level][tile] -> engine
    words: dict = field(default_factory=dict)  # (level, tile, word) -> 256-bit data
    records: dict = field(default_factory=dict)  # slot -> 192-bit record
    displacement: dict = field(default_factory=dict)  # bucket -> 64-bit data of the active bank
    short: dict = field(default_factory=dict)  # index -> 64-bit entry
    vrf_defaults: dict = field(default_factory=dict)  # index -> 64-bit entry
    groups: dict = field(default_factory=dict)  # ECMP group number -> 64-bit entry
    members: dict = field(default_factory=dict)  # ECMP member word index -> 64-bit data
    member_kinds: dict = field(default_factory=dict)  # member word index -> "posted" or "committed"


STATUS_CODES = {HIT: ecmp.HIT, MISS: ecmp.MISS, POISON: ecmp.POISON}
POISON_CAUSES = ("record", "node word", "continuation word", "map fault", "format error")
SUFFIX_BUCKETS = ((0, 0), (1, 15), (16, 31), (32, 63), (64, 95), (96, 119), (120, 127))


class FormatError(Exception):
    def __init__(self, message, cause="format error"):
        super().__init__(message)
        self.cause = cause


def suffix_bucket(width):
    for low, high in SUFFIX_BUCKETS:
        if low <= width <= high:
            return f"{low}-{high}"
    raise ValueError(f"suffix width {width}")


# features of every 7-bit width field and 3-bit start level
SUFFIX_FEATURES = tuple(("suffix", suffix_bucket(width)) for width in range(128))
START_FEATURES = tuple(("start", level) for level in range(8))
ROOT_NODE = ("root", "node")
ROOT_LEAF = ("root", "leaf")
ENGINE_SOURCES = tuple(f"engine {engine}" for engine in range(4))

# Node fields and leaf entry tables are decoded once per distinct word, since a run reads the same words for many
# keys. Both tables are emptied when they grow past the limit.
DECODED_LIMIT = 1 << 17
_NODES = {}
_ENTRIES = {}


def node_fields(word):
    """(stride, offset, packing, base, ltoh, htol, features, child indices) of a node word, or the message of its
    format error; child indices is filled as the stride values are met."""
    fields = _NODES.get(word)
    if fields is not None:
        return fields
    stride = word >> 250 & 0xF
    offset = word >> 243 & 0x7F
    n_low = word >> 240 & 7
    n_high = word >> 237 & 7
    packing_code = word >> 235 & 3
    base = word >> 221 & 0x3FFF
    if stride == 0 or stride > 10 or offset + stride > 128 or n_low > 5 or n_high > 5:
        fields = "bad node"
    elif packing_code == 3:
        fields = "node packing 3"
    else:
        packing = (1, 2, 4)[packing_code]
        ltoh = [word >> (211 - 10 * j) & 0x3FF for j in range(n_low)]
        htol = [word >> (161 - 10 * j) & 0x3FF for j in range(n_high)]
        features = (("stride", stride), ("ltoh", n_low), ("htol", n_high), ("packing", packing))
        fields = (stride, offset, packing, base, ltoh, htol, features, {})
    if len(_NODES) >= DECODED_LIMIT:
        _NODES.clear()
    _NODES[word] = fields
    return fields


def entry_table(value, top, space, count, width, offset):
    """(length, result, shift, mask, suffix) of each entry, longest first and in entry order among equal lengths,
    or the message of a format error. An entry matches a key whose bits key >> shift & mask equal its suffix."""
    place = (value, top, space, count, width, offset)
    table = _ENTRIES.get(place)
    if table is not None:
        return table
    size = width + 28
    if count * size > space or offset + width > 128:
        table = "leaf entries overrun"
    else:
        rows = []
        for index in range(count):
            entry = bits(value, top - index * size, top - (index + 1) * size + 1)
            length = entry >> 20 & 0xFF
            result = entry & 0xFFFFF
            if length > 128 or length > offset + width:
                table = "entry length"
                break
            if length > offset:
                compared = length - offset
                rows.append((length, result, 128 - offset - compared, (1 << compared) - 1,
                             (entry >> 28) >> (width - compared)))
            else:
                rows.append((length, result, 0, 0, 0))
        else:
            rows.sort(key=lambda row: -row[0])
            table = tuple(rows)
    if len(_ENTRIES) >= DECODED_LIMIT:
        _ENTRIES.clear()
    _ENTRIES[place] = table
    return table


def bits(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def key_bits(key, position, count):
    """count key bits from key position on, position 0 being the most significant address bit."""
    if count == 0:
        return 0
    return (key >> (128 - position - count)) & ((1 << count) - 1)


def child_index(c, ltoh, htol):
    """Algorithm 5 with the comparison directions of the worked example."""
    n_low = len(ltoh)
    n_high = len(htol)
    a = ltoh[n_low - 1] if n_low > 0 else -1
    if n_low > 0 and c <= a:
        return sum(1 for value in ltoh if value < c)
    if n_high > 0 and c >= htol[0]:
        return sum(1 for value in htol if value <= c) - 1 + htol[0] - a + n_low - 1
    return c - a + n_low - 1


class Walker:
    """damaged holds the uncorrectable places that a test made: ("record", slot) and ("word", level, tile, word).
    A lookup given a notes list appends to it the features that its walks used, as tuples."""

    def __init__(self, image, damaged=None):
        self.image = image
        self.tiles = 1 << image.tile_bits
        self.tile_words = 1 << image.word_bits
        self.damaged = damaged if damaged is not None else set()
        self.notes = None

    def note(self, *feature):
        if self.notes is not None:
            self.notes.append(feature)

    def read(self, level, engine, pointer, kind="node word"):
        tile = pointer >> 10
        word = pointer & 0x3FF
        if tile >= self.tiles or word >= self.tile_words:
            raise FormatError(f"pointer {pointer:#x} out of range", "map fault")
        if self.image.tile_map[level][tile] != engine:
            raise FormatError(f"map fault: level {level} tile {tile} not mapped to engine {engine}", "map fault")
        if self.damaged and ("word", level, tile, word) in self.damaged:
            raise FormatError(f"uncorrectable {kind} at level {level} tile {tile} word {word}", kind)
        return self.image.words.get((level, tile, word), 0)

    def lookup(self, vrf, family, address, notes=None):
        """(status, length, result) for an address in its family's own width."""
        key = address << 96 if family == 0 else address
        self.notes = notes
        try:
            return self._lookup(vrf, family, key)
        except FormatError as error:
            self.note("poison", error.cause)
            return POISON, 0, 0
        finally:
            self.notes = None

    def _lookup(self, vrf, family, key):
        image = self.image
        width = image.widths[family]
        bin_bits = key >> (128 - width)
        g, h1, h2 = mix((vrf << 25) | (family << 24) | bin_bits)
        bucket = g & ((1 << image.bucket_bits) - 1)
        displacement = image.displacement.get(bucket, 0)
        d0 = displacement >> 14 & 0x3FFF
        d1 = displacement & 0x3FFF
        slot = (h1 ^ gf_mul(d0, h2) ^ d1) & ((1 << image.record_bits) - 1)
        self.note("width", family, width)
        if self.damaged and ("record", slot) in self.damaged:
            raise FormatError(f"uncorrectable record at slot {slot:#x}", "record")
        record = image.records.get(slot, 0)
        bin_hit = (record >> 191 & 1 == 1 and record >> 179 & 0xFFF == vrf
                   and record >> 178 & 1 == family and record >> 154 & 0xFFFFFF == bin_bits)

        candidates = []
        if bin_hit:
            for engine in range(4):
                descriptor = record >> (102 - 23 * engine) & 0x7FFFFF
                answer = self.walk(engine, descriptor, key, width)
                if answer is not None:
                    candidates.append(answer + (ENGINE_SOURCES[engine],))
            if record >> 153 & 1:
                candidates.append((record >> 145 & 0xFF, record >> 125 & 0xFFFFF, "bin default"))
        else:
            answer = self.short_answer(vrf, family, key)
            if answer is not None:
                candidates.append(answer + ("short prefix",))

        best = None
        for candidate in candidates:
            if best is None or candidate[0] > best[0]:
                best = candidate
        if best is not None:
            self.note("source", best[2])
            return HIT, best[0], best[1]
        default = image.vrf_defaults.get(family * 4096 + vrf, 0)
        if bits(default, 20, 20):
            self.note("source", "VRF default")
            return HIT, 0, bits(default, 19, 0)
        self.note("source", "miss")
        return MISS, 0, 0

    def resolve(self, answer, mixed, window, group_bits, damaged=frozenset()):
        """ecmp.resolve of a walked answer over the image's group and member tables; damaged places
        ("group", number) and ("member", word), of the walker or given, read as uncorrectable."""
        status = STATUS_CODES[answer[0]]
        readers = ecmp.table_readers(self.image.groups, self.image.members, self.damaged | set(damaged))
        return ecmp.resolve((status,) + tuple(answer[1:]), mixed, window, group_bits, *readers)

    def short_answer(self, vrf, family, key):
        best = None
        for index in sorted(self.image.short):
            entry = self.image.short[index]
            if not bits(entry, 0, 0) or bits(entry, 12, 1) != vrf or bits(entry, 13, 13) != family:
                continue
            length = bits(entry, 18, 14)
            prefix = bits(entry, 42, 19)
            if length == 0 or (prefix >> (24 - length)) == key_bits(key, 0, length):
                if best is None or length > best[0]:
                    best = (length, bits(entry, 62, 43))
        return best

    def walk(self, engine, descriptor, key, width=0):
        kind = descriptor >> 21 & 3
        if kind == 0:
            return None
        level = descriptor >> 18 & 7
        packing_code = descriptor >> 16 & 3
        slot = descriptor >> 14 & 3
        pointer = descriptor & 0x3FFF
        if kind == 3:
            raise FormatError("root type 3")
        notes = self.notes
        if notes is not None:
            notes.append(START_FEATURES[level])
        if kind == 2 and packing_code != 0:
            if packing_code == 3:
                raise FormatError("root packing 3")
            packing = 2 if packing_code == 1 else 4
            if slot >= packing:
                raise FormatError("root slot out of range")
            if notes is not None:
                notes.append(("root", f"packed {packing}"))
            return self.packed_leaf(self.read(level, engine, pointer), packing, slot, key)
        if notes is not None:
            notes.append(ROOT_NODE if kind == 1 else ROOT_LEAF)
        word = self.read(level, engine, pointer)
        checked = width
        while True:
            kind = word >> 254 & 3
            if kind == 2:
                return self.leaf(engine, level, word, key)
            if kind != 1:
                raise FormatError(f"word type {kind}")
            if level == 7:
                raise FormatError("node at level 7")
            fields = node_fields(word)
            if fields.__class__ is str:
                raise FormatError(fields)
            stride, offset, packing, base, ltoh, htol, features, children = fields
            if notes is not None:
                notes.extend(features)
                if offset > checked:
                    notes.append(("skip node",))
            checked = offset + stride
            choice = key >> (128 - offset - stride) & ((1 << stride) - 1)
            index = children.get(choice)
            if index is None:
                index = children[choice] = child_index(choice, ltoh, htol)
            if index < 0:
                raise FormatError("negative child index")
            child_word = (base & 0x3FF) + index // packing
            if child_word > 0x3FF or child_word >= self.tile_words:
                raise FormatError("child address out of range")
            level += 1
            child = self.read(level, engine, (base & ~0x3FF) | child_word)
            if packing > 1:
                return self.packed_leaf(child, packing, index % packing, key)
            word = child

    def packed_leaf(self, word, packing, slot, key):
        size = 256 // packing
        value = bits(word, 255 - slot * size, 256 - (slot + 1) * size)
        if bits(value, size - 1, size - 2) != 2:
            raise FormatError("packed slot type")
        count = bits(value, size - 3, size - 6)
        width = bits(value, size - 7, size - 13)
        offset = bits(value, size - 14, size - 20)
        notes = self.notes
        if notes is not None:
            notes.append(("leaf entries", count))
            notes.append(SUFFIX_FEATURES[width])
        return self.entries(value, size - 21, size - 20, count, width, offset, key)

    def leaf(self, engine, level, word, key):
        count = word >> 250 & 0xF
        width = word >> 243 & 0x7F
        offset = word >> 236 & 0x7F
        best = self.entries(word, 220, 221, count, width, offset, key)
        follow = word >> 235 & 1
        following = word >> 221 & 0x3FFF
        words = 1
        total = count
        while follow:
            if level == 7:
                raise FormatError("continuation from level 7")
            level += 1
            words += 1
            word = self.read(level, engine, following, "continuation word")
            if word >> 254 & 3 != 2:
                raise FormatError("continuation type")
            count = word >> 250 & 0xF
            total += count
            answer = self.entries(word, 234, 235, count, width, offset, key)
            if answer is not None and (best is None or answer[0] > best[0]):
                best = answer
            follow = word >> 249 & 1
            following = word >> 235 & 0x3FFF
        notes = self.notes
        if notes is not None:
            notes.append(("leaf words", words))
            notes.append(("leaf entries", total))
            notes.append(SUFFIX_FEATURES[width])
        return best

    def entries(self, value, top, space, count, width, offset, key):
        table = entry_table(value, top, space, count, width, offset)
        if table.__class__ is str:
            raise FormatError(table)
        for length, result, shift, mask, suffix in table:
            if key >> shift & mask == suffix:
                return length, result
        return None


def census(image):
    """Every node and leaf reachable from the records of an image, as dicts, for checks of the builder's shapes.

    Children are found by running the child index over every stride value, so a child that no key reaches is
    missed on purpose.
    """
    walker = Walker(image)
    found = []

    def leaf_word(engine, level, word, packed):
        if packed:
            found.append(dict(kind="leaf", level=level, words=1, entries=bits(word[0], word[1] - 3, word[1] - 6),
                              width=bits(word[0], word[1] - 7, word[1] - 13), packing=packed))
            return
        count = bits(word, 253, 250)
        width = bits(word, 249, 243)
        offset = bits(word, 242, 236)
        words = 1
        while bits(word, 235 if words == 1 else 249, 235 if words == 1 else 249):
            following = bits(word, 234, 221) if words == 1 else bits(word, 248, 235)
            level += 1
            word = walker.read(level, engine, following)
            count += bits(word, 253, 250)
            words += 1
        found.append(dict(kind="leaf", level=level - words + 1, words=words, entries=count, width=width,
                          offset=offset, packing=1))

    def packed(engine, level, pointer, packing, slot):
        size = 256 // packing
        word = walker.read(level, engine, pointer)
        leaf_word(engine, level, (bits(word, 255 - slot * size, 256 - (slot + 1) * size), size), packing)

    def visit(engine, level, pointer, checked):
        word = walker.read(level, engine, pointer)
        if bits(word, 255, 254) == 2:
            leaf_word(engine, level, word, 0)
            return
        stride = bits(word, 253, 250)
        offset = bits(word, 249, 243)
        n_low = bits(word, 242, 240)
        n_high = bits(word, 239, 237)
        packing = (1, 2, 4)[bits(word, 236, 235)]
        base = bits(word, 234, 221)
        ltoh = [bits(word, 220 - 10 * j, 211 - 10 * j) for j in range(n_low)]
        htol = [bits(word, 170 - 10 * j, 161 - 10 * j) for j in range(n_high)]
        children = max(child_index(c, ltoh, htol) for c in range(1 << stride)) + 1
        found.append(dict(kind="node", level=level, stride=stride, offset=offset, ltoh=n_low, htol=n_high,
                          packing=packing, children=children, skip=offset > checked))
        for index in range(children):
            target = base + index // packing
            if packing > 1:
                packed(engine, level + 1, target, packing, index % packing)
            else:
                visit(engine, level + 1, target, offset + stride)

    for slot, record in sorted(image.records.items()):
        if not bits(record, 191, 191):
            continue
        width = image.widths[bits(record, 178, 178)]
        for engine in range(4):
            descriptor = bits(record, 124 - 23 * engine, 102 - 23 * engine)
            kind = bits(descriptor, 22, 21)
            level = bits(descriptor, 20, 18)
            pointer = bits(descriptor, 13, 0)
            if kind == 0:
                continue
            before = len(found)
            if kind == 2 and bits(descriptor, 17, 16):
                packed(engine, level, pointer, 2 if bits(descriptor, 17, 16) == 1 else 4, bits(descriptor, 15, 14))
            else:
                visit(engine, level, pointer, width)
            for item in found[before:]:
                item["engine"] = engine
                item["slot"] = slot
                item["root"] = item is found[before]
                item["start"] = level
    return found
