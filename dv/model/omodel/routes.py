"""Routes and the text route list.

A route list holds one route per line, ``vrf family prefix/length result``, with the family written ``ipv4`` or
``ipv6`` and the result as a decimal index. Blank lines and text after ``#`` are ignored. An update list uses the
same fields after an ``add`` or ``del`` word; a ``del`` line may leave out the result.
"""

import ipaddress
from typing import Iterable, Iterator, NamedTuple

IPV4 = 0
IPV6 = 1

FAMILY_NAMES = {IPV4: "ipv4", IPV6: "ipv6"}
FAMILY_CODES = {"ipv4": IPV4, "ipv6": IPV6, "4": IPV4, "6": IPV6}
FAMILY_WIDTH = {IPV4: 32, IPV6: 128}

KEY_BITS = 128
VRF_COUNT = 4096
RESULT_LIMIT = 1 << 20


class Route(NamedTuple):
    vrf: int
    family: int
    length: int
    prefix: int  # address bits in the family's own width, host bits zero
    result: int

    @property
    def ident(self):
        return (self.vrf, self.family, self.length, self.prefix)

    def key_value(self):
        """Prefix left-aligned in the 128-bit normalized key."""
        return self.prefix << (KEY_BITS - FAMILY_WIDTH[self.family])


class Update(NamedTuple):
    add: bool
    route: Route


def key_address(family, address):
    """Normalized 128-bit key of an address given in its family's width."""
    return address << (KEY_BITS - FAMILY_WIDTH[family])


def make_route(vrf, family, prefix, length, result):
    width = FAMILY_WIDTH[family]
    if not 0 <= length <= width:
        raise ValueError(f"length {length} out of range for {FAMILY_NAMES[family]}")
    if not 0 <= vrf < VRF_COUNT:
        raise ValueError(f"VRF {vrf} out of range")
    if not 0 <= result < RESULT_LIMIT:
        raise ValueError(f"result {result} out of range")
    host = width - length
    if prefix >> host << host != prefix:
        raise ValueError(f"host bits set in {format_prefix(family, prefix, length)}")
    return Route(vrf, family, length, prefix, result)


def format_prefix(family, prefix, length):
    if family == IPV4:
        return f"{ipaddress.IPv4Address(prefix)}/{length}"
    return f"{ipaddress.IPv6Address(prefix)}/{length}"


def parse_prefix(family, text):
    address, _, length = text.partition("/")
    if not length:
        raise ValueError(f"missing length in {text!r}")
    length = int(length)
    if family == IPV4:
        value = int(ipaddress.IPv4Address(address))
    else:
        value = int(ipaddress.IPv6Address(address))
    return value, length


def format_route(route):
    text = format_prefix(route.family, route.prefix, route.length)
    return f"{route.vrf} {FAMILY_NAMES[route.family]} {text} {route.result}"


def parse_route_fields(fields, where):
    if len(fields) != 4:
        raise ValueError(f"{where}: expected 'vrf family prefix/length result'")
    vrf = int(fields[0])
    family = FAMILY_CODES.get(fields[1])
    if family is None:
        raise ValueError(f"{where}: unknown family {fields[1]!r}")
    prefix, length = parse_prefix(family, fields[2])
    return make_route(vrf, family, prefix, length, int(fields[3]))


def _lines(lines):
    for number, line in enumerate(lines, 1):
        text = line.split("#", 1)[0].strip()
        if text:
            yield number, text.split()


def parse_routes(lines: Iterable[str], name="routes") -> Iterator[Route]:
    for number, fields in _lines(lines):
        yield parse_route_fields(fields, f"{name}:{number}")


def parse_updates(lines: Iterable[str], name="updates") -> Iterator[Update]:
    for number, fields in _lines(lines):
        where = f"{name}:{number}"
        if fields[0] not in ("add", "del"):
            raise ValueError(f"{where}: expected 'add' or 'del'")
        rest = fields[1:]
        if fields[0] == "del" and len(rest) == 3:
            rest = rest + ["0"]
        yield Update(fields[0] == "add", parse_route_fields(rest, where))


def read_routes(path):
    with open(path) as handle:
        return list(parse_routes(handle, str(path)))


def write_routes(path, routes, header=None):
    with open(path, "w") as handle:
        if header:
            for line in header.splitlines():
                handle.write(f"# {line}\n")
        for route in routes:
            handle.write(format_route(route) + "\n")


def read_updates(path):
    with open(path) as handle:
        return list(parse_updates(handle, str(path)))


def write_updates(path, updates, header=None):
    with open(path, "w") as handle:
        if header:
            for line in header.splitlines():
                handle.write(f"# {line}\n")
        for update in updates:
            word = "add" if update.add else "del"
            handle.write(f"{word} {format_route(update.route)}\n")
