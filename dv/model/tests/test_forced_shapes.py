import random

from omodel import corners
from omodel.check import device_for, run_batches
from omodel.fib import Fib
from omodel.lpm import VersionedLpm
from omodel.routes import FAMILY_WIDTH, IPV4, IPV6
from omodel.shape import SIM
from omodel.tablegen import generate_table
from omodel.updates import Planner, initial_load


def crowded(seed):
    rng = random.Random(seed)
    routes = generate_table(ipv6=600, ipv4=200, vrfs=2, seed=seed)
    routes += corners.bucket_routes(rng, 3001, IPV6, 23, SIM.bucket_bits, 4, 48, 0x9000)
    routes += corners.bucket_routes(rng, 3001, IPV4, 16, SIM.bucket_bits, 3, 24, 0x9100)
    routes += corners.bucket_routes(rng, 3002, IPV6, 23, SIM.bucket_bits, 5, 40, 0x9200, per_bin=1)
    fib = Fib(routes, SIM, seed=seed)
    lpm = VersionedLpm(routes)
    device = device_for(fib)
    assert run_batches(device, initial_load(fib), lpm, [], strict=False) == ([], [])
    return rng, fib, lpm, device


def keys_of(fib, key, rng):
    keys = []
    for item in corners.bin_routes(fib, key):
        host = FAMILY_WIDTH[item.family] - item.length
        keys += [(item.vrf, item.family, item.prefix | rng.getrandbits(host)) for _ in range(4)]
    return keys


def settle(batches, lpm):
    for batch in batches:
        batch.base_version = batch.last_version = lpm.latest
    return batches


def test_split_leaf_and_skipping_nodes():
    rng = random.Random(5)
    leaf = corners.split_leaf_routes(1, rng)
    fib = Fib(leaf + generate_table(ipv6=300, ipv4=100, vrfs=1, seed=5), SIM, placement="deep")
    assert corners.split_leaf(fib, leaf) is not None
    loopbacks = corners.loopback_routes(0)
    dense = corners.dense_127_routes(0, rng)
    fib = Fib(loopbacks + dense, SIM)
    width = fib.shape.width[IPV6]
    home = corners.bin_of(fib, loopbacks[0])
    for group in (loopbacks, dense):
        tree = home.trees[fib.shape.group_of(IPV6, group[-1].length)]
        assert corners.skipping_nodes(tree, width)


def test_forced_flips_keep_every_answer():
    rng, fib, lpm, device = crowded(11)
    directory = fib.directory
    buckets = corners.crowded_buckets(fib, 3)
    assert len(buckets) >= 3
    keys = [key for bucket in buckets for member in directory.members[bucket] for key in keys_of(fib, member, rng)]
    planner = Planner(fib)
    planner.version = lpm.latest
    for round_number in range(9):
        bucket = buckets[round_number % 3]
        corners.redisplace(planner, bucket, corners.free_pair(directory, directory.members[bucket], rng))
        planner.close()
    planner.close()
    assert run_batches(device, settle(planner.batches, lpm), lpm, keys) == ([], [])


def vacated_slot_case(clear):
    """Flip, optionally clear the vacated slots, remove bin A, then flip A's key back to its first slot; returns
    the mismatches of A's keys."""
    rng, fib, lpm, device = crowded(12)
    directory = fib.directory
    bucket = corners.crowded_buckets(fib, 2)[0]
    victim = min(directory.members[bucket], key=lambda key: len(corners.bin_routes(fib, key)))
    owned = corners.bin_routes(fib, victim)
    keys = keys_of(fib, victim, rng)
    old_slot = directory.slot[victim]
    planner = Planner(fib)
    planner.version = lpm.latest
    corners.redisplace(planner, bucket, corners.free_pair(directory, directory.members[bucket], rng))
    planner.close()
    planner.close()
    batches = settle(planner.batches, lpm)
    if not clear:
        batches[1].commands = [command for command in batches[1].commands if command.note != "vacated slot"]
    mismatches = run_batches(device, batches, lpm, keys)[1]
    made = len(planner.batches)
    planner.apply([(False, item) for item in owned], lpm)
    mismatches += run_batches(device, planner.batches[made:], lpm, keys)[1]
    pair = corners.free_pair(directory, directory.members[bucket], rng, pinned=(victim, old_slot))
    planner.version = lpm.latest
    made = len(planner.batches)
    corners.redisplace(planner, bucket, pair)
    planner.close()
    planner.close()
    mismatches += run_batches(device, settle(planner.batches[made:], lpm), lpm, keys)[1]
    return mismatches


def test_vacated_slot_mapped_back():
    assert vacated_slot_case(clear=True) == []
    assert vacated_slot_case(clear=False), "a stale record left in the vacated slot went unnoticed"
