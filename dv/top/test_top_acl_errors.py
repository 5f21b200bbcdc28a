"""ACL format errors met by lookups, each poisoning the classification and logged under its RAM while the route
answer stays right, and every malformed ACL command halting the ring with its code."""

import cocotb

from model.omodel import commands as cmd
from model.omodel.acl import Acl, AclAnswer, AclKey, make_rule, wildcard_rule
from model.omodel.commands import Command

from tb import defs
from tb.acl import POISON, RAM_LEVEL0, RAM_ROOT, RAM_RULES, fmt
from tb.env import Top
from tb.hostmem import BEAT_BYTES, DECERR, SLVERR
from tb.tables import IPV4, IPV6

from acl_helpers import TCP, Hand, bring_up, keys_for, lookups, run, small_routes, v4, vrfs_of

FORMAT = 2
RESERVED = 2
LEVEL = 3
WORD = 5
COUNT = 6
ROW = 15
RULE = 16
OPCODE = 1
FETCH_SLVERR = 11
FETCH_DECERR = 12
POISONED = {AclAnswer(POISON, 0)}


def raw_node(cut_a, cut_b, refs):
    """A node word with any cut fields, legal or not; refs fill references 0 onwards."""
    word = fmt.TYPE_NODE << 254
    word |= (cut_a[0] << 251) | (cut_a[1] << 244) | (cut_a[2] << 241)
    word |= (cut_b[0] << 238) | (cut_b[1] << 231) | (cut_b[2] << 228)
    for index, ref in enumerate(refs):
        word |= ref << (210 - 14 * index)
    return word


def raw_leaf(count, descriptors):
    word = (fmt.TYPE_LEAF << 254) | (count << 250)
    for index, (row, bank, rules) in enumerate(descriptors):
        word |= ((row << 9) | (bank << 5) | rules) << (231 - 19 * index)
    return word


def any_rule(number, family=IPV4):
    return make_rule(number, family)


class FormatCases:
    """One ACL per format error, each broken on every path, with the (RAM, address) choices of its log entry."""

    def __init__(self, top):
        self.top = top
        self.hand = Hand(top)
        self.geometry = top.acl.geometry
        self.cases = []
        self.valid = {}

    def add(self, name, ident, logs):
        self.cases.append((name, ident, logs))
        self.hand.set_acl(ident, None)
        return ident

    def block(self, ident, rules):
        row = self.hand.row()
        return self.hand.put_block(ident, row, 0, rules), row

    def build(self):
        hand = self.hand
        words = self.geometry.words
        rows = self.geometry.rows
        number = iter(range(30, 64))

        def ident(family=IPV4):
            return (next(number), family)

        def root_log(item):
            return {(RAM_ROOT, fmt.root_index(item[1], item[0]))}

        item = self.add("reserved kind in the root entry", ident(), None)
        hand.root(item, (0b0010 << 10) | 5, 2, catch_all=900)
        self.cases[-1] = self.cases[-1][:2] + (root_log(item),)

        item = self.add("reserved kind in the IPv6 root entry", ident(IPV6), None)
        hand.root(item, (0b0111 << 10) | 1, 0)
        self.cases[-1] = self.cases[-1][:2] + (root_log(item),)

        item = self.add("reserved kind in a node's child", ident(), None)
        word = hand.word(1)
        hand.put_word(item, 1, word, raw_node((1, 0, 1), (0, 0, 0), [(0b0111 << 10) | 3] * 2))
        hand.root(item, fmt.node_ref(word), 1, catch_all=901)
        self.cases[-1] = self.cases[-1][:2] + ({(RAM_LEVEL0 + 1, word)},)

        item = self.add("node reference past the level in the root entry", ident(), None)
        hand.root(item, fmt.node_ref(words), 0)
        self.cases[-1] = self.cases[-1][:2] + (root_log(item),)

        item = self.add("leaf reference past the level in a node's child", ident(), None)
        word = hand.word(2)
        hand.put_word(item, 2, word, raw_node((3, 0, 1), (0, 0, 0), [fmt.leaf_ref(1023, 0)] * 2))
        hand.root(item, fmt.node_ref(word), 2)
        self.cases[-1] = self.cases[-1][:2] + ({(RAM_LEVEL0 + 2, word)},)

        # a word whose type does not fit: logged under the level that holds it, or the RAM that referred to it
        for name, data, kind in (("word of type 0", 0, "node"), ("word of type 3", 3 << 254, "node"),
                                 ("node reference to a leaf word", None, "node"),
                                 ("leaf reference to a node word", raw_node((1, 0, 1), (0, 0, 0), [0, 0]), "leaf")):
            item = self.add(name, ident(), None)
            word = hand.word(3)
            if data is None:
                descriptor, _ = self.block(item, [any_rule(1)])
                data = fmt.leaf_word([descriptor])
            hand.put_word(item, 3, word, data)
            ref = fmt.node_ref(word) if kind == "node" else fmt.leaf_ref(word, 0)
            hand.root(item, ref, 3)
            self.cases[-1] = self.cases[-1][:2] + ({(RAM_LEVEL0 + 3, word)} | root_log(item),)

        item = self.add("node word at level 7", ident(), None)
        word = hand.word(7)
        hand.put_word(item, 7, word, raw_node((1, 0, 1), (0, 0, 0), [0, 0]))
        hand.root(item, fmt.node_ref(word), 7, catch_all=902)
        self.cases[-1] = self.cases[-1][:2] + ({(RAM_LEVEL0 + 7, word)},)

        for name, cut_a, cut_b in (("cut A field code 5", (5, 0, 1), (0, 0, 0)),
                                   ("cut A width 0", (1, 0, 0), (2, 0, 2)),
                                   ("cut widths adding to 5", (1, 0, 3), (2, 0, 2)),
                                   ("cut A running past the protocol", (4, 6, 3), (0, 0, 0)),
                                   ("cut A offset past the address", (0, 127, 2), (0, 0, 0)),
                                   ("cut B field code 7", (1, 0, 1), (7, 0, 1)),
                                   ("cut B running past the source port", (1, 0, 1), (2, 15, 2))):
            item = self.add(name, ident(), None)
            word = hand.word(4)
            descriptor, _ = self.block(item, [any_rule(1)])
            leaf = hand.word(5)
            hand.put_word(item, 5, leaf, fmt.leaf_word([descriptor]))
            hand.put_word(item, 4, word, raw_node(cut_a, cut_b, [fmt.leaf_ref(leaf, 0)] * 16))
            hand.root(item, fmt.node_ref(word), 4)
            self.cases[-1] = self.cases[-1][:2] + ({(RAM_LEVEL0 + 4, word)},)

        for name, count, slot, descriptor in (("leaf word count 0", 0, 0, None), ("leaf word count 9", 9, 0, None),
                                              ("leaf slot at the count", 2, 2, None),
                                              ("descriptor of 0 rules", 1, 0, (None, 0, 0)),
                                              ("descriptor of 17 rules", 1, 0, (None, 0, 17)),
                                              ("block running past bank 15", 1, 0, (None, 10, 7)),
                                              ("block row past the rule RAM", 1, 0, (rows, 0, 1))):
            item = self.add(name, ident(), None)
            good, row = self.block(item, [any_rule(1), any_rule(2)])
            if descriptor is None:
                descriptors = [good] * 8
            else:
                descriptors = [(row if descriptor[0] is None else descriptor[0], descriptor[1], descriptor[2])]
            word = hand.word(6)
            hand.put_word(item, 6, word, raw_leaf(count, descriptors))
            hand.root(item, fmt.leaf_ref(word, slot), 6, catch_all=903)
            # a count or slot error is found in the leaf word against the root's reference, so either may be named
            logs = {(RAM_LEVEL0 + 6, word)} | (root_log(item) if descriptor is None else set())
            self.cases[-1] = self.cases[-1][:2] + (logs,)

        # rule rows: an invalid row above a matching one, and a row of the other family
        for name, rows_of in (("invalid row behind a matching bank", lambda row: [(0, fmt.rule_row(any_rule(1))),
                                                                                     (1, 0)]),
                              ("row of the other family", lambda row: [(0, fmt.rule_row(any_rule(1, IPV6)))])):
            item = self.add(name, ident(), None)
            row = hand.row()
            image = hand.image(item)
            for bank, data in rows_of(row):
                image.rows[(row, 14 + bank)] = data
            count = len(rows_of(row))
            word = hand.word(0)
            hand.put_word(item, 0, word, fmt.leaf_word([fmt.Descriptor(row, 14, count)]))
            hand.root(item, fmt.leaf_ref(word, 0), 0, catch_all=904)
            bad_bank = 14 + count - 1
            self.cases[-1] = self.cases[-1][:2] + ({(RAM_RULES, row * 16 + bad_bank)},)

        # legal edges next to the errors: a cut B field code ignored at width 0, a cut that ends at the field's end,
        # and sixteen children sharing one reference
        item = (next(number), IPV4)
        acl = Acl(IPV4, [make_rule(10, IPV4, v4("10.0.0.0"), 8, protocol=TCP), make_rule(20, IPV4, 0, 0,
                                                                                        v4("128.0.0.0"), 1),
                         wildcard_rule(30, IPV4)])
        descriptor, _ = self.block(item, acl.rules[:2])
        leaf = hand.word(2)
        hand.put_word(item, 2, leaf, fmt.leaf_word([descriptor]))
        node = hand.word(1)
        hand.put_word(item, 1, node, raw_node((4, 4, 4), (7, 100, 0), [fmt.leaf_ref(leaf, 0)] * 16))
        hand.root(item, fmt.node_ref(node), 1, catch_all=30)
        hand.set_acl(item, acl)
        self.valid[item] = acl


async def probe(top, vrfs, idents, rng):
    """One key per ACL, apart, so that each error gets a log entry of its own."""
    bench = top.bench
    for ident in idents:
        key = AclKey(ident[1], rng.getrandbits(32 if ident[1] == IPV4 else 128),
                     rng.getrandbits(32 if ident[1] == IPV4 else 128), TCP, rng.randrange(65536), 22)
        top.keys.offer(lookups(top, vrfs, ident[0], [key], expect=POISONED))
        await top.drain()
        await bench.cycles(20)


@cocotb.test()
async def format_errors(dut):
    """Every format error of the walk in its own ACL: reserved reference kinds, references past the level, words
    of the wrong type, a node at level 7, each illegal cut, leaf counts and slots, descriptors past the banks or
    the rows, an invalid row behind a matching bank and a row of the other family. Each key is poisoned, the
    catch-all never answers for it, the route answer is unchanged, and one key logs one format entry under the
    RAM that holds the word. Legal edges beside them answer from the rule list."""
    top = Top(dut, "format_errors", 411)
    bench = top.bench
    rng = top.rng
    routes = small_routes(top)
    await bring_up(top, routes)
    vrfs = vrfs_of(routes)
    cases = FormatCases(top)
    cases.build()
    await run(top, cases.hand.commands(top), "format cases")

    # one key per case, then the log
    logged = 0
    for first in range(0, len(cases.cases), 6):
        batch = cases.cases[first:first + 6]
        await probe(top, vrfs, [ident for _, ident, _ in batch], rng)
        entries = await top.error_log(limit=32)
        for name, ident, choices in batch:
            found = [entry for entry in entries if (entry[0], entry[1]) in choices and entry[2] == FORMAT
                     and not entry[3]]
            if not found:
                bench.error(f"{name}: no format entry from a lookup under {sorted(choices)}; log {entries}")
                continue
            entries.remove(found[0])
            logged += 1
            if len(choices) > 1:
                bench.notes.append(f"{name}: logged under RAM {found[0][0]} address {found[0][1]:#x}")
        bench.check(not entries, f"error log entries left that no case explains: {entries}")

    # many keys against every case and the legal edges, at full rate, with uRPF beside
    keys = []
    for _, ident, _ in cases.cases:
        family = ident[1]
        width = 32 if family == IPV4 else 128
        keys += lookups(top, vrfs, ident[0], [AclKey(family, rng.getrandbits(width), rng.getrandbits(width),
                                                    rng.randrange(256), rng.randrange(65536), rng.randrange(65536))
                                             for _ in range(8)], urpf_share=0.3)
    for (number, _), acl in cases.valid.items():
        keys += lookups(top, vrfs, number, keys_for(acl, rng, 30), urpf_share=0.3)
    rng.shuffle(keys)
    top.keys.rate = 1.0
    top.keys.offer(keys)
    await top.drain()
    await top.error_log(limit=64)
    await top.check_counters()
    bench.notes.append(f"{len(cases.cases)} format cases, {logged} logged as expected")
    top.finish()


def acl_commands(geometry, rng):
    """(code, description, beats, fetch errors) of every check of the three ACL commands."""
    words = geometry.words
    rows = geometry.rows
    good_row = fmt.rule_row(make_rule(1, IPV4, v4("10.0.0.0"), 8))

    def root(entry=0, extra=0, number=50, family=0):
        return [cmd.OP_ACL_ROOT | (number << 8) | (family << 14) | (entry << 64) | extra]

    # free words and rows, so that what a cut command writes before its fetch error changes no answer
    def word_write(level=1, first=words - 8, count=1, commit=0, extra=0):
        head = cmd.OP_ACL_WORDS | (commit << 8) | (level << 12) | (first << 16) | ((count - 1) << 32) | extra
        return [head] + [rng.getrandbits(256) for _ in range(count)]

    def row_write(rows_data, bank=0, row=rows - 3, commit=0, extra=0, count=None):
        count = len(rows_data) if count is None else count
        head = cmd.OP_RULE_ROWS | (commit << 8) | (bank << 12) | (row << 16) | ((count - 1) << 32) | extra
        stream = 0
        for index, data in enumerate(rows_data):
            stream |= data << (384 * index)
        beats = [(stream >> (256 * index)) & ((1 << 256) - 1) for index in range(-(-3 * len(rows_data) // 2))]
        return [head] + beats

    def ipv4_row(**fields):
        row = fmt.rule_row(make_rule(1, IPV4, v4("10.0.0.0"), 8))
        for name, (msb, lsb, value) in fields.items():
            row &= ~(((1 << (msb - lsb + 1)) - 1) << lsb)
            row |= value << lsb
        return row

    # an entry whose reference is empty would change the answers of a live ACL if it were written
    live = fmt.root_entry(0, 0)
    cases = [
        (OPCODE, "opcode 0x0c", [0x0C], None),
        (RESERVED, "root write bit 15", root(live, 1 << 15), None),
        (RESERVED, "root write bit 63", root(live, 1 << 63), None),
        (RESERVED, "root write bit 128", root(live, 1 << 128), None),
        (RESERVED, "root entry bit 34", root(live | (1 << 34)), None),
        (RESERVED, "root entry bit 63", root(live | (1 << 63)), None),
        (RESERVED, "word write bit 9", word_write(extra=1 << 9), None),
        (RESERVED, "word write bit 26", word_write(extra=1 << 26), None),
        (RESERVED, "word write bit 42", word_write(extra=1 << 42), None),
        (RESERVED, "word write bit 255 with level 8", word_write(level=8, extra=1 << 255), None),
        (LEVEL, "word write level 8", word_write(level=8), None),
        (LEVEL, "word write level 15 with its first word out of range", word_write(level=15, first=words), None),
        (WORD, "word write first word past the level", word_write(first=words), None),
        (WORD, "word write running past the level", word_write(first=words - 2, count=3), None),
        (WORD, "committed word write of 2 words past the level", word_write(first=words - 1, count=2, commit=1),
         None),
        (COUNT, "committed word write of 2 words", word_write(count=2, commit=1), None),
        (RESERVED, "row write bit 9", row_write([good_row], extra=1 << 9), None),
        (RESERVED, "row write bit 26", row_write([good_row], extra=1 << 26), None),
        (RESERVED, "row write bit 45", row_write([good_row], extra=1 << 45), None),
        (COUNT, "committed row write of 2 rows", row_write([good_row, good_row], commit=1), None),
        (COUNT, "committed row write of 2 rows with its first row out of range",
         row_write([good_row, good_row], row=rows, commit=1), None),
        (ROW, "row write first row past the RAM", row_write([good_row], row=rows), None),
        (ROW, "row write running past the last rule address", row_write([good_row] * 2, bank=15, row=rows - 1),
         None),
        (RESERVED, "row of type 2", row_write([ipv4_row(type=(383, 382, 2))]), None),
        (RESERVED, "row of type 3", row_write([ipv4_row(type=(383, 382, 3))]), None),
        (RESERVED, "row bit 256", row_write([ipv4_row(reserved=(275, 256, 1))]), None),
        (RESERVED, "row bit 275 with a length error", row_write([ipv4_row(reserved=(275, 256, 1 << 19),
                                                                          source=(380, 373, 40))]), None),
        (RULE, "IPv4 source length 33", row_write([ipv4_row(source=(380, 373, 33))]), None),
        (RULE, "IPv4 destination length 33", row_write([ipv4_row(destination=(372, 365, 33))]), None),
        (RULE, "IPv6 source length 129", row_write([ipv4_row(family=(381, 381, 1), source=(380, 373, 129))]),
         None),
        (RULE, "source ports 2 to 1", row_write([ipv4_row(low=(339, 324, 2), high=(323, 308, 1))]), None),
        (RULE, "destination ports 65535 to 0", row_write([ipv4_row(low=(307, 292, 65535), high=(291, 276, 0))]),
         None),
        (RULE, "second row of three with a bad port range",
         row_write([good_row, ipv4_row(low=(307, 292, 9), high=(291, 276, 8)), good_row]), None),
        (FETCH_SLVERR, "word write payload fetched with SLVERR", word_write(count=3), {2: SLVERR}),
        (FETCH_DECERR, "root write fetched with DECERR", root(live), {0: DECERR}),
        (FETCH_SLVERR, "row write second payload beat fetched with SLVERR", row_write([good_row] * 2), {2: SLVERR}),
    ]
    return cases


@cocotb.test()
async def malformed_acl_commands(dut):
    """Each malformed ACL command halts the ring with its code, opcode and index, the checks applied in the
    specification's order; lookups go on and a restart past the command resumes. A root write that would empty a
    live ACL leaves it answering, so nothing of a refused command is in force."""
    top = Top(dut, "malformed_acl_commands", 412)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    routes = small_routes(top, ipv6=120, ipv4=80)
    await bring_up(top, routes, int_enable=1 << defs.OM_INT_RING_HALT)
    vrfs = vrfs_of(routes)
    acl = Acl(IPV4, [make_rule(10, IPV4, v4("10.0.0.0"), 8, protocol=TCP), make_rule(20, IPV4)])
    await run(top, top.acl.load({(50, IPV4): acl}), "live ACL")
    keys = keys_for(acl, rng, 30)
    top.keys.rate = 0.2
    top.keys.source = lambda: lookups(top, vrfs, 50, [keys[rng.randrange(len(keys))]])[0]

    seen = set()
    cases = acl_commands(top.acl.geometry, rng)
    for code, description, beats, fetch_errors in cases:
        seen.add(code)
        bad = Command(beats[0] & 0xFF, beats, False, top.versions.latest, description)
        bad.expect = code
        index = ring.prod
        injected = []
        for number, response in (fetch_errors or {}).items():
            address = ring.cmd_base + BEAT_BYTES * ((index + number) % ring.cmd_beats)
            top.host.read_errors[address] = response
            injected.append(address)
        entries = await ring.post([bad])
        await top.expect_halt(entries[-1], code, description)
        for address in injected:
            top.host.read_errors.pop(address)
        await bench.cycles(rng.randint(0, 40))
        await top.restart((index + len(beats)) % ring.cmd_beats, description)
    top.keys.source = None
    await top.drain()

    # the ring runs again: a root commit after all of it
    changed = Acl(IPV4, [make_rule(15, IPV4, v4("10.0.0.0"), 8, protocol=TCP)])
    await run(top, top.acl.change((50, IPV4), changed), "after the halts")
    top.keys.offer(lookups(top, vrfs, 50, keys_for(changed, rng, 40)))
    await top.drain()
    await top.check_counters()
    bench.notes.append(f"{len(cases)} malformed ACL commands, codes {sorted(seen)}")
    top.finish()
