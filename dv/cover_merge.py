"""Merge the cover reports of the top-level tests; fails on a missing or unreadable report or a point at zero."""

import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from tb.cover import POINTS, REPORT  # noqa: E402

TOP = "om_top"


def top_tests(manifest):
    names = []
    for line in Path(manifest).read_text().splitlines():
        words = line.split()
        if words and not words[0].startswith("#") and len(words) > 1 and words[1] == TOP:
            names.append(words[0])
    return names


def read_report(path):
    counts = {}
    totals = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split("\t")
        if fields[0] == "point" and len(fields) == 3 and fields[2].isdigit():
            counts[fields[1]] = int(fields[2])
        elif fields[0] in ("lookups", "counted", "disagreed") and len(fields) == 2 and fields[1].isdigit():
            totals[fields[0]] = int(fields[1])
        elif fields[0] != "test":
            raise ValueError(f"line {number} not understood: {line!r}")
    missing = [name for name in POINTS if name not in counts]
    if missing:
        raise ValueError(f"{len(missing)} points missing, the first {missing[0]!r}")
    if len(totals) != 3:
        raise ValueError("lookup totals missing")
    return counts, totals


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--manifest", default="dv/tests.txt")
    parser.add_argument("--out", default="build/test", help="folder with one folder per test")
    parser.add_argument("--tests", nargs="*", help="merge only these top-level tests")
    arguments = parser.parse_args()

    names = top_tests(arguments.manifest)
    if arguments.tests:
        unknown = sorted(set(arguments.tests) - set(names))
        if unknown:
            print(f"not top-level tests of {arguments.manifest}: {', '.join(unknown)}")
            return 1
        names = arguments.tests
    if not names:
        print("no top-level test to merge")
        return 1

    totals = dict.fromkeys(POINTS, 0)
    problems = []
    for name in names:
        path = Path(arguments.out) / name / REPORT
        try:
            counts, lookups = read_report(path)
        except (OSError, ValueError) as error:
            problems.append(f"{name}: report {path} unreadable ({error})")
            continue
        for point in POINTS:
            totals[point] += counts[point]
        print(f"{name}: {lookups['counted']} of {lookups['lookups']} checked lookups counted, "
              f"{lookups['disagreed']} where the shadow walk disagreed")

    width = max(len(point) for point in POINTS)
    for point in POINTS:
        print(f"{point:<{width}}  {totals[point]}")
    zeros = [point for point in POINTS if not totals[point]]
    for problem in problems:
        print(problem)
    print(f"{len(names)} reports, {len(problems)} missing or unreadable, {len(POINTS)} points, {len(zeros)} at zero"
          + (f": {', '.join(zeros)}" if zeros else ""))
    return 1 if problems or zeros else 0


if __name__ == "__main__":
    sys.exit(main())
