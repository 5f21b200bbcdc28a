"""Hybrid trie-trees: density-adaptive trie nodes with Selective Node Merge and reduced D-tree leaves.

Prefixes are (value, length, result) triples with the value left-aligned in the 128-bit key. A region is described
by its entries, its depth d (key positions fixed by the path) and its checked depth c (positions verified without
a gap, c <= d). A node that skips positions leaves a gap, so the leaves below it keep c as their offset and check
the skipped positions again.
"""

import bisect
import functools
import itertools
from dataclasses import dataclass

KEY_BITS = 128
ENTRY_FIXED_BITS = 28
WIDTH_MAX = 127
LEAF_FIRST_SPACE = 221
LEAF_CONT_SPACE = 235
SLOT_SPACE = {2: 108, 4: 44}
LEAF_ENTRIES_MAX = 12
LEAF_WORDS_MAX = 4
STRIDE_MAX = 10
SNM_MAX = 5
SNM_SIZES = (1, 1, 2, 4, 8)
# subtrees a builder keeps for later builds
KNOWN_LIMIT = 1 << 16


class BuildError(Exception):
    pass


@dataclass(frozen=True)
class Force:
    """Shape knobs that override the builder's own choices, for tests that need a given shape.

    stride: every node cuts this many bits. snm: (nL, nH) of every node, as merged blocks of 1, 1, 2, 4 and 8
    regions from each end. packing: child packing of every node. leaf_entries: most prefixes in one leaf, so
    larger regions get a node. word_entries: most prefixes in one whole leaf word, so a leaf spreads over more
    words. leaf_offset: whole-word leaves compare from this key position on (never above their checked depth),
    which widens their suffix. start: start level of every root, or as near as the tree's depth allows.
    skip: False keeps nodes from skipping bits.
    """

    stride: int = None
    snm: tuple = None
    packing: int = None
    leaf_entries: int = LEAF_ENTRIES_MAX
    word_entries: int = LEAF_ENTRIES_MAX
    leaf_offset: int = None
    start: int = None
    skip: bool = True

    def describe(self):
        fields = []
        for name in ("stride", "snm", "packing", "leaf_entries", "word_entries", "leaf_offset", "start", "skip"):
            value = getattr(self, name)
            if value != getattr(FREE, name):
                fields.append(f"{name} {value}")
        return ", ".join(fields) or "free"


FREE = Force()


class Leaf:
    __slots__ = ("offset", "width", "entries", "words", "chain", "whole")

    def __init__(self, offset, width, entries, words, whole=False):
        self.offset = offset
        self.width = width
        self.entries = entries
        self.words = words  # entry counts per word; a packed leaf has one
        self.chain = None  # pointers of the continuation words, set by placement
        self.whole = whole

    @property
    def depth(self):
        return len(self.words)

    def slot_packing(self):
        """Largest packing whose slot holds this leaf (1 when it needs whole words)."""
        if self.whole:
            return 1
        return slot_packing(len(self.entries), self.width)


class Node:
    __slots__ = ("offset", "stride", "ltoh", "htol", "packing", "children", "depth", "base")

    def __init__(self, offset, stride, ltoh, htol, packing, children):
        self.base = None  # pointer of the child block, set by placement
        self.offset = offset
        self.stride = stride
        self.ltoh = ltoh
        self.htol = htol
        self.packing = packing
        self.children = children
        self.depth = 1 + max(child.depth for child in children)

    def child_words(self):
        return -(-len(self.children) // self.packing)


def copy_tree(tree):
    """A tree as it was built, with no placement."""
    if tree.__class__ is Leaf:
        return Leaf(tree.offset, tree.width, list(tree.entries), list(tree.words), tree.whole)
    return Node(tree.offset, tree.stride, list(tree.ltoh), list(tree.htol), tree.packing,
                [copy_tree(child) for child in tree.children])


def slot_packing(count, width):
    bits = count * (width + ENTRY_FIXED_BITS)
    if bits <= SLOT_SPACE[4]:
        return 4
    if bits <= SLOT_SPACE[2]:
        return 2
    return 1


def leaf_word_counts(count, width, word_entries=LEAF_ENTRIES_MAX):
    """Entry counts per word of a whole-word leaf, or None when it does not fit four words."""
    if width > WIDTH_MAX or count > LEAF_ENTRIES_MAX:
        return None
    bits = width + ENTRY_FIXED_BITS
    first = min(LEAF_FIRST_SPACE // bits, word_entries)
    if count <= first:
        return [count]
    if first == 0:
        return None
    counts = [first]
    rest = count - first
    per_word = min(LEAF_CONT_SPACE // bits, word_entries)
    while rest > 0:
        counts.append(min(per_word, rest))
        rest -= per_word
    if len(counts) > LEAF_WORDS_MAX:
        return None
    return counts


@functools.lru_cache(maxsize=None)
def leaf_cost(count, width, levels):
    """Words a leaf takes (a quarter or half for a slot), or None when it cannot be a leaf here."""
    if width > WIDTH_MAX:
        return None
    packing = slot_packing(count, width)
    if packing > 1:
        return 1.0 / packing
    counts = leaf_word_counts(count, width)
    if counts is None or len(counts) > levels:
        return None
    return float(len(counts))


_BIG_COSTS = {}


def big_cost(count, width, levels=3):
    """Words of a region that needs a node, estimated as the best single cut of evenly spread entries."""
    width = min(width, WIDTH_MAX)
    key = (count, width, levels)
    cached = _BIG_COSTS.get(key)
    if cached is not None:
        return cached
    best = None
    for stride in range(1, min(STRIDE_MAX, width) + 1):
        share = -(-count // (1 << stride))
        cost = leaf_cost(share, width - stride, levels - 1)
        if cost is None:
            if levels < 3:
                continue
            cost = big_cost(share, width - stride, levels - 1)
        else:
            cost = max(cost, 1.0) if share > 0 else 0.25
        total = 1 + (1 << stride) * cost
        if best is None or total < best:
            best = total
        elif best is not None and total > 2 * best:
            break
    if best is None:
        best = float(count)
    _BIG_COSTS[key] = best
    return best


def prune(entries, depth, checked):
    """Entries of a region after dropping covering entries that a longer checked one hides.

    Every entry of length at most checked matches every key of the region, so only the longest of them can win.
    Returns (entries, suffix width).
    """
    best = None
    kept = []
    width = 0
    for entry in entries:
        length = entry[1]
        if length <= checked:
            if best is None or length > best[1]:
                best = entry
        else:
            kept.append(entry)
            if length - checked > width:
                width = length - checked
    if best is not None:
        kept.append(best)
    return kept, width


def shape(entries, checked):
    """(count, width) of a region after pruning, without building the list."""
    count, covered, width = shape_parts(entries, checked)
    return count + covered, width


def shape_parts(entries, checked):
    """(entries longer than checked, whether any is not, widest suffix) of a list, the parts of shape."""
    count = 0
    width = 0
    covered = False
    for entry in entries:
        length = entry[1]
        if length <= checked:
            covered = True
        else:
            count += 1
            if length - checked > width:
                width = length - checked
    return count, covered, width


def common_bits(entries, depth):
    """Positions from depth on that every entry longer than depth agrees on, short of the longest entry's end."""
    reference = None
    for entry in entries:
        if entry[1] > depth and (reference is None or entry[1] > reference[1]):
            reference = entry
    if reference is None:
        return 0
    limit = reference[1] - depth - 1
    if limit <= 0:
        return 0
    gap = limit
    value = reference[0]
    for entry in entries:
        length = entry[1]
        if length <= depth:
            continue
        top = min(length, reference[1])
        diff = (entry[0] ^ value) >> (KEY_BITS - top) << (KEY_BITS - top)
        diff &= (1 << (KEY_BITS - depth)) - 1
        if diff:
            first = KEY_BITS - diff.bit_length()
            if first - depth < gap:
                gap = first - depth
                if gap == 0:
                    return 0
    return gap


def split(entries, offset, stride):
    """Per equi-sized region entry lists and the entries common to every region."""
    count = 1 << stride
    regions = [[] for _ in range(count)]
    common = []
    shift = KEY_BITS - offset - stride
    mask = count - 1
    end = offset + stride
    for entry in entries:
        length = entry[1]
        if length <= offset:
            common.append(entry)
        elif length >= end:
            regions[(entry[0] >> shift) & mask].append(entry)
        else:
            low = (entry[0] >> shift) & mask
            for index in range(low, low + (1 << (end - length))):
                regions[index].append(entry)
    return common, regions


def split_runs(entries, offset, stride):
    """split with equal neighbouring regions taken together: the entries common to every region, the first
    region of each run of regions with the same own entries, and those entries."""
    shift = KEY_BITS - offset - stride
    mask = (1 << stride) - 1
    end = offset + stride
    common = []
    spans = []
    cuts = {0}
    for entry in entries:
        length = entry[1]
        if length <= offset:
            common.append(entry)
            continue
        low = (entry[0] >> shift) & mask
        high = low + 1 if length >= end else low + (1 << (end - length))
        spans.append((entry, low, high))
        cuts.add(low)
        cuts.add(high)
    cuts.discard(mask + 1)
    starts = sorted(cuts)
    runs = [[] for _ in starts]
    for entry, low, high in spans:
        for run in range(bisect.bisect_left(starts, low), bisect.bisect_left(starts, high)):
            runs[run].append(entry)
    return common, starts, runs


class Plan:
    """One candidate cut of a region: stride, SNM arrays, children and cost."""

    __slots__ = ("stride", "ltoh", "htol", "packing", "cost", "common", "low_blocks", "singles", "high_blocks",
                 "starts", "runs")

    def members(self):
        """(low, size, members) of each child: the low blocks, the single regions between, the high blocks.
        A child's own entries are held apart from the entries common to every region, which go in after those
        of its first region, as a union of whole regions has them."""
        common = self.common
        starts = self.starts
        runs = self.runs
        singles = []
        for index in range(*self.singles):
            own = runs[bisect.bisect_right(starts, index) - 1]
            singles.append((index, 1, own, len(own)))
        for low, size, own, head in self.low_blocks + singles + self.high_blocks:
            yield low, size, own[:head] + common + own[head:] if common else own


class Builder:
    """Builds one tree; geometry limits come from the caller."""

    def __init__(self, tile_words, force=FREE):
        self.tile_words = tile_words
        self.force = force
        self.known = {}

    def build(self, entries, depth, checked, levels):
        entries, width = prune(entries, depth, checked)
        if not entries:
            return None
        return self._region(entries, depth, checked, levels, width)

    def _leaf(self, entries, checked, width, levels, allow_slot=True):
        count = len(entries)
        force = self.force
        if count > force.leaf_entries or width > WIDTH_MAX or checked + width > KEY_BITS:
            return None
        if allow_slot and force.packing != 1 and slot_packing(count, width) > 1:
            return Leaf(checked, width, _order(entries), [count])
        offset = checked
        if force.leaf_offset is not None and force.leaf_offset < checked and entries:
            longest = max(entry[1] for entry in entries)
            offset = max(force.leaf_offset, longest - WIDTH_MAX)
            width = max(0, longest - offset)
        counts = leaf_word_counts(count, width, force.word_entries)
        if counts is None or len(counts) > levels:
            return None
        return Leaf(offset, width, _order(entries), counts, whole=True)

    def _region(self, entries, depth, checked, levels, width):
        leaf = self._leaf(entries, checked, width, levels)
        if leaf is not None:
            return leaf
        if levels < 2:
            raise BuildError(f"{len(entries)} entries left at the last level")

        # An update rebuilds a whole tree for one changed route, so the subtrees that it shares with an earlier
        # build are copied from that build. Copies are kept and given out, since placement and updates change
        # the trees they hold.
        key = (tuple(entries), depth, checked, levels)
        known = self.known.get(key)
        if known is not None:
            if known.__class__ is str:
                raise BuildError(known)
            return copy_tree(known)
        if len(self.known) >= KNOWN_LIMIT:
            self.known.clear()
        try:
            tree = self._cut(entries, depth, checked, levels)
        except BuildError as error:
            self.known[key] = str(error)
            raise
        self.known[key] = copy_tree(tree)
        return tree

    def _cut(self, entries, depth, checked, levels):
        skip = common_bits(entries, depth) if self.force.skip else 0
        offsets = [depth + skip, depth] if skip else [depth]
        error = None
        for offset in offsets:
            node_checked = checked if offset > depth or checked < depth else None
            try:
                return self._node(entries, depth, checked, offset, node_checked, levels)
            except BuildError as caught:
                error = caught
        raise error

    def _node(self, entries, depth, checked, offset, gap_checked, levels):
        plans = self._plans(entries, offset, gap_checked, levels)
        if not plans:
            raise BuildError(f"no stride separates {len(entries)} entries at offset {offset}")
        error = None
        for plan in plans:
            try:
                children = []
                for low, size, members in plan.members():
                    child_depth = offset + plan.stride - (size.bit_length() - 1)
                    child_checked = gap_checked if gap_checked is not None else child_depth
                    kept, width = prune(members, child_depth, child_checked)
                    if plan.packing > 1:
                        if len(kept) > self.force.leaf_entries:
                            raise BuildError(f"a packed child of {len(kept)} entries at offset {offset}")
                        children.append(Leaf(child_checked, width, _order(kept), [len(kept)]))
                    else:
                        child = self._child(kept, child_depth, child_checked, levels - 1, width)
                        children.append(child)
                return Node(offset, plan.stride, plan.ltoh, plan.htol, plan.packing, children)
            except BuildError as caught:
                error = caught
        raise error

    def _child(self, entries, depth, checked, levels, width):
        if not entries:
            return Leaf(checked, 0, [], [0])
        leaf = self._leaf(entries, checked, width, levels, allow_slot=False)
        if leaf is not None:
            return leaf
        return self._region(entries, depth, checked, levels, width)

    def _plans(self, entries, offset, gap_checked, levels):
        """Candidate cuts, best first: the measure is the words of the children, and cutting stops once it rises."""
        limit = min(STRIDE_MAX, KEY_BITS - offset)
        force = self.force
        strides = range(1, limit + 1)
        if force.stride is not None:
            strides = [force.stride] if force.stride <= limit else []
        planner = self._plan
        if force.snm is not None or force.packing is not None:
            planner = self._forced_plan
        candidates = []
        best = None
        for stride in strides:
            plan = planner(entries, offset, stride, gap_checked, levels)
            if plan is None:
                continue
            candidates.append(plan)
            if best is None or plan.cost <= best.cost:
                best = plan
            elif stride >= best.stride + 2:
                break
        candidates.sort(key=lambda item: (item.cost, -item.stride))
        return candidates

    def _plan(self, entries, offset, stride, gap_checked, levels):
        common, starts, runs = split_runs(entries, offset, stride)
        blocks = {}
        best = None
        for whole in (True, False):
            plan = self._merge(starts, runs, common, offset, stride, gap_checked, levels, whole, blocks)
            if plan is not None and (best is None or plan.cost < best.cost):
                best = plan
        return best

    def _forced_plan(self, entries, offset, stride, gap_checked, levels):
        """A cut with the forced SNM counts and packing, or None when this stride cannot hold them."""
        count = 1 << stride
        n_low, n_high = self.force.snm or (0, 0)
        low_sizes = _block_sizes(n_low, count // 2)
        high_sizes = _block_sizes(n_high, count // 2)
        if low_sizes is None or high_sizes is None:
            return None
        common, regions = split(entries, offset, stride)
        if common:
            regions = [region + common for region in regions]
        low_blocks = []
        position = 0
        for size in low_sizes:
            low_blocks.append((position, size, _union(regions[position:position + size])))
            position += size
        low_end = position
        high_blocks = []
        end = count
        for size in high_sizes:
            high_blocks.append((end - size, size, _union(regions[end - size:end])))
            end -= size
        high_blocks.reverse()
        children = low_blocks + [(index, 1, regions[index]) for index in range(low_end, end)] + high_blocks

        costs = [self._child_cost(members, size, offset, stride, gap_checked, levels, False)
                 for _, size, members in children]
        packing = self.force.packing
        if packing is None:
            packing = 4
            for cost, _, _ in costs:
                if cost is None or cost >= 1:
                    packing = 1
                elif cost > 0.25 and packing == 4:
                    packing = 2
        elif packing > 1:
            if any(cost is None or cost > 1.0 / packing for cost, _, _ in costs):
                return None
        if -(-len(children) // packing) > self.tile_words:
            return None
        total = 0.0
        if packing > 1:
            total = -(-len(children) // packing)
        else:
            for cost, number, width in costs:
                if cost is None:
                    if levels < 3:
                        return None
                    total += big_cost(number, width, levels - 1)
                else:
                    total += max(cost, 1.0)
        plan = Plan()
        plan.stride = stride
        plan.ltoh = [low + size - 1 for low, size, _ in low_blocks]
        plan.htol = [low for low, size, _ in high_blocks]
        plan.low_blocks = [(low, size, members, 0) for low, size, members in children]
        plan.singles = (0, 0)
        plan.high_blocks = []
        plan.starts = plan.runs = None
        plan.common = []
        plan.packing = packing
        plan.cost = total
        return plan

    def _child_cost(self, members, size, offset, stride, gap_checked, levels, whole):
        checked = gap_checked if gap_checked is not None else offset + stride - (size.bit_length() - 1)
        number, width = shape(members, checked)
        cost = self._leaf_cost(number, width, levels - 1)
        if cost is not None and whole:
            cost = max(cost, 1.0)
        return cost, number, width

    def _leaf_cost(self, count, width, levels):
        force = self.force
        if force is FREE or force == FREE:
            return leaf_cost(count, width, levels)
        if count > force.leaf_entries or width > WIDTH_MAX:
            return None
        packing = slot_packing(count, width)
        if packing > 1 and force.packing != 1:
            return 1.0 / packing
        counts = leaf_word_counts(count, width, force.word_entries)
        if counts is None or len(counts) > levels:
            return None
        return float(len(counts))

    def _merge(self, starts, runs, common, offset, stride, gap_checked, levels, whole, blocks):
        """Selective node merge from both ends, then the cost of the children.

        Two regions merge when the merged leaf costs no more than the dearer of the two, costs counted in whole
        words for a node with one child per word and in slots for a packed node. The regions come as runs of
        regions with the same own entries (starts and runs, of split_runs), and common holds the entries of
        every region. blocks holds the own entries, leaf cost and shape of the blocks already met, shared by
        both passes over the same regions.
        """
        count = 1 << stride
        child_depth = offset + stride
        force = self.force
        leaf_cost_of = leaf_cost if force is FREE or force == FREE else self._leaf_cost
        below = levels - 1
        right = bisect.bisect_right

        # the common entries count towards every block, apart from its own, whose entries they never repeat
        def measure(key, members, size):
            checked = gap_checked if gap_checked is not None else child_depth - (size.bit_length() - 1)
            number, covered, width = shape_parts(members, checked)
            if common:
                shared = blocks.get(("common", checked))
                if shared is None:
                    shared = blocks[("common", checked)] = shape_parts(common, checked)
                number += shared[0]
                covered = covered or shared[1]
                width = max(width, shared[2])
            number += covered
            found = blocks[key] = (members, leaf_cost_of(number, width, below), number, width)
            return found

        def run_block(run):
            return blocks.get(("run", run)) or measure(("run", run), runs[run], 1)

        # A block from the low end holds its regions' entries in region order; one from the high end holds its
        # upper half's entries ahead of its lower half's, as the merge grows it downwards. A block inside one
        # run holds that run's entries, as each of its regions does.
        def low_block(start, size):
            found = blocks.get((start, size))
            if found is None:
                first = right(starts, start) - 1
                last = right(starts, start + size - 1)
                if last - first == 1:
                    key = ("run", first) if size == 1 else (first, -size)
                    found = blocks.get(key) or measure(key, runs[first], size)
                    blocks[(start, size)] = found
                else:
                    found = measure((start, size), _union([run for run in runs[first:last] if run]), size)
            return found

        def high_block(end, size):
            if size == 1:
                return low_block(end - 1, 1)
            key = (-end, size)
            found = blocks.get(key)
            if found is None:
                half = size // 2
                found = measure(key, _union([high_block(end, half)[0], low_block(end - size, half)[0]]), size)
            return found

        def cost_of(found):
            cost = found[1]
            if cost is not None and whole and cost < 1.0:
                return 1.0
            return cost

        # A packed node needs every child under a word. A block costs at least as much as any region in it,
        # since it keeps every entry of the region with as long a suffix, so one region of a word or more rules
        # the packed node out before any merge.
        if not whole:
            for run in range(len(runs)):
                cost = run_block(run)[1]
                if cost is None or cost >= 1:
                    return None

        low_blocks = []
        position = 0
        while len(low_blocks) < SNM_MAX and position < count:
            size = 1
            own = cost_of(low_block(position, 1))
            while own is not None and position % (size * 2) == 0 and position + size * 2 <= count:
                other_cost = low_block(position + size, size)[1]
                if other_cost is None:
                    break
                if whole and other_cost < 1.0:
                    other_cost = 1.0
                merged_cost = low_block(position, size * 2)[1]
                if merged_cost is None:
                    break
                if whole and merged_cost < 1.0:
                    merged_cost = 1.0
                if merged_cost > max(own, other_cost):
                    break
                own = merged_cost
                size *= 2
            low_blocks.append((position, size))
            position += size
        while low_blocks and low_blocks[-1][1] == 1:
            low_blocks.pop()
        low_end = low_blocks[-1][0] + low_blocks[-1][1] if low_blocks else 0

        high_blocks = []
        end = count
        while len(high_blocks) < SNM_MAX and end > low_end:
            size = 1
            own = cost_of(low_block(end - 1, 1))
            while own is not None and (end - size * 2) % (size * 2) == 0 and end - size * 2 >= low_end:
                other_cost = low_block(end - size * 2, size)[1]
                if other_cost is None:
                    break
                if whole and other_cost < 1.0:
                    other_cost = 1.0
                merged_cost = high_block(end, size * 2)[1]
                if merged_cost is None:
                    break
                if whole and merged_cost < 1.0:
                    merged_cost = 1.0
                if merged_cost > max(own, other_cost):
                    break
                own = merged_cost
                size *= 2
            high_blocks.append((end - size, size))
            end -= size
        while high_blocks and high_blocks[-1][1] == 1:
            high_blocks.pop()
        high_start = high_blocks[-1][0] if high_blocks else count
        high_blocks.reverse()

        # The single regions between the blocks are counted a run at a time. Every cost is a sum of quarter words
        # far below 2^53, so the total is exact in any order of addition.
        kinds = [(low_block(low, size), 1) for low, size in low_blocks]
        if low_end < high_start:
            for run in range(right(starts, low_end) - 1, right(starts, high_start - 1)):
                run_end = starts[run + 1] if run + 1 < len(starts) else count
                kinds.append((run_block(run), min(run_end, high_start) - max(starts[run], low_end)))
        kinds += [(high_block(low + size, size), 1) for low, size in high_blocks]
        packing = 4
        total = 0.0
        for found, weight in kinds:
            cost = cost_of(found)
            if cost is None or cost >= 1:
                packing = 1
            elif cost > 0.25 and packing == 4:
                packing = 2
            if cost is None:
                if levels < 3:
                    return None
                total += big_cost(found[2], found[3], below) * weight
            else:
                total += max(cost, 1.0) * weight
        children = len(low_blocks) + high_start - low_end + len(high_blocks)
        if packing > 1:
            if whole:
                return None
            total = -(-children // packing)
        elif not whole:
            return None
        if -(-children // packing) > self.tile_words:
            return None
        plan = Plan()
        plan.stride = stride
        plan.ltoh = [low + size - 1 for low, size in low_blocks]
        plan.htol = [low for low, size in high_blocks]
        plan.low_blocks = [(low, size, low_block(low, size)[0], len(low_block(low, 1)[0]))
                           for low, size in low_blocks]
        plan.singles = (low_end, high_start)
        plan.high_blocks = [(low, size, high_block(low + size, size)[0], len(low_block(low + size - 1, 1)[0]))
                            for low, size in high_blocks]
        plan.starts = starts
        plan.runs = runs
        plan.common = common
        plan.packing = packing
        plan.cost = total
        return plan


def _block_sizes(count, room):
    """Region counts of forced SNM blocks from one end: 1, 1, 2, 4, 8 while they fit, else single regions."""
    sizes = list(SNM_SIZES[:count])
    if sum(sizes) > room:
        sizes = [1] * count
    if sum(sizes) > room:
        return None
    return sizes


def _union(lists):
    if len(lists) == 1:
        return lists[0]
    return list(dict.fromkeys(itertools.chain.from_iterable(lists)))


def _order(entries):
    return sorted(entries, key=lambda entry: (-entry[1], entry[0]))


def tree_levels(tree):
    """Words per level relative to the root, counting the root word (a slot counts as its fraction)."""
    profile = []

    def add(level, amount):
        while len(profile) <= level:
            profile.append(0.0)
        profile[level] += amount

    def walk(item, level):
        if isinstance(item, Node):
            add(level + 1, item.child_words())
            for child in item.children:
                if isinstance(child, Node):
                    walk(child, level + 1)
                elif item.packing == 1:
                    for extra in range(1, len(child.words)):
                        add(level + 1 + extra, 1)
        else:
            for extra in range(1, len(item.words)):
                add(level + extra, 1)

    if isinstance(tree, Leaf) and tree.slot_packing() > 1:
        add(0, 1.0 / tree.slot_packing())
    else:
        add(0, 1)
    walk(tree, 0)
    return profile
