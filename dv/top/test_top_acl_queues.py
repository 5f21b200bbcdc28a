"""ACL writes behind full posted queues. A blocker ACL whose walk reads the root table, all eight levels and all
sixteen banks is asked in nearly every cycle, so posted ACL words and rule rows land only in forced bubbles and
the decoder waits on full queues. Trees of every level are streamed in that way, some words and rows written
twice (a wrong value first), then linked and read back by a key for every leaf. Commits then follow posted
writes that wait behind full queues, and back-to-back commits wait for each other's tokens."""

import cocotb

from model.omodel import commands as cmd
from model.omodel.acl import Acl, AclKey, make_rule

from tb import defs
from tb.acl import AclBackdoor, AclLookup, fmt, result_answer, words_commands
from tb.env import Top
from tb.tables import IPV4

from acl_helpers import TCP, Hand, bring_up, run, small_routes, vrfs_of

BLOCKER = (40, IPV4)
BLOCKER_REGION = 0xFE000000
# fans: (ident, start level, cut widths); the leaves sit at start + len(widths)
FANS = [((41, IPV4), 0, (4, 3)), ((42, IPV4), 1, (4, 3)), ((43, IPV4), 2, (4, 3)), ((44, IPV4), 4, (4, 3)),
        ((45, IPV4), 5, (4, 3)), ((46, IPV4), 0, (4,))]
# leaf roots at level 0
SINGLES = [(50 + index, IPV4) for index in range(12)]
# BUBBLE and key rate in turn while the streams run
PACES = [(4, 1.0), (1, 1.0), (2, 1.0), (8, 0.6), (3, 1.0), (16, 1.0), (2, 0.6), (6, 1.0)]
PACE_CYCLES = 400
GARBAGE_SHARE = 0.3
REWRITE_FLAG = 0
RULE_BASE = 1000


def fan_rules(bits, base):
    # numbers four apart, so that a renumbered rule keeps the list's order
    return [make_rule(base + 4 * value, IPV4, 0, 0, value << (32 - bits), bits) for value in range(1 << bits)]


class Layout:
    """Hand-made images, their posted writes and their root entries."""

    def __init__(self, top):
        self.top = top
        self.rng = top.rng
        self.space = top.acl.space
        self.geometry = top.acl.geometry
        self.image = fmt.AclImageData(self.geometry)
        self.roots = {}
        self.lists = {}
        self.leaf_keys = {}

    def words(self, level, count):
        return self.space.take_words(level, count)

    def rule_places(self, count):
        rows = self.space.take_rows(-(-count // fmt.BANKS))
        return [(rows[index // fmt.BANKS], index % fmt.BANKS) for index in range(count)]

    def fan(self, ident, start, widths, base=RULE_BASE):
        """A node at start cutting destination positions 0 to widths[0] - 1, then nodes cutting the next
        widths[1] positions, down to one leaf word per region, each naming a block of the region's one rule."""
        bits = sum(widths)
        rules = fan_rules(bits, base)
        places = self.rule_places(len(rules))
        for rule, place in zip(rules, places):
            self.image.rows[place] = fmt.rule_row(rule)
        leaf_level = start + len(widths)
        leaves = self.words(leaf_level, len(rules))
        for value, (word, place) in enumerate(zip(leaves, places)):
            self.image.words[(leaf_level, word)] = fmt.leaf_word([fmt.Descriptor(place[0], place[1], 1)])
        refs = [fmt.leaf_ref(word, 0) for word in leaves]
        offset = bits
        for level in range(leaf_level - 1, start - 1, -1):
            width = widths[level - start]
            offset -= width
            count = len(refs) >> width
            nodes = self.words(level, count)
            for index, word in enumerate(nodes):
                children = refs[index << width:(index + 1) << width]
                self.image.words[(level, word)] = fmt.node_word([fmt.NodeCut(1, offset, width)], children)
            refs = [fmt.node_ref(word) for word in nodes]
        self.roots[ident] = fmt.root_entry(refs[0], start)
        self.lists[ident] = Acl(IPV4, rules)
        self.leaf_keys[ident] = [value << (32 - bits) for value in range(1 << bits)]
        return leaves, places

    def single(self, ident, number):
        """A leaf root at level 0: a leaf word of eight descriptors whose slot ident's number mod 8 names a block
        of one rule, tcp to ports 0 to 32767."""
        rng = self.rng
        word = self.words(0, 1)[0]
        place = self.rule_places(1)[0]
        rule = make_rule(number, IPV4, destination_ports=(0, 32767), protocol=TCP)
        self.image.rows[place] = fmt.rule_row(rule)
        slot = ident[0] % 8
        descriptors = [fmt.Descriptor(rng.randrange(self.geometry.rows), rng.randrange(fmt.BANKS), 1)
                       for _ in range(8)]
        descriptors[slot] = fmt.Descriptor(place[0], place[1], 1)
        self.image.words[(0, word)] = fmt.leaf_word(descriptors)
        self.roots[ident] = fmt.root_entry(fmt.leaf_ref(word, slot), 0)
        self.lists[ident] = Acl(IPV4, [rule])
        return word, slot, place


def garbage_word(rng, geometry):
    """A wrong leaf word: it names a block of another rule, or holds a random word of a bad type."""
    if rng.random() < 0.5:
        return fmt.leaf_word([fmt.Descriptor(rng.randrange(geometry.rows), rng.randrange(fmt.BANKS), 1)])
    return rng.getrandbits(254) | (3 << 254)


def garbage_row(rng):
    return fmt.rule_row(make_rule(60000 + rng.randrange(5000), IPV4, rng.getrandbits(32), rng.randrange(33),
                                  rng.getrandbits(32), rng.randrange(33), protocol=rng.randrange(256)))


def stream_commands(rng, image, geometry, garbage_share=GARBAGE_SHARE):
    """Posted commands of an image in runs of random length, shuffled across levels and the rule RAM, with a share
    of runs written first with wrong values, right before their good run or some commands earlier."""
    runs = []
    for level in range(fmt.LEVELS):
        words = sorted(word for word_level, word in image.words if word_level == level)
        position = 0
        while position < len(words):
            length = rng.choice((1, 2, 3, 8, 16, 24, 48))
            chunk = []
            for word in words[position:]:
                if len(chunk) == length or (chunk and word != chunk[-1] + 1):
                    break
                chunk.append(word)
            position += len(chunk)
            runs.append(("words", level, chunk))
    addresses = sorted(row * fmt.BANKS + bank for row, bank in image.rows)
    position = 0
    while position < len(addresses):
        length = rng.choice((1, 2, 5, 16, 17, 33))
        chunk = []
        for address in addresses[position:]:
            if len(chunk) == length or (chunk and address != chunk[-1] + 1):
                break
            chunk.append(address)
        position += len(chunk)
        runs.append(("rows", None, chunk))
    rng.shuffle(runs)

    def command(kind, level, chunk, bad):
        if kind == "words":
            data = [garbage_word(rng, geometry) if bad else image.words[(level, word)] for word in chunk]
            return cmd.acl_word_write(level, chunk[0], data, note=f"{'wrong ' if bad else ''}level {level} words")
        rows = [garbage_row(rng) if bad else image.rows[divmod(address, fmt.BANKS)] for address in chunk]
        row, bank = divmod(chunk[0], fmt.BANKS)
        return cmd.rule_row_write(bank, row, rows, note=f"{'wrong ' if bad else ''}rule rows")

    keyed = []
    for index, (kind, level, chunk) in enumerate(runs):
        keyed.append((index, command(kind, level, chunk, False)))
        if rng.random() < garbage_share:
            before = index - 0.5 if rng.random() < 0.5 else index - rng.uniform(1, 6)
            keyed.append((before, command(kind, level, chunk, True)))
    keyed.sort(key=lambda item: item[0])
    return [item for _, item in keyed]


class Pacer:
    """Changes BUBBLE and the key rate in turn while a stream runs."""

    def __init__(self, top):
        self.top = top
        self.running = False
        self.turns = 0

    async def run(self):
        top = self.top
        self.running = True
        while self.running:
            bubble, rate = PACES[self.turns % len(PACES)]
            self.turns += 1
            await top.csr.write(defs.OM_REG_BUBBLE, bubble)
            top.keys.rate = rate
            await top.bench.cycles(PACE_CYCLES)


class Backlog:
    """Ring beats fetched but not yet passed by CMD_CONS, read every 16 cycles while a stream runs."""

    def __init__(self, top):
        self.top = top
        self.most = 0
        self.running = False

    async def run(self, first_index, beats_before):
        top = self.top
        ring = top.ring
        self.running = True
        while self.running:
            cons = await top.csr.read(defs.OM_REG_CMD_CONS)
            passed = (cons - first_index) % ring.cmd_beats
            fetched = top.host.beats_read - beats_before
            self.most = max(self.most, fetched - passed)
            await top.bench.cycles(16)


async def under_blocking(top, commands, note):
    """Post commands and a fence while the pacer runs, and return the most beats that CMD_CONS trailed the fetch
    by, and the cycles taken."""
    bench = top.bench
    pacer = Pacer(top)
    pacing = cocotb.start_soon(pacer.run())
    backlog = Backlog(top)
    beats_before = top.host.beats_read
    first_index = top.ring.prod
    watching = cocotb.start_soon(backlog.run(first_index, beats_before))
    start = bench.edge
    fence = cmd.fence(top.rng.getrandbits(64), version=top.versions.latest, note=f"{note} fence")
    entries = await top.ring.post(list(commands) + [fence])
    await top.ring.wait_done(entries[-1], limit=400_000)
    cycles = bench.edge - start
    pacer.running = False
    backlog.running = False
    await pacing
    await watching
    await top.csr.write(defs.OM_REG_BUBBLE, 4)
    top.keys.rate = 1.0
    beats = sum(len(command.beats) for command in commands)
    bench.notes.append(f"{note}: {len(commands)} commands of {beats} beats in {cycles} cycles, CMD_CONS up to "
                       f"{backlog.most} beats behind the fetch")
    return backlog.most, beats, cycles


@cocotb.test()
async def writes_behind_full_queues(dut):
    """Trees of 17 to 145 words at every level, twelve leaf roots at level 0 and 800 rule rows, streamed with a
    third of their runs written twice, a wrong value first, under a blocker that leaves the ACL RAMs free only in
    forced bubbles: the decoder must be held by the queues, and every leaf of every tree answers its own rule once
    linked. Then a root, a node word and a leaf word are each committed behind posted writes that wait in full
    queues, and root entries, leaf words at level 0 and rule row repairs are committed back to back, several to
    one place, while keys of every changed ACL and the blocker flow."""
    top = Top(dut, "writes_behind_full_queues", 471, cmd_size=13)
    bench = top.bench
    rng = top.rng
    routes = small_routes(top)
    await bring_up(top, routes, bubble=4)
    vrfs = vrfs_of(routes)
    book = top.versions.acls
    book.image = top.acl.memory

    # the blocker: a chain of seven nodes from level 0 to a leaf at level 7 whose block fills all sixteen banks
    ones = BLOCKER_REGION
    blocker = Acl(IPV4, [make_rule(10 + index, IPV4, 0, 0, ones, 7, destination_ports=(1000 * index,
                                                                                        1000 * index + 999))
                         for index in range(16)])
    hand = Hand(top)
    hand.chain(BLOCKER, blocker, 7, 0)
    await run(top, hand.commands(top), "blocker")

    def blocker_key():
        return AclLookup(vrfs[rng.randrange(len(vrfs))], IPV4, ones | rng.getrandbits(25), number=BLOCKER[0],
                         acl_source=rng.getrandbits(32), protocol=rng.randrange(256),
                         source_port=rng.randrange(65536), destination_port=rng.randrange(17000))

    extra = []

    def source():
        if extra and rng.random() < 0.4:
            return extra[rng.randrange(len(extra))]()
        return blocker_key()

    top.keys.rate = 1.0
    top.keys.source = source

    # the trees, streamed
    layout = Layout(top)
    fans = {}
    for ident, start, widths in FANS:
        fans[ident] = layout.fan(ident, start, widths)
    singles = {}
    for index, ident in enumerate(SINGLES):
        singles[ident] = layout.single(ident, 700 + index)
    commands = stream_commands(rng, layout.image, top.acl.geometry)
    top.acl._shadow(commands)
    words = len(layout.image.words)
    rows = len(layout.image.rows)
    most, beats, cycles = await under_blocking(top, commands, "tree stream")
    bench.check(most >= 256, f"CMD_CONS trailed the fetch by at most {most} beats: the posted queues never held the "
                             "decoder for long")

    # link every tree under one version and read every leaf back
    version = book.commit(dict(layout.lists))
    links = [cmd.acl_root_write(number, family, layout.roots[(number, family)], version=version,
                                note=f"ACL {number} root") for number, family in sorted(layout.roots)]
    top.acl._shadow(links)
    await run(top, links, "links")

    def key_for(ident, prefix=None, bits=7):
        if prefix is None and ident in fans:
            prefixes = layout.leaf_keys[ident]
            prefix = prefixes[rng.randrange(len(prefixes))]
        if ident in fans:
            bits = sum(next(widths for item, _, widths in FANS if item == ident))
        destination = rng.getrandbits(32) if prefix is None else prefix | rng.getrandbits(32 - bits)
        return AclLookup(vrfs[rng.randrange(len(vrfs))], IPV4, destination, number=ident[0],
                         acl_source=rng.getrandbits(32), protocol=rng.choice((TCP, TCP, 17)),
                         source_port=rng.randrange(65536), destination_port=rng.randrange(65536))

    keys = []
    for ident in fans:
        for prefix in layout.leaf_keys[ident]:
            keys += [key_for(ident, prefix), key_for(ident, prefix)]
    for ident in singles:
        keys += [key_for(ident) for _ in range(8)]
    rng.shuffle(keys)
    top.keys.source = None
    await top.drain()
    before = list(top.scoreboard.acl_statuses)
    top.keys.offer(keys)
    await top.drain(limit=20 * len(keys) + 5000)
    matched = top.scoreboard.acl_statuses[1] - before[1]
    bench.check(matched >= 2 * sum(len(layout.leaf_keys[ident]) for ident in fans),
                f"only {matched} of the read-back keys matched a rule")
    bench.notes.append(f"{words} ACL words and {rows} rule rows streamed, {len(commands)} commands with their wrong "
                       f"first writes; {len(keys)} read-back keys, {matched} matched")

    # commits behind posted writes that wait in full queues
    top.keys.source = source
    extra[:] = [lambda ident=ident: key_for(ident) for ident in list(fans) + SINGLES]
    decoys = fmt.AclImageData(top.acl.geometry)
    for level in (1, 3, 4):
        for word in layout.words(level, 40):
            decoys.words[(level, word)] = rng.getrandbits(256)
    for place in layout.rule_places(40):
        decoys.rows[place] = garbage_row(rng)
    behind = words_commands(decoys, top.versions.latest, "decoys", beats_max=12)
    # the fan at level 2 rebuilt smaller and renumbered, linked by its root entry
    rebuilt_ident = FANS[2][0]
    rebuilt = Layout(top)
    rebuilt.fan(rebuilt_ident, 2, (4, 2), base=3000)
    version = book.commit({rebuilt_ident: rebuilt.lists[rebuilt_ident]})
    posted = words_commands(rebuilt.image, version, "rebuilt fan", beats_max=16)
    root = cmd.acl_root_write(rebuilt_ident[0], IPV4, rebuilt.roots[rebuilt_ident], version=version,
                              note="rebuilt fan root")
    # one leaf of the fan at level 0 names a new block, renumbered
    leaf_ident = FANS[0][0]
    leaves, places = fans[leaf_ident]
    chosen = rng.randrange(len(leaves))
    new_place = layout.rule_places(1)[0]
    old_rules = list(layout.lists[leaf_ident].rules)
    new_rule = old_rules[chosen]._replace(number=old_rules[chosen].number + 2)
    version = book.commit({leaf_ident: Acl(IPV4, old_rules[:chosen] + [new_rule] + old_rules[chosen + 1:])})
    block = words_commands(fmt.AclImageData(top.acl.geometry, rows={new_place: fmt.rule_row(new_rule)}), version,
                           "new block")
    leaf = cmd.acl_word_write(FANS[0][1] + 2, leaves[chosen],
                              [fmt.leaf_word([fmt.Descriptor(new_place[0], new_place[1], 1)])], commit=True,
                              version=version, note="leaf word naming the new block")
    # the one-level fan: its root node's child 0 names a new leaf word and block, renumbered
    node_ident = FANS[5][0]
    node_rules = list(layout.lists[node_ident].rules)
    new_first = node_rules[0]._replace(number=RULE_BASE - 1)
    version = book.commit({node_ident: Acl(IPV4, [new_first] + node_rules[1:])})
    first_place = layout.rule_places(1)[0]
    first_leaf = layout.words(1, 1)[0]
    node_block = fmt.AclImageData(top.acl.geometry, rows={first_place: fmt.rule_row(new_first)},
                                  words={(1, first_leaf): fmt.leaf_word([fmt.Descriptor(*first_place, 1)])})
    node_posted = words_commands(node_block, version, "new leaf and block")
    root_node = layout.roots[node_ident] & fmt.WORD_MASK
    old_node = layout.image.words[(0, root_node)]
    refs = [fmt.node_reference(old_node, index) for index in range(16)]
    refs[0] = fmt.leaf_ref(first_leaf, 0)
    node = cmd.acl_word_write(0, root_node, [fmt.node_word([fmt.NodeCut(1, 0, 4)], refs)], commit=True,
                              version=version, note="root node naming the new leaf")
    linked = behind + posted + [root] + block + [leaf] + node_posted + [node]
    top.acl._shadow(linked)
    extra[:] = [lambda: key_for(rebuilt_ident),
                lambda: key_for(leaf_ident, layout.leaf_keys[leaf_ident][chosen]),
                lambda: key_for(node_ident, 0)]
    answers = []
    inner = top.sink.on_result

    def tally(lookup, data, edge):
        answers.append((lookup.number, result_answer(data)))
        inner(lookup, data, edge)

    top.sink.on_result = tally
    await bench.cycles(200)
    await under_blocking(top, linked, "commits behind full queues")
    await bench.cycles(600)
    top.sink.on_result = inner
    # each changed ACL answered from both sides of its commit
    sides = {rebuilt_ident[0]: (lambda rule: rule < 3000, lambda rule: rule >= 3000),
             leaf_ident[0]: (lambda rule: rule == RULE_BASE + 4 * chosen,
                             lambda rule: rule == RULE_BASE + 4 * chosen + 2),
             node_ident[0]: (lambda rule: rule == RULE_BASE, lambda rule: rule == RULE_BASE - 1)}
    for number, (old_side, new_side) in sides.items():
        rules = [answer.rule for seen, answer in answers if seen == number and answer.status == 1]
        olds = sum(1 for rule in rules if old_side(rule))
        news = sum(1 for rule in rules if new_side(rule))
        bench.check(olds and news, f"ACL {number}: {olds} answers before its commit and {news} after, both needed")
        bench.notes.append(f"ACL {number}: {olds} answers before its commit behind full queues, {news} after")

    # back-to-back commits: root entries (one of them twice), leaf words at level 0 and rule row repairs
    top.keys.source = None
    await top.drain()
    backdoor = AclBackdoor(dut, top.log)
    damaged = [singles[ident][2] for ident in SINGLES[8:12]]
    await bench.writable()
    for number, place in enumerate(damaged):
        row_place = ("row",) + place
        backdoor.flip(row_place, top.acl.memory.rows[place], [(number, 3), (number, 50)])
        book.damage_from(row_place, top.versions.latest)
        top.scoreboard.cover.damage_acl(row_place)
    extra[:] = [lambda ident=ident: key_for(ident) for ident in SINGLES]
    top.keys.source = source
    await bench.cycles(200)
    # each maker makes its command and version when called, so versions follow the shuffled ring order
    makers = []

    def root_maker(index, ident):
        def make():
            catch_all = 50000 + 100 * index + SINGLES.index(ident)
            version = book.commit({ident: Acl(IPV4, layout.lists[ident].rules, catch_all=catch_all)})
            word, slot, _ = singles[ident]
            entry = fmt.root_entry(fmt.leaf_ref(word, slot), 0, catch_all)
            return cmd.acl_root_write(ident[0], IPV4, entry, version=version, note="root with a catch-all")
        return make

    def leaf_maker(ident):
        def make():
            # the named slot moves to the block of a fan rule, which keys of that fan's first region match
            target = fans[FANS[1][0]][1][0]
            rule = layout.lists[FANS[1][0]].rules[0]
            version = book.commit({ident: Acl(IPV4, [rule])})
            word, slot, _ = singles[ident]
            data = top.acl.memory.words[(0, word)]
            descriptors = [fmt.leaf_descriptor(data, position) for position in range(8)]
            descriptors[slot] = fmt.Descriptor(target[0], target[1], 1)
            command = cmd.acl_word_write(0, word, [fmt.leaf_word(descriptors)], commit=True, version=version,
                                         note="level-0 leaf word")
            top.acl._shadow([command])
            return command
        return make

    def row_maker(place):
        def make():
            version = book.commit({})
            book.repaired_at(("row",) + place, version)
            return cmd.rule_row_write(place[1], place[0], [top.acl.memory.rows[place]], commit=True,
                                      version=version, note="row repair")
        return make

    for index, ident in enumerate(SINGLES[:4] + [SINGLES[0]]):
        makers.append(root_maker(index, ident))
    makers += [leaf_maker(ident) for ident in SINGLES[4:8]]
    makers += [row_maker(place) for place in damaged]
    rng.shuffle(makers)
    burst = []
    for make in makers:
        command = make()
        if command.opcode != cmd.OP_ACL_WORDS:
            top.acl._shadow([command])
        burst.append(command)
    extra.append(lambda: key_for(SINGLES[4 + rng.randrange(4)], 0))
    await run(top, burst, "back-to-back commits")
    await bench.cycles(300)
    for place in damaged:
        top.scoreboard.cover.repair(("acl", "row") + place)

    top.keys.source = None
    await top.drain()
    statuses = top.scoreboard.acl_statuses
    bench.check(statuses[3] > 0, f"no key met the damaged rows (ACL statuses {statuses})")
    await top.report_errors()
    await top.check_counters()
    top.finish()
