"""Fit report: does a table fit a geometry, and at how many bytes per prefix; do the synthetic ACL sets fit the
ACL RAMs.

Bytes count data bits only: 32 per tile word in use, 24 per bin record in use, 8 per displacement codeword of a
bucket in use (both banks), 8 per valid VRF-default entry and 8 per valid short-prefix entry.

The acl-like sets are a target and decide the result with the route table. The fw-like and ipc-like sets of the
same sizes are reported only.
"""

import argparse
import sys
import time
from pathlib import Path

from . import aclgen
from .aclbuild import LEVELS as ACL_LEVELS
from .aclbuild import build_acls, largest_overlap, split_catch_all
from .aclimage import BANKS
from .aclimage import GEOMETRIES as ACL_GEOMETRIES
from .fib import Fib, FitError
from .routes import IPV4, IPV6, read_routes
from .shape import ENGINES, GEOMETRIES, LEVELS
from .tablegen import generate_table

BYTES_TARGET = 14.0
# the acl-like target: these rule counts over this many ACLs fit the full geometry
ACL_TARGET = {"acls": 8, IPV4: 1536, IPV6: 512}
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


def acl_report(kind, seed, geometry, shared_blocks=False):
    """Text and fit flag of one kind of synthetic ACL set at the fit layout."""
    acls = aclgen.generate_acls(kind, aclgen.FIT_LAYOUT, seed)
    start = time.time()
    build = build_acls(acls, geometry, shared_blocks=shared_blocks)
    families = {IPV4: 0, IPV6: 0}
    for (_, family), acl in acls.items():
        families[family] += len(acl)
    lines = [f"{kind}-like sets, seed {seed}: {len(acls)} ACLs, {families[IPV4]} IPv4 and {families[IPV6]} IPv6 "
             f"rules" + (" (blocks shared by leaves)" if shared_blocks else "")]
    lines.append("  acl family  rules  catch-all  node levels  start  nodes  leaves  largest block  overlap")
    overlaps = {}
    for ident in sorted(acls):
        number, family = ident
        acl = acls[ident]
        tree = build.trees.get(ident)
        members, _ = largest_overlap(split_catch_all(acl)[0])
        overlaps[ident] = members
        catch_all = split_catch_all(acl)[1]
        catch_all = "-" if catch_all is None else str(catch_all)
        if tree is None:
            lines.append(f"  {number:>3} {'ipv4' if family == IPV4 else 'ipv6':>6}  {len(acl):>5}  {catch_all:>9}"
                         f"  refused{'':>33}{len(members):>7}")
            continue
        largest = max((len(leaf.rules) for leaf in tree.leaves), default=0)
        lines.append(f"  {number:>3} {'ipv4' if family == IPV4 else 'ipv6':>6}  {len(acl):>5}  {catch_all:>9}"
                     f"  {tree.node_levels:>11}  {build.starts[ident]:>5}  {len(tree.nodes):>5}  "
                     f"{len(tree.leaves):>6}  {largest:>13}  {len(members):>7}")
    figures = build.figures
    lines.append("  level       " + "".join(f"{level:>7}" for level in range(ACL_LEVELS)))
    lines.append("  node words  " + "".join(f"{count:>7}" for count in figures["node words"]))
    lines.append("  leaf words  " + "".join(f"{count:>7}" for count in figures["leaf words"]))
    used = [nodes + leaves for nodes, leaves in zip(figures["node words"], figures["leaf words"])]
    lines.append(f"  words: {sum(used)} of {ACL_LEVELS * geometry.words}, fullest level {max(used)} of "
                 f"{geometry.words}")
    replication = figures["stored rules"] / max(1, figures["tree rules"])
    lines.append(f"  stored rules: {figures['stored rules']} of {BANKS * geometry.rows} in {figures['rows']} rows "
                 f"of {geometry.rows} ({figures['leaf rules']} in leaf blocks before equal runs are shared)")
    lines.append(f"  replication: {replication:.2f} stored rules per rule in the trees ({figures['tree rules']} "
                 f"rules, {figures['catch-alls']} catch-alls in root entries)")
    widest = max(overlaps, key=lambda ident: (len(overlaps[ident]), ident))
    numbers = ", ".join(str(rule.number) for rule in overlaps[widest])
    lines.append(f"  largest unshadowable overlap: {len(overlaps[widest])} rules, ACL {widest[0]} (rules {numbers})")
    lines.append(f"  build time: {time.time() - start:.1f} s")
    fits = build.image is not None
    figure = (f"{figures['rows']} of {geometry.rows} rows, {figures['stored rules']} of {BANKS * geometry.rows} "
              f"rules stored, fullest level {max(used)} of {geometry.words} words") if fits else \
        "; ".join(str(problem) for problem in build.problems)
    if kind == "acl":
        sized = len(acls) == ACL_TARGET["acls"] and all(families[family] == ACL_TARGET[family]
                                                         for family in (IPV4, IPV6))
        fits = fits and sized
        verdict = "met" if fits else "missed"
        if not sized:
            figure = f"the sets are not the target's sizes; {figure}"
        lines.append(f"  acl-like target ({ACL_TARGET[IPV4]:,} IPv4 and {ACL_TARGET[IPV6]:,} IPv6 rules over "
                     f"{ACL_TARGET['acls']} ACLs fit the full geometry): {verdict}, {figure}")
    else:
        lines.append(f"  {kind}-like, reported only: {'fits' if fits else 'does not fit'}, {figure}")
    return "\n".join(lines), fits


def acl_section(seed, geometry, shared_blocks=False):
    lines = [f"ACL fit: {ACL_LEVELS} levels of {geometry.words} words, {BANKS} banks of {geometry.rows} rows "
             f"({BANKS * geometry.rows} rules); target: the acl-like sets fit"]
    fits = {}
    for kind in aclgen.KINDS:
        text, fits[kind] = acl_report(kind, seed, geometry, shared_blocks)
        lines.append(text)
    return "\n".join(lines), fits


def main(argv=None):
    parser = argparse.ArgumentParser(description="Build a table and report whether it fits.")
    parser.add_argument("--routes", type=Path, help="route list; otherwise a synthetic table")
    parser.add_argument("--ipv6", type=int, default=262144)
    parser.add_argument("--ipv4", type=int, default=65536)
    parser.add_argument("--vrfs", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--geometry", choices=sorted(GEOMETRIES), default="full")
    parser.add_argument("--output", type=Path, help="also write the report here")
    parser.add_argument("--acl-seed", type=int, default=1)
    parser.add_argument("--no-acl", action="store_true", help="leave out the ACL sets")
    parser.add_argument("--acl-only", action="store_true", help="leave out the route table")
    parser.add_argument("--shared-blocks", action="store_true",
                        help="let a leaf use a block that holds more rules than its own region needs")
    args = parser.parse_args(argv)
    acl = not args.no_acl and args.geometry == "full"
    if args.acl_only:
        text, fits = acl_section(args.acl_seed, ACL_GEOMETRIES["full"], args.shared_blocks)
        ok = fits["acl"]
        text += f"\nresult: {'fits' if ok else 'misses: the acl-like sets do not fit'}"
        print(text)
        if args.output:
            args.output.write_text(text + "\n")
        return 0 if ok else 1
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
        text += f"\nroute table: {'fits' if ok else 'fits the memory but misses the bytes-per-prefix target'}"
    if acl:
        acl_text, fits = acl_section(args.acl_seed, ACL_GEOMETRIES["full"], args.shared_blocks)
        text += "\n\n" + acl_text
        misses = ([] if ok else ["the route table"]) + ([] if fits["acl"] else ["the acl-like sets do not fit"])
        text += f"\nresult: {'fits' if not misses else 'misses: ' + ', '.join(misses)}"
    else:
        text += f"\nresult: {'fits' if ok else 'misses: the route table'}"
    print(text)
    if args.output:
        args.output.write_text(text + "\n")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
