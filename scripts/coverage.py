#!/usr/bin/env python3
"""Line and branch coverage of rtl/ over the Verilator runs of `make test`, and the test plan's cover points."""
import collections
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import testflow  # noqa: E402

TARGET_PERCENT = 90.0
RTL_ROOT = "rtl/"
EXCLUSIONS = "dv/coverage_exclusions.txt"

# Cover points of the test plan (Cover points section), all in the bound checker of htm_top.
# "each" must be hit at every generate index found, "any" at one index at least, "uplink" is
# one point per uplink (NAME_0, NAME_1, ...), each of which must be hit at the default build.
PLAN_CHECKER = "dv/sva/htm_top_sva.sv"
TOP_RTL = "rtl/htm_top.v"
PLAN_COVERS = [
    ("c_truncated", "uplink", "a truncated frame on each uplink"),
    ("c_uplink_stall", "any", "an uplink stall"),
    ("c_ready_and_down", "any", "ready and down in the same cycle"),
    ("c_back_to_back", "any", "back-to-back frames on an uplink"),
    ("c_packet_path_frame", "any", "a frame on the packet path"),
    ("c_xoff", "any", "a rise of XOFF"),
    ("c_slverr", "any", "a PSLVERR"),
    ("c_irq", "any", "irq"),
]


# RUNS
def run_results():
    """Verdict and coverage file of every Verilator run of the last `make test`."""
    listing = f"{testflow.BUILD}/runs.txt"
    if not os.path.isfile(listing):
        return None
    results = []
    for run in open(listing).read().split():
        if not run.endswith(".vl"):
            continue
        status = f"{testflow.BUILD}/run/{run}.status"
        data = testflow.coverage_file(run)
        if os.path.isfile(status):
            verdict, _, detail = open(status).read().rstrip("\n").split("\t")
        else:
            verdict, detail = "FAIL", "not run"
        has_data = os.path.isfile(data) and os.path.getsize(data) > 0
        if verdict == "PASS" and not has_data:
            verdict, detail = "FAIL", "no coverage data written"
        results.append((run, verdict, detail, data if verdict == "PASS" else None))
    return results


# COVERAGE DATABASE
POINT = re.compile(r"^C '(.*)' ([0-9]+)$")
HEADER = "# SystemC::Coverage-3"


def read_points(paths):
    """Hit counts of every point, summed over the files. A line that is not a point fails."""
    counts = collections.defaultdict(int)
    for path in paths:
        with open(path, errors="replace") as handle:
            if handle.readline().rstrip("\n") != HEADER:
                raise ValueError(f"{path}: not a coverage file")
            for number, raw in enumerate(handle, 2):
                match = POINT.match(raw.rstrip("\n"))
                if not match:
                    raise ValueError(f"{path}:{number}: unparsed line")
                counts[match.group(1)] += int(match.group(2))
    points = []
    for key, count in counts.items():
        fields = {}
        for item in key.split("\x01"):
            if "\x02" in item:
                name, _, value = item.partition("\x02")
                fields[name] = value
        points.append((fields, count))
    return points


def line_set(spec, fallback):
    lines = set()
    for part in spec.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {fallback}


def rtl_path(name):
    path = os.path.relpath(os.path.abspath(name))
    return path if path.startswith(RTL_ROOT) else None


# EXCLUSIONS
EXCLUSION = re.compile(r'(\S+)\s+(?:([0-9]+)(?:-([0-9]+))?|"([^"]+)")\s+(\S.*)')


def read_exclusions(path):
    """Exclusions as (file, first line, last line, reason, source line); malformed ones are errors.

    The lines are a number or range, or the text of one line in double quotes. Text follows the
    code when other lines move, and must match exactly one line of the file.
    """
    exclusions, errors = [], []
    if not os.path.isfile(path):
        return exclusions, errors
    for number, raw in enumerate(open(path), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = EXCLUSION.fullmatch(line)
        if not match:
            errors.append(f'{path}:{number}: expected <file> <line, range or "text"> <reason>')
            continue
        source, low, high, text, reason = match.groups()
        if not os.path.isfile(source):
            errors.append(f"{path}:{number}: no such file {source}")
            continue
        if text is not None:
            found = [index for index, code in enumerate(open(source, errors="replace"), 1)
                     if code.strip() == text]
            if len(found) != 1:
                errors.append(f"{path}:{number}: the text matches {len(found)} lines of {source}")
                continue
            first = last = found[0]
        else:
            first, last = int(low), int(high or low)
            if last < first:
                errors.append(f"{path}:{number}: bad range")
                continue
        exclusions.append((os.path.relpath(source), first, last, reason, number))
    return exclusions, errors


def excluded_by(exclusions, path, line):
    for exclusion in exclusions:
        if exclusion[0] == path and exclusion[1] <= line <= exclusion[2]:
            return exclusion
    return None


# MEASUREMENT
def measure(points, exclusions):
    """Hit counts per RTL line and per branch, merged over instances, and exclusion use."""
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    used = collections.defaultdict(int)
    excluded_hit = collections.defaultdict(int)
    for fields, count in points:
        path = rtl_path(fields.get("f", ""))
        if path is None or fields.get("t") not in ("line", "branch"):
            continue
        first = int(fields.get("l", "0"))
        body = line_set(fields.get("S", ""), first) if "S" in fields or fields["t"] == "line" else set()
        for number in body:
            exclusion = excluded_by(exclusions, path, number)
            if exclusion:
                used[exclusion[4]] += 1
                excluded_hit[exclusion[4]] += count
            else:
                lines[(path, number)] += count
        # Branches: both arms of if and ?:, and every case item
        if fields["t"] == "branch" or fields.get("o") == "case":
            exclusion = excluded_by(exclusions, path, first)
            if exclusion:
                used[exclusion[4]] += 1
                excluded_hit[exclusion[4]] += count
            else:
                key = (path, first, fields.get("n", ""), fields.get("o", ""))
                branches[key] += count
    return lines, branches, used, excluded_hit


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def unit_of(path):
    """rtl/qm/htm_qm_entry.v is unit qm, rtl/common/asap7/x.v is common/asap7, rtl/htm_top.v top."""
    parts = path.split("/")
    return "/".join(parts[1:-1]) or "top"


def tally(lines, branches, group):
    """Covered and total lines and branches per group of files."""
    rows = collections.defaultdict(lambda: [0, 0, 0, 0])
    for key, count in lines.items():
        row = rows[group(key[0])]
        row[0] += 1 if count else 0
        row[1] += 1
    for key, count in branches.items():
        row = rows[group(key[0])]
        row[2] += 1 if count else 0
        row[3] += 1
    return [(name, *rows[name]) for name in sorted(rows)]


def format_table(rows, label):
    width = max([len(row[0]) for row in rows] + [len(label), 5])
    out = [f"{label:{width}}  {'lines':>13}  {'%':>6}  {'branches':>13}  {'%':>6}",
           "-" * (width + 46)]
    for name, line_hit, line_total, branch_hit, branch_total in rows:
        out.append(f"{name:{width}}  {line_hit:>6}/{line_total:<6}  "
                   f"{percent(line_hit, line_total):6.1f}  {branch_hit:>6}/{branch_total:<6}  "
                   f"{percent(branch_hit, branch_total):6.1f}")
    totals = [sum(row[i] for row in rows) for i in range(1, 5)]
    out.append("-" * (width + 46))
    out.append(f"{'total':{width}}  {totals[0]:>6}/{totals[1]:<6}  {percent(totals[0], totals[1]):6.1f}  "
               f"{totals[2]:>6}/{totals[3]:<6}  {percent(totals[2], totals[3]):6.1f}")
    return out, totals


def ranges(numbers):
    numbers = sorted(numbers)
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in spans)


def uncovered_report(lines, branches):
    missed_lines = collections.defaultdict(set)
    for (path, number), count in lines.items():
        if not count:
            missed_lines[path].add(number)
    missed_branches = collections.defaultdict(list)
    for (path, number, column, kind), count in sorted(branches.items()):
        if not count:
            missed_branches[path].append(f"{number}:{kind}")
    out = []
    for path in sorted(set(missed_lines) | set(missed_branches)):
        out.append(path)
        if missed_lines[path]:
            out.append(f"  lines    {ranges(missed_lines[path])}")
        if missed_branches[path]:
            out.append(f"  branches {' '.join(missed_branches[path])}")
    return out


# COVER POINTS
def cover_points(points):
    """Hits of every user cover point as {(file, name): {index: count}}."""
    covers = collections.defaultdict(lambda: collections.defaultdict(int))
    for fields, count in points:
        if fields.get("t") != "user":
            continue
        path = os.path.relpath(os.path.abspath(fields.get("f", "")))
        name = fields.get("o", "")
        # Generate indices show as [N], or as __BRA__N__KET__ when escaped; Verilator merges
        # the points of a cover inside a generate loop into one with index "*".
        index = re.findall(r"(?:\[|__BRA__)([0-9]+|\*)(?:\]|__KET__)", fields.get("h", ""))
        covers[(path, name)][index[-1] if index else "-"] += count
    return covers


def default_ports():
    match = re.search(r"^\s*parameter\s+NUM_PORTS\s*=\s*([0-9]+)\s*;", open(TOP_RTL).read(), re.M)
    if not match:
        raise ValueError(f"no default NUM_PORTS in {TOP_RTL}")
    return int(match.group(1))


def check_uplink_cover(covers, name, meaning, text):
    """One point per uplink of the default build, each hit; a missing point fails."""
    uplinks = default_ports()
    hits = {}
    for uplink in range(uplinks):
        points = covers.get((PLAN_CHECKER, f"{name}_{uplink}"))
        hits[uplink] = sum(points.values()) if points else None
    missing = [u for u, count in hits.items() if count is None]
    if not re.search(rf"\b{name}_``", text) or missing:
        where = " ".join(str(u) for u in missing) or "all"
        return f"MISSING {name:22} {meaning} (uplink {where} not found in {PLAN_CHECKER} " \
               "or the database)", True
    missed = [u for u, count in hits.items() if not count]
    detail = " ".join(f"[{u}]={count}" for u, count in hits.items())
    detail = f"{sum(hits.values())} hits at {detail}"
    if missed:
        detail += ", none on uplink " + " ".join(str(u) for u in missed)
    return f"{'FAIL' if missed else 'PASS':7} {name:22} {meaning}: {detail}", bool(missed)


def check_plan_covers(covers):
    out, failed = [], False
    text = open(PLAN_CHECKER).read()
    declared = set(re.findall(r"^\s*(c_\w+)\s*:", text, re.M))
    for name, rule, meaning in PLAN_COVERS:
        if rule == "uplink":
            line, missed = check_uplink_cover(covers, name, meaning, text)
            out.append(line)
            failed |= missed
            continue
        hits = covers.get((PLAN_CHECKER, name))
        if name not in declared or not hits:
            out.append(f"MISSING {name:22} {meaning} (not found in {PLAN_CHECKER} or the database)")
            failed = True
            continue
        missed = sorted((i for i, c in hits.items() if not c), key=lambda i: (len(i), i))
        total = sum(hits.values())
        merged = rule == "each" and not any(i.isdigit() for i in hits)
        ok = total > 0 and (rule == "any" or not missed) and not merged
        failed |= not ok
        detail = f"{total} hits"
        if merged:
            detail += ", but the database merges the generate instances, so each one cannot be checked"
        if len(hits) > 1:
            detail += " at " + " ".join(f"[{i}]={c}" for i, c in
                                        sorted(hits.items(), key=lambda item: (len(item[0]), item[0])))
        out.append(f"{'PASS' if ok else 'FAIL':7} {name:22} {meaning}: {detail}")
    return out, failed


def known_misses(missed):
    """(True, detail) when every missed figure or cover point matches a ``coverage`` entry of the
    known issues and one does at least, else (False, the first miss not excused)."""
    patterns = []
    for name, pattern, _ in testflow.known_entries():
        if name != "coverage":
            continue
        if pattern is None:
            return False, "the coverage entry names no figure"
        try:
            patterns.append(re.compile(pattern))
        except re.error as err:
            return False, f"the coverage pattern does not compile: {err}"
    if not patterns:
        return False, "not in the known issues"
    for miss in missed:
        if not any(pattern.search(miss) for pattern in patterns):
            return False, f"not excused: {miss}"
    return True, "listed in the known issues"


def main():
    out_dir = os.path.join(os.environ.get("BUILD", "build"), "coverage")
    os.makedirs(out_dir, exist_ok=True)
    timeout = int(os.environ.get("COVERAGE_TIMEOUT", "900"))

    results = run_results()
    if results is None:
        print(f"FAIL coverage: {testflow.BUILD}/runs.txt is missing, run the tests first")
        return 1
    if not results:
        print("FAIL coverage: the test list has no Verilator run")
        return 1
    errors = []
    report = ["run                                 result  detail"]
    for run, verdict, detail, _ in results:
        report.append(f"{run:35} {verdict:6}  {detail}")
        if detail in ("not run", "no coverage data written"):
            errors.append(f"{run}: {detail}")
    counted = [data for *_, data in results if data]
    report.append(f"{len(counted)} of {len(results)} runs passed and are counted; "
                  "failing runs are left out of the figures")
    if not counted:
        print("\n".join(report))
        print("FAIL coverage: no passing run wrote coverage data")
        return 1

    # Merged file and annotated sources, for reading; the figures come from the files themselves
    merged = f"{out_dir}/merged.dat"
    annotated = f"{out_dir}/annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    for command in (["verilator_coverage", "--write", merged] + counted,
                    ["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", merged]):
        try:
            tool = subprocess.run(command, capture_output=True, text=True, timeout=timeout,
                                  check=False)
        except subprocess.TimeoutExpired:
            print(f"FAIL coverage: {command[1]} ran into the limit of {timeout} s")
            return 1
        if tool.returncode != 0:
            print(tool.stdout + tool.stderr)
            print(f"FAIL coverage: verilator_coverage {command[1]} failed")
            return 1

    try:
        points = read_points(counted)
    except ValueError as err:
        print(f"FAIL coverage: {err}")
        return 1
    exclusions, exclusion_errors = read_exclusions(EXCLUSIONS)
    errors += exclusion_errors
    lines, branches, used, excluded_hit = measure(points, exclusions)
    if not lines:
        errors.append(f"the coverage files hold no line of {RTL_ROOT}")
    for path, first, last, reason, number in exclusions:
        if not used[number]:
            errors.append(f"{EXCLUSIONS}:{number}: {path} {first}-{last} holds no coverage point")
        elif excluded_hit[number]:
            errors.append(f"{EXCLUSIONS}:{number}: {path} {first}-{last} is excluded as unreachable "
                          f"but was hit {excluded_hit[number]} times")

    unit_rows = tally(lines, branches, unit_of)
    unit_lines, totals = format_table(unit_rows, "unit")
    file_lines, _ = format_table(tally(lines, branches, lambda path: path), "file")
    report += ["", f"Coverage of {RTL_ROOT} by unit ({len(exclusions)} exclusions)"] + unit_lines
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])

    covers = cover_points(points)
    plan_lines, _ = check_plan_covers(covers)
    report += ["", "Cover points of the test plan"] + plan_lines
    others = sorted(key for key in covers if key[0] != PLAN_CHECKER)
    if others:
        report += ["", "Other cover points (not part of the target)"]
        for path, name in others:
            hits = covers[(path, name)]
            missed = sum(1 for c in hits.values() if not c)
            report.append(f"        {path} {name}: {sum(hits.values())} hits, "
                          f"{len(hits) - missed} of {len(hits)} instances hit")

    with open(f"{out_dir}/uncovered.txt", "w") as handle:
        handle.write("\n".join(uncovered_report(lines, branches)) + "\n")
    with open(f"{out_dir}/files.txt", "w") as handle:
        handle.write("\n".join(file_lines) + "\n")
    report += ["", f"By file: {out_dir}/files.txt, uncovered lines and branches: "
               f"{out_dir}/uncovered.txt, annotated sources: {annotated}"]

    # Verdict: a flow error always fails, a missed target fails unless it is a known issue
    missed = []
    if line_percent < TARGET_PERCENT:
        missed.append(f"lines {line_percent:.1f}% below {TARGET_PERCENT:.0f}%")
    if branch_percent < TARGET_PERCENT:
        missed.append(f"branches {branch_percent:.1f}% below {TARGET_PERCENT:.0f}%")
    missed += [" ".join(line.split()) for line in plan_lines if not line.startswith("PASS")]
    figures = f"lines {line_percent:.1f}%, branches {branch_percent:.1f}%"
    excused, why = known_misses(missed)
    status = 0
    if errors:
        report += [""] + errors
        report.append("FAIL coverage: " + ", ".join(["errors in the flow"] + missed))
        status = 1
    elif missed and excused:
        report.append(f"KNOWN ISSUE coverage: {figures}; " + ", ".join(missed) + f"; {why}")
    elif missed:
        report.append("FAIL coverage: " + ", ".join(missed) + f"; {why}")
        status = 1
    else:
        report.append(f"PASS coverage: {figures}")
    text = "\n".join(report)
    print(text)
    with open(f"{out_dir}/summary.txt", "w") as handle:
        handle.write(text + "\n")
    return status


if __name__ == "__main__":
    sys.exit(main())
