"""ACL side of the top-level testbench: classified keys, the rule lists of every version, the software that lays
ACL trees out in the ACL RAMs through the ring, and bit flips in the stored ACL words."""

import bisect
import random

from cocotb.handle import HierarchyArrayObject, HierarchyObject

from model.omodel import acl as rules
from model.omodel import aclbuild
from model.omodel import aclimage as fmt
from model.omodel import commands as cmd
from model.omodel import urpf
from model.omodel.acl import (MATCH, NO_MATCH, NOT_CLASSIFIED, POISON, POISONED, UNCLASSIFIED, Acl, AclAnswer,
                              AclKey, VersionedAcls)
from model.omodel.routes import FAMILY_WIDTH

from . import defs
from .backdoor import WRAPPERS, layouts, stored_value
from .stream import KeyDriver, Lookup

ACL_OPCODES = (cmd.OP_ACL_ROOT, cmd.OP_ACL_WORDS, cmd.OP_RULE_ROWS)
STATUS_NAMES = rules.STATUS_NAMES
RULE_MASK = (1 << defs.OM_ACL_RULE_NUM_BITS) - 1
CLASSIFY_BIT = defs.OM_KEY_ACL_LSB + 6
SOURCE_MASK = ((1 << 128) - 1) << urpf.SOURCE_LSB

# error log RAM numbers
RAM_ROOT = defs.OM_RAM_ACL_ROOT
RAM_LEVEL0 = defs.OM_RAM_ACL_LEVEL0
RAM_RULES = defs.OM_RAM_ACL_RULE

GEOMETRIES = fmt.GEOMETRIES
AclRamGeometry = fmt.AclRamGeometry


def show_answer(answer):
    status, rule = answer
    if status == MATCH:
        return f"acl match rule {rule}"
    if rule:
        return f"acl {STATUS_NAMES[status]} with rule {rule}"
    return f"acl {STATUS_NAMES[status]}"


def result_answer(data):
    return AclAnswer((data >> defs.OM_RES_ACL_STATUS_LSB) & 3, (data >> defs.OM_RES_RULE_LSB) & RULE_MASK)


class AclLookup(Lookup):
    """A key with the fields of classification. acl_source is the source address of the five-tuple; a key with
    uRPF classifies its uRPF source. acl_expect, when given, is the set of allowed ACL answers (or ANY) in place
    of the brute force."""

    def __init__(self, vrf, family, address, expect=None, source=None, allow_default=False, source_expect=None,
                 flow_hash=None, number=0, classify=True, acl_source=0, protocol=0, source_port=0,
                 destination_port=0, acl_expect=None):
        super().__init__(vrf, family, address, expect, source, allow_default, source_expect, flow_hash)
        self.number = number
        self.classify = classify
        self.acl_source = source if source is not None else acl_source
        self.protocol = protocol
        self.source_port = source_port
        self.destination_port = destination_port
        self.acl_expect = acl_expect

    @property
    def acl_key(self):
        return AclKey(self.family, self.acl_source, self.address, self.protocol, self.source_port,
                      self.destination_port)

    def describe(self):
        digits = 8 if self.family == 0 else 32
        text = super().describe()
        if self.classify:
            text += (f" acl {self.number} from {self.acl_source:0{digits}x} proto {self.protocol} ports "
                     f"{self.source_port}->{self.destination_port}")
        return text


def classified(lookup, vrf, family, address, acl_key, number, **options):
    """An AclLookup for a route key and a five-tuple whose destination is the route key's address."""
    return AclLookup(vrf, family, address, number=number, acl_source=acl_key.source, protocol=acl_key.protocol,
                     source_port=acl_key.source_port, destination_port=acl_key.destination_port, **options)


class AclKeyDriver(KeyDriver):
    """The key driver with the classification fields. A key that is not an AclLookup, or has classify False, has
    CLASSIFY 0 and random protocol, ports and ACL number; bit 351 is random in every key. For a classified key
    without uRPF the source field holds the five-tuple's source."""

    def __init__(self, bench):
        super().__init__(bench)
        self.acl_rng = random.Random(bench.seed ^ 0xAC1_F1E1D)
        self.width = len(self.tdata.handle)

    def encode(self, lookup):
        data = super().encode(lookup)
        rng = self.acl_rng
        acl = isinstance(lookup, AclLookup)
        if acl and lookup.classify:
            if lookup.source is None:
                source = urpf.source_field(lookup.family, lookup.acl_source)
                if lookup.family == 0:
                    source |= rng.getrandbits(96) << (urpf.SOURCE_LSB + 32)
                data = (data & ~SOURCE_MASK) | source
            data |= ((lookup.protocol << defs.OM_KEY_PROTO_LSB) | (lookup.source_port << defs.OM_KEY_SPORT_LSB)
                     | (lookup.destination_port << defs.OM_KEY_DPORT_LSB)
                     | (lookup.number << defs.OM_KEY_ACL_LSB) | (1 << CLASSIFY_BIT))
        elif acl:
            data |= ((lookup.protocol << defs.OM_KEY_PROTO_LSB) | (lookup.source_port << defs.OM_KEY_SPORT_LSB)
                     | (lookup.destination_port << defs.OM_KEY_DPORT_LSB) | (lookup.number << defs.OM_KEY_ACL_LSB))
        else:
            data |= rng.getrandbits(46) << defs.OM_KEY_PROTO_LSB
        data |= rng.getrandbits(1) << (CLASSIFY_BIT + 1)
        return data & ((1 << self.width) - 1)


class AclBook:
    """The ACLs of every version, numbered as the route versions are, and the places of the ACL RAMs that read
    as uncorrectable. Expected answers come from the first-match classifier over the lists; only where a test
    marks damage or poisons a format does the walk of the image that it wrote decide poison."""

    def __init__(self, versions):
        self.versions = versions
        self.acls = VersionedAcls()
        self.changes = []
        self.idents = set()
        self.damaged = set()
        # places damaged over a range of versions only: [place, first, end], end None while unrepaired
        self.damaged_spans = []
        self.image = None
        self.poisoned = {}

    def commit(self, changes, version=None):
        """Put {(number, family): Acl or None} into force at version (by default a new version of its own)."""
        if version is None:
            version = self.versions.commit([])
        self.acls.commit(changes, version=version)
        self.idents.update(changes)
        if not self.changes or self.changes[-1] != version:
            self.changes.append(version)
        return version

    def clear(self, version):
        """A hard reset clears every root entry and every planted error."""
        self.damaged.clear()
        self.damaged_spans.clear()
        self.poisoned.clear()
        if self.idents:
            self.acls.commit(dict.fromkeys(self.idents), version=version)
            self.changes.append(version)

    def acl_at(self, number, family, version):
        return self.acls.acl_at(number, family, version)

    def damage_from(self, place, version):
        """A place reads as uncorrectable from version on, until repaired_at names the version of its repair."""
        self.damaged_spans.append([place, version, None])
        if not self.changes or self.changes[-1] < version:
            self.changes.append(version)

    def repaired_at(self, place, version):
        span = next(span for span in reversed(self.damaged_spans) if span[0] == place and span[2] is None)
        span[2] = version

    def damaged_at(self, version):
        if not self.damaged_spans:
            return self.damaged
        return self.damaged | {place for place, first, end in self.damaged_spans
                               if first <= version and (end is None or version < end)}

    def expected(self, number, key, version):
        if self.poisoned.get((number, key.family)):
            return POISONED
        damaged = self.damaged_at(version)
        if damaged and self.image is not None:
            if fmt.walk(self.image, number, key, damaged).poison:
                return POISONED
        return rules.classify(self.acls.acl_at(number, key.family, version), key)

    def profile(self, number, key, low, high):
        """(first version, answer) of each run of equal answers over versions low to high."""
        answer = self.expected(number, key, low)
        points = [(low, answer)]
        start = bisect.bisect_right(self.changes, low)
        for version in self.changes[start:]:
            if version > high:
                break
            answer = self.expected(number, key, version)
            if answer != points[-1][1]:
                points.append((version, answer))
        return points


def keys_in_rules(acl, rng, count, random_share=0.1):
    """Five-tuples inside random rules of a list, a fifth of their fields at a range end, and a share of random
    ones."""
    keys = []
    width = FAMILY_WIDTH[acl.family]
    for _ in range(count):
        if not acl.rules or rng.random() < random_share:
            keys.append(AclKey(acl.family, rng.getrandbits(width), rng.getrandbits(width),
                               rng.choice((1, 6, 17, 47, 58)), rng.randrange(65536), rng.randrange(65536)))
            continue
        rule = acl.rules[rng.randrange(len(acl.rules))]
        values = [rng.choice((low, high)) if rng.random() < 0.2 else rng.randint(low, high)
                  for low, high in rule.intervals()]
        keys.append(AclKey(acl.family, values[0], values[1], values[4], values[2], values[3]))
    return keys


# software

class AclSpace:
    """Free words of each ACL level and free rows of the rule RAM. Frees wait for the completion of the next
    fence; see retire()."""

    def __init__(self, geometry):
        self.geometry = geometry
        self.used_words = [set() for _ in range(fmt.LEVELS)]
        self.used_rows = set()
        self.pending = []

    def take_words(self, level, count):
        free = [word for word in range(self.geometry.words) if word not in self.used_words[level]]
        if len(free) < count:
            raise aclbuild.AclFitError(f"ACL level {level} has {len(free)} free words, {count} needed")
        taken = free[:count]
        self.used_words[level].update(taken)
        return taken

    def take_rows(self, count):
        free = [row for row in range(self.geometry.rows) if row not in self.used_rows]
        if len(free) < count:
            raise aclbuild.AclFitError(f"the rule RAM has {len(free)} free rows, {count} needed")
        taken = free[:count]
        self.used_rows.update(taken)
        return taken

    def release(self, words, rows):
        """Queue words and rows that a commit has made unreachable."""
        self.pending.append((set(words), set(rows)))

    def retire(self):
        """A fence after the unlinking commits has completed: their words and rows are free again."""
        for words, rows in self.pending:
            for level, word in words:
                self.used_words[level].discard(word)
            self.used_rows.difference_update(rows)
        self.pending = []


class Placed:
    """One ACL's tree as placed in the RAMs: its root entry and the words and rows it owns."""

    def __init__(self, ident, root, start, words, rows, image, figures):
        self.ident = ident
        self.root = root
        self.start = start
        self.words = words
        self.rows = rows
        self.image = image
        self.figures = figures


def relocate(build, ident, space, start=None):
    """The image of a one-ACL build moved to free words and rows: references and descriptors renamed. With start,
    the tree is also moved to that start level where its depth allows."""
    image = build.image
    number, family = ident
    index = fmt.root_index(family, number)
    root = fmt.decode_root(image.roots[index])
    if start is not None and image.words:
        shift = start - root.start
        if 0 <= max(level for level, _ in image.words) + shift < fmt.LEVELS:
            image = fmt.AclImageData(image.geometry, roots={index: fmt.root_entry(root.ref, start, root.catch_all)},
                                     words={(level + shift, word): data for (level, word), data in image.words.items()},
                                     rows=image.rows)
            root = fmt.decode_root(image.roots[index])
    levels = {}
    for level, word in image.words:
        levels.setdefault(level, []).append(word)
    word_map = {}
    for level, words in levels.items():
        for old, new in zip(sorted(words), space.take_words(level, len(words))):
            word_map[(level, old)] = new
    old_rows = sorted({row for row, _ in image.rows})
    row_map = dict(zip(old_rows, space.take_rows(len(old_rows))))

    def moved(ref, level):
        kind = ref >> 10
        if kind == fmt.KIND_EMPTY:
            return ref
        return (ref & ~fmt.WORD_MASK) | word_map[(level, ref & fmt.WORD_MASK)]

    out = fmt.AclImageData(image.geometry)
    for (level, word), data in image.words.items():
        kind = data >> 254
        if kind == fmt.TYPE_NODE:
            first, second = fmt.node_cuts(data)
            count = 1 << (first.width + second.width)
            refs = [moved(fmt.node_reference(data, index), level + 1) for index in range(count)]
            cuts = [first] if not second.width else [first, second]
            data = fmt.node_word(cuts, refs)
        else:
            count = (data >> 250) & 0xF
            descriptors = [fmt.leaf_descriptor(data, slot) for slot in range(count)]
            data = fmt.leaf_word([item._replace(row=row_map[item.row]) for item in descriptors])
        out.words[(level, word_map[(level, word)])] = data
    for (row, bank), data in image.rows.items():
        out.rows[(row_map[row], bank)] = data
    entry = fmt.root_entry(moved(root.ref, root.start), root.start, root.catch_all)
    out.roots[index] = entry
    words = {(level, new) for (level, _), new in word_map.items()}
    return Placed(ident, entry, root.start, words, set(row_map.values()), out, build.figures)


def words_commands(image, version=0, note="ACL", beats_max=64):
    """Posted rule rows and ACL words of an image, in runs of consecutive addresses of up to beats_max beats."""
    out = []
    addresses = sorted(row * fmt.BANKS + bank for row, bank in image.rows)
    rows_max = max(1, (beats_max - 1) * 2 // 3)
    words_max = max(1, beats_max - 1)
    run = []
    for address in addresses + [None]:
        if run and (address is None or address != run[-1] + 1 or len(run) == rows_max):
            row, bank = divmod(run[0], fmt.BANKS)
            out.append(cmd.rule_row_write(bank, row, [image.rows[divmod(item, fmt.BANKS)] for item in run],
                                          version=version, note=f"{note} rule rows"))
            run = []
        if address is not None:
            run.append(address)
    for level in range(fmt.LEVELS):
        run = []
        for word in sorted(word for word_level, word in image.words if word_level == level) + [None]:
            if run and (word is None or word != run[-1] + 1 or len(run) == words_max):
                out.append(cmd.acl_word_write(level, run[0], [image.words[(level, item)] for item in run],
                                              version=version, note=f"{note} level {level}"))
                run = []
            if word is not None:
                run.append(word)
    return out


class AclSoftware:
    """Lays ACLs out in the ACL RAMs and changes them without a mixed state: a changed ACL is built again into
    free words and rows, posted, and linked by one commit, either its root entry or, where the new tree's root is
    a node at the same level as the old one, the old root node word rewritten in place. The old words and rows are
    freed after the next fence. Every commit makes a version of the book."""

    def __init__(self, book, geometry, rng, memory=None):
        self.book = book
        self.geometry = geometry
        self.rng = rng
        self.space = AclSpace(geometry)
        self.placed = {}
        self.memory = memory or fmt.AclMemory(geometry, repair_only=True)
        self.builds = 0
        self.in_place = 0
        self.root_commits = 0
        self.leaf_commits = 0

    def build(self, ident, acl, start=None):
        build = aclbuild.build_image({ident: acl}, self.geometry)
        self.builds += 1
        return relocate(build, ident, self.space, start)

    def load(self, acls, version=None, beats_max=64):
        """Commands that load ACLs into free space, ending with their root entries under one new version."""
        placed = {ident: self.build(ident, acl) for ident, acl in sorted(acls.items())}
        version = self.book.commit(dict(acls), version)
        out = []
        for ident, item in placed.items():
            out += words_commands(item.image, version, note=f"ACL {ident[0]}", beats_max=beats_max)
        for ident, item in placed.items():
            number, family = ident
            out.append(cmd.acl_root_write(number, family, item.root, version=version, note=f"ACL {number} root"))
            self.placed[ident] = item
        self._shadow(out)
        return out

    def place_image(self, images, version=None):
        """Commands that write hand-made trees: {ident: (Acl or None, AclImageData with that ACL's root entry)}.
        An ident whose Acl is None answers poison for every key, as its tree breaks a format rule on every path.
        The words and rows must have been free; they are marked used."""
        changes = {}
        out = []
        roots = []
        for ident, (acl, image) in sorted(images.items()):
            for level, word in image.words:
                self.space.used_words[level].add(word)
            rows = {row for row, _ in image.rows}
            self.space.used_rows.update(rows)
            changes[ident] = acl
            number, family = ident
            entry = image.roots[fmt.root_index(family, number)]
            placed = Placed(ident, entry, entry >> 14 & 7, set(image.words), rows, image, {})
            self.placed[ident] = placed
            roots.append((ident, entry))
        version = self.book.commit(changes, version)
        for ident, (acl, image) in sorted(images.items()):
            self.book.poisoned[ident] = acl is None
            out += words_commands(image, version, note=f"ACL {ident[0]}")
        for (number, family), entry in roots:
            out.append(cmd.acl_root_write(number, family, entry, version=version, note=f"ACL {number} root"))
        self._shadow(out)
        return out

    def change(self, ident, acl, version=None, in_place=None):
        """Commands that replace one ACL; the last one is its only commit."""
        old = self.placed.get(ident)
        if in_place is None:
            in_place = self.rng.random() < 0.5
        old_root = fmt.decode_root(old.root) if old else None
        start = old_root.start if in_place and old_root and old_root.ref >> 10 == fmt.KIND_NODE else None
        item = self.build(ident, acl, start)
        version = self.book.commit({ident: acl}, version)
        out = words_commands(item.image, version, note=f"ACL {ident[0]} change")
        number, family = ident
        new_root = fmt.decode_root(item.root)
        if (in_place and old_root is not None and old_root.ref >> 10 == fmt.KIND_NODE
                and new_root.ref >> 10 == fmt.KIND_NODE and old_root.start == new_root.start
                and old_root.catch_all == new_root.catch_all):
            # the new root node's contents go into the old root word, which stays linked
            level = new_root.start
            word = old_root.ref & fmt.WORD_MASK
            data = item.image.words[(level, new_root.ref & fmt.WORD_MASK)]
            out.append(cmd.acl_word_write(level, word, [data], commit=True, version=version,
                                          note=f"ACL {number} root node in place"))
            kept = (level, word)
            item.words.add(kept)
            item.root = old.root
            old.words.discard(kept)
            self.in_place += 1
        else:
            out.append(cmd.acl_root_write(number, family, item.root, version=version, note=f"ACL {number} root"))
            self.root_commits += 1
        if old is not None:
            self.space.release(old.words, old.rows)
        self.placed[ident] = item
        self._shadow(out)
        return out

    def drop(self, ident, version=None):
        """Unlink an ACL: its root entry written empty."""
        old = self.placed.pop(ident)
        version = self.book.commit({ident: None}, version)
        number, family = ident
        out = [cmd.acl_root_write(number, family, fmt.root_entry(fmt.empty_ref(), 0), version=version,
                                  note=f"ACL {number} emptied")]
        self.space.release(old.words, old.rows)
        self._shadow(out)
        return out

    def move_block(self, ident, version=None):
        """Commands that copy one rule block of an ACL to a free row, at the same banks, and commit its leaf word in
        place with the descriptor naming the copy. The answers stay the same. The old row is freed after the next
        fence unless another descriptor of the ACL still names it."""
        item = self.placed[ident]
        leaves = sorted(place for place, data in item.image.words.items() if data >> 254 == fmt.TYPE_LEAF)
        if not leaves:
            return []
        level, word = leaves[self.rng.randrange(len(leaves))]
        data = item.image.words[(level, word)]
        descriptors = [fmt.leaf_descriptor(data, slot) for slot in range((data >> 250) & 0xF)]
        slot = self.rng.randrange(len(descriptors))
        old = descriptors[slot]
        row = self.space.take_rows(1)[0]
        moved = fmt.AclImageData(self.geometry, rows={(row, old.bank + offset): item.image.rows[(old.row,
                                                                                               old.bank + offset)]
                                                      for offset in range(old.count)})
        descriptors[slot] = old._replace(row=row)
        leaf = fmt.leaf_word(descriptors)
        version = self.book.commit({}, version)
        number = ident[0]
        out = words_commands(moved, version, note=f"ACL {number} block copy")
        out.append(cmd.acl_word_write(level, word, [leaf], commit=True, version=version,
                                      note=f"ACL {number} leaf commit"))
        item.image.words[(level, word)] = leaf
        item.image.rows.update(moved.rows)
        item.rows.add(row)
        named = {fmt.leaf_descriptor(value, index).row for value in item.image.words.values()
                 if value >> 254 == fmt.TYPE_LEAF for index in range((value >> 250) & 0xF)}
        if old.row not in named:
            for bank in range(fmt.BANKS):
                item.image.rows.pop((old.row, bank), None)
            item.rows.discard(old.row)
            self.space.release((), {old.row})
        self.leaf_commits += 1
        self._shadow(out)
        return out

    def repair(self, ident, version=None):
        """A committed rewrite of one stored rule row with its own contents, as after a repaired error."""
        item = self.placed[ident]
        row, bank = sorted(item.image.rows)[self.rng.randrange(len(item.image.rows))]
        data = self.memory.rows[(row, bank)]
        version = self.book.commit({}, version)
        out = [cmd.rule_row_write(bank, row, [data], commit=True, version=version, note=f"ACL {ident[0]} row repair")]
        self._shadow(out)
        return out

    def fence_done(self):
        self.space.retire()

    def _shadow(self, commands):
        for command in commands:
            code = self.memory.execute(command.beats)
            if code:
                raise AssertionError(f"the ACL model refused {command.note} with code {code}")


def acl_versions(versions):
    """The AclBook of a Versions object, made on first use."""
    book = getattr(versions, "acl_book", None)
    if book is None:
        book = versions.acl_book = AclBook(versions)
    return book


# stored words

def find_acl_wrappers(dut):
    """The RAM wrappers inside the ACL unit, wherever om_top places it."""
    found = []

    def walk(handle, path, inside, depth):
        if depth > 8:
            return
        for child in handle:
            if not isinstance(child, (HierarchyObject, HierarchyArrayObject)):
                continue
            name = f"{path}.{child._name}"
            definition = getattr(child, "_def_name", "")
            if inside and definition in WRAPPERS:
                found.append((name, child.mem))
            elif definition == "om_acl" or inside:
                walk(child, name, True, depth + 1)
            elif definition in ("om_mem", "om_dir", "om_spt", "om_eng", "om_ecmp"):
                continue
            else:
                walk(child, name, False, depth + 1)

    walk(dut, dut._name, False, 0)
    return found


class AclBackdoor:
    """Bit flips in the stored root entries, ACL words and rule rows. Each place is found by its known contents,
    so that nothing of the RTL body is assumed: the array that holds the place's codewords at the place's own
    address (root index, word, or row) in one of the known layouts."""

    def __init__(self, dut, log):
        self.log = log
        self.arrays = find_acl_wrappers(dut)
        self.places = {}

    def _read(self, array, address):
        return array[address].value.to_unsigned()

    def _write(self, array, address, value):
        array[address].value = value

    def find(self, place, data):
        """The array and bit layout that hold a place: ("root", index), ("word", level, word) or ("row", row,
        bank), whose data is known."""
        codewords = {"root": 1, "word": 4, "row": 6}[place[0]]
        address = place[1] if place[0] != "word" else place[2]
        matches = []
        for name, array in self.arrays:
            if address >= len(array):
                continue
            stored = self._read(array, address)
            for layout_name, layout in layouts(codewords).items():
                if stored == stored_value(data, codewords, layout):
                    matches.append((name, array, layout))
                    break
        if len(matches) != 1:
            names = ", ".join(name for name, _, _ in matches) or "none"
            raise AssertionError(f"{place} with data {data:#x} found in {len(matches)} ACL RAM arrays ({names}); "
                                 f"{len(self.arrays)} arrays searched")
        self.places[place] = matches[0]
        return matches[0]

    def flip(self, place, data, bits):
        """Flip (codeword, bit) pairs of a place whose data is known."""
        name, array, layout = self.places.get(place) or self.find(place, data)
        address = place[1] if place[0] != "word" else place[2]
        stored = self._read(array, address)
        for codeword, bit in bits:
            stored ^= 1 << layout(codeword, bit)
        self._write(array, address, stored)
        return name

    def intact(self, place, data):
        name, array, layout = self.places.get(place) or self.find(place, data)
        address = place[1] if place[0] != "word" else place[2]
        codewords = {"root": 1, "word": 4, "row": 6}[place[0]]
        return self._read(array, address) == stored_value(data, codewords, layout)


__all__ = ["AclLookup", "AclKeyDriver", "AclBook", "AclSoftware", "AclBackdoor", "AclSpace", "Acl", "AclKey",
           "AclAnswer", "MATCH", "NO_MATCH", "NOT_CLASSIFIED", "POISON", "POISONED", "UNCLASSIFIED", "rules",
           "aclbuild", "fmt", "keys_in_rules", "acl_versions", "classified", "result_answer", "show_answer",
           "words_commands", "relocate", "RAM_ROOT", "RAM_LEVEL0", "RAM_RULES", "GEOMETRIES", "AclRamGeometry"]
