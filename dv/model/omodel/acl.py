"""Five-tuple ACL rules, the first-match classifier and versioned rule lists.

Every expected ACL answer comes from classify() over a list held here, never from a built tree. Addresses are
given in their family's own width, as routes are.
"""

from dataclasses import dataclass
from typing import NamedTuple, Optional

from .routes import FAMILY_NAMES, FAMILY_WIDTH, IPV4, IPV6, format_prefix, parse_prefix

PORT_BITS = 16
PORT_MAX = (1 << PORT_BITS) - 1
PROTOCOL_BITS = 8
PROTOCOL_MAX = (1 << PROTOCOL_BITS) - 1
RULE_NUMBER_BITS = 16
RULE_NUMBER_MAX = (1 << RULE_NUMBER_BITS) - 1
ACL_NUMBER_BITS = 6
ACL_NUMBERS = 1 << ACL_NUMBER_BITS

# ACL status of a result
NOT_CLASSIFIED = 0
MATCH = 1
NO_MATCH = 2
POISON = 3
STATUS_NAMES = {NOT_CLASSIFIED: "not classified", MATCH: "match", NO_MATCH: "no match", POISON: "poison"}

PROTOCOL_NAMES = {"icmp": 1, "tcp": 6, "udp": 17, "gre": 47, "esp": 50, "ah": 51, "icmpv6": 58, "ospf": 89,
                  "sctp": 132}


class AclKey(NamedTuple):
    family: int
    source: int
    destination: int
    protocol: int
    source_port: int
    destination_port: int


class Rule(NamedTuple):
    number: int
    family: int
    source: int
    source_length: int
    destination: int
    destination_length: int
    source_low: int = 0
    source_high: int = PORT_MAX
    destination_low: int = 0
    destination_high: int = PORT_MAX
    protocol: Optional[int] = None  # None matches any protocol

    @property
    def width(self):
        return FAMILY_WIDTH[self.family]

    @property
    def match_fields(self):
        """Everything but the rule number."""
        return self[1:]

    def is_wildcard(self):
        return (self.source_length == 0 and self.destination_length == 0 and self.protocol is None
                and self.source_low == 0 and self.source_high == PORT_MAX
                and self.destination_low == 0 and self.destination_high == PORT_MAX)

    def matches(self, key):
        if key.family != self.family:
            return False
        width = FAMILY_WIDTH[self.family]
        shift = width - self.source_length
        if key.source >> shift != self.source >> shift:
            return False
        shift = width - self.destination_length
        if key.destination >> shift != self.destination >> shift:
            return False
        if self.protocol is not None and key.protocol != self.protocol:
            return False
        return (self.source_low <= key.source_port <= self.source_high
                and self.destination_low <= key.destination_port <= self.destination_high)

    def intervals(self):
        """Inclusive (low, high) of source, destination, source port, destination port and protocol."""
        width = FAMILY_WIDTH[self.family]
        source_span = (1 << (width - self.source_length)) - 1
        destination_span = (1 << (width - self.destination_length)) - 1
        protocol = (0, PROTOCOL_MAX) if self.protocol is None else (self.protocol, self.protocol)
        return ((self.source, self.source | source_span),
                (self.destination, self.destination | destination_span),
                (self.source_low, self.source_high),
                (self.destination_low, self.destination_high),
                protocol)

    def contains(self, other):
        """True when every key that other matches is matched by this rule."""
        return all(low <= other_low and other_high <= high
                   for (low, high), (other_low, other_high) in zip(self.intervals(), other.intervals()))


def make_rule(number, family, source=0, source_length=0, destination=0, destination_length=0,
              source_ports=(0, PORT_MAX), destination_ports=(0, PORT_MAX), protocol=None):
    """A checked rule; prefixes may carry host bits, which are cleared."""
    width = FAMILY_WIDTH[family]
    for value, length, name in ((source, source_length, "source"), (destination, destination_length, "destination")):
        if not 0 <= length <= width:
            raise ValueError(f"{name} length {length} out of range for {FAMILY_NAMES[family]}")
        if not 0 <= value < 1 << width:
            raise ValueError(f"{name} address {value:#x} wider than {FAMILY_NAMES[family]}")
    for (low, high), name in ((source_ports, "source"), (destination_ports, "destination")):
        if not 0 <= low <= high <= PORT_MAX:
            raise ValueError(f"{name} port range {low}..{high}")
    if protocol is not None and not 0 <= protocol <= PROTOCOL_MAX:
        raise ValueError(f"protocol {protocol}")
    if not 0 <= number <= RULE_NUMBER_MAX:
        raise ValueError(f"rule number {number}")
    source = source >> (width - source_length) << (width - source_length)
    destination = destination >> (width - destination_length) << (width - destination_length)
    return Rule(number, family, source, source_length, destination, destination_length,
                source_ports[0], source_ports[1], destination_ports[0], destination_ports[1], protocol)


def wildcard_rule(number, family):
    return make_rule(number, family)


@dataclass(frozen=True)
class Acl:
    """An ordered rule list of one family, with the optional catch-all rule number of its root entry."""

    family: int
    rules: tuple = ()
    catch_all: Optional[int] = None

    def __post_init__(self):
        object.__setattr__(self, "rules", tuple(self.rules))
        previous = -1
        for rule in self.rules:
            if rule.family != self.family:
                raise ValueError(f"rule {rule.number} is not {FAMILY_NAMES[self.family]}")
            if rule.number <= previous:
                raise ValueError(f"rule numbers must rise in list order ({previous} then {rule.number})")
            previous = rule.number
        if self.catch_all is not None and not previous < self.catch_all <= RULE_NUMBER_MAX:
            raise ValueError(f"catch-all rule number {self.catch_all} does not follow the list")

    def __len__(self):
        return len(self.rules)


# key beat and result fields of classification
SOURCE_LSB = 160
PROTOCOL_LSB = 304
SOURCE_PORT_LSB = 312
DESTINATION_PORT_LSB = 328
ACL_NUMBER_LSB = 344
CLASSIFY_BIT = 350
STATUS_LSB = 92
RULE_LSB = 96


def key_beat_fields(key, number, request=True):
    """Key beat bits of classification: source address, protocol, ports, ACL number and the CLASSIFY bit. The
    destination, family and the rest of the beat are the route lookup's."""
    if not 0 <= number < ACL_NUMBERS:
        raise ValueError(f"ACL number {number}")
    return ((key.source << SOURCE_LSB) | (key.protocol << PROTOCOL_LSB) | (key.source_port << SOURCE_PORT_LSB)
            | (key.destination_port << DESTINATION_PORT_LSB) | (number << ACL_NUMBER_LSB)
            | (int(request) << CLASSIFY_BIT))


class AclAnswer(NamedTuple):
    status: int
    rule: int = 0


def result_answer(data):
    """ACL status and rule number of a result beat."""
    return AclAnswer((data >> STATUS_LSB) & 3, (data >> RULE_LSB) & RULE_NUMBER_MAX)


UNCLASSIFIED = AclAnswer(NOT_CLASSIFIED, 0)
NO_MATCH_ANSWER = AclAnswer(NO_MATCH, 0)
POISONED = AclAnswer(POISON, 0)


def first_match(rules, key):
    for rule in rules:
        if rule.matches(key):
            return rule
    return None


def classify(acl, key):
    """First rule of the list that matches, else the catch-all, else no match; an absent ACL has no rules."""
    if acl is None or key.family != acl.family:
        return NO_MATCH_ANSWER
    rule = first_match(acl.rules, key)
    if rule is not None:
        return AclAnswer(MATCH, rule.number)
    if acl.catch_all is not None:
        return AclAnswer(MATCH, acl.catch_all)
    return NO_MATCH_ANSWER


class VersionedAcls:
    """ACLs by (ACL number, family), one version per committed state.

    Version numbers may follow another model's (commit with version=), so that a route change and an ACL change
    committed under one token share a version.
    """

    def __init__(self, acls=None):
        self.latest = 0
        self._history = {}
        for ident, acl in (acls or {}).items():
            self._check_ident(ident, acl)
            self._history[ident] = [(0, acl)]

    @staticmethod
    def _check_ident(ident, acl):
        number, family = ident
        if not 0 <= number < ACL_NUMBERS or family not in (IPV4, IPV6):
            raise ValueError(f"ACL {ident} out of range")
        if acl is not None and acl.family != family:
            raise ValueError(f"ACL {number} holds rules of the other family")

    def commit(self, changes, version=None):
        """Apply {(number, family): Acl or None} as one version; by default the next one. Returns the version."""
        if version is None:
            version = self.latest + 1
        if version < self.latest:
            raise ValueError(f"version {version} is older than {self.latest}")
        for ident, acl in changes.items():
            self._check_ident(ident, acl)
            history = self._history.setdefault(ident, [])
            if history and history[-1][0] == version:
                history[-1] = (version, acl)
            else:
                history.append((version, acl))
        self.latest = version
        return version

    def acl_at(self, number, family, version=None):
        history = self._history.get((number, family))
        if not history:
            return None
        if version is None:
            version = self.latest
        for entry_version, acl in reversed(history):
            if entry_version <= version:
                return acl
        return None

    def acls_at(self, version=None):
        out = {}
        for number, family in self._history:
            acl = self.acl_at(number, family, version)
            if acl is not None:
                out[(number, family)] = acl
        return out

    def changed_versions(self):
        return sorted({version for history in self._history.values() for version, _ in history})

    def classify(self, number, key, version=None, request=True, enabled=True):
        """Expected ACL answer of a key that names ACL number; not classified without request or enable."""
        if not (request and enabled):
            return UNCLASSIFIED
        return classify(self.acl_at(number, key.family, version), key)

    def answers(self, number, key, versions, request=True, enabled=True):
        """Set of answers over a range or list of versions, for keys that overlap commits."""
        return {self.classify(number, key, version, request, enabled) for version in versions}


# text form: number family source/len destination/len sport-low:sport-high dport-low:dport-high protocol|any

def format_rule(rule):
    protocol = "any" if rule.protocol is None else str(rule.protocol)
    return (f"{rule.number} {FAMILY_NAMES[rule.family]} "
            f"{format_prefix(rule.family, rule.source, rule.source_length)} "
            f"{format_prefix(rule.family, rule.destination, rule.destination_length)} "
            f"{rule.source_low}:{rule.source_high} {rule.destination_low}:{rule.destination_high} {protocol}")


def parse_rule(text):
    fields = text.split()
    if len(fields) != 7:
        raise ValueError(f"expected 7 fields in rule {text!r}")
    family = {"ipv4": IPV4, "ipv6": IPV6}[fields[1]]
    source, source_length = parse_prefix(family, fields[2])
    destination, destination_length = parse_prefix(family, fields[3])
    source_ports = tuple(int(value) for value in fields[4].split(":"))
    destination_ports = tuple(int(value) for value in fields[5].split(":"))
    protocol = None if fields[6] == "any" else PROTOCOL_NAMES.get(fields[6], None)
    if protocol is None and fields[6] != "any":
        protocol = int(fields[6])
    return make_rule(int(fields[0]), family, source, source_length, destination, destination_length,
                     source_ports, destination_ports, protocol)


def write_acls(path, acls, header=None):
    """One block per ACL: 'acl number family [catch-all n]' and its rules."""
    with open(path, "w") as handle:
        if header:
            for line in header.splitlines():
                handle.write(f"# {line}\n")
        for (number, family), acl in sorted(acls.items()):
            tail = "" if acl.catch_all is None else f" catch-all {acl.catch_all}"
            handle.write(f"acl {number} {FAMILY_NAMES[family]}{tail}\n")
            for rule in acl.rules:
                handle.write(format_rule(rule) + "\n")


def read_acls(path):
    acls = {}
    ident = None
    rules = []
    catch_all = None

    def close():
        if ident is not None:
            acls[ident] = Acl(ident[1], rules, catch_all)

    with open(path) as handle:
        for line in handle:
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            if text.startswith("acl "):
                close()
                fields = text.split()
                family = {"ipv4": IPV4, "ipv6": IPV6}[fields[2]]
                ident = (int(fields[1]), family)
                rules = []
                catch_all = int(fields[4]) if len(fields) > 4 and fields[3] == "catch-all" else None
            else:
                rules.append(parse_rule(text))
    close()
    return acls
