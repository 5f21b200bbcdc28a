"""Command streams: the initial load and hitless route updates.

Every route change becomes one route-set version. Its new words are written posted into free words, and one commit
links them in: the bin record, or an in-place rewrite of a packed root word whose other slots stay as they are.
Each batch ends in a fence. A word that a batch unlinks is freed at the batch's fence only if no record reaches it
in the image at that fence; one that a later commit of the batch linked again stays in use. What a fence frees is
reused only in the batches after it, and with a lag of n only from the (n + 1)-th batch after it, so that batch is
posted after the completion of that fence. Record slots vacated by a flip are written invalid at the start of that
batch, before they are reused.
"""

from . import commands as cmd
from . import image
from .reach import Reach
from .fib import Bin, FitError, PackedWord
from .hashing import hash_key
from .routes import KEY_BITS
from .shape import LEVELS
from .trie import BuildError, Leaf, Node, tree_levels


def initial_load(fib, beats_max=64, cookie=1):
    """One batch that loads the whole image into a cleared block."""
    batch = cmd.Batch(cookie=cookie)
    out = batch.commands
    for level in range(LEVELS):
        for tile in range(fib.geometry.tiles):
            if fib.memory.claimed[level][tile] and fib.memory.engine[level][tile] != tile % 4:
                out.append(cmd.reassign(level, tile, fib.memory.engine[level][tile], note="tile map"))
    words = {}
    for (level, target), data in fib.words.items():
        tile, word = image.pointer_fields(target)
        words[(level, tile, word)] = data
    for targets in cmd.node_targets(words, beats_max=beats_max):
        out.append(cmd.node_write(targets, note="node words"))
    for slot, record in sorted(fib.records().items()):
        out.append(cmd.record_write(slot, record, note="bin record"))
    entries = sorted((bucket, d0, d1) for bucket, (d0, d1) in fib.displacements().items())
    for first in range(0, len(entries), cmd.FLIP_ENTRIES_MAX):
        out.append(cmd.flip(entries[first:first + cmd.FLIP_ENTRIES_MAX], note="displacement"))
    for index, entry in sorted(fib.short_entries().items()):
        out.append(cmd.entry_write(cmd.TABLE_SPT, index, entry, note="short prefix"))
    for index, entry in sorted(fib.vrf_default_entries().items()):
        out.append(cmd.entry_write(cmd.TABLE_VRF_DEFAULT, index, entry, note="VRF default"))
    if fib.ecmp is not None:
        out.extend(fib.ecmp.load_commands())
    out.append(cmd.fence(cookie, note="load done"))
    return [batch]


class Patch:
    """A tree change: the merged subtree, the word committed in place (a node or leaf written whole, or the
    packed word of a packed_parent), subtrees whose lower words are new, reused subtrees and words to free."""

    __slots__ = ("tree", "word", "level", "target", "fresh", "reused", "frees", "packed_parent", "edits")

    def __init__(self, tree, word, level, target, fresh, reused, frees, packed_parent=None):
        self.edits = []  # (node, child index, new child), applied once the new words have places
        self.tree = tree
        self.word = word
        self.level = level
        self.target = target
        self.fresh = fresh
        self.reused = reused
        self.frees = frees
        self.packed_parent = packed_parent


def _header(node):
    return (node.offset, node.stride, tuple(node.ltoh), tuple(node.htol), node.packing, len(node.children))


def _signature(tree, cache):
    key = id(tree)
    value = cache.get(key)
    if value is None:
        if isinstance(tree, Leaf):
            value = ("leaf", tree.offset, tree.width, tuple(tree.entries), tuple(tree.words))
        else:
            value = ("node",) + _header(tree) + tuple(_signature(child, cache) for child in tree.children)
        cache[key] = value
    return value


class Planner:
    def __init__(self, fib, beats_max=64, cookie=2, lag=0):
        self.fib = fib
        self.lag = lag
        self.reach = Reach(fib.words, fib.records())
        self.held = set()  # unlinked words still reachable at the last fence
        self.kept = []  # (fence number, words) held back by the reuse rule
        self.released = []  # words freed at each fence
        self.pending = []
        self.beats_max = beats_max
        self.cookie = cookie
        self.batches = []
        self.version = 0
        self.batch = cmd.Batch(cookie=cookie)
        self.freed_words = []
        self.freed_packed = []
        self.freed_slots = []
        self.vacated_slots = []
        self.spt_index = {}
        for index, entry in enumerate(fib.spt):
            if entry is not None:
                vrf, family, length, bits, _ = entry
                self.spt_index[(vrf, family, length, bits)] = index

    # stream

    def emit(self, command):
        self.reach.apply(command)
        command.version = self.version
        self.batch.last_version = self.version
        self.batch.commands.append(command)

    def apply(self, updates, lpm=None, fence_every=1):
        """Plan (add, route) changes; lpm, when given, gets one version per change."""
        if lpm is not None and not self.batch.commands:
            self.version = lpm.latest
            self.batch.base_version = self.batch.last_version = lpm.latest
        for count, (add, route) in enumerate(updates, 1):
            self.version = lpm.commit([(add, route)]) if lpm is not None else self.version + 1
            self.change(add, route)
            if count % fence_every == 0:
                self.close()
        self.close()
        return self.batches

    def unlink(self, level, target, size=1):
        """Words that a hand-made commit of the current batch unlinks."""
        self.freed_words.append((level, target, size))

    def close(self):
        """End the batch with a fence; what it freed becomes usable lag batches later."""
        if not self.batch.commands:
            return
        self.emit(cmd.fence(self.cookie, note="batch end"))
        self.batches.append(self.batch)
        self.cookie += 1
        self.batch = cmd.Batch(cookie=self.cookie, base_version=self.version, last_version=self.version)

        # reuse rule
        candidates = set(self.held)
        for level, target, size in self.freed_words:
            tile, word = image.pointer_fields(target)
            candidates.update((level, image.pointer(tile, word + index)) for index in range(size))
        self.freed_words = []
        reachable = self.reach.reachable()
        self.held = candidates & reachable
        free = sorted(candidates - reachable)
        if self.held:
            self.kept.append((len(self.batches) - 1, sorted(self.held)))
        self.released.append(free)
        self.pending.append((free, self.freed_packed, self.freed_slots, self.vacated_slots))
        self.freed_packed = []
        self.freed_slots = []
        self.vacated_slots = []
        while len(self.pending) > self.lag:
            self._release(*self.pending.pop(0))

    def settle(self):
        """Free what every closed batch freed, once the last fence has completed."""
        while self.pending:
            self._release(*self.pending.pop(0))

    def _release(self, words, packed, slots, vacated):
        fib = self.fib
        for level, target in words:
            fib.memory.free(level, target, 1)
            fib.words.pop((level, target), None)
        for word, slot in packed:
            word.held[slot] = False
        fib.directory.release(slots)
        for slot in vacated:
            self.emit(cmd.record_write(slot, 0, note="vacated slot"))
        fib.directory.release(vacated)

    # route changes

    def change(self, add, route):
        fib = self.fib
        ident = route.ident
        if add:
            fib.routes[ident] = route
        elif ident in fib.routes:
            del fib.routes[ident]
        else:
            raise KeyError(f"delete of an absent route {route}")
        width = fib.shape.width[route.family]
        if route.length == 0:
            self._vrf_default(add, route)
        elif route.length < width:
            self._short(add, route)
        else:
            self._long(add, route)

    def _vrf_default(self, add, route):
        index = image.vrf_default_index(route.vrf, route.family)
        if add:
            self.fib.vrf_defaults[index] = route.result
            entry = image.vrf_default_entry(route.result)
        else:
            self.fib.vrf_defaults.pop(index, None)
            entry = 0
        self.emit(cmd.entry_write(cmd.TABLE_VRF_DEFAULT, index, entry, note="VRF default"))

    def _long(self, add, route):
        fib = self.fib
        value = route.key_value()
        bits = fib.bin_bits(route.family, value)
        key = hash_key(route.vrf, route.family, bits)
        engine = fib.shape.group_of(route.family, route.length)
        item = fib.bins.get(key)
        created = item is None
        if created:
            item = Bin(route.vrf, route.family, bits)
            item.default = fib.covering_short(route.vrf, route.family, bits)
        entries = item.entries[engine]
        entries[:] = [entry for entry in entries if not (entry[0] == value and entry[1] == route.length)]
        if add:
            entries.append((value, route.length, route.result))
        in_place = not created and self._patch_tree(item, engine)
        if not in_place:
            self._replace_tree(item, engine)
        if created:
            fib.bins[key] = item
            self._insert_bin(item)
        elif not any(item.entries) and not self._needed(item):
            self._remove_bin(item)
        elif not in_place:
            self._write_record(item)

    def _short(self, add, route):
        fib = self.fib
        width = fib.shape.width[route.family]
        length = route.length
        bits = route.key_value() >> (KEY_BITS - length)
        table = fib.short.setdefault((route.vrf, route.family), {})
        if add:
            table.setdefault(length, {})[bits] = route.result
        else:
            del table[length][bits]
            if not table[length]:
                del table[length]
        ident = (route.vrf, route.family, length, bits)
        index = self.spt_index.get(ident)
        low = bits << (width - length)
        high = (bits + 1) << (width - length)
        if add and index is None:
            index = next((number for number, entry in enumerate(fib.spt) if entry is None), None)
            if index is not None:
                self.spt_index[ident] = index
        if index is not None:
            if add:
                fib.spt[index] = (route.vrf, route.family, length, bits, route.result)
                entry = image.short_entry(route.vrf, route.family, length, bits << (KEY_BITS - length),
                                          route.result)
            else:
                fib.spt[index] = None
                del self.spt_index[ident]
                entry = 0
            self.emit(cmd.entry_write(cmd.TABLE_SPT, index, entry, note="short prefix"))
        elif add:
            # the short-prefix table is full: the prefix lives in records of its own bins
            for low_bits in range(low, high):
                key = hash_key(route.vrf, route.family, low_bits)
                if key not in fib.bins:
                    item = Bin(route.vrf, route.family, low_bits)
                    item.default = fib.covering_short(route.vrf, route.family, low_bits)
                    fib.bins[key] = item
                    self._insert_bin(item)
        for item in self._bins_in(route.vrf, route.family, low, high):
            default = fib.covering_short(item.vrf, item.family, item.bits)
            if not any(item.entries) and not self._needed(item):
                self._remove_bin(item)
            elif default != item.default:
                item.default = default
                self._write_record(item)

    def _bins_in(self, vrf, family, low, high):
        fib = self.fib
        if high - low <= 4096:
            found = (fib.bins.get(hash_key(vrf, family, bits)) for bits in range(low, high))
            return [item for item in found if item is not None]
        return [item for item in list(fib.bins.values())
                if item.vrf == vrf and item.family == family and low <= item.bits < high]

    def _needed(self, item):
        """A bin without long prefixes stays while a short prefix outside the short-prefix table covers it."""
        table = self.fib.short.get((item.vrf, item.family), {})
        width = self.fib.shape.width[item.family]
        for length, prefixes in table.items():
            bits = item.bits >> (width - length)
            if bits in prefixes and (item.vrf, item.family, length, bits) not in self.spt_index:
                return True
        return False

    # records

    def _write_record(self, item):
        self.emit(cmd.record_write(item.slot, self.fib.record_image(item), note="bin record"))

    def _insert_bin(self, item):
        placed = self.fib.directory.insert(item.key)
        if placed[0] == "slot":
            item.slot = placed[1]
            self._write_record(item)
            return
        _, bucket, (d0, d1), moves = placed
        for key, old_slot, new_slot in moves:
            moved = self.fib.bins[key]
            moved.slot = new_slot
            self._write_record(moved)
            if old_slot is not None:
                self.vacated_slots.append(old_slot)
        self.emit(cmd.flip([(bucket, d0, d1)], note="displacement"))

    def _remove_bin(self, item):
        slot = self.fib.directory.remove(item.key)
        del self.fib.bins[item.key]
        self.emit(cmd.record_write(slot, 0, note="bin removed"))
        self.freed_slots.append(slot)

    # trees

    def _replace_tree(self, item, engine):
        fib = self.fib
        old_tree = item.trees[engine]
        old_root = item.roots[engine]
        width = fib.shape.width[item.family]
        tree = None
        if item.entries[engine]:
            try:
                tree = fib.tree_builder.build(item.entries[engine], width, width, LEVELS)
            except BuildError as error:
                raise FitError(f"bin {item.vrf}/{item.family}/{item.bits:x} engine {engine}: {error}")
        item.trees[engine] = tree
        item.roots[engine] = None
        if tree is not None:
            self._place(item, engine, tree)
        if old_tree is not None:
            self._free_tree(old_tree, old_root)

    def _patch_tree(self, item, engine):
        """Change a tree by writing its changed part into free words and rewriting its topmost changed word in
        place. Returns False when the tree must be replaced through its bin record instead."""
        fib = self.fib
        old_tree = item.trees[engine]
        root = item.roots[engine]
        if old_tree is None or not item.entries[engine] or root[2] > 1:
            return False
        width = fib.shape.width[item.family]
        try:
            tree = fib.tree_builder.build(item.entries[engine], width, width, LEVELS)
        except BuildError:
            return False
        if isinstance(tree, Leaf) != isinstance(old_tree, Leaf):
            return False
        if isinstance(tree, Leaf) and tree.slot_packing() > 1:
            return False
        start = root[1]
        if start + len(tree_levels(tree)) > LEVELS:
            return False
        plan = self._diff(old_tree, tree, start, root[4], {})
        if plan is None:
            return True

        requests = []
        for subtree, level in plan.fresh:
            self._fresh_requests(subtree, engine, level, requests, plan.reused)
        requests.sort(key=lambda request: -request[2])
        fib.memory.claims = []
        taken = []
        for level, engine_of, size, apply in requests:
            target = fib.memory.alloc(level, engine_of, size)
            if target is None:
                for level_taken, target_taken, size_taken in taken:
                    fib.memory.free(level_taken, target_taken, size_taken)
                for claim_level, tile, previous in reversed(fib.memory.claims):
                    fib.memory.unclaim(claim_level, tile, previous)
                fib.memory.claims = []
                return False
            taken.append((level, target, size))
            apply(target)
        for claim_level, tile, previous in fib.memory.claims:
            if previous != engine:
                self.emit(cmd.reassign(claim_level, tile, engine, note="tile claimed"))
        fib.memory.claims = []
        for node, index, child in plan.edits:
            node.children[index] = child

        out = {}
        if plan.packed_parent is not None:
            parent = plan.packed_parent
            tile, word = image.pointer_fields(parent.base)
            first = (image.pointer_fields(plan.target)[1] - word) * parent.packing
            slots = [image.packed_slot(child.entries, child.offset, child.width, parent.packing)
                     for child in parent.children[first:first + parent.packing]]
            out[(plan.level, plan.target)] = image.packed_word(slots, parent.packing)
        else:
            self._encode_fresh(plan.word, plan.level, plan.target, out, plan.reused)
        commit_word = out.pop((plan.level, plan.target))
        posted = {}
        for (level, target), data in out.items():
            tile, word = image.pointer_fields(target)
            posted[(level, tile, word)] = data
        fib.words.update(out)
        fib.words[(plan.level, plan.target)] = commit_word
        for targets in cmd.node_targets(posted, beats_max=self.beats_max):
            self.emit(cmd.node_write(targets, note="changed part"))
        tile, word = image.pointer_fields(plan.target)
        self.emit(cmd.node_write([(plan.level, tile, word, [commit_word], True)], note="commit in place"))
        self.freed_words.extend(plan.frees)
        item.trees[engine] = plan.tree
        return True

    def _diff(self, old, new, level, target, signatures):
        """Plan for turning the subtree whose word is at (level, target) from old into new, or None when nothing
        changes. The merged subtree keeps the old objects, and so the old words, of every unchanged part."""
        if _signature(old, signatures) == _signature(new, signatures):
            return None
        if isinstance(old, Node) and isinstance(new, Node) and _header(old) == _header(new):
            changed = [index for index, (a, b) in enumerate(zip(old.children, new.children))
                       if _signature(a, signatures) != _signature(b, signatures)]
            tile, word = image.pointer_fields(old.base)
            if old.packing == 1 and len(changed) == 1:
                index = changed[0]
                plan = self._diff(old.children[index], new.children[index], level + 1,
                                  image.pointer(tile, word + index), signatures)
                plan.edits.append((old, index, plan.tree))
                plan.tree = old
                return plan
            if old.packing > 1 and len({index // old.packing for index in changed}) == 1:
                group = changed[0] // old.packing
                plan = Patch(old, None, level + 1, image.pointer(tile, word + group), [], set(), [], old)
                plan.edits = [(old, index, new.children[index]) for index in changed]
                return plan
            reused = set()
            for index in range(len(new.children)):
                if index not in changed:
                    new.children[index] = old.children[index]
                    reused.add(id(old.children[index]))
            frees = [(level + 1, old.base, old.child_words())]
            if old.packing == 1:
                for index in changed:
                    self._free_below(old.children[index], level + 1, frees)
            return Patch(new, new, level, target, [(new, level)], reused, frees)
        frees = []
        self._free_below(old, level, frees)
        return Patch(new, new, level, target, [(new, level)], set(), frees)

    def _fresh_requests(self, tree, engine, level, requests, reused):
        """Placement requests for the words below the word of tree, skipping reused subtrees."""
        fib = self.fib
        if isinstance(tree, Leaf):
            fib._subtree_requests(tree, engine, level, requests)
            return

        def set_base(target, node=tree):
            node.base = target

        requests.append((level + 1, engine, tree.child_words(), set_base))
        if tree.packing == 1:
            for child in tree.children:
                if id(child) not in reused:
                    self._fresh_requests(child, engine, level + 1, requests, reused)

    def _encode_fresh(self, tree, level, target, out, reused):
        """Encode the word of tree and every word below it that does not belong to a reused subtree (the word of
        a reused child is copied into its new block)."""
        fib = self.fib
        if isinstance(tree, Leaf):
            fib._encode_word(tree, level, target, out)
            return
        out[(level, target)] = image.node_word(tree.stride, tree.offset, tree.ltoh, tree.htol, tree.packing,
                                               tree.base)
        tile, word = image.pointer_fields(tree.base)
        if tree.packing > 1:
            for first in range(0, len(tree.children), tree.packing):
                slots = [image.packed_slot(child.entries, child.offset, child.width, tree.packing)
                         for child in tree.children[first:first + tree.packing]]
                out[(level + 1, image.pointer(tile, word + first // tree.packing))] = \
                    image.packed_word(slots, tree.packing)
            return
        for index, child in enumerate(tree.children):
            child_target = image.pointer(tile, word + index)
            if id(child) in reused:
                if isinstance(child, Leaf):
                    copy = {}
                    fib._encode_word(child, level + 1, child_target, copy)
                    out[(level + 1, child_target)] = copy[(level + 1, child_target)]
                else:
                    out[(level + 1, child_target)] = image.node_word(child.stride, child.offset, child.ltoh,
                                                                     child.htol, child.packing, child.base)
            else:
                self._encode_fresh(child, level + 1, child_target, out, reused)

    def _free_tree(self, tree, root):
        kind, level, packing, slot, target = root
        if packing > 1:
            word = self.fib.packed[(level, target)]
            word.owners[slot] = None
            word.held[slot] = True
            self.freed_packed.append((word, slot))
            return
        self.freed_words.append((level, target, 1))
        self._free_below(tree, level, self.freed_words)

    def _free_below(self, tree, level, frees):
        """Words below the word of tree, its own word excluded."""
        if isinstance(tree, Leaf):
            for step, target in enumerate(tree.chain or [], 1):
                frees.append((level + step, target, 1))
            return
        frees.append((level + 1, tree.base, tree.child_words()))
        if tree.packing == 1:
            for child in tree.children:
                self._free_below(child, level + 1, frees)

    def _place(self, item, engine, tree):
        fib = self.fib
        packing = tree.slot_packing() if isinstance(tree, Leaf) else 1
        if packing > 1:
            self._place_packed(item, engine, tree, packing)
            return
        depth = len(tree_levels(tree))
        starts = sorted(range(LEVELS - depth + 1),
                        key=lambda start: -min(fib.memory.free_words(start + step, engine) for step in range(depth)))
        for start in starts:
            requests = []
            fib._requests(tree, item, engine, start, requests)
            requests.sort(key=lambda request: -request[2])
            fib.memory.claims = []
            taken = []
            for level, engine_of, size, apply in requests:
                target = fib.memory.alloc(level, engine_of, size)
                if target is None:
                    break
                taken.append((level, target, size))
                apply(target)
            else:
                for level, tile, previous in fib.memory.claims:
                    if previous != engine:
                        self.emit(cmd.reassign(level, tile, engine, note="tile claimed"))
                fib.memory.claims = []
                item.starts[engine] = start
                out = {}
                fib._encode_word(tree, start, item.roots[engine][4], out)
                fib.words.update(out)
                words = {}
                for (level, target), data in out.items():
                    tile, word = image.pointer_fields(target)
                    words[(level, tile, word)] = data
                for targets in cmd.node_targets(words, beats_max=self.beats_max):
                    self.emit(cmd.node_write(targets, note="new tree"))
                return
            for level, target, size in taken:
                fib.memory.free(level, target, size)
            for level, tile, previous in reversed(fib.memory.claims):
                fib.memory.unclaim(level, tile, previous)
            fib.memory.claims = []
        raise FitError(f"no room for a tree of engine {engine}")

    def _place_packed(self, item, engine, tree, packing):
        """A packed root goes to a free slot of a packed word, rewritten in place, or to a new word."""
        fib = self.fib
        slot_image = image.packed_slot(tree.entries, tree.offset, tree.width, packing)
        for (level, target), word in fib.packed.items():
            if word.engine != engine or word.packing != packing:
                continue
            for slot in range(packing):
                if word.owners[slot] is None and not word.held[slot]:
                    word.owners[slot] = (item, engine)
                    word.images[slot] = slot_image
                    item.roots[engine] = (image.ROOT_LEAF, level, packing, slot, target)
                    item.starts[engine] = level
                    data = image.packed_word(word.images, packing)
                    fib.words[(level, target)] = data
                    tile, offset = image.pointer_fields(target)
                    self.emit(cmd.node_write([(level, tile, offset, [data], True)], note="packed root in place"))
                    return
        for level in sorted(range(LEVELS), key=lambda value: -fib.memory.free_words(value, engine)):
            fib.memory.claims = []
            target = fib.memory.alloc(level, engine, 1)
            if target is None:
                continue
            for claim_level, tile, previous in fib.memory.claims:
                if previous != engine:
                    self.emit(cmd.reassign(claim_level, tile, engine, note="tile claimed"))
            fib.memory.claims = []
            word = PackedWord(engine, packing)
            word.owners[0] = (item, engine)
            word.images[0] = slot_image
            fib.packed[(level, target)] = word
            item.roots[engine] = (image.ROOT_LEAF, level, packing, 0, target)
            item.starts[engine] = level
            data = image.packed_word(word.images, packing)
            fib.words[(level, target)] = data
            tile, offset = image.pointer_fields(target)
            self.emit(cmd.node_write([(level, tile, offset, [data], False)], note="packed root"))
            return
        raise FitError(f"no room for a packed root of engine {engine}")
