import random

from omodel import image
from omodel.trie import Builder, Node
from omodel.walker import Image, Walker, child_index


def test_worked_example_child_index():
    expected = [0, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 9, 10, 10, 10, 10]
    assert [child_index(c, [1, 2, 3], [9, 10, 12]) for c in range(16)] == expected
    assert child_index(10, [1, 2, 3], [9, 10, 12]) == 9
    assert len(set(expected)) == 11


def test_zero_counts_are_a_plain_multibit_node():
    assert [child_index(c, [], []) for c in range(32)] == list(range(32))
    assert [child_index(c, [], [6]) for c in range(8)] == [0, 1, 2, 3, 4, 5, 6, 6]
    assert [child_index(c, [1], []) for c in range(8)] == [0, 0, 1, 2, 3, 4, 5, 6]


def test_worked_example_through_an_encoded_node():
    # eleven one-entry leaves below a stride-4 node at offset 28, child k answering result 100 + k
    tiles = 1 << 4
    words = {}
    node = image.node_word(4, 28, [1, 2, 3], [9, 10, 12], 1, image.pointer(2, 40))
    words[(0, 1, 7)] = node
    for child in range(11):
        words[(1, 2, 40 + child)] = image.leaf_first_word([(0, 0, 100 + child)], 32, 0)
    tile_map = [[0] * tiles for _ in range(8)]
    walk = Walker(Image(4, 10, 14, 12, {0: 16, 1: 23}, tile_map, words))
    descriptor = image.root_descriptor(image.ROOT_NODE, 0, 1, 0, image.pointer(1, 7))
    for region in range(16):
        key = region << (128 - 32)
        assert walk.walk(0, descriptor, key) == (0, 100 + child_index(region, [1, 2, 3], [9, 10, 12]))
    assert walk.walk(0, descriptor, 10 << 96) == (0, 109)


def _blocks(node):
    """Region ranges of the children as the builder meant them, from the SNM arrays."""
    count = 1 << node.stride
    low = []
    start = 0
    for last in node.ltoh:
        low.append((start, last))
        start = last + 1
    high_starts = node.htol
    middle_end = high_starts[0] if high_starts else count
    middle = [(region, region) for region in range(start, middle_end)]
    high = [(first, (high_starts[index + 1] - 1 if index + 1 < len(high_starts) else count - 1))
            for index, first in enumerate(high_starts)]
    return low + middle + high


def _nodes(tree):
    if isinstance(tree, Node):
        yield tree
        for child in tree.children:
            yield from _nodes(child)


def test_builder_arrays_agree_with_the_child_index_rule():
    rng = random.Random(11)
    builder = Builder(1024)
    checked = 0
    for trial in range(300):
        base = rng.getrandbits(23) << 105
        entries = []
        for _ in range(rng.randrange(13, 120)):
            length = rng.choice((32, 40, 44, 48, 48, 48, 56))
            cluster = rng.choice((0, 1, 2)) << (128 - 26)
            value = (base | cluster | (rng.getrandbits(105) & ((1 << 102) - 1))) >> (128 - length) << (128 - length)
            entries.append((value, length, rng.randrange(1 << 20)))
        entries = list({(value, length): (value, length, result) for value, length, result in entries}.values())
        tree = builder.build(entries, 23, 23, 8)
        for node in _nodes(tree):
            blocks = _blocks(node)
            assert len(blocks) == len(node.children)
            for index, (first, last) in enumerate(blocks):
                size = last - first + 1
                assert size & (size - 1) == 0 and first % size == 0
                for region in range(first, last + 1):
                    assert child_index(region, node.ltoh, node.htol) == index
            assert len(node.ltoh) <= 5 and len(node.htol) <= 5
            checked += 1
    assert checked > 300
