"""Commands back to back in the update engine's decoder, at the top level: a fence and a commit behind posted
words that wait, flips and node commands cut by a ring reset or a CMD_CONS write in each cycle, a malformed command
or a failed member beat directly behind good commands, and a flip behind posted words."""

import cocotb

from model.omodel import commands as cmd
from model.omodel import image
from model.omodel.hashing import hash_key, mix, slot_of
from model.secded import encode

from tb import defs
from tb.backdoor import Backdoor
from tb.env import LOOKUP_EN, RING_EN, RING_RESET, Top
from tb.hostmem import BEAT_BYTES, DECERR, SLVERR
from tb.stream import Lookup
from tb.tables import IPV6, Planner, generate_table, keys_in, plan, route

from ecmp_helpers import EcmpBackdoor, bad_command, member_beats, member_word, raw_command
from test_top_ordering import (BUSY_BUBBLE, AnswerWatch, commit_fields, free_words, hold_consumer, leaf_changes,
                               planned_commits, route_of, wait_status)
from test_top_updates import bin_keys, bring_up

FLIP_ENTRIES = 32
# posted words of command A, all in the level-7 tile that the keys read
LEVEL7_RUN = 64
# cycles that the record behind A must wait at the least for the test to show a hold
HOLD_LEAST = 200
# a fence's token passes the last memory read this many cycles after it enters
TOKEN_DRAIN = defs.OM_STAGE_LAST_READ + 1


class CommandArrival:
    """Edge at which each watched ring index came back from host memory."""

    def __init__(self, top):
        self.ring = top.ring
        self.watched = {}
        self.arrived = {}
        top.host.read_hooks.append(self._read)

    def watch(self, entry, beat=0):
        index = (entry.index + beat) % self.ring.cmd_beats
        self.watched[self.ring.cmd_base + BEAT_BYTES * index] = (entry, beat)
        self.arrived.pop((id(entry), beat), None)

    def _read(self, address, edge, response):
        found = self.watched.pop(address, None)
        if found is not None:
            self.arrived[(id(found[0]), found[1])] = edge

    def edge_of(self, entry, beat=0):
        return self.arrived.get((id(entry), beat))


async def cut(top, how, at):
    """Clear RING_EN and then, accepted at edge at or just after it, write RING_RESET or CMD_CONS (to the ring's
    producer index, so that nothing is fetched again). Returns the edge at which the writes were started and the
    edge that accepted the cutting write."""
    bench = top.bench
    csr = top.csr
    if at > bench.edge:
        await bench.cycles(at - bench.edge)
    started = bench.edge
    top.ctrl = LOOKUP_EN
    stop = csr.start_write(defs.OM_REG_CTRL, LOOKUP_EN)
    if how == "ring reset":
        access = csr.start_write(defs.OM_REG_CTRL, LOOKUP_EN | RING_RESET)
    else:
        access = csr.start_write(defs.OM_REG_CMD_CONS, top.ring.prod)
    await stop.event.wait()
    top.host.reads_forbidden = "CTRL.RING_EN is 0"
    await access.event.wait()
    bench.check(access.response == 0, f"{how}: the cutting write was answered {access.response}")
    return started, access.accepted


async def resume(top, how, what):
    """After a cut: wait until the ring is idle (RING_RESET_DONE after a ring reset), and start it again where
    software left it, at index 0 after a ring reset."""
    bench = top.bench
    ring = top.ring
    csr = top.csr
    if how == "ring reset":
        await wait_status(top, defs.OM_STATUS_RING_RESET_DONE, 1, 5000, what)
        done_seen = bench.edge
        late = [record for record in ring.completions if record.edge > done_seen]
        bench.check(not late, f"{what}: a completion written after RING_RESET_DONE was read")
        bench.check(top.host.outstanding() == 0, f"{what}: RING_RESET_DONE with transfers outstanding")
        cons = await csr.read(defs.OM_REG_CMD_CONS)
        cpl_prod = await csr.read(defs.OM_REG_CPL_PROD)
        bench.check(cons == 0 and cpl_prod == 0, f"{what}: CMD_CONS {cons} and CPL_PROD {cpl_prod} after the reset")
        ring.restart_software()
        await csr.write(defs.OM_REG_CPL_CONS, 0)
        await csr.write(defs.OM_REG_INT_STATUS, (1 << defs.OM_INT_CAUSES) - 1)
        await ring.doorbell()
    else:
        await wait_status(top, defs.OM_STATUS_RING_IDLE, 1, 5000, what)
        cons = await csr.read(defs.OM_REG_CMD_CONS)
        bench.check(cons == ring.prod, f"{what}: CMD_CONS {cons} after it was written with {ring.prod}")
        # a fence that was not started never completes
        ring.abandon()
        ring.cons = ring.prod
    top.host.reads_forbidden = None
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    await wait_status(top, defs.OM_STATUS_RING_IDLE, 1, 5000, what)


async def healthy(top, what):
    """A fence posted after the cuts completes."""
    entries = await top.ring.post([cmd.fence(top.rng.getrandbits(64), version=top.versions.latest, note=what)])
    await top.ring.wait_done(entries[0], 5000)


class Sweep:
    """Cuts accepted in every cycle of a window after an anchor edge. The register port's handshake takes a few
    cycles, so the lead from the requested edge to the accepting edge is learnt and each offset is tried again,
    up to five times, until a cut lands on it."""

    def __init__(self, first, last):
        self.wanted = list(range(first, last + 1))
        self.hit = {}
        self.lead = 0
        self.tries = {}

    def next_offset(self):
        for offset in self.wanted:
            if offset not in self.hit and self.tries.get(offset, 0) < 5:
                return offset
        return None

    def request(self, anchor, offset):
        self.tries[offset] = self.tries.get(offset, 0) + 1
        return anchor + offset - self.lead

    def landed(self, anchor, started, accepted):
        self.lead = accepted - started
        self.hit.setdefault(accepted - anchor, 0)
        self.hit[accepted - anchor] += 1
        return accepted - anchor

    def missing(self):
        return [offset for offset in self.wanted if offset not in self.hit]


async def consume(top):
    """Software advances CPL_CONS over every completion written."""
    ring = top.ring
    await top.csr.write(defs.OM_REG_CPL_CONS, ring.cpl_cons)
    ring.cpl_cons_written = ring.cpl_cons


def quiet_register_port(top):
    """Register writes without random skew, and CPL_CONS written as soon as a completion is seen, so that the
    cutting write is accepted a fixed number of cycles after it is started."""
    top.csr.skew = 0
    top.ring.cpl_lag = (0, 0)


class FlipSet:
    """FLIP_ENTRIES buckets in use, each with a second displacement pair whose slots hold the same records as the
    first. Flipping between the two pairs changes no answer, so a flip may be repeated in either direction, and the
    stored banks show whether a cut flip was performed whole."""

    def __init__(self, fib, rng, first=None):
        directory = fib.directory
        self.fib = fib
        self.buckets = []
        self.pairs = {}
        self.records = []
        used = sorted(bucket for bucket, members in directory.members.items() if members and bucket != first)
        rng.shuffle(used)
        for bucket in ([first] if first is not None else []) + used:
            keys = directory.members[bucket]
            second = directory.find(keys)
            if second is None or second == directory.displacement[bucket]:
                continue
            if any(key not in fib.bins for key in keys):
                continue
            for key in keys:
                _, h1, h2 = mix(key)
                slot = slot_of(h1, h2, second[0], second[1], directory.record_bits)
                # the second slots stay taken, since both pairs stay in use
                directory._take(slot)
                directory.owner[slot] = key
                self.records.append((slot, fib.record_image(fib.bins[key])))
            self.pairs[bucket] = [directory.displacement.get(bucket, (0, 0)), second]
            self.buckets.append(bucket)
            if len(self.buckets) == FLIP_ENTRIES:
                break
        self.current = 0

    def record_commands(self, version):
        return [cmd.record_write(slot, record, version=version, note="record at the second slot")
                for slot, record in self.records]

    def flip_command(self, version):
        target = 1 - self.current
        return cmd.flip([(bucket, *self.pairs[bucket][target]) for bucket in self.buckets], version=version,
                        note=f"flip of {len(self.buckets)} buckets to their pair {target}")

    def bin_keys(self, rng, per_bin):
        keys = []
        for bucket in self.buckets:
            for key in self.fib.directory.members[bucket]:
                keys += bin_keys(self.fib, self.fib.bins[key], rng, per_bin)
        return keys


class DisplacementBanks:
    """Both displacement banks, read by the backdoor, each bucket's codeword at the bucket's address."""

    def __init__(self, top):
        self.banks = Backdoor(top.bench.dut, top.log).displacement_banks
        top.bench.check(sorted(self.banks) == [0, 1], f"found displacement banks {sorted(self.banks)}")

    def pair_index(self, flips, bucket):
        """Index (0 or 1) of the pair of the FlipSet that each bank holds for the bucket, or the raw codewords."""
        stored = [self.banks[bank][bucket].value.to_unsigned() for bank in (0, 1)]
        codes = [encode(image.displacement_entry(*pair)) for pair in flips.pairs[bucket]]
        return tuple(codes.index(value) if value in codes else hex(value) for value in stored)

    def state(self, flips):
        """"old" or "new" when both banks hold that pair of the FlipSet for every bucket, else None."""
        seen = {self.pair_index(flips, bucket) for bucket in flips.buckets}
        for name, index in (("old", flips.current), ("new", 1 - flips.current)):
            if seen == {(index, index)}:
                return name
        return None

    async def settled(self, bench, flips, limit):
        """Cycles until both banks agree on one pair for every bucket, or None after limit cycles."""
        start = bench.edge
        while self.state(flips) is None:
            if bench.edge - start >= limit:
                return None
            await bench.cycles(1)
        return bench.edge - start

    def check_whole(self, bench, flips, what):
        """Both banks hold one pair for every bucket of the flip, the old or the new; returns True for the new."""
        seen = {bucket: self.pair_index(flips, bucket) for bucket in flips.buckets}
        states = set(seen.values())
        old, new = (flips.current,) * 2, (1 - flips.current,) * 2
        if states <= {old} or states <= {new}:
            return states == {new}
        mixed = {bucket: state for bucket, state in seen.items() if state not in (old, new)}
        bench.error(f"{what}: the banks differ from a flip done whole or not at all; pair index per bank "
                    f"{dict(list(mixed.items())[:6])}, {len(mixed)} buckets differ, "
                    f"{sum(1 for state in seen.values() if state == new)} hold the new pair in both banks")
        return None


async def flip_cut_case(dut, how, seed_offset):
    top = Top(dut, f"flip_cut_{how.replace(' ', '_')}", seed_offset, cmd_size=8)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    routes = generate_table(ipv6=1500, ipv4=500, vrfs=2, seed=top.seed)
    fib = await bring_up(top, routes)
    flips = FlipSet(fib, rng)
    bench.check(len(flips.buckets) == FLIP_ENTRIES, f"only {len(flips.buckets)} buckets could be re-displaced")
    await ring.run_batches([cmd.Batch(commands=flips.record_commands(top.versions.latest) +
                                      [cmd.fence(rng.getrandbits(64), version=top.versions.latest)])])
    banks = DisplacementBanks(top)
    bench.check(banks.check_whole(bench, flips, "after the load") is False,
                "after the load the banks do not hold the loaded pairs at the buckets' addresses")
    keys = flips.bin_keys(rng, 4)
    top.keys.rate = 0.3
    top.keys.source = lambda: Lookup(*keys[rng.randrange(len(keys))])
    # reads slower than the doorbell's register write, so that the first cuts are not held behind it
    top.host.read_latency = (8, 12)
    quiet_register_port(top)
    arrival = CommandArrival(top)

    # The flip is done once its fence's token has entered, at least TOKEN_DRAIN cycles before the fence's
    # completion, so the window ends a little after that in a run without a cut.
    entries = await ring.post([flips.flip_command(top.versions.latest),
                               cmd.fence(rng.getrandbits(64), version=top.versions.latest)])
    arrival.watch(entries[0])
    await ring.wait_done(entries[-1], 5000)
    span = entries[-1].done_edge - arrival.edge_of(entries[0])
    bench.check(banks.check_whole(bench, flips, "the uncut flip") is True, "the uncut flip was not performed")
    flips.current ^= 1

    sweep = Sweep(0, span - TOKEN_DRAIN + 8)
    outcomes = {}
    busy = []
    while True:
        offset = sweep.next_offset()
        if offset is None:
            break
        entries = await ring.post([flips.flip_command(top.versions.latest),
                                   cmd.fence(rng.getrandbits(64), version=top.versions.latest)])
        arrival.watch(entries[0])
        await bench.until(lambda: arrival.edge_of(entries[0]) is not None, 2000, f"{how}: the flip's header")
        header = arrival.edge_of(entries[0])
        requested = sweep.request(header, offset)
        started, accepted = await cut(top, how, requested)
        landed = sweep.landed(header, started, accepted)
        what = f"{how} accepted {landed} cycles after the flip's header"
        await resume(top, how, what)
        # the banks must agree once the ring reads idle
        late = await banks.settled(bench, flips, span)
        if late:
            busy.append((landed, late))
        done = banks.check_whole(bench, flips, what)
        if done:
            flips.current ^= 1
        outcomes[landed] = done
    await healthy(top, f"after the {how}s")
    missing = [offset for offset in sweep.missing() if offset >= min(sweep.hit)]
    bench.check(not missing, f"no cut was accepted {missing} cycles after the flip's header")
    whole = sorted(offset for offset, done in outcomes.items() if done)
    untouched = sorted(offset for offset, done in outcomes.items() if done is False)
    bench.check(whole and untouched, f"cuts left the flip whole at {whole} and untouched at {untouched} cycles, the "
                                     "window does not reach both outcomes")
    bench.notes.append(f"{how}: cuts accepted {min(sweep.hit)} to {max(sweep.hit)} cycles after the flip's header "
                       f"(its fence completed {span} cycles after it when not cut), {len(sweep.hit)} offsets in "
                       f"{sum(sweep.tries.values())} tries; flip untouched at {untouched[:3]}..{untouched[-3:]}, "
                       f"whole at {whole[:3]}..{whole[-3:]}")
    # RING_IDLE is 1 only when nothing executes, so a flip's copy-back is done by then
    bench.check(not busy, f"{how}: after {len(busy)} cuts ({busy[0][0] if busy else 0} to {busy[-1][0] if busy else 0} "
                          f"cycles after the header) STATUS read RING_IDLE 1 while the banks still differed, for up "
                          f"to {max((late for _, late in busy), default=0)} more cycles")
    await top.quiesce()
    await top.report_errors()
    top.finish()


@cocotb.test()
async def flip_cut_by_ring_reset(dut):
    """A ring reset accepted in each cycle from the arrival of a 32-entry flip's header to past its fence's
    completion, under lookups of the flip's buckets: both displacement banks then hold the old pairs or the new
    pairs for every bucket, never a mix, and the ring runs on."""
    await flip_cut_case(dut, "ring reset", 801)


@cocotb.test()
async def flip_cut_by_cons_write(dut):
    """The same with RING_EN cleared and CMD_CONS written past the flip in each cycle."""
    await flip_cut_case(dut, "CMD_CONS write", 802)


def free_runs_in(fib, level, tile, count):
    """Up to count free words of one tile, as (first word, length) runs in word order."""
    used = fib.memory.used[level][tile]
    runs = []
    for word in range(fib.geometry.tile_words):
        if used[word] or count == 0:
            continue
        if runs and runs[-1][0] + runs[-1][1] == word:
            runs[-1][1] += 1
        else:
            runs.append([word, 1])
        count -= 1
    return runs


class DeepLeaf:
    """A table whose four /48 routes share one full-word leaf at level 7, the root of their bin, and the changes
    that software makes to it: a copy of the leaf with one result changed, at the end of a run of posted words in
    the leaf's tile, which every key of the leaf reads."""

    def __init__(self, top, fib, leaf_routes):
        self.top = top
        self.fib = fib
        width = fib.shape.width[IPV6]
        self.item = fib.bins[hash_key(0, IPV6, leaf_routes[0].prefix >> (128 - width))]
        self.engine = next(number for number in range(4) if self.item.roots[number] is not None)
        self.tree = self.item.trees[self.engine]
        kind, level, packing, _, _ = self.item.roots[self.engine]
        top.bench.check(kind == image.ROOT_LEAF and level == 7 and packing == 1 and len(self.tree.words) == 1,
                        f"the /48 leaf has root {self.item.roots[self.engine]}, the test needs one full-word leaf at "
                        "level 7")
        self.keys = [key for item in leaf_routes for key in keys_in(item, top.rng, 20)]

    @staticmethod
    async def bring_up(top):
        base = generate_table(ipv6=300, ipv4=100, vrfs=1, seed=top.seed, defaults=False)
        leaf_routes = [route(0, IPV6, f"2a00:1234:{0x5600 + number:x}::/48", 0x4800 + number) for number in range(4)]
        fib = await bring_up(top, base + leaf_routes, bubble=BUSY_BUBBLE, placement="deep")
        return DeepLeaf(top, fib, leaf_routes)

    async def changed_copy(self, what):
        """Write other data into the word of the next copy, then make the copy: returns the posted node command
        (a run of padding in the leaf's tile ending in the copy), the changed route, its version and the copy's
        pointer. The bin's root points at the copy in the builder's view from here on."""
        top = self.top
        bench = top.bench
        rng = top.rng
        fib = self.fib
        tree = self.tree
        kind, level, packing, slot, old = self.item.roots[self.engine]
        tile, _ = image.pointer_fields(old)
        runs = free_runs_in(fib, level, tile, LEVEL7_RUN)[:7]
        words = sum(length for _, length in runs)
        bench.check(words >= 32, f"{what}: only {words} free words in level {level} tile {tile}")
        copy_first, copy_length = runs[-1]
        copy = copy_first + copy_length - 1
        runs[-1][1] -= 1
        padding = [(level, tile, first, [rng.getrandbits(256) for _ in range(length)], False)
                   for first, length in runs if length]
        fib.memory.used[level][tile][copy] = 1
        stale = [cmd.node_write([(level, tile, copy, [rng.getrandbits(256)], False)], version=top.versions.latest,
                                note="stale data"), cmd.fence(rng.getrandbits(64), version=top.versions.latest)]
        await top.ring.run_batches([cmd.Batch(commands=stale)])

        position = rng.randrange(len(tree.entries))
        value, length, result = tree.entries[position]
        changed = route_of(fib, self.item, tree.entries[position])
        new_result = (result + 1 + rng.randrange((1 << 20) - 1)) & 0xFFFFF
        tree.entries[position] = (value, length, new_result)
        data = image.leaf_first_word(tree.entries[:tree.words[0]], tree.offset, tree.width)
        new_route = changed._replace(result=new_result)
        version = top.versions.commit([(True, new_route)])
        fib.routes[new_route.ident] = new_route
        pointer = image.pointer(tile, copy)
        self.item.roots[self.engine] = (kind, level, packing, slot, pointer)
        fib.words[(level, pointer)] = data
        posted = cmd.node_write(padding + [(level, tile, copy, [data], False)], version=version,
                                note="posted run at level 7 ending in the copy")
        return posted, new_route, version, old

    async def reuse(self, old, version):
        """Software writes other data into the old leaf at once."""
        top = self.top
        level = 7
        tile, word = image.pointer_fields(old)
        self.fib.memory.free(level, old, 1)
        self.fib.words.pop((level, old), None)
        entries = await top.ring.post([cmd.node_write([(level, tile, word, [top.rng.getrandbits(256)], False)],
                                                      version=version, note="old leaf reused"),
                                       cmd.fence(top.rng.getrandbits(64), version=version)])
        await top.ring.wait_done(entries[-1])


def check_hold(bench, what, watch, linked, completed, holds):
    """The change first seen after the linking command waited at least HOLD_LEAST cycles, and before the
    completion of the fence behind it."""
    first = watch.first.get(0)
    bench.check(first is not None and first < completed,
                f"{what}: the fence's completion written at edge {completed}, the change first seen by a key sent "
                f"at edge {first}")
    if first is not None:
        holds.append((first - linked.fetched_edge, completed - first))
        bench.check(first - linked.fetched_edge >= HOLD_LEAST,
                    f"{what}: the change was seen {first - linked.fetched_edge} cycles after the command linking it "
                    "was fetched, so the posted words did not wait at level 7 and the case was not made")


@cocotb.test()
async def fence_behind_waiting_record(dut):
    """Command A posts 64 words at level 7 into the tile that every key reads there, the last of them a copy of the
    keys' leaf with one result changed; command B commits the bin record that links the copy; fence F follows.
    The copy first holds other data, and once F completes software writes other data into the old leaf, so a
    record in force before A's words land, or a completion written before B is in force, gives a wrong answer.
    B must be seen before F's completion is written."""
    top = Top(dut, "fence_behind_waiting_record", 803)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    leaf = await DeepLeaf.bring_up(top)
    top.keys.rate = 1.0
    top.host.read_latency = (1, 4)
    top.host.arready_chance = 1.0
    ring.cpl_lag = (0, 0)

    holds = []
    for round_number in range(3):
        what = f"round {round_number}"
        posted, new_route, version, old = await leaf.changed_copy(what)
        commands = [posted,
                    cmd.record_write(leaf.item.slot, leaf.fib.record_image(leaf.item), version=version,
                                     note="B: record to the copy"),
                    cmd.fence(rng.getrandbits(64), version=version, note="F")]
        watch = AnswerWatch(top)
        shown = watch.watch_changes([(True, new_route)], version)
        bench.check(shown == [0], f"{what}: no key shows the change of {new_route}")
        watch.look_up(extra=leaf.keys)
        await bench.cycles(100)
        entries = await ring.post(commands)
        await ring.wait_done(entries[-1])
        await leaf.reuse(old, version)
        await bench.cycles(100)
        check_hold(bench, what, watch, entries[1], entries[-1].done_edge, holds)
        watch.close()
    bench.notes.append(f"B first seen (cycles after its fetch, and before F's completion): {holds}")
    await top.quiesce()
    await top.report_errors()
    top.finish()


@cocotb.test()
async def flip_behind_posted_words(dut):
    """Flips of 1, 6 and up to 32 entries, each re-displacing the bucket of the keys' bin, behind a run of 64
    posted words at level 7 in the tile that every key reads there, the last of them a copy of the keys' leaf with
    one result changed. The bin's record at its slot under the new pair already points at the copy, so the flip's
    toggle links it: a toggle in force before the copy lands gives a wrong answer, and so does a completion of the
    fence behind it written before the toggle, once software writes other data into the old leaf."""
    top = Top(dut, "flip_behind_posted_words", 808)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    leaf = await DeepLeaf.bring_up(top)
    fib = leaf.fib
    top.keys.rate = 1.0
    top.host.read_latency = (1, 4)
    top.host.arready_chance = 1.0
    ring.cpl_lag = (0, 0)
    directory = fib.directory
    bucket = directory.bucket_of(leaf.item.key)
    flips = FlipSet(fib, rng, first=bucket)
    bench.check(flips.buckets[:1] == [bucket] and len(flips.buckets) >= 24,
                f"buckets {flips.buckets[:4]} ({len(flips.buckets)}) re-displaced, the test needs the leaf's bucket "
                f"{bucket} first and at least 24 in all")
    await ring.run_batches([cmd.Batch(commands=flips.record_commands(top.versions.latest) +
                                      [cmd.fence(rng.getrandbits(64), version=top.versions.latest)])])
    current = dict.fromkeys(flips.buckets, 0)
    _, h1, h2 = mix(leaf.item.key)

    holds = []
    for count in (1, 6, len(flips.buckets)):
        what = f"flip of {count}"
        posted, new_route, version, old = await leaf.changed_copy(what)
        chosen = flips.buckets[:count]
        target = {number: 1 - current[number] for number in chosen}
        slot = slot_of(h1, h2, *flips.pairs[bucket][target[bucket]], directory.record_bits)
        # the record of the bin at its slot under the new pair, not yet reachable, goes first
        record = [cmd.record_write(slot, fib.record_image(leaf.item), version=version - 1,
                                   note="record at the slot of the new pair"),
                  cmd.fence(rng.getrandbits(64), version=version - 1)]
        await ring.run_batches([cmd.Batch(commands=record)])
        flip = cmd.flip([(number, *flips.pairs[number][target[number]]) for number in chosen], version=version,
                        note=f"flip of {count}")
        watch = AnswerWatch(top)
        shown = watch.watch_changes([(True, new_route)], version)
        bench.check(shown == [0], f"{what}: no key shows the change of {new_route}")
        watch.look_up(extra=leaf.keys)
        await bench.cycles(100)
        entries = await ring.post([posted, flip, cmd.fence(rng.getrandbits(64), version=version)])
        await ring.wait_done(entries[-1])
        current.update(target)
        await leaf.reuse(old, version)
        await bench.cycles(100)
        check_hold(bench, what, watch, entries[1], entries[-1].done_edge, holds)
        watch.close()
    bench.notes.append(f"the flip's change first seen (cycles after its fetch, and before the fence's completion): "
                       f"{holds}")
    await top.quiesce()
    await top.report_errors()
    top.finish()


@cocotb.test()
async def fence_cut_by_ring_reset(dut):
    """A ring reset accepted in each cycle from the arrival of a fence behind an in-place commit through its token
    and its drain, under lookups of the commit's keys. RING_RESET_DONE always comes, no completion is written after
    it, a completion written for the fence means its commit is in force, and once software posts both again the
    fence completes."""
    top = Top(dut, "fence_cut_by_ring_reset", 804, cmd_size=8)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    routes = generate_table(ipv6=1500, ipv4=500, vrfs=2, seed=top.seed)
    fib = await bring_up(top, routes, bubble=4)
    planner = Planner(fib)
    top.keys.rate = 0.5
    top.host.read_latency = (8, 12)
    quiet_register_port(top)
    arrival = CommandArrival(top)
    # Software consumes completions itself, between the cuts, so that no CPL_CONS write meets a cutting write.
    # Each ring reset empties the completion ring again.
    await hold_consumer(top)

    # The fence's beats are held in host memory until a chosen edge, so that the reset can also be accepted
    # before they arrive. The cycles from the release to the header, and from the cut's start to its acceptance,
    # are learnt as the sweep goes.
    sweep = Sweep(-4, TOKEN_DRAIN + 20)
    arrive, lead = 2, 4
    completed = []
    dropped = []
    while True:
        offset = sweep.next_offset()
        if offset is None:
            break
        # an in-place commit whose change keys show
        for _ in range(20):
            updates = leaf_changes(fib, rng, 1)
            first = top.versions.latest + 1
            commands = planned_commits(planner, top.versions, updates)
            commands.append(cmd.fence(rng.getrandbits(64), version=first, note="fence under the ring reset"))
            watch = AnswerWatch(top)
            if watch.watch_changes(updates, first):
                break
            watch.close()
            await ring.wait_done((await ring.post(commands))[-1])
            await consume(top)
        else:
            bench.fail("none of 20 changes shows at a key")
        watch.look_up()
        top.host.rvalid_chance = 0.0
        entries = await ring.post(commands)
        arrival.watch(entries[-1])
        await bench.until(lambda: top.host.bursts and bench.edge > top.host.bursts[-1][3], 2000,
                          "the read burst of the commit and the fence")
        sweep.tries[offset] = sweep.tries.get(offset, 0) + 1
        gap = offset - lead + arrive
        if gap < 0:
            cutting = cocotb.start_soon(cut(top, "ring reset", bench.edge))
            await bench.cycles(-gap)
            release = bench.edge
            top.host.rvalid_chance = 1.0
            started, accepted = await cutting
        else:
            release = bench.edge
            top.host.rvalid_chance = 1.0
            started, accepted = await cut(top, "ring reset", release + gap)
        await bench.until(lambda: arrival.edge_of(entries[-1]) is not None, 2000, "the fence's header")
        header = arrival.edge_of(entries[-1])
        arrive, lead = header - release, accepted - started
        landed = accepted - header
        sweep.hit[landed] = sweep.hit.get(landed, 0) + 1
        what = f"ring reset accepted {landed} cycles after the fence's header"
        await resume(top, "ring reset", what)
        if entries[-1].done:
            completed.append(landed)
        else:
            dropped.append(landed)
        # software posts both again, which is harmless where they were done
        entries = await ring.post(commands, replay=True)
        await ring.wait_done(entries[-1], 5000)
        await watch.sweep()
        bench.check(0 in watch.first, f"{what}: the commit was not seen after it was posted again")
        watch.close()
    await consume(top)
    await healthy(top, "after the ring resets")
    missing = [offset for offset in sweep.missing() if offset >= min(sweep.hit)]
    bench.check(not missing, f"no ring reset was accepted {missing} cycles after the fence's header")
    bench.check(completed and dropped, f"the fence completed under resets accepted {sorted(set(completed))} and had no "
                                       f"completion under {sorted(set(dropped))} cycles after its header, the window "
                                       "does not reach both outcomes")
    bench.notes.append(f"ring resets accepted {min(sweep.hit)} to {max(sweep.hit)} cycles after the fence's header, "
                       f"{len(sweep.hit)} offsets in {sum(sweep.tries.values())} tries; the fence had no completion "
                       f"under resets at {sorted(set(dropped))} and completed under the rest")
    await top.quiesce()
    await top.report_errors()
    top.finish()


# posted words at the head of the cut node command, so that its payload is still arriving through the window
CUT_POSTED = 20
CUT_WINDOW = 45


def two_commands(top, fib, planner, rng, padding):
    """A node command of CUT_POSTED posted words and two in-place leaf commits at distinct levels, a VRF-default
    entry behind it, and a fence: changes 0 and 1 in the node command, change 2 in the entry."""
    versions = top.versions
    updates = leaf_changes(fib, rng, 2)
    first = versions.latest + 1
    commits = planned_commits(planner, versions, updates)
    level, tile, word = padding[0]
    targets = [(level, tile, word, [rng.getrandbits(256) for _ in range(CUT_POSTED)], False)]
    targets += [(at_level, at_tile, at_word, [data], True) for at_level, at_tile, at_word, data in commit_fields(commits)]
    node = cmd.node_write(targets, version=versions.latest, note="posted words and two commits")
    node.versions = [command.version for command in commits]
    defaults = [item for item in fib.routes.values() if item.length == 0]
    default = defaults[rng.randrange(len(defaults))]
    change = (True, default._replace(result=rng.randrange(1 << 20)))
    entry = [command for batch in plan(planner, versions, [change]) for command in batch.commands
             if command.opcode != cmd.OP_FENCE]
    if len(entry) != 1 or entry[0].opcode != cmd.OP_ENTRY:
        raise RuntimeError(f"a VRF-default change gave {[command.note for command in entry]}")
    commands = [node, entry[0], cmd.fence(rng.getrandbits(64), version=versions.latest, note="closing fence")]
    return commands, updates + [change], first


async def two_commands_cut(dut, how, seed_offset):
    top = Top(dut, f"two_commands_cut_{how.replace(' ', '_')}", seed_offset, cmd_size=8)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    routes = generate_table(ipv6=1500, ipv4=500, vrfs=2, seed=top.seed)
    fib = await bring_up(top, routes, bubble=4)
    planner = Planner(fib)
    padding = free_words(fib, CUT_POSTED, rng, set())
    top.keys.rate = 0.5
    top.host.read_latency = (8, 12)
    quiet_register_port(top)
    arrival = CommandArrival(top)
    if how == "ring reset":
        await hold_consumer(top)

    sweep = Sweep(0, CUT_WINDOW)
    outcomes = {}
    while True:
        offset = sweep.next_offset()
        if offset is None:
            break
        for _ in range(20):
            commands, updates, first = two_commands(top, fib, planner, rng, padding)
            watch = AnswerWatch(top)
            shown = watch.watch_changes(updates, first, per_change=8)
            if 2 in shown and (0 in shown or 1 in shown):
                break
            watch.close()
            await ring.wait_done((await ring.post(commands))[-1])
            if how == "ring reset":
                await consume(top)
        else:
            bench.fail("none of 20 command pairs shows at keys")
        watch.look_up()
        entries = await ring.post(commands)
        arrival.watch(entries[0])
        await bench.until(lambda: arrival.edge_of(entries[0]) is not None, 2000, "the node command's header")
        header = arrival.edge_of(entries[0])
        started, accepted = await cut(top, how, sweep.request(header, offset))
        landed = sweep.landed(header, started, accepted)
        what = f"{how} accepted {landed} cycles after the node command's header"
        await resume(top, how, what)
        await watch.sweep()

        # what is done is a prefix of the commands, the node command's two commits together
        seen = tuple(sorted(name for name in watch.first if name in shown))
        node_seen = [name for name in (0, 1) if name in shown and name in seen]
        whole_node = entries[0].fetched_edge is not None
        bench.check(len(node_seen) in (0, len([name for name in (0, 1) if name in shown])),
                    f"{what}: only changes {node_seen} of the node command's two commits were seen")
        bench.check(2 not in seen or node_seen or not [name for name in (0, 1) if name in shown],
                    f"{what}: the VRF default behind the node command was seen without the node command's commits")
        bench.check(whole_node or not node_seen,
                    f"{what}: the node command's commits were seen though the command was never fetched whole")
        outcomes[landed] = "none" if not seen else "node" if 2 not in seen else "both"

        # software posts the commands again, which is harmless where they were done
        entries = await ring.post(commands, replay=True)
        await ring.wait_done(entries[-1], 5000)
        if how == "ring reset":
            await consume(top)
        await watch.sweep()
        missing = [name for name in shown if name not in watch.first]
        bench.check(not missing, f"{what}: changes {missing} not seen after the commands were posted again")
        watch.close()
    if how == "ring reset":
        await consume(top)
    await healthy(top, f"after the {how}s")
    missing = [offset for offset in sweep.missing() if offset >= min(sweep.hit)]
    bench.check(not missing, f"no cut was accepted {missing} cycles after the node command's header")
    kinds = {}
    for landed, outcome in sorted(outcomes.items()):
        kinds.setdefault(outcome, []).append(landed)
    bench.check(len(kinds) >= 2, f"every cut gave the outcome {list(kinds)}")
    bench.notes.append(f"{how}: cuts accepted {min(sweep.hit)} to {max(sweep.hit)} cycles after the node command's "
                       f"header; changes seen before the commands were posted again, by offset: "
                       + "; ".join(f"{outcome} at {offsets[0]}..{offsets[-1]} ({len(offsets)})"
                                   for outcome, offsets in kinds.items()))
    await top.quiesce()
    await top.report_errors()
    top.finish()


@cocotb.test()
async def two_commands_cut_by_ring_reset(dut):
    """A ring reset accepted in each cycle while a node command of posted words and two in-place commits, and a
    VRF-default entry behind it, are in the decoder: the changes seen are a prefix of the commands, the node
    command's two commits together and only if it was fetched whole, and all are seen once software posts the
    commands again."""
    await two_commands_cut(dut, "ring reset", 805)


@cocotb.test()
async def two_commands_cut_by_cons_write(dut):
    """The same with RING_EN cleared and CMD_CONS written past the commands."""
    await two_commands_cut(dut, "CMD_CONS write", 806)


# member words of the failing member commands, four to a beat, in words that no group covers
BAD_MEMBER_FIRST = 200
BAD_MEMBER_WORDS = 16


def bad_cases(top):
    """(name, beats, fetch errors by beat, code, words of the member command written before the failing beat)."""
    record = cmd.record_write(5, 0x77 << 64).beats[0]
    node = cmd.node_write([(8, 0, 0, [1, 2], False)]).beats
    words = [member_word(0xB0000 + number, 0xB1000 + number) for number in range(BAD_MEMBER_WORDS)]
    member = member_beats(BAD_MEMBER_FIRST, words)
    return [
        ("unknown opcode", [0x0D], None, defs.OM_ERR_OPCODE, 0),
        ("record header with a reserved bit", [record | (1 << 30)], None, defs.OM_ERR_RESERVED, 0),
        ("node target at level 8", node, None, defs.OM_ERR_LEVEL, 0),
        ("member write with SLVERR on its third beat", member, {2: SLVERR}, defs.OM_ERR_SLVERR, 4),
        ("member write with DECERR on its third payload beat", member, {3: DECERR}, defs.OM_ERR_DECERR, 8),
    ]


def good_command(top, fib, planner, rng, kind, updates):
    """One good command of a kind, its route changes added to updates."""
    versions = top.versions
    if kind == "in-place commit":
        change = leaf_changes(fib, rng, 1)
        updates += change
        return planned_commits(planner, versions, change)[0]
    if kind == "VRF default":
        defaults = [item for item in fib.routes.values() if item.length == 0]
        change = [(True, defaults[rng.randrange(len(defaults))]._replace(result=rng.randrange(1 << 20)))]
        updates += change
        return [command for batch in plan(planner, versions, change) for command in batch.commands
                if command.opcode != cmd.OP_FENCE][0]
    if kind == "posted member words":
        return raw_command(member_beats(BAD_MEMBER_FIRST + BAD_MEMBER_WORDS, [rng.getrandbits(40) for _ in range(9)]),
                           versions.latest, "posted member words")
    return cmd.fence(rng.getrandbits(64), version=versions.latest, note="fence")


@cocotb.test()
async def error_behind_good(dut):
    """Each failing command (unknown opcode, reserved bit, level 8, SLVERR on the third beat and DECERR on the
    third payload beat of a member write) directly behind each good kind (an in-place commit, a VRF-default entry,
    posted member words, a fence), in one burst with an in-place commit and a fence behind it. The good command is
    seen, the ring halts at the failing one with its code, the member write leaves written only the words of the
    beats before the failed one, nothing behind it is seen until a restart past it, and then all of it is."""
    top = Top(dut, "error_behind_good", 807, cmd_size=8)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    routes = generate_table(ipv6=1500, ipv4=500, vrfs=2, seed=top.seed)
    fib = await bring_up(top, routes, bubble=4)
    planner = Planner(fib)
    top.keys.rate = 0.5
    top.host.read_latency = (1, 4)
    top.host.arready_chance = 1.0

    # the member RAM, learnt from a known word, and the failing command's words cleared
    before = [member_word(0xA0000 + number, 0xA1000 + number) for number in range(BAD_MEMBER_WORDS)]
    entries = await ring.post([raw_command(member_beats(BAD_MEMBER_FIRST, before), top.versions.latest, "known words"),
                               cmd.fence(rng.getrandbits(64), version=top.versions.latest)])
    await ring.wait_done(entries[-1])
    members = EcmpBackdoor(dut, top.log)
    members.learn("member", BAD_MEMBER_FIRST, before[0])

    cases = 0
    for name, beats, errors, code, written in bad_cases(top):
        for kind in ("in-place commit", "VRF default", "posted member words", "fence"):
            what = f"{name} behind {kind}"
            for _ in range(20):
                updates = []
                first = top.versions.latest + 1
                good = good_command(top, fib, planner, rng, kind, updates)
                behind = planned_commits(planner, top.versions, leaf_changes(fib, rng, 1))[0]
                updates += [(True, top.versions.changed[behind.version][0])]
                watch = AnswerWatch(top)
                shown = watch.watch_changes(updates, first, per_change=8)
                if len(shown) == len(updates):
                    break
                watch.close()
                await ring.run_batches([cmd.Batch(commands=[good, behind, cmd.fence(rng.getrandbits(64),
                                                                                      version=top.versions.latest)])])
            else:
                bench.fail(f"{what}: none of 20 changes shows at keys")
            late = len(updates) - 1
            watch.look_up()
            bad = bad_command(beats, code, top.versions.latest, name)
            index = (ring.prod + len(good.beats)) % ring.cmd_beats
            injected = []
            for beat, response in (errors or {}).items():
                address = ring.cmd_base + BEAT_BYTES * ((index + beat) % ring.cmd_beats)
                top.host.read_errors[address] = response
                injected.append(address)
            entries = await ring.post([good, bad, behind, cmd.fence(rng.getrandbits(64), version=top.versions.latest)])
            await top.expect_halt(entries[1], code, what)
            for address in injected:
                top.host.read_errors.pop(address)
            await watch.sweep()
            bench.check(all(number in watch.first for number in range(late)),
                        f"{what}: the good command's change was not seen at the halt")
            bench.check(late not in watch.first, f"{what}: the commit behind the failing command was seen before the "
                                                 "restart")
            if beats[0] & 0xFF == cmd.OP_MEMBER:
                stored = [members.intact("member", BAD_MEMBER_FIRST + number,
                                         member_word(0xB0000 + number, 0xB1000 + number))
                          for number in range(BAD_MEMBER_WORDS)]
                bench.check(stored == [number < written for number in range(BAD_MEMBER_WORDS)],
                            f"{what}: words {[number for number, new in enumerate(stored) if new]} of the failing "
                            f"member write were written, expected the {written} of the beats before the failed one")
            await top.restart((index + len(beats)) % ring.cmd_beats, what)
            # the halt dropped the fence behind from software's list of completions to come, and the restart runs it
            ring.waiting.append(entries[-1])
            await ring.wait_done(entries[-1])
            await watch.sweep()
            bench.check(late in watch.first, f"{what}: the commit behind the failing command was not seen after the "
                                             "restart")
            watch.close()
            if beats[0] & 0xFF == cmd.OP_MEMBER:
                entries = await ring.post([raw_command(member_beats(BAD_MEMBER_FIRST, before), top.versions.latest,
                                                       "known words again"),
                                           cmd.fence(rng.getrandbits(64), version=top.versions.latest)])
                await ring.wait_done(entries[-1])
            cases += 1
    bench.notes.append(f"{cases} failing commands directly behind good ones")
    await top.quiesce()
    await top.report_errors()
    top.finish()
