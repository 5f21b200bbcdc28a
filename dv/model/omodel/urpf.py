"""Loose-mode uRPF: key and result fields of the source lookup, and the verdict rules of the specification."""

from typing import NamedTuple

from .routes import FAMILY_WIDTH

URPF_BIT = 157
ALLOW_DEFAULT_BIT = 158
SOURCE_LSB = 160
SOURCE_BITS = 128

STATUS_MISS = 0
STATUS_HIT = 1
STATUS_POISON = 2

NONE = 0
PASS = 1
FAIL = 2
UNKNOWN = 3
VERDICT_NAMES = {NONE: "not checked", PASS: "pass", FAIL: "fail", UNKNOWN: "unknown"}

RESULT_MASK = (1 << 20) - 1
DISCARD_EMPTY = (RESULT_MASK, 0)


class SourceResult(NamedTuple):
    status: int
    length: int
    result: int
    verdict: int


def source_field(family, address):
    """Key bits 287:160 for a source address in its family's own width (IPv4 in the low 32 bits)."""
    if address >> FAMILY_WIDTH[family]:
        raise ValueError(f"source address {address:#x} wider than its family")
    return address << SOURCE_LSB


def request_bits(allow_default):
    return (1 << URPF_BIT) | ((1 if allow_default else 0) << ALLOW_DEFAULT_BIT)


def unpack(data):
    """Source status, length, index and verdict from result bits 79:48."""
    return SourceResult((data >> 76) & 3, (data >> 68) & 0xFF, (data >> 48) & RESULT_MASK, (data >> 78) & 3)


def in_range(index, discard):
    low, high = discard
    return low <= index <= high


def verdict(source, allow_default, discard):
    """Verdict for a source answer (status, length, index): poison is unknown; a hit outside the discard range
    passes if it is longer than /0 or the key allows the default; everything else fails."""
    status, length, index = source
    if status == STATUS_POISON:
        return UNKNOWN
    if status == STATUS_HIT and not in_range(index, discard) and (length > 0 or allow_default):
        return PASS
    return FAIL


def reason(source, allow_default, discard):
    """Cover-point name of the rule that decided the verdict."""
    status, length, index = source
    if status == STATUS_POISON:
        return "unknown"
    if status != STATUS_HIT:
        return "fail by miss"
    if in_range(index, discard):
        return "fail by discard range"
    if length == 0:
        return "pass on default allowed" if allow_default else "fail by default not allowed"
    return "pass"


REASONS = ("pass", "pass on default allowed", "fail by miss", "fail by default not allowed", "fail by discard range",
           "unknown")
