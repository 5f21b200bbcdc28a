"""Tables loaded through the command ring, then random lookups checked against the brute force.

The two large tables send about half their keys with uRPF, with sources drawn as the destinations are, and a
discard range over part of the result indices."""

import cocotb

from tb import defs
from tb.env import Top
from tb.tables import (IPV4, IPV6, Fib, generate_table, keys_in, make_route, random_keys, route, sample_keys,
                       with_sources)

URPF_SHARE = 0.5


async def load_and_look_up(top, routes, key_count, extra_keys=(), fib_options=None, urpf_share=0.0):
    await top.start()
    fib = Fib(routes, top.geometry, seed=top.seed, **(fib_options or {}))
    top.log.info(fib.shape.describe())
    top.log.info(f"{len(routes)} routes, {len(fib.bins)} bins, {sum(1 for entry in fib.spt if entry)} "
                 f"short-prefix entries, {len(fib.vrf_defaults)} VRF defaults, {len(fib.words)} words")
    await top.configure(shape=(fib.shape.width[0], fib.shape.width[1]))
    await top.set_ctrl((1 << defs.OM_CTRL_LOOKUP_EN) | (1 << defs.OM_CTRL_RING_EN))
    await top.load(fib, routes)

    keys = sample_keys(routes, top.rng, key_count) + list(extra_keys)
    top.rng.shuffle(keys)
    if urpf_share:
        keys = with_sources(keys, top.rng, urpf_share)
        low = top.rng.randrange(1 << 20)
        high = min(low + top.rng.randrange(1 << 15, 1 << 17), (1 << 20) - 1)
        await top.set_discard(low, high)
    top.keys.rate = 0.85
    top.keys.pause_chance = 0.01
    top.sink.stall_chance = 0.01
    top.sink.stall = (1, 30)
    top.keys.offer(top.lookups(keys))
    await top.drain(limit=20 * len(keys) + 10_000)
    await top.report_errors()
    return fib


@cocotb.test()
async def random_table_29k(dut):
    """A 29k-prefix IPv6 and IPv4 table, random keys mostly inside its prefixes, half of them with uRPF."""
    top = Top(dut, "random_table_29k", 1)
    routes = generate_table(ipv6=24_000, ipv4=5_000, vrfs=4, seed=top.seed)
    vrfs = sorted({item.vrf for item in routes}) + [4095]
    await load_and_look_up(top, routes, 6000, random_keys(top.rng, 300, vrfs), urpf_share=URPF_SHARE)
    await top.check_counters()
    top.finish()


@cocotb.test()
async def random_table_58k(dut):
    """The same at 58k prefixes, with fewer keys."""
    top = Top(dut, "random_table_58k", 2, cmd_size=13)
    routes = generate_table(ipv6=48_000, ipv4=10_000, vrfs=4, seed=top.seed)
    vrfs = sorted({item.vrf for item in routes})
    await load_and_look_up(top, routes, 2500, random_keys(top.rng, 100, vrfs), urpf_share=URPF_SHARE)
    await top.check_counters()
    top.finish()


@cocotb.test()
async def default_only_table(dut):
    """A table of /0 routes alone: no bins, every key answered by its VRF default or missed."""
    top = Top(dut, "default_only_table", 3)
    routes = [route(7, IPV6, "::/0", 0x12345), route(7, IPV4, "0.0.0.0/0", 0xABCDE),
              route(900, IPV4, "0.0.0.0/0", 1)]
    keys = random_keys(top.rng, 400, [7, 900, 8, 0])
    fib = await load_and_look_up(top, routes, 200, keys)
    top.bench.check(not fib.bins, f"the builder made {len(fib.bins)} bins for a /0-only table")
    top.finish()


@cocotb.test()
async def short_prefix_answers(dut):
    """A /20 covering some bins: keys in its range that hit no bin are answered by the short-prefix table."""
    top = Top(dut, "short_prefix_answers", 4)
    cover6 = route(3, IPV6, "2400:c000::/20", 0x20)
    cover4 = route(3, IPV4, "10.16.0.0/12", 0x12)
    routes = [cover6, cover4,
              route(3, IPV6, "2400:cc00::/32", 0x32), route(3, IPV6, "2400:cc00:1234::/48", 0x48),
              route(3, IPV6, "2400:ce00::/31", 0x31), route(3, IPV6, "2400:cf00::/24", 0x24),
              route(3, IPV4, "10.17.1.0/24", 0x124), route(3, IPV4, "10.20.0.0/16", 0x116),
              route(3, IPV4, "10.20.128.0/17", 0x117), route(3, IPV4, "0.0.0.0/0", 0x99),
              route(5, IPV6, "2400:c000::/20", 0x520)]
    keys = keys_in(cover6, top.rng, 300) + keys_in(cover4, top.rng, 300)
    for item in routes:
        keys += keys_in(item, top.rng, 20)
    keys += [(5, IPV6, cover6.prefix | top.rng.getrandbits(108)) for _ in range(50)]
    fib = await load_and_look_up(top, routes, 0, keys)
    width6 = fib.shape.width[IPV6]
    covered = 1 << (width6 - 20)
    inside = sum(1 for item in fib.bins.values() if item.vrf == 3 and item.family == IPV6
                 and item.bits >> (width6 - 20) == cover6.prefix >> 108)
    top.bench.check(0 < inside < covered, f"/20 covers {inside} of its {covered} bins; the test needs some, not all")
    spt = await top.counter(defs.OM_CNT_SPT_ANSWERS)
    top.bench.check(spt > 0, "no result was counted as a short-prefix answer")
    top.finish()


@cocotb.test()
async def vrf_defaults_everywhere(dut):
    """A /0 in every VRF of both families, plus a few short and long prefixes."""
    top = Top(dut, "vrf_defaults_everywhere", 5)
    rng = top.rng
    routes = []
    for vrf in range(4096):
        routes.append(route(vrf, IPV4, "0.0.0.0/0", rng.randrange(1 << 20)))
        routes.append(route(vrf, IPV6, "::/0", rng.randrange(1 << 20)))
    extras = [route(11, IPV4, "10.0.0.0/8", 0x80008), route(11, IPV4, "10.1.0.0/16", 0x80016),
              route(4095, IPV6, "2400::/12", 0x60012), route(4095, IPV6, "2400:1::/32", 0x60032),
              route(0, IPV4, "192.168.0.0/16", 0x40016), route(0, IPV4, "192.0.0.0/4", 0x40004)]
    routes += extras
    keys = random_keys(rng, 1500, list(range(4096)))
    for item in extras:
        keys += keys_in(item, rng, 40)
    await load_and_look_up(top, routes, 0, keys)
    top.finish()


@cocotb.test()
async def many_short_prefixes(dut):
    """More than 256 short prefixes: the ones that do not fit the short-prefix table become bin defaults."""
    top = Top(dut, "many_short_prefixes", 6)
    rng = top.rng
    routes = []
    seen = set()
    while len(routes) < 300:
        length = rng.randint(9, 15)
        prefix = rng.getrandbits(length) << (32 - length)
        if (length, prefix) in seen:
            continue
        seen.add((length, prefix))
        routes.append(make_route(1, IPV4, prefix, length, rng.randrange(1 << 20)))
    for number in range(40):
        base = routes[number]
        address = base.prefix | (rng.getrandbits(32 - base.length) & ~0xFF)
        routes.append(make_route(1, IPV4, address, 24, rng.randrange(1 << 20)))
    routes = list({item.ident: item for item in routes}.values())
    keys = []
    for item in routes:
        keys += keys_in(item, rng, 4)
    keys += random_keys(rng, 300, [1], (IPV4,))
    fib = await load_and_look_up(top, routes, 0, keys)
    short = sum(1 for entry in fib.spt if entry)
    top.bench.check(short == 256, f"{short} short-prefix entries in use, the test needs the table full")
    top.finish()
