"""Command execution on images, decoded from ring beats by the rules of the interface specification.

Commands run one at a time in ring order. Checks follow the specification's error table in its order, and a
failing command changes nothing.
"""

from . import ecmp
from .walker import Image, bits

ERR_NONE = 0
ERR_OPCODE = 1
ERR_RESERVED = 2
ERR_LEVEL = 3
ERR_TILE = 4
ERR_WORD = 5
ERR_COUNT = 6
ERR_SLOT = 7
ERR_ENTRY = 8
ERR_ENGINE = 9
ERR_BUCKET = 10
ERR_GROUP = 13
ERR_MEMBER = 14


class CommandError(Exception):
    def __init__(self, code, message):
        super().__init__(message)
        self.code = code


def command_beats(first_beat):
    """Beats of the command whose first beat is given, or None for an unknown opcode."""
    opcode = bits(first_beat, 7, 0)
    if opcode == 0x01:
        count = bits(first_beat, 11, 8)
        return 1 + sum(bits(first_beat, 24 + 29 * k + 27, 24 + 29 * k + 18) + 1 for k in range(min(count, 8)))
    if opcode in (0x02, 0x03, 0x04, 0x06):
        return 1
    if opcode == 0x05:
        return 1 + -(-bits(first_beat, 13, 8) // 6)
    if opcode == 0x07:
        return 1
    if opcode == 0x08:
        return 1 + -(-(bits(first_beat, 40, 32) + 1) // 4)
    return None


class Device:
    def __init__(self, tile_bits, word_bits, record_bits, bucket_bits, widths, ecmp_geometry=None):
        self.ecmp_geometry = ecmp_geometry or ecmp.GEOMETRIES["sim"]
        tiles = 1 << tile_bits
        self.image = Image(tile_bits, word_bits, record_bits, bucket_bits, dict(widths),
                           [[tile % 4 for tile in range(tiles)] for _ in range(8)])
        self.banks = [{}, {}]
        self.active = 0
        self.completions = []

    def _sync(self):
        self.image.displacement = self.banks[self.active]

    def split(self, beats):
        """Commands of a beat list, as lists of beats."""
        commands = []
        position = 0
        while position < len(beats):
            length = command_beats(beats[position])
            if length is None:
                length = 1
            commands.append(beats[position:position + length])
            position += length
        return commands

    def execute(self, beats):
        """Run one command; returns 0 or the error code, and leaves every RAM unchanged on an error."""
        try:
            self._execute(beats)
        except CommandError as error:
            return error.code
        self._sync()
        return ERR_NONE

    def posted_writes(self, beats):
        """(level, tile, word, data, commit) of a node-write command, without executing it."""
        out = []
        count = bits(beats[0], 11, 8)
        position = 1
        for k in range(count):
            target = bits(beats[0], 24 + 29 * k + 28, 24 + 29 * k)
            level = bits(target, 3, 0)
            tile = bits(target, 7, 4)
            first = bits(target, 17, 8)
            words = bits(target, 27, 18) + 1
            commit = bits(target, 28, 28)
            for index in range(words):
                out.append((level, tile, first + index, beats[position], commit))
                position += 1
        return out

    def _execute(self, beats):
        image = self.image
        head = beats[0]
        opcode = bits(head, 7, 0)
        tiles = 1 << image.tile_bits
        tile_words = 1 << image.word_bits
        if opcode == 0x01:
            count = bits(head, 11, 8)
            if bits(head, 23, 12) or (count < 8 and head >> (24 + 29 * count)):
                raise CommandError(ERR_RESERVED, "reserved bits in node write")
            if count == 0 or count > 8:
                raise CommandError(ERR_COUNT, "node target count")
            commit_levels = [bits(head, 24 + 29 * k + 3, 24 + 29 * k) for k in range(count)
                             if bits(head, 24 + 29 * k + 28, 24 + 29 * k + 28)]
            if len(commit_levels) > 4 or len(set(commit_levels)) != len(commit_levels):
                raise CommandError(ERR_COUNT, "commit targets")
            writes = []
            position = 1
            for k in range(count):
                target = bits(head, 24 + 29 * k + 28, 24 + 29 * k)
                level = bits(target, 3, 0)
                tile = bits(target, 7, 4)
                first = bits(target, 17, 8)
                words = bits(target, 27, 18) + 1
                commit = bits(target, 28, 28)
                if level >= 8:
                    raise CommandError(ERR_LEVEL, "level")
                if tile >= tiles:
                    raise CommandError(ERR_TILE, "tile")
                if first >= tile_words or first + words > tile_words:
                    raise CommandError(ERR_WORD, "word")
                if commit and words != 1:
                    raise CommandError(ERR_COUNT, "commit count")
                for index in range(words):
                    writes.append(((level, tile, first + index), beats[position]))
                    position += 1
            for address, data in writes:
                image.words[address] = data
        elif opcode == 0x02:
            if bits(head, 63, 22) or bits(head, 64 + 32, 64):
                raise CommandError(ERR_RESERVED, "reserved bits in record write")
            slot = bits(head, 21, 8)
            if slot >= 1 << image.record_bits:
                raise CommandError(ERR_SLOT, "slot")
            image.records[slot] = head >> 64
        elif opcode == 0x03:
            table = bits(head, 8, 8)
            index = bits(head, 31, 16)
            entry = bits(head, 127, 64)
            reserved = bits(head, 15, 9) or bits(head, 63, 32) or head >> 128
            if table == 0:
                reserved = reserved or bits(entry, 63, 63)
            else:
                reserved = reserved or bits(entry, 63, 21)
            if reserved:
                raise CommandError(ERR_RESERVED, "reserved bits in entry write")
            if table == 0:
                length = bits(entry, 18, 14)
                if index > 255 or (bits(entry, 0, 0) and (length == 0 or length > 24)):
                    raise CommandError(ERR_ENTRY, "short-prefix entry")
                image.short[index] = entry
            else:
                if index > 8191:
                    raise CommandError(ERR_ENTRY, "VRF default index")
                image.vrf_defaults[index] = entry
        elif opcode == 0x04:
            if head >> 19:
                raise CommandError(ERR_RESERVED, "reserved bits in reassign")
            level = bits(head, 11, 8)
            tile = bits(head, 15, 12)
            engine = bits(head, 18, 16)
            if level >= 8:
                raise CommandError(ERR_LEVEL, "level")
            if tile >= tiles:
                raise CommandError(ERR_TILE, "tile")
            if engine >= 4:
                raise CommandError(ERR_ENGINE, "engine")
            image.tile_map[level][tile] = engine
        elif opcode == 0x05:
            count = bits(head, 13, 8)
            if head >> 14:
                raise CommandError(ERR_RESERVED, "reserved bits in flip")
            if count == 0 or count > 32:
                raise CommandError(ERR_COUNT, "flip count")
            entries = []
            for index in range(count):
                beat = beats[1 + index // 6]
                entry = bits(beat, 40 * (index % 6) + 39, 40 * (index % 6))
                entries.append((bits(entry, 11, 0), bits(entry, 25, 12), bits(entry, 39, 26)))
            for beat_index, beat in enumerate(beats[1:]):
                used = min(6, count - 6 * beat_index)
                if beat >> (40 * used):
                    raise CommandError(ERR_RESERVED, "reserved bits in flip payload")
            for bucket, _, _ in entries:
                if bucket >= 1 << image.bucket_bits:
                    raise CommandError(ERR_BUCKET, "bucket")
            inactive = self.banks[1 - self.active]
            for bucket, d0, d1 in entries:
                inactive[bucket] = (d0 << 14) | d1
            self.active = 1 - self.active
            for bucket, d0, d1 in entries:
                self.banks[1 - self.active][bucket] = (d0 << 14) | d1
        elif opcode == 0x06:
            if bits(head, 63, 8) or head >> 128:
                raise CommandError(ERR_RESERVED, "reserved bits in fence")
            self.completions.append(bits(head, 127, 64))
        elif opcode == 0x07:
            geometry = self.ecmp_geometry
            group = bits(head, 19, 8)
            entry = bits(head, 127, 64)
            if bits(head, 63, 20) or head >> 128 or entry & ecmp.GROUP_RESERVED_MASK:
                raise CommandError(ERR_RESERVED, "reserved bits in group entry write")
            base, size = ecmp.group_fields(entry)
            if group >= geometry.groups or size > ecmp.SIZE_MAX or base & 1 or base + size > geometry.slots:
                raise CommandError(ERR_GROUP, "group entry")
            image.groups[group] = entry
        elif opcode == 0x08:
            geometry = self.ecmp_geometry
            commit = bits(head, 8, 8)
            first = bits(head, 28, 16)
            count = bits(head, 40, 32) + 1
            if bits(head, 15, 9) or bits(head, 31, 29) or head >> 41:
                raise CommandError(ERR_RESERVED, "reserved bits in member write")
            if commit and count != 1:
                raise CommandError(ERR_COUNT, "committed member write of more than one word")
            if first >= geometry.words or first + count > geometry.words:
                raise CommandError(ERR_MEMBER, "member word index")
            kind = "committed" if commit else "posted"
            for index in range(count):
                data = bits(beats[1 + index // 4], 64 * (index % 4) + 63, 64 * (index % 4))
                image.members[first + index] = data
                image.member_kinds[first + index] = kind
        else:
            raise CommandError(ERR_OPCODE, "opcode")
