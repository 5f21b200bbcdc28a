"""Words reachable from the bin records of a command stream's image, for the reuse rule of the specification.

The image follows the commands as the block would apply them. A word that was unlinked becomes free only when no
record reaches it in the version at a fence, so a word unlinked and linked again before that fence stays in use.
"""

from . import commands as cmd
from .walker import child_index

ROOT_SHIFT = 102
ROOT_BITS = 23
ROOT_SHIFTS = tuple(ROOT_SHIFT - ROOT_BITS * engine for engine in range(4))
ROOT_MASK = (1 << ROOT_BITS) - 1


def bits(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


class Reach:
    def __init__(self, words, records):
        self.words = dict(words)  # (level, pointer) -> data
        self.records = dict(records)  # slot -> record
        self.cache = {}  # root -> frozenset of (level, pointer)
        self.users = {}  # (level, pointer) -> roots whose walk read it

    # image

    def apply(self, command):
        beats = command.beats
        if command.opcode == cmd.OP_NODE:
            header = beats[0]
            position = 1
            for index in range(bits(header, 11, 8)):
                field = bits(header, 24 + 29 * index + 28, 24 + 29 * index)
                level = field & 0xF
                tile = bits(field, 7, 4)
                first = bits(field, 17, 8)
                for step in range(bits(field, 27, 18) + 1):
                    self.write(level, (tile << 10) | (first + step), beats[position])
                    position += 1
        elif command.opcode == cmd.OP_RECORD:
            slot = bits(beats[0], 21, 8)
            record = beats[0] >> 64
            if record:
                self.records[slot] = record
            else:
                self.records.pop(slot, None)

    def write(self, level, pointer, data):
        self.words[(level, pointer)] = data
        for root in self.users.pop((level, pointer), ()):
            self.cache.pop(root, None)

    # reachability

    def reachable(self):
        found = set()
        of_root = self.of_root
        for record in self.records.values():
            if not record >> 191 & 1:
                continue
            for shift in ROOT_SHIFTS:
                descriptor = (record >> shift) & ROOT_MASK
                if (descriptor >> 21) & 3 in (1, 2):
                    found |= of_root(descriptor)
        return found

    def of_root(self, descriptor):
        packed = (descriptor >> 21) & 3 == 2 and (descriptor >> 16) & 3 != 0
        level = (descriptor >> 18) & 7
        pointer = descriptor & 0x3FFF
        root = (level, pointer, packed)
        cached = self.cache.get(root)
        if cached is not None:
            return cached
        words = set()
        if packed:
            words.add((level, pointer))
        else:
            self._walk(level, pointer, words)
        result = frozenset(words)
        self.cache[root] = result
        for word in result:
            self.users.setdefault(word, set()).add(root)
        return result

    def _walk(self, level, pointer, words):
        while True:
            words.add((level, pointer))
            data = self.words.get((level, pointer), 0)
            kind = bits(data, 255, 254)
            if kind == 2:
                self._chain(level, bits(data, 235, 235), bits(data, 234, 221), words)
                return
            if kind != 1 or level == 7:
                return
            stride = bits(data, 253, 250)
            packing = (1, 2, 4, 1)[bits(data, 236, 235)]
            base = bits(data, 234, 221)
            ltoh = [bits(data, 220 - 10 * j, 211 - 10 * j) for j in range(bits(data, 242, 240))]
            htol = [bits(data, 170 - 10 * j, 161 - 10 * j) for j in range(bits(data, 239, 237))]
            if not 1 <= stride <= 10 or len(ltoh) > 5 or len(htol) > 5:
                return
            children = child_index((1 << stride) - 1, ltoh, htol) + 1
            count = -(-children // packing)
            if packing > 1:
                for index in range(count):
                    words.add((level + 1, base + index))
                return
            for index in range(count - 1):
                self._walk(level + 1, base + index, words)
            level += 1
            pointer = base + count - 1

    def _chain(self, level, follow, pointer, words):
        while follow and level < 7:
            level += 1
            words.add((level, pointer))
            data = self.words.get((level, pointer), 0)
            follow = bits(data, 249, 249)
            pointer = bits(data, 248, 235)
