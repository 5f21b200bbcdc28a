"""Reference model of the directory: displacement banks, bin records and the stage 8 answer.

Written from the specification (GF(2^14) slot, record layout, key check, poison and error
reporting); the hash and the field multiply are those of the reference model's hashing module.
The RAM images hold raw codewords so that backdoor bit flips are modelled.
"""

from collections import deque

from model import secded
from model.omodel import hashing

MASK64 = (1 << 64) - 1
CODE_BITS = 72
REC_CODEWORDS = 3
GF_MASK = (1 << 14) - 1

# bin record data bits (bit 191 first)
REC_KEY_VALID = 191
REC_VRF_LSB = 179
REC_FAMILY = 178
REC_BIN_LSB = 154
REC_DEF_VALID = 153
REC_DEF_LEN_LSB = 145
REC_DEF_RESULT_LSB = 125
REC_ROOT0_MSB = 124
ROOT_BITS = 23
ENGINES = 4

# displacement word data bits
DISP_D0_LSB = 14

# error event info
ERRK_CORRECTED = 0
ERRK_UNCORRECTABLE = 1


def ghh(vrf, family, bin_bits):
    """(g, h1, h2) of a bin key."""
    return hashing.mix(hashing.hash_key(vrf, family, bin_bits))


def bucket_of(key, bucket_bits):
    return ghh(*key)[0] & ((1 << bucket_bits) - 1)


def slot14(h1, h2, d0, d1):
    return h1 ^ hashing.gf_mul(d0, h2) ^ d1


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def make_record(key_valid, vrf, family, bin_bits, def_valid=0, def_len=0, def_result=0,
                roots=(0, 0, 0, 0), reserved=0):
    data = key_valid << REC_KEY_VALID
    data |= vrf << REC_VRF_LSB
    data |= family << REC_FAMILY
    data |= bin_bits << REC_BIN_LSB
    data |= def_valid << REC_DEF_VALID
    data |= def_len << REC_DEF_LEN_LSB
    data |= def_result << REC_DEF_RESULT_LSB
    for engine, root in enumerate(roots):
        data |= root << (REC_ROOT0_MSB - ROOT_BITS * engine - ROOT_BITS + 1)
    data |= reserved
    return data


def record_encode(data):
    return sum(secded.encode((data >> (64 * k)) & MASK64) << (CODE_BITS * k) for k in range(REC_CODEWORDS))


def record_decode(raw):
    data = 0
    singles, doubles, syndromes = [], [], []
    for k in range(REC_CODEWORDS):
        word, single, double, syndrome = secded.decode((raw >> (CODE_BITS * k)) & ((1 << CODE_BITS) - 1))
        data |= word << (64 * k)
        singles.append(single)
        doubles.append(double)
        syndromes.append(syndrome)
    return data, singles, doubles, syndromes


def disp_encode(d0, d1):
    return secded.encode((d0 << DISP_D0_LSB) | d1)


def error_info(kind, codeword, syndrome, address, scrub=0):
    return (kind << 32) | (scrub << 31) | (codeword << 28) | (syndrome << 20) | address


def disp_event(raw, address, scrub=0):
    """Error event of a displacement word read, or None when it is clean."""
    _, single, double, syndrome = secded.decode(raw)
    if not (single or double):
        return None
    return error_info(ERRK_UNCORRECTABLE if double else ERRK_CORRECTED, 0, syndrome, address, scrub)


def record_event(raw, slot, scrub=0):
    """Error event of a record read: an uncorrectable codeword first, then the lowest corrected one."""
    _, singles, doubles, syndromes = record_decode(raw)
    if not (any(singles) or any(doubles)):
        return None
    flags = doubles if any(doubles) else singles
    codeword = flags.index(True)
    return error_info(ERRK_UNCORRECTABLE if any(doubles) else ERRK_CORRECTED, codeword, syndromes[codeword],
                      slot, scrub)


class Answer:
    """What om_dir shows for one lookup: stage 8 outputs and the two error events."""

    def __init__(self):
        self.hit = 0
        self.poison = 0
        self.def_valid = 0
        self.def_len = 0
        self.def_result = 0
        self.roots = 0
        self.disp_err = None
        self.rec_err = None

    def __repr__(self):
        return (f"hit={self.hit} poison={self.poison} def=({self.def_valid},{self.def_len},"
                f"{self.def_result:#x}) roots={self.roots:#x} disp_err={self.disp_err} rec_err={self.rec_err}")


class DirModel:
    def __init__(self, record_bits, bucket_bits):
        self.record_bits = record_bits
        self.bucket_bits = bucket_bits
        self.reset()

    def reset(self):
        self.disp = [[0] * (1 << self.bucket_bits) for _ in range(2)]
        self.rec = [0] * (1 << self.record_bits)
        self.active = 0
        self.commits = deque()
        self.flip_entries = []
        self.now = 0
        self.recent = {}

    # every image write keeps the word's former value for a while, for events of reads made before it
    def write_disp(self, bank, bucket, raw):
        self.recent.setdefault(("disp", bank, bucket), []).append((self.now, self.disp[bank][bucket]))
        self.disp[bank][bucket] = raw

    def write_rec(self, slot, raw):
        self.recent.setdefault(("rec", slot), []).append((self.now, self.rec[slot]))
        self.rec[slot] = raw

    def values_since(self, key, current, window):
        history = [raw for cycle, raw in self.recent.get(key, ()) if self.now - cycle <= window]
        return [current] + history

    def scrubbed(self, raw, codewords):
        """The word after a scrub write-back: every codeword decoded and encoded again."""
        out = 0
        for k in range(codewords):
            data, _, _, _ = secded.decode((raw >> (CODE_BITS * k)) & ((1 << CODE_BITS) - 1))
            out |= secded.encode(data) << (CODE_BITS * k)
        return out

    # lookups, in two steps at the lookup's stage 2 and stage 5
    def read_disp(self, key):
        vrf, family, bin_bits = key
        g, h1, h2 = ghh(vrf, family, bin_bits)
        bucket = g & ((1 << self.bucket_bits) - 1)
        return {"key": key, "h1": h1, "h2": h2, "bank": self.active, "bucket": bucket,
                "disp": self.disp[self.active][bucket]}

    def read_record(self, state):
        answer = Answer()
        data, single, double, syndrome = secded.decode(state["disp"])
        answer.disp_addr = (state["bank"] << self.bucket_bits) | state["bucket"]
        answer.disp_err = disp_event(state["disp"], answer.disp_addr)
        d0 = (data >> DISP_D0_LSB) & GF_MASK
        d1 = data & GF_MASK
        slot = slot14(state["h1"], state["h2"], d0, d1) & ((1 << self.record_bits) - 1)
        record, singles, doubles, syndromes = record_decode(self.rec[slot])
        answer.rec_err = record_event(self.rec[slot], slot)
        answer.slot = slot
        answer.poison = int(double or any(doubles))
        vrf, family, bin_bits = state["key"]
        match = (field(record, REC_KEY_VALID, 1) == 1 and field(record, REC_VRF_LSB, 12) == vrf
                 and field(record, REC_FAMILY, 1) == family and field(record, REC_BIN_LSB, 24) == bin_bits)
        if match and not answer.poison:
            answer.hit = 1
            answer.def_valid = field(record, REC_DEF_VALID, 1)
            answer.def_len = field(record, REC_DEF_LEN_LSB, 8)
            answer.def_result = field(record, REC_DEF_RESULT_LSB, 20)
            for engine in range(ENGINES):
                root = field(record, REC_ROOT0_MSB - ROOT_BITS * engine - ROOT_BITS + 1, ROOT_BITS)
                answer.roots |= root << (ROOT_BITS * engine)
        return answer

    # updates
    def push_commit(self, slot, data):
        self.commits.append((slot, data))

    def record_token(self):
        slot, data = self.commits.popleft()
        self.write_rec(slot & ((1 << self.record_bits) - 1), record_encode(data))

    def flip_entry(self, bucket, d0, d1):
        self.flip_entries.append((bucket, d0, d1))
        self.write_disp(1 - self.active, bucket, disp_encode(d0, d1))

    def flip_token(self):
        self.active = 1 - self.active
        for bucket, d0, d1 in self.flip_entries:
            self.write_disp(1 - self.active, bucket, disp_encode(d0, d1))
        self.flip_entries = []
