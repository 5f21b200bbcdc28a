import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from tb.bench import known_bits
from tb.full_load import IntakeGaps

from mem_model import (CODE_BITS, COMMIT_DEPTH, ENGINES, ERR_INFO_BITS, ERRK_CORRECTED, ERRK_UNCORRECTABLE,
                       EVENT_DELAY, LEVELS, POSTED_DEPTH, PTR_WORD_BITS, MemModel, decode_word, encode_word, make_ptr,
                       slot, split_info)

TILE_BITS = int(os.environ.get("MEM_TILE_BITS", "4"))
WORD_BITS = int(os.environ.get("MEM_WORD_BITS", "8"))
RANDOM_CYCLES = int(os.environ.get("MEM_RANDOM_CYCLES", "6000"))
STORED_BITS = 288
RESP_WAIT = 6


def value_of(handle):
    """int(handle.value), read from the simulator's bit string where it holds only 0 and 1."""
    number = known_bits(handle)
    return int(handle.value) if number is None else number


_LEVEL_UNITS = {}


def level_units(dut):
    units = _LEVEL_UNITS.get(dut)
    if units is None:
        units = _LEVEL_UNITS[dut] = [dut.g_level[level].u_level for level in range(LEVELS)]
    return units


class Bench:
    OUTPUTS = {"init_done": "mem_init_done", "write_waiting": "mem_write_waiting", "wr_ready": "mem_wr_ready",
               "map_ready": "mem_map_wr_ready", "landed": "mem_posted_landed", "cnt": "mem_cnt_node_word",
               "data": "mem_resp_data", "ue": "mem_resp_ue", "fault": "mem_resp_fault",
               "err_valid": "mem_err_valid", "err_info": "mem_err_info"}
    INPUTS = ("mem_req_valid", "mem_req_ptr", "mem_tok_node", "mem_tok_map", "mem_wr_valid", "mem_wr_level",
              "mem_wr_tile", "mem_wr_word", "mem_wr_data", "mem_wr_commit", "mem_map_wr_valid", "mem_map_wr_level",
              "mem_map_wr_tile", "mem_map_wr_engine", "mem_scrub_interval")

    def __init__(self, dut, seed):
        self.dut = dut
        self.outputs = {name: getattr(dut, signal) for name, signal in self.OUTPUTS.items()}
        self.inputs = {name: getattr(dut, name) for name in self.INPUTS}
        self.driven = {}
        self.scrub_handles = [(unit.scrub_req_valid, unit.scrub_req_tile, unit.scrub_grant)
                              for unit in level_units(dut)]
        self.rng = random.Random(seed)
        self.model = None
        self.scrub_interval = 0
        # a write-back can still wait after the scrubber is turned off
        self.scrub_lenient = False
        self.last = None
        self.probe = None
        self.probed = None

    def ram(self, level, tile):
        return self.dut.g_level[level].u_level.g_tile[tile].u_tile.u_ram.mem

    def peek(self, level, tile, word):
        return int(self.ram(level, tile)[word].value)

    def poke(self, level, tile, word, value):
        self.ram(level, tile)[word].value = value

    def put(self, name, value):
        # a port is written only when its value changes, since every write costs a scheduled simulator call
        if self.driven.get(name) != value:
            self.driven[name] = value
            self.inputs[name].value = value

    def drive(self, stim):
        put = self.put
        put("mem_req_valid", stim.get("req_valid", 0))
        ptr = 0
        for index, value in stim.get("req_ptr", {}).items():
            ptr |= value << (14 * index)
        put("mem_req_ptr", ptr)
        put("mem_tok_node", stim.get("tok_node", 0))
        put("mem_tok_map", stim.get("tok_map", 0))
        write = stim.get("wr")
        if write is None:
            put("mem_wr_valid", 0)
        else:
            level, tile, word, data, commit = write
            put("mem_wr_valid", 1)
            put("mem_wr_level", level)
            put("mem_wr_tile", tile)
            put("mem_wr_word", word)
            put("mem_wr_data", data)
            put("mem_wr_commit", int(commit))
        map_write = stim.get("map_wr")
        if map_write is None:
            put("mem_map_wr_valid", 0)
        else:
            put("mem_map_wr_valid", 1)
            put("mem_map_wr_level", map_write[0])
            put("mem_map_wr_tile", map_write[1])
            put("mem_map_wr_engine", map_write[2])
        put("mem_scrub_interval", self.scrub_interval)
        if self.model is not None:
            self.model.scrub_on = self.scrub_interval != 0 or self.scrub_lenient
        for level, tile, word, mask in stim.get("inject", ()):
            self.poke(level, tile, word, self.peek(level, tile, word) ^ mask)

    def sample(self):
        port = self.outputs
        due = self.model.expected.get(self.model.cycle, {})
        return {
            "init_done": value_of(port["init_done"]),
            "write_waiting": value_of(port["write_waiting"]),
            "wr_ready": value_of(port["wr_ready"]),
            "map_ready": value_of(port["map_ready"]),
            "landed": value_of(port["landed"]),
            "cnt": value_of(port["cnt"]),
            "data": value_of(port["data"]) if "resp" in due else 0,
            "ue": value_of(port["ue"]),
            "fault": value_of(port["fault"]),
            "err_valid": value_of(port["err_valid"]),
            "err_info": value_of(port["err_info"]),
            "scrub": [self.scrub_wish(level) for level in range(LEVELS)],
        }

    def scrub_wish(self, level):
        """The level's scrub request, its tile and whether it was granted."""
        valid_handle, tile_handle, grant_handle = self.scrub_handles[level]
        valid = value_of(valid_handle)
        return valid, value_of(tile_handle) if valid else 0, value_of(grant_handle)

    async def cycle(self, stim=None):
        # drive at the falling edge, after the rising edge has updated every register and RAM word
        await FallingEdge(self.dut.clk)
        # a callable stimulus is built here, from the state that the last edge left
        if callable(stim):
            stim = stim()
        stim = stim or {}
        self.drive(stim)
        await ReadOnly()
        obs = self.sample()
        number = self.model.cycle
        errors, accept, map_accept = self.model.step(stim, obs)
        assert not errors, f"cycle {number}: " + "; ".join(errors[:6])
        self.last = obs
        if self.probe is not None:
            self.probed = self.probe()
        await RisingEdge(self.dut.clk)
        return obs, accept, map_accept

    async def reset(self, prefill=0):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("mem_wr_level", "mem_wr_tile", "mem_wr_word", "mem_wr_data", "mem_wr_commit",
                     "mem_map_wr_level", "mem_map_wr_tile", "mem_map_wr_engine"):
            self.put(name, 0)
        self.drive({})
        await ClockCycles(dut.clk, 2)
        garbage = {}
        for _ in range(prefill):
            key = (self.rng.randrange(LEVELS), self.rng.randrange(1 << TILE_BITS), self.rng.randrange(1 << WORD_BITS))
            garbage[key] = self.rng.getrandbits(STORED_BITS) | 1
            self.poke(*key, garbage[key])
        await ClockCycles(dut.clk, 2)
        dut.rst_n.value = 1
        self.model = MemModel(TILE_BITS, WORD_BITS)
        return garbage

    async def start(self, prefill=0):
        cocotb.start_soon(Clock(self.dut.clk, 2500, unit="ps", impl="gpi").start())
        garbage = await self.reset(prefill)
        while not self.model.init_done():
            await self.cycle()
        return garbage

    async def write(self, level, tile, word, data, commit=False, extra=None):
        """Offer one write until it is taken; returns the cycle number of acceptance."""
        while True:
            stim = dict(extra or {})
            stim["wr"] = (level, tile, word, data, commit)
            number = self.model.cycle
            _, accept, _ = await self.cycle(stim)
            if accept:
                return number

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def idle_with(self, stim, cycles):
        for _ in range(cycles):
            await self.cycle(stim)

    def read_stim(self, reads):
        valid = 0
        ptrs = {}
        for level, engine, ptr in reads:
            valid |= 1 << slot(level, engine)
            ptrs[slot(level, engine)] = ptr
        return {"req_valid": valid, "req_ptr": ptrs}

    async def drain(self):
        """Land every queued write; commits get tokens in slots with no lookup."""
        for _ in range(200):
            if not any(self.model.posted[level] or self.model.commit[level] for level in range(LEVELS)):
                break
            tokens = sum(1 << level for level in range(LEVELS) if self.model.commit[level])
            await self.cycle({"tok_node": tokens})
        assert not any(self.model.posted[level] or self.model.commit[level] for level in range(LEVELS))
        await self.idle(6)

    def compare_memory(self, keys):
        bad = []
        for level, tile, word in keys:
            got = self.peek(level, tile, word)
            want = self.model.code(level, tile, word)
            if got != want:
                bad.append(f"level {level} tile {tile} word {word}: {got:#x} expected {want:#x}")
        assert not bad, "memory differs from the model: " + "; ".join(bad[:4])


def owned_tiles(model, level, engine):
    return [tile for tile in range(model.tiles) if model.map[level][tile] == engine]


class Traffic:
    """Random lookups, posted and commit writes, reassigns and tokens."""

    def __init__(self, bench, p_req=0.55, p_token=0.08, p_write=0.5, p_commit=0.25, p_map=0.01, hot_words=12,
                 p_inject=0.0):
        self.bench = bench
        self.rng = bench.rng
        self.p_req = p_req
        self.p_token = p_token
        self.p_write = p_write
        self.p_commit = p_commit
        self.p_map = p_map
        self.hot_words = hot_words
        self.p_inject = p_inject
        self.pending_write = None
        self.pending_map = None
        self.touched = set()

    def word(self):
        model = self.bench.model
        if self.rng.random() < 0.85:
            return self.rng.randrange(min(self.hot_words, model.words))
        return self.rng.randrange(model.words)

    def ptr(self, level, engine):
        model = self.bench.model
        choice = self.rng.random()
        owned = owned_tiles(model, level, engine)
        if choice < 0.82 and owned:
            return make_ptr(self.rng.choice(owned), self.word())
        if choice < 0.94:
            return make_ptr(self.rng.randrange(model.tiles), self.word())
        if choice < 0.97:
            return make_ptr(self.rng.randrange(1 << 4), self.word())
        return make_ptr(self.rng.randrange(model.tiles), self.rng.randrange(1 << PTR_WORD_BITS))

    def next(self):
        model = self.bench.model
        stim = {"req_valid": 0, "req_ptr": {}, "tok_node": 0, "tok_map": 0}
        for level in range(LEVELS):
            draw = self.rng.random()
            if draw < self.p_token and model.commit[level]:
                stim["tok_node"] |= 1 << level
                continue
            if draw < self.p_token * 1.5 and model.mapq[level]:
                stim["tok_map"] |= 1 << level
                continue
            for engine in range(ENGINES):
                if self.rng.random() < self.p_req:
                    index = slot(level, engine)
                    stim["req_valid"] |= 1 << index
                    stim["req_ptr"][index] = self.ptr(level, engine)
        if self.pending_write is None and self.rng.random() < self.p_write:
            level = self.rng.randrange(LEVELS)
            tile = self.rng.randrange(model.tiles)
            word = self.word()
            self.pending_write = (level, tile, word, self.rng.getrandbits(256), self.rng.random() < self.p_commit)
            self.touched.add((level, tile, word))
        if self.pending_map is None and self.rng.random() < self.p_map:
            self.pending_map = (self.rng.randrange(LEVELS), self.rng.randrange(model.tiles),
                                self.rng.randrange(ENGINES))
        if self.rng.random() < self.p_inject:
            bits = 1 if self.rng.random() < 0.8 else 2
            mask = 0
            codeword = self.rng.randrange(4)
            for bit in self.rng.sample(range(CODE_BITS), bits):
                mask |= 1 << (CODE_BITS * codeword + bit)
            key = (self.rng.randrange(LEVELS), self.rng.randrange(model.tiles), self.word())
            stim["inject"] = [(*key, mask)]
            self.touched.add(key)
        if self.pending_write is not None:
            stim["wr"] = self.pending_write
        if self.pending_map is not None:
            stim["map_wr"] = self.pending_map
        return stim

    async def run(self, cycles):
        for _ in range(cycles):
            _, accept, map_accept = await self.bench.cycle(self.next())
            if accept:
                self.pending_write = None
            if map_accept:
                self.pending_map = None


@cocotb.test()
async def clearing_sweep(dut):
    """Every word is the zero codeword after the sweep; no write is taken before init done."""
    bench = Bench(dut, 11)
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps", impl="gpi").start())
    garbage = await bench.reset(prefill=300)
    assert garbage
    offered = (1, 2 % (1 << TILE_BITS), 3, 0x1234, False)
    while not bench.model.init_done():
        obs, accept, _ = await bench.cycle({"wr": offered})
        assert not accept and obs["init_done"] == 0
    assert bench.model.cycle == 1 << WORD_BITS
    obs, accept, _ = await bench.cycle({})
    assert obs["init_done"] == 1
    keys = [(level, tile, word) for level in range(LEVELS) for tile in range(1 << TILE_BITS)
            for word in range(1 << WORD_BITS)]
    bench.compare_memory(keys)
    for key in garbage:
        assert bench.peek(*key) == 0
    reads = [(level, engine, make_ptr(engine, 5 + level)) for level in range(LEVELS) for engine in range(ENGINES)]
    await bench.cycle(bench.read_stim(reads))
    await bench.idle(RESP_WAIT)
    dut._log.info("sweep cleared %d prefilled words", len(garbage))



@cocotb.test()
async def random_traffic(dut):
    """Random lookups with posted writes, commits and reassigns, every response checked."""
    bench = Bench(dut, 1234)
    await bench.start()
    traffic = Traffic(bench, p_inject=0.02)
    await traffic.run(RANDOM_CYCLES)
    traffic.pending_write = None
    traffic.pending_map = None
    await bench.drain()
    bench.compare_memory(sorted(traffic.touched))
    stats = bench.model.stats
    dut._log.info("stats %s", stats)
    assert stats["reads"] > RANDOM_CYCLES * 5
    assert stats["faults"] > 50 and stats["landed"] > 100 and stats["commits"] > 50 and stats["maps"] > 5
    assert stats["blocked"] > 20 and stats["corrected"] > 100 and stats["ue"] > 20


@cocotb.test()
async def posted_write_waits_for_idle_tile(dut):
    """A posted write waits while its tile is read every cycle and lands in the first idle cycle."""
    bench = Bench(dut, 7)
    await bench.start()
    level, tile, word = 2, 5 % (1 << TILE_BITS), 7
    engine = bench.model.map[level][tile]
    data = bench.rng.getrandbits(256)

    def busy(read_word):
        return bench.read_stim([(level, engine, make_ptr(tile, read_word))])

    stim = busy(1)
    stim["wr"] = (level, tile, word, data, False)
    _, accept, _ = await bench.cycle(stim)
    assert accept
    for cycle in range(40):
        obs, _, _ = await bench.cycle(busy(cycle % 16))
        assert not (obs["landed"] >> level) & 1, "posted write landed while its tile was read"
        assert obs["write_waiting"] == 1
    # a faulting request to the tile and a read of another tile leave the slot idle
    other_engine = (engine + 1) % ENGINES
    reads = [(level, other_engine, make_ptr(tile, 3))]
    other = [t for t in owned_tiles(bench.model, level, other_engine) if t != tile]
    if other:
        reads.append((level, (other_engine + 1) % ENGINES, make_ptr(other[0], 3)))
    await bench.cycle(bench.read_stim(reads))
    obs, _, _ = await bench.cycle()
    assert (obs["landed"] >> level) & 1, "posted write did not land in the first idle cycle"
    assert obs["write_waiting"] == 0
    await bench.cycle(busy(word))
    await bench.idle(RESP_WAIT)
    assert bench.model.stats["blocked"] >= 40


@cocotb.test()
async def commit_by_token(dut):
    """A commit is written exactly in its token cycle, posted writes behind it go on landing."""
    bench = Bench(dut, 21)
    await bench.start()
    level, tile, word = 6, 3 % (1 << TILE_BITS), 9
    engine = bench.model.map[level][tile]
    first = bench.rng.getrandbits(256)
    second = bench.rng.getrandbits(256)
    await bench.write(level, tile, word, first, commit=True)
    await bench.write(level, tile, word, second, commit=True)
    read = bench.read_stim([(level, engine, make_ptr(tile, word))])
    for _ in range(10):
        await bench.cycle(read)
    await bench.cycle({"tok_node": 1 << level})
    for _ in range(5):
        await bench.cycle(read)
    await bench.cycle({"tok_node": 1 << level})
    await bench.cycle(read)
    await bench.idle(RESP_WAIT)
    assert decode_word(bench.model.code(level, tile, word))[0] == second
    assert bench.peek(level, tile, word) == encode_word(second)


@cocotb.test()
async def reassign_by_token(dut):
    """A reassign waits in its queue until the level's map token, then moves the tile."""
    bench = Bench(dut, 5)
    await bench.start()
    level, tile = 4, 6 % (1 << TILE_BITS)
    old_engine = bench.model.map[level][tile]
    new_engine = (old_engine + 2) % ENGINES
    ptr = make_ptr(tile, 2)

    def both():
        return bench.read_stim([(level, old_engine, ptr), (level, new_engine, ptr)])

    _, _, map_accept = await bench.cycle({"map_wr": (level, tile, new_engine), **both()})
    assert map_accept
    for _ in range(6):
        obs, _, _ = await bench.cycle(both())
    assert (obs["fault"] >> slot(level, new_engine)) & 1
    assert not (obs["fault"] >> slot(level, old_engine)) & 1
    await bench.cycle({"tok_map": 1 << level})
    for _ in range(6):
        obs, _, _ = await bench.cycle(both())
    assert (obs["fault"] >> slot(level, old_engine)) & 1
    assert not (obs["fault"] >> slot(level, new_engine)) & 1
    assert bench.model.map[level][tile] == new_engine
    # the reset map elsewhere is untouched, and the queue holds four reassigns
    for count in range(5):
        _, _, map_accept = await bench.cycle({"map_wr": (level, tile, count % ENGINES)})
        assert map_accept == (count < 4)
    for _ in range(4):
        await bench.cycle({"tok_map": 1 << level})
    await bench.idle(RESP_WAIT)


@cocotb.test()
async def ecc_errors(dut):
    """Single-bit errors are corrected and logged, double-bit errors flagged, one event per level."""
    bench = Bench(dut, 99)
    await bench.start()
    rng = bench.rng
    level = 3
    tiles = 1 << TILE_BITS
    words = {}
    for engine in range(ENGINES):
        tile = engine % tiles
        for word in range(8):
            data = rng.getrandbits(256)
            words[(tile, word)] = data
            await bench.write(level, tile, word, data)
    await bench.drain()

    # one flip per codeword position, data and check bits alike
    owner = {tile: bench.model.map[level][tile] for tile in range(tiles)}
    for bit in list(range(0, STORED_BITS, 7)) + [64, 71, 72 + 70, 3 * 72 + 71]:
        tile, word = (0, bit % 8)
        await bench.cycle({"inject": [(level, tile, word, 1 << bit)]})
        await bench.cycle(bench.read_stim([(level, owner[tile], make_ptr(tile, word))]))
        await bench.cycle({"inject": [(level, tile, word, 1 << bit)]})
    await bench.idle(RESP_WAIT)
    corrected = bench.model.stats["corrected"]
    assert corrected >= 40

    # double flips in one codeword, and two codewords with single flips (the lower one is logged)
    for k in range(4):
        mask = (1 << (72 * k + 5)) | (1 << (72 * k + 66))
        await bench.cycle({"inject": [(level, 0, 1, mask)]})
        obs, _, _ = await bench.cycle(bench.read_stim([(level, owner[0], make_ptr(0, 1))]))
        await bench.cycle({"inject": [(level, 0, 1, mask)]})
    mask = (1 << (72 * 1 + 9)) | (1 << (72 * 3 + 30))
    await bench.cycle({"inject": [(level, 0, 2, mask)]})
    await bench.cycle(bench.read_stim([(level, owner[0], make_ptr(0, 2))]))
    # two uncorrectable codewords beside a corrected one: the lowest uncorrectable one is logged
    mask = (1 << 3) | (1 << (72 * 1 + 2)) | (1 << (72 * 1 + 12)) | (1 << (72 * 2 + 40)) | (1 << (72 * 2 + 41))
    await bench.cycle({"inject": [(level, 0, 3, mask)]})
    await bench.cycle(bench.read_stim([(level, owner[0], make_ptr(0, 3))]))
    await bench.idle(EVENT_DELAY - 1)
    obs, _, _ = await bench.cycle()
    info = split_info((obs["err_info"] >> (ERR_INFO_BITS * level)) & ((1 << ERR_INFO_BITS) - 1))
    assert info["kind"] == ERRK_UNCORRECTABLE and info["codeword"] == 1, info
    await bench.idle(RESP_WAIT)
    assert bench.model.stats["ue"] == 5

    # several engines in one cycle: the lowest engine with an error is logged
    if tiles >= ENGINES:
        injects = [(level, 1, 4, 1 << 100), (level, 3, 4, (1 << 10) | (1 << 11))]
        await bench.cycle({"inject": injects})
        reads = [(level, owner[tile], make_ptr(tile, 4)) for tile in range(ENGINES)]
        await bench.cycle(bench.read_stim(reads))
        await bench.idle(EVENT_DELAY - 1)
        obs, _, _ = await bench.cycle()
        info = split_info((obs["err_info"] >> (ERR_INFO_BITS * level)) & ((1 << ERR_INFO_BITS) - 1))
        assert (obs["err_valid"] >> level) & 1
        assert info["kind"] == ERRK_CORRECTED and info["addr"] == make_ptr(1, 4), info
        # a fault on engine 0 beside an uncorrectable read on engine 3
        reads = [(level, 0, make_ptr(1, 4)), (level, owner[3], make_ptr(3, 4))]
        await bench.cycle(bench.read_stim(reads))
        await bench.idle(EVENT_DELAY - 1)
        obs, _, _ = await bench.cycle()
        info = split_info((obs["err_info"] >> (ERR_INFO_BITS * level)) & ((1 << ERR_INFO_BITS) - 1))
        assert info["kind"] == 3 and info["addr"] == make_ptr(1, 4), info
        await bench.cycle({"inject": injects})
    await bench.idle(RESP_WAIT)
    dut._log.info("stats %s", bench.model.stats)


@cocotb.test()
async def scrubber(dut):
    """The scrubber logs and repairs single-bit errors and logs uncorrectable words."""
    bench = Bench(dut, 31)
    await bench.start()
    rng = bench.rng
    bench.model.allow_scrub_events = True
    tiles = 1 << TILE_BITS
    singles = {}
    doubles = {}
    for level in (0, 5):
        for _ in range(6):
            key = (level, rng.randrange(tiles), rng.randrange(16, 1 << WORD_BITS))
            if key in singles or key in doubles:
                continue
            k = rng.randrange(4)
            singles[key] = 1 << (72 * k + rng.randrange(72))
        key = (level, rng.randrange(tiles), rng.randrange(16, 1 << WORD_BITS))
        if key not in singles:
            doubles[key] = (1 << 7) | (1 << 40)
    # neighbours, so that a result finds the write-back buffer full
    for word in range(100, 116):
        singles[(5, 1, word)] = 1 << (72 * (word % 4) + word % 72)
    await bench.cycle({"inject": [(*key, mask) for key, mask in {**singles, **doubles}.items()]})
    bench.scrub_interval = 1
    # light lookup traffic on the other levels while two passes run
    words_per_level = tiles << WORD_BITS
    traffic = Traffic(bench, p_req=0.3, p_token=0.0, p_write=0.0, p_map=0.0)
    scrub = dut.g_level[5].u_level.u_scrub
    bench.probe = lambda: (int(scrub.rewind.value), int(scrub.scan_addr.value))
    rewinds = 0
    last_scan = 0
    first_wrap = None
    for count in range(2 * words_per_level + 200):
        stim = traffic.next()
        stim["req_valid"] &= ~sum(1 << slot(level, engine) for level in (0, 5) for engine in range(ENGINES))
        # keep tile 1 of level 5 busy with clean words so that write-backs wait
        if rng.random() < 0.5:
            owner = bench.model.map[5][1]
            stim["req_valid"] |= 1 << slot(5, owner)
            stim["req_ptr"][slot(5, owner)] = make_ptr(1, rng.randrange(16))
        await bench.cycle(stim)
        rewinds += bench.probed[0]
        if first_wrap is None and last_scan >= words_per_level - 4 and bench.probed[1] < 4:
            first_wrap = count
        last_scan = bench.probed[1]
        # one pass repairs every word it passed, rewound reads included
        if first_wrap is not None and count == first_wrap + 12:
            for key, mask in singles.items():
                if key[0] == 5 and (key[1] << WORD_BITS) + key[2] < words_per_level - 16:
                    assert bench.peek(*key) == bench.model.code(*key) ^ mask, f"{key} not repaired in the first pass"
    bench.probe = None
    assert first_wrap is not None
    assert rewinds > 0, "no scrub result found its buffer full"
    bench.scrub_interval = 0
    await bench.idle(10)
    seen = {}
    for _, level, fields in bench.model.scrub_events:
        tile = fields["addr"] >> PTR_WORD_BITS
        word = fields["addr"] & ((1 << PTR_WORD_BITS) - 1)
        seen.setdefault((level, tile, word), []).append(fields)
    for key, mask in singles.items():
        events = seen.get(key, [])
        assert len(events) == 1 and events[0]["kind"] == ERRK_CORRECTED, (key, events)
        assert bench.peek(*key) == bench.model.code(*key) ^ mask, f"{key} not repaired"
    for key in doubles:
        events = seen.get(key, [])
        assert len(events) >= 2 and all(event["kind"] == ERRK_UNCORRECTABLE for event in events), (key, events)
        assert decode_word(bench.peek(*key))[2]
    assert set(seen) == set(singles) | set(doubles)
    for key, events in seen.items():
        _, _, _, syndrome, codeword = decode_word(bench.model.code(*key))
        assert all(event["syndrome"] == syndrome and event["codeword"] == codeword for event in events), (key, events)
    dut._log.info("scrub events %d", len(bench.model.scrub_events))


@cocotb.test()
async def scrub_writeback_dropped_after_write(dut):
    """A write that lands between a scrub read and its write-back wins over the write-back."""
    bench = Bench(dut, 41)
    await bench.start()
    bench.model.allow_scrub_events = True
    level, tile, word = 1, 1, 20
    scrub = dut.g_level[level].u_level.u_scrub
    target = (tile << WORD_BITS) | word
    await bench.cycle({"inject": [(level, tile, word, 1 << 33)]})
    bench.scrub_interval = 1
    new_data = bench.rng.getrandbits(256)
    bench.probe = lambda: int(scrub.issue_valid_s1.value) == 1 and int(scrub.addr_s1.value) == target
    issued = False
    for _ in range(3 * (1 << (TILE_BITS + WORD_BITS))):
        await bench.cycle()
        issued = bench.probed
        if issued:
            break
    bench.probe = None
    assert issued, "scrub never read the target word"
    await bench.write(level, tile, word, new_data)
    bench.scrub_interval = 0
    await bench.idle(20)
    assert bench.peek(level, tile, word) == encode_word(new_data)
    events = [fields for _, lvl, fields in bench.model.scrub_events if lvl == level]
    assert any(fields["addr"] == make_ptr(tile, word) for fields in events)


@cocotb.test()
async def reset_while_scrubbing(dut):
    """A reset that lands while a scrub read of a damaged word is in flight drops the read."""
    bench = Bench(dut, 47)
    await bench.start()
    bench.model.allow_scrub_events = True
    level, tile, word = 2, 1, 30
    scrub = dut.g_level[level].u_level.u_scrub
    target = (tile << WORD_BITS) | word

    # In simulation the scrub grant stays unknown while the posted queue head is an entry never
    # written, so every entry of the level's queue is written once first.
    for index in range(8):
        await bench.write(level, 0, 100 + index, bench.rng.getrandbits(256))
    await bench.drain()

    await bench.cycle({"inject": [(level, tile, word, 1 << 17)]})
    bench.scrub_interval = 1
    bench.probe = lambda: int(scrub.read_issue.value) == 1 and int(scrub.scan_addr.value) == target
    issued = False
    for _ in range(3 * (1 << (TILE_BITS + WORD_BITS))):
        await bench.cycle()
        issued = bench.probed
        if issued:
            break
    bench.probe = None
    assert issued, "scrub never read the target word"

    # the read was issued at the last edge, reset comes before the next one
    await FallingEdge(dut.clk)
    bench.scrub_interval = 0
    bench.drive({})
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    await bench.reset()

    # the stale read must raise no event during the sweep and write nothing back after it
    while not bench.model.init_done():
        await bench.cycle()
    await bench.idle(20)
    assert bench.model.stats["scrub_events"] == 0
    bench.compare_memory([(level, tile, word)])


@cocotb.test()
async def write_bursts(dut):
    """Idle tiles take a posted burst at one word per cycle; full queues hold the write back."""
    bench = Bench(dut, 57)
    await bench.start()
    rng = bench.rng
    tiles = 1 << TILE_BITS
    for index in range(64):
        _, accept, _ = await bench.cycle({"wr": (0, index % tiles, index // tiles, rng.getrandbits(256), False)})
        assert accept, f"burst word {index} refused"
    await bench.idle(4)

    # a tile read every cycle fills its level's posted queue
    level, tile = 3, 2 % tiles
    engine = bench.model.map[level][tile]
    refused = 0
    for index in range(12):
        stim = bench.read_stim([(level, engine, make_ptr(tile, 40 + index))])
        stim["wr"] = (level, tile, index, rng.getrandbits(256), False)
        _, accept, _ = await bench.cycle(stim)
        refused += not accept
    assert refused == 4 and len(bench.model.posted[level]) == 8
    await bench.drain()

    # the commit queue holds its depth and refuses the rest
    accepted = 0
    for index in range(COMMIT_DEPTH + 2):
        _, accept, _ = await bench.cycle({"wr": (7, 1, index, rng.getrandbits(256), True)})
        accepted += accept
    assert accepted == COMMIT_DEPTH
    await bench.drain()


@cocotb.test()
async def scrub_under_traffic(dut):
    """The scrubber shares tiles with lookups, posted writes and commits without a collision."""
    bench = Bench(dut, 73)
    await bench.start()
    rng = bench.rng
    bench.model.allow_scrub_events = True
    tiles = 1 << TILE_BITS
    hot = 16
    # cold words get single-bit errors that only the scrubber sees and repairs
    singles = {}
    for _ in range(40):
        key = (rng.randrange(LEVELS), rng.randrange(tiles), rng.randrange(hot, 1 << WORD_BITS))
        singles[key] = 1 << rng.randrange(STORED_BITS)
    await bench.cycle({"inject": [(*key, mask) for key, mask in singles.items()]})
    bench.scrub_interval = 1
    traffic = Traffic(bench, p_req=0.5, p_write=0.7, p_commit=0.2, p_map=0.0, hot_words=hot)
    traffic.word = lambda: rng.randrange(hot)
    await traffic.run(3 * (tiles << WORD_BITS) + 400)
    traffic.pending_write = None
    bench.scrub_interval = 0
    await bench.drain()
    bench.compare_memory(sorted(traffic.touched))
    repaired = sum(bench.peek(*key) == bench.model.code(*key) ^ mask for key, mask in singles.items())
    assert repaired == len(singles), f"{repaired} of {len(singles)} cold words repaired"
    corrected = [fields for _, _, fields in bench.model.scrub_events if fields["kind"] == ERRK_CORRECTED]
    assert len(corrected) >= len(singles)
    dut._log.info("stats %s", bench.model.stats)


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in mid-traffic empties the queues, restores the map and sweeps again."""
    bench = Bench(dut, 87)
    await bench.start()
    traffic = Traffic(bench, p_map=0.05, p_inject=0.02)
    await traffic.run(700)
    assert any(bench.model.posted[level] or bench.model.commit[level] for level in range(LEVELS)) or \
        bench.model.stats["landed"] > 0
    moved = [(level, tile) for level in range(LEVELS) for tile in range(bench.model.tiles)
             if bench.model.map[level][tile] != tile % ENGINES]
    assert moved, "no reassign took effect before the reset"

    # reset in the middle of a cycle, with traffic on the inputs
    await FallingEdge(dut.clk)
    bench.drive(traffic.next())
    dut.rst_n.value = 0
    await ReadOnly()
    assert int(dut.mem_init_done.value) == 0 and int(dut.mem_wr_ready.value) == 0
    await ClockCycles(dut.clk, 3)
    await ReadOnly()
    for name in ("mem_init_done", "mem_wr_ready", "mem_err_valid", "mem_posted_landed", "mem_resp_ue",
                 "mem_resp_fault", "mem_write_waiting", "mem_cnt_node_word"):
        assert int(getattr(dut, name).value) == 0, f"{name} not cleared in reset"
    await RisingEdge(dut.clk)
    await bench.reset()

    # first cycle after reset: a write waits for the sweep, a reassign is queued
    level, tile = moved[0]
    new_engine = (tile + 1) % ENGINES
    _, accept, map_accept = await bench.cycle({"wr": (level, tile, 1, 0xABC, False),
                                               "map_wr": (level, tile, new_engine)})
    assert not accept and map_accept
    while not bench.model.init_done():
        await bench.cycle()
    keys = [(lvl, t, word) for lvl in range(LEVELS) for t in range(bench.model.tiles)
            for word in range(1 << WORD_BITS)]
    bench.compare_memory(keys)
    reads = [(level, engine, make_ptr(tile, 1)) for engine in range(ENGINES)]
    await bench.cycle(bench.read_stim(reads))
    await bench.cycle({"tok_map": 1 << level})
    await bench.cycle(bench.read_stim(reads))
    await bench.idle(RESP_WAIT)
    assert bench.model.map[level][tile] == new_engine


def level_stage(level):
    """Stage of the block's pipeline at which lookups read a memory level."""
    return 8 + 5 * level


def full_load_stim(bench, gaps, words):
    """Every engine reads every cycle, and the tile that each scrubber asks for is always among the
    tiles read, except in the intake's gaps."""
    model = bench.model
    number = model.cycle
    stim = {"req_valid": 0, "req_ptr": {}}
    for level in range(LEVELS):
        if gaps.gap(number, level_stage(level)):
            continue
        wanted = value_of(bench.scrub_handles[level][1])
        for engine in range(ENGINES):
            owned = owned_tiles(model, level, engine)
            if not owned:
                continue
            tile = wanted if wanted in owned else bench.rng.choice(owned)
            index = slot(level, engine)
            stim["req_valid"] |= 1 << index
            stim["req_ptr"][index] = make_ptr(tile, bench.rng.choice(words))
    return stim


def scrub_probe(dut):
    levels = []
    for unit in level_units(dut):
        levels.append((value_of(unit.scrub_req_valid), value_of(unit.scrub_grant), value_of(unit.scrub_req_write),
                       (value_of(unit.scrub_req_tile) << WORD_BITS) | value_of(unit.scrub_req_word)))
    return levels, value_of(dut.mem_scrub_pass)


@cocotb.test()
async def scrub_at_full_load(dut):
    """At 100% read load every level's scrubber gets its slots from the forced bubbles alone: each
    access within BUBBLE + 1 + s cycles of its request, each pass within the specified bound, planted
    single-bit errors repaired, and one pass reported per pass."""
    bench = Bench(dut, 211)
    await bench.start()
    rng = bench.rng
    bench.model.allow_scrub_events = True
    bubble = 3
    interval = 2
    passes = 2
    word_count = (1 << TILE_BITS) << WORD_BITS
    hot = list(range(16))

    # one planted error at a random cold word and one at the last word of every level
    planted = {}
    for level in range(LEVELS):
        tile = rng.randrange(1 << TILE_BITS)
        word = rng.randrange(len(hot), 1 << WORD_BITS)
        for key in ((level, tile, word), (level, (1 << TILE_BITS) - 1, (1 << WORD_BITS) - 1)):
            planted[key] = 1 << (72 * rng.randrange(4) + rng.randrange(72))
    await bench.cycle({"inject": [(*key, mask) for key, mask in planted.items()]})

    gaps = IntakeGaps(bubble)
    bench.scrub_interval = interval
    bench.probe = lambda: scrub_probe(dut)
    period = [interval + bubble + level_stage(level) + 4 for level in range(LEVELS)]
    per_pass = [period[level] * (word_count + 4 * 2) for level in range(LEVELS)]
    pending = [None] * LEVELS
    read_at = {}
    repaired_at = {}
    pass_starts = [[] for _ in range(LEVELS)]
    last_read = [None] * LEVELS
    pulses = [0] * LEVELS
    refused = 0
    longest = [0] * LEVELS
    limit = passes * max(per_pass) + 200
    for _ in range(limit):
        number = bench.model.cycle
        obs, _, _ = await bench.cycle(lambda: full_load_stim(bench, gaps, hot))
        gaps.decide(number, obs["write_waiting"])
        levels, pass_bits = bench.probed
        for level, (request, grant, write, address) in enumerate(levels):
            stage = level_stage(level)
            if request and pending[level] is None:
                pending[level] = number
            if not request:
                pending[level] = None
            if request and not grant:
                refused += 1
            if grant:
                wait = number - pending[level]
                longest[level] = max(longest[level], wait)
                assert wait <= bubble + 1 + stage, \
                    f"level {level}: scrub access waited {wait} cycles, bound {bubble + 1 + stage}"
                pending[level] = None
                key = (level, address >> WORD_BITS, address & ((1 << WORD_BITS) - 1))
                if write:
                    assert key in planted and key in read_at, f"write-back of {key}, which holds no error"
                    delay = number - read_at[key]
                    assert delay <= bubble + stage + 5, f"{key}: write-back {delay} cycles after its read"
                    repaired_at.setdefault(key, number)
                else:
                    if key in planted and key not in repaired_at:
                        read_at[key] = number
                    # a repeated read of word 0 belongs to the pass already started
                    starts = pass_starts[level]
                    if address == 0 and (not starts or (last_read[level] or -1) > starts[-1]):
                        starts.append(number)
                    if address == word_count - 1:
                        last_read[level] = number
            if (pass_bits >> level) & 1:
                pulses[level] += 1
                assert last_read[level] == number - 4, f"level {level}: pass reported without its last read"
                duration = number - pass_starts[level].pop(0)
                assert duration <= per_pass[level], \
                    f"level {level}: pass took {duration} cycles, bound {per_pass[level]}"
        if min(pulses) >= passes:
            break
    bench.probe = None
    assert min(pulses) >= passes, f"passes reported per level {pulses} after {limit} cycles"
    assert refused > 0, "no scrub access ever found its tile busy"
    bench.scrub_interval = 0
    await bench.idle(RESP_WAIT)
    for key, mask in planted.items():
        assert key in repaired_at, f"{key} never written back"
        assert bench.peek(*key) == bench.model.code(*key) ^ mask, f"{key} not repaired"
    corrected = {(level, fields["addr"] >> PTR_WORD_BITS, fields["addr"] & ((1 << PTR_WORD_BITS) - 1))
                 for _, level, fields in bench.model.scrub_events if fields["kind"] == ERRK_CORRECTED}
    assert corrected == set(planted), corrected ^ set(planted)
    dut._log.info("bubbles %d, longest waits %s, passes %s", len(gaps.decided), longest, pulses)


@cocotb.test()
async def commit_posted_and_scrub_meet(dut):
    """A commit, the posted-queue head and a scrub read of a damaged word meet on one tile in one cycle:
    the commit writes and the others skip the tile. A commit that rewrites the scrubbed word after the
    scrub read, at each step of the read pipeline and while the write-back waits, makes the scrubber
    drop its write-back; a commit to another word of the tile only delays it."""
    bench = Bench(dut, 223)
    await bench.start()
    rng = bench.rng
    bench.model.allow_scrub_events = True
    bench.scrub_lenient = True
    level, tile = 2, 1
    owner = bench.model.map[level][tile]
    unit = dut.g_level[level].u_level
    scrub = unit.u_scrub
    block = bench.read_stim([(level, owner, make_ptr(tile, 3))])

    def address(word):
        return (tile << WORD_BITS) | word

    def probe():
        return {
            "commit": int(unit.commit_write.value),
            "posted": int(unit.posted_land.value),
            "grant": int(unit.scrub_grant.value),
            "write": int(unit.scrub_req_write.value),
            "scrub_address": (int(unit.scrub_req_tile.value) << WORD_BITS) | int(unit.scrub_req_word.value),
            "scan": int(scrub.scan_addr.value),
            "tile_commit": int(unit.tile_commit.value),
            "tile_posted": int(unit.tile_posted.value),
            "tile_scrub": int(unit.tile_scrub.value),
        }

    bench.probe = probe
    masks = {word: 1 << (72 * (word % 4) + rng.randrange(72)) for word in (0, 16, 17, 18, 20, 24)}
    await bench.cycle({"inject": [(level, tile, word, mask) for word, mask in masks.items()]})

    # tile 1 is read every cycle while the commit and the posted write queue up behind it
    commit_data = rng.getrandbits(256)
    posted_data = rng.getrandbits(256)
    await bench.write(level, tile, 9, commit_data, commit=True, extra=block)
    await bench.write(level, tile, 5, posted_data, extra=block)
    bench.scrub_interval = 1
    for _ in range(3 * (1 << WORD_BITS)):
        await bench.cycle(block)
        if bench.probed["scan"] == address(0):
            break
    await bench.idle_with(block, 4)
    seen = bench.probed
    assert seen["scan"] == address(0) and not seen["grant"] and bench.model.posted[level], seen

    # the token's cycle: only the commit uses the tile
    await bench.cycle({"tok_node": 1 << level})
    seen = bench.probed
    assert seen["commit"] and seen["tile_commit"] == 1 << tile, seen
    assert not seen["posted"] and not seen["grant"] and not seen["tile_posted"] and not seen["tile_scrub"], seen
    # next the posted head, then the scrub read, then its write-back
    await bench.cycle()
    seen = bench.probed
    assert seen["posted"] and seen["tile_posted"] == 1 << tile and not seen["grant"], seen
    await bench.cycle()
    seen = bench.probed
    assert seen["grant"] and not seen["write"] and seen["scrub_address"] == address(0), seen
    written_back = False
    for _ in range(8):
        await bench.cycle()
        seen = bench.probed
        written_back |= bool(seen["grant"] and seen["write"] and seen["scrub_address"] == address(0))
    assert written_back, "the damaged word was not written back"
    assert bench.peek(level, tile, 0) == bench.model.code(level, tile, 0) ^ masks[0], "word 0 not repaired"
    bench.compare_memory([(level, tile, 9), (level, tile, 5)])

    async def scrub_read_of(word):
        """Open the tile one word at a time until the scrubber has read the given word."""
        bench.scrub_interval = 1
        state = {"opened": True}

        def stim():
            state["opened"] = int(scrub.scan_addr.value) < address(word)
            return None if state["opened"] else block

        for _ in range(4 << WORD_BITS):
            await bench.cycle(stim)
            if not state["opened"]:
                break
        await bench.cycle()
        seen = bench.probed
        assert seen["grant"] and not seen["write"] and seen["scrub_address"] == address(word), (word, seen)
        # no further reads, so that the open cycles below serve only the write-back
        bench.scrub_interval = 0

    # commits to the scrubbed word 1, 2, 3 and 5 cycles after its read
    for word, delay in ((16, 1), (17, 2), (18, 3), (20, 5)):
        data = rng.getrandbits(256)
        await bench.write(level, tile, word, data, commit=True, extra=block)
        await scrub_read_of(word)
        stale_writes = 0
        for step in range(1, 12):
            if step == delay:
                await bench.cycle({"tok_node": 1 << level})
                assert bench.probed["commit"], bench.probed
            else:
                await bench.cycle(block if step < delay else None)
            seen = bench.probed
            stale_writes += bool(seen["grant"] and seen["write"] and seen["scrub_address"] == address(word))
        assert stale_writes == 0, f"word {word}: write-back landed after a commit {delay} cycles behind its read"
        assert bench.peek(level, tile, word) == encode_word(data), f"word {word} lost its commit"

    # a commit to another word of the tile while the write-back waits: the commit first, then the repair
    other = rng.getrandbits(256)
    await bench.write(level, tile, 30, other, commit=True, extra=block)
    await scrub_read_of(24)
    for _ in range(5):
        await bench.cycle(block)
    assert int(scrub.wb_valid.value) == 1 and int(scrub.wb_dirty.value) == 0
    await bench.cycle({"tok_node": 1 << level})
    assert bench.probed["commit"] and not bench.probed["grant"], bench.probed
    await bench.cycle()
    assert bench.probed["grant"] and bench.probed["write"] and bench.probed["scrub_address"] == address(24)
    bench.probe = None
    bench.scrub_interval = 0
    await bench.idle(RESP_WAIT)
    assert bench.peek(level, tile, 24) == bench.model.code(level, tile, 24) ^ masks[24], "word 24 not repaired"
    bench.compare_memory([(level, tile, 30), (level, tile, 9), (level, tile, 5)])


@cocotb.test()
async def posted_stream_beside_scrub_at_full_load(dut):
    """At 100% read load a posted write is offered to one tile of one level in every cycle, so that the
    posted head waits for that tile without a break. The level's scrubber still crosses the tile: once the
    head has taken four free cycles from a scrub access, the access goes first, so each access is made
    within 5 x (BUBBLE + 1) + s cycles and each write-back within 5 x (BUBBLE + 1) + s + 4 cycles of its
    read. The other levels keep the bounds without updates, the posted writes land in order and the planted
    single-bit errors of the tile are repaired."""
    bench = Bench(dut, 239)
    await bench.start()
    rng = bench.rng
    bench.model.allow_scrub_events = True
    bubble = 3
    interval = 1
    level, tile = 3, 0
    hot = list(range(16))
    stream_words = list(range(64, 96))
    tile_words = 1 << WORD_BITS

    planted = {}
    for word in (20, tile_words - 1):
        planted[(level, tile, word)] = 1 << (72 * rng.randrange(4) + rng.randrange(72))
    await bench.cycle({"inject": [(*key, mask) for key, mask in planted.items()]})

    gaps = IntakeGaps(bubble)
    bench.scrub_interval = interval
    bench.probe = lambda: scrub_probe(dut)
    pending = [None] * LEVELS
    read_at = {}
    repaired = set()
    longest = [0] * LEVELS
    accesses_in_tile = 0
    start = bench.model.cycle
    pending_write = None
    written = {}
    limit = 6 * (bubble + 1) * (tile_words + 4 * len(planted)) + 400
    crossed = False
    for _ in range(limit):
        number = bench.model.cycle
        if pending_write is None:
            word = rng.choice(stream_words)
            pending_write = (level, tile, word, rng.getrandbits(256), False)

        def stim():
            stim = full_load_stim(bench, gaps, hot)
            stim["wr"] = pending_write
            return stim

        obs, accept, _ = await bench.cycle(stim)
        if accept:
            written[pending_write[2]] = pending_write[3]
            pending_write = None
        gaps.decide(number, obs["write_waiting"])
        levels, _ = bench.probed
        for index, (request, grant, write, address) in enumerate(levels):
            stage = level_stage(index)
            bound = (5 * (bubble + 1) if index == level else bubble + 1) + stage
            if request and pending[index] is None:
                pending[index] = number
            if not request:
                pending[index] = None
            if not grant:
                assert pending[index] is None or number - pending[index] < bound, \
                    f"level {index}: scrub access still waiting after {number - pending[index]} cycles, bound {bound}"
                continue
            wait = number - pending[index]
            longest[index] = max(longest[index], wait)
            assert wait <= bound, f"level {index}: scrub access waited {wait} cycles, bound {bound}"
            pending[index] = None
            if index != level:
                continue
            key = (index, address >> WORD_BITS, address & (tile_words - 1))
            accesses_in_tile += key[1] == tile
            if write:
                assert key in planted and key in read_at, f"write-back of {key}, which holds no error"
                delay = number - read_at[key]
                assert delay <= bound + 4, f"{key}: write-back {delay} cycles after its read, bound {bound + 4}"
                repaired.add(key)
            elif key in planted and key not in repaired:
                read_at[key] = number
            if not write and address == tile_words + 8:
                crossed = True
        assert bench.model.posted[level] or number < start + 20, f"cycle {number}: the posted queue ran dry"
        if crossed:
            break
    bench.probe = None
    assert crossed, f"level {level}: the scrubber did not cross tile {tile} in {limit} cycles"
    stats = bench.model.stats
    ahead, passed = stats["scrub_first"], stats["scrub_passed"]
    assert ahead > 0 and passed >= 4 * ahead, \
        f"{ahead} scrub accesses went ahead of the posted head, which took {passed} cycles from waiting ones"
    bench.scrub_interval = 0
    await bench.drain()
    for key, mask in planted.items():
        assert key in repaired, f"{key} never written back"
        assert bench.peek(*key) == bench.model.code(*key) ^ mask, f"{key} not repaired"
    bench.compare_memory([(level, tile, word) for word in stream_words])
    for word, data in written.items():
        assert decode_word(bench.peek(level, tile, word))[0] == data, f"word {word} does not hold its last write"
    dut._log.info("longest waits %s, %d scrub accesses in tile %d, %d of them ahead of the posted head, which "
                  "took %d cycles from waiting ones; stats %s", longest, accesses_in_tile, tile, ahead, passed, stats)


@cocotb.test()
async def posted_head_after_scrub_turned_off(dut):
    """At 100% read load a posted write is offered to one tile in every cycle, and SCRUB is written to 0 while an
    aged scrub access waits for that tile with the posted head on it. The read is no longer due, so the head
    lands in the tile's next free cycle and the writes behind it follow within a bound."""
    bench = Bench(dut, 241)
    await bench.start()
    rng = bench.rng
    bubble = 3
    level, tile = 3, 0
    hot = list(range(16))
    stream_words = list(range(64, 96))
    unit = level_units(dut)[level]
    gaps = IntakeGaps(bubble)
    bench.scrub_interval = 1
    bench.probe = lambda: (value_of(unit.scrub_req_valid), value_of(unit.scrub_grant), value_of(unit.scrub_req_write),
                           value_of(unit.scrub_req_tile), value_of(unit.u_sched.scrub_aged))
    state = {"write": None, "feed": True}
    written = {}

    async def one_cycle():
        number = bench.model.cycle
        if state["write"] is None and state["feed"]:
            state["write"] = (level, tile, rng.choice(stream_words), rng.getrandbits(256), False)

        def stim():
            stim = full_load_stim(bench, gaps, hot)
            if state["write"] is not None:
                stim["wr"] = state["write"]
            return stim

        obs, accept, _ = await bench.cycle(stim)
        if accept:
            written[state["write"][2]] = state["write"][3]
            state["write"] = None
        gaps.decide(number, obs["write_waiting"])

    found = False
    for _ in range(4000):
        await one_cycle()
        request, grant, write, scrub_tile, aged = bench.probed
        head = bench.model.posted[level]
        if request and aged and not grant and not write and scrub_tile == tile and head and head[0][0] == tile:
            found = True
            break
    assert found, "no aged scrub read waited for the tile of the posted head"
    bench.scrub_interval = 0
    state["feed"] = False
    limit = 16 * (POSTED_DEPTH + 2) * (bubble + 1)
    for _ in range(limit):
        if not bench.model.posted[level] and state["write"] is None:
            break
        await one_cycle()
    assert not bench.model.posted[level] and state["write"] is None, \
        f"posted head stalled after scrubbing was turned off: {len(bench.model.posted[level])} writes queued " \
        f"after {limit} cycles"
    bench.probe = None
    await bench.drain()
    for word, data in written.items():
        assert decode_word(bench.peek(level, tile, word))[0] == data, f"word {word} does not hold its last write"
