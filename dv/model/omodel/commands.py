"""Command ring beats, and a stream of commands grouped into fenced batches."""

from dataclasses import dataclass, field

OP_NODE = 0x01
OP_RECORD = 0x02
OP_ENTRY = 0x03
OP_REASSIGN = 0x04
OP_FLIP = 0x05
OP_FENCE = 0x06
OP_GROUP = 0x07
OP_MEMBER = 0x08
OP_ACL_ROOT = 0x09
OP_ACL_WORDS = 0x0A
OP_RULE_ROWS = 0x0B

TARGETS_MAX = 8
TARGET_WORDS_MAX = 1024
FLIP_ENTRIES_MAX = 32
FLIP_PER_BEAT = 6
TABLE_SPT = 0
TABLE_VRF_DEFAULT = 1
MEMBER_WORDS_MAX = 512
MEMBER_PER_BEAT = 4
ACL_WORDS_MAX = 1024
RULE_ROWS_MAX = 8192
RULE_ROW_BITS = 384


@dataclass
class Command:
    opcode: int
    beats: list
    commit: bool
    version: int = 0  # route-set version whose change this command carries
    note: str = ""


def node_write(targets, version=0, note=""):
    """targets: (level, tile, first word, words, commit) with words the 256-bit data of each word."""
    if not 1 <= len(targets) <= TARGETS_MAX:
        raise ValueError("a node write takes one to eight targets")
    header = OP_NODE | (len(targets) << 8)
    payload = []
    commit = False
    for index, (level, tile, first, words, flag) in enumerate(targets):
        if flag and len(words) != 1:
            raise ValueError("a commit target writes one word")
        field_value = level | (tile << 4) | (first << 8) | ((len(words) - 1) << 18) | (int(flag) << 28)
        header |= field_value << (24 + 29 * index)
        payload.extend(words)
        commit = commit or flag
    return Command(OP_NODE, [header] + payload, commit, version, note)


def record_write(slot, record, version=0, note=""):
    return Command(OP_RECORD, [OP_RECORD | (slot << 8) | (record << 64)], True, version, note)


def entry_write(table, index, entry, version=0, note=""):
    beat = OP_ENTRY | (table << 8) | (index << 16) | (entry << 64)
    return Command(OP_ENTRY, [beat], True, version, note)


def reassign(level, tile, engine, version=0, note=""):
    return Command(OP_REASSIGN, [OP_REASSIGN | (level << 8) | (tile << 12) | (engine << 16)], True, version, note)


def flip(entries, version=0, note=""):
    """entries: (bucket, d0, d1), one to 32 of them."""
    if not 1 <= len(entries) <= FLIP_ENTRIES_MAX:
        raise ValueError("a flip takes one to 32 entries")
    beats = [OP_FLIP | (len(entries) << 8)]
    for first in range(0, len(entries), FLIP_PER_BEAT):
        beat = 0
        for index, (bucket, d0, d1) in enumerate(entries[first:first + FLIP_PER_BEAT]):
            beat |= (bucket | (d0 << 12) | (d1 << 26)) << (40 * index)
        beats.append(beat)
    return Command(OP_FLIP, beats, True, version, note)


def fence(cookie, version=0, note=""):
    return Command(OP_FENCE, [OP_FENCE | (cookie << 64)], False, version, note)


def group_write(group, entry, version=0, note=""):
    """Write group entry, always a commit."""
    return Command(OP_GROUP, [OP_GROUP | (group << 8) | (entry << 64)], True, version, note)


def member_write(first, words, commit=False, version=0, note=""):
    """Write member words from word index first: posted, or with commit exactly one word."""
    if not 1 <= len(words) <= MEMBER_WORDS_MAX:
        raise ValueError("a member write takes one to 512 words")
    if commit and len(words) != 1:
        raise ValueError("a committed member write takes one word")
    beats = [OP_MEMBER | (int(commit) << 8) | (first << 16) | ((len(words) - 1) << 32)]
    for start in range(0, len(words), MEMBER_PER_BEAT):
        beats.append(sum(word << (64 * index) for index, word in enumerate(words[start:start + MEMBER_PER_BEAT])))
    return Command(OP_MEMBER, beats, commit, version, note)


def acl_root_write(number, family, entry, version=0, note=""):
    """Write ACL root entry, always a commit; entry is the 64-bit root entry."""
    beat = OP_ACL_ROOT | (number << 8) | (family << 14) | (entry << 64)
    return Command(OP_ACL_ROOT, [beat], True, version, note)


def acl_word_write(level, first, words, commit=False, version=0, note=""):
    """Write ACL words at one level from word first: posted, or with commit exactly one word in place."""
    if not 1 <= len(words) <= ACL_WORDS_MAX:
        raise ValueError("an ACL word write takes one to 1,024 words")
    if commit and len(words) != 1:
        raise ValueError("a committed ACL word write takes one word")
    head = OP_ACL_WORDS | (int(commit) << 8) | (level << 12) | (first << 16) | ((len(words) - 1) << 32)
    return Command(OP_ACL_WORDS, [head] + list(words), commit, version, note)


def rule_row_write(bank, row, rows, commit=False, version=0, note=""):
    """Write rule rows from rule address row × 16 + bank upwards: posted, or with commit exactly one row. Two rows
    go to three beats."""
    if not 1 <= len(rows) <= RULE_ROWS_MAX:
        raise ValueError("a rule row write takes one to 8,192 rows")
    if commit and len(rows) != 1:
        raise ValueError("a committed rule row write takes one row")
    head = OP_RULE_ROWS | (int(commit) << 8) | (bank << 12) | (row << 16) | ((len(rows) - 1) << 32)
    stream = 0
    for index, data in enumerate(rows):
        stream |= data << (RULE_ROW_BITS * index)
    beats = [(stream >> (256 * index)) & ((1 << 256) - 1) for index in range(-(-3 * len(rows) // 2))]
    return Command(OP_RULE_ROWS, [head] + beats, commit, version, note)


def node_targets(words, commit=False, beats_max=64):
    """Group {(level, tile, word): data} into node-write commands of consecutive words."""
    runs = []
    for level, tile, word in sorted(words):
        data = words[(level, tile, word)]
        if (runs and not commit and runs[-1][0] == level and runs[-1][1] == tile
                and runs[-1][2] + len(runs[-1][3]) == word and len(runs[-1][3]) < TARGET_WORDS_MAX):
            runs[-1][3].append(data)
        else:
            runs.append((level, tile, word, [data]))
    commands = []
    targets = []
    beats = 0
    for level, tile, first, data in runs:
        position = 0
        while position < len(data):
            chunk = data[position:position + min(beats_max - beats, TARGET_WORDS_MAX)]
            targets.append((level, tile, first + position, chunk, commit))
            position += len(chunk)
            beats += len(chunk)
            if len(targets) == TARGETS_MAX or beats >= beats_max:
                commands.append(targets)
                targets = []
                beats = 0
    if targets:
        commands.append(targets)
    return commands


@dataclass
class Batch:
    """Commands that end in a fence; a batch that reuses freed words or slots is posted only after the
    completion of the fence of the batch before it."""

    commands: list = field(default_factory=list)
    cookie: int = 0
    base_version: int = 0  # version in force when the batch starts
    last_version: int = 0


def beats_of(batches):
    return [beat for batch in batches for command in batch.commands for beat in command.beats]


def write_hex(path, batches):
    """One line per beat: 64 hex digits, then the command's opcode, batch, version and note as a comment."""
    with open(path, "w") as handle:
        handle.write("# generated by omodel: command ring beats, 256 bits each, bit 255 first\n")
        for number, batch in enumerate(batches):
            for command in batch.commands:
                for index, beat in enumerate(command.beats):
                    comment = f"op {command.opcode:02x} batch {number} version {command.version}"
                    if index == 0 and command.note:
                        comment += f" {command.note}"
                    handle.write(f"{beat:064x}  # {comment}\n")
