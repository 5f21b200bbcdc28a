import random

from omodel.lpm import VersionedLpm
from omodel.routes import IPV4, IPV6, Route, read_routes, read_updates, write_routes, write_updates, Update
from omodel.tablegen import generate_table, length_histogram, read_distribution


def test_generator_is_deterministic_and_exact():
    first = generate_table(ipv6=3000, ipv4=1000, vrfs=3, seed=9)
    second = generate_table(ipv6=3000, ipv4=1000, vrfs=3, seed=9)
    assert first == second
    assert sum(route.family == IPV6 for route in first) == 3000
    assert sum(route.family == IPV4 for route in first) == 1000
    assert len({route.ident for route in first}) == len(first)
    assert len({route.vrf for route in first}) == 3
    assert generate_table(ipv6=3000, seed=10) != generate_table(ipv6=3000, seed=9)


def test_ipv6_peaks_at_32_and_48():
    routes = generate_table(ipv6=29000, vrfs=1, seed=2)
    histogram = length_histogram(routes, IPV6)
    top = sorted(histogram, key=histogram.get, reverse=True)
    assert top[0] == 48
    for peak in (32, 48):
        assert histogram[peak] > histogram.get(peak - 1, 0) and histogram[peak] > histogram.get(peak + 1, 0)
    ipv4 = length_histogram(generate_table(ipv4=20000, seed=2), IPV4)
    assert max(ipv4, key=ipv4.get) == 24
    assert sum(ipv4.get(length, 0) for length in range(16, 24)) > 0.3 * 20000


def test_distribution_file_maps_lengths_strictly():
    rows = read_distribution()
    assert [row[2] for row in rows] == sorted({row[2] for row in rows})
    assert dict((row[0], row[2]) for row in rows)[24] == 48


def test_route_and_update_lists_round_trip(tmp_path):
    routes = generate_table(ipv6=200, ipv4=100, vrfs=2, seed=4)
    write_routes(tmp_path / "routes.txt", routes, "test table")
    assert read_routes(tmp_path / "routes.txt") == routes
    updates = [Update(True, routes[0]), Update(False, routes[1])]
    write_updates(tmp_path / "updates.txt", updates)
    assert read_updates(tmp_path / "updates.txt") == updates


def _linear(routes, vrf, family, address):
    width = 32 if family == IPV4 else 128
    best = None
    for route in routes:
        if route.vrf == vrf and route.family == family and (
                route.length == 0 or address >> (width - route.length) == route.prefix >> (width - route.length)):
            if best is None or route.length > best.length:
                best = route
    return (False, 0, 0) if best is None else (True, best.length, best.result)


def test_brute_force_against_a_linear_scan_over_versions():
    rng = random.Random(5)
    routes = generate_table(ipv6=300, ipv4=300, vrfs=2, seed=5)
    lpm = VersionedLpm(routes)
    history = [list(routes)]
    current = {route.ident: route for route in routes}
    for _ in range(40):
        route = rng.choice(list(current.values()))
        if rng.random() < 0.5:
            del current[route.ident]
            lpm.commit([(False, route)])
        else:
            changed = route._replace(result=rng.randrange(1 << 20))
            current[route.ident] = changed
            lpm.commit([(True, changed)])
        history.append(list(current.values()))
    for _ in range(400):
        route = rng.choice(routes)
        width = 32 if route.family == IPV4 else 128
        address = route.prefix | rng.getrandbits(width - route.length) if route.length < width else route.prefix
        version = rng.randrange(len(history))
        assert tuple(lpm.lookup(route.vrf, route.family, address, version)) == \
            _linear(history[version], route.vrf, route.family, address)
    assert sorted(lpm.routes_at(0)) == sorted(routes)
    assert sorted(lpm.routes_at(lpm.latest)) == sorted(current.values())


def test_add_version_from_full_sets():
    a = Route(1, IPV4, 8, 10 << 24, 5)
    b = Route(1, IPV4, 16, (10 << 24) | (1 << 16), 6)
    lpm = VersionedLpm([a])
    version = lpm.add_version([a._replace(result=7), b])
    assert lpm.lookup(1, IPV4, (10 << 24) | (1 << 16) | 5, 0) == (True, 8, 5)
    assert lpm.lookup(1, IPV4, (10 << 24) | (1 << 16) | 5, version) == (True, 16, 6)
    assert lpm.lookup(1, IPV4, (10 << 24) | (2 << 16), version) == (True, 8, 7)
    assert lpm.lookup(2, IPV4, 10 << 24, version) == (False, 0, 0)
