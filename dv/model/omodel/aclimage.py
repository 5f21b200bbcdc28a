"""ACL root entries, node and leaf words, rule rows and the three ACL commands, by the interface specification.

walk() answers a key from an encoded image alone, the way the block does, and serves only to check the builder
against the brute-force classifier. AclMemory runs the ACL commands with the specification's checks.
"""

from dataclasses import dataclass, field
from typing import NamedTuple

from . import commands as cmd
from .acl import MATCH, NO_MATCH_ANSWER, POISONED, AclAnswer, make_rule
from .routes import FAMILY_WIDTH

KEY_BITS = 128
LEVELS = 8
BANKS = 16
ROOT_ENTRIES = 128
ACL_NUMBERS = 64
FIELD_WIDTHS = (KEY_BITS, KEY_BITS, 16, 16, 8)  # the specification's F of field codes 0 to 4

# error codes of the ring
ERR_OPCODE = 1
ERR_RESERVED = 2
ERR_LEVEL = 3
ERR_WORD = 5
ERR_COUNT = 6
ERR_ROW = 15
ERR_RULE = 16

# references
REF_BITS = 14
REF_MASK = (1 << REF_BITS) - 1
WORD_MASK = (1 << 10) - 1
KIND_EMPTY = 0
KIND_NODE = 1
LEAF_FLAG = 0b1000

# word types
TYPE_INVALID = 0
TYPE_NODE = 1
TYPE_LEAF = 2
TYPE_RULE = 1

# node word
CUT_BITS_MAX = 4
NODE_REF0_MSB = 223

# leaf word
DESCRIPTORS_MAX = 8
DESCRIPTOR_BITS = 19
LEAF_DESC0_MSB = 249

# rule row
ROW_BITS = 384
ROW_MASK = (1 << ROW_BITS) - 1
ROW_BEAT_STREAM = 256


def bits(value, msb, lsb):
    return (value >> lsb) & ((1 << (msb - lsb + 1)) - 1)


@dataclass(frozen=True)
class AclRamGeometry:
    word_bits: int
    row_bits: int

    @property
    def words(self):
        return 1 << self.word_bits

    @property
    def rows(self):
        return 1 << self.row_bits

    @property
    def rule_addresses(self):
        return BANKS << self.row_bits


GEOMETRIES = {"full": AclRamGeometry(10, 10), "sim": AclRamGeometry(8, 7), "pnr": AclRamGeometry(6, 5)}


# root entries and references

def root_index(family, number):
    return family * ACL_NUMBERS + number


def empty_ref():
    return 0


def node_ref(word):
    return (KIND_NODE << 10) | word


def leaf_ref(word, slot):
    if not 0 <= slot < DESCRIPTORS_MAX:
        raise ValueError(f"leaf slot {slot}")
    return ((LEAF_FLAG | slot) << 10) | word


def root_entry(ref, start, catch_all=None):
    if not 0 <= start < LEVELS:
        raise ValueError(f"start level {start}")
    entry = (ref & REF_MASK) | (start << 14)
    if catch_all is not None:
        entry |= (1 << 17) | ((catch_all & 0xFFFF) << 18)
    return entry


class Root(NamedTuple):
    ref: int
    start: int
    catch_all: object  # rule number or None


def decode_root(entry):
    catch_all = bits(entry, 33, 18) if bits(entry, 17, 17) else None
    return Root(bits(entry, 13, 0), bits(entry, 16, 14), catch_all)


# node words

class NodeCut(NamedTuple):
    field: int
    offset: int
    width: int


def node_word(cuts, refs):
    """A node of one or two cuts (field code, offset, width) and its 2^(total width) references."""
    if not 1 <= len(cuts) <= 2:
        raise ValueError("a node has one or two cuts")
    total = sum(cut.width for cut in cuts)
    if cuts[0].width < 1 or total > CUT_BITS_MAX or len(refs) != 1 << total:
        raise ValueError(f"cuts {cuts} with {len(refs)} references")
    second = cuts[1] if len(cuts) == 2 else NodeCut(0, 0, 0)
    word = TYPE_NODE << 254
    word |= (cuts[0].field << 251) | (cuts[0].offset << 244) | (cuts[0].width << 241)
    word |= (second.field << 238) | (second.offset << 231) | (second.width << 228)
    for index, ref in enumerate(refs):
        word |= (ref & REF_MASK) << (NODE_REF0_MSB - REF_BITS + 1 - REF_BITS * index)
    return word


def node_cuts(word):
    first = NodeCut(bits(word, 253, 251), bits(word, 250, 244), bits(word, 243, 241))
    second = NodeCut(bits(word, 240, 238), bits(word, 237, 231), bits(word, 230, 228))
    return first, second


def node_reference(word, index):
    return bits(word, NODE_REF0_MSB - REF_BITS * index, NODE_REF0_MSB - REF_BITS * index - REF_BITS + 1)


def field_slice(value, field_code, offset, width):
    """The width bits of a field value at positions offset onwards, position offset as the top bit."""
    return (value >> (FIELD_WIDTHS[field_code] - offset - width)) & ((1 << width) - 1)


def cut_error(first, second):
    if first.field > 4 or first.width == 0 or first.width + second.width > CUT_BITS_MAX:
        return "cut A"
    if first.offset + first.width > FIELD_WIDTHS[first.field]:
        return "cut A offset"
    if second.width and (second.field > 4 or second.offset + second.width > FIELD_WIDTHS[second.field]):
        return "cut B"
    return None


def child_of(word, values):
    """Child index that a node word gives the key's five field values (addresses normalized)."""
    first, second = node_cuts(word)
    a = field_slice(values[first.field], *first)
    b = field_slice(values[second.field], *second) if second.width else 0
    return (a << second.width) | b


# leaf words

class Descriptor(NamedTuple):
    row: int
    bank: int
    count: int


def descriptor_bits(descriptor):
    row, bank, count = descriptor
    return (row << 9) | (bank << 5) | count


def decode_descriptor(value):
    return Descriptor(bits(value, 18, 9), bits(value, 8, 5), bits(value, 4, 0))


def leaf_word(descriptors):
    if not 1 <= len(descriptors) <= DESCRIPTORS_MAX:
        raise ValueError(f"a leaf word holds 1 to 8 descriptors, not {len(descriptors)}")
    word = (TYPE_LEAF << 254) | (len(descriptors) << 250)
    for index, descriptor in enumerate(descriptors):
        word |= descriptor_bits(descriptor) << (LEAF_DESC0_MSB - DESCRIPTOR_BITS + 1 - DESCRIPTOR_BITS * index)
    return word


def leaf_descriptor(word, slot):
    msb = LEAF_DESC0_MSB - DESCRIPTOR_BITS * slot
    return decode_descriptor(bits(word, msb, msb - DESCRIPTOR_BITS + 1))


# rule rows

def normalized(family, address):
    return address << (KEY_BITS - FAMILY_WIDTH[family])


def rule_row(rule, row_type=TYPE_RULE):
    any_protocol = rule.protocol is None
    row = (row_type << 382) | (rule.family << 381) | (rule.source_length << 373) | (rule.destination_length << 365)
    row |= (int(any_protocol) << 364) | ((0 if any_protocol else rule.protocol) << 356) | (rule.number << 340)
    row |= (rule.source_low << 324) | (rule.source_high << 308)
    row |= (rule.destination_low << 292) | (rule.destination_high << 276)
    row |= normalized(rule.family, rule.source) << 128
    row |= normalized(rule.family, rule.destination)
    return row


class RowFields(NamedTuple):
    type: int
    family: int
    source_length: int
    destination_length: int
    any_protocol: int
    protocol: int
    number: int
    source_low: int
    source_high: int
    destination_low: int
    destination_high: int
    reserved: int
    source: int  # 128-bit field as stored
    destination: int


def row_fields(row):
    return RowFields(bits(row, 383, 382), bits(row, 381, 381), bits(row, 380, 373), bits(row, 372, 365),
                     bits(row, 364, 364), bits(row, 363, 356), bits(row, 355, 340), bits(row, 339, 324),
                     bits(row, 323, 308), bits(row, 307, 292), bits(row, 291, 276), bits(row, 275, 256),
                     bits(row, 255, 128), bits(row, 127, 0))


def row_matches(fields, values):
    """The compare of one rule row of type 1 against the key's field values (addresses normalized)."""
    source, destination, source_port, destination_port, protocol = values
    for stored, key, length in ((fields.source, source, fields.source_length),
                                (fields.destination, destination, fields.destination_length)):
        shift = KEY_BITS - min(length, KEY_BITS)
        if stored >> shift != key >> shift:
            return False
    if not fields.any_protocol and fields.protocol != protocol:
        return False
    return (fields.source_low <= source_port <= fields.source_high
            and fields.destination_low <= destination_port <= fields.destination_high)


def decode_rule(row):
    """The rule that a row of type 1 holds, or None for another type."""
    fields = row_fields(row)
    if fields.type != TYPE_RULE:
        return None
    family = fields.family
    shift = KEY_BITS - FAMILY_WIDTH[family]
    return make_rule(fields.number, family, fields.source >> shift, fields.source_length,
                     fields.destination >> shift, fields.destination_length,
                     (fields.source_low, fields.source_high), (fields.destination_low, fields.destination_high),
                     None if fields.any_protocol else fields.protocol)


# image and walk

@dataclass
class AclImageData:
    """The ACL RAMs as data: root entries by index, words by (level, word) and rows by (row, bank)."""

    geometry: AclRamGeometry
    roots: dict = field(default_factory=dict)
    words: dict = field(default_factory=dict)
    rows: dict = field(default_factory=dict)


class Walk(NamedTuple):
    answer: AclAnswer
    levels: tuple  # ACL levels read
    block: object  # (row, first bank, count) or None
    poison: str = ""


def key_values(key):
    return (normalized(key.family, key.source), normalized(key.family, key.destination), key.source_port,
            key.destination_port, key.protocol)


def walk(image, number, key, damaged=()):
    """The ACL answer for a classified key by the specification's walk over an image; damaged holds places that
    read as uncorrectable: ("root", index), ("word", level, word) or ("row", row, bank)."""
    geometry = image.geometry
    index = root_index(key.family, number)
    if ("root", index) in damaged:
        return Walk(POISONED, (), None, "root entry uncorrectable")
    root = decode_root(image.roots.get(index, 0))
    ref, level = root.ref, root.start
    values = key_values(key)
    levels = []
    while True:
        kind = bits(ref, 13, 10)
        if kind == KIND_EMPTY:
            block = None
            break
        if 2 <= kind <= 7:
            return Walk(POISONED, tuple(levels), None, "reserved reference kind")
        word_address = bits(ref, 9, 0)
        if word_address >= geometry.words:
            return Walk(POISONED, tuple(levels), None, "word out of range")
        levels.append(level)
        if ("word", level, word_address) in damaged:
            return Walk(POISONED, tuple(levels), None, "word uncorrectable")
        word = image.words.get((level, word_address), 0)
        word_type = bits(word, 255, 254)
        if kind == KIND_NODE:
            if word_type != TYPE_NODE:
                return Walk(POISONED, tuple(levels), None, "node reference to a word of another type")
            if level == LEVELS - 1:
                return Walk(POISONED, tuple(levels), None, "node at level 7")
            problem = cut_error(*node_cuts(word))
            if problem:
                return Walk(POISONED, tuple(levels), None, problem)
            ref = node_reference(word, child_of(word, values))
            level += 1
            continue
        if word_type != TYPE_LEAF:
            return Walk(POISONED, tuple(levels), None, "leaf reference to a word of another type")
        count = bits(word, 253, 250)
        slot = kind & 0b111
        if count == 0 or count > DESCRIPTORS_MAX or slot >= count:
            return Walk(POISONED, tuple(levels), None, "leaf slot")
        block = leaf_descriptor(word, slot)
        if (block.count == 0 or block.count > BANKS or block.bank + block.count > BANKS
                or block.row >= geometry.rows):
            return Walk(POISONED, tuple(levels), block, "descriptor")
        break

    if block is not None:
        rows = []
        for bank in range(block.bank, block.bank + block.count):
            if ("row", block.row, bank) in damaged:
                return Walk(POISONED, tuple(levels), block, "rule row uncorrectable")
            fields = row_fields(image.rows.get((block.row, bank), 0))
            if fields.type != TYPE_RULE or fields.family != key.family:
                return Walk(POISONED, tuple(levels), block, "rule row type or family")
            rows.append(fields)
        for fields in rows:
            if row_matches(fields, values):
                return Walk(AclAnswer(MATCH, fields.number), tuple(levels), block)
    if root.catch_all is not None:
        return Walk(AclAnswer(MATCH, root.catch_all), tuple(levels), block)
    return Walk(NO_MATCH_ANSWER, tuple(levels), block)


def classify_image(image, number, key, damaged=()):
    return walk(image, number, key, damaged).answer


# commands

def command_beats(first_beat):
    """Beats of an ACL command whose first beat is given, or None for another opcode."""
    opcode = bits(first_beat, 7, 0)
    if opcode == cmd.OP_ACL_ROOT:
        return 1
    if opcode == cmd.OP_ACL_WORDS:
        return 1 + bits(first_beat, 41, 32) + 1
    if opcode == cmd.OP_RULE_ROWS:
        return 1 + -(-3 * (bits(first_beat, 44, 32) + 1) // 2)
    return None


class RepairRuleError(Exception):
    """A committed rule row that changes the match fields or number of the row it replaces."""


def payload_rows(beats, count):
    stream = 0
    for index, beat in enumerate(beats):
        stream |= beat << (ROW_BEAT_STREAM * index)
    return [(stream >> (ROW_BITS * index)) & ROW_MASK for index in range(count)]


def row_check(row):
    fields = row_fields(row)
    if fields.type in (2, 3) or fields.reserved:
        return ERR_RESERVED
    if fields.type == TYPE_RULE:
        width = FAMILY_WIDTH[fields.family]
        if (fields.source_length > width or fields.destination_length > width
                or fields.source_low > fields.source_high or fields.destination_low > fields.destination_high):
            return ERR_RULE
    return 0


def same_rule(old, new):
    """True when a row keeps the type, family, prefixes, lengths, port ranges, protocol and number of another."""
    old_fields, new_fields = row_fields(old), row_fields(new)
    if old_fields.type != new_fields.type:
        return False
    if old_fields.type != TYPE_RULE:
        return old == new
    return decode_rule(old) == decode_rule(new)


class AclMemory(AclImageData):
    """The ACL RAMs under the three ACL commands.

    execute() returns 0 or the error code of the first failing check in the specification's order. A failing
    command writes nothing, except that the posted rows of a rule row write before the failing row stay written.
    With repair_only, a committed rule row that changes its row's match fields or number raises RepairRuleError,
    which is the model's check of a software rule that the block itself does not make.
    """

    def __init__(self, geometry, repair_only=True):
        super().__init__(geometry)
        self.repair_only = repair_only
        self.kinds = {}

    def load(self, image):
        self.roots.update(image.roots)
        self.words.update(image.words)
        self.rows.update(image.rows)

    def execute(self, beats):
        head = beats[0]
        opcode = bits(head, 7, 0)
        if opcode == cmd.OP_ACL_ROOT:
            entry = bits(head, 127, 64)
            if bits(head, 63, 15) or head >> 128 or bits(entry, 63, 34):
                return ERR_RESERVED
            self.roots[root_index(bits(head, 14, 14), bits(head, 13, 8))] = entry
            return 0
        if opcode == cmd.OP_ACL_WORDS:
            commit = bits(head, 8, 8)
            level = bits(head, 15, 12)
            first = bits(head, 25, 16)
            count = bits(head, 41, 32) + 1
            if bits(head, 11, 9) or bits(head, 31, 26) or head >> 42:
                return ERR_RESERVED
            if level >= LEVELS:
                return ERR_LEVEL
            if first >= self.geometry.words or first + count > self.geometry.words:
                return ERR_WORD
            if commit and count != 1:
                return ERR_COUNT
            for index in range(count):
                self.words[(level, first + index)] = beats[1 + index]
                self.kinds[("word", level, first + index)] = "committed" if commit else "posted"
            return 0
        if opcode == cmd.OP_RULE_ROWS:
            commit = bits(head, 8, 8)
            bank = bits(head, 15, 12)
            row = bits(head, 25, 16)
            count = bits(head, 44, 32) + 1
            if bits(head, 11, 9) or bits(head, 31, 26) or head >> 45:
                return ERR_RESERVED
            if commit and count != 1:
                return ERR_COUNT
            address = row * BANKS + bank
            if row >= self.geometry.rows or address + count > self.geometry.rule_addresses:
                return ERR_ROW
            rows = payload_rows(beats[1:], count)
            for index, data in enumerate(rows):
                code = row_check(data)
                if code:
                    return code
                place = divmod(address + index, BANKS)
                if commit:
                    if self.repair_only and not same_rule(self.rows.get(place, 0), data):
                        raise RepairRuleError(f"committed rule row {place} changes the rule it replaces")
                self.rows[place] = data
                self.kinds[("row",) + place] = "committed" if commit else "posted"
            return 0
        return ERR_OPCODE
