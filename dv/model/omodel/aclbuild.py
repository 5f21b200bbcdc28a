"""Decision trees for ACLs after HiCuts (Gupta and McKeown) and HyperCuts (Singh et al.), and their image in the
ACL root table, the ACL levels and the rule RAM.

A node cuts one or two fields, taking a bit slice of each (1 to 4 bits in all), so it has up to 16 children. The
bits of a field need not be cut in order: a node may skip bits on which the rules of its region do not differ, and
the region of a node is then a ternary set (mask and value) per field. Skipped bits are checked again by the rule
compare. Expected answers never come from here; the trees are only compared with the brute-force classifier.
"""

from dataclasses import dataclass, field
from itertools import combinations
from typing import NamedTuple, Optional

from . import aclimage as fmt
from . import commands as cmd
from .acl import PORT_BITS, PROTOCOL_BITS
from .routes import FAMILY_NAMES, FAMILY_WIDTH

SOURCE = 0
DESTINATION = 1
SOURCE_PORT = 2
DESTINATION_PORT = 3
PROTOCOL = 4
FIELDS = (SOURCE, DESTINATION, SOURCE_PORT, DESTINATION_PORT, PROTOCOL)
FIELD_NAMES = ("source", "destination", "source port", "destination port", "protocol")
ADDRESS_FIELDS = (SOURCE, DESTINATION)

LEVELS = fmt.LEVELS
CUT_BITS_MAX = fmt.CUT_BITS_MAX
BLOCK_RULES_MAX = fmt.BANKS
DESCRIPTORS_PER_WORD = fmt.DESCRIPTORS_MAX

# the largest child must shrink by this factor over the pace that reaches one block in the levels left
SPACE_FACTOR = 1.0
# expected growth of the rules of a child that still needs cutting
GROWTH = 1.5
# subtrees rebuilt with urgent cuts before the builder gives up on a list
RETRIES = 16
# cuts of a node built out before one is chosen
LOOKAHEAD = 8
# subtrees built out for lookahead in one tree, after which cuts are chosen without it
BUDGET = 6000
INFINITE = float("inf")


class AclFitError(Exception):
    """The builder refuses the ACLs; the message says why."""


def field_widths(family):
    width = FAMILY_WIDTH[family]
    return (width, width, PORT_BITS, PORT_BITS, PROTOCOL_BITS)


def key_fields(key):
    return (key.source, key.destination, key.source_port, key.destination_port, key.protocol)


# ternary regions against inclusive intervals

def next_match(low, mask, value, full):
    """Smallest x >= low with x & mask == value and x <= full, or None."""
    if low & mask == value:
        return low
    differ = (low ^ value) & mask
    position = differ.bit_length() - 1
    below = (1 << (position + 1)) - 1
    if value >> position & 1:
        return (low & ~below) | (value & below)
    above = ~low & ~mask & full & ~below
    if not above:
        return None
    position = (above & -above).bit_length() - 1
    below = (1 << position) - 1
    return (low & ~((below << 1) | 1)) | (1 << position) | (value & below)


def intersects(low, high, mask, value, full):
    x = next_match(low, mask, value, full)
    return x is not None and x <= high


def covers(low, high, mask, value, full):
    return low <= value and (value | (full & ~mask)) <= high


# trees

@dataclass(frozen=True)
class Cut:
    field: int
    offset: int  # bit position in the field, 0 being its most significant bit (the key position for addresses)
    width: int


class Slice(NamedTuple):
    cut: Cut
    touched: list  # per child, rows of the region's rules (bit i for the i-th) that meet it
    covered: list  # per child, rows that cover it in the cut's field


class Node:
    __slots__ = ("cuts", "children", "depth")

    def __init__(self, cuts, children, depth):
        self.cuts = tuple(cuts)
        self.children = list(children)
        self.depth = depth


class Leaf:
    __slots__ = ("rules",)

    def __init__(self, rules):
        self.rules = tuple(rules)


def child_index(cuts, values, widths):
    """Child of a node for a key's field values; the first cut gives the high bits of the index."""
    index = 0
    for cut in cuts:
        bits = (values[cut.field] >> (widths[cut.field] - cut.offset - cut.width)) & ((1 << cut.width) - 1)
        index = (index << cut.width) | bits
    return index


@dataclass
class Tree:
    ident: tuple
    family: int
    root: object  # Node, Leaf or None
    catch_all: Optional[int]
    rules: list  # rules that the blocks may hold, in list order (the catch-all left out)
    node_levels: int
    nodes: list = field(default_factory=list)
    leaves: list = field(default_factory=list)
    rebuilds: int = 0  # subtrees rebuilt with urgent cuts

    def classify(self, key):
        """Rule number that the tree objects give a key, or None; for the builder's own checks."""
        widths = field_widths(self.family)
        values = key_fields(key)
        item = self.root
        while isinstance(item, Node):
            item = item.children[child_index(item.cuts, values, widths)]
        if item is not None:
            for rule in item.rules:
                if rule.matches(key):
                    return rule.number
        return self.catch_all

    def leaf_levels(self):
        """{(relative level, leaf)}: a leaf sits one level below each node that refers to it."""
        out = set()
        if isinstance(self.root, Leaf):
            out.add((0, self.root))
        for node in self.nodes:
            for child in node.children:
                if isinstance(child, Leaf):
                    out.add((node.depth + 1, child))
        return out


def split_catch_all(acl):
    """(rules for the blocks, catch-all number): a trailing rule that matches every key becomes the catch-all."""
    rules = list(acl.rules)
    if rules and rules[-1].is_wildcard():
        return rules[:-1], rules[-1].number
    return rules, acl.catch_all


class TreeBuilder:
    def __init__(self, acl, ident=None, space_factor=SPACE_FACTOR, growth=GROWTH, block_rules=BLOCK_RULES_MAX,
                 node_levels=LEVELS - 1, inside_earlier=False, retries=RETRIES, lookahead=LOOKAHEAD,
                 budget=BUDGET):
        self.ident = ident
        self.family = acl.family
        self.space_factor = space_factor
        self.growth = growth
        self.block_rules = block_rules
        self.node_levels = node_levels
        self.inside_earlier = inside_earlier
        self.widths = field_widths(acl.family)
        self.fulls = tuple((1 << width) - 1 for width in self.widths)
        self.rules, self.catch_all = split_catch_all(acl)
        self.boxes = [rule.intervals() for rule in self.rules]
        self.memo = {}
        self.retries = self.retries_given = retries
        self.lookahead = lookahead
        self.budget = budget
        self.completions = 0
        self.costs = {}  # (region, rules, depth, hurry) -> rules stored below without lookahead
        self.twin = None
        self.slices = {}  # (region, rules) -> slices, shared with the twin
        self.meets = {}  # (field, mask, value, shift, children, low, high) -> [(child, covered)]

    def name(self):
        if self.ident is None:
            return f"{FAMILY_NAMES[self.family]} ACL"
        number, family = self.ident
        return f"ACL {number} {FAMILY_NAMES[family]}"

    def build(self):
        region = ((0,) * len(FIELDS), (0,) * len(FIELDS))
        root = self._build(region, list(range(len(self.rules))), 0)
        nodes = []
        leaves = []
        seen = set()
        pending = [root]
        while pending:
            item = pending.pop()
            if item is None or id(item) in seen:
                continue
            seen.add(id(item))
            if isinstance(item, Leaf):
                leaves.append(item)
            else:
                nodes.append(item)
                pending.extend(reversed(item.children))
        depth = max((node.depth + 1 for node in nodes), default=0)
        return Tree(self.ident, self.family, root, self.catch_all, self.rules, depth, nodes, leaves,
                    self.retries_given - self.retries)

    # regions

    def _hull(self, region, index):
        mask, value = region[0][index], region[1][index]
        return value, value | (self.fulls[index] & ~mask)

    def prune(self, region, indices):
        """Rules that match some key of the region, in list order, up to the first that matches every key of it.
        With inside_earlier, a rule whose part in the region lies inside an earlier kept rule is left out too."""
        masks, values = region
        hulls = [self._hull(region, index) for index in FIELDS]
        kept = []
        for position in indices:
            box = self.boxes[position]
            if not all(intersects(low, high, masks[index], values[index], self.fulls[index])
                       for index, (low, high) in enumerate(box)):
                continue
            if self.inside_earlier:
                clipped = [(max(low, hull_low), min(high, hull_high))
                           for (low, high), (hull_low, hull_high) in zip(box, hulls)]
                if any(all(other_low <= low and high <= other_high
                           for (other_low, other_high), (low, high) in zip(self.boxes[other], clipped))
                       for other in kept):
                    continue
            kept.append(position)
            if all(covers(low, high, masks[index], values[index], self.fulls[index])
                   for index, (low, high) in enumerate(box)):
                break
        return kept

    def _relative(self, region, indices):
        # two regions of one mask whose rules sit alike relative to their lowest key get one subtree
        hulls = [self._hull(region, index) for index in FIELDS]
        return tuple((position, tuple((max(low, hull_low) - hull_low, min(high, hull_high) - hull_low)
                                      for (low, high), (hull_low, hull_high) in zip(self.boxes[position], hulls)))
                     for position in indices)

    def _build(self, region, indices, depth, hurry=False):
        rules = self.prune(region, indices)
        if not rules:
            return None
        if len(rules) <= self.block_rules:
            key = ("leaf", tuple(rules))
            leaf = self.memo.get(key)
            if leaf is None:
                leaf = self.memo[key] = Leaf(self.rules[position] for position in rules)
            return leaf
        if depth >= self.node_levels:
            numbers = ", ".join(str(self.rules[position].number) for position in rules[:24])
            raise AclFitError(f"{self.name()}: a region at node depth {depth} still holds {len(rules)} rules, "
                              f"more than a block of {self.block_rules} (rules {numbers}"
                              f"{' ...' if len(rules) > 24 else ''})")
        relative = self._relative(region, rules)
        for urgent in ((True,) if hurry else (False, True)):
            key = (depth, urgent, region[0], relative)
            node = self.memo.get(key)
            if node is not None:
                return node
            try:
                node = self._node(region, rules, depth, urgent)
            except AclFitError:
                # cut for the smallest largest child, down to the leaves, when thrifty cuts run out of levels
                if urgent or self.retries <= 0:
                    raise
                self.retries -= 1
                continue
            self.memo[key] = node
            return node

    def _node(self, region, rules, depth, hurry):
        cuts, children = self.choose(region, rules, depth, hurry)
        node = Node(cuts, [None] * len(children), depth)
        for index, (child_region, child_rules) in enumerate(children):
            node.children[index] = self._build(child_region, child_rules, depth + 1, hurry)
        return node

    # cuts

    def branch_offset(self, region, rules, index):
        """First free bit of a field at which some rule of the region lies only below it and another only above
        it, or None."""
        width = self.widths[index]
        mask, value = region[0][index], region[1][index]
        full = self.fulls[index]
        boxes = [self.boxes[position][index] for position in rules]
        for offset in range(width):
            bit = 1 << (width - 1 - offset)
            if mask & bit:
                continue
            low_side = high_side = False
            for low, high in boxes:
                if index in ADDRESS_FIELDS:
                    if high - low >= bit:
                        continue
                    if low & bit:
                        high_side = True
                    else:
                        low_side = True
                else:
                    in_low = intersects(low, high, mask | bit, value, full)
                    in_high = intersects(low, high, mask | bit, value | bit, full)
                    if in_low and not in_high:
                        low_side = True
                    elif in_high and not in_low:
                        high_side = True
                if low_side and high_side:
                    return offset
        return None

    def options(self, region, rules):
        """Slice of every single cut worth trying, from the first free bit of a field and from its first branching
        bit."""
        key = (region, tuple(rules))
        out = self.slices.get(key)
        if out is None:
            out = self.slices[key] = self._options(region, rules)
        return out

    def _options(self, region, rules):
        out = []
        for index in FIELDS:
            width = self.widths[index]
            mask = region[0][index]
            free = [offset for offset in range(width) if not mask >> (width - 1 - offset) & 1]
            if not free:
                continue
            starts = [free[0]]
            branch = self.branch_offset(region, rules, index)
            if branch is not None and branch != free[0]:
                starts.append(branch)
            for start in starts:
                for bits in range(1, CUT_BITS_MAX + 1):
                    if start + bits > width or any(mask >> (width - 1 - offset) & 1
                                                   for offset in range(start, start + bits)):
                        break
                    out.append(self._slice(region, rules, Cut(index, start, bits)))
        return out

    def _slice(self, region, rules, cut):
        """Rows of the region's rules (bit i for rules[i]) that touch and that cover each child of one cut, in
        the cut's field alone."""
        index = cut.field
        width = self.widths[index]
        full = self.fulls[index]
        shift = width - cut.offset - cut.width
        mask = region[0][index] | (((1 << cut.width) - 1) << shift)
        value = region[1][index]
        count = 1 << cut.width
        touched = [0] * count
        covered = [0] * count
        wide = 0
        for row, position in enumerate(rules):
            low, high = self.boxes[position][index]
            if low == 0 and high == full:
                wide |= 1 << row
                continue
            key = (index, mask, value, shift, count, low, high)
            meets = self.meets.get(key)
            if meets is None:
                meets = []
                for child in range(count):
                    child_value = value | (child << shift)
                    if intersects(low, high, mask, child_value, full):
                        meets.append((child, covers(low, high, mask, child_value, full)))
                self.meets[key] = meets
            for child, cover in meets:
                touched[child] |= 1 << row
                if cover:
                    covered[child] |= 1 << row
        return Slice(cut, [rows | wide for rows in touched], [rows | wide for rows in covered])

    def candidates(self, region, rules):
        """(cuts, rows that touch each child, rows that cover each child in every field) of every node worth
        trying: one slice, or two slices of different fields or of one address field apart."""
        everything = (1 << len(rules)) - 1
        covering = []
        for index in FIELDS:
            rows = 0
            for row, position in enumerate(rules):
                low, high = self.boxes[position][index]
                if covers(low, high, region[0][index], region[1][index], self.fulls[index]):
                    rows |= 1 << row
            covering.append(rows)

        def others(*fields):
            rows = everything
            for index in FIELDS:
                if index not in fields:
                    rows &= covering[index]
            return rows

        slices = self.options(region, rules)
        out = []
        for item in slices:
            rest = others(item.cut.field)
            out.append(((item.cut,), item.touched, [rows & rest for rows in item.covered]))
        for first, second in combinations(slices, 2):
            if first.cut.width + second.cut.width > CUT_BITS_MAX:
                continue
            if first.cut.field == second.cut.field:
                # two slices of one address field, apart, skip the bits between them
                if first.cut.field not in ADDRESS_FIELDS or first.cut.offset + first.cut.width > second.cut.offset:
                    continue
            rest = others(first.cut.field, second.cut.field)
            touched = [a & b for a in first.touched for b in second.touched]
            covered = [a & b & rest for a in first.covered for b in second.covered]
            out.append(((first.cut, second.cut), touched, covered))
        return out

    @staticmethod
    def columns(touched, covered):
        """Rows that each child keeps: those that touch it, up to and including the first that covers it."""
        out = []
        for rows, cover in zip(touched, covered):
            if cover:
                rows &= ((cover & -cover) << 1) - 1
            out.append(rows)
        return out

    def choose(self, region, rules, depth=0, hurry=False):
        """Cuts of a node and its children as (region, rules). Among the cuts whose largest child shrinks at the
        pace that the levels left need, the one whose children store the fewest rules wins; when none does, the
        one with the smallest largest child. With lookahead, the best few by that measure are built out and the
        one whose subtrees store the fewest rules wins."""
        count = len(rules)
        candidates = self.candidates(region, rules)
        if not candidates:
            raise AclFitError(f"{self.name()}: {count} rules share a region with no bit left to cut")

        levels = max(1, self.node_levels - depth - 1)
        target = max(self.block_rules, count * (self.block_rules / count) ** (1.0 / levels) * self.space_factor)
        if hurry:
            target = self.block_rules
        scored = []
        for order, (cuts, touched, covered) in enumerate(candidates):
            kept = self.columns(touched, covered)
            scored.append((self.score(kept, count, target), order, cuts, kept))
        scored.sort(key=lambda item: (item[0], item[1]))
        _, _, cuts, kept = scored[0]
        if self.lookahead and self.completions < self.budget:
            best = None
            for score, order, option, columns in scored[:self.lookahead]:
                if score[0] == 2:
                    break
                children = self._regions(region, rules, option, columns)
                stored = self._stored_below(children, depth + 1, hurry)
                if best is None or stored < best[0]:
                    best = (stored, option, columns)
            if best is not None and best[0] < INFINITE:
                _, cuts, kept = best
        return list(cuts), self._regions(region, rules, cuts, kept)

    def _regions(self, region, rules, cuts, columns):
        children = []
        for child, rows in enumerate(columns):
            masks = list(region[0])
            values = list(region[1])
            shift_total = 0
            for cut in reversed(cuts):
                shift = self.widths[cut.field] - cut.offset - cut.width
                bits = (child >> shift_total) & ((1 << cut.width) - 1)
                masks[cut.field] |= ((1 << cut.width) - 1) << shift
                values[cut.field] |= bits << shift
                shift_total += cut.width
            members = [position for row, position in enumerate(rules) if rows >> row & 1]
            children.append(((tuple(masks), tuple(values)), members))
        return children

    def score(self, columns, count, target):
        largest = max(rows.bit_count() for rows in columns)
        if largest <= target:
            return (0, self.space(columns), largest)
        return (1 + (largest >= count), largest, self.space(columns))

    def space(self, columns):
        """Rules that the children are expected to store: equal children once, a child over the block limit grown
        by the growth factor."""
        total = 0.0
        for rows in set(columns):
            size = rows.bit_count()
            total += size * (self.growth if size > self.block_rules else 1.0)
        return total

    # lookahead

    def _stored_below(self, children, depth, hurry):
        """Rules that the subtrees of a node's children store when each is cut without lookahead, or INFINITE when
        one of them runs out of levels."""
        if self.twin is None:
            # a builder without lookahead on the same rules, with its own subtrees and retries
            self.twin = TreeBuilder.__new__(TreeBuilder)
            self.twin.__dict__.update(self.__dict__)
            self.twin.lookahead = 0
            self.twin.memo = {}
            self.twin.retries = self.retries_given
        seen = set()
        total = 0
        for child_region, members in children:
            rules = tuple(self.prune(child_region, members))
            if rules in seen:
                continue
            seen.add(rules)
            key = (child_region, rules, depth, hurry)
            stored = self.costs.get(key)
            if stored is None:
                self.completions += 1
                try:
                    item = self.twin._build(child_region, list(rules), depth, hurry)
                except AclFitError:
                    stored = INFINITE
                else:
                    stored = sum(len(leaf.rules) for leaf in subtree_leaves(item))
                self.costs[key] = stored
            total += stored
        return total


def subtree_leaves(item):
    """Distinct leaves below a tree item."""
    leaves = []
    seen = set()
    pending = [item]
    while pending:
        item = pending.pop()
        if item is None or id(item) in seen:
            continue
        seen.add(id(item))
        if isinstance(item, Leaf):
            leaves.append(item)
        else:
            pending.extend(item.children)
    return leaves


def stored_rules(tree):
    return sum(len(leaf.rules) for leaf in tree.leaves)


def build_tree(acl, ident=None, **options):
    """The tree of the plain cuts, or the one chosen by lookahead when that stores fewer rules. A list that the
    plain cuts cannot fit is refused without lookahead, which would rarely rescue it at many times the cost."""
    lookahead = options.pop("lookahead", LOOKAHEAD)
    plain = TreeBuilder(acl, ident, lookahead=0, **options).build()
    if not lookahead or not plain.nodes:
        return plain
    try:
        chosen = TreeBuilder(acl, ident, lookahead=lookahead, **options).build()
    except AclFitError:
        return plain
    return chosen if stored_rules(chosen) < stored_rules(plain) else plain


# blocks

def merge_blocks(sets, limit=BLOCK_RULES_MAX):
    """Blocks (sets of list positions) such that every given set lies inside one of them, built greedily."""
    blocks = []
    for members in sorted(set(sets), key=lambda item: (-len(item), sorted(item))):
        if any(members <= block for block in blocks):
            continue
        best = None
        for index, block in enumerate(blocks):
            union = len(block | members)
            if union <= limit and (best is None or union - len(block) < best[0]):
                best = (union - len(block), index)
        if best is not None and best[0] < len(members):
            blocks[best[1]] = blocks[best[1]] | members
        else:
            blocks.append(members)
    return blocks


class Segment:
    __slots__ = ("owner", "rules", "blocks")

    def __init__(self, owner, rules):
        self.owner = owner
        self.rules = list(rules)
        self.blocks = [tuple(rules)]


def is_run(rules, block):
    if block[0] not in rules:
        return False
    start = rules.index(block[0])
    return tuple(rules[start:start + len(block)]) == tuple(block)


class RuleRam:
    """Blocks placed in the rule RAM, each a run of consecutive banks in one row. The blocks of one tree gather into
    segments, runs of its rules in list order: a block that is a run of a segment is not stored again, and a
    segment may take the rules that a block lacks when every block already in it stays a run. Segments then go
    into rows, the longest first, each into the fullest row that takes it."""

    def __init__(self, banks=BLOCK_RULES_MAX):
        self.banks = banks
        self.segments = []
        self.holding = {}  # rule -> segments that hold it
        self.placed = {}  # block -> segment
        self.rows = []  # rules per row, in bank order
        self.spots = {}  # id(segment) -> (row, first bank)

    @property
    def stored(self):
        return sum(len(segment.rules) for segment in self.segments)

    def add(self, block, owner, order):
        """Place a block of tree owner, whose rules stand at positions order[rule] of its list."""
        block = tuple(block)
        if block in self.placed:
            return
        for segment in self.holding.get(block[0], ()):
            if is_run(segment.rules, block):
                segment.blocks.append(block)
                self.placed[block] = segment
                return
        best = None
        for segment in {id(segment): segment for rule in block for segment in self.holding.get(rule, ())}.values():
            if segment.owner != owner:
                continue
            merged = sorted(set(segment.rules) | set(block), key=order.__getitem__)
            growth = len(merged) - len(segment.rules)
            if len(merged) > self.banks or growth >= len(block) or (best is not None and growth >= best[0]):
                continue
            if all(is_run(merged, item) for item in segment.blocks + [block]):
                best = (growth, segment, merged)
        if best is None:
            segment = Segment(owner, block)
            self.segments.append(segment)
        else:
            _, segment, merged = best
            segment.rules = merged
            segment.blocks.append(block)
        for rule in segment.rules:
            holders = self.holding.setdefault(rule, [])
            if segment not in holders:
                holders.append(segment)
        self.placed[block] = segment

    def pack(self):
        self.rows = []
        room = []
        for segment in sorted(self.segments, key=lambda item: -len(item.rules)):
            fits = [row for row, free in enumerate(room) if free >= len(segment.rules)]
            if fits:
                row = min(fits, key=lambda item: (room[item], item))
            else:
                row = len(self.rows)
                self.rows.append([])
                room.append(self.banks)
            self.spots[id(segment)] = (row, len(self.rows[row]))
            self.rows[row].extend(segment.rules)
            room[row] -= len(segment.rules)

    def spot(self, block):
        """(row, first bank) of a placed block, after pack()."""
        block = tuple(block)
        segment = self.placed[block]
        row, bank = self.spots[id(segment)]
        return row, bank + segment.rules.index(block[0])


# image

@dataclass
class AclBuild:
    geometry: object
    trees: dict  # (number, family) -> Tree
    starts: dict  # (number, family) -> start level
    image: object  # AclImageData, or None when the ACLs do not fit
    figures: dict
    problems: list


def _tree_load(tree):
    """{relative level: (node words, leaf descriptors)} of a tree before sharing with other trees."""
    load = {}
    for node in tree.nodes:
        nodes, descriptors = load.get(node.depth, (0, 0))
        load[node.depth] = (nodes + 1, descriptors)
    for level, _ in tree.leaf_levels():
        nodes, descriptors = load.get(level, (0, 0))
        load[level] = (nodes, descriptors + 1)
    return load


def choose_starts(trees):
    """Start level of every tree: big trees first, each where the fullest level it touches stays lowest, deeper
    on a tie."""
    usage = [0.0] * LEVELS
    starts = {}
    loads = {ident: _tree_load(tree) for ident, tree in trees.items()}
    order = sorted(trees, key=lambda ident: (-sum(n + d / DESCRIPTORS_PER_WORD for n, d in loads[ident].values()),
                                             ident))
    for ident in order:
        tree = trees[ident]
        load = loads[ident]
        if tree.root is None:
            starts[ident] = 0
            continue
        deepest = max(load)
        best = None
        for start in range(LEVELS - deepest):
            peak = max(usage[start + level] + nodes + descriptors / DESCRIPTORS_PER_WORD
                       for level, (nodes, descriptors) in load.items())
            if best is None or peak <= best[0]:
                best = (peak, start)
        start = best[1]
        starts[ident] = start
        for level, (nodes, descriptors) in load.items():
            usage[start + level] += nodes + descriptors / DESCRIPTORS_PER_WORD
    return starts


def build_acls(acls, geometry=fmt.GEOMETRIES["full"], shared_blocks=False, used_words=None, used_rows=(),
               **options):
    """Trees and image of {(ACL number, family): Acl}, placed around the words ({level: addresses}) and rule rows
    already in use. Problems that keep the ACLs out of the geometry are listed in the result, whose image is then
    None; see build_image for the strict form."""
    used_words = used_words or {}
    free_words = [[word for word in range(geometry.words) if word not in used_words.get(level, ())]
                  for level in range(LEVELS)]
    free_rows = [row for row in range(geometry.rows) if row not in set(used_rows)]

    def word_at(level, index):
        return free_words[level][index] if index < len(free_words[level]) else geometry.words + index

    def row_at(index):
        return free_rows[index] if index < len(free_rows) else geometry.rows + index

    trees = {}
    problems = []
    for ident, acl in sorted(acls.items()):
        if acl.family != ident[1]:
            raise ValueError(f"ACL {ident} holds rules of the other family")
        try:
            trees[ident] = build_tree(acl, ident, **options)
        except AclFitError as error:
            problems.append(str(error))
    starts = choose_starts(trees)

    # rule blocks
    ram = RuleRam()
    runs = []  # (leaf, owner, run of rules that its descriptor names)
    orders = {}
    leaf_instances = 0
    largest_block = 0
    for ident, tree in sorted(trees.items()):
        position = orders[ident] = {rule: index for index, rule in enumerate(tree.rules)}
        if shared_blocks:
            blocks = merge_blocks([frozenset(position[rule] for rule in leaf.rules) for leaf in tree.leaves])
            blocks = [tuple(tree.rules[index] for index in sorted(block)) for block in blocks]
            for block in sorted(blocks, key=len, reverse=True):
                ram.add(block, ident, position)
        for leaf in tree.leaves:
            leaf_instances += len(leaf.rules)
            largest_block = max(largest_block, len(leaf.rules))
            if shared_blocks:
                members = set(leaf.rules)
                block = min((block for block in blocks if members <= set(block)), key=len)
                indices = [index for index, rule in enumerate(block) if rule in members]
                runs.append((leaf, ident, block[indices[0]:indices[-1] + 1]))
            else:
                runs.append((leaf, ident, leaf.rules))
    for leaf, ident, run in sorted(runs, key=lambda item: -len(item[2])):
        ram.add(run, ident, orders[ident])
    ram.pack()
    descriptor_of = {}
    for leaf, _, run in runs:
        row, bank = ram.spot(run)
        descriptor_of[id(leaf)] = fmt.Descriptor(row_at(row), bank, len(run))

    # leaf words, then node words from the bottom level up
    def order(item):
        level, leaf = item
        return level, -len(leaf.rules), [rule.number for rule in leaf.rules]

    descriptors = [dict() for _ in range(LEVELS)]
    for ident, tree in trees.items():
        for level, leaf in sorted(tree.leaf_levels(), key=order):
            slots = descriptors[starts[ident] + level]
            slots.setdefault(descriptor_of[id(leaf)], len(slots))
    words = [dict() for _ in range(LEVELS)]  # data -> address
    node_address = {}
    leaf_words = [-(-len(level) // DESCRIPTORS_PER_WORD) for level in descriptors]

    def reference(level, child):
        if child is None:
            return fmt.empty_ref()
        if isinstance(child, Leaf):
            slot = descriptors[level][descriptor_of[id(child)]]
            return fmt.leaf_ref(word_at(level, slot // DESCRIPTORS_PER_WORD), slot % DESCRIPTORS_PER_WORD)
        return fmt.node_ref(node_address[id(child)])

    for level in range(LEVELS - 1, -1, -1):
        for ident, tree in sorted(trees.items()):
            for node in tree.nodes:
                if starts[ident] + node.depth != level:
                    continue
                refs = [reference(level + 1, child) for child in node.children]
                data = fmt.node_word([fmt.NodeCut(cut.field, cut.offset, cut.width) for cut in node.cuts], refs)
                address = words[level].setdefault(data, word_at(level, leaf_words[level] + len(words[level])))
                node_address[id(node)] = address

    figures = {
        "node words": [len(level) for level in words],
        "leaf words": leaf_words,
        "rows": len(ram.rows),
        "stored rules": ram.stored,
        "leaf rules": leaf_instances,
        "largest block": largest_block,
        "tree rules": sum(len(tree.rules) for tree in trees.values()),
        "rules": sum(len(acl.rules) for acl in acls.values()),
        "catch-alls": sum(1 for tree in trees.values() if tree.catch_all is not None),
    }
    for level in range(LEVELS):
        used = figures["node words"][level] + leaf_words[level]
        if used > len(free_words[level]):
            problems.append(f"ACL level {level} needs {used} words, more than its {len(free_words[level])} free")
    if len(ram.rows) > len(free_rows):
        problems.append(f"the rule RAM needs {len(ram.rows)} rows ({ram.stored} stored rules), more than its "
                        f"{len(free_rows)} free ({BLOCK_RULES_MAX * len(free_rows)} rules)")
    if problems:
        return AclBuild(geometry, trees, starts, None, figures, problems)

    image = fmt.AclImageData(geometry)
    for level in range(LEVELS):
        by_slot = sorted(descriptors[level].items(), key=lambda item: item[1])
        for first in range(0, len(by_slot), DESCRIPTORS_PER_WORD):
            chunk = [descriptor for descriptor, _ in by_slot[first:first + DESCRIPTORS_PER_WORD]]
            image.words[(level, word_at(level, first // DESCRIPTORS_PER_WORD))] = fmt.leaf_word(chunk)
        for data, address in words[level].items():
            image.words[(level, address)] = data
    for row, rules in enumerate(ram.rows):
        for bank, rule in enumerate(rules):
            image.rows[(row_at(row), bank)] = fmt.rule_row(rule)
    for ident, tree in trees.items():
        number, family = ident
        start = starts[ident]
        if isinstance(tree.root, Node):
            ref = fmt.node_ref(node_address[id(tree.root)])
        else:
            ref = reference(start, tree.root)
        image.roots[fmt.root_index(family, number)] = fmt.root_entry(ref, start, tree.catch_all)
    return AclBuild(geometry, trees, starts, image, figures, problems)


def build_image(acls, geometry=fmt.GEOMETRIES["full"], **options):
    """Image of the ACLs, or AclFitError saying why they do not fit."""
    build = build_acls(acls, geometry, **options)
    if build.problems:
        raise AclFitError("; ".join(build.problems))
    return build


def image_commands(image, version=0, roots=True):
    """Commands that load an image into cleared ACL RAMs: rule rows and words posted, then root entries."""
    out = []
    addresses = sorted(row * fmt.BANKS + bank for row, bank in image.rows)
    run = []
    for address in addresses + [None]:
        if run and (address is None or address != run[-1] + 1 or len(run) == cmd.RULE_ROWS_MAX):
            row, bank = divmod(run[0], fmt.BANKS)
            data = [image.rows[divmod(item, fmt.BANKS)] for item in run]
            out.append(cmd.rule_row_write(bank, row, data, version=version, note="rule rows"))
            run = []
        if address is not None:
            run.append(address)
    for level in range(LEVELS):
        run = []
        for address in sorted(word for word_level, word in image.words if word_level == level) + [None]:
            if run and (address is None or address != run[-1] + 1 or len(run) == cmd.ACL_WORDS_MAX):
                out.append(cmd.acl_word_write(level, run[0], [image.words[(level, item)] for item in run],
                                              version=version, note=f"ACL level {level}"))
                run = []
            if address is not None:
                run.append(address)
    for index, entry in sorted(image.roots.items()) if roots else ():
        family, number = divmod(index, fmt.ACL_NUMBERS)
        out.append(cmd.acl_root_write(number, family, entry, version=version, note=f"ACL {number} root"))
    return out


class AclSoftware:
    """The ACL RAMs as software keeps them. An ACL is built into words and rows that no version in force can
    reach, posted, and linked by a committed root entry; the words and rows that the commit unlinks are reused only
    after the completion of a fence posted after it."""

    def __init__(self, geometry=fmt.GEOMETRIES["sim"], **options):
        self.geometry = geometry
        self.options = options
        self.image = fmt.AclImageData(geometry)
        self.owned = {}  # ident -> (words, rows)
        self.unlinked = []  # (words, rows) unlinked since the last fence was posted
        self.fenced = []  # per posted fence, oldest first: (words, rows) free at its completion
        self.trees = {}

    def _used(self):
        words = {}
        rows = set()
        for held_words, held_rows in list(self.owned.values()) + self.unlinked + self.fenced:
            for level, word in held_words:
                words.setdefault(level, set()).add(word)
            rows |= held_rows
        return words, rows

    def place(self, ident, acl, version=0):
        """Commands that make ACL ident hold acl: its rows and words posted, then the root entry committed.
        Raises AclFitError when the free words and rows cannot take it."""
        number, family = ident
        used_words, used_rows = self._used()
        build = build_image({ident: acl}, self.geometry, used_words=used_words, used_rows=used_rows,
                            **self.options)
        commands = image_commands(build.image, version, roots=False)
        entry = build.image.roots[fmt.root_index(family, number)]
        commands.append(cmd.acl_root_write(number, family, entry, version=version, note=f"ACL {number} root"))
        self._retire(ident)
        self.image.words.update(build.image.words)
        self.image.rows.update(build.image.rows)
        self.image.roots[fmt.root_index(family, number)] = entry
        self.owned[ident] = (set(build.image.words), {row for row, _ in build.image.rows})
        self.trees[ident] = build.trees[ident]
        return commands

    def remove(self, ident, version=0):
        number, family = ident
        self._retire(ident)
        self.image.roots[fmt.root_index(family, number)] = 0
        self.trees.pop(ident, None)
        return [cmd.acl_root_write(number, family, 0, version=version, note=f"ACL {number} root emptied")]

    def _retire(self, ident):
        held = self.owned.pop(ident, None)
        if held is not None:
            self.unlinked.append(held)

    def repair(self, row, bank, version=0):
        """A committed write of one rule row with the rule that software holds for it."""
        return cmd.rule_row_write(bank, row, [self.image.rows[(row, bank)]], commit=True, version=version,
                                  note="rule row repair")

    def fence_posted(self):
        words, rows = set(), set()
        for held_words, held_rows in self.unlinked:
            words |= held_words
            rows |= held_rows
        self.fenced.append((words, rows))
        self.unlinked = []

    def fence_completed(self):
        """The oldest posted fence has completed: its unlinked words and rows are free."""
        words, rows = self.fenced.pop(0)
        for place in words:
            self.image.words.pop(place, None)
        for place in [place for place in self.image.rows if place[0] in rows]:
            self.image.rows.pop(place)


# largest unshadowable overlap

def non_redundant(rules):
    """Rules that no earlier rule of the list contains."""
    kept = []
    for rule in rules:
        if not any(other.contains(rule) for other in kept):
            kept.append(rule)
    return kept


def largest_overlap(rules):
    """The largest set of rules that share one point and of which none lies inside an earlier rule of the list,
    with a point that they share. Every region that holds the point holds them all, and none of them covers a
    region that another does not, so a block there needs them all. Boxes that meet pairwise meet in a point, and the
    deepest point can be taken at lower ends, which the search walks field by field."""
    rules = non_redundant(rules)
    boxes = [rule.intervals() for rule in rules]
    order = (DESTINATION, SOURCE, DESTINATION_PORT, SOURCE_PORT, PROTOCOL)
    best = {"members": (), "point": None}
    seen = set()

    def search(members, depth, point):
        if len(members) <= len(best["members"]):
            return
        if depth == len(order):
            best["members"] = members
            best["point"] = point
            return
        index = order[depth]
        options = {}
        for low in sorted({boxes[member][index][0] for member in members}):
            inside = tuple(member for member in members if boxes[member][index][0] <= low <= boxes[member][index][1])
            options.setdefault(inside, low)
        for inside, low in sorted(options.items(), key=lambda item: (-len(item[0]), item[1])):
            if len(inside) <= len(best["members"]):
                break
            if (depth, inside) in seen:
                continue
            seen.add((depth, inside))
            search(inside, depth + 1, point + ((index, low),))

    search(tuple(range(len(rules))), 0, ())
    members = [rules[member] for member in best["members"]]
    point = dict(best["point"]) if best["point"] else {}
    return members, tuple(point.get(index, 0) for index in FIELDS)
