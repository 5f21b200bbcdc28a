#!/usr/bin/env python3
"""Line and branch coverage of the RTL per unit, merged from the coverage runs of every test."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TARGET = 90.0

# unit of each folder below rtl/
UNITS = {
    "kin": "om_kin", "dir": "om_dir", "spt": "om_spt", "eng": "om_eng", "res": "om_res", "mem": "om_mem",
    "upd": "om_upd", "csr": "om_csr", "ecmp": "om_ecmp", "acl": "om_acl", "top": "om_top", "common": "common",
}


def read_names(path):
    names = []
    if not path.is_file():
        return names
    for line in path.read_text().splitlines():
        text = line.split("#", 1)[0].strip()
        if text:
            names.append(text.split()[0])
    return names


def unit_of(file):
    parts = Path(file).parts
    if len(parts) < 3 or parts[0] != "rtl":
        return None
    if file.endswith("_sva.sv") or parts[1:3] == ("common", "sim"):
        return None
    return UNITS.get(parts[1])


def read_points(path):
    """Line and branch points of a coverage file, summed over instances and builds of the same source, and the
    cover points of the bound checkers."""
    points = defaultdict(int)
    spans = {}
    covers = defaultdict(int)
    entry = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as data:
        for number, line in enumerate(data, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = entry.match(line.rstrip("\n"))
            if not match:
                raise ValueError(f"{path}:{number}: cannot read {line.strip()[:80]}")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            kind = fields.get("t")
            file = fields["f"]
            if kind == "user" and file.startswith("rtl/"):
                covers[(file, int(fields["l"]), fields.get("o", ""))] += int(match.group(2))
            if kind not in ("line", "branch") or unit_of(file) is None:
                continue
            key = (file, int(fields["l"]), int(fields.get("n", 0)), kind, fields.get("o", ""))
            points[key] += int(match.group(2))
            spans[key] = lines_of(fields.get("S", ""))
    return points, spans, covers


def lines_of(span):
    lines = set()
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_waivers(path):
    waivers = {}
    if not path.is_file():
        return waivers
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        words = text.split(None, 2)
        span = re.fullmatch(r"(\d+)(?:-(\d+))?", words[1]) if len(words) == 3 else None
        if not span:
            raise ValueError(f"{path}:{number}: need file, line or first-last line, and reason")
        first = int(span.group(1))
        last = int(span.group(2) or first)
        if last < first or not (ROOT / words[0]).is_file():
            raise ValueError(f"{path}:{number}: no lines {words[1]} in {words[0]}")
        waivers[(words[0], first, last)] = words[2]
    return waivers


def waiver_of(waivers, file, line):
    for key in waivers:
        if key[0] == file and key[1] <= line <= key[2]:
            return key
    return None


def measure(points, spans, waivers):
    """Covered and total lines and branches per unit, and the uncovered places."""
    attached = defaultdict(list)
    for key, lines in spans.items():
        for line in lines:
            attached[(key[0], line)].append(points[key])

    totals = defaultdict(lambda: [0, 0, 0, 0])
    uncovered = []
    used = set()
    for (file, line), counts in sorted(attached.items()):
        waiver = waiver_of(waivers, file, line)
        if waiver:
            used.add(waiver)
            continue
        unit = totals[unit_of(file)]
        unit[1] += 1
        if min(counts) > 0:
            unit[0] += 1
        else:
            uncovered.append(f"{file}:{line} line")
    for key, count in sorted(points.items()):
        file, line, column, kind, comment = key
        if kind != "branch":
            continue
        waiver = waiver_of(waivers, file, line)
        if waiver:
            used.add(waiver)
            continue
        unit = totals[unit_of(file)]
        unit[3] += 1
        if count > 0:
            unit[2] += 1
        else:
            uncovered.append(f"{file}:{line} branch {comment} (column {column})")
    return totals, uncovered, used


def percent(covered, total):
    return 100.0 * covered / total if total else 0.0


def covered(points, covers):
    """The line and branch points and the cover points that were hit."""
    return ({key for key, count in points.items() if count > 0}, {key for key, count in covers.items() if count > 0})


def figures(totals, unit):
    line_hit, line_total, branch_hit, branch_total = totals.get(unit, (0, 0, 0, 0))
    return (f"{line_hit:6}/{line_total:<6} {percent(line_hit, line_total):6.1f}  "
            f"{branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):6.1f}")


def compare_set(names, runs, points, spans, covers, waivers):
    """Figures of the rows in names, merged alone, and every point that the whole run covers and they miss."""
    set_points = defaultdict(int)
    set_covers = defaultdict(int)
    for name in names:
        row_points, _, row_covers = read_points(runs / name / "coverage.dat")
        for key, count in row_points.items():
            set_points[key] += count
        for key, count in row_covers.items():
            set_covers[key] += count
    # every point of the whole run, at the count that the set gives it
    set_points = {key: set_points.get(key, 0) for key in points}
    set_covers = {key: set_covers.get(key, 0) for key in covers}
    totals = measure(set_points, spans, waivers)[0]
    all_points, all_covers = covered(points, covers)
    own_points, own_covers = covered(set_points, set_covers)
    missed = [f"{file}:{line} {kind} {comment} (column {column})"
              for file, line, column, kind, comment in sorted(all_points - own_points)]
    missed += [f"{file}:{line} cover {name}" for file, line, name in sorted(all_covers - own_covers)]
    return totals, missed, len(own_covers)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--manifest", default="dv/tests.txt")
    parser.add_argument("--known-issues", default="dv/known_issues.txt")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--runs", default="build/coverage", help="one folder per test, as the runner leaves them")
    parser.add_argument("--rows", nargs="+", metavar="NAME", help="the rows of this run (every row unless given)")
    parser.add_argument("--set", nargs="+", metavar="NAME",
                        help="rows of the run whose merge alone is compared with the whole run, point by point")
    parser.add_argument("--report", help="folder of the merged data and the reports (the runs folder unless given)")
    parser.add_argument("--target", type=float, default=TARGET, help="percent of lines and of branches per unit")
    arguments = parser.parse_args()

    runs = Path(arguments.runs).resolve()
    report_dir = Path(arguments.report).resolve() if arguments.report else runs
    report_dir.mkdir(parents=True, exist_ok=True)
    problems = []
    manifest = read_names(Path(arguments.manifest))
    issues = set(read_names(Path(arguments.known_issues)))
    if not manifest:
        problems.append(f"no test in {arguments.manifest}")
    tests = list(dict.fromkeys(arguments.rows)) if arguments.rows else manifest
    for name in tests:
        if name not in manifest:
            problems.append(f"row {name} is not in {arguments.manifest}")
    tests = [name for name in tests if name in manifest]
    compared = list(dict.fromkeys(arguments.set or []))
    for name in compared:
        if name not in tests:
            problems.append(f"row {name} of the compared set is not in this run")
    try:
        waivers = read_waivers(Path(arguments.waivers))
    except ValueError as error:
        print(f"error: {error}", file=sys.stderr)
        return 2

    # verdicts and coverage files of the rows of this run, and of no other row
    files = []
    for name in tests:
        verdict_file = runs / name / "verdict"
        verdict = verdict_file.read_text().strip() if verdict_file.is_file() else "fail no verdict"
        data = runs / name / "coverage.dat"
        if verdict != "pass":
            if name in issues:
                print(f"known issue {name}: {verdict}")
            else:
                problems.append(f"test {name}: {verdict}")
        if data.is_file():
            files.append(data)
        elif verdict == "pass" or name not in issues:
            problems.append(f"test {name}: no coverage file")

    # merge and annotate
    merged = report_dir / "merged.dat"
    annotated = report_dir / "annotated"
    merged.unlink(missing_ok=True)
    if files:
        for command in (["verilator_coverage", "--write", str(merged), *map(str, files)],
                        ["verilator_coverage", "--annotate", str(annotated), "--annotate-all", "--annotate-min", "1",
                         str(merged)]):
            result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
            if result.returncode != 0:
                problems.append(f"{command[0]} {command[1]} exited with {result.returncode}: "
                                + (result.stderr.strip().splitlines() or [""])[-1][:160])
                break
    if not merged.is_file():
        problems.append("no merged coverage")
        for problem in problems:
            print(f"FAIL {problem}")
        return 1

    try:
        points, spans, covers = read_points(merged)
        comparison = None
        if compared:
            comparison = compare_set([name for name in compared if (runs / name / "coverage.dat").is_file()],
                                     runs, points, spans, covers, waivers)
    except (ValueError, KeyError, OSError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 2
    totals, uncovered, used = measure(points, spans, waivers)
    raw_totals = measure(points, spans, {})[0]

    # report, after waivers and without them, and the compared set's figures beside
    heading = f"{'unit':10} {'lines':>13} {'%':>6}  {'branches':>13} {'%':>6}   without waivers: lines, branches"
    lines = [heading + ("   compared set: lines, %, branches, %" if comparison else "")]
    for unit in UNITS.values():
        line_hit, line_total, branch_hit, branch_total = totals.get(unit, (0, 0, 0, 0))
        line_percent = percent(line_hit, line_total)
        branch_percent = percent(branch_hit, branch_total)
        raw = raw_totals.get(unit, (0, 0, 0, 0))
        lines.append(f"{unit:10} {figures(totals, unit)}   "
                     f"{percent(raw[0], raw[1]):5.1f} {percent(raw[2], raw[3]):5.1f}"
                     + (f"        {figures(comparison[0], unit)}" if comparison else ""))
        if not line_total or not branch_total:
            problems.append(f"{unit} has no coverage points")
        elif line_percent < arguments.target or branch_percent < arguments.target:
            problems.append(f"{unit} is under {arguments.target:g}% "
                            f"(lines {line_percent:.1f}%, branches {branch_percent:.1f}%)")
    hit_covers = sum(count > 0 for count in covers.values())
    lines.append(f"cover points of the bound checkers: {hit_covers} of {len(covers)} hit"
                 + (f", {comparison[2]} by the compared set" if comparison else ""))
    for (file, first, last), reason in sorted(waivers.items()):
        state = "waived" if (file, first, last) in used else "waiver matches no point"
        place = f"{file}:{first}" + (f"-{last}" if last > first else "")
        lines.append(f"{state}: {place} {reason}")
    if comparison:
        missed = comparison[1]
        lines.append(f"compared set ({len(compared)} rows): " + (
            "it covers every line, branch and cover point that the whole run covers" if not missed else
            f"{len(missed)} points that the whole run covers are missed by it, listed in set_missed.txt"))
        (report_dir / "set_missed.txt").write_text("".join(place + "\n" for place in missed))
    report = "\n".join(lines) + "\n"
    (report_dir / "coverage.txt").write_text(report)
    (report_dir / "uncovered.txt").write_text("".join(place + "\n" for place in uncovered))
    print(report, end="")
    print(f"{len(files)} coverage files merged of {len(tests)} rows; uncovered places in "
          f"{report_dir / 'uncovered.txt'}, annotated sources in {annotated}")
    for problem in problems:
        print(f"FAIL {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
