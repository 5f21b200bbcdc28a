"""A short run through the ports for the synthesized netlist: a small table loaded through the command ring, fenced
updates under lookups, and lookups before and after them, about half of them with uRPF, checked against the brute
force."""

import os

import cocotb

from model.omodel import commands as cmd

from tb import defs
from tb.env import LOOKUP_EN, RING_EN, Top
from tb.tables import (Fib, KeyStream, Planner, generate_table, plan, random_keys, random_updates, sample_keys,
                       with_sources)

IPV6_ROUTES = int(os.environ.get("NETLIST_IPV6_ROUTES", "300"))
IPV4_ROUTES = int(os.environ.get("NETLIST_IPV4_ROUTES", "100"))
KEYS = int(os.environ.get("NETLIST_KEYS", "1500"))
ROUNDS = int(os.environ.get("NETLIST_ROUNDS", "4"))
UPDATES = int(os.environ.get("NETLIST_UPDATES", "8"))
URPF_SHARE = 0.5


@cocotb.test()
async def table_update_and_lookups(dut):
    """Load, look up, commit rounds of route changes behind fences under lookups, and look up again."""
    top = Top(dut, "table_update_and_lookups", 71, cmd_size=10)
    bench = top.bench
    rng = top.rng
    routes = generate_table(ipv6=IPV6_ROUTES, ipv4=IPV4_ROUTES, vrfs=2, seed=top.seed)
    vrfs = sorted({item.vrf for item in routes})
    await top.start()
    groups = 2 if top.geometry.tiles < 4 else 4
    fib = Fib(routes, top.geometry, seed=top.seed, groups=groups)
    await top.configure(shape=(fib.shape.width[0], fib.shape.width[1]), int_enable=1 << defs.OM_INT_RING_HALT)
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    await top.load(fib, routes)

    # lookups of the loaded table
    keys = sample_keys(routes, rng, KEYS) + random_keys(rng, KEYS // 5, vrfs + [4095])
    rng.shuffle(keys)
    keys = with_sources(keys, rng, URPF_SHARE)
    top.keys.rate = 0.9
    top.sink.stall_chance = 0.01
    top.sink.stall = (1, 10)
    top.keys.offer(top.lookups(keys))
    await top.drain(limit=20 * len(keys) + 2_000)
    first_results = top.sink.received

    # fenced updates under lookups
    planner = Planner(fib)
    stream = KeyStream(rng, routes, focus_share=0.6, urpf_share=URPF_SHARE)
    top.keys.source = stream.lookup
    changes = batches = fences = 0
    for _ in range(ROUNDS):
        updates = random_updates(top.versions.lpm, rng, UPDATES, routes)
        planned = plan(planner, top.versions, updates)
        stream.add_focus([item for _, item in updates], per_route=4)
        await top.ring.run_batches(planned, limit=20_000)
        stream.set_routes(top.versions.lpm.routes_at(top.versions.latest))
        await bench.cycles(200)
        changes += len(updates)
        batches += len(planned)
        fences += sum(1 for batch in planned for command in batch.commands if command.opcode == cmd.OP_FENCE)
    bench.check(fences >= ROUNDS, f"{ROUNDS} rounds of updates were planned with {fences} fences")
    await top.quiesce(limit=5_000)

    await top.check_counters()
    bench.check(top.scoreboard.checked > 0 and top.scoreboard.statuses[1] > 0, "no lookup hit checked")
    bench.notes.append(f"{first_results} results before the updates, {top.sink.received - first_results} during and "
                       f"after them; {changes} route changes in {batches} batches with {fences} fences")
    await top.report_errors()
    top.finish()
