import re
from pathlib import Path

from omodel import commands, image
from omodel.hashing import Directory, gf_mul, hash_key, mix, slot_of

INCLUDE = Path(__file__).resolve().parents[3] / "rtl" / "include"


def test_specification_hash_example():
    key = hash_key(5, 1, 0x100086)
    assert key == 0x00B100086
    g, h1, h2 = mix(key)
    assert (g, h1, h2) == (1726, 0x21BC, 0x3D45)
    assert gf_mul(0x0123, h2) == 0x3141
    assert slot_of(h1, h2, 0x0123, 0x0456, 14) == 0x14AB


def test_mix_is_injective_on_a_sample():
    seen = {}
    for key in range(0, 1 << 37, (1 << 37) // 200003):
        seen[mix(key)] = key
    assert len(seen) == len(range(0, 1 << 37, (1 << 37) // 200003))


def test_displacement_separates_full_buckets():
    directory = Directory(10, 8, seed=3)
    keys = [hash_key(vrf, 1, bits) for vrf in range(3) for bits in range(300)]
    directory.place_all(keys)
    slots = [directory.lookup_slot(key) for key in keys]
    assert len(set(slots)) == len(keys)
    assert all(directory.slot[key] == directory.lookup_slot(key) for key in keys)


def _localparams():
    values = {}
    for path in sorted(INCLUDE.glob("*.vh")):
        for match in re.finditer(r"localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);", path.read_text()):
            text = match.group(2).strip()
            number = re.fullmatch(r"(?:\d+)?'([bdh])([0-9a-fA-F_]+)", text)
            if number:
                values[match.group(1)] = int(number.group(2).replace("_", ""), {"b": 2, "d": 10, "h": 16}[number.group(1)])
            elif re.fullmatch(r"\d+", text):
                values[match.group(1)] = int(text)
    return values


def test_include_fields_match_the_encoders():
    fields = _localparams()
    assert fields, "no localparams read from the include files"

    node = image.node_word(0xA, 0x7F, [0x3FF] * 5, [0x3FF] * 5, 4, 0x3FFF)
    assert node >> fields["OM_NODE_TYPE_LSB"] == fields["OM_TYPE_NODE"]
    assert (node >> fields["OM_NODE_BASE_LSB"]) & 0x3FFF == 0x3FFF
    assert fields["OM_NODE_BASE_MSB"] - fields["OM_NODE_BASE_LSB"] + 1 == 14
    assert (node >> fields["OM_NODE_OFFSET_LSB"]) & 0x7F == 0x7F
    assert (node >> fields["OM_NODE_STRIDE_LSB"]) & 0xF == 0xA
    assert (node >> fields["OM_NODE_PACK_LSB"]) & 3 == fields["OM_PACK_4"]
    assert (node >> (fields["OM_NODE_LTOH0_MSB"] - 9)) & 0x3FF == 0x3FF
    assert (node >> (fields["OM_NODE_HTOL0_MSB"] - 9)) & 0x3FF == 0x3FF
    assert node & ((1 << (fields["OM_NODE_HTOL0_MSB"] - 49)) - 1) == 0

    leaf = image.leaf_first_word([], 0x55, 0x2A, 0x1234)
    assert (leaf >> fields["OM_LEAF_WIDTH_LSB"]) & 0x7F == 0x2A
    assert (leaf >> fields["OM_LEAF_OFFSET_LSB"]) & 0x7F == 0x55
    assert (leaf >> fields["OM_LEAF_CONT_BIT"]) & 1 == 1
    assert (leaf >> fields["OM_LEAF_CPTR_LSB"]) & 0x3FFF == 0x1234
    assert fields["OM_LEAF_ENTRY_SPACE"] == fields["OM_LEAF_ENTRY_MSB"] + 1 == 221
    cont = image.leaf_continuation_word([], 0, 0, 0x1234)
    assert (cont >> fields["OM_CONT_CONT_BIT"]) & 1 == 1
    assert (cont >> fields["OM_CONT_CPTR_LSB"]) & 0x3FFF == 0x1234
    assert fields["OM_CONT_ENTRY_SPACE"] == 235
    assert fields["OM_SLOT2_ENTRY_SPACE"] == 108 and fields["OM_SLOT4_ENTRY_SPACE"] == 44
    assert fields["OM_LEAF_HDR_BITS"] == 20 and fields["OM_ENTRY_FIXED_BITS"] == 28

    root = image.root_descriptor(image.ROOT_LEAF, 5, 4, 3, 0x2ABC)
    assert (root >> fields["OM_ROOT_TYPE_LSB"]) & 3 == fields["OM_ROOT_LEAF"]
    assert (root >> fields["OM_ROOT_LEVEL_LSB"]) & 7 == 5
    assert (root >> fields["OM_ROOT_PACK_LSB"]) & 3 == fields["OM_PACK_4"]
    assert (root >> fields["OM_ROOT_SLOT_LSB"]) & 3 == 3
    assert root & 0x3FFF == 0x2ABC
    record = image.bin_record(0xABC, 1, 0x123456, (17, 0xFEDCB), [root, 0, 0, root])
    assert (record >> fields["OM_REC_KEY_VALID_BIT"]) & 1
    assert (record >> fields["OM_REC_VRF_LSB"]) & 0xFFF == 0xABC
    assert (record >> fields["OM_REC_FAMILY_BIT"]) & 1 == 1
    assert (record >> fields["OM_REC_BIN_LSB"]) & 0xFFFFFF == 0x123456
    assert (record >> fields["OM_REC_DEF_LEN_LSB"]) & 0xFF == 17
    assert (record >> fields["OM_REC_DEF_RESULT_LSB"]) & 0xFFFFF == 0xFEDCB
    assert (record >> (fields["OM_REC_ROOT0_MSB"] - 22)) & ((1 << 23) - 1) == root
    assert (record >> (fields["OM_REC_ROOT0_MSB"] - 22 - 3 * fields["OM_REC_ROOT_BITS"])) & ((1 << 23) - 1) == root
    assert record & ((1 << (fields["OM_REC_RSVD_MSB"] + 1)) - 1) == 0

    entry = image.short_entry(0xABC, 1, 24, 0xABCDEF << 104, 0x12345)
    assert (entry >> fields["OM_SPT_VRF_LSB"]) & 0xFFF == 0xABC
    assert (entry >> fields["OM_SPT_LEN_LSB"]) & 0x1F == 24
    assert (entry >> fields["OM_SPT_PREFIX_LSB"]) & 0xFFFFFF == 0xABCDEF
    assert (entry >> fields["OM_SPT_RESULT_LSB"]) & 0xFFFFF == 0x12345
    assert image.vrf_default_entry(0x12345) >> fields["OM_VDEF_VALID_BIT"] == 1
    assert image.displacement_entry(0x3FFF, 0) >> fields["OM_DISP_D0_LSB"] == 0x3FFF

    assert commands.OP_NODE == fields["OM_OP_NODE"] and commands.OP_FENCE == fields["OM_OP_FENCE"]
    assert commands.OP_FLIP == fields["OM_OP_FLIP"] and commands.OP_REASSIGN == fields["OM_OP_REASSIGN"]
    beat = commands.node_write([(7, 15, 1023, [0], True)]).beats[0]
    target = beat >> fields["OM_NODE_TGT_BASE"]
    assert (target >> fields["OM_TGT_COMMIT_BIT"]) & 1 == 1
    assert (target >> fields["OM_TGT_WORD_LSB"]) & 0x3FF == 1023
    assert (target >> fields["OM_TGT_TILE_LSB"]) & 0xF == 15
    flip = commands.flip([(0xFFF, 0x3FFF, 0x3FFF)]).beats[1]
    assert (flip >> fields["OM_FLIPE_D1_LSB"]) & 0x3FFF == 0x3FFF
    assert fields["OM_FLIP_MAX_ENTRIES"] == commands.FLIP_ENTRIES_MAX
    fence = commands.fence(0xDEADBEEF).beats[0]
    assert fence >> fields["OM_FENCE_COOKIE_LSB"] == 0xDEADBEEF
