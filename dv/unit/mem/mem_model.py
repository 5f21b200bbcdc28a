"""Cycle model of om_mem: tiles, tile map, write queues, responses and error events."""

from collections import deque

from model import secded

LEVELS = 8
ENGINES = 4
PTR_WORD_BITS = 10
PTR_TILE_BITS = 4
WORD_DATA_BITS = 256
CODEWORDS = 4
CODE_BITS = 72

POSTED_DEPTH = 8
COMMIT_DEPTH = 16
MAP_DEPTH = 4
RESP_DELAY = 2
EVENT_DELAY = RESP_DELAY + 1
SCRUB_AGE = 4

ERRK_CORRECTED = 0
ERRK_UNCORRECTABLE = 1
ERRK_MAP_FAULT = 3
ERR_INFO_BITS = 34


def slot(level, engine):
    return LEVELS * engine + level


def make_ptr(tile, word):
    return (tile << PTR_WORD_BITS) | word


def encode_word(data):
    code = 0
    for k in range(CODEWORDS):
        code |= secded.encode((data >> (64 * k)) & ((1 << 64) - 1)) << (CODE_BITS * k)
    return code


def decode_word(code):
    """Return (data, corrected, ue, syndrome, codeword) for a stored 288-bit word."""
    data = 0
    singles = []
    doubles = []
    syndromes = []
    for k in range(CODEWORDS):
        part, single, double, syndrome = secded.decode((code >> (CODE_BITS * k)) & ((1 << CODE_BITS) - 1))
        data |= part << (64 * k)
        syndromes.append(syndrome)
        if single:
            singles.append(k)
        if double:
            doubles.append(k)
    if doubles:
        chosen = doubles[0]
    elif singles:
        chosen = singles[0]
    else:
        chosen = None
    syndrome = syndromes[chosen] if chosen is not None else 0
    return data, bool(singles), bool(doubles), syndrome, chosen or 0


def err_info(addr, syndrome, codeword, kind, scrub):
    return addr | (syndrome << 20) | (codeword << 28) | (int(scrub) << 31) | (kind << 32)


def split_info(info):
    return {
        "addr": info & 0xFFFFF,
        "syndrome": (info >> 20) & 0xFF,
        "codeword": (info >> 28) & 7,
        "scrub": (info >> 31) & 1,
        "kind": (info >> 32) & 3,
    }


class MemModel:
    """Expected behaviour, one call of step() per clock cycle."""

    def __init__(self, tile_bits, word_bits):
        self.tile_bits = tile_bits
        self.word_bits = word_bits
        self.tiles = 1 << tile_bits
        self.words = 1 << word_bits
        self.store = {}
        self.map = [[tile % ENGINES for tile in range(self.tiles)] for _ in range(LEVELS)]
        self.posted = [deque() for _ in range(LEVELS)]
        self.commit = [deque() for _ in range(LEVELS)]
        self.mapq = [deque() for _ in range(LEVELS)]
        self.cycle = 0
        self.expected = {}
        self.stats = {"reads": 0, "faults": 0, "corrected": 0, "ue": 0, "posted": 0, "commits": 0,
                      "landed": 0, "maps": 0, "events": 0, "scrub_events": 0, "blocked": 0,
                      "scrub_passed": 0, "scrub_access": 0, "scrub_first": 0}
        self.scrub_events = []
        self.allow_scrub_events = False
        self.scrub_on = False
        # free cycles of the scrubber's tile that the posted head took since its last access
        self.scrub_age = [0] * LEVELS

    # storage
    def code(self, level, tile, word):
        return self.store.get((level, tile, word), 0)

    def set_code(self, level, tile, word, code):
        self.store[(level, tile, word)] = code

    def init_done(self):
        return self.cycle >= self.words

    def in_range(self, ptr):
        tile = ptr >> PTR_WORD_BITS
        word = ptr & ((1 << PTR_WORD_BITS) - 1)
        return tile < self.tiles and word < self.words

    def fault(self, level, engine, ptr):
        if not self.in_range(ptr):
            return True
        return self.map[level][ptr >> PTR_WORD_BITS] != engine

    def _expect(self, cycle, key, value):
        self.expected.setdefault(cycle, {})[key] = value

    def step(self, stim, obs):
        """Check the outputs seen in this cycle, then apply the cycle's inputs."""
        errors = []
        now = self.cycle
        due = self.expected.pop(now, {})

        # outputs that depend on state at the start of the cycle
        if obs["init_done"] != self.init_done():
            errors.append(f"init_done {obs['init_done']} expected {self.init_done()}")
        # a due scrub access also waits, which the tests that enable the scrubber check on their own
        waiting = any(self.posted[level] or self.commit[level] for level in range(LEVELS))
        if obs["write_waiting"] != waiting and not (self.scrub_on and obs["write_waiting"]):
            errors.append(f"write_waiting {obs['write_waiting']} expected {waiting}")
        write = stim.get("wr")
        accept = False
        if write is not None:
            level, tile, word, data, commit = write
            queue = self.commit[level] if commit else self.posted[level]
            depth = COMMIT_DEPTH if commit else POSTED_DEPTH
            ready = self.init_done() and len(queue) < depth
            if obs["wr_ready"] != ready:
                errors.append(f"wr_ready {obs['wr_ready']} expected {ready} for {write[:3]} commit {commit}")
            accept = ready
        elif not self.init_done() and obs["wr_ready"]:
            errors.append("wr_ready high before init done")
        map_write = stim.get("map_wr")
        map_accept = False
        if map_write is not None:
            ready = len(self.mapq[map_write[0]]) < MAP_DEPTH
            if obs["map_ready"] != ready:
                errors.append(f"map_ready {obs['map_ready']} expected {ready}")
            map_accept = ready

        # registered outputs
        landed = due.get("landed", 0)
        if obs["landed"] != landed:
            errors.append(f"posted_landed {obs['landed']:#04x} expected {landed:#04x}")
        if obs["cnt"] != due.get("cnt", 0):
            errors.append(f"cnt_node_word {obs['cnt']} expected {due.get('cnt', 0)}")
        responses = due.get("resp", {})
        for index in range(LEVELS * ENGINES):
            got_ue = (obs["ue"] >> index) & 1
            got_fault = (obs["fault"] >> index) & 1
            if index in responses:
                data, ue, fault = responses[index]
                got_data = (obs["data"] >> (WORD_DATA_BITS * index)) & ((1 << WORD_DATA_BITS) - 1)
                if (got_ue, got_fault) != (ue, fault) or got_data != data:
                    errors.append(
                        f"response slot {index} (level {index % LEVELS} engine {index // LEVELS}): "
                        f"data {got_data:#x} ue {got_ue} fault {got_fault}, expected data {data:#x} ue {ue} fault {fault}")
            elif got_ue or got_fault:
                errors.append(f"response slot {index} ue {got_ue} fault {got_fault} without a request")
        events = due.get("events", {})
        for level in range(LEVELS):
            got_valid = (obs["err_valid"] >> level) & 1
            got_info = (obs["err_info"] >> (ERR_INFO_BITS * level)) & ((1 << ERR_INFO_BITS) - 1)
            if level in events:
                if not got_valid or got_info != events[level]:
                    errors.append(f"level {level} error event valid {got_valid} info {split_info(got_info)}, "
                                  f"expected {split_info(events[level])}")
                else:
                    self.stats["events"] += 1
            elif got_valid:
                fields = split_info(got_info)
                if self.allow_scrub_events and fields["scrub"]:
                    self.scrub_events.append((now, level, fields))
                    self.stats["scrub_events"] += 1
                else:
                    errors.append(f"level {level} unexpected error event {fields}")

        # backdoor changes take effect before this cycle's reads
        for level, tile, word, mask in stim.get("inject", ()):
            self.set_code(level, tile, word, self.code(level, tile, word) ^ mask)

        # reads
        read_tiles = [set() for _ in range(LEVELS)]
        next_resp = {}
        next_events = {}
        for level in range(LEVELS):
            best = None
            for engine in range(ENGINES):
                index = slot(level, engine)
                if not (stim.get("req_valid", 0) >> index) & 1:
                    continue
                ptr = stim["req_ptr"][index]
                self.stats["reads"] += 1
                if self.fault(level, engine, ptr):
                    self.stats["faults"] += 1
                    next_resp[index] = (0, 0, 1)
                    info = err_info(ptr, 0, 0, ERRK_MAP_FAULT, False)
                else:
                    tile = ptr >> PTR_WORD_BITS
                    word = ptr & ((1 << PTR_WORD_BITS) - 1)
                    read_tiles[level].add(tile)
                    data, corrected, ue, syndrome, codeword = decode_word(self.code(level, tile, word))
                    next_resp[index] = (data, int(ue), 0)
                    info = None
                    if ue:
                        self.stats["ue"] += 1
                        info = err_info(ptr, syndrome, codeword, ERRK_UNCORRECTABLE, False)
                    elif corrected:
                        self.stats["corrected"] += 1
                        info = err_info(ptr, syndrome, codeword, ERRK_CORRECTED, False)
                if info is not None and best is None:
                    best = info
            if best is not None:
                next_events[level] = best
        if next_resp:
            self._expect(now + RESP_DELAY, "resp", next_resp)
        if next_events:
            self._expect(now + EVENT_DELAY, "events", next_events)

        # Commits, map updates, posted landings and scrub accesses, written at the end of the cycle.
        # The scrubber's wish (its request and tile) is taken from the design; where it lands is
        # checked here.
        writes = []
        landed_bits = 0
        scrub = obs.get("scrub", [(0, 0, 0)] * LEVELS)
        for level in range(LEVELS):
            commit_tile = None
            if (stim.get("tok_node", 0) >> level) & 1:
                if read_tiles[level]:
                    errors.append(f"stimulus error: lookup at level {level} in a token cycle")
                if not self.commit[level]:
                    errors.append(f"stimulus error: node token at level {level} with no commit queued")
                else:
                    tile, word, data = self.commit[level].popleft()
                    commit_tile = tile
                    writes.append((level, tile, word, encode_word(data)))
                    self.stats["commits"] += 1
            if (stim.get("tok_map", 0) >> level) & 1:
                if not self.mapq[level]:
                    errors.append(f"stimulus error: map token at level {level} with no reassign queued")
                else:
                    tile, engine = self.mapq[level].popleft()
                    self.map[level][tile] = engine
                    self.stats["maps"] += 1
            scrub_valid, scrub_tile, scrub_grant = scrub[level]
            aged = self.scrub_age[level] == SCRUB_AGE
            head_tile = self.posted[level][0][0] if self.posted[level] else None

            def free(tile):
                return self.init_done() and tile not in read_tiles[level] and tile != commit_tile

            if head_tile is not None and self.init_done():
                tile, word, data = self.posted[level][0]
                if free(tile) and not (scrub_valid and scrub_tile == tile and aged):
                    self.posted[level].popleft()
                    writes.append((level, tile, word, encode_word(data)))
                    landed_bits |= 1 << level
                    self.stats["landed"] += 1
                    if scrub_valid and scrub_tile == tile:
                        self.scrub_age[level] += 1
                        self.stats["scrub_passed"] += 1
                else:
                    self.stats["blocked"] += 1
            granted = bool(scrub_valid and free(scrub_tile) and (aged or head_tile != scrub_tile))
            if bool(scrub_grant) != granted:
                errors.append(f"level {level} scrub access to tile {scrub_tile} granted {scrub_grant}, expected "
                              f"{int(granted)} (age {self.scrub_age[level]}, posted head tile {head_tile})")
            if granted:
                self.scrub_age[level] = 0
                self.stats["scrub_access"] += 1
                if head_tile == scrub_tile:
                    self.stats["scrub_first"] += 1
        for level, tile, word, code in writes:
            self.set_code(level, tile, word, code)
        if landed_bits:
            self._expect(now + 1, "landed", landed_bits)

        # intake
        if accept:
            level, tile, word, data, commit = write
            (self.commit if commit else self.posted)[level].append((tile, word, data))
            if not commit:
                self.stats["posted"] += 1
            self._expect(now + 1, "cnt", 1)
        if map_accept:
            level, tile, engine = map_write
            self.mapq[level].append((tile, engine))

        self.cycle += 1
        return errors, accept, map_accept
