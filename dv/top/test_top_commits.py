"""Whole commands, commit groups, fences that do not hold back later commands, the reuse rule, and the update
rate at 75% load with the builder's streams."""

import random

import cocotb

from model.omodel import aclgen
from model.omodel import commands as cmd
from model.omodel import ecmp
from model.omodel import image
from model.omodel.commands import Command
from model.omodel.hashing import hash_key
from model.omodel.streams import (incremental_changes, leaf_commit_batches, leaf_commit_changes, leaf_sites,
                                  planned_batches, relink_stream, single_commit)
from model.omodel.trie import Node

from tb import defs
from tb.acl import AclLookup, keys_in_rules
from tb.bench import read
from tb.env import LOOKUP_EN, RING_EN, Top
from tb.hostmem import BEAT_BYTES, SLVERR
from tb.spread import spread_lines
from tb.stream import Lookup
from tb.tables import IPV4, IPV6, Fib, KeyStream, Planner, generate_table, keys_in, plan, random_updates, route

FETCH_SLVERR = 11
LONG_TARGET = 40
# keys admitted between forced bubbles, so that a posted write to a tile that the keys read waits long
BUSY_BUBBLE = 20


async def bring_up(top, routes, bubble=None, backdoor=False, **fib_options):
    await top.start()
    fib = Fib(routes, top.geometry, seed=top.seed, **fib_options)
    await top.configure(shape=(fib.shape.width[0], fib.shape.width[1]), bubble=bubble,
                        int_enable=1 << defs.OM_INT_RING_HALT)
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    await top.load(fib, routes, backdoor=backdoor)
    return fib


def bin_keys(fib, item, rng, count):
    width = 32 if item.family == 0 else 128
    host = width - fib.shape.width[item.family]
    return [(item.vrf, item.family, (item.bits << host) | rng.getrandbits(host)) for _ in range(count)]


def free_run(fib, length):
    """(level, tile, first word) of length words in a tile that no engine holds."""
    memory = fib.memory
    if length > fib.geometry.tile_words:
        raise RuntimeError(f"a run of {length} words does not fit a tile")
    for level in range(8):
        for tile in range(fib.geometry.tiles):
            if not memory.claimed[level][tile]:
                return level, tile, 0
    raise RuntimeError(f"no unclaimed tile for {length} words")


def route_of(fib, item, entry):
    width = 32 if item.family == 0 else 128
    value, length, result = entry
    return fib.routes.get((item.vrf, item.family, length, value >> (128 - width)))


def in_place_changes(fib, rng, count):
    """Result changes of routes in distinct single-word leaves at distinct levels."""
    sites = leaf_sites(fib)
    rng.shuffle(sites)
    chosen = {}
    for level, engine, item, leaf in sites:
        if level in chosen or not leaf.entries:
            continue
        route_found = route_of(fib, item, leaf.entries[rng.randrange(len(leaf.entries))])
        if route_found is None:
            continue
        chosen[level] = route_found._replace(result=rng.randrange(1 << 20))
        if len(chosen) == count:
            break
    return [(True, chosen[level]) for level in sorted(chosen)]


def commit_targets(batches):
    targets = []
    for batch in batches:
        for command in batch.commands:
            if command.opcode == cmd.OP_FENCE:
                continue
            target = single_commit(command)
            if target is None:
                raise RuntimeError(f"a planned change gave {command.note!r}, not one in-place commit")
            targets.append((command, target))
    return targets


class AnswerWatch:
    """Earliest transfer edge of a key whose result shows each watched answer."""

    def __init__(self, top):
        self.first = {}
        self.watched = {}
        self.inner = top.sink.on_result
        top.sink.on_result = self.result

    def watch(self, name, key, answer):
        self.watched.setdefault(key, []).append((name, answer))

    def result(self, lookup, data, edge):
        got = ((data >> 28) & 3, (data >> 20) & 0xFF, data & 0xFFFFF)
        for name, answer in self.watched.get((lookup.vrf, lookup.family, lookup.address), ()):
            if got == answer and name not in self.first:
                self.first[name] = lookup.edge
        self.inner(lookup, data, edge)


@cocotb.test()
async def cut_node_command(dut):
    """A node command with in-place commits first and a long posted target, SLVERR on its last beat: none of its
    commits is seen, the ring halts at it with code 11, and after software writes it again a restart applies it
    whole. Once with one commit target, once with two at different levels."""
    top = Top(dut, "cut_node_command", 51)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    routes = generate_table(ipv6=3000, ipv4=1000, vrfs=2, seed=top.seed)
    fib = await bring_up(top, routes, bubble=4)
    planner = Planner(fib)
    top.keys.rate = 1.0

    for commits in (1, 2, 1, 2):
        updates = in_place_changes(fib, rng, commits)
        bench.check(len(updates) == commits, f"only {len(updates)} leaves at distinct levels for {commits} commits")
        first = top.versions.latest + 1
        targets = commit_targets(plan(planner, top.versions, updates))
        level, tile, word = free_run(fib, LONG_TARGET)
        filler = [rng.getrandbits(256) for _ in range(LONG_TARGET)]
        fields = [(target[0], target[1], target[2], [target[3]], True) for _, target in targets]
        fields.append((level, tile, word, filler, False))
        bad = cmd.node_write(fields, version=top.versions.latest, note=f"{commits} commits then a long target")
        bad.versions = list(range(first, first + commits))
        bad.expect = FETCH_SLVERR
        good = Command(bad.opcode, list(bad.beats), True, bad.version, bad.note)
        good.versions = bad.versions

        keys = []
        watch = AnswerWatch(top)
        for number, (_, item) in enumerate(updates):
            inside = keys_in(item, rng, 30)
            keys += inside
            for key in inside:
                new = top.versions.answer(*key, first + number)
                if new != top.versions.answer(*key, first - 1):
                    watch.watch(number, key, new)
        top.keys.source = lambda keys=keys: Lookup(*keys[rng.randrange(len(keys))])
        changed = sorted({name for entries in watch.watched.values() for name, _ in entries})
        bench.check(len(changed) == commits, f"keys show only commits {changed} of {commits}")
        await bench.cycles(100)

        index = ring.prod
        last = ring.cmd_base + BEAT_BYTES * ((index + len(bad.beats) - 1) % ring.cmd_beats)
        top.host.read_errors[last] = SLVERR
        posted = await ring.post([bad])
        await top.expect_halt(posted[0], FETCH_SLVERR, f"cut command with {commits} commits")
        bench.check(posted[0].record.code == FETCH_SLVERR,
                    f"cut command: completion code {posted[0].record.code}, expected {FETCH_SLVERR}")
        await bench.cycles(300)
        bench.check(not watch.first, f"keys saw commits of the cut command: {watch.first}")

        # software writes the command again and restarts at it
        top.host.read_errors.pop(last)
        rewritten = await ring.rewrite(posted[0], good)
        await top.restart(posted[0].index, f"restart at the cut command with {commits} commits")
        fence = await ring.post([cmd.fence(rng.getrandbits(64), version=top.versions.latest)])
        await ring.wait_done(fence[0])
        await bench.cycles(150)
        bench.check(rewritten.fetched_edge is not None, "the rewritten command was never fetched")
        missing = [name for name in changed if name not in watch.first]
        bench.check(not missing, f"no key saw commits {missing} of the rewritten command after its fence")
        top.sink.on_result = watch.inner
    await top.quiesce()
    await top.report_errors()
    top.finish()


@cocotb.test()
async def relink_before_fence(dut):
    """The bin's root node X links block L; Y, a copy of X, is posted; X is committed in place as a leaf; the
    record moves to Y, which links L again; fence. The builder frees X but not L, and the words it frees are
    written at once, with the bin's keys looked up in every cycle."""
    top = Top(dut, "relink_before_fence", 52)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    routes = generate_table(ipv6=3000, ipv4=1000, vrfs=2, seed=top.seed)
    fib = await bring_up(top, routes, bubble=3)
    planner = Planner(fib)
    top.keys.rate = 1.0

    rounds = 0
    for item in sorted(fib.bins.values(), key=lambda value: -sum(len(entries) for entries in value.entries)):
        if rounds == 4:
            break
        engine = next((engine for engine in range(4) if item.roots[engine] is not None
                       and item.roots[engine][0] == image.ROOT_NODE and isinstance(item.trees[engine], Node)
                       and item.trees[engine].packing == 1 and len(item.entries[engine]) >= 3), None)
        if engine is None:
            continue
        keys = bin_keys(fib, item, rng, 60)
        top.keys.source = lambda keys=keys: Lookup(*keys[rng.randrange(len(keys))])
        await bench.cycles(80)
        first = top.versions.latest + 1
        try:
            batch, block, x_word, y_word, (removal, restore) = relink_stream(planner, top.versions.lpm, item,
                                                                              engine)
        except ValueError:
            continue
        top.versions.changed[first] = [route_item for _, route_item in removal]
        top.versions.changed[first + 1] = [route_item for _, route_item in restore]
        freed = set(planner.released[-1])
        bench.check(x_word in freed, f"the builder did not free X at {x_word}")
        bench.check(not freed & set(block), f"the builder freed words of the relinked block {sorted(block)}")
        await ring.run_batches([batch])

        # posted writes to every word the fence freed, and to free words elsewhere
        words = {}
        for level, target in freed:
            tile, word = image.pointer_fields(target)
            words[(level, tile, word)] = rng.getrandbits(256)
        level, tile, word = free_run(fib, 16)
        for step in range(16):
            words[(level, tile, word + step)] = rng.getrandbits(256)
        reuse = cmd.Batch(commands=[cmd.node_write(targets, version=top.versions.latest, note="reuse")
                                    for targets in cmd.node_targets(words)])
        reuse.commands.append(cmd.fence(rng.getrandbits(64), version=top.versions.latest))
        await ring.run_batches([reuse])
        await bench.cycles(200)
        rounds += 1
    bench.check(rounds >= 2, f"only {rounds} bins could take the relink stream")
    bench.notes.append(f"relink stream in {rounds} bins, {sum(len(words) for _, words in planner.kept)} "
                       "relinked words held")
    await top.quiesce()
    await top.report_errors()
    top.finish()


@cocotb.test()
async def fences_do_not_hold(dut):
    """Fences and in-place commits alternate in one posting: each commit after a fence is seen before that fence's
    completion is written, and the completions come back in ring order with their cookies."""
    top = Top(dut, "fences_do_not_hold", 53)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    routes = generate_table(ipv6=3000, ipv4=1000, vrfs=2, seed=top.seed)
    fib = await bring_up(top, routes, bubble=2)
    planner = Planner(fib)
    top.keys.rate = 1.0
    ring.cpl_lag = (0, 4)

    for round_number in range(4):
        updates = in_place_changes(fib, rng, 6)
        first = top.versions.latest + 1
        targets = commit_targets(plan(planner, top.versions, updates))
        watch = AnswerWatch(top)
        keys = []
        commands = []
        cookies = []
        for number, ((command, _), (_, changed)) in enumerate(zip(targets, updates)):
            cookie = rng.getrandbits(64)
            cookies.append(cookie)
            commands.append(cmd.fence(cookie, version=first + number - 1, note=f"fence {number}"))
            commands.append(command)
            for key in keys_in(changed, rng, 20):
                new = top.versions.answer(*key, first + number)
                if new != top.versions.answer(*key, first + number - 1):
                    watch.watch(number, key, new)
                    keys.append(key)
        last_cookie = rng.getrandbits(64)
        cookies.append(last_cookie)
        commands.append(cmd.fence(last_cookie, version=top.versions.latest, note="last fence"))
        top.keys.source = lambda keys=keys: Lookup(*keys[rng.randrange(len(keys))])
        await bench.cycles(100)
        done = len(ring.completions)
        entries = await ring.post(commands)
        await ring.wait_done(entries[-1])
        await bench.cycles(100)
        fences = [entry for entry in entries if entry.command.opcode == cmd.OP_FENCE]
        got = [record.cookie for record in ring.completions[done:]]
        bench.check(got == cookies, f"completion cookies {[hex(value) for value in got]}, expected "
                                    f"{[hex(value) for value in cookies]}")
        bench.check(all(fences[number].done_edge < fences[number + 1].done_edge for number in range(len(fences) - 1)),
                    "completions out of ring order")
        for number in range(len(targets)):
            seen = watch.first.get(number)
            if seen is None:
                bench.error(f"round {round_number}: no key saw the commit after fence {number}")
                continue
            written = fences[number].done_edge
            bench.check(seen < written, f"round {round_number}: the commit after fence {number} was first seen by "
                                        f"a key sent at edge {seen}, its fence's completion was written at edge "
                                        f"{written}")
        bench.notes.append(f"round {round_number}: commit after each fence seen "
                           f"{[fences[number].done_edge - watch.first.get(number, 0) for number in range(len(targets))]}"
                           " cycles before that fence's completion")
        top.sink.on_result = watch.inner
    await top.quiesce()
    await top.report_errors()
    top.finish()


def level_padding(fib, level, count, rng):
    """Words of unclaimed tiles of one level, free before and after every planned change."""
    words = {}
    for tile in range(fib.geometry.tiles):
        if fib.memory.claimed[level][tile]:
            continue
        for word in range(fib.geometry.tile_words):
            words[(level, tile, word)] = rng.getrandbits(256)
            if len(words) == count:
                return words
    return words


def tile_padding(fib, level, tile, count, used_before, taken, rng):
    """Words of one claimed tile that are free before and after the planned change, outside its words."""
    used = fib.memory.used[level][tile]
    words = {}
    for word in range(fib.geometry.tile_words):
        if not used[word] and not used_before[level][tile][word] and (level, tile, word) not in taken:
            words[(level, tile, word)] = rng.getrandbits(256)
            if len(words) == count:
                break
    return words


class TileReads:
    """Lookup reads per level and tile, counted while enabled."""

    def __init__(self, top):
        self.levels = [top.bench.dut.u_mem.g_level[level].u_level.tile_read for level in range(8)]
        self.tiles = top.geometry.tiles
        self.enabled = False
        self.cycles = 0
        self.counts = {}

    def drive(self):
        pass

    def sample(self, edge):
        if not self.enabled:
            return
        self.cycles += 1
        for level, handle in enumerate(self.levels):
            value = read(handle)
            for tile in range(self.tiles):
                if (value >> tile) & 1:
                    self.counts[(level, tile)] = self.counts.get((level, tile), 0) + 1

    def start(self):
        self.enabled = True
        self.cycles = 0
        self.counts = {}

    def busiest(self, level):
        """The tile of a level read in at least half of the counted cycles, or None."""
        tiles = [(count, tile) for (at, tile), count in self.counts.items() if at == level]
        if not tiles:
            return None
        count, tile = max(tiles)
        return tile if 2 * count >= self.cycles else None


@cocotb.test()
async def posted_words_land_before_commit(dut):
    """A commit that links words posted just before it, behind a queue of posted writes at the same level that
    goes to a tile the keys read, so that it drains only in the bubbles: the linked words are first filled with
    other data, and the keys of the change are looked up in every cycle, so a lookup that read a linked word
    before it landed would answer wrongly."""
    top = Top(dut, "posted_words_land_before_commit", 54)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    routes = generate_table(ipv6=3000, ipv4=1000, vrfs=2, seed=top.seed)
    fib = await bring_up(top, routes, bubble=BUSY_BUBBLE)
    planner = Planner(fib)
    top.keys.rate = 1.0
    top.host.read_latency = (1, 8)
    reads = bench.add(TileReads(top))

    cases = 0
    busy_levels = 0
    attempts = 0
    while cases < 6 and attempts < 400:
        attempts += 1
        updates = [change for change in random_updates(top.versions.lpm, rng, 1, routes) if change[0]]
        if not updates:
            continue
        # the planner frees the words that the change unlinks, which lookups still read until it lands
        used_before = [[bytes(words) for words in tiles] for tiles in fib.memory.used]
        batches = plan(planner, top.versions, updates)
        commands = [command for batch in batches for command in batch.commands]
        notes = [command.note for command in commands]
        if "changed part" not in notes or "commit in place" not in notes or "bin record" in notes:
            await ring.run_batches(batches)
            continue
        cases += 1
        keys = keys_in(updates[0][1], rng, 40)
        top.keys.source = lambda keys=keys: Lookup(*keys[rng.randrange(len(keys))])
        reads.start()
        await bench.cycles(60)
        reads.enabled = False

        # stale data in the words about to be linked
        posted = [command for command in commands if command.note == "changed part"]
        stale = {}
        levels = set()
        for command in posted:
            header = command.beats[0]
            for index in range((header >> 8) & 0xF):
                field = (header >> (24 + 29 * index)) & ((1 << 29) - 1)
                level, tile, word = field & 0xF, (field >> 4) & 0xF, (field >> 8) & 0x3FF
                levels.add(level)
                for step in range(((field >> 18) & 0x3FF) + 1):
                    stale[(level, tile, word + step)] = rng.getrandbits(256)
        prefill = cmd.Batch(commands=[cmd.node_write(targets, version=top.versions.latest - 1, note="stale data")
                                      for targets in cmd.node_targets(stale)])
        prefill.commands.append(cmd.fence(rng.getrandbits(64), version=top.versions.latest - 1))
        for command in prefill.commands:
            command.version = batches[0].base_version
        await ring.run_batches([prefill])

        # A long posted queue at the same levels ahead of the linked words. Where the keys read one tile
        # of the level in most cycles, the queue goes to free words of that tile, so that its writes
        # land only in the bubbles and the linked words are still queued when an early token would pass.
        queue = {}
        for level in levels:
            tile = reads.busiest(level)
            if tile is None:
                queue.update(level_padding(fib, level, 150, rng))
            else:
                queue.update(tile_padding(fib, level, tile, 24, used_before, stale, rng))
                busy_levels += 1
        ahead = [cmd.node_write(targets, version=batches[0].base_version, note="queue")
                 for targets in cmd.node_targets(queue)]
        first = commands.index(posted[0])
        batches[0].commands[first:first] = ahead
        await ring.run_batches(batches)
        await bench.cycles(150)
    bench.check(cases >= 3, f"only {cases} changes linked posted words through an in-place commit")
    bench.check(busy_levels >= 2, f"only {busy_levels} queues went to a tile that the keys read")
    bench.notes.append(f"{cases} commits linking words posted behind a queue at each level, {busy_levels} of "
                       "the queues in a tile that the keys read")
    await top.quiesce()
    await top.report_errors()
    top.finish()


@cocotb.test()
async def completion_after_last_read(dut):
    """A level-7 leaf is copied to a free word and the record moved to the copy; as soon as the fence's
    completion is written, software writes other data into the old word. Lookups of the leaf run in every
    cycle, so a completion written before the last lookup admitted ahead of the fence had read level 7 would
    let that lookup read the new data."""
    top = Top(dut, "completion_after_last_read", 55)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    base = generate_table(ipv6=300, ipv4=100, vrfs=1, seed=top.seed, defaults=False)
    leaf = [route(0, IPV6, f"2a00:1234:{0x5600 + number:x}::/48", 0x4800 + number) for number in range(4)]
    routes = base + leaf
    fib = await bring_up(top, routes, bubble=2, placement="deep")
    width = fib.shape.width[IPV6]
    item = fib.bins[hash_key(0, IPV6, leaf[0].prefix >> (128 - width))]
    engine = next(number for number in range(4) if item.roots[number] is not None)
    root = item.roots[engine]
    bench.check(root[0] == image.ROOT_LEAF and root[1] == 7 and root[2] == 1,
                f"the /48 leaf has root {root}, the test needs one full-word leaf at level 7")
    top.keys.rate = 1.0
    top.host.read_latency = (1, 3)
    top.host.arready_chance = 1.0
    ring.cpl_lag = (0, 0)
    keys = []
    for item_route in leaf:
        keys += keys_in(item_route, rng, 20)
    top.keys.source = lambda: Lookup(*keys[rng.randrange(len(keys))])
    await bench.cycles(200)

    reaction = []
    for round_number in range(10):
        kind, level, packing, slot, old = item.roots[engine]
        new = fib.memory.alloc(level, engine, 1)
        bench.check(new is not None, "no free word at level 7")
        data = fib.words[(level, old)]
        new_tile, new_word = image.pointer_fields(new)
        item.roots[engine] = (kind, level, packing, slot, new)
        fib.words[(level, new)] = data
        version = top.versions.latest
        move = [cmd.node_write([(level, new_tile, new_word, [data], False)], version=version, note="copy of leaf"),
                cmd.record_write(item.slot, fib.record_image(item), version=version, note="record to copy"),
                cmd.fence(rng.getrandbits(64), version=version, note="leaf moved")]
        entries = await ring.post(move)
        await ring.wait_done(entries[-1])
        old_tile, old_word = image.pointer_fields(old)
        fib.memory.free(level, old, 1)
        fib.words.pop((level, old), None)
        reuse = await ring.post([cmd.node_write([(level, old_tile, old_word, [rng.getrandbits(256)], False)],
                                                version=version, note="old leaf reused"),
                                 cmd.fence(rng.getrandbits(64), version=version)])
        await ring.wait_done(reuse[-1])
        reaction.append(reuse[0].fetched_edge - entries[-1].done_edge)
        await bench.cycles(rng.randint(20, 120))
    bench.notes.append(f"old leaf's new data fetched {min(reaction)} to {max(reaction)} cycles after the completion "
                       "was written")
    await top.quiesce()
    await top.report_errors()
    top.finish()


# Every route of a rate row names a group, and group and member changes go into every batch of its update stream.
# The stream's groups take sizes up to MEMBER_SIZE_MOST, so that a posted block never holds the ring for long.
RATE_GROUPS = 64
MEMBER_FILL = 0.4
MEMBER_SIZE_MOST = 64
IN_PLACE_SHARE = 0.5
# group and member changes spliced into each batch of the route stream
MEMBER_CHANGES = 2
# Software posts batch n of a rate row's stream once the fence of batch n - RATE_LAG - 1 has completed, and the
# planners reuse what a fence frees only RATE_LAG batches after it. With up to nine batches in flight the command
# ring still holds unread work when a fence's completion lets the next batch in.
RATE_LAG = 8
# groups that the stream never changes, for the spread report, and the share of routes that name them
STEADY_GROUPS = 3
STEADY_SHARE = 0.3


def member_changes(groups, rng, count, numbers):
    """count changes of the given groups without a fence: new members and weights in a new posted block with the
    entry committed to it, or one member word rewritten in place by a committed write. A group that finds no free
    block is rewritten in place instead."""
    for _ in range(count):
        number = numbers[rng.randrange(len(numbers))]
        if rng.random() >= IN_PLACE_SHARE:
            size = min(ecmp.random_size(rng), MEMBER_SIZE_MOST)
            if groups.place(number, ecmp.random_members(rng, size), note="group change") is not None:
                continue
        groups.move_member(number)


class MemberStream:
    """The groups of a rate row. Every route, in the table and in the update stream, names one of them through the
    ECMP window, and none is ever empty, so every destination hit is resolved. splice puts changes of the groups
    into the route planner's open batch ahead of its route changes, so that the batch's fence covers them; a block
    that a group change unlinks is reused lag batches later, as the route planner's words are."""

    def __init__(self, top, lag, changes):
        rng = top.rng
        self.top = top
        self.rng = rng
        self.changes = changes
        self.planner = top.ecmp_planner(lag=lag)
        geometry = self.planner.geometry
        groups = ecmp.random_groups(rng, geometry, RATE_GROUPS, fill=MEMBER_FILL, most=MEMBER_SIZE_MOST)
        free = [number for number in range(geometry.groups) if number not in groups]
        self.steady = sorted(rng.sample(free, STEADY_GROUPS))
        for number in self.steady:
            weights = [rng.randint(1, 12) for _ in range(rng.randint(2, 6))]
            indices = rng.sample(range(1 << 20), len(weights))
            groups[number] = list(zip(indices, weights))
        left = self.planner.populate(groups)
        if left:
            top.bench.fail(f"{len(left)} groups did not fit the member table")
        self.changing = sorted(number for number in groups if number not in self.steady)
        repeat = max(1, round(STEADY_SHARE * len(self.changing) / ((1 - STEADY_SHARE) * len(self.steady))))
        self.numbers = self.changing + self.steady * repeat
        self.window = ecmp.Window(True, rng.randrange(1, 1 << defs.OM_WINDOW_BASE_BITS))
        self.seed = rng.getrandbits(defs.OM_FLOW_HASH_BITS)
        self.start_counts = None

    def index(self):
        return self.window.index_of(self.numbers[self.rng.randrange(len(self.numbers))])

    def group_routes(self, routes):
        return [item._replace(result=self.index()) for item in routes]

    def grouped(self, updates):
        """Route changes with every added or changed route naming a group."""
        return [(add, item._replace(result=self.index()) if add else item) for add, item in updates]

    async def enable(self):
        await self.top.set_ecmp_window(True, self.window.base)
        await self.top.set_ecmp_seed(self.seed)

    def splice(self, planner):
        groups = self.planner
        batch = planner.batch
        if not batch.commands:
            batch.base_version = self.top.versions.latest
        member_changes(groups, self.rng, self.changes, self.changing)
        closed = groups.close()
        if closed is None:
            return
        # the route batch's own fence ends the changes, so the group planner's fence is left out
        batch.commands.extend(closed.commands[:-1])
        batch.last_version = groups.version
        planner.version = groups.version

    def mark(self):
        """Start the measured window: the results and resolutions seen so far."""
        board = self.top.scoreboard
        self.start_counts = (self.top.sink.received, board.resolved, list(board.statuses))

    def report(self, name, cycles, offered, executed):
        """The member stream over the measured window: offered, the Tally of the commands posted in it, and
        executed, that of the commands executed in it (counter 8)."""
        top = self.top
        bench = top.bench
        board = top.scoreboard
        received, resolved, statuses = self.start_counts
        results = top.sink.received - received
        resolved = board.resolved - resolved
        statuses = [now - before for now, before in zip(board.statuses, statuses)]
        posted, committed = offered.posted_members, offered.committed_members
        landed = executed.posted_members + executed.committed_members
        bench.notes.append(f"{name}: member words offered {(posted + committed) / cycles:.4f} per cycle ({posted} "
                           f"posted in blocks and {committed} committed one-word writes in {cycles} cycles), "
                           f"executed {landed / cycles:.4f} per cycle ({landed}); group commits offered "
                           f"{1000 * offered.group_commits / cycles:.2f} and executed "
                           f"{1000 * executed.group_commits / cycles:.2f} per 1,000 cycles; {resolved} of {results} "
                           f"results resolved ({resolved / max(1, results):.2%}), statuses hit {statuses[1]} miss "
                           f"{statuses[0]} poison {statuses[2]} empty group {statuses[3]}; window base "
                           f"{self.window.base:#x}, seed {self.seed:#06x}")
        bench.check(posted > 0 and committed > 0 and offered.group_commits > 0,
                    f"{name}: the member stream posted {posted} words, committed {committed} words and "
                    f"{offered.group_commits} group entries in the measured window")
        bench.check(resolved > 0 and resolved == statuses[1],
                    f"{name}: {resolved} results resolved of {statuses[1]} hits, every hit should name a group")


# The ACLs of a rate row, (number, family, rules) of each kind. Every key of the row classifies against one ACL of
# its family, and one ACL change goes into every batch of the update stream, the kinds taken in turn: a tree built
# again from a new list of the same kind and size and linked by its root entry, the same committed in place into
# the old root node word, and one rule block copied to a free row and linked by a leaf word committed in place.
RATE_ACLS = {"acl": ((0, IPV4, 48), (1, IPV6, 32)), "fw": ((2, IPV4, 32), (3, IPV6, 24)),
             "ipc": ((4, IPV4, 40), (5, IPV6, 32))}
ACL_CHANGES = ("root entry", "root node in place", "leaf commit")
ACL_POOL = 60


class AclStream:
    """The ACLs of a rate row and their update stream. splice puts one ACL change into the route planner's open
    batch, after the group and member changes and ahead of the route changes, so that the batch's fence covers it;
    the words and rows that it unlinks are reused lag batches later, as the route planner's words are. keys makes
    every key of a key source classified."""

    def __init__(self, top, lag):
        self.top = top
        self.lag = lag
        # a generator of its own, so that the route and member streams draw as they did without ACLs
        self.rng = random.Random(top.seed ^ 0xAC1_57EA)
        self.acls = {}
        self.kinds = {}
        for kind, layout in RATE_ACLS.items():
            self.acls.update(aclgen.generate_acls(kind, layout, seed=top.seed))
            self.kinds.update({(number, family): (kind, size) for number, family, size in layout})
        self.idents = sorted(self.acls)
        self.families = {family: [ident for ident in self.idents if ident[1] == family] for family in (IPV4, IPV6)}
        self.pools = {ident: keys_in_rules(acl, self.rng, ACL_POOL) for ident, acl in self.acls.items()}
        self.turn = 0
        self.waiting = []
        self.start_counts = None

    async def load(self):
        """Enable classification and load the ACLs through the ring."""
        top = self.top
        await top.set_acl_enable(True)
        commands = top.acl.load(self.acls)
        rows = sum(len(item.rows) for item in top.acl.placed.values())
        commands.append(cmd.fence(self.rng.getrandbits(64), version=top.versions.latest, note="ACL load"))
        await top.ring.run_batches([cmd.Batch(commands=commands)])
        top.acl.fence_done()
        top.bench.notes.append(f"{len(self.acls)} ACLs of {sum(len(acl) for acl in self.acls.values())} rules "
                               f"loaded in {rows} rule RAM rows")

    def keys(self, source):
        """A key source whose every key classifies: the route key with a five-tuple inside a rule of an ACL of its
        family, its destination the route key's own and, for a key with uRPF, its source the uRPF source."""
        rng = self.rng

        def make():
            lookup = source()
            idents = self.families[lookup.family]
            number, family = idents[rng.randrange(len(idents))]
            pool = self.pools[(number, family)]
            key = pool[rng.randrange(len(pool))]
            return AclLookup(lookup.vrf, family, lookup.address, source=lookup.source,
                             allow_default=lookup.allow_default, number=number, acl_source=key.source,
                             protocol=key.protocol, source_port=key.source_port,
                             destination_port=key.destination_port)

        return make

    def splice(self, planner):
        top = self.top
        software = top.acl
        space = software.space
        while len(self.waiting) > self.lag:
            space.pending = self.waiting.pop(0)
            space.retire()
        batch = planner.batch
        if not batch.commands:
            batch.base_version = top.versions.latest
        kind = ACL_CHANGES[self.turn % len(ACL_CHANGES)]
        self.turn += 1
        ident = self.idents[self.rng.randrange(len(self.idents))]
        if kind == "leaf commit":
            commands = software.move_block(ident)
        else:
            acl_kind, size = self.kinds[ident]
            acl = aclgen.generate_acl(acl_kind, ident[1], size, top.seed * 1000 + self.turn)
            commands = software.change(ident, acl, in_place=kind == "root node in place")
            self.acls[ident] = acl
            self.pools[ident] = keys_in_rules(acl, self.rng, ACL_POOL)
        self.waiting.append(space.pending)
        space.pending = []
        if not commands:
            return
        batch.commands.extend(commands)
        batch.last_version = top.versions.latest
        planner.version = top.versions.latest

    def mark(self):
        """Start the measured window: the ACL answers and changes so far."""
        software = self.top.acl
        self.start_counts = (list(self.top.scoreboard.acl_statuses), software.root_commits, software.in_place,
                             software.leaf_commits)

    async def report(self, name, cycles, offered, executed):
        """The ACL stream over the measured window, offered and executed being the Tallies of the commands posted
        and executed (counter 8) in it, and the classification counters over the whole run."""
        top = self.top
        bench = top.bench
        software = top.acl
        statuses, root_commits, in_place, leaf_commits = self.start_counts
        statuses = [now - before for now, before in zip(top.scoreboard.acl_statuses, statuses)]
        counters = [await top.counter(index) for index in (defs.OM_CNT_LOOKUPS, defs.OM_CNT_ACL_CLASSIFIED,
                                                          defs.OM_CNT_ACL_MATCHES, defs.OM_CNT_ACL_NO_MATCH,
                                                          defs.OM_CNT_ACL_POISONED)]
        board = top.scoreboard.acl_statuses
        bench.notes.append(f"{name}: rule rows offered {offered.rule_rows / cycles:.4f} per cycle ({offered.rule_rows} "
                           f"in {cycles} cycles), executed {executed.rule_rows / cycles:.4f} ({executed.rule_rows}); "
                           f"ACL words offered {offered.acl_words / cycles:.4f} ({offered.acl_words}, "
                           f"{offered.acl_word_commits} committed in place), executed {executed.acl_words / cycles:.4f} "
                           f"({executed.acl_words}, {executed.acl_word_commits} in place); ACL root commits offered "
                           f"{1000 * offered.acl_root_commits / cycles:.2f} and executed "
                           f"{1000 * executed.acl_root_commits / cycles:.2f} per 1,000 cycles")
        bench.notes.append(f"{name}: ACL changes in the window: {software.root_commits - root_commits} trees linked "
                           f"by their root entry, {software.in_place - in_place} in place at the root node, "
                           f"{software.leaf_commits - leaf_commits} rule blocks moved under a leaf commit; ACL answers "
                           f"in the window match {statuses[1]} no match {statuses[2]} poison {statuses[3]} not "
                           f"classified {statuses[0]}; counters 0 and 19 to 22 over the run {counters}")
        bench.check(offered.rule_rows > 0 and offered.acl_words > 0 and offered.acl_word_commits > 0
                    and offered.acl_root_commits > 0,
                    f"{name}: the ACL stream posted {offered.rule_rows} rule rows, {offered.acl_words} ACL words "
                    f"({offered.acl_word_commits} committed) and {offered.acl_root_commits} root entries in the "
                    "measured window")
        bench.check(board[0] == 0 and counters[0] == counters[1] == top.sink.received,
                    f"{name}: {board[0]} results not classified, counters 0 and 19 moved by {counters[0]} and "
                    f"{counters[1]} for {top.sink.received} results")
        bench.check(counters[2:] == board[1:], f"{name}: counters 20 to 22 {counters[2:]}, the results gave "
                                               f"{board[1:]}")
        bench.check(statuses[1] > 0 and statuses[2] > 0, f"{name}: ACL answers match {statuses[1]} and no match "
                                                         f"{statuses[2]} in the window")


def splices(*streams):
    """One planner hook that splices the changes of each stream in turn."""

    def before(planner):
        for stream in streams:
            stream.splice(planner)

    return before


def incremental_source(top, planner, routes, stream, members, acls, count=256, fence_every=16):
    """The builder's incremental stream without end, every added or changed route naming a group: count changes
    drawn at a time, planned one batch of fence_every as the batches are taken, with group and member changes and
    an ACL change spliced in front of each batch's route changes."""
    lpm = top.versions.lpm
    before = splices(members, acls)
    while True:
        updates = incremental_changes(planner, lpm, top.rng, count, routes, result=members.index)
        stream.add_focus([item for _, item in updates], per_route=1)
        for made, part, first in planned_batches(planner, lpm, updates, fence_every, before=before):
            top.versions.planned(part, first)
            yield from made


def leaf_commit_source(top, planner, stream, members, acls, count=512, fence_every=64, levels=None):
    """In-place leaf commits without end, round robin over levels and engines, each new result naming a group:
    count changes drawn at a time, planned one batch of fence_every as the batches are taken, with group and
    member changes and an ACL change spliced in front of each batch's commits. levels, a set, collects the levels
    written."""
    lpm = top.versions.lpm
    before = splices(members, acls)
    while True:
        changes = leaf_commit_changes(planner.fib, top.rng, count, result=members.index)
        stream.add_focus([item for _, item in changes], per_route=1)
        for made, part, first, _ in leaf_commit_batches(planner, lpm, changes, fence_every, before=before):
            top.versions.planned(part, first)
            for batch in made:
                for command in batch.commands:
                    if command.opcode != cmd.OP_NODE:
                        continue
                    header = command.beats[0]
                    for index in range((header >> 8) & 0xF):
                        if levels is not None:
                            levels.add((header >> (24 + 29 * index)) & 0xF)
                        if not (header >> (24 + 29 * index + 28)) & 1:
                            top.bench.error(f"a posted target in the leaf-commit stream ({command.note})")
            yield from made


class Tally:
    """Node words, posted and committed member words, group commits, rule rows, ACL words (those committed in
    place apart) and ACL root commits of commands."""

    __slots__ = ("node_words", "posted_members", "committed_members", "group_commits", "rule_rows", "acl_words",
                 "acl_word_commits", "acl_root_commits")

    def __init__(self, node_words=0, posted_members=0, committed_members=0, group_commits=0, rule_rows=0,
                 acl_words=0, acl_word_commits=0, acl_root_commits=0):
        self.node_words = node_words
        self.posted_members = posted_members
        self.committed_members = committed_members
        self.group_commits = group_commits
        self.rule_rows = rule_rows
        self.acl_words = acl_words
        self.acl_word_commits = acl_word_commits
        self.acl_root_commits = acl_root_commits

    def _values(self):
        return [getattr(self, name) for name in self.__slots__]

    def add(self, command):
        """The tally with command added."""
        tally = Tally(*self._values())
        head = command.beats[0]
        if command.opcode == cmd.OP_NODE:
            tally.node_words += len(command.beats) - 1
        elif command.opcode == cmd.OP_GROUP:
            tally.group_commits += 1
        elif command.opcode == cmd.OP_MEMBER:
            words = ((head >> defs.OM_MBRW_CNTM1_LSB) & 0x1FF) + 1
            if (head >> defs.OM_MBRW_COMMIT_BIT) & 1:
                tally.committed_members += words
            else:
                tally.posted_members += words
        elif command.opcode == cmd.OP_RULE_ROWS:
            tally.rule_rows += ((head >> 32) & 0x1FFF) + 1
        elif command.opcode == cmd.OP_ACL_WORDS:
            tally.acl_words += ((head >> 32) & 0x3FF) + 1
            tally.acl_word_commits += (head >> 8) & 1
        elif command.opcode == cmd.OP_ACL_ROOT:
            tally.acl_root_commits += 1
        return tally

    def __sub__(self, other):
        return Tally(*[mine - theirs for mine, theirs in zip(self._values(), other._values())])


class Poster:
    """Posts batches as software keeps a ring fed: batch n once the fence of batch n - lag - 1 has completed, which
    is when the planners, built with the same lag, let it reuse what that fence freed. Keeps the running Tally after
    every command posted, in ring order, and the cycles spent waiting for fences and for ring space."""

    def __init__(self, top, batches, lag):
        self.top = top
        self.batches = batches
        self.lag = lag
        self.fences = []
        self.totals = [Tally()]
        self.fence_wait = 0
        self.space_wait = 0
        self.stopping = False

    async def run(self):
        bench = self.top.bench
        ring = self.top.ring
        while not self.stopping:
            batch = next(self.batches)
            if len(self.fences) > self.lag:
                edge = bench.edge
                await ring.wait_done(self.fences[-self.lag - 1])
                self.fence_wait += bench.edge - edge
            edge = bench.edge
            entries = await ring.post(batch.commands)
            self.space_wait += bench.edge - edge
            self.fences.append(entries[-1])
            for command in batch.commands:
                self.totals.append(self.totals[-1].add(command))


class RingWatch:
    """Beats of the command ring that software has announced through CMD_PROD and the block has not read yet,
    sampled every cycle of the measured window."""

    def __init__(self, top):
        self.ring = top.ring
        self.host = top.host
        self.announced = self.host.beats_read
        self.prod = self.ring.prod_written
        self.measuring = False
        self.cycles = self.dry = self.backlog = self.fetched = 0
        self.least = None

    def start(self):
        self.measuring = True
        self.cycles = self.dry = self.backlog = 0
        self.least = None
        self.fetched = self.host.beats_read

    def stop(self):
        self.measuring = False
        self.fetched = self.host.beats_read - self.fetched

    def drive(self):
        pass

    def sample(self, edge):
        ring = self.ring
        if ring.prod_written != self.prod:
            self.announced += (ring.prod_written - self.prod) % ring.cmd_beats
            self.prod = ring.prod_written
        if not self.measuring:
            return
        backlog = self.announced - self.host.beats_read
        self.cycles += 1
        self.backlog += backlog
        if backlog == 0:
            self.dry += 1
        if self.least is None or backlog < self.least:
            self.least = backlog


class RateResult:
    __slots__ = ("cycles", "landed", "offered", "executed", "words", "posted", "commands", "stalls", "ready_low",
                 "load", "ring", "poster", "lag")


async def rate_run(top, batches, lag, min_cycles=20_000, members=None, acls=None):
    """Post the batches of an endless iterator under the key load with up to lag + 1 batches in flight, and
    measure over min_cycles. The window opens at the completion of the first fence, once the ring has filled,
    and closes while the ring still holds work; the stream is then let drain, and counter 9 over the whole run
    is held against every node word posted. members, a MemberStream, and acls, an AclStream, are marked at the
    window's start."""
    bench = top.bench
    ring = top.ring
    watch = bench.add(RingWatch(top))
    await bench.cycles(300)
    counters = (defs.OM_CNT_STALL_CREDIT, defs.OM_CNT_STALL_BUBBLE, defs.OM_CNT_STALL_DISABLED)
    stalls_before = [await top.counter(index) for index in counters]
    words_before = await top.counter(defs.OM_CNT_NODE_WORDS)
    commands_before = await top.counter(defs.OM_CNT_COMMANDS)
    ready_low_before = top.keys.ready_low_with_valid
    sent_before = top.keys.sent
    run_start = bench.edge
    poster = Poster(top, batches, lag)
    posting = cocotb.start_soon(poster.run())
    await bench.until(lambda: poster.fences, 10_000, "the first batch posted")
    await ring.wait_done(poster.fences[0])

    # measured window
    if members is not None:
        members.mark()
    if acls is not None:
        acls.mark()
    start = bench.edge
    words_start = await top.counter(defs.OM_CNT_NODE_WORDS)
    executed_start = await top.counter(defs.OM_CNT_COMMANDS) - commands_before
    watch.start()
    posted_start = len(poster.totals) - 1
    waits_start = (poster.fence_wait, poster.space_wait)
    await bench.until(lambda: bench.edge - start >= min_cycles, min_cycles + 1, f"{min_cycles} cycles")
    end = bench.edge
    words_end = await top.counter(defs.OM_CNT_NODE_WORDS)
    executed_end = await top.counter(defs.OM_CNT_COMMANDS) - commands_before
    watch.stop()
    posted_end = len(poster.totals) - 1
    waits = (poster.fence_wait - waits_start[0], poster.space_wait - waits_start[1])
    poster.stopping = True
    await posting
    await ring.wait_done(poster.fences[-1])

    result = RateResult()
    result.cycles = end - start
    result.landed = words_end - words_start
    result.offered = poster.totals[posted_end] - poster.totals[posted_start]
    result.executed = poster.totals[executed_end] - poster.totals[executed_start]
    result.words = await top.counter(defs.OM_CNT_NODE_WORDS) - words_before
    result.posted = poster.totals[-1]
    result.commands = (await top.counter(defs.OM_CNT_COMMANDS) - commands_before, len(poster.totals) - 1)
    result.stalls = [await top.counter(index) - before for index, before in zip(counters, stalls_before)]
    result.ready_low = top.keys.ready_low_with_valid - ready_low_before
    result.load = (top.keys.sent - sent_before) / (bench.edge - run_start)
    result.ring = watch
    result.poster = waits
    result.lag = lag
    return result


def report_rate(top, name, result, min_cycles=20_000, intake=True):
    """Notes and checks of a rate run; with intake, also that the key port never stalled."""
    bench = top.bench
    cycles = result.cycles
    rate = result.landed / cycles
    ring = result.ring
    fence_wait, space_wait = result.poster
    executed, posted = result.commands
    bench.notes.append(f"{name}: node words per cycle {rate:.3f} landed (counter 9 moved by {result.landed} in "
                       f"{cycles} cycles, one every {cycles / max(1, result.landed):.2f} cycles), "
                       f"{result.offered.node_words / cycles:.3f} offered ({result.offered.node_words} posted in "
                       f"the window), {result.executed.node_words} in the commands executed (counter 8); key load "
                       f"{result.load:.3f}")
    bench.notes.append(f"{name}: command ring held no unread beat in {ring.dry} of {ring.cycles} cycles, unread "
                       f"beats mean {ring.backlog / max(1, ring.cycles):.1f} least {ring.least}, "
                       f"{ring.fetched / cycles:.3f} beats read per cycle; up to {result.lag + 1} batches in "
                       f"flight, software waited {fence_wait} cycles for a fence and {space_wait} for ring space")
    bench.notes.append(f"{name}: whole run counter 9 moved by {result.words} for {result.posted.node_words} node "
                       f"words posted, counter 8 by {executed} for {posted} commands posted; intake stalls credit "
                       f"{result.stalls[0]} bubble {result.stalls[1]} disabled {result.stalls[2]}, tready low with a "
                       f"key waiting {result.ready_low} cycles")
    bench.check(cycles >= min_cycles, f"{name}: measured over {cycles} cycles, fewer than {min_cycles:,}")
    bench.check(ring.dry == 0, f"{name}: the command ring held no unread beat in {ring.dry} cycles of the window, "
                               "so the stream and not the block set part of the figure")
    bench.check(result.words >= result.posted.node_words,
                f"{name}: counter 9 moved by {result.words}, {result.posted.node_words} words were written")
    bench.check(executed == posted, f"{name}: counter 8 moved by {executed}, {posted} commands were posted")
    if intake:
        bench.check(not any(result.stalls) and result.ready_low == 0, f"{name}: intake stalled at 75% load")
    bench.check(rate >= 0.25, f"{name}: {rate:.3f} node words per cycle, the target is at least 0.25")


async def rate_table(top, lag, changes):
    """The 58k table of a rate row, every route naming a group, with the member stream, the ACLs and their stream,
    and a route planner whose frees wait lag batches."""
    # The starting table's node words go in by the backdoor, since through the ring they take about twice the
    # cycles of the measured stream. The stream itself and its lookups run as usual.
    members = MemberStream(top, lag, changes)
    routes = members.group_routes(generate_table(ipv6=48_000, ipv4=10_000, vrfs=4, seed=top.seed))
    fib = await bring_up(top, routes, backdoor=True, ecmp=members.planner)
    await members.enable()
    acls = AclStream(top, lag)
    await acls.load()
    stream = KeyStream(top.rng, routes, focus_share=0.3)
    top.host.read_latency = (20, 120)
    top.host.arready_chance = 1.0
    top.host.rvalid_chance = 1.0
    top.keys.rate = 0.75
    top.keys.source = acls.keys(stream.lookup)
    return routes, Planner(fib, lag=lag), stream, members, acls


@cocotb.test()
async def rate_incremental_stream(dut):
    """75% offered load on a 58k table whose every route names a weighted ECMP group and whose every key is
    classified, with the builder's incremental stream of inserts and withdrawals (a fence every 16 changes), group
    and member changes and an ACL change in every batch, offered faster than the block takes it: no intake stall,
    at least one node word written every 4 cycles, the member and ACL streams' rates and the member shares of the
    unchanged groups against their weights."""
    top = Top(dut, "rate_incremental_stream", 56, cmd_size=13)
    routes, planner, stream, members, acls = await rate_table(top, RATE_LAG, MEMBER_CHANGES)
    batches = incremental_source(top, planner, routes, stream, members, acls)
    result = await rate_run(top, batches, RATE_LAG, members=members, acls=acls)
    await top.quiesce()
    report_rate(top, "incremental stream", result)
    members.report("incremental stream", result.cycles, result.offered, result.executed)
    await acls.report("incremental stream", result.cycles, result.offered, result.executed)
    top.bench.notes.extend(spread_lines(top.scoreboard, members.planner, skip=members.planner.touched))
    await top.report_errors()
    top.finish()


@cocotb.test()
async def rate_leaf_commits(dut):
    """75% offered load on a 58k table whose every route names a weighted ECMP group and whose every key is
    classified, with in-place leaf commits as the only route changes, spread over levels and engines and up to four
    to a node command, and group and member changes and an ACL change in every batch, offered faster than the block
    takes them: no intake stall, at least one node word written every 4 cycles and the member and ACL streams'
    rates."""
    top = Top(dut, "rate_leaf_commits", 57, cmd_size=13)
    routes, planner, stream, members, acls = await rate_table(top, RATE_LAG, MEMBER_CHANGES)
    levels = set()
    batches = leaf_commit_source(top, planner, stream, members, acls, levels=levels)
    result = await rate_run(top, batches, RATE_LAG, members=members, acls=acls)
    await top.quiesce()
    top.bench.notes.append(f"leaf commits at levels {sorted(levels)}")
    report_rate(top, "leaf commits", result)
    members.report("leaf commits", result.cycles, result.offered, result.executed)
    await acls.report("leaf commits", result.cycles, result.offered, result.executed)
    await top.report_errors()
    top.finish()
