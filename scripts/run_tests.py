#!/usr/bin/env python3
"""Run the simulation tests listed in dv/**/tests.txt.

Each non-comment line of a tests.txt holds key=value words:
  name=NAME top=MODULE files=FILELIST seed=N [test=FILE] [prep=CMD] [post=CMD] [args=PLUSARGS]
  [known=REASON]
{build} in prep, post and args stands for the test's build folder. test= names the file of a
top-level test under dv/tb/tests/, whose localparams are passed to the testbench as plusargs
(BUDGET as +budget=N, and so on) after the test's own args, which therefore take precedence. A
filelist that lists such a file beside one -f line is read the same way.

Every testbench is compiled once, by the first of its tests, and its other tests start from that
build once the first has finished. A test passes when prep, the simulation and post exit 0 and
the simulation printed "TEST PASSED". A test marked known= is a known issue: it is run and
reported, and its failure does not fail the run.
"""
import argparse
import concurrent.futures
import glob
import os
import re
import shlex
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TEST_DIR = "dv/tb/tests/"
KNOBS = ("BUDGET", "READY_PCT", "LATENCY", "JITTER", "RESET_AFTER_CQ", "FIRST_CYCLE",
         "SLOW_SOURCE", "PERF_TARGET", "PEAK_MIN")


def knobs_of(path):
    """The localparams of a test file, each of KNOBS exactly once."""
    with open(os.path.join(ROOT, path)) as handle:
        text = handle.read()
    values = {}
    for name, value in re.findall(r"localparam\s+\w+\s+(\w+)\s*=\s*([^;]+);", text):
        if name not in KNOBS:
            raise ValueError(f"{path}: {name} is not a knob of the testbench")
        if name in values:
            raise ValueError(f"{path}: {name} is set twice")
        values[name] = value.strip()
    missing = [name for name in KNOBS if name not in values]
    if missing:
        raise ValueError(f"{path}: no value for {' '.join(missing)}")
    for name, value in values.items():
        try:
            float(value) if name == "PERF_TARGET" else int(value, 0)
        except ValueError:
            raise ValueError(f"{path}: {name} = {value} is not a number") from None
    return values


def resolve(fields):
    """The filelist that is compiled and the test file whose knobs are passed at run time."""
    files, test_file = fields["files"], fields.get("test")
    if test_file is None:
        with open(os.path.join(ROOT, files)) as handle:
            words = handle.read().split()
        tests = [w for w in words if w.startswith(TEST_DIR)]
        rest = [w for w in words if not w.startswith(TEST_DIR)]
        if tests:
            if len(tests) != 1 or len(rest) != 2 or rest[0] != "-f":
                raise ValueError(f"{files}: a test filelist holds one -f line and one test file")
            files, test_file = rest[1], tests[0]
    fields["build_files"] = files
    fields["knobs"] = knobs_of(test_file) if test_file else {}
    fields["test_file"] = test_file


def load(patterns, exact=False):
    tests = []
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "**", "tests.txt"), recursive=True)):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                where = f"{os.path.relpath(path, ROOT)}:{number}"
                try:
                    fields = dict(word.split("=", 1) for word in shlex.split(line))
                except ValueError:
                    sys.exit(f"{where}: line does not parse")
                for key in ("name", "top", "files", "seed"):
                    if key not in fields:
                        sys.exit(f"{where}: missing {key}")
                if not patterns or any(p == fields["name"] if exact else p in fields["name"]
                                       for p in patterns):
                    try:
                        resolve(fields)
                    except (OSError, ValueError) as error:
                        sys.exit(f"{where}: {error}")
                    tests.append(fields)
    names = [t["name"] for t in tests]
    doubled = sorted({n for n in names if names.count(n) > 1})
    if doubled:
        sys.exit(f"tests named twice: {' '.join(doubled)}")
    return tests


def knob_args(test):
    return " ".join(f"+{name.lower()}={value}" for name, value in test["knobs"].items())


def plusargs(test, build):
    args = test.get("args", "").replace("{build}", build)
    return f"{args} {knob_args(test)}".strip()


def run(test, sim, timeout, folder="test"):
    build = os.path.join(ROOT, "build", folder, test["name"])
    os.makedirs(build, exist_ok=True)
    log_path = os.path.join(build, "sim.log")
    start = time.time()
    with open(log_path, "w") as log:
        def step(command):
            command = command.replace("{build}", build)
            return subprocess.run(command, shell=True, cwd=ROOT, stdout=log,
                                  stderr=subprocess.STDOUT, timeout=timeout).returncode
        try:
            if "prep" in test and step(test["prep"]) != 0:
                return test, False, "prep failed", time.time() - start
            command = (f"{sim} {test['build_files']} {test['top']} {test['seed']} "
                       f"{plusargs(test, build)}")
            if step(command) != 0:
                return test, False, "simulation failed", time.time() - start
            if "post" in test and step(test["post"]) != 0:
                return test, False, "post check failed", time.time() - start
        except subprocess.TimeoutExpired:
            return test, False, "wall-clock time-out", time.time() - start
    with open(log_path) as log:
        if "TEST PASSED" not in log.read():
            return test, False, "no TEST PASSED line", time.time() - start
    return test, True, "", time.time() - start


def run_all(tests, jobs, work, report):
    """Runs work(test) over the tests, each testbench's first test alone before its others, and
    hands every result to report as it arrives."""
    groups = {}
    for test in tests:
        groups.setdefault((test["top"], test["build_files"]), []).append(test)
    lock = threading.Condition()
    left = [len(tests)]
    def guarded(test):
        try:
            return work(test)
        except Exception as error:  # noqa: BLE001 - reported as the test's failure
            return test, False, f"runner error: {error}", 0.0

    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        def finished(future, rest=()):
            with lock:
                report(*future.result())
                for test in rest:
                    pool.submit(guarded, test).add_done_callback(finished)
                left[0] -= 1
                lock.notify()

        for group in groups.values():
            pool.submit(guarded, group[0]).add_done_callback(
                lambda future, rest=group[1:]: finished(future, rest))
        with lock:
            while left[0]:
                lock.wait()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("patterns", nargs="*")
    parser.add_argument("-j", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--exact", action="store_true", help="patterns are whole test names")
    parser.add_argument("--knobs", action="store_true", help="print one test's knobs as plusargs")
    options = parser.parse_args()
    if options.knobs:
        tests = load(options.patterns, exact=True)
        if len(tests) != 1:
            sys.exit("--knobs takes one test name")
        print(knob_args(tests[0]))
        return
    sim = os.environ.get("SIM", os.path.join(ROOT, "tools", "sim"))
    os.environ.setdefault("SIM_CACHE", os.path.join(ROOT, "build", "sim-cache"))
    tests = load(options.patterns, options.exact)
    if not tests:
        sys.exit("no tests matched")
    counts = {"passed": 0, "failed": 0, "known": 0}
    start = time.time()

    def report(test, ok, why, seconds):
        if ok:
            counts["passed"] += 1
            print(f"PASS  {test['name']}  ({seconds:.0f} s)", flush=True)
        elif "known" in test:
            counts["known"] += 1
            print(f"KNOWN {test['name']}: {why}; known issue: {test['known']}", flush=True)
        else:
            counts["failed"] += 1
            print(f"FAIL  {test['name']}: {why}, log in build/test/{test['name']}/sim.log",
                  flush=True)

    run_all(tests, options.j, lambda t: run(t, sim, options.timeout), report)
    passed, failed, known = counts["passed"], counts["failed"], counts["known"]
    print(f"{passed} passed, {failed} failed" + (f", {known} known issues failed" if known else "")
          + f", {time.time() - start:.0f} s")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
