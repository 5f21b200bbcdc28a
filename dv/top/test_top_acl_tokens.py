"""ACL commits against their tokens. A root entry, an ACL word committed in place at each of the eight levels and a
repaired rule row each go into force between two route commits of other RAMs, a VRF default and an in-place leaf
word, under keys in nearly every cycle. Every key is classified against the ACL that changes and answered by one
of the two route changes, so the keys on either side of the token show the version of both."""

import cocotb

from model.omodel import commands as cmd
from model.omodel.acl import Acl, AclKey, classify, make_rule

from tb.acl import AclBackdoor, AclLookup, fmt, result_answer, words_commands
from tb.env import Top
from tb.tables import IPV4, Planner, plan, route

from acl_helpers import TCP, UDP, Hand, bring_up, run, small_routes

DEFAULT_VRF = 6
PREFIX_VRF = 7
DEFAULT_RESULT = 0x60000
PREFIX_RESULT = 0x70010
# the toggled /24 and the region of every tree of the test: key positions 0 to 6 all 1
TOGGLED = "254.1.2.0/24"
REGION = 0xFE000000
ROOT_IDENT = (20, IPV4)
WORD_IDENTS = {level: (21 + level, IPV4) for level in range(8)}
ROW_IDENT = (30, IPV4)
ROW_BANK = 6
KINDS = ["root"] + [f"level {level}" for level in range(8)] + ["row"]
# (pinned, order) of the rounds of each kind. A pinned round offers a key in every cycle and puts a posted level-0
# word in front of the commits, which every key's walk reads, so the word lands in a forced bubble and the commits
# that wait for it then join while keys are admitted: they and the fence share one token. The other rounds leave
# random gaps, so the token is taken soon after a commit joins and the commits may take tokens of their own.
ROUNDS = [(True, "middle"), (False, "middle"), (True, "last"), (False, "first"), (False, "middle"), (True, "first")]
PINNED_RATE = 1.0
GAP_RATE = 0.8


def pair_list(nodes, base):
    """Two rules over the region of a chain of nodes: tcp to port 80, and any protocol from ports 1024 up."""
    ones = ((1 << nodes) - 1) << (32 - nodes)
    return Acl(IPV4, [make_rule(base + 10, IPV4, 0, 0, ones, nodes, destination_ports=(80, 80), protocol=TCP),
                      make_rule(base + 20, IPV4, 0, 0, ones, nodes, source_ports=(1024, 65535))])


class Recorder:
    """Every result with its key, in the order of the keys' transfer edges."""

    def __init__(self, top):
        self.seen = []
        inner = top.sink.on_result

        def result(lookup, data, edge):
            self.seen.append((lookup, data))
            inner(lookup, data, edge)

        top.sink.on_result = result


class Trees:
    """The trees of every kind, each with its two states, and the software that switches them."""

    def __init__(self, top):
        self.top = top
        self.rng = top.rng
        self.book = top.versions.acls
        self.lists = {}
        self.state = {}
        self.hand = Hand(top)
        self.later = fmt.AclImageData(top.acl.geometry)
        hand = self.hand

        # root: two chains of two nodes, the second posted and linked by the root entry in turn
        hand.chain(ROOT_IDENT, pair_list(2, 0), 2, 0)
        other = Hand(top)
        other.chain(ROOT_IDENT, pair_list(2, 100), 2, 0)
        image = other.image(ROOT_IDENT)
        self.later.words.update(image.words)
        self.later.rows.update(image.rows)
        index = fmt.root_index(IPV4, ROOT_IDENT[0])
        self.roots = [hand.image(ROOT_IDENT).roots[index], image.roots[index]]
        self.lists["root"] = [pair_list(2, 0), pair_list(2, 100)]

        # level l: a chain whose leaf word is at level l, and a second block that the leaf word names in turn
        self.leaves = {}
        for level, ident in WORD_IDENTS.items():
            acl = pair_list(level, 0)
            hand.chain(ident, acl, level, 0)
            word = next(word for (word_level, word), data in hand.image(ident).words.items()
                        if word_level == level and data >> 254 == fmt.TYPE_LEAF)
            first = fmt.leaf_descriptor(hand.image(ident).words[(level, word)], 0)
            row = hand.row()
            for offset, rule in enumerate(pair_list(level, 100).rules):
                self.later.rows[(row, first.bank + offset)] = fmt.rule_row(rule)
            self.leaves[level] = (word, [first, first._replace(row=row)])
            self.lists[f"level {level}"] = [acl, pair_list(level, 100)]

        # row: a chain of three nodes whose block sits in banks 6 and 7; a row is damaged and then repaired
        hand.chain(ROW_IDENT, pair_list(3, 0), 3, 0, bank=ROW_BANK)
        self.block_row = next(row for row, _ in hand.image(ROW_IDENT).rows)
        self.lists["row"] = [pair_list(3, 0), pair_list(3, 0)]
        for kind in KINDS:
            self.state[kind] = 0
        self.dummy = hand.word(0)

    def load_commands(self):
        """The linked trees with their root entries, then the second states posted into free words and rows."""
        commands = self.hand.commands(self.top)
        later = words_commands(self.later, self.top.versions.latest, "second states")
        self.shadow(later)
        return commands + later

    def shadow(self, commands):
        for command in commands:
            code = self.top.acl.memory.execute(command.beats)
            if code:
                raise AssertionError(f"the ACL model refused {command.note} with code {code}")

    def ident(self, kind):
        if kind == "root":
            return ROOT_IDENT
        if kind == "row":
            return ROW_IDENT
        return WORD_IDENTS[int(kind.split()[1])]

    def acl_now(self, kind):
        return self.lists[kind][self.state[kind]]

    def switch(self, kind, place=None):
        """The one ACL commit of a round; it makes the next version."""
        ident = self.ident(kind)
        number = ident[0]
        if kind == "row":
            version = self.book.commit({})
            row, bank = place[1:]
            data = self.top.acl.memory.rows[(row, bank)]
            command = cmd.rule_row_write(bank, row, [data], commit=True, version=version, note="row repair")
            self.book.repaired_at(place, version)
        else:
            state = 1 - self.state[kind]
            self.state[kind] = state
            version = self.book.commit({ident: self.lists[kind][state]})
            if kind == "root":
                command = cmd.acl_root_write(number, IPV4, self.roots[state], version=version, note="root entry")
            else:
                level = int(kind.split()[1])
                word, descriptors = self.leaves[level]
                command = cmd.acl_word_write(level, word, [fmt.leaf_word([descriptors[state]])], commit=True,
                                             version=version, note=f"leaf word at level {level}")
        self.shadow([command])
        return command, version

    def dummy_word(self):
        command = cmd.acl_word_write(0, self.dummy, [self.rng.getrandbits(254)], version=self.top.versions.latest,
                                     note="free level-0 word")
        self.shadow([command])
        return command


def five_tuple(rng, destination):
    """A five-tuple in the region that rule 10 or rule 20 of a pair list answers."""
    if rng.random() < 0.5:
        return AclKey(IPV4, rng.getrandbits(32), destination, TCP, rng.randrange(65536), 80)
    return AclKey(IPV4, rng.getrandbits(32), destination, UDP, rng.randrange(1024, 65536), rng.randrange(65536))


@cocotb.test()
async def commits_at_their_tokens(dut):
    """Each kind of ACL commit between a VRF default commit and an in-place leaf commit of the route table, in three
    ring orders, in rounds whose commits share one token and in rounds with random key gaps. Every key answers from
    one prefix of the ring: its route commit and the ACL commit are both in force, neither, or only the one first in
    the ring. Every answer changes only across a cycle in which no key transferred, the one that the token took, and
    in a pinned round the route and ACL answers change together there."""
    top = Top(dut, "commits_at_their_tokens", 461)
    bench = top.bench
    rng = top.rng
    toggled = route(PREFIX_VRF, IPV4, TOGGLED, PREFIX_RESULT)
    neighbours = [route(PREFIX_VRF, IPV4, f"254.1.{third}.0/24", PREFIX_RESULT + third) for third in (3, 4, 9)]
    default = route(DEFAULT_VRF, IPV4, "0.0.0.0/0", DEFAULT_RESULT)
    routes = small_routes(top) + [default, toggled] + neighbours
    fib = await bring_up(top, routes)
    planner = Planner(fib)
    trees = Trees(top)
    await run(top, trees.load_commands(), "ACL trees")
    book = top.versions.acls
    book.image = top.acl.memory
    backdoor = AclBackdoor(dut, top.log)
    recorder = Recorder(top)

    # keys: destinations of the default VRF in the region, and of the toggled /24
    toggled_low = toggled.prefix

    def destination(vrf):
        if vrf == DEFAULT_VRF:
            return REGION | rng.getrandbits(25)
        return toggled_low | rng.getrandbits(8)

    parity = [0]

    def source_for(kind):
        ident = trees.ident(kind)
        acl = trees.acl_now(kind)

        def make():
            parity[0] ^= 1
            vrf = DEFAULT_VRF if parity[0] else PREFIX_VRF
            address = destination(vrf)
            key = five_tuple(rng, address)
            if classify(acl, key).status != 1:
                key = AclKey(IPV4, key.source, address, TCP, 0, 80)
            return AclLookup(vrf, IPV4, address, number=ident[0], acl_source=key.source, protocol=key.protocol,
                             source_port=key.source_port, destination_port=key.destination_port)

        return make

    current = {"default": default, "prefix": toggled}

    def route_commit(name):
        item = current[name]
        updated = item._replace(result=item.result ^ 0x100)
        batches = plan(planner, top.versions, [(True, updated)])
        commands = [command for batch in batches for command in batch.commands if command.opcode != cmd.OP_FENCE]
        current[name] = updated
        if name == "default":
            bench.check(len(commands) == 1 and commands[0].opcode == cmd.OP_ENTRY,
                        f"the VRF default change planned as {[command.note for command in commands]}")
        else:
            header = commands[0].beats[0] if commands else 0
            flags = [(header >> (24 + 29 * index + 28)) & 1 for index in range((header >> 8) & 0xF)]
            bench.check(len(commands) == 1 and commands[0].opcode == cmd.OP_NODE and flags and all(flags)
                        and len(commands[0].beats) == 1 + len(flags),
                        f"the /24 change planned as {[command.note for command in commands]}, one node command of "
                        "commit targets expected")
        return commands, top.versions.latest

    figures = {kind: [] for kind in KINDS}
    top.keys.rate = PINNED_RATE
    for number, (pinned, order) in enumerate(ROUNDS):
        for kind in KINDS:
            place = None
            if kind == "row":
                place = ("row", trees.block_row, ROW_BANK + number % 2)
                top.keys.source = None
                await top.drain()
                await bench.writable()
                backdoor.flip(place, top.acl.memory.rows[place[1:]], [(number % 6, 5), (number % 6, 40)])
                book.damage_from(place, top.versions.latest)
                top.scoreboard.cover.damage_acl(place)
            top.keys.rate = PINNED_RATE if pinned else GAP_RATE
            top.keys.source = source_for(kind)
            await bench.cycles(80)
            start = bench.edge + 1

            # the three commits in ring order, each making its own version in that order
            made = {}
            commands = [trees.dummy_word()] if pinned else []
            for name in {"middle": ("default", "acl", "prefix"), "last": ("default", "prefix", "acl"),
                         "first": ("acl", "default", "prefix")}[order]:
                if name == "acl":
                    command, version = trees.switch(kind, place)
                    made[name] = ([command], version)
                else:
                    made[name] = route_commit(name)
                commands += made[name][0]
            positions = {name: index for index, name in enumerate(made)}
            commands.append(cmd.fence(rng.getrandbits(64), version=top.versions.latest, note=f"{kind} round"))
            entries = await top.ring.post(commands)
            await top.ring.wait_done(entries[-1])
            await bench.cycles(100)
            end = bench.edge
            if place is not None:
                top.scoreboard.cover.repair(("acl",) + place)
            figure = check_round(top, recorder, trees, kind, pinned, order, positions,
                                 {name: version for name, (_, version) in made.items()}, start, end)
            figures[kind].append(figure)
        top.keys.source = None
        await top.drain()

    for kind, rounds in figures.items():
        widths = [width for width in rounds if width is not None]
        bench.check(1 in widths, f"{kind}: no round had a key in the cycles right before and after its token "
                                 f"(gaps {widths})")
        bench.notes.append(f"{kind}: cycles without a key at the ACL commit's token in each round {rounds}")
    top.keys.source = None
    await top.drain()
    await top.report_errors()
    await top.check_counters()
    top.finish()


def check_round(top, recorder, trees, kind, pinned, order, positions, versions, start, end):
    """Check one round's keys (transfer edges start to end); returns the cycles without a key at the ACL
    commit's change, or None."""
    bench = top.bench
    book = top.versions.acls
    answer = top.versions.answer
    rows = [(lookup, data) for lookup, data in recorder.seen if start <= lookup.edge <= end]
    rows.sort(key=lambda item: item[0].edge)
    label = f"{kind} round ({'pinned' if pinned else 'gaps'}, ACL commit {order})"
    sides = []
    for lookup, data in rows:
        name = "default" if lookup.vrf == DEFAULT_VRF else "prefix"
        route_version = versions[name]
        route_got = ((data >> 28) & 3, (data >> 20) & 0xFF, data & 0xFFFFF)
        old = answer(lookup.vrf, IPV4, lookup.address, route_version - 1)
        new = answer(lookup.vrf, IPV4, lookup.address, route_version)
        acl_key = lookup.acl_key
        acl_got = result_answer(data)
        acl_old = book.expected(lookup.number, acl_key, versions["acl"] - 1)
        acl_new = book.expected(lookup.number, acl_key, versions["acl"])
        if old == new or acl_old == acl_new:
            bench.error(f"{label}: key {lookup.describe()} answers alike in both versions")
            continue
        route_side = "old" if route_got == old else "new" if route_got == new else None
        acl_side = "old" if acl_got == acl_old else "new" if acl_got == acl_new else None
        if route_side is None or acl_side is None:
            bench.error(f"{label}: key {lookup.describe()} at edge {lookup.edge} got route {route_got} and "
                        f"{acl_got}, expected route {old} or {new} and {acl_old} or {acl_new}")
            continue
        first = name if positions[name] < positions["acl"] else "acl"
        if (route_side, acl_side) == (("old", "new") if first == name else ("new", "old")):
            bench.error(f"{label}: key {lookup.describe()} at edge {lookup.edge} sees the {name} route commit "
                        f"{'in force' if route_side == 'new' else 'not in force'} and the ACL commit "
                        f"{'in force' if acl_side == 'new' else 'not in force'}, which no prefix of the ring gives "
                        f"(route {route_got}, {acl_got})")
        sides.append((lookup, name, route_side, acl_side))

    # every change goes into force once, across a cycle in which no key transferred
    width = None
    for commit in ("acl", "default", "prefix"):
        column = [(lookup, acl if commit == "acl" else route_side) for lookup, name, route_side, acl in sides
                  if commit == "acl" or name == commit]
        seen_new = None
        last_old = first_new = None
        for lookup, side in column:
            if side == "new" and seen_new is None:
                seen_new = lookup
                first_new = lookup
            elif side == "old" and seen_new is not None:
                bench.error(f"{label}: key {lookup.describe()} at edge {lookup.edge} sees the {commit} commit not "
                            f"in force after key {seen_new.describe()} at edge {seen_new.edge} saw it")
            if side == "old" and seen_new is None:
                last_old = lookup
        if last_old is None or first_new is None:
            bench.error(f"{label}: the {commit} commit was not seen to change the answers ({len(column)} keys)")
            continue
        edges = [lookup.edge for lookup, _ in rows if last_old.edge <= lookup.edge <= first_new.edge]
        if not any(later - earlier >= 2 for earlier, later in zip(edges, edges[1:])):
            bench.error(f"{label}: the {commit} commit went into force between key {last_old.describe()} at edge "
                        f"{last_old.edge} and key {first_new.describe()} at edge {first_new.edge} with a key in "
                        "every cycle between, so in no token's cycle")
        if commit == "acl":
            width = first_new.edge - last_old.edge - 1

    # a pinned round's three commits share one token, so the route and ACL answers of every key agree
    if pinned:
        for lookup, name, route_side, acl_side in sides:
            if route_side != acl_side:
                bench.error(f"{label}: key {lookup.describe()} at edge {lookup.edge} sees the {name} route commit "
                            f"{route_side} and the ACL commit {acl_side}, though the three commits share one token")
    return width
