"""Keys with uRPF whose routes name groups, and a reset in mid-traffic with a key, a register access and a doorbell
in the first cycle after it."""

import cocotb
from cocotb.triggers import Event

from model.omodel import urpf
from model.omodel.updates import initial_load

from tb import defs
from tb.env import RING_EN, LOOKUP_EN, Top
from tb.tables import IPV4, IPV6, Fib, route

from ecmp_helpers import (EMPTY, HIT, RAM_GROUP, UNCORRECTABLE, Check, EcmpBackdoor, Keys, Tables, Traffic,
                          bring_up, closing_fence, error_entries, fill_block, group_command, load_tables,
                          make_lookup, posted_words, route_keys, set_seed, set_window, window_value)

WINDOW = 0x4E


def group_index(group):
    return (WINDOW << 12) | group


@cocotb.test()
async def urpf_with_group_routes(dut):
    """Keys with uRPF, and keys without, whose destination and source routes name groups (resolved, empty, with an
    uncorrectable entry, through the short-prefix table and the VRF default): the destination is resolved, the
    source is reported with the route's own index and the verdict is decided from it, with the discard range empty,
    holding one group route's index, and holding the VRF default's index. No source half reads the group table:
    the uncorrectable entry is logged only for the destination halves that name it."""
    top = Top(dut, "urpf_with_group_routes", 341)
    bench = top.bench
    rng = top.rng
    vrf = 8
    routes = [route(vrf, IPV4, "198.51.100.0/24", group_index(40)), route(vrf, IPV4, "203.0.113.0/24",
                                                                          group_index(41)),
              route(vrf, IPV4, "192.0.2.0/24", group_index(42)), route(vrf, IPV4, "10.0.0.0/8", group_index(43)),
              route(vrf, IPV4, "0.0.0.0/0", group_index(44)), route(vrf, IPV6, "2001:db8::/32", group_index(40)),
              route(vrf, IPV6, "2001:db8:43::/48", group_index(43)), route(vrf, IPV6, "::/0", 0x00888)]
    fib, tables = await bring_up(top, routes, int_enable=1 << defs.OM_INT_ECC_UNCORRECTABLE)
    used = set()
    for group, (base, size) in {40: (0, 4), 41: (8, 0), 42: (10, 2), 43: (12, 3), 44: (16, 3)}.items():
        tables.set_group(group, base, size)
        if size:
            fill_block(tables, rng, base, size, used)
    await load_tables(top, tables)
    check = Check(top, tables)
    await set_seed(top, 0x3C3C)
    await set_window(top, WINDOW)
    backdoor = EcmpBackdoor(dut, top.log)
    backdoor.learn("group", 43, tables.entries[43])
    await bench.writable()
    backdoor.flip("group", 43, tables.entries[43], [4, 9])
    tables.damage(top, "group", 43)

    # destinations never name group 43 here, sources do
    destinations = [item for item in routes if item.result != group_index(43)]
    traffic = Traffic(top, check, fib, rng, destinations, urpf_share=0.7, sources=routes)
    top.keys.rate = 1.0
    top.keys.source = traffic.lookup
    phases = [("empty range", urpf.RESULT_MASK, 0), ("group 42 route", group_index(42), group_index(42)),
              ("VRF default", group_index(44), group_index(44)), ("groups 40 to 43", group_index(40),
                                                                  group_index(43))]
    for _, first, last in phases:
        await top.set_discard(first, last)
        await bench.cycles(1500)
    await top.quiesce()
    entries, overflow = await error_entries(top)
    bench.check(not entries and not overflow, f"error log {entries[:4]} ({overflow} overflows) with group 43 read by "
                                              "source halves only")
    bench.check(await top.counter(defs.OM_CNT_UNCORRECTABLE) == 0, "an uncorrectable error was counted")

    # control: destinations on group 43 read its damaged entry
    keys = Keys(top, check, fib, rng)
    top.keys.pause_chance = 1.0
    top.keys.pause = (4, 8)
    for item, source_item in ((routes[3], routes[2]), (routes[6], routes[5])):
        sources = route_keys(top, source_item, rng, 4)
        for key, source in zip(route_keys(top, item, rng, 4), sources):
            lookup = make_lookup(*key, rng.getrandbits(16), source=source[2], allow_default=True)
            check.plan(lookup, (HIT, item.length, item.result),
                       source_answer=(HIT, source_item.length, source_item.result), what="group 43 destination")
            keys.lookups.append(lookup)
    await keys.run()
    await bench.cycles(8)
    entries, overflow = await error_entries(top)
    bench.check(sorted(entry[:4] for entry in entries) == [(RAM_GROUP, 43, UNCORRECTABLE, 0)] * 8 and not overflow,
                f"error log {entries} after 8 destination halves on group 43")
    bench.check(top.irq.level == 1, "irq low after uncorrectable group entries with the cause enabled")

    reasons = top.scoreboard.reasons
    for name in ("pass", "pass on default allowed", "fail by default not allowed", "fail by discard range"):
        bench.check(reasons[name] > 0, f"no source answer met the rule {name}: {reasons}")
    counts = await check.check_counters()
    await top.check_counters()
    bench.notes.append(f"{check.checked} results, verdicts {top.scoreboard.verdicts}, counters {counts}")
    top.finish()


@cocotb.test()
async def reset_clears_groups(dut):
    """A reset while keys resolve through groups and the ring posts member words and group entries; in the first
    cycle after it a key waits on the key port, ECMP_WINDOW and ECMP_SEED are read (0) and the doorbell of a new
    route table is rung. After the clearing sweep the key, once lookups are enabled with the window set, and keys
    of every route answer empty group: every group, the ones in use before the reset included, has size 0. Group
    entries then committed without member writes resolve to index 0, so the member words were cleared too."""
    top = Top(dut, "reset_clears_groups", 342)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    host = top.host
    csr = top.csr
    vrf = 0
    routes = [route(vrf, IPV4, "198.51.100.0/24", group_index(30)), route(vrf, IPV6, "2001:db8::/32",
                                                                          group_index(31)),
              route(vrf, IPV4, "0.0.0.0/0", 0x00123)]
    fib, tables = await bring_up(top, routes)
    used = set()
    for group, (base, size) in {30: (0, 16), 31: (100, 5)}.items():
        tables.set_group(group, base, size)
        fill_block(tables, rng, base, size, used)
    await load_tables(top, tables)
    check = Check(top, tables)
    await set_seed(top, 0x5151)
    await set_window(top, WINDOW)
    traffic = Traffic(top, check, fib, rng, routes, urpf_share=0.3)
    top.keys.rate = 0.9
    top.keys.source = traffic.lookup
    top.sink.stall_chance = 0.02

    # the ring busy with posted words into free words and entries of groups that no route names
    busy = posted_words(top, {word: rng.getrandbits(64) for word in range(1000, 1600)})
    busy += [group_command(top, group, 2000, 8) for group in range(600, 640)] + [closing_fence(top)]
    task = cocotb.start_soon(ring.post(busy))
    await bench.until(lambda: check.resolved > 20 and host.outstanding() >= 2 and len(top.sink.pending) > 20, 20_000,
                      "resolved results, update and lookup traffic")
    pending = len(top.sink.pending)

    after = [route(vrf, IPV4, "198.51.100.0/24", group_index(30)), route(vrf, IPV6, "2001:db8::/32", group_index(31)),
             route(vrf, IPV4, "192.0.2.0/24", group_index(0)), route(vrf, IPV4, "203.0.113.0/24", group_index(1023)),
             route(vrf, IPV6, "2001:db8:1::/48", group_index(511)), route(vrf, IPV6, "::/0", group_index(1))]
    new_fib = Fib(after, top.geometry, seed=top.seed + 1)
    bench.check((new_fib.shape.width[0], new_fib.shape.width[1]) == (16, 23),
                f"the table after the reset needs shape {new_fib.shape.width}")
    task.cancel()
    ring.writer.cancel()

    reset_done = Event()

    async def reset():
        await bench.reset(rng.randint(2, 6))
        reset_done.set()

    # no key of the old table is drawn once the reset starts; the one waiting on the port is dropped by it
    top.keys.source = None
    top.keys.queue.clear()
    cocotb.start_soon(reset())
    await bench.cycles(1)
    empty = top.versions.load([])
    top.versions.damaged.clear()
    ring.table_reset(empty)
    ring.restart_software(0, 4, 0, 2)
    loaded = top.versions.load(after)
    load = [command for batch in initial_load(new_fib, cookie=0x5EED) for command in batch.commands]
    for command in load:
        command.version = loaded
    check.tables = Tables(tables.group_bits, tables.slot_bits)
    first = make_lookup(vrf, IPV4, 0xC6336407, 0xA5A5)
    check.plan(first, (HIT, 24, group_index(30)), what="key offered in the first cycle after reset")
    top.keys.offer([first])
    window_read = csr.start_read(defs.OM_REG_ECMP_WINDOW)
    seed_read = csr.start_read(defs.OM_REG_ECMP_SEED)
    posting = cocotb.start_soon(ring.post(load, opaque=True))
    await bench.cycles(1)
    enable = csr.start_write(defs.OM_REG_CTRL, RING_EN)
    top.ctrl = RING_EN
    await reset_done.wait()
    released = bench.reset_edge
    bench.notes.append(f"reset released at edge {released} with {pending} lookups in flight")

    await window_read.event.wait()
    await seed_read.event.wait()
    bench.check(window_read.done and window_read.data == 0 and seed_read.data == 0,
                f"ECMP_WINDOW {window_read.data:#x} and ECMP_SEED {seed_read.data:#x} read in the first cycle after "
                "reset, expected 0")
    bench.check(window_read.started == released, f"first register read started at edge {window_read.started}, "
                                                 f"reset released at edge {released}")
    last_busy = released
    while True:
        status = await top.status()
        if status >> defs.OM_STATUS_INIT_DONE & 1:
            break
        last_busy = bench.edge
        if bench.edge - released > 9000:
            bench.fail("STATUS.INIT_DONE still 0 9000 cycles after reset")
    bench.check(host.first_read is None or host.first_read > last_busy - 2,
                f"a read burst at edge {host.first_read}, while STATUS read at edge {last_busy} showed the sweep "
                "running")
    await posting
    await ring.wait_done(ring.entries[-1], 40_000)
    bench.check(enable.done and enable.response == 0, "the CTRL write after reset was not answered OKAY")
    ring.start_writer()
    bench.check(first.edge == 0 and not top.sink.pending, "the key of the first cycle transferred with lookups off")

    # lookups on: the waiting key first, then every route, all of them in empty groups
    await set_window(top, WINDOW)
    window = await csr.read(defs.OM_REG_ECMP_WINDOW)
    bench.check(window == window_value(WINDOW), f"ECMP_WINDOW reads {window:#x}")
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    await top.drain()
    bench.check(first.edge > released, f"the first key transferred at edge {first.edge}")
    keys = Keys(top, check, new_fib, rng)
    for item in after:
        keys.random(item, 12, "after reset")
    await keys.run()
    bench.check(check.statuses[EMPTY] == 1 + 12 * len(after),
                f"{check.statuses[EMPTY]} empty-group results after reset, {1 + 12 * len(after)} keys")

    # entries committed onto words that held members before the reset and onto words never written
    entries = await ring.post([group_command(top, 30, 0, 16), group_command(top, 31, 100, 5),
                               group_command(top, 1023, 4094, 2), closing_fence(top)])
    await ring.wait_done(entries[-1], 20_000)
    for group, base, size in ((30, 0, 16), (31, 100, 5), (1023, 4094, 2)):
        check.tables.set_group(group, base, size)
    for item in after:
        keys.random(item, 12, "entries without members")
    await keys.run()
    bench.check(check.resolved == 12 * 3, f"{check.resolved} resolved results after reset, 36 expected")
    counts = await check.check_counters()
    bench.notes.append(f"{check.checked} results checked, counters after reset {counts}")
    top.finish()
