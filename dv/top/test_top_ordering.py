"""Completion queue, commit groups over every RAM, commit-target counts at a fence, ring resets with completions
queued, completion write errors with later fences behind, a randomized mix of these, a commit ahead of its own
command's posted targets, a restart written before the halt, interrupt coalescing across a failed completion write
and a ring reset while a fence's token drains, all under lookups."""

import cocotb

from model.omodel import commands as cmd
from model.omodel.commands import Command
from model.omodel.hashing import hash_key
from model.omodel.streams import _merge_commits, leaf_sites, single_commit
from model.omodel.walker import Walker

from tb import defs
from tb.bench import read
from tb.env import LOOKUP_EN, RING_EN, RING_RESET, RING_RESTART, Top
from tb.hostmem import BEAT_BYTES, DECERR, OKAY, SLVERR
from tb.ring import RECORD_BYTES
from tb.stream import Lookup
from tb.tables import Fib, Planner, generate_table, keys_in, plan, random_updates, snapshot

RESERVED = 2
COUNT = 6
FETCH_SLVERR = 11
FETCH_DECERR = 12
HOLD_CYCLES = 1500
# keys admitted between forced bubbles, so that a posted write to a tile that the keys read waits long
BUSY_BUBBLE = 20
PADDING_RUN = 64
# a fence's token passes the last memory read this many cycles after it enters
TOKEN_DRAIN = defs.OM_STAGE_LAST_READ + 1


async def bring_up(top, routes, bubble=None):
    await top.start()
    fib = Fib(routes, top.geometry, seed=top.seed)
    await top.configure(shape=(fib.shape.width[0], fib.shape.width[1]), bubble=bubble,
                        int_enable=1 << defs.OM_INT_RING_HALT)
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    await top.load(fib, routes)
    return fib


def small_table(top):
    return generate_table(ipv6=3000, ipv4=1000, vrfs=2, seed=top.seed)


def route_of(fib, item, entry):
    width = 32 if item.family == 0 else 128
    value, length, _ = entry
    return fib.routes.get((item.vrf, item.family, length, value >> (128 - width)))


def leaf_changes(fib, rng, count, distinct_levels=True, per_engine=False):
    """Result changes of routes in distinct single-word leaves, in level order when the levels are distinct (or,
    with per_engine, in engine order and then level order)."""
    sites = leaf_sites(fib)
    rng.shuffle(sites)
    chosen = []
    places = set()
    leaves = set()
    for level, engine, item, leaf in sites:
        place = (level, engine) if per_engine else level
        if not leaf.entries or id(leaf) in leaves or (distinct_levels and place in places):
            continue
        found = route_of(fib, item, leaf.entries[rng.randrange(len(leaf.entries))])
        if found is None:
            continue
        places.add(place)
        leaves.add(id(leaf))
        chosen.append((place, (True, found._replace(result=rng.randrange(1 << 20)))))
        if len(chosen) == count:
            break
    if distinct_levels:
        chosen.sort(key=lambda pair: pair[0][::-1] if per_engine else pair[0])
    return [change for _, change in chosen]


def planned_commits(planner, versions, updates):
    """One in-place commit command per change, each with its own version; the planner's closing fence is dropped."""
    batches = plan(planner, versions, updates)
    commands = [command for batch in batches for command in batch.commands if command.opcode != cmd.OP_FENCE]
    for command in commands:
        if single_commit(command) is None:
            raise RuntimeError(f"a planned change gave {command.note!r}, not one in-place commit")
    return commands


def merged(commands):
    """Fold one-commit node commands into commands of up to four commits at distinct levels."""
    batch = cmd.Batch(commands=list(commands))
    _merge_commits(batch)
    return batch.commands


def level_runs(fields, size=4):
    """Split commit fields, in order, into runs of up to size at distinct levels, as one node command may carry."""
    runs = []
    for field in fields:
        if not runs or len(runs[-1]) == size or any(other[0] == field[0] for other in runs[-1]):
            runs.append([])
        runs[-1].append(field)
    return runs


def fence(rng, version, note):
    return cmd.fence(rng.getrandbits(64), version=version, note=note)


class AnswerWatch:
    """Earliest transfer edge of a key whose result shows each watched answer."""

    def __init__(self, top):
        self.top = top
        self.first = {}
        self.watched = {}
        self.keys = []
        self.inner = top.sink.on_result
        top.sink.on_result = self.result

    def watch_changes(self, updates, first_version, per_change=24):
        """Keys inside each changed route whose answer moves with that change's version."""
        top = self.top
        for number, (_, item) in enumerate(updates):
            version = first_version + number
            found = 0
            for key in [(item.vrf, item.family, item.prefix)] + keys_in(item, top.rng, 8 * per_change):
                new = top.versions.answer(*key, version)
                if new != top.versions.answer(*key, version - 1):
                    self.watched.setdefault(key, []).append((number, new))
                    self.keys.append(key)
                    found += 1
                    if found == per_change:
                        break
            if not found:
                key = (item.vrf, item.family, item.prefix)
                top.log.info(f"change {number} of {item} shows at no key, longer routes cover it (the key of its "
                             f"prefix answers {top.versions.answer(*key, version)})")
        return sorted({name for entries in self.watched.values() for name, _ in entries})

    def result(self, lookup, data, edge):
        got = ((data >> 28) & 3, (data >> 20) & 0xFF, data & 0xFFFFF)
        for name, answer in self.watched.get((lookup.vrf, lookup.family, lookup.address), ()):
            if got == answer and name not in self.first:
                self.first[name] = lookup.edge
        self.inner(lookup, data, edge)

    def look_up(self, extra=()):
        rng = self.top.rng
        keys = self.keys + list(extra)
        self.top.keys.source = lambda: Lookup(*keys[rng.randrange(len(keys))])

    async def sweep(self):
        """Look up every watched key once more, so that a change that is in force is seen."""
        top = self.top
        top.keys.offer([Lookup(*key) for key in self.keys])
        await top.bench.until(lambda: not top.keys.queue, 20 * len(self.keys) + 1000, "the swept keys")
        await top.bench.cycles(100)

    def close(self):
        self.top.sink.on_result = self.inner


def check_completions(top, start, fences, what, chain=True):
    """The completions written from start on begin with those of fences, in ring order, in consecutive slots with
    the right phase, and host memory holds each record as written."""
    bench = top.bench
    ring = top.ring
    got = ring.completions[start:start + len(fences)]
    bench.check([record.cookie for record in got] == [entry.cookie for entry in fences],
                f"{what}: completion cookies {[hex(record.cookie) for record in got]}, expected "
                f"{[hex(entry.cookie) for entry in fences]}")
    bench.check([record.index for record in got] == [entry.index for entry in fences],
                f"{what}: completion ring indices {[record.index for record in got]}, expected "
                f"{[entry.index for entry in fences]}")
    bench.check(all(record.code == 0 and record.opcode == cmd.OP_FENCE for record in got),
                f"{what}: fence completions with codes {[record.code for record in got]}")
    if got and start and chain:
        previous = ring.completions[start - 1]
        slot = (previous.slot + 1) % ring.cpl_records
        phase = previous.phase ^ (1 if slot == 0 else 0)
        for record in got:
            bench.check((record.slot, record.phase) == (slot, phase),
                        f"{what}: completion in slot {record.slot} phase {record.phase}, expected slot {slot} "
                        f"phase {phase}")
            slot = (slot + 1) % ring.cpl_records
            phase ^= 1 if slot == 0 else 0
    latest = ring.completions[-ring.cpl_records:]
    for record in got:
        if not any(other is record for other in latest):
            continue
        value = top.host.data.get(ring.cpl_base + RECORD_BYTES * record.slot, 0)
        bench.check(value & 0xFFFF_FFFF_FFFF_FFFF == record.cookie and (value >> 128) & 1 == record.phase,
                    f"{what}: host memory slot {record.slot} holds {value:#x}")


async def hold_consumer(top):
    """Software stops advancing CPL_CONS once it has consumed every completion."""
    ring = top.ring
    await top.bench.until(lambda: ring.cpl_cons_written == ring.cpl_cons, 2000, "CPL_CONS to catch up")
    ring.writer.cancel()
    await top.bench.cycles(20)


async def wait_status(top, bit, value, limit, what):
    bench = top.bench
    start = bench.edge
    while ((await top.status()) >> bit & 1) != value:
        if bench.edge - start > limit:
            bench.fail(f"{what}: STATUS bit {bit} not {value} after {limit} cycles")


@cocotb.test()
async def completion_queue_full(dut):
    """Ten in-place commits, each followed by a fence, with software holding CPL_CONS: three completions fill
    the ring, four wait in the queue, and the eighth fence holds the commands behind it. Commits ahead of that
    fence are seen, those behind it are not until software consumes, and every completion then comes in order.
    Then seven fences and a malformed command, whose error completion waits behind the four pending ones."""
    top = Top(dut, "completion_queue_full", 63, cpl_size=2)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    fib = await bring_up(top, small_table(top), bubble=4)
    planner = Planner(fib)
    top.keys.rate = 1.0
    ring.cpl_lag = (0, 4)

    for round_number in range(2):
        updates = leaf_changes(fib, rng, 10, distinct_levels=False)
        bench.check(len(updates) == 10, f"only {len(updates)} single-word leaves")
        first = top.versions.latest + 1
        commits = planned_commits(planner, top.versions, updates)
        watch = AnswerWatch(top)
        changed = watch.watch_changes(updates, first)
        room = ring.cpl_records - 1
        bench.check(len(changed) * 2 >= len(updates) and max(changed, default=0) > room + 4,
                    f"keys show only changes {changed}")
        watch.look_up()
        await bench.cycles(100)

        commands = []
        for number, command in enumerate(commits):
            commands.append(command)
            commands.append(fence(rng, first + number, f"fence {number}"))
        await hold_consumer(top)
        done = len(ring.completions)
        prod_before = await top.csr.read(defs.OM_REG_CPL_PROD)
        entries = await ring.post(commands)
        fences = entries[1::2]
        await bench.until(lambda: len(ring.completions) == done + room, 20_000, "the completion ring to fill")
        await bench.cycles(HOLD_CYCLES)

        # four pending, the fifth fence waits with the commands behind it
        bench.check(len(ring.completions) == done + room,
                    f"round {round_number}: {len(ring.completions) - done} completions written to a ring of "
                    f"{room} free records")
        cpl_prod = await top.csr.read(defs.OM_REG_CPL_PROD)
        bench.check(cpl_prod == (prod_before + room) % ring.cpl_records,
                    f"round {round_number}: CPL_PROD {cpl_prod} with the ring full, expected "
                    f"{(prod_before + room) % ring.cpl_records}")
        status = await top.status()
        bench.check(not status >> defs.OM_STATUS_RING_IDLE & 1,
                    f"round {round_number}: STATUS.RING_IDLE 1 with completions pending")
        blocked = room + 4
        await watch.sweep()
        ahead = [number for number in changed if number <= blocked and number not in watch.first]
        behind = [number for number in changed if number > blocked and number in watch.first]
        bench.check(not ahead, f"round {round_number}: commits {ahead} ahead of the waiting fence {blocked} "
                               "were never seen")
        bench.check(not behind, f"round {round_number}: commits {behind} behind the waiting fence {blocked} were "
                                "seen while the completion queue was full")
        cons = await top.csr.read(defs.OM_REG_CMD_CONS)
        bench.check(cons in (fences[blocked].index, entries[2 * blocked + 2].index),
                    f"round {round_number}: CMD_CONS {cons} while fence {blocked} (index {fences[blocked].index}) "
                    "waits for the completion queue")
        bench.notes.append(f"round {round_number}: CMD_CONS {cons} with fence {blocked} at index "
                           f"{fences[blocked].index} waiting")

        ring.start_writer()
        await ring.wait_done(fences[-1])
        await bench.cycles(100)
        check_completions(top, done, fences, f"round {round_number}")
        await watch.sweep()
        missing = [number for number in changed if number not in watch.first]
        bench.check(not missing, f"round {round_number}: commits {missing} never seen after the release")
        watch.close()

    # a malformed command behind four pending completions: its error completion waits for room too
    updates = leaf_changes(fib, rng, 7, distinct_levels=False)
    first = top.versions.latest + 1
    commits = planned_commits(planner, top.versions, updates)
    watch = AnswerWatch(top)
    changed = watch.watch_changes(updates, first)
    watch.look_up()
    await bench.cycles(100)
    commands = []
    for number, command in enumerate(commits):
        commands.append(command)
        commands.append(fence(rng, first + number, f"fence {number}"))
    bad = Command(cmd.OP_RECORD, [cmd.OP_RECORD | (1 << 40)], True, top.versions.latest, "reserved bit")
    bad.expect = RESERVED
    commands.append(bad)
    await hold_consumer(top)
    done = len(ring.completions)
    entries = await ring.post(commands)
    fences = entries[1::2]
    room = ring.cpl_records - 1
    await bench.until(lambda: len(ring.completions) == done + room, 20_000, "the completion ring to fill")
    await bench.cycles(HOLD_CYCLES)
    status = await top.status()
    bench.check(len(ring.completions) == done + room and not status >> defs.OM_STATUS_RING_HALTED & 1,
                f"error behind a full queue: {len(ring.completions) - done} completions, STATUS {status:#x}")
    await watch.sweep()
    missing = [number for number in changed if number not in watch.first]
    bench.check(not missing, f"error behind a full queue: commits {missing} ahead of it never seen")
    ring.start_writer()
    await top.expect_halt(entries[-1], RESERVED, "error behind a full queue")
    check_completions(top, done, fences, "error behind a full queue")
    bench.check(ring.completions[-1].code == RESERVED and len(ring.completions) == done + len(fences) + 1,
                f"error behind a full queue: {len(ring.completions) - done} completions, the last with code "
                f"{ring.completions[-1].code}")
    await top.restart(entries[-1].index + 1, "past the malformed command")
    closing = await ring.post([fence(rng, top.versions.latest, "after the malformed command")])
    await ring.wait_done(closing[0])
    watch.close()
    await top.quiesce()
    await top.report_errors()
    top.finish()


def short_change(fib, planner, rng):
    """A result change of a short prefix held in the short-prefix table."""
    candidates = []
    for item in fib.routes.values():
        width = fib.shape.width[item.family]
        if 0 < item.length < width:
            bits = item.key_value() >> (128 - item.length)
            if (item.vrf, item.family, item.length, bits) in planner.spt_index:
                candidates.append(item)
    if not candidates:
        return None
    chosen = candidates[rng.randrange(len(candidates))]
    return True, chosen._replace(result=rng.randrange(1 << 20))


@cocotb.test()
async def group_over_every_ram(dut):
    """In-place commits at all eight levels in two node commands of four, a short-prefix entry and the records it
    changes, a reassign of a free tile at every level and a flip of a live bucket to its own entry, back to back
    with no posted write between them, then a fence; keys of every change and of the bucket's bins are looked up
    in every cycle, so the commits can go into force in one group. Then one leaf commit in each engine's tile at
    every level, up to four to a node command at distinct levels, ahead of one fence, and short-prefix and
    VRF-default entries in turn."""
    top = Top(dut, "group_over_every_ram", 64)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    fib = await bring_up(top, small_table(top))
    planner = Planner(fib)
    top.keys.rate = 1.0
    ring.cpl_lag = (0, 4)
    width = {family: fib.shape.width[family] for family in (0, 1)}

    for round_number in range(3):
        updates = leaf_changes(fib, rng, 8)
        bench.check(len(updates) == 8, f"leaf changes at only {len(updates)} levels")
        short = short_change(fib, planner, rng)
        bench.check(short is not None, "no short prefix in the short-prefix table")
        if short is not None:
            updates.append(short)
        first = top.versions.latest + 1
        batches = plan(planner, top.versions, updates)
        planned = [command for batch in batches for command in batch.commands if command.opcode != cmd.OP_FENCE]
        front = merged(planned[:8]) + planned[8:]
        nodes = len([command for command in front if command.opcode == cmd.OP_NODE])
        bench.check(nodes == 2, f"the eight level commits took {nodes} node commands")

        # free tiles change hands, and a live bucket flips to its own entry
        version = top.versions.latest
        tail = []
        for level in range(8):
            tile = next(number for number in range(fib.geometry.tiles) if not fib.memory.claimed[level][number])
            engine = (fib.memory.engine[level][tile] + 1 + round_number) % 4
            fib.memory.engine[level][tile] = engine
            tail.append(cmd.reassign(level, tile, engine, version=version, note="free tile"))
        _, changed_route = updates[0]
        item = fib.bins[hash_key(changed_route.vrf, changed_route.family,
                                 fib.bin_bits(changed_route.family, changed_route.key_value()))]
        bucket = fib.directory.bucket_of(item.key)
        d0, d1 = fib.directory.displacement.get(bucket, (0, 0))
        tail.append(cmd.flip([(bucket, d0, d1)], version=version, note="same entry"))
        closing = fence(rng, version, "group end")
        tail.append(closing)

        watch = AnswerWatch(top)
        changed = watch.watch_changes(updates, first)
        bench.check(len(changed) * 2 >= len(updates), f"keys show only changes {changed} of {len(updates)}")
        host = (128 if item.family else 32) - width[item.family]
        bucket_keys = [(item.vrf, item.family, (item.bits << host) | rng.getrandbits(host)) for _ in range(30)]
        watch.look_up(bucket_keys)
        await bench.cycles(100)
        done = len(ring.completions)
        entries = await ring.post(front)
        entries += await ring.post(tail)
        await ring.wait_done(entries[-1])
        await bench.cycles(100)
        check_completions(top, done, [entries[-1]], f"round {round_number}")
        await watch.sweep()
        missing = [name for name in changed if name not in watch.first]
        bench.check(not missing, f"round {round_number}: changes {missing} never seen")
        bench.notes.append(f"round {round_number}: {sum(command.opcode != cmd.OP_FENCE for command in front + tail)} "
                           f"commit commands ahead of one fence")
        watch.close()

    # one leaf commit in every engine's tile at every level, four to a node command
    for round_number in range(2):
        updates = leaf_changes(fib, rng, 32, per_engine=True)
        first = top.versions.latest + 1
        fields = commit_fields(planned_commits(planner, top.versions, updates))
        tiles = {(level, tile) for level, tile, _, _ in fields}
        bench.check(len(tiles) == len(fields) and len(fields) >= 24,
                    f"{len(fields)} commits in {len(tiles)} tiles, the test needs at least 24 in distinct tiles")
        commands = []
        start = 0
        for part in level_runs(fields):
            command = cmd.node_write([(level, tile, word, [data], True) for level, tile, word, data in part],
                                     version=first + start + len(part) - 1, note="commits in many tiles")
            command.versions = list(range(first + start, first + start + len(part)))
            commands.append(command)
            start += len(part)
        watch = AnswerWatch(top)
        changed = watch.watch_changes(updates, first, per_change=8)
        watch.look_up()
        await bench.cycles(100)
        done = len(ring.completions)
        entries = await ring.post(commands + [fence(rng, top.versions.latest, "many tiles")])
        await ring.wait_done(entries[-1])
        await bench.cycles(100)
        check_completions(top, done, [entries[-1]], f"many tiles {round_number}")
        await watch.sweep()
        missing = [name for name in changed if name not in watch.first]
        bench.check(not missing, f"many tiles {round_number}: changes {missing} never seen")
        bench.notes.append(f"many tiles {round_number}: {len(fields)} commits in {len(tiles)} tiles over "
                           f"{len({level for level, _ in tiles})} levels, {len(changed)} of them seen by keys")
        watch.close()

    # short-prefix and VRF-default entries alternate, so each needs a group of its own
    default = next((item for item in fib.routes.values() if item.length == 0), None)
    bench.check(default is not None, "no VRF default in the table")
    for round_number in range(2 if default is not None else 0):
        updates = []
        for _ in range(2):
            short = short_change(fib, planner, rng)
            updates += [short, (True, default._replace(result=rng.randrange(1 << 20)))]
        first = top.versions.latest + 1
        batches = plan(planner, top.versions, updates)
        commands = [command for batch in batches for command in batch.commands]
        tables = [(command.beats[0] >> 8) & 1 for command in commands if command.opcode == cmd.OP_ENTRY]
        bench.check(tables == [cmd.TABLE_SPT, cmd.TABLE_VRF_DEFAULT] * 2, f"entry writes to tables {tables}")
        watch = AnswerWatch(top)
        changed = watch.watch_changes(updates, first)
        bench.check(len(changed) * 2 >= len(updates), f"entries {round_number}: keys show only changes {changed}")
        watch.look_up()
        await bench.cycles(100)
        done = len(ring.completions)
        entries = await ring.post(commands)
        await ring.wait_done(entries[-1])
        check_completions(top, done, [entries[-1]], f"entries {round_number}")
        await watch.sweep()
        missing = [name for name in changed if name not in watch.first]
        bench.check(not missing, f"entries {round_number}: changes {missing} never seen")
        watch.close()
    await top.quiesce()
    await top.report_errors()
    top.finish()


def free_words(fib, count, rng, taken):
    """Words of an unclaimed tile, free in every version."""
    for level in range(8):
        for tile in range(fib.geometry.tiles):
            if fib.memory.claimed[level][tile]:
                continue
            words = [(level, tile, word) for word in range(fib.geometry.tile_words) if (level, tile, word) not in taken]
            if len(words) >= count:
                taken.update(words[:count])
                return words[:count]
    raise RuntimeError("no unclaimed tile")


def commit_fields(commands):
    return [single_commit(command) for command in commands]


@cocotb.test()
async def commit_targets_at_fence(dut):
    """Node commands of four commit targets, alone and mixed with posted targets, between two fences; one of four
    commit targets with two to one word, and one of five, each after a fence, which halt with COUNT and change
    nothing; one of four commit targets cut by SLVERR on its last beat after a fence, then applied whole after a
    restart."""
    top = Top(dut, "commit_targets_at_fence", 65)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    fib = await bring_up(top, small_table(top), bubble=3)
    planner = Planner(fib)
    top.keys.rate = 1.0
    ring.cpl_lag = (0, 4)
    taken = set()

    # four commits, then four commits among four posted runs
    for mixed in (False, True, False, True):
        updates = leaf_changes(fib, rng, 4)
        first = top.versions.latest + 1
        fields = commit_fields(planned_commits(planner, top.versions, updates))
        targets = []
        for level, tile, word, data in fields:
            targets.append((level, tile, word, [data], True))
            if mixed:
                run = free_words(fib, rng.randint(1, 4), rng, taken)
                targets.append((run[0][0], run[0][1], run[0][2], [rng.getrandbits(256) for _ in run], False))
        four = cmd.node_write(targets, version=top.versions.latest, note="four commits")
        four.versions = list(range(first, first + 4))
        watch = AnswerWatch(top)
        changed = watch.watch_changes(updates, first)
        bench.check(len(changed) >= 2, f"keys show only changes {changed}")
        watch.look_up()
        await bench.cycles(80)
        done = len(ring.completions)
        entries = await ring.post([fence(rng, first - 1, "before"), four, fence(rng, first + 3, "after")])
        await ring.wait_done(entries[-1])
        await bench.cycles(100)
        check_completions(top, done, [entries[0], entries[2]], f"four commits, mixed {mixed}")
        await watch.sweep()
        missing = [name for name in changed if name not in watch.first]
        bench.check(not missing, f"four commits (mixed {mixed}): changes {missing} never seen")
        early = [name for name in changed if watch.first.get(name, 1 << 40) < entries[1].fetched_edge]
        bench.check(not early, f"four commits (mixed {mixed}): changes {early} seen before the command's last beat")
        watch.close()

    # four commit targets of which two rewrite one leaf word: COUNT and no change, then the same commits in
    # commands at distinct levels
    for _ in range(2):
        site = next((found for found in sorted(leaf_sites(fib), key=lambda _: rng.random())
                     if len([entry for entry in found[3].entries if route_of(fib, found[2], entry)]) >= 2), None)
        bench.check(site is not None, "no single-word leaf with two routes")
        if site is None:
            break
        level, _, item, leaf = site
        pair = [route_of(fib, item, entry) for entry in leaf.entries if route_of(fib, item, entry)][:2]
        updates = [(True, found._replace(result=rng.randrange(1 << 20))) for found in pair]
        updates += [change for change in leaf_changes(fib, rng, 8)
                    if change[1].ident not in {found.ident for found in pair}][:2]
        first = top.versions.latest + 1
        fields = commit_fields(planned_commits(planner, top.versions, updates))
        bench.check(fields[0][:3] == fields[1][:3], f"the two changes of one leaf rewrote {fields[0][:3]} and "
                                                    f"{fields[1][:3]}")
        same = cmd.node_write([(level, tile, word, [data], True) for level, tile, word, data in fields],
                              version=first - 1, note="two commits to one word")
        same.expect = COUNT
        watch = AnswerWatch(top)
        changed = watch.watch_changes(updates, first)
        watch.look_up()
        await bench.cycles(80)
        done = len(ring.completions)
        entries = await ring.post([fence(rng, first - 1, "before"), same])
        await top.expect_halt(entries[1], COUNT, "two commits to one word")
        bench.check([record.code for record in ring.completions[done:]] == [0, COUNT],
                    f"two commits to one word: completion codes {[record.code for record in ring.completions[done:]]}")
        await bench.cycles(300)
        bench.check(not watch.first, f"two commits to one word: keys saw changes {sorted(watch.first)}")

        await top.restart(entries[1].index + len(same.beats), "after two commits to one word")
        split = []
        start = 0
        for part in level_runs(fields):
            command = cmd.node_write([(level, tile, word, [data], True) for level, tile, word, data in part],
                                     version=first + start + len(part) - 1, note="one word in two commands")
            command.versions = list(range(first + start, first + start + len(part)))
            split.append(command)
            start += len(part)
        bench.check(len(split) >= 2, f"the commits to one word went into {len(split)} command")
        after = await ring.post(split + [fence(rng, first + len(fields) - 1, "after")])
        await ring.wait_done(after[-1])
        await bench.cycles(100)
        await watch.sweep()
        missing = [name for name in changed if name not in watch.first]
        bench.check(not missing, f"two commits to one word, split: changes {missing} never seen")
        watch.close()

    # five commit targets: COUNT, no change, the completion after the fence before it
    for _ in range(2):
        updates = leaf_changes(fib, rng, 5)
        first = top.versions.latest + 1
        fields = commit_fields(planned_commits(planner, top.versions, updates))
        five = cmd.node_write([(level, tile, word, [data], True) for level, tile, word, data in fields],
                              version=first - 1, note="five commits")
        five.expect = COUNT
        watch = AnswerWatch(top)
        changed = watch.watch_changes(updates, first)
        watch.look_up()
        await bench.cycles(80)
        done = len(ring.completions)
        before = fence(rng, first - 1, "before five")
        entries = await ring.post([before, five])
        await top.expect_halt(entries[1], COUNT, "five commit targets")
        bench.check([record.code for record in ring.completions[done:]] == [0, COUNT],
                    f"five commit targets: completion codes {[record.code for record in ring.completions[done:]]}")
        await bench.cycles(300)
        bench.check(not watch.first, f"five commit targets: keys saw changes {sorted(watch.first)}")

        # software skips it and posts the same changes as four commits and one
        await top.restart(entries[1].index + len(five.beats), "after five commit targets")
        split = merged([cmd.node_write([(level, tile, word, [data], True)], version=first + number)
                        for number, (level, tile, word, data) in enumerate(fields)])
        bench.check([len(command.beats) - 1 for command in split] == [4, 1],
                    f"the five commits split into {[len(command.beats) - 1 for command in split]}")
        after = await ring.post(split + [fence(rng, first + 4, "after five")])
        await ring.wait_done(after[-1])
        await bench.cycles(100)
        await watch.sweep()
        missing = [name for name in changed if name not in watch.first]
        bench.check(not missing, f"five commit targets, applied as four and one: changes {missing} never seen")
        watch.close()

    # four commit targets cut by SLVERR on the last beat, then applied whole
    for _ in range(2):
        updates = leaf_changes(fib, rng, 4)
        first = top.versions.latest + 1
        fields = commit_fields(planned_commits(planner, top.versions, updates))
        bad = cmd.node_write([(level, tile, word, [data], True) for level, tile, word, data in fields],
                             version=top.versions.latest, note="four commits cut")
        bad.versions = list(range(first, first + 4))
        bad.expect = FETCH_SLVERR
        good = Command(bad.opcode, list(bad.beats), True, bad.version, "four commits again")
        good.versions = bad.versions
        watch = AnswerWatch(top)
        changed = watch.watch_changes(updates, first)
        watch.look_up()
        await bench.cycles(80)
        done = len(ring.completions)
        last = ring.cmd_base + BEAT_BYTES * ((ring.prod + 1 + len(bad.beats) - 1) % ring.cmd_beats)
        top.host.read_errors[last] = SLVERR
        entries = await ring.post([fence(rng, first - 1, "before cut"), bad])
        await top.expect_halt(entries[1], FETCH_SLVERR, "four commits cut")
        bench.check([record.code for record in ring.completions[done:]] == [0, FETCH_SLVERR],
                    f"four commits cut: completion codes {[record.code for record in ring.completions[done:]]}")
        await bench.cycles(300)
        bench.check(not watch.first, f"four commits cut: keys saw changes {sorted(watch.first)}")
        top.host.read_errors.pop(last)
        await ring.rewrite(entries[1], good)
        await top.restart(entries[1].index, "restart at the cut command")
        closing = await ring.post([fence(rng, first + 3, "after cut")])
        await ring.wait_done(closing[0])
        await bench.cycles(100)
        await watch.sweep()
        missing = [name for name in changed if name not in watch.first]
        bench.check(not missing, f"four commits cut, then applied: changes {missing} never seen")
        watch.close()
    await top.quiesce()
    await top.report_errors()
    top.finish()


async def ring_reset(top, what, during=None):
    """Software clears RING_EN, resets the ring and waits for RING_RESET_DONE; returns the edge it saw it. During,
    if given, is awaited with the access of the reset write once that write is answered."""
    bench = top.bench
    host = top.host
    csr = top.csr
    await top.set_ctrl(LOOKUP_EN)
    host.reads_forbidden = "CTRL.RING_EN is 0"
    access = csr.start_write(defs.OM_REG_CTRL, LOOKUP_EN | RING_RESET)
    await access.event.wait()
    host.reads_forbidden = "a ring reset is under way"
    if during is not None:
        await during(access)
    await wait_status(top, defs.OM_STATUS_RING_RESET_DONE, 1, 5000, what)
    seen = bench.edge
    bench.check(host.outstanding() == 0, f"{what}: RING_RESET_DONE with {host.outstanding()} transfers outstanding")
    host.reads_forbidden = "CTRL.RING_EN is 0 after a ring reset"
    cons = await csr.read(defs.OM_REG_CMD_CONS)
    cpl_prod = await csr.read(defs.OM_REG_CPL_PROD)
    status = await top.status()
    bench.check(cons == 0 and cpl_prod == 0, f"{what}: after the ring reset CMD_CONS {cons} and CPL_PROD {cpl_prod}")
    bench.check(not status >> defs.OM_STATUS_RING_HALTED & 1, f"{what}: STATUS.RING_HALTED 1 after the ring reset")
    return seen


async def replay(top, commands):
    """Software starts both rings again from index 0 and posts the round's commands again."""
    ring = top.ring
    ring.restart_software()
    await top.csr.write(defs.OM_REG_CPL_CONS, 0)
    await top.csr.write(defs.OM_REG_INT_STATUS, (1 << defs.OM_INT_CAUSES) - 1)
    start = len(ring.completions)
    entries = await ring.post(commands, replay=True)
    top.host.reads_forbidden = None
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    ring.start_writer()
    await ring.wait_done(entries[-1], 20_000)
    fences = [entry for entry in entries if entry.command.opcode == cmd.OP_FENCE]
    first = ring.completions[start]
    top.bench.check((first.slot, first.phase) == (0, 1),
                    f"first completion after the ring reset in slot {first.slot} phase {first.phase}")
    check_completions(top, start, fences, "after the ring reset", chain=False)


@cocotb.test()
async def ring_reset_completions_queued(dut):
    """Ring resets with completions pending: behind a full completion ring (once with a fence waiting for the
    full completion queue, once with a node command of four commits cut by the reset), behind a failed completion
    write, and with fence tokens still draining. Pending completions that find the ring full or follow a failed write
    are dropped, the others are written in order before RING_RESET_DONE, and nothing is written after it."""
    top = Top(dut, "ring_reset_completions_queued", 66, cmd_size=9, cpl_size=2)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    host = top.host
    fib = await bring_up(top, small_table(top), bubble=8)
    planner = Planner(fib)
    top.keys.rate = 1.0
    ring.cpl_lag = (0, 2)

    taken = set()
    for case in ("ring full", "failed write", "draining", "queue full", "cut", "draining"):
        updates = leaf_changes(fib, rng, 8 if case in ("queue full", "cut") else 5)
        first = top.versions.latest + 1
        commits = planned_commits(planner, top.versions, updates)
        commands = []
        paired = 4 if case == "cut" else len(commits)
        for number, command in enumerate(commits[:paired]):
            commands.append(command)
            commands.append(fence(rng, first + number, f"fence {number}"))
        if case == "cut":
            # four commits ahead of long posted runs, fetched slowly so that the reset cuts the command
            fields = commit_fields(commits[paired:])
            runs = [free_words(fib, 200, rng, taken) for _ in range(2)]
            long = cmd.node_write([(level, tile, word, [data], True) for level, tile, word, data in fields] +
                                  [(run[0][0], run[0][1], run[0][2], [rng.getrandbits(256) for _ in run], False)
                                   for run in runs],
                                  version=top.versions.latest, note="four commits and two long runs")
            long.versions = list(range(first + paired, first + len(commits)))
            commands += [long, fence(rng, top.versions.latest, "after the long command")]
        watch = AnswerWatch(top)
        changed = watch.watch_changes(updates, first)
        bench.check(len(changed) * 2 >= len(updates), f"{case}: keys show only changes {changed}")
        watch.look_up()
        await bench.cycles(60)
        await hold_consumer(top)
        done = len(ring.completions)
        failed = len(ring.failed_writes)
        room = ring.cpl_records - 1
        if case in ("ring full", "queue full"):
            entries = await ring.post(commands)
            await bench.until(lambda: len(ring.completions) == done + room, 20_000, "the completion ring to fill")
            await bench.cycles(600)
            status = await top.status()
            bench.check(not status >> defs.OM_STATUS_RING_IDLE & 1, f"{case}: RING_IDLE 1 with completions pending")
            expected = room
        elif case == "failed write":
            address = ring.cpl_base + RECORD_BYTES * ring.cpl_index
            host.write_errors[address] = SLVERR
            entries = await ring.post(commands)
            await bench.until(lambda: len(ring.failed_writes) > failed, 20_000, "the failed completion write")
            await wait_status(top, defs.OM_STATUS_RING_HALTED, 1, 2000, case)
            await bench.cycles(300)
            expected = 0
        elif case == "cut":
            host.read_latency = (150, 400)
            entries = await ring.post(commands)
            long_entry = entries[-2]
            await bench.until(lambda: len(ring.completions) == done + room and len(long_entry.fetched) >= 8,
                              40_000, "the completion ring to fill and the long command to start")
            expected = room
        else:
            entries = await ring.post(commands)
            fences = entries[1::2]
            await bench.until(lambda: fences[1].fetched_edge is not None, 20_000, "the second fence's fetch")
            expected = None
        written_before = len(ring.completions) - done
        seen = await ring_reset(top, case)
        await bench.cycles(300)
        if case == "cut":
            host.read_latency = (1, 40)
            await watch.sweep()
            if long_entry.fetched_edge is None:
                cut_seen = [number for number in watch.first if number >= paired]
                bench.check(not cut_seen, f"{case}: changes {cut_seen} of the command cut by the ring reset were seen")
            else:
                bench.notes.append(f"{case}: the long command was fetched whole before the ring reset")
        written = len(ring.completions) - done
        after = [record for record in ring.completions[done:] if record.edge > seen]
        bench.check(not after, f"{case}: {len(after)} completions written after RING_RESET_DONE was seen")
        if expected is not None:
            bench.check(written == expected, f"{case}: {written} completions written, expected {expected}")
        else:
            # a commit seen behind fence j means that fences 0 to j executed, and the ring had room for them
            behind = max((number for number in watch.first if number >= 1), default=0)
            bench.check(written >= min(room, behind),
                        f"{case}: commit {behind} was seen, so fences 0 to {behind - 1} had executed, but only "
                        f"{written} of their completions were written to a ring with {room} free records")
        bench.check(len(ring.failed_writes) - failed == (1 if case == "failed write" else 0),
                    f"{case}: {len(ring.failed_writes) - failed} failed completion writes")
        bench.notes.append(f"{case}: {written_before} completions before the ring reset, {written} in all, commits "
                           f"{sorted(watch.first)} seen before the replay")
        host.write_errors.clear()
        await replay(top, commands)
        await bench.cycles(100)
        await watch.sweep()
        missing = [number for number in changed if number not in watch.first]
        bench.check(not missing, f"{case}: changes {missing} never seen")
        watch.close()
    await top.quiesce()
    await top.report_errors()
    top.finish()


@cocotb.test()
async def completion_write_retry(dut):
    """A fence completion answered with SLVERR or DECERR while later fences and commits follow it, once with a
    malformed command behind it and once with five fences behind it, so that the fifth finds the completion queue
    full behind the held completion: the completion stays pending, nothing behind it is written, the ring halts at
    a command boundary, and a restart writes it again to the same slot, then the others in ring order."""
    top = Top(dut, "completion_write_retry", 67, cpl_size=3)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    host = top.host
    csr = top.csr
    fib = await bring_up(top, small_table(top), bubble=4)
    planner = Planner(fib)
    top.keys.rate = 1.0
    ring.cpl_lag = (0, 4)
    await csr.write(defs.OM_REG_INT_ENABLE, (1 << defs.OM_INT_RING_HALT) | (1 << defs.OM_INT_CPL_WRITE_ERROR))

    for case, response in (("later fences", SLVERR), ("later fences", DECERR), ("malformed behind", SLVERR),
                           ("fails twice", DECERR), ("at the wrap", SLVERR), ("queue full behind", SLVERR)):
        code = FETCH_SLVERR if response == SLVERR else FETCH_DECERR
        what = f"{case}, {'SLVERR' if response == SLVERR else 'DECERR'}"
        count = {"later fences": 4, "malformed behind": 1, "fails twice": 4, "at the wrap": 3,
                 "queue full behind": 6}[case]
        updates = leaf_changes(fib, rng, count)
        first = top.versions.latest + 1
        commits = planned_commits(planner, top.versions, updates)
        commands = []
        for number, command in enumerate(commits):
            commands.append(command)
            commands.append(fence(rng, first + number, f"fence {number}"))
        bad = None
        if case == "malformed behind":
            bad = Command(cmd.OP_RECORD, [cmd.OP_RECORD | (1 << 40)], True, top.versions.latest, "reserved bit")
            bad.expect = RESERVED
            commands.append(bad)
        watch = AnswerWatch(top)
        changed = watch.watch_changes(updates, first)
        bench.check(len(changed) * 2 >= len(updates), f"{what}: keys show only changes {changed}")
        watch.look_up()
        await bench.cycles(60)
        if case == "at the wrap":
            while ring.cpl_index != ring.cpl_records - 1:
                await ring.run_batches([cmd.Batch(commands=[fence(rng, top.versions.latest - len(updates),
                                                                  "to the wrap")])])
        await bench.until(lambda: ring.cpl_cons_written == ring.cpl_cons, 2000, "CPL_CONS to catch up")
        await csr.write(defs.OM_REG_INT_STATUS, (1 << defs.OM_INT_CAUSES) - 1)
        done = len(ring.completions)
        failed = len(ring.failed_writes)
        slot = ring.cpl_index
        host.write_errors[ring.cpl_base + RECORD_BYTES * slot] = response
        cpl_prod_before = await csr.read(defs.OM_REG_CPL_PROD)
        entries = await ring.post(commands)
        fences = [entry for entry in entries if entry.command.opcode == cmd.OP_FENCE]
        await bench.until(lambda: len(ring.failed_writes) > failed, 20_000, "the failed completion write")
        await wait_status(top, defs.OM_STATUS_RING_HALTED, 1, 2000, what)
        await bench.cycles(400)

        # held: nothing behind the failed completion is written
        bench.check(len(ring.failed_writes) - failed == 1,
                    f"{what}: {len(ring.failed_writes) - failed} writes of the held completion before the restart")
        bench.check(len(ring.completions) == done,
                    f"{what}: {len(ring.completions) - done} completions written behind the failed one")
        failed_record = ring.failed_writes[-1]
        bench.check((failed_record.slot, failed_record.cookie) == (slot, fences[0].cookie),
                    f"{what}: the failed write went to slot {failed_record.slot} with cookie "
                    f"{failed_record.cookie:#x}, expected slot {slot} and the first fence's cookie")
        halt_info = await csr.read(defs.OM_REG_HALT_INFO)
        cons = await csr.read(defs.OM_REG_CMD_CONS)
        cpl_prod = await csr.read(defs.OM_REG_CPL_PROD)
        causes = await csr.read(defs.OM_REG_INT_STATUS)
        status = await top.status()
        bench.check(halt_info & 0xFF == code, f"{what}: HALT_INFO {halt_info:#06x}, expected code {code}")
        bench.check(causes >> defs.OM_INT_CPL_WRITE_ERROR & 1, f"{what}: INT_STATUS {causes:#x} without "
                                                               "CPL_WRITE_ERROR")
        bench.check(cpl_prod == cpl_prod_before, f"{what}: CPL_PROD moved from {cpl_prod_before} to {cpl_prod}")
        bench.check(not status >> defs.OM_STATUS_RING_IDLE & 1, f"{what}: RING_IDLE 1 with a held completion")
        boundaries = [entry.index for entry in entries] + [ring.prod]
        bench.check(cons in boundaries, f"{what}: CMD_CONS {cons} is not a command boundary of {boundaries}")
        if bad is not None:
            bench.check(cons == entries[-1].index, f"{what}: CMD_CONS {cons}, the failing command is at "
                                                   f"{entries[-1].index}")
        started = boundaries.index(cons) if cons in boundaries else len(entries)
        bench.check(started >= 2, f"{what}: CMD_CONS {cons} before the first fence's successor")
        await watch.sweep()
        executed = [number for number in changed if 2 * number < started]
        unseen = [number for number in executed if number not in watch.first]
        seen_early = [number for number in changed if 2 * number >= started and number in watch.first]
        bench.check(not unseen, f"{what}: commits {unseen} ahead of CMD_CONS {cons} never seen while halted")
        bench.check(not seen_early, f"{what}: commits {seen_early} at or behind CMD_CONS {cons} seen while halted")
        bench.notes.append(f"{what}: HALT_INFO {halt_info:#06x}, CMD_CONS at command {started} of {len(entries)}, "
                           f"INT_STATUS {causes:#x}")

        # a restart whose write of the held completion fails again
        if case == "fails twice":
            await top.restart(cons, f"{what}, first restart")
            await bench.until(lambda: len(ring.failed_writes) - failed == 2, 5000, "the second failed write")
            await wait_status(top, defs.OM_STATUS_RING_HALTED, 1, 2000, f"{what}, second halt")
            await bench.cycles(200)
            retried = ring.failed_writes[-1]
            bench.check((retried.slot, retried.cookie) == (slot, fences[0].cookie),
                        f"{what}: the second write went to slot {retried.slot}, cookie {retried.cookie:#x}")
            bench.check(len(ring.completions) == done, f"{what}: {len(ring.completions) - done} completions "
                                                       "written behind the held one after the first restart")
            halt_info = await csr.read(defs.OM_REG_HALT_INFO)
            bench.check(halt_info & 0xFF == code, f"{what}: HALT_INFO {halt_info:#06x} after the second failure")
            cons = await csr.read(defs.OM_REG_CMD_CONS)
            bench.check(cons in boundaries, f"{what}: CMD_CONS {cons} after the second failure")

        # the restart writes the held completion to the same slot, then the rest in order
        host.write_errors.clear()
        if bad is not None:
            await top.restart(cons, what)
            await top.expect_halt(entries[-1], RESERVED, f"{what}: the malformed command after the restart")
            bench.check(ring.completions[done].slot == slot, f"{what}: the held completion was written again to "
                                                             f"slot {ring.completions[done].slot}, not {slot}")
            check_completions(top, done, fences, what)
            bench.check(ring.completions[-1].code == RESERVED,
                        f"{what}: last completion code {ring.completions[-1].code}, expected {RESERVED}")
            await top.restart(entries[-1].index + 1, f"{what}: past the malformed command")
        else:
            await top.restart(cons, what)
            await ring.wait_done(fences[-1])
            bench.check(ring.completions[done].slot == slot, f"{what}: the held completion was written again to "
                                                             f"slot {ring.completions[done].slot}, not {slot}")
            check_completions(top, done, fences, what)
        await bench.cycles(100)
        await watch.sweep()
        missing = [number for number in changed if number not in watch.first]
        bench.check(not missing, f"{what}: commits {missing} never seen after the restart")
        watch.close()

    # an error completion whose write fails is not kept, and the restart runs the command again
    what = "failed error completion"
    updates = leaf_changes(fib, rng, 1)
    first = top.versions.latest + 1
    commits = planned_commits(planner, top.versions, updates)
    bad = Command(cmd.OP_RECORD, [cmd.OP_RECORD | (1 << 40)], True, top.versions.latest, "reserved bit")
    bad.expect = RESERVED
    await bench.until(lambda: ring.cpl_cons_written == ring.cpl_cons, 2000, "CPL_CONS to catch up")
    await csr.write(defs.OM_REG_INT_STATUS, (1 << defs.OM_INT_CAUSES) - 1)
    done = len(ring.completions)
    failed = len(ring.failed_writes)
    slot = (ring.cpl_index + 1) % ring.cpl_records
    host.write_errors[ring.cpl_base + RECORD_BYTES * slot] = SLVERR
    entries = await ring.post(commits + [fence(rng, first, "before the malformed command"), bad])
    await bench.until(lambda: len(ring.failed_writes) > failed, 20_000, "the failed error completion")
    await wait_status(top, defs.OM_STATUS_RING_HALTED, 1, 2000, what)
    await bench.cycles(300)
    halt_info = await csr.read(defs.OM_REG_HALT_INFO)
    cons = await csr.read(defs.OM_REG_CMD_CONS)
    causes = await csr.read(defs.OM_REG_INT_STATUS)
    bench.check(halt_info & 0xFFFF == RESERVED | (cmd.OP_RECORD << 8),
                f"{what}: HALT_INFO {halt_info:#06x}, expected the command's own code {RESERVED} and opcode "
                f"{cmd.OP_RECORD}")
    bench.check(cons == entries[-1].index, f"{what}: CMD_CONS {cons}, the malformed command is at "
                                           f"{entries[-1].index}")
    bench.check(causes >> defs.OM_INT_CPL_WRITE_ERROR & 1, f"{what}: INT_STATUS {causes:#x} without CPL_WRITE_ERROR")
    bench.check(len(ring.completions) - done == 1 and len(ring.failed_writes) - failed == 1,
                f"{what}: {len(ring.completions) - done} completions and {len(ring.failed_writes) - failed} failed "
                "writes, expected the fence's completion and one failed write")
    host.write_errors.clear()
    await top.restart(cons, what)
    await top.expect_halt(entries[-1], RESERVED, f"{what}, after the restart")
    bench.check(ring.completions[-1].slot == slot, f"{what}: the new error completion went to slot "
                                                   f"{ring.completions[-1].slot}, not {slot}")
    await top.restart(cons + 1, f"{what}, past the malformed command")
    closing = await ring.post([fence(rng, top.versions.latest, "after the malformed command")])
    await ring.wait_done(closing[0])
    await top.quiesce()
    await top.report_errors()
    top.finish()


@cocotb.test()
async def ordering_storm(dut):
    """Random batches of in-place commits, up to four to a node command, with fences at random places, while
    software holds CPL_CONS for random spells, completion writes fail at random and the bubble and key rate
    change; every lookup is checked and every completion is checked for slot, phase and ring order."""
    top = Top(dut, "ordering_storm", 68, cpl_size=2)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    host = top.host
    csr = top.csr
    fib = await bring_up(top, small_table(top), bubble=6)
    planner = Planner(fib)
    top.keys.rate = 1.0
    failures = 0
    holds = 0
    fences_posted = 0

    for batch_number in range(40):
        updates = leaf_changes(fib, rng, rng.randint(2, 8), distinct_levels=rng.random() < 0.5)
        first = top.versions.latest + 1
        fields = commit_fields(planned_commits(planner, top.versions, updates))
        commands = []
        position = 0
        while position < len(fields):
            size = rng.randint(1, 4)
            part = level_runs(fields[position:position + size])[0]
            command = cmd.node_write([(level, tile, word, [data], True) for level, tile, word, data in part],
                                     version=first + position + len(part) - 1, note="storm commits")
            command.versions = list(range(first + position, first + position + len(part)))
            commands.append(command)
            position += len(part)
            if rng.random() < 0.6:
                commands.append(fence(rng, first + position - 1, "storm fence"))
        if commands[-1].opcode != cmd.OP_FENCE:
            commands.append(fence(rng, top.versions.latest, "storm end"))
        fences_posted += sum(command.opcode == cmd.OP_FENCE for command in commands)

        watch = AnswerWatch(top)
        watch.watch_changes(updates, first, per_change=6)
        if watch.keys:
            watch.look_up()
        if rng.random() < 0.3:
            await csr.write(defs.OM_REG_BUBBLE, rng.choice((1, 2, 4, 16, 63)))
        top.keys.rate = rng.choice((1.0, 1.0, 0.9, 0.5))
        await bench.until(lambda: ring.cpl_cons_written == ring.cpl_cons, 2000, "CPL_CONS to catch up")
        done = len(ring.completions)
        failed = len(ring.failed_writes)
        fail_write = rng.random() < 0.3
        if fail_write:
            host.write_errors[ring.cpl_base + RECORD_BYTES * ring.cpl_index] = rng.choice((SLVERR, DECERR))
            failures += 1
        hold = rng.random() < 0.4
        if hold:
            ring.writer.cancel()
            holds += 1
        entries = await ring.post(commands)
        fences = [entry for entry in entries if entry.command.opcode == cmd.OP_FENCE]
        if hold:
            await bench.cycles(rng.randint(50, 600))
            ring.start_writer()
        if fail_write:
            await bench.until(lambda: len(ring.failed_writes) > failed, 20_000, "the failed completion write")
            await wait_status(top, defs.OM_STATUS_RING_HALTED, 1, 3000, f"batch {batch_number}")
            bench.check(len(ring.completions) == done,
                        f"batch {batch_number}: {len(ring.completions) - done} completions behind a failed one")
            host.write_errors.clear()
            cons = await csr.read(defs.OM_REG_CMD_CONS)
            bench.check(cons in [entry.index for entry in entries] + [ring.prod],
                        f"batch {batch_number}: CMD_CONS {cons} is not a command boundary")
            await top.restart(cons, f"batch {batch_number}")
        await ring.wait_done(fences[-1], 40_000)
        check_completions(top, done, fences, f"batch {batch_number}")
        watch.close()
    bench.notes.append(f"{fences_posted} fences in 40 batches, {failures} failed completion writes, {holds} spells "
                       "with CPL_CONS held")
    await top.quiesce()
    await top.report_errors()
    top.finish()


class PathWalker(Walker):
    """The model's walk over a memory image, noting every node and leaf word that it reads."""

    def __init__(self, image):
        super().__init__(image)
        self.path = []

    def read(self, level, engine, pointer, kind="node word"):
        self.path.append((level, pointer >> 10, pointer & 0x3FF))
        return super().read(level, engine, pointer, kind)

    def words_of(self, key):
        self.path = []
        self.lookup(*key)
        return self.path


def node_fields(command):
    """The targets of a node command as node_write takes them."""
    header = command.beats[0]
    targets = []
    beat = 1
    for index in range((header >> 8) & 0xF):
        field = (header >> (24 + 29 * index)) & ((1 << 29) - 1)
        count = ((field >> 18) & 0x3FF) + 1
        targets.append((field & 0xF, (field >> 4) & 0xF, (field >> 8) & 0x3FF, command.beats[beat:beat + count],
                        bool(field >> 28 & 1)))
        beat += count
    return targets


def free_runs(fib, level, tile, before, taken):
    """(first word, length) of each run of words of a tile that are free before and after a planned change."""
    used = fib.memory.used[level][tile]
    runs = []
    for word in range(fib.geometry.tile_words):
        if used[word] or before[level][tile][word] or (level, tile, word) in taken:
            continue
        if runs and runs[-1][0] + runs[-1][1] == word:
            runs[-1][1] += 1
        else:
            runs.append([word, 1])
    return sorted(runs, key=lambda run: -run[1])


@cocotb.test()
async def posted_behind_commit(dut):
    """Node commands that rewrite a word in place to link a new child and carry the child's words as posted
    targets after the commit target, behind long posted runs at the child's levels in tiles that the keys read,
    so that the child lands late. The linked words first hold other data, and keys that reach them are looked up
    in every cycle, so a lookup that read the child before it landed would give a result that no version holds."""
    top = Top(dut, "posted_behind_commit", 69)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    routes = small_table(top)
    fib = await bring_up(top, routes, bubble=BUSY_BUBBLE)
    planner = Planner(fib)
    top.keys.rate = 1.0
    top.host.read_latency = (1, 8)

    cases = 0
    attempts = 0
    delays = []
    while cases < 6 and attempts < 400:
        attempts += 1
        updates = [change for change in random_updates(top.versions.lpm, rng, 1, routes) if change[0]]
        if not updates:
            continue
        keys = keys_in(updates[0][1], rng, 80)
        walker = PathWalker(fib.image())
        old_paths = [walker.words_of(key) for key in keys]
        before = snapshot(fib)
        first = top.versions.latest + 1
        batches = plan(planner, top.versions, updates)
        commands = batches[0].commands
        posted = [command for command in commands if command.note == "changed part"]
        commits = [command for command in commands if command.note == "commit in place"]
        later = [command for batch in batches[1:] for command in batch.commands]
        targets = [target for command in posted for target in node_fields(command)]
        notes = [command.note for command in commands]
        if (len(commits) != 1 or not posted or len(targets) > 4 or "bin record" in notes
                or any(command.note in ("changed part", "commit in place") for command in later)):
            await ring.run_batches(batches)
            continue

        # keys whose walk in the new version reads a posted word
        child = {(level, tile, first + step) for level, tile, first, words, _ in targets
                 for step in range(len(words))}
        walker = PathWalker(fib.image())
        reaching = []
        reached = set()
        read_before = None
        for key, old_path in zip(keys, old_paths):
            words = set(walker.words_of(key)) & child
            new = top.versions.answer(*key, first)
            if words and new != top.versions.answer(*key, first - 1):
                reaching.append((key, new))
                reached |= words
                tiles = {(level, tile) for level, tile, _ in old_path}
                read_before = tiles if read_before is None else read_before & tiles

        # Padding ahead of the child at each of its levels, in free runs of tiles that every one of the keys
        # reads there before the change, so that it drains only in the forced bubbles. A change whose keys read
        # no tile at a level of the child is applied as planned.
        levels = sorted({level for level, _, _ in reached})
        taken = set(child)
        runs = {level: [] for level in levels}
        for level, tile in sorted(read_before or ()):
            if level in runs:
                runs[level] += [(length, tile, word) for word, length in free_runs(fib, level, tile, before, taken)]
        if len(reaching) < 4 or not all(runs.values()):
            await ring.run_batches(batches)
            continue
        cases += 1
        padding = []
        budget = 8 - 1 - len(targets)
        for round_number in range(budget):
            level = levels[round_number % len(levels)]
            if not runs[level]:
                continue
            length, tile, word = max(runs[level])
            runs[level].remove((length, tile, word))
            length = min(length, PADDING_RUN)
            padding.append((level, tile, word, [rng.getrandbits(256) for _ in range(length)], False))

        # stale data in the child's words
        stale = {word: rng.getrandbits(256) for word in child}
        prefill = cmd.Batch(commands=[cmd.node_write(fields, version=batches[0].base_version, note="stale data")
                                      for fields in cmd.node_targets(stale)])
        prefill.commands.append(fence(rng, batches[0].base_version, "stale data"))
        await ring.run_batches([prefill])

        # one command: the commit target, the padding, then the child
        merged_command = cmd.node_write(node_fields(commits[0]) + padding + targets, version=commits[0].version,
                                        note="commit ahead of its child")
        position = commands.index(commits[0])
        commands[position] = merged_command
        for command in posted:
            commands.remove(command)

        watch = AnswerWatch(top)
        for key, new in reaching:
            watch.watched.setdefault(key, []).append((0, new))
            watch.keys.append(key)
        watch.look_up()
        await bench.cycles(60)
        entries = await ring.post(commands)
        entry = next(item for item in entries if item.command is merged_command)
        await ring.wait_done(entries[-1])
        for batch in batches[1:]:
            await ring.run_batches([batch])
        await bench.cycles(150)
        seen = watch.first.get(0)
        bench.check(seen is not None, f"case {cases}: no key saw the change of {updates[0][1]}")
        if seen is not None:
            delays.append(seen - entry.fetched_edge)
        bench.notes.append(f"case {cases}: commit at level {node_fields(commits[0])[0][0]}, child words "
                           f"{sorted(reached)} reached by {len(reaching)} keys, padding "
                           f"{[(level, tile, len(words)) for level, tile, _, words, _ in padding]}")
        watch.close()
    bench.check(cases >= 4, f"only {cases} changes linked a new child through an in-place commit, with keys "
                            "that read a tile at every level of the child before the change")
    bench.notes.append(f"{cases} cases in {attempts} planned changes, the new answer first seen by a key sent "
                       f"{delays} cycles after the command's last beat was fetched")
    await top.quiesce()
    await top.report_errors()
    top.finish()


@cocotb.test()
async def restart_before_halt(dut):
    """A fence completion answered with SLVERR or DECERR while a long node command behind the fence is still
    being fetched slowly. Software writes RING_RESTART as soon as it sees CPL_WRITE_ERROR, before RING_HALTED is
    1: the restart is ignored, the ring halts after the long command with the failed write's code, and the held
    completion stays unwritten. A restart after the halt writes it to the same slot, then every later completion
    in ring order."""
    top = Top(dut, "restart_before_halt", 70, cpl_size=3)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    host = top.host
    csr = top.csr
    fib = await bring_up(top, small_table(top), bubble=4)
    planner = Planner(fib)
    top.keys.rate = 1.0
    ring.cpl_lag = (0, 4)
    taken = set()
    await csr.write(defs.OM_REG_INT_ENABLE, (1 << defs.OM_INT_RING_HALT) | (1 << defs.OM_INT_CPL_WRITE_ERROR))

    for response in (SLVERR, DECERR, SLVERR):
        code = FETCH_SLVERR if response == SLVERR else FETCH_DECERR
        what = "SLVERR" if response == SLVERR else "DECERR"

        # a commit and its fence, four commits with long posted runs, a fence, a commit and a last fence
        updates = leaf_changes(fib, rng, 6)
        first = top.versions.latest + 1
        fields = commit_fields(planned_commits(planner, top.versions, updates))
        runs = [free_words(fib, 250, rng, taken) for _ in range(3)]
        long = cmd.node_write([(level, tile, word, [data], True) for level, tile, word, data in fields[1:5]] +
                              [(run[0][0], run[0][1], run[0][2], [rng.getrandbits(256) for _ in run], False)
                               for run in runs],
                              version=first + 4, note="four commits and three long runs")
        long.versions = list(range(first + 1, first + 5))
        level, tile, word, data = fields[0]
        head = cmd.node_write([(level, tile, word, [data], True)], version=first, note="commit ahead")
        level, tile, word, data = fields[5]
        tail = cmd.node_write([(level, tile, word, [data], True)], version=first + 5, note="commit behind")
        commands = [head, fence(rng, first, "failing completion"), long, fence(rng, first + 4, "after the long"),
                    tail, fence(rng, first + 5, "last")]

        watch = AnswerWatch(top)
        changed = watch.watch_changes(updates, first)
        bench.check(0 in changed and 5 in changed and any(1 <= number <= 4 for number in changed),
                    f"{what}: keys show only changes {changed}")
        watch.look_up()
        await bench.cycles(60)
        await bench.until(lambda: ring.cpl_cons_written == ring.cpl_cons, 2000, "CPL_CONS to catch up")
        await csr.write(defs.OM_REG_INT_STATUS, (1 << defs.OM_INT_CAUSES) - 1)
        done = len(ring.completions)
        failed = len(ring.failed_writes)
        slot = ring.cpl_index
        host.write_errors[ring.cpl_base + RECORD_BYTES * slot] = response
        host.read_latency = (200, 500)
        entries = await ring.post(commands)
        long_entry = entries[2]
        fences = [entry for entry in entries if entry.command.opcode == cmd.OP_FENCE]

        # software restarts on the cause alone, before the halt
        posted_edge = bench.edge
        while not (await csr.read(defs.OM_REG_INT_STATUS)) >> defs.OM_INT_CPL_WRITE_ERROR & 1:
            if bench.edge - posted_edge > 20_000:
                bench.fail(f"{what}: no CPL_WRITE_ERROR 20000 cycles after the posting")
        status = await top.status()
        host.write_errors.clear()
        await csr.write(defs.OM_REG_CTRL, LOOKUP_EN | RING_EN | RING_RESTART)
        restarted = bench.edge
        bench.check(len(ring.failed_writes) - failed == 1,
                    f"{what}: {len(ring.failed_writes) - failed} failed writes when CPL_WRITE_ERROR was seen")
        bench.check(not status >> defs.OM_STATUS_RING_HALTED & 1,
                    f"{what}: STATUS.RING_HALTED already 1 when CPL_WRITE_ERROR was seen")
        bench.check(long_entry.fetched_edge is None,
                    f"{what}: the long command was fetched whole before the early restart, so the test did not "
                    "restart before the halt")
        bench.notes.append(f"{what}: early restart with {len(long_entry.fetched)} of {long_entry.beats} beats of the "
                           "long command fetched")
        host.read_latency = (1, 40)

        # ignored: the ring still halts after the long command, and nothing is written
        await wait_status(top, defs.OM_STATUS_RING_HALTED, 1, 20_000, what)
        halted = bench.edge
        await bench.cycles(400)
        status = await top.status()
        halt_info = await csr.read(defs.OM_REG_HALT_INFO)
        cons = await csr.read(defs.OM_REG_CMD_CONS)
        cpl_prod = await csr.read(defs.OM_REG_CPL_PROD)
        causes = await csr.read(defs.OM_REG_INT_STATUS)
        bench.check(status >> defs.OM_STATUS_RING_HALTED & 1, f"{what}: STATUS.RING_HALTED 0 again after the halt")
        bench.check(long_entry.fetched_edge is not None and long_entry.fetched_edge < halted,
                    f"{what}: the ring halted at edge {halted} before the long command's last beat "
                    f"(edge {long_entry.fetched_edge})")
        bench.check(halt_info & 0xFFFF == code | (cmd.OP_FENCE << 8),
                    f"{what}: HALT_INFO {halt_info:#06x}, expected code {code} opcode {cmd.OP_FENCE}")
        bench.check(cons == fences[1].index, f"{what}: CMD_CONS {cons} at the halt, the first command not started "
                                             f"is at {fences[1].index}")
        bench.check(causes >> defs.OM_INT_RING_HALT & 1 and causes >> defs.OM_INT_CPL_WRITE_ERROR & 1,
                    f"{what}: INT_STATUS {causes:#x} without RING_HALT and CPL_WRITE_ERROR")
        bench.check(cpl_prod == slot, f"{what}: CPL_PROD {cpl_prod} while the completion for slot {slot} is held")
        bench.check(len(ring.completions) == done and len(ring.failed_writes) - failed == 1,
                    f"{what}: {len(ring.completions) - done} completions and {len(ring.failed_writes) - failed} "
                    "failed writes after the early restart, expected none and one")
        await watch.sweep()
        unseen = [number for number in changed if number < 5 and number not in watch.first]
        bench.check(not unseen, f"{what}: commits {unseen} ahead of CMD_CONS never seen while halted")
        bench.check(5 not in watch.first, f"{what}: the commit behind CMD_CONS was seen while halted")
        bench.notes.append(f"{what}: halt {halted - restarted} cycles after the early restart, HALT_INFO "
                           f"{halt_info:#06x}, CMD_CONS {cons}")

        # a restart after the halt writes the held completion to its slot, then the rest in ring order
        await top.restart(cons, what)
        await ring.wait_done(fences[-1], 20_000)
        bench.check(ring.completions[done].slot == slot, f"{what}: the held completion was written to slot "
                                                         f"{ring.completions[done].slot}, not {slot}")
        check_completions(top, done, fences, what)
        await bench.cycles(100)
        await watch.sweep()
        missing = [number for number in changed if number not in watch.first]
        bench.check(not missing, f"{what}: commits {missing} never seen after the restart")
        watch.close()
    await top.quiesce()
    await top.report_errors()
    top.finish()


class WriteResponses:
    """Edge and response of every write response on the AXI4 master, each that of a completion write."""

    def __init__(self, bench):
        self.bench = bench
        self.bvalid = bench.dut.m_axi_bvalid
        self.bready = bench.dut.m_axi_bready
        self.bresp = bench.dut.m_axi_bresp
        self.seen = []

    def drive(self):
        pass

    def sample(self, edge):
        if self.bench._rst_driven and read(self.bvalid) and read(self.bready):
            self.seen.append((edge, read(self.bresp)))


async def completion_cause(top):
    return (await top.csr.read(defs.OM_REG_INT_STATUS)) >> defs.OM_INT_COMPLETION & 1


async def align_coalescing(top, responses, what, count):
    """Post fences one at a time, with COMPLETION cleared before each, until one sets it: from then on no
    completion counts toward COUNT. Returns the number of fences it took."""
    bench = top.bench
    for number in range(1, count + 2):
        await top.csr.write(defs.OM_REG_INT_STATUS, 1 << defs.OM_INT_COMPLETION)
        heard = len(responses.seen)
        entries = await top.ring.post([fence(top.rng, top.versions.latest, "coalescing start")])
        await top.ring.wait_done(entries[0])
        await bench.until(lambda: len(responses.seen) > heard, 2000, "the write response of the aligning fence")
        await bench.cycles(200)
        if await completion_cause(top):
            return number
    bench.fail(f"{what}: {count + 1} completions written with OKAY one at a time set no COMPLETION with COUNT "
               f"{count}")


@cocotb.test()
async def coalescing_after_failed_write(dut):
    """INT_COALESCE.COUNT at 2 with the timer off and COMPLETION the only enabled cause, and two fences a round,
    one of whose completion writes is answered with SLVERR or DECERR: the first (once failing again after the
    first restart) or the second. COMPLETION must stay clear through the failed writes, the halt and the first
    completion written with OKAY, and rise only after the write response of the second one, so a failed write
    never counts toward COUNT."""
    top = Top(dut, "coalescing_after_failed_write", 72, cpl_size=3)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    host = top.host
    csr = top.csr
    responses = bench.add(WriteResponses(bench))
    fib = await bring_up(top, small_table(top), bubble=4)
    planner = Planner(fib)
    top.keys.rate = 1.0
    ring.cpl_lag = (0, 4)
    await csr.write(defs.OM_REG_INT_ENABLE, 1 << defs.OM_INT_COMPLETION)
    await csr.write(defs.OM_REG_INT_COALESCE, 2)
    coalesce = await csr.read(defs.OM_REG_INT_COALESCE)
    bench.check(coalesce == 2, f"INT_COALESCE reads {coalesce:#x} after a write of COUNT 2 and TIMER 0")

    for case, failing, response, failures in (("first fails", 0, SLVERR, 1), ("second fails", 1, DECERR, 1),
                                              ("first fails twice", 0, SLVERR, 2), ("second fails", 1, SLVERR, 1)):
        what = f"{case}, {'SLVERR' if response == SLVERR else 'DECERR'}"
        updates = leaf_changes(fib, rng, 2)
        first = top.versions.latest + 1
        commits = planned_commits(planner, top.versions, updates)
        commands = [commits[0], fence(rng, first, "first"), commits[1], fence(rng, first + 1, "second")]
        watch = AnswerWatch(top)
        changed = watch.watch_changes(updates, first)
        watch.look_up(keys_in(updates[0][1], rng, 4))
        await bench.cycles(60)
        aligning = await align_coalescing(top, responses, what, 2)
        await bench.until(lambda: ring.cpl_cons_written == ring.cpl_cons, 2000, "CPL_CONS to catch up")
        await csr.write(defs.OM_REG_INT_STATUS, (1 << defs.OM_INT_CAUSES) - 1)
        await bench.cycles(4)
        bench.check(not top.irq.level and not await completion_cause(top),
                    f"{what}: COMPLETION still set after INT_STATUS was cleared")
        rises = len(top.irq.rises)
        heard = len(responses.seen)
        failed = len(ring.failed_writes)
        done = len(ring.completions)
        slot = (ring.cpl_index + failing) % ring.cpl_records
        host.write_errors[ring.cpl_base + RECORD_BYTES * slot] = response
        # a failing first fence goes alone, so that its completion is the only one written after the restart
        entries = await ring.post(commands if failing else commands[:2])

        # the failed writes and the halt
        await bench.until(lambda: len(ring.failed_writes) > failed, 20_000, "the failed completion write")
        await wait_status(top, defs.OM_STATUS_RING_HALTED, 1, 2000, what)
        for attempt in range(1, failures):
            cons = await csr.read(defs.OM_REG_CMD_CONS)
            await top.restart(cons, f"{what}, restart {attempt}")
            await bench.until(lambda: len(ring.failed_writes) - failed > attempt, 5000, "the failed write again")
            await wait_status(top, defs.OM_STATUS_RING_HALTED, 1, 2000, f"{what}, halt {attempt + 1}")
        await bench.cycles(200)
        causes = await csr.read(defs.OM_REG_INT_STATUS)
        got = [answer for _, answer in responses.seen[heard:]]
        bench.check(got == [OKAY] * failing + [response] * failures,
                    f"{what}: write responses {got} before the restart, expected {failing} OKAY and {failures} "
                    f"with {response}")
        bench.check(causes >> defs.OM_INT_CPL_WRITE_ERROR & 1, f"{what}: INT_STATUS {causes:#x} without "
                                                               "CPL_WRITE_ERROR")
        bench.check(not causes >> defs.OM_INT_COMPLETION & 1 and len(top.irq.rises) == rises,
                    f"{what}: COMPLETION set after {failing} completion written with OKAY and {failures} failed "
                    f"(INT_STATUS {causes:#x}, irq rose at edges {top.irq.rises[rises:]})")

        # the restart writes the held completion with OKAY
        host.write_errors.clear()
        cons = await csr.read(defs.OM_REG_CMD_CONS)
        await top.restart(cons, what)
        if failing == 0:
            await ring.wait_done(entries[1])
            await bench.until(lambda: len(responses.seen) - heard == failures + 1, 2000,
                              "the write response of the held completion")
            await bench.cycles(200)
            bench.check(not await completion_cause(top) and len(top.irq.rises) == rises,
                        f"{what}: COMPLETION set after one completion written with OKAY and {failures} failed "
                        f"(irq rose at edges {top.irq.rises[rises:]})")
            entries += await ring.post(commands[2:])
        fences = [entries[1], entries[3]]
        await ring.wait_done(fences[1])
        await bench.until(lambda: len(responses.seen) - heard == failures + 2, 2000,
                          "the write response of the second completion")
        second, answer = responses.seen[-1]
        bench.check(answer == OKAY, f"{what}: the second completion was answered with {answer}")
        await bench.until(lambda: top.irq.level, 200, "COMPLETION after the second completion written with OKAY")
        late = top.irq.rises[rises:]
        bench.check(len(late) == 1 and late[0] > second,
                    f"{what}: irq rose at edges {late}, the second OKAY response was at edge {second}")
        bench.check(await completion_cause(top), f"{what}: irq high without COMPLETION in INT_STATUS")
        bench.check(ring.completions[done + failing].slot == slot,
                    f"{what}: the held completion was written to slot {ring.completions[done + failing].slot}, "
                    f"not {slot}")
        check_completions(top, done, fences, what)
        bench.notes.append(f"{what}: {aligning} fences to align the count, then write responses "
                           f"{responses.seen[heard:]} (edge, response), COMPLETION raised irq at edges {late}")
        await watch.sweep()
        missing = [number for number in changed if number not in watch.first]
        bench.check(not missing, f"{what}: commits {missing} never seen")
        watch.close()
    await top.quiesce()
    await top.report_errors()
    top.finish()


class EdgeWatch(AnswerWatch):
    """An AnswerWatch that also keeps, for every result of a key of change 0, the key's transfer edge and whether
    the result showed the change."""

    def __init__(self, top):
        super().__init__(top)
        self.edges = []

    def result(self, lookup, data, edge):
        got = ((data >> 28) & 3, (data >> 20) & 0xFF, data & 0xFFFFF)
        for name, answer in self.watched.get((lookup.vrf, lookup.family, lookup.address), ()):
            if name == 0:
                self.edges.append((lookup.edge, got == answer))
        super().result(lookup, data, edge)

    def around(self):
        """Transfer edges of the last key ahead of the change's token, which missed the change, and of the first
        key that showed it. The token entered between the two."""
        shown = [edge for edge, new in self.edges if new]
        if not shown:
            return None, None
        first = min(shown)
        before = [edge for edge, new in self.edges if not new and edge < first]
        return (max(before) if before else None), first


@cocotb.test()
async def ring_reset_token_draining(dut):
    """Ring resets written while the token of a fence is still draining. An in-place commit and the fence are
    posted, CMD_CONS is read past the fence (so the fence has started and its completion is queued), and the reset
    follows. Keys of the commit are looked up in every cycle, so the last of them that missed the commit bounds
    the entry of the fence's token from below, and the reset write must be answered fewer than TOKEN_DRAIN cycles
    after that key. With room in the completion ring the completion is written before RING_RESET_DONE. With the ring
    full it is written when software advances CPL_CONS during the reset before the token drains, and dropped when
    software does not. RING_RESET_DONE never comes before the token can have drained."""
    top = Top(dut, "ring_reset_token_draining", 73, cpl_size=2)
    bench = top.bench
    rng = top.rng
    ring = top.ring
    host = top.host
    csr = top.csr
    fib = await bring_up(top, small_table(top), bubble=2)
    planner = Planner(fib)
    top.keys.rate = 1.0
    ring.cpl_lag = (0, 2)
    host.read_latency = (1, 4)
    entered = 0

    for case, delay in (("room", 4), ("full, consumed", 4), ("full", 4), ("room", 22), ("full, consumed", 16),
                        ("full", 22)):
        # an in-place commit whose change keys show
        for _ in range(20):
            updates = leaf_changes(fib, rng, 1)
            first = top.versions.latest + 1
            commits = planned_commits(planner, top.versions, updates)
            watch = EdgeWatch(top)
            if watch.watch_changes(updates, first):
                break
            watch.close()
            entries = await ring.post(commits + [fence(rng, first, "change that no key shows")])
            await ring.wait_done(entries[-1])
        else:
            bench.fail(f"{case}: none of 20 changes shows at a key")
        commands = commits + [fence(rng, first, "draining at the reset")]
        watch.look_up()
        await bench.cycles(60)
        await hold_consumer(top)
        if case != "room":
            filling = await ring.post([fence(rng, first - 1, "fill") for _ in range(ring.cpl_records - 1)])
            await ring.wait_done(filling[-1])
            await bench.cycles(100)

        done = len(ring.completions)
        entries = await ring.post(commands)
        entry = entries[-1]
        posted = bench.edge
        while (await csr.read(defs.OM_REG_CMD_CONS)) != ring.prod:
            if bench.edge - posted > 2000:
                bench.fail(f"{case}: CMD_CONS not past the fence 2000 cycles after the posting")
        started = bench.edge
        await bench.cycles(delay)
        reset = []

        async def during(access):
            reset.append(access)
            if case == "full, consumed":
                write = csr.start_write(defs.OM_REG_CPL_CONS, ring.cpl_cons)
                await write.event.wait()
                ring.cpl_cons_written = ring.cpl_cons
                reset.append(write)

        seen = await ring_reset(top, case, during)
        await bench.cycles(300)
        access = reset[0]
        before, shown = watch.around()
        written = ring.completions[done:]
        bench.check(before is not None and shown is not None,
                    f"{case}: keys show no edge of the commit's token (last old answer {before}, first new {shown})")
        if before is not None:
            bench.check(access.edge + 2 <= before + TOKEN_DRAIN,
                        f"{case}: the ring reset write was answered at edge {access.edge}, {access.edge - before} "
                        f"cycles after the last key ahead of the commit's token (edge {before}), so the fence's token "
                        "may have drained before it")
            bench.check(seen > before + TOKEN_DRAIN,
                        f"{case}: RING_RESET_DONE read at edge {seen}, before the fence's token can have drained "
                        f"(edge {before + TOKEN_DRAIN + 1} at the earliest)")
            if case == "full, consumed":
                bench.check(reset[1].edge + 2 <= before + TOKEN_DRAIN,
                            f"{case}: CPL_CONS was written at edge {reset[1].edge}, when the fence's token may have "
                            f"drained (the last key ahead of the commit's token at edge {before})")
        if case == "full":
            bench.check(not written, f"{case}: {len(written)} completions written after a reset with the completion "
                                     "ring full and CPL_CONS not advanced")
        else:
            bench.check(len(written) == 1 and written[0].edge < seen,
                        f"{case}: {len(written)} completions written, at edges {[record.edge for record in written]}, "
                        f"expected the fence's before RING_RESET_DONE at edge {seen}")
            check_completions(top, done, [entry], case)
            if written and written[0].edge - TOKEN_DRAIN < access.started:
                entered += 1
        bench.notes.append(f"{case}: CMD_CONS past the fence at edge {started}, keys ahead of and behind the "
                           f"commit's token at edges {before} and {shown}, reset write from edge {access.started} "
                           f"to {access.edge}, CPL_CONS written at {[write.edge for write in reset[1:]]}, "
                           f"completions at {[record.edge for record in written]}, "
                           f"RING_RESET_DONE read at edge {seen}")
        await replay(top, commands)
        await bench.cycles(100)
        await watch.sweep()
        bench.check(0 in watch.first, f"{case}: the commit was never seen")
        watch.close()
    bench.notes.append(f"in {entered} of 4 resets the fence's completion was written fewer than {TOKEN_DRAIN} cycles "
                       "after the reset write began, so its token had entered before the reset")
    await top.quiesce()
    await top.report_errors()
    top.finish()
