"""Reference model of the ECMP tables: group entries, member words, the mixing function, the slot rule and the
outcome of a resolved answer with its error events.

Written from the specification (ECMP resolution, Versions, Scrubbing). The table images hold raw codewords, so
that bit flips planted through the backdoor are modelled. A lookup is taken in two steps, at its group read and at
its member read, so that commits can land between them as they do in the pipeline.
"""

from collections import deque

from model import secded

MASK16 = 0xFFFF
GROUP_NUMBERS = 1 << 12
SLOT_INDEX_BITS = 14
SIZE_MAX = 1024
RESULT_MASK = (1 << 20) - 1

# group entry and member word fields
GRP_BASE_LSB, GRP_BASE_BITS = 0, 14
GRP_SIZE_LSB, GRP_SIZE_BITS = 16, 11
MBR_SLOT_BITS = 20

# error event kinds
ERRK_CORRECTED = 0
ERRK_UNCORRECTABLE = 1
ERRK_FORMAT = 2


def mix_linear(value):
    step1 = (value ^ (value << 7)) & MASK16
    step2 = step1 ^ (step1 >> 9)
    return (step2 ^ (step2 << 8)) & MASK16


def mix(flow_hash, seed):
    """The mixed hash m of a flow hash h and a seed s."""
    return mix_linear((mix_linear(flow_hash) + seed) & MASK16)


def group_entry(base, size):
    return (base << GRP_BASE_LSB) | (size << GRP_SIZE_LSB)


def member_word(slot0, slot1, reserved=0):
    return slot0 | (slot1 << MBR_SLOT_BITS) | (reserved << (2 * MBR_SLOT_BITS))


def chosen_slot(base, size, mixed):
    return base + ((mixed * size) >> 16)


def error_info(kind, syndrome, address, scrub=0):
    return (kind << 32) | (scrub << 31) | (syndrome << 20) | address


def read_event(raw, address, scrub=0):
    """Error event of a read of one codeword, or None when it is clean."""
    _, single, double, syndrome = secded.decode(raw)
    if not (single or double):
        return None
    return error_info(ERRK_UNCORRECTABLE if double else ERRK_CORRECTED, syndrome, address, scrub)


def scrubbed(raw):
    """A codeword after a scrub write-back: corrected when it can be, left alone otherwise."""
    data, single, double, _ = secded.decode(raw)
    return secded.encode(data) if single and not double else raw


class Outcome:
    """What om_ecmp shows for one lookup: the stage-54 outputs and its two error events."""

    def __init__(self):
        self.poison = 0
        self.empty = 0
        self.member = 0
        self.group_event = None
        self.member_event = None
        self.word = None

    def outputs(self):
        return (1, self.poison, self.empty, self.member)

    def __repr__(self):
        return (f"poison={self.poison} empty={self.empty} member={self.member:#x} group_event={self.group_event} "
                f"member_event={self.member_event}")


class EcmpModel:
    def __init__(self, group_bits, slot_bits):
        self.group_bits = group_bits
        self.slot_bits = slot_bits
        self.words = 1 << (slot_bits - 1)
        self.reset()

    def reset(self):
        self.group = [0] * (1 << self.group_bits)
        self.member = [0] * self.words
        self.group_commits = deque()
        self.member_commits = deque()
        self.posted = deque()
        self.now = 0
        self.recent = {}

    # every image write keeps the former value for a while, for the events of scrub reads made before it
    def write_group(self, group, raw):
        self.recent.setdefault(("group", group), []).append((self.now, self.group[group]))
        self.group[group] = raw

    def write_member(self, word, raw):
        self.recent.setdefault(("member", word), []).append((self.now, self.member[word]))
        self.member[word] = raw

    def values_since(self, key, window):
        table, address = key
        current = self.group[address] if table == "group" else self.member[address]
        return [current] + [raw for cycle, raw in self.recent.get(key, ()) if self.now - cycle <= window]

    # a lookup, at its group read and at its member read three cycles later
    def read_group(self, group, mixed):
        outcome = Outcome()
        state = {"outcome": outcome, "word": None, "odd": 0}
        if group >= 1 << self.group_bits:
            outcome.poison = 1
            outcome.group_event = error_info(ERRK_FORMAT, 0, group)
            return state
        raw = self.group[group]
        data, _, double, _ = secded.decode(raw)
        outcome.group_event = read_event(raw, group)
        if double:
            outcome.poison = 1
            return state
        base = (data >> GRP_BASE_LSB) & ((1 << GRP_BASE_BITS) - 1)
        size = (data >> GRP_SIZE_LSB) & ((1 << GRP_SIZE_BITS) - 1)
        if size == 0:
            outcome.empty = 1
            return state
        slot = chosen_slot(base, size, mixed) & ((1 << self.slot_bits) - 1)
        state["word"] = slot >> 1
        state["odd"] = slot & 1
        return state

    def read_member(self, state):
        outcome = state["outcome"]
        word = state["word"]
        outcome.word = word
        if word is None:
            return outcome
        raw = self.member[word]
        data, _, double, _ = secded.decode(raw)
        outcome.member_event = read_event(raw, word)
        if double:
            outcome.poison = 1
        else:
            outcome.member = (data >> (MBR_SLOT_BITS * state["odd"])) & RESULT_MASK
        return outcome

    # updates
    def push_group_commit(self, group, data):
        self.group_commits.append((group, data))

    def push_member_commit(self, word, data):
        self.member_commits.append((word, data))

    def push_posted(self, word, data):
        self.posted.append((word, data))

    def group_token(self):
        group, data = self.group_commits.popleft()
        self.write_group(group, secded.encode(data))

    def member_token(self):
        word, data = self.member_commits.popleft()
        self.write_member(word, secded.encode(data))

    def posted_lands(self):
        word, data = self.posted.popleft()
        self.write_member(word, secded.encode(data))
        return word

    def scrub_all(self):
        """Every word in the form that two scrub passes leave it."""
        self.group = [scrubbed(raw) for raw in self.group]
        self.member = [scrubbed(raw) for raw in self.member]
