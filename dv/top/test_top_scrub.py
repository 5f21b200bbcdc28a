"""Scrubbers at full load: a key in every cycle, the result sink always ready and no updates."""

import cocotb

from model.omodel import commands as cmd
from model.omodel import image

from tb import defs
from tb.backdoor import Backdoor
from tb.env import LOOKUP_EN, RING_EN, Top
from tb.tables import IPV4, Fib, KeyStream, Route, generate_table, keys_in

SCRUB = 1
POLL = 1024


def pass_bound(geometry, scrub, bubble):
    """Cycles in which every scrubber reads every word of its RAMs at full load, by the specification's rule in
    its section on scrubbing."""
    interval = scrub + 2 * (bubble + 1)
    level_words = geometry.tiles * geometry.tile_words
    directory_words = geometry.records + 2 * (1 << geometry.bucket_bits)
    vrf_default_words = 8192
    return interval * max(level_words, directory_words, vrf_default_words)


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

    # targets, each in a bin, bucket or VRF that the keys below use
    # the targets sit low in their RAMs, so that a scrubber that starts its pass at address 0 meets them early;
    # the check is against the whole pass time in any case
    rooted = [item for item in fib.bins.values() if routes_of_bin(fib, item)
              and any(root is not None and root[2] == 1 for root in item.roots)]
    record_bin = min(rooted, key=lambda item: item.slot)
    bucket_bin = min((item for item in rooted if item is not record_bin),
                     key=lambda item: fib.directory.bucket_of(item.key))
    word_roots = [(image.pointer_fields(root[4])[1], item, root) for item in rooted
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

    # keys of the damaged bins, bucket and VRF among keys of the whole table
    focus = []
    for item in (word_bin, record_bin, bucket_bin):
        for route in routes_of_bin(fib, item):
            focus += keys_in(route, rng, 8)
        focus += bin_keys(fib, item, rng, 8)
    width = 32 if default_family == 0 else 128
    focus += [(default_vrf, default_family, rng.getrandbits(width)) for _ in range(40)]
    stream = KeyStream(rng, routes, focus_share=0.3)
    stream.focus = focus
    top.keys.rate = 1.0
    top.keys.source = stream.lookup
    await bench.cycles(300)

    await csr.write(defs.OM_REG_BUBBLE, bubble_limit)
    bubble = await csr.read(defs.OM_REG_BUBBLE)
    bench.check(bubble == bubble_limit, f"BUBBLE reads {bubble} after a write of {bubble_limit}")
    passes_before = await top.counter(defs.OM_CNT_SCRUB_PASSES)
    await csr.write(defs.OM_REG_SCRUB, SCRUB)
    await bench.writable()
    backdoor.flip_word(level, tile, word, word_data, [(1, 33)])
    bank, record_address = backdoor.flip_record(record_data, [(2, 9)])
    backdoor.flip_codeword(backdoor.displacement_banks[active], displacement_address, displacement_data, [3])
    backdoor.flip_codeword(backdoor.vrf_default_rams[default_ram], default_address, default_data, [5])
    planted = bench.edge
    await bench.cycles(1)
    targets = {
        f"tile word (level {level}, tile {tile}, word {word})":
            lambda: backdoor.word_intact(level, tile, word, word_data),
        f"bin record (slot {record_bin.slot:#x})":
            lambda: backdoor.record_intact(bank, record_address, record_data),
        f"displacement of bucket {bucket} in active bank {active}":
            lambda: backdoor.codeword_intact(backdoor.displacement_banks[active], displacement_address,
                                             displacement_data),
        f"VRF default {default_index}":
            lambda: backdoor.codeword_intact(backdoor.vrf_default_rams[default_ram], default_address, default_data),
    }
    bench.check(not any(check() for check in targets.values()), "a planted error did not land")

    # full load until every word is clean and a pass has been counted, or the bound runs out
    bound = pass_bound(top.geometry, SCRUB, bubble)
    fixed = {}
    passes = passes_before
    top.keys.runs = []
    top.intake.clear()
    while bench.edge - planted <= bound + POLL:
        await bench.cycles(POLL)
        for name, check in targets.items():
            if name not in fixed and check():
                fixed[name] = bench.edge - planted
        if len(fixed) == len(targets) or (bench.edge - planted) % (16 * POLL) < POLL:
            passes = await top.counter(defs.OM_CNT_SCRUB_PASSES)
            if len(fixed) == len(targets) and passes > passes_before:
                break
            top.log.info(f"{bench.edge - planted} cycles after planting: {passes - passes_before} scrub passes, "
                         f"still damaged: {[name for name in targets if name not in fixed]}")
    elapsed = bench.edge - planted
    await top.quiesce()

    for name in targets:
        if name not in fixed:
            bench.error(f"{name}: still damaged in memory {elapsed} cycles after the error was planted, the pass "
                        f"time at SCRUB {SCRUB} and BUBBLE {bubble} is {bound} cycles")
        elif fixed[name] > bound + POLL:
            bench.error(f"{name}: corrected after {fixed[name]} cycles, the pass time is {bound}")
    passes = await top.counter(defs.OM_CNT_SCRUB_PASSES)
    bench.check(passes > passes_before, f"scrub-pass counter at {passes} after {elapsed} cycles at SCRUB {SCRUB}, "
                                        f"{passes_before} before")
    stalls = top.keys.ready_low_with_valid
    runs = top.keys.runs[1:-1]
    bench.check(not runs or min(runs) >= bubble,
                f"runs of admitted keys as short as {min(runs)} cycles, BUBBLE is {bubble}")
    log = await top.error_log()
    scrubbed = sorted({(ram, address) for ram, address, kind, scrub, _, _ in log if scrub and kind == 0})
    bench.notes.append(f"planted at edge {planted}; corrected after {fixed} cycles; scrub passes "
                       f"{passes_before} -> {passes}; pass bound {bound} cycles; {stalls} intake stall cycles "
                       f"(bubbles); scrub-sourced corrected entries left in the error log {scrubbed}")
    await top.report_errors()
    top.finish()


@cocotb.test()
async def scrub_at_full_load(dut):
    """Single-bit errors planted in a tile word, an active displacement entry, a bin record and a VRF default are
    written back corrected within a scrub pass while a key is offered in every cycle, with BUBBLE at 3 so that
    whole passes fit the run; counter 12 advances and every result matches the brute force."""
    await scrub_case(dut, "scrub_at_full_load", 61, 3)


@cocotb.test()
async def scrub_at_default_bubble(dut):
    """The same at the BUBBLE of 63 that reset leaves, the case in which the directory and VRF-default RAMs are
    read in every cycle but one in 64. A whole pass of the directory takes too long to simulate here, so only the
    planted errors, which sit early in their RAMs, and one counted pass are waited for."""
    await scrub_case(dut, "scrub_at_default_bubble", 62, 63)
