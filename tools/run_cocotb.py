#!/usr/bin/env python3
import argparse
import fcntl
import hashlib
import json
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DEFAULT_TIMEOUT = 900
BUILD_TIMEOUT = 3600
TIMESCALE = "1ns/1ps"
# compilers of a two-state model with Verilator's options and cocotb's Verilator harness
COMPILERS = {"verilator": ["verilator"], "poppy-verilate": ["poppy", "verilate"]}
# a Verilator model that at least this many rows share has its hot code optimized
OPTIMIZED_ROWS = 5


class ManifestError(Exception):
    pass


def read_rows(path):
    rows = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if text:
            rows.append((f"{path}:{number}", text.split(), text))
    return rows


def read_manifest(path):
    tests = {}
    for where, words, _ in read_rows(path):
        if len(words) < 5:
            raise ManifestError(f"{where}: need name, toplevel, file lists, test module and seed")
        name, toplevel, files, module, seed = words[:5]
        if name in tests:
            raise ManifestError(f"{where}: test {name} is listed twice")
        if not seed.isdigit():
            raise ManifestError(f"{where}: seed {seed} is not a number")
        test = {
            "name": name,
            "toplevel": toplevel,
            "files": files.split(","),
            "module": module,
            "seed": int(seed),
            "parameters": [],
            "defines": [],
            "env": {},
            "filter": None,
            "timeout": DEFAULT_TIMEOUT,
            "random_init": False,
            "netlist": False,
        }
        for word in words[5:]:
            if word.startswith("+define+"):
                test["defines"].append(word[len("+define+"):])
            elif word.startswith("env:") and "=" in word:
                key, value = word[4:].split("=", 1)
                test["env"][key] = value
            elif word.startswith("filter:"):
                test["filter"] = word[len("filter:"):]
            elif word.startswith("timeout:") and word[8:].isdigit():
                test["timeout"] = int(word[8:])
            elif word == "random-init":
                test["random_init"] = True
            elif word == "netlist":
                test["netlist"] = True
            elif "=" in word and not word.startswith(("-", "+")):
                test["parameters"].append(word)
            else:
                raise ManifestError(f"{where}: cannot read option {word}")
        tests[name] = test
    return tests


def read_known_issues(path, tests):
    issues = {}
    if not Path(path).exists():
        return issues
    for where, words, text in read_rows(path):
        name = words[0]
        if name not in tests:
            raise ManifestError(f"{where}: {name} is not a test of the manifest")
        if len(words) < 2:
            raise ManifestError(f"{where}: {name} has no reason")
        issues[name] = text.split(None, 1)[1]
    return issues


def cocotb_config(*words):
    """What cocotb-config prints for these words, from its module in this process rather than four
    interpreters started per test."""
    from cocotb_tools import config

    if words == ("--python-bin",):
        return Path(sys.executable).as_posix()
    if words == ("--libpython",):
        path = config.find_libpython.find_libpython()
        if path is None:
            raise RuntimeError("cocotb finds no libpython")
        return Path(path).as_posix()
    if words == ("--pygpi-entry-point",):
        return config.pygpi_entry_point()
    if words[0] == "--lib-name-path":
        return config.lib_name_path(*words[1:]).as_posix()
    if words == ("--lib-dir",):
        return config.libs_dir.as_posix()
    if words == ("--share",):
        return config.share_dir.as_posix()
    raise ValueError(f"no cocotb-config answer for {words}")


def test_environment(test, out_dir):
    environment = dict(os.environ)
    for key in ("COCOTB_TESTCASE", "COCOTB_TEST_FILTER", "COCOTB_TEST_MODULES",
                "COCOTB_TOPLEVEL", "COCOTB_RESULTS_FILE", "COCOTB_RANDOM_SEED"):
        environment.pop(key, None)

    module = test["module"]
    python_path = [str(ROOT / "dv")]
    if module.endswith(".py"):
        module_path = ROOT / module
        python_path.insert(0, str(module_path.parent))
        module = module_path.stem
    if environment.get("PYTHONPATH"):
        python_path.append(environment["PYTHONPATH"])

    environment.update({
        "PYTHONPATH": os.pathsep.join(python_path),
        "PYTHONDONTWRITEBYTECODE": "1",
        "COCOTB_TEST_MODULES": module,
        "COCOTB_TOPLEVEL": test["toplevel"],
        "COCOTB_RANDOM_SEED": str(test["seed"]),
        "COCOTB_RESULTS_FILE": str(out_dir / "results.xml"),
        "TEST_BUILD_DIR": str(out_dir),
        "PYGPI_PYTHON_BIN": cocotb_config("--python-bin"),
        "GPI_USERS": cocotb_config("--libpython") + ";" + cocotb_config("--pygpi-entry-point"),
    })
    if test["filter"]:
        environment["COCOTB_TEST_FILTER"] = test["filter"]
    environment.update(test["env"])
    return environment


def source_words(test):
    words = []
    for item in test["files"]:
        if not (ROOT / item).is_file():
            raise FileNotFoundError(f"{item} does not exist")
        words += ["-f", item] if item.endswith(".f") else [item]
    return words


def poppy_commands(test, out_dir):
    # one simulation thread: the tests run side by side on every core, and a second thread cost 4% more CPU
    # time on a top-level test
    command = ["poppy", "sim", *source_words(test), "--top", test["toplevel"], "--threads", "1",
               "--timescale", TIMESCALE, "--seed", str(test["seed"]),
               "-vpi", cocotb_config("--lib-name-path", "vpi", "icarus")]
    for parameter in test["parameters"]:
        command += ["-G", parameter]
    for define in test["defines"]:
        command += ["-D", define]
    if test["random_init"]:
        command += [f"--two-state=random:{test['seed']}", "--two-state-module", test["toplevel"]]
    return [command]


def list_sources(item, seen):
    """Every file that a list or source names, with the folders it adds to the include path."""
    path = ROOT / item
    if path in seen:
        return
    seen.add(path)
    if not item.endswith(".f"):
        return
    for line in path.read_text().splitlines():
        word = line.split("//", 1)[0].strip()
        if not word:
            continue
        if word.startswith("+incdir+"):
            for folder in word[len("+incdir+"):].split("+"):
                if folder:
                    seen.update(file for file in (ROOT / folder).iterdir() if file.is_file())
        elif word.startswith("-f "):
            list_sources(word[3:].strip(), seen)
        elif not word.startswith(("-", "+")):
            list_sources(word, seen)


# Every signal that VPI can read is kept as it stands in the source, which holds back Verilator's optimizations:
# with every signal of om_top readable, its coverage model took twice the CPU time to build. The top-level
# tests read the ports, the RAM arrays and the few signals inside that are listed here; the unit tests read any
# signal of their units, which are small.
READABLE = {
    "om_top": {
        "om_top": ["*"],
        "om_mem": ["mem_scrub_pass"],
        "om_dir": ["dir_scrub_pass"],
        "om_spt": ["spt_scrub_pass"],
        "om_ecmp": ["ecmp_scrub_pass"],
        "om_acl": ["acl_scrub_pass"],
        "om_mem_level": ["tile_read", "scrub_grant", "scrub_req_tile", "posted_head_valid", "posted_tile"],
    },
}
PUBLIC_CONFIG = """`verilator_config
public_flat_rw -module "om_ram_sp" -var "mem"
public_flat_rw -module "om_ram_dp" -var "mem"
public_flat_rw -module "om_csr" -var "cnt_low_q"
public_flat_rw -module "om_csr" -var "cnt_high_q"
public_flat_rw -module "om_csr" -var "cnt_carry_q"
"""
INPUT_PORT = re.compile(r"^\s*input\s+(?:wire\s+|reg\s+|logic\s+)?(?:signed\s+)?(?:\[[^\]]*\]\s*)?(\w+)", re.M)
PORT_DECLARATION = re.compile(r"^\s*(input|output)\s+(?:wire\s+|reg\s+)?(?:\[[^\]]*\]\s*)?(\w+)\s*;", re.M)
HEADER_CHARS = 1 << 20


def netlist_config(test):
    # A netlist declares its ports after the header. Only they are made visible, so that the model of a large
    # netlist keeps none of its inner nets for VPI.
    sources = set()
    for item in test["files"]:
        list_sources(item, sources)
    ports = []
    for path in sorted(sources):
        if path.suffix not in (".v", ".sv"):
            continue
        with open(path, errors="replace") as source:
            text = source.read(HEADER_CHARS)
        match = re.search(rf"^module\s+{test['toplevel']}\b", text, re.M)
        if match:
            ports = PORT_DECLARATION.findall(text, match.end())
            break
    if not any(kind == "input" for kind, _ in ports):
        raise OSError(f"no input ports of {test['toplevel']} found in the netlist")
    access = {"input": "public_flat_rw", "output": "public_flat_rd"}
    return "`verilator_config\n" + "".join(
        f'{access[kind]} -module "{test["toplevel"]}" -var "{name}"\n' for kind, name in ports)


def public_config(test):
    if test["netlist"]:
        return netlist_config(test)
    # Verilator evaluates the logic behind a writable signal on every call of the model, as for an input, so
    # only the top level's inputs, the RAM arrays that the backdoor flips and the counters that the register
    # test presets are writable.
    sources = set()
    for item in test["files"]:
        list_sources(item, sources)
    inputs = []
    for path in sorted(sources):
        if path.suffix in (".v", ".sv"):
            text = path.read_text(errors="replace")
            match = re.search(rf"^module\s+{test['toplevel']}\b(.*?)\);", text, re.M | re.S)
            if match:
                inputs = INPUT_PORT.findall(match.group(1))
                break
    if not inputs:
        raise OSError(f"no input ports found for {test['toplevel']}")
    readable = READABLE.get(test["toplevel"], {"*": ["*"]})
    return PUBLIC_CONFIG + "".join(
        f'public_flat_rd -module "{module}" -var "{name}"\n' for module, names in readable.items()
        for name in names) + "".join(
        f'public_flat_rw -module "{test["toplevel"]}" -var "{name}"\n' for name in inputs)


def jobserver():
    """True where the caller is make -j with a job server that the model build may join."""
    flags = os.environ.get("MAKEFLAGS", "")
    return os.environ.get("MODEL_BUILD_JOBSERVER") == "1" and "--jobserver-auth" in flags


def verilator_build(test, coverage, public_config, compiler="verilator", rows=1):
    library_dir = cocotb_config("--lib-dir")
    # Under a job server the compile jobs take its slots, so the build sets no count of its own.
    count = len(os.sched_getaffinity(0))
    if os.environ.get("MODEL_BUILD_JOBS", "").isdigit():
        count = min(count, int(os.environ["MODEL_BUILD_JOBS"]))
    jobs = [] if jobserver() else ["-j", str(count)]
    build = [*COMPILERS[compiler], "--cc", "--exe", "--build", *jobs, "--vpi", str(public_config),
             "--prefix", "Vtop", "-o", "Vtop",
             "--top-module", test["toplevel"], "--timescale", TIMESCALE,
             "--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique",
             "-LDFLAGS", f"-Wl,-rpath,{library_dir} -L{library_dir} -lcocotbvpi_verilator"]
    if coverage:
        build += ["--coverage-line", "--coverage-user"]
    if compiler == "verilator":
        # The RTL has no delays or waits, and the testbench keeps time through VPI, so the model is built
        # without Verilator's timing scheduler, whose coroutines took five sixths of the build time of om_top.
        # The hot code is compiled with -O1 rather than Verilator's -Os: it took a quarter less compile time for
        # the same run time and the same coverage. -O0 took another 40% off the build of om_top but half as long
        # again to run a test, so only a model that few rows run takes -O0.
        level = "-O1" if rows >= OPTIMIZED_ROWS else "-O0"
        # The sources are compiled in one file per job slot (as Verilator does by itself when it is given -j),
        # since a file per class took a tenth more CPU time, most of it in reading the same headers again.
        build += ["--no-timing", "--output-groups", str(count), "-MAKEFLAGS", f"OPT_FAST={level}"]
    else:
        build.append("--timing")
    if shutil.which("ccache"):
        # the run-time library is the same in every model, so all but the first build find it in the cache
        build += ["-MAKEFLAGS", "OBJCACHE=ccache"]
    for parameter in sorted(test["parameters"]):
        build.append("-G" + parameter)
    for define in sorted(test["defines"]):
        build.append("+define+" + define)
    build += source_words(test)
    build.append(cocotb_config("--share") + "/lib/verilator/verilator.cpp")
    return build


def model_key(test, coverage, compiler="verilator"):
    """Folder name of a Verilator model: tests that share toplevel, lists, parameters and defines share it."""
    text = json.dumps([test["toplevel"], test["files"], sorted(test["parameters"]),
                       sorted(test["defines"]), coverage] + ([] if compiler == "verilator" else [compiler]))
    return f"{test['toplevel']}-{hashlib.sha1(text.encode()).hexdigest()[:10]}"


def stamp_words(command):
    words = []
    skip = 0
    for index, word in enumerate(command):
        if skip:
            skip -= 1
        elif word in ("-j", "--output-groups"):
            skip = 1
        elif word == "-MAKEFLAGS" and command[index + 1] == "OBJCACHE=ccache":
            skip = 1
        else:
            words.append(word)
    return words


def model_fingerprint(command, test):
    digest = hashlib.sha1(json.dumps(command).encode())
    sources = set()
    for item in test["files"]:
        list_sources(item, sources)
    for path in sorted(sources):
        digest.update(str(path.relative_to(ROOT) if path.is_relative_to(ROOT) else path).encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()


def model_rows(tests, coverage, compiler="verilator"):
    """One row per distinct model, those with the most source files first, so that the largest builds start
    first."""
    chosen = {}
    for test in tests.values():
        chosen.setdefault(model_key(test, coverage, compiler), test)
    sizes = {}
    for key, test in chosen.items():
        sources = set()
        for item in test["files"]:
            list_sources(item, sources)
        sizes[key] = len(sources)
    return [chosen[key]["name"] for key in sorted(chosen, key=lambda key: -sizes[key])]


def shared_rows(tests, test, coverage, compiler):
    """How many rows of the list run the model of this test."""
    key = model_key(test, coverage, compiler)
    return sum(1 for other in tests.values() if model_key(other, coverage, compiler) == key)


def build_model(test, model_root, coverage, log, compiler="verilator", rows=1):
    """Build the model once per key and fingerprint; a waiting test reuses what the first one built."""
    model_dir = model_root / model_key(test, coverage, compiler)
    model_dir.mkdir(parents=True, exist_ok=True)
    config_path = model_dir / "public.vlt"
    config_text = public_config(test)
    command = verilator_build(test, coverage, config_path, compiler, rows)
    with open(model_dir / "lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        config_path.write_text(config_text)
        # neither the number of compile jobs nor the cache changes the model, so a model built with other jobs
        # or without the cache is reused
        fingerprint = model_fingerprint(stamp_words(command) + [config_text], test)
        stamp = model_dir / "stamp"
        binary = model_dir / "obj" / "Vtop"
        log.write(f"model {model_dir.relative_to(ROOT) if model_dir.is_relative_to(ROOT) else model_dir}\n")
        if stamp.is_file():
            state, _, recorded = stamp.read_text().partition(" ")
            if recorded.strip() == fingerprint:
                if state == "ok" and binary.is_file():
                    log.write("model is up to date\n")
                    return binary, None
                if state == "failed":
                    return None, "model failed to build (see its build.log)"
        stamp.unlink(missing_ok=True)
        with open(model_dir / "build.log", "w") as build_log:
            # Outside a job server that it is meant to join, a build started under make -j would share the
            # caller's job slots, which the waiting tests hold, and compile one file at a time.
            environment = {key: value for key, value in os.environ.items()
                           if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
            if jobserver():
                # only the job server is passed on, not the caller's other flags (such as -n)
                environment["MAKEFLAGS"] = " ".join(
                    word for word in os.environ["MAKEFLAGS"].split()
                    if word.startswith(("-j", "--jobserver-auth=")))
            status = run_logged(command + ["-Mdir", str(model_dir / "obj")], environment, build_log,
                                BUILD_TIMEOUT)
        if status is None:
            return None, f"model build timed out after {BUILD_TIMEOUT} s"
        if status < 0:
            # a build stopped by a signal is left unrecorded, so the next test builds again
            return None, f"model build stopped by signal {-status}"
        if status != 0 or not binary.is_file():
            stamp.write_text(f"failed {fingerprint}\n")
            return None, f"{command[0]} exited with {status}" + first_error(model_dir / "build.log", 0)
        stamp.write_text(f"ok {fingerprint}\n")
        return binary, None


def verilator_run(test, binary, out_dir, coverage):
    run = [str(binary), f"+verilator+seed+{test['seed'] or 1}"]
    if test["random_init"]:
        run.append("+verilator+rand+reset+2")
    if coverage:
        run.append(f"+verilator+coverage+file+{out_dir / 'coverage.dat'}")
    return run


ERROR_LINE = re.compile(r"^\s*(%?error|fatal)|\berror:", re.IGNORECASE)


def first_error(log_path, start):
    with open(log_path, errors="replace") as log:
        log.seek(start)
        for line in log:
            if ERROR_LINE.search(line):
                return ": " + line.strip()[:160]
    return ""


def run_logged(command, environment, log, deadline):
    log.write("$ " + shlex.join(command) + "\n")
    log.flush()
    process = subprocess.Popen(command, cwd=ROOT, env=environment, stdout=log,
                               stderr=subprocess.STDOUT, start_new_session=True)
    try:
        return process.wait(timeout=deadline)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return None


def judge_results(path):
    if not path.is_file():
        return "no results file"
    try:
        root = ElementTree.parse(path).getroot()
    except ElementTree.ParseError as error:
        return f"results file unreadable ({error})"
    cases = list(root.iter("testcase"))
    if not cases:
        return "no test ran"
    problems = []
    for case in cases:
        for kind in ("failure", "error", "skipped"):
            mark = case.find(kind)
            if mark is not None:
                message = (mark.get("message") or kind).splitlines()[0][:160]
                problems.append(f"{case.get('name')} {kind}: {message}")
    if problems:
        return f"{len(problems)} of {len(cases)} failed: " + "; ".join(problems)
    return None


def run_test(test, out_dir, simulator, coverage, model_root, rows=1):
    out_dir.mkdir(parents=True, exist_ok=True)
    results = out_dir / "results.xml"
    results.unlink(missing_ok=True)
    (out_dir / "coverage.dat").unlink(missing_ok=True)
    with open(out_dir / "sim.log", "w") as log:
        try:
            environment = test_environment(test, out_dir)
            if simulator == "poppy":
                commands = poppy_commands(test, out_dir)
            else:
                binary, problem = build_model(test, model_root, coverage, log, simulator, rows)
                if problem:
                    return problem
                commands = [verilator_run(test, binary, out_dir, coverage)]
        except (OSError, subprocess.CalledProcessError) as error:
            return f"cannot set up: {error}"
        for command in commands:
            start = log.tell()
            status = run_logged(command, environment, log, test["timeout"])
            if status is None:
                return f"timed out after {test['timeout']} s"
            if status != 0:
                return f"{Path(command[0]).name} exited with {status}" + first_error(log.name, start)
    problem = judge_results(results)
    if problem is None and coverage and not (out_dir / "coverage.dat").is_file():
        problem = "no coverage file"
    return problem


def summarize(tests, issues, out_root):
    passed = failed = 0
    blocking = False
    for name in tests:
        verdict_file = out_root / name / "verdict"
        verdict = verdict_file.read_text().strip() if verdict_file.is_file() else "fail no verdict"
        ok = verdict == "pass"
        note = f" (known issue: {issues[name]})" if name in issues else ""
        if ok:
            passed += 1
            print(f"PASS {name}" + (" (listed as a known issue)" if note else ""))
        else:
            failed += 1
            blocking = blocking or not note
            print(f"FAIL {name}: {verdict.removeprefix('fail ')}{note}")
    print(f"{passed} passed, {failed} failed")
    return 1 if blocking or passed + failed == 0 else 0


def main():
    parser = argparse.ArgumentParser(description="cocotb tests on the simulator, judged from results.xml")
    parser.add_argument("--manifest", default="dv/tests.txt")
    parser.add_argument("--known-issues", default="dv/known_issues.txt")
    parser.add_argument("--out", default="build/test", help="one folder per test below this")
    parser.add_argument("--simulator", choices=("poppy", *COMPILERS), default="poppy")
    parser.add_argument("--coverage", action="store_true", help="Verilator line, branch and user coverage")
    parser.add_argument("--models", default="build/models", help="Verilator models, one folder per build")
    parser.add_argument("--seed", type=int, help="replace the manifest's seed")
    action = parser.add_mutually_exclusive_group(required=True)
    action.add_argument("--list", action="store_true", help="print the test names")
    action.add_argument("--run", metavar="NAME", help="run one test and write its verdict")
    action.add_argument("--summary", action="store_true", help="count the verdicts")
    action.add_argument("--list-models", action="store_true",
                        help="print one test name per model that the simulator builds, the largest first")
    action.add_argument("--build", metavar="NAME", help="build the model of one test without running it")
    action.add_argument("--list-model-of", action="store_true",
                        help="print each test with the test of --list-models whose model it runs")
    arguments = parser.parse_args()

    out_root = Path(arguments.out).resolve()
    model_root = Path(arguments.models).resolve()
    try:
        tests = read_manifest(Path(arguments.manifest).resolve())
        issues = read_known_issues(Path(arguments.known_issues).resolve(), tests)
    except (OSError, ManifestError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 2
    os.chdir(ROOT)

    if arguments.list:
        print("\n".join(tests))
        return 0 if tests else 2
    if arguments.summary:
        return summarize(tests, issues, out_root)
    if arguments.list_models:
        if arguments.simulator not in COMPILERS:
            print(f"error: {arguments.simulator} runs without a model build", file=sys.stderr)
            return 2
        print("\n".join(model_rows(tests, arguments.coverage, arguments.simulator)))
        return 0
    if arguments.list_model_of:
        if arguments.simulator not in COMPILERS:
            print(f"error: {arguments.simulator} runs without a model build", file=sys.stderr)
            return 2
        builders = {model_key(tests[name], arguments.coverage, arguments.simulator): name
                    for name in model_rows(tests, arguments.coverage, arguments.simulator)}
        for name, test in tests.items():
            print(f"{name}={builders[model_key(test, arguments.coverage, arguments.simulator)]}")
        return 0
    if arguments.build:
        test = tests.get(arguments.build)
        if test is None or arguments.simulator not in COMPILERS:
            print(f"error: no model of {arguments.build} to build with {arguments.simulator}", file=sys.stderr)
            return 2
        model_root.mkdir(parents=True, exist_ok=True)
        log_path = model_root / f"{model_key(test, arguments.coverage, arguments.simulator)}.log"
        with open(log_path, "w") as log:
            try:
                _, problem = build_model(test, model_root, arguments.coverage, log, arguments.simulator,
                                         shared_rows(tests, test, arguments.coverage, arguments.simulator))
            except (OSError, subprocess.CalledProcessError) as error:
                problem = f"cannot set up: {error}"
        print(("BUILT " if problem is None else "FAIL ") + test["name"] + ("" if problem is None else f": {problem}"))
        return 0 if problem is None else 1

    test = tests.get(arguments.run)
    if test is None:
        print(f"error: {arguments.run} is not in {arguments.manifest}", file=sys.stderr)
        return 2
    if arguments.seed is not None:
        test["seed"] = arguments.seed
    out_dir = out_root / test["name"]
    (out_dir / "verdict").unlink(missing_ok=True)
    (out_dir / "seconds").unlink(missing_ok=True)
    start = time.monotonic()
    rows = 1
    if arguments.simulator in COMPILERS:
        rows = shared_rows(tests, test, arguments.coverage, arguments.simulator)
    problem = run_test(test, out_dir, arguments.simulator, arguments.coverage, model_root, rows)
    verdict = "pass" if problem is None else f"fail {problem}"
    (out_dir / "seconds").write_text(f"{time.monotonic() - start:.1f}\n")
    (out_dir / "verdict").write_text(verdict + "\n")
    print(("PASS " if problem is None else "FAIL ") + test["name"] + ("" if problem is None else f": {problem}"))
    return 0 if problem is None else 1


if __name__ == "__main__":
    sys.exit(main())
