"""Unit tests of om_leaf against leaf_model.py.

Every cycle a new leaf word (first word, continuation word or packed slot), key and prior
answer enter; the answer appears two cycles later. Bits that no field covers are random, so
entries past the count and the other slots of a packed word hold junk.
"""

import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from leaf_model import (CONT, CONT_SPACE, FIRST, FIRST_SPACE, FIXED_BITS, KEY_BITS, PACK_CODE, SLOT, SLOT_SPACE,
                        TYPE_LEAF, Entry, answer, cont_word, first_word, key_bit, slot_word)

CLOCK_NS = 2.5
DECODE_CYCLES = 2
OFFSET_MAX = 127


class Case:
    def __init__(self, word, key, mode, per_word=1, slot=0, width_in=0, offset_in=0, last_level=False,
                 prior=(False, 0, 0), tags=()):
        self.word = word
        self.key = key
        self.mode = mode
        self.per_word = per_word
        self.slot = slot
        self.width_in = width_in
        self.offset_in = offset_in
        self.last_level = last_level
        self.prior = prior
        self.tags = tags


def suffix_for(rng, key, offset, width, length, flip):
    """Suffix equal to the key from the offset, with one bit changed when flip is set."""
    value = 0
    for t in range(width):
        value = (value << 1) | (key_bit(key, offset + t) if offset + t < KEY_BITS else rng.getrandbits(1))
    if flip and width:
        if length > offset and rng.random() < 0.7:
            t = rng.randrange(min(width, length - offset))
        else:
            t = rng.randrange(width)
        value ^= 1 << (width - 1 - t)
    return value


def pick_width(rng, space):
    choice = rng.random()
    if choice < 0.1:
        return 0
    if choice < 0.2:
        return 127
    if choice < 0.5:
        return rng.randrange(0, 16)
    return rng.randrange(0, min(128, max(1, space - FIXED_BITS + 1)))


def make_entries(rng, key, count, width, offset, prior_len):
    entries = []
    top = min(KEY_BITS, offset + width)
    for _ in range(count):
        choice = rng.random()
        if choice < 0.15:
            length = rng.randrange(0, offset + 1)
        elif choice < 0.3:
            length = top
        elif choice < 0.4 and entries:
            length = rng.choice(entries).length
        elif choice < 0.45:
            length = min(prior_len, top)
        else:
            length = rng.randrange(0, top + 1)
        entries.append(Entry(suffix_for(rng, key, offset, width, length, rng.random() < 0.4), length,
                             rng.getrandbits(20)))
    return entries


def make_case(rng, tile_bits, word_bits, error=None):
    mode = rng.choice((FIRST, FIRST, CONT, SLOT, SLOT))
    per_word = rng.choice((2, 4)) if mode == SLOT else 1
    slot = rng.randrange(per_word)
    space = {FIRST: FIRST_SPACE, CONT: CONT_SPACE}.get(mode) or SLOT_SPACE[per_word]
    width = pick_width(rng, space)
    if rng.random() < 0.1:
        offset = min(OFFSET_MAX, KEY_BITS - width)
    else:
        offset = rng.randrange(0, min(OFFSET_MAX, KEY_BITS - width) + 1)
    room = min(15, space // (width + FIXED_BITS))
    count = rng.choice((room, room, rng.randrange(room + 1), 0)) if room else 0
    key = rng.getrandbits(KEY_BITS)
    prior_hit = rng.random() < 0.3
    prior = (prior_hit, rng.randrange(0, KEY_BITS + 1) if prior_hit else 0, rng.getrandbits(20) if prior_hit else 0)
    entries = make_entries(rng, key, count, width, offset, prior[1])
    cont = int(mode != SLOT and rng.random() < 0.4)
    cont_ptr = (rng.randrange(1 << tile_bits) << 10) | rng.randrange(1 << word_bits)
    last_level = rng.random() < 0.1 and not cont
    leaf_type = TYPE_LEAF
    stored_count = count

    if error == "count":
        stored_count = rng.randrange(room + 1, 16)
    elif error == "offset":
        width = rng.randrange(2, 128)
        offset = rng.randrange(KEY_BITS - width + 1, KEY_BITS)
        entries = []
        stored_count = 0
    elif error == "length" and entries:
        index = rng.randrange(len(entries))
        if offset + width < KEY_BITS and rng.random() < 0.5:
            bad = rng.randrange(offset + width + 1, KEY_BITS + 1)
        else:
            bad = rng.randrange(KEY_BITS + 1, 256)
        entries[index] = entries[index]._replace(length=bad)
    elif error == "type":
        leaf_type = rng.choice((0, 1, 3))
    elif error == "last level" and mode != SLOT:
        cont, last_level = 1, True
    elif error == "range" and mode != SLOT:
        cont = 1
        bad = []
        if tile_bits < 4:
            bad.append((rng.randrange(1 << tile_bits, 16) << 10) | rng.randrange(1024))
        if word_bits < 10:
            bad.append((rng.randrange(16) << 10) | rng.randrange(1 << word_bits, 1024))
        cont_ptr = rng.choice(bad)

    fill = rng.getrandbits(256)
    if mode == FIRST:
        word = first_word(entries, width, offset, cont, cont_ptr, stored_count, leaf_type, fill)
        width_in = offset_in = 0
    elif mode == CONT:
        word = cont_word(entries, width, cont, cont_ptr, stored_count, leaf_type, fill)
        width_in, offset_in = width, offset
    else:
        word = slot_word(fill, per_word, slot, entries, width, offset, stored_count, leaf_type)
        width_in = offset_in = 0
    if mode != CONT and rng.random() < 0.2:
        # the walk state's width and offset matter only to continuation words
        width_in, offset_in = rng.getrandbits(7), rng.getrandbits(7)
    return Case(word, key, mode, per_word, slot, width_in, offset_in, last_level, prior,
                tags=(mode, f"w{min(width, 100) // 25}", "full" if count and count == room else "part"))


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.tile_bits = int(dut.TILE_BITS.value)
        self.word_bits = int(dut.WORD_BITS.value)
        self.pending = deque()
        self.cycle = 0
        self.outcomes = Counter()

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("leaf_valid", "leaf_word", "leaf_key", "leaf_continuation", "leaf_packed", "leaf_pack",
                     "leaf_slot", "leaf_width_in", "leaf_offset_in", "leaf_last_level", "leaf_prior_hit",
                     "leaf_prior_len", "leaf_prior_result"):
            getattr(dut, name).value = 0
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        await Timer(3 * CLOCK_NS, unit="ns")
        await FallingEdge(dut.clk)
        assert int(dut.leaf_out_valid.value) == 0, "leaf valid set in reset"
        dut.rst_n.value = 1

    def check(self):
        """Check every answer due at the outputs now."""
        while self.pending and self.pending[0][0] == self.cycle:
            self.check_one(*self.pending.popleft()[1:])

    def check_one(self, valid, case, expected, note):
        dut = self.dut
        assert int(dut.leaf_out_valid.value) == valid, f"{note}: out valid wrong"
        if not valid:
            assert int(dut.leaf_fmt_err.value) == 0, f"{note}: format error without a leaf"
            return
        got_err = int(dut.leaf_fmt_err.value)
        assert got_err == int(expected.error), (
            f"{note}: format error {got_err}, expected {int(expected.error)} ({expected.reason}); "
            f"mode {case.mode} word {case.word:064x}")
        if expected.error:
            self.outcomes[expected.reason] += 1
            return
        hit = int(dut.leaf_hit.value)
        length = int(dut.leaf_len.value)
        result = int(dut.leaf_result.value)
        got = (hit, length if hit else 0, result if hit else 0)
        want = (int(expected.hit), expected.length, expected.result)
        assert got == want, (f"{note}: answer {got}, expected {want}; mode {case.mode} per_word {case.per_word} "
                             f"slot {case.slot} prior {case.prior} key {case.key:032x} word {case.word:064x}")
        assert int(dut.leaf_cont.value) == expected.cont, f"{note}: continuation flag"
        if expected.cont:
            assert int(dut.leaf_cont_ptr.value) == expected.cont_ptr, f"{note}: continuation pointer"
        if case.mode != SLOT:
            assert int(dut.leaf_width.value) == expected.width, f"{note}: width out"
            assert int(dut.leaf_offset.value) == expected.offset, f"{note}: offset out"
        if expected.hit and (not case.prior[0] or expected.length > case.prior[1]):
            self.outcomes["entry hit"] += 1
        elif expected.hit:
            self.outcomes["prior kept"] += 1
        else:
            self.outcomes["miss"] += 1
        alone = answer(case.word, case.key, case.mode, case.per_word, case.slot, case.width_in, case.offset_in,
                       case.last_level, (False, 0, 0), self.tile_bits, self.word_bits)
        if alone.hit and case.prior[0] and alone.length == case.prior[1]:
            self.outcomes["tie with prior"] += 1
        for tag in case.tags:
            self.outcomes[tag] += 1

    async def apply(self, case, valid=True, note=""):
        dut = self.dut
        self.check()
        dut.leaf_valid.value = int(valid)
        dut.leaf_word.value = case.word
        dut.leaf_key.value = case.key
        dut.leaf_continuation.value = int(case.mode == CONT)
        dut.leaf_packed.value = int(case.mode == SLOT)
        dut.leaf_pack.value = PACK_CODE.get(case.per_word, 0)
        dut.leaf_slot.value = case.slot
        dut.leaf_width_in.value = case.width_in
        dut.leaf_offset_in.value = case.offset_in
        dut.leaf_last_level.value = int(case.last_level)
        dut.leaf_prior_hit.value = int(case.prior[0])
        dut.leaf_prior_len.value = case.prior[1]
        dut.leaf_prior_result.value = case.prior[2]
        expected = answer(case.word, case.key, case.mode, case.per_word, case.slot, case.width_in, case.offset_in,
                          case.last_level, case.prior, self.tile_bits, self.word_bits)
        self.pending.append((self.cycle + DECODE_CYCLES, int(valid), case, expected, note))
        await FallingEdge(dut.clk)
        self.cycle += 1

    async def flush(self):
        """Check every pending answer."""
        self.dut.leaf_valid.value = 0
        self.check()
        while self.pending:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            self.check()


@cocotb.test()
async def random_leaves(dut):
    """Well-formed leaves of every mode, width 0 to 127, offsets and full words."""
    rng = random.Random(int(cocotb.RANDOM_SEED))
    bench = Bench(dut)
    await bench.start()
    for cycle in range(12000):
        case = make_case(rng, bench.tile_bits, bench.word_bits)
        await bench.apply(case, valid=rng.random() < 0.95, note=f"cycle {cycle}")
    await bench.flush()
    dut._log.info(f"outcomes {dict(sorted(bench.outcomes.items()))}")
    for name in ("entry hit", "prior kept", "miss", "tie with prior", FIRST, CONT, SLOT, "full", "w0", "w3"):
        assert bench.outcomes[name] > 100, f"only {bench.outcomes[name]} cases of '{name}'"


@cocotb.test()
async def every_width_and_length(dut):
    """Each width 0 to 127 in full first and continuation words, each length 0 to 128 as the winner."""
    rng = random.Random(int(cocotb.RANDOM_SEED) + 1)
    bench = Bench(dut)
    await bench.start()
    seen_lengths = set()
    for width in range(128):
        for mode in (FIRST, CONT):
            for _ in range(4):
                space = FIRST_SPACE if mode == FIRST else CONT_SPACE
                offset = rng.randrange(0, min(OFFSET_MAX, KEY_BITS - width) + 1)
                room = min(15, space // (width + FIXED_BITS))
                key = rng.getrandbits(KEY_BITS)
                entries = make_entries(rng, key, room, width, offset, 0)
                if mode == FIRST:
                    word = first_word(entries, width, offset, fill=rng.getrandbits(256))
                    case = Case(word, key, mode)
                else:
                    word = cont_word(entries, width, fill=rng.getrandbits(256))
                    case = Case(word, key, mode, width_in=width, offset_in=offset)
                await bench.apply(case, note=f"width {width} {mode}")
                expected = bench.pending[-1][3]
                if expected.hit:
                    seen_lengths.add(expected.length)
    for length in range(KEY_BITS + 1):
        width = max(0, length - rng.randrange(0, min(length, 100) + 1))
        width = min(width, 127)
        offset = max(0, length - width)
        if offset > OFFSET_MAX:
            width, offset = width + 1, offset - 1
        key = rng.getrandbits(KEY_BITS)
        entry = Entry(suffix_for(rng, key, offset, width, length, False), length, rng.getrandbits(20))
        word = first_word([entry], width, offset, fill=rng.getrandbits(256))
        await bench.apply(Case(word, key, FIRST), note=f"length {length}")
        seen_lengths.add(length)
    await bench.flush()
    assert seen_lengths == set(range(KEY_BITS + 1))
    dut._log.info(f"outcomes {dict(sorted(bench.outcomes.items()))}")


@cocotb.test()
async def format_errors(dut):
    """Each leaf format check, mixed with good leaves."""
    rng = random.Random(int(cocotb.RANDOM_SEED) + 2)
    bench = Bench(dut)
    await bench.start()
    kinds = [None, "count", "offset", "length", "type", "last level"]
    if bench.tile_bits < 4 or bench.word_bits < 10:
        kinds.append("range")
    for cycle in range(8000):
        kind = rng.choice(kinds)
        case = make_case(rng, bench.tile_bits, bench.word_bits, kind)
        await bench.apply(case, note=f"{kind} cycle {cycle}")
    await bench.flush()
    dut._log.info(f"outcomes {dict(sorted(bench.outcomes.items()))}")
    for reason in kinds[1:]:
        assert bench.outcomes[reason] > 100, f"format check '{reason}' seen {bench.outcomes[reason]} times"


@cocotb.test()
async def packed_slots(dut):
    """Every slot of two- and four-slot words, the other slots holding other leaves."""
    rng = random.Random(int(cocotb.RANDOM_SEED) + 3)
    bench = Bench(dut)
    await bench.start()
    for cycle in range(3000):
        per_word = rng.choice((2, 4))
        key = rng.getrandbits(KEY_BITS)
        word = rng.getrandbits(256)
        for slot in range(per_word):
            space = SLOT_SPACE[per_word]
            width = rng.randrange(0, space - FIXED_BITS + 1)
            offset = rng.randrange(0, min(OFFSET_MAX, KEY_BITS - width) + 1)
            room = space // (width + FIXED_BITS)
            entries = make_entries(rng, key, rng.randrange(room + 1), width, offset, 0)
            word = slot_word(word, per_word, slot, entries, width, offset)
        slot = rng.randrange(per_word)
        await bench.apply(Case(word, key, SLOT, per_word, slot), note=f"packed {per_word} slot {slot}")
    await bench.flush()
    dut._log.info(f"outcomes {dict(sorted(bench.outcomes.items()))}")
    assert bench.outcomes["entry hit"] > 300
