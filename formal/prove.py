#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


def sections(text):
    found, name = {}, None
    for line in text.splitlines():
        heading = re.fullmatch(r"\[(\w+)\]\s*", line)
        if heading:
            name = heading.group(1)
            found[name] = []
        elif name and line.strip():
            found[name].append(line.strip())
    return found


def option(lines, key, task):
    value = None
    for line in lines:
        scoped = re.fullmatch(r"(\w+):\s*(\w+)\s+(\S+)", line)
        plain = re.fullmatch(r"(\w+)\s+(\S+)", line)
        if scoped and scoped.group(1) == task and scoped.group(2) == key:
            value = scoped.group(3)
        elif plain and plain.group(1) == key and value is None:
            value = plain.group(2)
    return value


def jobs(folder):
    for path in sorted(folder.glob("*.sby")):
        parts = sections(path.read_text())
        for task in parts.get("tasks", [None]):
            mode = option(parts.get("options", []), "mode", task)
            depth = option(parts.get("options", []), "depth", task)
            yield path, task, mode, depth


def run(path, task, mode, depth, out, timeout):
    name = path.stem + (f"_{task}" if task else "")
    command = ["sby", "-f", str(path.relative_to(ROOT)), "-d", str(out / name)] + ([task] if task else [])
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
        status = re.findall(r"DONE \((\w+), rc=\d+\)", result.stdout)
        status = status[-1] if status else "ERROR"
    except subprocess.TimeoutExpired:
        status = "TIMEOUT"
    if status == "PASS" and mode == "prove":
        return name, "proved", True
    if status == "PASS" and mode == "bmc":
        return name, f"bounded: no failure up to depth {depth}", True
    return name, f"not proved ({status}, mode {mode})", False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/formal")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)), help="proofs at once")
    args = parser.parse_args()
    out = ROOT / args.out
    out.mkdir(parents=True, exist_ok=True)
    todo = list(jobs(ROOT / "formal"))
    if not todo:
        print("no proof found in formal/")
        return 1
    # the bounded proofs take longest, so they start first
    order = sorted(range(len(todo)), key=lambda index: (todo[index][2] != "bmc", index))
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        proved = pool.map(lambda job: run(*job, out, args.timeout), [todo[index] for index in order])
        done = dict(zip(order, proved))
    results = [done[index] for index in range(len(todo))]
    proved = bounded = failed = 0
    for name, verdict, ok in results:
        print(f"{name}: {verdict}")
        proved += ok and verdict == "proved"
        bounded += ok and verdict != "proved"
        failed += not ok
    print(f"{proved} proved, {bounded} bounded, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
