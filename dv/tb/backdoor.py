"""Bit flips in stored codewords, through the RAM wrappers' arrays.

The wrappers are found by module name in the simulator's hierarchy, and the tile and bank of each from the
generate indexes in its path. How the codewords of a word sit in the array is found by comparing a stored word
with its known data, so nothing of the RTL body is assumed.
"""

import re

from cocotb.handle import HierarchyArrayObject, HierarchyObject

from model.secded import COLUMNS, encode

WRAPPERS = ("om_ram_sp", "om_ram_dp")
CODE_BITS = 72
DATA_BITS = 64


def find_wrappers(dut):
    found = []

    def walk(handle, path):
        for child in handle:
            if isinstance(child, (HierarchyObject, HierarchyArrayObject)):
                name = f"{path}.{child._name}"
                if getattr(child, "_def_name", "") in WRAPPERS:
                    found.append((name, child))
                else:
                    walk(child, name)

    # the memory and directory units and the VRF-default RAMs hold every RAM of the lookup path; walking only
    # them keeps the simulator from being asked for handles of functions elsewhere
    units = []
    for path in (("u_mem",), ("u_dir",), ("u_spt", "g_vdef")):
        handle = dut
        for name in path:
            handle = getattr(handle, name, None) if handle is not None else None
        units.append((".".join(path), handle))
    if all(handle is not None for _, handle in units):
        for path, handle in units:
            walk(handle, f"{dut._name}.{path}")
    else:
        walk(dut, dut._name)
    return found


def layouts(codewords):
    """Bit position of (codeword, bit) in the stored word: codewords side by side, or all data then all checks."""
    def side_by_side(codeword, bit):
        return CODE_BITS * codeword + bit

    def split(codeword, bit):
        if bit < DATA_BITS:
            return DATA_BITS * codeword + bit
        return DATA_BITS * codewords + 8 * codeword + bit - DATA_BITS

    return {"side by side": side_by_side, "data then checks": split}


def stored_value(data, codewords, place):
    value = 0
    for codeword in range(codewords):
        code = encode((data >> (DATA_BITS * codeword)) & ((1 << DATA_BITS) - 1))
        for bit in range(CODE_BITS):
            if code >> bit & 1:
                value |= 1 << place(codeword, bit)
    return value


def packed_value(data, codewords, name):
    """The same as stored_value for a layout of layouts() by name, a word at a time rather than a bit."""
    mask = (1 << DATA_BITS) - 1
    codes = [encode((data >> (DATA_BITS * codeword)) & mask) for codeword in range(codewords)]
    if name == "side by side":
        return sum(code << (CODE_BITS * codeword) for codeword, code in enumerate(codes))
    checks = sum((code >> DATA_BITS) << (8 * codeword) for codeword, code in enumerate(codes))
    return (data & ((1 << (DATA_BITS * codewords)) - 1)) | (checks << (DATA_BITS * codewords))


def syndrome_of_bit(bit):
    return COLUMNS[bit]


class Backdoor:
    def __init__(self, dut, log):
        self.log = log
        self.tiles = {}
        self.record_banks = {}
        self.displacement_banks = {}
        self.vrf_default_rams = {}
        for name, handle in find_wrappers(dut):
            tile = re.search(r"g_level\[(\d+)\].*g_tile\[(\d+)\]", name)
            bank = re.search(r"u_rec.*g_bank\[(\d+)\]", name)
            displacement = re.search(r"u_disp.*g_bank\[(\d+)\]", name)
            vrf_default = re.search(r"g_vdef\[(\d+)\]", name)
            if tile:
                self.tiles[(int(tile.group(1)), int(tile.group(2)))] = handle.mem
            elif bank:
                self.record_banks[int(bank.group(1))] = handle.mem
            elif displacement:
                self.displacement_banks[int(displacement.group(1))] = handle.mem
            elif vrf_default:
                self.vrf_default_rams[int(vrf_default.group(1))] = handle.mem
        self.layout = {}
        self.layout_names = {}

    def _read(self, array, address):
        return array[address].value.to_unsigned()

    def _write(self, array, address, value):
        array[address].value = value

    def _place(self, kind, codewords, data, stored):
        if kind not in self.layout:
            for name, place in layouts(codewords).items():
                if stored_value(data, codewords, place) == stored:
                    self.layout[kind] = place
                    self.layout_names[kind] = name
                    self.log.info(f"{kind} codewords are stored {name}")
                    break
            else:
                raise AssertionError(f"a stored {kind} matches no known codeword layout")
        return self.layout[kind]

    def flip_word(self, level, tile, word, data, bits):
        """Flip (codeword, bit) pairs of a tile word whose data is known."""
        array = self.tiles[(level, tile)]
        stored = self._read(array, word)
        place = self._place("tile word", 4, data, stored)
        for codeword, bit in bits:
            stored ^= 1 << place(codeword, bit)
        self._write(array, word, stored)

    def learn_word(self, level, tile, word, data):
        """True once the tile word holds the codewords of data, whose layout is then known."""
        stored = self._read(self.tiles[(level, tile)], word)
        if "tile word" not in self.layout:
            if not any(stored_value(data, 4, place) == stored for place in layouts(4).values()):
                return False
            self._place("tile word", 4, data, stored)
        return stored == stored_value(data, 4, self.layout["tile word"])

    def write_words(self, words):
        """Store {(level, tile, word): data} as whole codewords, in the layout that learn_word found."""
        name = self.layout_names["tile word"]
        tiles = self.tiles
        for (level, tile, word), data in words.items():
            self._write(tiles[(level, tile)], word, packed_value(data, 4, name))

    def find_record(self, record):
        """(bank, address) of the stored record with the given data."""
        places = [self.layout["record"]] if "record" in self.layout else list(layouts(3).values())
        wanted = {stored_value(record, 3, place): place for place in places}
        for bank, array in sorted(self.record_banks.items()):
            for address in range(len(array)):
                place = wanted.get(self._read(array, address))
                if place is not None:
                    self.layout["record"] = place
                    return bank, address
        raise AssertionError("record not found in any bank")

    def find_records(self, record):
        """Every (bank, address) that holds the given record data, in any known layout."""
        places = [self.layout["record"]] if "record" in self.layout else list(layouts(3).values())
        wanted = {stored_value(record, 3, place) for place in places}
        return [(bank, address) for bank, array in sorted(self.record_banks.items())
                for address in range(len(array)) if self._read(array, address) in wanted]

    def flip_record(self, record, bits):
        bank, address = self.find_record(record)
        array = self.record_banks[bank]
        stored = self._read(array, address)
        place = self.layout["record"]
        for codeword, bit in bits:
            stored ^= 1 << place(codeword, bit)
        self._write(array, address, stored)
        return bank, address

    def record_intact(self, bank, address, record):
        stored = self._read(self.record_banks[bank], address)
        return stored == stored_value(record, 3, self.layout["record"])

    def word_intact(self, level, tile, word, data):
        """True when the stored tile word is exactly the codewords of data."""
        stored = self._read(self.tiles[(level, tile)], word)
        return stored == stored_value(data, 4, self._place("tile word", 4, data, stored))

    def flip_codeword(self, array, address, data, bits):
        """Flip bits of the single codeword stored at an address whose data is known."""
        stored = self._read(array, address)
        if stored != encode(data):
            raise AssertionError(f"address {address:#x} holds {stored:#x}, not the codeword of {data:#x}")
        for bit in bits:
            stored ^= 1 << bit
        self._write(array, address, stored)

    def codeword_intact(self, array, address, data):
        return self._read(array, address) == encode(data)

    def find_codeword(self, arrays, data):
        """(index of the RAM, address) of every single-codeword entry that holds data."""
        code = encode(data)
        return [(index, address) for index, array in sorted(arrays.items())
                for address in range(len(array)) if self._read(array, address) == code]
