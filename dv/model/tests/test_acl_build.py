import ipaddress
import json
import random

import pytest

from omodel import aclbuild, aclgen
from omodel import aclimage as fmt
from omodel.acl import MATCH, NO_MATCH, POISON, Acl, AclAnswer, AclKey, classify, make_rule, wildcard_rule
from omodel.aclbuild import AclFitError, build_acls, build_image, build_tree, largest_overlap
from omodel.routes import IPV4, IPV6

SIM = fmt.GEOMETRIES["sim"]
TCP = 6


def v4(text):
    return int(ipaddress.IPv4Address(text))


def keys_in_rules(acl, rng, count):
    """Keys drawn inside random rules of the list, a fifth of their fields at a range end, plus random keys."""
    keys = []
    for index in range(count):
        if not acl.rules or index % 10 == 9:
            width = 32 if acl.family == IPV4 else 128
            keys.append(AclKey(acl.family, rng.getrandbits(width), rng.getrandbits(width), rng.choice((1, 6, 17, 47)),
                               rng.randrange(65536), rng.randrange(65536)))
            continue
        rule = acl.rules[rng.randrange(len(acl.rules))]
        values = [rng.choice((low, high)) if rng.random() < 0.2 else rng.randint(low, high)
                  for low, high in rule.intervals()]
        keys.append(AclKey(acl.family, values[0], values[1], values[4], values[2], values[3]))
    return keys


def check_image(acls, build, rng, per_acl):
    walked = 0
    for (number, family), acl in acls.items():
        for key in keys_in_rules(acl, rng, per_acl):
            expected = classify(acl, key)
            assert fmt.walk(build.image, number, key).answer == expected, (number, family, key)
            assert build.trees[(number, family)].classify(key) == (expected.rule if expected.status == MATCH
                                                                   else None)
            walked += expected.status == MATCH
    return walked


# image rules, checked from the image alone

def count_upto(limit, mask, value, width):
    """Values x in [0, limit] of width bits with x & mask == value, counted bit by bit from the top."""
    if limit < 0:
        return 0
    total = 0
    for bit in range(width - 1, -1, -1):
        free_below = (~mask & ((1 << bit) - 1)).bit_count()
        fixed = mask >> bit & 1
        wanted = value >> bit & 1
        if limit >> bit & 1:
            if not fixed or not wanted:
                total += 1 << free_below
            if fixed and not wanted:
                return total
        elif fixed and wanted:
            return total
    return total + 1


def rule_spans(rule):
    """Inclusive (low, high) of each field in the image's coordinates (addresses normalized)."""
    spans = []
    for value, length in ((rule.source, rule.source_length), (rule.destination, rule.destination_length)):
        low = fmt.normalized(rule.family, value)
        spans.append((low, low | ((1 << (fmt.KEY_BITS - length)) - 1)))
    spans.append((rule.source_low, rule.source_high))
    spans.append((rule.destination_low, rule.destination_high))
    spans.append((0, 255) if rule.protocol is None else (rule.protocol, rule.protocol))
    return spans


def keys_inside(span, mask, value, width):
    low, high = span
    return count_upto(high, mask, value, width) - count_upto(low - 1, mask, value, width)


def meets(rule, region):
    return all(keys_inside(span, mask, value, width) > 0
               for span, mask, value, width in zip(rule_spans(rule), *region, fmt.FIELD_WIDTHS))


def covers_region(rule, region):
    return all(keys_inside(span, mask, value, width) == 1 << (width - mask.bit_count())
               for span, mask, value, width in zip(rule_spans(rule), *region, fmt.FIELD_WIDTHS))


def reached(image, number, family):
    """Root entry, and the regions of the keys of the family that reach each leaf descriptor (level, word,
    slot) and each empty reference ("empty")."""
    root = fmt.decode_root(image.roots.get(fmt.root_index(family, number), 0))
    zero = 0 if family == IPV6 else (1 << 96) - 1
    pending = [(root.ref, root.start, ((zero, zero, 0, 0, 0), (0, 0, 0, 0, 0)))]
    regions = {}
    while pending:
        ref, level, region = pending.pop()
        kind = ref >> 10
        if kind == 0:
            regions.setdefault("empty", []).append(region)
            continue
        word = image.words[(level, ref & 0x3FF)]
        if kind != 1:
            regions.setdefault((level, ref & 0x3FF, kind & 7), []).append(region)
            continue
        cuts = [cut for cut in fmt.node_cuts(word) if cut.width]
        for child in range(1 << sum(cut.width for cut in cuts)):
            masks, values = list(region[0]), list(region[1])
            rest = child
            for cut in reversed(cuts):
                shift = fmt.FIELD_WIDTHS[cut.field] - cut.offset - cut.width
                masks[cut.field] |= ((1 << cut.width) - 1) << shift
                values[cut.field] |= (rest & ((1 << cut.width) - 1)) << shift
                rest >>= cut.width
            pending.append((fmt.node_reference(word, child), level + 1, (tuple(masks), tuple(values))))
    return root, regions


def check_image_rules(image, acls):
    """Every block holds, in bank order, exactly the rules that the interface specification's ACL images rules
    give the keys that reach it, and every empty reference is reached only by keys that no rule but the
    catch-all matches."""
    blocks = 0
    for (number, family), acl in acls.items():
        root, regions = reached(image, number, family)
        rules = list(acl.rules)
        catch_all = acl.catch_all
        if rules and rules[-1].is_wildcard():
            catch_all = rules.pop().number
        assert root.catch_all == catch_all, (number, family)
        for place, group in regions.items():
            required = []
            for rule in rules:
                if any(meets(rule, region) for region in group):
                    required.append(rule)
                    if all(covers_region(rule, region) for region in group):
                        break
            if place == "empty":
                assert required == [], (number, family)
                continue
            level, word, slot = place
            descriptor = fmt.leaf_descriptor(image.words[(level, word)], slot)
            held = [fmt.decode_rule(image.rows[(descriptor.row, bank)])
                    for bank in range(descriptor.bank, descriptor.bank + descriptor.count)]
            assert held == required, (number, family, place)
            blocks += 1
    return blocks


# the nested rules of the design review

def nested_nine():
    sources = [(v4("10.1.1.0"), 24), (v4("10.1.0.0"), 16), (v4("10.0.0.0"), 8), (0, 0)]
    rules = []
    for destination, length in ((v4("192.0.2.10"), 32), (v4("192.0.2.0"), 24)):
        for source, source_length in sources:
            rules.append(make_rule(10 * (len(rules) + 1), IPV4, source, source_length, destination, length,
                                   destination_ports=(22, 22), protocol=TCP))
    rules.append(make_rule(90, IPV4, v4("10.0.0.0"), 8, destination_ports=(22, 22), protocol=TCP))
    return rules


def test_nine_nested_rules_fit_one_block_of_nine():
    acl = Acl(IPV4, nested_nine())
    point = AclKey(IPV4, v4("10.1.1.5"), v4("192.0.2.10"), TCP, 40000, 22)
    assert all(rule.matches(point) for rule in acl.rules)
    members, _ = largest_overlap(acl.rules)
    assert len(members) == 9

    build = build_image({(0, IPV4): acl}, SIM)
    walk = fmt.walk(build.image, 0, point)
    assert walk.answer == classify(acl, point) == AclAnswer(MATCH, 10)
    assert walk.block.count == 9
    assert build.figures["largest block"] == 9


def test_nine_nested_rules_stay_together_under_cuts():
    rng = random.Random(32)
    filler = [make_rule(0, IPV4, v4(f"172.16.{index}.0"), 24, rng.getrandbits(32), 32,
                        destination_ports=(index + 1, index + 1), protocol=17) for index in range(40)]
    rules = [rule._replace(number=number + 1) for number, rule in enumerate(nested_nine() + filler)]
    acl = Acl(IPV4, rules)
    build = build_image({(1, IPV4): acl}, SIM)
    assert build.trees[(1, IPV4)].node_levels >= 1
    point = AclKey(IPV4, v4("10.1.1.5"), v4("192.0.2.10"), TCP, 22, 22)
    walk = fmt.walk(build.image, 1, point)
    assert walk.answer == classify(acl, point) == AclAnswer(MATCH, 1)
    assert walk.block.count >= 9
    check_image({(1, IPV4): acl}, build, rng, 400)


def test_seventeen_rules_on_one_point_are_refused_with_the_reason():
    rules = [make_rule(index + 1, IPV4, v4("10.0.0.0"), 8 + index, destination_ports=(22, 22 + index), protocol=TCP)
             for index in range(17)]
    assert len(largest_overlap(rules)[0]) == 17
    with pytest.raises(AclFitError, match="more than a block of 16"):
        build_tree(Acl(IPV4, rules), (0, IPV4))
    build = build_acls({(0, IPV4): Acl(IPV4, rules)}, SIM)
    assert build.image is None and build.problems


# builder against the brute force

@pytest.mark.parametrize("kind", aclgen.KINDS)
def test_generated_sets_walk_like_the_brute_force(kind):
    layout = ((0, IPV4, 48), (1, IPV4, 24), (2, IPV6, 40), (3, IPV6, 1), (4, IPV4, 0))
    acls = aclgen.generate_acls(kind, layout, seed=7)
    build = build_image(acls, SIM)
    hits = check_image(acls, build, random.Random(kind), 300)
    assert hits > 600
    assert check_image_rules(build.image, acls) > 10
    figures = build.figures
    assert figures["stored rules"] <= figures["leaf rules"]
    assert figures["rules"] == 113


def test_shared_blocks_and_inside_earlier_still_walk_like_the_brute_force():
    acls = aclgen.generate_acls("acl", ((0, IPV4, 60), (1, IPV6, 40)), seed=3)
    plain = build_image(acls, SIM)
    shared = build_image(acls, SIM, shared_blocks=True, inside_earlier=True)
    assert shared.figures["stored rules"] <= plain.figures["stored rules"]
    check_image(acls, shared, random.Random(4), 300)


def test_lookahead_keeps_the_tree_that_stores_fewer_rules():
    acl = aclgen.generate_acl("acl", IPV4, 128, 5)
    plain = build_tree(acl, (0, IPV4), lookahead=0)
    chosen = build_tree(acl, (0, IPV4))
    assert aclbuild.stored_rules(chosen) < aclbuild.stored_rules(plain)
    assert chosen.node_levels <= 7
    unspent = aclbuild.TreeBuilder(acl, (0, IPV4), budget=0).build()
    assert aclbuild.stored_rules(unspent) == aclbuild.stored_rules(plain)
    acls = {(0, IPV4): acl}
    build = build_image(acls, SIM)
    assert build.figures["leaf rules"] == aclbuild.stored_rules(chosen)
    assert check_image(acls, build, random.Random(5), 400) > 250
    assert check_image_rules(build.image, acls) > 10


def test_lookahead_is_not_tried_on_a_list_that_plain_cuts_refuse():
    rules = [make_rule(index + 1, IPV4, v4("10.0.0.0"), 8 + index, destination_ports=(22, 22 + index), protocol=TCP)
             for index in range(17)]
    with pytest.raises(AclFitError, match="more than a block of 16"):
        build_tree(Acl(IPV4, rules), (0, IPV4), lookahead=4)


def test_urgent_cuts_rescue_a_list_that_thrifty_cuts_leave_too_deep():
    acl = aclgen.generate_acl("acl", IPV4, 256, 1004)
    with pytest.raises(AclFitError, match="node depth 7"):
        build_tree(acl, (4, IPV4), retries=0, lookahead=0)
    acls = {(4, IPV4): acl}
    build = build_image(acls, fmt.GEOMETRIES["full"], lookahead=0)
    tree = build.trees[(4, IPV4)]
    assert tree.rebuilds > 0 and tree.node_levels == 7 and build.starts[(4, IPV4)] == 0
    assert check_image(acls, build, random.Random(8), 300) > 200


def test_catch_all_and_empty_references():
    rules = [make_rule(1, IPV4, destination=v4("192.0.2.0"), destination_length=24, protocol=TCP),
             wildcard_rule(2, IPV4)]
    build = build_image({(9, IPV4): Acl(IPV4, rules), (10, IPV4): Acl(IPV4, rules[:1]),
                         (11, IPV4): Acl(IPV4, [], catch_all=7)}, SIM)
    tree = build.trees[(9, IPV4)]
    assert tree.catch_all == 2 and tree.rules == rules[:1]
    outside = AclKey(IPV4, 1, v4("198.51.100.1"), TCP, 1, 1)
    inside = AclKey(IPV4, 1, v4("192.0.2.1"), TCP, 1, 1)
    assert fmt.walk(build.image, 9, outside).answer == AclAnswer(MATCH, 2)
    assert fmt.walk(build.image, 9, inside).answer == AclAnswer(MATCH, 1)
    assert fmt.walk(build.image, 10, outside).answer == AclAnswer(NO_MATCH, 0)
    assert fmt.walk(build.image, 11, outside).answer == AclAnswer(MATCH, 7)
    assert fmt.walk(build.image, 12, outside).answer == AclAnswer(NO_MATCH, 0)
    assert fmt.decode_root(build.image.roots[fmt.root_index(IPV4, 11)]).ref == 0


def test_refusal_when_the_rule_ram_or_a_level_is_full():
    acls = aclgen.generate_acls("ipc", ((0, IPV4, 60),), seed=5)
    tiny = fmt.AclRamGeometry(word_bits=0, row_bits=1)
    build = build_acls(acls, tiny)
    assert build.image is None
    assert any("rule RAM needs" in problem for problem in build.problems)
    assert any("words, more than its 1 free" in problem for problem in build.problems)
    with pytest.raises(AclFitError):
        build_image(acls, tiny)


def test_every_tree_keeps_its_leaf_words_within_level_seven():
    acls = aclgen.generate_acls("fw", ((0, IPV4, 64), (1, IPV4, 8)), seed=2)
    build = build_image(acls, SIM)
    for ident, tree in build.trees.items():
        start = build.starts[ident]
        assert start + tree.node_levels <= 7
        assert all(start + level <= 7 for level, _ in tree.leaf_levels())
    assert isinstance(build.trees[(1, IPV4)].root, aclbuild.Leaf)
    assert build.trees[(0, IPV4)].node_levels >= 2


# rule RAM placement

def test_a_block_that_a_segment_can_take_as_a_run_shares_its_banks():
    order = {rule: index for index, rule in enumerate("abcdefgh")}
    ram = aclbuild.RuleRam()
    ram.add(tuple("abc"), 0, order)
    ram.add(tuple("bcd"), 0, order)
    ram.add(tuple("bc"), 0, order)
    ram.pack()
    assert ram.stored == 4 and ram.rows == [list("abcd")]
    assert ram.spot(tuple("abc")) == (0, 0)
    assert ram.spot(tuple("bcd")) == (0, 1)
    assert ram.spot(tuple("bc")) == (0, 1)


def test_a_segment_grows_only_while_every_block_in_it_stays_a_run():
    order = {rule: index for index, rule in enumerate("abcdefgh")}
    ram = aclbuild.RuleRam()
    ram.add(tuple("ac"), 0, order)
    ram.add(tuple("ab"), 0, order)  # taking b would split a, c
    ram.add(tuple("abc"), 0, order)  # a, b grows by c
    ram.pack()
    assert ram.stored == 5
    for block in ("ac", "ab", "abc"):
        row, bank = ram.spot(tuple(block))
        assert ram.rows[row][bank:bank + len(block)] == list(block)


def test_segments_of_different_trees_do_not_merge_and_rows_fill_longest_first():
    order = {(owner, rule): index for owner in range(6) for index, rule in enumerate("abcdefghijklmnop")}
    ram = aclbuild.RuleRam()
    ram.add(((0, "a"), (0, "b"), (0, "c")), 0, order)
    ram.add(((0, "c"), (0, "d")), 1, order)
    for owner, length in ((2, 10), (3, 9), (4, 7), (5, 6)):
        ram.add(tuple((owner, rule) for rule in "abcdefghijklmnop"[:length]), owner, order)
    ram.pack()
    assert ram.stored == 3 + 2 + 10 + 9 + 7 + 6
    assert len(ram.rows) == 3
    assert sorted(len(row) for row in ram.rows) == [5, 16, 16]


def test_images_keep_the_image_rules_when_blocks_share_segments():
    acls = aclgen.generate_acls("fw", ((0, IPV4, 80), (1, IPV6, 60), (2, IPV4, 40)), seed=12)
    build = build_image(acls, SIM)
    assert build.figures["stored rules"] < build.figures["leaf rules"]
    assert check_image_rules(build.image, acls) > 30
    check_image(acls, build, random.Random(11), 300)


def test_region_count_of_the_image_rule_check_against_enumeration():
    rng = random.Random(3)
    for _ in range(300):
        mask = rng.getrandbits(8)
        value = rng.getrandbits(8) & mask
        limit = rng.randrange(-1, 256)
        assert count_upto(limit, mask, value, 8) == sum(1 for x in range(limit + 1) if x & mask == value)


def test_image_rule_check_finds_a_missing_and_an_extra_rule():
    rules = [make_rule(1, IPV4, destination=v4("192.0.2.0"), destination_length=24, protocol=TCP),
             make_rule(2, IPV4, destination_ports=(22, 22)), wildcard_rule(3, IPV4)]
    acls = {(0, IPV4): Acl(IPV4, rules)}
    build = build_image(acls, SIM)
    assert check_image_rules(build.image, acls) == 1
    short = fmt.AclImageData(SIM, dict(build.image.roots), dict(build.image.words), dict(build.image.rows))
    place = next(place for place, word in short.words.items() if word >> 254 == fmt.TYPE_LEAF)
    descriptor = fmt.leaf_descriptor(short.words[place], 0)
    short.words[place] = fmt.leaf_word([descriptor._replace(count=descriptor.count - 1)])
    with pytest.raises(AssertionError):
        check_image_rules(short, acls)
    with pytest.raises(AssertionError):
        check_image_rules(build.image, {(0, IPV4): Acl(IPV4, [rules[0], rules[2]])})


# overlap

def test_largest_overlap_leaves_out_rules_inside_earlier_ones():
    outer = make_rule(1, IPV4, v4("10.0.0.0"), 8)
    inner = make_rule(2, IPV4, v4("10.1.0.0"), 16)
    other = make_rule(3, IPV4, destination_ports=(22, 22))
    members, point = largest_overlap([outer, inner, other])
    assert members == [outer, other]
    key = AclKey(IPV4, point[0], point[1], point[4], point[2], point[3])
    assert all(rule.matches(key) for rule in members)
    assert len(largest_overlap([inner, outer, other])[0]) == 3


# generator

def test_generator_is_deterministic_and_keeps_its_shape():
    layout = ((0, IPV4, 40), (5, IPV6, 30))
    first = aclgen.generate_acls("fw", layout, seed=9)
    assert first == aclgen.generate_acls("fw", layout, seed=9)
    assert first != aclgen.generate_acls("fw", layout, seed=10)
    assert first[(0, IPV4)] == aclgen.generate_acls("fw", ((0, IPV4, 40),), seed=9)[(0, IPV4)]
    for (number, family), acl in first.items():
        assert acl.family == family and len(acl) == dict(((n, f), s) for n, f, s in layout)[(number, family)]
        numbers = [rule.number for rule in acl.rules]
        assert numbers == sorted(set(numbers))
        assert acl.rules[-1].is_wildcard()
        assert not any(rule.is_wildcard() for rule in acl.rules[:-1])
        assert len({rule.match_fields for rule in acl.rules}) == len(acl)


def test_ipv6_lists_keep_the_containments_of_their_ipv4_source():
    rng = random.Random(6)
    source = aclgen.generate_ipv4_style("acl", 60, random.Random(1))
    derived = aclgen.derive_ipv6(source, rng.getrandbits(64))
    for rule4, rule6 in zip(source.rules, derived.rules):
        assert rule6.number == rule4.number and rule6.family == IPV6
        assert (rule4.source_length == 0) == (rule6.source_length == 0)
        assert rule4.protocol != 1 or rule6.protocol == 58
    for a4, a6 in zip(source.rules, derived.rules):
        for b4, b6 in zip(source.rules, derived.rules):
            assert a4.contains(b4) == a6.contains(b6) or a4.protocol == 1 or b4.protocol == 1
    spread = aclgen.PrefixSpread(5)
    assert spread.map(0, 0) == (0, 0)
    host, length = spread.map(v4("192.0.2.1"), 32)
    assert length == 128 and host >> 125 == 1
    assert spread.map(v4("192.0.2.0"), 24)[1] == 48 and spread.map(v4("192.0.0.0"), 16)[1] == 32


def test_seed_files_are_complete(tmp_path):
    for kind in aclgen.KINDS:
        seed = aclgen.read_seed(kind)
        assert seed["prefix_pairs"] and seed["protocols"]
    broken = json.loads(aclgen.seed_path("acl").read_text())
    broken["port_pairs"].append(["wc", "xx", 1])
    path = tmp_path / "broken.json"
    path.write_text(json.dumps(broken))
    with pytest.raises(ValueError):
        aclgen.read_seed(path=path)


# image checks of the walk

def hand_image():
    image = fmt.AclImageData(SIM)
    rule = make_rule(4, IPV4, destination_ports=(22, 22), protocol=TCP)
    image.rows[(3, 5)] = fmt.rule_row(rule)
    image.words[(2, 9)] = fmt.leaf_word([fmt.Descriptor(3, 5, 1)])
    image.words[(1, 6)] = fmt.node_word([fmt.NodeCut(3, 15, 1)], [fmt.leaf_ref(9, 0), fmt.empty_ref()])
    image.roots[fmt.root_index(IPV4, 0)] = fmt.root_entry(fmt.node_ref(6), 1, catch_all=50)
    return image


def test_hand_image_walks():
    image = hand_image()
    even = AclKey(IPV4, 1, 2, TCP, 5, 22)
    odd = AclKey(IPV4, 1, 2, TCP, 5, 23)
    assert fmt.walk(image, 0, even) == fmt.Walk(AclAnswer(MATCH, 4), (1, 2), fmt.Descriptor(3, 5, 1))
    assert fmt.walk(image, 0, odd).answer == AclAnswer(MATCH, 50)
    assert fmt.walk(image, 0, even._replace(protocol=17)).answer == AclAnswer(MATCH, 50)


@pytest.mark.parametrize("change, cause", [
    (lambda image: image.roots.update({0: fmt.root_entry(0b0010 << 10, 1)}), "reserved reference kind"),
    (lambda image: image.roots.update({0: fmt.root_entry(fmt.node_ref(300), 1)}), "word out of range"),
    (lambda image: image.roots.update({0: fmt.root_entry(fmt.leaf_ref(6, 0), 1)}), "another type"),
    (lambda image: image.words.update({(7, 6): image.words[(1, 6)]}) or
     image.roots.update({0: fmt.root_entry(fmt.node_ref(6), 7)}), "node at level 7"),
    (lambda image: image.words.update({(1, 6): image.words[(1, 6)] | (5 << 251)}), "cut A"),
    (lambda image: image.words.update({(1, 6): image.words[(1, 6)] & ~(7 << 241) | (4 << 241) | (1 << 228)}),
     "cut A"),
    (lambda image: image.words.update({(1, 6): fmt.node_word([fmt.NodeCut(4, 7, 2)], [0] * 4)}), "cut A offset"),
    (lambda image: image.words.update({(2, 9): image.words[(2, 9)] & ~(0xF << 250)}), "leaf slot"),
    (lambda image: image.words.update({(1, 6): fmt.node_word([fmt.NodeCut(3, 15, 1)], [fmt.leaf_ref(9, 1), 0])}),
     "leaf slot"),
    (lambda image: image.words.update({(2, 9): fmt.leaf_word([fmt.Descriptor(3, 5, 12)])}), "descriptor"),
    (lambda image: image.words.update({(2, 9): fmt.leaf_word([fmt.Descriptor(200, 5, 1)])}), "descriptor"),
    (lambda image: image.rows.update({(3, 5): image.rows[(3, 5)] | (1 << 381)}), "type or family"),
    (lambda image: image.rows.pop((3, 5)), "type or family"),
])
def test_format_errors_poison(change, cause):
    image = hand_image()
    change(image)
    walk = fmt.walk(image, 0, AclKey(IPV4, 1, 2, TCP, 5, 22))
    assert walk.answer == AclAnswer(POISON, 0)
    assert cause in walk.poison


def test_damage_poisons_and_the_catch_all_never_answers_for_it():
    image = hand_image()
    key = AclKey(IPV4, 1, 2, TCP, 5, 22)
    for place in (("root", 0), ("word", 1, 6), ("word", 2, 9), ("row", 3, 5)):
        assert fmt.walk(image, 0, key, damaged={place}).answer == AclAnswer(POISON, 0)
    assert fmt.walk(image, 0, key._replace(destination_port=23), damaged={("word", 2, 9)}).answer == \
        AclAnswer(MATCH, 50)


def test_a_damaged_row_poisons_even_below_a_matching_bank():
    rules = [make_rule(1, IPV4, protocol=TCP), make_rule(2, IPV4, protocol=17)]
    build = build_image({(0, IPV4): Acl(IPV4, rules)}, SIM)
    key = AclKey(IPV4, 1, 2, TCP, 5, 22)
    walk = fmt.walk(build.image, 0, key)
    assert walk.answer == AclAnswer(MATCH, 1) and walk.block.count == 2
    damaged = {("row", walk.block.row, walk.block.bank + 1)}
    assert fmt.walk(build.image, 0, key, damaged).answer == AclAnswer(POISON, 0)
