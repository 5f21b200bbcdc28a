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
    """Points of a coverage file, summed over instances and builds of the same source."""
    points = defaultdict(int)
    spans = {}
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
            if kind not in ("line", "branch"):
                continue
            file = fields["f"]
            if unit_of(file) is None:
                continue
            key = (file, int(fields["l"]), int(fields.get("n", 0)), kind, fields.get("o", ""))
            points[key] += int(match.group(2))
            spans[key] = lines_of(fields.get("S", ""))
    return points, spans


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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--manifest", default="dv/tests.txt")
    parser.add_argument("--known-issues", default="dv/known_issues.txt")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--runs", default="build/coverage", help="one folder per test, as the runner leaves them")
    parser.add_argument("--target", type=float, default=TARGET, help="percent of lines and of branches per unit")
    arguments = parser.parse_args()

    runs = Path(arguments.runs).resolve()
    problems = []
    tests = read_names(Path(arguments.manifest))
    issues = set(read_names(Path(arguments.known_issues)))
    if not tests:
        problems.append(f"no test in {arguments.manifest}")
    try:
        waivers = read_waivers(Path(arguments.waivers))
    except ValueError as error:
        print(f"error: {error}", file=sys.stderr)
        return 2

    # verdicts and coverage files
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
    merged = runs / "merged.dat"
    annotated = runs / "annotated"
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
        points, spans = read_points(merged)
    except (ValueError, KeyError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 2
    totals, uncovered, used = measure(points, spans, waivers)
    raw_totals = measure(points, spans, {})[0]

    # report, after waivers and without them
    lines = [f"{'unit':10} {'lines':>13} {'%':>6}  {'branches':>13} {'%':>6}   without waivers: lines, branches"]
    for unit in UNITS.values():
        line_hit, line_total, branch_hit, branch_total = totals.get(unit, (0, 0, 0, 0))
        line_percent = percent(line_hit, line_total)
        branch_percent = percent(branch_hit, branch_total)
        raw = raw_totals.get(unit, (0, 0, 0, 0))
        lines.append(f"{unit:10} {line_hit:6}/{line_total:<6} {line_percent:6.1f}  "
                     f"{branch_hit:6}/{branch_total:<6} {branch_percent:6.1f}   "
                     f"{percent(raw[0], raw[1]):5.1f} {percent(raw[2], raw[3]):5.1f}")
        if not line_total or not branch_total:
            problems.append(f"{unit} has no coverage points")
        elif line_percent < arguments.target or branch_percent < arguments.target:
            problems.append(f"{unit} is under {arguments.target:g}% "
                            f"(lines {line_percent:.1f}%, branches {branch_percent:.1f}%)")
    for (file, first, last), reason in sorted(waivers.items()):
        state = "waived" if (file, first, last) in used else "waiver matches no point"
        place = f"{file}:{first}" + (f"-{last}" if last > first else "")
        lines.append(f"{state}: {place} {reason}")
    report = "\n".join(lines) + "\n"
    (runs / "coverage.txt").write_text(report)
    (runs / "uncovered.txt").write_text("".join(place + "\n" for place in uncovered))
    print(report, end="")
    print(f"{len(files)} coverage files merged; uncovered places in {runs / 'uncovered.txt'}, "
          f"annotated sources in {annotated}")
    for problem in problems:
        print(f"FAIL {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
