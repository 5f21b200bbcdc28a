"""Tables that the builder is forced into given shapes, loaded one after another into one block, with keys inside
and around every prefix checked against the brute force."""

import cocotb

from model.omodel import commands as cmd
from model.omodel import image
from model.omodel.shape import LEVELS, Shape, random_groups, shaped_bins
from model.omodel.trie import FREE, Force
from model.omodel.updates import initial_load
from model.omodel.walker import census

from tb import defs
from tb.backdoor import Backdoor
from tb.env import LOOKUP_EN, RING_EN, Top
from tb.scoreboard import STATUS_POISON
from tb.tables import FAMILY_WIDTH, IPV4, IPV6, Fib, make_route, random_keys

POISONED = {(STATUS_POISON, 0, 0)}


class Shapes:
    """One block that takes table after table: each load turns lookups off, sets SHAPE, clears what the table
    before it left reachable and loads the new one."""

    def __init__(self, top):
        self.top = top
        self.fib = None
        self.tile_map = None
        self.loads = 0
        self.seen = {}

    async def start(self):
        top = self.top
        await top.start()
        await top.configure()
        await top.set_ctrl(RING_EN)
        self.tile_map = [[tile % 4 for tile in range(top.geometry.tiles)] for _ in range(LEVELS)]

    def vrfs(self):
        return [16 * (self.loads % 200) + number for number in range(4)]

    def build(self, widths, groups, forces, bins=3, entries=(1, 12), sizes=None, extras=True, attempts=6):
        """Routes for every active group, the Fib that holds them, and the forced shapes it was asked for."""
        top = self.top
        rng = top.rng
        shape = Shape(width=dict(widths), groups=dict(groups))
        vrfs = self.vrfs()
        for attempt in range(attempts):
            routes = {}
            for family in (IPV4, IPV6):
                for engine, span in enumerate(groups[family]):
                    if span is None:
                        continue
                    force = forces.get((family, engine), FREE)
                    vrf = vrfs[rng.randrange(2)]
                    count = (sizes or {}).get((family, engine), entries)
                    for item in shaped_bins(rng, vrf, family, widths[family], span, force, top.geometry.tile_words,
                                            bins, count):
                        routes[item.ident] = item
            if extras:
                for item in extra_routes(rng, vrfs, widths):
                    routes.setdefault(item.ident, item)
            routes = list(routes.values())
            try:
                fib = Fib(routes, top.geometry, shape=shape, seed=top.seed + self.loads, force=forces)
            except Exception as error:
                top.log.info(f"table {attempt} of load {self.loads + 1} did not fit ({error}), drawing again")
                continue
            return routes, fib
        top.bench.fail(f"no table fit the shapes {describe(forces)}")

    async def load(self, routes, fib):
        top = self.top
        bench = top.bench
        await bench.until(lambda: top.keys.idle() and not top.sink.pending, 50_000, "the last results")
        await top.set_ctrl(RING_EN)
        while not (await top.status()) >> defs.OM_STATUS_PIPE_EMPTY & 1:
            pass
        await top.csr.write(defs.OM_REG_SHAPE, fib.shape.width[IPV4] | fib.shape.width[IPV6] << 8)

        commands = self.clearing(fib)
        for level in range(LEVELS):
            for tile in range(top.geometry.tiles):
                engine = fib.memory.engine[level][tile]
                if fib.memory.claimed[level][tile] and engine != self.tile_map[level][tile]:
                    commands.append(cmd.reassign(level, tile, engine, note="tile map"))
                    self.tile_map[level][tile] = engine
        batch = initial_load(fib, cookie=top.rng.getrandbits(64))[0]
        batch.commands = commands + [command for command in batch.commands if command.opcode != cmd.OP_REASSIGN]
        version = top.versions.load(routes)
        for command in batch.commands:
            command.version = version
        await top.ring.run_batches([batch], limit=400_000, opaque=True)
        await top.set_ctrl(LOOKUP_EN | RING_EN)
        self.fib = fib
        self.loads += 1

    def clearing(self, fib):
        """Commands that take away what the previous table left and the new one does not overwrite."""
        old = self.fib
        if old is None:
            return []
        commands = []
        records = fib.records()
        for slot in sorted(set(old.records()) - set(records)):
            commands.append(cmd.record_write(slot, 0, note="clear record"))
        stale = sorted(set(old.displacements()) - set(fib.displacements()))
        for first in range(0, len(stale), cmd.FLIP_ENTRIES_MAX):
            entries = [(bucket, 0, 0) for bucket in stale[first:first + cmd.FLIP_ENTRIES_MAX]]
            commands.append(cmd.flip(entries, note="clear displacement"))
        for index in sorted(set(old.short_entries()) - set(fib.short_entries())):
            commands.append(cmd.entry_write(cmd.TABLE_SPT, index, 0, note="clear short prefix"))
        for index in sorted(set(old.vrf_default_entries()) - set(fib.vrf_default_entries())):
            commands.append(cmd.entry_write(cmd.TABLE_VRF_DEFAULT, index, 0, note="clear VRF default"))
        return commands

    async def look_up(self, routes, fib, random_count=100):
        top = self.top
        rng = top.rng
        keys = []
        for item in routes:
            keys += around(item, rng)
        keys += random_keys(rng, random_count, self.vrfs())
        rng.shuffle(keys)
        top.keys.rate = 0.85
        top.keys.pause_chance = 0.01
        top.sink.stall_chance = 0.01
        top.sink.stall = (1, 20)
        top.keys.offer(top.lookups(keys))
        await top.drain(limit=20 * len(keys) + 10_000)

    def check_shapes(self, fib, forces):
        """The loaded image has every forced shape: checked on the image itself, not on the builder's trees."""
        top = self.top
        found = census(fib.image())
        records = fib.records()
        for (family, engine), force in forces.items():
            items = [item for item in found if item["engine"] == engine and records[item["slot"]] >> 178 & 1 == family]
            nodes = [item for item in items if item["kind"] == "node"]
            leaves = [item for item in items if item["kind"] == "leaf"]
            label = f"{'ipv6' if family else 'ipv4'} engine {engine} ({force.describe()})"
            top.bench.check(items, f"{label}: no tree in the image")
            if force.stride is not None:
                top.bench.check(nodes and {item["stride"] for item in nodes} == {force.stride},
                                f"{label}: strides {sorted({item['stride'] for item in nodes})}")
            if force.snm is not None:
                got = {(item["ltoh"], item["htol"]) for item in nodes}
                top.bench.check(nodes and got == {tuple(force.snm)}, f"{label}: SNM counts {sorted(got)}")
            if force.packing is not None and nodes:
                got = {item["packing"] for item in nodes}
                top.bench.check(got == {force.packing}, f"{label}: packings {sorted(got)}")
            if force.leaf_entries < 12:
                top.bench.check(all(item["entries"] <= force.leaf_entries for item in leaves),
                                f"{label}: a leaf above {force.leaf_entries} entries")
            if force.start is not None:
                starts = {item["start"] for item in items if item["root"]}
                top.bench.check(force.start in starts or all(item["start"] < force.start for item in items),
                                f"{label}: start levels {sorted(starts)}")
            for item in nodes + leaves:
                key = ("node", item["stride"], item["ltoh"], item["htol"], item["packing"], item["skip"]) \
                    if item["kind"] == "node" else ("leaf", item["words"], item["entries"], item["width"])
                self.seen[key] = self.seen.get(key, 0) + 1
        return found

    def summary(self):
        nodes = {key for key in self.seen if key[0] == "node"}
        leaves = {key for key in self.seen if key[0] == "leaf"}
        return (f"{self.loads} loads; node shapes (stride, nL, nH, packing, skip): {len(nodes)}, strides "
                f"{sorted({key[1] for key in nodes})}, packings {sorted({key[4] for key in nodes})}; leaf shapes "
                f"(words, entries, width): {len(leaves)}, widest suffix {max((key[3] for key in leaves), default=0)}")


def describe(forces):
    return "; ".join(f"{family}/{engine}: {force.describe()}" for (family, engine), force in sorted(forces.items()))


def around(item, rng):
    """Keys inside a prefix, at both of its ends, just outside both ends and in its sibling."""
    width = FAMILY_WIDTH[item.family]
    host = width - item.length
    last = item.prefix | ((1 << host) - 1)
    addresses = [item.prefix, last, item.prefix | (rng.getrandbits(host) if host else 0)]
    if item.prefix:
        addresses.append(item.prefix - 1)
    if last + 1 < 1 << width:
        addresses.append(last + 1)
    if item.length:
        addresses.append(item.prefix ^ (1 << host))
    return [(item.vrf, item.family, address) for address in addresses]


def extra_routes(rng, vrfs, widths):
    """A /0, short prefixes over the first VRF's bins and a VRF with a default only, for every result source."""
    routes = [make_route(vrfs[0], IPV6, 0, 0, rng.randrange(1 << 20)),
              make_route(vrfs[2], IPV4, 0, 0, rng.randrange(1 << 20))]
    for family in (IPV4, IPV6):
        family_width = FAMILY_WIDTH[family]
        for vrf in vrfs[:2]:
            for _ in range(2):
                if widths[family] < 2:
                    break
                length = rng.randint(1, widths[family] - 1)
                prefix = rng.getrandbits(length) << (family_width - length)
                routes.append(make_route(vrf, family, prefix, length, rng.randrange(1 << 20)))
    return routes


def groups_for(rng, widths, active=None):
    groups = {}
    for family in (IPV4, IPV6):
        count = active[family] if active else rng.randint(1, 4)
        groups[family] = random_groups(rng, widths[family], FAMILY_WIDTH[family], count)
    return groups


async def run_loads(top, plans, bins=3, entries=(1, 12)):
    shapes = Shapes(top)
    await shapes.start()
    for plan in plans:
        widths, groups, forces = plan[:3]
        sizes = plan[3] if len(plan) > 3 else {}
        routes, fib = shapes.build(widths, groups, forces, bins, entries, sizes)
        top.log.info(f"load {shapes.loads + 1}: {fib.shape.describe()}; forced {describe(forces) or 'nothing'}; "
                     f"{len(routes)} routes, {len(fib.bins)} bins, {len(fib.words)} words")
        shapes.check_shapes(fib, forces)
        await shapes.load(routes, fib)
        await shapes.look_up(routes, fib)
    await top.report_errors()
    top.bench.notes.append(f"{top.name}: {shapes.summary()}")
    return shapes


@cocotb.test()
async def bin_widths(dut):
    """Every bin width from 8 to 24 in each family, with one to four groups of random length ranges."""
    top = Top(dut, "bin_widths", 51)
    rng = top.rng
    plans = []
    for step, width4 in enumerate(range(8, 25)):
        widths = {IPV4: width4, IPV6: 24 - step}
        plans.append((widths, groups_for(rng, widths), {}))
    await run_loads(top, plans, bins=2, entries=(1, 10))
    top.finish()


def node_loads(rng):
    """Forced node shapes, eight to a load: every stride, SNM counts 0 to 5 on each side, every packing. Strides
    of 8 and more go to IPv4, where short suffixes let their many children fit packed slots."""
    ipv4 = [Force(stride=7, snm=(4, 5), leaf_entries=1), Force(stride=8, snm=(5, 4), leaf_entries=1),
            Force(stride=9, snm=(5, 5), packing=2, leaf_entries=1), Force(stride=10, packing=4, leaf_entries=1),
            Force(stride=3, packing=1, leaf_entries=1), Force(stride=3, packing=2, leaf_entries=1),
            Force(stride=2, packing=4, leaf_entries=1), Force(stride=10, snm=(5, 5), packing=4, leaf_entries=1)]
    ipv6 = [Force(stride=1, leaf_entries=2), Force(stride=2, leaf_entries=2), Force(stride=3, leaf_entries=2),
            Force(stride=4, snm=(2, 2), leaf_entries=2), Force(stride=5, snm=(3, 1), leaf_entries=2),
            Force(stride=6, snm=(1, 3), leaf_entries=2), Force(stride=5, snm=(5, 0), leaf_entries=2),
            Force(stride=6, snm=(0, 5), leaf_entries=2)]
    loads = []
    for first in (0, 4):
        widths = {IPV4: 16, IPV6: rng.choice((20, 23))}
        groups = {IPV4: [(16, 26), (27, 29), (30, 31), (32, 32)],
                  IPV6: [(widths[IPV6], 40), (41, 48), (49, 64), (65, 128)]}
        forces = {}
        for engine in range(4):
            forces[(IPV4, engine)] = ipv4[first + engine]
            forces[(IPV6, engine)] = ipv6[first + engine]
        loads.append((widths, groups, forces))
    return loads


@cocotb.test()
async def node_shapes(dut):
    """Nodes of every stride, SNM counts 0 to 5 on each side and child packing 1, 2 and 4."""
    top = Top(dut, "node_shapes", 52)
    await run_loads(top, node_loads(top.rng), bins=3, entries=(3, 12))
    top.finish()


@cocotb.test()
async def leaf_shapes(dut):
    """Leaves of 1 to 12 prefixes over 1 to 4 words, suffix widths up to 127, roots at every start level."""
    top = Top(dut, "leaf_shapes", 53)
    sizes = [(count, words) for count in range(1, 13) for words in range(1, 5) if words <= count]
    plans = []
    slots = [(IPV6, 0), (IPV6, 1), (IPV6, 2), (IPV4, 0), (IPV4, 1), (IPV4, 2), (IPV4, 3)]
    for load, first in enumerate(range(0, len(sizes), len(slots))):
        widths = {IPV4: 16, IPV6: 8}
        groups = {IPV4: [(16, 20), (21, 24), (25, 28), (29, 32)],
                  IPV6: [(8, 32), (33, 64), (65, 119), (120, 128)]}
        forces = {(IPV6, 3): Force(leaf_offset=1, packing=1, start=load % LEVELS)}
        entries = {(IPV6, 3): (1, 4)}
        for number, (count, words) in enumerate(sizes[first:first + len(slots)]):
            slot = slots[number]
            forces[slot] = Force(leaf_entries=count, word_entries=-(-count // words), packing=1,
                                 start=(first + number) % LEVELS)
            entries[slot] = (count, count)
        plans.append((widths, groups, forces, entries))
    await run_loads(top, plans, bins=3)
    top.finish()


def bin_keys(fib, item, rng, count):
    width = FAMILY_WIDTH[item.family]
    host = width - fib.shape.width[item.family]
    return [(item.vrf, item.family, (item.bits << host) | rng.getrandbits(host)) for _ in range(count)]


@cocotb.test()
async def poison_causes(dut):
    """Each poison cause on its own bin: uncorrectable record, root node word and continuation word, a map fault
    and a word of a reserved type. Every key of such a bin must come back poisoned."""
    top = Top(dut, "poison_causes", 54)
    bench = top.bench
    rng = top.rng
    shapes = Shapes(top)
    await shapes.start()
    widths = {IPV4: 16, IPV6: 23}
    groups = {IPV4: [(16, 32), None, None, None], IPV6: [(23, 40), (41, 64), (65, 128), None]}
    forces = {(IPV6, 0): Force(stride=4, leaf_entries=2), (IPV6, 1): Force(word_entries=1, leaf_entries=4, packing=1)}
    routes, fib = shapes.build(widths, groups, forces, bins=12, entries=(3, 4))
    await shapes.load(routes, fib)
    await shapes.look_up(routes, fib)

    bins = sorted(fib.bins.values(), key=lambda item: item.slot)
    rng.shuffle(bins)
    used = set()

    def pick(engine, wanted):
        for item in bins:
            root = item.roots[engine]
            if item.slot not in used and root is not None and root[2] == 1 and wanted(item, root):
                used.add(item.slot)
                return item, root
        bench.fail(f"no bin of the table has the root that engine {engine} needs")

    def is_node(item, root):
        return root[0] == image.ROOT_NODE

    node_bin, node_root = pick(0, is_node)
    chain_bin, chain_root = pick(1, lambda item, root: root[0] == image.ROOT_LEAF and item.trees[1].chain)
    map_bin, map_root = pick(0, is_node)
    format_bin, format_root = pick(2, lambda item, root: True)
    record_bin = next(item for item in bins if item.slot not in used)

    cover = top.scoreboard.cover
    backdoor = Backdoor(dut, top.log)
    await bench.writable()
    level, pointer = node_root[1], node_root[4]
    tile, word = image.pointer_fields(pointer)
    backdoor.flip_word(level, tile, word, fib.words[(level, pointer)], [(1, 5), (1, 40)])
    cover.damage_word(level, tile, word)
    level, pointer = chain_root[1] + 1, chain_bin.trees[1].chain[0]
    tile, word = image.pointer_fields(pointer)
    backdoor.flip_word(level, tile, word, fib.words[(level, pointer)], [(3, 63), (3, 64)])
    cover.damage_word(level, tile, word)
    backdoor.flip_record(fib.record_image(record_bin), [(0, 7), (0, 9)])
    cover.damage_record(record_bin.slot)

    # the map fault and the reserved word arrive as commands, which the cover's shadow image replays
    level, pointer = map_root[1], map_root[4]
    tile, _ = image.pointer_fields(pointer)
    commands = [cmd.reassign(level, tile, (fib.memory.engine[level][tile] + 1) % 4, note="map fault")]
    level, pointer = format_root[1], format_root[4]
    tile, word = image.pointer_fields(pointer)
    commands += [cmd.node_write(targets, note="reserved word")
                 for targets in cmd.node_targets({(level, tile, word): 3 << 254}, commit=True)]
    batch = cmd.Batch(cookie=rng.getrandbits(64))
    batch.commands = commands + [cmd.fence(batch.cookie)]
    for command in batch.commands:
        command.version = top.versions.latest
    await top.ring.run_batches([batch])

    keys = []
    for item in (node_bin, chain_bin, map_bin, format_bin, record_bin):
        keys += bin_keys(fib, item, rng, 60)
    rng.shuffle(keys)
    top.keys.offer(top.lookups(keys, POISONED))
    await top.drain(limit=40 * len(keys) + 10_000)
    poisoned = await top.counter(defs.OM_CNT_POISONED)
    bench.check(poisoned == len(keys), f"{poisoned} lookups counted as poisoned, {len(keys)} sent to faulty bins")
    top.finish()
