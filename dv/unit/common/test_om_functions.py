"""Unit test of the constant functions of om_secded.vh and om_ram_macros.vh, evaluated on driven inputs."""

import random

import cocotb
from cocotb.triggers import Timer

from model import secded

# macro kinds in the order of their codes: words, bits and the cost of one macro (area of its outline grown by
# the 2 um placement halo, in um^2)
MACROS = [
    ("fakeram7_256x256", 256, 256, 3278),
    ("fakeram7_256x32", 256, 32, 569),
    ("fakeram7_2048x39", 2048, 39, 4151),
    ("fakeram7_64x256", 64, 256, 1892),
    ("fakeram7_128x64", 128, 64, 530),
    ("fakeregfile_128x64", 128, 64, 465),
    ("fakeregfile_64x64", 64, 64, 396),
    ("fakeregfile_32x46", 32, 46, 210),
]
SINGLE_PORT = (0, 4)
TWO_PORT = (5, 7)
RANDOM_SHAPES = 300

# shapes that the RAM wrappers are built with in the tests and the shipped geometries
KNOWN_SHAPES = [(6, 72), (9, 288), (7, 100), (4, 40), (8, 256), (11, 39), (12, 72), (10, 14), (7, 64)]


def addr_bits_of(kind):
    return MACROS[kind][1].bit_length() - 1


def count_of(kind, addr_bits, data_bits):
    _, words, bits, _ = MACROS[kind]
    rows = max(1, (1 << addr_bits) // words)
    return rows * -(-data_bits // bits)


def split_of(first_kind, last_kind, addr_bits, data_bits):
    """Cheapest pair of whole macros of one kind and a remainder of another; the first found wins a tie."""
    best = None
    for main in range(first_kind, last_kind + 1):
        bits = MACROS[main][2]
        main_bits = data_bits - data_bits % bits
        for rest in range(first_kind, last_kind + 1):
            cost = (count_of(main, addr_bits, main_bits) * MACROS[main][3]
                    + count_of(rest, addr_bits, data_bits - main_bits) * MACROS[rest][3])
            if best is None or cost < best[0]:
                best = (cost, main * 16 + rest)
    return best[1]


def name_of(kind):
    return MACROS[kind][0] if kind < len(MACROS) else f"kind {kind}"


async def settle():
    await Timer(1, unit="ns")


@cocotb.test()
async def secded_columns_and_rows(dut):
    for position in range(secded.CODE_BITS):
        dut.bit_index.value = position
        await settle()
        column = int(dut.bit_column.value)
        assert column == secded.COLUMNS[position], \
            f"column of code bit {position}: {column:#04x}, expected {secded.COLUMNS[position]:#04x}"
    for row in range(secded.CHECK_BITS):
        dut.row_index.value = row
        await settle()
        mask = int(dut.row_mask.value)
        assert mask == secded.ROW_MASKS[row], \
            f"mask of check row {row}: {mask:#020x}, expected {secded.ROW_MASKS[row]:#020x}"


@cocotb.test()
async def macro_shapes_and_costs(dut):
    dut.kind_first.value = SINGLE_PORT[0]
    dut.kind_last.value = SINGLE_PORT[1]
    for kind, (name, words, bits, cost) in enumerate(MACROS):
        for addr_bits in range(1, 14):
            for data_bits in (1, bits - 1, bits, bits + 1, 3 * bits + 5):
                if data_bits < 1:
                    continue
                dut.macro_kind.value = kind
                dut.ram_addr_bits.value = addr_bits
                dut.ram_data_bits.value = data_bits
                await settle()
                assert int(dut.kind_addr_bits.value) == addr_bits_of(kind), f"{name}: address bits"
                assert int(dut.kind_data_bits.value) == bits, f"{name}: data bits"
                assert int(dut.kind_cost.value) == cost, f"{name}: cost"
                expected = count_of(kind, addr_bits, data_bits)
                assert int(dut.count.value) == expected, \
                    f"{name} for {1 << addr_bits} x {data_bits}: {int(dut.count.value)} macros, expected {expected}"


@cocotb.test()
async def macro_splits(dut):
    shapes = list(KNOWN_SHAPES)
    shapes += [(random.randint(1, 13), random.randint(1, 600)) for _ in range(RANDOM_SHAPES)]
    chosen = set()
    for first_kind, last_kind in (SINGLE_PORT, TWO_PORT):
        dut.kind_first.value = first_kind
        dut.kind_last.value = last_kind
        for addr_bits, data_bits in shapes:
            dut.ram_addr_bits.value = addr_bits
            dut.ram_data_bits.value = data_bits
            await settle()
            split = int(dut.split.value)
            expected = split_of(first_kind, last_kind, addr_bits, data_bits)
            assert split == expected, (
                f"split of {1 << addr_bits} x {data_bits} over kinds {first_kind} to {last_kind}: "
                f"{name_of(split // 16)} and {name_of(split % 16)}, "
                f"expected {name_of(expected // 16)} and {name_of(expected % 16)}")
            chosen.add(split // 16)
    assert len(chosen) > 2, f"the shapes tried chose only the main kinds {sorted(chosen)}"
