"""Unit tests of om_eng with a behavioral memory in the testbench.

Trie and leaf words are made up the first time the model's walk reads them, so every walk
goes through real node decodes, packed slots and continuation chains at whatever start level
its root names. The model runs when a lookup enters at s8 and fixes its reads, its format
errors and its answer; the bench then checks every request at s(8+5l), serves the word at
s(10+5l), checks the format-error pulses at s(13+5l) and the result at s48.
"""

import math
import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from eng_model import (LEVELS, ROOT_EMPTY, ROOT_LEAF, ROOT_NODE, ROOT_RESERVED, make_root, walk)
from tb.defs import OM
from unit.leaf import leaf_model
from unit.tnode import tnode_model

CLOCK_NS = 2.5
LEVEL_CYCLES = OM["OM_LEVEL_CYCLES"]
RESPONSE_DELAY = OM["OM_MEM_RESP_DELAY"]
RESULT_DELAY = LEVELS * LEVEL_CYCLES
KEY_BITS = 128
WORD_BITS = 256


def field(bits, lsb, width):
    """A field of a value read as a bit string; None when any of its bits is unknown."""
    text = bits[len(bits) - lsb - width:len(bits) - lsb]
    return int(text, 2) if set(text) <= {"0", "1"} else None


class Image:
    """Words of every level, made up on first read from the plan left by their parent."""

    def __init__(self, rng, tile_bits, word_bits, error_rate):
        self.rng = rng
        self.tile_bits = tile_bits
        self.word_bits = word_bits
        self.error_rate = error_rate
        self.words = {}
        self.plans = {}
        self.free = [[0, 0] for _ in range(LEVELS)]
        self.made = Counter()

    def allocate(self, level, count):
        tile, word = self.free[level]
        words_per_tile = 1 << self.word_bits
        if count > words_per_tile:
            return None
        if word + count > words_per_tile:
            tile, word = tile + 1, 0
        if tile >= (1 << self.tile_bits):
            return None
        self.free[level] = [tile, word + count]
        return (tile << 10) | word

    def broken(self):
        return self.rng.random() < self.error_rate

    def read(self, level, ptr, key):
        if (level, ptr) not in self.words:
            plan = self.plans.get((level, ptr), "junk")
            self.words[(level, ptr)] = self.make(level, plan, key)
        return self.words[(level, ptr)]

    def make(self, level, plan, key):
        rng = self.rng
        if plan == "any":
            choice = rng.random()
            if choice < self.error_rate:
                plan = "bad type"
            elif choice < 0.4 and (level < LEVELS - 1 or self.broken()):
                plan = "node"
            else:
                plan = "leaf"
        if plan == "node":
            word = self.node(level, key)
            if word is not None:
                self.made["node"] += 1
                return word
            plan = "leaf"
        if plan == "leaf":
            self.made["leaf"] += 1
            return self.leaf(level, key)
        if isinstance(plan, tuple):
            self.made[f"packed {plan[1]}"] += 1
            return self.packed(plan[1], key)
        self.made[plan] += 1
        if plan == "bad type":
            return (rng.choice((0, 3)) << 254) | rng.getrandbits(254)
        return rng.getrandbits(WORD_BITS)

    def node(self, level, key):
        rng = self.rng
        stride = rng.choice((1, 2, 3, 3, 4, 4, 5, 6))
        offset = rng.randrange(0, KEY_BITS - stride + 1)
        regions = 1 << stride
        low_count = rng.randrange(0, min(5, regions - 1) + 1)
        high_count = rng.randrange(0, min(5, regions - low_count) + 1)
        values = sorted(rng.sample(range(regions), low_count + high_count))
        low = tuple(values[:low_count]) + tuple(rng.getrandbits(10) for _ in range(5 - low_count))
        high = tuple(values[low_count:]) + tuple(rng.getrandbits(10) for _ in range(5 - high_count))
        packing = rng.choice((0, 0, 1, 2))
        per_word = {0: 1, 1: 2, 2: 4}[packing]
        children = max(tnode_model.child_index(c, low, low_count, high, high_count) for c in range(regions)) + 1
        if level < LEVELS - 1:
            base = self.allocate(level + 1, math.ceil(children / per_word))
            if base is None:
                return None
            for k in range(math.ceil(children / per_word)):
                self.plans[(level + 1, base + k)] = "any" if per_word == 1 else ("packed", per_word)
        else:
            base = rng.getrandbits(14)
        node = tnode_model.Node(stride, offset, low, high, low_count, high_count, packing, base,
                                reserved=rng.getrandbits(121))
        if self.broken():
            node = rng.choice((node._replace(stride=0), node._replace(stride=11), node._replace(low_count=6),
                               node._replace(packing=3), node._replace(offset=128 - stride + 1)
                               if stride > 1 else node._replace(high_count=7)))
        return node.word()

    def entries(self, key, count, width, offset):
        rng = self.rng
        result = []
        top = min(KEY_BITS, offset + width)
        for _ in range(count):
            length = rng.choice((rng.randrange(0, offset + 1), top, rng.randrange(0, top + 1),
                                 rng.randrange(0, top + 1)))
            suffix = 0
            for t in range(width):
                suffix = (suffix << 1) | leaf_model.key_bit(key, offset + t)
            if width and rng.random() < 0.4:
                suffix ^= 1 << rng.randrange(width)
            result.append(leaf_model.Entry(suffix, length, rng.getrandbits(20)))
        if result and self.broken():
            index = rng.randrange(len(result))
            result[index] = result[index]._replace(length=rng.randrange(top + 1, 256))
        return result

    def shape(self, space):
        rng = self.rng
        width = rng.choice((0, rng.randrange(0, 24), rng.randrange(0, min(128, space - 27))))
        offset = rng.randrange(0, min(127, KEY_BITS - width) + 1)
        room = min(15, space // (width + leaf_model.FIXED_BITS))
        count = rng.randrange(0, room + 1)
        stored = rng.randrange(room + 1, 16) if self.broken() else count
        return width, offset, count, stored

    def leaf(self, level, key):
        rng = self.rng
        width, offset, count, stored = self.shape(leaf_model.FIRST_SPACE)
        extra = rng.randrange(0, 4)
        if not self.broken():
            extra = min(extra, LEVELS - 1 - level)
        chain = []
        for step in range(1, extra + 1):
            if level + step >= LEVELS:
                # the continuation flag of a word read at level 7 is a format error
                chain.append(rng.getrandbits(14))
                break
            ptr = self.allocate(level + step, 1)
            if ptr is None:
                break
            chain.append(ptr)
        # the chain is written back to front, so each word knows its successor
        for step in range(len(chain), 0, -1):
            if level + step >= LEVELS:
                continue
            follow = chain[step] if step < len(chain) else 0
            cont_count = rng.randrange(0, min(15, leaf_model.CONT_SPACE // (width + leaf_model.FIXED_BITS)) + 1)
            leaf_type = rng.choice((0, 1, 3)) if self.broken() else leaf_model.TYPE_LEAF
            self.words[(level + step, chain[step - 1])] = leaf_model.cont_word(
                self.entries(key, cont_count, width, offset), width, int(step < len(chain)), follow,
                leaf_type=leaf_type, fill=rng.getrandbits(WORD_BITS))
            self.made["continuation"] += 1
        return leaf_model.first_word(self.entries(key, count, width, offset), width, offset, int(bool(chain)),
                                     chain[0] if chain else 0, stored, fill=rng.getrandbits(WORD_BITS))

    def packed(self, per_word, key):
        rng = self.rng
        word = rng.getrandbits(WORD_BITS)
        for slot in range(per_word):
            width, offset, count, stored = self.shape(leaf_model.SLOT_SPACE[per_word])
            leaf_type = rng.choice((0, 1, 3)) if self.broken() else leaf_model.TYPE_LEAF
            word = leaf_model.slot_word(word, per_word, slot, self.entries(key, count, width, offset), width, offset,
                                        stored, leaf_type)
        return word

    def root(self):
        rng = self.rng
        start = rng.choice((0, 0, 0, 1, 1, 2, 3, 4, 5, 6, 7))
        choice = rng.random()
        if choice < 0.08:
            return make_root(ROOT_EMPTY, start, rng.getrandbits(14), rng.randrange(4), rng.randrange(4))
        if choice < 0.08 + self.error_rate * 2:
            kind = rng.randrange(4)
            if kind == 0:
                return make_root(ROOT_RESERVED, start, rng.getrandbits(14), rng.randrange(4), rng.randrange(4))
            if kind == 1:
                return make_root(ROOT_LEAF, start, 0, 3, rng.randrange(4))
            if kind == 2:
                return make_root(ROOT_LEAF, start, 0, 1, rng.randrange(2, 4))
            bad = []
            if self.word_bits < 10:
                bad.append((rng.randrange(16) << 10) | rng.randrange(1 << self.word_bits, 1 << 10))
            if self.tile_bits < 4:
                bad.append((rng.randrange(1 << self.tile_bits, 16) << 10) | rng.randrange(1 << 10))
            if not bad:
                return make_root(ROOT_RESERVED, start, rng.getrandbits(14))
            return make_root(rng.choice((ROOT_NODE, ROOT_LEAF)), start, rng.choice(bad))
        if start == LEVELS - 1 and choice < 0.55 and not self.broken():
            # a node read at level 7 is a format error
            choice = 0.6
        ptr = self.allocate(start, 1)
        if ptr is None:
            return make_root(ROOT_EMPTY, start, 0)
        if choice < 0.55:
            self.plans[(start, ptr)] = "node"
            return make_root(ROOT_NODE, start, ptr, rng.randrange(4), rng.randrange(4))
        if choice < 0.75:
            self.plans[(start, ptr)] = "leaf"
            return make_root(ROOT_LEAF, start, ptr, 0, rng.randrange(4))
        packing = rng.choice((1, 2))
        per_word = 2 if packing == 1 else 4
        self.plans[(start, ptr)] = ("packed", per_word)
        return make_root(ROOT_LEAF, start, ptr, packing, rng.randrange(per_word))


class Lookup:
    def __init__(self, root, key, model):
        self.root = root
        self.key = key
        self.model = model


class Bench:
    def __init__(self, dut, seed, error_rate=0.01, fault_rate=0.01, roots=64):
        self.dut = dut
        self.rng = random.Random(seed)
        self.tile_bits = int(dut.TILE_BITS.value)
        self.word_bits = int(dut.WORD_BITS.value)
        self.image = Image(self.rng, self.tile_bits, self.word_bits, error_rate)
        self.fault_rate = fault_rate
        self.roots = [self.image.root() for _ in range(roots)]
        self.keys = [self.rng.getrandbits(KEY_BITS) for _ in range(32)]
        self.lookups = {}
        self.requests = {}
        self.cycle = 0
        self.stats = Counter()

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        self.drive_idle()
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        await Timer(3 * CLOCK_NS, unit="ns")
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def drive_idle(self):
        dut = self.dut
        dut.eng_valid_s8.value = 0
        dut.eng_root_s8.value = 0
        dut.eng_key.value = 0
        dut.eng_resp_data.value = 0
        dut.eng_resp_ue.value = 0
        dut.eng_resp_fault.value = 0

    def new_lookup(self):
        rng = self.rng
        root = rng.choice(self.roots)
        key = rng.choice(self.keys)
        if rng.random() < 0.7:
            key ^= rng.getrandbits(KEY_BITS) >> rng.randrange(0, KEY_BITS)

        def read(level, ptr):
            word = self.image.read(level, ptr, key)
            ue = rng.random() < self.fault_rate
            fault = rng.random() < self.fault_rate
            return word, ue, fault

        model = walk(root, key, read, self.tile_bits, self.word_bits)
        self.stats["lookups"] += 1
        self.stats["poison" if model.poison else "hit" if model.hit else "miss"] += 1
        self.stats[f"reads {len(model.reads)}"] += 1
        if model.errors:
            self.stats["format errors"] += 1
        if any(read.ue or read.fault for read in model.reads.values()):
            self.stats["ue or fault"] += 1
        return Lookup(root, key, model)

    def lookup_at(self, stage):
        return self.lookups.get(self.cycle - (stage - 8))

    async def step(self, lookup=None):
        """One cycle: drive s8, keys and responses, then check requests, pulses and results."""
        dut = self.dut
        rng = self.rng
        self.lookups[self.cycle] = lookup
        self.lookups.pop(self.cycle - RESULT_DELAY - 10, None)
        self.requests.pop(self.cycle - 10, None)
        dut.eng_valid_s8.value = int(lookup is not None)
        dut.eng_root_s8.value = lookup.root if lookup else rng.getrandbits(23)

        keys = 0
        data = 0
        ue = 0
        fault = 0
        for level in range(LEVELS):
            owner = self.lookup_at(8 + LEVEL_CYCLES * level + RESPONSE_DELAY)
            key = owner.key if owner else rng.getrandbits(KEY_BITS)
            keys |= key << (KEY_BITS * level)
            asked = self.requests.get(self.cycle - RESPONSE_DELAY, {}).get(level)
            if asked is None:
                # no read this level: junk the engine must ignore
                data |= rng.getrandbits(WORD_BITS) << (WORD_BITS * level)
                ue |= rng.getrandbits(1) << level
                fault |= rng.getrandbits(1) << level
                continue
            word = self.image.words.get((level, asked), rng.getrandbits(WORD_BITS))
            data |= word << (WORD_BITS * level)
            planned = owner.model.reads.get(level) if owner else None
            if planned is not None:
                ue |= int(planned.ue) << level
                fault |= int(planned.fault) << level
        dut.eng_key.value = keys
        dut.eng_resp_data.value = data
        dut.eng_resp_ue.value = ue
        dut.eng_resp_fault.value = fault

        await Timer(CLOCK_NS / 5, unit="ns")
        self.check()
        await FallingEdge(dut.clk)
        self.cycle += 1

    def check(self):
        dut = self.dut
        cycle = self.cycle
        req_valid = int(dut.eng_req_valid.value)
        req_ptr = str(dut.eng_req_ptr.value)
        fmt_err = int(dut.eng_fmt_err.value)
        fmt_ptr = str(dut.eng_fmt_err_ptr.value)
        seen = {}
        for level in range(LEVELS):
            owner = self.lookup_at(8 + LEVEL_CYCLES * level)
            expected = owner.model.reads.get(level) if owner else None
            got = (req_valid >> level) & 1
            assert got == int(expected is not None), (
                f"cycle {cycle} level {level}: request {got}, expected {int(expected is not None)}"
                + (f" (root {owner.root:06x})" if owner else ""))
            if got:
                ptr = field(req_ptr, 14 * level, 14)
                assert ptr == expected.ptr, f"cycle {cycle} level {level}: read {ptr:#06x}, expected {expected.ptr:#06x}"
                seen[level] = ptr
                self.stats["requests"] += 1

            owner = self.lookup_at(13 + LEVEL_CYCLES * level)
            expected = owner.model.errors.get(level) if owner else None
            got = (fmt_err >> level) & 1
            assert got == int(expected is not None), (
                f"cycle {cycle} level {level}: format error pulse {got}, expected {int(expected is not None)}"
                + (f" (root {owner.root:06x})" if owner else ""))
            if got:
                ptr = field(fmt_ptr, 14 * level, 14)
                assert ptr == expected, f"cycle {cycle} level {level}: error pointer {ptr:#06x}, expected {expected:#06x}"
                self.stats["format pulses"] += 1
        self.requests[cycle] = seen

        owner = self.lookup_at(48)
        hit = int(dut.eng_hit_s48.value)
        poison = int(dut.eng_poison_s48.value)
        length = int(dut.eng_len_s48.value)
        result = int(dut.eng_result_s48.value)
        if owner is None:
            assert (hit, poison) == (0, 0), f"cycle {cycle}: result without a lookup"
            return
        model = owner.model
        got = (hit, length, result, poison)
        want = (int(model.hit), model.length, model.result, int(model.poison))
        assert got == want, (f"cycle {cycle}: result {got}, expected {want} for root {owner.root:06x} "
                             f"key {owner.key:032x}")
        self.stats["results"] += 1


async def run_traffic(bench, cycles, load=0.85):
    for _ in range(cycles):
        lookup = bench.new_lookup() if bench.rng.random() < load else None
        await bench.step(lookup)


async def drain(bench):
    for _ in range(RESULT_DELAY + 6):
        await bench.step(None)


@cocotb.test()
async def walks(dut):
    """Random roots and keys over made-up tries: nodes, packed children, continuations, all start levels."""
    bench = Bench(dut, int(cocotb.RANDOM_SEED), error_rate=0.0, fault_rate=0.0)
    await bench.start()
    await run_traffic(bench, 4000)
    await drain(bench)
    dut._log.info(f"stats {dict(sorted(bench.stats.items()))}; words {dict(bench.image.made)}")
    assert bench.stats["hit"] > 500 and bench.stats["miss"] > 100
    assert bench.stats["poison"] == 0
    for reads in range(1, 5):
        assert bench.stats[f"reads {reads}"] > 50, f"few walks with {reads} reads"
    for kind in ("node", "leaf", "packed 2", "packed 4", "continuation"):
        assert bench.image.made[kind] > 20, f"few words of kind {kind}"


@cocotb.test()
async def errors_and_poison(dut):
    """Malformed roots and words, uncorrectable reads and map faults: poison and format pulses."""
    bench = Bench(dut, int(cocotb.RANDOM_SEED) + 1, error_rate=0.04, fault_rate=0.02)
    await bench.start()
    await run_traffic(bench, 4000)
    await drain(bench)
    dut._log.info(f"stats {dict(sorted(bench.stats.items()))}; words {dict(bench.image.made)}")
    assert bench.stats["format pulses"] > 100 and bench.stats["ue or fault"] > 100
    assert bench.stats["hit"] > 300


@cocotb.test()
async def back_to_back_and_reset(dut):
    """Full load, then a reset with walks in flight: nothing of them appears after the reset."""
    bench = Bench(dut, int(cocotb.RANDOM_SEED) + 2, error_rate=0.01, fault_rate=0.01)
    await bench.start()
    await run_traffic(bench, 1500, load=1.0)
    dut.rst_n.value = 0
    await Timer(CLOCK_NS / 4, unit="ns")
    bench.lookups.clear()
    bench.requests.clear()
    for _ in range(3):
        await bench.step(None)
    dut.rst_n.value = 1
    await drain(bench)
    await run_traffic(bench, 1500, load=1.0)
    await drain(bench)
    dut._log.info(f"stats {dict(sorted(bench.stats.items()))}")
    assert bench.stats["results"] > 2500
