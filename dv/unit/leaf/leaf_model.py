"""Reference model of one leaf word, written from the interface specification.

Builds leaf first words, continuation words and packed slots, and answers one word: the
longest matching entry merged with the answer of the leaf's earlier words, the continuation
and every leaf format check.
"""

from typing import NamedTuple

KEY_BITS = 128
WORD_BITS = 256
HEADER_BITS = 20
FIXED_BITS = 28
LEN_BITS = 8
RESULT_BITS = 20
PTR_WORD_BITS = 10
TYPE_LEAF = 2
FIRST_SPACE = 221
CONT_SPACE = 235
SLOT_SPACE = {2: 108, 4: 44}
PACK_CODE = {2: 1, 4: 2}

FIRST, CONT, SLOT = "first", "cont", "slot"


def key_bit(key, position):
    return (key >> (KEY_BITS - 1 - position)) & 1


class Entry(NamedTuple):
    suffix: int  # w bits, suffix bit 0 is the top bit
    length: int
    result: int


def entry_bits(entry, width):
    return (((entry.suffix & ((1 << width) - 1)) << FIXED_BITS) | ((entry.length & 0xFF) << RESULT_BITS)
            | (entry.result & ((1 << RESULT_BITS) - 1)))


def place(word, msb, width, value):
    """Write value into word bits msb down to msb - width + 1, dropping bits below 0."""
    lsb = msb - width + 1
    if lsb < 0:
        value >>= -lsb
        width += lsb
        lsb = 0
    if width <= 0:
        return word
    mask = ((1 << width) - 1) << lsb
    return (word & ~mask) | ((value << lsb) & mask)


def pack_entries(word, top, entries, width):
    size = width + FIXED_BITS
    for index, entry in enumerate(entries):
        word = place(word, top - index * size, size, entry_bits(entry, width))
    return word


def header(leaf_type, count, width, offset):
    return (leaf_type << 18) | (count << 14) | (width << 7) | offset


def first_word(entries, width, offset, cont=0, cont_ptr=0, count=None, leaf_type=TYPE_LEAF, fill=0):
    """fill supplies the bits that the header and entries do not cover."""
    count = len(entries) if count is None else count
    word = fill & ((1 << WORD_BITS) - 1)
    word = place(word, 255, HEADER_BITS, header(leaf_type, count, width, offset))
    word = place(word, 235, 1, cont)
    word = place(word, 234, 14, cont_ptr)
    return pack_entries(word, 220, entries, width)


def cont_word(entries, width, cont=0, cont_ptr=0, count=None, leaf_type=TYPE_LEAF, fill=0):
    count = len(entries) if count is None else count
    word = fill & ((1 << WORD_BITS) - 1)
    word = place(word, 255, 2, leaf_type)
    word = place(word, 253, 4, count)
    word = place(word, 249, 1, cont)
    word = place(word, 248, 14, cont_ptr)
    return pack_entries(word, 234, entries, width)


def slot_word(word, per_word, slot, entries, width, offset, count=None, leaf_type=TYPE_LEAF):
    """Write packed slot `slot` of a word with per_word slots into word, keeping the other slots."""
    count = len(entries) if count is None else count
    size = WORD_BITS // per_word
    top = 255 - slot * size
    region = ((1 << size) - 1) << (top - size + 1)
    inner = place(0, top, HEADER_BITS, header(leaf_type, count, width, offset))
    inner = pack_entries(inner, top - HEADER_BITS, entries, width)
    return (word & ~region) | (inner & region)


def bits(word, msb, width):
    return (word >> (msb - width + 1)) & ((1 << width) - 1)


class Answer(NamedTuple):
    error: bool
    reason: str
    hit: bool = False
    length: int = 0
    result: int = 0
    cont: int = 0
    cont_ptr: int = 0
    width: int = 0
    offset: int = 0


def ptr_in_range(ptr, tile_bits, word_bits):
    return (ptr >> PTR_WORD_BITS) < (1 << tile_bits) and (ptr & ((1 << PTR_WORD_BITS) - 1)) < (1 << word_bits)


def entry_matches(key, offset, width, entry):
    if entry.length <= offset:
        return True
    return all(((entry.suffix >> (width - 1 - t)) & 1) == key_bit(key, offset + t)
               for t in range(entry.length - offset))


def read_entry(word, top, index, width):
    size = width + FIXED_BITS
    start = top - index * size
    return Entry(bits(word, start, width) if width else 0, bits(word, start - width, LEN_BITS),
                 bits(word, start - width - LEN_BITS, RESULT_BITS))


def answer(word, key, mode, per_word=1, slot=0, width_in=0, offset_in=0, last_level=False,
           prior=(False, 0, 0), tile_bits=4, word_bits=10):
    if mode == SLOT:
        size = WORD_BITS // per_word
        top = 255 - slot * size
        leaf_type = bits(word, top, 2)
        count = bits(word, top - 2, 4)
        width = bits(word, top - 6, 7)
        offset = bits(word, top - 13, 7)
        entry_top = top - HEADER_BITS
        space = SLOT_SPACE[per_word]
        cont, cont_ptr = 0, 0
    elif mode == FIRST:
        leaf_type = bits(word, 255, 2)
        count = bits(word, 253, 4)
        width = bits(word, 249, 7)
        offset = bits(word, 242, 7)
        cont = bits(word, 235, 1)
        cont_ptr = bits(word, 234, 14)
        entry_top = 220
        space = FIRST_SPACE
    else:
        leaf_type = bits(word, 255, 2)
        count = bits(word, 253, 4)
        width, offset = width_in, offset_in
        cont = bits(word, 249, 1)
        cont_ptr = bits(word, 248, 14)
        entry_top = 234
        space = CONT_SPACE

    def fail(reason):
        return Answer(True, reason)

    if leaf_type != TYPE_LEAF:
        return fail("type")
    if count * (width + FIXED_BITS) > space:
        return fail("count")
    if offset + width > KEY_BITS:
        return fail("offset")
    if cont and last_level:
        return fail("last level")
    if cont and not ptr_in_range(cont_ptr, tile_bits, word_bits):
        return fail("range")
    entries = [read_entry(word, entry_top, index, width) for index in range(count)]
    for entry in entries:
        if entry.length > KEY_BITS or entry.length > offset + width:
            return fail("length")

    hit, length, result = prior
    best = (length, result) if hit else None
    for entry in entries:
        if entry_matches(key, offset, width, entry) and (best is None or entry.length > best[0]):
            best = (entry.length, entry.result)
    if best is None:
        return Answer(False, "", False, 0, 0, cont, cont_ptr, width, offset)
    return Answer(False, "", True, best[0], best[1], cont, cont_ptr, width, offset)
