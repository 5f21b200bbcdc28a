"""Unit test of om_secded_enc72 against the Python model of the Hsiao (72,64) code."""

import random

import cocotb
from cocotb.triggers import Timer

from model import secded

WORDS = 400


async def encode(dut, data):
    dut.data.value = data
    await Timer(1, unit="ns")
    return int(dut.code.value)


@cocotb.test()
async def check_bits(dut):
    words = [0, (1 << 64) - 1] + [1 << bit for bit in range(64)] + [random.getrandbits(64) for _ in range(WORDS)]
    for data in words:
        code = await encode(dut, data)
        assert code == secded.encode(data), f"data {data:#018x}: code {code:#020x}, expected {secded.encode(data):#020x}"
        assert secded.syndrome_of(code) == 0, f"data {data:#018x}: code {code:#020x} is not a codeword"
    assert await encode(dut, 0) == 0, "zero data must give zero check bits"
