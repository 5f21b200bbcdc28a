"""Fit report: does a table fit a geometry, and at how many bytes per prefix.

Bytes count data bits only: 32 per tile word in use, 24 per bin record in use, 8 per displacement codeword of a
bucket in use (both banks), 8 per valid VRF-default entry and 8 per valid short-prefix entry.
"""

import argparse
import sys
import time
from pathlib import Path

from .fib import Fib, FitError
from .routes import IPV4, IPV6, read_routes
from .shape import ENGINES, GEOMETRIES, LEVELS
from .tablegen import generate_table

BYTES_TARGET = 14.0
WORD_BYTES = 32
RECORD_BYTES = 24
CODEWORD_BYTES = 8


def measure(fib):
    memory = fib.memory
    words = [[memory.words_used(level, engine) for engine in range(ENGINES)] for level in range(LEVELS)]
    tiles = [[memory.tiles_claimed(level, engine) for engine in range(ENGINES)] for level in range(LEVELS)]
    buckets = sum(1 for members in fib.directory.members.values() if members)
    spt = sum(1 for entry in fib.spt if entry is not None)
    shorts = sum(len(prefixes) for table in fib.short.values() for prefixes in table.values())
    default_only = sum(1 for item in fib.bins.values() if not any(item.entries))
    total_words = sum(map(sum, words))
    data = {
        "words": total_words * WORD_BYTES,
        "records": len(fib.bins) * RECORD_BYTES,
        "displacement": 2 * buckets * CODEWORD_BYTES,
        "vrf defaults": len(fib.vrf_defaults) * CODEWORD_BYTES,
        "short prefixes": spt * CODEWORD_BYTES,
    }
    prefixes = len(fib.routes)
    return {
        "prefixes": prefixes,
        "words": words,
        "tiles": tiles,
        "total words": total_words,
        "records": len(fib.bins),
        "default-only records": default_only,
        "buckets": buckets,
        "spt": spt,
        "short prefixes": shorts,
        "vrf defaults": len(fib.vrf_defaults),
        "bytes": data,
        "bytes per prefix": sum(data.values()) / max(1, prefixes),
    }


def report(fib, figures, seconds=None):
    geometry = fib.geometry
    lines = []
    families = {IPV4: 0, IPV6: 0}
    for route in fib.routes.values():
        families[route.family] += 1
    lines.append(f"prefixes: {figures['prefixes']} (ipv4 {families[IPV4]}, ipv6 {families[IPV6]})")
    lines.append(f"geometry: {geometry.tiles} tiles of {geometry.tile_words} words per level, "
                 f"{geometry.records} records, {1 << geometry.bucket_bits} buckets")
    lines.append(fib.shape.describe())
    lines.append(f"records: {figures['records']} of {geometry.records} "
                 f"({figures['default-only records']} default-only), buckets in use {figures['buckets']}")
    lines.append(f"short prefixes: {figures['short prefixes']}, short-prefix entries {figures['spt']} of 256, "
                 f"VRF defaults {figures['vrf defaults']}")
    lines.append("")
    lines.append("level  " + "  ".join(f"engine {engine} words/tiles" for engine in range(ENGINES)) + "  tiles")
    for level in range(LEVELS):
        cells = "  ".join(f"{figures['words'][level][engine]:>8}/{figures['tiles'][level][engine]:<10}"
                          for engine in range(ENGINES))
        lines.append(f"{level:>5}  {cells}  {sum(figures['tiles'][level]):>2} of {geometry.tiles}")
    totals = [sum(figures["words"][level][engine] for level in range(LEVELS)) for engine in range(ENGINES)]
    lines.append("total  " + "  ".join(f"{total:>8}{'':11}" for total in totals) +
                 f"  {figures['total words']} words of {geometry.tiles * geometry.tile_words * LEVELS}")
    lines.append("")
    for name, value in figures["bytes"].items():
        lines.append(f"bytes in {name}: {value}")
    lines.append(f"bytes per prefix: {figures['bytes per prefix']:.2f} (target {BYTES_TARGET:.0f})")
    if seconds is not None:
        lines.append(f"build time: {seconds:.1f} s")
    return "\n".join(lines)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Build a table and report whether it fits.")
    parser.add_argument("--routes", type=Path, help="route list; otherwise a synthetic table")
    parser.add_argument("--ipv6", type=int, default=262144)
    parser.add_argument("--ipv4", type=int, default=65536)
    parser.add_argument("--vrfs", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--geometry", choices=sorted(GEOMETRIES), default="full")
    parser.add_argument("--output", type=Path, help="also write the report here")
    args = parser.parse_args(argv)
    if args.routes:
        routes = read_routes(args.routes)
        source = f"route list {args.routes.name}"
    else:
        routes = generate_table(args.ipv6, args.ipv4, args.vrfs, args.seed)
        source = f"synthetic table: ipv6 {args.ipv6}, ipv4 {args.ipv4}, vrfs {args.vrfs}, seed {args.seed}"
    start = time.time()
    try:
        fib = Fib(routes, GEOMETRIES[args.geometry], seed=args.seed)
    except FitError as error:
        text = f"{source}\ndoes not fit: {error}"
        ok = False
    else:
        figures = measure(fib)
        text = f"{source}\n" + report(fib, figures, time.time() - start)
        ok = figures["bytes per prefix"] <= BYTES_TARGET
        text += f"\nresult: {'fits' if ok else 'fits the memory but misses the bytes-per-prefix target'}"
    print(text)
    if args.output:
        args.output.write_text(text + "\n")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
