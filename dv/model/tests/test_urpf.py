import itertools
import random

import pytest

from omodel import urpf
from omodel.lpm import VersionedLpm
from omodel.routes import IPV4, IPV6, make_route

HIT, MISS, POISON = urpf.STATUS_HIT, urpf.STATUS_MISS, urpf.STATUS_POISON


@pytest.mark.parametrize("source, allow, discard, verdict, reason", [
    ((HIT, 24, 7), False, urpf.DISCARD_EMPTY, urpf.PASS, "pass"),
    ((HIT, 24, 7), True, urpf.DISCARD_EMPTY, urpf.PASS, "pass"),
    ((HIT, 0, 7), False, urpf.DISCARD_EMPTY, urpf.FAIL, "fail by default not allowed"),
    ((HIT, 0, 7), True, urpf.DISCARD_EMPTY, urpf.PASS, "pass on default allowed"),
    ((MISS, 0, 0), True, urpf.DISCARD_EMPTY, urpf.FAIL, "fail by miss"),
    ((MISS, 0, 0), False, (0, 0), urpf.FAIL, "fail by miss"),
    ((POISON, 0, 0), True, (0, 0), urpf.UNKNOWN, "unknown"),
    ((POISON, 0, 0), False, urpf.DISCARD_EMPTY, urpf.UNKNOWN, "unknown"),
    ((HIT, 32, 100), True, (100, 200), urpf.FAIL, "fail by discard range"),
    ((HIT, 32, 200), False, (100, 200), urpf.FAIL, "fail by discard range"),
    ((HIT, 32, 99), False, (100, 200), urpf.PASS, "pass"),
    ((HIT, 32, 201), False, (100, 200), urpf.PASS, "pass"),
    ((HIT, 0, 150), True, (100, 200), urpf.FAIL, "fail by discard range"),
    ((HIT, 8, 0xFFFFF), False, (0xFFFFF, 0xFFFFF), urpf.FAIL, "fail by discard range"),
    ((HIT, 8, 0xFFFFF), False, urpf.DISCARD_EMPTY, urpf.PASS, "pass"),
    ((HIT, 8, 0), False, urpf.DISCARD_EMPTY, urpf.PASS, "pass"),
    ((HIT, 8, 50), False, (60, 40), urpf.PASS, "pass"),
])
def test_verdict_rules(source, allow, discard, verdict, reason):
    assert urpf.verdict(source, allow, discard) == verdict
    assert urpf.reason(source, allow, discard) == reason
    assert reason in urpf.REASONS


def test_reason_agrees_with_verdict():
    for status, length, index, allow, low, high in itertools.product(
            (MISS, HIT, POISON), (0, 1, 128), (0, 5, 0xFFFFF), (False, True), (0, 5, 0xFFFFF), (0, 5, 0xFFFFF)):
        source = (status, length, index)
        verdict = urpf.verdict(source, allow, (low, high))
        name = urpf.reason(source, allow, (low, high))
        assert (verdict == urpf.PASS) == name.startswith("pass")
        assert (verdict == urpf.UNKNOWN) == (name == "unknown")


def test_fields_round_trip():
    rng = random.Random(3)
    for _ in range(200):
        family = rng.choice((IPV4, IPV6))
        address = rng.getrandbits(32 if family == IPV4 else 128)
        bits = urpf.source_field(family, address) | urpf.request_bits(rng.random() < 0.5)
        assert bits >> 157 & 1 == 1
        assert (bits >> 160) == address
        status, length, index, verdict = (rng.randrange(3), rng.randrange(129), rng.randrange(1 << 20),
                                          rng.randrange(4))
        data = rng.getrandbits(48) | (index << 48) | (length << 68) | (status << 76) | (verdict << 78)
        assert urpf.unpack(data) == (status, length, index, verdict)
    with pytest.raises(ValueError):
        urpf.source_field(IPV4, 1 << 32)


def test_source_answers_from_the_brute_force():
    lpm = VersionedLpm([make_route(3, IPV4, 0, 0, 11), make_route(3, IPV4, 0x0A000000, 8, 12)])
    answer = lpm.lookup(3, IPV4, 0x0A010203)
    source = (HIT, answer.length, answer.result)
    assert urpf.verdict(source, False, urpf.DISCARD_EMPTY) == urpf.PASS
    assert urpf.verdict(source, False, (12, 12)) == urpf.FAIL
    answer = lpm.lookup(3, IPV4, 0x0B000001)
    source = (HIT, answer.length, answer.result)
    assert source == (HIT, 0, 11)
    assert urpf.verdict(source, False, urpf.DISCARD_EMPTY) == urpf.FAIL
    assert urpf.verdict(source, True, urpf.DISCARD_EMPTY) == urpf.PASS
    answer = lpm.lookup(4, IPV4, 0x0B000001)
    assert not answer.hit
    assert urpf.verdict((MISS, 0, 0), True, urpf.DISCARD_EMPTY) == urpf.FAIL
