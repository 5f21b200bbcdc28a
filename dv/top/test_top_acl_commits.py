"""ACL changes under lookups: a route change and an ACL change committed under one token, trees rebuilt into free
words and linked by a root commit or an in-place root node commit, committed rule row repairs, and the review's
case of a rule that must change through new blocks rather than in place."""

import cocotb

from model.omodel import commands as cmd
from model.omodel.acl import Acl, AclAnswer, AclKey, make_rule
from model.omodel.aclgen import generate_acl
from model.omodel.aclimage import AclMemory, RepairRuleError

from tb.acl import MATCH, fmt, result_answer, words_commands
from tb.env import Top
from tb.tables import IPV4, IPV6, Planner, plan, route

from acl_helpers import (TCP, Hand, bring_up, chain_list, fence, keys_for, lookups, run, small_routes, v4,
                         vrfs_of)

ROUNDS = 3
SIZE = 28
KINDS = {(2, IPV4): "acl", (3, IPV6): "ipc", (4, IPV4): "fw"}


def with_default(routes, vrf, result):
    kept = [item for item in routes if not (item.vrf == vrf and item.family == IPV4 and item.length == 0)]
    return kept + [route(vrf, IPV4, "0.0.0.0/0", result)]


def renumbered(acl, step):
    return Acl(acl.family, [rule._replace(number=rule.number + step) for rule in acl.rules])


class Pairs:
    """Route and ACL answers of every result, by the key's transfer edge."""

    def __init__(self, top):
        self.seen = []
        inner = top.sink.on_result

        def result(lookup, data, edge):
            self.seen.append((lookup, data & ((1 << 30) - 1), result_answer(data)))
            inner(lookup, data, edge)

        top.sink.on_result = result


@cocotb.test()
async def route_and_acl_under_one_token(dut):
    """A VRF default change and an ACL change, both committed behind the ACL's new level-0 node word, so that they
    join one group: the node word lands only in a forced bubble, because every key reads level 0, and the two
    commits then join while keys are admitted. No key may see one change without the other."""
    top = Top(dut, "route_and_acl_under_one_token", 431)
    bench = top.bench
    rng = top.rng
    vrf = 0
    routes = with_default(small_routes(top), vrf, 0x70000)
    fib = await bring_up(top, routes)
    planner = Planner(fib)
    default = next(item for item in routes if item.vrf == vrf and item.family == IPV4 and item.length == 0)

    ident = (9, IPV4)
    acl = chain_list(IPV4, 1, rng)
    hand = Hand(top)
    hand.chain(ident, acl, 1, 0)
    other = (10, IPV4)
    hand.chain(other, chain_list(IPV4, 2, rng), 2, 0)
    await run(top, hand.commands(top), "level-0 chains")

    # keys in the chain's region that the VRF default answers
    keys = []
    while len(keys) < 400:
        key = AclKey(IPV4, rng.getrandbits(32), (1 << 31) | rng.getrandbits(31), TCP, rng.randrange(65536), 80)
        if top.versions.answer(vrf, IPV4, key.destination, top.versions.latest)[1] == 0:
            keys.append(key)
    pairs = Pairs(top)
    stream = keys * 40
    position = [0]

    def next_key():
        position[0] += 1
        key = stream[position[0] % len(stream)]
        number = ident[0] if position[0] % 3 else other[0]
        return lookups(top, [vrf], number, [key])[0]

    top.keys.rate = 1.0
    top.keys.source = next_key
    await bench.cycles(200)
    current = default
    mixed = 0
    checked = 0
    for round_number in range(ROUNDS):
        # the new tree's leaf word and rows first, under a fence of their own
        new_acl = renumbered(acl, 100 * (round_number + 1))
        change = Hand(top)
        change.chain(ident, new_acl, 1, 0)
        image = change.image(ident)
        node_words = {place: data for place, data in image.words.items() if place[0] == 0}
        early = fmt.AclImageData(image.geometry, rows=dict(image.rows),
                                 words={place: data for place, data in image.words.items() if place[0] != 0})
        await run(top, words_commands(early, top.versions.latest, "new leaf"), "new leaf")

        updated = current._replace(result=current.result + 1)
        batches = plan(planner, top.versions, [(True, updated)])
        route_commands = [command for batch in batches for command in batch.commands if command.opcode != cmd.OP_FENCE]
        bench.check(len(route_commands) == 1 and route_commands[0].opcode == cmd.OP_ENTRY,
                    f"the VRF default change planned as {[command.note for command in route_commands]}")
        version = top.versions.latest
        top.versions.acls.commit({ident: new_acl}, version=version)
        entry = image.roots[fmt.root_index(IPV4, ident[0])]
        late = fmt.AclImageData(image.geometry, words=node_words)
        commands = words_commands(late, version, "new root node") + route_commands
        commands.append(cmd.acl_root_write(ident[0], IPV4, entry, version=version, note="ACL root"))
        start = len(pairs.seen)
        await top.ring.run_batches([cmd.Batch(commands=commands + [fence(top, "one token")])])
        await bench.cycles(150)

        old = (current.result, AclAnswer(MATCH, acl.rules[0].number))
        new = (updated.result, AclAnswer(MATCH, new_acl.rules[0].number))
        sides = {old: 0, new: 0}
        for lookup, route_bits, answer in pairs.seen[start:]:
            if lookup.number != ident[0] or lookup.protocol != TCP:
                continue
            index = route_bits & ((1 << 20) - 1)
            seen = (index, answer)
            if seen in (old, new):
                checked += 1
                sides[seen] += 1
            elif index in (old[0], new[0]) and answer in (old[1], new[1]):
                mixed += 1
                if mixed <= 5:
                    bench.error(f"round {round_number}: key {lookup.describe()} at edge {lookup.edge} saw result "
                                f"{index:#x} with rule {answer.rule}: one change of the group without the other")
        bench.check(all(sides.values()), f"round {round_number}: keys of the old and the new version {sides}, "
                                         "both are needed around the token")
        current = updated
        acl = new_acl
        top.acl.fence_done()
    top.keys.source = None
    await top.drain()
    bench.check(checked > 100, f"only {checked} keys saw both answers of one version")
    bench.notes.append(f"{checked} keys saw route and ACL answers of one version, {mixed} saw a mix")
    await top.check_counters()
    top.finish()


def dr34_lists():
    first = Acl(IPV4, [make_rule(10, IPV4, v4("10.1.1.0"), 24, destination_ports=(22, 22), protocol=TCP),
                       make_rule(20, IPV4, v4("10.0.0.0"), 8, destination_ports=(22, 22), protocol=TCP)])
    second = Acl(IPV4, [make_rule(10, IPV4, v4("10.1.0.0"), 16, destination_ports=(22, 22), protocol=TCP),
                        make_rule(20, IPV4, v4("10.0.0.0"), 8, destination_ports=(22, 22), protocol=TCP)])
    return first, second


@cocotb.test()
async def changes_under_lookups(dut):
    """ACLs of both families changed again and again under full-rate keys, each change built into free words and
    rows and linked by one commit (the root entry, or the old root node word rewritten in place), some emptied and
    loaded again, rule rows repaired by committed writes of their own contents, and fences that free the old
    words; and the review's case: rule 10 widened from 10.1.1.0/24 to 10.1.0.0/16 through new blocks moves key
    10.1.2.5 from rule 20 to rule 10 at one token, while the model refuses the same change as a committed row."""
    top = Top(dut, "changes_under_lookups", 432)
    bench = top.bench
    rng = top.rng
    routes = small_routes(top)
    await bring_up(top, routes)
    vrfs = vrfs_of(routes)

    first, second = dr34_lists()
    # lists of one kind and size keep their catch-all number, so that a new tree may go into the old root node in place
    acls = {(1, IPV4): first}
    acls.update({ident: generate_acl(kind, ident[1], SIZE, top.seed) for ident, kind in KINDS.items()})
    await run(top, top.acl.load(acls), "ACL load")

    # the model refuses a committed row that widens rule 10, and takes one that repairs it
    model = AclMemory(top.acl.geometry, repair_only=True)
    model.load(top.acl.memory)
    place = next(place for place, data in top.acl.memory.rows.items()
                 if fmt.row_fields(data).number == 10 and fmt.row_fields(data).source_length == 24)
    widened = fmt.rule_row(second.rules[0])
    refused = False
    try:
        model.execute(cmd.rule_row_write(place[1], place[0], [widened], commit=True).beats)
    except RepairRuleError:
        refused = True
    bench.check(refused, "the model took a committed rule row that changes the rule's prefix")
    bench.check(model.execute(cmd.rule_row_write(place[1], place[0], [top.acl.memory.rows[place]],
                                                 commit=True).beats) == 0, "the model refused a repair")

    def key_source():
        ident = idents[rng.randrange(len(idents))]
        if ident == (1, IPV4) and rng.random() < 0.5:
            key = AclKey(IPV4, v4("10.1.2.5") + rng.randrange(200), rng.getrandbits(32), TCP, rng.randrange(65536),
                         22)
        else:
            pool = pools[ident]
            key = pool[rng.randrange(len(pool))]
        return lookups(top, vrfs, ident[0], [key], urpf_share=0.2)[0]

    idents = sorted(acls)
    pools = {ident: keys_for(acl, rng, 60) for ident, acl in acls.items()}
    top.keys.rate = 0.5
    top.keys.source = key_source
    await bench.cycles(300)

    # the review's case, through new blocks and one commit
    await run(top, top.acl.change((1, IPV4), second), "rule 10 widened")
    await bench.cycles(300)

    # a stream of changes, repairs and fences
    for step in range(10):
        ident = idents[rng.randrange(len(idents))]
        number, family = ident
        commands = []
        choice = rng.random()
        if choice < 0.15 and ident != (1, IPV4) and acls[ident] is not None:
            commands += top.acl.drop(ident)
            acls[ident] = None
        elif choice < 0.3 and acls[ident] is not None and top.acl.placed[ident].image.rows:
            commands += top.acl.repair(ident)
        else:
            acl = generate_acl(KINDS.get(ident, "acl"), family, SIZE, top.seed * 100 + step)
            commands += top.acl.change(ident, acl, in_place=step % 3 != 0)
            acls[ident] = acl
            pools[ident] = keys_for(acl, rng, 40)
        if rng.random() < 0.5:
            await run(top, commands, f"step {step}")
        else:
            await top.ring.post(commands)
            await run(top, [], f"step {step} fence")
        await bench.cycles(rng.randint(0, 200))
    top.keys.source = None
    await top.drain()
    bench.check(top.acl.in_place and top.acl.root_commits,
                f"{top.acl.in_place} in-place root node commits and {top.acl.root_commits} root commits")
    bench.notes.append(f"{top.acl.builds} trees built, {top.acl.in_place} linked in place, {top.acl.root_commits} "
                       "by their root entries")
    await top.check_counters()
    top.finish()
