#!/usr/bin/env python3
"""Mutation testing: draw the table of one-line faults in the RTL units, then run each one.

draw: picks lines with shuf, half of them control logic, and a fault for each from OPERATORS,
and writes the table (id, file, line, class, operator, old text, new text, test, fate).
run:  applies each fault to its own copy of rtl/ under build/mutants and runs its test in the
simulator. Only a failing check, a failed assertion or a cycle watchdog in a run that ended by
itself kills the mutant. A mutant that does not build or runs into the wall-clock limit is
counted apart, and is not killed.
prove: one proof of formal/mutants/<id>.eq, by synthesis of the faulted copy and the equivalence
checker, through make mutant-eq-one. The row's fault must prove equal and the control must not.
report: the counts of the whole table, with the proofs of the last make mutant-proofs.
"""
import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants.tsv"
UNITS_IN_CI = "dv/mutants_ci.txt"
WORK = os.path.join(os.environ.get("BUILD", "build"), "mutants")
DRAWN = 30
SEED_WORD = "hartland"
UNIT_DIRS = ["ing", "adm", "buf", "qm", "rd", "sched", "drain", "csr"]
LINKED = ["dv", "lint", "scripts", "tools", "syn", "Makefile"]
COLUMNS = ["id", "file", "line", "class", "operator", "old text", "new text", "test", "fate"]
HEADER = ("# Deliberate test bugs. Each row is a one-line fault that scripts/mutants.py plants in a "
          "copy of rtl/ to see whether its test fails. Drawn from commit {commit}.\n")

# Fault operators, each a pattern and its replacement, applied to the first match in a line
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
# Declarations, loop headers and reset branches are not drawn. A fault in a loop header breaks
# elaboration, and an inverted reset is caught by every test, so neither says much.
SKIP = re.compile(r"^\s*(//|/\*|\*|`|module\b|endmodule|input\b|output\b|parameter\b|localparam\b|"
                  r"genvar\b|wire\s+\[?[^=]*;$|reg\b[^=]*;$|for\b)|\brst_n\b")

# Log lines that show the test itself failed at run time
RUNTIME_FAIL = re.compile(r"^ERROR:|^FAIL\b|\bAssertion failed\b|\b[0-9]+ passed, [1-9][0-9]* failed\b",
                          re.M)


# DRAW
def random_source(word):
    """A fixed byte stream for shuf: SHA-256 of the word and a counter, 1 MiB long."""
    path = os.path.join(WORK, f"random-{word}.bin")
    with open(path, "wb") as handle:
        for counter in range(32768):
            handle.write(hashlib.sha256(f"{word}{counter}".encode()).digest())
    return path


def shuf(items, count, source):
    result = subprocess.run(["shuf", f"--random-source={source}", f"-n{count}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True,
                            check=True)
    return [line for line in result.stdout.split("\n") if line]


def git_text(commit, path):
    return subprocess.run(["git", "show", f"{commit}:{path}"], capture_output=True, text=True,
                          check=True).stdout


def default_test(unit):
    """The unit's own testbench where it has one, else the busiest top-level test."""
    if os.path.isfile(f"dv/unit/{unit}/files.f"):
        return f"{unit}.seed1.sim"
    return "top.uniform.sim"


def read_table(path):
    rows = []
    for raw in open(path):
        if raw.startswith("#") or raw.startswith("id\t") or not raw.strip():
            continue
        fields = raw.rstrip("\n").split("\t")
        rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def draw(args):
    existing = read_table(args.table) if os.path.exists(args.table) else []
    if existing and not args.add:
        sys.exit(f"mutants: {args.table} exists; later draws only add rows (draw --add N --word W)")
    used = {SEED_WORD} | set(re.findall(r"with the word (\S+?)\.\n", open(args.table).read())
                             if existing else [])
    if existing and args.word in used:
        sys.exit(f"mutants: the word {args.word} was used by an earlier draw")
    commit = subprocess.run(["git", "rev-parse", "--short", args.commit], capture_output=True,
                            text=True, check=True).stdout.strip()
    taken = {(row["file"], row["old text"]) for row in existing}
    files = subprocess.run(["git", "ls-tree", "-r", "--name-only", commit, "rtl/"],
                           capture_output=True, text=True, check=True).stdout.split()
    candidates = {"control": [], "data": []}
    texts = {}
    units = args.units.split(",") if args.units else UNIT_DIRS
    if not set(units) <= set(UNIT_DIRS):
        sys.exit(f"mutants: --units takes some of {','.join(UNIT_DIRS)}")
    for path in sorted(files):
        if path.split("/")[1] not in units or not path.endswith(".v"):
            continue
        texts[path] = git_text(commit, path).split("\n")
        for number, text in enumerate(texts[path], 1):
            code = text.split("//")[0].rstrip()
            if not code.strip() or SKIP.search(code) or (path, text.strip()) in taken:
                continue
            if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                continue
            kind = "control" if CONTROL.search(code) else "data"
            candidates[kind].append(f"{path}:{number}")

    # Lines
    source = random_source(args.word)
    count = args.add or DRAWN
    rows = []
    for kind in ("control", "data"):
        for place in shuf(candidates[kind], count // 2, source):
            path, number = place.rsplit(":", 1)
            old = texts[path][int(number) - 1]
            code = old.split("//")[0]
            usable = [name for name, pattern, _ in OPERATORS if re.search(pattern, code)]
            name = shuf(usable, 1, source)[0]
            _, pattern, replacement = next(op for op in OPERATORS if op[0] == name)
            new = re.sub(pattern, replacement, code, count=1) + old[len(code):]
            rows.append([path, number, kind, name, old.strip(), new.strip(),
                         default_test(path.split("/")[1]), ""])

    # Table
    # Ids are never reused, so a row that left the table keeps its number.
    first = max([int(row["id"][1:]) for row in existing], default=0) + 1
    mode = "a" if existing else "w"
    with open(args.table, mode) as handle:
        if not existing:
            handle.write(HEADER.format(commit=commit))
            handle.write("\t".join(COLUMNS) + "\n")
        for index, row in enumerate(rows, first):
            handle.write("\t".join([f"m{index:02d}"] + row) + "\n")
    if existing:
        with open(args.table) as handle:
            lines = handle.readlines()
        scope = f" in {args.units}" if args.units else ""
        lines.insert(1, f"# Rows from m{first:02d} on drawn{scope} from commit {commit} with the word {args.word}.\n")
        with open(args.table, "w") as handle:
            handle.writelines(lines)
    print(f"wrote {len(rows)} faults to {args.table} from commit {commit}")


# RUN
def units_in_ci():
    units = {}
    if os.path.isfile(UNITS_IN_CI):
        for raw in open(UNITS_IN_CI):
            words = raw.split("#")[0].split(None, 2)
            if len(words) >= 2:
                units[words[0]] = words[1] == "in"
    return units


def workspace(name):
    root = os.path.join(WORK, name)
    shutil.rmtree(root, ignore_errors=True)
    os.makedirs(root)
    shutil.copytree("rtl", os.path.join(root, "rtl"))
    for entry in LINKED:
        os.symlink(os.path.abspath(entry), os.path.join(root, entry))
    return root


def run_test(root, test, timeout, stop=1):
    """Run one test in a workspace; returns (verdict, detail, log text).

    A mutant's test ends at its first error, because one failed check kills it; a baseline
    runs to the end.
    """
    # The test itself has the wall-clock limit, and the make around it a margin for the compile
    try:
        subprocess.run(["make", "--no-print-directory", "test-one", f"RUN={test}", "BUILD=build",
                        f"TEST_TIMEOUT={timeout}", f"STOP_ON_ERROR={stop}"], cwd=root,
                       capture_output=True, text=True, timeout=timeout + 300)
    except subprocess.TimeoutExpired:
        return "FAIL", "timed out", ""
    status = os.path.join(root, "build", "test", "run", f"{test}.status")
    log = os.path.join(root, "build", "test", f"{test}.log")
    text = open(log, errors="replace").read() if os.path.isfile(log) else ""
    if not os.path.isfile(status):
        return "FAIL", "no status", text
    verdict, _, detail = open(status).read().strip().split("\t")
    return verdict, detail, text


def builds(root):
    """Whether the design still elaborates; slang does it in a second or two."""
    try:
        result = subprocess.run(["slang", "-q", "-f", "rtl/htm.f", "--top", "htm_top"], cwd=root,
                                capture_output=True, text=True, timeout=300)
    except subprocess.TimeoutExpired:
        return False
    return result.returncode == 0


def locate(lines, number, old):
    """Line index of the drawn text: its own line, else the nearest line that reads the same."""
    if number <= len(lines) and lines[number - 1].strip() == old:
        return number - 1
    matches = [index for index, text in enumerate(lines) if text.strip() == old]
    if not matches:
        return None
    return min(matches, key=lambda index: abs(index - (number - 1)))


def baseline(test, timeout):
    """The test without a fault: the result of the last `make test` where it is newer than every
    source, else a run of its own."""
    status = os.path.join(os.environ.get("BUILD", "build"), "test", "run", f"{test}.status")
    if os.path.isfile(status) and os.path.getmtime(status) > newest_source():
        verdict, _, detail = open(status).read().strip().split("\t")
        return test, verdict, detail + ", from the test run"
    verdict, detail, _ = run_test(workspace("base-" + test), test, timeout, stop=0)
    return test, verdict, detail


def newest_source():
    newest = 0.0
    for folder in ("rtl", "dv", "lint"):
        for path, _, names in os.walk(folder):
            for name in names:
                newest = max(newest, os.path.getmtime(os.path.join(path, name)))
    return newest


def mutant(row, timeout):
    root = workspace(row["id"])
    target = os.path.join(root, row["file"])
    if not os.path.isfile(target):
        return "line gone", f"{row['file']} is gone"
    lines = open(target).read().split("\n")
    index = locate(lines, int(row["line"]), row["old text"])
    if index is None:
        return "line gone", f"{row['file']}:{row['line']} no longer reads as drawn"
    lines[index] = lines[index].replace(row["old text"], row["new text"])
    open(target, "w").write("\n".join(lines))
    moved = "" if index + 1 == int(row["line"]) else f", now line {index + 1}"
    if not builds(root):
        return "no build", "does not build" + moved
    verdict, detail, log = run_test(root, row["test"], timeout)
    if verdict == "PASS":
        return "survived", detail + moved
    if detail == "timed out":
        return "timeout", "wall-clock limit" + moved
    if detail.startswith("watchdog"):
        return "killed", detail[:80] + moved
    failures = [line for line in log.split("\n") if RUNTIME_FAIL.search(line)]
    if failures:
        return "killed", failures[0].replace("ERROR: ", "")[:80] + moved
    return "no run", f"test did not run ({detail})" + moved


def run(args):
    rows = [r for r in read_table(args.table) if not args.ids or r["id"] in args.ids]
    os.makedirs(WORK, exist_ok=True)
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)

    # Baselines
    tests = sorted({row["test"] for row in rows})
    base = {}
    for test, verdict, detail in pool.map(lambda t: baseline(t, args.timeout), tests):
        base[test] = verdict
        print(f"baseline {test}: {verdict} ({detail})", flush=True)

    # Mutants
    jobs = {}
    for row in rows:
        if base[row["test"]] != "PASS":
            row["outcome"], row["detail"] = "not run", f"{row['test']} fails without the fault"
        else:
            jobs[pool.submit(mutant, row, args.timeout)] = row
    for done in concurrent.futures.as_completed(jobs):
        row = jobs[done]
        row["outcome"], row["detail"] = done.result()
        print(f"{row['id']} {row['outcome']:9} {row['file']}:{row['line']} {row['operator']} "
              f"{row['test']} ({row['detail']})", flush=True)
    pool.shutdown()

    # Results, merged with the last run when only some rows ran
    path = os.path.join(WORK, "results.tsv")
    results = {}
    if args.ids and os.path.isfile(path):
        for raw in list(open(path))[1:]:
            ident, outcome, detail = raw.rstrip("\n").split("\t")
            results[ident] = (outcome, detail)
    for row in rows:
        results[row["id"]] = (row["outcome"], row["detail"])
    with open(path, "w") as handle:
        handle.write("id\toutcome\tdetail\n")
        for ident in sorted(results):
            handle.write("\t".join([ident, *results[ident]]) + "\n")
    return 0 if args.no_verdict else report(args)


def report(args):
    """Summary of the last run and the verdict. Every row of a unit in CI must be killed, or
    proved equivalent by its proof in the last make mutant-proofs, or be one of at most two
    waived rows, or have its logic gone, or be listed in the known issues."""
    results = {}
    for raw in list(open(os.path.join(WORK, "results.tsv")))[1:]:
        ident, outcome, detail = raw.rstrip("\n").split("\t")
        results[ident] = (outcome, detail)
    ci = units_in_ci()
    table = read_table(args.table)
    missing = [r["id"] for r in table if r["id"] not in results]
    rows = [r for r in table if r["id"] in results]
    proofs = proof_results()
    print(f"\n{'id':4} {'unit':6} {'ci':3} {'outcome':9} {'test':26} detail")
    for row in rows:
        row["outcome"], row["detail"] = results[row["id"]]
        row["ci"] = ci.get(row["file"].split("/")[1], False)
        fate = f" ({row['fate'].split(':')[0]})" if row["fate"] else ""
        proof = f", proof {proofs[row['id']]}" if row["id"] in proofs else ""
        print(f"{row['id']:4} {row['file'].split('/')[1]:6} {'yes' if row['ci'] else 'no':3} "
              f"{row['outcome']:9} {row['test']:26} {row['detail']}{fate}{proof}")

    # Fates of the survivors
    survivors = [r for r in rows if r["outcome"] in ("survived", "timeout", "not run")]
    proved = [r for r in survivors if r["fate"].startswith("equivalent:") and proofs.get(r["id"]) == "PASS"]
    waived = [r for r in survivors if r["fate"].startswith("waived:") and r["outcome"] == "survived"]
    known = known_survivors()
    listed = [r for r in survivors if r not in proved and r not in waived and r["id"] in known
              and r["outcome"] == "survived"]
    open_rows = [r for r in survivors if r not in proved and r not in waived and r not in listed]
    killed = [r for r in rows if r["outcome"] == "killed"]
    uncounted = [r for r in rows if r["outcome"] not in ("killed", "survived", "timeout", "not run")]
    # A row whose logic left the design says so in its fate; any other line gone fails the step
    gone = [r for r in uncounted if r["outcome"] == "line gone" and r["fate"].startswith("gone:")]
    print(f"mutants: {len(table)} rows, {len(rows)} run: {len(killed)} killed, {len(proved)} proved "
          f"equivalent, {len(waived)} waived, {len(listed)} on the known-issues list, "
          f"{len(open_rows)} survived without a fate, {len(gone)} with their logic gone, "
          f"{len(uncounted) - len(gone)} not counted")
    for row in listed:
        print(f"mutants: {row['id']} survives, on the known-issues list: {known[row['id']]}")

    # Verdict
    status = 0
    if missing:
        print("mutants: no result for " + " ".join(missing))
        status = 1
    for row in uncounted:
        if row["ci"] and row not in gone:
            print(f"mutants: {row['id']} {row['outcome']}: {row['detail']}")
            status = 1
    for row in survivors:
        if row["fate"].startswith("equivalent:") and row not in proved:
            print(f"mutants: {row['id']} is called equivalent, but its proof "
                  f"{'did not pass' if row['id'] in proofs else 'did not run'}")
    if len(waived) > 2:
        print(f"mutants: {len(waived)} waivers, two are allowed")
        status = 1
    # Every proof file must have passed in the last run of the proofs
    for name in sorted(os.listdir("formal/mutants")):
        ident, kind = os.path.splitext(name)
        if kind in (".eq", ".sby") and proofs.get(ident) != "PASS":
            print(f"mutants: proof {name} {'failed' if ident in proofs else 'did not run'}")
            status = 1
    unproved = [r for r in open_rows if r["ci"]]
    if unproved:
        print("mutants: not killed in CI: " + " ".join(r["id"] for r in unproved))
        status = 1
    if status == 0:
        print("mutants: every row in CI killed, proved, waived or on the known-issues list")
    return status


def proof_results():
    """Verdicts of the proofs that the last make mutant-proofs ran, by row."""
    verdicts = {}
    folder = os.path.join(WORK, "proofs")
    if os.path.isdir(folder):
        for name in os.listdir(folder):
            if name.endswith(".status"):
                verdicts[name[:-len(".status")]] = open(os.path.join(folder, name)).read().split()[0]
    return verdicts


def known_survivors():
    """Survivors that wait for a test, listed in the known issues as bullets naming the row."""
    known = {}
    if os.path.isfile("doc/known_issues.rst"):
        for raw in open("doc/known_issues.rst"):
            match = re.match(r"^\*\s+mutant ``(m[0-9]+)``\s*(.*)", raw.strip())
            if match:
                known[match.group(1)] = match.group(2).strip()
    return known


# PLANT
def plant(args):
    """One row's fault in a copy of its file, with the module renamed, for a proof of equivalence
    against the original. --line, --old and --new plant a fault of one's own instead, to show that
    the proof can fail."""
    rows = [r for r in read_table(args.table) if r["id"] == args.id]
    if not rows:
        sys.exit(f"mutants: no row {args.id} in {args.table}")
    row = dict(rows[0])
    for key, value in (("line", args.line), ("old text", args.old), ("new text", args.new)):
        if value:
            row[key] = value
    lines = open(row["file"]).read().split("\n")
    index = locate(lines, int(row["line"]), row["old text"])
    if index is None:
        sys.exit(f"mutants: {row['file']}:{row['line']} no longer reads as drawn")
    lines[index] = lines[index].replace(row["old text"], row["new text"])
    text = "\n".join(lines)
    text, renamed = re.subn(r"^module\s+(\w+)", lambda m: f"module {m.group(1)}{args.suffix}", text,
                            count=1, flags=re.M)
    if not renamed:
        sys.exit(f"mutants: no module in {row['file']}")
    open(args.output, "w").write(text)
    print(f"{args.id}: {row['file']}:{index + 1} planted in {args.output}")


# PROVE
def read_proof(ident):
    """formal/mutants/<id>.eq: top, params, reset, files and control, one key a line. Each params
    line is a build of its own, and a file without one proves the default build."""
    spec = {"top": "", "params": [], "reset": "", "files": "", "control": ""}
    path = f"formal/mutants/{ident}.eq"
    for raw in open(path):
        words = raw.split(None, 1)
        if not words or words[0].startswith("#"):
            continue
        if words[0] not in spec:
            sys.exit(f"mutants: unknown key {words[0]} in {path}")
        value = words[1].strip() if len(words) > 1 else ""
        if words[0] == "params":
            spec["params"].append(value)
        else:
            spec[words[0]] = value
    if not spec["top"]:
        sys.exit(f"mutants: {path} names no top")
    spec["params"] = spec["params"] or [""]
    return spec


def absolute_list(folder, output, extra):
    """The flattened file list of rtl/ in folder, with absolute paths, and extra files added."""
    subprocess.run([sys.executable, os.path.abspath("scripts/flatten_f.py"), "rtl/htm.f", "--overlay",
                    "rtl/common/asap7", "-o", os.path.abspath(output)], cwd=folder, check=True)
    words = []
    for word in open(output).read().split():
        if word.startswith("+incdir+"):
            word = "+incdir+" + os.path.join(os.path.abspath(folder), word[len("+incdir+"):])
        elif not word.startswith(("+", "-")):
            word = os.path.join(os.path.abspath(folder), word)
        words.append(word)
    words += [os.path.abspath(path) for path in extra]
    open(output, "w").write("\n".join(words) + "\n")


def compare(ident, case, plant_args, spec, params, original, timeout):
    """Synthesize rtl/ with one fault planted and compare it with the RTL; the checker's exit status."""
    folder = os.path.join(WORK, "proofs", f"{ident}.{case}")
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    shutil.copytree("rtl", os.path.join(folder, "rtl"))
    row = next(r for r in read_table(TABLE) if r["id"] == plant_args[0])
    subprocess.run([sys.executable, "scripts/mutants.py", "plant", "--suffix", "",
                    "-o", os.path.join(folder, row["file"])] + plant_args[1:] + [plant_args[0]],
                   check=True)
    listed = os.path.join(folder, "mutant.f")
    absolute_list(folder, listed, spec["files"].split())
    command = ["make", "--no-print-directory", "mutant-eq-one", f"ID={ident}.{case}",
               f"DIR={os.path.abspath(folder)}", f"TOP={spec['top']}", f"MUTANT_F={listed}",
               f"ORIGINAL_F={original}", f"SYN_PARAMS={params}", f"EQ_RESET={spec['reset']}",
               f"SYN_STAGES={os.path.abspath(folder)}/synth/stages", f"MUTANT_PROOF_TIMEOUT={timeout}"]
    print(" ".join(command), flush=True)
    if subprocess.run(command).returncode != 0:
        return None
    code = open(os.path.join(folder, "eq.rc")).read().strip()
    verdicts = [line[line.index("Verdict"):].strip() for line in
                open(os.path.join(folder, "eq", "eq.log"), errors="replace")
                if "Verdict" in line] if os.path.isfile(os.path.join(folder, "eq", "eq.log")) else []
    build = f" at {params}" if params else " at the default build"
    print(f"{ident} {case}{build}: exit {code} {verdicts[-1] if verdicts else '(no verdict line)'}",
          flush=True)
    return int(code)


def prove(args):
    """The row's fault must prove equal (exit 0), and its control must be found different (exit 1)."""
    spec = read_proof(args.id)
    if not any(r["id"] == args.id for r in read_table(TABLE)):
        sys.exit(f"mutants: no row {args.id} in {TABLE}")
    os.makedirs(os.path.join(WORK, "proofs"), exist_ok=True)
    original = os.path.abspath(os.path.join(WORK, "proofs", f"{args.id}.original.f"))
    absolute_list(".", original, spec["files"].split())
    status = 0
    for number, params in enumerate(spec["params"]):
        if compare(args.id, f"fault{number}", [args.id], spec, params, original, args.timeout) != 0:
            print(f"{args.id}: the fault was not proved equivalent at {params or 'the default build'}")
            status = 1
    if not spec["control"]:
        print(f"{args.id}: no control fault")
        return 1
    words = spec["control"].split("|")
    if len(words) == 1:
        plant_args = [words[0].strip()]
    elif len(words) == 3:
        line, old, new = (word.strip() for word in words)
        plant_args = [args.id, "--line", line, "--old", old, "--new", new]
    else:
        sys.exit(f"mutants: control of {args.id} is a row id or line|old text|new text")
    if compare(args.id, "control", plant_args, spec, spec["params"][0], original, args.timeout) != 1:
        print(f"{args.id}: the control fault was not found different")
        status = 1
    if status == 0:
        print(f"{args.id}: fault proved equivalent, control found different")
    return status


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="action", required=True)
    drawing = sub.add_parser("draw")
    drawing.add_argument("--table", default=TABLE)
    drawing.add_argument("--commit", default="HEAD")
    drawing.add_argument("--word", default=SEED_WORD, help="seed of the random source")
    drawing.add_argument("--add", type=int, default=0, help="rows to add to an existing table")
    drawing.add_argument("--units", default="", help="draw from these units only, such as buf,rd")
    running = sub.add_parser("run")
    running.add_argument("--table", default=TABLE)
    running.add_argument("--jobs", type=int, default=os.cpu_count())
    running.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per test")
    running.add_argument("--no-verdict", action="store_true", help="results only, no report")
    running.add_argument("ids", nargs="*")
    planting = sub.add_parser("plant")
    planting.add_argument("--table", default=TABLE)
    planting.add_argument("--suffix", default="_mutant", help="added to the module name")
    planting.add_argument("--line", default="", help="another line of the same file")
    planting.add_argument("--old", default="", help="its text, without the indentation")
    planting.add_argument("--new", default="", help="the text with the fault")
    planting.add_argument("-o", "--output", required=True)
    planting.add_argument("id")
    proving = sub.add_parser("prove")
    proving.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per step")
    proving.add_argument("id")
    reporting = sub.add_parser("report")
    reporting.add_argument("--table", default=TABLE)
    args = parser.parse_args()
    os.makedirs(WORK, exist_ok=True)
    if args.action == "draw":
        draw(args)
    elif args.action == "plant":
        plant(args)
    elif args.action == "run":
        sys.exit(run(args))
    elif args.action == "prove":
        sys.exit(prove(args))
    else:
        sys.exit(report(args))


if __name__ == "__main__":
    main()
