"""Hsiao SECDED (72,64) code used by every on-chip RAM.

The parity-check matrix is built here from its definition, independently of the RTL:
data bits 0 to 55 take every 8-bit column of weight 3 in ascending numeric order,
data bits 56 to 63 take 0x1F rotated left by 0 to 7, and check bit k has the column 1 << k.
A codeword holds the data in bits 63:0 and the check bits in bits 71:64.
"""

from itertools import combinations

DATA_BITS = 64
CHECK_BITS = 8
CODE_BITS = DATA_BITS + CHECK_BITS


def _rotate_left(value, amount):
    amount %= CHECK_BITS
    return ((value << amount) | (value >> (CHECK_BITS - amount))) & 0xFF


def build_columns():
    weight3 = sorted(sum(1 << bit for bit in bits) for bits in combinations(range(CHECK_BITS), 3))
    data_columns = weight3 + [_rotate_left(0x1F, amount) for amount in range(8)]
    check_columns = [1 << bit for bit in range(CHECK_BITS)]
    columns = data_columns + check_columns
    assert len(columns) == CODE_BITS
    assert len(set(columns)) == CODE_BITS
    assert all(bin(column).count("1") % 2 == 1 for column in columns)
    return columns


COLUMNS = build_columns()
ROW_MASKS = [sum(1 << bit for bit, column in enumerate(COLUMNS) if column >> row & 1) for row in range(CHECK_BITS)]
_BIT_OF_SYNDROME = {column: bit for bit, column in enumerate(COLUMNS)}


def _byte_syndromes():
    """The syndrome of every value of each byte of a codeword, the XOR of the columns of its set bits."""
    tables = []
    for first in range(0, CODE_BITS, 8):
        table = [0] * 256
        for value in range(1, 256):
            low = value & -value
            table[value] = table[value ^ low] ^ COLUMNS[first + low.bit_length() - 1]
        tables.append(table)
    return tables


BYTE_SYNDROMES = _byte_syndromes()


def syndrome_of(code):
    # by bytes, since the testbenches decode every word read
    t0, t1, t2, t3, t4, t5, t6, t7, t8 = BYTE_SYNDROMES
    return (t0[code & 0xFF] ^ t1[code >> 8 & 0xFF] ^ t2[code >> 16 & 0xFF] ^ t3[code >> 24 & 0xFF]
            ^ t4[code >> 32 & 0xFF] ^ t5[code >> 40 & 0xFF] ^ t6[code >> 48 & 0xFF] ^ t7[code >> 56 & 0xFF]
            ^ t8[code >> 64 & 0xFF])


def encode(data):
    data &= (1 << DATA_BITS) - 1
    check = syndrome_of(data)
    return (check << DATA_BITS) | data


def decode(code):
    """Return (data, single, double, syndrome) for a 72-bit codeword."""
    syndrome = syndrome_of(code)
    bit = _BIT_OF_SYNDROME.get(syndrome) if syndrome else None
    single = bit is not None
    double = syndrome != 0 and not single
    if single:
        code ^= 1 << bit
    return code & ((1 << DATA_BITS) - 1), single, double, syndrome
