"""Keys with uRPF at the key port: the rate at 75% slot load with updates, tokens and forced bubbles against pairs,
the last result slot taken by a pair, LOOKUP_EN cleared at a pair and a hard reset between the halves."""

import cocotb
from cocotb.triggers import Event

from model.omodel import commands as cmd
from model.omodel import urpf
from model.omodel.shape import W_DEFAULT, choose_shape
from model.omodel.streams import leaf_commit_stream

from tb import defs
from tb.bench import read
from tb.env import LOOKUP_EN, RING_EN, SWEEP_LIMIT, Top
from tb.stream import Lookup
from tb.tables import Fib, KeyStream, Planner, generate_table, keys_in, plan, random_updates
from tb.urpf_arrivals import Arrivals, PortWatch

from test_top_commits import (MEMBER_CHANGES, RATE_LAG, bring_up, incremental_source, rate_run, rate_table,
                              report_rate)

CREDITS = defs.OM_RESULT_CREDITS
STALL_COUNTERS = (defs.OM_CNT_STALL_CREDIT, defs.OM_CNT_STALL_BUBBLE, defs.OM_CNT_STALL_DISABLED,
                  defs.OM_CNT_STALL_SECOND_SLOT)
# 75% of the slots with every key a pair: 37.5% of the cycles offer a key
KEY_LOAD = 0.375
# a key in a cycle outside second slots with this chance gives 0.63 / 1.63 = 0.387 keys per cycle
OFFER_RATE = 0.63
RESULT_TOP = (1 << 20) - 1


async def read_counters(top, indices=STALL_COUNTERS):
    return {index: await top.counter(index) for index in indices}


def moved(before, after):
    return {index: after[index] - before[index] for index in before}


def check_every_result(top, what):
    """Every answer of every result went through the brute force: none unchecked, none against fixed answers."""
    board = top.scoreboard
    wanted = top.sink.received + board.urpf_keys
    top.bench.check(board.unchecked == 0 and board.special == 0 and board.checked == wanted,
                    f"{what}: {board.checked} answers checked against the brute force, {board.special} against "
                    f"fixed answers, {board.unchecked} unchecked, for {top.sink.received} results of which "
                    f"{board.urpf_keys} with uRPF")


@cocotb.test()
async def rate_pairs_no_second_slot(dut):
    """75% slot load with every key asking for uRPF and classified on a 58k table whose every route names a weighted
    ECMP group, under the builder's incremental stream with group and member changes and an ACL change in every
    batch, offered faster than the block takes it, from a pipe that offers no key in a pair's second slot: no
    intake stall, counter 16 still, at least one node word written every 4 cycles and the member and ACL streams'
    rates."""
    top = Top(dut, "rate_pairs_no_second_slot", 91, cmd_size=13)
    bench = top.bench
    keys = top.keys
    routes, planner, stream, members, acls = await rate_table(top, RATE_LAG, MEMBER_CHANGES)
    keys.source = None
    before = await read_counters(top)
    stream.urpf_share = 1.0
    keys.skip_second_slot = True
    keys.rate = OFFER_RATE
    top.intake.clear()
    sent, pairs, waits = keys.sent, keys.pairs, keys.second_slot_waits
    keys.source = acls.keys(stream.lookup)
    batches = incremental_source(top, planner, routes, stream, members, acls)
    result = await rate_run(top, batches, RATE_LAG, members=members, acls=acls)
    await top.quiesce()
    counts = moved(before, await read_counters(top))

    name = "pairs, no key offered in second slots"
    report_rate(top, name, result)
    members.report(name, result.cycles, result.offered, result.executed)
    await acls.report(name, result.cycles, result.offered, result.executed)
    load = result.load
    bench.notes.append(f"{name}: slot load {2 * load:.3f} ({load:.3f} keys per cycle, all with uRPF), counters "
                       f"5, 6, 7, 16 moved by {counts[5]}, {counts[6]}, {counts[7]}, {counts[16]} while keys were "
                       f"offered")
    bench.check(keys.pairs - pairs == keys.sent - sent > 0, f"{name}: {keys.pairs - pairs} pairs of "
                                                            f"{keys.sent - sent} keys")
    bench.check(load >= KEY_LOAD, f"{name}: {load:.3f} keys per cycle, below the {KEY_LOAD} of 75% slot load")
    bench.check(not any(counts.values()), f"{name}: stall counters moved {counts} while keys were offered")
    bench.check(keys.second_slot_waits == waits and top.intake.second == 0,
                f"{name}: {keys.second_slot_waits - waits} keys offered in second slots")
    bench.check(top.intake.credit == 0 and top.intake.other == 0,
                f"{name}: {top.intake.credit} credit and {top.intake.other} other cycles with tready low and a key "
                "waiting")
    check_every_result(top, name)
    await top.check_counters()
    await top.report_errors()
    top.finish()


@cocotb.test()
async def rate_pairs_random_arrivals(dut):
    """The same load from arrivals in 3 of every 8 cycles at random places, queued in order and offered whatever
    the slot: the wait of each key from its first offer to its transfer is measured, counter 16 equals the
    second-slot cycles in which a key waited, at least one node word is written every 4 cycles, and the member and
    ACL streams' rates are reported."""
    top = Top(dut, "rate_pairs_random_arrivals", 92, cmd_size=13)
    bench = top.bench
    keys = top.keys
    intake = top.intake
    routes, planner, stream, members, acls = await rate_table(top, RATE_LAG, MEMBER_CHANGES)
    keys.source = None
    stream.urpf_share = 1.0
    keys.rate = 1.0
    arrivals = Arrivals(top, acls.keys(stream.lookup), count=3, window=8)
    watch = PortWatch(top, arrivals)
    before = await read_counters(top)
    intake.clear()
    watch.clear()
    sent, pairs, waits = keys.sent, keys.pairs, keys.second_slot_waits
    arrivals.start()
    batches = incremental_source(top, planner, routes, stream, members, acls)
    result = await rate_run(top, batches, RATE_LAG, members=members, acls=acls)
    arrivals.stop()
    await top.drain()
    counts = moved(before, await read_counters(top))

    name = "pairs, random arrivals"
    report_rate(top, name, result, intake=False)
    members.report(name, result.cycles, result.offered, result.executed)
    await acls.report(name, result.cycles, result.offered, result.executed)
    second = keys.second_slot_waits - waits
    total, mean, longest, share = watch.wait_figures()
    delayed, delay_mean, delay_longest = watch.delay_figures()
    bench.notes.append(f"{name}: {total} keys, wait from first offer to transfer mean {mean:.3f} cycles, longest "
                       f"{longest}, {share:.1%} of keys waited; from arrival mean {delay_mean:.3f}, longest "
                       f"{delay_longest}; deepest queue {arrivals.deepest}")
    bench.notes.append(f"{name}: key load {result.load:.3f} (slot load {2 * result.load:.3f}), {second} second-slot "
                       f"cycles with a key waiting, counters 5, 6, 7, 16 moved by {counts[5]}, {counts[6]}, "
                       f"{counts[7]}, {counts[16]}")
    bench.check(keys.pairs - pairs == keys.sent - sent == arrivals.total == total == delayed,
                f"{name}: {keys.pairs - pairs} pairs, {keys.sent - sent} keys, {arrivals.total} arrivals, "
                f"{total} waits and {delayed} delays measured")
    bench.check(second > 0, f"{name}: no key waited in a second slot")
    bench.check(counts[16] == second == intake.second == watch.second_waits,
                f"{name}: counter 16 moved by {counts[16]}, the testbench saw {second} second-slot cycles with a "
                f"key waiting (intake monitor {intake.second}, port watch {watch.second_waits})")
    bench.check(counts[5] == intake.credit and counts[6] == intake.other and counts[7] == 0,
                f"{name}: counters 5, 6, 7 moved by {counts[5]}, {counts[6]}, {counts[7]}; the testbench saw "
                f"{intake.credit} credit stalls and {intake.other} other stalls (expected forced bubbles)")
    bench.check(watch.stalls == intake.credit + intake.other,
                f"{name}: port watch saw {watch.stalls} stalls outside second slots, intake monitor "
                f"{intake.credit + intake.other}")
    check_every_result(top, name)
    await top.check_counters()
    await top.report_errors()
    top.finish()


class AimedPairs:
    """Keys with uRPF aimed at the routes that the commits in flight change: the destination inside one of them,
    the source at the same address, elsewhere in the same route, or drawn as the key stream draws sources."""

    def __init__(self, rng, stream):
        self.rng = rng
        self.stream = stream
        self.focus = []

    def lookup(self):
        rng = self.rng
        item = None
        if self.focus and rng.random() < 0.85:
            item = self.focus[rng.randrange(len(self.focus))]
            vrf, family, address = keys_in(item, rng, 1)[0]
        else:
            vrf, family, address = self.stream.key()
        pick = rng.random()
        if pick < 0.4:
            source = address
        elif pick < 0.75 and item is not None:
            source = keys_in(item, rng, 1)[0][2]
        else:
            source = self.stream.source_for(vrf, family)
        return Lookup(vrf, family, address, source=source, allow_default=rng.random() < 0.5)


class HalvesWatch:
    """Results of keys with uRPF. A source equal to the destination must get the destination's answer; a key is
    counted as exposed when both of its answers change over the versions its window allows."""

    def __init__(self, top):
        self.top = top
        self.inner = top.sink.on_result
        top.sink.on_result = self.result
        self.same = 0
        self.exposed = 0
        self.same_exposed = 0

    def window(self, lookup):
        states = self.top.ring.states[lookup.low:lookup.high + 1]
        if not states or any(state is None for state in states):
            return None
        return min(state[0] for state in states), max(state[1] for state in states)

    def changes(self, lookup, address, window):
        profile = self.top.versions.profile(lookup.vrf, lookup.family, address, *window)
        return len({answer for _, answer in profile}) > 1

    def result(self, lookup, data, edge):
        if lookup.source is not None:
            destination = ((data >> 28) & 3, (data >> 20) & 0xFF, data & 0xFFFFF)
            source = tuple(urpf.unpack(data)[:3])
            same = lookup.source == lookup.address
            if same:
                self.same += 1
                if source != destination:
                    self.top.bench.error(f"key {lookup.describe()} sent at edge {lookup.edge}: source answer "
                                         f"{source} differs from the destination answer {destination} of the same "
                                         "address")
            window = self.window(lookup)
            if window is not None and window[0] < window[1]:
                if self.changes(lookup, lookup.address, window) and (
                        same or self.changes(lookup, lookup.source, window)):
                    self.exposed += 1
                    self.same_exposed += same
        self.inner(lookup, data, edge)


def batch_routes(batch, updates, first):
    routes = []
    for command in batch.commands:
        if command.opcode != cmd.OP_NODE:
            continue
        for version in getattr(command, "versions", None) or [command.version]:
            if 0 <= version - first < len(updates):
                routes.append(updates[version - first][1])
    return routes


@cocotb.test()
async def pairs_under_commits(dut):
    """A key with uRPF in every slot pair and in-place commits of the routes the keys aim at, one commit group per
    fence, so that every token waits for a forced bubble: no token enters between two halves, each pair answers
    from one version, and a source equal to its destination gets the same answer."""
    top = Top(dut, "pairs_under_commits", 93, cmd_size=13)
    bench = top.bench
    rng = top.rng
    keys = top.keys
    routes = generate_table(ipv6=6000, ipv4=2000, vrfs=2, seed=top.seed)
    fib = await bring_up(top, routes, bubble=4, backdoor=True)
    planner = Planner(fib)
    stream = KeyStream(rng, routes, focus_share=0.0)
    aimed = AimedPairs(rng, stream)
    halves = HalvesWatch(top)
    top.intake.clear()
    keys.rate = 1.0
    keys.source = aimed.lookup
    await bench.cycles(200)

    batches, updates, merged, first = leaf_commit_stream(planner, top.versions.lpm, rng, 256, fence_every=4)
    top.versions.planned(updates, first)
    for batch in batches:
        aimed.focus = batch_routes(batch, updates, first) or aimed.focus
        entries = await top.ring.post(batch.commands)
        await top.ring.wait_done(entries[-1])
    await bench.cycles(100)
    await top.quiesce()
    counts = await read_counters(top)

    board = top.scoreboard
    bench.notes.append(f"{len(updates)} in-place changes in {len(batches)} groups ({merged} commits merged into "
                       f"node commands), {keys.pairs} pairs, {top.intake.other} forced bubbles, "
                       f"{keys.second_slot_waits} second slots with a key waiting")
    bench.notes.append(f"{halves.same} sources equal to their destination; {halves.exposed} keys whose two answers "
                       f"both changed over their window ({halves.same_exposed} of them with equal addresses); "
                       f"{board.pairs_one_version} pairs matched to one version over changes, "
                       f"{board.pairs_between} between the commits of one version")
    bench.check(keys.pairs == keys.sent, f"{keys.sent - keys.pairs} keys without uRPF")
    bench.check(top.intake.other > 0, "no forced bubble, so no token waited at the key port")
    bench.check(halves.same > 100 and halves.exposed >= 100,
                f"too few keys at risk of a mixed version: {halves.same} with equal addresses, {halves.exposed} "
                "with both answers changing")
    bench.check(counts[6] == top.intake.other and counts[5] == top.intake.credit == 0 and counts[7] == 0,
                f"counters 5, 6, 7 at {counts[5]}, {counts[6]}, {counts[7]}; the testbench saw {top.intake.credit} "
                f"credit stalls and {top.intake.other} forced bubbles")
    check_every_result(top, "pairs under commits")
    await top.check_counters()
    await top.report_errors()
    top.finish()


def record_rewrites(fib, rng, version, count):
    """Record writes that store every record again as it is: each is a commit and its own group, so a token waits
    at the key port all along, and no answer changes."""
    items = sorted(fib.bins.values(), key=lambda item: item.slot)
    commands = []
    for _ in range(count):
        item = items[rng.randrange(len(items))]
        commands.append(cmd.record_write(item.slot, fib.record_image(item), version=version, note="same record"))
    commands.append(cmd.fence(rng.getrandbits(64), version=version, note="rewrites done"))
    return commands


def judge_runs(bench, bubble, runs, start, end):
    """Runs of lookup slots that ended by a forced bubble while a token waited all along. Each ends at its first
    slot at or past max(BUBBLE - 1, 1) that is not a first half, so no run is longer than BUBBLE (2 for BUBBLE 1),
    and each bubble lasts one cycle. Returns (runs judged, runs whose pair started at the last slot, lengths)."""
    threshold = max(bubble - 1, 1)
    longest = max(bubble, 2)
    judged = at_last = 0
    lengths = {}
    previous_end = None
    for end_edge, kinds, ended, reserved in runs:
        first_edge = end_edge - len(kinds)
        if end_edge <= start or end_edge > end:
            previous_end = end_edge
            continue
        what = f"BUBBLE {bubble}: run {kinds} at edges {first_edge} to {end_edge - 1}"
        if ended != "stall" or reserved >= CREDITS:
            bench.error(f"{what} ended {'by a cycle with no key offered' if ended == 'idle' else 'by a credit stall'}")
            previous_end = end_edge
            continue
        judged += 1
        lengths[len(kinds)] = lengths.get(len(kinds), 0) + 1
        if previous_end is not None and first_edge != previous_end + 1:
            bench.error(f"{what} began {first_edge - previous_end} cycles after the bubble before it")
        previous_end = end_edge
        if len(kinds) < threshold:
            bench.error(f"{what}: forced bubble after {len(kinds)} slots, before {threshold}")
            continue
        pair_at_last = kinds[threshold - 1] == "F"
        at_last += pair_at_last
        expected = threshold + 1 if pair_at_last else threshold
        if len(kinds) != expected:
            bench.error(f"{what}: {len(kinds)} slots, expected a bubble after slot {expected} with a token waiting")
        if len(kinds) > longest:
            bench.error(f"{what}: {len(kinds)} slots while a token waited, more than {longest}")
    return judged, at_last, dict(sorted(lengths.items()))


@cocotb.test()
async def pair_at_bubble_slot(dut):
    """A key in every cycle, half of them with uRPF, and a token waiting all along: at BUBBLE 8, 63 and 1 each run
    of lookup slots ends at the bubble rule's slot, a pair that starts at slot BUBBLE - 1 pushes the bubble past
    its second half, and no run is longer than BUBBLE."""
    top = Top(dut, "pair_at_bubble_slot", 94)
    bench = top.bench
    rng = top.rng
    keys = top.keys
    watch = PortWatch(top)
    routes = generate_table(ipv6=2000, ipv4=600, vrfs=2, seed=top.seed)
    fib = await bring_up(top, routes, backdoor=True)
    stream = KeyStream(rng, routes, focus_share=0.0, urpf_share=0.5)
    top.intake.clear()
    keys.rate = 1.0
    keys.source = stream.lookup
    for bubble, window in ((8, 2700), (63, 3200), (1, 600)):
        await top.csr.write(defs.OM_REG_BUBBLE, bubble)
        # enough commits for a token at every bubble of the window, the shortest runs counted
        count = (300 + window) // (max(bubble - 1, 1) + 1) + 30
        commands = record_rewrites(fib, rng, top.versions.latest, count)
        posting = cocotb.start_soon(top.ring.post(commands))
        await bench.cycles(300)
        start = bench.edge
        await bench.cycles(window)
        end = bench.edge
        judged, at_last, lengths = judge_runs(bench, bubble, watch.runs, start, end)
        watch.runs = []
        entries = await posting
        await top.ring.wait_done(entries[-1], 40_000)
        bench.notes.append(f"BUBBLE {bubble}: {judged} runs between forced bubbles over {end - start} cycles, "
                           f"{at_last} with a pair starting at slot {max(bubble - 1, 1)}, run lengths {lengths}")
        bench.check(judged >= window // (max(bubble, 2) + 1) - 2,
                    f"BUBBLE {bubble}: only {judged} runs ended by a bubble")
        bench.check(at_last >= 3, f"BUBBLE {bubble}: {at_last} pairs started at slot {max(bubble - 1, 1)}")
    await top.quiesce()
    check_every_result(top, "pair at the bubble slot")
    await top.check_counters()
    counts = await read_counters(top)
    bench.check(counts[6] == top.intake.other and counts[5] == top.intake.credit == 0 and counts[7] == 0,
                f"counters 5, 6, 7 at {counts[5]}, {counts[6]}, {counts[7]}; the testbench saw {top.intake.credit} "
                f"credit stalls and {top.intake.other} forced bubbles")
    await top.report_errors()
    top.finish()


class Delivered:
    """Keys whose result has arrived, held so that no later key takes the identity of one."""

    def __init__(self, top):
        self.inner = top.sink.on_result
        top.sink.on_result = self.result
        self.keys = set()

    def result(self, lookup, data, edge):
        self.keys.add(lookup)
        self.inner(lookup, data, edge)

    def __contains__(self, lookup):
        return lookup in self.keys


@cocotb.test()
async def credits_exhausted_at_pair(dut):
    """m_res_tready held low with keys at full rate until a key with uRPF takes the last of the 64 result slots,
    then released: the pair's second half still enters, nothing is admitted behind it, no result is lost, results
    keep key order, and every result that finds tready high keeps the latency."""
    top = Top(dut, "credits_exhausted_at_pair", 95)
    bench = top.bench
    rng = top.rng
    keys = top.keys
    sink = top.sink
    intake = top.intake
    delivered = Delivered(top)
    routes = generate_table(ipv6=2000, ipv4=600, vrfs=2, seed=top.seed)
    await bring_up(top, routes, backdoor=True)
    mixed = KeyStream(rng, routes, focus_share=0.0, urpf_share=0.5)
    paired = KeyStream(rng, routes, focus_share=0.0, urpf_share=1.0)

    def key_source():
        if sink.hold and len(sink.pending) >= CREDITS - 6:
            return paired.lookup()
        return mixed.lookup()

    before = await read_counters(top)
    intake.clear()
    intake.expect_open = True
    keys.rate = 1.0
    keys.source = key_source
    last_keys = []
    for hold in (120, 300, 70, 200, 90, 150):
        await bench.cycles(rng.randint(100, 200))
        sink.hold = True
        await bench.until(lambda: len(sink.pending) == CREDITS, 400, "every result slot reserved")
        last = sink.pending[-1]
        last_keys.append(last)
        bench.check(last.source is not None, f"the last result slot went to key {last.describe()}, without uRPF")
        await bench.cycles(hold)
        bench.check(len(sink.pending) == CREDITS and sink.pending[-1] is last,
                    f"{len(sink.pending)} keys admitted after {hold} cycles of backpressure")
        sink.hold = False
    await top.quiesce()
    intake.expect_open = False
    counts = moved(before, await read_counters(top))

    lost = [lookup.describe() for lookup in last_keys if lookup not in delivered]
    bench.notes.append(f"{len(last_keys)} holds, each ending with a pair in the last result slot; "
                       f"{intake.credit} credit stall cycles, {intake.second} second slots with a key waiting; "
                       f"counters 5, 6, 7, 16 moved by {counts[5]}, {counts[6]}, {counts[7]}, {counts[16]}")
    bench.check(not lost, f"no result for the keys that took the last slot: {lost}")
    bench.check(counts[5] == intake.credit > 0 and counts[16] == intake.second and counts[6] == 0
                and counts[7] == 0,
                f"counters 5, 6, 7, 16 moved by {counts}, the testbench saw {intake.credit} credit stalls, "
                f"{intake.second} second-slot waits and {intake.other} other stalls")
    check_every_result(top, "credits exhausted at a pair")
    await top.check_counters()
    await top.report_errors()
    top.finish()


@cocotb.test()
async def lookup_en_cleared_at_pair(dut):
    """Keys with uRPF offered in every cycle and CTRL.LOOKUP_EN cleared again and again: where the write is taken
    at the edge that accepts a pair, the second half still enters, the result arrives, and no key is admitted until
    LOOKUP_EN is set again; the second slot counts in counter 16 and the cycles after it in counter 7."""
    top = Top(dut, "lookup_en_cleared_at_pair", 96)
    bench = top.bench
    rng = top.rng
    keys = top.keys
    csr = top.csr
    intake = top.intake
    watch = PortWatch(top)
    delivered = Delivered(top)
    routes = generate_table(ipv6=2000, ipv4=600, vrfs=2, seed=top.seed)
    await bring_up(top, routes, backdoor=True)
    stream = KeyStream(rng, routes, focus_share=0.0, urpf_share=1.0)
    before = await read_counters(top)
    intake.clear()
    keys.rate = 1.0
    keys.source = stream.lookup
    cases = {"first half": 0, "second slot": 0, "other": 0}
    late = 0
    at_pairs = []
    for _ in range(80):
        await bench.cycles(rng.randint(16, 48))
        access = csr.start_write(defs.OM_REG_CTRL, RING_EN)
        top.ctrl = RING_EN
        await access.event.wait()
        cleared = access.accepted
        key = watch.key_at(cleared)
        previous = watch.key_at(cleared - 1)
        if key is not None and key.source is not None:
            case = "first half"
            at_pairs.append(key)
        elif previous is not None and previous.source is not None:
            case = "second slot"
        else:
            case = "other"
        cases[case] += 1
        await bench.cycles(rng.randint(60, 90))
        after = [edge for edge, _ in watch.accepted if edge > cleared]
        if case == "first half":
            bench.check(not after, f"LOOKUP_EN cleared at edge {cleared} with the pair {key.describe()}: keys "
                                   f"admitted at edges {after}")
            bench.check(key in delivered, f"no result for {key.describe()}, the pair accepted as LOOKUP_EN was "
                                          "cleared")
        else:
            late += len([edge for edge in after if edge == cleared + 1])
            bench.check(all(edge <= cleared + 1 for edge in after),
                        f"LOOKUP_EN cleared at edge {cleared}: keys admitted at edges {after}")
        await top.set_ctrl(LOOKUP_EN | RING_EN)
        if cases["first half"] >= 5 and cases["second slot"] >= 3:
            break
    await top.quiesce()
    counts = moved(before, await read_counters(top))

    bench.notes.append(f"LOOKUP_EN cleared at the edge of a pair's first half {cases['first half']} times, of its "
                       f"second slot {cases['second slot']} times, elsewhere {cases['other']}; {late} keys admitted "
                       "at the edge after a write taken at a second slot")
    bench.notes.append(f"counters 5, 6, 7, 16 moved by {counts[5]}, {counts[6]}, {counts[7]}, {counts[16]}; the "
                       f"testbench saw {intake.second} second-slot waits and {intake.other} other stalls")
    bench.check(cases["first half"] >= 5, f"LOOKUP_EN cleared at a pair's first half only {cases['first half']} "
                                          "times")
    bench.check(counts[16] == intake.second and counts[7] == intake.other > 0 and counts[5] == intake.credit == 0
                and counts[6] == 0,
                f"counters 5, 6, 7, 16 moved by {counts}, the testbench saw {intake.credit} credit stalls, "
                f"{intake.second} second-slot waits and {intake.other} cycles disabled")
    check_every_result(top, "LOOKUP_EN cleared at a pair")
    await top.check_counters()
    await top.report_errors()
    top.finish()


class ResetAtPair:
    """Starts a hard reset from the edge that accepts the next key with uRPF, so that rst_n falls in its second
    slot, and notes rst_n and tready as the edges go."""

    def __init__(self, top, cycles):
        self.top = top
        self.bench = top.bench
        self.cycles = cycles
        self.tready = top.bench.dut.s_key_tready
        self.armed = False
        self.pair = None
        self.in_flight = 0
        self.in_second_slot = None
        self.looking = False
        self.first_ready = None
        self.started = Event()
        self.done = Event()
        top.keys.listeners.append(self._accepted)
        top.bench.add(self)

    def arm(self):
        self.armed = True

    def _accepted(self, lookup):
        if self.armed and lookup.source is not None:
            self.armed = False
            self.pair = lookup
            self.in_flight = len(self.top.sink.pending)
            cocotb.start_soon(self._reset())

    async def _reset(self):
        self.started.set()
        self.looking = True
        await self.bench.reset(self.cycles)
        self.done.set()

    def drive(self):
        pass

    def sample(self, edge):
        bench = self.bench
        if self.pair is not None and edge == self.pair.edge + 1:
            self.in_second_slot = bench._rst_driven
        if self.looking and bench._rst_driven and read(self.tready):
            self.looking = False
            self.first_ready = edge


@cocotb.test()
async def hard_reset_between_halves(dut):
    """rst_n falls in the second slot of a pair in mid-traffic, with a discard range set over every index; both
    halves are lost with everything in flight, the port opens after the clearing sweep, and a key with uRPF
    offered from the reset on is taken in the first cycle the port opens and checked against the cleared table,
    and the discard range is back to empty for the table loaded after it."""
    top = Top(dut, "hard_reset_between_halves", 97)
    bench = top.bench
    rng = top.rng
    keys = top.keys
    ring = top.ring
    host = top.host
    delivered = Delivered(top)
    resetter = ResetAtPair(top, rng.randint(2, 6))
    routes = generate_table(ipv6=1500, ipv4=500, vrfs=2, seed=top.seed)
    await top.start()
    fib = Fib(routes, top.geometry, shape=choose_shape(routes, top.geometry, width=W_DEFAULT), seed=top.seed)
    bench.check(fib.shape.width == W_DEFAULT, f"the table needs shape {fib.shape.width}")
    await top.configure()
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    await top.load(fib, routes, backdoor=True)
    await top.set_discard(0, RESULT_TOP)

    planner = Planner(fib)
    stream = KeyStream(rng, routes, urpf_share=0.7)
    keys.rate = 0.9
    keys.source = stream.lookup
    top.sink.stall_chance = 0.02
    updates = random_updates(top.versions.lpm, rng, 30, routes)
    task = cocotb.start_soon(ring.run_batches(plan(planner, top.versions, updates)))
    stream.add_focus([item for _, item in updates])
    await bench.until(lambda: host.outstanding() >= 1 and len(top.sink.pending) > 20 and top.scoreboard.verdicts[2]
                      > 50, 40_000, "update and lookup traffic with fails in the discard range")
    resetter.arm()
    await resetter.started.wait()
    pair = resetter.pair
    in_flight = resetter.in_flight

    # software after the reset: an empty table until the reload, the rings from index 0
    task.cancel()
    ring.writer.cancel()
    ring.table_reset(top.versions.load([]))
    ring.restart_software()
    keys.source = None
    keys.queue.clear()
    keys.reset()
    top.sink.stall_chance = 0.0
    inside = [route for route in routes if route.length > 0]
    picks = [inside[rng.randrange(len(inside))] for _ in range(4)]
    same_family = [route for route in inside if route.family == picks[0].family]
    picks[1] = same_family[rng.randrange(len(same_family))]
    first = Lookup(*keys_in(picks[0], rng, 1)[0], source=keys_in(picks[1], rng, 1)[0][2], allow_default=True)
    after_first = [Lookup(*keys_in(picks[2], rng, 1)[0]),
                   Lookup(*keys_in(picks[3], rng, 1)[0], source=picks[3].prefix, allow_default=False)]
    keys.offer([first] + after_first)
    enable = top.csr.start_write(defs.OM_REG_CTRL, LOOKUP_EN | RING_EN)
    top.ctrl = LOOKUP_EN | RING_EN
    await resetter.done.wait()
    released = bench.reset_edge
    received, statuses, verdicts = top.sink.received, list(top.scoreboard.statuses), list(top.scoreboard.verdicts)
    waits = keys.second_slot_waits

    last_busy = released
    while True:
        status = await top.status()
        if status >> defs.OM_STATUS_INIT_DONE & 1:
            break
        last_busy = bench.edge
        if bench.edge - released > SWEEP_LIMIT + 500:
            bench.fail(f"STATUS.INIT_DONE still 0 {bench.edge - released} cycles after reset")
    await top.drain()
    bench.notes.append(f"rst_n fell in the second slot of {pair.describe()} (edge {pair.edge}) with {in_flight} "
                       f"results outstanding; released at edge {released}, sweep seen running at edge {last_busy}, "
                       f"port open at edge {resetter.first_ready}, first key at edge {first.edge}")
    bench.check(resetter.in_second_slot == 0, "rst_n was not low at the edge of the pair's second slot")
    bench.check(pair not in delivered, f"a result arrived for {pair.describe()}, lost in the reset")
    bench.check(enable.done and enable.response == 0, "the CTRL write after the reset was not answered OKAY")
    bench.check(resetter.first_ready is not None and resetter.first_ready > last_busy - 2,
                f"s_key_tready high at edge {resetter.first_ready}, while a STATUS read at edge {last_busy} showed "
                "the sweep running")
    bench.check(first.edge == resetter.first_ready,
                f"the key offered from the reset on transferred at edge {first.edge}, the port opened at edge "
                f"{resetter.first_ready}")
    bench.check(all(lookup in delivered for lookup in [first] + after_first), "no result for the first keys")
    discard = (await top.csr.read(defs.OM_REG_URPF_DISCARD_LO), await top.csr.read(defs.OM_REG_URPF_DISCARD_HI))
    bench.check(discard == (defs.OM_DISCARD_LO_RESET, defs.OM_DISCARD_HI_RESET),
                f"URPF_DISCARD_LO, HI read {discard[0]:#x}, {discard[1]:#x} after the reset")

    # the table again, with pairs and changes, under the reset discard range
    await ring.configure()
    ring.start_writer()
    fib = Fib(routes, top.geometry, shape=choose_shape(routes, top.geometry, width=W_DEFAULT), seed=top.seed)
    await top.load(fib, routes, backdoor=True)
    planner = Planner(fib)
    stream = KeyStream(rng, routes, urpf_share=0.7)
    keys.rate = 0.9
    keys.source = stream.lookup
    updates = random_updates(top.versions.lpm, rng, 20, routes)
    stream.add_focus([item for _, item in updates])
    await ring.run_batches(plan(planner, top.versions, updates))
    await bench.cycles(300)
    await top.quiesce()
    passes = top.scoreboard.verdicts[1] - verdicts[1]
    bench.check(passes > 100, f"{passes} uRPF passes after the reset, with the discard range back to empty")

    # counters restart from the reset
    board = top.scoreboard
    want = (top.sink.received - received, board.statuses[1] - statuses[1], board.statuses[0] - statuses[0],
            board.statuses[2] - statuses[2], sum(board.verdicts[1:]) - sum(verdicts[1:]),
            board.verdicts[2] - verdicts[2], board.verdicts[3] - verdicts[3], keys.second_slot_waits - waits)
    indices = (defs.OM_CNT_LOOKUPS, defs.OM_CNT_HITS, defs.OM_CNT_MISSES, defs.OM_CNT_POISONED,
               defs.OM_CNT_URPF_CHECKED, defs.OM_CNT_URPF_FAILS, defs.OM_CNT_URPF_UNKNOWN,
               defs.OM_CNT_STALL_SECOND_SLOT)
    got = tuple([await top.counter(index) for index in indices])
    bench.check(got == want, f"counters 0 to 3, 13 to 16 since the reset {got}, the testbench saw {want}")
    await top.report_errors()
    top.finish()
