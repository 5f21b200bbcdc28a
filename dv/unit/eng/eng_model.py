"""Reference model of one engine's walk, written from the interface specification.

The walk starts at the root's start level and reads one word per level: a node or leaf first
word, a packed leaf slot or a continuation word. It reports the reads it makes, the levels at
which it found a format error and its answer.
"""

from typing import NamedTuple

from unit.leaf import leaf_model
from unit.tnode import tnode_model

LEVELS = 8
PTR_WORD_BITS = 10
ROOT_EMPTY, ROOT_NODE, ROOT_LEAF, ROOT_RESERVED = range(4)
TYPE_NODE, TYPE_LEAF = 1, 2
PER_WORD = {1: 2, 2: 4}


def make_root(root_type, start, ptr, packing=0, slot=0):
    return (root_type << 21) | (start << 18) | (packing << 16) | (slot << 14) | ptr


def root_fields(root):
    return (root >> 21) & 3, (root >> 18) & 7, (root >> 16) & 3, (root >> 14) & 3, root & 0x3FFF


class Read(NamedTuple):
    ptr: int
    ue: bool
    fault: bool


class Walk(NamedTuple):
    reads: dict  # level -> Read
    errors: dict  # level -> pointer of the malformed word or root
    hit: bool
    length: int
    result: int
    poison: bool


def walk(root, key, read, tile_bits, word_bits):
    """read(level, ptr) returns (word, ue, fault)."""
    reads, errors = {}, {}

    def finish(hit=False, length=0, result=0, poison=False):
        if poison:
            return Walk(reads, errors, False, 0, 0, True)
        return Walk(reads, errors, hit, length if hit else 0, result if hit else 0, False)

    root_type, level, packing, slot, ptr = root_fields(root)
    if root_type == ROOT_EMPTY:
        return finish()
    malformed = (root_type == ROOT_RESERVED or not leaf_model.ptr_in_range(ptr, tile_bits, word_bits)
                 or (root_type == ROOT_LEAF and (packing == 3 or (packing == 1 and slot >= 2))))
    if malformed:
        errors[level] = ptr
        return finish(poison=True)

    if root_type == ROOT_NODE or packing == 0:
        mode = "word"
        per_word = 1
    else:
        mode = leaf_model.SLOT
        per_word = PER_WORD[packing]
    width = offset = 0
    best = (False, 0, 0)
    while True:
        word, ue, fault = read(level, ptr)
        reads[level] = Read(ptr, ue, fault)
        if ue or fault:
            return finish(poison=True)
        last = level == LEVELS - 1
        if mode == "word":
            word_type = word >> 254
            if word_type == TYPE_NODE:
                decode = tnode_model.decode(tnode_model.parse(word), key, last, tile_bits, word_bits)
                if decode.error:
                    errors[level] = ptr
                    return finish(poison=True)
                ptr = decode.ptr
                if decode.packing == 0:
                    mode = "word"
                else:
                    mode, per_word, slot = leaf_model.SLOT, PER_WORD[decode.packing], decode.slot
                level += 1
                continue
            if word_type != TYPE_LEAF:
                errors[level] = ptr
                return finish(poison=True)
            mode = leaf_model.FIRST
        answer = leaf_model.answer(word, key, mode, per_word, slot, width, offset, last, best, tile_bits,
                                   word_bits)
        if answer.error:
            errors[level] = ptr
            return finish(poison=True)
        best = (answer.hit, answer.length, answer.result)
        if not answer.cont:
            return finish(*best)
        mode, width, offset, ptr = leaf_model.CONT, answer.width, answer.offset, answer.cont_ptr
        level += 1
