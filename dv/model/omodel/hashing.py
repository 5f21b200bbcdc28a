"""Directory hash and hash-and-displace slot assignment."""

import functools
import random

MASK40 = (1 << 40) - 1
GF_BITS = 14
GF_POLY = (1 << 14) | 0x002B


def hash_key(vrf, family, bin_bits):
    return (vrf << 25) | (family << 24) | bin_bits


# every key of a bin mixes the same hash key
@functools.lru_cache(maxsize=1 << 16)
def mix(key):
    """(g, h1, h2) of a 37-bit hash key."""
    y = key & MASK40
    y = (y ^ (y << 11) ^ (y << 23)) & MASK40
    y = (y ^ (y >> 7) ^ (y >> 19)) & MASK40
    y = (y ^ (y << 5) ^ (y << 29)) & MASK40
    return y >> 28, (y >> 14) & 0x3FFF, y & 0x3FFF


# a run multiplies the same displacement and key hash over and over, in the walk of every key of a bin
@functools.lru_cache(maxsize=1 << 16)
def gf_mul(a, b):
    product = 0
    while b:
        if b & 1:
            product ^= a
        b >>= 1
        a <<= 1
        if a & (1 << GF_BITS):
            a ^= GF_POLY
    return product


def slot_of(h1, h2, d0, d1, record_bits):
    return (h1 ^ gf_mul(d0, h2) ^ d1) & ((1 << record_bits) - 1)


class HashError(Exception):
    pass


class Directory:
    """Displacement pairs per bucket and the slot of every bin key.

    Keys are hash keys (VRF, family, bin bits). Buckets are filled largest first; a bucket takes the first d0, in a
    seeded order, for which some d1 puts all its keys on free slots. A slot is busy while a key owns it and while it
    waits, after a removal or a flip, for the fence that lets software reuse it.
    """

    def __init__(self, record_bits, bucket_bits, seed=1):
        self.record_bits = record_bits
        self.bucket_bits = bucket_bits
        self.records = 1 << record_bits
        self.rng = random.Random(seed)
        self.displacement = {}
        self.members = {}
        self.slot = {}
        self.owner = {}
        self.held = set()
        self.free = list(range(self.records))
        self.free_index = {slot: slot for slot in self.free}

    def bucket_of(self, key):
        return mix(key)[0] & ((1 << self.bucket_bits) - 1)

    def busy(self, slot):
        return slot in self.owner or slot in self.held

    def _take(self, slot):
        index = self.free_index.pop(slot)
        last = self.free.pop()
        if last != slot:
            self.free[index] = last
            self.free_index[last] = index

    def _give(self, slot):
        self.free_index[slot] = len(self.free)
        self.free.append(slot)

    def place_all(self, keys):
        for key in keys:
            self.members.setdefault(self.bucket_of(key), []).append(key)
        for bucket in sorted(self.members, key=lambda item: (-len(self.members[item]), item)):
            self.members[bucket].sort()
            pair = self.find(self.members[bucket])
            if pair is None:
                raise HashError(f"no displacement for bucket {bucket} of {len(self.members[bucket])} keys")
            self._assign(bucket, pair)

    def _assign(self, bucket, pair):
        self.displacement[bucket] = pair
        for key in self.members[bucket]:
            _, h1, h2 = mix(key)
            slot = slot_of(h1, h2, pair[0], pair[1], self.record_bits)
            self.slot[key] = slot
            self.owner[slot] = key
            self._take(slot)

    def find(self, keys, tries=4096):
        """A (d0, d1) that maps every key to a distinct free slot, or None."""
        mask = self.records - 1
        free = self.free
        if len(free) < len(keys):
            return None
        hashes = [mix(key)[1:] for key in keys]
        if len(keys) == 1:
            h1, _ = hashes[0]
            return 0, (h1 ^ free[self.rng.randrange(len(free))]) & mask
        free_index = self.free_index
        start_d0 = self.rng.randrange(1 << GF_BITS)
        for attempt in range(min(tries, 1 << GF_BITS)):
            d0 = 0 if attempt == 0 else (start_d0 + attempt) % (1 << GF_BITS)
            bases = [(h1 ^ gf_mul(d0, h2)) & mask for h1, h2 in hashes]
            if len(set(bases)) != len(bases):
                continue
            first = bases[0]
            others = [base ^ first for base in bases[1:]]
            start = self.rng.randrange(len(free))
            for step in range(min(len(free), 1 << 12)):
                target = free[(start + step) % len(free)]
                if all((other ^ target) in free_index for other in others):
                    return d0, first ^ target
        return None

    def insert(self, key):
        """Place a new key. Returns ('slot', slot) when the bucket's pair already gives a free slot, else
        ('flip', bucket, pair, moves) with moves as (key, old slot, new slot) for every key of the bucket."""
        bucket = self.bucket_of(key)
        members = self.members.setdefault(bucket, [])
        pair = self.displacement.get(bucket, (0, 0))
        _, h1, h2 = mix(key)
        slot = slot_of(h1, h2, pair[0], pair[1], self.record_bits)
        if not self.busy(slot):
            members.append(key)
            self.slot[key] = slot
            self.owner[slot] = key
            self._take(slot)
            return ("slot", slot)
        keys = sorted(members + [key])
        new_pair = self.find(keys)
        if new_pair is None:
            raise HashError(f"no displacement for bucket {bucket} of {len(keys)} keys")
        moves = []
        for member in keys:
            _, h1, h2 = mix(member)
            new_slot = slot_of(h1, h2, new_pair[0], new_pair[1], self.record_bits)
            moves.append((member, self.slot.get(member), new_slot))
        for member, old_slot, new_slot in moves:
            if old_slot is not None:
                del self.owner[old_slot]
                self.held.add(old_slot)
        for member, old_slot, new_slot in moves:
            self.slot[member] = new_slot
            self.owner[new_slot] = member
            self._take(new_slot)
        members.append(key)
        self.displacement[bucket] = new_pair
        return ("flip", bucket, new_pair, moves)

    def remove(self, key):
        slot = self.slot.pop(key)
        del self.owner[slot]
        self.held.add(slot)
        self.members[self.bucket_of(key)].remove(key)
        return slot

    def release(self, slots):
        """Slots that a fence completion has made reusable."""
        for slot in slots:
            self.held.discard(slot)
            if slot not in self.owner:
                self._give(slot)

    def lookup_slot(self, key):
        bucket = self.bucket_of(key)
        d0, d1 = self.displacement.get(bucket, (0, 0))
        _, h1, h2 = mix(key)
        return slot_of(h1, h2, d0, d1, self.record_bits)
