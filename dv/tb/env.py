"""The top-level environment: om_top with its streams, register port, host memory, rings and scoreboard."""

import os

from model.omodel import commands as cmd
from model.omodel import ecmp, image
from model.omodel.shape import GEOMETRIES, Geometry
from model.omodel.updates import initial_load

from . import defs
from .acl import GEOMETRIES as ACL_GEOMETRIES
from .acl import RAM_ROOT, AclKeyDriver, AclRamGeometry, AclSoftware
from .axil import OKAY, AxiLiteMaster
from .backdoor import Backdoor
from .bench import Bench, IrqMonitor, ResetMonitor
from .hostmem import READ_BURSTS_MAX, HostMemory
from .ring import Ring
from .scoreboard import Scoreboard, Versions, expected_ecmp_geometry
from .stream import IntakeMonitor, Lookup, ResultSink

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
LATENCY_MAX = 56
SWEEP_LIMIT = 8192
LOOKUP_EN = 1 << defs.OM_CTRL_LOOKUP_EN
RING_EN = 1 << defs.OM_CTRL_RING_EN
RING_RESET = 1 << defs.OM_CTRL_RING_RESET
RING_RESTART = 1 << defs.OM_CTRL_RING_RESTART


def expected_geometry():
    return GEOMETRIES[os.environ.get("OM_GEOMETRY", "sim")]


def expected_acl_geometry():
    """The ACL RAM sizes that a row names with OM_ACL_GEOMETRY, or None where the test takes those of the build."""
    name = os.environ.get("OM_ACL_GEOMETRY")
    return ACL_GEOMETRIES[name] if name else None


class Top:
    def __init__(self, dut, name, seed_offset=0, cmd_size=12, cpl_size=2):
        self.name = name
        self.seed = SEED * 1000 + seed_offset
        bench = self.bench = Bench(dut, self.seed, name)
        self.rng = bench.rng
        self.log = bench.log
        self.versions = Versions()
        self.keys = AclKeyDriver(bench)
        self.csr = AxiLiteMaster(bench)
        self.host = HostMemory(bench)
        self.ring = Ring(bench, self.csr, self.host, cmd_size=cmd_size, cpl_size=cpl_size)
        self.scoreboard = Scoreboard(bench, self.versions, self.ring, label=name)
        self.sink = ResultSink(bench, self.scoreboard.result)
        self.irq = IrqMonitor(bench)
        self.intake = IntakeMonitor(bench, self.keys, self.sink)
        self.keys.listeners.append(self.scoreboard.key_sent)
        self.keys.listeners.append(self.sink.key_sent)
        for component in (self.intake, self.keys, self.sink, self.csr, self.host, self.irq, ResetMonitor(bench)):
            bench.add(component)
        self.geometry = None
        self.ecmp_geometry = None
        self.acl_geometry = None
        self.acl = AclSoftware(self.versions.acls, expected_acl_geometry() or ACL_GEOMETRIES["full"], self.rng)
        self.latency = None
        self.ctrl = 0
        self.halt_delays = []

    # bring-up

    async def start(self, reset_cycles=None):
        self.bench.start()
        await self.bench.reset(reset_cycles or self.rng.randint(3, 8))
        await self.wait_init()
        await self.check_identity()

    async def wait_init(self):
        start = self.bench.edge
        while True:
            status = await self.csr.read(defs.OM_REG_STATUS)
            if status >> defs.OM_STATUS_INIT_DONE & 1:
                break
            if self.bench.edge - start > SWEEP_LIMIT + 200:
                self.bench.fail(f"STATUS.INIT_DONE still 0 {self.bench.edge - start} cycles after reset")
            await self.bench.cycles(16)
        self.sweep_cycles = self.bench.edge - start

    async def check_identity(self):
        bench = self.bench
        ident = await self.csr.read(defs.OM_REG_ID)
        version = await self.csr.read(defs.OM_REG_VERSION)
        geometry = await self.read_latency()
        bench.check(ident == defs.OM_ID_VALUE, f"ID {ident:#010x}")
        bench.check(version == defs.OM_VERSION_VALUE, f"VERSION {version:#010x}")
        fields = {"levels": geometry & 0xF, "engines": geometry >> 12 & 0xF, "latency": geometry >> 24}
        bench.check(fields == {"levels": defs.OM_LEVELS, "engines": defs.OM_ENGINES, "latency": defs.OM_LATENCY},
                    f"GEOMETRY {geometry:#010x}")
        self.geometry = Geometry(geometry >> 4 & 0xF, geometry >> 8 & 0xF, geometry >> 16 & 0xF,
                                 geometry >> 20 & 0xF)
        if self.geometry != expected_geometry():
            bench.fail(f"GEOMETRY {geometry:#010x} gives {self.geometry}, the test expects {expected_geometry()}")
        tables = await self.csr.read(defs.OM_REG_ECMP_GEOMETRY)
        self.ecmp_geometry = ecmp.EcmpGeometry(tables & 0xF, tables >> 4 & 0xF)
        if self.ecmp_geometry != expected_ecmp_geometry() or tables >> 8:
            bench.fail(f"ECMP_GEOMETRY {tables:#010x} gives {self.ecmp_geometry}, the test expects "
                       f"{expected_ecmp_geometry()}")
        self.scoreboard.group_bits = self.ecmp_geometry.group_bits
        acl = await self.csr.read(defs.OM_REG_ACL_GEOMETRY)
        fields = (acl & 0xF, acl >> 8 & 0xFF, acl >> 20)
        geometry = AclRamGeometry(acl >> 4 & 0xF, acl >> 16 & 0xF)
        wanted = expected_acl_geometry()
        if fields != (8, 16, 0) or (wanted is not None and geometry != wanted):
            bench.fail(f"ACL_GEOMETRY {acl:#010x}, the test expects 8 levels and 16 banks"
                       + (f" of 2^{wanted.word_bits} words and 2^{wanted.row_bits} rows" if wanted else ""))
        self.acl_geometry = geometry
        if self.acl.geometry != geometry:
            self.acl = AclSoftware(self.versions.acls, geometry, self.rng)
        self.scoreboard.cover.set_acl_geometry(geometry)

    async def read_latency(self):
        """GEOMETRY, whose bits 31:24 give the latency that every result of the test is then checked against."""
        bench = self.bench
        access = self.csr.start_read(defs.OM_REG_GEOMETRY)
        await access.event.wait()
        if not access.done or access.response != OKAY:
            bench.fail(f"GEOMETRY could not be read (response {access.response})")
        latency = access.data >> 24
        if not 0 < latency <= LATENCY_MAX:
            bench.fail(f"GEOMETRY {access.data:#010x} gives a latency of {latency} cycles, outside "
                       f"1 to {LATENCY_MAX}")
        self.latency = latency
        self.sink.latency = latency
        return access.data

    async def configure(self, shape=None, bubble=None, int_enable=0, scrub=0):
        csr = self.csr
        await self.ring.configure()
        if shape is not None:
            value = shape[0] | (shape[1] << 8)
            await csr.write(defs.OM_REG_SHAPE, value)
        if bubble is not None:
            await csr.write(defs.OM_REG_BUBBLE, bubble)
        if int_enable:
            await csr.write(defs.OM_REG_INT_ENABLE, int_enable)
        if scrub:
            await csr.write(defs.OM_REG_SCRUB, scrub)
        self.ring.start_writer()

    async def set_ctrl(self, value):
        self.ctrl = value
        await self.csr.write(defs.OM_REG_CTRL, value)

    # tables

    async def load(self, fib, routes, limit=400_000, backdoor=False):
        """Load a table built by the builder through the command ring; lookups during the load go unchecked.
        With backdoor, one node-word command goes through the ring and the other node words are written
        straight into the tile RAMs, in the layout that the first one shows. The ECMP groups of fib.ecmp, when
        it has them, are loaded in the same version."""
        if fib.ecmp is not None:
            version = self.versions.load(routes, fib.ecmp.entries(), fib.ecmp.words)
            fib.ecmp.versions = self.versions
            fib.ecmp.version = version
        else:
            version = self.versions.load(routes)
        batches = initial_load(fib, cookie=self.rng.getrandbits(64))
        for batch in batches:
            for command in batch.commands:
                command.version = version
        start = self.bench.edge
        stored = first_beats = 0
        if backdoor:
            stored, first_beats = await self.load_words(fib, version, limit)
            batches = [cmd.Batch(commands=[command for batch in batches for command in batch.commands
                                           if command.opcode != cmd.OP_NODE])]
        await self.ring.run_batches(batches, limit=limit, opaque=True)
        self.load_cycles = self.bench.edge - start
        beats = first_beats + sum(len(command.beats) for batch in batches for command in batch.commands)
        through = f", {stored} node words by the backdoor" if backdoor else ""
        self.bench.notes.append(f"{self.name}: table loaded, {beats} beats in {self.load_cycles} cycles{through}")
        return version

    async def load_words(self, fib, version, limit):
        """Every node word of fib by the backdoor but one command's worth; returns the number stored and the
        beats that went through the ring."""
        bench = self.bench
        words = {}
        for (level, target), data in fib.words.items():
            tile, word = image.pointer_fields(target)
            words[(level, tile, word)] = data
        if not words:
            return 0, 0

        # The first command goes through the ring, so that the layout of the stored codewords is learnt from
        # the RTL. No record points at its words yet, so no lookup can see them.
        targets = cmd.node_targets(words)[0]
        first = [cmd.node_write(targets, version=version, note="node words"),
                 cmd.fence(self.rng.getrandbits(64), version=version, note="first node words")]
        await self.ring.run_batches([cmd.Batch(commands=first)], limit=limit, opaque=True)
        backdoor = Backdoor(bench.dut, self.log)
        level, tile, word, data, _ = targets[0]
        await bench.until(lambda: backdoor.learn_word(level, tile, word, data[0]), 1000,
                          "the first node word of the load in its tile RAM")
        for level, tile, word, data, _ in targets:
            for step in range(len(data)):
                del words[(level, tile, word + step)]

        await bench.writable()
        backdoor.write_words(words)
        self.scoreboard.cover.store_words(words, bench.edge)
        return len(words), sum(len(command.beats) for command in first)

    # ring halts

    async def expect_halt(self, entry, code, what, limit=20_000):
        """Wait for the error completion of entry and check the halt state that it leaves."""
        bench = self.bench
        csr = self.csr
        await self.ring.wait_done(entry, limit)
        await bench.until(lambda: self.host.outstanding() == 0, 300, "the write response of the error completion")
        written = entry.done_edge
        while not (await self.status()) >> defs.OM_STATUS_RING_HALTED & 1:
            if bench.edge - written > 200:
                bench.error(f"{what}: STATUS.RING_HALTED still 0 200 cycles after the error completion")
                break
        self.halt_delays.append(bench.edge - written)
        halt_info = await csr.read(defs.OM_REG_HALT_INFO)
        cons = await csr.read(defs.OM_REG_CMD_CONS)
        causes = await csr.read(defs.OM_REG_INT_STATUS)
        opcode = entry.record.opcode
        code = entry.record.code
        bench.check(halt_info & 0xFFFF == code | (opcode << 8),
                    f"{what}: HALT_INFO {halt_info:#06x}, the error completion gave code {code} opcode {opcode:#04x}")
        bench.check(cons == entry.index, f"{what}: CMD_CONS {cons} at the halt, expected {entry.index}")
        bench.check(causes >> defs.OM_INT_RING_HALT & 1, f"{what}: INT_STATUS {causes:#x} without RING_HALT")

    async def restart(self, skip, what):
        """Clear the halt cause, move CMD_CONS past the failed command and restart the ring."""
        bench = self.bench
        csr = self.csr
        bench.check((await self.status()) >> defs.OM_STATUS_RING_HALTED & 1,
                    f"{what}: restarting with STATUS.RING_HALTED 0")
        await csr.write(defs.OM_REG_INT_STATUS, 1 << defs.OM_INT_RING_HALT)
        await csr.write(defs.OM_REG_CMD_CONS, skip)
        moved = bench.edge
        self.ring.cons = skip
        self.host.reads_forbidden = None
        for attempt in range(3):
            await csr.write(defs.OM_REG_CTRL, (self.ctrl & (LOOKUP_EN | RING_EN)) | RING_RESTART)
            restarted = bench.edge
            while (await self.status()) >> defs.OM_STATUS_RING_HALTED & 1 and bench.edge - restarted < 100:
                pass
            if not (await self.status()) >> defs.OM_STATUS_RING_HALTED & 1:
                break
            bench.error(f"{what}: STATUS.RING_HALTED still 1 100 cycles after restart {attempt + 1}, whose CTRL "
                        f"write was answered {restarted - moved} cycles after that of CMD_CONS")
        self.ring.halted = None

    # lookups

    def lookups(self, keys, expect=None):
        """Lookups of (vrf, family, address) keys, or of (vrf, family, address, source, allow_default) keys with
        uRPF."""
        return [Lookup(*key[:3], expect, *key[3:]) for key in keys]

    async def quiesce(self, limit=100_000):
        """Stop offering keys and wait for every result; returns the key source to resume with."""
        source = self.keys.source
        self.keys.source = None
        await self.drain(limit)
        return source

    async def drain(self, limit=100_000):
        await self.bench.until(lambda: self.keys.idle() and not self.sink.pending, limit, "the last results")

    # registers

    async def counter(self, index):
        low = await self.csr.read(defs.OM_REG_COUNTER_BASE + 8 * index)
        high = await self.csr.read(defs.OM_REG_COUNTER_BASE + 8 * index + 4)
        return (high << 32) | low

    async def check_counters(self, second_slot=True):
        """The lookup, hit, miss and poison counters against the results the sink received, the uRPF counters
        against the verdicts received, and, unless second_slot is False (a test that does not know every cycle
        since reset), the second-slot counter against the cycles with a key waiting in a pair's second slot."""
        results = await self.counter(defs.OM_CNT_LOOKUPS)
        hits = await self.counter(defs.OM_CNT_HITS)
        misses = await self.counter(defs.OM_CNT_MISSES)
        poisoned = await self.counter(defs.OM_CNT_POISONED)
        statuses = self.scoreboard.statuses
        got = (results, hits, misses, poisoned)
        want = (self.sink.received, statuses[1], statuses[0], statuses[2])
        self.bench.check(got == want, f"counters lookups, hits, misses, poisoned {got}, results seen {want}")
        got = (await self.counter(defs.OM_CNT_ECMP_RESOLVED), await self.counter(defs.OM_CNT_ECMP_EMPTY))
        want = (self.scoreboard.resolved, statuses[3])
        self.bench.check(got == want, f"counters resolved, empty group {got}, results seen {want}")
        got = tuple([await self.counter(index) for index in (defs.OM_CNT_URPF_CHECKED, defs.OM_CNT_URPF_FAILS,
                                                            defs.OM_CNT_URPF_UNKNOWN)])
        want = self.scoreboard.urpf_counts
        self.bench.check(got == want, f"uRPF counters checked, fails, unknown {got}, results seen {want}")
        got = tuple([await self.counter(index) for index in (defs.OM_CNT_ACL_CLASSIFIED, defs.OM_CNT_ACL_MATCHES,
                                                            defs.OM_CNT_ACL_NO_MATCH, defs.OM_CNT_ACL_POISONED)])
        acl = self.scoreboard.acl_statuses
        want = (sum(acl[1:]), acl[1], acl[2], acl[3])
        self.bench.check(got == want, f"ACL counters classified, matches, no match, poisoned {got}, results seen "
                                      f"{want}")
        if second_slot:
            got = await self.counter(defs.OM_CNT_STALL_SECOND_SLOT)
            want = self.keys.second_slot_waits
            self.bench.check(got == want, f"second-slot counter {got}, {want} cycles with a key waiting in a "
                                          "pair's second slot")

    async def set_discard(self, low, high, order=None):
        """Write URPF_DISCARD_LO and HI (low first unless order is "high first"); the scoreboard takes each write
        at the edge that accepts it."""
        registers = [(defs.OM_REG_URPF_DISCARD_LO, low), (defs.OM_REG_URPF_DISCARD_HI, high)]
        if order == "high first":
            registers.reverse()
        for address, value in registers:
            await self.csr.write(address, value)

    async def status(self):
        return await self.csr.read(defs.OM_REG_STATUS)

    # ECMP

    async def set_ecmp_window(self, enabled=True, base=0):
        """Write ECMP_WINDOW; the scoreboard takes the write at the edge that accepts it and gives each key the
        value of its destination half's stage 49."""
        await self.csr.write(defs.OM_REG_ECMP_WINDOW, ecmp.Window(enabled, base).register)

    async def set_ecmp_seed(self, seed):
        """Write ECMP_SEED; each key is mixed with the value of the cycle after its transfer edge."""
        await self.csr.write(defs.OM_REG_ECMP_SEED, seed)

    def ecmp_planner(self, lag=0):
        """The software side of the group and member tables, making versions of this test's version list."""
        return ecmp.EcmpPlanner(self.ecmp_geometry or expected_ecmp_geometry(), self.rng, self.versions, lag=lag,
                                cookie=self.rng.getrandbits(48) << 16)

    def group_entry(self, number, base, size, note="group entry"):
        """A write-group-entry command that makes the next version."""
        entry = ecmp.group_entry(base, size)
        version = self.versions.commit([], groups={number: entry})
        return cmd.group_write(number, entry, version=version, note=note)

    def member_words(self, first, words, commit=False, note="member words"):
        """A write-member-words command. A committed word makes the next version; posted words go into the next
        version made through the version list, since they are written only where no version in force reads."""
        data = {first + offset: word for offset, word in enumerate(words)}
        if commit:
            version = self.versions.commit([], words=data)
        else:
            self.versions.post_words(data)
            version = self.versions.latest
        return cmd.member_write(first, list(words), commit=commit, version=version, note=note)

    async def error_log(self, limit=16):
        """Pop the error log: (RAM, address, kind, scrub, syndrome, codeword) of each entry. The RAM is the
        five-bit field; bits 3:0 must repeat it for the RAMs of earlier releases and read 15 from RAM 15 on."""
        entries = []
        for _ in range(limit):
            data1 = await self.csr.read(defs.OM_REG_ERRLOG_DATA1)
            if not data1 >> 31:
                break
            data0 = await self.csr.read(defs.OM_REG_ERRLOG_DATA0)
            ram = data1 >> defs.OM_ERRLOG_RAM_LSB & 0x1F
            old = data1 & 0xF
            # RAMs 13 and 14 are ACL RAMs below 15, for which the specification gives both readings
            allowed = {ram} if ram < RAM_ROOT else {15} if ram >= 15 else {ram, 15}
            self.bench.check(old in allowed, f"ERRLOG_DATA1 {data1:#010x}: bits 3:0 read {old} for RAM {ram}")
            self.bench.check(not data1 >> 13 & 0x3FFFF and not data1 >> 7 & 1 and not data0 >> 31,
                             f"error log entry {data0:#010x} {data1:#010x} has reserved bits set")
            entries.append((ram, data0 & 0xFFFFF, data1 >> 4 & 3, data1 >> 6 & 1, data0 >> 20 & 0xFF,
                            data0 >> 28 & 7))
            await self.csr.write(defs.OM_REG_ERRLOG_POP, 1)
        return entries

    def acl_cleared(self, version):
        """After a hard reset every root entry is empty from version on, and every ACL word and row is free."""
        self.versions.acls.clear(version)
        self.acl = AclSoftware(self.versions.acls, self.acl_geometry, self.rng)

    async def set_acl_enable(self, enabled=True):
        """Write ACL_CTRL; each key uses the value of the cycle after its transfer edge."""
        await self.csr.write(defs.OM_REG_ACL_CTRL, int(enabled) << defs.OM_ACL_CTRL_ENABLE)

    async def report_errors(self):
        """Log the error log when lookups went wrong, to help tell a table fault from a memory fault."""
        if not self.scoreboard.mismatches and not self.scoreboard.statuses[2]:
            return
        kinds = ("corrected", "uncorrectable", "format", "map fault")
        for ram, address, kind, scrub, syndrome, codeword in await self.error_log():
            self.log.info(f"error log: RAM {ram} address {address:#x} {kinds[kind]} "
                          f"{'scrub' if scrub else 'lookup'} syndrome {syndrome:#x} codeword {codeword}")

    def finish(self):
        self.bench.notes.append(f"{self.name}: {self.scoreboard.summary()}")
        self.bench.notes.append(f"{self.name}: {self.keys.sent} keys, {self.sink.received} results, "
                                f"{self.host.reads_accepted} read bursts (at most {self.host.max_bursts} "
                                f"in flight), {len(self.ring.completions)} completions, {self.bench.edge} cycles")
        if self.host.over_limit:
            self.bench.notes.append(f"{self.name}: {self.host.over_limit} read bursts issued with "
                              f"{READ_BURSTS_MAX} in flight")
        self.bench.finish()
