import ipaddress
import random

import pytest

from omodel import acl as acl_model
from omodel.acl import (MATCH, NO_MATCH, NOT_CLASSIFIED, Acl, AclAnswer, AclKey, VersionedAcls, classify,
                        format_rule, make_rule, parse_rule, read_acls, wildcard_rule, write_acls)
from omodel.routes import IPV4, IPV6

TCP = 6
UDP = 17


def v4(text):
    return int(ipaddress.IPv4Address(text))


def v6(text):
    return int(ipaddress.IPv6Address(text))


def key4(source, destination, protocol=TCP, source_port=1234, destination_port=80):
    return AclKey(IPV4, v4(source), v4(destination), protocol, source_port, destination_port)


def key6(source, destination, protocol=TCP, source_port=1234, destination_port=80):
    return AclKey(IPV6, v6(source), v6(destination), protocol, source_port, destination_port)


def answer(rules, key, catch_all=None, family=IPV4):
    return classify(Acl(family, rules, catch_all), key)


# prefixes

@pytest.mark.parametrize("length, inside, outside", [
    (0, "255.255.255.255", None),
    (1, "127.255.255.255", "128.0.0.0"),
    (31, "10.0.0.5", "10.0.0.6"),
    (32, "10.0.0.4", "10.0.0.5"),
])
def test_ipv4_source_prefix_lengths(length, inside, outside):
    rule = make_rule(7, IPV4, v4("10.0.0.4"), length)
    assert answer([rule], key4(inside, "1.2.3.4")) == AclAnswer(MATCH, 7)
    if outside is not None:
        assert answer([rule], key4(outside, "1.2.3.4")) == AclAnswer(NO_MATCH, 0)


@pytest.mark.parametrize("length, inside, outside", [
    (0, "ffff::1", None),
    (1, "7fff::", "8000::"),
    (127, "2001:db8::4", "2001:db8::6"),
    (128, "2001:db8::5", "2001:db8::4"),
])
def test_ipv6_destination_prefix_lengths(length, inside, outside):
    rule = make_rule(9, IPV6, destination=v6("2001:db8::5"), destination_length=length)
    assert answer([rule], key6("::1", inside), family=IPV6) == AclAnswer(MATCH, 9)
    if outside is not None:
        assert answer([rule], key6("::1", outside), family=IPV6) == AclAnswer(NO_MATCH, 0)


def test_host_bits_of_a_prefix_are_cleared():
    rule = make_rule(1, IPV4, v4("10.1.2.3"), 16, v4("192.0.2.77"), 24)
    assert rule.source == v4("10.1.0.0") and rule.destination == v4("192.0.2.0")
    assert rule.matches(key4("10.1.200.1", "192.0.2.1"))


# ports and protocol

@pytest.mark.parametrize("ports, port, hit", [
    ((0, 65535), 0, True), ((0, 65535), 65535, True),
    ((443, 443), 443, True), ((443, 443), 442, False), ((443, 443), 444, False),
    ((1000, 1999), 999, False), ((1000, 1999), 1000, True), ((1000, 1999), 1999, True), ((1000, 1999), 2000, False),
])
def test_destination_port_ranges(ports, port, hit):
    rule = make_rule(3, IPV4, destination_ports=ports, protocol=TCP)
    assert rule.matches(key4("1.1.1.1", "2.2.2.2", destination_port=port)) == hit


def test_adjacent_source_port_ranges_split_at_the_boundary():
    rules = [make_rule(10, IPV4, source_ports=(1000, 1999)), make_rule(20, IPV4, source_ports=(2000, 2999))]
    for port, expected in ((999, None), (1000, 10), (1999, 10), (2000, 20), (2999, 20), (3000, None)):
        got = answer(rules, key4("1.1.1.1", "2.2.2.2", source_port=port))
        assert got == (AclAnswer(MATCH, expected) if expected else AclAnswer(NO_MATCH, 0))


def test_protocol_any_and_exact():
    rules = [make_rule(5, IPV4, protocol=UDP, destination_ports=(53, 53)),
             make_rule(6, IPV4, destination_ports=(53, 53))]
    assert answer(rules, key4("1.1.1.1", "2.2.2.2", UDP, destination_port=53)) == AclAnswer(MATCH, 5)
    assert answer(rules, key4("1.1.1.1", "2.2.2.2", TCP, destination_port=53)) == AclAnswer(MATCH, 6)
    assert answer(rules, key4("1.1.1.1", "2.2.2.2", 0, destination_port=53)) == AclAnswer(MATCH, 6)
    assert answer(rules[:1], key4("1.1.1.1", "2.2.2.2", 255, destination_port=53)) == AclAnswer(NO_MATCH, 0)


# list order, catch-all and families

def test_first_match_in_list_order_wins_over_a_more_specific_later_rule():
    rules = [make_rule(5, IPV4, v4("198.51.100.0"), 24, destination_ports=(22, 22), protocol=TCP),
             make_rule(9, IPV4, destination_ports=(22, 22), protocol=TCP),
             make_rule(12, IPV4, v4("198.51.100.7"), 32, destination_ports=(22, 22), protocol=TCP)]
    assert answer(rules, key4("198.51.100.7", "192.0.2.10", destination_port=22)) == AclAnswer(MATCH, 5)
    assert answer(rules, key4("203.0.113.1", "192.0.2.10", destination_port=22)) == AclAnswer(MATCH, 9)
    assert answer(rules, key4("203.0.113.1", "192.0.2.10", destination_port=23)) == AclAnswer(NO_MATCH, 0)


def test_catch_all_answers_only_when_no_rule_matches():
    rules = [make_rule(1, IPV4, destination_ports=(80, 80))]
    assert answer(rules, key4("1.1.1.1", "2.2.2.2", destination_port=80), catch_all=100) == AclAnswer(MATCH, 1)
    assert answer(rules, key4("1.1.1.1", "2.2.2.2", destination_port=81), catch_all=100) == AclAnswer(MATCH, 100)
    trailing = rules + [wildcard_rule(100, IPV4)]
    assert answer(trailing, key4("1.1.1.1", "2.2.2.2", destination_port=81)) == AclAnswer(MATCH, 100)


def test_keys_of_the_other_family_never_match():
    acl = Acl(IPV4, [wildcard_rule(1, IPV4)], catch_all=2)
    assert classify(acl, key6("::1", "::2")) == AclAnswer(NO_MATCH, 0)
    assert classify(None, key4("1.1.1.1", "2.2.2.2")) == AclAnswer(NO_MATCH, 0)


def test_list_checks():
    with pytest.raises(ValueError):
        Acl(IPV4, [make_rule(5, IPV4), make_rule(5, IPV4, protocol=TCP)])
    with pytest.raises(ValueError):
        Acl(IPV4, [make_rule(5, IPV6)])
    with pytest.raises(ValueError):
        Acl(IPV4, [make_rule(5, IPV4)], catch_all=5)
    for arguments in (dict(source_length=33), dict(destination_length=-1), dict(source_ports=(5, 4)),
                      dict(destination_ports=(0, 65536)), dict(protocol=256)):
        with pytest.raises(ValueError):
            make_rule(1, IPV4, **arguments)
    with pytest.raises(ValueError):
        make_rule(1 << 16, IPV4)
    make_rule(1, IPV6, source_length=128)


def test_brute_force_agrees_with_a_per_field_check_on_random_rules():
    rng = random.Random(11)
    for _ in range(300):
        length = rng.randrange(33)
        base = rng.getrandbits(32)
        low = rng.randrange(65536)
        high = rng.randrange(low, 65536)
        protocol = rng.choice((None, TCP, UDP))
        rule = make_rule(1, IPV4, base, length, destination_ports=(low, high), protocol=protocol)
        key = AclKey(IPV4, base ^ (rng.getrandbits(32) >> rng.randrange(33)), rng.getrandbits(32),
                     rng.choice((TCP, UDP, 1)), rng.randrange(65536), rng.choice((low, high, rng.randrange(65536))))
        same = length == 0 or (key.source >> (32 - length)) == (base >> (32 - length))
        expected = same and low <= key.destination_port <= high and protocol in (None, key.protocol)
        assert rule.matches(key) == expected


# versions

def test_versions_keep_every_committed_list():
    first = Acl(IPV4, [make_rule(10, IPV4, destination_ports=(22, 22))])
    second = Acl(IPV4, [make_rule(10, IPV4, destination_ports=(23, 23))])
    acls = VersionedAcls({(3, IPV4): first})
    key = key4("1.1.1.1", "2.2.2.2", destination_port=22)
    assert acls.classify(3, key) == AclAnswer(MATCH, 10)
    version = acls.commit({(3, IPV4): second})
    assert version == 1
    assert acls.classify(3, key, 0) == AclAnswer(MATCH, 10)
    assert acls.classify(3, key, 1) == AclAnswer(NO_MATCH, 0)
    assert acls.answers(3, key, range(0, 2)) == {AclAnswer(MATCH, 10), AclAnswer(NO_MATCH, 0)}
    assert acls.commit({(3, IPV4): None}, version=5) == 5
    assert acls.acl_at(3, IPV4, 4) is second and acls.acl_at(3, IPV4, 5) is None
    assert acls.classify(3, key, 5) == AclAnswer(NO_MATCH, 0)
    assert acls.classify(3, key, 0, request=False) == AclAnswer(NOT_CLASSIFIED, 0)
    assert acls.classify(3, key, 0, enabled=False) == AclAnswer(NOT_CLASSIFIED, 0)
    assert acls.changed_versions() == [0, 1, 5]
    with pytest.raises(ValueError):
        acls.commit({(3, IPV4): first}, version=4)
    with pytest.raises(ValueError):
        acls.commit({(3, IPV6): first})
    with pytest.raises(ValueError):
        acls.commit({(64, IPV4): first})


def test_one_version_may_take_several_changes():
    acls = VersionedAcls()
    acls.commit({(0, IPV4): Acl(IPV4, [make_rule(1, IPV4)])}, version=3)
    acls.commit({(1, IPV6): Acl(IPV6, [make_rule(2, IPV6)])}, version=3)
    assert set(acls.acls_at(3)) == {(0, IPV4), (1, IPV6)}
    assert acls.acls_at(2) == {}


# text form and key and result fields

def test_rule_text_round_trip(tmp_path):
    rules = [make_rule(5, IPV4, v4("198.51.100.0"), 24, v4("192.0.2.10"), 32, (1024, 65535), (22, 22), TCP),
             make_rule(7, IPV4, protocol=None)]
    for rule in rules:
        assert parse_rule(format_rule(rule)) == rule
    assert parse_rule("3 ipv6 2001:db8::/32 ::/0 0:65535 53:53 udp").protocol == UDP
    acls = {(2, IPV4): Acl(IPV4, rules, None), (4, IPV6): Acl(IPV6, [make_rule(1, IPV6)], catch_all=9)}
    path = tmp_path / "acls.txt"
    write_acls(path, acls, "header")
    assert read_acls(path) == acls


def test_key_beat_fields_and_result_answer():
    key = key4("198.51.100.7", "192.0.2.10", TCP, 49152, 22)
    beat = acl_model.key_beat_fields(key, 3)
    assert (beat >> 160) & ((1 << 128) - 1) == v4("198.51.100.7")
    assert (beat >> 304) & 0xFF == TCP
    assert (beat >> 312) & 0xFFFF == 49152
    assert (beat >> 328) & 0xFFFF == 22
    assert (beat >> 344) & 0x3F == 3
    assert beat >> 350 == 1
    assert acl_model.key_beat_fields(key, 3, request=False) >> 350 == 0
    assert acl_model.result_answer((1 << 92) | (5 << 96) | 0xFFFFF) == AclAnswer(MATCH, 5)
    assert acl_model.result_answer(3 << 92) == AclAnswer(acl_model.POISON, 0)
