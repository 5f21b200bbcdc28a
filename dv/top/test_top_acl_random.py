"""Random route tables with ECMP group routes, acl-, fw- and ipc-like rule sets in both families, random keys that
hit rules, with and without uRPF, and a stream of route changes and ACL rebuilds committed under the lookups, with
fences, all checked against the brute-force LPM and the first-match classifier."""

import cocotb

from model.omodel import aclgen
from model.omodel import commands as cmd
from model.omodel.acl import AclKey

from tb.acl import keys_in_rules
from tb.env import LOOKUP_EN, RING_EN, Top
from tb.scoreboard import expected_ecmp_geometry
from tb.tables import (Fib, Planner, ecmp, generate_table, group_routes, plan, random_updates,
                       sample_keys)

from acl_helpers import lookups, run

GROUP_SHARE = 0.2
URPF_SHARE = 0.3


def layouts(kind, numbers):
    """(number, family, rules) of a kind's ACLs: IPv4 lists and IPv6 lists from its own numbers."""
    sizes = {"acl": (60, 45), "fw": (30, 24), "ipc": (50, 40)}[kind]
    return tuple((number, 0 if index < len(numbers) - 2 else 1, sizes[0] if index < len(numbers) - 2 else sizes[1])
                 for index, number in enumerate(numbers))


class Traffic:
    """Keys that mix route keys and rule keys: the destination of a route key with the rest of a rule's
    five-tuple, or a five-tuple inside a rule whole."""

    def __init__(self, top, routes, acls, vrfs):
        self.top = top
        self.rng = top.rng
        self.routes = routes
        self.vrfs = vrfs
        self.set_acls(acls)
        self.route_keys = {0: [], 1: []}
        for key in sample_keys(routes, self.rng, 3000):
            self.route_keys[key[1]].append(key)

    def set_acls(self, acls):
        self.idents = sorted(acls)
        self.pools = {ident: keys_in_rules(acl, self.rng, 60) for ident, acl in acls.items()}

    def refresh(self, ident, acl):
        self.pools[ident] = keys_in_rules(acl, self.rng, 60)

    def lookup(self):
        rng = self.rng
        ident = self.idents[rng.randrange(len(self.idents))]
        number, family = ident
        pool = self.pools[ident]
        key = pool[rng.randrange(len(pool))]
        routes = self.route_keys[family]
        if routes and rng.random() < 0.5:
            vrf, _, address = routes[rng.randrange(len(routes))]
            key = AclKey(family, key.source, address, key.protocol, key.source_port, key.destination_port)
            return lookups(self.top, [vrf], number, [key], urpf_share=URPF_SHARE)[0]
        if rng.random() < 0.05:
            return lookups(self.top, self.vrfs, number, [key], classify=False)[0]
        return lookups(self.top, self.vrfs, number, [key], urpf_share=URPF_SHARE)[0]


async def acl_random(top, ipv6, ipv4, kinds, keys_wanted, steps):
    bench = top.bench
    rng = top.rng
    await top.start()
    geometry = top.ecmp_geometry or expected_ecmp_geometry()
    planner_ecmp = top.ecmp_planner()
    groups = ecmp.random_groups(rng, geometry, 120, fill=0.6, sizes=(1, 3), most=16)
    bench.check(not planner_ecmp.populate(groups), "groups did not fit the member table")
    base = rng.randrange(1, 0xFF)
    numbers = sorted(number for number, members in groups.items() if members)
    routes = group_routes(generate_table(ipv6=ipv6, ipv4=ipv4, vrfs=3, seed=top.seed), rng, GROUP_SHARE, base,
                          numbers)
    fib = Fib(routes, top.geometry, seed=top.seed, ecmp=planner_ecmp)
    await top.configure(shape=(fib.shape.width[0], fib.shape.width[1]))
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    await top.load(fib, routes, backdoor=True)
    await top.set_ecmp_window(True, base)
    await top.set_ecmp_seed(rng.getrandbits(16))
    await top.set_acl_enable(True)
    vrfs = sorted({item.vrf for item in routes})

    acls = {}
    for position, kind in enumerate(kinds):
        acls.update(aclgen.generate_acls(kind, layouts(kind, range(8 * position, 8 * position + 4)),
                                         seed=top.seed + position))
    await run(top, top.acl.load(acls), "ACL load")
    bench.notes.append(f"{len(routes)} routes, {len(acls)} ACLs of {sum(len(acl) for acl in acls.values())} rules "
                       f"({', '.join(kinds)}), {len(top.acl.space.used_rows)} rule rows")

    traffic = Traffic(top, routes, acls, vrfs)
    top.keys.rate = 0.9
    top.keys.pause_chance = 0.01
    top.sink.stall_chance = 0.01
    top.keys.source = traffic.lookup
    planner = Planner(fib)
    sent = top.keys.sent
    for step in range(steps):
        commands = []
        updates = random_updates(top.versions.lpm, rng, 4, routes)
        for batch in plan(planner, top.versions, updates):
            commands += [command for command in batch.commands if command.opcode != cmd.OP_FENCE]
        ident = traffic.idents[rng.randrange(len(traffic.idents))]
        kind = kinds[ident[0] // 8]
        size = dict((number, size) for number, _, size in layouts(kind, range(8 * (ident[0] // 8),
                                                                               8 * (ident[0] // 8) + 4)))[ident[0]]
        acl = aclgen.generate_acl(kind, ident[1], size, top.seed * 1000 + step)
        commands += top.acl.change(ident, acl)
        traffic.refresh(ident, acl)
        repaired = traffic.idents[rng.randrange(len(traffic.idents))]
        if rng.random() < 0.3 and top.acl.placed[repaired].image.rows:
            commands += top.acl.repair(repaired)
        await run(top, commands, f"step {step}")
        if top.keys.sent - sent >= keys_wanted:
            break
    while top.keys.sent - sent < keys_wanted:
        await bench.cycles(500)
    top.keys.source = None
    await top.drain()
    bench.notes.append(f"{step + 1} update steps, {top.acl.in_place} trees linked in place, {top.acl.root_commits} "
                       "by their root entries")
    await top.report_errors()
    await top.check_counters()
    top.finish()


@cocotb.test()
async def acl_random_29k(dut):
    """A 29k-prefix table with acl- and fw-like sets."""
    top = Top(dut, "acl_random_29k", 451)
    await acl_random(top, 24_000, 5_000, ("acl", "fw"), 2500, 5)


@cocotb.test()
async def acl_random_58k(dut):
    """A 58k-prefix table with ipc- and fw-like sets."""
    top = Top(dut, "acl_random_58k", 452, cmd_size=13)
    await acl_random(top, 48_000, 10_000, ("ipc", "fw"), 1500, 4)
