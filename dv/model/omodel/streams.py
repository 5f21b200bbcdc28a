"""Update streams for rate and ordering tests, and the relink stream of the reuse rule."""

from . import commands as cmd
from . import image
from .check import random_updates
from .routes import FAMILY_WIDTH, KEY_BITS, Route
from .trie import BuildError, Leaf, Node

COMMITS_PER_COMMAND = 4


def incremental_changes(planner, lpm, rng, count, routes, result=None):
    """count route inserts and withdrawals against the latest version, one change per route, as software issues
    them. result, when given, draws the result index of every added or changed route."""
    updates = []
    planned = set()
    while len(updates) < count:
        for add, route in random_updates(lpm, rng, count - len(updates), routes):
            ident = route.ident
            if add and ident in planned:
                continue
            if not add or ident not in planner.fib.routes:
                updates.append((add, route))
                planned.add(ident)
    updates = _distinct(updates)
    if result is not None:
        updates = [(add, route._replace(result=result()) if add else route) for add, route in updates]
    return updates


def _distinct(updates):
    """One change per route, so that no change depends on another planned with it."""
    seen = set()
    distinct = []
    for add, route in updates:
        if route.ident not in seen:
            seen.add(route.ident)
            distinct.append((add, route))
    return distinct


def planned_batches(planner, lpm, changes, fence_every, before=None):
    """Plan changes one batch of fence_every at a time, as the caller asks for them. before(planner), when given,
    runs ahead of each batch's changes, so that it can put commands of its own into the open batch. Yields the
    batches closed, the batch's changes and the version of its first change."""
    for start in range(0, len(changes), fence_every):
        part = changes[start:start + fence_every]
        if before is not None:
            before(planner)
        first = lpm.latest + 1
        made = len(planner.batches)
        planner.apply(part, lpm, fence_every=fence_every)
        yield planner.batches[made:], part, first


def incremental_stream(planner, lpm, rng, count, routes, fence_every=16, result=None, before=None):
    """Route inserts and withdrawals as software issues them: new parts posted, in-place commits, records, and a
    fence every fence_every changes. Returns the new batches and the changes."""
    updates = incremental_changes(planner, lpm, rng, count, routes, result)
    batches = []
    for made, _, _ in planned_batches(planner, lpm, updates, fence_every, before):
        batches += made
    return batches, updates


def leaf_sites(fib):
    """(level, engine, item, leaf) of every leaf that a route change rewrites in place as one word: full-word
    leaves without continuation words below a node or at a root, and packed leaves below a node. Leaves of trees
    that hold any route in more than one leaf are left out, since changing such a route rewrites them all."""
    sites = []
    for item in fib.bins.values():
        for engine in range(4):
            root = item.roots[engine]
            tree = item.trees[engine]
            if root is None or tree is None or root[2] > 1:
                continue
            found = []
            seen = {}
            stack = [(tree, root[1], True, False)]
            while stack:
                node, level, at_root, packed = stack.pop()
                if isinstance(node, Leaf):
                    for value, length, _ in node.entries:
                        seen[(value, length)] = seen.get((value, length), 0) + 1
                    single = not node.chain and len(node.words) == 1
                    if packed or (single and not (at_root and node.slot_packing() > 1)):
                        found.append((level, engine, item, node))
                    continue
                for child in node.children:
                    stack.append((child, level + 1, False, node.packing > 1))
            if all(count == 1 for count in seen.values()):
                sites += found
    return sites


def leaf_commit_changes(fib, rng, count, result=None):
    """Result changes of count routes in single-word leaves, round robin over levels and over the engines of each
    level. result, when given, draws each new result index."""
    by_place = {}
    for level, engine, item, leaf in leaf_sites(fib):
        width = FAMILY_WIDTH[item.family]
        for value, length, _ in leaf.entries:
            ident = (item.vrf, item.family, length, value >> (KEY_BITS - width))
            if ident in fib.routes:
                by_place.setdefault((level, engine), []).append(ident)
    places = sorted(by_place)
    rng.shuffle(places)
    places.sort(key=lambda place: place[0])
    order = []
    queues = {place: list(by_place[place]) for place in places}
    for queue in queues.values():
        rng.shuffle(queue)
    levels = sorted({level for level, _ in places})
    touched = set()
    turn = 0
    while len(order) < count and any(queues.values()):
        level = levels[turn % len(levels)]
        turn += 1
        candidates = [place for place in places if place[0] == level and queues[place]]
        if not candidates:
            continue
        place = candidates[rng.randrange(len(candidates))]
        ident = queues[place].pop()
        if ident in touched:
            continue
        touched.add(ident)
        order.append((True, Route(*ident[:4], result() if result is not None else rng.randrange(1 << 20))))
    return order


def leaf_commit_batches(planner, lpm, changes, fence_every, before=None):
    """planned_batches for leaf commits: consecutive commits at different levels of each batch share a node
    command of up to four commit targets, each with its own version. Also yields the commits merged."""
    for made, part, first in planned_batches(planner, lpm, changes, fence_every, before):
        merged = sum(_merge_commits(batch) for batch in made)
        yield made, part, first, merged


def leaf_commit_stream(planner, lpm, rng, count, fence_every=64, result=None, before=None):
    """Result changes of routes in single-word leaves, spread round robin over levels and engines. Each change is
    one in-place commit, and consecutive commits at different levels share a node command of up to four commit
    targets, each with its own version. Returns the batches, the changes, the number of commits merged and the
    version of the first change."""
    order = leaf_commit_changes(planner.fib, rng, count, result)
    first_version = lpm.latest + 1
    batches = []
    merged = 0
    for number, (made, _, first, folded) in enumerate(leaf_commit_batches(planner, lpm, order, fence_every,
                                                                           before)):
        if number == 0:
            first_version = first
        batches += made
        merged += folded
    return batches, order, merged, first_version


def single_commit(command):
    if command.opcode != cmd.OP_NODE or len(command.beats) != 2:
        return None
    header = command.beats[0]
    if (header >> 8) & 0xF != 1 or not (header >> (24 + 28)) & 1:
        return None
    field = (header >> 24) & ((1 << 29) - 1)
    return field & 0xF, (field >> 4) & 0xF, (field >> 8) & 0x3FF, command.beats[1]


def _merge_commits(batch):
    """Fold runs of one-commit node commands into commands of up to four commits at distinct levels."""
    out = []
    group = []

    def flush():
        if not group:
            return
        if len(group) == 1:
            out.append(group[0][1])
        else:
            targets = [(level, tile, word, [data], True) for (level, tile, word, data), _ in group]
            merged = cmd.node_write(targets, version=group[-1][1].version, note="in-place commits")
            merged.versions = [command.version for _, command in group]
            out.append(merged)
        group.clear()

    folded = 0
    for command in batch.commands:
        target = single_commit(command)
        if target is None:
            flush()
            out.append(command)
            continue
        if len(group) == COMMITS_PER_COMMAND or any(other[0][0] == target[0] for other in group):
            flush()
        group.append((target, command))
        folded += 1
    flush()
    batch.commands = out
    return folded


def ecmp_stream(planner, rng, count, fence_every=8, in_place_share=0.5, empty_share=0.05, numbers=None):
    """Group changes as software makes them: a group given new members and weights make-before-break (a posted
    block, the committed entry, the old block freed after the fence), emptied or filled again, or one word of a
    group rewritten in place by a committed write carrying both its slots. A fence every fence_every changes.
    numbers limits the groups changed (the planner's groups by default). Returns the new batches."""
    from . import ecmp

    made = len(planner.batches)
    numbers = sorted(numbers if numbers is not None else planner.groups)
    changes = 0
    while changes < count:
        number = numbers[rng.randrange(len(numbers))]
        group = planner.groups.get(number)
        if group is not None and group.size and rng.random() < in_place_share:
            planner.move_member(number)
        else:
            size = 0 if rng.random() < empty_share else ecmp.random_size(rng)
            while size and (size + 1) // 2 > planner.free_words():
                size //= 2
            members = ecmp.random_members(rng, size) if size else []
            if planner.place(number, members, note="group change") is None:
                # the free words are split up: the fence lets the blocks it holds go, and a new size is drawn
                planner.close()
                continue
        changes += 1
        if changes % fence_every == 0:
            planner.close()
    planner.close()
    return planner.batches[made:]


def relink_stream(planner, lpm, item, engine):
    """The relink case of the reuse rule as one batch: the bin's root node X links block L; Y, a copy of X, is
    posted; X is rewritten in place as a leaf holding part of the bin's routes, which unlinks L; the record then
    moves the root to Y, which links L again; a fence ends the batch. Returns the batch, the words of L, X and Y,
    and the changes of the two versions."""
    fib = planner.fib
    kind, level, packing, slot, x_target = item.roots[engine]
    tree = item.trees[engine]
    if not isinstance(tree, Node) or kind != image.ROOT_NODE:
        raise ValueError("the relink stream needs a node root")
    width = fib.shape.width[item.family]
    entries = sorted(item.entries[engine], key=lambda entry: (entry[1], entry[0]))
    leaf = None
    for keep in range(min(len(entries) - 1, 12), 0, -1):
        try:
            built = fib.tree_builder.build(entries[:keep], width, width, 1)
        except BuildError:
            continue
        if isinstance(built, Leaf) and len(built.words) == 1:
            leaf = built
            break
    if leaf is None:
        raise ValueError("no part of the bin's routes fits one leaf word")
    family_width = FAMILY_WIDTH[item.family]
    dropped = [Route(item.vrf, item.family, length, value >> (KEY_BITS - family_width), result)
               for value, length, result in entries[keep:]]

    y_target = fib.memory.alloc(level, engine, 1)
    if y_target is None:
        raise ValueError("no free word for Y")
    x_word = fib.words[(level, x_target)]
    tile, word = image.pointer_fields(tree.base)
    block = [(level + 1, image.pointer(tile, word + index)) for index in range(tree.child_words())]

    planner.version = lpm.latest
    planner.batch.base_version = planner.batch.last_version = lpm.latest
    y_tile, y_word = image.pointer_fields(y_target)
    planner.emit(cmd.node_write([(level, y_tile, y_word, [x_word], False)], note="copy of X"))

    removal = [(False, route) for route in dropped]
    planner.version = lpm.commit(removal)
    out = {}
    fib._encode_word(leaf, level, x_target, out)
    x_tile, x_word_index = image.pointer_fields(x_target)
    planner.emit(cmd.node_write([(level, x_tile, x_word_index, [out[(level, x_target)]], True)],
                                note="X in place as a leaf"))
    planner.unlink(level + 1, tree.base, tree.child_words())

    restore = [(True, route) for route in dropped]
    planner.version = lpm.commit(restore)
    item.roots[engine] = (kind, level, packing, slot, y_target)
    fib.words[(level, y_target)] = x_word
    planner.emit(cmd.record_write(item.slot, fib.record_image(item), note="record to Y"))
    planner.unlink(level, x_target)
    planner.close()
    return planner.batches[-1], block, (level, x_target), (level, y_target), (removal, restore)
