"""A reset in mid-traffic with classified keys and ACL commands in flight, and a classified key, an ACL_CTRL
write and a doorbell of ACL commands in the first cycles after it."""

import cocotb
from cocotb.triggers import Event

from model.omodel import commands as cmd
from model.omodel.acl import NO_MATCH_ANSWER, Acl, make_rule
from model.omodel.aclgen import generate_acl
from model.omodel.updates import initial_load

from tb import defs
from tb.acl import AclLookup, fmt, words_commands
from tb.env import LOOKUP_EN, RING_EN, Top
from tb.tables import IPV4, IPV6, Fib, route

from acl_helpers import TCP, Hand, bring_up, keys_for, lookups, run, small_routes, v4, vrfs_of

# the completion ring after the reset, one page above the command ring at its reset base
COMPLETION_BASE = 0x1000


@cocotb.test()
async def reset_in_classified_traffic(dut):
    """Classified keys at full rate and ACL changes under way when rst_n falls. During the sweep ACL_CTRL is set
    and ACL commands are posted; a classified key waits from the first cycle after the reset. It transfers once
    the sweep is done and answers no match, since every root entry is empty after the sweep; the commands posted
    during the sweep then load ACLs that later keys answer from. Both ring bases reset to 0, so the completion ring
    is moved off the command ring during the sweep, before any completion can be written."""
    top = Top(dut, "reset_in_classified_traffic", 441)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    routes = small_routes(top)
    await bring_up(top, routes)
    vrfs = vrfs_of(routes)
    acls = {(1, IPV4): generate_acl("acl", IPV4, 30, top.seed), (2, IPV6): generate_acl("ipc", IPV6, 20, top.seed)}
    await run(top, top.acl.load(acls), "ACL load")
    pools = {ident: keys_for(acl, rng, 40) for ident, acl in acls.items()}

    def source():
        ident = sorted(pools)[rng.randrange(len(pools))]
        pool = pools[ident]
        return lookups(top, vrfs, ident[0], [pool[rng.randrange(len(pool))]], urpf_share=0.3)[0]

    top.keys.rate = 1.0
    top.keys.source = source
    changed = generate_acl("acl", IPV4, 30, top.seed + 1)
    task = cocotb.start_soon(ring.post(top.acl.change((1, IPV4), changed)))
    await bench.until(lambda: len(top.sink.pending) > 40 and top.host.outstanding() >= 1, 20_000,
                      "classified keys and command fetches in flight")
    pending = len(top.sink.pending)

    # after the reset: one small table of routes and the ACLs, loaded by commands posted during the sweep
    after = [route(0, IPV4, "10.0.0.0/8", 0x108), route(0, IPV4, "192.0.2.0/24", 0x124),
             route(0, IPV6, "2001:db8::/32", 0x632), route(0, IPV6, "::/0", 0x600)]
    new_fib = Fib(after, top.geometry, seed=top.seed + 1)
    task.cancel()
    ring.writer.cancel()
    empty = top.versions.load([])
    loaded = top.versions.load(after)
    load = initial_load(new_fib, cookie=0x5EED)[0]
    for command in load.commands:
        command.version = loaded

    reset_done = Event()

    async def reset():
        await bench.reset(rng.randint(2, 6))
        reset_done.set()

    cocotb.start_soon(reset())
    await bench.cycles(1)
    ring.table_reset(empty)
    top.acl_cleared(empty)
    ring.restart_software(0, 4, COMPLETION_BASE, 2)
    top.keys.source = None
    top.keys.queue.clear()
    first = [AclLookup(0, IPV4, v4("10.1.2.3"), number=1, acl_source=v4("198.51.100.7"), protocol=TCP,
                       source_port=1234, destination_port=22, acl_expect={NO_MATCH_ANSWER}),
             AclLookup(0, IPV6, 0x20010DB8 << 96, number=2, acl_source=1 << 120, protocol=17, source_port=53,
                       destination_port=53, acl_expect={NO_MATCH_ANSWER})]
    top.keys.offer(first)
    await reset_done.wait()
    released = bench.reset_edge
    # ACL_CTRL in the first cycle the register port takes a write, while the sweep runs
    enable = top.csr.start_write(defs.OM_REG_ACL_CTRL, 1 << defs.OM_ACL_CTRL_ENABLE)
    completion_base = top.csr.start_write(defs.OM_REG_CPL_BASE_LO, COMPLETION_BASE)
    lookup_enable = top.csr.start_write(defs.OM_REG_CTRL, LOOKUP_EN | RING_EN)
    top.ctrl = LOOKUP_EN | RING_EN
    loaded_acls = {(1, IPV4): generate_acl("fw", IPV4, 20, top.seed + 2)}
    # the ring after the reset has its reset size of 16 beats
    acl_commands = top.acl.load(loaded_acls, version=loaded, beats_max=12)
    posting = cocotb.start_soon(ring.post(load.commands + acl_commands, opaque=True))
    while not (await top.status()) >> defs.OM_STATUS_INIT_DONE & 1:
        if bench.edge - released > 9000:
            bench.fail("STATUS.INIT_DONE still 0 9000 cycles after reset")
    bench.check(all(access.done and access.response == 0 for access in (enable, completion_base, lookup_enable)),
                "a register write during the sweep was not answered OKAY")
    await posting
    await run(top, [], "after the reset")
    ring.start_writer()
    edges = [lookup.edge for lookup in first]
    bench.check(all(edge > released for edge in edges), f"first keys transferred at {edges}")
    bench.notes.append(f"reset with {pending} keys in flight; first keys after it at edges {edges}, released at "
                       f"{released}")

    # the loaded ACL and the empty one, under keys
    keys = lookups(top, [0], 1, keys_for(loaded_acls[(1, IPV4)], rng, 60), urpf_share=0.3)
    keys += lookups(top, [0], 2, keys_for(acls[(2, IPV6)], rng, 20))
    rng.shuffle(keys)
    top.keys.rate = 1.0
    top.keys.offer(keys)
    await top.drain()
    await top.report_errors()
    top.finish()


# the reset row: resets at these cycles after a tree stream starts, with the blocker's keys in every cycle, and
# after only the trees' root commits are posted, so that the reset meets them queued or waiting for their tokens
RESET_DELAYS = ((40, False), (160, False), (420, False), (900, False), (1600, False), (15, True), (25, True),
                (35, True))
# ACLs loaded by the commands posted during the sweep, each a leaf root at level l on the last word of the level,
# whose block is a rule at the last row; and one IPv6 ACL at root index 127
EDGE_NUMBER = 56
LATE_NUMBER = 52
STALE_NUMBER = 55


def edge_set(top, rng):
    """Leaf roots on the last words of every level, blocks on the last row of the rule RAM, and the last root
    index: (Hand-like image, {ident: Acl}, {ident: root entry})."""
    geometry = top.acl.geometry
    space = top.acl.space
    image = fmt.AclImageData(geometry)
    lists = {}
    roots = {}
    last_word = geometry.words - 1
    last_row = geometry.rows - 1
    space.used_rows.add(last_row)
    idents = [(EDGE_NUMBER + level, IPV4, level, last_word, 15 - level) for level in range(8)]
    idents.append((63, IPV6, 0, last_word - 1, 7))
    for number, family, level, word, bank in idents:
        space.used_words[level].add(word)
        rule = make_rule(200 + number, family, destination_ports=(0, 40000))
        image.rows[(last_row, bank)] = fmt.rule_row(rule)
        image.words[(level, word)] = fmt.leaf_word([fmt.Descriptor(last_row, bank, 1)])
        roots[(number, family)] = fmt.root_entry(fmt.leaf_ref(word, 0), level)
        lists[(number, family)] = Acl(family, [rule])
    return image, lists, roots


def any_key(rng, family, number, classify=True):
    width = 32 if family == IPV4 else 128
    return AclLookup(0, family, rng.getrandbits(width), number=number, acl_source=rng.getrandbits(width),
                     protocol=rng.choice((TCP, 17)), source_port=rng.randrange(65536),
                     destination_port=rng.randrange(65536), classify=classify)


@cocotb.test()
async def reset_edges_in_acl_writes(dut):
    """rst_n falls at five points of a stream of ACL words, rule rows and root commits that waits behind full posted
    queues, with a blocker's keys in every cycle. During each sweep the ring is set up again and commands are
    posted that write the last word of every level, the last row and the last root index, and a key of each root entry but one
    waits for the port; another command is rung as soon as a read of STATUS shows INIT_DONE. Every
    root entry must answer empty until its own commit, every word and row written after the reset must answer once
    linked, and a leaf word written only before the reset must read as cleared (poison), not as the write."""
    from test_top_acl_queues import BLOCKER, FANS, Layout, stream_commands

    top = Top(dut, "reset_edges_in_acl_writes", 442, cmd_size=13)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    routes = small_routes(top)
    await bring_up(top, routes, bubble=4)
    vrfs = vrfs_of(routes)
    bench.notes.append(f"first clearing sweep seen in {top.sweep_cycles} cycles")
    cmd_base, cmd_size, cpl_base, cpl_size = ring.cmd_base, ring.cmd_size, ring.cpl_base, ring.cpl_size
    first_edges = []
    figures = []
    cut = []

    for turn, (delay, roots_only) in enumerate(RESET_DELAYS):
        # the blocker, then a stream of two trees that waits behind its keys
        blocker = Acl(IPV4, [make_rule(10 + index, IPV4, 0, 0, 0xFE000000, 7,
                                       destination_ports=(1000 * index, 1000 * index + 999)) for index in range(16)])
        hand = Hand(top)
        hand.chain(BLOCKER, blocker, 7, 0)
        await run(top, hand.commands(top), "blocker")
        await top.set_acl_enable(True)

        def blocker_key():
            return AclLookup(0, IPV4, 0xFE000000 | rng.getrandbits(25),
                             number=BLOCKER[0], acl_source=rng.getrandbits(32), protocol=rng.randrange(256),
                             source_port=rng.randrange(65536), destination_port=rng.randrange(17000))

        top.keys.rate = 1.0
        top.keys.source = blocker_key
        layout = Layout(top)
        fans = {}
        for ident, start, widths in (FANS[2], FANS[4]):
            fans[ident] = layout.fan(ident, start, widths)
        version = top.versions.acls.commit(dict(layout.lists))
        stream = [] if roots_only else stream_commands(rng, layout.image, top.acl.geometry)
        stream += [cmd.acl_root_write(number, family, layout.roots[(number, family)], version=version,
                                      note=f"ACL {number} root") for number, family in sorted(layout.roots)]
        top.acl._shadow(stream)
        # a leaf word at level 7 that only the stream before the reset writes, and the row its descriptor names
        stale_level = FANS[4][1] + 2
        stale_word = fans[FANS[4][0]][0][rng.randrange(128)]
        stale_place = fmt.leaf_descriptor(layout.image.words[(stale_level, stale_word)], 0)
        first_index = ring.prod
        beats_before = top.host.beats_read
        posting = cocotb.start_soon(ring.post(stream))
        await bench.cycles(delay)
        passed = (await top.csr.read(defs.OM_REG_CMD_CONS) - first_index) % ring.cmd_beats
        fetched = top.host.beats_read - beats_before
        in_flight = len(top.sink.pending)
        total = sum(len(command.beats) for command in stream)
        if not roots_only:
            bench.check(passed < total, f"turn {turn}: the stream of {total} beats was done before the reset")
            cut.append(fetched > passed)

        # reset in mid-stream
        posting.cancel()
        ring.writer.cancel()
        empty = top.versions.load([])
        reset_done = Event()

        async def reset():
            await bench.reset(rng.randint(2, 6))
            reset_done.set()

        cocotb.start_soon(reset())
        await bench.cycles(1)
        ring.table_reset(empty)
        top.acl_cleared(empty)
        top.versions.acls.image = top.acl.memory
        ring.restart_software(cmd_base, cmd_size, cpl_base, cpl_size)
        top.keys.source = None
        top.keys.queue.clear()
        # a key of every root entry waits from the reset on; they transfer from the first cycle after the sweep
        # (the stale ACL's root is committed to a cleared word, which the model gives only once it is in force)
        waiting = [any_key(rng, family, number) for family in (IPV4, IPV6) for number in range(64)
                   if (number, family) != (STALE_NUMBER, IPV4)]
        rng.shuffle(waiting)
        top.keys.offer(waiting)
        await reset_done.wait()
        released = bench.reset_edge

        # during the sweep: the ring, ACL_CTRL and LOOKUP_EN, then the commands that write the edge set
        await ring.configure()
        await top.csr.write(defs.OM_REG_BUBBLE, 4)
        await top.set_acl_enable(True)
        await top.set_ctrl(LOOKUP_EN | RING_EN)
        image, lists, roots = edge_set(top, rng)
        image.rows[(stale_place.row, stale_place.bank)] = fmt.rule_row(make_rule(300, IPV4))
        top.acl.space.used_rows.add(stale_place.row)
        version = top.versions.acls.commit(dict(lists))
        edge_commands = words_commands(image, version, "edge set", beats_max=8)
        edge_commands += [cmd.acl_root_write(number, family, roots[(number, family)], version=version,
                                             note=f"ACL {number} root") for number, family in sorted(roots)]
        stale_ident = (STALE_NUMBER, IPV4)
        top.acl.space.used_words[stale_level].add(stale_word)
        version = top.versions.acls.commit({stale_ident: None})
        edge_commands.append(cmd.acl_root_write(STALE_NUMBER, IPV4,
                                                fmt.root_entry(fmt.leaf_ref(stale_word, 0), stale_level),
                                                version=version, note="root of the stale leaf word"))
        top.acl._shadow(edge_commands)
        sweeping = (await top.status()) >> defs.OM_STATUS_INIT_DONE & 1 == 0
        bench.check(sweeping, f"turn {turn}: the sweep was over before the commands were posted, so the doorbell "
                              "was not rung during it")
        entries = await ring.post(edge_commands)
        while not (await top.status()) >> defs.OM_STATUS_INIT_DONE & 1:
            if bench.edge - released > 9000:
                bench.fail("STATUS.INIT_DONE still 0 9000 cycles after reset")
        # one more ACL in the cycles right after INIT_DONE is seen
        late_ident = (LATE_NUMBER, IPV4)
        late_word = top.acl.space.take_words(3, 1)[0]
        late_row = top.acl.space.take_rows(1)[0]
        late_rule = make_rule(400, IPV4, protocol=TCP)
        version = top.versions.acls.commit({late_ident: Acl(IPV4, [late_rule])})
        late = [cmd.rule_row_write(0, late_row, [fmt.rule_row(late_rule)], version=version, note="late row"),
                cmd.acl_word_write(3, late_word, [fmt.leaf_word([fmt.Descriptor(late_row, 0, 1)])],
                                   version=version, note="late leaf word"),
                cmd.acl_root_write(LATE_NUMBER, IPV4, fmt.root_entry(fmt.leaf_ref(late_word, 0), 3),
                                   version=version, note="late root")]
        top.acl._shadow(late)
        seen = bench.edge
        late_entries = await ring.post(late)
        ring.start_writer()
        await run(top, [], f"turn {turn} after the reset")
        await top.drain()
        # the stale leaf word was cleared by the sweep, so its walk meets a word of type 0
        top.acl.book.poisoned[stale_ident] = True
        edges = sorted(lookup.edge for lookup in waiting)
        first_edges.append(edges[0] - released)
        figures.append(f"turn {turn}: reset {delay} cycles into the stream with {in_flight} keys in flight and "
                       f"{fetched} of {total} beats fetched and {passed} passed, first waiting key {edges[0] - released} cycles after the release, INIT_DONE "
                       f"seen {seen - released} cycles after it, late command rung at edge {seen}")
        bench.check(all(edge > released for edge in edges), f"turn {turn}: waiting keys transferred at {edges[:4]}")
        bench.check(late_entries[-1].fetched_edge is not None, f"turn {turn}: the late command was never fetched")

        # every ACL written after the reset answers, the stale leaf word reads cleared, the others are empty
        keys = []
        for number, family in sorted(lists):
            keys += [any_key(rng, family, number) for _ in range(6)]
        keys += [any_key(rng, IPV4, STALE_NUMBER) for _ in range(4)]
        keys += [any_key(rng, IPV4, LATE_NUMBER) for _ in range(6)]
        keys += [any_key(rng, family, number) for family in (IPV4, IPV6) for number in range(0, 64, 3)]
        rng.shuffle(keys)
        before = list(top.scoreboard.acl_statuses)
        top.keys.offer(keys)
        await top.drain()
        statuses = [now - then for now, then in zip(top.scoreboard.acl_statuses, before)]
        bench.check(statuses[1] and statuses[2] and statuses[3], f"turn {turn}: ACL answers after the reset "
                                                                 f"{statuses}, match, no match and poison expected")
        top.acl.book.poisoned.pop(stale_ident, None)
        top.acl.fence_done()

    bench.notes.extend(figures)
    bench.check(sum(cut) >= 3, f"the reset found fetched commands of the stream not yet executed in only {sum(cut)} "
                               "turns")
    await top.report_errors()
    top.finish()
