import random

import pytest

from omodel.check import compare, device_for, keys_by_batch, random_updates, run_batches, sample_keys
from omodel.fib import Fib
from omodel.lpm import VersionedLpm
from omodel.shape import SIM, Geometry
from omodel.tablegen import generate_table
from omodel.updates import Planner, initial_load
from omodel.walker import Walker


@pytest.mark.parametrize("size", [29000, 58000])
def test_image_matches_brute_force(size):
    routes = generate_table(ipv6=size, vrfs=4, seed=size)
    fib = Fib(routes, SIM, seed=size)
    lpm = VersionedLpm(routes)
    rng = random.Random(size)
    keys = sample_keys(routes, rng, 6000)
    assert compare(Walker(fib.image()), lpm, keys, [0]) == []

    device = device_for(fib)
    errors, mismatches = run_batches(device, initial_load(fib), lpm, keys[:2000], strict=False)
    assert errors == [] and mismatches == []
    assert device.completions == [1]


def test_mixed_families_match_brute_force():
    routes = generate_table(ipv6=20000, ipv4=30000, vrfs=5, seed=12)
    fib = Fib(routes, SIM, seed=12)
    keys = sample_keys(routes, random.Random(12), 6000)
    assert compare(Walker(fib.image()), VersionedLpm(routes), keys, [0]) == []


def test_updates_are_hitless():
    # 1,024 records and 128 buckets hold this table's bins at about 55% load, so new bins often need a flip
    routes = generate_table(ipv6=6000, ipv4=3000, vrfs=3, seed=21)
    fib = Fib(routes, Geometry(4, 8, 10, 7), seed=21)
    lpm = VersionedLpm(routes)
    rng = random.Random(21)
    device = device_for(fib)
    keys = sample_keys(routes, rng, 300)
    assert run_batches(device, initial_load(fib), lpm, keys, strict=False) == ([], [])

    updates = random_updates(lpm, rng, 250, routes)
    batches = Planner(fib).apply(updates, lpm)
    by_version = {version: [route] for version, (_, route) in enumerate(updates, 1)}
    errors, mismatches = run_batches(device, batches, lpm, keys[:60],
                                     batch_keys=keys_by_batch(batches, by_version, rng))
    assert errors == []
    assert mismatches == []
    assert compare(Walker(device.image), lpm, keys, [lpm.latest]) == []
    assert device.completions[1:] == [batch.cookie for batch in batches]
    notes = {command.note for batch in batches for command in batch.commands}
    assert {"displacement", "packed root in place", "new tree", "bin removed", "vacated slot"} <= notes
