"""Scrubbers at full load: a key in every cycle, the result sink always ready and no updates."""

import cocotb

from model.omodel import commands as cmd
from model.omodel import image

from tb import defs
from tb.backdoor import Backdoor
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
    runs = top.keys.runs[1:-1]
    bench.check(not runs or min(runs) >= bubble,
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
