"""A reset in mid-traffic with classified keys and ACL commands in flight, and a classified key, an ACL_CTRL
write and a doorbell of ACL commands in the first cycles after it."""

import cocotb
from cocotb.triggers import Event

from model.omodel.acl import NO_MATCH_ANSWER
from model.omodel.aclgen import generate_acl
from model.omodel.updates import initial_load

from tb import defs
from tb.acl import AclLookup
from tb.env import LOOKUP_EN, RING_EN, Top
from tb.tables import IPV4, IPV6, Fib, route

from acl_helpers import TCP, bring_up, keys_for, lookups, run, small_routes, v4, vrfs_of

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
