"""Unit tests of om_tnode against tnode_model.py.

A new node and key enter every cycle; the decode appears two cycles later. Expected values come
from the model, and the worked example is also checked against the table of the specification.
"""

import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from tnode_model import KEY_BITS, MERGE_MAX, STRIDE_MAX, Node, child_index, decode, key_bits

CLOCK_NS = 2.5
DECODE_CYCLES = 2
EXAMPLE_LOW = (1, 2, 3)
EXAMPLE_HIGH = (9, 10, 12)
EXAMPLE_INDEX = (0, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 9, 10, 10, 10, 10)


def pad(entries):
    return tuple(entries) + (0,) * (MERGE_MAX - len(entries))


def key_with(rng, offset, stride, value):
    """A random key whose positions offset .. offset + stride - 1 hold value."""
    key = rng.getrandbits(KEY_BITS)
    shift = KEY_BITS - offset - stride
    mask = ((1 << stride) - 1) << shift
    return (key & ~mask) | (value << shift)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.tile_bits = int(dut.TILE_BITS.value)
        self.word_bits = int(dut.WORD_BITS.value)
        self.pending = deque()
        self.cycle = 0
        self.checked = 0
        self.reasons = Counter()

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.tnode_valid.value = 0
        dut.tnode_word.value = 0
        dut.tnode_key.value = 0
        dut.tnode_last_level.value = 0
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        await Timer(3 * CLOCK_NS, unit="ns")
        await FallingEdge(dut.clk)
        assert int(dut.tnode_out_valid.value) == 0, "decode valid set in reset"
        dut.rst_n.value = 1

    def check(self):
        """Check every decode due at the outputs now."""
        while self.pending and self.pending[0][0] == self.cycle:
            self.check_one(*self.pending.popleft()[1:])

    def check_one(self, valid, node, key, last, expected, note):
        dut = self.dut
        got_valid = int(dut.tnode_out_valid.value)
        assert got_valid == valid, f"{note}: out valid {got_valid}, expected {valid}"
        if not valid:
            assert int(dut.tnode_fmt_err.value) == 0, f"{note}: format error without a node"
            return
        got_err = int(dut.tnode_fmt_err.value)
        assert got_err == int(expected.error), (
            f"{note}: format error {got_err}, expected {int(expected.error)} ({expected.reason}) for {node}")
        if not expected.error:
            ptr = int(dut.tnode_child_ptr.value)
            pack = int(dut.tnode_child_pack.value)
            slot = int(dut.tnode_child_slot.value)
            assert (ptr, pack, slot) == (expected.ptr, expected.packing, expected.slot), (
                f"{note}: child ptr {ptr:#x} pack {pack} slot {slot}, expected ptr {expected.ptr:#x} "
                f"pack {expected.packing} slot {expected.slot} (index {expected.index}) for {node}")
        self.reasons[expected.reason or "ok"] += 1
        self.checked += 1

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1

    async def apply(self, node, key, last=False, valid=True, note=""):
        """Drive one cycle and check the decode that is due."""
        dut = self.dut
        self.check()
        dut.tnode_valid.value = int(valid)
        dut.tnode_word.value = node.word()
        dut.tnode_key.value = key
        dut.tnode_last_level.value = int(last)
        expected = decode(node, key, last, self.tile_bits, self.word_bits)
        self.pending.append((self.cycle + DECODE_CYCLES, int(valid), node, key, last, expected, note))
        await self.step()

    async def flush(self):
        """Check every pending decode; the last one stays at the outputs."""
        self.dut.tnode_valid.value = 0
        self.check()
        while self.pending:
            await self.step()
            self.check()


@cocotb.test()
async def worked_example(dut):
    """s = 4, LtoH = 1, 2, 3, HtoL = 9, 10, 12: 16 regions into 11 children."""
    rng = random.Random(5)
    for c in range(16):
        assert child_index(c, pad(EXAMPLE_LOW), 3, pad(EXAMPLE_HIGH), 3) == EXAMPLE_INDEX[c], "model disagrees"
    assert EXAMPLE_INDEX[10] == 9 and max(EXAMPLE_INDEX) + 1 == 11

    bench = Bench(dut)
    await bench.start()
    word_limit = 1 << bench.word_bits
    for packing, per_word in ((0, 1), (1, 2), (2, 4)):
        for offset in (0, 17, 124):
            base = rng.randrange(word_limit - 16)
            node = Node(4, offset, pad(EXAMPLE_LOW), pad(EXAMPLE_HIGH), 3, 3, packing, base,
                        reserved=rng.getrandbits(121))
            for c in range(16):
                key = key_with(rng, offset, 4, c)
                index = EXAMPLE_INDEX[c]
                await bench.apply(node, key, note=f"example c={c} packing {per_word}")
                await bench.flush()
                ptr = int(dut.tnode_child_ptr.value)
                slot = int(dut.tnode_child_slot.value)
                assert int(dut.tnode_fmt_err.value) == 0, f"example c={c}: format error"
                assert ptr == base + index // per_word and slot == index % per_word, (
                    f"example c={c} packing {per_word}: word {ptr - base} slot {slot}, child {index}")
    dut._log.info("worked example: 144 decodes match the table")


def random_entries(rng, stride, low_count, high_count, ordered):
    top = (1 << stride) - 1
    if not ordered:
        return ([rng.getrandbits(10) for _ in range(MERGE_MAX)],
                [rng.getrandbits(10) for _ in range(MERGE_MAX)])
    values = sorted(rng.sample(range(top + 1), min(top + 1, low_count + high_count)))
    low = values[:low_count]
    high = values[low_count:]
    while len(low) < low_count:
        low.append(top)
    while len(high) < high_count:
        high.append(top)
    return low + [rng.getrandbits(10) for _ in range(MERGE_MAX - low_count)], \
        high + [rng.getrandbits(10) for _ in range(MERGE_MAX - high_count)]


def random_node(rng, word_bits, tile_bits):
    stride = rng.choice((1, 10, 10, 1) + tuple(range(1, STRIDE_MAX + 1)))
    offset = rng.randrange(KEY_BITS - stride + 1)
    if rng.random() < 0.2:
        offset = KEY_BITS - stride
    low_count = rng.choice((0, 5, rng.randrange(MERGE_MAX + 1)))
    high_count = rng.choice((0, 5, rng.randrange(MERGE_MAX + 1)))
    ordered = rng.random() < 0.8
    low, high = random_entries(rng, stride, low_count, high_count, ordered)
    packing = rng.randrange(3)
    tile = rng.randrange(1 << tile_bits)
    word = rng.randrange(1 << word_bits)
    if rng.random() < 0.5:
        # near the top of the tile, to meet the carry-out check
        word = (1 << word_bits) - 1 - rng.randrange(min(1 << word_bits, 64))
    return Node(stride, offset, tuple(low), tuple(high), low_count, high_count, packing,
                (tile << 10) | word, reserved=rng.getrandbits(121))


def branch_of(node, c):
    last = node.low[node.low_count - 1] if node.low_count else -1
    if node.low_count and c <= last:
        return "low"
    if node.high_count and c >= node.high[0]:
        return "high"
    return "middle"


@cocotb.test()
async def random_nodes(dut):
    """Well-formed nodes of every stride, count and packing, with skipping offsets."""
    rng = random.Random(int(cocotb.RANDOM_SEED))
    bench = Bench(dut)
    await bench.start()
    branches = Counter()
    strides = Counter()
    for cycle in range(12000):
        node = random_node(rng, bench.word_bits, bench.tile_bits)
        c = rng.randrange(1 << node.stride)
        if rng.random() < 0.5 and (node.low_count or node.high_count):
            # land near a merge boundary
            pick = rng.choice(node.low[:node.low_count] + node.high[:node.high_count])
            c = max(0, min((1 << node.stride) - 1, pick + rng.choice((-1, 0, 1))))
        key = key_with(rng, node.offset, node.stride, c)
        valid = rng.random() < 0.9
        await bench.apply(node, key, valid=valid, note=f"cycle {cycle}")
        if valid:
            branches[branch_of(node, c)] += 1
            strides[node.stride] += 1
    await bench.flush()
    dut._log.info(f"{bench.checked} decodes, branches {dict(branches)}, outcomes {dict(bench.reasons)}")
    for name in ("low", "high", "middle"):
        assert branches[name] > 500, f"too few decodes in the {name} range"
    assert strides[1] > 500 and strides[10] > 500, "strides 1 and 10 not covered"
    assert bench.reasons["ok"] > 5000 and bench.reasons["word range"] > 100


def broken_node(rng, kind, word_bits, tile_bits):
    node = random_node(rng, word_bits, tile_bits)
    if kind == "stride zero":
        return node._replace(stride=0)
    if kind == "stride high":
        return node._replace(stride=rng.randrange(STRIDE_MAX + 1, 16))
    if kind == "offset":
        # a one-bit stride always fits, so the overrun needs two bits or more
        stride = rng.randrange(2, STRIDE_MAX + 1)
        return node._replace(stride=stride, offset=rng.randrange(KEY_BITS - stride + 1, KEY_BITS))
    if kind == "low count":
        return node._replace(low_count=rng.choice((6, 7)))
    if kind == "high count":
        return node._replace(high_count=rng.choice((6, 7)))
    if kind == "packing":
        return node._replace(packing=3)
    if kind == "negative":
        # HtoL[0] below the last LtoH bound sends the high range below zero
        stride = 10
        return node._replace(stride=stride, offset=rng.randrange(KEY_BITS - stride + 1), low_count=5,
                             high_count=rng.randrange(1, MERGE_MAX + 1),
                             low=(0, 1, 2, 3, rng.randrange(600, 1000)),
                             high=(rng.randrange(4, 100),) + tuple(rng.getrandbits(10) for _ in range(4)))
    if kind == "carry":
        return node._replace(stride=10, low_count=0, high_count=0, packing=0,
                             base=(node.base & ~0x3FF) | 0x3FF)
    if kind == "tile":
        return node._replace(base=(rng.randrange(1 << tile_bits, 16) << 10) | rng.randrange(16))
    return node


@cocotb.test()
async def format_errors(dut):
    """Every node format check, one at a time and mixed with good nodes."""
    rng = random.Random(int(cocotb.RANDOM_SEED) + 1)
    bench = Bench(dut)
    await bench.start()
    kinds = ["stride zero", "stride high", "offset", "low count", "high count", "packing", "negative",
             "carry", "level 7", "good"]
    if bench.tile_bits < 4:
        kinds.append("tile")
    for cycle in range(6000):
        kind = rng.choice(kinds)
        node = broken_node(rng, kind, bench.word_bits, bench.tile_bits)
        if kind == "negative":
            c = rng.randrange(node.low[4] + 1, 1 << 10)
        else:
            c = rng.getrandbits(10)
        width = max(0, min(node.stride, STRIDE_MAX, KEY_BITS - node.offset))
        key = key_with(rng, node.offset, width, c & ((1 << width) - 1))
        await bench.apply(node, key, last=(kind == "level 7"), note=f"{kind} cycle {cycle}")
    await bench.flush()
    dut._log.info(f"{bench.checked} decodes, outcomes {dict(bench.reasons)}")
    for reason in ("stride", "offset", "count", "packing", "negative index", "word range", "last level"):
        assert bench.reasons[reason] > 100, f"format check '{reason}' seen only {bench.reasons[reason]} times"
    if bench.tile_bits < 4:
        assert bench.reasons["tile range"] > 100


@cocotb.test()
async def zero_counts(dut):
    """nL = nH = 0 is a plain multibit node: the index is the stride value."""
    rng = random.Random(int(cocotb.RANDOM_SEED) + 2)
    bench = Bench(dut)
    await bench.start()
    for stride in range(1, STRIDE_MAX + 1):
        for _ in range(64):
            offset = rng.randrange(KEY_BITS - stride + 1)
            base = rng.randrange(max(1, (1 << bench.word_bits) - (1 << stride)))
            c = rng.randrange(min(1 << stride, (1 << bench.word_bits) - base))
            node = Node(stride, offset, pad(()), pad(()), 0, 0, 0, base, reserved=rng.getrandbits(121))
            key = key_with(rng, offset, stride, c)
            assert key_bits(key, offset, stride) == c
            await bench.apply(node, key, note=f"plain stride {stride}")
            await bench.flush()
            assert int(dut.tnode_fmt_err.value) == 0
            assert int(dut.tnode_child_ptr.value) == node.base + c, f"plain stride {stride}: child not c"
