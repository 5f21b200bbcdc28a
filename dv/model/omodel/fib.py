"""Forwarding state as the builder keeps it: bins, trees, placement, and the memory images derived from them."""

import bisect
from math import ceil

from . import image
from .hashing import Directory, HashError, hash_key
from .routes import KEY_BITS
from .shape import ENGINES, LEVELS, SPT_ENTRIES, SIM, choose_shape
from .trie import FREE, Builder, BuildError, Leaf, Node, tree_levels


class FitError(Exception):
    pass


class Bin:
    __slots__ = ("vrf", "family", "bits", "entries", "default", "trees", "starts", "roots", "slot")

    def __init__(self, vrf, family, bits):
        self.vrf = vrf
        self.family = family
        self.bits = bits
        self.entries = [[] for _ in range(ENGINES)]
        self.default = None
        self.trees = [None] * ENGINES
        self.starts = [0] * ENGINES
        self.roots = [None] * ENGINES  # (kind, level, packing, slot, pointer)
        self.slot = None

    @property
    def key(self):
        return hash_key(self.vrf, self.family, self.bits)


class PackedWord:
    """A word of packed root leaves: owner (bin, engine) or None per slot, and the slot images as written."""

    __slots__ = ("engine", "packing", "owners", "images", "held")

    def __init__(self, engine, packing):
        self.engine = engine
        self.packing = packing
        self.owners = [None] * packing
        self.images = [None] * packing
        self.held = [False] * packing


class Memory:
    """Tiles of every level, the tile map and word occupancy."""

    def __init__(self, geometry):
        self.geometry = geometry
        tiles = geometry.tiles
        self.engine = [[tile % ENGINES for tile in range(tiles)] for _ in range(LEVELS)]
        self.claimed = [[False] * tiles for _ in range(LEVELS)]
        self.used = [[bytearray(geometry.tile_words) for _ in range(tiles)] for _ in range(LEVELS)]
        self.claims = []  # (level, tile, previous engine) of every claim, for the planner

    def tiles_of(self, level, engine):
        return [tile for tile in range(self.geometry.tiles)
                if self.claimed[level][tile] and self.engine[level][tile] == engine]

    def claim(self, level, engine):
        """Give an unclaimed tile of a level to an engine; returns the tile or None."""
        for tile in range(self.geometry.tiles):
            if not self.claimed[level][tile]:
                self.claims.append((level, tile, self.engine[level][tile]))
                self.claimed[level][tile] = True
                self.engine[level][tile] = engine
                return tile
        return None

    def alloc(self, level, engine, size, grow=True):
        """Pointer of size contiguous free words in one tile of the engine, or None."""
        if size > self.geometry.tile_words:
            return None
        pattern = bytes(size)
        for tile in self.tiles_of(level, engine):
            position = self.used[level][tile].find(pattern)
            if position >= 0:
                self.used[level][tile][position:position + size] = b"\x01" * size
                return image.pointer(tile, position)
        if grow:
            tile = self.claim(level, engine)
            if tile is not None:
                self.used[level][tile][0:size] = b"\x01" * size
                return image.pointer(tile, 0)
        return None

    def unclaim(self, level, tile, engine):
        self.claimed[level][tile] = False
        self.engine[level][tile] = engine

    def free_words(self, level, engine):
        """Free words in the engine's tiles at a level plus the whole unclaimed tiles."""
        total = 0
        for tile in range(self.geometry.tiles):
            if not self.claimed[level][tile]:
                total += self.geometry.tile_words
            elif self.engine[level][tile] == engine:
                total += self.used[level][tile].count(0)
        return total

    def free(self, level, target, size):
        tile, word = image.pointer_fields(target)
        self.used[level][tile][word:word + size] = bytes(size)

    def words_used(self, level, engine=None):
        total = 0
        for tile in range(self.geometry.tiles):
            if self.claimed[level][tile] and (engine is None or self.engine[level][tile] == engine):
                total += self.geometry.tile_words - self.used[level][tile].count(0)
        return total

    def tiles_claimed(self, level, engine=None):
        return sum(1 for tile in range(self.geometry.tiles)
                   if self.claimed[level][tile] and (engine is None or self.engine[level][tile] == engine))


class Fib:
    """Everything the builder decides for one table: shape, bins, short prefixes, trees and their placement."""

    def __init__(self, routes, geometry=SIM, shape=None, seed=1, reserve=0.02, groups=ENGINES, placement="balanced",
                 force=None, ecmp=None):
        """placement "deep" starts every tree as deep as it fits, for tests of the last levels. force holds
        shape knobs (trie.Force) for every tree, or a dict of them by family or by (family, engine). ecmp, an
        ecmp.EcmpPlanner, holds the group and member tables that the initial load writes with the routes."""
        self.geometry = geometry
        self.ecmp = ecmp
        self.force = force
        self.placement = placement
        self.shape = shape if shape is not None else choose_shape(routes, geometry, groups=groups)
        self.seed = seed
        self.reserve = reserve
        self.routes = {}
        self.vrf_defaults = {}
        self.short = {}
        self.bins = {}
        self.spt = [None] * SPT_ENTRIES
        self.directory = Directory(geometry.record_bits, geometry.bucket_bits, seed)
        self.memory = Memory(geometry)
        self.packed = {}
        self.words = {}
        self.tree_builder = Builder(geometry.tile_words)
        self.forced_builders = {}
        self.packed_requests = {}
        for route in routes:
            self._add_route(route)
        self._build()

    # routes and bins

    def bin_bits(self, family, key_value):
        return key_value >> (KEY_BITS - self.shape.width[family])

    def _add_route(self, route):
        if route.ident in self.routes:
            raise ValueError(f"duplicate route {route}")
        self.routes[route.ident] = route
        width = self.shape.width[route.family]
        if route.length == 0:
            self.vrf_defaults[image.vrf_default_index(route.vrf, route.family)] = route.result
        elif route.length < width:
            table = self.short.setdefault((route.vrf, route.family), {})
            table.setdefault(route.length, {})[route.key_value() >> (KEY_BITS - route.length)] = route.result
        else:
            value = route.key_value()
            key = hash_key(route.vrf, route.family, self.bin_bits(route.family, value))
            item = self.bins.get(key)
            if item is None:
                item = self.bins[key] = Bin(route.vrf, route.family, self.bin_bits(route.family, value))
            engine = self.shape.group_of(route.family, route.length)
            item.entries[engine].append((value, route.length, route.result))

    def covering_short(self, vrf, family, bits):
        """Longest short prefix of a VRF and family covering a bin, as (length, result), or None."""
        table = self.short.get((vrf, family))
        if not table:
            return None
        width = self.shape.width[family]
        for length in sorted(table, reverse=True):
            result = table[length].get(bits >> (width - length))
            if result is not None:
                return length, result
        return None

    def _short_prefixes(self):
        """Fill the short-prefix table and add default-only records for the prefixes that do not fit it."""
        shorts = []
        present = {}
        for item in self.bins.values():
            present.setdefault((item.vrf, item.family), []).append(item.bits)
        for values in present.values():
            values.sort()
        for (vrf, family), table in self.short.items():
            width = self.shape.width[family]
            bins = present.get((vrf, family), [])
            for length, prefixes in table.items():
                for bits, result in prefixes.items():
                    low = bits << (width - length)
                    span = 1 << (width - length)
                    inside = bisect.bisect_left(bins, low + span) - bisect.bisect_left(bins, low)
                    shorts.append((span - inside, vrf, family, length, bits, result))
        shorts.sort(key=lambda item: (-item[0], item[1:]))
        for index, (_, vrf, family, length, bits, result) in enumerate(shorts[:SPT_ENTRIES]):
            self.spt[index] = (vrf, family, length, bits, result)
        for _, vrf, family, length, bits, _ in shorts[SPT_ENTRIES:]:
            width = self.shape.width[family]
            for low in range(bits << (width - length), (bits + 1) << (width - length)):
                key = hash_key(vrf, family, low)
                if key not in self.bins:
                    self.bins[key] = Bin(vrf, family, low)
        for item in self.bins.values():
            item.default = self.covering_short(item.vrf, item.family, item.bits)

    # build

    def _build(self):
        self._short_prefixes()
        if len(self.bins) > self.geometry.records:
            raise FitError(f"{len(self.bins)} bins need more than {self.geometry.records} records")
        try:
            self.directory.place_all(sorted(self.bins))
        except HashError as error:
            raise FitError(str(error))
        for key, item in self.bins.items():
            item.slot = self.directory.slot[key]
        for item in self.bins.values():
            width = self.shape.width[item.family]
            for engine in range(ENGINES):
                if item.entries[engine]:
                    try:
                        builder = self.builder_for(item.family, engine)
                        item.trees[engine] = builder.build(item.entries[engine], width, width, LEVELS)
                    except BuildError as error:
                        raise FitError(f"bin {item.vrf}/{item.family}/{item.bits:x} engine {engine}: {error}")
        self._assign_levels()
        self._allocate()
        self._encode()

    def force_for(self, family, engine):
        force = self.force
        if isinstance(force, dict):
            force = force.get((family, engine), force.get(family))
        return force or FREE

    def builder_for(self, family, engine):
        force = self.force_for(family, engine)
        if force == FREE:
            return self.tree_builder
        builder = self.forced_builders.get(force)
        if builder is None:
            builder = self.forced_builders[force] = Builder(self.geometry.tile_words, force)
        return builder

    def _assign_levels(self):
        """Start level of every tree, balancing each engine's words over the levels.

        Each engine first gets a tile budget per level (its words over eight levels, rounded to tiles and
        spread so that no level runs out of tiles); trees then go, deepest and largest first, where the
        fullest level they touch stays emptiest.
        """
        tile_words = self.geometry.tile_words
        profiles = {}
        totals = [0.0] * ENGINES
        for key, item in self.bins.items():
            for engine, tree in enumerate(item.trees):
                if tree is not None:
                    profile = tree_levels(tree)
                    profiles[(key, engine)] = profile
                    totals[engine] += sum(profile)
        budget = [[0] * LEVELS for _ in range(ENGINES)]
        level_tiles = [0] * LEVELS
        for engine in sorted(range(ENGINES), key=lambda item: -totals[item]):
            needed = ceil(totals[engine] * (1 + self.reserve) / tile_words) if totals[engine] else 0
            for _ in range(needed):
                level = min(range(LEVELS), key=lambda item: (budget[engine][item], level_tiles[item]))
                budget[engine][level] += 1
                level_tiles[level] += 1
        load = [[0.0] * LEVELS for _ in range(ENGINES)]
        order = sorted(profiles, key=lambda item: (-len(profiles[item]), -sum(profiles[item]), item))
        for key, engine in order:
            profile = profiles[(key, engine)]
            best = None
            forced = self.force_for(self.bins[key].family, engine).start
            if self.placement == "deep":
                best = (0.0, LEVELS - len(profile))
            elif forced is not None:
                best = (0.0, min(forced, LEVELS - len(profile)))
            for start in range(LEVELS - len(profile) + 1 if best is None else 0):
                score = 0.0
                for step, amount in enumerate(profile):
                    capacity = max(budget[engine][start + step], 0.5) * tile_words
                    score = max(score, (load[engine][start + step] + amount) / capacity)
                if best is None or score < best[0]:
                    best = (score, start)
            start = best[1]
            for step, amount in enumerate(profile):
                load[engine][start + step] += amount
            self.bins[key].starts[engine] = start
        self.level_load = load

    def _allocate(self):
        """Pointers for every root, child block and continuation word, largest requests first."""
        requests = []
        for key, item in self.bins.items():
            for engine, tree in enumerate(item.trees):
                if tree is not None:
                    self._requests(tree, item, engine, item.starts[engine], requests)
        requests.sort(key=lambda request: -request[2])
        for level, engine, size, apply in requests:
            target = self.memory.alloc(level, engine, size)
            if target is None:
                raise FitError(f"level {level} has no room for {size} words of engine {engine}")
            apply(target)
        for (level, engine, packing), slots in self.packed_requests.items():
            for first in range(0, len(slots), packing):
                target = self.memory.alloc(level, engine, 1)
                if target is None:
                    raise FitError(f"level {level} has no room for packed roots of engine {engine}")
                group = slots[first:first + packing]
                word = PackedWord(engine, packing)
                self.packed[(level, target)] = word
                for slot, (item, engine_of) in enumerate(group):
                    word.owners[slot] = (item, engine_of)
                    item.roots[engine_of] = (image.ROOT_LEAF, level, packing, slot, target)
        self.packed_requests = {}

    def _requests(self, tree, item, engine, start, requests):
        if isinstance(tree, Leaf) and tree.slot_packing() > 1:
            packing = tree.slot_packing()
            self.packed_requests.setdefault((start, engine, packing), []).append((item, engine))
            return

        def set_root(target):
            kind = image.ROOT_NODE if isinstance(tree, Node) else image.ROOT_LEAF
            item.roots[engine] = (kind, start, 1, 0, target)

        requests.append((start, engine, 1, set_root))
        self._subtree_requests(tree, engine, start, requests)

    def _subtree_requests(self, tree, engine, level, requests):
        if isinstance(tree, Leaf):
            if len(tree.words) > 1:
                tree.chain = [None] * (len(tree.words) - 1)
                for step in range(1, len(tree.words)):
                    def set_chain(target, leaf=tree, index=step - 1):
                        leaf.chain[index] = target
                    requests.append((level + step, engine, 1, set_chain))
            return

        def set_base(target, node=tree):
            node.base = target

        requests.append((level + 1, engine, tree.child_words(), set_base))
        if tree.packing == 1:
            for child in tree.children:
                self._subtree_requests(child, engine, level + 1, requests)

    # images

    def _encode(self):
        self.words = {}
        for item in self.bins.values():
            for engine, tree in enumerate(item.trees):
                root = item.roots[engine]
                if tree is None or root[2] > 1:
                    continue
                self._encode_word(tree, root[1], root[4], self.words)
        for (level, target), word in self.packed.items():
            for slot, owner in enumerate(word.owners):
                if owner is not None:
                    item, engine = owner
                    tree = item.trees[engine]
                    word.images[slot] = image.packed_slot(tree.entries, tree.offset, tree.width, word.packing)
            self.words[(level, target)] = image.packed_word(word.images, word.packing)

    def _encode_word(self, tree, level, target, out):
        if isinstance(tree, Node):
            out[(level, target)] = image.node_word(tree.stride, tree.offset, tree.ltoh, tree.htol,
                                                          tree.packing, tree.base)
            tile, word = image.pointer_fields(tree.base)
            if tree.packing > 1:
                for first in range(0, len(tree.children), tree.packing):
                    group = tree.children[first:first + tree.packing]
                    slots = [image.packed_slot(child.entries, child.offset, child.width, tree.packing)
                             for child in group]
                    out[(level + 1, image.pointer(tile, word + first // tree.packing))] = \
                        image.packed_word(slots, tree.packing)
            else:
                for index, child in enumerate(tree.children):
                    self._encode_word(child, level + 1, image.pointer(tile, word + index), out)
            return
        entries = tree.entries
        position = 0
        for step, count in enumerate(tree.words):
            chunk = entries[position:position + count]
            position += count
            following = tree.chain[step] if step < len(tree.words) - 1 else None
            if step == 0:
                out[(level, target)] = image.leaf_first_word(chunk, tree.offset, tree.width, following)
            else:
                out[(level + step, tree.chain[step - 1])] = \
                    image.leaf_continuation_word(chunk, tree.offset, tree.width, following)

    def record_image(self, item):
        roots = []
        for engine in range(ENGINES):
            root = item.roots[engine]
            if root is None:
                roots.append(0)
            else:
                kind, level, packing, slot, target = root
                roots.append(image.root_descriptor(kind, level, packing, slot, target))
        return image.bin_record(item.vrf, item.family, item.bits, item.default, roots)

    def records(self):
        return {item.slot: self.record_image(item) for item in self.bins.values()}

    def displacements(self):
        return {bucket: pair for bucket, pair in self.directory.displacement.items() if pair != (0, 0)}

    def short_entries(self):
        entries = {}
        for index, entry in enumerate(self.spt):
            if entry is not None:
                vrf, family, length, bits, result = entry
                entries[index] = image.short_entry(vrf, family, length, bits << (KEY_BITS - length), result)
        return entries

    def vrf_default_entries(self):
        return {index: image.vrf_default_entry(result) for index, result in self.vrf_defaults.items()}

    def tile_map(self):
        return [list(row) for row in self.memory.engine]

    def image(self):
        from .walker import Image

        geometry = self.geometry
        result = Image(geometry.tile_bits, geometry.word_bits, geometry.record_bits, geometry.bucket_bits,
                       dict(self.shape.width), self.tile_map())
        for (level, target), word in self.words.items():
            tile, offset = image.pointer_fields(target)
            result.words[(level, tile, offset)] = word
        result.records = self.records()
        result.displacement = {bucket: image.displacement_entry(*pair)
                               for bucket, pair in self.displacements().items()}
        result.short = self.short_entries()
        result.vrf_defaults = self.vrf_default_entries()
        return result
