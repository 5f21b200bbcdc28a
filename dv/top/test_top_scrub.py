"""Scrubbers at full load (a key in every cycle, the result sink always ready and no updates), and beside a steady
stream of posted writes at 75% load."""

import cocotb

from model.omodel import commands as cmd
from model.omodel import image

from tb import defs
from tb.backdoor import Backdoor, syndrome_of_bit
from tb.bench import read
from tb.env import LOOKUP_EN, RING_EN, Top
from tb.tables import IPV4, Fib, KeyStream, Route, generate_table, keys_in

SCRUB = 1
POLL = 128
STAGE_DISPLACEMENT = 2
STAGE_RECORDS = 5
STAGE_VRF_DEFAULTS = 5
RAM_RECORDS = 8
RAM_DISPLACEMENT = 9
RAM_VRF_DEFAULTS = 10


def level_stage(level):
    return 8 + 5 * level


def step(stage, bubble):
    """Bound on the cycles per word of a pass at full load."""
    return SCRUB + bubble + stage + 4


def correction_deadline(address, stage, bubble):
    """Cycles from the write that starts scrubbing to the write-back of the only correctable word of a RAM, at the
    given scrub address, for a scrubber that starts from address 0: the first access, one step per word before
    it, the allowance for a correctable word met in the pass, and the write-back."""
    return (bubble + 1 + stage) + address * step(stage, bubble) + 4 * step(stage, bubble) + (bubble + stage + 5)


def pass_bounds(geometry, bubble):
    """Bound on one pass of each of the 11 scrubbers, each RAM holding at most one correctable word."""
    bounds = [(1 << (geometry.tile_bits + geometry.word_bits)) + 4 for _ in range(8)]
    bounds = [(words, level_stage(level)) for level, words in enumerate(bounds)]
    bounds += [(geometry.records + 4, STAGE_RECORDS), ((2 << geometry.bucket_bits) + 4, STAGE_DISPLACEMENT),
               (8192 + 4, STAGE_VRF_DEFAULTS)]
    return [(bubble + 1 + stage) + words * step(stage, bubble) for words, stage in bounds]


def bin_keys(fib, item, rng, count):
    width = 32 if item.family == 0 else 128
    host = width - fib.shape.width[item.family]
    return [(item.vrf, item.family, (item.bits << host) | rng.getrandbits(host)) for _ in range(count)]


def routes_of_bin(fib, item):
    width = fib.shape.width[item.family]
    return [route for route in fib.routes.values()
            if route.vrf == item.vrf and route.family == item.family and route.length >= width
            and route.key_value() >> (128 - width) == item.bits]


async def scrub_case(dut, name, seed_offset, bubble_limit):
    top = Top(dut, name, seed_offset)
    bench = top.bench
    rng = top.rng
    csr = top.csr
    await top.start()
    routes = generate_table(ipv6=1500, ipv4=600, vrfs=2, seed=top.seed)
    routes = [item for item in routes if item.ident != (0, IPV4, 0, 0)] + [Route(0, IPV4, 0, 0, 0x5C0DE)]
    fib = Fib(routes, top.geometry, seed=top.seed)
    await top.configure(shape=(fib.shape.width[0], fib.shape.width[1]))
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    await top.load(fib, routes)
    backdoor = Backdoor(dut, top.log)
    bench.check(len(backdoor.displacement_banks) == 2 and backdoor.vrf_default_rams,
                f"found {len(backdoor.displacement_banks)} displacement banks and {len(backdoor.vrf_default_rams)} "
                "VRF-default RAMs")

    # targets low in their RAMs, so that the scrubbers reach them early in their first pass
    rooted = [item for item in fib.bins.values() if routes_of_bin(fib, item)
              and any(root is not None and root[2] == 1 for root in item.roots)]
    record_bin = min(rooted, key=lambda item: item.slot)
    bucket_bin = min((item for item in rooted if item is not record_bin),
                     key=lambda item: fib.directory.bucket_of(item.key))
    word_roots = [(root[4], item, root) for item in rooted
                  if item not in (record_bin, bucket_bin) for root in item.roots if root is not None and root[2] == 1]
    _, word_bin, root = min(word_roots, key=lambda entry: entry[0])
    level = root[1]
    tile, word = image.pointer_fields(root[4])
    word_data = fib.words[(level, root[4])]

    record_data = fib.record_image(record_bin)
    bucket = fib.directory.bucket_of(bucket_bin.key)
    d0, d1 = fib.directory.displacement[bucket]
    displacement_data = image.displacement_entry(d0, d1)
    flips = -(-len(fib.displacements()) // cmd.FLIP_ENTRIES_MAX)
    active = flips % 2
    where = backdoor.find_codeword(backdoor.displacement_banks, displacement_data)
    bench.check(sorted(bank for bank, _ in where) == [0, 1],
                f"the displacement of bucket {bucket} is stored at {where}, expected once in each bank")
    displacement_address = next(address for bank, address in where if bank == active)

    defaults = fib.vrf_default_entries()
    bench.check(defaults, "the table has no VRF default")
    default_index = min(defaults)
    default_data = defaults[default_index]
    default_vrf, default_family = default_index % 4096, default_index // 4096
    where = backdoor.find_codeword(backdoor.vrf_default_rams, default_data)
    bench.check(len(where) == 1, f"VRF default {default_index} is stored at {where}")
    default_ram, default_address = where[0]

    # keys of the damaged record, bucket and VRF among keys of the whole table; none read the damaged tile word,
    # because a lookup's error report at a level holds back the level's scrubber and voids its bound
    focus = []
    for item in (record_bin, bucket_bin):
        for route in routes_of_bin(fib, item):
            focus += keys_in(route, rng, 8)
        focus += bin_keys(fib, item, rng, 8)
    width = 32 if default_family == 0 else 128
    focus += [(default_vrf, default_family, rng.getrandbits(width)) for _ in range(40)]
    spared = {route.ident for route in routes_of_bin(fib, word_bin)}
    stream = KeyStream(rng, [route for route in routes if route.ident not in spared], focus_share=0.3)
    stream.focus = focus
    top.keys.rate = 1.0
    top.keys.source = stream.lookup
    await bench.cycles(300)

    # errors are planted while SCRUB is 0, so that each scrubber meets its word in its first pass
    await csr.write(defs.OM_REG_BUBBLE, bubble_limit)
    bubble = await csr.read(defs.OM_REG_BUBBLE)
    bench.check(bubble == bubble_limit, f"BUBBLE reads {bubble} after a write of {bubble_limit}")
    passes_before = await top.counter(defs.OM_CNT_SCRUB_PASSES)
    await bench.writable()
    backdoor.flip_word(level, tile, word, word_data, [(1, 33)])
    bank, record_address = backdoor.flip_record(record_data, [(2, 9)])
    backdoor.flip_codeword(backdoor.displacement_banks[active], displacement_address, displacement_data, [3])
    backdoor.flip_codeword(backdoor.vrf_default_rams[default_ram], default_address, default_data, [5])
    await bench.cycles(1)
    pointer = root[4]
    tile_words = 1 << top.geometry.word_bits
    targets = [
        (f"tile word (level {level}, tile {tile}, word {word})", level, pointer,
         correction_deadline(tile * tile_words + word, level_stage(level), bubble),
         lambda: backdoor.word_intact(level, tile, word, word_data)),
        (f"bin record (slot {record_bin.slot:#x})", RAM_RECORDS, record_bin.slot,
         correction_deadline(record_bin.slot, STAGE_RECORDS, bubble),
         lambda: backdoor.record_intact(bank, record_address, record_data)),
        (f"displacement of bucket {bucket} in active bank {active}", RAM_DISPLACEMENT,
         (active << top.geometry.bucket_bits) + bucket,
         correction_deadline((active << top.geometry.bucket_bits) + bucket, STAGE_DISPLACEMENT, bubble),
         lambda: backdoor.codeword_intact(backdoor.displacement_banks[active], displacement_address,
                                          displacement_data)),
        (f"VRF default {default_index}", RAM_VRF_DEFAULTS, default_index,
         correction_deadline(default_index, STAGE_VRF_DEFAULTS, bubble),
         lambda: backdoor.codeword_intact(backdoor.vrf_default_rams[default_ram], default_address, default_data)),
    ]
    bench.check(not any(target[4]() for target in targets), "a planted error did not land")
    await csr.write(defs.OM_REG_SCRUB, SCRUB)
    enabled = bench.edge

    # full load until every word is clean and a pass has been counted, or the bounds run out
    bounds = pass_bounds(top.geometry, bubble)
    limit = max([target[3] for target in targets] + [min(bounds)]) + POLL
    fixed = {}
    late = set()
    passes = passes_before
    top.keys.runs = []
    while bench.edge - enabled <= limit:
        await bench.cycles(POLL)
        elapsed = bench.edge - enabled
        for name, _, _, deadline, intact in targets:
            if name in fixed:
                continue
            if intact():
                fixed[name] = elapsed
            elif elapsed > deadline and name not in late:
                late.add(name)
                bench.error(f"{name}: still damaged in memory {elapsed} cycles after SCRUB was set to {SCRUB}, "
                            f"the bound at BUBBLE {bubble} is {deadline} cycles")
        if len(fixed) == len(targets) or elapsed % (64 * POLL) < POLL:
            passes = await top.counter(defs.OM_CNT_SCRUB_PASSES)
            if len(fixed) == len(targets) and passes > passes_before:
                break
            top.log.info(f"{elapsed} cycles after SCRUB was set: {passes - passes_before} scrub passes, still "
                         f"damaged: {[target[0] for target in targets if target[0] not in fixed]}")
    elapsed = bench.edge - enabled
    passes = await top.counter(defs.OM_CNT_SCRUB_PASSES)
    await top.quiesce()

    for name, *_ in targets:
        if name not in fixed and name not in late:
            bench.error(f"{name}: still damaged in memory {elapsed} cycles after SCRUB was set")
    owed = sum(elapsed // bound for bound in bounds)
    bench.check(passes > passes_before and passes - passes_before >= owed,
                f"scrub-pass counter moved from {passes_before} to {passes} in {elapsed} cycles, the pass bounds "
                f"{sorted(set(bounds))} promise at least {max(owed, 1)}")
    # keys without uRPF see the bubble after BUBBLE - 1 of them while something waits
    runs = top.keys.runs[1:-1]
    bench.check(not runs or min(runs) >= max(bubble - 1, 1),
                f"runs of admitted keys as short as {min(runs)} cycles, BUBBLE is {bubble}")

    # every planted error is in the log, the tile word's from the scrubber, and no lookup reported at its level
    log = await top.error_log()
    for name, ram, address, _, _ in targets:
        found = [entry for entry in log if entry[:3] == (ram, address, 0)]
        bench.check(found, f"{name}: no corrected-error entry for RAM {ram} address {address:#x} in {log}")
        if ram == level:
            bench.check(any(entry[3] for entry in found), f"{name}: not logged with the scrub source")
    bench.check(not any(entry[0] == level and not entry[3] for entry in log),
                f"a lookup reported an error at level {level}, which the bound of its scrubber excludes: {log}")
    bench.notes.append(f"BUBBLE {bubble}: corrected after {fixed} cycles, bounds "
                       f"{ {target[0]: target[3] for target in targets} }; scrub passes {passes_before} -> "
                       f"{passes} in {elapsed} cycles; {top.keys.ready_low_with_valid} intake stall cycles")
    await top.report_errors()
    top.finish()


@cocotb.test()
async def scrub_at_full_load(dut):
    """Single-bit errors planted in a tile word, an active displacement entry, a bin record and a VRF default are
    written back corrected within the specified bounds while a key is offered in every cycle and the sink is always
    ready, with BUBBLE at 3; counter 12 advances and every result matches the brute force."""
    await scrub_case(dut, "scrub_at_full_load", 61, 3)


@cocotb.test()
async def scrub_at_default_bubble(dut):
    """The same at the BUBBLE of 63 that reset leaves, in which the directory and VRF-default RAMs are free in one
    cycle of 64. The planted words sit early in their RAMs, so that the run stays short."""
    await scrub_case(dut, "scrub_at_default_bubble", 62, 63)


# with posted writes waiting, an aged scrub access waits for at most SCRUB_AGE + 1 free cycles of its tile
SCRUB_AGE = 4
LOAD = 0.75
STREAM_WORDS = 64
FLIPPED_BIT = 33


def stream_step(stage, bubble):
    """Bound on the cycles per word of a pass while posted writes wait for the scrubber's tile."""
    return SCRUB + (SCRUB_AGE + 1) * (bubble + 1) + stage + 3


class StreamWatch:
    """Each cycle: pass pulses of the 23 scrubbers, reads of the streamed tile, and scrub accesses of its level
    that went ahead of the posted head."""

    def __init__(self, dut, level, tile):
        self.level = level
        self.tile = tile
        self.mem_pass = dut.u_mem.mem_scrub_pass
        self.dir_pass = dut.u_dir.dir_scrub_pass
        self.spt_pass = dut.u_spt.spt_scrub_pass
        self.ecmp_pass = dut.u_ecmp.ecmp_scrub_pass
        self.acl_pass = dut.u_acl.acl_scrub_pass
        unit = dut.u_mem.g_level[level].u_level
        self.tile_read = unit.tile_read
        self.grant = unit.scrub_grant
        self.scrub_tile = unit.scrub_req_tile
        self.head_valid = unit.posted_head_valid
        self.head_tile = unit.posted_tile
        self.pulses = 0
        self.level_passes = []
        self.cycles = 0
        self.reads = 0
        self.ahead = 0
        self.counting = False

    def drive(self):
        pass

    def sample(self, edge):
        mem = read(self.mem_pass)
        self.pulses += (bin(mem).count("1") + bin(read(self.dir_pass)).count("1") + read(self.spt_pass)
                        + bin(read(self.ecmp_pass)).count("1") + bin(read(self.acl_pass)).count("1"))
        if mem >> self.level & 1:
            self.level_passes.append(edge)
        if not self.counting:
            return
        self.cycles += 1
        self.reads += read(self.tile_read) >> self.tile & 1
        if read(self.grant) and read(self.head_valid) and read(self.head_tile) == read(self.scrub_tile):
            self.ahead += 1


async def posted_stream(top, level, tile, words, state):
    """Posted writes of the given free words of one tile, over and over, until state["stop"]; then a fence,
    whose completion shows that every write has landed."""
    rng = top.rng
    ring = top.ring
    while not state["stop"]:
        data = {(level, tile, word): rng.getrandbits(256) for word in words}
        commands = [cmd.node_write(targets, version=top.versions.latest, note="stream")
                    for targets in cmd.node_targets(data, beats_max=64)]
        await ring.post(commands)
        state["last"].update(data)
        state["offered"] += len(data)
    entries = await ring.post([cmd.fence(rng.getrandbits(64), version=top.versions.latest)])
    await ring.wait_done(entries[-1])
    state["done"] = top.bench.edge


@cocotb.test()
async def scrub_beside_posted_stream(dut):
    """At 75% offered load a steady stream of posted writes goes to one tile that lookups read often, so that
    its posted head waits for the tile without a break. The level's scrubber still completes its pass within
    the bound with updates waiting and corrects a single-bit error planted in a free word of that tile
    (counters 12 and 10, the error log), while the node-word rate stays at one or more every 4 cycles with no
    intake stall."""
    top = Top(dut, "scrub_beside_posted_stream", 63)
    bench = top.bench
    rng = top.rng
    csr = top.csr
    await top.start()
    routes = generate_table(ipv6=1500, ipv4=600, vrfs=2, seed=top.seed)
    fib = Fib(routes, top.geometry, seed=top.seed)
    await top.configure(shape=(fib.shape.width[0], fib.shape.width[1]))
    await top.set_ctrl(LOOKUP_EN | RING_EN)
    await top.load(fib, routes)
    backdoor = Backdoor(dut, top.log)
    bubble = await csr.read(defs.OM_REG_BUBBLE)
    top.host.read_latency = (20, 120)
    top.host.arready_chance = 1.0
    top.host.rvalid_chance = 1.0

    # the tile that holds the most roots, read by the keys of their bins, and its free words
    tile_words = 1 << top.geometry.word_bits
    rooted = {}
    for item in fib.bins.values():
        for root in item.roots:
            if root is not None and root[2] == 1:
                tile, _ = image.pointer_fields(root[4])
                rooted.setdefault((root[1], tile), []).append(item)
    used = fib.memory.used
    places = [place for place in rooted if used[place[0]][place[1]].count(0) > STREAM_WORDS]
    if not places:
        bench.fail(f"no tile holds a root and more than {STREAM_WORDS} free words")
    level, tile = max(places, key=lambda place: len(rooted[place]))
    free = [word for word in range(tile_words) if not used[level][tile][word]]
    planted = free[len(free) // 2]
    words = [word for word in free if word != planted][:STREAM_WORDS]
    stage = level_stage(level)

    # the layout of stored codewords, learnt from a word of the table
    (known_level, target), known_data = next(iter(fib.words.items()))
    known_tile, known_word = image.pointer_fields(target)
    bench.check(backdoor.learn_word(known_level, known_tile, known_word, known_data),
                f"level {known_level} tile {known_tile} word {known_word} does not hold its table data")

    focus = []
    for item in rooted[(level, tile)]:
        for route in routes_of_bin(fib, item):
            focus += keys_in(route, rng, 4)
        focus += bin_keys(fib, item, rng, 4)
    stream = KeyStream(rng, routes, focus_share=0.5)
    stream.focus = focus
    top.keys.rate = LOAD
    top.keys.source = stream.lookup
    await bench.cycles(300)

    await bench.writable()
    bench.check(backdoor.word_intact(level, tile, planted, 0), f"free word {planted} is not the zero codeword")
    backdoor.flip_word(level, tile, planted, 0, [(1, FLIPPED_BIT)])
    await bench.cycles(1)
    bench.check(not backdoor.word_intact(level, tile, planted, 0), "the planted error did not land")
    passes_before = await top.counter(defs.OM_CNT_SCRUB_PASSES)
    corrected_before = await top.counter(defs.OM_CNT_CORRECTED)
    words_before = await top.counter(defs.OM_CNT_NODE_WORDS)
    stalls_before = top.keys.ready_low_with_valid

    watch = bench.add(StreamWatch(dut, level, tile))
    state = {"stop": False, "last": {}, "offered": 0, "done": None}
    start = bench.edge
    watch.counting = True
    runner = cocotb.start_soon(posted_stream(top, level, tile, words, state))
    await bench.cycles(200)
    await csr.write(defs.OM_REG_SCRUB, SCRUB)
    enabled = bench.edge

    # the level's first pass, with the stream running throughout
    first = (SCRUB_AGE + 1) * (bubble + 1) + stage
    bound = first + ((1 << (top.geometry.tile_bits + top.geometry.word_bits)) + 4) * stream_step(stage, bubble)
    fixed = None
    while not watch.level_passes and bench.edge - enabled <= bound:
        await bench.cycles(64)
        if fixed is None and backdoor.word_intact(level, tile, planted, 0):
            fixed = bench.edge - enabled
    passed = watch.level_passes[0] - enabled if watch.level_passes else None
    state["stop"] = True
    await runner
    watch.counting = False
    stream_cycles = state["done"] - start
    stalls = top.keys.ready_low_with_valid - stalls_before
    words_after = await top.counter(defs.OM_CNT_NODE_WORDS)
    await csr.write(defs.OM_REG_SCRUB, 0)
    await bench.cycles(50)
    await top.quiesce()
    if fixed is None and backdoor.word_intact(level, tile, planted, 0):
        fixed = bench.edge - enabled

    bench.check(passed is not None and passed <= bound,
                f"level {level}: first scrub pass {'took ' + str(passed) if passed else 'not done in ' + str(bound)} "
                f"cycles, the bound with posted writes waiting at BUBBLE {bubble} is {bound}")
    bench.check(fixed is not None, f"level {level} tile {tile} word {planted}: the planted error was not corrected")
    bench.check(watch.ahead > 0, "no scrub access of the level went ahead of the posted head")
    passes = await top.counter(defs.OM_CNT_SCRUB_PASSES)
    bench.check(passes - passes_before == watch.pulses and watch.level_passes,
                f"counter 12 moved by {passes - passes_before}, {watch.pulses} scrub passes ended")
    corrected = await top.counter(defs.OM_CNT_CORRECTED)
    bench.check(corrected - corrected_before == 1, f"counter 10 moved by {corrected - corrected_before}, "
                                                   "one corrected error was planted")
    log = await top.error_log()
    pointer = image.pointer(tile, planted)
    bench.check(log == [(level, pointer, 0, 1, syndrome_of_bit(FLIPPED_BIT), 1)],
                f"error log {log}, expected the corrected error of level {level} address {pointer:#x} from the "
                "scrubber alone")

    # the stream's last data in every word, and the write rate
    for (_, _, word), data in state["last"].items():
        bench.check(backdoor.word_intact(level, tile, word, data), f"word {word} does not hold its last write")
    written = words_after - words_before
    rate = written / stream_cycles
    bench.check(stalls == 0, f"{stalls} cycles with s_key_tready low while a key waited at 75% load")
    bench.check(written == state["offered"], f"node-word counter moved by {written}, {state['offered']} words "
                                             "were written")
    bench.check(rate >= 0.25, f"{rate:.3f} node words per cycle, the target is at least 0.25")
    bench.notes.append(
        f"level {level} tile {tile} (stage {stage}), read by lookups in {watch.reads / max(1, watch.cycles):.2f} of "
        f"the cycles: first pass in {passed} cycles, the bound with posted writes waiting at BUBBLE {bubble} is "
        f"{bound}; planted error corrected by {fixed} cycles; {watch.ahead} scrub accesses went ahead of the posted "
        f"head; {written} node words in {stream_cycles} cycles ({rate:.3f} per cycle, one every "
        f"{stream_cycles / max(1, written):.2f} cycles), {stalls} intake stall cycles")
    await top.report_errors()
    top.finish()
