#!/usr/bin/env python3
"""Mutation flow: draw one-line RTL faults into a table, then run each against its unit's tests.

draw: lists the candidate lines of rtl/ (a line that holds an operator of OPERATORS, outside
comments and declarations), or of one unit with --unit, splits them into control and data lines,
draws half of the rows from each with shuf on a fixed seed, and appends them to
dv/mutants/table.tsv. Rows already in the table are kept, so later draws only add rows. With
--since REV only the lines that git reports as added or changed since REV are candidates, so that
a feature's rows fall on its own code.

make mutants (see the Makefile) runs one job per row whose unit dv/mutants/units.txt lists (the
rules come from `make`): `row ID` applies the row to a copy of the tree and runs there the tests
that the row's tests field names (test names or patterns of scripts/run_tests.py, in that order,
so that a row may name the test that kills it first), one at a time. With --preps, as make runs
it after the preps of those tests, the tests link their prep folders from build/prep. A row is
killed when a test fails through a check, an assertion or the cycle watchdog, and its remaining
tests are skipped. A row whose copy does not parse is reported as not building, a wall-clock
time-out is no kill, and a failed prep fails the row.
`report` fails on a survivor unless dv/mutants/waivers.txt names it with a reason (at most two)
or dv/mutants/equivalent.txt names it as proved equivalent by `prove`, which runs eqy on the
mutated module against the design. eqy matches registers by name, so it cannot prove a row that
changes a value a register takes while nothing reads it; `prove --register --when` covers that
case with a one-cycle check of the two modules (see prove_step).
"""
import argparse
import csv
import glob
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
UNITS = os.path.join(ROOT, "dv", "mutants", "units.txt")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.txt")
EQUIVALENT = os.path.join(ROOT, "dv", "mutants", "equivalent.txt")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "tests"]

# fixed operator list, tried in this order; the first that applies to a line is used
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" >= ", " > "),
    (" > ", " >= "),
    (" + 1", " - 1"),
    (" - 1", " + 1"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " | "),
    ("!", ""),
]
# the tests that run against a mutant of each unit, as name patterns of scripts/run_tests.py
TESTS = {"common": "common_", "en_get": "get_ctl_ get_out_ get_plan", "en_hfc": "hfc_",
         "en_hfd": "hfd_ get_arc_", "en_lzc": "lzc_", "en_lzd": "lzd_", "en_tier": "tier_",
         "top": "top_rs42_u4k"}
CONTROL = re.compile(r"valid|ready|state|count|cnt|ptr|busy|err|last|grant|req|full|empty|"
                     r"credit|stall|done|start|pending|abort|_en\b|enable")
SKIP = re.compile(r"^\s*(//|input|output|inout|localparam|parameter|`|wire\s|reg\s|integer\s|"
                  r"module|endmodule|\.\w+\s*\(|for\s*\(|if\s*\(!rst_n\))")


def unit_of(path):
    parts = os.path.relpath(path, ROOT).split(os.sep)
    return parts[1] if len(parts) > 2 else os.path.splitext(parts[1])[0]


def mutate(text):
    code = text.split("//")[0]
    for old, new in OPERATORS:
        if old in code:
            if old == "!" and ("!=" in code or "!" not in code.replace("!=", "")):
                continue
            index = code.index(old) if old != "!" else code.replace("!=", "  ").index("!")
            return old, new, text[:index] + new + text[index + len(old):]
    return None


def candidates():
    rows = []
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "**", "*.v"), recursive=True)):
        if "/include/" in path:
            continue
        for number, text in enumerate(open(path), 1):
            if SKIP.match(text) or not text.strip() or mutate(text) is None:
                continue
            kind = "control" if CONTROL.search(text.split("//")[0]) else "data"
            rows.append((os.path.relpath(path, ROOT), number, kind))
    return rows


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def shuf(lines, count, seed):
    source = os.path.join(ROOT, "build", "mutants", "seed")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True,
                            check=True)
    return [line for line in result.stdout.splitlines() if line]


def changed_lines(since):
    """(file, line) of every line of rtl/ added or changed since the revision since."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", "rtl"], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    lines = set()
    path = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and path:
            added = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
            first, count = int(added.group(1)), int(added.group(2) or 1)
            lines.update((path, number) for number in range(first, first + count))
    return lines


def draw(options):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    changed = changed_lines(options.since) if options.since else None
    pool = [c for c in candidates() if (c[0], str(c[1])) not in taken
            and (changed is None or (c[0], c[1]) in changed)
            and (not options.unit or unit_of(os.path.join(ROOT, c[0])) == options.unit)]
    added = []
    shares = {"control": options.count // 2, "data": options.count // 2}
    if options.kind:
        shares = {options.kind: options.count}
    for kind, share in shares.items():
        lines = [f"{f}:{n}" for f, n, k in pool if k == kind]
        for picked in shuf(lines, share, options.seed):
            path, number = picked.rsplit(":", 1)
            text = open(os.path.join(ROOT, path)).read().splitlines()[int(number) - 1]
            old, new, _ = mutate(text)
            added.append({"file": path, "line": number, "kind": kind, "old": text.strip(),
                          "new": mutate(text)[2].strip(), "unit": unit_of(path),
                          "tests": TESTS.get(unit_of(path), unit_of(path) + "_")})
    last = max([int(r["id"][1:]) for r in rows] or [0])
    for index, row in enumerate(added, last + 1):
        row["id"] = f"M{index:02d}"
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows + added)
    print(f"mutants: {len(added)} rows added, {len(rows) + len(added)} in the table")


def apply(row, work):
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns("build", ".git"))
    path = os.path.join(work, row["file"])
    if not os.path.exists(path):
        return "line gone"
    lines = open(path).read().split("\n")
    # edits above a row move its line, so the nearest line with the same text stands for it
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return "line gone"
    number = min(matches, key=lambda i: abs(i + 1 - int(row["line"])))
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    parse = subprocess.run(["slang", "--parse-only", "-q", "-I", os.path.join(work, "rtl", "include"),
                            path], capture_output=True)
    return None if parse.returncode == 0 else "does not build"


def row_tests(row):
    return [t["name"] for t in run_tests.load(row["tests"].split()) if "known" not in t]


def run_row(row, timeout, preps=False):
    """Runs the row's tests one at a time in a mutated copy, in the order the row names them, and
    stops at the first kill. With preps, the tests take their prep folders from this tree's
    build/prep, which make fills before the row starts, because no prep reads rtl/."""
    work = os.path.join(ROOT, "build", "mutants", row["id"])
    problem = apply(row, work)
    if problem:
        return problem
    names = row_tests(row)
    if not names:
        return "names no test"
    shared = ["--preps", os.path.join(ROOT, "build", "prep")] if preps else []
    timed_out = []
    for name in names:
        # the copy keeps its own simulator cache, whose images are named by path, not content
        result = subprocess.run([sys.executable, "scripts/run_tests.py", "--exact",
                                 "--timeout", str(timeout)] + shared + [name], cwd=work,
                                capture_output=True, text=True, env=dict(
                                    os.environ, SIM_CACHE=os.path.join(work, "build", "sim-cache")))
        failed = [line for line in result.stdout.splitlines() if line.startswith("FAIL")]
        if result.returncode != 0 and not failed:
            return "test run broke: " + (result.stderr.strip().splitlines() or ["?"])[-1]
        # a prep does not depend on the RTL, so its failure kills nothing
        if any(": prep failed" in line for line in failed):
            return f"prep of {name} failed"
        if any("wall-clock time-out" in line for line in failed):
            timed_out.append(name)
        elif failed:
            shutil.rmtree(work, ignore_errors=True)
            return f"killed by {name}"
    if timed_out:
        return f"time-out in {' '.join(timed_out)} (no kill)"
    shutil.rmtree(work, ignore_errors=True)
    return f"survived {len(names)} tests"


def listed(path):
    """Row ids of a list file with their notes."""
    notes = {}
    if os.path.exists(path):
        for line in open(path):
            if line.strip() and not line.startswith("#"):
                ident, note = line.split(None, 1)
                notes[ident] = note.strip()
    return notes


def rows_to_run(options):
    units = set(open(UNITS).read().split()) if os.path.exists(UNITS) else set()
    rows = [r for r in read_table() if r["unit"] in units
            and (not options.unit or r["unit"] == options.unit)]
    if not rows:
        sys.exit("mutants: no rows for the units in dv/mutants/units.txt")
    return rows


def make(options):
    """make's rules, one job for each row."""
    rows = rows_to_run(options)
    owners = run_tests.prep_folders(run_tests.load())
    print("# generated by scripts/mutants.py make; do not edit")
    print(f"TIMED_mutants := {run_tests.timed('mutant', [r['id'] for r in rows], 'mutant-run')}")
    for entry in rows:
        ident = entry["id"]
        preps = sorted({owners[name] for name in row_tests(entry) if name in owners})
        print(f".PHONY: mutant-run/{ident}\n"
              f"mutant-run/{ident}:{''.join(' prep/' + name for name in preps)}\n"
              f"\t@$(MUTANTS) row {ident} --preps")


def row(options):
    """Runs one row and writes its outcome to build/mutants/ID.result."""
    picked = next(r for r in read_table() if r["id"] == options.id)
    start = time.time()
    try:
        outcome = run_row(picked, options.timeout, options.preps)
    except Exception as error:  # noqa: BLE001 - reported as the row's outcome, which fails
        outcome = f"run error: {error}"
    with open(os.path.join(ROOT, "build", "mutants", picked["id"] + ".result"), "w") as handle:
        handle.write(outcome + "\n")
    print(f"{picked['id']} {picked['file']}:{picked['line']} {outcome} ({time.time() - start:.0f} s)",
          flush=True)


def report(options):
    """Sums up the outcome of every row; a survivor fails unless it is proved or waived."""
    waived, proved = listed(WAIVERS), listed(EQUIVALENT)
    if len(waived) > 2:
        sys.exit("mutants: more than two waivers")
    killed = survived = 0
    for entry in rows_to_run(options):
        path = os.path.join(ROOT, "build", "mutants", entry["id"] + ".result")
        outcome = open(path).read().strip() if os.path.exists(path) else "no result"
        note = ""
        if outcome.startswith("killed"):
            killed += 1
        elif outcome in ("does not build", "line gone"):
            note = " (leaves the table)"
        elif entry["id"] in proved:
            killed += 1
            note = f" (proved equivalent: {proved[entry['id']]})"
        elif entry["id"] in waived:
            note = f" (waived: {waived[entry['id']]})"
        else:
            survived += 1
        print(f"{entry['id']} {entry['file']}:{entry['line']} {outcome}{note}")
    print(f"{killed} passed, {survived} failed")
    sys.exit(1 if survived else 0)


def prove_step(row, work, top, options):
    """Proves the mutated module equal to the design from any common state, one cycle at a time.
    Both copies are flattened, their flip-flops turned into inputs (the state) and outputs (the
    next state), and both are fed the same inputs and the same state, except that the register
    named by --register has a value of its own in each copy. One combinational check then shows
    that the outputs and the next state agree, and that the register's two values agree in the
    next state whenever --when holds for it, given that they agree when --when holds now. Two
    copies that start in the same state therefore never differ at their outputs."""
    text = open(os.path.join(work, "tree", row["file"])).read()
    with open(os.path.join(work, "mutant.v"), "w") as handle:
        handle.write(re.sub(rf"^module\s+{top}\b", f"module {top}_mutant", text, flags=re.M))
    words = open(os.path.join(ROOT, "rtl", row["unit"] + ".f")).read().split()
    includes = " ".join(f"-I {os.path.join(ROOT, w[len('+incdir+'):])}" for w in words
                        if w.startswith("+incdir+"))
    files = " ".join(os.path.join(ROOT, w) for w in words if w.endswith(".v") and w != row["file"])
    mutant = top + "_mutant"

    # both copies, flattened, with the asynchronous resets made synchronous
    def side(name, path):
        return (f"read_slang {includes} {files} {path} --top {name}; hierarchy -top {name}; proc; "
                f"flatten; hierarchy -top {name}; design -stash {name}")
    read = "; ".join([side(top, os.path.join(ROOT, row["file"])), side(mutant, "mutant.v"),
                      f"design -copy-from {top} -as {top} {top}",
                      f"design -copy-from {mutant} -as {mutant} {mutant}",
                      "async2sync", "opt_clean -purge", "write_json flat.json"])
    subprocess.run(["yosys", "-q", "-p", read], cwd=work, check=True)

    # the registers whose output async2sync left unnamed get a name, so that expose keeps them
    flat = json.load(open(os.path.join(work, "flat.json")))["modules"]
    script = [read.replace("; write_json flat.json", "")]
    bases = {}
    for name, module in flat.items():
        wires = {}
        for wire, net in module["netnames"].items():
            wires.setdefault(tuple(net["bits"]), []).append(wire)
        script.append(f"cd {name}")
        for cell, body in module["cells"].items():
            if body["type"] != "$dff":
                continue
            register = cell.split("$driver$")[-1]
            named = [w for w in wires.get(tuple(body["connections"]["Q"]), [])
                     if not w.startswith("$")]
            if named:
                bases[register] = named
            else:
                script.append(f"rename {wires[tuple(body['connections']['Q'])][0]} "
                              f"{register}_state")
                bases[register] = [register + "_state"]
        script.append("cd ..")
    script += ["expose -evert-dff", "opt_clean", "write_rtlil step.il", "write_json step.json"]
    with open(os.path.join(work, "step.ys"), "w") as handle:
        handle.write("\n".join(script) + "\n")
    subprocess.run(["yosys", "-q", "-s", "step.ys"], cwd=work, check=True)

    step = json.load(open(os.path.join(work, "step.json")))["modules"]
    left = sorted({cell["type"] for module in step.values() for cell in module["cells"].values()
                   if re.search(r"dff|dlatch|mem", cell["type"])})
    if left:
        sys.exit(f"mutants: {row['id']} keeps state that the check cannot share: {' '.join(left)}")
    ports = {name: module["ports"] for name, module in step.items()}
    if set(ports[top]) != set(ports[mutant]):
        sys.exit(f"mutants: {row['id']} the two copies have different registers")
    outputs = flat[top]["ports"]
    state = {}
    for register, names in bases.items():
        found = [n for n in names if n + ".q" in ports[top]]
        if found:
            state[register] = found[0].replace(".", "_")
    if options.register not in state:
        sys.exit(f"mutants: {row['id']} has no register {options.register}")

    # the check, with every register of --when read as its state now and in the next cycle
    def when(suffix):
        return re.sub(r"\b(\w+)\b", lambda m: state[m.group(1)] + suffix
                      if m.group(1) in state else m.group(1), options.when)
    kept = state[options.register]
    inputs, wires, design, copy, same = [], [], [], [], []
    for port, body in ports[top].items():
        width = len(body["bits"])
        vector = f"[{width - 1}:0] " if width > 1 else ""
        local = port.replace(".", "_")
        if port.endswith(".c") or port == "clk":
            continue
        if body["direction"] == "input":
            if local == kept + "_q":
                inputs += [f"input {vector}{local}", f"input {vector}{local}_mutant"]
                copy.append(f".\\{port} ({local}_mutant)")
            else:
                inputs.append(f"input {vector}{local}")
                copy.append(f".\\{port} ({local})")
            design.append(f".\\{port} ({local})")
        else:
            wires.append(f"  wire {vector}{local}, {local}_mutant;")
            design.append(f".\\{port} ({local})")
            copy.append(f".\\{port} ({local}_mutant)")
            if local != kept + "_d" and (port.endswith(".d") or port in outputs):
                same.append(f"({local} == {local}_mutant)")
    same.append(f"(!({when('_d')}) || ({kept}_d == {kept}_d_mutant))")
    agreed = f"!({when('_q')}) || ({kept}_q == {kept}_q_mutant)"
    check = "\n".join([f"module step_{row['id']} (", ",\n".join("    " + i for i in inputs), ");"]
                      + wires + [f"  {top} u_design ({', '.join(design)});",
                                 f"  {mutant} u_mutant ({', '.join(copy)});",
                                 f"  always @* if ({agreed})",
                                 "    assert (" + " &&\n      ".join(same) + ");", "endmodule", ""])
    with open(os.path.join(work, "step_check.v"), "w") as handle:
        handle.write(check)
    config = os.path.join(work, "step.sby")
    with open(config, "w") as handle:
        handle.write("[options]\nmode prove\n\n[engines]\nabc pdr\n\n[script]\nread_rtlil step.il\n"
                     f"read_verilog -formal step_check.v\nprep -top step_{row['id']}\n\n"
                     "[files]\nstep.il\nstep_check.v\n")
    return subprocess.run(["sby", "-f", config], cwd=work).returncode


def prove(options):
    """Try to prove a surviving row equivalent to the design with eqy, on the mutated module, or
    with the one-cycle check of prove_step where --register names the register that the row
    changes."""
    row = next(r for r in read_table() if r["id"] == options.id)
    work = os.path.join(ROOT, "build", "mutants", "prove_" + row["id"])
    problem = apply(row, os.path.join(work, "tree"))
    if problem:
        sys.exit(f"mutants: {row['id']} {problem}")
    top = re.search(r"^module\s+(\w+)", open(os.path.join(ROOT, row["file"])).read(), re.M).group(1)
    if options.register:
        if not options.when:
            sys.exit("mutants: --register needs --when")
        code = prove_step(row, work, top, options)
        print(f"mutants: {row['id']} " + ("proved equivalent" if code == 0 else
                                         "not proved equivalent"))
        sys.exit(code)
    files = [f for f in open(os.path.join(ROOT, "rtl", "en_top.f")).read().split()
             if f.endswith(".v") and f != row["file"]]
    def side(folder):
        return "\n".join([f"read_verilog -sv -lib {ROOT}/syn/macros.v",
                          f"read_verilog -sv -I {ROOT}/rtl/include " +
                          " ".join(os.path.join(folder, f) for f in files + [row["file"]]),
                          f"prep -top {top}"])
    config = os.path.join(work, "prove.eqy")
    with open(config, "w") as handle:
        handle.write(f"[gold]\n{side(ROOT)}\n\n[gate]\n{side(os.path.join(work, 'tree'))}\n\n"
                     "[strategy sby]\nuse sby\ndepth 2\nengine smtbmc bitwuzla\n")
    result = subprocess.run(["eqy", "-f", "-j", str(options.jobs), config], cwd=work,
                            env=dict(os.environ, TMPDIR="/tmp"))
    print(f"mutants: {row['id']} " + ("proved equivalent" if result.returncode == 0 else
                                     "not proved equivalent"))
    sys.exit(result.returncode)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["draw", "make", "row", "report", "prove"])
    parser.add_argument("id", nargs="?")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--kind", choices=["control", "data"],
                        help="draw every row of this kind, to replace a row that left the table")
    parser.add_argument("--unit", help="draw or run only the rows of this unit")
    parser.add_argument("--since", help="draw: only lines added or changed since this revision")
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="threads of eqy in prove")
    parser.add_argument("--register", help="prove: the register whose two values need to agree "
                        "only where --when holds")
    parser.add_argument("--when", help="prove: the condition on the registers of the module, in "
                        "Verilog, under which --register is read")
    parser.add_argument("--preps", action="store_true", help="row: take the tests' prep folders "
                        "from build/prep, which make fills first")
    parser.add_argument("--timeout", type=int, default=900,
                        help="wall-clock seconds a test may take; a time-out is no kill")
    options = parser.parse_args()
    {"draw": draw, "make": make, "row": row, "report": report,
     "prove": prove}[options.command](options)


if __name__ == "__main__":
    main()
