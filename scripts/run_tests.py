#!/usr/bin/env python3
"""Run the simulation tests listed in dv/**/tests.txt.

Each non-comment line of a tests.txt holds key=value words:
  name=NAME top=MODULE files=FILELIST seed=N [test=FILE] [prep=CMD] [post=CMD] [args=PLUSARGS]
  [sim=verilator] [known=REASON]
{build} in prep, post and args stands for the test's build folder. test= names the file of a
top-level test under dv/tb/tests/, whose localparams are passed to the testbench as plusargs
(BUDGET as +budget=N, and so on) after the test's own args, which therefore take precedence. A
filelist that lists such a file beside one -f line is read the same way.

A test passes when prep, the simulation and post exit 0 and the simulation printed "TEST PASSED".
A test marked known= is a known issue: it is run and reported, and its failure fails no run.

Each test is simulated once per run. It runs in the project's simulator, or only under the
Verilator build of its testbench that make coverage uses (with assertions on) when its line says
sim=verilator or dv/coverage.txt lists it. Such a run gives both the test's result for make test
and its data for make coverage. Every testbench keeps at least one test in the simulator.

make runs the tests (see the Makefile): --make writes its rules, one job for each test, each prep
command and each testbench build, so that the tests share make's job slots with everything else.
Tests whose prep commands are the same share one prep folder (build/prep/NAME, named after the
first of them), which make test and make coverage both link into each run folder. --run runs one
test, writes its result file and prints its line; --report sums up the result files and fails
on a failed test that is not known, or on one that has no result. Given test names or patterns,
the script runs those tests one after another in this process, as the mutant runs do, each with
its own prep, or with --preps linked from the prep folders of another tree.
"""
import argparse
import glob
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TEST_DIR = "dv/tb/tests/"
SECONDS = os.path.join(ROOT, "scripts", "seconds.txt")
COVERAGE_LIST = os.path.join(ROOT, "dv", "coverage.txt")
SIMULATORS = ("simulator", "verilator")
KNOBS = ("BUDGET", "READY_PCT", "LATENCY", "JITTER", "RESET_AFTER_CQ", "FIRST_CYCLE",
         "SLOW_SOURCE", "PERF_TARGET", "PEAK_MIN", "READ_CHECK", "PERF_WINDOWS")
# knobs that a test file may leave out, with the value it then gets
DEFAULTS = {"READ_CHECK": "0", "PERF_WINDOWS": "0"}


def knobs_of(path):
    """The localparams of a test file, each of KNOBS exactly once unless it has a default."""
    with open(os.path.join(ROOT, path)) as handle:
        text = handle.read()
    values = {}
    for name, value in re.findall(r"localparam\s+\w+\s+(\w+)\s*=\s*([^;]+);", text):
        if name not in KNOBS:
            raise ValueError(f"{path}: {name} is not a knob of the testbench")
        if name in values:
            raise ValueError(f"{path}: {name} is set twice")
        values[name] = value.strip()
    missing = [name for name in KNOBS if name not in values and name not in DEFAULTS]
    if missing:
        raise ValueError(f"{path}: no value for {' '.join(missing)}")
    values = {name: values.get(name, DEFAULTS.get(name)) for name in KNOBS}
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


def coverage_list():
    """The tests of the coverage run, as dv/coverage.txt lists them."""
    with open(COVERAGE_LIST) as handle:
        return [line.strip() for line in handle if line.strip() and not line.startswith("#")]


# run folders and wall-clock limits, in the simulator and under Verilator
RUNS = {False: "build/test", True: "build/coverage/run"}
LIMITS = {False: 1200, True: 1800}


def under_verilator(test, coverage=False):
    """Whether a run of the test is its Verilator run: a coverage run, or a test that runs there."""
    return coverage or test["sim"] == "verilator"


def load(patterns=(), exact=False):
    """The tests of every tests.txt, or those whose name holds (or with exact, is) a pattern, in
    the order of the patterns."""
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
                try:
                    resolve(fields)
                except (OSError, ValueError) as error:
                    sys.exit(f"{where}: {error}")
                tests.append(fields)
    names = [t["name"] for t in tests]
    doubled = sorted({n for n in names if names.count(n) > 1})
    if doubled:
        sys.exit(f"tests named twice: {' '.join(doubled)}")
    benches = {}
    for test in tests:
        if benches.setdefault(test["top"], test["build_files"]) != test["build_files"]:
            sys.exit(f"{test['top']} is built from two filelists")
    listed = set(coverage_list())
    for test in tests:
        test["marked"] = test.get("sim", "simulator")
        if test["marked"] not in SIMULATORS:
            sys.exit(f"{test['name']}: sim={test['marked']} is none of {' '.join(SIMULATORS)}")
        test["sim"] = "verilator" if test["name"] in listed else test["marked"]
    for top in benches:
        if all(t["sim"] == "verilator" for t in tests if t["top"] == top):
            sys.exit(f"{top}: every test runs under Verilator, so none runs in the simulator")
    if not patterns:
        return tests
    picked = []
    for pattern in patterns:
        picked += [t for t in tests if t not in picked
                   and (pattern == t["name"] if exact else pattern in t["name"])]
    return picked


def knob_args(test):
    return " ".join(f"+{name.lower()}={value}" for name, value in test["knobs"].items())


def plusargs(test, build):
    args = test.get("args", "").replace("{build}", build)
    return f"{args} {knob_args(test)}".strip()


def prep_folders(tests):
    """The shared prep folder of each test with a prep command, named after its first user."""
    first = {}
    return {t["name"]: first.setdefault(t["prep"], t["name"]) for t in tests if "prep" in t}


def expected_seconds(kind):
    """The committed seconds of each job of a kind (test, coverage, formal, mutant)."""
    seconds = {}
    with open(SECONDS) as handle:
        for line in handle:
            words = line.split()
            if len(words) == 3 and words[0] == kind:
                seconds[words[1]] = float(words[2])
    return seconds


def timed(kind, jobs, target):
    """Make's list of jobs with their order key, longest first; a job that is not in the table
    counts as the longest, so that a new test starts first."""
    seconds = expected_seconds(kind)
    return " ".join(f"{99999 - min(99999, int(seconds.get(j, 99999))):05d}:{target}/{j}"
                    for j in jobs)


def step(command, log, timeout):
    """Exit code of a shell command, its output into log; a time-out ends it all and raises."""
    process = subprocess.Popen(command, shell=True, cwd=ROOT, stdout=log,
                               stderr=subprocess.STDOUT, start_new_session=True)
    try:
        return process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, 9)
        process.wait()
        raise


def prepare(test, folder, timeout):
    """Runs the test's prep command into folder; None, or why it failed."""
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    with open(os.path.join(folder, "prep.log"), "w") as log:
        if step(test["prep"].replace("{build}", folder), log, timeout) != 0:
            return "prep failed, log in " + os.path.relpath(log.name, ROOT)
    return None


def run(test, folder, coverage=False, timeout=1200, shared=None):
    """Runs one test in folder, after linking the shared prep folder into it or running prep
    there; returns (passed, why)."""
    shutil.rmtree(folder, ignore_errors=True)
    log_path = os.path.join(folder, "sim.log")
    try:
        if "prep" in test and shared:
            failed = os.path.join(shared, "prep.failed")
            if not os.path.isdir(shared) or os.path.exists(failed):
                return False, "prep failed, log in " + os.path.relpath(shared, ROOT) + "/prep.log"
            shutil.copytree(shared, folder, copy_function=os.link)
            os.remove(os.path.join(folder, "prep.log"))
        elif "prep" in test:
            why = prepare(test, folder, timeout)
            if why:
                return False, why
        os.makedirs(folder, exist_ok=True)
        with open(log_path, "w") as log:
            if coverage:
                data = os.path.join(folder, "coverage.dat")
                command = (f"build/coverage/obj/{test['top']}/V{test['top']} "
                           f"{plusargs(test, folder)} +verilator+seed+{test['seed']} "
                           f"+verilator+rand+reset+2 +verilator+coverage+file+{data}")
            else:
                sim = os.environ.get("SIM", os.path.join(ROOT, "tools", "sim"))
                command = (f"{sim} {test['build_files']} {test['top']} {test['seed']} "
                           f"{plusargs(test, folder)}")
            if step(command, log, timeout) != 0:
                return False, "simulation failed"
            if "post" in test and step(test["post"].replace("{build}", folder), log, timeout):
                return False, "post check failed"
    except subprocess.TimeoutExpired:
        return False, "wall-clock time-out"
    with open(log_path, errors="replace") as log:
        if "TEST PASSED" not in log.read():
            return False, "no TEST PASSED line"
    if coverage:
        data = os.path.join(folder, "coverage.dat")
        if not os.path.exists(data) or os.path.getsize(data) == 0:
            return False, "no coverage data"
        # a passing test keeps its log and data only, because the top-level cases take gigabytes
        for name in os.listdir(folder):
            if name not in ("sim.log", "coverage.dat"):
                path = os.path.join(folder, name)
                shutil.rmtree(path) if os.path.isdir(path) else os.remove(path)
    return True, ""


def line_of(test, ok, why, seconds, where):
    if ok:
        return f"PASS  {test['name']}  ({seconds:.0f} s)"
    if "known" in test:
        return f"KNOWN {test['name']}: {why}; known issue: {test['known']}"
    log = "" if "log in" in why else f", log in {where}/{test['name']}/sim.log"
    return f"FAIL  {test['name']}: {why}{log}"


def make_rules(tests):
    """The make rules of every test: the shared prep folders, each testbench's build for the
    simulator (its cache) or under Verilator, and the runs. A test that runs under Verilator has
    one job, cov-run/NAME, which test-run/NAME and make coverage both take. Preps and builds are
    the setup, which ends before any run starts, so that make can start the runs longest first."""
    preps = prep_folders(tests)
    seconds = {"simulator": expected_seconds("test"), "verilator": expected_seconds("coverage")}
    longest = {}
    for test in tests:
        if test["name"] in preps:
            owner = preps[test["name"]]
            own = seconds[test["sim"]].get(test["name"], 99999)
            longest[owner] = max(longest.get(owner, 0), own)
    tops = sorted({t["top"] for t in tests})
    sim_tops = sorted({t["top"] for t in tests if t["sim"] == "simulator"})
    cov_tops = sorted({t["top"] for t in tests if t["sim"] == "verilator"})
    setup = " ".join(f"{99999 - min(99999, int(s)):05d}:prep/{n}" for n, s in longest.items())
    runs = [timed("test", [t["name"] for t in tests if t["sim"] == "simulator"], "test-run"),
            timed("coverage", [t["name"] for t in tests if t["sim"] == "verilator"], "test-run")]
    out = ["# generated by scripts/run_tests.py --make from dv/**/tests.txt; do not edit",
           f"TESTS := {' '.join(t['name'] for t in tests)}",
           f"BENCHES := {' '.join(tops)}",
           f"TIMED_setup_test := {setup} {' '.join(f'99998:sim-build/{top}' for top in sim_tops)}"
           f" {timed('build', cov_tops, 'cov-build')}",
           f"TIMED_setup_coverage := {setup}",
           f"TIMED_test := {' '.join(runs)}"]
    for name in sorted(longest):
        out += [f".PHONY: prep/{name}", f"prep/{name}:", f"\t@$(RUN_TESTS) --prep {name}"]
    for top in tops:
        files = next(t["build_files"] for t in tests if t["top"] == top)
        out += [f".PHONY: sim-build/{top} cov-build/{top}", f"sim-build/{top}:",
                f"\t@$(RUN_TESTS) --build {top}", f"cov-build/{top}: FILES = {files}"]
    for test in tests:
        name, top = test["name"], test["top"]
        prep = f" prep/{preps[name]}" if name in preps else ""
        out += [f".PHONY: test-run/{name} cov-run/{name}",
                f"cov-run/{name}:{prep} cov-build/{top} | setup",
                f"\t@$(RUN_TESTS) --coverage --run {name}"]
        if test["sim"] == "verilator":
            out += [f"test-run/{name}: cov-run/{name}"]
        else:
            out += [f"test-run/{name}:{prep} sim-build/{top} | setup",
                    f"\t@$(RUN_TESTS) --run {name}"]
    return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("patterns", nargs="*", help="run these tests one after another")
    parser.add_argument("--exact", action="store_true", help="patterns are whole test names")
    parser.add_argument("--timeout", type=int, help="wall-clock seconds of each step")
    parser.add_argument("--coverage", action="store_true", help="--run and --report under "
                        "Verilator, from the builds of make coverage")
    parser.add_argument("--preps", metavar="DIR", help="with test names, link each test's prep "
                        "folder from DIR (another tree's build/prep) instead of running its prep")
    group = parser.add_mutually_exclusive_group()
    group.add_argument("--make", action="store_true", help="print the make rules of the tests")
    group.add_argument("--prep", metavar="NAME", help="run the prep of a test into build/prep")
    group.add_argument("--build", metavar="TOP", help="compile a testbench into the sim cache")
    group.add_argument("--run", metavar="NAME", help="run one test and write its result")
    group.add_argument("--report", action="store_true", help="sum up the results of the tests")
    group.add_argument("--knobs", action="store_true", help="print one test's knobs as plusargs")
    options = parser.parse_args()
    timeout = options.timeout or LIMITS[options.coverage]
    os.environ.setdefault("SIM_CACHE", os.path.join(ROOT, "build", "sim-cache"))
    tests = load()
    by_name = {t["name"]: t for t in tests}

    if options.make:
        print(make_rules(tests), end="")
    elif options.knobs:
        picked = load(options.patterns, exact=True)
        if len(picked) != 1:
            sys.exit("--knobs takes one test name")
        print(knob_args(picked[0]))
    elif options.prep:
        # a failed prep is recorded for the tests that use it, which then fail
        folder = os.path.join(ROOT, "build", "prep", options.prep)
        why = prepare(by_name[options.prep], folder, timeout)
        if why:
            open(os.path.join(folder, "prep.failed"), "w").write(why + "\n")
    elif options.build:
        # a run without plusargs keeps the image in the cache; a failed build fails the tests later
        test = next(t for t in tests if t["top"] == options.build)
        os.makedirs(os.path.join(ROOT, "build", "sim"), exist_ok=True)
        sim = os.environ.get("SIM", os.path.join(ROOT, "tools", "sim"))
        with open(os.path.join(ROOT, "build", "sim", options.build + ".log"), "w") as log:
            try:
                step(f"{sim} {test['build_files']} {test['top']} 1", log, 300)
            except subprocess.TimeoutExpired:
                pass
    elif options.run:
        test = by_name[options.run]
        under = under_verilator(test, options.coverage)
        where = RUNS[under]
        folder = os.path.join(ROOT, where, test["name"])
        shared = os.path.join(ROOT, "build", "prep", prep_folders(tests).get(test["name"], ""))
        start = time.time()
        try:
            ok, why = run(test, folder, under, options.timeout or LIMITS[under], shared)
        except Exception as error:  # noqa: BLE001 - reported as the test's failure
            ok, why = False, f"runner error: {error}"
        seconds = time.time() - start
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "result"), "w") as handle:
            handle.write(f"PASS {seconds:.1f}\n" if ok else f"FAIL {why}\n")
        print(line_of(test, ok, why, seconds, where), flush=True)
    elif options.report:
        picked = load(options.patterns, exact=True) if options.patterns else tests
        counts = {"passed": 0, "failed": 0, "known": 0}
        for test in picked:
            where = RUNS[under_verilator(test, options.coverage)]
            path = os.path.join(ROOT, where, test["name"], "result")
            result = open(path).read().split(None, 1) if os.path.exists(path) else ["FAIL", "no result"]
            if result[0] == "PASS":
                counts["passed"] += 1
            elif "known" in test:
                counts["known"] += 1
            else:
                counts["failed"] += 1
                print(line_of(test, False, result[1].strip(), 0, where))
        under = sum(t["sim"] == "verilator" for t in picked)
        print(f"{len(picked) - under} tests in the simulator, {under} under Verilator")
        print(f"{counts['passed']} passed, {counts['failed']} failed"
              + (f", {counts['known']} known issues failed" if counts["known"] else ""))
        sys.exit(1 if counts["failed"] else 0)
    else:
        # one test after another in this process, each with its own prep
        picked = load(options.patterns, options.exact)
        if not picked:
            sys.exit("no tests matched")
        failed = 0
        where = RUNS[options.coverage]
        owners = prep_folders(tests)
        for test in picked:
            start = time.time()
            shared = os.path.join(options.preps, owners[test["name"]]) if (
                options.preps and test["name"] in owners) else None
            ok, why = run(test, os.path.join(ROOT, where, test["name"]), options.coverage, timeout,
                          shared)
            failed += not ok and "known" not in test
            print(line_of(test, ok, why, time.time() - start, where), flush=True)
        sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
