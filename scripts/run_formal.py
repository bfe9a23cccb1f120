#!/usr/bin/env python3
"""Run every SymbiYosys proof under formal/ and fail unless each one ends in PASS."""
import glob
import os
import shutil
import subprocess
import sys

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


def main():
    proofs = sorted(glob.glob(os.path.join(ROOT, "formal", "*", "*.sby")))
    if not proofs:
        sys.exit("run_formal: no proofs found")
    work = os.path.join(ROOT, "build", "formal")
    os.makedirs(work, exist_ok=True)
    passed = failed = 0
    for sby in proofs:
        base = os.path.splitext(os.path.basename(sby))[0]
        names = [f"{base}_{t}" for t in tasks(sby)] or [base]
        for name in names:
            shutil.rmtree(os.path.join(work, name), ignore_errors=True)
        try:
            subprocess.run(["sby", "-f", localize(sby, work)], cwd=work, capture_output=True, text=True,
                           timeout=3600, env=dict(os.environ, TMPDIR="/tmp"))
        except subprocess.TimeoutExpired:
            pass
        for name in names:
            path = os.path.join(work, name, "status")
            status = open(path).read().split()[0] if os.path.exists(path) else "ERROR"
            if status == "PASS":
                passed += 1
                print(f"PASS  {name}")
            else:
                failed += 1
                print(f"FAIL  {name}: {status}, log in build/formal/{name}/logfile.txt")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
