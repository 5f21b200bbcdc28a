"""When a commit group's token enters, as seen at the ports. Every key of a phase is answered by one entry (a VRF
default, a short-prefix entry or a route whose leaf word is committed in place), and every command of the phase
gives that entry a result of its own, so each answer names its version. Each command is a commit to the same RAM,
so it closes the group before it and has a token of its own. For two keys transferred one after the other, a newer
version for the second needs a cycle between them without a key that is not the second slot of a key with uRPF, one
such cycle per version."""

import cocotb

from model.omodel import commands as cmd

from tb import defs
from tb.env import Top
from tb.stream import Lookup
from tb.tables import IPV4, Planner, generate_table, keys_in, plan_fenced, route

from test_top_updates import bring_up

# (VRF, route) answering the keys of each kind; the leaf route shares its bin with three neighbours, so a change of
# its result rewrites its leaf word in place
KINDS = {
    "VRF default": (10, "0.0.0.0/0"),
    "short prefix": (11, "10.0.0.0/8"),
    "leaf": (12, "254.1.2.0/24"),
}
NEIGHBOURS = ["254.1.3.0/24", "254.1.4.0/24", "254.1.9.0/24"]
# (name, uRPF share, chance of a one-cycle gap after a key, no key offered in a second slot)
PATTERNS = [
    ("full rate", 0.0, 0.0, False),
    ("one-cycle gaps", 0.0, 0.3, False),
    ("uRPF at full rate", 1.0, 0.0, False),
    ("mix", 0.5, 0.25, True),
]
COMMITS = 24
SMALL_BUBBLES = (1, 2, 5)


class PortLog:
    """tvalid and tready at every edge while a phase runs, for the messages."""

    def __init__(self, top):
        self.keys = top.keys
        self.edges = {}
        self.active = False
        top.bench.add(self)

    def drive(self):
        pass

    def sample(self, edge):
        if self.active:
            self.edges[edge] = (self.keys.valid, self.keys.ready)


class Phase:
    """One entry, its results in version order, and the keys that read it."""

    def __init__(self, top, planner, current, kind, number):
        self.top = top
        self.planner = planner
        self.kind = kind
        self.route = current[kind]
        self.results = {self.route.result: 0}
        self.commands = []
        self.levels = set()
        base = (number + 1) << 12
        for version in range(1, COMMITS + 1):
            self.route = self.route._replace(result=base + version)
            self.results[self.route.result] = version
            self.commands += self.planned(self.route)
        current[kind] = self.route
        self.seen = []

    def planned(self, item):
        top = self.top
        batches = plan_fenced(self.planner, top.versions, [(True, item)], 2)
        commands = [command for batch in batches for command in batch.commands if command.opcode != cmd.OP_FENCE]
        wanted = cmd.OP_NODE if self.kind == "leaf" else cmd.OP_ENTRY
        header = commands[0].beats[0] if commands else 0
        flags = (header >> (24 + 28)) & 1 and (header >> 8) & 0xF == 1
        if wanted == cmd.OP_NODE:
            self.levels.add((header >> 24) & 0xF)
        if len(commands) != 1 or commands[0].opcode != wanted or (wanted == cmd.OP_NODE and not flags):
            top.bench.fail(f"{self.kind}: the change planned as {[command.note for command in commands]}, one "
                           f"{'node command of one commit target' if wanted == cmd.OP_NODE else 'entry write'} "
                           "expected")
        return commands

    def version(self, lookup, answer, what):
        status, length, value = answer[:3]
        version = self.results.get(value)
        if status != 1 or length != self.route.length or version is None:
            self.top.bench.error(f"{self.kind}: key {lookup.describe()} at edge {lookup.edge} got {what}status "
                                 f"{status} length {length} index {value}, which names no version of the entry")
        return version

    def result(self, lookup, got, source, edge):
        version = self.version(lookup, got, "")
        if source is not None:
            source_version = self.version(lookup, source, "source ")
            if None not in (version, source_version) and source_version != version:
                self.top.bench.error(f"{self.kind}: key {lookup.describe()} at edge {lookup.edge}: destination "
                                     f"half answers from version {version} and source half from version "
                                     f"{source_version}")
        if version is not None:
            self.seen.append((lookup, version))


def describe_cycles(log, first, second):
    cycles = []
    for edge in range(first.edge + 1, second.edge):
        if first.urpf and edge == first.edge + 1:
            cycles.append(f"{edge} second slot")
            continue
        valid, ready = log.edges.get(edge, (None, None))
        cycles.append(f"{edge} {'no key offered' if not valid else 'tready low' if not ready else 'tready high'}")
    return ", ".join(cycles) or "none"


def check_phase(top, log, phase, label, full_rate):
    """The rule of every pair of keys transferred one after the other; returns figures of the phase."""
    bench = top.bench
    seen = sorted(phase.seen, key=lambda item: item[0].edge)
    advances = jumps = adjacent = pair_next = 0
    for (first, old), (second, new) in zip(seen, seen[1:]):
        free = second.edge - first.edge - 1 - (1 if first.urpf else 0)
        adjacent += free == 0 and new < COMMITS
        pair_next += first.urpf and second.edge == first.edge + 2 and new < COMMITS
        if new < old:
            bench.error(f"{label}: key {second.describe()} at edge {second.edge} answers from version {new}, older "
                        f"than version {old} of key {first.describe()} at edge {first.edge}")
        elif new - old > free:
            bench.error(f"{label}: key {first.describe()} at edge {first.edge} answers from version {old} and the "
                        f"next key {second.describe()} at edge {second.edge} from version {new}, with {free} cycles "
                        f"free for a token between them (cycles {describe_cycles(log, first, second)})")
        advances += new > old
        jumps += new > old + 1
    if not seen:
        bench.error(f"{label}: no key answered")
        return None
    low, high = seen[0][1], seen[-1][1]
    bench.check(low == 0 and high == COMMITS, f"{label}: keys saw versions {low} to {high}, expected 0 to {COMMITS}")
    if full_rate:
        edges = [edge for edge in range(seen[0][0].edge, seen[-1][0].edge + 1) if not log.edges.get(edge, (0,))[0]]
        bench.check(not edges, f"{label}: tvalid low at edges {edges[:10]} of a phase with a key always offered")
    return len(seen), advances, jumps, adjacent, pair_next


async def post_in_bursts(top, commands, fence):
    """Bursts of one to six commits back to back, some cycles apart, so that several wait for their tokens."""
    rng = top.rng
    position = 0
    while position < len(commands):
        count = rng.randint(1, 6)
        await top.ring.post(commands[position:position + count])
        position += count
        await top.bench.cycles(rng.choice((0, 0, 20, 60, 150)))
    return (await top.ring.post([fence]))[0]


async def run_phases(top, planner, areas, bubbles):
    bench = top.bench
    rng = top.rng
    keys = top.keys
    log = PortLog(top)
    current = dict(areas)
    figures = []
    number = 0
    for pattern, (name, urpf_share, gap_chance, skip) in enumerate(PATTERNS):
        for index, kind in enumerate(KINDS):
            bubble = bubbles[(pattern + index) % len(bubbles)]
            await top.csr.write(defs.OM_REG_BUBBLE, bubble)
            phase = Phase(top, planner, current, kind, number)
            where = f" at level {', '.join(map(str, sorted(phase.levels)))}" if phase.levels else ""
            label = f"{kind}{where}, {name}, BUBBLE {bubble}"
            number += 1
            area = areas[kind]

            def lookup(area=area, urpf_share=urpf_share):
                address = keys_in(area, rng, 1)[0][2]
                if rng.random() < urpf_share:
                    return Lookup(area.vrf, IPV4, address, source=keys_in(area, rng, 1)[0][2],
                                  allow_default=rng.random() < 0.5)
                return Lookup(area.vrf, IPV4, address)

            top.scoreboard.listeners = [phase.result]
            keys.rate = 1.0
            keys.pause_chance = gap_chance
            keys.pause = (1, 1)
            keys.skip_second_slot = skip
            log.edges = {}
            log.active = True
            keys.source = lookup
            await bench.cycles(60)
            fence = cmd.fence(rng.getrandbits(64), version=top.versions.latest, note=f"{label} done")
            entry = await post_in_bursts(top, phase.commands, fence)
            await top.ring.wait_done(entry, 200 * (bubble + 2) * COMMITS)
            await bench.cycles(60)
            await top.quiesce()
            log.active = False
            result = check_phase(top, log, phase, label, gap_chance == 0.0 and not skip)
            if result is not None:
                figures.append(f"{label}: {result[0]} keys, {result[1]} version changes ({result[2]} by more than "
                               f"one version), {result[3]} keys on the edge after the key before and {result[4]} two "
                               f"edges after a key with uRPF, each below the last version")
                if urpf_share:
                    bench.check(result[4] > 0, f"{label}: no key two edges after a key with uRPF below the last "
                                               "version")
                if not gap_chance:
                    bench.check(result[3] > 0, f"{label}: no key on the edge after another below the last version")
    top.scoreboard.listeners = []
    bench.notes.extend(figures)


async def token_table(top, placement):
    own = {vrf for vrf, _ in KINDS.values()}
    routes = [item for item in generate_table(ipv6=200, ipv4=200, vrfs=2, seed=top.seed) if item.vrf not in own]
    extra = [route(vrf, IPV4, text, 0x100 + vrf) for vrf, text in KINDS.values()]
    extra += [route(KINDS["leaf"][0], IPV4, text, 0x200 + number) for number, text in enumerate(NEIGHBOURS)]
    fib = await bring_up(top, routes + extra, placement=placement)
    return Planner(fib), dict(zip(KINDS, extra))


@cocotb.test()
async def token_slots_default_bubble(dut):
    """BUBBLE 63 as after reset, every key pattern and every kind of entry."""
    top = Top(dut, "token_slots_default_bubble", 881)
    planner, areas = await token_table(top, "balanced")
    bubble = await top.csr.read(defs.OM_REG_BUBBLE)
    top.bench.check(bubble == 63, f"BUBBLE reads {bubble} after reset, expected 63")
    await run_phases(top, planner, areas, (63,))
    await top.check_counters()
    await top.report_errors()
    top.finish()


@cocotb.test()
async def token_slots_small_bubbles(dut):
    """BUBBLE 1, 2 and 5, each met by every key pattern and every kind of entry, with every tree placed as deep as
    it fits."""
    top = Top(dut, "token_slots_small_bubbles", 882)
    planner, areas = await token_table(top, "deep")
    await run_phases(top, planner, areas, SMALL_BUBBLES)
    await top.check_counters()
    await top.report_errors()
    top.finish()
