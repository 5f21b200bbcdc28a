"""Unit test of om_ecmp_mix, the flow-hash mixing, against the specification's examples and the model's function."""

import random

import cocotb
from cocotb.triggers import Timer

from ecmp_model import mix, mix_linear

# (hash, seed, mixed hash) from the specification's Mixing paragraph
EXAMPLES = ((0x0001, 0x0000, 0x6021), (0xBEEF, 0x0000, 0x2FE8), (0xBEEF, 0x1234, 0x11DA))


async def mixed(dut, flow_hash, seed):
    dut.mix_hash.value = flow_hash
    dut.mix_seed.value = seed
    await Timer(1, unit="ns")
    return int(dut.mix_value.value)


@cocotb.test()
async def examples_and_bijection(dut):
    """The specification's examples, then every hash value under three seeds: each matches the model and the
    65,536 results are all different, so the mixing is a bijection for each seed."""
    assert mix_linear(0x0001) == 0x8181 and mix_linear(0xBEEF) == 0xC20B, "model disagrees with the examples"
    for flow_hash, seed, want in EXAMPLES:
        assert mix(flow_hash, seed) == want, "model disagrees with the examples"
        got = await mixed(dut, flow_hash, seed)
        assert got == want, f"hash {flow_hash:#06x} seed {seed:#06x}: {got:#06x}, expected {want:#06x}"
    rng = random.Random(cocotb.RANDOM_SEED)
    for seed in (0x0000, 0xFFFF, rng.getrandbits(16)):
        seen = set()
        for flow_hash in range(1 << 16):
            got = await mixed(dut, flow_hash, seed)
            assert got == mix(flow_hash, seed), f"hash {flow_hash:#06x} seed {seed:#06x}: {got:#06x}"
            seen.add(got)
        assert len(seen) == 1 << 16, f"seed {seed:#06x}: {len(seen)} distinct values"
