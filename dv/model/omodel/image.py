"""Bit-exact encoders for memory words, bin records and table entries."""

TYPE_NODE = 1
TYPE_LEAF = 2
PACKING_CODE = {1: 0, 2: 1, 4: 2}
ROOT_EMPTY = 0
ROOT_NODE = 1
ROOT_LEAF = 2
ENTRY_FIXED_BITS = 28
SNM_SLOTS = 5


def pointer(tile, word):
    return (tile << 10) | word


def pointer_fields(value):
    return value >> 10, value & 0x3FF


def _entries(entries, offset, width, top):
    """Packed entries, the first with its top bit at bit top of the result."""
    bits = width + ENTRY_FIXED_BITS
    value = 0
    for index, (prefix, length, result) in enumerate(entries):
        if length > offset:
            suffix = (prefix >> (128 - length)) & ((1 << (length - offset)) - 1)
            suffix <<= width - (length - offset)
        else:
            suffix = 0
        entry = (suffix << ENTRY_FIXED_BITS) | (length << 20) | result
        value |= entry << (top - (index + 1) * bits + 1)
    return value


def node_word(stride, offset, ltoh, htol, packing, base):
    word = TYPE_NODE << 254
    word |= stride << 250
    word |= offset << 243
    word |= len(ltoh) << 240
    word |= len(htol) << 237
    word |= PACKING_CODE[packing] << 235
    word |= base << 221
    for index, value in enumerate(ltoh):
        word |= value << (211 - 10 * index)
    for index, value in enumerate(htol):
        word |= value << (161 - 10 * index)
    return word


def leaf_first_word(entries, offset, width, continuation=None):
    word = TYPE_LEAF << 254
    word |= len(entries) << 250
    word |= width << 243
    word |= offset << 236
    if continuation is not None:
        word |= 1 << 235
        word |= continuation << 221
    return word | _entries(entries, offset, width, 220)


def leaf_continuation_word(entries, offset, width, continuation=None):
    word = TYPE_LEAF << 254
    word |= len(entries) << 250
    if continuation is not None:
        word |= 1 << 249
        word |= continuation << 235
    return word | _entries(entries, offset, width, 234)


def packed_slot(entries, offset, width, packing):
    """Slot image, right-aligned in 256 / packing bits."""
    size = 256 // packing
    slot = TYPE_LEAF << (size - 2)
    slot |= len(entries) << (size - 6)
    slot |= width << (size - 13)
    slot |= offset << (size - 20)
    return slot | _entries(entries, offset, width, size - 21)


def packed_word(slots, packing):
    """Word from slot images; missing slots stay zero."""
    size = 256 // packing
    word = 0
    for index, slot in enumerate(slots):
        if slot is not None:
            word |= slot << (256 - (index + 1) * size)
    return word


def root_descriptor(kind, level=0, packing=1, slot=0, target=0):
    if kind == ROOT_EMPTY:
        return 0
    return (kind << 21) | (level << 18) | (PACKING_CODE[packing] << 16) | (slot << 14) | target


def bin_record(vrf, family, bin_bits, default, roots):
    """192-bit record; default is (length, result) or None, roots four descriptors."""
    record = 1 << 191
    record |= vrf << 179
    record |= family << 178
    record |= bin_bits << 154
    if default is not None:
        record |= 1 << 153
        record |= default[0] << 145
        record |= default[1] << 125
    for engine, descriptor in enumerate(roots):
        record |= descriptor << (102 - 23 * engine)
    return record


def short_entry(vrf, family, length, key_prefix, result):
    """64-bit short-prefix entry; key_prefix is the prefix left-aligned in the 128-bit key."""
    top = (key_prefix >> 104) & 0xFFFFFF
    return 1 | (vrf << 1) | (family << 13) | (length << 14) | (top << 19) | (result << 43)


def vrf_default_entry(result):
    return (1 << 20) | result


def vrf_default_index(vrf, family):
    return family * 4096 + vrf


def displacement_entry(d0, d1):
    return (d0 << 14) | d1
