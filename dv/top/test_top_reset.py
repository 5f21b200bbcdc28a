"""Hard reset and ring reset in mid-traffic, and accesses right after each."""

import cocotb
from cocotb.triggers import Event

from model.omodel.updates import initial_load

from tb import defs
from tb.env import LOOKUP_EN, RING_EN, RING_RESET, Top
from tb.stream import Lookup
from tb.tables import (IPV4, IPV6, Fib, KeyStream, Planner, generate_table, padding, plan, random_updates, route,
                       snapshot)


async def bring_up(top, routes):
    await top.start()
    fib = Fib(routes, top.geometry, seed=top.seed)
    await top.configure(shape=(fib.shape.width[0], fib.shape.width[1]))
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    await top.load(fib, routes)
    return fib


@cocotb.test()
async def hard_reset_in_traffic(dut):
    """A reset in mid-traffic, then a key, a register write and a doorbell in the first cycle after it: the
    commands posted then take effect after the clearing sweep."""
    top = Top(dut, "hard_reset_in_traffic", 31)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    host = top.host
    routes = generate_table(ipv6=1500, ipv4=500, vrfs=2, seed=top.seed)
    fib = await bring_up(top, routes)
    planner = Planner(fib)
    stream = KeyStream(rng, routes)
    top.keys.rate = 0.9
    top.keys.source = stream.lookup
    top.sink.stall_chance = 0.02
    updates = random_updates(top.versions.lpm, rng, 30, routes)
    batches = plan(planner, top.versions, updates)
    stream.add_focus([item for _, item in updates])
    task = cocotb.start_soon(ring.run_batches(batches))
    await bench.until(lambda: host.outstanding() >= 2 and len(top.sink.pending) > 20, 20_000,
                      "update and lookup traffic")
    pending = len(top.sink.pending)
    in_flight = host.outstanding()

    # the table after the reset: small, so that the default shape holds, and loaded from the reset ring base
    after = [route(0, IPV4, "10.0.0.0/8", 0x108), route(0, IPV4, "10.1.0.0/16", 0x116),
             route(0, IPV4, "10.1.2.0/24", 0x124), route(0, IPV6, "2001:db8::/32", 0x632),
             route(0, IPV6, "2001:db8:7::/48", 0x648), route(0, IPV6, "::/0", 0x600)]
    new_fib = Fib(after, top.geometry, seed=top.seed + 1)
    bench.check((new_fib.shape.width[0], new_fib.shape.width[1]) == (16, 23),
                f"the table after the reset needs shape {new_fib.shape.width}")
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

    reset_task = cocotb.start_soon(reset())
    await bench.cycles(1)
    ring.table_reset(empty)
    ring.restart_software(0, 4, 0, 2)
    first = [Lookup(0, IPV4, 0x0A010203), Lookup(0, IPV6, 0x20010DB8000700000000000000000001)]
    top.keys.source = None
    top.keys.queue.clear()
    top.keys.offer(first)
    posting = cocotb.start_soon(ring.post(load.commands, opaque=True))
    await bench.cycles(1)
    enable = top.csr.start_write(defs.OM_REG_CTRL, LOOKUP_EN | RING_EN)
    top.ctrl = LOOKUP_EN | RING_EN
    await reset_done.wait()
    released = bench.reset_edge
    bench.notes.append(f"reset released at edge {released}; {pending} lookups and {in_flight} host transfers "
                       "were in flight")

    # STATUS every few cycles until the sweep is done; no fetch may start before
    last_busy = released
    while True:
        status = await top.csr.read(defs.OM_REG_STATUS)
        if status >> defs.OM_STATUS_INIT_DONE & 1:
            break
        last_busy = bench.edge
        if bench.edge - released > 9000:
            bench.fail("STATUS.INIT_DONE still 0 9000 cycles after reset")
    first_read = host.first_read
    bench.check(first_read is None or first_read > last_busy - 2,
                f"a read burst at edge {first_read}, while STATUS read at edge {last_busy} showed the sweep running")
    bench.check(enable.done and enable.response == 0, "the CTRL write after reset was not answered OKAY")
    bench.notes.append(f"clearing sweep done between edges {last_busy} and {bench.edge}")
    await posting
    await ring.wait_done(ring.entries[-1], 40_000)
    first_edges = [lookup.edge for lookup in first]
    bench.check(all(edge > released for edge in first_edges), f"first keys transferred at {first_edges}")
    ring.start_writer()

    # lookups and updates on the new table
    stream = KeyStream(rng, after, focus_share=0.0)
    top.keys.source = stream.lookup
    top.keys.rate = 0.9
    await bench.cycles(600)
    planner = Planner(new_fib)
    more = [(True, route(0, IPV4, "10.1.3.0/24", 0x134)), (False, after[2]), (True, after[0]._replace(result=9))]
    stream.add_focus([item for _, item in more])
    await ring.run_batches(plan(planner, top.versions, more))
    await bench.cycles(300)
    await top.quiesce()
    await top.report_errors()
    top.finish()


@cocotb.test()
async def ring_reset_in_traffic(dut):
    """A ring reset with read bursts outstanding from slow host memory, then a restart from index 0 and a
    checked command stream."""
    top = Top(dut, "ring_reset_in_traffic", 32, cmd_size=9, cpl_size=3)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    host = top.host
    csr = top.csr
    routes = generate_table(ipv6=3000, ipv4=1000, vrfs=2, seed=top.seed)
    fib = await bring_up(top, routes)
    await csr.write(defs.OM_REG_INT_ENABLE, 1 << defs.OM_INT_RING_RESET_DONE)
    planner = Planner(fib)
    stream = KeyStream(rng, routes)
    top.keys.rate = 0.8
    top.keys.source = stream.lookup
    for round_number in range(3):
        # one change padded with posted writes of free words, so that replaying it whole is harmless
        before = snapshot(fib)
        updates = []
        while not updates:
            updates = random_updates(top.versions.lpm, rng, 1, routes)
        batch = plan(planner, top.versions, updates)
        stream.add_focus([item for _, item in updates])
        fill = padding(fib, rng, 150, before, top.versions.latest)
        commands = fill + [command for part in batch for command in part.commands]
        host.read_latency = (150, 400)
        host.arready_chance = 1.0
        posting = cocotb.start_soon(ring.post(commands))
        await bench.until(lambda: len(host.bursts) >= 3, 5000, "three read bursts outstanding")
        await bench.cycles(rng.randint(0, 30))
        bursts = len(host.bursts)

        # software stops the ring before resetting it, since the reset leaves CMD_PROD alone
        posting.cancel()
        ring.writer.cancel()
        await top.set_ctrl(LOOKUP_EN)
        host.reads_forbidden = "CTRL.RING_EN is 0"
        await csr.write(defs.OM_REG_CTRL, LOOKUP_EN | RING_RESET)
        host.reads_forbidden = "a ring reset is under way"
        start = bench.edge
        while True:
            status = await top.status()
            if status >> defs.OM_STATUS_RING_RESET_DONE & 1:
                break
            if bench.edge - start > 5000:
                bench.fail("RING_RESET_DONE still 0 5000 cycles after a ring reset")
        bench.check(host.outstanding() == 0,
                    f"RING_RESET_DONE read while {host.outstanding()} host transfers were outstanding")
        bench.notes.append(f"ring reset {round_number}: {bursts} read bursts outstanding, done after "
                           f"{bench.edge - start} cycles")
        host.reads_forbidden = "CTRL.RING_EN is 0 after a ring reset"
        cons = await csr.read(defs.OM_REG_CMD_CONS)
        cpl_prod = await csr.read(defs.OM_REG_CPL_PROD)
        prod = await csr.read(defs.OM_REG_CMD_PROD)
        causes = await csr.read(defs.OM_REG_INT_STATUS)
        bench.check(cons == 0 and cpl_prod == 0, f"after a ring reset CMD_CONS {cons} and CPL_PROD {cpl_prod}")
        bench.check(prod == ring.prod_written,
                    f"after a ring reset CMD_PROD {prod}, software last wrote {ring.prod_written}")
        bench.check(causes >> defs.OM_INT_RING_RESET_DONE & 1, f"INT_STATUS {causes:#x} without RING_RESET_DONE")
        bench.check(top.irq.level == 1, "irq low with RING_RESET_DONE pending and enabled")
        await csr.write(defs.OM_REG_INT_STATUS, 1 << defs.OM_INT_RING_RESET_DONE)

        # software starts both rings again from index 0 and replays the change, ringing the doorbell before it
        # sets RING_EN again
        ring.restart_software()
        await csr.write(defs.OM_REG_CPL_CONS, 0)
        host.read_latency = (1, 60)
        entries = await ring.post(commands, replay=True)
        await bench.cycles(rng.randint(0, 40))
        host.reads_forbidden = None
        await top.set_ctrl(LOOKUP_EN | RING_EN)
        ring.start_writer()
        await ring.wait_done(entries[-1], 20_000)
        await bench.cycles(200)
        more = random_updates(top.versions.lpm, rng, 6, routes)
        stream.add_focus([item for _, item in more])
        await ring.run_batches(plan(planner, top.versions, more))
        await bench.cycles(200)
    await top.quiesce()
    await top.report_errors()
    top.finish()
