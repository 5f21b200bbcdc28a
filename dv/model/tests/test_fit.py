from omodel.fib import Fib
from omodel.fit import BYTES_TARGET, measure
from omodel.shape import ENGINES, FULL, LEVELS
from omodel.tablegen import generate_table


def test_acceptance_table_fits_the_full_geometry():
    routes = generate_table(ipv6=262144, ipv4=65536, vrfs=4, seed=1)
    fib = Fib(routes, FULL, seed=1)
    figures = measure(fib)
    assert figures["prefixes"] == 327680
    assert figures["records"] <= FULL.records
    for level in range(LEVELS):
        assert sum(figures["tiles"][level]) <= FULL.tiles
        for engine in range(ENGINES):
            assert figures["words"][level][engine] <= figures["tiles"][level][engine] * FULL.tile_words
    assert figures["bytes per prefix"] <= BYTES_TARGET
