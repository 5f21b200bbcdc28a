"""Weighted ECMP for the directed top-level tests, from the interface specification: the mixing and slot rules, the
group and member commands, the two tables as each of a test's commits leaves them, the ECMP registers as the
register port wrote them, and a check of every field of every result."""

from typing import NamedTuple

from cocotb.handle import HierarchyArrayObject, HierarchyObject

from model.omodel import urpf
from model.omodel.commands import Command, fence
from model.omodel.hashing import hash_key
from model.omodel.routes import FAMILY_WIDTH
from model.secded import COLUMNS, encode

from tb import defs
from tb.axil import OKAY
from tb.env import LOOKUP_EN, RING_EN
from tb.stream import Lookup
from tb.tables import Fib, keys_in

OP_GROUP = defs.OM_OP_GROUP
OP_MEMBER = defs.OM_OP_MEMBER
HASH_MASK = (1 << defs.OM_FLOW_HASH_BITS) - 1
RESULT_MASK = (1 << defs.OM_RESULT_BITS) - 1
WORDS_MAX = defs.OM_MBRW_WORDS_MAX
PER_BEAT = defs.OM_MBRW_PER_BEAT

MISS = defs.OM_STATUS_MISS
HIT = defs.OM_STATUS_HIT
POISON = defs.OM_STATUS_POISON
EMPTY = defs.OM_STATUS_EMPTY
STATUS_NAMES = {MISS: "miss", HIT: "hit", POISON: "poison", EMPTY: "empty group"}

RAM_GROUP = defs.OM_RAM_GROUP
RAM_MEMBER = defs.OM_RAM_MEMBER
CORRECTED = defs.OM_ERRK_CORRECTED
UNCORRECTABLE = defs.OM_ERRK_UNCORRECTABLE
FORMAT = defs.OM_ERRK_FORMAT

# the stage in which the window is compared, counted from the key's own transfer edge
WINDOW_STAGE = defs.OM_STAGE_GROUP_READ


# mixing and slot rule

def spread(value):
    first = (value ^ (value << defs.OM_MIX_S1)) & HASH_MASK
    second = first ^ (first >> defs.OM_MIX_S2)
    return (second ^ (second << defs.OM_MIX_S3)) & HASH_MASK


def mix(flow_hash, seed):
    return spread((spread(flow_hash) + seed) & HASH_MASK)


_UNSPREAD = []


def unspread(value):
    if not _UNSPREAD:
        table = [0] * (HASH_MASK + 1)
        for number in range(HASH_MASK + 1):
            table[spread(number)] = number
        _UNSPREAD.extend(table)
    return _UNSPREAD[value]


def unmix(mixed, seed):
    """The flow hash that the seed mixes into the given value."""
    return unspread((unspread(mixed) - seed) & HASH_MASK)


def slot_offset(mixed, size):
    return (mixed * size) >> defs.OM_FLOW_HASH_BITS


def mixed_range(size, offset):
    """First and last mixed value that picks the slot at the given offset of a group of the given size."""
    scale = 1 << defs.OM_FLOW_HASH_BITS
    first = -(-offset * scale // size)
    last = -(-(offset + 1) * scale // size) - 1
    return first, last


# result fields

class Answer(NamedTuple):
    status: int
    length: int
    index: int
    resolved: int
    group: int


def show(answer):
    text = STATUS_NAMES[answer.status]
    if answer.status in (HIT, EMPTY):
        text += f" /{answer.length}"
    if answer.status == HIT:
        text += f" -> {answer.index:#x}"
    if answer.resolved:
        text += " resolved"
    if answer.group or answer.status == EMPTY:
        text += f" group {answer.group}"
    return text


def unpack(data):
    """The destination answer, then (tag, source status, length, index, verdict, bit 31, bits 95:92)."""
    answer = Answer(data >> defs.OM_RES_STATUS_LSB & 3, data >> defs.OM_RES_LEN_LSB & 0xFF, data & RESULT_MASK,
                    data >> defs.OM_RES_RESOLVED_BIT & 1, data >> defs.OM_RES_GROUP_LSB & 0xFFF)
    source = urpf.unpack(data)
    rest = (data >> defs.OM_RES_TAG_LSB & 0xFFFF, source.status, source.length, source.result, source.verdict,
            data >> 31 & 1, data >> (defs.OM_RES_GROUP_MSB + 1))
    return answer, rest


# group entries, member words and their commands

def group_entry(base, size, reserved=0):
    return base | (size << defs.OM_GRP_SIZE_LSB) | reserved


def entry_fields(data):
    return data & ((1 << defs.OM_SLOT_INDEX_BITS) - 1), data >> defs.OM_GRP_SIZE_LSB & ((1 << 11) - 1)


def member_word(first, second, high=0):
    return (first & RESULT_MASK) | ((second & RESULT_MASK) << 20) | (high << 40)


def group_beats(group, entry, extra=0):
    return [OP_GROUP | (group << defs.OM_GRPW_GROUP_LSB) | (entry << defs.OM_GRPW_DATA_LSB) | extra]


def member_beats(first, words, commit=False, extra=0, count=None, tail=()):
    """Header and payload; count overrides the word count field, tail fills the last beat after the words."""
    count = len(words) if count is None else count
    header = (OP_MEMBER | (int(commit) << defs.OM_MBRW_COMMIT_BIT) | (first << defs.OM_MBRW_WORD_LSB)
              | ((count - 1) << defs.OM_MBRW_CNTM1_LSB) | extra)
    padded = list(words) + list(tail)
    beats = [header]
    for start in range(0, len(padded), PER_BEAT):
        beats.append(sum(word << (64 * number) for number, word in enumerate(padded[start:start + PER_BEAT])))
    return beats


def posted_words(top, words, note="posted member words"):
    """Posted commands for {word: data}, runs of consecutive words of at most 512. The version list takes them
    into the version of its next commit, which links them."""
    commands = []
    run = []
    for word in sorted(words):
        if run and (word != run[-1] + 1 or len(run) == WORDS_MAX):
            commands.append(top.member_words(run[0], [words[number] for number in run], note=note))
            run = []
        run.append(word)
    if run:
        commands.append(top.member_words(run[0], [words[number] for number in run], note=note))
    return commands


def committed_word(top, word, data, note="committed member word"):
    return top.member_words(word, [data], commit=True, note=note)


def group_command(top, number, base, size, note=""):
    return top.group_entry(number, base, size, note=note or f"group {number} base {base} size {size}")


def closing_fence(top, note="fence"):
    return fence(top.rng.getrandbits(64), version=top.versions.latest, note=note)


def table_commands(top, tables):
    """Posted member words, then the group entries as commits, then a fence."""
    commands = posted_words(top, tables.words)
    for group in sorted(tables.entries):
        first, size = tables.group(group)
        commands.append(group_command(top, group, first, size))
    return commands + [closing_fence(top, "ECMP tables loaded")]


def bad_command(beats, code, version, note):
    """A command that a check refuses with code."""
    command = Command(beats[0] & 0xFF, beats, False, version, note)
    command.expect = code
    return command


def raw_command(beats, version, note):
    """A legal command from its beats, for fields that the builders do not set."""
    opcode = beats[0] & 0xFF
    commit = opcode == OP_GROUP or (opcode == OP_MEMBER and bool(beats[0] >> defs.OM_MBRW_COMMIT_BIT & 1))
    return Command(opcode, beats, commit, version, note)


# the two tables

class Tables:
    """Group entries and member words as software wrote them, with the entries and words that hold an
    uncorrectable error."""

    def __init__(self, group_bits, slot_bits):
        self.group_bits = group_bits
        self.slot_bits = slot_bits
        self.entries = {}
        self.words = {}
        self.bad_entries = set()
        self.bad_words = set()

    @property
    def groups(self):
        return 1 << self.group_bits

    @property
    def member_words(self):
        return 1 << (self.slot_bits - 1)

    def copy(self):
        other = Tables(self.group_bits, self.slot_bits)
        other.entries = dict(self.entries)
        other.words = dict(self.words)
        other.bad_entries = set(self.bad_entries)
        other.bad_words = set(self.bad_words)
        return other

    def set_group(self, group, base, size):
        self.entries[group] = group_entry(base, size)
        self.bad_entries.discard(group)

    def damage(self, top, table, address):
        """An uncorrectable group entry or member word, for this check, the scoreboard and the cover points."""
        (self.bad_entries if table == "group" else self.bad_words).add(address)
        top.versions.damaged.add((table, address))
        cover = top.scoreboard.cover
        (cover.damage_group if table == "group" else cover.damage_member)(address)

    def repaired(self, top):
        """Every damaged place written again."""
        places = [("group", group) for group in self.bad_entries] + [("member", word) for word in self.bad_words]
        for place in places:
            top.versions.damaged.discard(place)
            top.scoreboard.cover.repair(place)
        self.bad_entries.clear()
        self.bad_words.clear()

    def group(self, group):
        return entry_fields(self.entries.get(group, 0))

    def slot(self, slot):
        return (self.words.get(slot >> 1, 0) >> (20 * (slot & 1))) & RESULT_MASK

    def set_slots(self, base, values):
        """Slot values from an even base, both slots of every word written (a missing partner slot keeps its
        value)."""
        for offset, value in enumerate(values):
            slot = base + offset
            word = self.words.get(slot >> 1, 0)
            shift = 20 * (slot & 1)
            self.words[slot >> 1] = (word & ~(RESULT_MASK << shift)) | (value << shift)
            self.bad_words.discard(slot >> 1)

    def apply(self, command):
        """The effect of a command that passes its checks."""
        beats = command.beats
        opcode = beats[0] & 0xFF
        if opcode == OP_GROUP:
            group = beats[0] >> defs.OM_GRPW_GROUP_LSB & 0xFFF
            self.entries[group] = beats[0] >> defs.OM_GRPW_DATA_LSB & ((1 << 64) - 1)
            self.bad_entries.discard(group)
        elif opcode == OP_MEMBER:
            first = beats[0] >> defs.OM_MBRW_WORD_LSB & 0x1FFF
            count = (beats[0] >> defs.OM_MBRW_CNTM1_LSB & 0x1FF) + 1
            for number in range(count):
                self.words[first + number] = beats[1 + number // PER_BEAT] >> (64 * (number % PER_BEAT)) & (
                    (1 << 64) - 1)
                self.bad_words.discard(first + number)

    def resolve(self, answer, flow_hash, seed, window):
        """The result of a destination answer (status, length, index) of the route tables."""
        status, length, index = answer
        enabled, base = window
        if not enabled or status != HIT or index >> 12 != base:
            return Answer(status, length, index, 0, 0)
        group = index & 0xFFF
        if group >= self.groups or group in self.bad_entries:
            return Answer(POISON, 0, 0, 0, 0)
        first, size = self.group(group)
        if size == 0:
            return Answer(EMPTY, length, 0, 0, group)
        slot = first + slot_offset(mix(flow_hash, seed), size)
        if slot >> 1 in self.bad_words:
            return Answer(POISON, 0, 0, 0, 0)
        return Answer(HIT, length, self.slot(slot), 1, group)


def fill_block(tables, rng, base, size, used):
    """Distinct random indices in the slots of a group and the dead slot after an odd one."""
    values = []
    for _ in range(size + (size & 1)):
        value = rng.getrandbits(20)
        while value in used:
            value = rng.getrandbits(20)
        used.add(value)
        values.append(value)
    tables.set_slots(base, values)
    return values


# registers

class Registers:
    """ECMP_WINDOW and ECMP_SEED as the register port wrote them, (edge, value) for each write accepted, with the
    reset values from each reset on."""

    WINDOW_BITS = 1 | (0xFF << defs.OM_ECMP_WINDOW_BASE_LSB)

    def __init__(self, top):
        self.bench = top.bench
        self.window = [(0, 0)]
        self.seed = [(0, 0)]
        self.writes = 0
        top.csr.write_listeners.append(self._written)
        top.bench.on_reset.append(self._reset)

    def _reset(self):
        self.window = [(self.bench.edge, 0)]
        self.seed = [(self.bench.edge, 0)]

    def _written(self, access, edge):
        if access.expect != OKAY or access.address not in (defs.OM_REG_ECMP_WINDOW, defs.OM_REG_ECMP_SEED):
            return
        mask = sum(0xFF << (8 * byte) for byte in range(4) if access.strobe >> byte & 1)
        history = self.window if access.address == defs.OM_REG_ECMP_WINDOW else self.seed
        bits = self.WINDOW_BITS if history is self.window else HASH_MASK
        value = ((history[-1][1] & ~mask) | (access.data & mask)) & bits
        history.append((edge, value))
        self.writes += 1

    @staticmethod
    def _at(history, edge):
        for written, value in reversed(history):
            if written <= edge:
                return value
        return history[0][1]

    def window_of(self, key_edge):
        """(enabled, base) that a key transferred at key_edge compares with: the value after the last write
        accepted at or before edge key_edge + 49."""
        value = self._at(self.window, key_edge + WINDOW_STAGE)
        return value & 1, value >> defs.OM_ECMP_WINDOW_BASE_LSB & 0xFF

    def seed_of(self, key_edge):
        """The seed after the last write accepted at or before the key's own transfer edge."""
        return self._at(self.seed, key_edge)

    @property
    def seed_value(self):
        return self.seed[-1][1]


def window_value(base, enabled=True):
    return int(enabled) | (base << defs.OM_ECMP_WINDOW_BASE_LSB)


# the tables after each commit of a test

class History:
    """The tables after each of the test's commits in ring order. A key may see the commits of commands fetched
    whole before its transfer edge, and sees every commit before a fence whose completion was written before
    it."""

    def __init__(self, top, tables):
        self.top = top
        self.states = [tables.copy()]
        self.commits = []
        self.fences = []

    @property
    def latest(self):
        return self.states[-1]

    async def post(self, commands):
        """Post commands through the ring. Posted member words go to words that no group covers in any state in
        force, so they join the latest state at once; each commit makes a new state."""
        working = self.states[-1].copy()
        steps = []
        for command in commands:
            opcode = command.beats[0] & 0xFF
            # an error completion takes the place of a fence: every earlier command is in force when it is seen
            if opcode == defs.OM_OP_FENCE or getattr(command, "expect", 0):
                steps.append("fence")
                continue
            if opcode not in (OP_GROUP, OP_MEMBER):
                steps.append(None)
                continue
            commit = opcode == OP_GROUP or command.beats[0] >> defs.OM_MBRW_COMMIT_BIT & 1
            if not commit:
                first = command.beats[0] >> defs.OM_MBRW_WORD_LSB & 0x1FFF
                count = (command.beats[0] >> defs.OM_MBRW_CNTM1_LSB & 0x1FF) + 1
                busy = [word for word in range(first, first + count)
                        if covered(working, word) or covered(self.states[-1], word)]
                if busy:
                    raise AssertionError(f"test error: posted member words {busy[:4]} are covered by a group")
            working.apply(command)
            if commit:
                steps.append(working.copy())
            else:
                steps.append("posted")
        entries = await self.top.ring.post(commands)
        posted = [command for command, step in zip(commands, steps) if step == "posted"]
        for entry, command, step in zip(entries, commands, steps):
            if isinstance(step, Tables):
                self.commits.append(entry)
                self.states.append(step)
            elif step == "fence":
                self.fences.append((entry, len(self.commits)))
        for command in posted:
            self.states[-1].apply(command)
        return entries

    def span(self, lookup):
        """The lowest and highest state that the key may see."""
        high = 0
        for entry in self.commits:
            if entry.fetched_edge is not None and entry.fetched_edge < lookup.edge:
                high += 1
            else:
                break
        low = 0
        for entry, commits in self.fences:
            if entry.done and entry.done_edge < lookup.edge:
                low = max(low, commits)
        return min(low, high), high


def covered(tables, word):
    """True when a group entry of the tables covers a slot of the word."""
    for group, data in tables.entries.items():
        if group >= tables.groups or group in tables.bad_entries:
            continue
        first, size = entry_fields(data)
        if size and first >> 1 <= word <= (first + size - 1) >> 1:
            return True
    return False


# keys and the check of their results

class Plan:
    __slots__ = ("answer", "flow_hash", "source_answer", "spt", "what")

    def __init__(self, answer, flow_hash, source_answer=None, spt=False, what=""):
        self.answer = answer
        self.flow_hash = flow_hash
        self.source_answer = source_answer
        self.spt = spt
        self.what = what


def make_lookup(vrf, family, address, flow_hash, source=None, allow_default=False, expect=None):
    """A key with its flow hash, which the scoreboard resolves too."""
    return Lookup(vrf, family, address, expect, source, allow_default, flow_hash=flow_hash)


class Check:
    """Every field of every result. A key planned by the test is checked against the tables (the state of the
    history that it may see, no older than the one an earlier key saw), the registers of its own stages, the
    route answer and, for a key with uRPF, the source answer unresolved and its verdict. Every result is counted,
    planned or not, for the counters."""

    def __init__(self, top, tables=None, history=None, registers=None):
        self.top = top
        self.bench = top.bench
        self.tables = tables
        self.history = history
        self.registers = registers or Registers(top)
        self.plans = {}
        self.inner = top.sink.on_result
        top.sink.on_result = self.result
        self.floor = 0
        self.floor_cause = ""
        self.results = 0
        self.statuses = [0, 0, 0, 0]
        self.resolved = 0
        self.spt_counted = 0
        self.unplanned = 0
        self.checked = 0
        self.mismatches = 0
        self.between = 0
        self.states_seen = set()
        self.seen = []
        self.keep = False
        top.bench.on_reset.append(self._reset)

    def _reset(self):
        self.plans.clear()
        self.results = 0
        self.statuses = [0, 0, 0, 0]
        self.resolved = 0
        self.spt_counted = 0
        self.unplanned = 0

    def plan(self, lookup, answer, spt=False, source_answer=None, what=""):
        self.plans[id(lookup)] = Plan(answer, lookup.flow_hash, source_answer, spt, what)
        return lookup

    def expected(self, plan, lookup, state):
        window = self.registers.window_of(lookup.edge)
        seed = self.registers.seed_of(lookup.edge)
        return state.resolve(plan.answer, plan.flow_hash, seed, window)

    def result(self, lookup, data, edge):
        answer, (tag, source_status, source_length, source_index, verdict, bit31, high) = unpack(data)
        self.results += 1
        self.statuses[answer.status] += 1
        self.resolved += answer.resolved
        bench = self.bench
        where = f"key {lookup.describe()} hash {getattr(lookup, 'flow_hash', 0):04x} sent at edge {lookup.edge}"
        if bit31 or high:
            bench.error(f"{where}: result {data:024x} has bit 31 or bits 95:92 set")
        if tag != lookup.tag:
            bench.error(f"{where}: result tag {tag:04x}")
        if answer.resolved and answer.status != HIT:
            bench.error(f"{where}: resolved bit with status {STATUS_NAMES[answer.status]}")
        plan = self.plans.pop(id(lookup), None)
        if plan is None:
            self.unplanned += 1
            self.inner(lookup, data, edge)
            return
        if plan.spt and answer.status in (HIT, EMPTY):
            self.spt_counted += 1
        self.checked += 1
        if self.keep:
            self.seen.append((lookup, answer, data))

        # source half: the route's own answer and the verdict from it
        if lookup.source is None:
            if data >> 48 & ((1 << 32) - 1):
                bench.error(f"{where}: key without uRPF has result bits 79:48 {data >> 48 & 0xFFFFFFFF:08x}")
        else:
            source = (source_status, source_length, source_index)
            if plan.source_answer is not None and source != tuple(plan.source_answer):
                self.mismatches += 1
                bench.error(f"{where}: source answer {source}, expected the route's own {tuple(plan.source_answer)}")
            discard = self.top.scoreboard.discard.at(lookup.edge + 1 + self.top.scoreboard.SOURCE_STAGE)
            wanted = urpf.verdict(source, lookup.allow_default, discard)
            if verdict != wanted:
                self.mismatches += 1
                bench.error(f"{where}: verdict {urpf.VERDICT_NAMES[verdict]} for source {source}, expected "
                            f"{urpf.VERDICT_NAMES[wanted]}")

        if self.history is None:
            want = self.expected(plan, lookup, self.tables)
            if answer != want:
                self.mismatches += 1
                seed = self.registers.seed_of(lookup.edge)
                bench.error(f"{where} {plan.what}: got {show(answer)}, expected {show(want)} (window "
                            f"{self.registers.window_of(lookup.edge)}, seed {seed:#06x})")
        else:
            self._versioned(lookup, plan, answer, where)
        self.inner(lookup, data, edge)

    def _versioned(self, lookup, plan, answer, where):
        history = self.history
        low, high = history.span(lookup)
        start = max(low, min(self.floor, high))
        options = {}
        for state in range(low, high + 1):
            options.setdefault(self.expected(plan, lookup, history.states[state]), []).append(state)
        for state in range(start, high + 1):
            if self.expected(plan, lookup, history.states[state]) == answer:
                if state > self.floor:
                    self.floor = state
                    self.floor_cause = f"{where} got {show(answer)}"
                if high > low and len(options) > 1:
                    self.between += 1
                self.states_seen.add(state)
                return
        self.mismatches += 1
        listed = "; ".join(f"{show(option)} in states {states}" for option, states in options.items())
        older = answer in options
        self.bench.error(f"{where} {plan.what}: got {show(answer)}, expected one of states {start} to {high}: "
                         f"{listed}" + (f"; an earlier key ({self.floor_cause}) saw state {self.floor} already"
                                        if older else ""))

    def counts(self):
        """Counters 0 to 3, 17 and 18 as the results seen give them."""
        return {0: self.results, 1: self.statuses[HIT], 2: self.statuses[MISS], 3: self.statuses[POISON],
                17: self.resolved, 18: self.statuses[EMPTY]}

    async def check_counters(self, spt=None):
        """Counters 0 to 3, 17 and 18 against every result received, and counter 4 when every key was planned
        (or against spt when given). Counters 1, 2, 3 and 18 add up to counter 0."""
        top = self.top
        top.bench.check(not self.unplanned, f"{self.unplanned} results of keys that the test did not plan")
        want = self.counts()
        got = {index: await top.counter(index) for index in want}
        top.bench.check(got == want, f"counters {got}, results seen give {want}")
        top.bench.check(got[1] + got[2] + got[3] + got[18] == got[0],
                        f"counters 1, 2, 3 and 18 add up to {got[1] + got[2] + got[3] + got[18]}, counter 0 is "
                        f"{got[0]}")
        if spt is None and not self.unplanned:
            spt = self.spt_counted
        if spt is not None:
            counted = await top.counter(defs.OM_CNT_SPT_ANSWERS)
            top.bench.check(counted == spt, f"short-prefix counter {counted}, {spt} results with a short-prefix "
                                            "route and status hit or empty group")
        return got


def bin_of(fib, vrf, family, address):
    width = fib.shape.width[family]
    return fib.bins.get(hash_key(vrf, family, address >> (FAMILY_WIDTH[family] - width)))


def answered_by_spt(fib, versions, vrf, family, address):
    answer = versions.answer(vrf, family, address, versions.latest)
    return bin_of(fib, vrf, family, address) is None and answer[0] == HIT and answer[1] > 0


async def read_geometry(top):
    """GROUP_BITS and SLOT_BITS from ECMP_GEOMETRY."""
    value = await top.csr.read(defs.OM_REG_ECMP_GEOMETRY)
    return value & 0xF, value >> 4 & 0xF, value


async def set_window(top, base, enabled=True):
    await top.csr.write(defs.OM_REG_ECMP_WINDOW, window_value(base, enabled))


async def set_seed(top, seed):
    await top.csr.write(defs.OM_REG_ECMP_SEED, seed)


async def error_entries(top, limit=64):
    """Error log entries and the overflow count."""
    entries = await top.error_log(limit)
    overflow = (await top.csr.read(defs.OM_REG_ERRLOG_STATUS)) >> 16 & 0xFF
    return entries, overflow


def syndrome(bits):
    value = 0
    for bit in bits:
        value ^= COLUMNS[bit]
    return value


# the two tables' RAMs

class EcmpBackdoor:
    """The group and member RAMs, found under the om_ecmp instance by the stored codeword of a known entry."""

    def __init__(self, dut, log):
        self.log = log
        self.arrays = []
        # the instance name seen in the hierarchy first, then a search of the top level by module name, which asks
        # the simulator for a handle of everything there
        unit = getattr(dut, "u_ecmp", None)
        if unit is None or getattr(unit, "_def_name", "") != "om_ecmp":
            unit = None
            for child in dut:
                if isinstance(child, HierarchyObject) and getattr(child, "_def_name", "") == "om_ecmp":
                    unit = child
                    break
        if unit is None:
            raise AssertionError("no instance of om_ecmp below the top level")
        self._walk(unit, f"{dut._name}.{unit._name}")
        self.found = {}

    def _walk(self, handle, path):
        for child in handle:
            if isinstance(child, (HierarchyObject, HierarchyArrayObject)):
                name = f"{path}.{child._name}"
                if getattr(child, "_def_name", "") in ("om_ram_sp", "om_ram_dp"):
                    self.arrays.append((name, child.mem))
                else:
                    self._walk(child, name)

    @staticmethod
    def _read(array, address):
        return array[address].value.to_unsigned()

    def learn(self, table, address, data):
        """The array that holds the codeword of data at address; table is "group" or "member"."""
        code = encode(data)
        matches = [(name, array) for name, array in self.arrays
                   if address < len(array) and self._read(array, address) == code]
        if len(matches) != 1:
            raise AssertionError(f"{table} address {address}: the codeword of {data:#x} is in "
                                 f"{[name for name, _ in matches]} of {[name for name, _ in self.arrays]}")
        self.found[table] = matches[0][1]
        self.log.info(f"{table} table RAM is {matches[0][0]} ({len(matches[0][1])} words)")
        return matches[0][1]

    def flip(self, table, address, data, bits):
        array = self.found[table]
        stored = self._read(array, address)
        if stored != encode(data):
            raise AssertionError(f"{table} address {address} holds {stored:#x}, not the codeword of {data:#x}")
        for bit in bits:
            stored ^= 1 << bit
        array[address].value = stored
        return stored

    def stored(self, table, address):
        return self._read(self.found[table], address)

    def intact(self, table, address, data):
        return self.stored(table, address) == encode(data)


# bring-up and planned keys

async def bring_up(top, routes, int_enable=0, bubble=None):
    """Reset, the route table through the ring, and empty ECMP tables of the build's geometry."""
    await top.start()
    group_bits, slot_bits, value = await read_geometry(top)
    expected = (defs.OM_SIM_GROUP_BITS, defs.OM_SIM_SLOT_BITS)
    top.bench.check((group_bits, slot_bits) == expected,
                    f"ECMP_GEOMETRY {value:#x}, expected GROUP_BITS {expected[0]} and SLOT_BITS {expected[1]}")
    fib = Fib(routes, top.geometry, seed=top.seed)
    await top.configure(shape=(fib.shape.width[0], fib.shape.width[1]), bubble=bubble, int_enable=int_enable)
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    await top.load(fib, routes)
    return fib, Tables(group_bits, slot_bits)


async def load_tables(top, tables, limit=60_000):
    """The tables through the ring: posted member words, committed group entries, a fence."""
    entries = await top.ring.post(table_commands(top, tables))
    await top.ring.wait_done(entries[-1], limit)


def route_keys(top, item, rng, count):
    """Addresses inside a route whose brute-force answer is that route."""
    latest = top.versions.latest
    keys = []
    for _ in range(100 * count + 100):
        key = keys_in(item, rng, 1)[0]
        if top.versions.answer(*key, latest) == (HIT, item.length, item.result):
            keys.append(key)
            if len(keys) == count:
                return keys
    raise AssertionError(f"too few keys answered by {item}")


class Keys:
    """Planned keys of one phase."""

    def __init__(self, top, check, fib, rng):
        self.top = top
        self.check = check
        self.fib = fib
        self.rng = rng
        self.lookups = []

    def add(self, key, flow_hash, what="", answer=None, board=None):
        latest = self.top.versions.latest
        answer = answer or self.top.versions.answer(*key, latest)
        lookup = make_lookup(*key, flow_hash, expect=board)
        self.check.plan(lookup, answer, spt=answered_by_spt(self.fib, self.top.versions, *key), what=what)
        self.lookups.append(lookup)
        return lookup

    def slots(self, item, base, size, seed, offsets, what):
        """Keys of a route to a group, with flow hashes that the seed mixes into the first and last value of
        each given slot offset."""
        keys = route_keys(self.top, item, self.rng, 2 * len(offsets))
        for number, offset in enumerate(offsets):
            for end, mixed in enumerate(mixed_range(size, offset)):
                key = keys[2 * number + end]
                self.add(key, unmix(mixed, seed), f"{what} slot {base + offset}")

    def random(self, item, count, what):
        for key in route_keys(self.top, item, self.rng, count):
            self.add(key, self.rng.getrandbits(16), what)

    async def run(self, rate=1.0):
        self.rng.shuffle(self.lookups)
        self.top.keys.rate = rate
        self.top.keys.offer(self.lookups)
        count = len(self.lookups)
        self.lookups = []
        await self.top.drain(limit=20 * count + 5000)
        return count


class Traffic:
    """Endless planned keys for background lookups: a route drawn from the given ones, one of its keys and a random
    flow hash; with urpf_share, that share of the keys asks for uRPF, with a source drawn the same way from the
    routes of the key's VRF and family."""

    def __init__(self, top, check, fib, rng, items, keys_per_route=64, urpf_share=0.0, sources=None):
        self.top = top
        self.check = check
        self.rng = rng
        self.urpf_share = urpf_share
        self.pools = []
        self.families = {}
        made = {}
        for item in list(items) + list(sources or ()):
            if item.ident not in made:
                made[item.ident] = [(key, answered_by_spt(fib, top.versions, *key))
                                    for key in route_keys(top, item, rng, keys_per_route)]
        for item in items:
            self.pools.append((item, made[item.ident]))
        for item in sources or items:
            self.families.setdefault((item.vrf, item.family), []).append((item, made[item.ident]))
        self.made = 0

    def lookup(self):
        rng = self.rng
        item, pool = self.pools[rng.randrange(len(self.pools))]
        key, spt = pool[rng.randrange(len(pool))]
        self.made += 1
        if self.urpf_share and rng.random() < self.urpf_share:
            choices = self.families[key[:2]]
            source_item, source_pool = choices[rng.randrange(len(choices))]
            source = source_pool[rng.randrange(len(source_pool))][0][2]
            lookup = make_lookup(*key, rng.getrandbits(16), source=source, allow_default=rng.random() < 0.5)
            return self.check.plan(lookup, (HIT, item.length, item.result), spt=spt,
                                   source_answer=(HIT, source_item.length, source_item.result),
                                   what=f"route {item.result:#x} source route {source_item.result:#x}")
        lookup = make_lookup(*key, rng.getrandbits(16))
        return self.check.plan(lookup, (HIT, item.length, item.result), spt=spt, what=f"route {item.result:#x}")
