#!/usr/bin/env python3
"""Mutation testing: draw a table of single-line faults in the RTL units, then run each one.

draw: picks 30 lines with shuf, half of them control logic, and a fault for each from
OPERATORS, and writes the table (id, file, line, class, old text, new text, test).
run:  applies each fault to a copy of rtl/ under build/mutants and runs its test in the
simulator. A failing test, its cycle watchdog included, kills the mutant; a mutant that
does not build is counted apart.
"""
import argparse
import glob
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants.tsv"
WORK = os.path.join(os.environ.get("BUILD", "build"), "mutants")
DRAWN = 30
UNIT_DIRS = ["ing", "adm", "buf", "qm", "rd", "sched", "drain", "csr"]
LINKED = ["dv", "lint", "scripts", "tools", "syn", "Makefile"]

# Fault operators, each a pattern and its replacement, tried on the first match in a line.
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<=\s)<(?=\s)", "<="),
    ("gt_to_ge", r"(?<=\s)>(?=\s)", ">="),
    ("add_to_sub", r"(?<=\s)\+(?=\s)", "-"),
    ("sub_to_add", r"(?<=\s)-(?=\s)", "+"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?!=)", ""),
    ("bitand_to_bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor_to_bitand", r"(?<=\s)\|(?=\s)", "&"),
]
CONTROL = re.compile(r"\bif\b|\bcase\b|\?|==|!=|&&|\|\||<\s|>\s|_state|_valid|_ready")
SKIP = re.compile(r"^\s*(//|/\*|\*|`|module\b|endmodule|input\b|output\b|parameter\b|localparam\b|"
                  r"genvar\b|wire\s+\[?[^=]*;$|reg\b[^=]*;$)")


def shuf(items, count=None):
    args = ["shuf"] + ([f"-n{count}"] if count else [])
    result = subprocess.run(args, input="\n".join(items) + "\n", capture_output=True, text=True,
                            check=True)
    return [line for line in result.stdout.split("\n") if line]


def unit_test(unit):
    """The test that a fault of this unit runs: the unit's own, else the first top-level one."""
    tests = f"dv/unit/{unit}/tests.txt"
    if os.path.isfile(f"dv/unit/{unit}/files.f"):
        if os.path.isfile(tests):
            words = next((l.split() for l in open(tests) if l.split() and l[0] != "#"), None)
            if words:
                return f"{unit}.{words[0] if not words[0].startswith('+') else 't0'}.sim"
        return f"{unit}.seed1.sim"
    for line in open("dv/tb/tests.txt"):
        if line.split() and not line.startswith("#"):
            return f"top.{line.split()[0]}.sim"
    sys.exit("mutants: no test to run")


def draw(args):
    if os.path.exists(args.table) and not args.force:
        sys.exit(f"mutants: {args.table} exists; it is drawn once")
    candidates = {"control": [], "data": []}
    for unit in UNIT_DIRS:
        for path in sorted(glob.glob(f"rtl/{unit}/*.v")):
            for number, text in enumerate(open(path), 1):
                code = text.split("//")[0].rstrip()
                if not code.strip() or SKIP.match(code):
                    continue
                if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                    continue
                kind = "control" if CONTROL.search(code) else "data"
                candidates[kind].append(f"{path}:{number}")
    rows = []
    for kind in ("control", "data"):
        for place in shuf(candidates[kind], DRAWN // 2):
            path, number = place.rsplit(":", 1)
            old = open(path).read().split("\n")[int(number) - 1]
            code = old.split("//")[0]
            usable = [name for name, pattern, _ in OPERATORS if re.search(pattern, code)]
            name = shuf(usable, 1)[0]
            _, pattern, replacement = next(op for op in OPERATORS if op[0] == name)
            new = re.sub(pattern, replacement, code, count=1) + old[len(code):]
            unit = path.split("/")[1]
            rows.append([path, number, kind, name, old.strip(), new.strip(), unit_test(unit)])
    with open(args.table, "w") as handle:
        handle.write("id\tfile\tline\tclass\toperator\told text\tnew text\ttest\n")
        for index, row in enumerate(rows, 1):
            handle.write("\t".join([f"m{index:02d}"] + row) + "\n")
    print(f"wrote {len(rows)} faults to {args.table}")


def workspace(name):
    root = os.path.join(WORK, name)
    shutil.rmtree(root, ignore_errors=True)
    os.makedirs(root)
    shutil.copytree("rtl", os.path.join(root, "rtl"))
    for entry in LINKED:
        os.symlink(os.path.abspath(entry), os.path.join(root, entry))
    return root


def run_test(root, test):
    result = subprocess.run(["make", "--no-print-directory", "test-one", f"RUN={test}", "BUILD=build"], cwd=root,
                            capture_output=True, text=True)
    status = os.path.join(root, "build", "test", "run", f"{test}.status")
    if not os.path.isfile(status):
        return "FAIL", result.stdout[-300:] + result.stderr[-300:]
    verdict, _, detail = open(status).read().strip().split("\t")
    return verdict, detail


def builds(root):
    result = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                             "-f", "rtl/htm.f", "--top-module", "htm_top"], cwd=root,
                            capture_output=True, text=True)
    return result.returncode == 0


def run(args):
    lines = [l.rstrip("\n").split("\t") for l in open(args.table)][1:]
    rows = [l for l in lines if not args.ids or l[0] in args.ids]
    baseline = {}
    results = []
    for ident, path, number, kind, name, old, new, test in rows:
        if test not in baseline:
            verdict, detail = run_test(workspace("baseline"), test)
            baseline[test] = verdict
            if verdict != "PASS":
                print(f"baseline {test} fails ({detail}); its mutants are not run")
        if baseline[test] != "PASS":
            results.append((ident, "not run", f"baseline {test} fails"))
            continue
        root = workspace(ident)
        target = os.path.join(root, path)
        text = open(target).read().split("\n")
        if text[int(number) - 1].strip() != old:
            results.append((ident, "stale", f"{path}:{number} no longer reads as drawn"))
            continue
        text[int(number) - 1] = text[int(number) - 1].replace(old, new)
        open(target, "w").write("\n".join(text))
        if not builds(root):
            outcome, detail = "build error", "not counted"
        else:
            verdict, detail = run_test(root, test)
            if verdict == "PASS":
                outcome = "survived"
            elif "timed out" in detail:
                outcome = "timeout"
            else:
                outcome = "killed"
        results.append((ident, outcome, detail))
        print(f"{ident} {outcome:11} {kind:7} {path}:{number} {name} ({detail})")
    killed = sum(1 for r in results if r[1] == "killed")
    counted = sum(1 for r in results if r[1] in ("killed", "survived", "timeout"))
    with open(os.path.join(WORK, "results.tsv"), "w") as handle:
        handle.write("id\toutcome\tdetail\n")
        handle.writelines("\t".join(r) + "\n" for r in results)
    print(f"{killed} of {counted} mutants killed; {len(results) - counted} not counted")


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="action", required=True)
    drawing = sub.add_parser("draw")
    drawing.add_argument("--table", default=TABLE)
    drawing.add_argument("--force", action="store_true")
    running = sub.add_parser("run")
    running.add_argument("--table", default=TABLE)
    running.add_argument("ids", nargs="*")
    args = parser.parse_args()
    os.makedirs(WORK, exist_ok=True)
    draw(args) if args.action == "draw" else run(args)


if __name__ == "__main__":
    main()
