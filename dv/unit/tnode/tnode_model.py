"""Reference model of one trie node decode, written from the interface specification.

Covers the trie node word, the Algorithm 5 child index with the directions of the worked
example, the child address with packing and every node format check.
"""

from typing import NamedTuple

KEY_BITS = 128
STRIDE_MAX = 10
MERGE_MAX = 5
ENTRY_BITS = 10
PTR_WORD_BITS = 10
PACKING = {0: 1, 1: 2, 2: 4}
TYPE_NODE = 1


def key_bit(key, position):
    """Key position 0 is the most significant address bit."""
    return (key >> (KEY_BITS - 1 - position)) & 1


def key_bits(key, first, count):
    value = 0
    for position in range(first, first + count):
        value = (value << 1) | (key_bit(key, position) if position < KEY_BITS else 0)
    return value


class Node(NamedTuple):
    stride: int
    offset: int
    low: tuple  # LtoH entries, all five slots
    high: tuple  # HtoL entries, all five slots
    low_count: int
    high_count: int
    packing: int  # code 0, 1, 2 (3 reserved)
    base: int  # 14-bit pointer
    node_type: int = TYPE_NODE
    reserved: int = 0  # bits 120:0

    def word(self):
        value = self.node_type << 254
        value |= self.stride << 250
        value |= self.offset << 243
        value |= self.low_count << 240
        value |= self.high_count << 237
        value |= self.packing << 235
        value |= self.base << 221
        for j in range(MERGE_MAX):
            value |= self.low[j] << (211 - ENTRY_BITS * j)
            value |= self.high[j] << (161 - ENTRY_BITS * j)
        value |= self.reserved & ((1 << 121) - 1)
        return value


def child_index(c, low, low_count, high, high_count):
    """Algorithm 5; may return a negative number for a malformed node."""
    last = low[low_count - 1] if low_count > 0 else -1
    if low_count > 0 and c <= last:
        return sum(1 for j in range(low_count) if low[j] < c)
    if high_count > 0 and c >= high[0]:
        at_or_below = sum(1 for j in range(high_count) if high[j] <= c)
        return at_or_below - 1 + high[0] - last + low_count - 1
    return c - last + low_count - 1


class Decode(NamedTuple):
    error: bool
    reason: str
    ptr: int = 0
    packing: int = 0
    slot: int = 0
    index: int = 0


def decode(node, key, last_level, tile_bits, word_bits):
    s, o = node.stride, node.offset
    if s == 0 or s > STRIDE_MAX:
        return Decode(True, "stride")
    if o + s > KEY_BITS:
        return Decode(True, "offset")
    if node.low_count > MERGE_MAX or node.high_count > MERGE_MAX:
        return Decode(True, "count")
    if node.packing not in PACKING:
        return Decode(True, "packing")
    if last_level:
        return Decode(True, "last level")

    c = key_bits(key, o, s)
    index = child_index(c, node.low, node.low_count, node.high, node.high_count)
    if index < 0:
        return Decode(True, "negative index", index=index)
    per_word = PACKING[node.packing]
    tile = node.base >> PTR_WORD_BITS
    word = (node.base & ((1 << PTR_WORD_BITS) - 1)) + index // per_word
    if word >= (1 << word_bits):
        return Decode(True, "word range", index=index)
    if tile >= (1 << tile_bits):
        return Decode(True, "tile range", index=index)
    return Decode(False, "", (tile << PTR_WORD_BITS) | word, node.packing, index % per_word, index)


def parse(word):
    def field(lsb, width):
        return (word >> lsb) & ((1 << width) - 1)

    return Node(field(250, 4), field(243, 7),
                tuple(field(211 - ENTRY_BITS * j, ENTRY_BITS) for j in range(MERGE_MAX)),
                tuple(field(161 - ENTRY_BITS * j, ENTRY_BITS) for j in range(MERGE_MAX)),
                field(240, 3), field(237, 3), field(235, 2), field(221, 14), field(254, 2), field(0, 121))
