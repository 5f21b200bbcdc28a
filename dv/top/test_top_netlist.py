"""A short run through the ports for the synthesized netlist: a small table with a quarter of its routes pointing
at ECMP groups and two small ACLs, loaded through the command ring, fenced route, group and ACL changes under
lookups, and lookups before and after them, about half of them with uRPF and most of them classified, checked
against the brute force, its resolution through the groups and the first-match classifier."""

import os

import cocotb

from model.omodel import aclgen
from model.omodel import commands as cmd

from tb import defs
from tb.acl import AclLookup, keys_in_rules
from tb.env import LOOKUP_EN, RING_EN, Top
from tb.tables import (Fib, KeyStream, Planner, ecmp, generate_table, group_routes, plan, random_keys,
                       random_updates, sample_keys, with_sources)

IPV6_ROUTES = int(os.environ.get("NETLIST_IPV6_ROUTES", "300"))
IPV4_ROUTES = int(os.environ.get("NETLIST_IPV4_ROUTES", "100"))
KEYS = int(os.environ.get("NETLIST_KEYS", "1500"))
ROUNDS = int(os.environ.get("NETLIST_ROUNDS", "4"))
UPDATES = int(os.environ.get("NETLIST_UPDATES", "8"))
GROUPS = int(os.environ.get("NETLIST_GROUPS", "24"))
URPF_SHARE = 0.5
GROUP_SHARE = 0.25
SIZE_MOST = 40
EMPTY_GROUPS = 4
UNWRITTEN_GROUPS = 2
EMPTY_SHARE = 0.15
# group changes of each round: two new slot blocks and two member words rewritten in place
ROUND_CHANGES = ("place", "move", "place", "move")
# (number, family, rules) of the ACLs of each kind; every round builds one of them again from a new list. The
# ipc-like list has no catch-all, so its keys also get no match.
ACLS = {"acl": ((1, 0, 24),), "fw": ((2, 0, 16),), "ipc": ((3, 1, 16),)}
CLASSIFY_SHARE = 0.8


def group_size(rng):
    pick = rng.random()
    if pick < 0.15:
        return rng.choice((1, 2, 3))
    if pick < 0.6:
        return rng.randint(1, 12)
    return rng.randint(13, SIZE_MOST)


class Groups:
    """The groups of the test: groups with members, groups written empty and groups never written (empty after
    the clearing sweep), and the group numbers that group routes name."""

    def __init__(self, top, routes):
        rng = top.rng
        geometry = top.ecmp_geometry
        self.planner = top.ecmp_planner()
        sizes = [group_size(rng) for _ in range(GROUPS)]
        groups = ecmp.random_groups(rng, geometry, GROUPS, fill=0.5, sizes=sizes)
        free = [number for number in range(geometry.groups) if number not in groups]
        rng.shuffle(free)
        self.empty = free[:EMPTY_GROUPS]
        self.unwritten = free[EMPTY_GROUPS:EMPTY_GROUPS + UNWRITTEN_GROUPS]
        for number in self.empty:
            groups[number] = []
        left = self.planner.populate(groups)
        if left:
            top.bench.fail(f"{len(left)} groups did not fit the member table")
        self.filled = sorted(number for number, members in groups.items() if members)
        self.numbers = self.filled * 4 + (self.empty + self.unwritten) * 2

        # no route of the generated table may fall into the window by chance
        taken = {item.result >> 12 for item in routes}
        self.base = rng.choice([base for base in range(1, 1 << ecmp.WINDOW_BASE_BITS) if base not in taken])
        self.window = ecmp.Window(True, self.base)

    def index(self, rng):
        return self.window.index_of(self.numbers[rng.randrange(len(self.numbers))])

    def describe(self):
        sizes = [self.planner.groups[number].size for number in self.filled]
        return (f"{len(self.filled)} groups with members (sizes {min(sizes)} to {max(sizes)}, {sum(sizes)} slots of "
                f"{self.planner.geometry.slots}), {len(self.empty)} written empty, {len(self.unwritten)} never "
                f"written, window base {self.base:#x}")

    def change(self, rng):
        """One round of group changes, closed by a fence: new slot blocks make-before-break (some of them empty)
        and one-word committed rewrites in place. Groups never written stay empty. Returns the batch and the
        group numbers changed."""
        planner = self.planner
        changeable = self.filled + self.empty
        touched = set()
        for kind in ROUND_CHANGES:
            live = [number for number in changeable if planner.groups.get(number) and planner.groups[number].size]
            if kind == "move" and live:
                number = live[rng.randrange(len(live))]
                planner.move_member(number)
            else:
                number = changeable[rng.randrange(len(changeable))]
                size = 0 if rng.random() < EMPTY_SHARE else group_size(rng)
                members = ecmp.random_members(rng, size) if size else []
                if planner.place(number, members, note="group change") is None:
                    raise ecmp.EcmpError(f"no free block of {size} slots for group {number}")
            touched.add(number)
        return planner.close(), touched


def group_updates(updates, rng, groups):
    """Route changes with a share of the added and changed routes pointing at groups."""
    return [(add, item._replace(result=groups.index(rng)) if add and rng.random() < GROUP_SHARE else item)
            for add, item in updates]


class Acls:
    """The ACLs of the test, their changes, and route keys given a five-tuple inside one of their rules."""

    def __init__(self, top):
        self.top = top
        self.rng = top.rng
        self.acls = {}
        self.kinds = {}
        for kind, layout in ACLS.items():
            self.acls.update(aclgen.generate_acls(kind, layout, seed=top.seed))
            self.kinds.update({(number, family): (kind, size) for number, family, size in layout})
        self.pools = {ident: keys_in_rules(acl, self.rng, 40) for ident, acl in self.acls.items()}
        self.changes = 0

    def describe(self):
        return ", ".join(f"ACL {number} ({self.kinds[(number, family)][0]}-like, {'IPv6' if family else 'IPv4'}, "
                         f"{len(acl)} rules)" for (number, family), acl in sorted(self.acls.items()))

    def load(self):
        return self.top.acl.load(self.acls)

    def change(self):
        """One ACL built again from a new list, linked by its root entry or in place at its root node, in a batch
        of its own."""
        rng = self.rng
        idents = sorted(self.acls)
        ident = idents[rng.randrange(len(idents))]
        kind, size = self.kinds[ident]
        self.changes += 1
        acl = aclgen.generate_acl(kind, ident[1], size, self.top.seed * 100 + self.changes)
        commands = self.top.acl.change(ident, acl, in_place=self.changes % 2 == 0)
        self.acls[ident] = acl
        self.pools[ident] = keys_in_rules(acl, rng, 40)
        commands.append(cmd.fence(rng.getrandbits(64), version=self.top.versions.latest, note="ACL change"))
        return cmd.Batch(commands=commands)

    def lookup(self, lookup):
        """A route key, classified with CLASSIFY_SHARE: a five-tuple inside a rule of an ACL of its family, with
        the key's destination and, for a key with uRPF, its source."""
        rng = self.rng
        if rng.random() >= CLASSIFY_SHARE:
            return lookup
        idents = [ident for ident in sorted(self.acls) if ident[1] == lookup.family]
        number, family = idents[rng.randrange(len(idents))]
        pool = self.pools[(number, family)]
        key = pool[rng.randrange(len(pool))]
        return AclLookup(lookup.vrf, family, lookup.address, source=lookup.source, allow_default=lookup.allow_default,
                         number=number, acl_source=key.source, protocol=key.protocol, source_port=key.source_port,
                         destination_port=key.destination_port)


def routes_of_groups(routes, window, numbers):
    wanted = {window.index_of(number) for number in numbers}
    return [item for item in routes if item.result in wanted]


@cocotb.test()
async def table_update_and_lookups(dut):
    """Load routes and groups, look up, commit rounds of route and group changes behind fences under lookups, and
    look up again."""
    top = Top(dut, "table_update_and_lookups", 71, cmd_size=10)
    bench = top.bench
    rng = top.rng
    routes = generate_table(ipv6=IPV6_ROUTES, ipv4=IPV4_ROUTES, vrfs=2, seed=top.seed)
    vrfs = sorted({item.vrf for item in routes})
    await top.start()
    groups = Groups(top, routes)
    routes = group_routes(routes, rng, GROUP_SHARE, groups.base, groups.numbers)
    engines = 2 if top.geometry.tiles < 4 else 4
    fib = Fib(routes, top.geometry, seed=top.seed, groups=engines, ecmp=groups.planner)
    top.log.info(f"{len(routes)} routes, {sum(1 for item in routes if groups.window.covers(item.result))} of them "
                 f"group routes; {groups.describe()}")
    await top.configure(shape=(fib.shape.width[0], fib.shape.width[1]), int_enable=1 << defs.OM_INT_RING_HALT)
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    await top.load(fib, routes)
    await top.set_ecmp_window(True, groups.base)
    await top.set_ecmp_seed(rng.getrandbits(16))
    acls = Acls(top)
    await top.set_acl_enable(True)
    load = acls.load()
    load.append(cmd.fence(rng.getrandbits(64), version=top.versions.latest, note="ACL load"))
    await top.ring.run_batches([cmd.Batch(commands=load)], limit=20_000)
    top.acl.fence_done()
    top.log.info(acls.describe())

    # lookups of the loaded table
    keys = sample_keys(routes, rng, KEYS) + random_keys(rng, KEYS // 5, vrfs + [4095])
    rng.shuffle(keys)
    keys = with_sources(keys, rng, URPF_SHARE)
    top.keys.rate = 0.9
    top.sink.stall_chance = 0.01
    top.sink.stall = (1, 10)
    top.keys.offer([acls.lookup(lookup) for lookup in top.lookups(keys)])
    await top.drain(limit=20 * len(keys) + 2_000)
    first_results = top.sink.received

    # fenced route, group and ACL changes under lookups
    planner = Planner(fib)
    stream = KeyStream(rng, routes, focus_share=0.6, urpf_share=URPF_SHARE)
    top.keys.source = lambda: acls.lookup(stream.lookup())
    changes = batches = fences = 0
    for _ in range(ROUNDS):
        updates = group_updates(random_updates(top.versions.lpm, rng, UPDATES, routes), rng, groups)
        planned = plan(planner, top.versions, updates)
        stream.add_focus([item for _, item in updates], per_route=4)
        group_batch, touched = groups.change(rng)
        acl_batch = acls.change()
        current = top.versions.lpm.routes_at(top.versions.latest)
        stream.add_focus(routes_of_groups(current, groups.window, touched)[:24], per_route=3)

        # the group and ACL batches follow the last route batch in the ring without waiting for its fence
        await top.ring.run_batches(planned[:-1], limit=20_000)
        await top.ring.run_together(planned[-1:] + [group_batch, acl_batch], limit=20_000)
        top.acl.fence_done()
        stream.set_routes(current)
        await bench.cycles(200)
        changes += len(updates)
        batches += len(planned) + 2
        fences += sum(1 for batch in planned + [group_batch, acl_batch] for command in batch.commands
                      if command.opcode == cmd.OP_FENCE)
    bench.check(fences >= 3 * ROUNDS, f"{ROUNDS} rounds of route, group and ACL changes were planned with "
                                      f"{fences} fences")
    await top.quiesce(limit=5_000)

    await top.check_counters()
    scoreboard = top.scoreboard
    bench.check(scoreboard.checked > 0 and scoreboard.statuses[1] > 0, "no lookup hit checked")
    bench.check(scoreboard.unchecked == 0, f"{scoreboard.unchecked} results were not checked against the versions")
    bench.check(scoreboard.resolved > 0, "no result was resolved through a group")
    bench.check(scoreboard.statuses[3] > 0, "no result of an empty group")
    statuses = scoreboard.acl_statuses
    bench.check(scoreboard.acl_checked == sum(statuses[1:]) and statuses[1] > 0 and statuses[2] > 0
                and statuses[0] > 0,
                f"ACL answers match {statuses[1]}, no match {statuses[2]}, not classified {statuses[0]}, "
                f"{scoreboard.acl_checked} checked against the classifier")
    group_planner = groups.planner
    bench.notes.append(f"{first_results} results before the updates, {top.sink.received - first_results} during and "
                       f"after them; {changes} route changes, {len(ROUND_CHANGES) * ROUNDS} group changes and "
                       f"{acls.changes} ACL changes in {batches} batches with {fences} fences; "
                       f"{group_planner.group_commits} group commits ({group_planner.posted_words} posted member "
                       f"words), {group_planner.committed_words} committed member words; {scoreboard.resolved} "
                       f"resolved and {scoreboard.statuses[3]} empty-group results checked; {acls.describe()}: "
                       f"{top.acl.root_commits} trees linked by their root entry and {top.acl.in_place} in place, "
                       f"ACL answers match {statuses[1]}, no match {statuses[2]}, not classified {statuses[0]}")
    await top.report_errors()
    top.finish()
