#!/usr/bin/env python3
import argparse
import heapq
import os
import shutil
import subprocess
import sys
import threading
import time
import traceback
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from draw import COLUMNS, ROOT, SHARES, TABLE, is_drawn, leave, locate, read_table

sys.path.insert(0, str(ROOT / "dv"))
from jobslots import JobSlots  # noqa: E402

HERE = Path(__file__).resolve().parent
ENABLED = HERE / "enabled.txt"
PROOFS = HERE / "proofs"
COPIED = ("rtl", "dv", "tools", "sw")
IGNORED = shutil.ignore_patterns("__pycache__", "*.pyc", "results.xml", "sim_build")
MAXIMUM_WAIVERS = 2
MINIMUM_TIMEOUT = 120
TIMEOUT_FACTOR = 5

# results that fail the run unless the row is waived or proved equivalent and survived
FAILING = {"survived", "unbuilt", "gone", "timeout", "error"}


def read_enabled(path):
    units = []
    for line in path.read_text().splitlines():
        unit = line.split("#", 1)[0].strip()
        if unit:
            units.append(unit)
    return units


def make_copy(target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for folder in COPIED:
        if (ROOT / folder).is_dir():
            shutil.copytree(ROOT / folder, target / folder, ignore=IGNORED)


def limit_test_time(copy, test, seconds):
    manifest = copy / "dv" / "tests.txt"
    lines = manifest.read_text().splitlines()
    for index, line in enumerate(lines):
        words = line.split("#", 1)[0].split()
        if words and words[0] == test:
            lines[index] = line.split("#", 1)[0].rstrip() + f" timeout:{seconds}"
    manifest.write_text("\n".join(lines) + "\n")


def run_test(copy, test, seconds=None):
    if seconds:
        limit_test_time(copy, test, seconds)
    command = [sys.executable, "tools/run_cocotb.py", "--manifest", "dv/tests.txt",
               "--known-issues", "dv/known_issues.txt", "--out", "out", "--run", test]
    # a mutant is killed by its first failing test function, so the run stops there
    environment = dict(os.environ, COCOTB_MAX_FAILURES="1")
    start = time.monotonic()
    with open(copy / "run.log", "w") as log:
        subprocess.run(command, cwd=copy, env=environment, stdout=log, stderr=subprocess.STDOUT)
    return judge(copy / "out" / test), time.monotonic() - start


def earlier_clean_run(folder, test):
    """The verdict and time of a run of the test on this tree by make test, or None."""
    if folder is None:
        return None
    verdict = folder / test / "verdict"
    seconds = folder / test / "seconds"
    if not (verdict.is_file() and seconds.is_file()) or verdict.read_text().strip() != "pass":
        return None
    try:
        return ("survived", "test passed"), float(seconds.read_text())
    except ValueError:
        return None


def judge(out):
    """Killed, survived, unbuilt, timeout or error, and a detail, from the test's own records."""
    verdict_file = out / "verdict"
    if not verdict_file.is_file():
        return "error", "the test left no verdict"
    verdict = verdict_file.read_text().strip()
    if verdict == "pass":
        return "survived", "test passed"
    detail = verdict.removeprefix("fail ")
    if detail.startswith("timed out"):
        return "timeout", detail
    if detail.startswith("cannot set up"):
        return "error", detail

    results = out / "results.xml"
    if results.is_file():
        try:
            cases = list(ElementTree.parse(results).getroot().iter("testcase"))
        except ElementTree.ParseError:
            cases = []
        # the test functions after the first failure are not run, and say so
        failed = [case.get("name") for case in cases
                  if any(mark is not None and mark.get("type") != "RegressionTerminated"
                         for mark in (case.find("failure"), case.find("error")))]
        if failed:
            return "killed", "failed " + ", ".join(failed)
        if cases:
            return "killed", "assertion fired: " + detail

    # the testbench started, so the design was built
    log = out / "sim.log"
    if log.is_file() and "cocotb.regression" in log.read_text(errors="replace"):
        return "killed", "simulation stopped: " + detail
    return "unbuilt", detail


def plant(copy, row):
    """Apply the row's fault to a fresh copy. Returns the result and detail that end the run, or None."""
    make_copy(copy)
    number, reason = locate(row, copy)
    if number is None:
        return "gone", reason, ""
    note = f"line moved to {number}, " if number != int(row["line"]) else ""
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    original = lines[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    ending = "\n" if original.endswith("\n") else ""
    lines[number - 1] = indent + row["new"] + ending
    if lines[number - 1] == original:
        return "error", "the fault does not change the line", note
    path.write_text("".join(lines))
    return None, None, note


def run_mutant(row, out_root, seconds):
    result, detail, note = plant(out_root / row["id"], row)
    if result:
        return result, note + detail
    (result, detail), _ = run_test(out_root / row["id"], row["test"], seconds)
    return result, note + detail


def prove(row, out_root, jobs):
    """Run the row's equivalence proof, the clean copy as gold and the mutant as gate."""
    folder = out_root / f"{row['id']}_proof"
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    result, detail, _ = plant(folder / "gate", row)
    if result:
        return False, detail
    make_copy(folder / "gold")
    config = folder / f"{row['id']}.eqy"
    if not (PROOFS / config.name).is_file():
        return False, f"no proof {config.name} in dv/mutants/proofs"
    shutil.copy(PROOFS / config.name, config)
    with open(folder / "eqy.log", "w") as log:
        status = subprocess.run(["eqy", "-f", "-j", str(jobs), config.name], cwd=folder, stdout=log,
                                stderr=subprocess.STDOUT).returncode
    if status == 0:
        return True, "proved equivalent by eqy"
    return False, f"eqy exited with {status}, see {folder / 'eqy.log'}"


def run_jobs(jobs, first, work):
    """Run work(job) on jobs threads, the waiting job of lowest key first, where work returns further
    (key, job) pairs to wait. Returns {job: the error} of every job that raised one."""
    waiting = [(key, job) for key, job in first]
    heapq.heapify(waiting)
    failures = {}
    busy = [0]
    condition = threading.Condition()
    slots = JobSlots()

    def worker():
        while True:
            with condition:
                while not waiting and busy[0]:
                    condition.wait()
                if not waiting:
                    condition.notify_all()
                    return
                busy[0] += 1
            token = slots.take()
            with condition:
                job = heapq.heappop(waiting)[1] if waiting else None
            more = []
            try:
                if job is not None:
                    more = work(job)
            except Exception:
                failures[job] = traceback.format_exc().strip().splitlines()[-1]
            finally:
                slots.give(token)
            with condition:
                for item in more:
                    heapq.heappush(waiting, item)
                busy[0] -= 1
                condition.notify_all()

    threads = [threading.Thread(target=worker) for _ in range(max(1, jobs))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    return failures


def proved_equivalent(row):
    return row["status"].startswith("equivalent")


def record(results):
    """Write killed and survived into the status column; rows that did not build or are gone leave."""
    lines = TABLE.read_text().splitlines()
    for index, line in enumerate(lines):
        fields = line.split("\t")
        if line.startswith("#") or len(fields) != len(COLUMNS) or fields[0] not in results:
            continue
        result, _ = results[fields[0]]
        # A survivor's note stays until the row is killed or waived. A row proved equivalent keeps its
        # status even when killed, because that run fails and the proof must be looked at.
        if fields[-1].startswith("equivalent"):
            continue
        kept = fields[-1].startswith(("waived", "survived"))
        if result == "killed" or (result == "survived" and not kept):
            lines[index] = "\t".join(fields[:-1] + [result])
    TABLE.write_text("\n".join(lines) + "\n")
    leave({key: ("does not build: " if result == "unbuilt" else "line is gone: ") + detail
           for key, (result, detail) in results.items() if result in ("unbuilt", "gone")})


def main():
    parser = argparse.ArgumentParser(description="plant each mutant of the enabled units in a copy and run its test")
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="jobs at once; under make -j the job server's free slots limit them too")
    parser.add_argument("--out", default="build/mutants", help="one copy per mutant below this")
    parser.add_argument("--units", help="comma-separated units instead of the enabled list")
    parser.add_argument("--ids", help="comma-separated mutant ids to run")
    parser.add_argument("--timeout", type=int, help="seconds per mutant instead of a multiple of the clean run")
    parser.add_argument("--record", action="store_true", help="write the results into the table")
    parser.add_argument("--clean-from", metavar="DIR",
                        help="take a test's clean run from make test's folder of this tree where it passed there")
    arguments = parser.parse_args()

    units = arguments.units.split(",") if arguments.units else read_enabled(ENABLED)
    unknown = [unit for unit in units if unit not in SHARES]
    if unknown or not units:
        print(f"error: no units, or not units: {', '.join(unknown)}", file=sys.stderr)
        return 2
    rows = [row for row in read_table() if row["unit"] in units]
    if arguments.ids:
        wanted = set(arguments.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
        missing = wanted - {row["id"] for row in rows}
        if missing:
            print(f"error: no rows {', '.join(sorted(missing))} in the enabled units", file=sys.stderr)
            return 2
    problems = []
    waivers = [row["id"] for row in read_table() if row["status"].startswith("waived")]
    if len(waivers) > MAXIMUM_WAIVERS:
        problems.append(f"{len(waivers)} rows waived ({', '.join(waivers)}), at most {MAXIMUM_WAIVERS} may be")
    for unit in units:
        count = sum(row["unit"] == unit and is_drawn(row) for row in read_table())
        if count < SHARES[unit][1]:
            problems.append(f"{unit} has {count} of its {SHARES[unit][1]} rows, draw the rest")
    if not rows:
        print("error: no mutant rows to run", file=sys.stderr)
        return 2

    out_root = Path(arguments.out).resolve()
    clean_from = Path(arguments.clean_from).resolve() if arguments.clean_from else None
    out_root.mkdir(parents=True, exist_ok=True)
    jobs = max(1, arguments.jobs)

    # Each test first runs clean, so that a failure is the mutant's, and its time sets the limit. A test's
    # mutants start as soon as its clean run ends, those of the slowest clean runs first, so that no core
    # waits for the last clean run or for one long mutant at the end.
    tests = sorted({row["test"] for row in rows}, key=lambda test: -sum(row["test"] == test for row in rows))
    limits = {}
    clean = {}
    results = {}
    proofs = {}

    # A waiver that rests on an equivalence proof holds only while the proof passes. A row proved equivalent
    # must have its proof, and the proof must pass.
    proved_rows = [row for row in rows if proved_equivalent(row)
                   or (row["status"].startswith("waived") and (PROOFS / f"{row['id']}.eqy").is_file())]

    def work(job):
        kind, key = job
        if kind == "proof":
            # under make's job server a proof holds one slot, so it runs one job
            proof_jobs = 1 if JobSlots().shared else max(1, jobs // 2)
            proofs[key] = prove(next(row for row in proved_rows if row["id"] == key), out_root, proof_jobs)
            return []
        if kind == "mutant":
            row = next(row for row in rows if row["id"] == key)
            results[key] = mutant(row)
            return []
        earlier = earlier_clean_run(clean_from, key)
        if earlier:
            (result, detail), seconds = earlier
        else:
            copy = out_root / f"clean_{key}"
            make_copy(copy)
            (result, detail), seconds = run_test(copy, key)
        clean[key] = (result, detail), seconds
        if result == "survived":
            limits[key] = arguments.timeout or max(MINIMUM_TIMEOUT, int(TIMEOUT_FACTOR * seconds))
        return [((2, -seconds, row["id"]), ("mutant", row["id"])) for row in rows if row["test"] == key]

    def mutant(row):
        if row["test"] not in limits:
            return "error", f"{row['test']} fails without a mutant"
        return run_mutant(row, out_root, limits[row["test"]])

    # the proofs take longest, so they start first
    failures = run_jobs(jobs, [((0, number), ("proof", row["id"])) for number, row in enumerate(proved_rows)]
                        + [((1, number), ("clean", test)) for number, test in enumerate(tests)], work)
    for (kind, key), problem in failures.items():
        if kind == "mutant":
            results[key] = "error", problem
        elif kind == "proof":
            proofs[key] = False, problem
        else:
            clean[key] = ("error", problem), 0
            results.update({row["id"]: ("error", f"{key} could not run clean: {problem}")
                            for row in rows if row["test"] == key})
    for test, ((result, detail), seconds) in clean.items():
        if result != "survived":
            problems.append(f"{test} fails without a mutant ({detail})")

    counts = dict.fromkeys(("killed", "survived", "unbuilt", "gone", "timeout", "error"), 0)
    failing = False
    for row in rows:
        result, detail = results[row["id"]]
        counts[result] += 1
        equivalent = proved_equivalent(row)
        accepted = row["status"].startswith("waived") or equivalent
        note = ""
        if row["id"] in proofs:
            proved, proof_detail = proofs[row["id"]]
            note = f" ({proof_detail})"
            if not proved:
                accepted = False
                note = f" ({'equivalence' if equivalent else 'waiver'} void: {proof_detail})"
        elif equivalent:
            accepted = False
            note = " (equivalence void: the proof did not run)"
        if result == "survived" and accepted:
            note = f" ({row['status']})" + note
        elif result == "killed" and equivalent:
            note = " (proved equivalent, but killed now)" + note
        elif result == "killed" and accepted:
            note = " (waived, but killed now)"
        failing = (failing or (result in FAILING and not (result == "survived" and accepted))
                   or (equivalent and result != "survived"))
        print(f"{row['id']} {result} {row['unit']} {row['file']}:{row['line']} {row['kind']} {row['operator']} "
              f"[{row['test']}]{note}: {detail}")

    if arguments.record:
        record(results)
    for problem in problems:
        print(f"error: {problem}")
    others = [f"{words}: {counts[key]}" for key, words in
              (("unbuilt", "did not build"), ("gone", "line gone"), ("timeout", "timed out"),
               ("error", "could not run")) if counts[key]]
    if others:
        print(", ".join(others))
    print(f"{counts['killed']} killed, {counts['survived']} survived")
    return 1 if failing or problems else 0


if __name__ == "__main__":
    sys.exit(main())
