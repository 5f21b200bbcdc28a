"""Classification at the edges of every key field, empty and catch-all-only ACLs, keys without the request and
with classification disabled, sources read for keys with and without uRPF, and trees of every depth and block
size, against the first-match classifier over the rule lists."""

import cocotb

from model.omodel.acl import Acl, AclAnswer, AclKey, classify, wildcard_rule
from model.omodel.aclgen import generate_acl

from tb.acl import MATCH, AclLookup, fmt
from tb.env import Top
from tb.tables import IPV4, IPV6

from acl_helpers import (TCP, Hand, bring_up, chain_list, dr31_list, edge_list, keys_for, lookups, nested_nine,
                         nested_point_keys, run, sixteen_blocks, small_routes, v4, vrfs_of)

NEVER_WRITTEN = 40


async def drain(top, keys, rate=1.0):
    top.keys.rate = rate
    top.keys.offer(keys)
    await top.drain(limit=40 * len(keys) + 5000)


def statuses_seen(top):
    return list(top.scoreboard.acl_statuses)


@cocotb.test()
async def field_edges(dut):
    """Rules at the edges of every field in both families, keys on and just past each edge, a catch-all, an
    ACL written empty, one with only a catch-all and one never written; keys without the request and with
    ACL_CTRL.ENABLE toggled under traffic; keys with uRPF beside them; and the review's case of keys with and
    without uRPF back to back whose answers depend on the source alone."""
    top = Top(dut, "field_edges", 401)
    bench = top.bench
    rng = top.rng
    routes = small_routes(top)
    await bring_up(top, routes)
    vrfs = vrfs_of(routes)

    acls = {(1, IPV4): edge_list(IPV4, rng), (1, IPV6): edge_list(IPV6, rng),
            (4, IPV4): edge_list(IPV4, rng, catch_all=9000), (4, IPV6): edge_list(IPV6, rng, catch_all=9001),
            (2, IPV4): Acl(IPV4, ()), (5, IPV6): Acl(IPV6, [wildcard_rule(7, IPV6)]),
            (3, IPV4): dr31_list(), (63, IPV6): generate_acl("acl", IPV6, 24, top.seed),
            (0, IPV4): generate_acl("fw", IPV4, 24, top.seed)}
    await run(top, top.acl.load(acls), "ACL load")

    keys = []
    for (number, family), acl in acls.items():
        source = acls[(1, family)] if not acl.rules else acl
        keys += lookups(top, vrfs, number, keys_for(source, rng, 20), urpf_share=0.3)
    keys += lookups(top, vrfs, NEVER_WRITTEN, keys_for(acls[(1, IPV4)], rng, 10))
    rng.shuffle(keys)
    await drain(top, keys)

    # without the request the fields are ignored
    keys = lookups(top, vrfs, 1, keys_for(acls[(1, IPV4)], rng, 30), classify=False)
    await drain(top, keys)
    bench.check(top.scoreboard.acl_statuses[0] >= len(keys), "keys without the request were classified")

    # ACL_CTRL.ENABLE toggled while keys flow in every cycle; each key takes the value of its stage 0
    keys = lookups(top, vrfs, 4, keys_for(acls[(4, IPV4)], rng, 150), urpf_share=0.2)
    top.keys.rate = 1.0
    top.keys.offer(keys)
    enabled = True
    while not top.keys.idle():
        await bench.cycles(rng.randint(1, 40))
        enabled = not enabled
        await top.set_acl_enable(enabled)
    await top.set_acl_enable(True)
    await top.drain()
    bench.check(top.scoreboard.acl_ctrl.writes >= 4, "ACL_CTRL was written too few times under traffic")

    # the same source field read for a key with uRPF and one without, back to back
    denied = AclKey(IPV4, v4("198.51.100.7"), v4("192.0.2.10"), TCP, 49152, 22)
    permitted = AclKey(IPV4, v4("203.0.113.9"), v4("192.0.2.10"), TCP, 49152, 22)
    for key, rule in ((denied, 5), (permitted, 9)):
        bench.check(classify(acls[(3, IPV4)], key) == AclAnswer(MATCH, rule), f"rule {rule} key disagrees")
    keys = []
    for index in range(200):
        key = denied if index % 2 == 0 else permitted
        urpf = index % 4 in (1, 2)
        keys.append(AclLookup(vrfs[0], IPV4, key.destination, source=key.source if urpf else None, number=3,
                              acl_source=key.source, protocol=TCP, source_port=key.source_port,
                              destination_port=22, acl_expect={AclAnswer(MATCH, 5 if key is denied else 9)}))
    await drain(top, keys)

    await top.report_errors()
    await top.check_counters()
    counts = statuses_seen(top)
    bench.check(all(counts[:3]) and not counts[3], f"ACL statuses seen {counts}: not classified, match and no match "
                                                   "expected, poison never")
    top.finish()


@cocotb.test()
async def tree_shapes(dut):
    """Hand-made trees with roots at several levels and one to seven node levels, one with its leaf word at
    level 7 under a root at level 0; a leaf root at level 0; a node of 16 distinct children over two fields
    whose blocks hold 1 to 16 rules, the largest over all sixteen banks; and the builder's tree of the review's
    nine nested rules with filler."""
    top = Top(dut, "tree_shapes", 402)
    bench = top.bench
    rng = top.rng
    routes = small_routes(top)
    await bring_up(top, routes)
    vrfs = vrfs_of(routes)

    hand = Hand(top)
    lists = {}
    for number, (nodes, start) in enumerate([(1, 0), (2, 1), (2, 0), (3, 1), (4, 1), (5, 1), (6, 0), (7, 0)]):
        family = IPV6 if number % 3 == 2 else IPV4
        ident = (10 + number, family)
        acl = chain_list(family, nodes, rng, catch_all=500 if number % 2 else None)
        hand.chain(ident, acl, nodes, start, catch_all=acl.rules[-1].number if number % 2 else None,
                   bank=16 - len([rule for rule in acl.rules if not rule.is_wildcard()]) if number == 7 else 0)
        lists[ident] = acl

    # a leaf root at level 0
    ident = (21, IPV6)
    acl = Acl(IPV6, sixteen_blocks(IPV6, rng).rules[:5])
    row = hand.row()
    descriptor = hand.put_block(ident, row, 3, acl.rules)
    word = hand.word(0)
    hand.put_word(ident, 0, word, fmt.leaf_word([descriptor]))
    hand.set_acl(ident, acl)
    hand.root(ident, fmt.leaf_ref(word, 0), 0)
    lists[ident] = acl

    # sixteen children, blocks of 1 to 16 rules right-aligned in their rows
    ident = (20, IPV4)
    acl = sixteen_blocks(IPV4, rng)
    hand.set_acl(ident, acl)
    descriptors = []
    position = 0
    for child in range(16):
        members = acl.rules[position:position + child + 1]
        position += child + 1
        descriptors.append(hand.put_block(ident, hand.row(), 16 - len(members), members))
    leaf_words = [hand.word(4), hand.word(4)]
    for half in range(2):
        hand.put_word(ident, 4, leaf_words[half], fmt.leaf_word(descriptors[8 * half:8 * half + 8]))
    node = hand.word(3)
    refs = [fmt.leaf_ref(leaf_words[child // 8], child % 8) for child in range(16)]
    hand.put_word(ident, 3, node, fmt.node_word([fmt.NodeCut(3, 0, 2), fmt.NodeCut(4, 6, 2)], refs))
    hand.root(ident, fmt.node_ref(node), 3)
    lists[ident] = acl
    await run(top, hand.commands(top), "hand trees")

    nested = {(22, IPV4): nested_nine(extra=40, rng=rng)}
    await run(top, top.acl.load(nested), "nested rules")
    lists.update(nested)

    keys = []
    for (number, family), acl in lists.items():
        keys += lookups(top, vrfs, number, keys_for(acl, rng, 15), urpf_share=0.2)
    keys += lookups(top, vrfs, 22, nested_point_keys(rng, 40))
    rng.shuffle(keys)
    await drain(top, keys)

    await top.report_errors()
    await top.check_counters()
    top.finish()
