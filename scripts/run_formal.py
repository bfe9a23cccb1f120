#!/usr/bin/env python3
"""Run every SymbiYosys proof under formal/ in parallel and fail unless each one ends in PASS.

A proof that runs past its wall limit is stopped and counts as failed, as does an undecided one.
"""
import argparse
import concurrent.futures
import glob
import os
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def tasks(sby):
    names, inside = [], False
    for line in open(sby):
        line = line.strip()
        if line.startswith("["):
            inside = line == "[tasks]"
        elif inside and line and not line.startswith("#"):
            names.append(line.split()[0].rstrip(":"))
    return names


def localize(sby, work):
    """Copy an .sby file into the work folder with the paths of its [files] section made absolute."""
    folder, out, inside = os.path.dirname(sby), [], False
    for line in open(sby):
        text = line.strip()
        if text.startswith("["):
            inside = text == "[files]"
        elif inside and text and not text.startswith("#"):
            words = text.split()
            words[-1] = os.path.normpath(os.path.join(folder, words[-1]))
            line = " ".join(words) + "\n"
        out.append(line)
    copy = os.path.join(work, os.path.basename(sby))
    with open(copy, "w") as handle:
        handle.writelines(out)
    return copy


def run_one(copy, task, name, work, limit):
    shutil.rmtree(os.path.join(work, name), ignore_errors=True)
    command = ["sby", "-f", copy] + ([task] if task else [])
    start = time.monotonic()
    process = subprocess.Popen(command, cwd=work, stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT,
                               env=dict(os.environ, TMPDIR="/tmp"), start_new_session=True)
    try:
        process.wait(timeout=limit)
        timed_out = False
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        timed_out = True
    seconds = time.monotonic() - start
    path = os.path.join(work, name, "status")
    if timed_out:
        status = f"TIMEOUT after {limit} s"
    elif os.path.exists(path) and open(path).read().split():
        status = open(path).read().split()[0]
    else:
        status = "ERROR"
    return name, status, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=4)
    parser.add_argument("--limit", type=int, default=600, help="wall limit of each proof in seconds")
    parser.add_argument("patterns", nargs="*", help="run only proofs whose name holds one of these")
    args = parser.parse_args()

    proofs = sorted(glob.glob(os.path.join(ROOT, "formal", "*", "*.sby")))
    if not proofs:
        sys.exit("run_formal: no proofs found")
    work = os.path.join(ROOT, "build", "formal")
    os.makedirs(work, exist_ok=True)

    jobs = []
    for sby in proofs:
        base = os.path.splitext(os.path.basename(sby))[0]
        copy = localize(sby, work)
        for task in tasks(sby) or [None]:
            name = f"{base}_{task}" if task else base
            if not args.patterns or any(p in name for p in args.patterns):
                jobs.append((copy, task, name))
    if not jobs:
        sys.exit("run_formal: no proof matches")

    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, copy, task, name, work, args.limit) for copy, task, name in jobs]
        for future in concurrent.futures.as_completed(futures):
            name, status, seconds = future.result()
            if status == "PASS":
                print(f"PASS  {name:24s} {seconds:7.1f} s", flush=True)
            else:
                failed += 1
                print(f"FAIL  {name:24s} {seconds:7.1f} s  {status}, log in build/formal/{name}/logfile.txt",
                      flush=True)
    print(f"{len(jobs) - failed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
