import copy
import random

import pytest

from omodel import commands as cmd
from omodel import image
from omodel.check import compare, device_for, route_keys, run_batches, sample_keys
from omodel.fib import Fib
from omodel.lpm import VersionedLpm
from omodel.routes import FAMILY_WIDTH
from omodel.shape import SIM
from omodel.streams import (incremental_stream, leaf_commit_batches, leaf_commit_changes, leaf_commit_stream,
                            relink_stream)
from omodel.tablegen import generate_table
from omodel.trie import Node
from omodel.updates import Planner, initial_load
from omodel.walker import Walker


def loaded(seed, ipv6=4000, ipv4=1500):
    routes = generate_table(ipv6=ipv6, ipv4=ipv4, vrfs=2, seed=seed)
    fib = Fib(routes, SIM, seed=seed)
    lpm = VersionedLpm(routes)
    device = device_for(fib)
    keys = sample_keys(routes, random.Random(seed), 300)
    assert run_batches(device, initial_load(fib), lpm, keys, strict=False) == ([], [])
    return routes, fib, lpm, device, keys


def written_words(batch):
    words = set()
    for command in batch.commands:
        if command.opcode == cmd.OP_NODE:
            header = command.beats[0]
            for index in range((header >> 8) & 0xF):
                field = (header >> (24 + 29 * index)) & ((1 << 29) - 1)
                level, tile, first = field & 0xF, (field >> 4) & 0xF, (field >> 8) & 0x3FF
                for step in range(((field >> 18) & 0x3FF) + 1):
                    words.add((level, image.pointer(tile, first + step)))
    return words


def garbage(words, rng, version):
    data = {}
    for level, target in words:
        tile, word = image.pointer_fields(target)
        data[(level, tile, word)] = rng.getrandbits(256)
    batch = cmd.Batch(base_version=version, last_version=version)
    for targets in cmd.node_targets(data, beats_max=64):
        batch.commands.append(cmd.node_write(targets, version=version, note="reuse"))
    batch.commands.append(cmd.fence(99, version=version))
    return batch


def node_root(fib):
    for item in fib.bins.values():
        for engine in range(4):
            root = item.roots[engine]
            tree = item.trees[engine]
            if (root is not None and root[0] == image.ROOT_NODE and isinstance(tree, Node) and tree.packing == 1
                    and len(item.entries[engine]) >= 3):
                return item, engine
    raise AssertionError("no bin with a node root")


def bin_keys(fib, item, rng, count):
    width = FAMILY_WIDTH[item.family]
    host = width - fib.shape.width[item.family]
    return [(item.vrf, item.family, (item.bits << host) | rng.getrandbits(host)) for _ in range(count)]


def test_relink_keeps_the_relinked_block():
    routes, fib, lpm, device, keys = loaded(31)
    rng = random.Random(31)
    planner = Planner(fib)
    item, engine = node_root(fib)
    batch, block, x_word, y_word, _ = relink_stream(planner, lpm, item, engine)
    freed = set(planner.released[-1])
    assert x_word in freed
    assert not freed & set(block)
    assert set(block) <= set(planner.kept[-1][1])

    watched = keys[:50] + bin_keys(fib, item, rng, 200)
    assert run_batches(device, [batch], lpm, watched) == ([], [])
    assert compare(Walker(device.image), lpm, watched, [lpm.latest]) == []

    # what the fence freed is reused at once; had the block been freed, the bin's keys would change answers
    spoiled = copy.deepcopy(device)
    assert run_batches(device, [garbage(freed, rng, lpm.latest)], lpm, watched) == ([], [])
    run_batches(spoiled, [garbage(freed | set(block), rng, lpm.latest)], lpm, watched, strict=False)
    assert compare(Walker(spoiled.image), lpm, watched, [lpm.latest])


def test_incremental_stream_is_hitless():
    routes, fib, lpm, device, keys = loaded(32)
    rng = random.Random(32)
    planner = Planner(fib)
    batches, updates = incremental_stream(planner, lpm, rng, 160, routes, fence_every=16)
    assert all(add == (route.ident in fib.routes) for add, route in updates[-20:] if route.ident in fib.routes)
    fences = [command for batch in batches for command in batch.commands if command.opcode == cmd.OP_FENCE]
    assert len(fences) >= len(updates) // 16
    notes = {command.note for batch in batches for command in batch.commands}
    assert {"commit in place", "changed part", "bin record"} <= notes
    watched = keys[:40]
    for add, route in updates:
        watched += route_keys(route, rng, 1)
    errors, mismatches = run_batches(device, batches, lpm, watched)
    assert errors == [] and mismatches == []
    assert compare(Walker(device.image), lpm, sample_keys(routes, rng, 500) + watched, [lpm.latest]) == []


@pytest.mark.parametrize("lag", [1, 8])
def test_lagged_frees_wait_their_batches(lag):
    routes, fib, lpm, device, keys = loaded(33)
    rng = random.Random(33)
    planner = Planner(fib, lag=lag)
    batches, updates = incremental_stream(planner, lpm, rng, 160, routes, fence_every=8)
    released = planner.released[-len(batches):]
    assert any(released)
    for number in range(len(batches)):
        freed = set(released[number])
        for later in range(number + 1, min(number + lag + 1, len(batches))):
            assert not written_words(batches[later]) & freed
    assert run_batches(device, batches, lpm, keys[:60]) == ([], [])
    assert compare(Walker(device.image), lpm, keys, [lpm.latest]) == []


def test_streams_take_results_and_a_step_ahead_of_each_batch():
    routes, fib, lpm, device, keys = loaded(35)
    rng = random.Random(35)
    planner = Planner(fib)
    results = (0x12345, 0x54321, 0xABCDE)
    opened = []

    def before(planner):
        opened.append((len(planner.batches), lpm.latest))

    closed = len(planner.batches)
    start = lpm.latest
    batches, updates = incremental_stream(planner, lpm, rng, 40, routes, fence_every=16,
                                          result=lambda: results[rng.randrange(3)], before=before)
    assert opened == [(closed, start), (closed + 1, start + 16), (closed + 2, start + 32)] and len(batches) == 3
    assert all(route.result in results for add, route in updates if add)
    assert any(not add for add, _ in updates)
    watched = keys[:40]
    for _, route in updates:
        watched += route_keys(route, rng, 1)
    assert run_batches(device, batches, lpm, watched) == ([], [])

    # leaf commits planned a batch at a time, each batch only when it is asked for
    changes = leaf_commit_changes(fib, rng, 40, result=lambda: results[rng.randrange(3)])
    assert len(changes) == 40 and all(route.result in results for _, route in changes)
    taken = 0
    folded = 0
    closed = len(planner.batches)
    for made, part, first, merged in leaf_commit_batches(planner, lpm, changes, 16):
        assert len(made) == 1 and planner.batches[closed:] == made
        closed += 1
        assert part == changes[taken:taken + 16] and first + len(part) - 1 == lpm.latest
        taken += len(part)
        folded += merged
        versions = set()
        for command in made[0].commands:
            versions.update(getattr(command, "versions", None) or [command.version])
        assert set(range(first, first + len(part))) <= versions
        assert run_batches(device, made, lpm, watched) == ([], [])
    assert taken == 40 and folded > 0


def test_leaf_commit_stream_spreads_in_place_commits():
    routes, fib, lpm, device, keys = loaded(34, ipv6=6000, ipv4=2000)
    rng = random.Random(34)
    planner = Planner(fib)
    batches, updates, merged, first = leaf_commit_stream(planner, lpm, rng, 200, fence_every=64)
    assert len(updates) == 200 and merged == 200
    places = set()
    commits = 0
    for batch in batches:
        for command in batch.commands:
            if command.opcode == cmd.OP_FENCE:
                continue
            assert command.opcode == cmd.OP_NODE
            header = command.beats[0]
            count = (header >> 8) & 0xF
            assert 1 <= count <= 4 and len(command.beats) == count + 1
            levels = []
            for index in range(count):
                field = (header >> (24 + 29 * index)) & ((1 << 29) - 1)
                assert field >> 28 & 1
                levels.append(field & 0xF)
            assert len(set(levels)) == count
            commits += count
            places.update(levels)
    assert commits == 200
    assert len(places) >= 4
    watched = keys[:40]
    for _, route in updates:
        watched += route_keys(route, rng, 1)
    assert run_batches(device, batches, lpm, watched) == ([], [])
