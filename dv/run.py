#!/usr/bin/env python3
"""Build and run the self-checking Verilator tests listed in dv/**/manifest.toml."""

import argparse
import glob
import hashlib
import os
import queue
import re
import shlex
import subprocess
import sys
import threading
import time
import tomllib

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
LOCKS = {}
BUILT = set()
SETTLED = threading.Condition()
STOP = threading.Event()
COVERAGE = False
RELATIVE = False
BUILD_ONLY = False
STOP_ON_FAIL = False
DROP = []
ADD = []
EXTRA_VFLAGS = []
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-initial", "unique", "--x-assign", "unique", "-O2",
    "-CFLAGS", "-O1", "--build-jobs", str(os.cpu_count() or 2),
]


def load_tests():
    tests = []
    pattern = os.path.join(ROOT, "dv", "**", "manifest.toml")
    for path in sorted(glob.glob(pattern, recursive=True)):
        with open(path, "rb") as handle:
            for entry in tomllib.load(handle).get("test", []):
                entry["dir"] = os.path.dirname(path)
                tests.append(entry)
    return tests


def model(entry):
    return (entry["top"], str(entry.get("filelists")), str(entry.get("files")),
            str(entry.get("vflags")))


def settle(entry):
    with SETTLED:
        BUILT.add(model(entry))
        SETTLED.notify_all()


def expand(item, build):
    return item.replace("{root}", ROOT).replace("{build}", build)


def sources(entry, build):
    files = []
    for item in entry.get("filelists", []):
        with open(os.path.join(ROOT, item)) as handle:
            for line in handle:
                line = line.split("//")[0].strip()
                if line:
                    files.append(os.path.join(ROOT, line))
    files += [os.path.join(ROOT, item) for item in entry.get("files", [])]
    files = [item for item in files if not any(re.search(drop, item) for drop in DROP)]
    files += [os.path.abspath(item) for item in ADD]
    return [expand(item, build) for item in files]


def run(cmd, log, cwd):
    log.write("$ " + " ".join(shlex.quote(part) for part in cmd) + "\n")
    log.flush()
    return subprocess.run(cmd, stdout=log, stderr=subprocess.STDOUT, cwd=cwd).returncode


def one(entry, python, build_root):
    started = time.monotonic()
    # A worker can take the next test before the failure is seen, so a
    # stopped run skips it here.
    if STOP.is_set():
        entry["seconds"] = 0
        settle(entry)
        return entry, "SKIPPED"
    try:
        entry, verdict = attempt(entry, python, build_root)
    except OSError as error:
        verdict = f"FAIL (runner: {error})"
    finally:
        settle(entry)
    entry["seconds"] = time.monotonic() - started
    if STOP_ON_FAIL and verdict != "PASS" and not entry.get("known_issue"):
        # A worker may be waiting for a model that will now never be built.
        with SETTLED:
            STOP.set()
            SETTLED.notify_all()
    return entry, verdict


def attempt(entry, python, build_root):
    build = os.path.join(build_root, entry["name"])
    os.makedirs(build, exist_ok=True)
    with open(os.path.join(build, "run.log"), "w") as log:
        for gen in entry.get("gen", []):
            cmd = [python] + [expand(part, build) for part in shlex.split(gen)]
            if run(cmd, log, ROOT) != 0:
                return entry, "FAIL (generator)"
        cmd = ["verilator"] + VERILATOR_FLAGS + ["--top-module", entry["top"], "-o", "sim"]
        if COVERAGE:
            # Verilator puts every cover point of a module in one function, which
            # gcc takes hours over for tb_top unless it is split.
            cmd += ["--coverage-line", "--coverage-user", "--output-split-cfuncs", "500",
                    os.path.join(ROOT, "dv", "coverage.vlt")]
        files = sources(entry, build)
        # Relative names keep the model's text the same in every copy of the
        # tree, so a compiler cache can serve the modules a mutant leaves alone.
        if RELATIVE:
            files = [os.path.relpath(item, ROOT) if item.startswith(ROOT + os.sep) else item
                     for item in files]
        cmd += ["-I" + ("rtl" if RELATIVE else os.path.join(ROOT, "rtl"))]
        cmd += entry.get("vflags", []) + EXTRA_VFLAGS + files
        # Tests with the same sources share one model.
        digest = hashlib.sha1(" ".join(cmd).replace(build, "").encode())
        # Included files are not listed, so the test's own folder counts too.
        included = sorted(glob.glob(os.path.join(entry["dir"], "*.sv*")))
        for path in sources(entry, build) + included:
            with open(path, "rb") as handle:
                digest.update(handle.read())
        key = digest.hexdigest()[:12]
        obj = os.path.join(os.path.dirname(build), "obj-" + key)
        with LOCKS.setdefault(key, threading.Lock()):
            if not os.path.exists(os.path.join(obj, "sim")):
                if run(cmd + ["-Mdir", obj], log, ROOT) != 0:
                    return entry, "FAIL (build)"
        settle(entry)
        if BUILD_ONLY:
            return entry, "PASS"
        sim = [os.path.join(obj, "sim"), "+verilator+rand+reset+2",
               "+verilator+coverage+file+" + os.path.join(build, "coverage.dat"),
               "+build=" + build] + [expand(arg, build) for arg in entry.get("plusargs", [])]
        # The coverage counters slow every test, so its wall-clock guard doubles.
        limit = entry.get("timeout", 600) * (2 if COVERAGE else 1)
        try:
            log.write("$ " + " ".join(sim) + "\n")
            log.flush()
            result = subprocess.run(sim, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                    cwd=build, timeout=limit, text=True)
        except subprocess.TimeoutExpired:
            return entry, "FAIL (wall-clock time-out)"
        log.write(result.stdout)
        passed = result.returncode == 0 and "TEST PASSED" in result.stdout \
            and "TEST FAILED" not in result.stdout and "%Error" not in result.stdout
        return entry, "PASS" if passed else "FAIL"


def main():
    global ROOT
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*", help="run only these tests")
    parser.add_argument("--python", default=sys.executable)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "tests"))
    parser.add_argument("-j", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--stop-on-fail", action="store_true",
                        help="start no further test after the first failure")
    parser.add_argument("--in-order", action="store_true",
                        help="start the named tests in the order given")
    parser.add_argument("--root", help="source tree to build from (a mutant copy)")
    parser.add_argument("--relative", action="store_true",
                        help="give Verilator source names relative to the tree")
    parser.add_argument("--build-only", action="store_true", help="build the models, run nothing")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and cover-bin coverage")
    # Gate-level runs swap a unit's RTL for its netlist and the cell models.
    parser.add_argument("--drop", action="append", default=[],
                        help="leave out every source whose path matches this expression")
    parser.add_argument("--add", action="append", default=[], help="add this source file")
    parser.add_argument("--vflag", action="append", default=[], help="add this Verilator flag")
    args = parser.parse_args()
    global COVERAGE, RELATIVE, BUILD_ONLY, STOP_ON_FAIL
    STOP_ON_FAIL = args.stop_on_fail
    COVERAGE = args.coverage
    RELATIVE = args.relative
    BUILD_ONLY = args.build_only
    DROP.extend(args.drop)
    ADD.extend(args.add)
    EXTRA_VFLAGS.extend(args.vflag)
    args.build = os.path.abspath(args.build)
    # Generators run from the source tree, which for a mutant is a copy without the venv.
    if os.sep in args.python:
        args.python = os.path.abspath(args.python)
    if args.root:
        ROOT = os.path.abspath(args.root)
    tests = [t for t in load_tests() if not args.names or t["name"] in args.names]
    # One test of every model first, so that every build starts early, then
    # the rest by time-out, longest first, so that the long runs do not trail.
    first, rest, seen = [], [], set()
    for entry in tests:
        (rest if model(entry) in seen else first).append(entry)
        seen.add(model(entry))
    rest.sort(key=lambda entry: -entry.get("timeout", 600))
    tests = first + rest
    if args.in_order:
        tests.sort(key=lambda entry: args.names.index(entry["name"]))
    if not tests:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1

    # WORKERS
    # A worker passes over a test whose model another worker is still
    # building and takes the next one that it can start.
    pending = list(tests)
    started = set()
    results = queue.Queue()

    def take():
        with SETTLED:
            while pending and not STOP.is_set():
                for index, entry in enumerate(pending):
                    if model(entry) in BUILT or model(entry) not in started:
                        started.add(model(entry))
                        return pending.pop(index)
                SETTLED.wait()
        return None

    def work():
        try:
            while (entry := take()) is not None:
                try:
                    results.put(one(entry, args.python, args.build))
                except Exception as error:
                    settle(entry)
                    results.put((entry, f"FAIL (runner: {error})"))
        finally:
            results.put(None)

    workers = [threading.Thread(target=work) for _ in range(min(args.j, len(tests)))]
    for worker in workers:
        worker.start()

    # RESULTS
    passed = failed = known = 0
    running = len(workers)
    while running:
        item = results.get()
        if item is None:
            running -= 1
            continue
        entry, verdict = item
        if verdict == "SKIPPED" or (failed and args.stop_on_fail):
            continue
        note = ""
        if entry.get("known_issue") and verdict != "PASS":
            known += 1
            note = " (known issue, not counted)"
        elif verdict == "PASS":
            passed += 1
        else:
            failed += 1
        entry.setdefault("seconds", 0)
        print(f"{verdict:28s} {entry['name']:40s} {entry['seconds']:5.0f} s{note}", flush=True)
        if failed and args.stop_on_fail:
            with SETTLED:
                pending.clear()
                SETTLED.notify_all()
    print(f"known issues failing: {known}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
