"""Reference model of the command ring, written from the specification.

The model walks the beats software has posted, applies the command checks in
the specified order and lists what each command must do: node-word, member,
ACL word and rule row writes, commits (each followed by its token), fences and
error completions.
"""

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
OP_RULES = 0x0B

ERR_NONE = 0
ERR_OPCODE = 1
ERR_RESERVED = 2
ERR_LEVEL = 3
ERR_TILE = 4
ERR_WORD = 5
ERR_COUNT = 6
ERR_SLOT = 7
ERR_ENTRY = 8
ERR_ENGINE = 9
ERR_BUCKET = 10
ERR_SLVERR = 11
ERR_DECERR = 12
ERR_GROUP = 13
ERR_MEMBER = 14
ERR_ROW = 15
ERR_RULE = 16

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3

# token mask: one bit per RAM that a commit group writes
TOK_NODE_LSB = 0
TOK_MAP_LSB = 8
TOK_RECORD = 16
TOK_SPT = 17
TOK_VDEF = 18
TOK_FLIP = 19
TOK_FENCE = 20
TOK_GROUP = 21
TOK_MEMBER = 22
TOK_ACL_ROOT = 23
TOK_ACL_LEVEL_LSB = 24
TOK_ACL_RULE = 32
TOK_MASK_BITS = 33


def token_members(mask):
    """RAM bits set in a token mask, lowest first."""
    return [bit for bit in range(TOK_MASK_BITS) if mask >> bit & 1]


def token_ram(bit):
    """Commit queue a member retires: short-prefix and VRF-default entries share one."""
    return TOK_SPT if bit in (TOK_SPT, TOK_VDEF) else bit

LEVELS = 8
ENGINES = 4
NODE_TARGETS = 8
NODE_COMMITS = 4
TARGET_BASE = 24
TARGET_BITS = 29
FLIP_MAX = 32
FLIP_PER_BEAT = 6
FLIP_ENTRY_BITS = 40
SPT_ENTRIES = 256
VDEF_ENTRIES = 8192
SPT_LEN_MAX = 24
GROUP_SIZE_MAX = 1024
MEMBER_PER_BEAT = 4
MEMBER_WORDS_MAX = 512
ACL_LEVELS = 8
ACL_BANKS = 16
ACL_WORDS_MAX = 1024
RULE_ROWS_MAX = 8192
ROW_BITS = 384
ROOT_RESERVED_LSB = 34
RULE_LEN_MAX = {0: 32, 1: 128}


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


class Geometry:
    def __init__(self, tile_bits, word_bits, record_bits, bucket_bits, group_bits, slot_bits, acl_word_bits,
                 acl_row_bits):
        self.tiles = 1 << tile_bits
        self.words = 1 << word_bits
        self.records = 1 << record_bits
        self.buckets = 1 << bucket_bits
        self.groups = 1 << group_bits
        self.slots = 1 << slot_bits
        self.member_words = self.slots // 2
        self.acl_words = 1 << acl_word_bits
        self.acl_rows = 1 << acl_row_bits
        self.rules = ACL_BANKS * self.acl_rows


SIM_GEOMETRY = Geometry(4, 8, 14, 12, 10, 12, 8, 7)
PNR_GEOMETRY = Geometry(1, 8, 10, 8, 8, 10, 6, 5)
FULL_GEOMETRY = Geometry(4, 10, 14, 12, 12, 14, 10, 10)


class Target:
    def __init__(self, raw):
        self.raw = raw
        self.level = field(raw, 0, 4)
        self.tile = field(raw, 4, 4)
        self.word = field(raw, 8, 10)
        self.count = field(raw, 18, 10) + 1
        self.commit = field(raw, 28, 1)


def node_targets(header):
    return [Target(field(header, TARGET_BASE + k * TARGET_BITS, TARGET_BITS))
            for k in range(NODE_TARGETS)]


def flip_payload_beats(count):
    return (count + FLIP_PER_BEAT - 1) // FLIP_PER_BEAT


def member_payload_beats(count):
    return (count + MEMBER_PER_BEAT - 1) // MEMBER_PER_BEAT


def rule_payload_beats(count):
    return (3 * count + 1) // 2


def rule_row_beats(row):
    """Payload beats that hold row number row of a rule row write."""
    return range(ROW_BITS * row // 256, (ROW_BITS * row + ROW_BITS - 1) // 256 + 1)


def rule_row_code(row):
    """Code of the first failing check of one rule row."""
    kind = field(row, 382, 2)
    if kind >= 2 or field(row, 256, 20):
        return ERR_RESERVED
    if kind == 1:
        longest = RULE_LEN_MAX[field(row, 381, 1)]
        if (field(row, 373, 8) > longest or field(row, 365, 8) > longest or
                field(row, 324, 16) > field(row, 308, 16) or field(row, 292, 16) > field(row, 276, 16)):
            return ERR_RULE
    return ERR_NONE


def fetch_code(resp):
    return ERR_DECERR if resp == RESP_DECERR else ERR_SLVERR


def check_header(header, geometry):
    """Code of the first failing header check, ERR_NONE if the header is good."""
    opcode = header & 0xFF
    if opcode == OP_NODE:
        count = field(header, 8, 4)
        targets = node_targets(header)
        unused = targets[count:] if count <= NODE_TARGETS else []
        if field(header, 12, 12) or any(t.raw for t in unused):
            return ERR_RESERVED
        used = targets[:count]
        commit_levels = [t.level for t in used if t.commit]
        if (count == 0 or count > NODE_TARGETS or len(commit_levels) > NODE_COMMITS or
                len(set(commit_levels)) != len(commit_levels)):
            return ERR_COUNT
        if any(t.level >= LEVELS for t in used):
            return ERR_LEVEL
        if any(t.tile >= geometry.tiles for t in used):
            return ERR_TILE
        if any(t.word >= geometry.words or t.word + t.count > geometry.words for t in used):
            return ERR_WORD
        if any(t.commit and t.count != 1 for t in used):
            return ERR_COUNT
        return ERR_NONE
    if opcode == OP_RECORD:
        if field(header, 22, 42) or field(header, 64, 33):
            return ERR_RESERVED
        if field(header, 8, 14) >= geometry.records:
            return ERR_SLOT
        return ERR_NONE
    if opcode == OP_ENTRY:
        vdef = field(header, 8, 1)
        index = field(header, 16, 16)
        data = field(header, 64, 64)
        data_reserved = (data >> 21) if vdef else (data >> 63)
        if field(header, 9, 7) or field(header, 32, 32) or (header >> 128) or data_reserved:
            return ERR_RESERVED
        if index >= (VDEF_ENTRIES if vdef else SPT_ENTRIES):
            return ERR_ENTRY
        length = field(data, 14, 5)
        if not vdef and (data & 1) and (length == 0 or length > SPT_LEN_MAX):
            return ERR_ENTRY
        return ERR_NONE
    if opcode == OP_REASSIGN:
        if header >> 19:
            return ERR_RESERVED
        if field(header, 8, 4) >= LEVELS:
            return ERR_LEVEL
        if field(header, 12, 4) >= geometry.tiles:
            return ERR_TILE
        if field(header, 16, 3) >= ENGINES:
            return ERR_ENGINE
        return ERR_NONE
    if opcode == OP_FLIP:
        if header >> 14:
            return ERR_RESERVED
        count = field(header, 8, 6)
        if count == 0 or count > FLIP_MAX:
            return ERR_COUNT
        return ERR_NONE
    if opcode == OP_FENCE:
        if field(header, 8, 56) or (header >> 128):
            return ERR_RESERVED
        return ERR_NONE
    if opcode == OP_GROUP:
        entry = field(header, 64, 64)
        if field(header, 20, 44) or (header >> 128) or field(entry, 14, 2) or (entry >> 27):
            return ERR_RESERVED
        base = field(entry, 0, 14)
        size = field(entry, 16, 11)
        if (field(header, 8, 12) >= geometry.groups or size > GROUP_SIZE_MAX or base % 2 or
                base + size > geometry.slots):
            return ERR_GROUP
        return ERR_NONE
    if opcode == OP_MEMBER:
        if field(header, 9, 7) or field(header, 29, 3) or (header >> 41):
            return ERR_RESERVED
        count = field(header, 32, 9) + 1
        if field(header, 8, 1) and count != 1:
            return ERR_COUNT
        first = field(header, 16, 13)
        if first >= geometry.member_words or first + count > geometry.member_words:
            return ERR_MEMBER
        return ERR_NONE
    if opcode == OP_ACL_ROOT:
        if field(header, 15, 49) or (header >> 128) or field(header, 64, 64) >> ROOT_RESERVED_LSB:
            return ERR_RESERVED
        return ERR_NONE
    if opcode == OP_ACL_WORDS:
        if field(header, 9, 3) or field(header, 26, 6) or (header >> 42):
            return ERR_RESERVED
        first = field(header, 16, 10)
        count = field(header, 32, 10) + 1
        if field(header, 12, 4) >= ACL_LEVELS:
            return ERR_LEVEL
        if first >= geometry.acl_words or first + count > geometry.acl_words:
            return ERR_WORD
        if field(header, 8, 1) and count != 1:
            return ERR_COUNT
        return ERR_NONE
    if opcode == OP_RULES:
        if field(header, 9, 3) or field(header, 26, 6) or (header >> 45):
            return ERR_RESERVED
        count = field(header, 32, 13) + 1
        if field(header, 8, 1) and count != 1:
            return ERR_COUNT
        row = field(header, 16, 10)
        if row >= geometry.acl_rows or row * ACL_BANKS + field(header, 12, 4) + count > geometry.rules:
            return ERR_ROW
        return ERR_NONE
    return ERR_OPCODE


def command_beats(header):
    """Beats of a command whose header passed its checks."""
    opcode = header & 0xFF
    if opcode == OP_NODE:
        count = field(header, 8, 4)
        return 1 + sum(t.count for t in node_targets(header)[:count])
    if opcode == OP_FLIP:
        return 1 + flip_payload_beats(field(header, 8, 6))
    if opcode == OP_MEMBER:
        return 1 + member_payload_beats(field(header, 32, 9) + 1)
    if opcode == OP_ACL_WORDS:
        return 1 + field(header, 32, 10) + 1
    if opcode == OP_RULES:
        return 1 + rule_payload_beats(field(header, 32, 13) + 1)
    return 1


class Event:
    """One thing the ring must do, numbered in command order."""

    def __init__(self, kind, **values):
        self.kind = kind
        self.seq = None
        self.__dict__.update(values)

    def __repr__(self):
        values = {k: v for k, v in self.__dict__.items() if k not in ("kind",)}
        shown = ", ".join(f"{k}={v:#x}" if isinstance(v, int) and v > 255 else f"{k}={v}"
                          for k, v in values.items())
        return f"{self.kind}({shown})"


class RingModel:
    """Walks posted beats from a start position; positions count beats posted since the origin."""

    def __init__(self, geometry, ring_size_bits, origin_index=0):
        self.geometry = geometry
        self.ring_beats = 1 << ring_size_bits
        self.origin_index = origin_index
        self.position = 0
        self.halted = False
        self.halt_code = ERR_NONE
        self.halt_opcode = 0
        self.commands = 0
        self.command_start = 0
        self.events = []
        self.command_positions = []

    def index_of(self, position):
        return (self.origin_index + position) % self.ring_beats

    def _emit(self, event):
        event.seq = len(self.events)
        event.position = self.command_start
        event.command = (id(self), self.command_start)
        self.events.append(event)
        return event

    def _halt(self, code, index, opcode):
        self._emit(Event("error", code=code, index=index, opcode=opcode))
        self.halted = True
        self.halt_code = code
        self.halt_opcode = opcode

    def feed(self, stream):
        """Run every complete command of stream (list of (beat, resp)); returns the new events."""
        first = len(self.events)
        while not self.halted and self.position < len(stream):
            if not self._step(stream):
                break
        return self.events[first:]

    def _step(self, stream):
        start = self.position
        self.command_start = start
        index = self.index_of(start)
        header, resp = stream[start]
        if resp != RESP_OKAY:
            self._halt(fetch_code(resp), index, 0)
            return False
        opcode = header & 0xFF
        code = check_header(header, self.geometry)
        if code != ERR_NONE:
            self._halt(code, index, opcode)
            return False
        length = command_beats(header)
        if start + length > len(stream):
            return False

        payload = stream[start + 1:start + length]
        if opcode == OP_NODE:
            # posted targets stream as they arrive; commits wait for the whole command
            beat = 0
            commits = []
            for target in node_targets(header)[:field(header, 8, 4)]:
                for offset in range(target.count):
                    data, beat_resp = payload[beat]
                    if beat_resp != RESP_OKAY:
                        self._halt(fetch_code(beat_resp), index, OP_NODE)
                        return False
                    write = Event("mem", level=target.level, tile=target.tile,
                                  word=target.word + offset, data=data, commit=target.commit)
                    if target.commit:
                        commits.append(write)
                    else:
                        self._emit(write)
                    beat += 1
            for write in commits:
                self._emit(write)
        elif opcode == OP_RECORD:
            self._emit(Event("rec", slot=field(header, 8, 14), data=header >> 64))
        elif opcode == OP_ENTRY:
            self._emit(Event("spt", table=field(header, 8, 1), index=field(header, 16, 13),
                             data=field(header, 64, 64)))
        elif opcode == OP_REASSIGN:
            self._emit(Event("map", level=field(header, 8, 3), tile=field(header, 12, 4),
                             engine=field(header, 16, 2)))
        elif opcode == OP_FLIP:
            code = self._flip_code(field(header, 8, 6), payload)
            if code != ERR_NONE:
                self._halt(code, index, OP_FLIP)
                return False
            entries = []
            for data, _ in payload:
                for slot in range(FLIP_PER_BEAT):
                    entry = field(data, slot * FLIP_ENTRY_BITS, FLIP_ENTRY_BITS)
                    entries.append((field(entry, 0, 12), field(entry, 12, 14), field(entry, 26, 14)))
            self._emit(Event("flip", entries=entries[:field(header, 8, 6)]))
        elif opcode == OP_FENCE:
            self._emit(Event("fence", cookie=field(header, 64, 64), index=index))
        elif opcode == OP_GROUP:
            self._emit(Event("grp", group=field(header, 8, 12), data=field(header, 64, 64)))
        elif opcode == OP_MEMBER:
            # posted words stream as their beats arrive; the one committed word needs its beat
            first = field(header, 16, 13)
            count = field(header, 32, 9) + 1
            commit = field(header, 8, 1)
            for word in range(count):
                data, beat_resp = payload[word // MEMBER_PER_BEAT]
                if beat_resp != RESP_OKAY:
                    self._halt(fetch_code(beat_resp), index, OP_MEMBER)
                    return False
                self._emit(Event("mbr", word=first + word, commit=commit,
                                 data=field(data, 64 * (word % MEMBER_PER_BEAT), 64)))
        elif opcode == OP_ACL_ROOT:
            self._emit(Event("root", index=field(header, 8, 7), data=field(header, 64, 64)))
        elif opcode == OP_ACL_WORDS:
            # posted words stream to their level as their beats arrive
            level = field(header, 12, 3)
            first = field(header, 16, 10)
            commit = field(header, 8, 1)
            for word, (data, beat_resp) in enumerate(payload):
                if beat_resp != RESP_OKAY:
                    self._halt(fetch_code(beat_resp), index, OP_ACL_WORDS)
                    return False
                self._emit(Event("aclw", level=level, word=first + word, commit=commit, data=data))
        elif opcode == OP_RULES:
            # each row is checked as its beats arrive; the rows before a failing one stay written
            address = field(header, 16, 10) * ACL_BANKS + field(header, 12, 4)
            commit = field(header, 8, 1)
            stream_bits = 0
            for number, (data, _) in enumerate(payload):
                stream_bits |= data << (256 * number)
            for row in range(field(header, 32, 13) + 1):
                failed = [payload[beat][1] for beat in rule_row_beats(row) if payload[beat][1] != RESP_OKAY]
                data = field(stream_bits, ROW_BITS * row, ROW_BITS)
                code = fetch_code(failed[0]) if failed else rule_row_code(data)
                if code != ERR_NONE:
                    self._halt(code, index, OP_RULES)
                    return False
                self._emit(Event("rule", addr=address + row, commit=commit, data=data))
        self.command_positions.append(start)
        self.position = start + length
        self.commands += 1
        return True

    def _flip_code(self, count, payload):
        for _, resp in payload:
            if resp != RESP_OKAY:
                return fetch_code(resp)
        remaining = count
        reserved = False
        bucket_bad = False
        for data, _ in payload:
            if data >> (FLIP_PER_BEAT * FLIP_ENTRY_BITS):
                reserved = True
            for slot in range(FLIP_PER_BEAT):
                entry = field(data, slot * FLIP_ENTRY_BITS, FLIP_ENTRY_BITS)
                if slot >= remaining:
                    reserved = reserved or entry != 0
                elif field(entry, 0, 12) >= self.geometry.buckets:
                    bucket_bad = True
            remaining -= FLIP_PER_BEAT
        if reserved:
            return ERR_RESERVED
        if bucket_bad:
            return ERR_BUCKET
        return ERR_NONE

    def resume_at(self, index, stream_length):
        """Restart after a halt at ring index (the consumer index software left or wrote)."""
        for position in range(self.position, stream_length + 1):
            if self.index_of(position) == index:
                self.position = position
                self.halted = False
                return
        raise ValueError(f"index {index} is not between the halt and the producer")

    def rewind_to_command(self, position):
        """The command at position is not done (its completion write failed): halt there."""
        self.position = position
        self.halted = True


def token_of(event):
    """Token mask bit of an event's commit, or None for a posted write."""
    if event.kind == "mem":
        return TOK_NODE_LSB + event.level if event.commit else None
    if event.kind == "map":
        return TOK_MAP_LSB + event.level
    if event.kind == "rec":
        return TOK_RECORD
    if event.kind == "spt":
        return TOK_VDEF if event.table else TOK_SPT
    if event.kind == "flip":
        return TOK_FLIP
    if event.kind == "grp":
        return TOK_GROUP
    if event.kind == "mbr":
        return TOK_MEMBER if event.commit else None
    if event.kind == "root":
        return TOK_ACL_ROOT
    if event.kind == "aclw":
        return TOK_ACL_LEVEL_LSB + event.level if event.commit else None
    if event.kind == "rule":
        return TOK_ACL_RULE if event.commit else None
    return TOK_FENCE


def is_posted(event):
    """A write that lands in a free word without a token."""
    return event.kind in ("mem", "mbr", "aclw", "rule") and not event.commit


def completion_of(event):
    """Completion record fields (cookie, index, code, opcode) of a fence or error event."""
    if event.kind == "fence":
        return (event.cookie, event.index, ERR_NONE, OP_FENCE)
    if event.kind == "error":
        return (0, event.index, event.code, event.opcode)
    return None


# command encoders

def node_header(targets):
    header = OP_NODE | (len(targets) << 8)
    for k, (level, tile, word, count, commit) in enumerate(targets):
        raw = level | (tile << 4) | (word << 8) | ((count - 1) << 18) | (commit << 28)
        header |= raw << (TARGET_BASE + k * TARGET_BITS)
    return header


def node_command(targets, data):
    """targets: (level, tile, word, count, commit) each; data: one 256-bit value per word."""
    assert len(data) == sum(t[3] for t in targets)
    return [node_header(targets)] + list(data)


def record_command(slot, record):
    return [OP_RECORD | (slot << 8) | (record << 64)]


def entry_command(table, index, data):
    return [OP_ENTRY | (table << 8) | (index << 16) | (data << 64)]


def reassign_command(level, tile, engine):
    return [OP_REASSIGN | (level << 8) | (tile << 12) | (engine << 16)]


def flip_command(entries):
    beats = [OP_FLIP | (len(entries) << 8)]
    for first in range(0, len(entries), FLIP_PER_BEAT):
        beat = 0
        for slot, (bucket, d0, d1) in enumerate(entries[first:first + FLIP_PER_BEAT]):
            entry = bucket | (d0 << 12) | (d1 << 26)
            beat |= entry << (slot * FLIP_ENTRY_BITS)
        beats.append(beat)
    return beats


def fence_command(cookie):
    return [OP_FENCE | (cookie << 64)]


def group_entry(base, size):
    return base | (size << 16)


def group_command(group, base, size):
    return [OP_GROUP | (group << 8) | (group_entry(base, size) << 64)]


def member_word(slot0, slot1, extra=0):
    return slot0 | (slot1 << 20) | (extra << 40)


def member_command(first, words, commit=0):
    """words: one 64-bit member word each, four to a payload beat."""
    beats = [OP_MEMBER | (commit << 8) | (first << 16) | ((len(words) - 1) << 32)]
    for start in range(0, len(words), MEMBER_PER_BEAT):
        beat = 0
        for lane, word in enumerate(words[start:start + MEMBER_PER_BEAT]):
            beat |= word << (64 * lane)
        beats.append(beat)
    return beats


def spt_entry(valid, vrf, family, length, prefix, result):
    return valid | (vrf << 1) | (family << 13) | (length << 14) | (prefix << 19) | (result << 43)


def vdef_entry(valid, result):
    return result | (valid << 20)


def acl_root_entry(reference, level, catch_valid=0, catch_rule=0):
    return reference | (level << 14) | (catch_valid << 17) | (catch_rule << 18)


def acl_root_command(acl, family, entry):
    return [OP_ACL_ROOT | (acl << 8) | (family << 14) | (entry << 64)]


def acl_words_command(level, first, words, commit=0):
    """words: one 256-bit ACL word each, one to a payload beat."""
    return [OP_ACL_WORDS | (commit << 8) | (level << 12) | (first << 16) | ((len(words) - 1) << 32)] + list(words)


def rule_row(kind=1, family=0, src_len=0, dst_len=0, any_proto=1, proto=0, number=0, sport=(0, 0xFFFF),
             dport=(0, 0xFFFF), src=0, dst=0, reserved=0):
    return ((kind << 382) | (family << 381) | (src_len << 373) | (dst_len << 365) | (any_proto << 364) |
            (proto << 356) | (number << 340) | (sport[0] << 324) | (sport[1] << 308) | (dport[0] << 292) |
            (dport[1] << 276) | (reserved << 256) | (src << 128) | dst)


def rule_rows_command(bank, row, rows, commit=0):
    """rows: one 384-bit rule row each, two to three payload beats."""
    beats = [OP_RULES | (commit << 8) | (bank << 12) | (row << 16) | ((len(rows) - 1) << 32)]
    stream_bits = 0
    for number, data in enumerate(rows):
        stream_bits |= data << (ROW_BITS * number)
    for number in range(rule_payload_beats(len(rows))):
        beats.append(field(stream_bits, 256 * number, 256))
    return beats
