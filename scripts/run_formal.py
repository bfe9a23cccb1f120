#!/usr/bin/env python3
"""Run every SymbiYosys proof under formal/ and fail unless each one ends in PASS."""
import glob
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def main():
    proofs = sorted(glob.glob(os.path.join(ROOT, "formal", "*", "*.sby")))
    if not proofs:
        sys.exit("run_formal: no proofs found")
    passed = failed = 0
    for sby in proofs:
        name = os.path.splitext(os.path.basename(sby))[0]
        work = os.path.join(ROOT, "build", "formal", name)
        shutil.rmtree(work, ignore_errors=True)
        os.makedirs(os.path.dirname(work), exist_ok=True)
        try:
            result = subprocess.run(["sby", "-f", "-d", work, sby], cwd=os.path.dirname(sby),
                                    capture_output=True, text=True, timeout=900,
                                    env=dict(os.environ, TMPDIR="/tmp"))
            status = open(os.path.join(work, "status")).read().split()[0] \
                if os.path.exists(os.path.join(work, "status")) else "ERROR"
            ok = result.returncode == 0 and status == "PASS"
        except subprocess.TimeoutExpired:
            ok, status = False, "TIMEOUT"
        if ok:
            passed += 1
            print(f"PASS  {name}")
        else:
            failed += 1
            print(f"FAIL  {name}: {status}, log in build/formal/{name}/logfile.txt")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
