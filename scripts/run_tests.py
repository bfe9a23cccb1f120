#!/usr/bin/env python3
"""Run the simulation tests listed in dv/**/tests.txt.

Each non-comment line of a tests.txt holds key=value words:
  name=NAME top=MODULE files=FILELIST seed=N [prep=CMD] [post=CMD] [args=PLUSARGS] [known=REASON]
{build} in prep, post and args stands for the test's build folder. A test passes when prep, the
simulation and post exit 0 and the simulation printed "TEST PASSED". A test marked known= is a
known issue: it is run and reported, and its failure does not fail the run.
"""
import argparse
import concurrent.futures
import glob
import os
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def load(patterns):
    tests = []
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "**", "tests.txt"), recursive=True)):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                fields = dict(word.split("=", 1) for word in shlex.split(line))
                for key in ("name", "top", "files", "seed"):
                    if key not in fields:
                        sys.exit(f"{os.path.relpath(path, ROOT)}:{number}: missing {key}")
                if not patterns or any(p in fields["name"] for p in patterns):
                    tests.append(fields)
    return tests


def run(test, sim, timeout):
    build = os.path.join(ROOT, "build", "test", test["name"])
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
            args = test.get("args", "").replace("{build}", build)
            command = f"{sim} {test['files']} {test['top']} {test['seed']} {args}"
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("patterns", nargs="*")
    parser.add_argument("-j", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1200)
    options = parser.parse_args()
    sim = os.environ.get("SIM", os.path.join(ROOT, "tools", "sim"))
    tests = load(options.patterns)
    if not tests:
        sys.exit("no tests matched")
    passed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(options.j) as pool:
        for test, ok, why, seconds in pool.map(lambda t: run(t, sim, options.timeout), tests):
            if ok:
                passed += 1
                print(f"PASS  {test['name']}  ({seconds:.0f} s)")
            elif "known" in test:
                known += 1
                print(f"KNOWN {test['name']}: {why}; known issue: {test['known']}")
            else:
                failed += 1
                print(f"FAIL  {test['name']}: {why}, log in build/test/{test['name']}/sim.log")
    print(f"{passed} passed, {failed} failed" + (f", {known} known issues failed" if known else ""))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
