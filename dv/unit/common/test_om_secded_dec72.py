"""Unit test of om_secded_dec72 against the Python model of the Hsiao (72,64) code."""

import random

import cocotb
from cocotb.triggers import Timer

from model import secded

WORDS_SINGLE = 12
WORDS_DOUBLE = 600
WORDS_TRIPLE = 200


async def decode(dut, code):
    dut.code.value = code
    await Timer(1, unit="ns")
    return (int(dut.data.value), int(dut.single.value), int(dut.double.value), int(dut.syndrome.value))


def flip(code, bits):
    for bit in bits:
        code ^= 1 << bit
    return code


@cocotb.test()
async def clean_words(dut):
    words = [0, (1 << 64) - 1] + [random.getrandbits(64) for _ in range(200)]
    for data in words:
        got = await decode(dut, secded.encode(data))
        assert got == (data, 0, 0, 0), f"clean word {data:#018x}: got {got}"


@cocotb.test()
async def every_single_error(dut):
    words = [0, (1 << 64) - 1] + [random.getrandbits(64) for _ in range(WORDS_SINGLE)]
    for data in words:
        code = secded.encode(data)
        for bit in range(secded.CODE_BITS):
            got = await decode(dut, flip(code, [bit]))
            syndrome = secded.COLUMNS[bit]
            assert got == (data, 1, 0, syndrome), f"word {data:#018x} bit {bit}: got {got}, expected syndrome {syndrome:#04x}"


@cocotb.test()
async def random_double_errors(dut):
    for _ in range(WORDS_DOUBLE):
        data = random.getrandbits(64)
        code = secded.encode(data)
        bits = random.sample(range(secded.CODE_BITS), 2)
        got_data, single, double, syndrome = await decode(dut, flip(code, bits))
        expected = secded.COLUMNS[bits[0]] ^ secded.COLUMNS[bits[1]]
        assert (single, double) == (0, 1), f"word {data:#018x} bits {bits}: single {single}, double {double}"
        assert syndrome == expected, f"word {data:#018x} bits {bits}: syndrome {syndrome:#04x}, expected {expected:#04x}"
        assert got_data == flip(code, bits) & ((1 << 64) - 1), "data changed on an uncorrectable word"


@cocotb.test()
async def triple_errors_match_model(dut):
    """Three flips are beyond the code; the flags must still follow the stated rule."""
    for _ in range(WORDS_TRIPLE):
        code = flip(secded.encode(random.getrandbits(64)), random.sample(range(secded.CODE_BITS), 3))
        got = await decode(dut, code)
        data, single, double, syndrome = secded.decode(code)
        assert got == (data, int(single), int(double), syndrome), f"code {code:#020x}: got {got}"
