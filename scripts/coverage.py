#!/usr/bin/env python3
"""Line and branch coverage of the shipped RTL with Verilator, over every unit and top-level test.

Each testbench of dv/**/tests.txt is built once with line and user coverage and with assertions,
and every one of its tests runs from that build with its own seed, a random initial state and its
plusargs, exactly as scripts/run_tests.py runs it in the simulator. A failing test fails the run.
The data of all tests is merged and reported per unit of rtl/. Verilator's line coverage counts
every block and every arm of an if or case statement: arms are reported as branches, the rest as
lines. The run fails below TARGET percent of the lines or of the branches of the whole RTL, and
when a cover point of the testbench is never hit unless COVER_KNOWN names it with a reason.
"""
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
BUILD = os.path.join(ROOT, "build", "coverage")
TARGET = 90.0

# left out of the measurement, each with its reason; a unit's own line is never left out
# because no test reaches it
EXCLUDED = [
    ("dv/*", "testbenches, checkers and the simulation models of the RAM macros, none of which "
             "is shipped"),
]

# checkers that Verilator cannot build, with the reason; they still run in the simulator
CHECKERS_LEFT_OUT = {
    "dv/checkers/en_tier_pool_chk.sv": "assigns a constant to an unpacked array, which Verilator "
                                       "5.052 refuses",
    "dv/checkers/en_rst_sync_chk.sv": "its deferred assertion is checked as an immediate one, so it "
                                      "fires on the time-zero glitch before the asynchronous reset "
                                      "reaches the output",
}

# cover points that no test hits, with the reason
COVER_KNOWN = {}


def flatten(filelist, seen=None):
    """The words of a filelist with its -f files expanded, less the checkers left out."""
    words = []
    with open(os.path.join(ROOT, filelist)) as handle:
        tokens = handle.read().split()
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token == "-f":
            words += flatten(tokens[index + 1])
            index += 2
            continue
        if token not in CHECKERS_LEFT_OUT:
            words.append(token)
        index += 1
    return words


def build(top, files, jobs):
    folder = os.path.join(BUILD, "obj", top)
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "cover.vlt"), "w") as handle:
        handle.write("`verilator_config\n")
        for pattern, _ in EXCLUDED:
            handle.write(f"coverage_off -file \"{pattern}\"\n")
            handle.write(f"coverage_off -file \"{ROOT}/{pattern}\"\n")
    with open(os.path.join(folder, "sources.f"), "w") as handle:
        handle.write("\n".join(flatten(files)) + "\n")
    command = ["verilator", "--binary", "--timing", "--assert", "--coverage-line",
               "--coverage-user", "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS",
               "OPT_SLOW=-O0", "-MAKEFLAGS", "OPT_GLOBAL=-O1", "--x-assign", "unique",
               "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--top-module", top, "-Mdir", folder, "-j", str(jobs),
               os.path.join(folder, "cover.vlt"), "-f", os.path.join(folder, "sources.f")]
    start = time.time()
    with open(os.path.join(folder, "build.log"), "w") as log:
        code = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode
    return top, code == 0, time.time() - start


def run(test, timeout):
    folder = os.path.join(BUILD, "run", test["name"])
    os.makedirs(folder, exist_ok=True)
    data = os.path.join(folder, "coverage.dat")
    if os.path.exists(data):
        os.remove(data)
    log_path = os.path.join(folder, "sim.log")
    start = time.time()
    binary = os.path.join(BUILD, "obj", test["top"], "V" + test["top"])
    extra = (f"+verilator+seed+{test['seed']} +verilator+rand+reset+2 "
             f"+verilator+coverage+file+{data}")
    with open(log_path, "w") as log:
        def step(command):
            command = command.replace("{build}", folder)
            return subprocess.run(command, shell=True, cwd=ROOT, stdout=log,
                                  stderr=subprocess.STDOUT, timeout=timeout).returncode
        try:
            if "prep" in test and step(test["prep"]) != 0:
                return test, False, "prep failed", time.time() - start
            if step(f"{binary} {run_tests.plusargs(test, folder)} {extra}") != 0:
                return test, False, "simulation failed", time.time() - start
            if "post" in test and step(test["post"]) != 0:
                return test, False, "post check failed", time.time() - start
        except subprocess.TimeoutExpired:
            return test, False, "wall-clock time-out", time.time() - start
    with open(log_path) as log:
        if "TEST PASSED" not in log.read():
            return test, False, "no TEST PASSED line", time.time() - start
    if not os.path.exists(data):
        return test, False, "no coverage data", time.time() - start
    return test, True, "", time.time() - start


def merge(tests):
    inputs = [os.path.join(BUILD, "run", t["name"], "coverage.dat") for t in tests]
    merged = os.path.join(BUILD, "merged.dat")
    for command in (["verilator_coverage", "--write", merged] + inputs,
                    ["verilator_coverage", "--annotate", os.path.join(BUILD, "annotated"),
                     merged]):
        if subprocess.run(command, cwd=ROOT, stdout=subprocess.DEVNULL).returncode != 0:
            sys.exit("coverage: verilator_coverage failed")
    return merged


def read_points(merged):
    """Line and branch points of rtl/ merged over instances, and the testbench's cover points."""
    points = {}
    covers = {}
    with open(merged) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.startswith("C "):
                continue
            match = re.match(r"C '(.*)' (\d+)$", line)
            if not match:
                sys.exit(f"coverage: {merged}:{number} does not parse")
            keys = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            count = int(match.group(2))
            kind = keys.get("page", "").split("/")[0]
            path = os.path.relpath(os.path.normpath(os.path.join(ROOT, keys.get("f", ""))), ROOT)
            if kind == "v_user":
                name = keys.get("h", "") + ":" + keys.get("o", "")
                covers[name] = covers.get(name, 0) + count
                continue
            if kind not in ("v_line", "v_branch") or not path.startswith("rtl/"):
                continue
            parts = path.split(os.sep)
            unit = parts[1] if len(parts) > 2 else os.path.splitext(parts[1])[0]
            point = (unit, kind, path, keys.get("l"), keys.get("n"), keys.get("o"))
            points[point] = points.get(point, 0) + count
    return points, covers


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(points, covers):
    units = {}
    below = []
    for (unit, kind, path, line, *_), count in sorted(points.items()):
        totals = units.setdefault(unit, [0, 0, 0, 0])
        index = 0 if kind == "v_line" else 2
        totals[index] += 1
        totals[index + 1] += count > 0
        if count == 0:
            below.append(f"{path}:{line} {'branch' if index else 'line'}")
    total = [sum(u[i] for u in units.values()) for i in range(4)]
    print(f"\n{'unit':12s} {'lines':>19s} {'branches':>19s}")
    for name in sorted(units) + ["total"]:
        lines, lines_hit, branches, branches_hit = units[name] if name != "total" else total
        print(f"{name:12s} {lines_hit:6d}/{lines:<6d}{percent(lines_hit, lines):6.1f}% "
              f"{branches_hit:6d}/{branches:<6d}{percent(branches_hit, branches):6.1f}%")
    with open(os.path.join(BUILD, "missed.txt"), "w") as handle:
        handle.write("\n".join(below) + "\n")
    print(f"{len(below)} points never reached, listed in build/coverage/missed.txt")

    print("\nexclusions:")
    for pattern, reason in EXCLUDED:
        print(f"  {pattern}: {reason}")
    for path, reason in CHECKERS_LEFT_OUT.items():
        print(f"  {path} not built: {reason}")

    missing = []
    print("\ncover points:")
    for name in sorted(covers):
        hit = covers[name] > 0
        note = "" if hit else (f" (known: {COVER_KNOWN[name]})" if name in COVER_KNOWN else "")
        print(f"  {'hit    ' if hit else 'not hit'} {name} {covers[name]}{note}")
        if not hit and name not in COVER_KNOWN:
            missing.append(name)
    if not covers:
        missing.append("no cover point in the data")

    line_total, branch_total = percent(total[1], total[0]), percent(total[3], total[2])
    met = line_total >= TARGET and branch_total >= TARGET
    print(f"\nlines {line_total:.1f}%, branches {branch_total:.1f}%, target {TARGET:.0f}%: "
          + ("met" if met else "not met"))
    if missing:
        print(f"cover points never hit: {' '.join(missing)}")
    return met and not missing


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("patterns", nargs="*")
    parser.add_argument("-j", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--report", action="store_true",
                        help="report the data of an earlier run without building or running")
    options = parser.parse_args()
    tests = run_tests.load(options.patterns)
    if not tests:
        sys.exit("coverage: no tests matched")
    start = time.time()
    if options.report:
        missing = [t["name"] for t in tests if not os.path.exists(
            os.path.join(BUILD, "run", t["name"], "coverage.dat"))]
        if missing:
            print(f"no data of {' '.join(missing)}")
        measured = [t for t in tests if t["name"] not in missing]
        sys.exit(0 if report(*read_points(merge(measured))) and not missing else 1)

    # one build per testbench, several at once
    benches = {}
    for test in tests:
        benches.setdefault(test["top"], test["build_files"])
        if benches[test["top"]] != test["build_files"]:
            sys.exit(f"coverage: {test['top']} is built from two filelists")
    # the top-level testbench is by far the largest, so it starts first
    order = sorted(benches.items(), key=lambda item: item[0] != "tb_top")
    with concurrent.futures.ThreadPoolExecutor(4) as pool:
        built = list(pool.map(lambda item: build(item[0], item[1], options.j), order))
    broken = [top for top, ok, _ in built if not ok]
    for top, ok, seconds in built:
        print(f"{'built ' if ok else 'FAILED'} {top} ({seconds:.0f} s)", flush=True)
    if broken:
        sys.exit("coverage: build failed, logs in build/coverage/obj/*/build.log")

    # longest first
    tests.sort(key=lambda t: -int(t["knobs"].get("BUDGET", "0"), 0))
    failed = []
    with concurrent.futures.ThreadPoolExecutor(options.j) as pool:
        for test, ok, why, seconds in pool.map(lambda t: run(t, options.timeout), tests):
            if ok:
                print(f"PASS  {test['name']}  ({seconds:.0f} s)", flush=True)
            elif "known" in test:
                print(f"KNOWN {test['name']}: {why}; known issue: {test['known']}", flush=True)
            else:
                failed.append(test["name"])
                print(f"FAIL  {test['name']}: {why}, log in build/coverage/run/{test['name']}/"
                      "sim.log", flush=True)
    measured = [t for t in tests if os.path.exists(
        os.path.join(BUILD, "run", t["name"], "coverage.dat"))]
    ok = report(*read_points(merge(measured)))
    print(f"{len(tests)} tests, {len(failed)} failed, {time.time() - start:.0f} s in all")
    if failed:
        print(f"failed: {' '.join(failed)}")
    sys.exit(0 if ok and not failed else 1)

if __name__ == "__main__":
    main()
