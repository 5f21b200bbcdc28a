"""Software side of the command and completion rings.

Commands are written into host memory and announced through CMD_PROD. Every commit that a posted command carries
gets a place in one list, in ring order, with the route-set versions that the table may answer with once that
many commits are in force. A lookup's window in that list runs from the commits before the last fence whose
completion was written before the key transferred, to the commits of the commands that had been fetched whole by
then. A fence does not hold back the commands after it, so a fence whose completion is outstanding does not bound
the window; a command that fails is never executed, and neither are those after it until a restart.
"""

from collections import deque

from model.omodel import commands as cmd

from . import defs
from .bench import TRACE
from .hostmem import BEAT_BYTES

RECORD_BYTES = 32
FETCH_SLVERR = 11
FETCH_DECERR = 12


def bits(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def commits_of(beats):
    opcode = bits(beats[0], 7, 0)
    if opcode == cmd.OP_NODE:
        count = bits(beats[0], 11, 8)
        if not 1 <= count <= 8:
            return 0
        return sum(bits(beats[0], 24 + 29 * k + 28, 24 + 29 * k + 28) for k in range(count))
    if opcode in (cmd.OP_RECORD, cmd.OP_ENTRY, cmd.OP_REASSIGN, cmd.OP_FLIP, cmd.OP_GROUP):
        return 1
    if opcode == cmd.OP_MEMBER:
        return bits(beats[0], 8, 8)
    if opcode == cmd.OP_ACL_ROOT:
        return 1
    if opcode in (cmd.OP_ACL_WORDS, cmd.OP_RULE_ROWS):
        return bits(beats[0], 8, 8)
    return 0


class Entry:
    __slots__ = ("command", "index", "first_commit", "commits", "beats", "fetched", "fetched_edge", "expect",
                 "cookie", "done", "done_edge", "record", "passed", "first_beat_error")

    def __init__(self, command, index, first_commit, commits):
        self.command = command
        self.index = index
        self.first_commit = first_commit
        self.commits = commits
        self.beats = len(command.beats)
        self.fetched = set()
        self.fetched_edge = None
        self.expect = getattr(command, "expect", 0)
        self.cookie = bits(command.beats[0], 127, 64) if command.opcode == cmd.OP_FENCE else None
        self.done = False
        self.done_edge = None
        self.record = None
        self.passed = False
        self.first_beat_error = False

    def describe(self):
        note = f" ({self.command.note})" if self.command.note else ""
        return f"opcode {self.command.opcode:#04x} at ring index {self.index}{note}"


class Completion:
    __slots__ = ("cookie", "index", "code", "opcode", "phase", "edge", "slot")

    def __init__(self, value, edge, slot):
        self.cookie = bits(value, 63, 0)
        self.index = bits(value, 95, 64)
        self.code = bits(value, 103, 96)
        self.opcode = bits(value, 111, 104)
        self.phase = bits(value, 128, 128)
        self.edge = edge
        self.slot = slot


class Ring:
    def __init__(self, bench, csr, host, cmd_base=0x0000_0012_3456_7000, cmd_size=12,
                 cpl_base=0x0000_0000_89AB_CDE0, cpl_size=2):
        self.bench = bench
        self.csr = csr
        self.host = host
        self.cmd_base = cmd_base
        self.cmd_size = cmd_size
        self.cpl_base = cpl_base
        self.cpl_size = cpl_size
        self.entries = []
        self.slots = {}
        self.rung = set()
        self.states = [(0, 0)]
        self.opaque = []
        self.pointer = 0
        self.jhi = 0
        self.jlo = 0
        self.prod = 0
        self.prod_written = 0
        self.cons = 0
        self.waiting = deque()
        self.completions = []
        self.failed_writes = []
        self.cpl_index = 0
        self.cpl_phase = 1
        self.cpl_cons = 0
        self.cpl_cons_written = 0
        self.cpl_lag = (0, 10)
        self.halted = None
        self.doorbell_every = 48
        self.unrung = 0
        self.writer = None
        self.seen_versions = set()
        host.read_hooks.append(self._beat_read)
        host.write_hooks.append(self._written)
        host.read_region = self._read_region
        host.write_region = self._write_region

    @property
    def cmd_beats(self):
        return 1 << self.cmd_size

    @property
    def cpl_records(self):
        return 1 << self.cpl_size

    # setup

    async def configure(self):
        csr = self.csr
        await csr.write(defs.OM_REG_CMD_BASE_LO, self.cmd_base & 0xFFFF_FFFF)
        await csr.write(defs.OM_REG_CMD_BASE_HI, self.cmd_base >> 32)
        await csr.write(defs.OM_REG_CMD_SIZE, self.cmd_size)
        await csr.write(defs.OM_REG_CPL_BASE_LO, self.cpl_base & 0xFFFF_FFFF)
        await csr.write(defs.OM_REG_CPL_BASE_HI, self.cpl_base >> 32)
        await csr.write(defs.OM_REG_CPL_SIZE, self.cpl_size)

    def start_writer(self):
        import cocotb
        self.writer = cocotb.start_soon(self._cpl_writer())

    async def _cpl_writer(self):
        bench = self.bench
        while True:
            await bench.until(lambda: self.cpl_cons != self.cpl_cons_written, 1 << 40, "a completion")
            lag = bench.rng.randint(*self.cpl_lag)
            if lag:
                await bench.cycles(lag)
            value = self.cpl_cons
            self.cpl_cons_written = value
            await self.csr.write(defs.OM_REG_CPL_CONS, value)

    def clear_completions(self):
        """Software view after a ring reset: CPL_PROD 0, phase 1, and a zeroed completion ring."""
        for slot in range(self.cpl_records):
            self.host.write_beat(self.cpl_base + RECORD_BYTES * slot, 0)
        self.cpl_index = 0
        self.cpl_phase = 1
        self.cpl_cons = 0
        self.cpl_cons_written = 0

    # posting

    def space(self):
        return self.cmd_beats - 1 - ((self.prod - self.cons) % self.cmd_beats)

    def _states_for(self, commands, opaque, replay=False):
        """Versions allowed after each commit of commands posted together. A command may give each of its
        commits a version of its own (versions); otherwise they share the command's version."""
        versions = []
        for command in commands:
            count = self._commit_count(command)
            own = getattr(command, "versions", None)
            versions.append(list(own) if own and len(own) == count else [command.version] * count)
        flat = [version for group in versions for version in group]
        last = {version: position for position, version in enumerate(flat)}
        states = []
        for position, version in enumerate(flat):
            if opaque:
                state = (version, version) if position == len(flat) - 1 else None
            elif (version in self.seen_versions and not replay) or last[version] == position:
                state = (version, version)
            else:
                state = (version - 1, version)
            states.append(state)
        self.seen_versions.update(flat)
        return states

    @staticmethod
    def _commit_count(command):
        if getattr(command, "expect", 0):
            return 0
        return commits_of(command.beats)

    async def post(self, commands, opaque=False, replay=False):
        """Write commands into the ring and ring the doorbell; returns their entries. A replay posts again
        commands whose first posting may have been cut short by a ring reset."""
        states = self._states_for(commands, opaque, replay)
        position = 0
        entries = []
        for command in commands:
            count = len(command.beats)
            if count >= self.cmd_beats:
                self.bench.fail(f"a command of {count} beats does not fit a ring of {self.cmd_beats}")
            attempts = 0
            while self.space() < count:
                if self.unrung:
                    await self.doorbell()
                self.cons = await self.csr.read(defs.OM_REG_CMD_CONS)
                if self.space() < count:
                    attempts += 1
                    if attempts > 2000:
                        self.bench.fail("the command ring never drained")
                    await self.bench.cycles(16)
            commits = self._commit_count(command)
            entry = Entry(command, self.prod, len(self.states) - 1, commits)
            for number, beat in enumerate(command.beats):
                slot = (self.prod + number) % self.cmd_beats
                self.host.write_beat(self.cmd_base + BEAT_BYTES * slot, beat)
                self.slots[slot] = (entry, number)
                self.rung.discard(slot)
            for _ in range(commits):
                state = states[position]
                position += 1
                if state is None:
                    index = len(self.states)
                    if self.opaque and self.opaque[-1][1] == index - 1:
                        self.opaque[-1][1] = index
                    else:
                        self.opaque.append([index, index])
                self.states.append(state)
            self.prod = (self.prod + count) % self.cmd_beats
            self.unrung += count
            self.entries.append(entry)
            entries.append(entry)
            if TRACE:
                self.bench.log.info(f"post {entry.describe()} version {command.version} commits {commits} from "
                                    f"{entry.first_commit}, {count} beats")
            if command.opcode == cmd.OP_FENCE or entry.expect:
                self.waiting.append(entry)
            if self.unrung >= self.doorbell_every:
                await self.doorbell()
        await self.doorbell()
        return entries

    async def doorbell(self):
        slot = (self.prod - self.unrung) % self.cmd_beats
        for _ in range(self.unrung):
            self.rung.add(slot)
            slot = (slot + 1) % self.cmd_beats
        self.unrung = 0
        self.prod_written = self.prod
        self.csr.start_write(defs.OM_REG_CMD_PROD, self.prod)

    @property
    def high(self):
        """Commits that a key transferring now may see: those of commands fetched whole, and none from a failing
        command on, since the ring halts there."""
        for entry in self.waiting:
            if entry.expect:
                return min(self.jhi, entry.first_commit)
        return self.jhi

    async def run_batches(self, batches, limit=200_000, opaque=False):
        """Post each batch after the completion of the fence of the one before."""
        for batch in batches:
            entries = await self.post(batch.commands, opaque=opaque)
            await self.wait_done(entries[-1], limit)

    async def run_together(self, batches, limit=200_000):
        """Post every batch at once. The batches must not reuse what an earlier one of them frees, since the
        commands after a fence run while its token drains."""
        entries = await self.post([command for batch in batches for command in batch.commands])
        await self.wait_done(entries[-1], limit)

    async def run_pipelined(self, batches, lag, limit=200_000):
        """Post each batch once the fence lag + 1 batches before it has completed, for a planner whose frees
        become usable lag batches after their fence."""
        fences = []
        for number, batch in enumerate(batches):
            if number > lag:
                await self.wait_done(fences[number - lag - 1], limit)
            entries = await self.post(batch.commands)
            fences.append(entries[-1])
        if fences:
            await self.wait_done(fences[-1], limit)

    async def rewrite(self, entry, command):
        """Software writes a command again over a halted one at the same ring index, for a restart at it."""
        if self.prod != (entry.index + entry.beats) % self.cmd_beats or self.unrung:
            self.bench.fail(f"{entry.describe()} is not the last command posted")
        if len(command.beats) != entry.beats:
            self.bench.fail(f"a rewrite of {entry.describe()} must keep its {entry.beats} beats")
        self.prod = entry.index
        self.cons = entry.index
        entries = await self.post([command], replay=True)
        return entries[0]

    async def wait_done(self, entry, limit=200_000):
        await self.bench.until(lambda: entry.done, limit, f"the completion of {entry.describe()}")

    def restart_software(self, cmd_base=None, cmd_size=None, cpl_base=None, cpl_size=None):
        """Software state after a ring reset or a hard reset: empty rings from index 0, phase 1."""
        self.abandon()
        if cmd_base is not None:
            self.cmd_base, self.cmd_size, self.cpl_base, self.cpl_size = cmd_base, cmd_size, cpl_base, cpl_size
        self.prod = self.cons = 0
        self.unrung = 0
        self.rung.clear()
        self.slots.clear()
        self.halted = None
        self.clear_completions()

    def table_reset(self, version):
        """A hard reset clears the table, so every lookup after it starts from version."""
        self.abandon()
        self.states.append((version, version))
        self.jlo = self.jhi = len(self.states) - 1

    def abandon(self):
        """Commands that will never be fetched whole any more (a halt or a ring reset) stop holding the window."""
        for entry in self.entries[self.pointer:]:
            if entry.fetched_edge is None:
                entry.passed = True
        self._advance()
        self.waiting.clear()

    # host memory hooks

    def _read_region(self, address, beats):
        end = self.cmd_base + BEAT_BYTES * self.cmd_beats
        if not self.cmd_base <= address < end:
            return "outside the command ring"
        if address + BEAT_BYTES * beats > end:
            return "runs past the end of the command ring"
        first = (address - self.cmd_base) // BEAT_BYTES
        for slot in range(first, first + beats):
            if slot not in self.rung:
                return f"ring index {slot} was never announced through CMD_PROD"
        return None

    def _write_region(self, address, beats, edge):
        end = self.cpl_base + RECORD_BYTES * self.cpl_records
        if not self.cpl_base <= address < end or address + BEAT_BYTES * beats > end:
            return "outside the completion ring"
        slot = (address - self.cpl_base) // RECORD_BYTES
        if (slot + 1) % self.cpl_records == self.cpl_cons_written % self.cpl_records:
            return f"completion slot {slot} written while the ring is full (CPL_CONS {self.cpl_cons_written})"
        return None

    def _beat_read(self, address, edge, response):
        slot = (address - self.cmd_base) // BEAT_BYTES
        found = self.slots.get(slot)
        if found is None:
            return
        entry, number = found
        entry.fetched.add(number)
        if number == 0 and response:
            entry.first_beat_error = True
        if entry.fetched_edge is None and len(entry.fetched) == entry.beats:
            entry.fetched_edge = edge
            self._advance()
            if TRACE:
                self.bench.log.info(f"edge {edge}: fetched {entry.describe()}, jhi {self.jhi}")

    def _advance(self):
        entries = self.entries
        while self.pointer < len(entries) and (entries[self.pointer].fetched_edge is not None
                                               or entries[self.pointer].passed):
            self.pointer += 1
        if self.pointer < len(entries):
            self.jhi = entries[self.pointer].first_commit
        else:
            self.jhi = len(self.states) - 1

    def _written(self, address, value, strobe, edge):
        if not self.cpl_base <= address < self.cpl_base + RECORD_BYTES * self.cpl_records:
            self.bench.fail(f"host memory write at {address:#x} outside the completion ring")
        slot = (address - self.cpl_base) // RECORD_BYTES
        bench = self.bench
        # rings that share host memory: a record over a beat not yet fetched corrupts that command
        if self.cmd_base <= address < self.cmd_base + BEAT_BYTES * self.cmd_beats:
            found = self.slots.get((address - self.cmd_base) // BEAT_BYTES)
            if found is not None and found[1] not in found[0].fetched:
                bench.fail(f"completion slot {slot} written over beat {found[1]} of {found[0].describe()} before it "
                           "was fetched: the completion ring overlaps the command ring")
        record = Completion(value, edge, slot)
        if self.host.write_errors.get(address):
            # an error response keeps the completion pending, and a restart writes it again to the same slot
            self.failed_writes.append(record)
            return
        if slot != self.cpl_index:
            bench.fail(f"completion written to slot {slot}, expected slot {self.cpl_index}")
        if record.phase != self.cpl_phase:
            bench.fail(f"completion in slot {slot} has phase {record.phase}, expected {self.cpl_phase}")
        if bits(value, 127, 112) or value >> 129:
            bench.error(f"completion in slot {slot} has nonzero reserved bits: {value:064x}")
        self.cpl_index = (slot + 1) % self.cpl_records
        if self.cpl_index == 0:
            self.cpl_phase ^= 1
        self.cpl_cons = self.cpl_index
        self.completions.append(record)

        if not self.waiting:
            bench.fail(f"completion code {record.code} opcode {record.opcode:#04x} index {record.index} "
                       "when none was expected")
        entry = self.waiting[0]
        # a command whose first beat came back with an error response is reported with opcode 0
        opcode = 0 if entry.expect in (FETCH_SLVERR, FETCH_DECERR) and entry.first_beat_error else entry.command.opcode
        expected = (entry.cookie if entry.expect == 0 else 0, entry.index, entry.expect, opcode)
        got = (record.cookie, record.index, record.code, record.opcode)
        if got != expected and entry.expect and record.code and got[1::2] == expected[1::2] and not record.cookie:
            bench.error(f"error completion code {record.code} for {entry.describe()}, expected code {entry.expect}")
        elif got != expected:
            bench.fail(f"completion (cookie {got[0]:#x}, index {got[1]}, code {got[2]}, opcode {got[3]:#04x}) "
                       f"for {entry.describe()}, expected (cookie {expected[0]:#x}, index {expected[1]}, "
                       f"code {expected[2]}, opcode {expected[3]:#04x})")
        self.waiting.popleft()
        entry.done = True
        entry.done_edge = edge
        entry.record = record
        self.jlo = max(self.jlo, entry.first_commit)
        if entry.command.opcode == cmd.OP_FENCE:
            self.cons = (entry.index + 1) % self.cmd_beats
        if entry.expect:
            self.halted = entry
            self.host.reads_forbidden = "the ring is halted"
            if self.host.bursts:
                bench.error(f"error completion for {entry.describe()} written with {len(self.host.bursts)} "
                            "read bursts outstanding")
            self.abandon()
