import ipaddress
import random

import pytest

from omodel import aclgen
from omodel import aclimage as fmt
from omodel import commands as cmd
from omodel.acl import MATCH, Acl, AclAnswer, AclKey, VersionedAcls, make_rule
from omodel.aclbuild import AclSoftware, build_image, image_commands
from omodel.routes import IPV4, IPV6

SIM = fmt.GEOMETRIES["sim"]
TCP = 6


def v4(text):
    return int(ipaddress.IPv4Address(text))


def rule_rows(count):
    return [fmt.rule_row(make_rule(index + 1, IPV4, v4("10.0.0.0") + (index << 8), 24, source_ports=(1000, 2000),
                                   destination_ports=(22, 22), protocol=TCP)) for index in range(count)]


# encodings

def test_node_word_fits_sixteen_references_of_fourteen_bits():
    header = 2 + 2 * (3 + 7 + 3)
    assert header + 16 * fmt.REF_BITS <= 256
    assert fmt.NODE_REF0_MSB + 1 == 16 * fmt.REF_BITS
    refs = [fmt.leaf_ref(1023 - index, index // 2) if index % 2 else fmt.node_ref(1023 - index) for index in range(16)]
    word = fmt.node_word([fmt.NodeCut(1, 120, 2), fmt.NodeCut(3, 14, 2)], refs)
    assert word < 1 << 256 and word >> 254 == fmt.TYPE_NODE
    assert [fmt.node_reference(word, index) for index in range(16)] == refs
    assert len(set(refs)) == 16
    assert fmt.node_cuts(word) == (fmt.NodeCut(1, 120, 2), fmt.NodeCut(3, 14, 2))
    assert fmt.bits(word, 227, 224) == 0
    leaf = fmt.leaf_word([fmt.Descriptor(1023, 15, 1)] + [fmt.Descriptor(index, 0, 16) for index in range(7)])
    assert [fmt.leaf_descriptor(leaf, slot) for slot in range(8)] == \
        [fmt.Descriptor(1023, 15, 1)] + [fmt.Descriptor(index, 0, 16) for index in range(7)]
    assert fmt.bits(leaf, 97, 0) == 0


def test_specification_worked_example():
    node = int("58D60F90_10484121_04841210_4C413104_C4138292_4A4A292C_A400034A_5E2947FF".replace("_", ""), 16)
    leaf = int("9C100802_20404518_10004300_1062430C_55200000_00000000_00000000_00000000".replace("_", ""), 16)
    rows = [int(text.replace("_", ""), 16) for text in (
        "430310000030000F_FFF0000FFFF00000_CB00710000000000_0000000000000000_C000020000000000_0000000000000000",
        "430000600050000F_FFF0016001600000_C633640000000000_0000000000000000_0000000000000000_0000000000000000",
        "400000600090000F_FFF0016001600000_0000000000000000_0000000000000000_0000000000000000_0000000000000000")]
    rules = [make_rule(3, IPV4, v4("203.0.113.0"), 24, v4("192.0.2.0"), 24),
             make_rule(5, IPV4, v4("198.51.100.0"), 24, destination_ports=(22, 22), protocol=TCP),
             make_rule(9, IPV4, destination_ports=(22, 22), protocol=TCP)]
    assert [fmt.rule_row(rule) for rule in rules] == rows
    assert [fmt.decode_rule(row) for row in rows] == rules
    assert fmt.node_cuts(node) == (fmt.NodeCut(3, 13, 3), fmt.NodeCut(0, 31, 1))
    assert fmt.node_word(fmt.node_cuts(node), [fmt.node_reference(node, index) for index in range(16)]) == node
    assert fmt.leaf_word([fmt.leaf_descriptor(leaf, slot) for slot in range(7)]) == leaf

    image = fmt.AclImageData(fmt.GEOMETRIES["full"])
    image.roots[fmt.root_index(IPV4, 0)] = fmt.root_entry(fmt.node_ref(0x100), 2)
    image.words[(2, 0x100)] = node
    image.words[(3, 0x0A5)] = leaf
    for bank, row in zip((2, 3, 4), rows):
        image.rows[(0x031, bank)] = row
    key = AclKey(IPV4, v4("198.51.100.7"), v4("192.0.2.10"), TCP, 49152, 22)
    assert fmt.child_of(node, fmt.key_values(key)) == 13
    walk = fmt.walk(image, 0, key)
    assert walk.answer == AclAnswer(MATCH, 5)
    assert walk.levels == (2, 3) and walk.block == fmt.Descriptor(0x031, 2, 3)


def test_root_entry_fields():
    entry = fmt.root_entry(fmt.leaf_ref(0x3FF, 7), 5, catch_all=0xFFFF)
    assert fmt.bits(entry, 13, 0) == 0x3FFF and fmt.bits(entry, 16, 14) == 5
    assert fmt.bits(entry, 17, 17) == 1 and fmt.bits(entry, 33, 18) == 0xFFFF and entry >> 34 == 0
    assert fmt.decode_root(entry) == fmt.Root(0x3FFF, 5, 0xFFFF)
    assert fmt.decode_root(fmt.root_entry(0, 0)) == fmt.Root(0, 0, None)


# command beats

def test_root_write_beat():
    command = cmd.acl_root_write(63, IPV6, 0x3_FFFF_FFFF)
    beat, = command.beats
    assert command.commit and beat & 0xFF == 0x09
    assert fmt.bits(beat, 13, 8) == 63 and fmt.bits(beat, 14, 14) == 1 and fmt.bits(beat, 127, 64) == 0x3_FFFF_FFFF
    assert fmt.bits(beat, 63, 15) == 0 and beat >> 128 == 0


def test_word_write_beats():
    command = cmd.acl_word_write(7, 1020, [1, 2, 3, 4])
    head = command.beats[0]
    assert command.beats[1:] == [1, 2, 3, 4] and not command.commit
    assert head & 0xFF == 0x0A and fmt.bits(head, 15, 12) == 7 and fmt.bits(head, 25, 16) == 1020
    assert fmt.bits(head, 41, 32) == 3 and head >> 42 == 0
    assert fmt.command_beats(head) == 5
    with pytest.raises(ValueError):
        cmd.acl_word_write(0, 0, [1, 2], commit=True)


@pytest.mark.parametrize("count", [1, 2, 3, 16])
def test_rule_rows_pack_two_to_three_beats(count):
    rows = rule_rows(count)
    command = cmd.rule_row_write(5, 100, rows)
    head = command.beats[0]
    assert head & 0xFF == 0x0B and fmt.bits(head, 15, 12) == 5 and fmt.bits(head, 25, 16) == 100
    assert fmt.bits(head, 44, 32) == count - 1 and head >> 45 == 0
    assert len(command.beats) == 1 + -(-3 * count // 2) == fmt.command_beats(head)
    assert fmt.payload_rows(command.beats[1:], count) == rows
    if count % 2:
        assert command.beats[-1] >> 128 == 0
    assert command.beats[1] & ((1 << 256) - 1) == rows[0] & ((1 << 256) - 1)


# execution and checks

def test_image_loads_through_commands_and_walks_the_same():
    acls = aclgen.generate_acls("ipc", ((0, IPV4, 40), (3, IPV6, 30)), seed=4)
    build = build_image(acls, SIM)
    memory = fmt.AclMemory(SIM)
    commands = image_commands(build.image)
    assert all(memory.execute(command.beats) == 0 for command in commands)
    assert memory.roots == build.image.roots and memory.words == build.image.words
    assert memory.rows == build.image.rows
    assert [command.opcode for command in commands[-2:]] == [cmd.OP_ACL_ROOT] * 2
    rng = random.Random(1)
    for (number, family), acl in acls.items():
        for rule in acl.rules:
            values = [rng.randint(low, high) for low, high in rule.intervals()]
            key = AclKey(family, values[0], values[1], values[4], values[2], values[3])
            assert fmt.walk(memory, number, key).answer == fmt.walk(build.image, number, key).answer


def header_error(beats):
    return fmt.AclMemory(SIM).execute(beats)


@pytest.mark.parametrize("beats, code", [
    ([0x0C], fmt.ERR_OPCODE),
    ([cmd.acl_root_write(0, 0, 0).beats[0] | 1 << 15], fmt.ERR_RESERVED),
    ([cmd.acl_root_write(0, 0, 1 << 34).beats[0]], fmt.ERR_RESERVED),
    ([cmd.acl_root_write(0, 0, 0).beats[0] | 1 << 128], fmt.ERR_RESERVED),
    ([cmd.acl_word_write(0, 0, [0]).beats[0] | 1 << 9, 0], fmt.ERR_RESERVED),
    ([cmd.acl_word_write(0, 0, [0]).beats[0] | 1 << 42, 0], fmt.ERR_RESERVED),
    (cmd.acl_word_write(8, 0, [0]).beats, fmt.ERR_LEVEL),
    (cmd.acl_word_write(0, 256, [0]).beats, fmt.ERR_WORD),
    (cmd.acl_word_write(0, 255, [0, 0]).beats, fmt.ERR_WORD),
    (cmd.acl_word_write(8, 256, [0]).beats, fmt.ERR_LEVEL),
    ([cmd.acl_word_write(0, 0, [0, 0]).beats[0] | 1 << 8, 0, 0], fmt.ERR_COUNT),
    ([cmd.acl_word_write(0, 255, [0, 0]).beats[0] | 1 << 8, 0, 0], fmt.ERR_WORD),
    ([cmd.rule_row_write(0, 0, rule_rows(1)).beats[0] | 1 << 31] + cmd.rule_row_write(0, 0, rule_rows(1)).beats[1:],
     fmt.ERR_RESERVED),
    ([cmd.rule_row_write(0, 0, rule_rows(2)).beats[0] | 1 << 8] + cmd.rule_row_write(0, 0, rule_rows(2)).beats[1:],
     fmt.ERR_COUNT),
    ([cmd.rule_row_write(0, 200, rule_rows(2)).beats[0] | 1 << 8] + cmd.rule_row_write(0, 0, rule_rows(2)).beats[1:],
     fmt.ERR_COUNT),
    (cmd.rule_row_write(0, 128, rule_rows(1)).beats, fmt.ERR_ROW),
    (cmd.rule_row_write(15, 127, rule_rows(2)).beats, fmt.ERR_ROW),
    (cmd.rule_row_write(0, 0, [2 << 382]).beats, fmt.ERR_RESERVED),
    (cmd.rule_row_write(0, 0, [rule_rows(1)[0] | 1 << 256]).beats, fmt.ERR_RESERVED),
    (cmd.rule_row_write(0, 0, [rule_rows(1)[0] & ~(0xFF << 373) | 33 << 373]).beats, fmt.ERR_RULE),
    (cmd.rule_row_write(0, 0, [fmt.rule_row(make_rule(1, IPV6, 0, 128)) | 1 << 373]).beats, fmt.ERR_RULE),
    (cmd.rule_row_write(0, 0, [fmt.rule_row(make_rule(1, IPV6, 0, 0, 0, 128)) | 1 << 365]).beats, fmt.ERR_RULE),
    (cmd.rule_row_write(0, 0, [rule_rows(1)[0] | 0xFFFF << 292]).beats, fmt.ERR_RULE),
    (cmd.rule_row_write(0, 0, [rule_rows(1)[0] | 0xFFFF << 324]).beats, fmt.ERR_RULE),
])
def test_command_checks(beats, code):
    assert header_error(beats) == code


def test_accepted_edges():
    memory = fmt.AclMemory(SIM)
    assert memory.execute(cmd.acl_word_write(7, 255, [5]).beats) == 0
    assert memory.execute(cmd.rule_row_write(15, 127, rule_rows(1)).beats) == 0
    assert memory.execute(cmd.rule_row_write(0, 0, [(0 << 382) | 0xABC]).beats) == 0
    assert memory.execute(cmd.rule_row_write(0, 0, [fmt.rule_row(make_rule(1, IPV6, 0, 128, 0, 128))]).beats) == 0
    assert memory.execute(cmd.acl_root_write(63, 1, fmt.root_entry(fmt.node_ref(3), 7, 9)).beats) == 0
    assert memory.words[(7, 255)] == 5 and memory.rows[(0, 0)] >> 382 == 1
    assert memory.roots[127] == fmt.root_entry(fmt.node_ref(3), 7, 9)


def test_full_geometry_row_edges():
    full = fmt.GEOMETRIES["full"]
    memory = fmt.AclMemory(full)
    assert memory.execute(cmd.rule_row_write(15, 1023, rule_rows(1)).beats) == 0
    assert memory.rows[(1023, 15)] == rule_rows(1)[0]
    assert memory.execute(cmd.rule_row_write(15, 1023, rule_rows(2)).beats) == fmt.ERR_ROW
    assert memory.execute(cmd.rule_row_write(0, 512, rule_rows(1)).beats) == 0
    beats = cmd.rule_row_write(0, 0, rule_rows(1)).beats
    assert memory.execute([beats[0] | 1 << 26] + beats[1:]) == fmt.ERR_RESERVED
    leaf = fmt.leaf_word([fmt.Descriptor(full.rows - 1, 0, 16)])
    assert fmt.leaf_descriptor(leaf, 0) == fmt.Descriptor(1023, 0, 16)


def test_rows_before_a_failing_row_stay_written():
    rows = rule_rows(4)
    rows[2] |= 1 << 260
    memory = fmt.AclMemory(SIM)
    assert memory.execute(cmd.rule_row_write(14, 3, rows).beats) == fmt.ERR_RESERVED
    assert set(memory.rows) == {(3, 14), (3, 15)}
    assert memory.rows[(3, 15)] == rows[1]


# committed rows repair only

def test_committed_row_that_changes_its_rule_is_refused():
    rule10 = make_rule(10, IPV4, v4("10.1.1.0"), 24, destination_ports=(22, 22), protocol=TCP)
    filler = [make_rule(10 + index, IPV4, v4("10.1.0.0") + (index << 8), 24, destination_ports=(53, 53),
                        protocol=17) for index in range(2, 24)]
    rule90 = make_rule(90, IPV4, v4("10.0.0.0"), 8, destination_ports=(22, 22), protocol=TCP)
    acl = Acl(IPV4, [rule10] + filler + [rule90])
    build = build_image({(0, IPV4): acl}, SIM)
    assert build.trees[(0, IPV4)].node_levels >= 1
    memory = fmt.AclMemory(SIM)
    memory.load(build.image)
    (row, bank), = [place for place, data in memory.rows.items() if fmt.decode_rule(data) == rule10]

    widened = rule10._replace(source=v4("10.1.0.0"), source_length=16)
    with pytest.raises(fmt.RepairRuleError):
        memory.execute(cmd.rule_row_write(bank, row, [fmt.rule_row(widened)], commit=True).beats)
    renumbered = rule10._replace(number=11)
    with pytest.raises(fmt.RepairRuleError):
        memory.execute(cmd.rule_row_write(bank, row, [fmt.rule_row(renumbered)], commit=True).beats)
    assert fmt.decode_rule(memory.rows[(row, bank)]) == rule10

    # the repair of the same rule goes in; prefix bits beyond the length are not part of the rule
    repaired = fmt.rule_row(rule10) | (0x5 << 128)
    assert memory.execute(cmd.rule_row_write(bank, row, [repaired], commit=True).beats) == 0
    assert memory.kinds[("row", row, bank)] == "committed"

    # taken in place, the edit leaves keys whose walk answers a list that was never committed
    versions = VersionedAcls({(0, IPV4): acl})
    edited = versions.commit({(0, IPV4): Acl(IPV4, [widened] + filler + [rule90])})
    loose = fmt.AclMemory(SIM, repair_only=False)
    loose.load(build.image)
    assert loose.execute(cmd.rule_row_write(bank, row, [fmt.rule_row(widened)], commit=True).beats) == 0
    keys = [AclKey(IPV4, v4("10.1.0.5") + (third << 8), v4("192.0.2.1"), TCP, 999, 22) for third in range(256)]
    stale = [key for key in keys if fmt.walk(loose, 0, key).answer != versions.classify(0, key, edited)]
    assert stale
    assert all(fmt.walk(loose, 0, key).answer == AclAnswer(MATCH, 90) for key in stale)
    assert all(versions.classify(0, key, edited) == AclAnswer(MATCH, 10) for key in stale)


# software side

def edited(acl, rng):
    """The list with one rule widened, dropped or added between two numbers."""
    rules = list(acl.rules)
    body = [index for index, rule in enumerate(rules) if not rule.is_wildcard()]
    choice = rng.randrange(3)
    if choice == 0 and body:
        index = rng.choice(body)
        rule = rules[index]
        width = 32 if acl.family == IPV4 else 128
        length = max(0, rule.source_length - rng.randint(1, 8))
        rules[index] = rule._replace(source=rule.source >> (width - length) << (width - length) if length else 0,
                                     source_length=length)
    elif choice == 1 and len(body) > 1:
        rules.pop(rng.choice(body))
    else:
        index = rng.randrange(len(rules))
        low = rules[index - 1].number if index else 0
        if rules[index].number - low > 1:
            template = rules[rng.choice(body)] if body else rules[index]
            rules.insert(index, template._replace(number=low + 1, protocol=17, destination_low=53,
                                                  destination_high=53))
    return Acl(acl.family, rules, acl.catch_all)


def sample_keys(acls, rng, count):
    rules = [rule for acl in acls for rule in acl.rules]
    keys = []
    for _ in range(count):
        rule = rng.choice(rules)
        values = [rng.choice((low, high)) if rng.random() < 0.3 else rng.randint(low, high)
                  for low, high in rule.intervals()]
        keys.append(AclKey(rule.family, values[0], values[1], values[4], values[2], values[3]))
    return keys


def test_rebuilds_under_lookups_answer_from_one_version_at_every_command():
    rng = random.Random(21)
    lists = aclgen.generate_acls("acl", ((0, IPV4, 30), (1, IPV6, 20), (2, IPV4, 24)), seed=6)
    software = AclSoftware(SIM)
    memory = fmt.AclMemory(SIM)
    for ident, acl in lists.items():
        for command in software.place(ident, acl):
            assert memory.execute(command.beats) == 0
    versions = VersionedAcls(lists)
    software.fence_posted()
    software.fence_completed()

    for step in range(10):
        ident = rng.choice(sorted(lists))
        new = edited(lists[ident], rng)
        keys = sample_keys([lists[ident], new], rng, 60)
        commands = software.place(ident, new)
        old_version = versions.latest
        new_version = versions.commit({ident: new})
        for command in commands:
            in_force = new_version if command.opcode == cmd.OP_ACL_ROOT else old_version
            assert memory.execute(command.beats) == 0
            for key in keys:
                assert fmt.walk(memory, ident[0], key).answer == versions.classify(ident[0], key, in_force)
        lists[ident] = new
        if step % 3 == 2:
            software.fence_posted()
            software.fence_completed()

    row, bank = rng.choice(sorted(software.image.rows))
    assert memory.execute(software.repair(row, bank).beats) == 0
    for command in software.remove((1, IPV6)):
        assert memory.execute(command.beats) == 0
    versions.commit({(1, IPV6): None})
    for key in sample_keys([lists[(1, IPV6)]], rng, 20):
        assert fmt.walk(memory, 1, key).answer == versions.classify(1, key) == AclAnswer(fmt.NO_MATCH_ANSWER.status, 0)
