import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import random

import pytest

from omodel.check import compare, route_keys
from omodel.fib import Fib
from omodel.lpm import VersionedLpm
from omodel.routes import FAMILY_WIDTH, IPV4, IPV6
from omodel.shape import SIM, LEVELS, Shape, random_groups, shaped_bins
from omodel.trie import Force
from omodel.walker import Walker, census


def build(force, family=IPV6, width=23, span=None, seed=1, bins=6, entries=(4, 12), shared=0.3, vrf=1):
    rng = random.Random(seed)
    family_width = FAMILY_WIDTH[family]
    span = span or (width, family_width)
    groups = {IPV4: [(16, 32), None, None, None], IPV6: [(23, 128), None, None, None]}
    groups[family] = [(width, family_width), None, None, None]
    widths = {IPV4: 16, IPV6: 23}
    widths[family] = width
    routes = shaped_bins(rng, vrf, family, width, span, force, SIM.tile_words, bins, entries, shared)
    assert routes, "no bin could be built under the knobs"
    fib = Fib(routes, SIM, shape=Shape(width=widths, groups=groups), force=force)
    image = fib.image()
    keys = []
    for item in routes:
        keys += route_keys(item, rng, 4)
    assert compare(Walker(image), VersionedLpm(routes), keys, [0]) == []
    return fib, census(image)


def nodes(found):
    return [item for item in found if item["kind"] == "node"]


def leaves(found):
    return [item for item in found if item["kind"] == "leaf"]


@pytest.mark.parametrize("stride", range(1, 11))
def test_forced_stride(stride):
    family, width = (IPV4, 16) if stride >= 9 else (IPV6, 20)
    span = (width, min(FAMILY_WIDTH[family], width + stride + 6))
    force = Force(stride=stride, leaf_entries=2)
    _, found = build(force, family, width, span, seed=stride, entries=(3, min(12, 2 + 2 ** stride)))
    assert nodes(found)
    assert {item["stride"] for item in nodes(found)} == {stride}


@pytest.mark.parametrize("counts", [(0, 0), (1, 0), (0, 1), (2, 3), (5, 5), (5, 0), (0, 5), (3, 4)])
def test_forced_snm(counts):
    force = Force(stride=6, snm=counts, leaf_entries=3)
    _, found = build(force, IPV6, 23, (23, 40), seed=sum(counts), entries=(4, 12))
    assert nodes(found)
    assert {(item["ltoh"], item["htol"]) for item in nodes(found)} == {counts}


@pytest.mark.parametrize("packing", [1, 2, 4])
def test_forced_packing(packing):
    force = Force(stride=3, packing=packing, leaf_entries=1)
    _, found = build(force, IPV4, 16, (20, 24), seed=packing, entries=(2, 6))
    assert nodes(found)
    assert {item["packing"] for item in nodes(found)} == {packing}
    children = [item for item in leaves(found) if not item["root"]]
    assert children and {item["packing"] for item in children} == {packing}


@pytest.mark.parametrize("size", range(1, 13))
def test_forced_leaf_size(size):
    per_word = -(-size // 4)
    force = Force(leaf_entries=size, word_entries=per_word, packing=1)
    _, found = build(force, IPV6, 23, (24, 64), seed=size, entries=(size, size), bins=8)
    counts = {(item["entries"], item["words"]) for item in leaves(found)}
    assert (size, -(-size // per_word)) in counts
    assert all(item["entries"] <= size and item["words"] <= 4 for item in leaves(found))


def test_widest_suffix():
    force = Force(leaf_offset=1, packing=1)
    _, found = build(force, IPV6, 8, (120, 128), seed=5, entries=(1, 4))
    widths = {item["width"] for item in leaves(found)}
    assert 127 in widths
    assert max(widths) <= 127


@pytest.mark.parametrize("start", range(LEVELS))
def test_forced_start_level(start):
    force = Force(start=start, leaf_entries=4)
    _, found = build(force, IPV6, 23, (24, 48), seed=start, entries=(1, 10))
    roots = [item for item in found if item["root"]]
    assert roots
    for item in roots:
        depth = max(other["level"] + other.get("words", 1) for other in found
                    if other["slot"] == item["slot"] and other["engine"] == item["engine"]) - item["start"]
        assert item["start"] == min(start, LEVELS - depth)
    assert any(item["start"] == start for item in roots)


def test_skip_nodes_on_and_off():
    force = Force(leaf_entries=2)
    _, found = build(force, IPV6, 23, (60, 128), seed=9, entries=(3, 8), shared=1.0)
    assert any(item["skip"] for item in nodes(found))
    _, found = build(Force(leaf_entries=2, skip=False), IPV6, 23, (60, 128), seed=9, entries=(3, 8), shared=1.0)
    assert nodes(found) and not any(item["skip"] for item in nodes(found))


def test_random_groups_cover_every_length():
    rng = random.Random(3)
    for active in range(1, 5):
        for width, family_width in ((8, 32), (24, 32), (16, 128)):
            groups = random_groups(rng, width, family_width, active)
            spans = sorted(span for span in groups if span is not None)
            assert len(spans) == active
            assert spans[0][0] == width and spans[-1][1] == family_width
            assert all(left[1] + 1 == right[0] for left, right in zip(spans, spans[1:]))
