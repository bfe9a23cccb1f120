#!/usr/bin/env python3
"""Line and branch coverage of rtl/ under Verilator: the settings of its builds, and the report.

make coverage (see the Makefile) verilates and compiles each testbench of the coverage run once,
runs each test from its build (scripts/run_tests.py --coverage --run), and then runs this script,
which merges the data of the passing tests and reports lines and branches per unit of rtl/ and the
cover points of tb_top. It fails on a test that failed and is not known, a test without data, a
line of the merged data that does not parse, a cover point never hit that COVER_KNOWN does not
name, and below TARGET percent of the lines or of the branches, in total or in any unit.

The coverage run holds the tests of dv/coverage.txt, which --choose writes from the data of a
complete run (make coverage COVERAGE_ALL=1, every test but those of LEFT_OUT): the cheapest tests
found, by their run and build seconds, that together reach every point and cover point that all
of them reach. --all takes every test instead of the list. These tests run only under Verilator,
and make test counts the same runs, so a test of the list can join it only while its testbench
keeps another test in the simulator.

--make prints the coverage runs for make; --verilate TOP FILELIST verilates one testbench into
build/coverage/obj/TOP with the settings below and writes the makefile that compiles it;
--report, or test names, report again on the data of an earlier run.
"""
import argparse
import fcntl
import os
import re
import shutil
import subprocess
import sys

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

# functions that only compute localparams, so they run during elaboration and never in simulation
ELABORATION_ONLY = [
    ("rtl/common/en_crc32c_adv.v", "zero_matrix"),
    ("rtl/common/en_crc32c_fold.v", "fold_matrix"),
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

# tests that run in make test only, with the reason. Each is a PUT or GET of 16 x 1 MiB objects
# that measures throughput; with all five left out, the merged data of the other 197 tests hit the
# same 3,802 of 3,813 line and branch points and the same 18 cover points as all the passing tests
# together (doc/verification.rst), and the five took a third of the CPU time of the coverage runs.
THROUGHPUT = "throughput run of 16 x 1 MiB objects; every point it reaches is reached by others"
LEFT_OUT = {name: THROUGHPUT for name in ("top_perf", "top_perf_raw", "top_perf_get",
                                          "top_latency_400", "top_latency_1000")}

# the archive throughput runs likewise: without them the other tests hit the same 4,938 of 4,970
# points and every cover point (doc/verification.rst)
ARCHIVE = "archive throughput run of 1 MiB objects; every point it reaches is reached by others"
LEFT_OUT.update({name: ARCHIVE for name in ("top_perf_arc", "top_perf_arc_get",
                                            "top_perf_arc_migrate_in", "top_perf_arc_migrate_out")})

# the throughput runs of locally repairable codes likewise (doc/verification.rst)
LRC = "LRC throughput run of 16 x 1 MiB objects; every point it reaches is reached by others"
LEFT_OUT.update({name: LRC for name in ("top_perf_lrc", "top_perf_lrc_get")})

CHOSEN = run_tests.COVERAGE_LIST

# functions are split at 3,000 statements, because gcc's time at -O1 grows far faster than the
# size of one function
VERILATOR = ["verilator", "--main", "--exe", "--timing", "--assert", "--coverage-line",
             "--coverage-user", "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal",
             "-Wno-lint", "-Wno-style", "--output-split-cfuncs", "3000"]

# gcc spent about half of its -O1 time on tb_top's model walking aliases; these bounds cut that
# out and leave the code almost the same (doc/verification.rst, "Coverage builds")
OPT = {"OPT_FAST": "-O1 --param=sccvn-max-alias-queries-per-access=100 "
                   "--param=dse-max-alias-queries-per-store=32",
       "OPT_SLOW": "-O0"}

# the run-time library is shared, so it has one level for every testbench
OPT_GLOBAL = "-O1"

# a testbench whose tasks are all inlined into its initial block gives a coroutine of over
# 100,000 lines, which Verilator does not split and which took longer to compile at -O1 than the
# whole top level. A generated file holding a function longer than this is compiled like the
# cold code, without optimization.
LONG_FUNCTION = 40000


def optimized(top):
    """Whether a testbench is compiled at -O1. Without optimization a build takes about half the
    time and its runs about three times as long, so a testbench whose coverage runs take less than
    a quarter of its build (by scripts/seconds.txt) has its model compiled at -O0 throughout."""
    runs = run_tests.expected_seconds("coverage")
    tops = {t["name"]: t["top"] for t in run_tests.load()}
    seconds = [runs[name] for name in runs if tops.get(name) == top]
    build = run_tests.expected_seconds("build").get(top)
    return build is None or not seconds or sum(seconds) >= 0.25 * (build - max(seconds))


def flatten(filelist):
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


def verilate(top, filelist):
    """Verilates one testbench into build/coverage/obj/TOP, writes the cover.mk that compiles it,
    and links the run-time library into it, which the first testbench to get here compiles for
    all of them (every testbench is verilated with the same options, so its objects are the same).
    """
    folder = os.path.join(BUILD, "obj", top)
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    with open(os.path.join(folder, "cover.vlt"), "w") as handle:
        handle.write("`verilator_config\n")
        for pattern, _ in EXCLUDED:
            handle.write(f"coverage_off -file \"{pattern}\"\n")
            handle.write(f"coverage_off -file \"{ROOT}/{pattern}\"\n")
    with open(os.path.join(folder, "sources.f"), "w") as handle:
        handle.write("\n".join(flatten(filelist)) + "\n")
    command = VERILATOR + ["--top-module", top, "-Mdir", folder, os.path.join(folder, "cover.vlt"),
                           "-f", os.path.join(folder, "sources.f")]
    with open(os.path.join(folder, "verilate.log"), "w") as log:
        if subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode:
            sys.exit(f"coverage: verilation of {top} failed, log in {log.name}")
    # files that hold a function longer than LONG_FUNCTION lines are compiled cold
    prefix = "V" + top
    with open(os.path.join(folder, "cover.mk"), "w") as out:
        out.write(f"include {prefix}.mk\n")
        fast = optimized(top)
        out.writelines(f"{name} = {value if fast else '-O0'}\n" for name, value in OPT.items())
        out.write(f"OPT_GLOBAL = {OPT_GLOBAL}\n")
        out.write("runtime: $(addsuffix .o,$(VM_GLOBAL_FAST) $(VM_GLOBAL_SLOW))\n")
        # the hot objects are linked ahead of the archive, so that the linker keeps their
        # optimized copies of the inline functions of Verilator's headers and not the -O0 copies
        # of the cold files, which it otherwise met first
        out.write(f"ifeq ($(VM_PARALLEL_BUILDS),1)\n{prefix}: private LDFLAGS += $(VK_OBJS_FAST)\n"
                  "endif\n")
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".cpp") or "__Slow" in name or name.endswith("__main.cpp"):
                continue
            longest, start = 0, None
            with open(os.path.join(folder, name), errors="replace") as handle:
                for number, line in enumerate(handle):
                    if start is None and re.match(r"[A-Za-z].*\)\s*\{\s*$", line):
                        start = number
                    elif start is not None and line.startswith("}"):
                        longest, start = max(longest, number - start), None
            if longest > LONG_FUNCTION:
                target = name[:-4] + ".o"
                print(f"coverage: {top}: {name} holds a function of {longest} lines, compiled cold")
                out.write(f"{target}: private OPT_FAST = $(OPT_SLOW)\n"
                          f"{target}: private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)\n"
                          f"{target}: {prefix}__pch.h.slow.gch\n")
    with open(os.path.join(folder, f"{prefix}_classes.mk")) as handle:
        text = handle.read()
    names = []
    for block in re.findall(r"^VM_GLOBAL_(?:FAST|SLOW) \+= \\\n((?:  \S+ \\\n)*)", text, re.M):
        names += [word + ".o" for word in block.split() if word != "\\"]
    runtime = os.path.join(BUILD, "obj", "runtime")
    os.makedirs(runtime, exist_ok=True)
    with open(os.path.join(runtime, "lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not all(os.path.exists(os.path.join(runtime, name)) for name in names):
            with open(os.path.join(runtime, "build.log"), "w") as log:
                if subprocess.run(["make", "-f", "cover.mk", "runtime"], cwd=folder, stdout=log,
                                  stderr=subprocess.STDOUT, env=dict(os.environ, MAKEFLAGS="")
                                  ).returncode:
                    sys.exit(f"coverage: the run-time library failed, log in {log.name}")
            for name in names:
                shutil.copy2(os.path.join(folder, name), os.path.join(runtime, name))
    # a linked object is touched, because it is older than the makefile just written and make
    # would otherwise compile it again in every testbench
    for name in names:
        if not os.path.exists(os.path.join(folder, name)):
            os.link(os.path.join(runtime, name), os.path.join(folder, name))
            os.utime(os.path.join(folder, name))


def selected(every, patterns=()):
    """The tests of the coverage run: those of dv/coverage.txt, or with every set all but
    LEFT_OUT."""
    tests = run_tests.load()
    names = {t["name"] for t in tests}
    unknown = sorted(set(LEFT_OUT) - names)
    if not every:
        chosen = run_tests.coverage_list()
        unknown += sorted(set(chosen) - names)
        tests = [t for t in tests if t["name"] in chosen]
    if unknown:
        sys.exit(f"coverage: no such test {' '.join(unknown)}")
    if patterns:
        picked = {t["name"] for t in run_tests.load(patterns)}
        tests = [t for t in tests if t["name"] in picked]
    return [t for t in tests if t["name"] not in LEFT_OUT]


def choose():
    """Greedy set cover over the per-test data of a complete run: the test that reaches new
    points at the least cost per point comes next, where its cost is its run's seconds and, if
    its testbench is not yet built, that build's seconds; then a test that the others make
    redundant is dropped, the dearest first."""
    reach, cost, bench, builds = {}, {}, {}, {}
    for test in selected(True):
        name, folder = test["name"], os.path.join(BUILD, "run", test["name"])
        result = open(os.path.join(folder, "result")).read().split()
        if result[0] != "PASS":
            if "known" not in test:
                sys.exit(f"coverage: {name} did not pass, so the choice cannot be made")
            continue
        points, covers = read_points(os.path.join(folder, "coverage.dat"))
        reach[name] = ({p for p, count in points.items() if count}
                       | {("cover", c) for c, count in covers.items() if count})
        cost[name], bench[name] = float(result[1]), test["top"]
        obj = os.path.join(BUILD, "obj", test["top"])
        builds[test["top"]] = (os.path.getmtime(os.path.join(obj, "compile.log"))
                               - os.path.getmtime(os.path.join(obj, "cover.vlt")))
    # a test joins the list only while its testbench keeps another test in the simulator
    staying = {}
    for test in run_tests.load():
        if test["marked"] == "simulator":
            staying.setdefault(test["top"], set()).add(test["name"])

    def allowed(name):
        return staying.get(bench[name], set()) - set(chosen) - {name}

    every = set().union(*reach.values())
    chosen, have = [], set()
    while have != every:
        built = {bench[n] for n in chosen}
        candidates = [n for n in reach if reach[n] - have and n not in chosen and allowed(n)]
        if not candidates:
            lost = sorted(str(p) for p in every - have)
            sys.exit("coverage: these points are reached only by tests that must stay in the "
                     "simulator, so no list reaches them:\n  " + "\n  ".join(lost))
        best = min(candidates, key=lambda n: (
            cost[n] + (0 if bench[n] in built else builds[bench[n]])) / len(reach[n] - have))
        chosen.append(best)
        have |= reach[best]
    for name in sorted(chosen, key=lambda n: -cost[n]):
        rest = [n for n in chosen if n != name]
        if set().union(*(reach[n] for n in rest)) == every:
            chosen = rest
    benches = {bench[n] for n in chosen}
    with open(CHOSEN, "w") as handle:
        handle.write("# tests of the coverage run, written by scripts/coverage.py --choose from the "
                     "data of\n# make coverage COVERAGE_ALL=1; do not edit\n")
        handle.write("".join(f"{n}\n" for n in sorted(chosen)))
    print(f"{len(chosen)} of {len(reach)} tests on {len(benches)} of {len(builds)} testbenches "
          f"reach all {len(every)} points and cover points; runs {sum(cost[n] for n in chosen):.0f} s "
          f"of {sum(cost.values()):.0f} s, builds {sum(builds[b] for b in benches):.0f} s of "
          f"{sum(builds.values()):.0f} s")


def make_rules(every):
    tests = selected(every)
    names = [t["name"] for t in tests]
    benches = sorted({t["top"] for t in tests})
    print("# generated by scripts/coverage.py --make; do not edit")
    # a testbench's build is keyed by its build and its longest run, so that tb_top's starts first
    print(f"TIMED_setup_coverage += {run_tests.timed('build', benches, 'cov-build')}")
    print(f"TIMED_coverage := {run_tests.timed('coverage', names, 'cov-run')}")
    print(f"COVERAGE_TESTS := {' '.join(names)}")


def merge(tests):
    inputs = [os.path.join(BUILD, "run", t["name"], "coverage.dat") for t in tests]
    merged = os.path.join(BUILD, "merged.dat")
    annotated = os.path.join(BUILD, "annotated")
    if os.path.isdir(annotated):
        shutil.rmtree(annotated)
    for command in (["verilator_coverage", "--write", merged] + inputs,
                    ["verilator_coverage", "--annotate", annotated, merged]):
        if subprocess.run(command, cwd=ROOT, stdout=subprocess.DEVNULL).returncode != 0:
            sys.exit("coverage: verilator_coverage failed")
    return merged


def elaboration_lines():
    spans = {}
    for path, name in ELABORATION_ONLY:
        with open(os.path.join(ROOT, path)) as handle:
            text = handle.read().splitlines()
        starts = [n for n, line in enumerate(text, 1)
                  if re.match(rf"\s*function\b.*\b{name}\s*;", line)]
        if len(starts) != 1:
            sys.exit(f"coverage: no single function {name} in {path}")
        ends = [n for n, line in enumerate(text, 1)
                if n > starts[0] and re.match(r"\s*endfunction\b", line)]
        if not ends:
            sys.exit(f"coverage: function {name} in {path} has no end")
        spans.setdefault(path, []).append((starts[0], ends[0]))
    return spans


def read_points(merged):
    """Line and branch points of rtl/ merged over instances, and the testbench's cover points."""
    points = {}
    covers = {}
    spans = elaboration_lines()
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
                scope, comment = keys.get("h", ""), keys.get("o", "")
                name = scope if scope.endswith("." + comment) else f"{scope}:{comment}"
                covers[name] = covers.get(name, 0) + count
                continue
            if kind not in ("v_line", "v_branch") or not path.startswith("rtl/"):
                continue
            line_number = int(keys.get("l", "0") or 0)
            if any(start <= line_number <= end for start, end in spans.get(path, ())):
                continue
            parts = path.split(os.sep)
            unit = parts[1] if len(parts) > 2 else os.path.splitext(parts[1])[0]
            point = (unit, kind, path, keys.get("l"), keys.get("n"), keys.get("o"))
            points[point] = points.get(point, 0) + count
    return points, covers


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def source_line(path, line, cache={}):
    if path not in cache:
        with open(os.path.join(ROOT, path), errors="replace") as handle:
            cache[path] = handle.read().splitlines()
    lines = cache[path]
    number = int(line) if line and line.isdigit() else 0
    return " ".join(lines[number - 1].split())[:100] if 0 < number <= len(lines) else ""


def report(points, covers, out):
    units = {}
    below = []
    for (unit, kind, path, line, *_), count in sorted(
            points.items(), key=lambda item: (item[0][2], int(item[0][3] or 0), item[0][1:])):
        totals = units.setdefault(unit, [0, 0, 0, 0])
        index = 0 if kind == "v_line" else 2
        totals[index] += 1
        totals[index + 1] += count > 0
        if count == 0:
            below.append(f"{path}:{line} {'branch' if index else 'line  '} "
                         f"{source_line(path, line)}")
    total = [sum(u[i] for u in units.values()) for i in range(4)]
    out(f"{'unit':12s} {'lines':>19s} {'branches':>19s}")
    for name in sorted(units) + ["total"]:
        lines, lines_hit, branches, branches_hit = units[name] if name != "total" else total
        out(f"{name:12s} {lines_hit:6d}/{lines:<6d}{percent(lines_hit, lines):6.1f}% "
            f"{branches_hit:6d}/{branches:<6d}{percent(branches_hit, branches):6.1f}%")
    with open(os.path.join(BUILD, "missed.txt"), "w") as handle:
        handle.write("\n".join(below) + "\n")
    out(f"{len(below)} points never reached, listed in build/coverage/missed.txt")

    out("\nexclusions:")
    for pattern, reason in EXCLUDED:
        out(f"  {pattern}: {reason}")
    for path, name in ELABORATION_ONLY:
        out(f"  {path} function {name}: computes localparams only, so it runs during elaboration "
            "and never in simulation")
    for path, reason in CHECKERS_LEFT_OUT.items():
        out(f"  {path} not built: {reason}")

    missing = []
    out("\ncover points:")
    for name in sorted(covers):
        hit = covers[name] > 0
        note = "" if hit else (f" (known: {COVER_KNOWN[name]})" if name in COVER_KNOWN else "")
        out(f"  {'hit    ' if hit else 'not hit'} {name} {covers[name]}{note}")
        if not hit and name not in COVER_KNOWN:
            missing.append(name)
    if not covers:
        missing.append("no cover point in the data")

    line_total, branch_total = percent(total[1], total[0]), percent(total[3], total[2])
    short = [name for name, (lines, lines_hit, branches, branches_hit) in sorted(units.items())
             if min(percent(lines_hit, lines), percent(branches_hit, branches)) < TARGET]
    met = line_total >= TARGET and branch_total >= TARGET and not short
    out(f"\nlines {line_total:.1f}%, branches {branch_total:.1f}%, target {TARGET:.0f}% in total "
        "and in every unit: " + ("met" if met else "not met"))
    if short:
        out(f"units below the target: {' '.join(short)}")
    if missing:
        out(f"cover points never hit: {' '.join(missing)}")
    return met and not missing


def report_file(tests, failed):
    """Report of the merged data, printed and kept in build/coverage/report.txt."""
    with open(os.path.join(BUILD, "report.txt"), "w") as handle:
        def out(text=""):
            print(text, flush=True)
            handle.write(text + "\n")

        benches = sorted({t["top"] for t in tests})
        out(f"data of {len(tests)} tests of {len(benches)} testbenches: {' '.join(benches)}")
        if failed:
            out(f"failed tests, whose data is left out: {' '.join(failed)}")
        out()
        return report(*read_points(merge(tests)), out)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("patterns", nargs="*", help="report on these tests only")
    parser.add_argument("--report", action="store_true", help="report on the data of the runs "
                        "(what the script does without --make or --verilate)")
    parser.add_argument("--make", action="store_true", help="print the coverage runs for make")
    parser.add_argument("--all", action="store_true", help="every test but LEFT_OUT, not the "
                        "list of dv/coverage.txt")
    parser.add_argument("--choose", action="store_true", help="write dv/coverage.txt from the "
                        "data of a run with --all")
    parser.add_argument("--verilate", nargs=2, metavar=("TOP", "FILELIST"),
                        help="verilate one testbench into build/coverage/obj/TOP")
    options = parser.parse_args()
    if options.make:
        return make_rules(options.all)
    if options.choose:
        return choose()
    if options.verilate:
        return verilate(*options.verilate)

    tests = selected(options.all, options.patterns)
    if not tests:
        sys.exit("coverage: no tests matched")
    measured, failed, known = [], [], []
    for test in tests:
        path = os.path.join(BUILD, "run", test["name"], "result")
        result = open(path).read().split(None, 1) if os.path.exists(path) else ["FAIL", "no result"]
        if result[0] == "PASS":
            measured.append(test)
        else:
            (known if "known" in test else failed).append(test["name"])
            print(run_tests.line_of(test, False, result[1].strip(), 0, "build/coverage/run"))
    os.makedirs(BUILD, exist_ok=True)
    ok = report_file(measured, failed + known)
    for name, reason in LEFT_OUT.items():
        print(f"left out of the coverage run: {name}: {reason}")
    if not options.all:
        rest = len(selected(True)) - len(selected(False))
        print(f"left out of the coverage run: {rest} more tests, whose every point and cover point "
              "the tests of dv/coverage.txt reach")
    print(f"{len(tests)} tests, {len(failed)} failed" + (f", {len(known)} known issues failed"
                                                         if known else ""))
    sys.exit(0 if ok and not failed else 1)


if __name__ == "__main__":
    main()
