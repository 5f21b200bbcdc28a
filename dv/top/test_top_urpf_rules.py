"""Keys with uRPF against the rules of the source lookup at their edges: the key's own VRF and family, the edge at
which a discard range write takes effect and results held in the result FIFO across one, and hits of length 0
that are not the VRF default."""

import cocotb

from model.omodel import urpf

from tb import defs
from tb.env import LOOKUP_EN, RING_EN, Top
from tb.stream import Lookup
from tb.tables import IPV4, IPV6, Fib, keys_in, route

from test_top_urpf import bin_keys, bin_of, bring_up, check_discard_registers, check_reasons

HIT = urpf.STATUS_HIT
MISS = (urpf.STATUS_MISS, 0, 0)
# VRF numbers that differ in bit 11 alone
VRF_A = 0x003
VRF_B = 0x803


def bounds_routes():
    """Routes whose addresses recur in the other VRF and, with the IPv4 bits on top, in the other family."""
    return [route(VRF_A, IPV4, "198.51.100.0/24", 0x1A24), route(VRF_A, IPV4, "0.0.0.0/0", 0x1A00),
            route(VRF_A, IPV6, "2001:db8:5::/48", 0x1B48), route(VRF_A, IPV6, "c633:6407::/32", 0x1B32),
            route(VRF_A, IPV6, "a00::/8", 0x1B08),
            route(VRF_B, IPV4, "203.0.113.0/24", 0x2A24), route(VRF_B, IPV4, "10.0.0.0/8", 0x2A08),
            route(VRF_B, IPV6, "::/0", 0x2B00), route(VRF_B, IPV6, "2001:db8:5:1::/64", 0x2B64),
            route(VRF_B, IPV6, "c633:6400::/24", 0x2B24)]


# (VRF, family, range the sources are drawn from, source answer in the key's own VRF and family)
BOUNDS_CASES = [
    (VRF_A, IPV4, "198.51.100.0/24", (HIT, 24, 0x1A24)),
    (VRF_A, IPV4, "203.0.113.0/24", (HIT, 0, 0x1A00)),
    (VRF_A, IPV4, "10.0.0.0/8", (HIT, 0, 0x1A00)),
    (VRF_A, IPV6, "2001:db8:5:1::/64", (HIT, 48, 0x1B48)),
    (VRF_A, IPV6, "2001:db8:6::/48", MISS),
    (VRF_A, IPV6, "c633:6407::/32", (HIT, 32, 0x1B32)),
    (VRF_A, IPV6, "a01::/16", (HIT, 8, 0x1B08)),
    (VRF_B, IPV4, "198.51.100.0/24", MISS),
    (VRF_B, IPV4, "10.0.0.0/8", (HIT, 8, 0x2A08)),
    (VRF_B, IPV4, "203.0.113.0/24", (HIT, 24, 0x2A24)),
    (VRF_B, IPV6, "2001:db8:5:1::/64", (HIT, 64, 0x2B64)),
    (VRF_B, IPV6, "2001:db8:5:2::/64", (HIT, 0, 0x2B00)),
    (VRF_B, IPV6, "c633:6407::/32", (HIT, 24, 0x2B24)),
    (VRF_B, IPV6, "a01::/16", (HIT, 0, 0x2B00)),
]


@cocotb.test()
async def source_vrf_family_bounds(dut):
    """Sources whose addresses have routes in the other VRF (VRF numbers 0x003 and 0x803) and, as IPv6 addresses
    with the IPv4 bits on top, in the other family: each is answered from the key's own VRF and family alone, by a
    bin, the short-prefix table, the VRF default or a miss, with the next key, of another VRF or family, waiting
    on the key port in the second slot."""
    top = Top(dut, "source_vrf_family_bounds", 87)
    bench = top.bench
    rng = top.rng
    routes = bounds_routes()
    fib = await bring_up(top, routes)
    latest = top.versions.latest

    groups = {}
    paths = set()
    for vrf, family, text, answer in BOUNDS_CASES:
        for key in keys_in(route(vrf, family, text, 0), rng, 12):
            model = top.versions.answer(*key, latest)
            if model != answer:
                bench.fail(f"test table: source {key} has the brute-force answer {model}, the case says {answer}")
            groups.setdefault((vrf, family), []).append((key[2], answer))
            if answer[0] == HIT:
                paths.add("VRF default" if answer[1] == 0 else
                          "bin" if bin_of(fib, *key) is not None else "short-prefix table")
    bench.check(paths == {"VRF default", "bin", "short-prefix table"}, f"sources answered by {sorted(paths)} only")

    # consecutive keys differ in VRF, family or both
    orders = [[(VRF_A, IPV4), (VRF_B, IPV6), (VRF_A, IPV6), (VRF_B, IPV4)],
              [(VRF_A, IPV4), (VRF_A, IPV6), (VRF_B, IPV4), (VRF_B, IPV6)]]
    for group in groups.values():
        rng.shuffle(group)
    lookups = []
    expected = [0, 0, 0, 0]
    for number in range(max(len(group) for group in groups.values())):
        for vrf, family in orders[number % 2]:
            source, answer = groups[(vrf, family)][number % len(groups[(vrf, family)])]
            destination, _ = groups[(vrf, family)][rng.randrange(len(groups[(vrf, family)]))]
            allow = rng.random() < 0.5
            lookups.append(Lookup(vrf, family, destination, source=source, allow_default=allow,
                                  source_expect={answer}))
            expected[urpf.verdict(answer, allow, urpf.DISCARD_EMPTY)] += 1
    tail = [Lookup(vrf, family, address) for (vrf, family), group in groups.items() for address, _ in group[:8]]

    top.keys.rate = 1.0
    waits = top.keys.second_slot_waits
    top.keys.offer(lookups + tail)
    await top.drain()
    bench.check(top.keys.second_slot_waits - waits >= len(lookups) - 1,
                f"{top.keys.second_slot_waits - waits} second slots with the next key waiting, {len(lookups)} pairs")
    got = top.scoreboard.verdicts
    bench.check(got == expected, f"verdicts not checked, pass, fail, unknown {got}, expected {expected}")
    check_reasons(top, ["pass", "pass on default allowed", "fail by miss", "fail by default not allowed"],
                  "sources at VRF and family bounds")
    await top.check_counters()
    bench.notes.append(f"{len(lookups)} keys with uRPF over {len(BOUNDS_CASES)} cases, verdicts {got}")
    top.finish()


def discard_routes(index):
    """Every source of the test hits index with a length above 0."""
    return [route(0, IPV4, "192.0.2.0/24", index), route(0, IPV6, "2001:db8::/32", index),
            route(0, IPV4, "0.0.0.0/0", index + 0x100), route(0, IPV4, "198.51.100.0/22", index + 0x101),
            route(0, IPV6, "2001:db8:40::/42", index + 0x102), route(0, IPV6, "::/0", index + 0x103)]


class Results:
    """(key, verdict) of every result, in order."""

    def __init__(self, top):
        self.seen = []
        self.forward = top.sink.on_result
        top.sink.on_result = self.taken

    def taken(self, lookup, data, edge):
        self.seen.append((lookup, urpf.unpack(data).verdict))
        self.forward(lookup, data, edge)


@cocotb.test()
async def discard_write_edges(dut):
    """URPF_DISCARD_HI written again and again under keys with and without uRPF, each write moving one index
    whose route every source hits in or out of the range: a key whose source half is in stage 49 in the cycle after
    the accepting edge (the key transferred 50 edges before it) sees the new range, one a cycle earlier the old one.
    Then 64 results held in the result FIFO across a write keep the range of their own stage 49, and counters 0,
    13 and 14 read with them held count them already."""
    top = Top(dut, "discard_write_edges", 88)
    bench = top.bench
    rng = top.rng
    csr = top.csr
    index = 0x5A5A5
    inside, outside = index, index - 1
    routes = discard_routes(index)
    await bring_up(top, routes)
    await top.set_discard(index, outside)
    await check_discard_registers(top, index, outside, "empty range below the index")
    results = Results(top)
    sources = {IPV4: keys_in(routes[0], rng, 64), IPV6: keys_in(routes[1], rng, 64)}
    destinations = keys_in(routes[2], rng, 40) + keys_in(routes[3], rng, 40) + keys_in(routes[4], rng, 40)
    destinations += keys_in(routes[5], rng, 40) + sources[IPV4][:20] + sources[IPV6][:20]

    def offered(share):
        def make():
            vrf, family, address = destinations[rng.randrange(len(destinations))]
            if rng.random() >= share:
                return Lookup(vrf, family, address)
            source = sources[family][rng.randrange(len(sources[family]))][2]
            return Lookup(vrf, family, address, source=source, allow_default=rng.random() < 0.5)
        return make

    def sees(state, allow):
        return urpf.FAIL if state == inside else urpf.PASS

    # one write at a time, keys in every cycle
    writes = []
    state = outside
    top.keys.rate = 1.0
    top.keys.source = offered(0.6)
    await bench.cycles(80)
    for _ in range(24):
        state = inside if state == outside else outside
        access = csr.start_write(defs.OM_REG_URPF_DISCARD_HI, state)
        await access.event.wait()
        writes.append((access.accepted, state))
        await bench.cycles(rng.randint(60, 110))
    await top.quiesce()

    at_edge = before_edge = 0
    wrong = []
    for lookup, verdict in results.seen:
        if lookup.source is None:
            continue
        # the range of the last write accepted at or before edge K + 50
        seen = outside
        for accepted, value in writes:
            if accepted <= lookup.edge + 50:
                seen = value
        want = sees(seen, lookup.allow_default)
        if verdict != want:
            wrong.append((lookup.edge, verdict, want))
        at_edge += any(accepted == lookup.edge + 50 for accepted, _ in writes)
        before_edge += any(accepted == lookup.edge + 51 for accepted, _ in writes)
    bench.check(not wrong, f"{len(wrong)} verdicts against the range of stage 49, first (key edge, got, expected) "
                           f"{wrong[:4]}; writes accepted at {[accepted for accepted, _ in writes]}")
    bench.check(at_edge > 0 and before_edge > 0,
                f"keys with uRPF transferred 50 edges before a write: {at_edge}, 51 edges before: {before_edge}")
    bench.notes.append(f"{len(writes)} writes, {at_edge} keys with uRPF 50 edges before one (new range) and "
                       f"{before_edge} 51 edges before one (old range)")

    # 64 results held in the result FIFO across a write
    for _ in range(2):
        top.sink.hold = True
        held_from = len(results.seen)
        top.keys.source = offered(1.0)
        await bench.until(lambda: len(top.sink.pending) == defs.OM_RESULT_CREDITS, 2000, "64 keys in flight")
        top.keys.source = None
        await bench.cycles(top.latency + 10)
        old = state
        state = inside if state == outside else outside
        access = csr.start_write(defs.OM_REG_URPF_DISCARD_HI, state)
        await access.event.wait()
        last_key = max(lookup.edge for lookup in top.sink.pending)
        bench.check(access.accepted > last_key + top.latency,
                    f"write accepted at edge {access.accepted}, the last held key transferred at edge {last_key}")
        await bench.cycles(4)
        counts = [await top.counter(number) for number in (defs.OM_CNT_LOOKUPS, defs.OM_CNT_URPF_CHECKED,
                                                            defs.OM_CNT_URPF_FAILS)]
        # the held results left the pipeline, so they are counted; each asked for uRPF and fails if old is inside
        board = top.scoreboard
        held_count = len(top.sink.pending)
        want = [top.sink.received + held_count, sum(board.verdicts[1:]) + held_count,
                board.verdicts[urpf.FAIL] + (held_count if sees(old, False) == urpf.FAIL else 0)]
        bench.check(counts == want, f"counters 0, 13, 14 read {counts} with {held_count} results held, expected "
                                    f"{want} (results delivered and held)")
        top.sink.hold = False
        await top.drain()
        # the key left waiting on the port when the slots ran out transfers after the release
        held = results.seen[held_from:held_from + defs.OM_RESULT_CREDITS]
        verdicts = [verdict for _, verdict in held]
        want = sees(old, False)
        bench.check(len(held) == defs.OM_RESULT_CREDITS and verdicts == [want] * len(held),
                    f"{len(held)} held results with verdicts {sorted(set(verdicts))}, expected "
                    f"{urpf.VERDICT_NAMES[want]} from the range before the write")
    await check_discard_registers(top, index, state, "after the writes")
    await top.check_counters()
    top.finish()


@cocotb.test()
async def length_zero_bin_default(dut):
    """A bin record with a valid bin default of length 0: sources in the bin that no longer route covers hit it
    with length 0 (it wins over the VRF default and a miss), so they pass only with ALLOW_DEFAULT and fail when
    its index is in the discard range, as a hit of length 0 on the VRF default does."""
    top = Top(dut, "length_zero_bin_default", 89)
    bench = top.bench
    rng = top.rng
    vrf = 5
    routes = [route(vrf, IPV6, "2001:db8:1::/48", 0x648), route(vrf, IPV6, "::/0", 0x600),
              route(vrf, IPV4, "192.0.2.0/24", 0x424), route(vrf, IPV4, "198.51.100.0/24", 0x425)]
    await top.start()
    fib = Fib(routes, top.geometry, seed=top.seed)
    bins = {}
    zero = {IPV6: 0x6BD, IPV4: 0x4BD}
    for item in (routes[0], routes[2]):
        record = bin_of(fib, item.vrf, item.family, item.prefix)
        bench.check(record is not None and record.default is None,
                    f"route {item} has no bin or its bin has a default already")
        record.default = (0, zero[item.family])
        bins[item.family] = record
    await top.configure(shape=(fib.shape.width[0], fib.shape.width[1]))
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    await top.load(fib, routes)
    latest = top.versions.latest

    def answer(key):
        model = top.versions.answer(*key, latest)
        return model if model[1] > 0 else (HIT, 0, zero[key[1]])

    keys = []
    for family, record in bins.items():
        keys += bin_keys(fib, record, rng, 60)
        keys += keys_in(routes[0 if family == IPV6 else 2], rng, 20)
    zeros = sum(1 for key in keys if answer(key)[1] == 0)
    bench.check(zeros > 60, f"{zeros} sources in the bins with a default of length 0 that no route covers")

    for name, first, last in (("empty range", urpf.RESULT_MASK, 0),
                              ("IPv4 bin default in the range", zero[IPV4], zero[IPV4])):
        await top.set_discard(first, last)
        expected = [0, 0, 0, 0]
        lookups = []
        for key in keys:
            source = keys[rng.randrange(len(keys))]
            while source[1] != key[1]:
                source = keys[rng.randrange(len(keys))]
            allow = rng.random() < 0.5
            lookups.append(Lookup(*key, expect={answer(key)}, source=source[2], allow_default=allow,
                                  source_expect={answer(source)}))
            expected[urpf.verdict(answer(source), allow, (first, last))] += 1
        rng.shuffle(lookups)
        before = list(top.scoreboard.verdicts)
        top.keys.rate = 1.0
        top.keys.offer(lookups)
        await top.drain()
        got = [now - then for now, then in zip(top.scoreboard.verdicts, before)]
        bench.check(got == expected, f"{name}: verdicts not checked, pass, fail, unknown {got}, expected {expected}")
        bench.notes.append(f"{name}: verdicts {got}")
    check_reasons(top, ["pass", "pass on default allowed", "fail by default not allowed", "fail by discard range"],
                  "bin defaults of length 0")
    await top.check_counters()
    top.finish()
