"""Weighted ECMP by the interface specification: flow-hash mixing, the slot rule, group entries and member words,
the resolution of a destination answer, and the software side of the group and member tables.

A group spreads its members over its slots in proportion to their weights. The software side keeps the tables
as software would: a new slot block is written posted, the group entry is committed to it, and the old block is
reused only after a later fence; a member change in place is a committed write of one whole word.
"""

from dataclasses import dataclass, field
from typing import NamedTuple

from . import commands as cmd

HASH_BITS = 16
HASH_MASK = (1 << HASH_BITS) - 1
HASH_VALUES = 1 << HASH_BITS
SIZE_MAX = 1024
GROUP_NUMBER_BITS = 12
WINDOW_INDICES = 1 << GROUP_NUMBER_BITS
RESULT_MASK = (1 << 20) - 1

MISS = 0
HIT = 1
POISON = 2
EMPTY = 3
STATUS_NAMES = {MISS: "miss", HIT: "hit", POISON: "poison", EMPTY: "empty group"}

# group entry
BASE_BITS = 14
SIZE_LSB = 16
SIZE_BITS = 11
GROUP_RESERVED_MASK = ((1 << 64) - 1) & ~((1 << BASE_BITS) - 1) & ~(((1 << SIZE_BITS) - 1) << SIZE_LSB)

# member word
SLOT_FIELD_BITS = 20
MEMBER_RESERVED_LSB = 40

# ECMP_WINDOW
WINDOW_ENABLE_BIT = 0
WINDOW_BASE_LSB = 12
WINDOW_BASE_BITS = 8

OUTCOMES = ("not resolved", "resolved", "empty group", "poison group number", "poison group entry",
            "poison member word")


@dataclass(frozen=True)
class EcmpGeometry:
    group_bits: int
    slot_bits: int

    @property
    def groups(self):
        return 1 << self.group_bits

    @property
    def slots(self):
        return 1 << self.slot_bits

    @property
    def words(self):
        return 1 << (self.slot_bits - 1)


GEOMETRIES = {"full": EcmpGeometry(12, 14), "sim": EcmpGeometry(10, 12), "pnr": EcmpGeometry(8, 10)}


# mixing and the slot rule

def lane(value):
    """L of the specification: an invertible xorshift of 16 bits."""
    value &= HASH_MASK
    value ^= (value << 7) & HASH_MASK
    value ^= value >> 9
    value ^= (value << 8) & HASH_MASK
    return value


def unlane(value):
    """The inverse of lane, for the self-tests."""
    value &= HASH_MASK
    value ^= (value << 8) & HASH_MASK
    value ^= value >> 9
    value ^= ((value << 7) ^ (value << 14)) & HASH_MASK
    return value


def mix(flow_hash, seed):
    """The mixed hash m = L((L(h) + s) mod 2^16)."""
    return lane((lane(flow_hash) + seed) & HASH_MASK)


def slot_offset(mixed, size):
    """Offset of the chosen slot within a group of size slots."""
    return (mixed * size) >> HASH_BITS


_LANES = []


def slot_counts(size, seed=0):
    """Number of the 65,536 flow hashes that choose each slot of a group of size slots, mixed with seed."""
    # L of every 16-bit value, made once, so that mixing all flow hashes takes two table reads each
    if not _LANES:
        _LANES.extend(lane(value) for value in range(HASH_VALUES))
    lanes = _LANES
    counts = [0] * size
    for mixed in [lanes[(value + seed) & HASH_MASK] for value in lanes]:
        counts[(mixed * size) >> HASH_BITS] += 1
    return counts


# encodings

def group_entry(base, size):
    if base & 1 or not 0 <= base < 1 << BASE_BITS:
        raise ValueError(f"group base {base} is not an even slot")
    if not 0 <= size <= SIZE_MAX:
        raise ValueError(f"group size {size} outside 0 to {SIZE_MAX}")
    return base | (size << SIZE_LSB)


def group_fields(entry):
    """(base, size) of a group entry."""
    return entry & ((1 << BASE_BITS) - 1), (entry >> SIZE_LSB) & ((1 << SIZE_BITS) - 1)


def member_word(first, second, reserved=0):
    """A member word holding the result indices of its even and odd slot; bits 63:40 are carried as given."""
    if not (0 <= first <= RESULT_MASK and 0 <= second <= RESULT_MASK):
        raise ValueError("a member slot holds a 20-bit result index")
    return first | (second << SLOT_FIELD_BITS) | ((reserved & ((1 << 24) - 1)) << MEMBER_RESERVED_LSB)


def member_slots(word):
    return word & RESULT_MASK, (word >> SLOT_FIELD_BITS) & RESULT_MASK


# the window

@dataclass(frozen=True)
class Window:
    enabled: bool = False
    base: int = 0

    @classmethod
    def from_register(cls, value):
        return cls(bool(value >> WINDOW_ENABLE_BIT & 1), (value >> WINDOW_BASE_LSB) & ((1 << WINDOW_BASE_BITS) - 1))

    @property
    def register(self):
        return int(self.enabled) << WINDOW_ENABLE_BIT | self.base << WINDOW_BASE_LSB

    @property
    def first(self):
        return self.base * WINDOW_INDICES

    def covers(self, index):
        return self.enabled and index >> GROUP_NUMBER_BITS == self.base

    def index_of(self, group):
        return self.first + group


WINDOW_OFF = Window()


# resolution

class Uncorrectable(Exception):
    """Raised by a table reader for an entry or word that reads as uncorrectable."""


class Resolution(NamedTuple):
    answer: tuple  # (status, length, index, resolved, group number field)
    outcome: str
    group: object = None
    slot: object = None
    word: object = None


def unresolved(answer):
    status, length, index = answer
    return (status, length, index, 0, 0)


def resolve(answer, mixed, window, group_bits, read_group, read_word):
    """The final destination answer for a brute-force or walked answer (status, length, index).

    read_group(number) gives a group entry and read_word(index) a member word; either raises Uncorrectable."""
    status, length, index = answer
    if status != HIT or not window.covers(index):
        return Resolution(unresolved(answer), "not resolved")
    group = index & (WINDOW_INDICES - 1)
    if group >> group_bits:
        return Resolution((POISON, 0, 0, 0, 0), "poison group number", group)
    try:
        entry = read_group(group)
    except Uncorrectable:
        return Resolution((POISON, 0, 0, 0, 0), "poison group entry", group)
    base, size = group_fields(entry)
    if size > SIZE_MAX or base & 1:
        raise ValueError(f"group {group} holds an entry that no command can write: {entry:#x}")
    if size == 0:
        return Resolution((EMPTY, length, 0, 0, group), "empty group", group)
    slot = base + slot_offset(mixed, size)
    word = slot >> 1
    try:
        data = read_word(word)
    except Uncorrectable:
        return Resolution((POISON, 0, 0, 0, 0), "poison member word", group, slot, word)
    return Resolution((HIT, length, member_slots(data)[slot & 1], 1, group), "resolved", group, slot, word)


def resolve_key(destination, source, mixed, window, group_bits, read_group, read_word):
    """Both answers of a key: the destination through its group, the source never (its verdict sees the route's
    own index)."""
    return resolve(destination, mixed, window, group_bits, read_group, read_word), source


def table_readers(groups, words, damaged=()):
    """Readers over dictionaries of group entries and member words (absent means zero, as after the clearing
    sweep); damaged holds ("group", number) and ("member", word) places that read as uncorrectable."""

    def read_group(number):
        if ("group", number) in damaged:
            raise Uncorrectable(f"group {number}")
        return groups.get(number, 0)

    def read_word(index):
        if ("member", index) in damaged:
            raise Uncorrectable(f"member word {index}")
        return words.get(index, 0)

    return read_group, read_word


# weights and slots

def spread(members, rng):
    """Slot list of a group: each (index, weight) member takes weight slots, scattered over the group."""
    slots = [index for index, weight in members for _ in range(weight)]
    rng.shuffle(slots)
    return slots


def random_members(rng, size, most=16):
    """Members with random weights that add up to size."""
    count = rng.randint(1, min(size, most))
    cuts = sorted(rng.sample(range(1, size), count - 1)) if count > 1 else []
    weights = [high - low for low, high in zip([0] + cuts, cuts + [size])]
    return [(rng.randrange(1 << 20), weight) for weight in weights]


def random_size(rng):
    """Group sizes from 1 to 1,024, most of them small."""
    pick = rng.random()
    if pick < 0.05:
        return rng.choice((1, 2, 3, SIZE_MAX - 1, SIZE_MAX))
    if pick < 0.6:
        return rng.randint(1, 8)
    if pick < 0.85:
        return rng.randint(9, 64)
    if pick < 0.95:
        return rng.randint(65, 300)
    return rng.randint(301, SIZE_MAX)


def random_groups(rng, geometry, count, fill=0.5, sizes=(), most=SIZE_MAX):
    """{group number: members} for up to count groups, the sizes given first and the others random up to most,
    using at most fill of the member table so that blocks can be replaced make-before-break. Group numbers 0 and
    the last one of the table are among them."""
    budget = int(fill * geometry.slots)
    numbers = rng.sample(range(1, geometry.groups - 1), min(count, geometry.groups) - 2)
    numbers = [0, geometry.groups - 1] + numbers
    out = {}
    wanted = list(sizes)
    for number in numbers[:count]:
        size = wanted.pop(0) if wanted else min(random_size(rng), most)
        while size > 1 and 2 * ((size + 1) // 2) > budget:
            size //= 2
        if 2 * ((size + 1) // 2) > budget:
            break
        budget -= 2 * ((size + 1) // 2)
        out[number] = random_members(rng, size)
    return out


# software side

@dataclass
class Group:
    base: int
    size: int
    slots: list = field(default_factory=list)  # result index of each slot
    members: list = field(default_factory=list)  # (index, weight)

    @property
    def entry(self):
        return group_entry(self.base, self.size)

    def words(self):
        first = self.base >> 1
        return range(first, first + (self.size + 1) // 2)


class EcmpError(Exception):
    pass


class EcmpPlanner:
    """Group and member tables as software keeps them, and the commands that change them.

    versions is a VersionedLpm or the testbench's version list; each change becomes one version of it through
    versions.commit([], groups=..., words=...). A block unlinked by a group commit is held until the fence of its
    batch and reused lag batches after it, so a testbench may keep lag + 1 batches in the ring."""

    def __init__(self, geometry, rng, versions=None, lag=0, cookie=1 << 32, reserved_share=0.25):
        self.geometry = geometry
        self.rng = rng
        self.versions = versions
        self.lag = lag
        self.reserved_share = reserved_share
        self.used = bytearray(geometry.words)
        self.groups = {}
        self.words = {}
        self.batch = cmd.Batch(cookie=cookie)
        self.batches = []
        self.cookie = cookie
        self.freed = []
        self.pending = []
        self.version = versions.latest if versions is not None else 0
        self.posted_words = 0
        self.committed_words = 0
        self.group_commits = 0
        # groups changed by place or rewrite
        self.touched = set()

    # slot space

    def free_words(self):
        return self.used.count(0)

    def alloc(self, size):
        """Base slot of a free block for size slots (even, whole words), or None."""
        count = (size + 1) // 2
        if count == 0:
            return 0
        position = self.used.find(bytes(count))
        if position < 0:
            return None
        self.used[position:position + count] = b"\x01" * count
        return 2 * position

    def _release(self, blocks):
        for base, size in blocks:
            count = (size + 1) // 2
            self.used[base // 2:base // 2 + count] = bytes(count)

    # words

    def _reserved(self):
        return self.rng.getrandbits(24) if self.rng.random() < self.reserved_share else 0

    def block_words(self, base, slots):
        """Member words of a block; the slot after an odd group's last one gets a random index, which no lookup
        may return."""
        out = {}
        for offset in range(0, len(slots), 2):
            second = slots[offset + 1] if offset + 1 < len(slots) else self.rng.randrange(1 << 20)
            out[(base + offset) >> 1] = member_word(slots[offset], second, self._reserved())
        return out

    # stream

    def _commit(self, groups=None, words=None):
        if self.versions is None:
            self.version += 1
        else:
            self.version = self.versions.commit([], groups=groups or {}, words=words or {})
        return self.version

    def emit(self, command):
        command.version = self.version
        self.batch.last_version = self.version
        self.batch.commands.append(command)

    def close(self):
        """End the batch with a fence; the blocks it unlinked become reusable lag batches later."""
        if not self.batch.commands:
            return None
        self.emit(cmd.fence(self.cookie, note="group batch end"))
        closed = self.batch
        self.batches.append(closed)
        self.cookie += 1
        self.batch = cmd.Batch(cookie=self.cookie, base_version=self.version, last_version=self.version)
        self.pending.append(self.freed)
        self.freed = []
        while len(self.pending) > self.lag:
            self._release(self.pending.pop(0))
        return closed

    def settle(self):
        """Free every held block, once the last fence has completed."""
        while self.pending:
            self._release(self.pending.pop(0))

    def start(self):
        """Open a batch at the version in force, which other planners may have moved."""
        if self.versions is not None:
            self.version = self.versions.latest
        self.batch.base_version = self.batch.last_version = self.version

    # changes

    def place(self, number, members, note="group"):
        """Give group number the members (index, weight), make-before-break: the new block posted, then the group
        entry committed; the old block is freed at the batch's fence. Returns the version or None when the member
        table has no room."""
        size = sum(weight for _, weight in members)
        if not 0 <= number < self.geometry.groups or size > SIZE_MAX:
            raise EcmpError(f"group {number} of size {size} does not fit the geometry")
        if not self.batch.commands:
            self.start()
        base = self.alloc(size)
        if base is None:
            return None
        slots = spread(members, self.rng)
        words = self.block_words(base, slots)
        old = self.groups.get(number)
        group = Group(base, size, slots, list(members))

        # the posted words take the version of the entry that links them, since no version before it reads them
        version = self._commit(groups={number: group.entry}, words=words)
        for first, data in _runs(words):
            self.emit(cmd.member_write(first, data, commit=False, note=f"{note} {number} block"))
            self.posted_words += len(data)
        self.groups[number] = group
        self.touched.add(number)
        self.words.update(words)
        self.emit(cmd.group_write(number, group.entry, note=f"{note} {number}"))
        self.group_commits += 1
        if old is not None and old.size:
            self.freed.append((old.base, old.size))
        return version

    def rewrite(self, number, word, first, second, note="member in place"):
        """Committed write of one member word of a group, both slots from software's values."""
        group = self.groups[number]
        if word not in group.words():
            raise EcmpError(f"member word {word} is not in group {number}")
        if not self.batch.commands:
            self.start()
        data = member_word(first, second, self._reserved())
        offset = 2 * word - group.base
        group.slots[offset] = first
        if offset + 1 < group.size:
            group.slots[offset + 1] = second
        version = self._commit(words={word: data})
        self.touched.add(number)
        self.words[word] = data
        self.emit(cmd.member_write(word, [data], commit=True, note=f"{note} of group {number}"))
        self.committed_words += 1
        return version

    def move_member(self, number):
        """Move the flows of one word's slots of a group to other indices, in place."""
        group = self.groups[number]
        words = list(group.words())
        word = words[self.rng.randrange(len(words))]
        offset = 2 * word - group.base
        current = [group.slots[offset], group.slots[offset + 1] if offset + 1 < group.size else None]
        new = [self.rng.randrange(1 << 20) if self.rng.random() < 0.7 else value for value in current]
        if new[1] is None:
            new[1] = self.rng.randrange(1 << 20)
        return self.rewrite(number, word, new[0], new[1])

    # initial tables

    def populate(self, groups):
        """Initial groups without commands or versions: {number: members}. Returns the groups that did not fit."""
        left = {}
        for number, members in groups.items():
            size = sum(weight for _, weight in members)
            base = self.alloc(size)
            if base is None:
                left[number] = members
                continue
            slots = spread(members, self.rng)
            group = Group(base, size, slots, list(members))
            self.groups[number] = group
            self.words.update(self.block_words(base, slots))
        return left

    def entries(self):
        return {number: group.entry for number, group in self.groups.items()}

    def load_commands(self, version=0):
        """Posted member words of every group, then one committed entry per group."""
        out = []
        for first, data in _runs(self.words):
            out.append(cmd.member_write(first, data, commit=False, version=version, note="member words"))
        for number, group in sorted(self.groups.items()):
            out.append(cmd.group_write(number, group.entry, version=version, note=f"group {number}"))
        return out

    def answer(self, number, mixed):
        """The member index that the software copy gives a mixed hash (None for an empty group)."""
        group = self.groups.get(number)
        if group is None or group.size == 0:
            return None
        return group.slots[slot_offset(mixed, group.size)]


def _runs(words, most=cmd.MEMBER_WORDS_MAX):
    """(first word, data list) for runs of consecutive word indices, at most most words each."""
    runs = []
    for index in sorted(words):
        if runs and runs[-1][0] + len(runs[-1][1]) == index and len(runs[-1][1]) < most:
            runs[-1][1].append(words[index])
        else:
            runs.append((index, [words[index]]))
    return runs
