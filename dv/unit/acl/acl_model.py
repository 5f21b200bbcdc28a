"""Reference model of om_acl: the formats of root entries, references, node words, leaf words and rule rows, the
walk of a classified key with its format checks and error events, and the versioned images of the root table, the
eight levels and the rule banks.

Written from the specification (ACL classification, ACL walk, ACL format checks, Versions, Scrubbing, error log).
Images hold raw codewords, so that bit flips planted through the backdoor are modelled. A key is walked in steps,
one per RAM read, so that commits and posted writes can land between its reads as they do in the pipeline.
"""

from collections import deque

from model import secded

LEVELS = 8
BANKS = 16
ROOT_ENTRIES = 128
WORD_DATA_BITS = 256
ROW_DATA_BITS = 384

# ACL status
NONE, MATCH, NO_MATCH, POISON = 0, 1, 2, 3

# error event kinds and the event word: address 19:0, syndrome 27:20, codeword 30:28, scrub 31, kind 33:32
ERRK_CORRECTED, ERRK_UNCORRECTABLE, ERRK_FORMAT = 0, 1, 2

# RAM numbers in event order: root table, levels 0 to 7, rule RAM
ROOT_RAM = 0
RULE_RAM = 9

# cut fields and their widths
SRC, DST, SPORT, DPORT, PROTO = range(5)
FIELD_WIDTH = {SRC: 128, DST: 128, SPORT: 16, DPORT: 16, PROTO: 8}

MASK64 = (1 << 64) - 1


def event_info(kind, address, syndrome=0, codeword=0, scrub=0):
    return (kind << 32) | (scrub << 31) | (codeword << 28) | (syndrome << 20) | address


# --------------------------------------------------------------------- codewords
def encode_words(data, codewords):
    raw = 0
    for index in range(codewords):
        raw |= secded.encode(data >> (64 * index) & MASK64) << (72 * index)
    return raw


def decode_words(raw, codewords):
    """Corrected data and the per-codeword flags and syndromes of a stored word."""
    data = 0
    flags = []
    for index in range(codewords):
        value, single, double, syndrome = secded.decode(raw >> (72 * index) & ((1 << 72) - 1))
        data |= value << (64 * index)
        flags.append((single, double, syndrome))
    return data, flags


def memory_error(flags):
    """(uncorrectable, codeword, syndrome) of a word's error: its lowest uncorrectable codeword, else its lowest
    corrected one; None for a clean word."""
    for index, (_, double, syndrome) in enumerate(flags):
        if double:
            return True, index, syndrome
    for index, (single, _, syndrome) in enumerate(flags):
        if single:
            return False, index, syndrome
    return None


def read_event(raw, codewords, address, scrub=0):
    error = memory_error(decode_words(raw, codewords)[1])
    if error is None:
        return None
    ue, codeword, syndrome = error
    return event_info(ERRK_UNCORRECTABLE if ue else ERRK_CORRECTED, address, syndrome, codeword, scrub)


def corrected(raw, codewords):
    """A stored word after a scrub write-back: corrected when every codeword can be, else left alone."""
    data, flags = decode_words(raw, codewords)
    if any(double for _, double, _ in flags) or not any(single for single, _, _ in flags):
        return raw
    return encode_words(data, codewords)


# --------------------------------------------------------------------- formats
def ref_empty():
    return 0


def ref_node(word):
    return (1 << 10) | word


def ref_leaf(word, slot):
    return (1 << 13) | (slot << 10) | word


def root_entry(ref=0, level=0, catch=None):
    value = ref | (level << 14)
    if catch is not None:
        value |= (1 << 17) | (catch << 18)
    return value


def node_word(cut_a, cut_b=(0, 0, 0), refs=(), node_type=1):
    """cut_a and cut_b are (field, offset, width); refs lists references 0 onwards."""
    value = node_type << 254
    value |= cut_a[0] << 251 | cut_a[1] << 244 | cut_a[2] << 241
    value |= cut_b[0] << 238 | cut_b[1] << 231 | cut_b[2] << 228
    for index, ref in enumerate(refs):
        value |= ref << (210 - 14 * index)
    return value


def descriptor(row, bank, count):
    return (row << 9) | (bank << 5) | count


def leaf_word(descriptors, count=None, leaf_type=2):
    value = leaf_type << 254 | (len(descriptors) if count is None else count) << 250
    for index, desc in enumerate(descriptors):
        value |= desc << (231 - 19 * index)
    return value


def rule_row(number, family=0, src=(0, 0), dst=(0, 0), sport=(0, 0xFFFF), dport=(0, 0xFFFF), proto=None,
             row_type=1):
    """src and dst are (normalized 128-bit prefix, length); proto None takes any protocol."""
    value = row_type << 382 | family << 381 | src[1] << 373 | dst[1] << 365
    value |= (1 << 364) if proto is None else proto << 356
    value |= number << 340 | sport[0] << 324 | sport[1] << 308 | dport[0] << 292 | dport[1] << 276
    value |= src[0] << 128 | dst[0]
    return value


def normalize(address, family):
    return (address & 0xFFFFFFFF) << 96 if family == 0 else address & ((1 << 128) - 1)


def prefix_mask(length):
    length = min(length, 128)
    return ((1 << length) - 1) << (128 - length)


class Key:
    def __init__(self, family, number, src, dst, sport, dport, proto):
        self.family = family
        self.number = number
        self.src = src
        self.dst = dst
        self.sport = sport
        self.dport = dport
        self.proto = proto

    @property
    def index(self):
        return self.family * 64 + self.number

    def field(self, code):
        return {SRC: self.src, DST: self.dst, SPORT: self.sport, DPORT: self.dport, PROTO: self.proto}[code]

    def __repr__(self):
        return (f"Key(f{self.family} acl{self.number} src {self.src:032x} dst {self.dst:032x} "
                f"sp {self.sport} dp {self.dport} pr {self.proto})")


def cut_slice(key, field, offset, width):
    """The width bits of the field at positions offset onwards, position offset the most significant."""
    if width == 0:
        return 0
    field_width = FIELD_WIDTH[field]
    return key.field(field) >> (field_width - offset - width) & ((1 << width) - 1)


def rule_matches(row, key):
    slen = row >> 373 & 0xFF
    dlen = row >> 365 & 0xFF
    any_proto = row >> 364 & 1
    proto = row >> 356 & 0xFF
    sport = (row >> 324 & 0xFFFF, row >> 308 & 0xFFFF)
    dport = (row >> 292 & 0xFFFF, row >> 276 & 0xFFFF)
    spfx = row >> 128 & ((1 << 128) - 1)
    dpfx = row & ((1 << 128) - 1)
    return (((spfx ^ key.src) & prefix_mask(slen)) == 0 and ((dpfx ^ key.dst) & prefix_mask(dlen)) == 0
            and sport[0] <= key.sport <= sport[1] and dport[0] <= key.dport <= dport[1]
            and (any_proto or proto == key.proto))


# --------------------------------------------------------------------- the walk of one key
class Walk:
    """One classified key, taken step by step: root read, one read per level, rule read, answer."""

    def __init__(self, key, word_bits, row_bits):
        self.key = key
        self.word_limit = 1 << word_bits
        self.row_limit = 1 << row_bits
        self.poison = False
        self.catch = None
        self.pending = None
        self.block = None
        self.status = None
        self.rule = 0
        # lookup event per RAM number, and the RAM reads made: (ram, address or (row, banks))
        self.events = {}
        self.reads = []

    def ref_error(self, ref):
        kind = ref >> 10
        if kind == 0:
            return False
        if kind != 1 and not kind & 0b1000:
            return True
        return (ref & 0x3FF) >= self.word_limit

    def root(self, image):
        index = self.key.index
        self.reads.append((ROOT_RAM, index))
        data, flags = decode_words(image.root[index], 1)
        error = memory_error(flags)
        if error is not None:
            ue, codeword, syndrome = error
            self.events[ROOT_RAM] = event_info(ERRK_UNCORRECTABLE if ue else ERRK_CORRECTED, index, syndrome,
                                               codeword)
            if ue:
                self.poison = True
                return
        ref = data & 0x3FFF
        level = data >> 14 & 7
        if data >> 17 & 1:
            self.catch = data >> 18 & 0xFFFF
        if self.ref_error(ref):
            self.poison = True
            self.events.setdefault(ROOT_RAM, event_info(ERRK_FORMAT, index))
            return
        if ref >> 10:
            self.pending = (level, ref)

    def level(self, image, level):
        if self.poison or self.pending is None or self.pending[0] != level:
            return
        ref = self.pending[1]
        self.pending = None
        word = ref & 0x3FF
        ram = 1 + level
        self.reads.append((ram, word))
        data, flags = decode_words(image.levels[level][word], 4)
        error = memory_error(flags)
        if error is not None:
            ue, codeword, syndrome = error
            self.events[ram] = event_info(ERRK_UNCORRECTABLE if ue else ERRK_CORRECTED, word, syndrome, codeword)
            if ue:
                self.poison = True
                return
        word_type = data >> 254
        leaf_ref = ref >> 13 & 1
        fault = word_type != (2 if leaf_ref else 1)
        result = None
        if not fault and not leaf_ref:
            field_a, offset_a, width_a = data >> 251 & 7, data >> 244 & 0x7F, data >> 241 & 7
            field_b, offset_b, width_b = data >> 238 & 7, data >> 231 & 0x7F, data >> 228 & 7
            fault = (field_a > 4 or width_a == 0 or width_a + width_b > 4
                     or offset_a + width_a > FIELD_WIDTH.get(field_a, 0)
                     or (width_b > 0 and (field_b > 4 or offset_b + width_b > FIELD_WIDTH.get(field_b, 0)))
                     or level == LEVELS - 1)
            if not fault:
                child = (cut_slice(self.key, field_a, offset_a, width_a) << width_b) | \
                    cut_slice(self.key, field_b, offset_b, width_b)
                child_ref = data >> (210 - 14 * child) & 0x3FFF
                fault = self.ref_error(child_ref)
                result = ("node", child_ref)
        elif not fault:
            count = data >> 250 & 0xF
            slot = ref >> 10 & 7
            fault = count == 0 or count > 8 or slot >= count
            if not fault:
                desc = data >> (231 - 19 * slot) & 0x7FFFF
                row, bank, rules = desc >> 9, desc >> 5 & 0xF, desc & 0x1F
                fault = rules == 0 or rules > 16 or bank + rules > 16 or row >= self.row_limit
                result = ("leaf", (row, list(range(bank, bank + rules))))
        if fault:
            self.poison = True
            self.events.setdefault(ram, event_info(ERRK_FORMAT, word))
            return
        if result[0] == "leaf":
            self.block = result[1]
        elif result[1] >> 10:
            self.pending = (level + 1, result[1])

    def rules(self, image):
        if self.poison or self.block is None:
            return
        row, banks = self.block
        self.reads.append((RULE_RAM, (row, tuple(banks))))
        memory = None
        fault = None
        first = None
        for bank in banks:
            data, flags = decode_words(image.rules[bank][row], 6)
            error = memory_error(flags)
            if error is not None and memory is None:
                ue, codeword, syndrome = error
                memory = event_info(ERRK_UNCORRECTABLE if ue else ERRK_CORRECTED, row * 16 + bank, syndrome,
                                    codeword)
            if error is not None and error[0]:
                self.poison = True
                continue
            if (data >> 382) != 1 or (data >> 381 & 1) != self.key.family:
                self.poison = True
                if fault is None:
                    fault = event_info(ERRK_FORMAT, row * 16 + bank)
                continue
            if first is None and rule_matches(data, self.key):
                first = data >> 340 & 0xFFFF
        if memory is not None or fault is not None:
            self.events[RULE_RAM] = memory if memory is not None else fault
        self.first = first

    def answer(self):
        if self.poison:
            return POISON, 0
        if self.block is not None and getattr(self, "first", None) is not None:
            return MATCH, self.first
        if self.catch is not None:
            return MATCH, self.catch
        return NO_MATCH, 0


# --------------------------------------------------------------------- images and queues
class AclModel:
    """The three kinds of ACL RAM as raw codewords, with their commit and posted queues."""

    def __init__(self, word_bits, row_bits):
        self.word_bits = word_bits
        self.row_bits = row_bits
        self.words = 1 << word_bits
        self.rows = 1 << row_bits
        self.reset()

    def reset(self):
        self.root = [0] * ROOT_ENTRIES
        self.levels = [[0] * self.words for _ in range(LEVELS)]
        self.rules = [[0] * self.rows for _ in range(BANKS)]
        self.commits = [deque() for _ in range(10)]
        self.posted = [deque() for _ in range(10)]

    def walk(self, key):
        return Walk(key, self.word_bits, self.row_bits)

    # writes by RAM number: root index, level word, or rule address row * 16 + bank
    def write(self, ram, address, raw):
        if ram == ROOT_RAM:
            self.root[address] = raw
        elif ram == RULE_RAM:
            self.rules[address % 16][address // 16] = raw
        else:
            self.levels[ram - 1][address] = raw

    def read(self, ram, address):
        if ram == ROOT_RAM:
            return self.root[address]
        if ram == RULE_RAM:
            return self.rules[address % 16][address // 16]
        return self.levels[ram - 1][address]

    @staticmethod
    def codewords(ram):
        return 1 if ram == ROOT_RAM else 6 if ram == RULE_RAM else 4

    def push(self, ram, address, data, commit):
        raw = encode_words(data, self.codewords(ram))
        (self.commits if commit else self.posted)[ram].append((address, raw))

    def token(self, ram):
        address, raw = self.commits[ram].popleft()
        self.write(ram, address, raw)
        return address

    def land(self, ram):
        address, raw = self.posted[ram].popleft()
        self.write(ram, address, raw)
        return address
