#!/usr/bin/env python3
import argparse
import heapq
import json
import os
import re
import resource
import select
import shutil
import signal
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
BUILD = os.path.join(ROOT, "build", "coverage")
TARGET = 90.0
TOP_BENCH = "tb_top"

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

VERILATOR = ["verilator", "--main", "--exe", "--timing", "--assert", "--coverage-line",
             "--coverage-user", "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal",
             "-Wno-lint", "-Wno-style"]

# gcc's time at -O1 grows far faster than the size of one function, and a testbench whose tasks
# are all inlined into its initial block gives a function of over 100,000 lines, which took
# longer to compile than the whole top level. A generated file holding a function longer than
# this is compiled like the cold code, without optimization.
OPT = {"OPT_FAST": "-O1", "OPT_SLOW": "-O0", "OPT_GLOBAL": "-O1"}
LONG_FUNCTION = 40000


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


class Slots:
    """Job slots shared with make through its jobserver, so that every compiler, simulation and
    verilation together never exceeds the count."""

    def __init__(self, count):
        self.read, self.write = os.pipe()
        os.write(self.write, b"+" * count)
        self.count = count

    def take(self):
        # make sets the pipe non-blocking
        while True:
            select.select([self.read], [], [])
            try:
                return os.read(self.read, 1)
            except BlockingIOError:
                continue

    def give(self, token):
        os.write(self.write, token)

    def make_env(self):
        env = dict(os.environ)
        env["MAKEFLAGS"] = f"-j{self.count} --jobserver-auth={self.read},{self.write}"
        env.pop("MFLAGS", None)
        return env


# every command runs in a session of its own, so that a time-out ends all of it; an interrupted
# run ends them all
ACTIVE = set()
ACTIVE_LOCK = threading.Lock()


def stop(signum, _frame):
    with ACTIVE_LOCK:
        for pid in ACTIVE:
            try:
                os.killpg(pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
    os._exit(128 + signum)


def execute(command, log, cwd=ROOT, env=None, timeout=None, shell=False, fds=()):
    """Exit code and (wall, user+sys) seconds of one command and everything it waited for."""
    start = time.time()
    process = subprocess.Popen(command, cwd=cwd, env=env, shell=shell, stdout=log,
                               stderr=subprocess.STDOUT, pass_fds=fds, start_new_session=True)
    expired = []

    def expire():
        expired.append(True)
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    with ACTIVE_LOCK:
        ACTIVE.add(process.pid)
    timer = threading.Timer(timeout, expire) if timeout else None
    if timer:
        timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    with ACTIVE_LOCK:
        ACTIVE.discard(process.pid)
    process.returncode = os.waitstatus_to_exitcode(status)
    if timer:
        timer.cancel()
    if expired:
        raise subprocess.TimeoutExpired(command, timeout)
    return process.returncode, time.time() - start, usage.ru_utime + usage.ru_stime


class Bench:
    def __init__(self, top, files):
        self.top = top
        self.files = files
        self.folder = os.path.join(BUILD, "obj", top)
        self.binary = os.path.join(self.folder, "V" + top)
        self.ok = None
        self.times = {}
        self.long = []


def verilate(bench):
    if os.path.isdir(bench.folder):
        shutil.rmtree(bench.folder)
    os.makedirs(bench.folder)
    config = os.path.join(bench.folder, "cover.vlt")
    with open(config, "w") as handle:
        handle.write("`verilator_config\n")
        for pattern, _ in EXCLUDED:
            handle.write(f"coverage_off -file \"{pattern}\"\n")
            handle.write(f"coverage_off -file \"{ROOT}/{pattern}\"\n")
    sources = os.path.join(bench.folder, "sources.f")
    with open(sources, "w") as handle:
        handle.write("\n".join(flatten(bench.files)) + "\n")
    command = VERILATOR + ["--top-module", bench.top, "-Mdir", bench.folder, config, "-f", sources]
    with open(os.path.join(bench.folder, "verilate.log"), "w") as log:
        code, wall, cpu = execute(command, log)
    bench.times["verilate"] = (wall, cpu)
    if code != 0:
        return False

    # the wrapper that sets the optimization, and compiles files with a long function cold
    prefix = "V" + bench.top
    for name in sorted(os.listdir(bench.folder)):
        if not name.endswith(".cpp") or "__Slow" in name or name.endswith("__main.cpp"):
            continue
        longest = 0
        start = None
        with open(os.path.join(bench.folder, name), errors="replace") as handle:
            for number, line in enumerate(handle):
                if start is None and re.match(r"[A-Za-z].*\)\s*\{\s*$", line):
                    start = number
                elif start is not None and line.startswith("}"):
                    longest = max(longest, number - start)
                    start = None
        if longest > LONG_FUNCTION:
            bench.long.append((name, longest))
    with open(os.path.join(bench.folder, "cover.mk"), "w") as handle:
        handle.write(f"include {prefix}.mk\n")
        for name, value in OPT.items():
            handle.write(f"{name} = {value}\n")
        for name, _ in bench.long:
            target = name[:-4] + ".o"
            handle.write(f"{target}: private OPT_FAST = $(OPT_SLOW)\n")
            handle.write(f"{target}: private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)\n")
            handle.write(f"{target}: {prefix}__pch.h.slow.gch\n")
    return True


def global_objects(bench):
    """The run-time library's objects that the testbench's makefile links."""
    with open(os.path.join(bench.folder, f"V{bench.top}_classes.mk")) as handle:
        text = handle.read()
    names = []
    for block in re.findall(r"^VM_GLOBAL_(?:FAST|SLOW) \+= \\\n((?:  \S+ \\\n)*)", text, re.M):
        names += [word + ".o" for word in block.split() if word != "\\"]
    return names


def build_runtime(bench, slots):
    """Compiles the run-time library once, in the first testbench's folder, for all of them.
    Every testbench is verilated with the same options, so its objects are the same."""
    folder = os.path.join(BUILD, "obj", "runtime")
    if os.path.isdir(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    names = global_objects(bench)
    with open(os.path.join(folder, "build.log"), "w") as log:
        code, wall, cpu = execute(["make", "-f", "cover.mk"] + names, log, cwd=bench.folder,
                                  env=slots.make_env(), fds=(slots.read, slots.write))
    if code != 0:
        return False, wall, cpu
    for name in names:
        shutil.copy2(os.path.join(bench.folder, name), os.path.join(folder, name))
    return True, wall, cpu


def compile_bench(bench, slots):
    runtime = os.path.join(BUILD, "obj", "runtime")
    for name in global_objects(bench):
        shared = os.path.join(runtime, name)
        local = os.path.join(bench.folder, name)
        if os.path.exists(shared) and not os.path.exists(local):
            shutil.copy2(shared, local)
    with open(os.path.join(bench.folder, "compile.log"), "w") as log:
        code, wall, cpu = execute(["make", "-f", "cover.mk"], log, cwd=bench.folder,
                                  env=slots.make_env(), fds=(slots.read, slots.write))
    bench.times["compile"] = (wall, cpu)

    # the objects take several gigabytes and every run verilates afresh
    for name in os.listdir(bench.folder):
        if name.endswith((".o", ".gch", ".a")):
            os.remove(os.path.join(bench.folder, name))
    return code == 0 and os.path.exists(bench.binary)


def run(test, bench, timeout):
    folder = os.path.join(BUILD, "run", test["name"])
    if os.path.isdir(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    data = os.path.join(folder, "coverage.dat")
    log_path = os.path.join(folder, "sim.log")
    extra = (f"+verilator+seed+{test['seed']} +verilator+rand+reset+2 "
             f"+verilator+coverage+file+{data}")
    wall = cpu = 0.0
    with open(log_path, "w") as log:
        def step(command):
            nonlocal wall, cpu
            code, seconds, used = execute(command.replace("{build}", folder), log, shell=True,
                                          timeout=timeout)
            wall += seconds
            cpu += used
            return code

        try:
            if "prep" in test and step(test["prep"]) != 0:
                return False, "prep failed", wall, cpu
            if step(f"{bench.binary} {run_tests.plusargs(test, folder)} {extra}") != 0:
                return False, "simulation failed", wall, cpu
            if "post" in test and step(test["post"]) != 0:
                return False, "post check failed", wall, cpu
        except subprocess.TimeoutExpired:
            return False, "wall-clock time-out", wall, cpu
    with open(log_path, errors="replace") as log:
        if "TEST PASSED" not in log.read():
            return False, "no TEST PASSED line", wall, cpu
    if not os.path.exists(data) or os.path.getsize(data) == 0:
        return False, "no coverage data", wall, cpu

    # a passing test keeps its log and data only, because the cases of the top level take gigabytes
    for name in os.listdir(folder):
        if name not in ("sim.log", "coverage.dat"):
            path = os.path.join(folder, name)
            shutil.rmtree(path) if os.path.isdir(path) else os.remove(path)
    return True, "", wall, cpu


class Scheduler:
    """Runs jobs as their inputs become ready, the most urgent first, each holding one slot.
    While a wide job (the top level's compile) runs, one other job at most runs beside it, so
    that its make takes the other slots and the long top-level tests start early."""

    def __init__(self, slots):
        self.slots = slots
        self.ready = []
        self.running = 0
        self.wide = 0
        self.order = 0
        self.lock = threading.Condition()

    def add(self, priority, work, wide=False):
        with self.lock:
            self.order += 1
            heapq.heappush(self.ready, (priority, self.order, wide, work))
            self.lock.notify_all()

    def loop(self):
        while True:
            with self.lock:
                while self.running and (not self.ready or (
                        self.wide and not self.ready[0][2] and self.running - self.wide >= 1)):
                    self.lock.wait()
                if not self.ready:
                    return
            token = self.slots.take()
            with self.lock:
                if not self.ready:
                    self.slots.give(token)
                    continue
                _, _, wide, work = heapq.heappop(self.ready)
                self.running += 1
                self.wide += wide
            threading.Thread(target=self.finish, args=(work, token, wide)).start()

    def finish(self, work, token, wide):
        try:
            work()
        except Exception as error:  # noqa: BLE001 - printed, and the job counts as failed
            print(f"coverage: internal error: {error!r}", flush=True)
            FAILURES.append(f"internal error: {error!r}")
        finally:
            self.slots.give(token)
            with self.lock:
                self.running -= 1
                self.wide -= wide
                self.lock.notify_all()


FAILURES = []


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
    met = line_total >= TARGET and branch_total >= TARGET
    out(f"\nlines {line_total:.1f}%, branches {branch_total:.1f}%, target {TARGET:.0f}%: "
        + ("met" if met else "not met"))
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


def expected_seconds(test, history):
    return history.get(test["name"], int(test["knobs"].get("BUDGET", "0"), 0) / 50000.0)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("patterns", nargs="*")
    parser.add_argument("-j", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--skip-bench", action="append", default=[],
                        help="leave out the tests of this testbench")
    parser.add_argument("--report", action="store_true",
                        help="report the data of an earlier run without building or running")
    options = parser.parse_args()
    tests = [t for t in run_tests.load(options.patterns) if t["top"] not in options.skip_bench]
    if not tests:
        sys.exit("coverage: no tests matched")
    os.makedirs(BUILD, exist_ok=True)
    if options.report:
        missing = [t["name"] for t in tests if not os.path.exists(
            os.path.join(BUILD, "run", t["name"], "coverage.dat"))]
        measured = [t for t in tests if t["name"] not in missing]
        ok = report_file(measured, missing)
        sys.exit(0 if ok and not missing else 1)

    start = time.time()
    benches = {}
    for test in tests:
        bench = benches.setdefault(test["top"], Bench(test["top"], test["build_files"]))
        if bench.files != test["build_files"]:
            sys.exit(f"coverage: {test['top']} is built from two filelists")
    history_path = os.path.join(BUILD, "times.json")
    history = {}
    if os.path.exists(history_path):
        with open(history_path) as handle:
            history = json.load(handle)

    signal.signal(signal.SIGINT, stop)
    signal.signal(signal.SIGTERM, stop)
    slots = Slots(options.j)
    scheduler = Scheduler(slots)
    lock = threading.Lock()
    results = {}
    runtime = {"state": None, "waiting": []}

    # the top level's build and longest tests are the critical path, so they go first
    def urgency(bench):
        return 0 if bench.top == TOP_BENCH else 1

    def test_done(test, ok, why, wall, cpu):
        with lock:
            results[test["name"]] = (ok, why, wall, cpu)
            if ok:
                print(f"PASS  {test['name']}  ({wall:.0f} s)", flush=True)
            elif "known" in test:
                print(f"KNOWN {test['name']}: {why}; known issue: {test['known']}", flush=True)
            else:
                print(f"FAIL  {test['name']}: {why}, log in build/coverage/run/{test['name']}/"
                      "sim.log", flush=True)

    def start_tests(bench):
        for test in tests:
            if test["top"] == bench.top:
                scheduler.add((2, -expected_seconds(test, history)),
                              lambda test=test: test_done(test, *run(test, bench, options.timeout)))

    def compiled(bench):
        bench.ok = compile_bench(bench, slots)
        wall, cpu = bench.times["compile"]
        print(f"{'built ' if bench.ok else 'FAILED'} {bench.top}: compiled in {wall:.0f} s, "
              f"{cpu:.0f} s of CPU", flush=True)
        if bench.ok:
            start_tests(bench)
        else:
            FAILURES.append(f"build of {bench.top}")

    def queue_compile(bench):
        scheduler.add((urgency(bench), 1, -len(bench.long)), lambda: compiled(bench),
                      wide=bench.top == TOP_BENCH)

    def runtime_done(ok, wall, cpu):
        with lock:
            runtime["state"] = ok
            waiting, runtime["waiting"] = runtime["waiting"], []
        print(f"{'built ' if ok else 'FAILED'} run-time library in {wall:.0f} s, {cpu:.0f} s of "
              "CPU", flush=True)
        if not ok:
            FAILURES.append("build of the run-time library")
            return
        for bench in waiting:
            queue_compile(bench)

    def verilated(bench):
        ok = verilate(bench)
        wall, cpu = bench.times["verilate"]
        long = "".join(f", {name} ({lines} lines) cold" for name, lines in bench.long)
        print(f"{'verilated' if ok else 'FAILED   '} {bench.top} in {wall:.0f} s{long}", flush=True)
        if not ok:
            bench.ok = False
            FAILURES.append(f"verilation of {bench.top}")
            return
        with lock:
            first = runtime["state"] is None
            if first:
                runtime["state"] = "building"
            state = runtime["state"]
            if state == "building" and not first:
                runtime["waiting"].append(bench)
        if first:
            runtime["waiting"].append(bench)
            scheduler.add((0, 0), lambda: runtime_done(*build_runtime(bench, slots)))
        elif state is True:
            queue_compile(bench)

    # the smallest testbench verilates in a second, so that the run-time library starts early
    order = sorted(benches.values(), key=lambda b: len(flatten(b.files)))
    for rank, bench in enumerate(order):
        scheduler.add((0 if rank == 0 or bench.top == TOP_BENCH else 1, 0, rank),
                      lambda bench=bench: verilated(bench))
    scheduler.loop()

    built = time.time()
    failed = [t["name"] for t in tests if not results.get(t["name"], (False,))[0]
              and "known" not in t]
    for test in tests:
        if test["name"] not in results and "known" not in test:
            print(f"FAIL  {test['name']}: testbench not built", flush=True)

    # times of each testbench, and the test times that order the next run
    for name, (ok, _, wall, _) in results.items():
        if ok:
            history[name] = round(wall, 1)
    with open(history_path, "w") as handle:
        json.dump(history, handle, indent=1, sort_keys=True)
    with open(os.path.join(BUILD, "times.txt"), "w") as handle:
        handle.write(f"{'testbench':16s} {'verilate':>9s} {'compile':>9s} {'cpu':>7s} "
                     f"{'tests':>5s} {'run':>7s} {'cpu':>7s} {'longest':>7s}\n")
        for bench in sorted(benches.values(), key=lambda b: b.top):
            runs = [results[t["name"]] for t in tests
                    if t["top"] == bench.top and t["name"] in results]
            verilate_wall = bench.times.get("verilate", (0, 0))[0]
            compile_wall, compile_cpu = bench.times.get("compile", (0, 0))
            handle.write(f"{bench.top:16s} {verilate_wall:8.0f}s {compile_wall:8.0f}s "
                         f"{compile_cpu:6.0f}s {len(runs):5d} {sum(r[2] for r in runs):6.0f}s "
                         f"{sum(r[3] for r in runs):6.0f}s "
                         f"{max([r[2] for r in runs] or [0]):6.0f}s\n")

    measured = [t for t in tests if results.get(t["name"], (False,))[0]]
    ok = report_file(measured, failed + [t["name"] for t in tests if "known" in t
                                         and not results.get(t["name"], (False,))[0]])
    merged = time.time()
    children = resource.getrusage(resource.RUSAGE_CHILDREN)
    own = resource.getrusage(resource.RUSAGE_SELF)
    cpu = children.ru_utime + children.ru_stime + own.ru_utime + own.ru_stime
    print(f"{len(tests)} tests, {len(failed)} failed; builds and runs {built - start:.0f} s, "
          f"merge and report {merged - built:.0f} s, {merged - start:.0f} s in all, "
          f"{cpu:.0f} s of CPU; times of each testbench in build/coverage/times.txt")
    if failed:
        print(f"failed: {' '.join(failed)}")
    for failure in FAILURES:
        print(f"failed: {failure}")
    sys.exit(0 if ok and not failed and not FAILURES else 1)


if __name__ == "__main__":
    main()
