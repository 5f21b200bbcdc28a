import random

import pytest

from omodel import commands as cmd
from omodel import ecmp
from omodel.check import run_group_batches
from omodel.device import (ERR_COUNT, ERR_GROUP, ERR_MEMBER, ERR_NONE, ERR_RESERVED, Device, command_beats)
from omodel.lpm import VersionedLpm
from omodel.routes import IPV4, IPV6, make_route
from omodel.shape import SIM, W_DEFAULT
from omodel.streams import ecmp_stream
from omodel.tablegen import generate_table, group_routes

SIM_ECMP = ecmp.GEOMETRIES["sim"]
SPREAD_SIZES = (1, 2, 3, 1000, 1009, 1023, 1024)


def device(geometry=SIM_ECMP):
    return Device(SIM.tile_bits, SIM.word_bits, SIM.record_bits, SIM.bucket_bits, W_DEFAULT, geometry)


# mixing

def test_specification_mixing_examples():
    assert ecmp.lane(0x0001) == 0x8181
    assert ecmp.mix(0x0001, 0) == 0x6021
    assert ecmp.lane(0xBEEF) == 0xC20B
    assert ecmp.mix(0xBEEF, 0) == 0x2FE8
    assert ecmp.mix(0xBEEF, 0x1234) == 0x11DA


def test_mixing_is_a_bijection_for_every_seed_tried():
    values = range(ecmp.HASH_VALUES)
    assert sorted(ecmp.lane(value) for value in values) == list(values)
    assert all(ecmp.unlane(ecmp.lane(value)) == value for value in values)
    for seed in (0, 1, 0x1234, 0x8000, 0xFFFF, random.Random(5).getrandbits(16)):
        assert len({ecmp.mix(value, seed) for value in values}) == ecmp.HASH_VALUES


def test_mixing_steps_by_hand():
    # the three shifts of L, one at a time, on a value with bits at both ends
    value = 0x8001
    step1 = (value ^ (value << 7)) & 0xFFFF
    step2 = step1 ^ (step1 >> 9)
    step3 = (step2 ^ (step2 << 8)) & 0xFFFF
    assert (step1, step2, step3) == (0x8081, 0x80C1, 0x41C1)
    assert ecmp.lane(value) == step3
    assert ecmp.mix(value, 0xFFFF) == ecmp.lane((step3 + 0xFFFF) & 0xFFFF)


# the slot rule and its spread

def spread_sizes():
    rng = random.Random(30)
    return SPREAD_SIZES + tuple(sorted(rng.sample(range(4, 1000), 5)))


@pytest.mark.parametrize("size", spread_sizes())
def test_every_slot_gets_floor_or_ceil_of_the_hash_values(size):
    """Two slots of one group differ by at most one of the 65,536 mixed hash values, counted over every flow hash
    through the mixing, for two seeds; the counts also equal the ones that the slot rule gives in closed form."""
    low, high = ecmp.HASH_VALUES // size, -(-ecmp.HASH_VALUES // size)
    closed = [-(-(slot + 1) * ecmp.HASH_VALUES // size) - -(-slot * ecmp.HASH_VALUES // size)
              for slot in range(size)]
    for seed in (0, 0xA5C3):
        counts = ecmp.slot_counts(size, seed)
        assert sum(counts) == ecmp.HASH_VALUES
        assert max(counts) - min(counts) <= 1
        assert set(counts) <= {low, high}
        assert counts == closed


def test_spread_of_the_review_cases():
    assert set(ecmp.slot_counts(1000)) == {65, 66}
    assert set(ecmp.slot_counts(3)) == {21845, 21846}
    assert set(ecmp.slot_counts(1024)) == {64}
    assert ecmp.slot_counts(1) == [65536]


def test_member_share_within_its_weight_bound():
    rng = random.Random(31)
    for size in (7, 100, 1023):
        members = ecmp.random_members(rng, size)
        slots = ecmp.spread(members, rng)
        counts = ecmp.slot_counts(size, rng.getrandbits(16))
        for index, weight in members:
            got = sum(counts[offset] for offset, value in enumerate(slots) if value == index)
            assert abs(got / ecmp.HASH_VALUES - weight / size) <= weight / ecmp.HASH_VALUES


def test_slot_rule_edges():
    assert ecmp.slot_offset(0, 1024) == 0
    assert ecmp.slot_offset(0xFFFF, 1024) == 1023
    assert ecmp.slot_offset(0xFFFF, 1) == 0
    assert ecmp.slot_offset(0x8000, 3) == 1
    assert ecmp.slot_offset(0xFFFF, 3) == 2


# encodings

def test_group_entry_and_member_word_fields():
    entry = ecmp.group_entry(0x3FFE, 1024)
    assert entry == 0x3FFE | (1024 << 16)
    assert ecmp.group_fields(entry) == (0x3FFE, 1024)
    assert ecmp.GROUP_RESERVED_MASK == ((1 << 64) - 1) ^ 0x3FFF ^ (0x7FF << 16)
    with pytest.raises(ValueError):
        ecmp.group_entry(3, 4)
    with pytest.raises(ValueError):
        ecmp.group_entry(2, 1025)
    word = ecmp.member_word(0xABCDE, 0x12345, 0xFFFFFF)
    assert word == 0xABCDE | (0x12345 << 20) | (0xFFFFFF << 40)
    assert ecmp.member_slots(word) == (0xABCDE, 0x12345)


def test_window_register():
    window = ecmp.Window.from_register(0xFFFFFFFF)
    assert window == ecmp.Window(True, 0xFF)
    assert window.register == 0xFF001
    assert ecmp.Window.from_register(0xFE000) == ecmp.Window(False, 0xFE)
    assert window.covers(0xFF000) and window.covers(0xFFFFF) and not window.covers(0xFEFFF)
    assert not ecmp.Window(False, 5).covers(0x5000)
    assert ecmp.Window(True, 5).index_of(7) == 0x5007


# resolution

def readers(groups, words, damaged=()):
    return ecmp.table_readers(groups, words, damaged)


def test_outcomes():
    window = ecmp.Window(True, 3)
    groups = {1: ecmp.group_entry(10, 3), 2: ecmp.group_entry(20, 0), 1023: ecmp.group_entry(0, 1)}
    words = {5: ecmp.member_word(0x111, 0x222), 6: ecmp.member_word(0x333, 0xDEAD), 0: ecmp.member_word(7, 8)}
    read = readers(groups, words)
    bits = SIM_ECMP.group_bits

    def outcome(index, mixed=0, status=ecmp.HIT, length=24, read_with=read):
        return ecmp.resolve((status, length, index), mixed, window, bits, *read_with)

    assert outcome(0x3001, 0).answer == (ecmp.HIT, 24, 0x111, 1, 1)
    assert outcome(0x3001, 0xFFFF).answer == (ecmp.HIT, 24, 0x333, 1, 1)
    assert outcome(0x3001, 0x6000).answer == (ecmp.HIT, 24, 0x222, 1, 1)
    assert outcome(0x3002).answer == (ecmp.EMPTY, 24, 0, 0, 2)
    assert outcome(0x3002).outcome == "empty group"
    assert outcome(0x33FF, length=0).answer == (ecmp.HIT, 0, 7, 1, 1023)
    assert outcome(0x3400).answer == (ecmp.POISON, 0, 0, 0, 0)
    assert outcome(0x3400).outcome == "poison group number"
    assert outcome(0x3FFF).outcome == "poison group number"
    assert outcome(0x3005).answer == (ecmp.EMPTY, 24, 0, 0, 5)
    assert outcome(0x2FFF).answer == (ecmp.HIT, 24, 0x2FFF, 0, 0)
    assert outcome(0x4000).answer == (ecmp.HIT, 24, 0x4000, 0, 0)
    damaged = readers(groups, words, {("group", 1), ("member", 6)})
    assert outcome(0x3001, read_with=damaged).outcome == "poison group entry"
    assert outcome(0x3001, read_with=damaged).answer == (ecmp.POISON, 0, 0, 0, 0)
    damaged = readers(groups, words, {("member", 6)})
    assert outcome(0x3001, 0, read_with=damaged).answer == (ecmp.HIT, 24, 0x111, 1, 1)
    assert outcome(0x3001, 0xFFFF, read_with=damaged).outcome == "poison member word"
    assert outcome(0x3002, read_with=readers(groups, words, {("member", 10)})).outcome == "empty group"


def test_dead_slot_of_an_odd_group_is_never_chosen():
    window = ecmp.Window(True, 0)
    groups = {4: ecmp.group_entry(10, 3)}
    words = {5: ecmp.member_word(1, 2), 6: ecmp.member_word(3, 0xBAD)}
    read = readers(groups, words)
    chosen = {ecmp.resolve((ecmp.HIT, 8, 4), mixed, window, 10, *read).answer[2] for mixed in range(65536)}
    assert chosen == {1, 2, 3}


def test_window_rule():
    groups = {0: ecmp.group_entry(0, 2)}
    words = {0: ecmp.member_word(0x77, 0x77)}
    read = readers(groups, words)
    base0 = ecmp.Window(True, 0)
    assert ecmp.resolve((ecmp.MISS, 0, 0), 5, base0, 10, *read).answer == (ecmp.MISS, 0, 0, 0, 0)
    assert ecmp.resolve((ecmp.POISON, 0, 0), 5, base0, 10, *read).answer == (ecmp.POISON, 0, 0, 0, 0)
    assert ecmp.resolve((ecmp.HIT, 0, 0), 5, base0, 10, *read).answer == (ecmp.HIT, 0, 0x77, 1, 0)
    assert ecmp.resolve((ecmp.HIT, 9, 0), 5, ecmp.WINDOW_OFF, 10, *read).answer == (ecmp.HIT, 9, 0, 0, 0)
    destination, source = ecmp.resolve_key((ecmp.HIT, 9, 0), (ecmp.HIT, 12, 0), 5, base0, 10, *read)
    assert destination.answer == (ecmp.HIT, 9, 0x77, 1, 0)
    assert source == (ecmp.HIT, 12, 0)


# commands and their checks

def test_group_and_member_commands_run_on_the_device():
    unit = device()
    assert unit.execute(cmd.group_write(7, ecmp.group_entry(100, 5)).beats) == ERR_NONE
    assert unit.image.groups[7] == ecmp.group_entry(100, 5)
    data = [ecmp.member_word(index, index + 1000, index) for index in range(9)]
    command = cmd.member_write(50, data)
    assert len(command.beats) == 1 + 3 and not command.commit
    assert command_beats(command.beats[0]) == 4
    assert unit.execute(command.beats) == ERR_NONE
    assert [unit.image.members[50 + index] for index in range(9)] == data
    assert unit.image.member_kinds[58] == "posted"
    committed = cmd.member_write(52, [ecmp.member_word(1, 2)], commit=True)
    assert committed.commit and len(committed.beats) == 2
    assert unit.execute(committed.beats) == ERR_NONE
    assert unit.image.members[52] == ecmp.member_word(1, 2) and unit.image.member_kinds[52] == "committed"
    for count in range(1, 14):
        beats = cmd.member_write(0, [0] * count).beats
        assert command_beats(beats[0]) == len(beats) == 1 + -(-count // 4)
    assert command_beats(cmd.member_write(0, [0] * 512).beats[0]) == 129


def test_group_and_member_checks():
    geometry = SIM_ECMP
    unit = device(geometry)

    def code(beats):
        return unit.execute(beats)

    def group(number, base, size):
        return [cmd.OP_GROUP | (number << 8) | ((base | (size << 16)) << 64)]

    assert code(group(geometry.groups - 1, geometry.slots - 1024, 1024)) == ERR_NONE
    assert code(group(geometry.groups, 0, 1)) == ERR_GROUP
    assert code(group(1, 0, 1025)) == ERR_GROUP
    assert code(group(1, 1, 2)) == ERR_GROUP
    assert code(group(1, geometry.slots - 2, 3)) == ERR_GROUP
    assert code(group(1, geometry.slots - 2, 2)) == ERR_NONE
    assert code(group(1, geometry.slots, 0)) == ERR_NONE
    assert code(group(1, geometry.slots + 2, 0)) == ERR_GROUP
    assert code([group(1, 0, 1)[0] | (1 << 20)]) == ERR_RESERVED
    assert code([group(1, 0, 1)[0] | (1 << 200)]) == ERR_RESERVED
    assert code([group(1, 0, 1)[0] | (1 << (64 + 14))]) == ERR_RESERVED
    assert code([group(1, 0, 1)[0] | (1 << (64 + 27))]) == ERR_RESERVED
    # reserved bits come before the group checks
    assert code([group(geometry.groups, 1, 2000)[0] | (1 << 63)]) == ERR_RESERVED

    words = geometry.words
    assert code(cmd.member_write(words - 4, [1, 2, 3, 4]).beats) == ERR_NONE
    assert code(cmd.member_write(words - 3, [1, 2, 3, 4]).beats) == ERR_MEMBER
    assert code(cmd.member_write(words, [1]).beats) == ERR_MEMBER
    two = cmd.member_write(0, [1, 2]).beats
    assert code([two[0] | (1 << 8)] + two[1:]) == ERR_COUNT
    far = cmd.member_write(words - 1, [1, 2]).beats
    assert code([far[0] | (1 << 8)] + far[1:]) == ERR_COUNT
    for bit in (9, 15, 29, 31, 41, 255):
        assert code([two[0] | (1 << bit)] + two[1:]) == ERR_RESERVED
    with pytest.raises(ValueError):
        cmd.member_write(0, [1, 2], commit=True)
    # a check that fails changes nothing
    before = dict(unit.image.members)
    assert code(cmd.member_write(words - 1, [5, 6]).beats) == ERR_MEMBER
    assert unit.image.members == before


def test_member_words_past_the_count_are_ignored():
    unit = device()
    beats = cmd.member_write(10, [11, 12, 13, 14, 15]).beats
    beats[-1] |= 0xFFFF << 64
    assert unit.execute(beats) == ERR_NONE
    assert set(unit.image.members) == set(range(10, 15))


# versioned tables

def test_versioned_group_tables():
    routes = [make_route(0, IPV4, 0x0A000000, 8, 0x5003), make_route(0, IPV4, 0, 0, 0x42)]
    lpm = VersionedLpm(routes, groups={3: ecmp.group_entry(0, 2)}, words={0: ecmp.member_word(0xA, 0xB)})
    window = ecmp.Window(True, 5)
    bits = SIM_ECMP.group_bits
    first = lpm.commit([], groups={3: ecmp.group_entry(2, 1)}, words={1: ecmp.member_word(0xC, 0xD)})
    second = lpm.commit([], words={1: ecmp.member_word(0xE, 0xF)})
    third = lpm.commit([(True, make_route(0, IPV4, 0x0A000000, 8, 0x5004))])
    assert (first, second, third) == (1, 2, 3)
    assert lpm.ecmp_versions == {0, 1, 2}
    key = (0, IPV4, 0x0A010203)
    assert lpm.lookup_resolved(*key, 0, 0, window, bits) == (ecmp.HIT, 8, 0xA, 1, 3)
    assert lpm.lookup_resolved(*key, 0, 0xFFFF, window, bits) == (ecmp.HIT, 8, 0xB, 1, 3)
    assert lpm.lookup_resolved(*key, 1, 0xFFFF, window, bits) == (ecmp.HIT, 8, 0xC, 1, 3)
    assert lpm.lookup_resolved(*key, 2, 0xFFFF, window, bits) == (ecmp.HIT, 8, 0xE, 1, 3)
    assert lpm.lookup_resolved(*key, 3, 0xFFFF, window, bits) == (ecmp.EMPTY, 8, 0, 0, 4)
    assert lpm.lookup_resolved(0, IPV4, 0x0B000000, 3, 0, window, bits) == (ecmp.HIT, 0, 0x42, 0, 0)
    assert lpm.lookup_resolved(*key, 1, 0, ecmp.WINDOW_OFF, bits) == (ecmp.HIT, 8, 0x5003, 0, 0)
    assert lpm.lookup_resolved(*key, 1, 0, window, bits, {("group", 3)}) == (ecmp.POISON, 0, 0, 0, 0)
    fresh = lpm.add_version(routes)
    assert lpm.tables_at(fresh) == ({}, {})
    assert lpm.tables_at(2) == ({3: ecmp.group_entry(2, 1)}, {0: ecmp.member_word(0xA, 0xB),
                                                              1: ecmp.member_word(0xE, 0xF)})


# the software side

def planned(seed, lag=0, changes=120):
    rng = random.Random(seed)
    groups = ecmp.random_groups(rng, SIM_ECMP, 60, fill=0.5, sizes=(1, 1024, 3))
    lpm = VersionedLpm()
    planner = ecmp.EcmpPlanner(SIM_ECMP, rng, lpm, lag=lag)
    assert not planner.populate(groups)
    tables = (planner.entries(), dict(planner.words))
    lpm = VersionedLpm(groups=tables[0], words=tables[1])
    planner.versions = lpm
    unit = device()
    for command in planner.load_commands():
        assert unit.execute(command.beats) == ERR_NONE
    numbers = sorted(groups) + [rng.randrange(SIM_ECMP.groups) for _ in range(5)]
    batches = ecmp_stream(planner, rng, changes, fence_every=rng.randint(2, 9), numbers=numbers)
    probes = [(number, rng.getrandbits(16)) for number in numbers for _ in range(6)]
    probes += [(number, mixed) for number in (0, SIM_ECMP.groups - 1) for mixed in (0, 0xFFFF, 0x8000)]
    return planner, lpm, unit, batches, probes


@pytest.mark.parametrize("seed", (1, 2, 3))
def test_group_stream_answers_from_one_version(seed):
    planner, lpm, unit, batches, probes = planned(seed)
    window = ecmp.Window(True, 9)
    errors, mismatches = run_group_batches(unit, batches, lpm, probes, window)
    assert errors == []
    assert mismatches == []
    assert planner.posted_words and planner.committed_words and planner.group_commits
    kinds = [command.opcode for batch in batches for command in batch.commands]
    assert kinds.count(cmd.OP_FENCE) == len(batches)


def test_group_stream_posts_only_to_uncovered_words():
    """Every posted member word goes to a word that no group entry covers in a version from the one in force at
    the start of its batch (the fence before it has completed) to the one before its own commit."""
    planner, lpm, unit, batches, probes = planned(4, changes=200)
    reused = 0
    written = set()
    for batch in batches:
        for command in batch.commands:
            if command.opcode != cmd.OP_MEMBER or command.commit:
                continue
            first = (command.beats[0] >> 16) & 0x1FFF
            count = ((command.beats[0] >> 32) & 0x1FF) + 1
            for version in range(batch.base_version, command.version):
                groups, _ = lpm.tables_at(version)
                for entry in groups.values():
                    base, size = ecmp.group_fields(entry)
                    covered = range(base >> 1, (base + size + 1) >> 1)
                    assert not set(range(first, first + count)) & set(covered), (version, first, count)
            reused += len(written & set(range(first, first + count)))
            written.update(range(first, first + count))
    assert reused, "no freed block was ever reused"


def test_lagged_planner_holds_blocks():
    planner, lpm, unit, batches, probes = planned(5, lag=3)
    errors, mismatches = run_group_batches(unit, batches, lpm, probes, ecmp.Window(True, 200))
    assert (errors, mismatches) == ([], [])
    assert len(planner.pending) == 3


def test_random_groups_sizes_and_numbers():
    rng = random.Random(7)
    groups = ecmp.random_groups(rng, SIM_ECMP, 300, fill=0.5, sizes=(1024, 1))
    sizes = {number: sum(weight for _, weight in members) for number, members in groups.items()}
    assert 0 in groups and SIM_ECMP.groups - 1 in groups
    assert sizes[0] == 1024 and sizes[SIM_ECMP.groups - 1] == 1
    assert all(1 <= size <= ecmp.SIZE_MAX for size in sizes.values())
    assert sum(2 * ((size + 1) // 2) for size in sizes.values()) <= SIM_ECMP.slots // 2
    assert len(set(sizes.values())) > 10


def test_group_routes_share():
    rng = random.Random(8)
    routes = generate_table(ipv6=2000, ipv4=500, vrfs=2, seed=8)
    edges = (0x41000 - 1, 0x41000, 0x41000 + 4095, 0x41000 + 4096)
    changed = group_routes(routes, rng, 0.3, 0x41, [1, 2, 3, 1024], edges)
    assert [route.ident for route in changed] == [route.ident for route in routes]
    in_window = [route for route in changed if route.result >> 12 == 0x41]
    assert 0.29 * len(routes) <= len(in_window) <= 0.31 * len(routes) + len(edges)
    results = {route.result for route in changed}
    assert set(edges) <= results
    assert {0x41001, 0x41002, 0x41003, 0x41400} <= results


def test_load_commands_of_a_table():
    rng = random.Random(9)
    planner = ecmp.EcmpPlanner(SIM_ECMP, rng)
    planner.populate({5: [(0x100, 2), (0x200, 1)], 6: [], 700: [(0x300, 1024)]})
    unit = device()
    for command in planner.load_commands():
        assert unit.execute(command.beats) == ERR_NONE
    assert unit.image.groups == planner.entries()
    assert unit.image.members == planner.words
    window = ecmp.Window(True, 1)
    read = ecmp.table_readers(unit.image.groups, unit.image.members)
    shares = {}
    for mixed in range(0, 65536, 7):
        answer = ecmp.resolve((ecmp.HIT, 30, 0x1005), mixed, window, 10, *read).answer
        shares[answer[2]] = shares.get(answer[2], 0) + 1
        assert answer[2] == planner.answer(5, mixed)
    assert set(shares) == {0x100, 0x200}
    assert ecmp.resolve((ecmp.HIT, 30, 0x1006), 1, window, 10, *read).answer == (ecmp.EMPTY, 30, 0, 0, 6)


def test_family_independent_resolution():
    routes = [make_route(4, IPV6, 0x20010DB8 << 96, 32, 0x7002)]
    lpm = VersionedLpm(routes, groups={2: ecmp.group_entry(4, 1)}, words={2: ecmp.member_word(0x99, 0)})
    answer = lpm.lookup_resolved(4, IPV6, (0x20010DB8 << 96) | 5, 0, 0x1234, ecmp.Window(True, 7), 10)
    assert answer == (ecmp.HIT, 32, 0x99, 1, 2)


def test_include_fields_match_the_ecmp_encoders():
    from test_hash_and_formats import _localparams

    fields = _localparams()
    entry = ecmp.group_entry(0x2AAA, 1024)
    assert (entry >> fields["OM_GRP_BASE_LSB"]) & 0x3FFF == 0x2AAA
    assert fields["OM_GRP_BASE_MSB"] - fields["OM_GRP_BASE_LSB"] + 1 == ecmp.BASE_BITS
    assert (entry >> fields["OM_GRP_SIZE_LSB"]) & 0x7FF == 1024
    assert fields["OM_GRP_SIZE_MSB"] - fields["OM_GRP_SIZE_LSB"] + 1 == ecmp.SIZE_BITS
    assert fields["OM_GROUP_SIZE_MAX"] == ecmp.SIZE_MAX
    word = ecmp.member_word(0x12345, 0xABCDE)
    assert (word >> fields["OM_MBR_SLOT0_LSB"]) & 0xFFFFF == 0x12345
    assert (word >> fields["OM_MBR_SLOT1_LSB"]) & 0xFFFFF == 0xABCDE
    assert cmd.OP_GROUP == fields["OM_OP_GROUP"] and cmd.OP_MEMBER == fields["OM_OP_MEMBER"]
    beat = cmd.group_write(0xABC, entry).beats[0]
    assert (beat >> fields["OM_GRPW_GROUP_LSB"]) & 0xFFF == 0xABC
    assert beat >> fields["OM_GRPW_DATA_LSB"] == entry
    beat = cmd.member_write(0x1ABC, [0] * 512).beats[0]
    assert (beat >> fields["OM_MBRW_WORD_LSB"]) & 0x1FFF == 0x1ABC
    assert (beat >> fields["OM_MBRW_CNTM1_LSB"]) & 0x1FF == 511
    assert beat >> fields["OM_MBRW_RSVD2_LSB"] == 0
    assert (cmd.member_write(0, [0], commit=True).beats[0] >> fields["OM_MBRW_COMMIT_BIT"]) & 1
    assert fields["OM_MBRW_PER_BEAT"] == cmd.MEMBER_PER_BEAT and fields["OM_MBRW_WORDS_MAX"] == cmd.MEMBER_WORDS_MAX
    assert fields["OM_ERR_GROUP"] == ERR_GROUP and fields["OM_ERR_MEMBER"] == ERR_MEMBER
    assert (fields["OM_MIX_S1"], fields["OM_MIX_S2"], fields["OM_MIX_S3"]) == (7, 9, 8)
    window = ecmp.Window(True, 0xA5)
    assert window.register >> fields["OM_ECMP_WINDOW_BASE_LSB"] == 0xA5
    assert window.register & (1 << fields["OM_ECMP_WINDOW_ENABLE"])
    for name, geometry in ecmp.GEOMETRIES.items():
        prefix = {"full": "OM_FULL", "sim": "OM_SIM", "pnr": "OM_PNR"}[name]
        assert (fields[f"{prefix}_GROUP_BITS"], fields[f"{prefix}_SLOT_BITS"]) == (geometry.group_bits,
                                                                                  geometry.slot_bits)
