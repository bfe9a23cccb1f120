#!/usr/bin/env python3
"""Line and branch coverage of the RTL with Verilator over the top-level tests.

tb_top is built once. Each test package only sets knobs, so the build replaces it with a package
whose knobs are read from plusargs, and every test passes its own package values on the command line.
"""
import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.path.join(ROOT, "build", "coverage")
TARGET = 90.0

# en_tier_pool_chk assigns a constant to an unpacked array, which Verilator 5.052 refuses.
# en_rst_sync_chk holds a deferred assertion that Verilator checks as an immediate one, so it
# fires on the time-zero glitch before the asynchronous reset has reached the output.
CHECKERS_LEFT_OUT = ["dv/checkers/en_tier_pool_chk.sv", "dv/checkers/en_rst_sync_chk.sv"]

# default values of the knob package, used only when a test package leaves a knob out
KNOBS = [
    ("longint", "BUDGET", 1500000),
    ("int", "READY_PCT", 10),
    ("int", "LATENCY", 120),
    ("int", "JITTER", 16),
    ("int", "RESET_AFTER_CQ", 0),
    ("bit", "FIRST_CYCLE", 0),
    ("int", "SLOW_SOURCE", 0),
    ("int", "PERF_TARGET", 0),
    ("int", "PEAK_MIN", 0),
]


def load_tests(patterns):
    tests = []
    with open(os.path.join(ROOT, "dv", "tb", "tests.txt")) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = dict(word.split("=", 1) for word in shlex.split(line))
            if fields.get("top") != "tb_top" or "known" in fields:
                continue
            if not patterns or any(p in fields["name"] for p in patterns):
                tests.append(fields)
    return tests


def package_knobs(filelist):
    with open(os.path.join(ROOT, filelist)) as handle:
        sources = [w for w in handle.read().split() if w.startswith("dv/tb/tests/")]
    if len(sources) != 1:
        sys.exit(f"{filelist}: expected one test package")
    with open(os.path.join(ROOT, sources[0])) as handle:
        text = handle.read()
    known = {name for _, name, _ in KNOBS}
    values = {}
    for name, value in re.findall(r"localparam\s+\w+\s+(\w+)\s*=\s*([^;]+);", text):
        if name not in known:
            sys.exit(f"{sources[0]}: knob {name} is not in the coverage package")
        values[name] = int(value.strip(), 0)
    return values


def write_sources():
    os.makedirs(BUILD, exist_ok=True)

    lines = ["package tb_test;",
             "  function automatic longint knob(string name, longint fallback);",
             "    longint value;",
             "    if ($value$plusargs({name, \"=%d\"}, value)) return value;",
             "    return fallback;",
             "  endfunction"]
    for kind, name, default in KNOBS:
        lines.append(f"  {kind} {name} = {kind}'(knob(\"knob_{name.lower()}\", {default}));")
    lines.append("endpackage")
    with open(os.path.join(BUILD, "tb_test.sv"), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    # measure the RTL only
    with open(os.path.join(BUILD, "cover.vlt"), "w") as handle:
        handle.write("`verilator_config\n")
        handle.write("coverage_off -file \"dv/*\"\n")
        handle.write(f"coverage_off -file \"{ROOT}/dv/*\"\n")

    with open(os.path.join(ROOT, "dv", "tb", "tb_top.f")) as handle:
        kept = [w for w in handle.read().split("\n") if w.strip() not in CHECKERS_LEFT_OUT]
    with open(os.path.join(BUILD, "tb.f"), "w") as handle:
        handle.write("\n".join(kept) + "\n")


def build(jobs):
    # the constructors that register the coverage points are large, so they are compiled with -O0
    command = ["verilator", "--binary", "--timing", "--assert", "--coverage-line",
               "--coverage-user", "-O2", "-MAKEFLAGS", "OPT_FAST=-O2", "-MAKEFLAGS",
               "OPT_SLOW=-O0",
               "--x-assign", "unique",
               "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--top-module", "tb_top", "-Mdir", os.path.join(BUILD, "obj"),
               "-j", str(jobs), os.path.join(BUILD, "cover.vlt"),
               os.path.join(BUILD, "tb_test.sv"), "-f", os.path.join(BUILD, "tb.f")]
    with open(os.path.join(BUILD, "build.log"), "w") as log:
        code = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode
    if code != 0:
        sys.exit(f"coverage build failed, log in build/coverage/build.log")


def run(test, timeout):
    folder = os.path.join(BUILD, "run", test["name"])
    os.makedirs(folder, exist_ok=True)
    data = os.path.join(folder, "coverage.dat")
    if os.path.exists(data):
        os.remove(data)
    log_path = os.path.join(folder, "sim.log")
    start = time.time()
    knobs = package_knobs(test["files"])
    plusargs = [f"+knob_{name.lower()}={value}" for name, value in knobs.items()]
    plusargs += [f"+verilator+seed+{test['seed']}", "+verilator+rand+reset+2",
                 f"+verilator+coverage+file+{data}"]
    with open(log_path, "w") as log:
        def step(command):
            command = command.replace("{build}", folder)
            return subprocess.run(command, shell=True, cwd=ROOT, stdout=log,
                                  stderr=subprocess.STDOUT, timeout=timeout).returncode
        try:
            if "prep" in test and step(test["prep"]) != 0:
                return test, "prep failed", time.time() - start
            args = test.get("args", "") + " " + " ".join(plusargs)
            if step(f"{os.path.join(BUILD, 'obj', 'Vtb_top')} {args}") != 0:
                return test, "simulation failed", time.time() - start
            if "post" in test and step(test["post"]) != 0:
                return test, "post check failed", time.time() - start
        except subprocess.TimeoutExpired:
            return test, "wall-clock time-out", time.time() - start
    with open(log_path) as log:
        if "TEST PASSED" not in log.read():
            return test, "no TEST PASSED line", time.time() - start
    if not os.path.exists(data):
        return test, "no coverage data", time.time() - start
    return test, "", time.time() - start


def merge(tests):
    inputs = [os.path.join(BUILD, "run", t["name"], "coverage.dat") for t in tests]
    merged = os.path.join(BUILD, "merged.dat")
    annotated = os.path.join(BUILD, "annotated")
    for command in (["verilator_coverage", "--write", merged] + inputs,
                    ["verilator_coverage", "--annotate", annotated, merged]):
        if subprocess.run(command, cwd=ROOT, stdout=subprocess.DEVNULL).returncode != 0:
            sys.exit("verilator_coverage failed")
    return merged


def summarize(merged):
    # points of the same source line and kind are merged over instances
    points = {}
    with open(merged) as handle:
        for line in handle:
            match = re.match(r"C '(.*)' (\d+)$", line.strip())
            if not match:
                continue
            keys = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            parts = os.path.normpath(keys.get("f", "")).split(os.sep)
            if len(parts) < 3 or parts[0] != "rtl":
                continue
            kind = keys.get("page", "").split("/")[0]
            if kind not in ("v_line", "v_branch"):
                continue
            point = (parts[1], kind, keys["f"], keys.get("l"), keys.get("n"), keys.get("o"))
            points[point] = points.get(point, 0) + int(match.group(2))
    units = {}
    for (unit, kind, *_), count in points.items():
        totals = units.setdefault(unit, [0, 0, 0, 0])
        index = 0 if kind == "v_line" else 2
        totals[index] += 1
        totals[index + 1] += count > 0
    return units


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("patterns", nargs="*")
    parser.add_argument("-j", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900)
    options = parser.parse_args()
    tests = load_tests(options.patterns)
    if not tests:
        sys.exit("no tests matched")
    start = time.time()

    write_sources()
    build(options.j)
    print(f"built in {time.time() - start:.0f} s, checkers left out: "
          + (", ".join(CHECKERS_LEFT_OUT) or "none"))

    # longest first
    tests.sort(key=lambda t: -package_knobs(t["files"]).get("BUDGET", 0))
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(options.j) as pool:
        for test, why, seconds in pool.map(lambda t: run(t, options.timeout), tests):
            if why:
                failed += 1
                print(f"FAIL  {test['name']}: {why}, log in build/coverage/run/{test['name']}/sim.log")
            else:
                print(f"PASS  {test['name']}  ({seconds:.0f} s)")
    if failed:
        sys.exit(f"{failed} tests failed, no coverage reported")

    units = summarize(merge(tests))
    total = [sum(u[i] for u in units.values()) for i in range(4)]
    print(f"\n{'unit':12s} {'lines':>16s} {'branches':>16s}")
    for name in sorted(units) + ["total"]:
        lines, lines_hit, branches, branches_hit = units[name] if name != "total" else total
        print(f"{name:12s} {lines_hit:6d}/{lines:<6d}{percent(lines_hit, lines):5.1f}% "
              f"{branches_hit:6d}/{branches:<6d}{percent(branches_hit, branches):5.1f}%")
    line_total = percent(total[1], total[0])
    branch_total = percent(total[3], total[2])
    met = line_total >= TARGET and branch_total >= TARGET
    print(f"target {TARGET:.0f}% of lines and branches: {'met' if met else 'not met'}")
    print(f"{len(tests)} tests, {time.time() - start:.0f} s in all")


if __name__ == "__main__":
    main()
